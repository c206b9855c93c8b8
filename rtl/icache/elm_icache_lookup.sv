// elm_icache_lookup: F2 stage of the I-cache: the F2 registers, the tag compare against the
// ITLB's physical address, the way-prediction and parity checks, the decision and the
// response. Each F2 request is answered (resp_o: hit in the predicted way, fault, or a row
// forwarded from a miss slot), held (a miss waits for its row in a slot; first cycle: a slot
// is allocated, alloc_o) or replayed (ITLB miss, hit in another way: the predictor is updated,
// a slot of the line still draining, no free slot). kill_o (hold or replay) drops F1 and F0.
// A held request keeps its physical line (the ITLB answers only in the first F2 cycle).
// Parity: a bad tag in a valid way, or bad data in the predicted hit way, invalidates the way
// (inv_valid_o, inv_mask_o), raises err_o one cycle later (SevCorrected) and is a miss.
// Latency: the response is combinational in F2, two cycles after the request in F0; F1 is
// loaded into F2 when it is valid and not killed. Handshake: none (never back-pressured);
// flush_i drops F2 and its response.
// SVA: one decision per F2 request, one hit way, ITLB response present in the first cycle.
module elm_icache_lookup
  import elm_pkg::*;
  import elm_icache_pkg::*;
#(
    parameter int unsigned Ways = 4,
    parameter int unsigned Sets = 128,
    localparam int unsigned IdxW = $clog2(Sets),
    localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned PpnW = PaddrW - PageOffW,
    localparam int unsigned TagW = PpnW + 1  // physical page number and parity
) (
    // Clock and reset
    input  logic                       clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // F1: request, predicted way, the arrays' read data and the set's valid bits
    input  logic                       f1_valid_i,
    input  elm_pc_t                    f1_vaddr_i,
    input  logic [WayW-1:0]            f1_way_i,
    input  logic [Ways-1:0][TagW-1:0]  f1_tags_i,
    input  logic [RowW-1:0]            f1_row_i,
    input  logic [Ways-1:0]            f1_vbits_i,
    input  logic                       flush_i,       // drop every request in flight
    // ITLB result for the F2 request (first F2 cycle)
    input  elm_tlb_rsp_t               tlb_i,
    // Miss slots: lookup of the F2 line and row, demand allocation
    input  logic                       lk_match_i,
    input  logic                       lk_ready_i,
    input  logic [RowDataW-1:0]        lk_data_i,
    input  elm_pdc_t [FetchParcels-1:0] lk_pdc_i,
    input  logic                       lk_err_i,
    input  logic                       lk_pend_i,
    input  logic                       alloc_ok_i,
    output logic                       alloc_o,
    // F2 request (vaddr_o also gives the set and row of the allocation and of the updates)
    output logic                       f2_valid_o,
    output logic                       f2_hold_o,     // held miss (flop)
    output elm_pc_t                    f2_vaddr_o,
    output logic [PaddrW-1:LineOffW]   f2_line_o,
    // Decision
    output logic                       resp_o,        // answered (pops the pending queue)
    output logic                       hold_o,
    output logic                       replay_o,
    output logic                       kill_o,        // hold or replay: drop F1 and F0
    // Valid bits and way predictor of the F2 set
    output logic                       inv_valid_o,
    output logic [Ways-1:0]            inv_mask_o,
    output logic                       wp_upd_o,
    output logic [WayW-1:0]            wp_way_o,
    // Fetch response
    output logic                       ic_rsp_valid_o,
    output elm_ic_rsp_t                ic_rsp_o,
    // Parity error event
    output elm_err_event_t             err_o
);

  import elm_isa_pkg::*;

  if (ParDataW * RowParGroups != RowDataW || ParPdcW * RowParGroups != PdcRowW) begin : gen_chk_row
    $fatal(1, "elm_icache_lookup: the row does not split into equal parity groups");
  end
  if ((1 << IdxW) != Sets) begin : gen_chk_sets
    $fatal(1, "elm_icache_lookup: Sets must be a power of two");
  end

  typedef logic [PaddrW-1:LineOffW] line_t;
  typedef logic [PpnW-1:0] ppn_t;
  typedef logic [WayW-1:0] way_t;
  typedef elm_pdc_t [FetchParcels-1:0] pdc_row_t;

  // ---------------------------------------------------------------------------------------------
  // F2 registers
  // ---------------------------------------------------------------------------------------------
  logic                      f2_valid_q;
  logic                      f2_hold_q;
  elm_pc_t                   f2_vaddr_q;
  way_t                      f2_way_q;
  logic [Ways-1:0][TagW-1:0] f2_tags_q;
  logic [RowW-1:0]           f2_row_q;
  logic [Ways-1:0]           f2_vbits_q;
  line_t                     hold_line_q;

  logic                      d_resp;
  logic                      d_hold;
  logic                      d_replay;
  logic                      kill;
  logic                      f2_valid_d;
  logic                      f2_hold_d;
  logic                      f2_load;

  assign kill       = d_hold || d_replay;
  assign f2_hold_d  = !flush_i && d_hold;
  assign f2_valid_d = !flush_i && (d_hold || (f1_valid_i && !kill));
  assign f2_load    = f1_valid_i && !kill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_hold_q  <= 1'b0;
    end else begin
      f2_valid_q <= f2_valid_d;
      f2_hold_q  <= f2_hold_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f2_load) begin
      f2_vaddr_q <= f1_vaddr_i;
      f2_way_q   <= f1_way_i;
      f2_tags_q  <= f1_tags_i;
      f2_row_q   <= f1_row_i;
      f2_vbits_q <= f1_vbits_i;
    end
    if (d_hold && !f2_hold_q) begin
      hold_line_q <= tlb_i.paddr[PaddrW-1:LineOffW];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tag compare, way and parity check
  // ---------------------------------------------------------------------------------------------
  line_t                   f2_line;
  ppn_t                    f2_ppn;
  logic [Ways-1:0]         tag_bad;
  logic [Ways-1:0]         hit_vec;
  logic [Ways-1:0]         tag_err;
  logic                    data_bad;
  logic [RowParGroups-1:0] data_par_bad;
  logic                    pred_hit;
  logic [RowDataW-1:0]     f2_data;
  logic [PdcRowW-1:0]      f2_pdc;
  logic [RowParGroups-1:0] f2_par;
  way_t                    hit_way;

  assign f2_line = f2_hold_q ? hold_line_q : tlb_i.paddr[PaddrW-1:LineOffW];
  assign f2_ppn  = f2_line[PaddrW-1:PageOffW];
  assign f2_data = f2_row_q[RowDataW-1:0];
  assign f2_pdc  = f2_row_q[RowDataW+:PdcRowW];
  assign f2_par  = f2_row_q[RowW-1-:RowParGroups];

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      tag_bad[w] = ^f2_tags_q[w];
      hit_vec[w] = f2_vbits_q[w] && !tag_bad[w] && (f2_tags_q[w][PpnW-1:0] == f2_ppn);
      tag_err[w] = f2_vbits_q[w] && tag_bad[w];
    end
  end

  assign data_par_bad = elm_ic_row_parity(f2_data, f2_pdc) ^ f2_par;
  assign data_bad     = |data_par_bad;
  assign pred_hit     = hit_vec[f2_way_q];

  always_comb begin
    hit_way = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (hit_vec[w]) begin
        hit_way = way_t'(w);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------------------------
  logic       f2_first;
  logic       d_fwd;
  logic       d_fault;
  exc_cause_e d_cause;
  logic       d_wp_upd;
  logic       d_alloc;
  logic       par_event;
  logic [Ways-1:0] d_inv;

  assign f2_first = f2_valid_q && !f2_hold_q;

  always_comb begin
    d_resp    = 1'b0;
    d_hold    = 1'b0;
    d_replay  = 1'b0;
    d_fwd     = 1'b0;
    d_fault   = 1'b0;
    d_cause   = ExcInstrAccess;
    d_wp_upd  = 1'b0;
    d_inv     = '0;
    d_alloc   = 1'b0;
    par_event = 1'b0;
    if (f2_first) begin
      if (!tlb_i.hit) begin
        d_replay = 1'b1;
      end else if (tlb_i.page_fault) begin
        d_resp  = 1'b1;
        d_fault = 1'b1;
        d_cause = ExcInstrPage;
      end else if (tlb_i.access_fault || !tlb_i.pma.cacheable) begin
        d_resp  = 1'b1;
        d_fault = 1'b1;
      end else begin
        d_inv = tag_err;
        if (pred_hit && data_bad) begin
          d_inv[f2_way_q] = 1'b1;
        end
        par_event = (tag_err != '0) || (pred_hit && data_bad);
        if (pred_hit && !data_bad) begin
          d_resp = 1'b1;
        end else if ((hit_vec != '0) && !pred_hit) begin
          d_wp_upd = 1'b1;
          d_replay = 1'b1;
        end else if (lk_match_i) begin
          d_resp  = lk_ready_i;
          d_hold  = !lk_ready_i;
          d_fwd   = 1'b1;
          d_fault = lk_err_i;
        end else if (lk_pend_i) begin
          // A slot of this line stopped by FENCE.I or a snoop is still receiving beats: wait
          // until it drains, then allocate a new refill.
          d_replay = 1'b1;
        end else if (alloc_ok_i) begin
          d_alloc = 1'b1;
          d_hold  = 1'b1;
        end else begin
          d_replay = 1'b1;
        end
      end
    end else if (f2_valid_q) begin
      // Held miss: wait for the row in the slot; a slot that went away (prefetch found the
      // line present, or no fill) sends the request back through the arrays.
      if (lk_match_i) begin
        d_resp  = lk_ready_i;
        d_hold  = !lk_ready_i;
        d_fwd   = 1'b1;
        d_fault = lk_err_i;
      end else begin
        d_replay = 1'b1;
      end
    end
  end

  assign alloc_o     = d_alloc;
  assign f2_valid_o  = f2_valid_q;
  assign f2_hold_o   = f2_hold_q;
  assign f2_vaddr_o  = f2_vaddr_q;
  assign f2_line_o   = f2_line;
  assign resp_o      = d_resp;
  assign hold_o      = d_hold;
  assign replay_o    = d_replay;
  assign kill_o      = kill;
  assign inv_valid_o = f2_first;
  assign inv_mask_o  = d_inv;
  assign wp_upd_o    = d_wp_upd;
  assign wp_way_o    = hit_way;

  // Response
  assign ic_rsp_valid_o = d_resp && !flush_i;

  always_comb begin
    ic_rsp_o       = '0;
    ic_rsp_o.vaddr = f2_vaddr_q;
    ic_rsp_o.data  = d_fwd ? lk_data_i : f2_data;
    ic_rsp_o.pdc   = d_fwd ? lk_pdc_i : pdc_row_t'(f2_pdc);
    ic_rsp_o.fault = d_fault;
    ic_rsp_o.cause = d_cause;
  end

  // ---------------------------------------------------------------------------------------------
  // Parity error event, one cycle after the check
  // ---------------------------------------------------------------------------------------------
  logic           err_valid_q;
  elm_err_event_t err_pl_q;
  elm_err_event_t err_d;

  always_comb begin
    err_d          = '0;
    err_d.valid    = par_event;
    err_d.src      = (tag_err != '0) ? ErrSrcIcTag : ErrSrcIcData;
    err_d.sev      = SevCorrected;
    err_d.addr     = {f2_line, {LineOffW{1'b0}}};
    err_d.syndrome = 16'({tag_err, data_par_bad});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= par_event;
    end
  end

  always_ff @(posedge clk_i) begin
    if (par_event) begin
      err_pl_q <= err_d;
    end
  end

  always_comb begin
    err_o       = err_pl_q;
    err_o.valid = err_valid_q;
  end

  // Fields of the ITLB response not used by a fetch
  logic unused_tlb;

  assign unused_tlb = ^{tlb_i.valid, tlb_i.paddr[LineOffW-1:0], tlb_i.pma.device,
                        tlb_i.pma.exec, tlb_i.pma.amo, tlb_i.pma.read, tlb_i.pma.write,
                        tlb_i.pma.hit, err_pl_q.valid};

`ifndef SYNTHESIS
  a_tlb_with_f2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2_first |-> tlb_i.valid)
  else $error("elm_icache_lookup: no ITLB response for the F2 request");

  a_one_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2_first |-> $onehot0(hit_vec))
  else $error("elm_icache_lookup: line present in two ways");

  a_one_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({d_resp, d_hold, d_replay}))
  else $error("elm_icache_lookup: F2 decision not unique");

  a_f2_decides :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f2_valid_q |-> d_resp || d_hold || d_replay)
  else $error("elm_icache_lookup: F2 request without a decision");

  a_alloc_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_alloc |-> alloc_ok_i && d_hold)
  else $error("elm_icache_lookup: allocation without a free slot");
`endif

endmodule
