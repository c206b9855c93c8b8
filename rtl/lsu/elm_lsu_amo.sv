// elm_lsu_amo: LR, SC and AMOs at the ROB head through the D-cache atomic port (client 0).
// The uop holds the load-queue head (older loads have retired) in LqAmoWait once its address
// is translated; it starts when its ROB index is the ROB head, the store buffer has drained
// (every older store performed: release ordering) and its store-queue entry holds rs2 (SC and
// AMO data; LR has none). One operation at a time: the request is registered and held until
// dca_req_ready_i; the response (always accepted) completes the load-queue entry with the
// value in load form (SC: 0 on success, 1 on failure), a bus error as an access fault (LR
// load, SC/AMO store/AMO cause), an uncorrectable data error as the hardware-error exception.
// pending_o is high from the first request cycle until the uop retires (low from the cycle
// the registered retirement report shows it): no interrupt, halt or trigger is taken in
// between, or the uop would be performed twice. A flush in the first request cycle comes from
// a trap taken before the window opened: the request is withdrawn unpresented (not performed).
// Younger uops are refetched after an SC or AMO retires (decode gives them flush_after):
// acquire ordering and same-address order with younger loads need no further tracking here.
// resv_clear_o clears the reservation in the cycle after every commit flush (traps,
// interrupts, refetches), from a register.
// Latency: request registered in the cycle after the conditions hold; result written into the
// load queue in the response cycle.
module elm_lsu_amo
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned NS = Cfg.StqEntries
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Load-queue head and the store queue (rs2 of the uop)
    input  lsu_lq_entry_t                          lq_head_i,
    input  logic                                   lq_head_valid_i,
    input  lsu_sq_entry_t  [NS-1:0]                sq_entries_i,
    // ROB head and store buffer
    input  elm_rob_idx_t                           rob_head_i,
    input  logic                                   sb_empty_i,
    // D-cache atomic port
    output logic                                   dca_req_valid_o,
    output elm_dca_req_t                           dca_req_o,
    input  logic                                   dca_req_ready_i,
    input  elm_dca_rsp_t                           dca_rsp_i,
    output logic                                   resv_clear_o,
    // Load-queue events: sent, done with result
    output logic                                   sent_o,
    output logic                                   done_o,
    output logic           [XLEN-1:0]              data_o,
    output logic                                   exc_o,
    output exc_cause_e                             cause_o,
    // Commit
    input  elm_retire_t    [Cfg.CommitWidth-1:0]   retire_i,
    output logic                                   pending_o,
    input  logic                                   flush_i
);

  localparam int unsigned SIdxW = (NS > 1) ? $clog2(NS) : 1;

  lsu_sq_entry_t sq_ent;
  logic go;
  logic busy_q;
  logic req_valid_q;
  elm_dca_req_t req_q;
  logic is_lr;
  logic is_sc;
  logic rsp;
  logic retire_own;
  logic pend_q;
  logic fresh_q;  // first request cycle: the request register was loaded in the last cycle
  logic cancel;   // flush in that cycle: the request is withdrawn unpresented

  assign sq_ent = sq_entries_i[lq_head_i.stq_idx[SIdxW-1:0]];
  assign is_lr = lq_head_i.amo_op == F5Lr;
  assign is_sc = lq_head_i.amo_op == F5Sc;
  assign go = lq_head_valid_i && lq_head_i.amo && (lq_head_i.state == LqAmoWait) &&
      (rob_head_i == lq_head_i.rob_idx) && sb_empty_i && sq_ent.data_valid && !busy_q &&
      !flush_i;
  assign rsp = dca_rsp_i.valid && (dca_rsp_i.client == 2'(DcaPortLsu)) && busy_q;
  assign cancel = req_valid_q && fresh_q && flush_i;

  // The uop is the ROB head from its start until it retires, so it retires in slot 0, and no
  // other instruction retires while pend_q is high (a_retire_own).
  assign retire_own = retire_i[0].valid;

  // busy_q: one operation from its request to its response (absorbed even after a flush).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      req_valid_q <= 1'b0;
      fresh_q <= 1'b0;
      pend_q <= 1'b0;
    end else begin
      fresh_q <= go;
      if (go) begin
        busy_q <= 1'b1;
      end else if (rsp || cancel) begin
        busy_q <= 1'b0;
      end
      if (go) begin
        req_valid_q <= 1'b1;
      end else if (dca_req_ready_i || cancel) begin
        req_valid_q <= 1'b0;
      end
      if (go) begin
        pend_q <= 1'b1;
      end else if (retire_own || flush_i) begin
        pend_q <= 1'b0;
      end
    end
  end

  assign pending_o = pend_q && !retire_own;

  always_ff @(posedge clk_i) begin
    if (go) begin
      req_q.op <= is_lr ? DcaLr : is_sc ? DcaSc : DcaAmo;
      req_q.amo_op <= lq_head_i.amo_op;
      req_q.paddr <= {lq_head_i.paddr_hi, lq_head_i.vaddr[PageOffW-1:0]};
      req_q.size <= lq_head_i.size;
      req_q.wdata <= sq_ent.data;
      req_q.cmp <= '0;
      req_q.client <= 2'(DcaPortLsu);
    end
  end

  assign dca_req_valid_o = req_valid_q && !cancel;
  assign dca_req_o = req_q;
  // The flush reaches the D-cache's reservation logic from a register: the clear comes one
  // cycle after the flush, before any LR or SC can start again (the load queue is empty then).
  logic resv_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_clear_q <= 1'b0;
    end else begin
      resv_clear_q <= flush_i;
    end
  end

  assign resv_clear_o = resv_clear_q;
  assign sent_o = go;

  // Result in load form: the doubleword of the access, a word in both halves, so that the
  // write-back's alignment by address bits [2:0] and extension by size yield the value.
  logic [XLEN-1:0] value;

  assign value = is_sc ? XLEN'(dca_rsp_i.fail) : dca_rsp_i.rdata;
  assign done_o = rsp && !flush_i;
  assign data_o = (lq_head_i.size == 2'd2) ? {value[31:0], value[31:0]} : value;
  assign exc_o = dca_rsp_i.bus_err || dca_rsp_i.ecc_err;
  assign cause_o = dca_rsp_i.ecc_err ? ExcHwError : is_lr ? ExcLoadAccess : ExcStoreAccess;

  // Fields of the entries that this unit does not read.
  logic unused_fields;

  assign unused_fields = ^{lq_head_i, sq_ent, retire_i};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dca_req_valid_o && !dca_req_ready_i) |=> (dca_req_valid_o && $stable(
      dca_req_o
  )))
  else $error("elm_lsu_amo: atomic request dropped or changed before it was accepted");

  // While the window is open the uop is the ROB head: what retires first (slot 0) is the uop.
  logic sva_retire_any;

  always_comb begin
    sva_retire_any = 1'b0;
    for (int unsigned k = 0; k < Cfg.CommitWidth; k++) begin
      sva_retire_any = sva_retire_any || retire_i[k].valid;
    end
  end

  a_retire_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pend_q && sva_retire_any |-> retire_i[0].valid && retire_i[0].is_load && !busy_q)
  else $error("elm_lsu_amo: retirement other than the pending atomic");

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dca_rsp_i.valid && (dca_rsp_i.client == 2'(DcaPortLsu))) |-> busy_q)
  else $error("elm_lsu_amo: atomic response without a request");

  a_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go |-> !lsu_unaligned(
      lq_head_i.vaddr[2:0], lq_head_i.size
  ))
  else $error("elm_lsu_amo: misaligned LR/SC/AMO sent to the D-cache");
`endif

endmodule
