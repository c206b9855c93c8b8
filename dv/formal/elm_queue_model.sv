// elm_queue_model: reference model of a first-in first-out queue for the FIFO and skid
// buffer properties, written from their headers (not from their RTL): a shift register
// whose entry 0 is the head, so it shares no pointer logic with the circular buffer.
// push_i and pop_i are the handshakes seen at the ports of the block under check. flush_i
// empties the queue (a push in the same cycle is dropped). With FallThrough = 1 a push to an
// empty queue that is popped in the same cycle passes through and is never stored.
// head_o and count_o describe the state before the edge.
module elm_queue_model #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    parameter bit FallThrough = 1'b0,
    localparam int unsigned CntW = $clog2(Depth + 1)
) (
    input  logic            clk_i,    // clock
    input  logic            rst_ni,   // asynchronous reset, active low
    input  logic            flush_i,  // drop all entries
    input  logic            push_i,   // entry accepted at the input
    input  T                data_i,   // accepted entry
    input  logic            pop_i,    // entry taken at the output
    output T                head_o,   // oldest entry (valid when count_o != 0)
    output logic [CntW-1:0] count_o   // number of entries held
);

  T                q_q     [Depth];
  T                q_d     [Depth];
  logic [CntW-1:0] count_q;
  logic [CntW-1:0] count_d;
  logic            passes;

  // An entry that passes straight through an empty fall-through queue is never held.
  assign passes = FallThrough && (count_q == '0) && push_i && pop_i;

  always_comb begin
    q_d     = q_q;
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (!passes) begin
      if (pop_i && count_q != '0) begin
        for (int unsigned i = 0; i + 1 < Depth; i++) begin
          q_d[i] = q_q[i+1];
        end
        count_d = count_d - 1'b1;
      end
      if (push_i) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          if (CntW'(i) == count_d) begin
            q_d[i] = data_i;
          end
        end
        count_d = count_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    q_q <= q_d;
  end

  assign head_o  = q_q[0];
  assign count_o = count_q;

endmodule
