// elm_resume_buf: resume buffer of Cfg.ResumeBufEntries entries. Each entry holds one packet,
// already scanned by F3: the fall-through of a predicted-taken conditional branch (the rest of
// the branch's own packet, or the packet fetched in the bubble cycle when the branch ends its
// packet), or the target packet of a weakly not-taken conditional branch, fetched in an idle
// fetch cycle or copied from a packet captured from the fetch stream (target entry,
// alloc_tgt_i, with the target address; cap_fill_i is the second fill port).
// Life of an entry: allocated in F1 (with the redirect, or with the not-taken branch's
// packet), filled in F3 (from the branch's packet or the bubble or target packet), marked when
// its branch leaves F3, bound to the branch's checkpoint by ckpt_take. When that checkpoint
// resolves mispredicted in the entry's direction (not taken for a fall-through entry; taken to
// the entry's address for a target entry) and the entry is filled, hit_o presents it in the
// same cycle (the caller writes the packet into the fetch queue and restarts fetch behind it);
// rs_hit_o and rs_pc_o select the restart address with fewer gates (see the port comment).
// Any other resolution of the checkpoint, a kill of the checkpoint (a mispredict of an older
// one, tracked here from the checkpoint order of ckpt_take), a mispredict while unbound, a
// commit flush, or an F3 correction before the branch left F3 frees the entry. An entry whose
// fill is still in flight is reused only after the fill or an I-cache flush.
module elm_resume_buf
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Allocation (F1)
    output logic                  alloc_ok_o,     // an entry is free
    output logic [RbIdxW-1:0]     alloc_idx_o,
    input  logic                  alloc_i,        // take alloc_idx_o
    input  logic                  alloc_tgt_i,    // ... as a target entry
    input  elm_pc_t               alloc_tgt_pc_i, // its target address
    // Fill with the scanned bubble packet (F3)
    input  logic                  fill_i,
    input  logic [RbIdxW-1:0]     fill_idx_i,
    input  elm_rb_data_t          fill_data_i,
    // Fill of a target entry from a captured packet (never the entry of fill_i)
    input  logic                  cap_fill_i,
    input  logic [RbIdxW-1:0]     cap_idx_i,
    input  elm_rb_data_t          cap_data_i,
    // The branch owning an entry left F3
    input  logic                  pass_i,
    input  logic [RbIdxW-1:0]     pass_idx_i,
    // F3 correction (cycle after the F3 redirect): frees entries whose branch is still in F1-F3
    input  logic                  fe_kill_i,
    input  logic                  ic_flush_i,     // every bubble request in flight is dropped
    // Checkpoints, branch resolution and flush
    input  elm_ckpt_take_t        ckpt_take_i,
    input  elm_br_update_t        br_update_i,
    input  elm_flush_t            flush_i,
    // Resume (same cycle as br_update_i)
    output logic                  hit_o,
    output elm_rb_data_t          hit_data_o,
    // Restart select for the fetch address: an entry of the resolving checkpoint, filled, in
    // the resolved direction (the target compare of a target entry left out), and the address
    // behind its packet
    output logic                  rs_hit_o,
    output elm_pc_t               rs_pc_o
);

  localparam int unsigned Entries = Cfg.ResumeBufEntries;
  localparam int unsigned Ckpts = Cfg.Checkpoints;

  if ((Entries < 1) || (Entries > (1 << RbIdxW))) begin : gen_chk_entries
    $fatal(1, "elm_resume_buf: ResumeBufEntries must be between 1 and 2^RbIdxW");
  end
  if ((Ckpts < 2) || (Ckpts > MaxCheckpoints)) begin : gen_chk_ckpts
    $fatal(1, "elm_resume_buf: Checkpoints out of range");
  end

  localparam int unsigned CkptIdxW = $clog2(Ckpts);
  localparam int unsigned EntIdxW = (Entries > 1) ? $clog2(Entries) : 1;

  typedef logic [Ckpts-1:0] ckpt_mask_t;

  // ---------------------------------------------------------------------------------------------
  // Checkpoint order: live checkpoints and, per checkpoint, the older ones live at its take
  // ---------------------------------------------------------------------------------------------
  logic                   br_resolve;
  logic                   br_mispredict;
  logic                   take;
  ckpt_mask_t             live_q;
  ckpt_mask_t [Ckpts-1:0] older_q;
  ckpt_mask_t             resolved;  // freed this cycle by a correct prediction
  ckpt_mask_t             killed;    // killed this cycle by a mispredict

  assign br_resolve    = br_update_i.valid && !br_update_i.mispredict && !flush_i.valid;
  assign br_mispredict = br_update_i.valid && br_update_i.mispredict && !flush_i.valid;
  // A checkpoint taken in the cycle of a mispredict or flush belongs to a killed branch.
  assign take          = ckpt_take_i.valid && !br_mispredict && !flush_i.valid;

  always_comb begin
    resolved = '0;
    killed   = '0;
    if (br_resolve) begin
      resolved[br_update_i.ckpt[CkptIdxW-1:0]] = 1'b1;
    end
    if (br_mispredict) begin
      killed[br_update_i.ckpt[CkptIdxW-1:0]] = 1'b1;
      for (int unsigned c = 0; c < Ckpts; c++) begin
        if (older_q[c][br_update_i.ckpt[CkptIdxW-1:0]]) begin
          killed[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      older_q <= '0;
    end else if (flush_i.valid) begin
      live_q  <= '0;
      older_q <= '0;
    end else begin
      live_q <= live_q & ~resolved & ~killed;
      for (int unsigned c = 0; c < Ckpts; c++) begin
        older_q[c] <= older_q[c] & ~resolved;
      end
      if (take) begin
        live_q[ckpt_take_i.ckpt[CkptIdxW-1:0]]  <= 1'b1;
        older_q[ckpt_take_i.ckpt[CkptIdxW-1:0]] <= live_q & ~resolved;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------------------------
  logic [Entries-1:0] alloc_q;      // owned by a branch
  logic [Entries-1:0] pending_q;    // bubble request in flight
  logic [Entries-1:0] filled_q;
  logic [Entries-1:0] passed_q;     // the branch left F3
  logic [Entries-1:0] bound_q;      // bound to checkpoint ckpt_q
  elm_ckpt_t [Entries-1:0] ckpt_q;
  logic [Entries-1:0] tgt_q;        // target entry (else fall-through entry)
  elm_pc_t [Entries-1:0] tgt_pc_q;
  elm_rb_data_t [Entries-1:0] entry_data;

  // Allocation: the lowest entry that is neither owned nor waiting for its bubble.
  always_comb begin
    alloc_ok_o  = 1'b0;
    alloc_idx_o = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!alloc_q[e] && !pending_q[e]) begin
        alloc_ok_o  = 1'b1;
        alloc_idx_o = RbIdxW'(e);
      end
    end
  end

  // Entry bound to the resolving checkpoint
  logic [Entries-1:0] br_match;
  logic               resume_nt;  // fall-through entries resume a branch found not taken
  logic               resume_t;   // target entries resume a branch found taken

  assign resume_nt = br_mispredict && !br_update_i.taken && (br_update_i.cf == CfBranch);
  assign resume_t  = br_mispredict && br_update_i.taken && (br_update_i.cf == CfBranch);

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      br_match[e] = alloc_q[e] && bound_q[e] && (ckpt_q[e] == br_update_i.ckpt);
    end
  end

  // The match is one-hot (SVA below): the selects are AND-OR, not a priority chain.
  logic [Entries-1:0] dir_ok;   // the entry resumes the resolved direction
  logic [Entries-1:0] hit_vec;

  always_comb begin
    hit_data_o = '0;
    rs_pc_o    = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      dir_ok[e]  = tgt_q[e] ? resume_t : resume_nt;
      hit_vec[e] = br_match[e] && filled_q[e] && dir_ok[e] &&
          (!tgt_q[e] || (br_update_i.target == tgt_pc_q[e]));
      hit_data_o = hit_data_o | ({$bits(elm_rb_data_t){br_match[e]}} & entry_data[e]);
      rs_pc_o    = rs_pc_o | ({PcW{br_match[e]}} & entry_data[e].next_pc);
    end
  end

  assign hit_o    = |hit_vec;
  assign rs_hit_o = |(br_match & filled_q & dir_ok);

  // Fill of each entry by either port
  logic [Entries-1:0] fill_vec;
  logic [Entries-1:0] cap_vec;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      fill_vec[e] = fill_i && (fill_idx_i == RbIdxW'(e));
      cap_vec[e]  = cap_fill_i && (cap_idx_i == RbIdxW'(e));
    end
  end

  // Entries freed this cycle
  logic [Entries-1:0] free;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      free[e] = flush_i.valid ||
          (br_update_i.valid && br_match[e]) ||
          (br_mispredict && (!bound_q[e] || killed[ckpt_q[e][CkptIdxW-1:0]])) ||
          (fe_kill_i && !passed_q[e] && !bound_q[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q   <= '0;
      pending_q <= '0;
      filled_q  <= '0;
      passed_q  <= '0;
      bound_q   <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (ic_flush_i || fill_vec[e] || cap_vec[e]) begin
          pending_q[e] <= 1'b0;
        end
        if (free[e]) begin
          alloc_q[e]  <= 1'b0;
          filled_q[e] <= 1'b0;
          passed_q[e] <= 1'b0;
          bound_q[e]  <= 1'b0;
        end else begin
          if ((fill_vec[e] || cap_vec[e]) && alloc_q[e]) begin
            filled_q[e] <= 1'b1;
          end
          if (pass_i && (pass_idx_i == RbIdxW'(e))) begin
            passed_q[e] <= 1'b1;
          end
          if (take && ckpt_take_i.rb_valid && (ckpt_take_i.rb_idx == RbIdxW'(e))) begin
            bound_q[e] <= 1'b1;
          end
        end
        if (alloc_i && (alloc_idx_o == RbIdxW'(e))) begin
          alloc_q[e]   <= 1'b1;
          pending_q[e] <= 1'b1;
          filled_q[e]  <= 1'b0;
          passed_q[e]  <= 1'b0;
          bound_q[e]   <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (take && ckpt_take_i.rb_valid && (ckpt_take_i.rb_idx == RbIdxW'(e))) begin
        ckpt_q[e] <= ckpt_take_i.ckpt;
      end
      if (alloc_i && (alloc_idx_o == RbIdxW'(e))) begin
        tgt_q[e]    <= alloc_tgt_i;
        tgt_pc_q[e] <= alloc_tgt_pc_i;
      end
    end
  end

  // Entry data: one register per entry (a register file of flops; written as separate
  // registers so that synthesis does not take the array for a RAM).
  for (genvar e = 0; e < Entries; e++) begin : gen_data
    elm_rb_data_t data_e_q;

    always_ff @(posedge clk_i) begin
      if (fill_vec[e]) begin
        data_e_q <= fill_data_i;
      end else if (cap_vec[e]) begin
        data_e_q <= cap_data_i;
      end
    end

    assign entry_data[e] = data_e_q;
  end

  // Only the checkpoint, resume-buffer and resolution fields of the inputs are used here.
  logic unused_bits;

  assign unused_bits = ^ckpt_take_i.fe_state ^ ^br_update_i.rob_idx ^ ^br_update_i.pc ^
      br_update_i.is_rvc ^ ^flush_i.pc;

`ifndef SYNTHESIS
  // The checkpoint masks are indexed by the low tag bits: a tag must name a checkpoint.
  a_ckpt_take_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ckpt_take_i.valid |-> (32'(ckpt_take_i.ckpt) < Ckpts))
  else $error("elm_resume_buf: checkpoint tag of ckpt_take not below Checkpoints");

  a_br_update_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      br_update_i.valid |-> (32'(br_update_i.ckpt) < Ckpts))
  else $error("elm_resume_buf: checkpoint tag of br_update not below Checkpoints");

  // At most one entry per checkpoint.
  for (genvar a = 0; a < Entries; a++) begin : gen_sva_a
    for (genvar b = a + 1; b < Entries; b++) begin : gen_sva_b
      a_unique_ckpt :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(bound_q[a] && bound_q[b] && (ckpt_q[a] == ckpt_q[b])))
      else $error("elm_resume_buf: two entries bound to one checkpoint");
    end
  end

  a_bind_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && ckpt_take_i.rb_valid |-> alloc_q[ckpt_take_i.rb_idx[EntIdxW-1:0]] &&
      !bound_q[ckpt_take_i.rb_idx[EntIdxW-1:0]])
  else $error("elm_resume_buf: binding of an entry that is not owned or already bound");

  a_fill_ports :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fill_vec & cap_vec) == '0)
  else $error("elm_resume_buf: both fill ports write one entry");

  a_cap_fill_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_fill_i |-> tgt_q[cap_idx_i[EntIdxW-1:0]])
  else $error("elm_resume_buf: capture fill of a fall-through entry");

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_ok_o)
  else $error("elm_resume_buf: allocation without a free entry");

  a_rs_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_o |-> rs_hit_o)
  else $error("elm_resume_buf: hit without the restart select");

  a_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(br_match))
  else $error("elm_resume_buf: several entries match the resolving checkpoint");
`endif

endmodule
