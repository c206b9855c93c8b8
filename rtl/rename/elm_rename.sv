// elm_rename: register rename (D1) and dispatch (D2) of up to Cfg.DecodeWidth uops a cycle.
// D1 renames the uops of the D0/D1 register: map-table reads with intra-group dependences,
// free-list pops, busy bits set for the new registers, at most one checkpoint (the first
// needs_ckpt uop; a second waits a cycle), result into the D1/D2 register. D2 (elm_rename_d2)
// dispatches the whole D1/D2 group to the ROB, the issue queues and the load/store queues
// when all have room, with the registered busy bits of its sources.
// Latency: a group renamed in cycle t dispatches in t+1 at the earliest.
// Handshakes: dec_valid_i/dec_ready_o take the decode group when its last uop renames;
// dispatch has no ready: the free counts are checked before the dis_*_valid_o pulses.
// Stalls (D1): D1/D2 occupied and not dispatching; fewer free registers of a class than the
// uops of the cut need; the next uop needs a checkpoint and none is free.
// Kill: a mispredict restores the checkpoint in one cycle and empties D1 and D2 (all of
// them are younger than any executing branch); a correct resolution clears its bit from
// the masks held here. A commit flush copies the committed maps, returns the free-list heads
// to the committed heads, frees all checkpoints and clears the busy bits. Flush wins.
// Retirement writes the committed maps and pushes each old_pdst onto its free list.
module elm_rename
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg     = ElmCfgApplication,
    parameter int unsigned NumWb   = elm_int_wb_ports(Cfg),
    parameter int unsigned NumFpWb = elm_fp_wb_ports(Cfg)
) (
    // Clock and reset
    input  logic                                  clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Decode (D1 input)
    input  logic          [Cfg.DecodeWidth-1:0]   dec_valid_i,
    input  elm_uop_t      [Cfg.DecodeWidth-1:0]   dec_uop_i,
    input  elm_fe_state_t [Cfg.DecodeWidth-1:0]   dec_fe_state_i,
    output logic                                  dec_ready_o,
    // Front-end state of each checkpoint taken
    output elm_ckpt_take_t                        ckpt_take_o,
    // Dispatch (D2): one uop bus, one valid mask per destination
    output elm_uop_t      [Cfg.DecodeWidth-1:0]   dis_uop_o,
    output logic          [Cfg.DecodeWidth-1:0]   dis_rob_valid_o,   // every dispatched uop
    output logic          [Cfg.DecodeWidth-1:0]   dis_int_valid_o,   // integer issue queue
    output logic          [Cfg.DecodeWidth-1:0]   dis_mem_valid_o,   // memory issue queue + LSQ
    output logic          [Cfg.DecodeWidth-1:0]   dis_fp_valid_o,    // FP issue queue
    output logic                                  stall_rob_o,       // D2 waits for the ROB
    output logic                                  stall_iq_o,        // D2 waits for an IQ
    // Free resources seen by dispatch
    input  elm_rob_idx_t                          rob_tail_i,
    input  logic          [RobIdxW:0]             rob_free_i,
    input  logic          [IqCntW-1:0]            int_iq_free_i,
    input  logic          [IqCntW-1:0]            mem_iq_free_i,
    input  logic          [IqCntW-1:0]            fp_iq_free_i,
    input  elm_ldq_idx_t                          ldq_tail_i,
    input  logic          [LdqIdxW:0]             ldq_free_i,
    input  elm_stq_idx_t                          stq_tail_i,
    input  logic          [StqIdxW:0]             stq_free_i,
    // Busy table: integer wakeups and cancels of this cycle
    input  elm_wakeup_t   [NumWb-1:0]             wakeup_i,
    input  elm_wakeup_t   [NumWb-1:0]             cancel_i,
    // Busy table: FP wakeups of this cycle and withdrawn FP load wakeups
    input  elm_wakeup_t   [NumFpWb-1:0]           fp_wakeup_i,
    input  elm_wakeup_t   [NumFpWb-1:0]           fp_cancel_i,
    // Branch resolution, retirement and commit flush
    // Only the checkpoint fields of a branch update, the register fields of a retirement and
    // the valid bit of a flush are used by rename.
    /* verilator lint_off UNUSEDSIGNAL */
    input  elm_br_update_t                        br_update_i,
    input  elm_retire_t   [Cfg.CommitWidth-1:0]   retire_i,
    input  elm_flush_t                            flush_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Width = Cfg.DecodeWidth;
  localparam int unsigned NumRetire = Cfg.CommitWidth;
  localparam int unsigned NumCkpt = Cfg.Checkpoints;
  localparam int unsigned ArchRegs = 32;
  localparam int unsigned IntFreeEntries = Cfg.IntPhysRegs - ArchRegs;
  localparam int unsigned FpFreeEntries = Cfg.FpPhysRegs - ArchRegs;
  localparam int unsigned SlotW = (Width > 1) ? $clog2(Width) : 1;
  localparam int unsigned PopCntW = $clog2(Width + 1);
  localparam int unsigned IntCntW = $clog2(IntFreeEntries + 1);
  localparam int unsigned FpCntW = $clog2(FpFreeEntries + 1);
  localparam int unsigned CkptIdxW = (NumCkpt > 1) ? $clog2(NumCkpt) : 1;

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_rename: configuration does not fit the elm_pkg widths");
  end
  if ((Cfg.IntIqEntries > 63) || (Cfg.MemIqEntries > 63) || (Cfg.FpIqEntries > 63)) begin
    : gen_chk_iq
    $fatal(1, "elm_rename: issue-queue free counts are 6 bits wide");
  end

  // -----------------------------------------------------------------------------------------
  // Kill conditions
  // -----------------------------------------------------------------------------------------
  logic flush;
  logic mispredict;
  logic resolve;
  logic kill;

  assign flush = flush_i.valid;
  assign mispredict = br_update_i.valid && br_update_i.mispredict && !flush;
  assign resolve = br_update_i.valid && !br_update_i.mispredict && !flush;
  assign kill = flush || mispredict;

  // -----------------------------------------------------------------------------------------
  // Checkpoints
  // -----------------------------------------------------------------------------------------
  logic                ckpt_avail;
  logic [CkptIdxW-1:0] ckpt_free_idx;
  logic                ckpt_take;
  elm_br_mask_t        active_mask;

  elm_rename_ckpt #(
      .NumCkpt(NumCkpt)
  ) u_ckpt (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .avail_o         (ckpt_avail),
      .free_idx_o      (ckpt_free_idx),
      .take_i          (ckpt_take),
      .active_o        (active_mask),
      .upd_valid_i     (br_update_i.valid && !flush),
      .upd_mispredict_i(br_update_i.mispredict),
      .upd_ckpt_i      (br_update_i.ckpt[CkptIdxW-1:0]),
      .flush_i         (flush)
  );

  // -----------------------------------------------------------------------------------------
  // D1: group selection
  // -----------------------------------------------------------------------------------------
  logic          [SlotW-1:0] start_q;  // first uop of the decode group not yet renamed
  logic          [Width-1:0] grp_valid;
  elm_uop_t      [Width-1:0] grp_uop;
  elm_fe_state_t [Width-1:0] grp_fe_state;
  logic          [Width-1:0] sel;
  logic                      ckpt_in_grp;
  logic          [SlotW-1:0] ckpt_slot;
  logic          [Width-1:0] ckpt_incl;
  logic                      rest_done;
  logic          [SlotW-1:0] next_start;

  elm_rename_group #(
      .Width(Width)
  ) u_group (
      .dec_valid_i   (dec_valid_i),
      .dec_uop_i     (dec_uop_i),
      .dec_fe_state_i(dec_fe_state_i),
      .start_i       (start_q),
      .ckpt_avail_i  (ckpt_avail),
      .grp_valid_o   (grp_valid),
      .grp_uop_o     (grp_uop),
      .grp_fe_state_o(grp_fe_state),
      .sel_o         (sel),
      .ckpt_valid_o  (ckpt_in_grp),
      .ckpt_slot_o   (ckpt_slot),
      .ckpt_incl_o   (ckpt_incl),
      .rest_done_o   (rest_done),
      .next_start_o  (next_start)
  );

  // -----------------------------------------------------------------------------------------
  // D1: register allocation. Prefix counts use every valid uop (a selected uop has only
  // selected uops before it), so the pdst select does not wait for the cut.
  // -----------------------------------------------------------------------------------------
  logic [Width-1:0]              int_dst;  // valid uop with an integer destination
  logic [Width-1:0]              fp_dst;
  logic [Width-1:0][PopCntW-1:0] int_before;
  logic [Width-1:0][PopCntW-1:0] fp_before;
  logic [PopCntW-1:0]            int_need;  // pops of the selected uops
  logic [PopCntW-1:0]            fp_need;
  logic [PopCntW-1:0]            int_ckpt_pops;  // pops up to and including the branch
  logic [PopCntW-1:0]            fp_ckpt_pops;

  for (genvar s = 0; s < Width; s++) begin : gen_dst
    assign int_dst[s] = grp_valid[s] && (grp_uop[s].rd_type == RtInt);
    assign fp_dst[s] = grp_valid[s] && (grp_uop[s].rd_type == RtFp);
  end

  always_comb begin
    int_need = '0;
    fp_need = '0;
    int_ckpt_pops = '0;
    fp_ckpt_pops = '0;
    for (int unsigned s = 0; s < Width; s++) begin
      int_before[s] = int_need;
      fp_before[s] = fp_need;
      int_need = int_need + PopCntW'(int_dst[s] && sel[s]);
      fp_need = fp_need + PopCntW'(fp_dst[s] && sel[s]);
      int_ckpt_pops = int_ckpt_pops + PopCntW'(int_dst[s] && ckpt_incl[s]);
      fp_ckpt_pops = fp_ckpt_pops + PopCntW'(fp_dst[s] && ckpt_incl[s]);
    end
  end

  elm_preg_t [Width-1:0] int_pop;
  elm_preg_t [Width-1:0] fp_pop;
  logic [IntCntW-1:0]    int_free_cnt;
  logic [FpCntW-1:0]     fp_free_cnt;
  elm_preg_t [Width-1:0] pdst;

  for (genvar s = 0; s < Width; s++) begin : gen_pdst
    always_comb begin
      pdst[s] = '0;
      if (int_dst[s]) begin
        pdst[s] = int_pop[int_before[s]];
      end else if (fp_dst[s]) begin
        pdst[s] = fp_pop[fp_before[s]];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // D1: stall and progress
  // -----------------------------------------------------------------------------------------
  logic regs_ok;
  logic d2_accept;  // the D1/D2 register is empty or dispatches in this cycle
  logic d1_fire;

  assign regs_ok = (32'(int_need) <= 32'(int_free_cnt)) && (32'(fp_need) <= 32'(fp_free_cnt));
  assign d1_fire = sel[0] && regs_ok && d2_accept && !kill;
  assign ckpt_take = d1_fire && ckpt_in_grp;
  assign dec_ready_o = !dec_valid_i[0] || (d1_fire && rest_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (kill) begin
      start_q <= '0;
    end else if (d1_fire) begin
      start_q <= rest_done ? '0 : next_start;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Free lists
  // -----------------------------------------------------------------------------------------
  logic      [NumRetire-1:0] int_ret;  // retirement that committed an integer allocation
  logic      [NumRetire-1:0] fp_ret;
  logic      [NumRetire-1:0][4:0] ret_rd;
  elm_preg_t [NumRetire-1:0] ret_pdst;
  elm_preg_t [NumRetire-1:0] ret_old_pdst;

  for (genvar c = 0; c < NumRetire; c++) begin : gen_ret
    assign int_ret[c] = retire_i[c].valid && retire_i[c].rd_we && !retire_i[c].rd_fp &&
        (retire_i[c].rd != 5'd0);
    assign fp_ret[c] = retire_i[c].valid && retire_i[c].rd_we && retire_i[c].rd_fp;
    assign ret_rd[c] = retire_i[c].rd;
    assign ret_pdst[c] = retire_i[c].pdst;
    assign ret_old_pdst[c] = retire_i[c].old_pdst;
  end

  elm_rename_freelist #(
      .Entries  (IntFreeEntries),
      .FirstPreg(ArchRegs),
      .NumPop   (Width),
      .NumPush  (NumRetire),
      .NumCkpt  (NumCkpt)
  ) u_int_fl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pop_preg_o    (int_pop),
      .free_cnt_o    (int_free_cnt),
      .pop_cnt_i     (d1_fire ? int_need : '0),
      .ckpt_take_i   (ckpt_take),
      .ckpt_idx_i    (ckpt_free_idx),
      .ckpt_pop_cnt_i(int_ckpt_pops),
      .restore_i     (mispredict),
      .restore_idx_i (br_update_i.ckpt[CkptIdxW-1:0]),
      .flush_i       (flush),
      .push_en_i     (int_ret),
      .push_preg_i   (ret_old_pdst)
  );

  elm_rename_freelist #(
      .Entries  (FpFreeEntries),
      .FirstPreg(ArchRegs),
      .NumPop   (Width),
      .NumPush  (NumRetire),
      .NumCkpt  (NumCkpt)
  ) u_fp_fl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pop_preg_o    (fp_pop),
      .free_cnt_o    (fp_free_cnt),
      .pop_cnt_i     (d1_fire ? fp_need : '0),
      .ckpt_take_i   (ckpt_take),
      .ckpt_idx_i    (ckpt_free_idx),
      .ckpt_pop_cnt_i(fp_ckpt_pops),
      .restore_i     (mispredict),
      .restore_idx_i (br_update_i.ckpt[CkptIdxW-1:0]),
      .flush_i       (flush),
      .push_en_i     (fp_ret),
      .push_preg_i   (ret_old_pdst)
  );

  // -----------------------------------------------------------------------------------------
  // Map tables
  // -----------------------------------------------------------------------------------------
  logic      [Width-1:0][4:0] grp_rs1;
  logic      [Width-1:0][4:0] grp_rs2;
  logic      [Width-1:0][4:0] grp_rs3;
  logic      [Width-1:0][4:0] grp_rd;
  elm_preg_t [Width-1:0]      int_prs1;
  elm_preg_t [Width-1:0]      int_prs2;
  elm_preg_t [Width-1:0]      int_prs3;
  elm_preg_t [Width-1:0]      int_old;
  elm_preg_t [Width-1:0]      fp_prs1;
  elm_preg_t [Width-1:0]      fp_prs2;
  elm_preg_t [Width-1:0]      fp_prs3;
  elm_preg_t [Width-1:0]      fp_old;

  for (genvar s = 0; s < Width; s++) begin : gen_arch
    assign grp_rs1[s] = grp_uop[s].rs1;
    assign grp_rs2[s] = grp_uop[s].rs2;
    assign grp_rs3[s] = grp_uop[s].rs3;
    assign grp_rd[s] = grp_uop[s].rd;
  end

  elm_rename_map #(
      .Width    (Width),
      .NumRetire(NumRetire),
      .NumCkpt  (NumCkpt),
      .ZeroReg  (1'b1)
  ) u_int_map (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rs1_i        (grp_rs1),
      .rs2_i        (grp_rs2),
      .rs3_i        (grp_rs3),
      .rd_en_i      (int_dst),
      .rd_i         (grp_rd),
      .pdst_i       (pdst),
      .prs1_o       (int_prs1),
      .prs2_o       (int_prs2),
      .prs3_o       (int_prs3),
      .old_pdst_o   (int_old),
      .sel_i        (sel),
      .update_i     (d1_fire),
      .ckpt_take_i  (ckpt_take),
      .ckpt_idx_i   (ckpt_free_idx),
      .ckpt_incl_i  (ckpt_incl),
      .restore_i    (mispredict),
      .restore_idx_i(br_update_i.ckpt[CkptIdxW-1:0]),
      .flush_i      (flush),
      .ret_en_i     (int_ret),
      .ret_rd_i     (ret_rd),
      .ret_pdst_i   (ret_pdst)
  );

  elm_rename_map #(
      .Width    (Width),
      .NumRetire(NumRetire),
      .NumCkpt  (NumCkpt),
      .ZeroReg  (1'b0)
  ) u_fp_map (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rs1_i        (grp_rs1),
      .rs2_i        (grp_rs2),
      .rs3_i        (grp_rs3),
      .rd_en_i      (fp_dst),
      .rd_i         (grp_rd),
      .pdst_i       (pdst),
      .prs1_o       (fp_prs1),
      .prs2_o       (fp_prs2),
      .prs3_o       (fp_prs3),
      .old_pdst_o   (fp_old),
      .sel_i        (sel),
      .update_i     (d1_fire),
      .ckpt_take_i  (ckpt_take),
      .ckpt_idx_i   (ckpt_free_idx),
      .ckpt_incl_i  (ckpt_incl),
      .restore_i    (mispredict),
      .restore_idx_i(br_update_i.ckpt[CkptIdxW-1:0]),
      .flush_i      (flush),
      .ret_en_i     (fp_ret),
      .ret_rd_i     (ret_rd),
      .ret_pdst_i   (ret_pdst)
  );

  // -----------------------------------------------------------------------------------------
  // D1: renamed uops
  // -----------------------------------------------------------------------------------------
  function automatic elm_preg_t by_type(elm_rtype_e t, elm_preg_t int_p, elm_preg_t fp_p);
    elm_preg_t p;
    case (t)
      RtInt:   p = int_p;
      RtFp:    p = fp_p;
      default: p = '0;
    endcase
    return p;
  endfunction

  elm_br_mask_t             new_ckpt_bit;
  elm_uop_t     [Width-1:0] ren_uop;

  logic         [Width-1:0] ckpt_younger;  // selected uops after the checkpointed branch

  assign new_ckpt_bit = elm_br_mask_t'(1) << ckpt_free_idx;
  assign ckpt_younger = ckpt_in_grp ? (sel & ~ckpt_incl) : '0;

  for (genvar s = 0; s < Width; s++) begin : gen_ren
    always_comb begin
      ren_uop[s] = grp_uop[s];
      ren_uop[s].prs1 = by_type(grp_uop[s].rs1_type, int_prs1[s], fp_prs1[s]);
      ren_uop[s].prs2 = by_type(grp_uop[s].rs2_type, int_prs2[s], fp_prs2[s]);
      ren_uop[s].prs3 = by_type(grp_uop[s].rs3_type, int_prs3[s], fp_prs3[s]);
      ren_uop[s].pdst = pdst[s];
      ren_uop[s].old_pdst = by_type(grp_uop[s].rd_type, int_old[s], fp_old[s]);
      ren_uop[s].prs1_busy = 1'b0;
      ren_uop[s].prs2_busy = 1'b0;
      ren_uop[s].prs3_busy = 1'b0;
      // Uops after the checkpointed branch depend on it; the branch itself does not
      ren_uop[s].br_mask = active_mask;
      if (ckpt_younger[s]) begin
        ren_uop[s].br_mask = active_mask | new_ckpt_bit;
      end
      ren_uop[s].br_tag = (ckpt_in_grp && (SlotW'(s) == ckpt_slot)) ? elm_ckpt_t'(ckpt_free_idx) :
          '0;
      ren_uop[s].rob_idx = '0;
      ren_uop[s].ldq_idx = '0;
      ren_uop[s].stq_idx = '0;
    end
  end

  // Front-end state of the checkpointed branch
  always_comb begin
    ckpt_take_o = '0;
    ckpt_take_o.valid = ckpt_take;
    ckpt_take_o.ckpt = elm_ckpt_t'(ckpt_free_idx);
    ckpt_take_o.fe_state = grp_fe_state[ckpt_slot];
    ckpt_take_o.rb_valid = grp_uop[ckpt_slot].rb_valid;
    ckpt_take_o.rb_idx = grp_uop[ckpt_slot].rb_idx;
  end

  // -----------------------------------------------------------------------------------------
  // D1/D2 register and D2 dispatch (elm_rename_d2)
  // -----------------------------------------------------------------------------------------
  elm_rename_d2 #(
      .Cfg    (Cfg),
      .NumWb  (NumWb),
      .NumFpWb(NumFpWb)
  ) u_d2 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .d1_fire_i        (d1_fire),
      .sel_i            (sel),
      .ren_uop_i        (ren_uop),
      .int_alloc_i      (int_dst & sel),
      .fp_alloc_i       (fp_dst & sel),
      .pdst_i           (pdst),
      .accept_o         (d2_accept),
      .kill_i           (kill),
      .resolve_i        (resolve),
      .resolve_ckpt_i   (br_update_i.ckpt),
      .flush_i          (flush),
      .mispredict_i     (mispredict),
      .mispredict_ckpt_i(br_update_i.ckpt),
      .br_valid_i       (br_update_i.valid),
      .active_mask_i    (active_mask),
      .wakeup_i         (wakeup_i),
      .cancel_i         (cancel_i),
      .fp_wakeup_i      (fp_wakeup_i),
      .fp_cancel_i      (fp_cancel_i),
      .rob_tail_i       (rob_tail_i),
      .rob_free_i       (rob_free_i),
      .int_iq_free_i    (int_iq_free_i),
      .mem_iq_free_i    (mem_iq_free_i),
      .fp_iq_free_i     (fp_iq_free_i),
      .ldq_tail_i       (ldq_tail_i),
      .ldq_free_i       (ldq_free_i),
      .stq_tail_i       (stq_tail_i),
      .stq_free_i       (stq_free_i),
      .dis_uop_o        (dis_uop_o),
      .dis_rob_valid_o  (dis_rob_valid_o),
      .dis_int_valid_o  (dis_int_valid_o),
      .dis_mem_valid_o  (dis_mem_valid_o),
      .dis_fp_valid_o   (dis_fp_valid_o),
      .stall_rob_o      (stall_rob_o),
      .stall_iq_o       (stall_iq_o)
  );

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Decode holds its group until the last uop renames (a kill may drop it)
  a_dec_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_i[0] && !dec_ready_o && !kill |=>
      (dec_valid_i == $past(
      dec_valid_i
  )) && $stable(
      dec_uop_i
  ))
  else $error("elm_rename: decode group changed before it was renamed");

  a_dec_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((dec_valid_i & (dec_valid_i + 1'b1)) == '0))
  else $error("elm_rename: decode valid slots not contiguous from slot 0");

  a_split_offset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start_q != '0) |-> dec_valid_i[start_q])
  else $error("elm_rename: split decode group lost its remaining uops");

  a_ckpt_take_needs_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_take_o.valid |-> d1_fire)
  else $error("elm_rename: checkpoint taken without a rename");

  // Register accounting, simulation only. Every physical register of a class is held
  // exactly once by the committed map or the free-list buffer (free part and in-flight
  // part), and no register in the free part is mapped by the speculative map: a register
  // is never allocated twice.
  typedef elm_preg_t [MaxPhysRegs-1:0] fl_pad_t;
  typedef elm_preg_t [ArchRegs-1:0] map_pad_t;

  function automatic logic [1:0] preg_accounting(
      fl_pad_t entries, int unsigned n, int unsigned head, int unsigned nfree, map_pad_t cmap,
      map_pad_t smap, int unsigned npregs);
    int unsigned held[MaxPhysRegs];
    logic [MaxPhysRegs-1:0] free_vec;
    logic once_ok;
    logic free_ok;
    int unsigned pos;
    for (int unsigned p = 0; p < MaxPhysRegs; p++) begin
      held[p] = 0;
    end
    free_vec = '0;
    for (int unsigned e = 0; e < n; e++) begin
      held[entries[e]]++;
    end
    for (int unsigned r = 0; r < ArchRegs; r++) begin
      held[cmap[r]]++;
    end
    for (int unsigned k = 0; k < nfree; k++) begin
      pos = head + k;
      if (pos >= n) begin
        pos = pos - n;
      end
      free_vec[entries[pos]] = 1'b1;
    end
    once_ok = 1'b1;
    for (int unsigned p = 0; p < npregs; p++) begin
      if (held[p] != 1) begin
        once_ok = 1'b0;
      end
    end
    free_ok = 1'b1;
    for (int unsigned r = 0; r < ArchRegs; r++) begin
      if (free_vec[smap[r]]) begin
        free_ok = 1'b0;
      end
    end
    return {once_ok, free_ok};
  endfunction

  localparam int unsigned IntIdxW = $clog2(IntFreeEntries);
  localparam int unsigned FpIdxW = $clog2(FpFreeEntries);

  logic [1:0] int_acct;
  logic [1:0] fp_acct;

  assign int_acct = preg_accounting(fl_pad_t'(u_int_fl.entry_q), IntFreeEntries,
                                    32'(u_int_fl.head_q[IntIdxW-1:0]), 32'(int_free_cnt),
                                    u_int_map.commit_q, u_int_map.spec_q, Cfg.IntPhysRegs);
  assign fp_acct = preg_accounting(fl_pad_t'(u_fp_fl.entry_q), FpFreeEntries,
                                   32'(u_fp_fl.head_q[FpIdxW-1:0]), 32'(fp_free_cnt),
                                   u_fp_map.commit_q, u_fp_map.spec_q, Cfg.FpPhysRegs);

  a_int_held_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int_acct[1])
  else $error("elm_rename: integer register lost or held twice");

  a_int_free_unmapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int_acct[0])
  else $error("elm_rename: free integer register is mapped (double allocation)");

  a_fp_held_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fp_acct[1])
  else $error("elm_rename: FP register lost or held twice");

  a_fp_free_unmapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fp_acct[0])
  else $error("elm_rename: free FP register is mapped (double allocation)");
`endif

endmodule
