// elm_lsu_device: device (PMA device) accesses, one at a time, single beat.
// A device load waits in the load queue, a device store in the store queue, until it is the
// ROB head (the load-queue head or the first uncommitted store, with rob_head_i equal to its
// ROB index) and the store buffer is empty; then one BiuRdWord or BiuWrWord request with the
// exact address, size and strobes (data in its 16-byte row, tag 0) goes to the bus interface
// unit, held until dev_req_ready_i. The response (always accepted) completes the access:
// a load gets its data or an access fault, a store its completion (a device store is thus
// performed only when non-speculative and completes after its write response). A flush
// while an access is outstanding drops its result; the response is still absorbed.
// dev_ld_pending_o is high from the first request cycle of a device access until it retires
// (low from the cycle the registered retirement report shows it), so that no interrupt, halt
// or trigger is taken between performing the access and retiring it (also for stores, which
// must not be performed twice). A flush in the first request cycle comes from a trap taken
// before the window opened: the request is withdrawn before it is presented (not performed).
// Latency: request registered one cycle after the head condition; events one cycle wide.
module elm_lsu_device
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Candidates: load-queue head and first uncommitted store
    input  lsu_lq_entry_t                          lq_head_i,
    input  logic                                   lq_head_valid_i,
    input  logic           [LdqIdxW-1:0]           lq_head_pos_i,
    input  lsu_sq_entry_t                          sq_cmt_i,
    input  logic                                   sq_cmt_valid_i,
    input  logic           [StqIdxW-1:0]           sq_cmt_pos_i,
    input  elm_rob_idx_t                           rob_head_i,
    input  logic                                   sb_empty_i,
    input  priv_e                                  priv_i,       // privilege of the access
    // Bus interface unit
    output logic                                   dev_req_valid_o,
    output elm_biu_req_t                           dev_req_o,
    input  logic                                   dev_req_ready_i,
    input  elm_biu_rsp_t                           dev_rsp_i,
    // Events to the queues
    output logic                                   ld_sent_o,
    output logic                                   st_sent_o,
    output logic                                   ld_done_o,
    output logic                                   st_done_o,
    output logic           [LdqIdxW-1:0]           idx_o,      // queue position of the access
    output lsu_row_t                               rdata_o,
    output logic                                   err_o,
    // Commit
    input  elm_retire_t    [Cfg.CommitWidth-1:0]   retire_i,
    output logic                                   dev_ld_pending_o,
    input  logic                                   flush_i
);

  typedef enum logic [1:0] {
    DevIdle = 2'd0,
    DevReq  = 2'd1,   // request valid, waiting for ready
    DevRsp  = 2'd2    // waiting for the response
  } dev_state_e;

  dev_state_e state_q;
  dev_state_e state_d;
  logic is_load_q;
  logic drop_q;
  logic pend_q;
  logic fresh_q;  // first request cycle: the request register was loaded in the last cycle
  logic cancel;   // flush in that cycle: the request is withdrawn unpresented
  logic [LdqIdxW-1:0] idx_q;
  elm_biu_req_t req_q;
  elm_biu_req_t req_d;
  logic ld_go;
  logic st_go;
  logic rsp;
  logic retire_own;

  assign ld_go = (state_q == DevIdle) && !flush_i && sb_empty_i && lq_head_valid_i &&
      (lq_head_i.state == LqDevWait) && (lq_head_i.rob_idx == rob_head_i);
  assign st_go = (state_q == DevIdle) && !flush_i && sb_empty_i && !ld_go &&
      sq_cmt_valid_i && sq_cmt_i.device && sq_cmt_i.addr_valid && !sq_cmt_i.exc_valid &&
      sq_cmt_i.data_valid && !sq_cmt_i.dev_sent && (sq_cmt_i.rob_idx == rob_head_i);
  assign rsp = (state_q == DevRsp) && dev_rsp_i.valid;
  assign cancel = (state_q == DevReq) && fresh_q && flush_i;

  always_comb begin
    req_d = '0;
    req_d.tag = '0;
    req_d.instr = 1'b0;
    req_d.priv = priv_i != PrivU;
    if (ld_go) begin
      req_d.op = BiuRdWord;
      req_d.addr = {lq_head_i.paddr_hi, lq_head_i.vaddr[PageOffW-1:0]};
      req_d.size = {1'b0, lq_head_i.size};
    end else begin
      req_d.op = BiuWrWord;
      req_d.addr = {sq_cmt_i.paddr_hi, sq_cmt_i.vaddr[PageOffW-1:0]};
      req_d.size = {1'b0, sq_cmt_i.size};
      req_d.wdata[RowBytes*8-1:0] = lsu_row_place(sq_cmt_i.data, sq_cmt_i.vaddr[RowOffW-1:0]);
      req_d.wstrb = sq_cmt_i.mask;
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DevIdle: if (ld_go || st_go) state_d = DevReq;
      DevReq: begin
        if (cancel) begin
          state_d = DevIdle;
        end else if (dev_req_ready_i) begin
          state_d = DevRsp;
        end
      end
      DevRsp: if (dev_rsp_i.valid) state_d = DevIdle;
      default: state_d = DevIdle;
    endcase
  end

  // The access is the ROB head from its start until it retires, so it retires in slot 0 after
  // its response, and no other instruction retires before it (a_retire_own).
  assign retire_own = retire_i[0].valid && (state_q == DevIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DevIdle;
      is_load_q <= 1'b0;
      drop_q <= 1'b0;
      pend_q <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      state_q <= state_d;
      fresh_q <= ld_go || st_go;
      if (ld_go || st_go) begin
        is_load_q <= ld_go;
        drop_q <= 1'b0;
      end else if (flush_i && (state_q != DevIdle) && !cancel) begin
        drop_q <= 1'b1;
      end
      // A flush while the access is out keeps pend_q until its response is absorbed.
      if (ld_go || st_go) begin
        pend_q <= 1'b1;
      end else if (cancel) begin
        pend_q <= 1'b0;
      end else if (((state_q == DevIdle) && flush_i) || retire_own) begin
        pend_q <= 1'b0;
      end else if (rsp && (drop_q || flush_i)) begin
        pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ld_go || st_go) begin
      req_q <= req_d;
      idx_q <= ld_go ? lq_head_pos_i : LdqIdxW'(sq_cmt_pos_i);
    end
  end

  assign dev_req_valid_o = (state_q == DevReq) && !cancel;
  assign dev_req_o = req_q;
  assign ld_sent_o = ld_go;
  assign st_sent_o = st_go;
  assign ld_done_o = rsp && is_load_q && !drop_q && !flush_i;
  assign st_done_o = rsp && !is_load_q && !drop_q && !flush_i;
  assign idx_o = (ld_go || st_go) ? (ld_go ? lq_head_pos_i : LdqIdxW'(sq_cmt_pos_i)) : idx_q;
  assign rdata_o = dev_rsp_i.data;
  assign err_o = dev_rsp_i.err != BusOkay;
  assign dev_ld_pending_o = pend_q && !retire_own;

  // Entry fields and response fields that a device access does not use; the retirement
  // report's payload is only checked (a_retire_own).
  logic unused_fields;

  assign unused_fields = ^{lq_head_i, sq_cmt_i, dev_rsp_i.tag, dev_rsp_i.beat, dev_rsp_i.last,
                           retire_i};

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dev_req_valid_o && !dev_req_ready_i) |=> (dev_req_valid_o && $stable(
      dev_req_o
  )))
  else $error("elm_lsu_device: request dropped or changed while waiting for ready");

  a_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ld_go || st_go) |-> (state_q == DevIdle))
  else $error("elm_lsu_device: second device access while one is outstanding");

  a_pend_while_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q != DevIdle) |-> pend_q)
  else $error("elm_lsu_device: dev_ld_pending_o low while a device access is out");

  // While the window is open the access is the ROB head: what retires first (slot 0) is the
  // access itself, after its response.
  logic sva_retire_any;

  always_comb begin
    sva_retire_any = 1'b0;
    for (int unsigned k = 0; k < Cfg.CommitWidth; k++) begin
      sva_retire_any = sva_retire_any || retire_i[k].valid;
    end
  end

  a_retire_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pend_q && !drop_q && sva_retire_any |-> retire_i[0].valid && (state_q == DevIdle) &&
      (is_load_q ? retire_i[0].is_load : retire_i[0].is_store))
  else $error("elm_lsu_device: retirement other than the pending device access");

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dev_rsp_i.valid |-> (state_q == DevRsp))
  else $error("elm_lsu_device: response without an outstanding request");
`endif

endmodule
