// elm_commit: in-order retirement, precise traps, interrupts, privilege and the CSR file.
// Retires up to Cfg.CommitWidth instructions per cycle from the ROB head (one store at most),
// takes exceptions and interrupts at the head, executes MRET, SRET, WFI, FENCE, FENCE.I and
// SFENCE.VMA there, and answers CSR accesses from ALU0.
// Timing: rob_retire_cnt_o is combinational from the ROB head in cycle t; retire_o describes
// the same instructions in cycle t + 1 (registered); flush_o is registered (t + 1) and the ROB
// is empty in t + 2. CSR state changes of a decision (trap entry, return, FP flags) are
// visible from t + 1. CSR access: csr_rsp_o is registered from csr_rd_req_i (the next cycle);
// a legal write of csr_req_i (registered by ALU0) takes effect at the end of its cycle.
// Interrupts, debug halts and triggers are blocked while dev_ld_pending_i is high (a device
// access or atomic performed, not retired) and from the cycle csr_req_i.valid is seen until
// that CSR uop retires (or a flush). fencei_req_o is held until fencei_done_i;
// tlb_flush_o is a one-cycle pulse with the flush of its SFENCE.VMA, and sfence_o is valid in
// that cycle with the fence's operands (taken from its request in ALU0); wfi_sleep_o stays high
// from the cycle after a WFI retires until an interrupt is pending (mip & mie != 0).
// Debug mode: dbg_req_i halt requests from the Debug Module, dbg_rsp_o debug mode and the
// completion of each fed instruction; the data CSRs read dm_data_i and write dm_data_wr_o.
// Submodules: elm_trap_ctrl (retirement and traps), elm_csr_file (CSRs, with elm_counters,
// elm_pmp_csrs and elm_dbg_csrs).
module elm_commit
  import elm_pkg::*;
  import elm_commit_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic           [63:0]                  hart_id_i,
    input  logic           [63:0]                  boot_addr_i,      // first pc after reset
    // ROB head
    input  elm_rob_entry_t [Cfg.CommitWidth-1:0]   rob_head_i,
    input  logic           [Cfg.CommitWidth-1:0]   rob_head_valid_i,
    input  elm_rob_idx_t                           rob_head_idx_i,
    output logic           [2:0]                   rob_retire_cnt_o,
    // Branch resolution (ALU0): the next pc of a retired branch
    input  elm_br_update_t                         br_update_i,
    // Retirement and flush
    output elm_retire_t    [Cfg.CommitWidth-1:0]   retire_o,
    output elm_flush_t                             flush_o,
    // CSR access from ALU0 (read request, registered response, write request) and CSR state
    input  elm_csr_req_t                           csr_rd_req_i,
    output elm_csr_rsp_t                           csr_rsp_o,
    input  elm_csr_req_t                           csr_req_i,
    output elm_csr_ctrl_t                          csr_ctrl_o,
    // Load-store unit state
    input  logic                                   sb_empty_i,       // store buffer drained
    input  logic                                   dev_ld_pending_i, // device access/atomic
    // Cache and TLB maintenance
    output logic                                   fencei_req_o,
    input  logic                                   fencei_done_i,
    output logic                                   tlb_flush_o,
    output elm_sfence_t                            sfence_o,    // with tlb_flush_o
    // PMP entries for the address checks
    output elm_pmp_state_t                         pmp_o,
    // Performance events for the counters; the commit's own ordering refetch (pulse)
    input  elm_perf_events_t                       perf_i,
    output logic                                   refetch_o,
    // Interrupts (synchronized), bus-error interrupt and time
    input  elm_irq_t                               irq_i,
    input  logic                                   bus_err_irq_i,    // pulse: sets mip bit 16
    input  logic           [63:0]                  time_i,
    // WFI sleep: fetch stops until an interrupt is pending
    output logic                                   wfi_sleep_o,
    output logic                                   fetch_hold_o,     // WFI sleep or far target
    // Custom safety CSRs, forwarded to the safety unit
    output elm_safety_csr_wr_t                     safety_csr_wr_o,
    input  logic           [63:0]                  safety_csr_rdata_i,
    // Debug Module: run control and the data CSRs
    input  elm_dbg_req_t              dbg_req_i,
    output elm_dbg_rsp_t              dbg_rsp_o,
    input  logic           [1:0][63:0]             dm_data_i,
    output elm_dbg_data_wr_t          dm_data_wr_o,
    // Load and store address triggers: state toward the LSU, its oldest fire record
    output elm_lsu_trig_cfg_t                      lsu_trig_cfg_o,
    input  elm_lsu_trig_rec_t                      lsu_trig_rec_i
);

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_commit: configuration does not fit the shared struct widths");
  end

  elm_commit_cmd_t    cmd;
  elm_trap_csr_t      trap_csr;
  elm_commit_events_t events;

  // The head index is not needed: retirement works on the head slots in order.
  always_comb begin
    lsu_trig_cfg_o       = '0;
    lsu_trig_cfg_o.trig  = trap_csr.trig;
    lsu_trig_cfg_o.priv  = trap_csr.priv;
    lsu_trig_cfg_o.mie   = trap_csr.trig_m_en;
    lsu_trig_cfg_o.dmode = trap_csr.dbg.dmode;
    lsu_trig_cfg_o.sie   = trap_csr.sie;
    lsu_trig_cfg_o.bp_deleg = trap_csr.medeleg[elm_isa_pkg::ExcBreakpoint];
  end

  // A refetch at the head is the memory-ordering replay of the load-store unit.
  assign refetch_o = events.refetch;

  elm_trap_ctrl #(
      .Cfg(Cfg)
  ) u_trap_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .boot_addr_i     (boot_addr_i),
      .rob_head_i      (rob_head_i),
      .rob_head_valid_i(rob_head_valid_i),
      .rob_retire_cnt_o(rob_retire_cnt_o),
      .retire_o        (retire_o),
      .flush_o         (flush_o),
      .cmd_o           (cmd),
      .csr_i           (trap_csr),
      .csr_req_valid_i (csr_req_i.valid),
      .sb_empty_i      (sb_empty_i),
      .dev_ld_pending_i(dev_ld_pending_i),
      .rob_head_idx_i  (rob_head_idx_i),
      .lsu_trig_i      (lsu_trig_rec_i),
      .br_update_i     (br_update_i),
      .dbg_req_i       (dbg_req_i),
      .dbg_rsp_o       (dbg_rsp_o),
      .fencei_req_o    (fencei_req_o),
      .fencei_done_i   (fencei_done_i),
      .tlb_flush_o     (tlb_flush_o),
      .wfi_sleep_o     (wfi_sleep_o),
      .fetch_hold_o    (fetch_hold_o),
      .events_o        (events)
  );

  elm_csr_file #(
      .Cfg(Cfg)
  ) u_csr_file (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hart_id_i    (hart_id_i),
      .csr_rd_req_i (csr_rd_req_i),
      .csr_rsp_o    (csr_rsp_o),
      .csr_req_i    (csr_req_i),
      // A trap or debug entry in the cycle of a CSR request (an execute trigger on the CSR
      // uop) blocks its write, like the flush cycle.
      .block_wr_i   (flush_o.valid || cmd.trap || cmd.dbg_enter),
      .cmd_i        (cmd),
      .events_i     (events),
      .perf_i       (perf_i),
      .irq_i        (irq_i),
      .bus_err_irq_i(bus_err_irq_i),
      .time_i       (time_i),
      .csr_ctrl_o   (csr_ctrl_o),
      .trap_csr_o   (trap_csr),
      .pmp_o         (pmp_o),
      .safety_wr_o   (safety_csr_wr_o),
      .safety_rdata_i(safety_csr_rdata_i),
      .dm_data_i     (dm_data_i),
      .dm_data_wr_o  (dm_data_wr_o)
  );

  // ---------------------------------------------------------------------------------------
  // SFENCE.VMA operands: the fence is at the ROB head when ALU0 sends them and retires (with
  // tlb_flush_o) after its completion and the store-buffer drain, so one register suffices.
  // ---------------------------------------------------------------------------------------
  elm_sfence_t sfence_q;  // valid unused: the pulse is tlb_flush_o
  logic        sfence_load;

  assign sfence_load = csr_req_i.valid && csr_req_i.sfence;

  always_ff @(posedge clk_i) begin
    if (sfence_load) begin
      sfence_q.valid   <= 1'b1;
      sfence_q.by_addr <= csr_req_i.sfence_by_addr;
      sfence_q.by_asid <= csr_req_i.sfence_by_asid;
      sfence_q.vaddr   <= csr_req_i.wdata;
      sfence_q.asid    <= csr_req_i.sfence_asid;
    end
  end

  always_comb begin
    sfence_o       = sfence_q;
    sfence_o.valid = tlb_flush_o;
  end

  // ---------------------------------------------------------------------------------------
  // Assertions on the retirement handshake with the ROB and the retirement report
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic           [Cfg.CommitWidth-1:0] sva_slot_ret;    // head slot k retires this cycle
  logic           [Cfg.CommitWidth-1:0] sva_slot_store;  // head slot k retires, is a store
  logic           [Cfg.CommitWidth-1:0] sva_ret_q;       // slots retired in the last cycle
  elm_rob_entry_t [Cfg.CommitWidth-1:0] sva_head_q;      // head entries of the last cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_ret_q <= '0;
    end else begin
      sva_ret_q <= sva_slot_ret;
    end
  end

  always_ff @(posedge clk_i) begin
    sva_head_q <= rob_head_i;
  end

  for (genvar k = 0; k < Cfg.CommitWidth; k++) begin : gen_sva_slot
    assign sva_slot_ret[k]   = (3'(k) < rob_retire_cnt_o);
    assign sva_slot_store[k] = sva_slot_ret[k] && rob_head_i[k].is_store;

    // Only valid, completed head entries retire.
    a_retire_valid_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sva_slot_ret[k] |-> rob_head_valid_i[k] && rob_head_i[k].complete)
    else $error("elm_commit: retirement of an invalid or incomplete head entry");

    // retire_o reports exactly the slots counted in rob_retire_cnt_o one cycle before.
    a_retire_report :
    assert property (@(posedge clk_i) disable iff (!rst_ni) retire_o[k].valid == sva_ret_q[k])
    else $error("elm_commit: retire_o does not match the previous retire count");

    a_retire_report_payload :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sva_ret_q[k] |-> (retire_o[k].pc == sva_head_q[k].pc) &&
        (retire_o[k].pdst == sva_head_q[k].pdst) &&
        (retire_o[k].old_pdst == sva_head_q[k].old_pdst) &&
        (retire_o[k].is_store == sva_head_q[k].is_store))
    else $error("elm_commit: retire_o payload differs from the retired head entry");
  end

  // The SFENCE.VMA operands are those of the uop that retires: its request comes while it is
  // the head, so no other SFENCE.VMA request can come before it retires.
  a_sfence_with_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sfence_o.valid |-> flush_o.valid)
  else $error("elm_commit: SFENCE.VMA operands without the fence's flush");

  a_retire_cnt_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_retire_cnt_o <= 3'(Cfg.CommitWidth))
  else $error("elm_commit: retire count above CommitWidth");

  a_one_store_per_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sva_slot_store))
  else $error("elm_commit: more than one store retired in a cycle");

  // Retirement stops during a flush and with the flush decision.
  a_no_retire_with_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_o.valid |-> (rob_retire_cnt_o == '0))
  else $error("elm_commit: retirement in the flush cycle");
`endif

endmodule
