// elm_dcache_snoop_props: properties of the D-cache snoop responder, bound into
// elm_dcache_snoop (elm_dcache_snoop_props_bind.sv), against a reference model of the open
// snoop: its op and line from the AC, the result the maintenance controller returned, the CR
// sent and the CD beats sent. With FORMAL (SymbiYosys, elm_dcache_snoop.sby) each property is
// an immediate assertion and the controller's rule an assumption; otherwise (Verilator) both
// are concurrent assertions.
// Rule of the environment (the maintenance controller):
//   r_done       op_done_i only while op_valid_o, once per snoop
// Properties:
//   p_one        an AC is taken only when the previous snoop is fully answered (its CR, and
//                its four CD beats when data follows): one open snoop at a time, so every
//                response belongs to the oldest request
//   p_op         while the snoop waits for the controller, op_o and line_o are its AC's
//   p_cr         a CR is sent once per snoop, after the controller's result, with that result
//                (hit, dirty, data_follows), and after the I-cache took an invalidating op
//   p_cd         CD beats only after a CR with data_follows, four of them in line order with
//                last on the fourth, each the line's 128-bit row from the result
//   p_held       CR, CD and the I-cache invalidation stay valid with a stable payload until
//                ready
//   p_ic         an invalidating op sends one I-cache invalidation of its line; other ops none
//   p_busy       busy_o is high exactly while a snoop is open
//   p_ready      ac_ready is high exactly while no snoop is open, and never in the first cycle
//                after reset (no AC is taken before the responder is out of reset)
module elm_dcache_snoop_props
  import elm_pkg::*;
