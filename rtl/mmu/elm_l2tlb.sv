// elm_l2tlb: pipelined set-associative L2 TLB shared by the micro-TLBs: one array per page size
// (4 KB: Cfg.L2TlbEntries, 2 MB: / 8, 1 GB: / 64, at least two sets each), Cfg.L2TlbWays ways,
// one elm_ram_1p per way and size; a word holds VPN, ASID, global, page size, permissions, PPN
// and two interleaved parity bits; valid and global bits are flops.
// Lookup (req_valid_i/req_ready_o, one per cycle, req_tag_i returned with the answer): L1 the
// three arrays read the set of their page size; L2 the read data is registered; L3 compare of
// all ways and of the fill register (size, VPN under the size mask, ASID or global, parity):
// rsp_valid_o 3 cycles after acceptance. Fill (fill_valid_i/fill_ready_o, one in flight, before
// lookups): reads its set in L1, writes in its L3 the way of the same page, else the first
// invalid, else the round-robin way; no lookup is taken in the cycle before either. Hazard: a
// lookup that read its set in the cycle before a fill's write ignores the written way, and
// every lookup compares the fill register (the last fill, until the next or a flush).
// Scrub: a read of the next set (all arrays) in a slot no lookup or fill takes, at most one
// every ScrubGap cycles, forced ahead of a lookup after ScrubForce cycles without one.
// Parity error in a valid way read by a lookup or the scrub: the way is invalidated, one
// corrected record per read on err_o. Injection: inj_i flips one or two adjacent bits of the
// next fill word (index: 4 KB, 2 MB, then 1 GB array, set * ways + way); inj_done_o pulses one
// cycle after that write (registered). SFENCE.VMA: all; by ASID every non-global entry; by
// address the address's set in each array (non-global only when also by ASID). flush_i: all.
module elm_l2tlb
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg  = ElmCfgApplication,
    parameter int unsigned TagW = 2
) (
    input  logic                   clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Lookup (tag returned with the response)
    input  logic                   req_valid_i,
    output logic                   req_ready_o,
    input  logic [VpnW-1:0]        req_vpn_i,
    input  logic [AsidW-1:0]       req_asid_i,
    input  logic [TagW-1:0]        req_tag_i,
    output logic                   rsp_valid_o,
    output logic [TagW-1:0]        rsp_tag_o,
    output logic                   rsp_hit_o,
    output elm_l2tlb_entry_t       rsp_entry_o,
    // Fill from a walk
    input  logic                   fill_valid_i,
    output logic                   fill_ready_o,
    input  elm_l2tlb_entry_t       fill_entry_i,
    // Flushes
    input  logic                   flush_i,
    input  elm_sfence_t            sfence_i,
    // Parity error record and fault injection (one-shot, from the safety unit)
    output elm_err_event_t         err_o,
    input  elm_inj_t               inj_i,
    output logic                   inj_done_o
);

  localparam int unsigned NumSz = 3;  // arrays: 0 4 KB, 1 2 MB, 2 1 GB
  localparam int unsigned Ways = Cfg.L2TlbWays;
  localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned EntW = $bits(elm_l2tlb_entry_t);
  localparam int unsigned ParW = 2;  // parity of the even and of the odd bit positions
  localparam int unsigned RamW = EntW + ParW;
  localparam int unsigned PosW = $clog2(RamW);
  localparam int unsigned ScrubGap = 8;  // cycles between two scrub reads, at least
  localparam int unsigned ScrubForce = 64;  // a scrub read takes a lookup slot after this
  localparam int unsigned ScrubCntW = $clog2(ScrubForce);

  // Sets of the array of page size z
  function automatic int unsigned sets_of(int unsigned z);
    int unsigned n;
    case (z)
      1:       n = Cfg.L2TlbEntries / 8;
      2:       n = Cfg.L2TlbEntries / 64;
      default: n = Cfg.L2TlbEntries;
    endcase
    n = n / Cfg.L2TlbWays;
    return (n < 2) ? 2 : n;
  endfunction

  // First injection index of the array of page size z
  function automatic int unsigned base_of(int unsigned z);
    int unsigned b;
    b = 0;
    for (int unsigned k = 0; k < z; k++) begin
      b += sets_of(k) * Ways;
    end
    return b;
  endfunction

  if ((Ways < 1) || (Cfg.L2TlbEntries % Ways != 0) || ((1 << $clog2(
          Cfg.L2TlbEntries / Ways
      )) != Cfg.L2TlbEntries / Ways)) begin : gen_chk
    $fatal(1, "elm_l2tlb: L2TlbEntries / L2TlbWays must be a power of two");
  end
  if ((Cfg.L2TlbEntries / Ways < 2) || ($clog2(
          Cfg.L2TlbEntries / Ways
      ) > VpnLevelW)) begin : gen_chk_set
    $fatal(1, "elm_l2tlb: the 4 KB array needs 2 to 512 sets (one VPN level indexes it)");
  end
  if (RamW > 256) begin : gen_chk_inj
    $fatal(1, "elm_l2tlb: the injection bit position cannot reach every stored bit");
  end
  if (base_of(NumSz) > 65536) begin : gen_chk_idx
    $fatal(1, "elm_l2tlb: the injection index cannot reach every entry");
  end
  if (NumSz * Ways > 15) begin : gen_chk_syndrome
    $fatal(1, "elm_l2tlb: the bad ways of the three arrays and the scrub flag need 16 bits");
  end
  if ((ScrubGap < 2) || (ScrubForce <= ScrubGap) || ((1 << ScrubCntW) != ScrubForce)) begin
    : gen_chk_scrub
    $fatal(1, "elm_l2tlb: ScrubForce must be a power of two above ScrubGap");
  end

  typedef logic [VpnW-1:0] vpn_t;
  typedef logic [RamW-1:0] word_t;

  // Stored word: {parity bits, entry}. Group g holds the word bits at positions i with
  // i % 2 == g, one parity bit included; each group has even parity.
  function automatic word_t group_mask(input int unsigned g);
    word_t m;
    for (int unsigned i = 0; i < RamW; i++) begin
      m[i] = ((i % 2) == g);
    end
    return m;
  endfunction

  localparam word_t Group0 = group_mask(0);
  localparam word_t Group1 = group_mask(1);

  function automatic word_t encode(elm_l2tlb_entry_t e);
    word_t w;
    w = word_t'(e);
    w[EntW+:ParW] = '0;
    w[EntW+(EntW%2)] = ^(w & Group0);
    w[EntW+1-(EntW%2)] = ^(w & Group1);
    return w;
  endfunction

  function automatic logic par_bad(word_t w);
    return (^(w & Group0)) || (^(w & Group1));
  endfunction

  function automatic logic vpn_match(vpn_t a, vpn_t b, elm_pg_size_e size);
    vpn_t mask;
    case (size)
      Pg2M:    mask = ~vpn_t'((1 << VpnLevelW) - 1);
      Pg1G:    mask = ~vpn_t'((1 << (2 * VpnLevelW)) - 1);
      default: mask = '1;
    endcase
    return ((a ^ b) & mask) == '0;
  endfunction

  function automatic elm_pg_size_e size_of(int unsigned z);
    case (z)
      1:       return Pg2M;
      2:       return Pg1G;
      default: return Pg4K;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pipeline: L1 (RAM read, or the fill's read or write), L2 (data arriving), L3 (compare).
  // An operation is a lookup, a scrub read or the fill's set read; the fill writes in its L3.
  // ---------------------------------------------------------------------------------------------
  logic             lk_take;
  logic             fl_take;
  logic             sc_take;
  logic             p1_valid_q;
  logic             p1_fill_q;
  logic             p1_scrub_q;
  logic             p2_valid_q;
  logic             p2_fill_q;
  logic             p2_scrub_q;
  logic             p3_valid_q;
  logic             p3_fill_q;
  logic             p3_scrub_q;
  vpn_t             p1_vpn_q;
  vpn_t             p2_vpn_q;
  vpn_t             p3_vpn_q;
  logic [AsidW-1:0] p1_asid_q;
  logic [AsidW-1:0] p2_asid_q;
  logic [AsidW-1:0] p3_asid_q;
  logic [TagW-1:0]  p1_tag_q;
  logic [TagW-1:0]  p2_tag_q;
  logic [TagW-1:0]  p3_tag_q;

  // Fill register (also the bypass entry of the hazard rule) and its state
  elm_l2tlb_entry_t fl_q;
  logic             byp_valid_q;    // fl_q may answer lookups
  logic             fl_drop_q;      // a flush met the fill in flight: it writes nothing
  logic             fl_write;       // the fill writes this cycle (its L3)
  logic             flush_evt;
  logic             inj_done_q;     // injection done, registered toward the safety unit

  assign flush_evt = flush_i || sfence_i.valid;

  // Scrub: the set counter steps through every set of the largest array (the others take its
  // low bits); a read at most every ScrubGap cycles bounds its events to one per ScrubGap
  // cycles (the MMU's error queue sizing), and the forced read bounds the time to reach a set.
  localparam int unsigned ScrubSets = sets_of(0);
  localparam int unsigned ScrSetW = $clog2(ScrubSets);

  logic [ScrSetW-1:0]   sc_set_q;
  logic [ScrubCntW-1:0] sc_wait_q;
  logic                 sc_due;
  logic                 sc_force;
  logic                 slot_free;
  vpn_t                 sc_vpn;

  always_comb begin
    sc_vpn = '0;
    for (int unsigned z = 0; z < NumSz; z++) begin
      sc_vpn[z*VpnLevelW+:ScrSetW] = sc_set_q;
    end
  end

  assign sc_due   = (sc_wait_q >= ScrubCntW'(ScrubGap - 1));
  assign sc_force = (sc_wait_q == ScrubCntW'(ScrubForce - 1));

  // A fill is taken when none is in flight; a lookup is not taken in the cycle of a fill's take
  // (the fill reads in the next cycle) nor while the fill is in L2 (it writes in the next).
  // The forced scrub read takes the slot of a lookup (which waits in its slot), never a fill's.
  assign fill_ready_o = !(p1_valid_q && p1_fill_q) && !(p2_valid_q && p2_fill_q) &&
      !(p3_valid_q && p3_fill_q);
  assign fl_take      = fill_valid_i && fill_ready_o;
  assign slot_free    = !fl_take && !(p2_valid_q && p2_fill_q);
  assign req_ready_o  = slot_free && !sc_force;
  assign lk_take      = req_valid_i && req_ready_o;
  assign sc_take      = slot_free && (sc_force || (sc_due && !req_valid_i));
  assign fl_write     = p3_valid_q && p3_fill_q && !fl_drop_q && !flush_evt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_set_q  <= '0;
      sc_wait_q <= '0;
    end else if (sc_take) begin
      sc_set_q  <= sc_set_q + 1'b1;
      sc_wait_q <= '0;
    end else if (!sc_force) begin
      sc_wait_q <= sc_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q  <= 1'b0;
      p2_valid_q  <= 1'b0;
      p3_valid_q  <= 1'b0;
      byp_valid_q <= 1'b0;
      fl_drop_q   <= 1'b0;
    end else begin
      p1_valid_q <= lk_take || fl_take || sc_take;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      if (flush_evt) begin
        byp_valid_q <= 1'b0;
      end else if (fl_take) begin
        byp_valid_q <= 1'b1;
      end
      if (fl_take) begin
        fl_drop_q <= flush_evt;
      end else if (flush_evt) begin
        fl_drop_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_take || fl_take || sc_take) begin
      p1_fill_q  <= fl_take;
      p1_scrub_q <= sc_take;
      p1_vpn_q   <= fl_take ? fill_entry_i.vpn : (sc_take ? sc_vpn : req_vpn_i);
      p1_asid_q  <= req_asid_i;
      p1_tag_q   <= req_tag_i;
    end
    if (p1_valid_q) begin
      p2_fill_q  <= p1_fill_q;
      p2_scrub_q <= p1_scrub_q;
      p2_vpn_q  <= p1_vpn_q;
      p2_asid_q <= p1_asid_q;
      p2_tag_q  <= p1_tag_q;
    end
    if (p2_valid_q) begin
      p3_fill_q  <= p2_fill_q;
      p3_scrub_q <= p2_scrub_q;
      p3_vpn_q  <= p2_vpn_q;
      p3_asid_q <= p2_asid_q;
      p3_tag_q  <= p2_tag_q;
    end
    if (fl_take) begin
      fl_q <= fill_entry_i;
    end
  end

  // A lookup compare in L3 (answered), or a parity check in L3 (lookup or scrub read)
  logic p3_lookup;
  logic p3_check;

  assign p3_lookup = p3_valid_q && !p3_fill_q && !p3_scrub_q;
  assign p3_check  = p3_valid_q && !p3_fill_q;

  // Fault injection into the word of the fill write (index within the fill's array added below)
  logic [PosW-1:0] inj_pos;
  logic [PosW-1:0] inj_pos2;
  word_t           inj_flip;

  assign inj_pos  = (inj_i.bitpos < 8'(RamW)) ? PosW'(inj_i.bitpos) : '0;
  assign inj_pos2 = (inj_pos == PosW'(RamW - 1)) ? inj_pos - 1'b1 : inj_pos + 1'b1;

  always_comb begin
    inj_flip = '0;
    inj_flip[inj_pos] = 1'b1;
    if (inj_i.dbl) begin
      inj_flip[inj_pos2] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // One array per page size
  // ---------------------------------------------------------------------------------------------
  logic             [NumSz-1:0]           arr_hit;
  elm_l2tlb_entry_t [NumSz-1:0]           arr_ent;
  logic             [NumSz-1:0][Ways-1:0] arr_par_err;
  logic             [NumSz-1:0]           arr_inj;

  for (genvar z = 0; z < NumSz; z++) begin : gen_arr
    localparam int unsigned Sets = sets_of(z);
    localparam int unsigned SetW = $clog2(Sets);
    localparam elm_pg_size_e Size = size_of(z);

    if ((1 << SetW) != Sets) begin : gen_chk_pow2
      $fatal(1, "elm_l2tlb: the sets of an array must be a power of two");
    end

    // The VPN bits of this page size's level above the set index are the tag (vpn_match)
    /* verilator lint_off UNUSEDSIGNAL */
    function automatic logic [SetW-1:0] set_of(vpn_t vpn);
      return vpn[z*VpnLevelW+:SetW];
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    logic                      is_fill_sz;   // the fill in flight is of this size
    logic [Ways-1:0][RamW-1:0] ram_rdata;
    logic [Ways-1:0][RamW-1:0] data_q;       // registered read data (L3)
    logic [Sets-1:0][Ways-1:0] valid_q;
    logic [Sets-1:0][Ways-1:0] valid_d;
    logic [Sets-1:0][Ways-1:0] glob_q;
    logic [WayW-1:0]           rr_q;
    logic [SetW-1:0]           rd_set;
    logic [SetW-1:0]           cmp_set;
    logic                      rd_req;
    logic                      wr_req;
    logic [Ways-1:0]           way_hit;
    logic [Ways-1:0]           way_same;
    logic [Ways-1:0]           par_err;
    elm_l2tlb_entry_t [Ways-1:0] way_ent;
    elm_l2tlb_entry_t          hit_ent;
    logic [WayW-1:0]           fill_way;
    logic                      inj_hit;
    logic [15:0]               fill_idx;
    logic [Ways-1:0]           wmask_q;      // ways written after this L3 lookup's read

    assign is_fill_sz = (fl_q.size == Size);
    assign rd_set  = set_of(p1_vpn_q);
    assign cmp_set = set_of(p3_vpn_q);
    // L1: every array reads for a lookup, the fill's array for the fill
    assign rd_req  = p1_valid_q && (!p1_fill_q || is_fill_sz);
    assign wr_req  = fl_write && is_fill_sz;

    for (genvar w = 0; w < Ways; w++) begin : gen_way
      logic set_valid;
      assign way_ent[w] = data_q[w][EntW-1:0];
      assign set_valid  = valid_q[cmp_set][w] && !wmask_q[w];
      assign par_err[w] = p3_check && set_valid && par_bad(data_q[w]);
      assign way_hit[w] = p3_lookup && set_valid && !par_err[w] && (way_ent[w].size == Size) &&
          vpn_match(way_ent[w].vpn, p3_vpn_q, Size) &&
          (way_ent[w].g || (way_ent[w].asid == p3_asid_q));
      assign way_same[w] = set_valid && (way_ent[w].size == fl_q.size) &&
          vpn_match(way_ent[w].vpn, fl_q.vpn, fl_q.size) &&
          (way_ent[w].g || fl_q.g || (way_ent[w].asid == fl_q.asid));

      elm_ram_1p #(
          .Depth(Sets),
          .Width(RamW)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (rd_req || (wr_req && (fill_way == WayW'(w)))),
          .we_i   (wr_req),
          .addr_i (wr_req ? cmp_set : rd_set),
          .wdata_i(encode(fl_q) ^ (inj_hit ? inj_flip : '0)),
          .rdata_o(ram_rdata[w])
      );
    end

    always_comb begin
      hit_ent = '0;
      for (int w = Ways - 1; w >= 0; w--) begin
        if (way_hit[w]) begin
          hit_ent = way_ent[w];
        end
      end
    end

    assign arr_hit[z]     = |way_hit;
    assign arr_ent[z]     = hit_ent;
    assign arr_par_err[z] = par_err;

    // Fill way: the way with the same page, else the first invalid, else round-robin
    always_comb begin
      fill_way = rr_q;
      for (int w = Ways - 1; w >= 0; w--) begin
        if (!valid_q[cmp_set][w]) begin
          fill_way = WayW'(w);
        end
      end
      for (int w = Ways - 1; w >= 0; w--) begin
        if (way_same[w]) begin
          fill_way = WayW'(w);
        end
      end
    end

    assign fill_idx = 16'(base_of(z)) + 16'(cmp_set) * 16'(Ways) + 16'(fill_way);
    // inj_done_q: the done pulse is registered, the register still armed for one cycle
    assign inj_hit = inj_i.arm && !inj_done_q && wr_req &&
        (inj_i.any_idx || (inj_i.idx == fill_idx));
    assign arr_inj[z] = inj_hit;

    // Valid bits: fill, parity invalidation, flushes (by address: the set of this size)
    logic [SetW-1:0] sf_set;

    assign sf_set = set_of(sfence_i.vaddr[VpnW+PageOffW-1:PageOffW]);

    always_comb begin
      valid_d = valid_q;
      valid_d[cmp_set] = valid_q[cmp_set] & ~par_err;
      if (wr_req) begin
        valid_d[cmp_set][fill_way] = 1'b1;
      end
      if (sfence_i.valid) begin
        for (int unsigned s = 0; s < Sets; s++) begin
          if (!sfence_i.by_addr || (SetW'(s) == sf_set)) begin
            valid_d[s] = sfence_i.by_asid ? (valid_d[s] & glob_q[s]) : '0;
          end
        end
      end
      if (flush_i) begin
        valid_d = '0;
      end
    end

    // Hazard: the lookup in L2 during a fill write read the set one cycle before it. When it is
    // the same set, the written way's valid bit belongs to the new word while the lookup holds
    // the old one (maybe an entry flushed long ago): that way is ignored in its L3 compare,
    // and the new entry is found in the fill register.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wmask_q <= '0;
      end else begin
        wmask_q <= '0;
        if (wr_req && p2_valid_q && !p2_fill_q && (set_of(p2_vpn_q) == cmp_set)) begin
          wmask_q[fill_way] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
        rr_q    <= '0;
      end else begin
        valid_q <= valid_d;
        if (wr_req) begin
          rr_q <= (rr_q == WayW'(Ways - 1)) ? '0 : rr_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_req) begin
        glob_q[cmp_set][fill_way] <= fl_q.g;
      end
      if (p2_valid_q && (!p2_fill_q || is_fill_sz)) begin
        data_q <= ram_rdata;
      end
    end

`ifndef SYNTHESIS
    a_one_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(way_hit))
    else $error("elm_l2tlb: more than one way hits");
`endif
  end

  // ---------------------------------------------------------------------------------------------
  // Response: the fill register first (newest), then the 4 KB, 2 MB and 1 GB arrays
  // ---------------------------------------------------------------------------------------------
  logic byp_hit;

  assign byp_hit = p3_lookup && byp_valid_q && vpn_match(
      fl_q.vpn, p3_vpn_q, fl_q.size
  ) && (fl_q.g || (fl_q.asid == p3_asid_q));

  always_comb begin
    rsp_entry_o = fl_q;
    if (!byp_hit) begin
      rsp_entry_o = '0;
      for (int z = NumSz - 1; z >= 0; z--) begin
        if (arr_hit[z]) begin
          rsp_entry_o = arr_ent[z];
        end
      end
    end
  end

  assign rsp_valid_o = p3_lookup;
  assign rsp_tag_o   = p3_tag_q;
  assign rsp_hit_o   = byp_hit || (|arr_hit);
  // The done pulse leaves from a register: the safety unit's injection register is a flop
  // behind it, not the fill's way select (fill-way compare, index compare). The register stays
  // armed one cycle longer; fills write at least three cycles apart, and inj_done_q keeps a
  // write in that cycle from taking the injection again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_done_q <= 1'b0;
    end else begin
      inj_done_q <= |arr_inj;
    end
  end

  assign inj_done_o = inj_done_q;

  // Corrected record of a parity error (one per lookup or scrub read, every array's bad ways in
  // the syndrome, bit 15 set for a scrub read, whose address holds the set of each array)
  logic           err_valid_q;
  elm_err_event_t err_q;
  logic           any_par_err;

  assign any_par_err = |arr_par_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= any_par_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_par_err) begin
      err_q          <= '0;
      err_q.src      <= ErrSrcTlb;
      err_q.sev      <= SevCorrected;
      err_q.addr     <= PaddrW'({p3_vpn_q, {PageOffW{1'b0}}});
      err_q.syndrome <= {p3_scrub_q, 15'(arr_par_err)};
    end
  end

  always_comb begin
    err_o       = err_q;
    err_o.valid = err_valid_q;
  end

  // The L2 TLB flushes a superset of an SFENCE.VMA by ASID: the ASID value is not needed.
  logic unused_sfence;
  assign unused_sfence = ^sfence_i.asid;

`ifndef SYNTHESIS
  a_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fill_valid_i && !fill_ready_o) |=> (fill_valid_i || flush_i || sfence_i.valid))
  else $error("elm_l2tlb: fill withdrawn before it was accepted");

  a_one_port_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fl_take && lk_take))
  else $error("elm_l2tlb: fill and lookup accepted together");

  // The fill's write (L3) never meets a read in L1: the cycle before it took nothing
  a_write_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (p3_valid_q && p3_fill_q) |-> !p1_valid_q)
  else $error("elm_l2tlb: a read in the cycle of the fill write");

  a_scrub_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sc_take |-> sc_due)
  else $error("elm_l2tlb: two scrub reads closer than ScrubGap");

  a_scrub_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({lk_take, fl_take, sc_take}))
  else $error("elm_l2tlb: two operations take the L1 slot");

  a_one_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {p1_valid_q && p1_fill_q, p2_valid_q && p2_fill_q, p3_valid_q && p3_fill_q}
  ))
  else $error("elm_l2tlb: two fills in flight");
`endif

endmodule
