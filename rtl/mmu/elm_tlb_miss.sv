// elm_tlb_miss: miss slots of a micro-TLB (elm_tlb), one per lookup port. Misses are per page:
// a port whose page (and identity flag) is pending in a slot, or is missed by a lower port in
// the same cycle, replays without a new miss; the others take the free slots in port order,
// and a port that finds none replays. A slot is requested (miss_valid_o until miss_ready_i)
// and then pending until the fill of its page; the one miss port sends the requested slots one
// after the other (it stays on a slot until the slot is accepted). fill_o names the slot that
// the fill answers (never two: the pages of the slots differ).
// Latency: a miss wanted in cycle t is requested from a register in t + 1.
// Handshake: miss_valid_o/miss_ready_i, valid and payload held until accepted.
module elm_tlb_miss
  import elm_pkg::*;
#(
    parameter int unsigned NumPorts = 1
) (
    // Clock and reset
    input  logic                          clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Misses of the lookup ports in this cycle
    input  logic          [NumPorts-1:0]  want_i,
    input  elm_tlb_miss_t [NumPorts-1:0]  miss_i,
    // Miss toward the MMU and its answer
    output logic                          miss_valid_o,
    output elm_tlb_miss_t                 miss_o,
    input  logic                          miss_ready_i,
    input  logic                          fill_valid_i,
    input  logic                          fill_ident_i,
    input  logic          [PageNumW-1:0]  fill_page_i,
    // The fill answers slot k (fill_o[k])
    output logic          [NumPorts-1:0]  fill_o
);

  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  if ((NumPorts < 1) || (NumPorts > 2)) begin : gen_chk_ports
    $fatal(1, "elm_tlb_miss: NumPorts must be 1 or 2");
  end

  logic          [NumPorts-1:0] ms_req_q;
  logic          [NumPorts-1:0] ms_req_d;
  logic          [NumPorts-1:0] ms_pend_q;
  logic          [NumPorts-1:0] ms_pend_d;
  elm_tlb_miss_t [NumPorts-1:0] ms_q;
  logic          [NumPorts-1:0] ms_load;
  elm_tlb_miss_t [NumPorts-1:0] ms_d;
  logic          [NumPorts-1:0] ms_fill;
  logic [PortIdxW-1:0]          send_q;  // slot on the miss port
  logic [PortIdxW-1:0]          send_d;

  // Duplicates: the page is pending, or port 0 misses the same page in this cycle
  logic [NumPorts-1:0] miss_dup;
  logic [NumPorts-1:0] dup_lower;

  assign dup_lower[0] = 1'b0;
  if (NumPorts > 1) begin : gen_dup_lower
    assign dup_lower[1] = want_i[0] && (miss_i[0].ident == miss_i[1].ident) &&
        (miss_i[0].page == miss_i[1].page);
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_dup
    always_comb begin
      miss_dup[p] = dup_lower[p];
      for (int unsigned k = 0; k < NumPorts; k++) begin
        if (ms_pend_q[k] && (ms_q[k].ident == miss_i[p].ident) &&
            (ms_q[k].page == miss_i[p].page)) begin
          miss_dup[p] = 1'b1;
        end
      end
    end
  end

  // Allocation: the ports in order take the free slots
  always_comb begin
    logic [NumPorts-1:0] free;
    logic                taken;
    free    = ~ms_pend_q;
    ms_load = '0;
    ms_d    = ms_q;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      taken = 1'b0;
      for (int unsigned k = 0; k < NumPorts; k++) begin
        if (want_i[p] && !miss_dup[p] && !taken && free[k]) begin
          ms_load[k] = 1'b1;
          ms_d[k]    = miss_i[p];
          free[k]    = 1'b0;
          taken      = 1'b1;
        end
      end
    end
  end

  // Request and pending flags, miss port select
  always_comb begin
    for (int unsigned k = 0; k < NumPorts; k++) begin
      ms_fill[k] = fill_valid_i && ms_pend_q[k] && !ms_req_q[k] &&
          (ms_q[k].ident == fill_ident_i) && (ms_q[k].page == fill_page_i);
    end
    ms_req_d  = ms_req_q;
    ms_pend_d = ms_pend_q & ~ms_fill;
    if (miss_valid_o && miss_ready_i) begin
      ms_req_d[send_q] = 1'b0;
    end
    ms_req_d  = ms_req_d | ms_load;
    ms_pend_d = ms_pend_d | ms_load;
    // the miss port stays on its slot until accepted, then moves to the lowest requested one
    send_d = send_q;
    if (!ms_req_d[send_q]) begin
      for (int k = NumPorts - 1; k >= 0; k--) begin
        if (ms_req_d[k]) begin
          send_d = PortIdxW'(k);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ms_req_q  <= '0;
      ms_pend_q <= '0;
      send_q    <= '0;
    end else begin
      ms_req_q  <= ms_req_d;
      ms_pend_q <= ms_pend_d;
      send_q    <= send_d;
    end
  end

  for (genvar k = 0; k < NumPorts; k++) begin : gen_ms_reg
    always_ff @(posedge clk_i) begin
      if (ms_load[k]) begin
        ms_q[k] <= ms_d[k];
      end
    end
  end

  assign miss_valid_o = ms_req_q[send_q];
  assign miss_o       = ms_q[send_q];
  assign fill_o       = ms_fill;

`ifndef SYNTHESIS
  a_miss_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (miss_valid_o && !miss_ready_i) |=> (miss_valid_o && $stable(
      miss_o
  )))
  else $error("elm_tlb_miss: miss request changed before it was accepted");

  a_fill_answers_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid_i |-> $onehot(ms_fill))
  else $error("elm_tlb_miss: fill that answers no outstanding, accepted miss (or two)");

  a_slot_pages_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (NumPorts < 2) || !(&ms_pend_q) ||
      (ms_q[0].ident != ms_q[NumPorts-1].ident) || (ms_q[0].page != ms_q[NumPorts-1].page))
  else $error("elm_tlb_miss: two outstanding misses of one page");

  a_load_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ms_load & ms_pend_q) == '0)
  else $error("elm_tlb_miss: a miss loaded into a pending slot");
`endif

endmodule
