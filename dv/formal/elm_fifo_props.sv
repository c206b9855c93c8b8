// elm_fifo_props: properties of elm_fifo, checked against elm_queue_model.
// Each property is written twice: with FORMAL defined (SymbiYosys, dv/formal/elm_fifo.sby)
// as an immediate assertion over registered history, otherwise as a concurrent assertion
// (bound to every elm_fifo of the common-cell unit tests by elm_common_props_bind).
//   p_ready   in_ready_o is high exactly when fewer than Depth entries are held
//   p_valid   out_valid_o is high exactly when an entry is held (or falls through)
//   p_data    the output entry is the oldest entry pushed and not yet popped (order, no
//             loss, no duplicate)
//   p_count   count_o equals the number of entries held
//   p_held    out_valid_o stays high until popped or flushed
//   p_stable  out_data_o stays stable until popped or flushed
module elm_fifo_props #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    parameter bit FallThrough = 1'b0,
    localparam int unsigned CntW = $clog2(Depth + 1)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            flush_i,
    input logic            in_valid_i,
    input logic            in_ready_o,
    input T                in_data_i,
    input logic            out_valid_o,
    input logic            out_ready_i,
    input T                out_data_o,
    input logic [CntW-1:0] count_o
);

  localparam logic [CntW-1:0] FullCnt = CntW'(Depth);

  T                m_head;
  logic [CntW-1:0] m_count;
  logic            push;
  logic            pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  elm_queue_model #(
      .T          (T),
      .Depth      (Depth),
      .FallThrough(FallThrough)
  ) u_model (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push),
      .data_i (in_data_i),
      .pop_i  (pop),
      .head_o (m_head),
      .count_o(m_count)
  );

  logic p_ready;
  logic p_valid;
  logic p_data;
  logic p_count;

  assign p_ready = in_ready_o == (m_count != FullCnt);
  assign p_valid = out_valid_o == ((m_count != '0) || (FallThrough && in_valid_i));
  assign p_data  = !out_valid_o || (out_data_o == ((m_count != '0) ? m_head : in_data_i));
  assign p_count = count_o == m_count;

`ifdef FORMAL
  // Registered history for the two-cycle properties
  logic hold_q;
  T     data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= out_valid_o && !out_ready_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= out_data_o;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (p_ready);
      assert (p_valid);
      assert (p_data);
      assert (p_count);
      if (hold_q) begin
        assert (out_valid_o);
        assert (out_data_o == data_q);
      end
    end
  end
`else
  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ready)
  else $error("elm_fifo_props: in_ready_o does not match the entries held");

  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_valid)
  else $error("elm_fifo_props: out_valid_o does not match the entries held");

  a_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_data)
  else $error("elm_fifo_props: output entry is not the oldest entry");

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_count)
  else $error("elm_fifo_props: count_o does not match the entries held");

  a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i |=> out_valid_o)
  else $error("elm_fifo_props: out_valid_o dropped before pop");

  a_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i |=> $stable(
      out_data_o
  ))
  else $error("elm_fifo_props: out_data_o changed before pop");
`endif

endmodule
