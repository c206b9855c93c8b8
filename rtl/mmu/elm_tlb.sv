// elm_tlb: fully associative micro-TLB (ITLB with IsInstr = 1, DTLB with one port per address
// pipe), Entries entries shared by NumPorts lookup ports.
// Lookup: req_i[p] in cycle t is compared with every entry in cycle t (the caller drives it
// from a register); rsp_o[p] is registered and valid in cycle t+1. The response is always given
// (no backpressure); rsp.hit = 0 asks the caller to replay the lookup in a later cycle.
// Bare or M-mode (effective privilege M, or satp.MODE = Bare): identity translation, paddr =
// vaddr[55:0]; nonzero bits above bit 55 are an access fault. Identity entries cache one 4 KB
// page each with its PMA attributes, so that the PMA compare is off the lookup path: a lookup
// miss answers hit = 0 and fills one entry in cycle t+1 (PMA lookup on the registered miss
// address, first invalid entry else round-robin victim). A lookup in cycle t+1 of the page
// being filled is served from the fill (fill bypass), so a miss costs one replay cycle.
// Loads and stores with mstatus.MPRV use mstatus.MPP as the effective privilege.
// Sv39 with an effective privilege below M is not built: such lookups answer a page fault.
// flush_i (SFENCE.VMA, satp, PMP or PMA change) invalidates every entry and the pending fill;
// a lookup in the flush cycle answers hit = 0.
module elm_tlb
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg      = ElmCfgApplication,
    parameter int unsigned Entries  = 16,
    parameter int unsigned NumPorts = 1,
    parameter bit          IsInstr  = 1'b0
) (
    // Clock and reset
    input  logic                         clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Translation control and flush (SFENCE.VMA, satp, PMP or PMA change)
    input  elm_csr_ctrl_t                csr_ctrl_i,
    input  logic                         flush_i,
    // Lookup: request in cycle t, registered response in cycle t+1
    input  elm_tlb_req_t [NumPorts-1:0]  req_i,
    output elm_tlb_rsp_t [NumPorts-1:0]  rsp_o
);

  import elm_isa_pkg::*;

  localparam int unsigned PageNumW = PaddrW - PageOffW;
  localparam int unsigned EntIdxW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  if (Entries < 2) begin : gen_chk_entries
    $fatal(1, "elm_tlb: Entries must be at least 2");
  end
  if ((NumPorts < 1) || (NumPorts > 2)) begin : gen_chk_ports
    $fatal(1, "elm_tlb: NumPorts must be 1 or 2");
  end
  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_tlb: configuration does not fit the shared struct widths");
  end

  typedef logic [PageNumW-1:0] page_num_t;

  // One entry: an identity 4 KB page with its PMA attributes. A translated (Sv39) entry will
  // add the virtual page number, the ASID, the permissions and the page size.
  typedef struct packed {
    page_num_t     ppn;
    elm_pma_attr_t pma;
  } entry_t;

  // ---------------------------------------------------------------------------------------------
  // Entry storage (flops, CAM)
  // ---------------------------------------------------------------------------------------------
  logic   [Entries-1:0] ent_valid_q;
  logic   [Entries-1:0] ent_valid_d;
  entry_t [Entries-1:0] ent_q;

  // Fill of the previous cycle's miss: registered request, PMA lookup in this cycle
  logic                 fill_valid_q;
  logic                 fill_valid_d;
  page_num_t            fill_page_q;
  page_num_t            fill_page_d;
  elm_pma_attr_t        fill_pma;
  logic   [EntIdxW-1:0] fill_idx;
  logic   [EntIdxW-1:0] rr_ptr_q;
  logic   [EntIdxW-1:0] rr_ptr_d;
  logic   [EntIdxW-1:0] first_free;
  logic                 none_free;

  // Registered responses
  elm_tlb_rsp_t [NumPorts-1:0] rsp_q;
  elm_tlb_rsp_t [NumPorts-1:0] rsp_d;

  // Per-port lookup results (cycle t)
  logic [NumPorts-1:0] miss_alloc;
  page_num_t [NumPorts-1:0] req_page;

  // ---------------------------------------------------------------------------------------------
  // Effective privilege and translation mode
  // ---------------------------------------------------------------------------------------------
  priv_e eff_priv;
  logic  translate;

  always_comb begin
    eff_priv = csr_ctrl_i.priv;
    if (!IsInstr && csr_ctrl_i.mprv) begin
      eff_priv = csr_ctrl_i.mpp;
    end
  end

  assign translate = (csr_ctrl_i.satp_mode == SatpModeSv39) && (eff_priv != PrivM);

  // Permission check of the PMA attributes for the access type of a port
  function automatic logic pma_denies(logic hit, logic exec, logic read, logic write,
                                      elm_access_e access);
    logic allowed;
    case (access)
      AccFetch: allowed = exec;
      AccLoad:  allowed = read;
      AccStore: allowed = write;
      default:  allowed = 1'b0;
    endcase
    return !hit || !allowed;
  endfunction

  // Only privilege, MPRV, MPP and satp.MODE are used until Sv39 translation is built.
  logic unused_csr_ctrl;

  assign unused_csr_ctrl = ^{csr_ctrl_i.sum, csr_ctrl_i.mxr, csr_ctrl_i.tvm, csr_ctrl_i.tw,
                             csr_ctrl_i.tsr, csr_ctrl_i.fs, csr_ctrl_i.frm,
                             csr_ctrl_i.satp_asid, csr_ctrl_i.satp_ppn};

  // ---------------------------------------------------------------------------------------------
  // Lookup (cycle t): CAM compare, fill bypass, response
  // ---------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    logic   [Entries-1:0] match;
    entry_t               hit_ent;
    logic                 cam_hit;
    logic                 byp_hit;
    logic                 high_bits_bad;
    elm_pma_attr_t        sel_pma;

    assign req_page[p] = req_i[p].vaddr[PaddrW-1:PageOffW];
    assign high_bits_bad = (req_i[p].vaddr[63:PaddrW] != '0);

    always_comb begin
      for (int unsigned e = 0; e < Entries; e++) begin
        match[e] = ent_valid_q[e] && (ent_q[e].ppn == req_page[p]);
      end
    end

    // AND-OR select of the matching entry (at most one matches, checked by SVA)
    always_comb begin
      hit_ent = '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        hit_ent = hit_ent | ({$bits(entry_t) {match[e]}} & ent_q[e]);
      end
    end

    assign cam_hit = |match;
    assign byp_hit = fill_valid_q && (fill_page_q == req_page[p]);
    assign sel_pma = cam_hit ? hit_ent.pma : fill_pma;

    always_comb begin
      rsp_d[p]              = '0;
      rsp_d[p].valid        = req_i[p].valid;
      rsp_d[p].paddr        = req_i[p].vaddr[PaddrW-1:0];
      miss_alloc[p]         = 1'b0;
      if (translate) begin
        // Sv39 walk not built: every translated access is a page fault
        rsp_d[p].hit        = 1'b1;
        rsp_d[p].page_fault = 1'b1;
      end else if (high_bits_bad) begin
        rsp_d[p].hit          = 1'b1;
        rsp_d[p].access_fault = 1'b1;
      end else if (cam_hit || byp_hit) begin
        rsp_d[p].hit          = 1'b1;
        rsp_d[p].pma          = sel_pma;
        rsp_d[p].access_fault = pma_denies(
            sel_pma.hit, sel_pma.exec, sel_pma.read, sel_pma.write, req_i[p].access);
      end else begin
        miss_alloc[p] = req_i[p].valid;
      end
      if (flush_i) begin
        rsp_d[p].hit          = 1'b0;
        rsp_d[p].page_fault   = 1'b0;
        rsp_d[p].access_fault = 1'b0;
        miss_alloc[p]         = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fill: one miss per cycle (lowest port first); a second port missing on another page
  // replays and is filled later.
  // ---------------------------------------------------------------------------------------------
  logic [PortIdxW-1:0] fill_port;

  always_comb begin
    fill_port = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (miss_alloc[p]) begin
        fill_port = PortIdxW'(p);
      end
    end
  end

  assign fill_valid_d = |miss_alloc;
  assign fill_page_d  = req_page[fill_port];

  // PMA lookup on the registered page (off the lookup path of a hit)
  assign fill_pma = elm_pma_lookup(Cfg, {fill_page_q, {PageOffW{1'b0}}});

  elm_lzc #(
      .Width   (Entries),
      .Trailing(1'b1)
  ) u_free_lzc (
      .in_i   (~ent_valid_q),
      .cnt_o  (first_free),
      .empty_o(none_free)
  );

  assign fill_idx = none_free ? rr_ptr_q : first_free;

  always_comb begin
    rr_ptr_d = rr_ptr_q;
    if (fill_valid_q && none_free && !flush_i) begin
      rr_ptr_d = (rr_ptr_q == EntIdxW'(Entries - 1)) ? '0 : rr_ptr_q + 1'b1;
    end
  end

  always_comb begin
    ent_valid_d = ent_valid_q;
    if (flush_i) begin
      ent_valid_d = '0;
    end else if (fill_valid_q) begin
      ent_valid_d[fill_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q  <= '0;
      fill_valid_q <= 1'b0;
      rr_ptr_q     <= '0;
    end else begin
      ent_valid_q  <= ent_valid_d;
      fill_valid_q <= fill_valid_d && !flush_i;
      rr_ptr_q     <= rr_ptr_d;
    end
  end

  // Datapath: entry payload and fill page
  always_ff @(posedge clk_i) begin
    if (fill_valid_q) begin
      ent_q[fill_idx].ppn <= fill_page_q;
      ent_q[fill_idx].pma <= fill_pma;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid_d) begin
      fill_page_q <= fill_page_d;
    end
  end

  // Response register: valid is control (reset), the rest is datapath loaded with a request
  logic [NumPorts-1:0] rsp_valid_q;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_rsp_reg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_valid_q[p] <= 1'b0;
      end else begin
        rsp_valid_q[p] <= req_i[p].valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i[p].valid) begin
        rsp_q[p] <= rsp_d[p];
      end
    end

    always_comb begin
      rsp_o[p]       = rsp_q[p];
      rsp_o[p].valid = rsp_valid_q[p];
    end
  end

`ifndef SYNTHESIS
  // A page is filled only when it is in no entry and not being filled: at most one match.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_sva_port
    a_one_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gen_port[p].match))
    else $error("elm_tlb: more than one entry matches");

    a_rsp_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o[p].valid == $past(req_i[p].valid))
    else $error("elm_tlb: response valid does not follow the request");

    a_one_fault :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_o[p].valid |-> !(rsp_o[p].page_fault && rsp_o[p].access_fault))
    else $error("elm_tlb: page and access fault together");
  end

  logic [Entries-1:0] sva_fill_dup;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      sva_fill_dup[e] = ent_valid_q[e] && (ent_q[e].ppn == fill_page_q);
    end
  end

  a_fill_not_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid_q |-> sva_fill_dup == '0)
  else $error("elm_tlb: filling a page that is already present");
`endif

endmodule
