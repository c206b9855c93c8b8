// elm_sync_handshake: multi-bit payload crossing with a 4-phase request/acknowledge.
// Source: an accepted beat (src_valid_i && src_ready_o) is captured in a source register and
// req is raised. Destination: the synchronized req gives dst_valid_o; on dst_ready_i the
// destination raises ack. The source drops req on the synchronized ack, the destination
// drops ack on the synchronized low req; src_ready_o returns once ack is seen low.
// The payload register does not change from the req rise until the ack fall has been seen,
// so dst_data_o is read directly from it (constrain that path with a max-delay, no
// synchronizer on the data bits).
// Latency: dst_valid_o Stages + 1 destination cycles after the accept; the next beat can be
// accepted about 2 * (Stages + 1) cycles of each clock later (one beat per full handshake).
// SVA: valid held and data stable until ready on both sides (source side is a requirement).
module elm_sync_handshake #(
    parameter type T = logic [7:0],
    parameter int unsigned Stages = 2
) (
    // Source domain
    input  logic src_clk_i,    // source clock
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic src_rst_ni,   // source asynchronous reset, active low
    /* verilator lint_on SYNCASYNCNET */
    input  logic src_valid_i,  // source has a beat
    output logic src_ready_o,  // crossing idle, beat accepted
    input  T     src_data_i,   // source payload
    // Destination domain
    input  logic dst_clk_i,    // destination clock
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic dst_rst_ni,   // destination asynchronous reset, active low
    /* verilator lint_on SYNCASYNCNET */
    output logic dst_valid_o,  // beat available in the destination
    input  logic dst_ready_i,  // destination takes the beat
    output T     dst_data_o    // payload (stable while dst_valid_o)
);

  if (Stages < 2) begin : gen_chk_stages
    $fatal(1, "elm_sync_handshake: Stages must be at least 2");
  end
  if ($bits(T) < 1) begin : gen_chk_type
    $fatal(1, "elm_sync_handshake: T must have at least one bit");
  end

  logic src_req_q;
  logic src_req_d;
  logic src_ack;
  logic src_accept;
  T     src_data_q;
  logic dst_req;
  logic dst_ack_q;
  logic dst_ack_d;

  // Source side: idle when both req and the returned ack are low.
  assign src_ready_o = !src_req_q && !src_ack;
  assign src_accept  = src_valid_i && src_ready_o;

  always_comb begin
    src_req_d = src_req_q;
    if (src_accept) begin
      src_req_d = 1'b1;
    end else if (src_ack) begin
      src_req_d = 1'b0;
    end
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else begin
      src_req_q <= src_req_d;
    end
  end

  // Payload register: loads only while idle, so it is stable during the whole handshake.
  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_data_q <= src_data_i;
    end
  end

  elm_sync #(
      .Stages    (Stages),
      .ResetValue(1'b0)
  ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req)
  );

  // Destination side: ack rises when the beat is taken, falls when req is seen low.
  assign dst_valid_o = dst_req && !dst_ack_q;
  assign dst_data_o  = src_data_q;

  always_comb begin
    dst_ack_d = dst_ack_q;
    if (dst_valid_o && dst_ready_i) begin
      dst_ack_d = 1'b1;
    end else if (!dst_req) begin
      dst_ack_d = 1'b0;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q <= 1'b0;
    end else begin
      dst_ack_q <= dst_ack_d;
    end
  end

  elm_sync #(
      .Stages    (Stages),
      .ResetValue(1'b0)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack)
  );

`ifndef SYNTHESIS
  a_src_valid_held :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
      src_valid_i && !src_ready_o |=> src_valid_i)
  else $error("elm_sync_handshake: src_valid_i dropped before ready");

  a_src_data_stable :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
      src_valid_i && !src_ready_o |=> $stable(
      src_data_i
  ))
  else $error("elm_sync_handshake: src_data_i changed before ready");

  a_dst_valid_held :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
      dst_valid_o && !dst_ready_i |=> dst_valid_o)
  else $error("elm_sync_handshake: dst_valid_o dropped before ready");

  a_dst_data_stable :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
      dst_valid_o && !dst_ready_i |=> $stable(
      dst_data_o
  ))
  else $error("elm_sync_handshake: dst_data_o changed before ready");
`endif

endmodule
