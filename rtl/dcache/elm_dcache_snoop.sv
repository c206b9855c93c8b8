// elm_dcache_snoop: snoop channel front end (AC in, CR and CD out), one snoop at a time.
// An AC is taken when the previous snoop is fully answered: ac_ready is high exactly while no
// snoop is open, from the first clock edge after reset (a ready flop cleared by the reset, so
// no AC is taken while the core is in reset). An invalidating op (invalidate,
// clean-and-invalidate) is forwarded at once to the I-cache (ic_inv_valid_o until
// ic_inv_ready_i); the LSU copy is pulsed by the controller when it applies the op.
// The op goes to the maintenance controller, which applies it to the MSHRs, the write-back
// buffer and the tags (waiting only for the beats of a sent refill read) and returns hit,
// dirty and, for a dirty line and a cleaning op, the whole line. The CR (hit, dirty,
// data_follows) is sent once the result is in and the I-cache has taken the invalidation;
// with data_follows the four CD beats follow in line order, the last with last set.
// busy_o is high from the AC to the last CR or CD handshake: no refill read of the line is
// sent meanwhile (the L2 serializes a line's snoop before a read of this core that it
// receives later, and never orders a read behind this core's snoop data).
// Latency: AC to CR at least three cycles. Handshakes: AC, CR, CD and the I-cache port are
// valid/ready; every valid is held until ready with a stable payload.
module elm_dcache_snoop
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg         = ElmCfgApplication,
    parameter type      snoop_req_t = elm_snoop_req_t,
    parameter type      snoop_rsp_t = elm_snoop_rsp_t,
    localparam int unsigned LineW = PaddrW - LineOffW,
    localparam int unsigned DataW = LineBytes * 8
) (
    // Clock and reset
    input  logic                  clk_i,            // clock
    input  logic                  rst_ni,           // asynchronous reset
    // Snoop channel
    input  snoop_req_t            snoop_req_i,      // AC, CR ready, CD ready
    output snoop_rsp_t            snoop_rsp_o,      // AC ready, CR, CD
    // Operation for the maintenance controller
    output logic                  op_valid_o,       // a snoop waits to be applied
    output elm_snoop_op_e         op_o,             // its op
    output logic      [LineW-1:0] line_o,           // its line
    input  logic                  op_done_i,        // applied; result below
    input  logic                  res_hit_i,        // line present (cache or buffer)
    input  logic                  res_dirty_i,      // it was dirty
    input  logic                  res_data_i,       // data_i holds the line for CD
    input  logic      [DataW-1:0] data_i,           // the line
    output logic                  busy_o,           // a snoop of line_o is not fully answered
    // I-cache invalidation
    output logic                  ic_inv_valid_o,   // invalidate the line in the I-cache
    output logic      [LineW-1:0] ic_inv_line_o,    // that line
    input  logic                  ic_inv_ready_i    // I-cache took it
);

  if (Cfg.DcacheWays < 1) begin : gen_chk_cfg
    $fatal(1, "elm_dcache_snoop: DcacheWays must be at least 1");
  end

  typedef enum logic [1:0] {
    SnIdle = 2'd0,  // ready for an AC
    SnOp   = 2'd1,  // waiting for the controller
    SnCr   = 2'd2,  // CR pending
    SnCd   = 2'd3   // CD beats pending
  } sn_state_e;

  sn_state_e            state_q;
  sn_state_e            state_d;
  elm_snoop_op_e        op_q;
  logic     [LineW-1:0] line_q;
  logic                 ic_pend_q;
  logic                 hit_q;
  logic                 dirty_q;
  logic                 follows_q;
  logic     [DataW-1:0] data_q;
  logic     [1:0]       beat_q;
  logic                 up_q;       // out of reset: an AC may be taken
  logic                 ac_ready;
  logic                 ac_take;
  logic                 cr_take;
  logic                 cd_take;
  logic                 inv_op;

  assign ac_ready = up_q && (state_q == SnIdle);
  assign ac_take  = ac_ready && snoop_req_i.ac_valid;
  assign inv_op  = (snoop_req_i.ac.op == SnoopInv) || (snoop_req_i.ac.op == SnoopCleanInv);
  assign cr_take = snoop_rsp_o.cr_valid && snoop_req_i.cr_ready;
  assign cd_take = snoop_rsp_o.cd_valid && snoop_req_i.cd_ready;

  always_comb begin
    snoop_rsp_o                 = '0;
    snoop_rsp_o.ac_ready        = ac_ready;
    snoop_rsp_o.cr_valid        = (state_q == SnCr) && !ic_pend_q;
    snoop_rsp_o.cr.hit          = hit_q;
    snoop_rsp_o.cr.dirty        = dirty_q;
    snoop_rsp_o.cr.data_follows = follows_q;
    snoop_rsp_o.cd_valid        = (state_q == SnCd);
    snoop_rsp_o.cd.data         = data_q[128*beat_q+:128];
    snoop_rsp_o.cd.last         = (beat_q == 2'd3);
  end

  // From the result to the last CD beat the L2 still waits for this line's data.
  assign busy_o         = (state_q != SnIdle);
  assign op_valid_o     = (state_q == SnOp);
  assign op_o           = op_q;
  assign line_o         = line_q;
  assign ic_inv_valid_o = ic_pend_q;
  assign ic_inv_line_o  = line_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SnIdle: if (ac_take) state_d = SnOp;
      SnOp:   if (op_done_i) state_d = SnCr;
      SnCr:   if (cr_take) state_d = follows_q ? SnCd : SnIdle;
      SnCd:   if (cd_take && (beat_q == 2'd3)) state_d = SnIdle;
      default: state_d = SnIdle;
    endcase
  end

  // ac_ready stays low in reset and in the first cycle after it: the L2 may raise ac_valid from
  // the first edge after its own reset, which can precede the release of this one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SnIdle;
      ic_pend_q <= 1'b0;
      beat_q    <= '0;
      hit_q     <= 1'b0;
      dirty_q   <= 1'b0;
      follows_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (ac_take) begin
        ic_pend_q <= inv_op;
      end else if (ic_inv_ready_i) begin
        ic_pend_q <= 1'b0;
      end
      if (cd_take) begin
        beat_q <= beat_q + 1'b1;
      end
      if ((state_q == SnOp) && op_done_i) begin
        hit_q     <= res_hit_i;
        dirty_q   <= res_dirty_i;
        follows_q <= res_data_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ac_take) begin
      op_q   <= snoop_req_i.ac.op;
      line_q <= snoop_req_i.ac.line_addr;
    end
    if ((state_q == SnOp) && op_done_i && res_data_i) begin
      data_q <= data_i;
    end
  end

`ifndef SYNTHESIS
  // One CR per AC, in order: at most one snoop is open between an AC and its CR.
  logic [1:0] open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 2'(ac_take) - 2'(cr_take);
    end
  end
  a_cr_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q <= 2'd1)
  else $error("elm_dcache_snoop: CR count differs from AC count");
  a_cr_only_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cr_take |-> (open_q == 2'd1))
  else $error("elm_dcache_snoop: CR without an AC");
  a_cr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snoop_rsp_o.cr_valid && !snoop_req_i.cr_ready |=>
      snoop_rsp_o.cr_valid && $stable(
      snoop_rsp_o.cr
  ))
  else $error("elm_dcache_snoop: CR dropped or changed before ready");
  a_cd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snoop_rsp_o.cd_valid && !snoop_req_i.cd_ready |=>
      snoop_rsp_o.cd_valid && $stable(
      snoop_rsp_o.cd
  ))
  else $error("elm_dcache_snoop: CD dropped or changed before ready");
  a_ic_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ic_inv_valid_o && !ic_inv_ready_i |=> ic_inv_valid_o && $stable(
      ic_inv_line_o
  ))
  else $error("elm_dcache_snoop: I-cache invalidation dropped before ready");
  a_ac_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snoop_rsp_o.ac_ready |-> (state_q == SnIdle) && !busy_o)
  else $error("elm_dcache_snoop: AC ready while a snoop is open");
  a_done_in_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_done_i |-> (state_q == SnOp))
  else $error("elm_dcache_snoop: controller result without a snoop");
`endif

endmodule
