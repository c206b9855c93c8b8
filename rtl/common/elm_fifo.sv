// elm_fifo: synchronous FIFO built from a circular buffer of flops.
// Depth may be any value >= 1; the read and write pointers wrap by compare with Depth - 1.
// Handshake: valid/ready on both sides; a push happens when in_valid_i && in_ready_o, a pop
// when out_valid_o && out_ready_i.
// Latency: FallThrough = 0: a pushed entry is visible at the output one cycle later;
// in_ready_o and out_valid_o are driven from flops (count compare).
// FallThrough = 1: when the FIFO is empty, in_data_i passes combinationally to the output
// (zero cycles); that adds an in_valid_i -> out_valid_o path, in_ready_o stays flop-based.
// flush_i empties the FIFO at the next edge; a push in the same cycle is dropped (a
// fall-through pop in the same cycle still delivers the entry).
// count_o is the number of stored entries.
// SVA: no store when full, no read when empty, output valid held and data stable until
// popped (unless flushed); with CheckIn = 1 the same is required of the producer.
module elm_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    parameter bit FallThrough = 1'b0,
    // Check that the producer holds in_valid_i and in_data_i until accepted.
    parameter bit CheckIn = 1'b1,
    localparam int unsigned CntW = $clog2(Depth + 1)
) (
    // Clock and reset
    input  logic            clk_i,        // clock
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_ni,       // asynchronous reset, active low
    /* verilator lint_on SYNCASYNCNET */
    input  logic            flush_i,      // drop all entries
    // Input (push) interface
    input  logic            in_valid_i,   // producer has data
    output logic            in_ready_o,   // FIFO can accept
    input  T                in_data_i,    // push data
    // Output (pop) interface
    output logic            out_valid_o,  // FIFO has data
    input  logic            out_ready_i,  // consumer takes data
    output T                out_data_o,   // head entry
    // Status
    output logic [CntW-1:0] count_o       // number of stored entries
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CntW-1:0] FullCnt = CntW'(Depth);

  if (Depth < 1) begin : gen_chk_depth
    $fatal(1, "elm_fifo: Depth must be at least 1");
  end

  T                mem_q      [Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] wr_ptr_d;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] rd_ptr_d;
  logic [CntW-1:0] count_q;
  logic [CntW-1:0] count_d;
  logic            full;
  logic            empty;
  logic            push;
  logic            pop;
  logic            bypass;
  logic            store;
  logic            unload;

  assign full  = (count_q == FullCnt);
  assign empty = (count_q == '0);

  // Handshake outputs
  assign in_ready_o  = !full;
  assign out_valid_o = !empty || (FallThrough && in_valid_i);
  assign out_data_o  = (FallThrough && empty) ? in_data_i : mem_q[rd_ptr_q];
  assign count_o     = count_q;

  assign push   = in_valid_i && in_ready_o;
  assign pop    = out_valid_o && out_ready_i;
  // Fall-through: the entry goes straight to the consumer and is never stored.
  assign bypass = FallThrough && empty;
  assign store  = push && !(bypass && out_ready_i) && !flush_i;
  assign unload = pop && !bypass && !flush_i;

  // Write pointer
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (flush_i) begin
      wr_ptr_d = '0;
    end else if (store) begin
      wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  // Read pointer
  always_comb begin
    rd_ptr_d = rd_ptr_q;
    if (flush_i) begin
      rd_ptr_d = '0;
    end else if (unload) begin
      rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  // Occupancy
  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (store && !unload) begin
      count_d = count_q + 1'b1;
    end else if (unload && !store) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Storage: datapath, write enable only, no reset
  always_ff @(posedge clk_i) begin
    if (store) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store |-> !full)
  else $error("elm_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unload |-> !empty)
  else $error("elm_fifo: pop while empty");

  // Only when the counter has codes above Depth (else the check is constant)
  if ((1 << CntW) - 1 > Depth) begin : gen_chk_count
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCnt)
    else $error("elm_fifo: count out of range");
  end

  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i |=> out_valid_o)
  else $error("elm_fifo: out_valid_o dropped before pop");

  a_out_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i |=> $stable(
      out_data_o
  ))
  else $error("elm_fifo: out_data_o changed before pop");

  if (CheckIn) begin : gen_chk_in
    a_in_valid_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_valid_i && !in_ready_o && !flush_i |=> in_valid_i)
    else $error("elm_fifo: in_valid_i dropped before accept");

    a_in_data_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_valid_i && !in_ready_o && !flush_i |=> $stable(
        in_data_i
    ))
    else $error("elm_fifo: in_data_i changed before accept");
  end
`endif

endmodule
