// elm_tage: TAGE direction predictor of the front end (configurations with BranchPredictor ==
// BpTage), a drop-in alternative to elm_gshare: a base table of two-bit counters and four
// tagged components, rows of one entry per parcel (sizes in elm_tage_pkg).
// Lookup: F0 computes the rows and tags from the request address and the speculative history
// (elm_tage_hist) and reads every table; F1 gives the base direction per parcel (the only
// table data in the next-fetch address path, as gshare's) and the final TAGE direction per
// parcel (tag compares, provider, alternate), which the front end checks in F3.
// The front end carries the packet's history position (f1_pos_o) in its history field; the
// history follows the front end's flush, mispredict, F3-correction and F1 updates.
// Training: resolved conditional branches enter the update queue of elm_tage_update, which
// reads the tables in cycles without a lookup and writes them two cycles later.
// After reset every row is written, one per cycle (busy_o); busy_o is also raised while the
// update queue is nearly full: the front end requests no fetch then.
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
    output logic                    busy_o,          // no fetch request: sweep or queue
    // Lookup (F0 index, F1 result)
    input  logic                    lookup_valid_i,
    input  elm_pc_t                 lookup_pc_i,
    output logic [FetchParcels-1:0] base_taken_o,    // F1: base counter MSB per parcel
    output logic [FetchParcels-1:0] base_weak_nt_o,  // F1: base counter weakly not taken
    output logic [FetchParcels-1:0] pred_taken_o,    // F1: final direction per parcel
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
    // F1 predicted packet
    input  logic                    f1_predict_i,
    input  elm_pc_t                 f1_pc_i,
    input  logic [NbrW-1:0]         f1_n_nt_i,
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
  if ((TageStorageBits < 32 * 1024) || (TageStorageBits > 64 * 1024)) begin : gen_chk_budget
    $fatal(1, "elm_tage: table storage outside the specification's budget");
  end

  localparam int unsigned BaseRowBits = FetchParcels * 2;
  localparam int unsigned RowBits = $bits(tage_row_t);

  // ---------------------------------------------------------------------------------------------
  // Reset sweep: every base row (the tagged rows at the low index bits)
  // ---------------------------------------------------------------------------------------------
  logic           init_q;
  tage_base_idx_t init_idx_q;
  logic           uq_busy;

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

  assign busy_o = init_q || uq_busy;

  // ---------------------------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------------------------
  tage_hist_t lookup_hist;
  tage_path_t lookup_path;
  tage_pos_t  restored_pos;
  tage_pos_t  lookup_pos;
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
      .f1_predict_i  (f1_predict_i),
      .f1_pc_i       (f1_pc_i),
      .f1_n_nt_i     (f1_n_nt_i),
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
  // F0: rows and tags of the request; F1 registers
  // ---------------------------------------------------------------------------------------------
  tage_base_idx_t                  f0_base_idx;
  tage_row_idx_t  [TageTables-1:0] f0_idx;
  tage_tag_t      [TageTables-1:0] f0_tag;
  tage_tag_t      [TageTables-1:0] f1_tag_q;
  tage_pos_t                       f1_pos_q;

  always_comb begin
    f0_base_idx = tage_base_index(lookup_pc_i[11:4]);
    for (int unsigned t = 0; t < TageTables; t++) begin
      f0_idx[t] = tage_index(t, lookup_pc_i[17:4], lookup_hist, lookup_path);
      f0_tag[t] = tage_tag(t, lookup_pc_i[19:11], lookup_hist);
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      f1_tag_q <= f0_tag;
      f1_pos_q <= lookup_pos;
    end
  end

  assign f1_pos_o = GhistW'(f1_pos_q);

  // ---------------------------------------------------------------------------------------------
  // Tables: one read port shared by the F0 lookup and the update read (U0), one write port
  // for the update write (U1) and the reset sweep
  // ---------------------------------------------------------------------------------------------
  logic                            upd_rd;
  tage_base_idx_t                  upd_base_idx;
  tage_row_idx_t  [TageTables-1:0] upd_idx;
  logic                            upd_base_we;
  tage_base_idx_t                  upd_base_waddr;
  tage_base_row_t                  upd_base_wdata;
  logic           [TageTables-1:0] upd_we;
  tage_row_idx_t  [TageTables-1:0] upd_waddr;
  tage_row_t      [TageTables-1:0] upd_wdata;
  tage_base_row_t                  base_rdata;
  tage_row_t      [TageTables-1:0] rdata;
  tage_base_row_t                  base_init_row;
  tage_row_t                       init_row;
  logic                            use_alt;

  always_comb begin
    for (int unsigned q = 0; q < FetchParcels; q++) begin
      base_init_row[q] = TageBaseInit;
      init_row[q]      = '{tag: '0, ctr: TageCtrInit};
    end
  end

  elm_ram_1r1w #(
      .Depth(TageBaseRows),
      .Width(BaseRowBits)
  ) u_base_ram (
      .clk_i  (clk_i),
      .we_i   (init_q || upd_base_we),
      .waddr_i(init_q ? init_idx_q : upd_base_waddr),
      .wdata_i(init_q ? base_init_row : upd_base_wdata),
      .re_i   (lookup_valid_i || upd_rd),
      .raddr_i(lookup_valid_i ? f0_base_idx : upd_base_idx),
      .rdata_o(base_rdata)
  );

  for (genvar t = 0; t < TageTables; t++) begin : gen_table
    elm_ram_1r1w #(
        .Depth(TageRows),
        .Width(RowBits)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (init_q || upd_we[t]),
        .waddr_i(init_q ? init_idx_q[TageRowW-1:0] : upd_waddr[t]),
        .wdata_i(init_q ? init_row : upd_wdata[t]),
        .re_i   (lookup_valid_i || upd_rd),
        .raddr_i(lookup_valid_i ? f0_idx[t] : upd_idx[t]),
        .rdata_o(rdata[t])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // F1: base and final directions per parcel
  // ---------------------------------------------------------------------------------------------
  logic [FetchParcels-1:0] unused_ch;  // only the final direction of the choice is used here

  always_comb begin
    for (int unsigned q = 0; q < FetchParcels; q++) begin
      logic         [TageTables-1:0]               hit;
      logic         [TageTables-1:0][TageCtrW-1:0] ctr;
      tage_choice_t                                ch;
      for (int unsigned t = 0; t < TageTables; t++) begin
        hit[t] = (rdata[t][q].tag == f1_tag_q[t]);
        ctr[t] = rdata[t][q].ctr;
      end
      ch                = tage_choose(hit, ctr, base_rdata[q][1], use_alt);
      base_taken_o[q]   = base_rdata[q][1];
      base_weak_nt_o[q] = (base_rdata[q] == 2'd1);
      pred_taken_o[q]   = ch.final_dir;
      unused_ch[q]      = ^ch;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------------------------
  elm_tage_update u_update (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (init_q),
      .busy_o       (uq_busy),
      .train_valid_i(train_valid_i),
      .train_pc_i   (train_pc_i),
      .train_taken_i(train_taken_i),
      .train_hist_i (train_hist),
      .train_path_i (train_path),
      .lookup_i     (lookup_valid_i),
      .rd_valid_o   (upd_rd),
      .rd_base_idx_o(upd_base_idx),
      .rd_idx_o     (upd_idx),
      .base_row_i   (base_rdata),
      .row_i        (rdata),
      .base_we_o    (upd_base_we),
      .base_waddr_o (upd_base_waddr),
      .base_wdata_o (upd_base_wdata),
      .we_o         (upd_we),
      .waddr_o      (upd_waddr),
      .wdata_o      (upd_wdata),
      .use_alt_o    (use_alt)
  );

  assign restored_pos_o = GhistW'(restored_pos);

  // Only the packet bits of the request address are used; the F3 history field holds only a
  // ring position (its upper bits are zero).
  logic unused_bits;

  assign unused_bits = ^unused_ch ^ ^lookup_pc_i ^ ^f3_pos_i;

`ifndef SYNTHESIS
  a_no_train_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_q |-> !train_valid_i)
  else $error("elm_tage: training during the reset sweep");

  a_no_lookup_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_q |-> !lookup_valid_i)
  else $error("elm_tage: lookup during the reset sweep");
`endif

endmodule
