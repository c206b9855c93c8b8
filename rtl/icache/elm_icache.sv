// elm_icache: L1 instruction cache, Cfg.IcacheBytes in Cfg.IcacheWays ways of 64-byte lines,
// virtually indexed (VA bit 12 in the index when a way exceeds the 4 KB page), physically
// tagged, with a way predictor, predecode stored per parcel, parity on tags and data, two
// refill slots (one usable by next-line prefetch) and the ITLB (elm_tlb).
// Pipeline: F0 request (ic_req_valid_i/ready_o; the arrays read all tags and one bank of the
// predicted way), F1 array read and ITLB lookup, F2 (elm_icache_lookup) tag compare with the
// ITLB address, way and parity checks and the response (ic_rsp_valid_o two cycles after the
// request on a hit, one packet per cycle, always in request order, never back-pressured).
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
  import elm_icache_pkg::*;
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

  // F1 registers; F2 (elm_icache_lookup)
  logic                       f1_valid_q;
  elm_pc_t                    f1_vaddr_q;
  way_t                       f1_way_q;
  logic                       f2_valid;
  logic                       f2_hold;
  elm_pc_t                    f2_vaddr;
  line_t                      f2_line;
  idx_t                       f2_idx;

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
  logic                       kill;
  logic                       d_inv_valid;
  logic [Ways-1:0]            d_inv;
  logic                       d_wp_upd;
  way_t                       d_hit_way;

  // ---------------------------------------------------------------------------------------------
  // F0: array port arbitration (fill > snoop probe > prefetch probe > replay > new request)
  // ---------------------------------------------------------------------------------------------
  assign fill_go = ms_fill_req;
  assign snp_go  = (snp_st_q == SnpProbe) && !fill_go;
  assign pf_go   = pf_req && !fill_go && (snp_st_q == SnpIdle);
  assign rep_go  = pq_replay && !f2_hold && rep_pend && !fill_go &&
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
  assign pop = d_resp;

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
  // F1 register
  // ---------------------------------------------------------------------------------------------
  logic f1_valid_d;

  assign f1_valid_d = ic_flush_i ? push : (f0_valid && !kill);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= f1_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f0_valid) begin
      f1_vaddr_q <= f0_vaddr;
      f1_way_q   <= f0_way;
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
  // F2: tag compare, way and parity check, decision and response
  // ---------------------------------------------------------------------------------------------
  elm_icache_lookup #(
      .Ways(Ways),
      .Sets(Sets)
  ) u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .f1_valid_i    (f1_valid_q),
      .f1_vaddr_i    (f1_vaddr_q),
      .f1_way_i      (f1_way_q),
      .f1_tags_i     (arr_tags),
      .f1_row_i      (arr_row),
      .f1_vbits_i    (vld_q[f1_vaddr_q[LineOffW+:IdxW]]),
      .flush_i       (ic_flush_i),
      .tlb_i         (itlb_rsp[0]),
      .lk_match_i    (lk_match),
      .lk_ready_i    (lk_ready),
      .lk_data_i     (lk_data),
      .lk_pdc_i      (lk_pdc),
      .lk_err_i      (lk_err),
      .lk_pend_i     (lk_pend),
      .alloc_ok_i    (ms_alloc_ok),
      .alloc_o       (ms_alloc),
      .f2_valid_o    (f2_valid),
      .f2_hold_o     (f2_hold),
      .f2_vaddr_o    (f2_vaddr),
      .f2_line_o     (f2_line),
      .resp_o        (d_resp),
      .hold_o        (d_hold),
      .replay_o      (d_replay),
      .kill_o        (kill),
      .inv_valid_o   (d_inv_valid),
      .inv_mask_o    (d_inv),
      .wp_upd_o      (d_wp_upd),
      .wp_way_o      (d_hit_way),
      .ic_rsp_valid_o(ic_rsp_valid_o),
      .ic_rsp_o      (ic_rsp_o),
      .err_o         (err_o)
  );

  assign f2_idx = f2_vaddr[LineOffW+:IdxW];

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
      .alloc_idx_i       (f2_idx),
      .alloc_row_i       (f2_vaddr[5:4]),
      .alloc_priv_i      (csr_ctrl_i.priv != PrivU),
      .alloc_ok_o        (ms_alloc_ok),
      .lk_line_i         (f2_line),
      .lk_row_i          (f2_vaddr[5:4]),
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
      logic [RowDataW-1:0]     d;
      logic [PdcRowW-1:0]      p;
      d            = ms_fill_data[b*RowDataW+:RowDataW];
      p            = ms_fill_pdc[b*FetchParcels+:FetchParcels];
      fill_rows[b] = {elm_ic_row_parity(d, p), p, d};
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
    if (d_inv_valid) begin
      vld_d[f2_idx] = vld_d[f2_idx] & ~d_inv;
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
      wp_d[f2_idx] = d_hit_way;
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
  // FENCE.I done
  // ---------------------------------------------------------------------------------------------
  logic fencei_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fencei_done_q <= 1'b0;
    end else begin
      fencei_done_q <= fencei_req_i;
    end
  end

  assign fencei_done_o = fencei_done_q;

`ifndef SYNTHESIS
  // The fetch request is not held: F0 presents the packet it wants in this cycle and may
  // change it (a redirect) while ic_req_ready_o is low; ready depends on flops only.
  a_req_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ic_req_valid_i |-> ic_req_i.vaddr[3:0] == 4'd0)
  else $error("elm_icache: fetch request not 16-byte aligned");

  a_f2_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2_valid |-> f2_vaddr == head_vaddr)
  else $error("elm_icache: F2 request is not the oldest pending request");

  a_port_users :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fill_go, snp_go, pf_go, f0_valid}
  ))
  else $error("elm_icache: two users of the array port");
`endif

endmodule