#(
    localparam int unsigned LineW = PaddrW - LineOffW,
    localparam int unsigned DataW = LineBytes * 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input elm_snoop_req_t        snoop_req_i,
    input elm_snoop_rsp_t        snoop_rsp_o,
    input logic                  op_valid_o,
    input elm_snoop_op_e         op_o,
    input logic      [LineW-1:0] line_o,
    input logic                  op_done_i,
    input logic                  res_hit_i,
    input logic                  res_dirty_i,
    input logic                  res_data_i,
    input logic      [DataW-1:0] data_i,
    input logic                  busy_o,
    input logic                  ic_inv_valid_o,
    input logic      [LineW-1:0] ic_inv_line_o,
    input logic                  ic_inv_ready_i
);

  localparam int unsigned RowW = AxiDataW;

  // model of the open snoop
  logic                 m_up_q;      // a cycle after reset has passed
  logic                 m_open_q;
  elm_snoop_op_e        m_op_q;
  logic     [LineW-1:0] m_line_q;
  logic                 m_res_q;     // the controller's result is in
  logic                 m_hit_q;
  logic                 m_dirty_q;
  logic                 m_follows_q;
  logic     [DataW-1:0] m_data_q;
  logic                 m_cr_q;      // its CR was sent
  logic     [2:0]       m_beats_q;   // CD beats sent
  logic                 m_ic_q;      // its I-cache invalidation was taken
  // previous cycle, for the hold rules
  logic                 cr_wait_q;
  elm_snoop_cr_t        cr_prev_q;
  logic                 cd_wait_q;
  elm_snoop_cd_t        cd_prev_q;
  logic                 ic_wait_q;
  logic     [LineW-1:0] ic_line_prev_q;

  logic ac_hs, cr_hs, cd_hs, ic_hs, inv_op, done_last;

  assign ac_hs  = snoop_req_i.ac_valid && snoop_rsp_o.ac_ready;
  assign cr_hs  = snoop_rsp_o.cr_valid && snoop_req_i.cr_ready;
  assign cd_hs  = snoop_rsp_o.cd_valid && snoop_req_i.cd_ready;
  assign ic_hs  = ic_inv_valid_o && ic_inv_ready_i;
  assign inv_op = (m_op_q == SnoopInv) || (m_op_q == SnoopCleanInv);
  // the snoop is fully answered with this handshake
  assign done_last = (cr_hs && !m_follows_q) || (cd_hs && m_beats_q == 3'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_up_q    <= 1'b0;
      m_open_q  <= 1'b0;
      m_res_q   <= 1'b0;
      m_cr_q    <= 1'b0;
      m_beats_q <= '0;
      m_ic_q    <= 1'b0;
      cr_wait_q <= 1'b0;
      cd_wait_q <= 1'b0;
      ic_wait_q <= 1'b0;
    end else begin
      m_up_q <= 1'b1;
      if (ac_hs) begin
        m_open_q  <= 1'b1;
        m_res_q   <= 1'b0;
        m_cr_q    <= 1'b0;
        m_beats_q <= '0;
        m_ic_q    <= 1'b0;
      end else begin
        if (done_last) m_open_q <= 1'b0;
        if (op_done_i) m_res_q <= 1'b1;
        if (cr_hs) m_cr_q <= 1'b1;
        if (cd_hs) m_beats_q <= m_beats_q + 3'd1;
        if (ic_hs) m_ic_q <= 1'b1;
      end
      cr_wait_q <= snoop_rsp_o.cr_valid && !snoop_req_i.cr_ready;
      cd_wait_q <= snoop_rsp_o.cd_valid && !snoop_req_i.cd_ready;
      ic_wait_q <= ic_inv_valid_o && !ic_inv_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ac_hs) begin
      m_op_q   <= snoop_req_i.ac.op;
      m_line_q <= snoop_req_i.ac.line_addr;
    end
    if (op_done_i) begin
      m_hit_q     <= res_hit_i;
      m_dirty_q   <= res_dirty_i;
      m_follows_q <= res_data_i;
      m_data_q    <= data_i;
    end
    cr_prev_q      <= snoop_rsp_o.cr;
    cd_prev_q      <= snoop_rsp_o.cd;
    ic_line_prev_q <= ic_inv_line_o;
  end

  logic r_done;
  logic p_one, p_op, p_cr, p_cd, p_held, p_ic, p_busy, p_ready;

  assign r_done = !op_done_i || (op_valid_o && m_open_q && !m_res_q);

  assign p_one = !ac_hs || !m_open_q;
  assign p_op = !op_valid_o || (m_open_q && !m_res_q && op_o == m_op_q && line_o == m_line_q);
  assign p_cr = !snoop_rsp_o.cr_valid ||
      (m_open_q && m_res_q && !m_cr_q && (m_ic_q || !inv_op) &&
       snoop_rsp_o.cr.hit == m_hit_q && snoop_rsp_o.cr.dirty == m_dirty_q &&
       snoop_rsp_o.cr.data_follows == m_follows_q);
  assign p_cd = !snoop_rsp_o.cd_valid ||
      (m_open_q && m_cr_q && m_follows_q && m_beats_q < 3'd4 &&
       snoop_rsp_o.cd.last == (m_beats_q == 3'd3) &&
       snoop_rsp_o.cd.data == m_data_q[RowW*m_beats_q[1:0]+:RowW]);
  assign p_held = (!cr_wait_q || (snoop_rsp_o.cr_valid && snoop_rsp_o.cr == cr_prev_q)) &&
      (!cd_wait_q || (snoop_rsp_o.cd_valid && snoop_rsp_o.cd == cd_prev_q)) &&
      (!ic_wait_q || (ic_inv_valid_o && ic_inv_line_o == ic_line_prev_q));
  assign p_ic = !ic_inv_valid_o || (m_open_q && inv_op && !m_ic_q && ic_inv_line_o == m_line_q);
  assign p_busy = busy_o == m_open_q;
  assign p_ready = snoop_rsp_o.ac_ready == (m_up_q && !m_open_q);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (r_done);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (p_one);
      assert (p_op);
      assert (p_cr);
      assert (p_cd);
      assert (p_held);
      assert (p_ic);
      assert (p_busy);
      assert (p_ready);
    end
  end
`else
  r_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_done)
  else $error("elm_dcache_snoop_props: controller result without a waiting snoop");
  p_one_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_one)
  else $error("elm_dcache_snoop_props: AC taken before the previous snoop was answered");
  p_op_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_op)
  else $error("elm_dcache_snoop_props: op or line to the controller differs from the AC");
  p_cr_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_cr)
  else $error("elm_dcache_snoop_props: CR early, twice or with a wrong result");
  p_cd_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_cd)
  else $error("elm_dcache_snoop_props: CD beat out of place or with wrong data");
  p_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_held)
  else $error("elm_dcache_snoop_props: valid dropped or payload changed before ready");
  p_ic_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ic)
  else $error("elm_dcache_snoop_props: I-cache invalidation out of place");
  p_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_busy)
  else $error("elm_dcache_snoop_props: busy_o differs from the open snoop");
  p_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ready)
  else $error("elm_dcache_snoop_props: AC ready after reset too early or with a snoop open");
`endif

endmodule
