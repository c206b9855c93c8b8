// elm_icache: L1 instruction cache, Cfg.IcacheBytes in Cfg.IcacheWays ways of 64-byte lines,
// virtually indexed (VA bit 12 in the index when a way exceeds the 4 KB page), physically
// tagged, with a way predictor, predecode stored per parcel, parity on tags and data, two
// refill slots (one usable by next-line prefetch) and the ITLB (elm_tlb).
// Pipeline: F0 request (ic_req_valid_i/ready_o; the arrays read all tags and one bank of the
// predicted way), F1 array read and ITLB lookup, F2 tag compare with the ITLB address, way
// and parity checks and the response (ic_rsp_valid_o two cycles after the request on a hit,
// one packet per cycle, always in request order, never back-pressured).
// Every accepted request waits in a four-entry pending queue until answered. When the F2
// request cannot answer (ITLB miss, wrong way, miss, no free slot) the requests behind it are
// dropped from F1 and F0 and re-issued from the queue (replay); a miss holds in F2 until the
// refill beat of its row (and the next row, for the predecode of parcel 7) is in the slot and
// is answered from it. ic_req_ready_o depends on flops only; it is low while replaying and
// while the array port is taken by a line fill, a snoop probe or a prefetch probe.
// ic_flush_i drops every request accepted before it (no response); a request accepted in the
// flush cycle is kept. Refills in progress complete and fill.
// Parity error: invalidate the way, err_o (SevCorrected), treat as a miss. Bus error on a
// refill: the forwarded response is a fault (ExcInstrAccess) and the line is not filled.
// fencei_req_i clears all valid bits and stops pending fills (their slots no longer answer,
// F2 replays until they drain); fencei_done_o pulses next cycle. Snoops probe all VIPT sets.
module elm_icache
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                       clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Fetch port: request in F0, response two cycles later on a hit, in request order
    input  logic                       ic_req_valid_i,
    input  elm_ic_req_t                ic_req_i,
    output logic                       ic_req_ready_o,
    input  logic                       ic_flush_i,        // drop all requests in flight
    output logic                       ic_rsp_valid_o,
    output elm_ic_rsp_t                ic_rsp_o,
    // Translation control (ITLB): full flush (PMP change) and SFENCE.VMA
    input  elm_csr_ctrl_t              csr_ctrl_i,
    input  logic                       tlb_flush_i,
    input  elm_sfence_t                tlb_sfence_i,
    // ITLB miss toward the MMU, its fill, and the ITLB's parity error record
    output logic                       itlb_miss_valid_o,
    output elm_tlb_miss_t              itlb_miss_o,
    input  logic                       itlb_miss_ready_i,
    input  elm_tlb_fill_t              itlb_fill_i,
    output elm_err_event_t             itlb_err_o,
    input  elm_inj_t                   itlb_inj_i,       // ITLB fault injection (next fill)
    output logic                       itlb_inj_done_o,
    // FENCE.I: invalidate every line; done pulses once when finished
    input  logic                       fencei_req_i,
    output logic                       fencei_done_o,
    // Snoop invalidation of one physical line (both candidate sets)
    input  logic                       snoop_inv_valid_i,
    input  logic [PaddrW-1:LineOffW]   snoop_inv_line_i,
    output logic                       snoop_inv_ready_o,
    // Bus interface unit: refill and prefetch reads
    output logic                       biu_req_valid_o,
    output elm_biu_req_t               biu_req_o,
    input  logic                       biu_req_ready_i,
    input  elm_biu_rsp_t               biu_rsp_i,
    // Error events (parity)
    output elm_err_event_t             err_o,
    // Fault injection (safety unit): tag and data of the next line fill
    input  elm_inj_t                   inj_tag_i,
    input  elm_inj_t                   inj_data_i,
    output logic [1:0]                 inj_done_o    // [0] tag, [1] data
);

  import elm_isa_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned Ways = Cfg.IcacheWays;
  localparam int unsigned Sets = Cfg.IcacheBytes / (Cfg.IcacheWays * LineBytes);
  localparam int unsigned IdxW = $clog2(Sets);
  localparam int unsigned VIdxW = IdxW + LineOffW - PageOffW;  // index bits above the page
  localparam int unsigned NumCand = 1 << VIdxW;  // candidate sets of a physical line
  localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned PpnW = PaddrW - PageOffW;
  localparam int unsigned TagW = PpnW + 1;  // physical page number and parity
  localparam int unsigned PdcRowW = FetchParcels * $bits(elm_pdc_t);
  localparam int unsigned ParGroups = 4;  // each: 32 data bits and two parcels' predecode
  localparam int unsigned RowW = FetchBytes * 8 + PdcRowW + ParGroups;
  localparam int unsigned PqDepth = 4;

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_icache: configuration does not fit the shared struct widths");
  end
  if ((Sets << IdxW) != (Sets * Sets) || (1 << IdxW) != Sets) begin : gen_chk_sets
    $fatal(1, "elm_icache: the number of sets must be a power of two");
  end
  if ((IdxW + LineOffW < PageOffW) || (VIdxW > 1)) begin : gen_chk_index
    $fatal(1, "elm_icache: a way must be 4 KB or 8 KB");
  end
  if (Cfg.IcacheMisses < 1) begin : gen_chk_misses
    $fatal(1, "elm_icache: Cfg.IcacheMisses must be at least 1");
  end

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [PpnW-1:0] ppn_t;
  typedef logic [PaddrW-1:LineOffW] line_t;
  typedef elm_pdc_t [FetchParcels-1:0] pdc_row_t;


  // Even parity over a data row: 32 data bits and 8 predecode bits per group
  function automatic logic [ParGroups-1:0] row_parity(logic [FetchBytes*8-1:0] data,
                                                      logic [PdcRowW-1:0] pdc);
    logic [ParGroups-1:0] par;
    for (int unsigned g = 0; g < ParGroups; g++) begin
      par[g] = ^{data[32*g+:32], pdc[8*g+:8]};
    end
    return par;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------------
  // Pending queue of accepted requests (head = oldest, in F2)
  logic    pq_full;
  logic    pq_replay;
  logic    rep_pend;
  elm_pc_t rep_vaddr;
  elm_pc_t head_vaddr;

  // Array port users of this cycle (decided from flops)
  logic    fill_go;
  logic    snp_go;
  logic    pf_go;
  logic    rep_go;
  logic    push;
  logic    pop;
  logic    f0_valid;
  elm_pc_t f0_vaddr;
  idx_t    f0_idx;
  way_t    f0_way;

  // F1 and F2 registers
  logic                       f1_valid_q;
  elm_pc_t                    f1_vaddr_q;
  way_t                       f1_way_q;
  logic                       f2_valid_q;
  logic                       f2_hold_q;
  elm_pc_t                    f2_vaddr_q;
  way_t                       f2_way_q;
  logic [Ways-1:0][TagW-1:0]  f2_tags_q;
  logic [RowW-1:0]            f2_row_q;
  logic [Ways-1:0]            f2_vbits_q;
  line_t                      hold_line_q;

  // Arrays
  logic [Ways-1:0][TagW-1:0]  arr_tags;
  logic [RowW-1:0]            arr_row;
  logic [3:0][RowW-1:0]       fill_rows;
  logic [TagW-1:0]            fill_tag;
  way_t                       victim;

  // Valid bits and way predictor (flops)
  logic [Sets-1:0][Ways-1:0]  vld_q;
  logic [Sets-1:0][Ways-1:0]  vld_d;
  way_t [Sets-1:0]            wp_q;
  way_t [Sets-1:0]            wp_d;
  way_t                       rr_way_q;

  // ITLB
  elm_tlb_req_t [0:0]         itlb_req;
  elm_tlb_rsp_t [0:0]         itlb_rsp;

  // Miss slots
  logic                       ms_alloc;
  logic                       ms_alloc_ok;
  logic                       lk_match;
  logic                       lk_ready;
  logic [FetchBytes*8-1:0]    lk_data;
  elm_pdc_t [FetchParcels-1:0] lk_pdc;
  logic                       lk_err;
  logic                       lk_pend;
  logic                       pf_req;
  idx_t                       pf_idx;
  ppn_t                       pf_ppn;
  logic                       pf_done;
  logic                       pf_present;
  logic                       ms_fill_req;
  idx_t                       ms_fill_idx;
  ppn_t                       ms_fill_ppn;
  logic [LineBytes*8-1:0]     ms_fill_data;
  elm_pdc_t [4*FetchParcels-1:0] ms_fill_pdc;

  // Snoop engine and probe pipeline
  typedef enum logic [0:0] {
    SnpIdle  = 1'b0,
    SnpProbe = 1'b1
  } snp_state_e;

  snp_state_e                 snp_st_q;
  line_t                      snp_line_q;
  logic [(VIdxW>0?VIdxW:1)-1:0] snp_cnt_q;
  logic                       snp_accept;
  idx_t                       snp_idx;
  logic                       p1_valid_q;
  logic                       p1_snoop_q;
  idx_t                       p1_idx_q;
  ppn_t                       p1_ppn_q;
  logic                       p2_valid_q;
  logic                       p2_snoop_q;
  idx_t                       p2_idx_q;
  ppn_t                       p2_ppn_q;
  logic [Ways-1:0][TagW-1:0]  p2_tags_q;
  logic [Ways-1:0]            p2_hit;
  logic [Ways-1:0]            p2_inv;

  // F2 decision
  logic                       d_resp;
  logic                       d_hold;
  logic                       d_replay;
  logic                       d_fwd;
  logic                       d_fault;
  exc_cause_e                 d_cause;
  logic                       d_wp_upd;
  way_t                       d_hit_way;
  logic [Ways-1:0]            d_inv;
  logic                       kill;

  // ---------------------------------------------------------------------------------------------
  // F0: array port arbitration (fill > snoop probe > prefetch probe > replay > new request)
  // ---------------------------------------------------------------------------------------------
  assign fill_go = ms_fill_req;
  assign snp_go  = (snp_st_q == SnpProbe) && !fill_go;
  assign pf_go   = pf_req && !fill_go && (snp_st_q == SnpIdle);
  assign rep_go  = pq_replay && !f2_hold_q && rep_pend && !fill_go &&
      (snp_st_q == SnpIdle) && !pf_req;

  assign ic_req_ready_o = !pq_replay && !pq_full && !fill_go &&
      (snp_st_q == SnpIdle) && !pf_req;

  assign push     = ic_req_valid_i && ic_req_ready_o;
  assign f0_valid = push || rep_go;
  assign f0_vaddr = rep_go ? rep_vaddr : ic_req_i.vaddr;
  assign f0_idx   = f0_vaddr[LineOffW+:IdxW];
  assign f0_way   = wp_q[f0_idx];

  elm_icache_arrays #(
      .Ways(Ways),
      .Sets(Sets),
      .TagW(TagW),
      .RowW(RowW)
  ) u_arrays (
      .clk_i        (clk_i),
      .rd_req_i     (f0_valid || snp_go || pf_go),
      .rd_tag_only_i(!f0_valid),
      .rd_idx_i     (f0_valid ? f0_idx : (snp_go ? snp_idx : pf_idx)),
      .rd_way_i     (f0_way),
      .rd_row_i     (f0_vaddr[5:4]),
      .wr_req_i     (fill_go),
      .wr_idx_i     (ms_fill_idx),
      .wr_way_i     (victim),
      .wr_tag_i     (fill_tag),
      .wr_rows_i    (fill_rows),
      .tags_o       (arr_tags),
      .row_o        (arr_row)
  );

  // ---------------------------------------------------------------------------------------------
  // Pending queue and replay control
  // ---------------------------------------------------------------------------------------------
  assign pop  = d_resp;
  assign kill = d_hold || d_replay;

  elm_icache_pq #(
      .Depth(PqDepth)
  ) u_pq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .push_vaddr_i(ic_req_i.vaddr),
      .full_o      (pq_full),
      .flush_i     (ic_flush_i),
      .pop_i       (pop),
      .hold_i      (d_hold),
      .replay_i    (d_replay),
      .replay_o    (pq_replay),
      .rep_pend_o  (rep_pend),
      .rep_vaddr_o (rep_vaddr),
      .rep_go_i    (rep_go),
      .head_vaddr_o(head_vaddr)
  );

  // ---------------------------------------------------------------------------------------------
  // F1 and F2 registers
  // ---------------------------------------------------------------------------------------------
  logic f1_valid_d;
  logic f2_valid_d;
  logic f2_hold_d;
  logic f2_load;

  assign f1_valid_d = ic_flush_i ? push : (f0_valid && !kill);
  assign f2_hold_d  = !ic_flush_i && d_hold;
  assign f2_valid_d = !ic_flush_i && (d_hold || (f1_valid_q && !kill));
  assign f2_load    = f1_valid_q && !kill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f2_hold_q  <= 1'b0;
    end else begin
      f1_valid_q <= f1_valid_d;
      f2_valid_q <= f2_valid_d;
      f2_hold_q  <= f2_hold_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f0_valid) begin
      f1_vaddr_q <= f0_vaddr;
      f1_way_q   <= f0_way;
    end
    if (f2_load) begin
      f2_vaddr_q <= f1_vaddr_q;
      f2_way_q   <= f1_way_q;
      f2_tags_q  <= arr_tags;
      f2_row_q   <= arr_row;
      f2_vbits_q <= vld_q[f1_vaddr_q[LineOffW+:IdxW]];
    end
    if (d_hold && !f2_hold_q) begin
      hold_line_q <= itlb_rsp[0].paddr[PaddrW-1:LineOffW];
    end
  end

  // ITLB: request from the F1 register, registered result in F2
  assign itlb_req[0].valid  = f1_valid_q;
  assign itlb_req[0].vaddr  = elm_pc_sext(f1_vaddr_q);
  assign itlb_req[0].access = AccFetch;

  elm_tlb #(
      .Cfg     (Cfg),
      .Entries (Cfg.ItlbEntries),
      .NumPorts(1),
      .IsInstr (1'b1)
  ) u_itlb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .csr_ctrl_i  (csr_ctrl_i),
      .flush_i     (tlb_flush_i),
      .sfence_i    (tlb_sfence_i),
      .req_i       (itlb_req),
      .at_head_i   (1'b1),  // a fetch may set A speculatively
      .rsp_o       (itlb_rsp),
      .miss_valid_o(itlb_miss_valid_o),
      .miss_o      (itlb_miss_o),
      .miss_ready_i(itlb_miss_ready_i),
      .fill_i      (itlb_fill_i),
      .err_o       (itlb_err_o),
      .inj_i       (itlb_inj_i),
      .inj_done_o  (itlb_inj_done_o)
  );

  // ---------------------------------------------------------------------------------------------
  // F2: tag compare, way and parity check, decision
  // ---------------------------------------------------------------------------------------------
  line_t                     f2_line;
  ppn_t                      f2_ppn;
  logic [Ways-1:0]           tag_bad;
  logic [Ways-1:0]           hit_vec;
  logic [Ways-1:0]           tag_err;
  logic                      data_bad;
  logic [ParGroups-1:0]      data_par_bad;
  logic                      pred_hit;
  logic [FetchBytes*8-1:0]   f2_data;
  logic [PdcRowW-1:0]        f2_pdc;
  logic [ParGroups-1:0]      f2_par;
  elm_tlb_rsp_t              tlb;

  assign tlb      = itlb_rsp[0];
  assign f2_line  = f2_hold_q ? hold_line_q : tlb.paddr[PaddrW-1:LineOffW];
  assign f2_ppn   = f2_line[PaddrW-1:PageOffW];
  assign f2_data  = f2_row_q[FetchBytes*8-1:0];
  assign f2_pdc   = f2_row_q[FetchBytes*8+:PdcRowW];
  assign f2_par   = f2_row_q[RowW-1-:ParGroups];

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      tag_bad[w] = ^f2_tags_q[w];
      hit_vec[w] = f2_vbits_q[w] && !tag_bad[w] && (f2_tags_q[w][PpnW-1:0] == f2_ppn);
      tag_err[w] = f2_vbits_q[w] && tag_bad[w];
    end
  end

  assign data_par_bad = row_parity(f2_data, f2_pdc) ^ f2_par;
  assign data_bad     = |data_par_bad;
  assign pred_hit     = hit_vec[f2_way_q];

  always_comb begin
    d_hit_way = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (hit_vec[w]) begin
        d_hit_way = way_t'(w);
      end
    end
  end

  logic f2_first;
  logic f2_par_event;

  assign f2_first = f2_valid_q && !f2_hold_q;

  always_comb begin
    d_resp       = 1'b0;
    d_hold       = 1'b0;
    d_replay     = 1'b0;
    d_fwd        = 1'b0;
    d_fault      = 1'b0;
    d_cause      = ExcInstrAccess;
    d_wp_upd     = 1'b0;
    d_inv        = '0;
    ms_alloc     = 1'b0;
    f2_par_event = 1'b0;
    if (f2_first) begin
      if (!tlb.hit) begin
        d_replay = 1'b1;
      end else if (tlb.page_fault) begin
        d_resp  = 1'b1;
        d_fault = 1'b1;
        d_cause = ExcInstrPage;
      end else if (tlb.access_fault || !tlb.pma.cacheable) begin
        d_resp  = 1'b1;
        d_fault = 1'b1;
      end else begin
        d_inv = tag_err;
        if (pred_hit && data_bad) begin
          d_inv[f2_way_q] = 1'b1;
        end
        f2_par_event = (tag_err != '0) || (pred_hit && data_bad);
        if (pred_hit && !data_bad) begin
          d_resp = 1'b1;
        end else if ((hit_vec != '0) && !pred_hit) begin
          d_wp_upd = 1'b1;
          d_replay = 1'b1;
        end else if (lk_match) begin
          d_resp  = lk_ready;
          d_hold  = !lk_ready;
          d_fwd   = 1'b1;
          d_fault = lk_err;
        end else if (lk_pend) begin
          // A slot of this line stopped by FENCE.I or a snoop is still receiving beats: wait
          // until it drains, then allocate a new refill.
          d_replay = 1'b1;
        end else if (ms_alloc_ok) begin
          ms_alloc = 1'b1;
          d_hold   = 1'b1;
        end else begin
          d_replay = 1'b1;
        end
      end
    end else if (f2_valid_q) begin
      // Held miss: wait for the row in the slot; a slot that went away (prefetch found the
      // line present, or no fill) sends the request back through the arrays.
      if (lk_match) begin
        d_resp  = lk_ready;
        d_hold  = !lk_ready;
        d_fwd   = 1'b1;
        d_fault = lk_err;
      end else begin
        d_replay = 1'b1;
      end
    end
  end

  // Response
  assign ic_rsp_valid_o = d_resp && !ic_flush_i;

  always_comb begin
    ic_rsp_o       = '0;
    ic_rsp_o.vaddr = f2_vaddr_q;
    ic_rsp_o.data  = d_fwd ? lk_data : f2_data;
    ic_rsp_o.pdc   = d_fwd ? lk_pdc : pdc_row_t'(f2_pdc);
    ic_rsp_o.fault = d_fault;
    ic_rsp_o.cause = d_cause;
  end

  // ---------------------------------------------------------------------------------------------
  // Miss slots, refill and prefetch
  // ---------------------------------------------------------------------------------------------
  elm_icache_miss #(
      .Cfg  (Cfg),
      .VIdxW(VIdxW)
  ) u_miss (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_i           (ms_alloc),
      .alloc_line_i      (f2_line),
      .alloc_idx_i       (f2_vaddr_q[LineOffW+:IdxW]),
      .alloc_row_i       (f2_vaddr_q[5:4]),
      .alloc_priv_i      (csr_ctrl_i.priv != PrivU),
      .alloc_ok_o        (ms_alloc_ok),
      .lk_line_i         (f2_line),
      .lk_row_i          (f2_vaddr_q[5:4]),
      .lk_match_o        (lk_match),
      .lk_ready_o        (lk_ready),
      .lk_data_o         (lk_data),
      .lk_pdc_o          (lk_pdc),
      .lk_err_o          (lk_err),
      .lk_pend_o         (lk_pend),
      .pf_probe_req_o    (pf_req),
      .pf_probe_idx_o    (pf_idx),
      .pf_probe_ppn_o    (pf_ppn),
      .pf_probe_gnt_i    (pf_go),
      .pf_probe_done_i   (pf_done),
      .pf_probe_present_i(pf_present),
      .fill_req_o        (ms_fill_req),
      .fill_idx_o        (ms_fill_idx),
      .fill_ppn_o        (ms_fill_ppn),
      .fill_data_o       (ms_fill_data),
      .fill_pdc_o        (ms_fill_pdc),
      .snp_mark_i        (snp_accept),
      .snp_line_i        (snoop_inv_line_i),
      .fence_i           (fencei_req_i),
      .biu_req_valid_o   (biu_req_valid_o),
      .biu_req_o         (biu_req_o),
      .biu_req_ready_i   (biu_req_ready_i),
      .biu_rsp_i         (biu_rsp_i)
  );

  // Line fill: rows with predecode and parity, tag with parity, victim way
  // Injection: the next fill (to set idx, or any set) stores a flipped tag bit, or flipped
  // bits of its first row (bytes 0-15 of the line). A double injection in the data flips
  // bitpos and bitpos + 32 of the data bits: two parity groups, each with one bad bit.
  logic            inj_tag_hit;
  logic            inj_data_hit;
  logic [TagW-1:0] inj_tag_mask;
  logic [RowW-1:0] inj_row_mask;
  logic [7:0]      inj_dpos;
  logic [5:0]      inj_tpos;
  logic            unused_inj_tag_dbl;

  assign inj_tag_hit = fill_go && inj_tag_i.arm &&
      (inj_tag_i.any_idx || (inj_tag_i.idx == 16'(ms_fill_idx)));
  assign inj_data_hit = fill_go && inj_data_i.arm &&
      (inj_data_i.any_idx || (inj_data_i.idx == 16'(ms_fill_idx)));
  // Data bits only (positions 0-127); the tag position wraps to bit 0 past the tag width.
  assign inj_dpos = {1'b0, inj_data_i.bitpos[6:0]};
  assign inj_tpos = (inj_tag_i.bitpos < 8'(TagW)) ? inj_tag_i.bitpos[5:0] : 6'd0;
  assign unused_inj_tag_dbl = inj_tag_i.dbl;  // one tag parity bit: a double flip is invisible
  assign inj_done_o = {inj_data_hit, inj_tag_hit};

  always_comb begin
    inj_tag_mask = '0;
    inj_tag_mask[inj_tpos] = 1'b1;
    inj_row_mask = '0;
    inj_row_mask[inj_dpos] = 1'b1;
    if (inj_data_i.dbl) begin
      inj_row_mask[{1'b0, inj_dpos[6:0]+7'd32}] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      logic [FetchBytes*8-1:0] d;
      logic [PdcRowW-1:0]      p;
      d            = ms_fill_data[b*FetchBytes*8+:FetchBytes*8];
      p            = ms_fill_pdc[b*FetchParcels+:FetchParcels];
      fill_rows[b] = {row_parity(d, p), p, d};
    end
    if (inj_data_hit) begin
      fill_rows[0] = fill_rows[0] ^ inj_row_mask;
    end
  end

  assign fill_tag = {^ms_fill_ppn, ms_fill_ppn} ^ (inj_tag_hit ? inj_tag_mask : '0);

  logic [Ways-1:0] fill_set_vld;
  way_t            first_inv;
  logic            set_full;

  assign fill_set_vld = vld_q[ms_fill_idx];

  always_comb begin
    first_inv = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!fill_set_vld[w]) begin
        first_inv = way_t'(w);
      end
    end
  end

  assign set_full = (fill_set_vld == '1);
  assign victim   = set_full ? rr_way_q : first_inv;

  // ---------------------------------------------------------------------------------------------
  // Valid bits and way predictor
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    vld_d = vld_q;
    if (fill_go) begin
      vld_d[ms_fill_idx][victim] = 1'b1;
    end
    if (f2_first) begin
      vld_d[f2_vaddr_q[LineOffW+:IdxW]] = vld_d[f2_vaddr_q[LineOffW+:IdxW]] & ~d_inv;
    end
    if (p2_valid_q && p2_snoop_q) begin
      vld_d[p2_idx_q] = vld_d[p2_idx_q] & ~p2_inv;
    end
    if (fencei_req_i) begin
      vld_d = '0;
    end
  end

  always_comb begin
    wp_d = wp_q;
    if (d_wp_upd) begin
      wp_d[f2_vaddr_q[LineOffW+:IdxW]] = d_hit_way;
    end
    if (fill_go) begin
      wp_d[ms_fill_idx] = victim;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vld_q    <= '0;
      wp_q     <= '0;
      rr_way_q <= '0;
    end else begin
      vld_q <= vld_d;
      wp_q  <= wp_d;
      if (fill_go && set_full) begin
        rr_way_q <= rr_way_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Snoop invalidation: one tag probe per candidate set, compare two cycles later
  // ---------------------------------------------------------------------------------------------
  assign snoop_inv_ready_o = (snp_st_q == SnpIdle);
  assign snp_accept        = snoop_inv_valid_i && snoop_inv_ready_o;

  if (VIdxW > 0) begin : gen_snp_cand
    assign snp_idx = {snp_cnt_q, snp_line_q[PageOffW-1:LineOffW]};
  end else begin : gen_snp_one
    assign snp_idx = snp_line_q[PageOffW-1:LineOffW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_st_q  <= SnpIdle;
      snp_cnt_q <= '0;
    end else if (snp_accept) begin
      snp_st_q  <= SnpProbe;
      snp_cnt_q <= '0;
    end else if (snp_go) begin
      snp_cnt_q <= snp_cnt_q + 1'b1;
      if (snp_cnt_q == $bits(snp_cnt_q)'(NumCand - 1)) begin
        snp_st_q <= SnpIdle;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_accept) begin
      snp_line_q <= snoop_inv_line_i;
    end
  end

  // Probe pipeline: P0 tag read (snoop or prefetch), P1 capture, P2 compare
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= snp_go || pf_go;
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_go || pf_go) begin
      p1_snoop_q <= snp_go;
      p1_idx_q   <= snp_go ? snp_idx : pf_idx;
      p1_ppn_q   <= snp_go ? snp_line_q[PaddrW-1:PageOffW] : pf_ppn;
    end
    if (p1_valid_q) begin
      p2_snoop_q <= p1_snoop_q;
      p2_idx_q   <= p1_idx_q;
      p2_ppn_q   <= p1_ppn_q;
      p2_tags_q  <= arr_tags;
    end
  end

  // A way with a tag parity error is treated as a match (invalidated or prefetch dropped).
  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      p2_hit[w] = (p2_tags_q[w][PpnW-1:0] == p2_ppn_q) || (^p2_tags_q[w]);
    end
  end

  assign p2_inv     = p2_hit;
  assign pf_done    = p2_valid_q && !p2_snoop_q;
  assign pf_present = ((vld_q[p2_idx_q] & p2_hit) != '0);

  // ---------------------------------------------------------------------------------------------
  // FENCE.I and error events
  // ---------------------------------------------------------------------------------------------
  logic           fencei_done_q;
  logic           err_valid_q;
  elm_err_event_t err_pl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fencei_done_q <= 1'b0;
      err_valid_q   <= 1'b0;
    end else begin
      fencei_done_q <= fencei_req_i;
      err_valid_q   <= f2_par_event;
    end
  end

  elm_err_event_t err_d;

  always_comb begin
    err_d          = '0;
    err_d.valid    = f2_par_event;
    err_d.src      = (tag_err != '0) ? ErrSrcIcTag : ErrSrcIcData;
    err_d.sev      = SevCorrected;
    err_d.addr     = {f2_line, {LineOffW{1'b0}}};
    err_d.syndrome = 16'({tag_err, data_par_bad});
  end

  always_ff @(posedge clk_i) begin
    if (f2_par_event) begin
      err_pl_q <= err_d;
    end
  end

  always_comb begin
    err_o       = err_pl_q;
    err_o.valid = err_valid_q;
  end

  assign fencei_done_o = fencei_done_q;

  // Fields of the ITLB response not used by a fetch
  logic unused_tlb;

  assign unused_tlb = ^{tlb.valid, tlb.paddr[LineOffW-1:0], tlb.pma.device, tlb.pma.exec,
                        tlb.pma.amo, tlb.pma.read, tlb.pma.write, tlb.pma.hit,
                        err_pl_q.valid};

`ifndef SYNTHESIS
  // The fetch request is not held: F0 presents the packet it wants in this cycle and may
  // change it (a redirect) while ic_req_ready_o is low; ready depends on flops only.
  a_req_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ic_req_valid_i |-> ic_req_i.vaddr[3:0] == 4'd0)
  else $error("elm_icache: fetch request not 16-byte aligned");

  a_f2_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2_valid_q |-> f2_vaddr_q == head_vaddr)
  else $error("elm_icache: F2 request is not the oldest pending request");

  a_tlb_with_f2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2_first |-> tlb.valid)
  else $error("elm_icache: no ITLB response for the F2 request");

  a_one_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2_first |-> $onehot0(hit_vec))
  else $error("elm_icache: line present in two ways");

  a_one_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({d_resp, d_hold, d_replay}))
  else $error("elm_icache: F2 decision not unique");

  a_f2_decides :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f2_valid_q |-> d_resp || d_hold || d_replay)
  else $error("elm_icache: F2 request without a decision");

  a_port_users :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fill_go, snp_go, pf_go, f0_valid}
  ))
  else $error("elm_icache: two users of the array port");
`endif

endmodule
