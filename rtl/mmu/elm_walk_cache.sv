// elm_walk_cache: fully associative cache of non-leaf PTEs (Cfg.WalkCacheEntries, flops) with
// one lookup port per walker and one fill port per walker (the lowest-numbered fill of a
// cycle is written, the others are dropped: the walker does not wait).
// An entry maps VPN[2] (a level-2 PTE, next table at level 1) or VPN[2:1] (a level-1 PTE, next
// table at level 0) of an ASID, or of every ASID when the path was global, to the next
// table's PPN. Lookup is combinational in the cycle of lookup_vpn_i: the deepest match wins.
// Each entry has two interleaved parity bits (even and odd bit positions of the stored word).
// A parity error on a matching entry invalidates it and answers a miss; err_o[p] of lookup
// port p carries a corrected record (its VPN) one cycle later, unless a lower port reports
// the same entries. Scrub: a pointer checks one entry per cycle (valid and parity bad, not
// reported by a lookup in that cycle): the entry is invalidated, err_o[NumPorts] carries the
// record one cycle later, and the scrub pauses ScrubGap cycles after a report.
// Injection: an armed inj_i flips bit bitpos (and bitpos + 1, or bitpos - 1 for the last
// bit) of the word of the next fill, to entry idx or any entry; inj_done_o pulses one cycle
// after that write (registered). SFENCE.VMA and flush_i invalidate every entry.
// Replacement: first invalid entry, else round-robin.
module elm_walk_cache
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg      = ElmCfgApplication,
    parameter int unsigned NumPorts = 2
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Lookup, one per walker
    input  logic          [NumPorts-1:0]         lookup_valid_i,
    input  logic          [NumPorts-1:0][VpnW-1:0]  lookup_vpn_i,
    input  logic          [NumPorts-1:0][AsidW-1:0] lookup_asid_i,
    output logic          [NumPorts-1:0]         hit_o,
    output logic          [NumPorts-1:0]         hit_level0_o,   // next table is level 0
    output logic          [NumPorts-1:0][PageNumW-1:0]  hit_ppn_o,
    output logic          [NumPorts-1:0]         hit_global_o,
    // Fill, one per walker: the PTE at level fill_level0_i ? 1 : 2 of fill_vpn_i
    input  logic          [NumPorts-1:0]         fill_valid_i,
    input  logic          [NumPorts-1:0][VpnW-1:0]  fill_vpn_i,
    input  logic          [NumPorts-1:0]         fill_level0_i,
    input  logic          [NumPorts-1:0][PageNumW-1:0]  fill_ppn_i,
    input  logic          [NumPorts-1:0]         fill_global_i,
    input  logic          [NumPorts-1:0][AsidW-1:0] fill_asid_i,
    // Flushes
    input  logic                                 flush_i,
    // Parity error records (one per lookup port, then the scrub) and fault injection
    output elm_err_event_t [NumPorts:0]          err_o,
    input  elm_inj_t                             inj_i,
    output logic                                 inj_done_o
);

  localparam int unsigned Entries = Cfg.WalkCacheEntries;
  localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned TagW = VpnW - VpnLevelW;  // VPN[2:1]
  localparam int unsigned ScrubGap = 8;  // cycles the scrub pauses after a report
  localparam int unsigned GapW = $clog2(ScrubGap);
  // Syndrome of a scrub record: found by the scrub, in the walk cache
  localparam logic [15:0] SynScrub = 16'hc000;

  if (Entries < 2) begin : gen_chk_entries
    $fatal(1, "elm_walk_cache: WalkCacheEntries must be at least 2");
  end
  if ((NumPorts < 1) || (NumPorts > MaxWalkers)) begin : gen_chk_ports
    $fatal(1, "elm_walk_cache: NumPorts must be 1 to MaxWalkers");
  end

  typedef struct packed {
    logic             level0;  // PTE of level 1 (tag VPN[2:1]); else level 2 (tag VPN[2])
    logic [TagW-1:0]  tag;     // VPN[2:1]; VPN[1] unused for a level-2 PTE
    logic [AsidW-1:0] asid;
    logic             g;
    logic [PageNumW-1:0]  ppn;
  } wc_entry_t;

  localparam int unsigned EntW = $bits(wc_entry_t);
  localparam int unsigned ParW = 2;  // parity of the even and of the odd bit positions
  localparam int unsigned WordW = EntW + ParW;
  localparam int unsigned PosW = $clog2(WordW);

  if (WordW > 256) begin : gen_chk_inj
    $fatal(1, "elm_walk_cache: the injection bit position cannot reach every stored bit");
  end

  typedef logic [WordW-1:0] word_t;

  // Stored word: {parity bits, entry}. Group g holds the word bits at positions i with
  // i % 2 == g, one parity bit included; each group has even parity.
  function automatic word_t group_mask(input int unsigned g);
    word_t m;
    for (int unsigned i = 0; i < WordW; i++) begin
      m[i] = ((i % 2) == g);
    end
    return m;
  endfunction

  localparam word_t Group0 = group_mask(0);
  localparam word_t Group1 = group_mask(1);

  function automatic word_t encode(wc_entry_t e);
    word_t w;
    w = word_t'(e);
    w[EntW+(EntW%2)] = ^(w & Group0);
    w[EntW+1-(EntW%2)] = ^(w & Group1);
    return w;
  endfunction

  logic      [Entries-1:0] valid_q;
  logic      [Entries-1:0] valid_d;
  wc_entry_t [Entries-1:0] ent_q;
  logic      [Entries-1:0][ParW-1:0] par_q;
  logic      [IdxW-1:0]    rr_q;

  // Parity of every stored word
  logic [Entries-1:0] ent_bad;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      ent_bad[e] = (^({par_q[e], ent_q[e]} & Group0)) || (^({par_q[e], ent_q[e]} & Group1));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------------------------
  logic [NumPorts-1:0][Entries-1:0] par_bad;
  logic [NumPorts-1:0]              port_err;
  logic [NumPorts-1:0]              port_ev;   // the port reports entries no lower port reports
  logic [Entries-1:0]               lk_bad;    // entries found bad by a lookup this cycle

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    logic [Entries-1:0] m0;   // level-1 PTE matches VPN[2:1]
    logic [Entries-1:0] m1;   // level-2 PTE matches VPN[2]
    logic [TagW-1:0]    tag;
    logic               hit0;
    logic               hit1;
    wc_entry_t          sel0;
    wc_entry_t          sel1;

    assign tag = lookup_vpn_i[p][VpnW-1:VpnLevelW];

    always_comb begin
      for (int unsigned e = 0; e < Entries; e++) begin
        logic asid_ok;
        asid_ok = ent_q[e].g || (ent_q[e].asid == lookup_asid_i[p]);
        m0[e] = valid_q[e] && ent_q[e].level0 && (ent_q[e].tag == tag) && asid_ok;
        m1[e] = valid_q[e] && !ent_q[e].level0 &&
            (ent_q[e].tag[TagW-1:VpnLevelW] == tag[TagW-1:VpnLevelW]) && asid_ok;
        par_bad[p][e] = lookup_valid_i[p] && (m0[e] || m1[e]) && ent_bad[e];
      end
    end

    always_comb begin
      sel0 = '0;
      sel1 = '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        sel0 = sel0 | ({$bits(wc_entry_t) {m0[e]}} & ent_q[e]);
        sel1 = sel1 | ({$bits(wc_entry_t) {m1[e]}} & ent_q[e]);
      end
    end

    assign port_err[p] = |par_bad[p];
    assign hit0 = (|m0) && !port_err[p];
    assign hit1 = (|m1) && !port_err[p];
    assign hit_o[p] = hit0 || hit1;
    assign hit_level0_o[p] = hit0;
    assign hit_ppn_o[p] = hit0 ? sel0.ppn : sel1.ppn;
    assign hit_global_o[p] = hit0 ? sel0.g : sel1.g;
  end

  always_comb begin
    lk_bad = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_ev[p] = |(par_bad[p] & ~lk_bad);
      lk_bad     = lk_bad | par_bad[p];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Scrub: one entry per cycle, so that a word whose flipped tag bit no lookup matches is still
  // found, within Entries cycles of its write when no other error is found meanwhile
  // ---------------------------------------------------------------------------------------------
  logic [IdxW-1:0] sc_ptr_q;
  logic [GapW-1:0] sc_hold_q;
  logic            sc_find;

  assign sc_find = (sc_hold_q == '0) && valid_q[sc_ptr_q] && ent_bad[sc_ptr_q] && !lk_bad[sc_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_ptr_q  <= '0;
      sc_hold_q <= '0;
    end else if (sc_hold_q != '0) begin
      sc_hold_q <= sc_hold_q - 1'b1;
    end else begin
      sc_ptr_q <= (sc_ptr_q == IdxW'(Entries - 1)) ? '0 : sc_ptr_q + 1'b1;
      if (sc_find) begin
        sc_hold_q <= GapW'(ScrubGap - 1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fill: the lowest-numbered fill port of the cycle
  // ---------------------------------------------------------------------------------------------
  logic            fill_any;
  wc_entry_t       fill_ent;
  logic [IdxW-1:0] fill_idx;
  logic [IdxW-1:0] first_free;
  logic            none_free;

  always_comb begin
    fill_any = 1'b0;
    fill_ent = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (fill_valid_i[p]) begin
        fill_any        = 1'b1;
        fill_ent.level0 = fill_level0_i[p];
        fill_ent.tag    = fill_vpn_i[p][VpnW-1:VpnLevelW];
        fill_ent.asid   = fill_asid_i[p];
        fill_ent.g      = fill_global_i[p];
        fill_ent.ppn    = fill_ppn_i[p];
      end
    end
    if (!fill_ent.level0) begin
      fill_ent.tag[VpnLevelW-1:0] = '0;
    end
  end

  elm_lzc #(
      .Width   (Entries),
      .Trailing(1'b1)
  ) u_free_lzc (
      .in_i   (~valid_q),
      .cnt_o  (first_free),
      .empty_o(none_free)
  );

  assign fill_idx = none_free ? rr_q : first_free;

  // A PTE already cached (read by another walker meanwhile, or global and read under another
  // ASID) is not written twice: no lookup may match two entries
  logic fill_dup;
  logic fill_new;

  always_comb begin
    fill_dup = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      fill_dup = fill_dup || (valid_q[e] && (ent_q[e].level0 == fill_ent.level0) &&
                              (ent_q[e].tag == fill_ent.tag) &&
                              (ent_q[e].g || fill_ent.g || (ent_q[e].asid == fill_ent.asid)));
    end
  end

  assign fill_new = fill_any && !fill_dup;

  always_comb begin
    valid_d = valid_q;
    valid_d = valid_d & ~lk_bad;
    if (sc_find) begin
      valid_d[sc_ptr_q] = 1'b0;
    end
    if (fill_new) begin
      valid_d[fill_idx] = 1'b1;
    end
    if (flush_i) begin
      valid_d = '0;
    end
  end

  // Fault injection into the word of the fill write
  logic [PosW-1:0] inj_pos;
  logic [PosW-1:0] inj_pos2;
  word_t           inj_mask;
  logic            inj_hit;
  word_t           fill_word;

  assign inj_pos = (inj_i.bitpos < 8'(WordW)) ? PosW'(inj_i.bitpos) : '0;
  assign inj_pos2 = (inj_pos == PosW'(WordW - 1)) ? inj_pos - 1'b1 : inj_pos + 1'b1;
  logic inj_done_q;

  // inj_done_q: the done pulse is registered (below); the register is still armed in that cycle
  assign inj_hit = inj_i.arm && !inj_done_q && fill_new &&
      (inj_i.any_idx || (inj_i.idx == 16'(fill_idx)));

  // The done pulse leaves from a register: the safety unit's injection register is a flop
  // behind it, not the fill's duplicate compare over every entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_done_q <= 1'b0;
    end else begin
      inj_done_q <= inj_hit;
    end
  end

  assign inj_done_o = inj_done_q;

  always_comb begin
    inj_mask = '0;
    if (inj_hit) begin
      inj_mask[inj_pos] = 1'b1;
      if (inj_i.dbl) begin
        inj_mask[inj_pos2] = 1'b1;
      end
    end
  end

  assign fill_word = encode(fill_ent) ^ inj_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      rr_q     <= '0;
    end else begin
      valid_q <= valid_d;
      if (fill_new && none_free && !flush_i) begin
        rr_q <= (rr_q == IdxW'(Entries - 1)) ? '0 : rr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_new) begin
      ent_q[fill_idx] <= fill_word[EntW-1:0];
      par_q[fill_idx] <= fill_word[EntW+:ParW];
    end
  end

  // Corrected records of parity errors: one per lookup port, then the scrub's (the address
  // of a scrub record is the entry's stored tag, VPN[2:1], as read)
  logic           [NumPorts:0] err_valid_q;
  elm_err_event_t [NumPorts:0] err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
    end else begin
      err_valid_q <= {sc_find, port_ev};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (port_ev[p]) begin
        err_q[p]      <= '0;
        err_q[p].src  <= ErrSrcTlb;
        err_q[p].sev  <= SevCorrected;
        err_q[p].addr <= PaddrW'({lookup_vpn_i[p], {PageOffW{1'b0}}});
      end
    end
    if (sc_find) begin
      err_q[NumPorts]          <= '0;
      err_q[NumPorts].src      <= ErrSrcTlb;
      err_q[NumPorts].sev      <= SevCorrected;
      err_q[NumPorts].addr     <= PaddrW'({ent_q[sc_ptr_q].tag, {(VpnLevelW + PageOffW) {1'b0}}});
      err_q[NumPorts].syndrome <= SynScrub;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p <= NumPorts; p++) begin
      err_o[p]       = err_q[p];
      err_o[p].valid = err_valid_q[p];
    end
  end

`ifndef SYNTHESIS
  a_scrub_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sc_find |-> !lk_bad[sc_ptr_q])
  else $error("elm_walk_cache: the scrub reports an entry a lookup reports");

  // A corrupted entry may match a lookup next to the one it was written for: it is then seen
  // by its parity (port_err), and the lookup answers a miss.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_sva
    a_one_hit0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (lookup_valid_i[p] && !port_err[p]) |-> $onehot0(
        gen_port[p].m0
    ))
    else $error("elm_walk_cache: more than one level-1 entry matches");

    a_one_hit1 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (lookup_valid_i[p] && !port_err[p]) |-> $onehot0(
        gen_port[p].m1
    ))
    else $error("elm_walk_cache: more than one level-2 entry matches");
  end
`endif

endmodule
