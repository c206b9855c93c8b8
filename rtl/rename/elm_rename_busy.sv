// elm_rename_busy: busy table of one register class (one bit per physical register).
// A register becomes busy when rename allocates it (D1), not busy on a wakeup of its tag,
// and busy again on a cancel (a speculative wakeup withdrawn, for example behind a load
// miss). Dispatch (D2) reads the registered table: the wakeups and cancels of a cycle show
// from the next cycle on. The issue queues match the wakeups of the dispatch cycle
// themselves and apply its cancels one cycle later to the uops dispatched in it (late
// cancel), so that no wakeup or cancel path of the issue units reaches dispatch in its cycle.
// A wakeup wins over a cancel of the same register in the same cycle (the value is
// scheduled again), an allocation over both. Wakeups and cancels carry their class (fp);
// those of the other class are ignored. A commit flush clears every bit: the registers of
// the committed map hold retired values and all others are free (set again when allocated).
// ZeroReg = 1: physical register 0 (integer x0) is never busy.
// Latency: reads combinational from the register; updates at the clock edge.
module elm_rename_busy
  import elm_pkg::*;
#(
    parameter int unsigned NumPregs = 128,
    parameter int unsigned NumRead = 12,
    parameter int unsigned NumAlloc = 4,
    parameter int unsigned NumWb = 4,
    parameter bit IsFp = 1'b0,
    parameter bit ZeroReg = 1'b1
) (
    // Clock and reset
    input  logic                          clk_i,
    input  logic                          rst_ni,  // asynchronous reset, active low
    // Allocation (D1)
    input  logic        [NumAlloc-1:0]    alloc_en_i,
    input  elm_preg_t   [NumAlloc-1:0]    alloc_preg_i,
    // Wakeups and cancels of this cycle
    input  elm_wakeup_t [NumWb-1:0]       wakeup_i,
    input  elm_wakeup_t [NumWb-1:0]       cancel_i,
    // Commit flush
    input  logic                          flush_i,
    // Dispatch reads (D2)
    input  elm_preg_t   [NumRead-1:0]     rd_preg_i,
    output logic        [NumRead-1:0]     rd_busy_o
);

  if (NumPregs > MaxPhysRegs) begin : gen_chk_pregs
    $fatal(1, "elm_rename_busy: NumPregs exceeds MaxPhysRegs");
  end

  logic [NumPregs-1:0] busy_q;
  logic [NumPregs-1:0] wake_vec;
  logic [NumPregs-1:0] cancel_vec;
  logic [NumPregs-1:0] alloc_vec;
  logic [NumPregs-1:0] busy_d;
  logic [NumPregs-1:0] keep_mask;  // register 0 of the integer class is constant

  // Tag decode of the wakeups, cancels and allocations (one compare per register and port)
  always_comb begin
    wake_vec = '0;
    cancel_vec = '0;
    alloc_vec = '0;
    for (int unsigned r = 0; r < NumPregs; r++) begin
      for (int unsigned w = 0; w < NumWb; w++) begin
        if (wakeup_i[w].valid && (wakeup_i[w].fp == IsFp) && (wakeup_i[w].pdst == PregW'(r))) begin
          wake_vec[r] = 1'b1;
        end
        if (cancel_i[w].valid && (cancel_i[w].fp == IsFp) && (cancel_i[w].pdst == PregW'(r))) begin
          cancel_vec[r] = 1'b1;
        end
      end
      for (int unsigned a = 0; a < NumAlloc; a++) begin
        if (alloc_en_i[a] && (alloc_preg_i[a] == PregW'(r))) begin
          alloc_vec[r] = 1'b1;
        end
      end
    end
  end

  assign keep_mask = ZeroReg ? {{(NumPregs - 1) {1'b1}}, 1'b0} : '1;
  assign busy_d = flush_i ? '0 : ((((busy_q | cancel_vec) & ~wake_vec) | alloc_vec) & keep_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  // Read through a table padded to the register-number range
  logic [MaxPhysRegs-1:0] busy_pad;

  assign busy_pad = MaxPhysRegs'(busy_q);

  for (genvar r = 0; r < NumRead; r++) begin : gen_read
    assign rd_busy_o[r] = busy_pad[rd_preg_i[r]];
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Registers allocated, or cancelled and not woken, in the previous cycle (none after a flush)
  logic [NumPregs-1:0] sva_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_set_q <= '0;
    end else begin
      sva_set_q <= flush_i ? '0 : ((alloc_vec | (cancel_vec & ~wake_vec)) & keep_mask);
    end
  end

  a_flush_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> (busy_q == '0))
  else $error("elm_rename_busy: busy bits left after a flush");

  // Allocation wins over a wakeup of the same cycle, a wakeup over a cancel.
  a_alloc_cancel_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_q & sva_set_q) == sva_set_q)
  else $error("elm_rename_busy: allocated or cancelled register not busy");

  if (ZeroReg) begin : gen_sva_zero
    a_zero_not_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q[0])
    else $error("elm_rename_busy: register 0 busy");
  end

  for (genvar a = 0; a < NumAlloc; a++) begin : gen_sva_alloc
    a_alloc_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_en_i[a] |-> (32'(alloc_preg_i[a]) < NumPregs))
    else $error("elm_rename_busy: allocated register out of range");

    // The free list hands out distinct registers within one group.
    for (genvar b = a + 1; b < NumAlloc; b++) begin : gen_pair
      a_alloc_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (alloc_en_i[a] && alloc_en_i[b]) |-> (alloc_preg_i[a] != alloc_preg_i[b]))
      else $error("elm_rename_busy: one register allocated twice in a cycle");
    end
  end
`endif

endmodule
