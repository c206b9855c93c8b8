// elm_dcache_err: error event of the D-cache maintenance controller, registered.
// Candidates of a cycle, from the least to the most severe kind (the last valid one wins):
// a single error corrected by a store RMW at W; a single error in a line read in V2
// (victim, snooped or atomic line); a tag parity error found by the store or atomic lookup
// (uncorrected when the way was Dirty); a double error at RMW W (uncorrected in a dirty
// line); a repair that finds a reported clean line Dirty (the row's data is lost,
// uncorrected); a double error in V2 (uncorrected, except in an atomic's clean line, which
// is invalidated and refilled); a refill bus error with committed stores waiting (corrected:
// the stores retry; uncorrected: they were retried once and are dropped).
// Latency: one cycle (err_o registered). Handshakes: none.
module elm_dcache_err
  import elm_pkg::*;
#(
    localparam int unsigned SetW  = PageOffW - LineOffW,
    localparam int unsigned TagW  = PaddrW - PageOffW,
    localparam int unsigned LineW = PaddrW - LineOffW,
    localparam int unsigned RowAW = PaddrW - 4,
    localparam int unsigned Banks = BeatsPerLine
) (
    // Clock and reset
    input  logic                   clk_i,         // clock
    input  logic                   rst_ni,        // asynchronous reset
    // RMW pipeline W stage
    input  logic                   w_valid_i,     // W holds a row
    input  logic                   w_scrub_i,     // it is a scrub (reported by the load)
    input  logic                   w_single_i,    // corrected error in D2
    input  logic                   w_double_i,    // double error in D2
    input  logic                   w_dirty_i,     // line Dirty before W
    input  logic [15:0]            w_syn_i,       // syndromes of the row
    input  logic [TagW-1:0]        w_tag_i,       // tag
    input  logic [SetW-1:0]        w_set_i,       // set
    input  logic [1:0]             w_bank_i,      // bank
    // Line read (V2 decode)
    input  logic                   v2_i,          // V2 cycle
    input  logic                   v2_single_i,   // a corrected word
    input  logic                   v2_double_i,   // an uncorrectable word
    input  logic [15:0]            v2_syn_i,      // syndromes of the first row
    input  logic [LineW-1:0]       rd_line_i,     // line read
    input  logic                   rd_amo_i,      // for an atomic
    input  logic                   rd_dirty_i,    // atomic's line was Dirty
    // Tag parity error found by the store or atomic lookup
    input  logic                   lk_par_i,      // posted as a repair in this cycle
    input  logic                   lk_par_dirty_i,  // the first failing way was Dirty
    input  logic                   lk_amo_i,      // the lookup was the atomic's
    input  logic [LineW-1:0]       amo_line_i,    // atomic's line
    input  logic [RowAW-1:0]       st_row_i,      // store's row
    // Repair that keeps a Dirty line reported with a double error
    input  logic                   rep_keep_i,    // line kept, row data lost
    input  logic [TagW-1:0]        rep_tag_i,     // reported tag
    input  logic [SetW-1:0]        rep_set_i,     // set
    input  logic [1:0]             rep_bank_i,    // bank
    // Refill bus error with waiting stores
    input  logic                   fill_err_i,    // refill with a bus error handled
    input  logic [Banks-1:0]       mb_fm_hit_i,   // stores of the line wait
    input  logic                   mb_fm_drop_i,  // they are dropped (second error)
    input  logic [LineW-1:0]       fill_line_i,   // the line
    // Event
    output elm_err_event_t         err_o          // one event per cycle
);

  elm_err_event_t err_d;

  always_comb begin
    err_d = '0;
    if (w_valid_i && !w_scrub_i && w_single_i) begin
      err_d = '{
          valid: 1'b1,
          src: ErrSrcDcData,
          sev: SevCorrected,
          addr: {w_tag_i, w_set_i, w_bank_i, 4'b0000},
          syndrome: w_syn_i
      };
    end
    if (v2_i && v2_single_i) begin
      err_d = '{
          valid: 1'b1,
          src: ErrSrcDcData,
          sev: SevCorrected,
          addr: {rd_line_i, 6'b000000},
          syndrome: v2_syn_i
      };
    end
    if (lk_par_i) begin
      err_d = '{
          valid: 1'b1,
          src: ErrSrcDcTag,
          sev: lk_par_dirty_i ? SevUncorrected : SevCorrected,
          addr: lk_amo_i ? {amo_line_i, 6'b000000} : {st_row_i, 4'b0000},
          syndrome: '0
      };
    end
    if (w_valid_i && !w_scrub_i && w_double_i) begin
      err_d = '{
          valid: 1'b1,
          src: ErrSrcDcData,
          sev: w_dirty_i ? SevUncorrected : SevCorrected,
          addr: {w_tag_i, w_set_i, w_bank_i, 4'b0000},
          syndrome: w_syn_i
      };
    end
    if (rep_keep_i) begin
      // A data double error reported in a clean line, which is Dirty by the repair
      err_d = '{
          valid: 1'b1,
          src: ErrSrcDcData,
          sev: SevUncorrected,
          addr: {rep_tag_i, rep_set_i, rep_bank_i, 4'b0000},
          syndrome: '0
      };
    end
    if (v2_i && v2_double_i) begin
      // Victims and snooped lines read here are dirty; an atomic's line may be clean.
      err_d = '{
          valid: 1'b1,
          src: ErrSrcDcData,
          sev: (rd_amo_i && !rd_dirty_i) ? SevCorrected : SevUncorrected,
          addr: {rd_line_i, 6'b000000},
          syndrome: v2_syn_i
      };
    end
    if (fill_err_i && (|mb_fm_hit_i)) begin
      // Committed stores of a line whose refill failed: retried once, then lost
      err_d = '{
          valid: 1'b1,
          src: ErrSrcBusRead,
          sev: mb_fm_drop_i ? SevUncorrected : SevCorrected,
          addr: {fill_line_i, 6'b000000},
          syndrome: '0
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= err_d;
    end
  end

endmodule
