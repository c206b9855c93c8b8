// elm_tlb: fully associative Sv39 micro-TLB (ITLB with IsInstr = 1, DTLB with one lookup port
// per address pipe), Entries entries (flops, CAM) with parity, backed by elm_mmu.
// Lookup: req_i[p] in cycle t is compared with every entry in cycle t (the caller drives it
// from a register); rsp_o[p] is registered and valid in cycle t+1, never back-pressured;
// rsp.hit = 0 asks the caller to replay. Translated lookups (satp Sv39, effective privilege
// below M) match VPN, page size, ASID or global; Bare and M-mode lookups match identity
// entries. Permissions (U, SUM, MXR, MPRV/MPP), PMP and PMA are checked on the hit entry.
// Miss (elm_tlb_miss): one outstanding miss per lookup port, per page; fill_i answers it with
// an entry, a fault for the page (kept in the fault record of its slot: a page fault answers
// every lookup of its page until the slot's next fault, a flush or SFENCE.VMA; an access fault
// is taken by the first lookup of its page), or a retry. A hit with A clear (D clear for a
// store) asks for an A/D update walk only when at_head_i (the ITLB ties it high); it answers
// hit = 0 with the entry's pma (the access waits for the ROB head; every other hit = 0 answer,
// a miss, a parity error, a flush or SFENCE.VMA in the lookup cycle, has pma 0).
// Parity (elm_tlb_err): an error on a matching entry invalidates the matching entries and
// answers hit = 0 (the replay re-walks); a background scrub checks one entry per cycle; every
// bad entry gives one corrected record on err_o. Injection: an armed inj_i flips bit bitpos
// of the stored word {entry, parity} (parity at bit 0) of the next fill, to entry idx or any;
// inj_done_o pulses one cycle after that fill (registered); dbl is ignored.
// flush_i invalidates everything; sfence_i invalidates the matching translated entries.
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
    // Translation control, full flush (satp write, PMP or PMA change) and SFENCE.VMA
    input  elm_csr_ctrl_t                csr_ctrl_i,
    input  logic                         flush_i,
    input  elm_sfence_t                  sfence_i,
    // Lookup: request in cycle t, registered response in cycle t+1
    input  elm_tlb_req_t [NumPorts-1:0]  req_i,
    input  logic         [NumPorts-1:0]  at_head_i,  // the access is at the ROB head
    output elm_tlb_rsp_t [NumPorts-1:0]  rsp_o,
    // Miss toward the MMU and its answer
    output logic                         miss_valid_o,
    output elm_tlb_miss_t                miss_o,
    input  logic                         miss_ready_i,
    input  elm_tlb_fill_t                fill_i,
    // Parity error record and fault injection (one-shot, from the safety unit)
    output elm_err_event_t               err_o,
    input  elm_inj_t                     inj_i,
    output logic                         inj_done_o
);

  import elm_isa_pkg::*;

  localparam int unsigned EntIdxW = (Entries > 1) ? $clog2(Entries) : 1;

  if (Entries < 2) begin : gen_chk_entries
    $fatal(1, "elm_tlb: Entries must be at least 2");
  end
  if ((NumPorts < 1) || (NumPorts > 2)) begin : gen_chk_ports
    $fatal(1, "elm_tlb: NumPorts must be 1 or 2");
  end
  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_tlb: configuration does not fit the shared struct widths");
  end

  typedef logic [PageNumW-1:0] page_t;

  // Page compare with the low VPN fields of a superpage ignored
  function automatic logic page_match(page_t a, page_t b, elm_pg_size_e size);
    page_t mask;
    case (size)
      Pg2M:    mask = ~page_t'((1 << VpnLevelW) - 1);
      Pg1G:    mask = ~page_t'((1 << (2 * VpnLevelW)) - 1);
      default: mask = '1;
    endcase
    return ((a ^ b) & mask) == '0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Entry storage (flops, CAM) and fault record
  // ---------------------------------------------------------------------------------------------
  logic           [Entries-1:0] ent_valid_q;
  logic           [Entries-1:0] ent_valid_d;
  elm_tlb_entry_t [Entries-1:0] ent_q;
  logic           [Entries-1:0] ent_par_q;

  // Fault records, one per miss slot (written by the fault answer of that slot's miss)
  logic             [NumPorts-1:0] rec_valid_q;
  logic             [NumPorts-1:0] rec_valid_d;
  logic             [NumPorts-1:0] rec_ident_q;
  page_t            [NumPorts-1:0] rec_page_q;
  logic [NumPorts-1:0][AsidW-1:0]  rec_asid_q;
  elm_tlb_fill_e    [NumPorts-1:0] rec_kind_q;

  // Outstanding misses, one per lookup port (elm_tlb_miss): the fill answers slot k
  logic          [NumPorts-1:0] ms_fill;
  // Entry the background scrub invalidates (elm_tlb_err)
  logic          [Entries-1:0]  scrub_inval;

  // Per-port lookup results (cycle t)
  logic [NumPorts-1:0] want_miss;
  elm_tlb_miss_t [NumPorts-1:0] port_miss;
  logic [NumPorts-1:0] par_err;
  logic [NumPorts-1:0][Entries-1:0] par_inval;
  logic [NumPorts-1:0][Entries-1:0] par_bad;    // matching entries that fail their parity
  logic [NumPorts-1:0][NumPorts-1:0] rec_take;  // port p answered from record k
  page_t [NumPorts-1:0] port_page;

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

  // PMA and PMP permission of the access type
  function automatic logic phys_denies(logic pma_hit, logic pma_exec, logic pma_read,
                                       logic pma_write, elm_pmp_perm_t pmp, elm_access_e access,
                                       priv_e priv);
    logic pma_ok;
    logic pmp_ok;
    logic m;
    m = (priv == PrivM);
    case (access)
      AccFetch: begin
        pma_ok = pma_exec;
        pmp_ok = m ? pmp.m_x : pmp.su_x;
      end
      AccLoad: begin
        pma_ok = pma_read;
        pmp_ok = m ? pmp.m_r : pmp.su_r;
      end
      AccStore: begin
        pma_ok = pma_write;
        pmp_ok = m ? pmp.m_w : pmp.su_w;
      end
      default: begin
        pma_ok = 1'b0;
        pmp_ok = 1'b0;
      end
    endcase
    return !pma_hit || !pma_ok || !pmp_ok;
  endfunction

  // The fields used by the commit unit only
  logic unused_csr_ctrl;

  assign unused_csr_ctrl = ^{csr_ctrl_i.tvm, csr_ctrl_i.tw, csr_ctrl_i.tsr, csr_ctrl_i.fs,
                             csr_ctrl_i.frm, csr_ctrl_i.satp_ppn};

  // ---------------------------------------------------------------------------------------------
  // Lookup (cycle t): CAM compare, checks, response
  // ---------------------------------------------------------------------------------------------
  elm_tlb_rsp_t [NumPorts-1:0] rsp_d;
  logic         [Entries-1:0]  ent_bad;  // the stored word fails its parity

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      ent_bad[e] = ^{ent_q[e], ent_par_q[e]};
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    logic [Entries-1:0] match;
    elm_tlb_entry_t     hit_ent;
    logic               cam_hit;
    logic               bad_addr;
    logic [NumPorts-1:0] rec_match;
    logic               rec_hit;
    logic               rec_pf;
    logic               rec_af;
    logic               perm_ok;
    logic               need_ad;
    logic [63:0]        va;

    assign va = req_i[p].vaddr;
    assign port_page[p] = translate ? page_t'(va[VpnW+PageOffW-1:PageOffW])
                                    : va[PaddrW-1:PageOffW];
    // Sv39: VA[63:39] must equal VA[38] (page fault); identity: PA bits above 55 are zero.
    assign bad_addr = translate ? ((va[63:VpnW+PageOffW-1] != '0) &&
                                   (va[63:VpnW+PageOffW-1] != '1))
                                : (va[63:PaddrW] != '0);

    always_comb begin
      for (int unsigned e = 0; e < Entries; e++) begin
        match[e] = ent_valid_q[e] && (ent_q[e].ident == !translate) &&
            page_match(ent_q[e].page, port_page[p], ent_q[e].size) &&
            (ent_q[e].ident || ent_q[e].g || (ent_q[e].asid == csr_ctrl_i.satp_asid));
      end
    end

    // AND-OR select of the matching entry (at most one matches when none fails its parity,
    // checked by SVA)
    always_comb begin
      hit_ent = '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        hit_ent = hit_ent | ({$bits(elm_tlb_entry_t) {match[e]}} & ent_q[e]);
      end
    end

    // Parity per matching entry: a flipped tag bit can make an entry match next to the one
    // of the page, and the merged select would hide it.
    assign cam_hit = |match;
    assign par_bad[p] = (req_i[p].valid ? match : '0) & ent_bad;
    assign par_err[p] = |par_bad[p];
    assign par_inval[p] = par_err[p] ? match : '0;
    // At most one record matches: a page with a valid page-fault record does not miss again
    // under the same ASID, and an access-fault record is used up by its first lookup.
    always_comb begin
      rec_pf = 1'b0;
      rec_af = 1'b0;
      for (int unsigned k = 0; k < NumPorts; k++) begin
        rec_match[k] = rec_valid_q[k] && (rec_ident_q[k] == !translate) &&
            (rec_page_q[k] == port_page[p]) && (rec_asid_q[k] == csr_ctrl_i.satp_asid);
        rec_pf = rec_pf || (rec_match[k] && (rec_kind_q[k] == FillPageFault));
        rec_af = rec_af || (rec_match[k] && (rec_kind_q[k] == FillAccessFault));
      end
    end
    assign rec_hit = |rec_match;
    assign perm_ok = hit_ent.ident ||
        elm_pte_perm_ok(hit_ent.perm, req_i[p].access, eff_priv, csr_ctrl_i.sum,
                        csr_ctrl_i.mxr);
    assign need_ad = !hit_ent.ident &&
        (!hit_ent.perm.a || ((req_i[p].access == AccStore) && !hit_ent.perm.d));

    always_comb begin
      rsp_d[p]               = '0;
      rsp_d[p].valid         = req_i[p].valid;
      want_miss[p]           = 1'b0;
      rec_take[p]            = '0;
      port_miss[p]           = '0;
      port_miss[p].ident     = !translate;
      port_miss[p].page      = port_page[p];
      port_miss[p].access    = req_i[p].access;
      port_miss[p].at_head   = at_head_i[p];
      case (hit_ent.size)
        Pg2M: rsp_d[p].paddr = {hit_ent.ppn[PageNumW-1:VpnLevelW],
                                va[VpnLevelW+PageOffW-1:0]};
        Pg1G: rsp_d[p].paddr = {hit_ent.ppn[PageNumW-1:2*VpnLevelW],
                                va[2*VpnLevelW+PageOffW-1:0]};
        default: rsp_d[p].paddr = {hit_ent.ppn, va[PageOffW-1:0]};
      endcase
      if (bad_addr) begin
        rsp_d[p].hit          = 1'b1;
        rsp_d[p].page_fault   = translate;
        rsp_d[p].access_fault = !translate;
      end else if (cam_hit && !par_err[p]) begin
        rsp_d[p].pma = hit_ent.pma;
        if (!perm_ok) begin
          rsp_d[p].hit        = 1'b1;
          rsp_d[p].page_fault = 1'b1;
        end else if (need_ad) begin
          // A or D to be set: only an access at the ROB head starts the update walk
          port_miss[p].ad_update = 1'b1;
          want_miss[p] = req_i[p].valid && at_head_i[p];
        end else begin
          rsp_d[p].hit          = 1'b1;
          rsp_d[p].access_fault = phys_denies(
            hit_ent.pma.hit, hit_ent.pma.exec, hit_ent.pma.read, hit_ent.pma.write,
            hit_ent.pmp, req_i[p].access, eff_priv);
        end
      end else if (rec_hit && !cam_hit) begin
        rsp_d[p].hit          = 1'b1;
        rsp_d[p].page_fault   = rec_pf;
        rsp_d[p].access_fault = rec_af;
        rec_take[p]           = req_i[p].valid ? rec_match : '0;
      end else if (!cam_hit) begin
        want_miss[p] = req_i[p].valid;
      end
      if (flush_i || sfence_i.valid) begin
        rsp_d[p].pma          = '0;
        rsp_d[p].hit          = 1'b0;
        rsp_d[p].page_fault   = 1'b0;
        rsp_d[p].access_fault = 1'b0;
        want_miss[p]          = 1'b0;
        rec_take[p]           = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Miss requests: one outstanding per lookup port, per page (elm_tlb_miss)
  // ---------------------------------------------------------------------------------------------
  elm_tlb_miss #(
      .NumPorts(NumPorts)
  ) u_miss (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .want_i      (want_miss),
      .miss_i      (port_miss),
      .miss_valid_o(miss_valid_o),
      .miss_o      (miss_o),
      .miss_ready_i(miss_ready_i),
      .fill_valid_i(fill_i.valid),
      .fill_ident_i(fill_i.entry.ident),
      .fill_page_i (fill_i.page),
      .fill_o      (ms_fill)
  );

  // ---------------------------------------------------------------------------------------------
  // Fill: an entry replaces any entry it overlaps (the A/D update of a present page), else the
  // first invalid entry, else the round-robin victim.
  // ---------------------------------------------------------------------------------------------
  logic               fill_ent;
  logic               fill_fault;
  logic [Entries-1:0] fill_overlap;
  logic [EntIdxW-1:0] fill_idx;
  logic [EntIdxW-1:0] overlap_idx;
  logic               no_overlap;
  logic [EntIdxW-1:0] rr_ptr_q;
  logic [EntIdxW-1:0] rr_ptr_d;
  logic [EntIdxW-1:0] first_free;
  logic               none_free;
  logic               fill_par;

  assign fill_ent = fill_i.valid && (fill_i.kind == FillEntry) && !flush_i && !sfence_i.valid;
  assign fill_fault = fill_i.valid &&
      ((fill_i.kind == FillPageFault) || (fill_i.kind == FillAccessFault)) &&
      !flush_i && !sfence_i.valid;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      fill_overlap[e] = ent_valid_q[e] && (ent_q[e].ident == fill_i.entry.ident) &&
          (ent_q[e].ident || ent_q[e].g || fill_i.entry.g ||
           (ent_q[e].asid == fill_i.entry.asid)) &&
          page_match(
        ent_q[e].page,
        fill_i.entry.page,
        (ent_q[e].size > fill_i.entry.size) ? ent_q[e].size : fill_i.entry.size
      );
    end
  end

  elm_lzc #(
      .Width   (Entries),
      .Trailing(1'b1)
  ) u_free_lzc (
      .in_i   (~ent_valid_q),
      .cnt_o  (first_free),
      .empty_o(none_free)
  );

  elm_lzc #(
      .Width   (Entries),
      .Trailing(1'b1)
  ) u_overlap_lzc (
      .in_i   (fill_overlap),
      .cnt_o  (overlap_idx),
      .empty_o(no_overlap)
  );

  always_comb begin
    fill_idx = rr_ptr_q;
    if (!no_overlap) begin
      fill_idx = overlap_idx;
    end else if (!none_free) begin
      fill_idx = first_free;
    end
  end

  // Fault injection into the stored word of the fill: {entry, parity}, parity at bit 0
  localparam int unsigned InjWordW = $bits(elm_tlb_entry_t) + 1;
  localparam int unsigned InjPosW = $clog2(InjWordW);

  logic                inj_hit;
  logic [InjPosW-1:0]  inj_pos;
  logic [InjWordW-1:0] inj_mask;
  elm_tlb_entry_t      fill_entry;
  logic                unused_inj_dbl;

  if (InjWordW > 256) begin : gen_chk_inj
    $fatal(1, "elm_tlb: the injection bit position cannot reach every stored bit");
  end

  logic inj_done_q;

  // inj_done_q: the done pulse is registered (below); the register is still armed in that cycle
  assign inj_hit = inj_i.arm && !inj_done_q && fill_ent &&
      (inj_i.any_idx || (inj_i.idx == 16'(fill_idx)));
  assign inj_done_o = inj_done_q;
  assign inj_pos = (inj_i.bitpos < 8'(InjWordW)) ? InjPosW'(inj_i.bitpos) : '0;
  assign unused_inj_dbl = inj_i.dbl;  // one parity bit: a double flip is invisible

  always_comb begin
    inj_mask = '0;
    if (inj_hit) begin
      inj_mask[inj_pos] = 1'b1;
    end
  end

  assign fill_par = (^fill_i.entry) ^ inj_mask[0];
  assign fill_entry = fill_i.entry ^ elm_tlb_entry_t'(inj_mask[InjWordW-1:1]);

  always_comb begin
    rr_ptr_d = rr_ptr_q;
    if (fill_ent && no_overlap && none_free) begin
      rr_ptr_d = (rr_ptr_q == EntIdxW'(Entries - 1)) ? '0 : rr_ptr_q + 1'b1;
    end
  end

  // SFENCE.VMA match of a translated entry: by address (any ASID, globals included), by ASID
  // (globals excluded), both, or neither (all). A 4 KB entry may be the splinter of a 2 MB or
  // 1 GB leaf (a superpage not uniform under PMP or PMA), which SFENCE.VMA of any address in
  // that leaf must remove; the entry does not record it, so a 4 KB entry matches an address
  // in its 1 GB region (a superset, which the specification allows). Superpage entries are
  // whole leaves and match under their own size.
  logic [Entries-1:0] sfence_hit;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      sfence_hit[e] = !ent_q[e].ident && (!sfence_i.by_addr || page_match(
        ent_q[e].page,
        page_t'(sfence_i.vaddr[VpnW+PageOffW-1:PageOffW]),
        (ent_q[e].size == Pg4K) ? Pg1G : ent_q[e].size
      )) && (!sfence_i.by_asid || (!ent_q[e].g && (ent_q[e].asid == sfence_i.asid)));
    end
  end

  always_comb begin
    ent_valid_d = ent_valid_q;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      ent_valid_d = ent_valid_d & ~par_inval[p];
    end
    ent_valid_d = ent_valid_d & ~scrub_inval;
    if (fill_ent) begin
      ent_valid_d = ent_valid_d & ~fill_overlap;
      ent_valid_d[fill_idx] = 1'b1;
    end
    if (sfence_i.valid) begin
      ent_valid_d = ent_valid_d & ~sfence_hit;
    end
    if (flush_i) begin
      ent_valid_d = '0;
    end
  end

  // Fault record: written by a fault answer. A page fault stays until the next fault answer, a
  // flush or SFENCE.VMA (the specification lets a TLB keep an invalid translation until
  // SFENCE.VMA). Were it used up by the first lookup, a lookup that the caller drops would
  // lose it (the I-cache's replay of an older packet kills the F1 lookup behind it): the page
  // would walk again, and the same pattern could repeat without end. An access fault (PMP or
  // PMA of a PTE address, a bus error on a PTE read) may be transient and is taken by the
  // first lookup of its page.
  // With one record per miss slot, the faults of two misses answered close together are both
  // kept until their accesses look them up.
  always_comb begin
    for (int unsigned k = 0; k < NumPorts; k++) begin
      logic taken;
      taken = 1'b0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        taken = taken || rec_take[p][k];
      end
      rec_valid_d[k] = rec_valid_q[k] && !(taken && (rec_kind_q[k] != FillPageFault));
      if (fill_fault && ms_fill[k]) begin
        rec_valid_d[k] = 1'b1;
      end
      if (flush_i || sfence_i.valid) begin
        rec_valid_d[k] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
      rr_ptr_q    <= '0;
      rec_valid_q <= '0;
      inj_done_q  <= 1'b0;
    end else begin
      ent_valid_q <= ent_valid_d;
      rr_ptr_q    <= rr_ptr_d;
      rec_valid_q <= rec_valid_d;
      inj_done_q  <= inj_hit;
    end
  end

  // Datapath: entry payload, fault record
  always_ff @(posedge clk_i) begin
    if (fill_ent) begin
      ent_q[fill_idx]     <= fill_entry;
      ent_par_q[fill_idx] <= fill_par;
    end
  end

  for (genvar k = 0; k < NumPorts; k++) begin : gen_rec_reg
    always_ff @(posedge clk_i) begin
      if (fill_fault && ms_fill[k]) begin
        rec_ident_q[k] <= fill_i.entry.ident;
        rec_page_q[k]  <= fill_i.page;
        rec_asid_q[k]  <= fill_i.asid;
        rec_kind_q[k]  <= fill_i.kind;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Parity error events and background scrub (elm_tlb_err): every bad entry one record
  // ---------------------------------------------------------------------------------------------
  logic [Entries-1:0][PageNumW-1:0] ent_page;
  logic [NumPorts-1:0][PaddrW-1:0]  port_addr;

  for (genvar e = 0; e < Entries; e++) begin : gen_ent_page
    assign ent_page[e] = ent_q[e].page;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_addr
    assign port_addr[p] = PaddrW'(req_i[p].vaddr);
  end

  elm_tlb_err #(
      .Entries (Entries),
      .NumPorts(NumPorts)
  ) u_err (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ent_valid_i  (ent_valid_q),
      .ent_bad_i    (ent_bad),
      .ent_page_i   (ent_page),
      .port_bad_i   (par_bad),
      .port_addr_i  (port_addr),
      .scrub_inval_o(scrub_inval),
      .err_o        (err_o)
  );

  // Response register: valid is control (reset), the rest is datapath loaded with a request
  elm_tlb_rsp_t [NumPorts-1:0] rsp_q;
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
  for (genvar p = 0; p < NumPorts; p++) begin : gen_sva_port
    a_one_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (req_i[p].valid && !par_err[p]) |-> $onehot0(
        gen_port[p].match
    ))
    else $error("elm_tlb: more than one entry matches");

    a_rsp_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o[p].valid == $past(req_i[p].valid))
    else $error("elm_tlb: response valid does not follow the request");

    a_one_fault :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_o[p].valid |-> !(rsp_o[p].page_fault && rsp_o[p].access_fault))
    else $error("elm_tlb: page and access fault together");
  end

`endif

endmodule
