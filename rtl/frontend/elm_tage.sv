// elm_tage: TAGE direction predictor of the front end (configurations with BranchPredictor ==
// BpTage), a drop-in alternative to elm_gshare: a base table of two-bit counters and four
// tagged components, rows of one entry per parcel (sizes in elm_tage_pkg).
// Lookup: F0 computes the rows and tags from the request address and the speculative history
// (elm_tage_hist) and reads the base table (banked by parcel, flops); F1 gives the base
// direction per parcel (the only table data in the next-fetch address path, as gshare's) and
// reads the tagged components (one RAM each, rows of eight entries, a macro in the ASAP7
// view); F2 gives the final TAGE direction per parcel (tag compares, provider, alternate),
// which the front end checks in F3, and writes the packet's prediction record.
// The front end carries the packet's history position (f1_pos_o) in its history field; the
// history follows the front end's flush, mispredict, F3-correction, chase and F1 updates.
// Training: the record (tage_rec_t) travels with the packet's branches to their checkpoints;
// a resolved conditional branch updates the tables from it without a table read
// (elm_tage_update): one entry write per table through the write port (write mask of one
// entry), beside the lookups on the read ports.
// After reset every row is written, one per cycle (busy_o: the front end requests no fetch).
module elm_tage
  import elm_pkg::*;
  import elm_fe_pkg::*;
  import elm_tage_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplicationTage
) (
    // Clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    output logic                    busy_o,          // no fetch request: reset sweep
    // Lookup (F0 index, F1 result)
    input  logic                    lookup_valid_i,
    input  elm_pc_t                 lookup_pc_i,
    output logic [FetchParcels-1:0] base_taken_o,    // F1: base counter MSB per parcel
    output logic [FetchParcels-1:0] base_weak_nt_o,  // F1: base counter weakly not taken
    output logic [FetchParcels-1:0] pred_taken_o,    // F2: final direction per parcel
    output logic [FetchParcels-1:0] pred_weak_nt_o,  // F2: ... not taken, from a weak counter
    output logic [GhistW-1:0]       f1_pos_o,        // F1: history position of the packet
    // History updates of the front end (flush, mispredict with the resumed packet)
    input  logic                    flush_i,
    input  logic                    mispredict_i,
    input  elm_br_update_t          br_update_i,
    input  elm_pc_t                 br_end_pc_i,     // resolved instruction's last parcel
    input  logic                    rb_hit_i,
    input  elm_pc_t                 rb_pc_i,
    input  logic [NbrW-1:0]         rb_n_br_i,
    input  logic                    rb_t_br_i,
    output logic [GhistW-1:0]       restored_pos_o,  // after the resolved instruction
    // F3 correction of the F3 packet
    input  logic                    f3_fix_i,
    input  logic [GhistW-1:0]       f3_pos_i,        // F3 packet's history field
    input  elm_pc_t                 f3_pc_i,
    input  logic [NbrW-1:0]         f3_n_br_i,
    input  logic                    f3_t_br_i,
    input  logic [FetchParcels-1:0] f3_btb_br_i,     // its F1 prediction: BTB branches,
    input  logic                    f3_pred_taken_i, // ... taken instruction
    input  elm_parcel_idx_t         f3_pred_end_i,
    // Chased packet (queued from a capture slot without a lookup)
    input  logic                    chase_i,
    input  elm_pc_t                 chase_pc_i,
    input  logic [NbrW-1:0]         chase_n_br_i,
    input  logic                    chase_t_br_i,
    output logic [GhistW-1:0]       chase_pos_o,     // history field of the chased packet
    // F1 predicted packet
    input  logic                    f1_predict_i,
    input  elm_pc_t                 f1_pc_i,
    input  logic [NbrW-1:0]         f1_n_nt_i,       // forwarded to the next lookup
    input  logic                    f1_fwd_t_br_i,   // ... with this taken bit
    input  logic [NbrW-1:0]         f1_n_i,
    input  logic                    f1_t_br_i,
    // Checkpoint take (rename)
    input  elm_ckpt_take_t          ckpt_take_i,
    // Training at branch resolution (checkpoint br_update_i.ckpt)
    input  logic                    train_valid_i,
    input  elm_pc_t                 train_pc_i,      // address of the branch's last parcel
    input  logic                    train_taken_i
);

  if (Cfg.BranchPredictor != BpTage) begin : gen_chk_kind
    $fatal(1, "elm_tage: the configuration does not select the TAGE predictor");
  end
  if ((TageRecKeyW < 1) || (TageRecKeyW >= TagePosW)) begin : gen_chk_rec
    $fatal(1, "elm_tage: the record index must be narrower than the history position");
  end
  if ((TageStorageBits < 32 * 1024) || (TageStorageBits > 64 * 1024)) begin : gen_chk_budget
    $fatal(1, "elm_tage: table storage outside the specification's budget");
  end

  localparam int unsigned CkptIdxW = $clog2(Cfg.Checkpoints);

  // ---------------------------------------------------------------------------------------------
  // Reset sweep: every base row (the tagged rows and the record table at the low index bits)
  // ---------------------------------------------------------------------------------------------
  logic           init_q;
  tage_base_idx_t init_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q     <= 1'b1;
      init_idx_q <= '0;
    end else if (init_q) begin
      init_idx_q <= init_idx_q + TageBaseRowW'(1);
      if (init_idx_q == tage_base_idx_t'(TageBaseRows - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign busy_o = init_q;

  // ---------------------------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------------------------
  tage_hist_t lookup_hist;
  tage_path_t lookup_path;
  tage_pos_t  restored_pos;
  tage_pos_t  lookup_pos;
  tage_pos_t  head;
  tage_hist_t train_hist;
  tage_path_t train_path;

  elm_tage_hist #(
      .Cfg(Cfg)
  ) u_hist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .mispredict_i  (mispredict_i),
      .br_update_i   (br_update_i),
      .br_end_pc_i   (br_end_pc_i),
      .rb_hit_i      (rb_hit_i),
      .rb_pc_i       (rb_pc_i),
      .rb_n_br_i     (rb_n_br_i),
      .rb_t_br_i     (rb_t_br_i),
      .f3_fix_i      (f3_fix_i),
      .f3_pos_i      (f3_pos_i[TagePosW-1:0]),
      .f3_pc_i       (f3_pc_i),
      .f3_n_br_i     (f3_n_br_i),
      .f3_t_br_i     (f3_t_br_i),
      .chase_i       (chase_i),
      .chase_pc_i    (chase_pc_i),
      .chase_n_br_i  (chase_n_br_i),
      .chase_t_br_i  (chase_t_br_i),
      .head_o        (head),
      .f1_predict_i  (f1_predict_i),
      .f1_pc_i       (f1_pc_i),
      .f1_n_nt_i     (f1_n_nt_i),
      .f1_fwd_t_br_i (f1_fwd_t_br_i),
      .f1_n_i        (f1_n_i),
      .f1_t_br_i     (f1_t_br_i),
      .ckpt_take_i   (ckpt_take_i),
      .lookup_hist_o (lookup_hist),
      .lookup_path_o (lookup_path),
      .lookup_pos_o  (lookup_pos),
      .restored_pos_o(restored_pos),
      .train_hist_o  (train_hist),
      .train_path_o  (train_path)
  );

  // ---------------------------------------------------------------------------------------------
  // F0: rows and tags of the request. F1 registers: rows and tags of the components, history
  // position, alternate-use MSB; F2 registers: tags, position, alternate-use MSB, base row.
  // ---------------------------------------------------------------------------------------------
  tage_base_idx_t                  f0_base_idx;
  tage_row_idx_t  [TageTables-1:0] f0_idx;
  tage_tag_t      [TageTables-1:0] f0_tag;
  logic                            f1_rd_q;       // F1: the tagged components are read
  tage_row_idx_t  [TageTables-1:0] f1_idx_q;
  tage_tag_t      [TageTables-1:0] f1_tag_q;
  tage_pos_t                       f1_pos_q;
  logic                            f1_use_alt_q;
  tage_tag_t      [TageTables-1:0] f2_tag_q;
  tage_pos_t                       f2_pos_q;
  logic                            f2_use_alt_q;
  tage_base_row_t                  f2_base_q;
  logic                            use_alt;
  tage_base_row_t                  base_rdata;

  always_comb begin
    f0_base_idx = tage_base_index(lookup_pc_i[11:4]);
    for (int unsigned t = 0; t < TageTables; t++) begin
      f0_idx[t] = tage_index(t, lookup_pc_i[17:4], lookup_hist, lookup_path);
      f0_tag[t] = tage_tag(t, lookup_pc_i[19:11], lookup_hist);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_rd_q <= 1'b0;
    end else begin
      f1_rd_q <= lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      f1_idx_q     <= f0_idx;
      f1_tag_q     <= f0_tag;
      f1_pos_q     <= lookup_pos;
      f1_use_alt_q <= use_alt;
    end
    if (f1_rd_q) begin
      f2_tag_q     <= f1_tag_q;
      f2_pos_q     <= f1_pos_q;
      f2_use_alt_q <= f1_use_alt_q;
      f2_base_q    <= base_rdata;
    end
  end

  assign f1_pos_o = GhistW'(f1_pos_q);

  // ---------------------------------------------------------------------------------------------
  // Tables. Base table banked by parcel (read in F0, flops). Tagged components: one RAM each,
  // a row of FetchParcels entries, read in F1; the write port serves the update (one entry,
  // by the write mask) and the reset sweep (whole rows). The read ports serve the lookup only.
  // ---------------------------------------------------------------------------------------------
  elm_parcel_idx_t                                    upd_slot;
  logic                                               upd_base_we;
  tage_base_idx_t                                     upd_base_waddr;
  logic           [1:0]                               upd_base_wdata;
  logic           [TageTables-1:0]                    upd_we;
  tage_row_idx_t  [TageTables-1:0]                    upd_waddr;
  tage_entry_t    [TageTables-1:0]                    upd_wdata;
  tage_row_t      [TageTables-1:0]                    rdata;
  tage_entry_t                                        init_entry;
  logic           [FetchParcels-1:0]                  upd_mask;

  assign init_entry = '{tag: '0, ctr: TageCtrInit};
  assign upd_mask   = FetchParcels'(1) << upd_slot;

  for (genvar q = 0; q < FetchParcels; q++) begin : gen_bank
    logic base_we;

    assign base_we = upd_base_we && (upd_slot == elm_parcel_idx_t'(q));

    elm_ram_1r1w #(
        .Depth(TageBaseRows),
        .Width(2)
    ) u_base_ram (
        .clk_i  (clk_i),
        .we_i   (init_q || base_we),
        .waddr_i(init_q ? init_idx_q : upd_base_waddr),
        .wdata_i(init_q ? TageBaseInit : upd_base_wdata),
        .re_i   (lookup_valid_i),
        .raddr_i(f0_base_idx),
        .rdata_o(base_rdata[q])
    );
  end

  for (genvar t = 0; t < TageTables; t++) begin : gen_table
    elm_ram_1r1w #(
        .Depth(TageRows),
        .Width($bits(tage_row_t)),
        .MaskW(FetchParcels)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (init_q || upd_we[t]),
        .waddr_i(init_q ? init_idx_q[TageRowW-1:0] : upd_waddr[t]),
        .wdata_i(init_q ? {FetchParcels{init_entry}} : {FetchParcels{upd_wdata[t]}}),
        .wmask_i(init_q ? '1 : upd_mask),
        .re_i   (f1_rd_q),
        .raddr_i(f1_idx_q[t]),
        .rdata_o(rdata[t])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // F1: base directions. F2: final directions and the prediction record per parcel.
  // ---------------------------------------------------------------------------------------------
  tage_pkt_rec_t           f2_rec;
  logic [FetchParcels-1:0] unused_ch;  // direction and weakness of the provider: in the record

  always_comb begin
    for (int unsigned q = 0; q < FetchParcels; q++) begin
      base_taken_o[q]   = base_rdata[q][1];
      base_weak_nt_o[q] = (base_rdata[q] == 2'd1);
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < FetchParcels; q++) begin
      logic         [TageTables-1:0]               hit;
      logic         [TageTables-1:0][TageCtrW-1:0] ctr;
      tage_choice_t                                ch;
      for (int unsigned t = 0; t < TageTables; t++) begin
        hit[t] = (rdata[t][q].tag == f2_tag_q[t]);
        ctr[t] = rdata[t][q].ctr;
      end
      ch                  = tage_choose(hit, ctr, f2_base_q[q][1], f2_use_alt_q);
      pred_taken_o[q]     = ch.final_dir;
      pred_weak_nt_o[q]   = !ch.final_dir && (ch.hit ? ch.prov_weak : (f2_base_q[q] == 2'd1));
      f2_rec[q].hit       = ch.hit;
      f2_rec[q].prov      = ch.prov;
      f2_rec[q].ctr       = ch.hit ? ch.prov_ctr : TageCtrW'(f2_base_q[q]);
      f2_rec[q].alt_dir   = ch.alt_dir;
      f2_rec[q].final_dir = ch.final_dir;
      unused_ch[q]        = ch.prov_dir;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Prediction records: written at F2 of an F1 predicted packet, invalidated for a resumed or
  // a chased packet and for an F3 correction of a packet that F1 gave no history bit, copied
  // at the checkpoint take
  // ---------------------------------------------------------------------------------------------
  logic [FetchParcels-1:0] f3_f1_region;  // parcels up to the F1 packet's taken instruction
  logic                    f3_f1_nobits;  // F1 gave the F3 packet no history bit
  logic                    rec_inval;
  logic [TageRecKeyW-1:0]  rec_inval_key;
  logic                    f2_wr_q;       // F2: the record of the F1 predicted packet is written
  logic                    take;
  logic                    train_rec_valid;
  tage_rec_t               train_rec;

  assign f3_f1_region = f3_pred_taken_i ?
      (elm_fe_below(f3_pred_end_i) | (FetchParcels'(1) << f3_pred_end_i)) : '1;
  assign f3_f1_nobits = ((f3_btb_br_i & f3_f1_region) == '0);
  assign rec_inval     = (mispredict_i && rb_hit_i) || (f3_fix_i && f3_f1_nobits) || chase_i;
  assign rec_inval_key = mispredict_i ? restored_pos[TageRecKeyW-1:0] :
      chase_i ? head[TageRecKeyW-1:0] : f3_pos_i[TageRecKeyW-1:0];
  assign take          = ckpt_take_i.valid && !flush_i && !mispredict_i;

  // A packet that an F3 correction drops in its F1 cycle writes no record: the correction may
  // have invalidated the entry of its position in that cycle. An invalidation in its F2 cycle
  // takes the write port (the packet is dropped by it).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_wr_q <= 1'b0;
    end else begin
      f2_wr_q <= f1_predict_i && !f3_fix_i;
    end
  end

  // Record table: one write (sweep, invalidation before the F2 write), one read (take); an
  // entry holds the position bits above its index, so that a record replaced by a packet
  // TageRecEntries positions younger is not taken for the branch's.
  typedef logic [TageRecKeyW-1:0] rec_key_t;

  logic            rec_we;
  rec_key_t        rec_waddr;
  tage_rec_entry_t rec_wdata;
  tage_rec_entry_t rec_rdata;
  tage_pos_t       take_pos;

  assign take_pos = ckpt_take_i.fe_state.ghist[TagePosW-1:0];

  always_comb begin
    rec_we    = init_q || rec_inval || f2_wr_q;
    rec_waddr = f2_pos_q[TageRecKeyW-1:0];
    rec_wdata = '{valid: 1'b1, pos_hi: f2_pos_q[TagePosW-1:TageRecKeyW], rec: f2_rec};
    if (init_q) begin
      rec_waddr = init_idx_q[TageRecKeyW-1:0];
      rec_wdata = '0;
    end else if (rec_inval) begin
      rec_waddr = rec_inval_key;
      rec_wdata = '0;
    end
  end

  elm_ram_1r1w #(
      .Depth(TageRecEntries),
      .Width($bits(tage_rec_entry_t))
  ) u_rec_ram (
      .clk_i  (clk_i),
      .we_i   (rec_we),
      .waddr_i(rec_waddr),
      .wdata_i(rec_wdata),
      .re_i   (take),
      .raddr_i(take_pos[TageRecKeyW-1:0]),
      .rdata_o(rec_rdata)
  );

  // Checkpoint copies, written the cycle after the take
  logic                                       take_q;
  logic          [CkptIdxW-1:0]               take_ckpt_q;
  logic          [TagePosW-TageRecKeyW-1:0]   take_hi_q;
  logic          [Cfg.Checkpoints-1:0]        ck_valid_q;
  tage_pkt_rec_t [Cfg.Checkpoints-1:0]        ck_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q     <= 1'b0;
      ck_valid_q <= '0;
    end else begin
      take_q <= take;
      if (take_q) begin
        ck_valid_q[take_ckpt_q] <= rec_rdata.valid && (rec_rdata.pos_hi == take_hi_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      take_ckpt_q <= ckpt_take_i.ckpt[CkptIdxW-1:0];
      take_hi_q   <= take_pos[TagePosW-1:TageRecKeyW];
    end
    if (take_q) begin
      ck_rec_q[take_ckpt_q] <= rec_rdata.rec;
    end
  end

  assign train_rec_valid = ck_valid_q[br_update_i.ckpt[CkptIdxW-1:0]];
  assign train_rec       = ck_rec_q[br_update_i.ckpt[CkptIdxW-1:0]][train_pc_i[3:1]];

  // ---------------------------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------------------------
  elm_tage_update u_update (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (init_q),
      .train_valid_i(train_valid_i),
      .train_pc_i   (train_pc_i),
      .train_taken_i(train_taken_i),
      .train_hist_i (train_hist),
      .train_path_i (train_path),
      .rec_valid_i  (train_rec_valid),
      .rec_i        (train_rec),
      .slot_o       (upd_slot),
      .base_we_o    (upd_base_we),
      .base_waddr_o (upd_base_waddr),
      .base_wdata_o (upd_base_wdata),
      .we_o         (upd_we),
      .waddr_o      (upd_waddr),
      .wdata_o      (upd_wdata),
      .use_alt_o    (use_alt)
  );

  assign restored_pos_o = GhistW'(restored_pos);
  assign chase_pos_o    = GhistW'(head);

  // Only the packet bits of the request address are used; the F3 history field holds only a
  // ring position (its upper bits are zero).
  logic unused_bits;

  assign unused_bits = ^lookup_pc_i ^ ^f3_pos_i ^ ^unused_ch;

`ifndef SYNTHESIS
  a_no_train_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_q |-> !train_valid_i)
  else $error("elm_tage: training during the reset sweep");

  a_no_lookup_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_q |-> !lookup_valid_i)
  else $error("elm_tage: lookup during the reset sweep");

  // The checkpoint copy of a record is written the cycle after the take: the branch cannot
  // resolve in that cycle.
  a_no_train_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (take_q && train_valid_i) |-> (br_update_i.ckpt[CkptIdxW-1:0] != take_ckpt_q))
  else $error("elm_tage: branch resolved in the cycle after its checkpoint take");

  a_rec_write_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_q |-> !f1_predict_i)
  else $error("elm_tage: F1 prediction during the reset sweep");

  a_upd_mask_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(upd_mask))
  else $error("elm_tage: update write mask not one-hot");

  // The training branch's checkpoint belongs to the resolving instruction.
  a_train_is_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_valid_i |-> (br_update_i.valid && (br_update_i.cf == CfBranch)))
  else $error("elm_tage: training without a conditional-branch resolution");
`endif

endmodule
