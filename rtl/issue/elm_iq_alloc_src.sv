// elm_iq_alloc_src: readiness of one source of a uop entering an issue queue.
// The rename busy bit is the registered table: it includes the wakeups and cancels up to the
// previous cycle. A wakeup of this cycle makes the source ready (it wins over the busy bit);
// a cancel of this cycle is applied in the next cycle by the entry (elm_iq_src, late
// cancel). A register that the busy table shows ready may still carry load speculation: it
// was woken in the last cycles by a speculative wakeup. It is compared with the recent
// speculative wakeups (port wakeups of the last cycle, load wakeups of the last two) to
// inherit their mask; a recent wakeup already known to be cancelled (dead) makes the source
// wait for the producer's next wakeup.
// Latency: combinational. Handshake: none.
module elm_iq_alloc_src
  import elm_pkg::*;
#(
    parameter int unsigned NumWb = 4,  // wakeup tags of this cycle
    parameter int unsigned NumRc = 4,  // recent speculative wakeups
    parameter int unsigned SpecW = 6   // load-speculation mask width
) (
    // Source of the incoming uop
    input  logic                          needed_i,   // integer register source
    input  elm_preg_t                     preg_i,
    input  logic                          busy_i,     // from the rename busy table
    // Wakeups of this cycle (spec in the consumer's next-cycle form)
    input  logic      [NumWb-1:0]         wk_valid_i,
    input  elm_preg_t [NumWb-1:0]         wk_pdst_i,
    input  logic      [NumWb-1:0][SpecW-1:0] wk_spec_i,
    // Recent speculative wakeups (spec in next-cycle form; dead: already cancelled)
    input  logic      [NumRc-1:0]         rc_valid_i,
    input  elm_preg_t [NumRc-1:0]         rc_pdst_i,
    input  logic      [NumRc-1:0][SpecW-1:0] rc_spec_i,
    input  logic      [NumRc-1:0]         rc_dead_i,
    // Entry state to store
    output logic                          rdy_o,
    output logic      [SpecW-1:0]         spec_o
);

  if (NumWb < 1) begin : gen_chk_numwb
    $fatal(1, "elm_iq_alloc_src: NumWb must be at least 1");
  end
  if (NumRc < 1) begin : gen_chk_numrc
    $fatal(1, "elm_iq_alloc_src: NumRc must be at least 1");
  end
  if (SpecW < 1) begin : gen_chk_specw
    $fatal(1, "elm_iq_alloc_src: SpecW must be at least 1");
  end

  logic             wk_hit;
  logic [SpecW-1:0] wk_spec;
  logic             rc_hit;
  logic             rc_dead;
  logic [SpecW-1:0] rc_spec;

  always_comb begin
    wk_hit  = 1'b0;
    wk_spec = '0;
    for (int unsigned w = 0; w < NumWb; w++) begin
      if (wk_valid_i[w] && (wk_pdst_i[w] == preg_i)) begin
        wk_hit = 1'b1;
        wk_spec |= wk_spec_i[w];
      end
    end
  end

  always_comb begin
    rc_hit  = 1'b0;
    rc_dead = 1'b0;
    rc_spec = '0;
    for (int unsigned r = 0; r < NumRc; r++) begin
      if (rc_valid_i[r] && (rc_pdst_i[r] == preg_i)) begin
        rc_hit = 1'b1;
        rc_dead |= rc_dead_i[r];
        rc_spec |= rc_spec_i[r];
      end
    end
  end

  always_comb begin
    rdy_o  = 1'b1;
    spec_o = '0;
    if (!needed_i) begin
      rdy_o = 1'b1;
    end else if (wk_hit) begin
      spec_o = wk_spec;
    end else if (busy_i) begin
      rdy_o = 1'b0;
    end else if (rc_hit) begin
      rdy_o  = !rc_dead;
      spec_o = rc_dead ? '0 : rc_spec;
    end
  end

endmodule
