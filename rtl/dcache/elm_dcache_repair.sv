// elm_dcache_repair: repair slot of the D-cache maintenance controller.
// Holds one repair until the controller runs it (go_i, in an Idle cycle with the RMW pipeline
// empty): a load pipe's report from M2 (a single error to scrub, a double error in a clean
// line or a tag parity error to invalidate) or a tag parity error found by the store or
// atomic lookup (the first failing way, as read); the load pipe's report wins when both come
// in one cycle. A report arriving while the slot is full is dropped: the error is seen again
// by the next access to the row, which reports it anew.
// Latency: the slot fills at the edge after the report. Handshakes: busy_o while full.
module elm_dcache_repair
  import elm_pkg::*;
#(
    parameter elm_cfg_t     Cfg  = ElmCfgApplication,
    localparam int unsigned Ways = Cfg.DcacheWays,
    localparam int unsigned SetW = PageOffW - LineOffW,
    localparam int unsigned TagW = PaddrW - PageOffW
) (
    // Clock and reset
    input  logic            clk_i,        // clock
    input  logic            rst_ni,       // asynchronous reset
    // Report of a load pipe
    input  logic            ld_valid_i,   // new report (slot empty)
    input  logic            ld_scrub_i,   // scrub (else invalidate)
    input  logic            ld_ecc_i,     // invalidate for a data double error
    input  logic [SetW-1:0] ld_set_i,     // set
    input  logic [Ways-1:0] ld_way_i,     // one-hot way
    input  logic [1:0]      ld_bank_i,    // bank (scrub)
    input  logic [TagW-1:0] ld_tag_i,     // tag as read
    // Tag parity error of the store or atomic lookup
    input  logic            lk_valid_i,   // posted in this cycle
    input  logic [SetW-1:0] lk_set_i,     // set read
    input  logic [Ways-1:0] lk_way_i,     // first failing way
    input  logic [TagW-1:0] lk_tag_i,     // its tag as read
    // Slot
    input  logic            go_i,         // the controller runs the repair
    output logic            valid_o,      // the slot is full
    output logic            scrub_o,      // scrub the row
    output logic            ecc_o,        // invalidation for a data double error
    output logic [SetW-1:0] set_o,        // set
    output logic [Ways-1:0] way_o,        // way
    output logic [1:0]      bank_o,       // bank
    output logic [TagW-1:0] tag_o         // tag as reported
);

  logic valid_q;

  assign valid_o = valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (go_i) begin
      valid_q <= 1'b0;
    end else if (!valid_q && (ld_valid_i || lk_valid_i)) begin
      valid_q <= 1'b1;
    end
  end

  // Payload: a load pipe report wins over the store lookup.
  always_ff @(posedge clk_i) begin
    if (!valid_q && ld_valid_i) begin
      scrub_o <= ld_scrub_i;
      ecc_o   <= ld_ecc_i;
      set_o   <= ld_set_i;
      way_o   <= ld_way_i;
      bank_o  <= ld_bank_i;
      tag_o   <= ld_tag_i;
    end else if (!valid_q && lk_valid_i) begin
      scrub_o <= 1'b0;
      ecc_o   <= 1'b0;
      set_o   <= lk_set_i;
      way_o   <= lk_way_i;
      bank_o  <= '0;
      tag_o   <= lk_tag_i;
    end
  end

`ifndef SYNTHESIS
  a_go_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_i |-> valid_q)
  else $error("elm_dcache_repair: repair run from an empty slot");
  a_way_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> $onehot(way_o))
  else $error("elm_dcache_repair: repair way not one-hot");
`endif

endmodule
