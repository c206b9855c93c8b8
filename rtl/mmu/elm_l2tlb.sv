// elm_l2tlb: set-associative L2 TLB (Cfg.L2TlbEntries, Cfg.L2TlbWays ways) shared by the
// micro-TLBs. One elm_ram_1p per way holds VPN, ASID, global, page size, permissions, PPN and
// two interleaved parity bits (even and odd bit positions of the stored word, so that two
// adjacent flipped bits are seen); valid and global bits are flops (flushed in one cycle).
// Lookup (req_valid_i/req_ready_o; a request may be withdrawn before it is taken): the page
// sizes are probed in turn, 4 KB, 2 MB, 1 GB, each probe reading the set indexed by the low
// bits of that level's VPN (cycle k: read; k+1: the macro read takes the stage, data
// registered; k+2: compare all ways, page size, ASID or global match, parity). The
// response (rsp_valid_o, one cycle) comes 3 cycles after acceptance for a 4 KB hit, 4 for
// 2 MB, 5 for 1 GB or a miss; one lookup at a time (5 cycles).
// Fill (fill_valid_i/fill_ready_o): read the set, two cycles later write the way holding the
// same page (an A/D update replaces it), else the first invalid way, else the round-robin; a
// fill is taken only between lookups and a lookup is not accepted while a fill waits.
// Parity error in a valid way read by a probe: the way is invalidated, the probe treats it as
// a miss (the walk re-reads the PTE) and err_o carries a corrected record. Injection: an armed
// inj_i flips bit bitpos (and bitpos + 1, or bitpos - 1 for the last bit) of the word of the
// next fill write, to entry idx (set * ways + way) or any entry; inj_done_o pulses then.
// SFENCE.VMA (a superset of the matching entries is flushed): neither: all; by ASID: every
// non-global entry; by address: every way of the three candidate sets (non-global only when
// also by ASID). flush_i clears all.
module elm_l2tlb
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    input  logic                   clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Lookup
    input  logic                   req_valid_i,
    output logic                   req_ready_o,
    input  logic [VpnW-1:0]        req_vpn_i,
    input  logic [AsidW-1:0]       req_asid_i,
    output logic                   rsp_valid_o,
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

  localparam int unsigned Ways = Cfg.L2TlbWays;
  localparam int unsigned Sets = Cfg.L2TlbEntries / Cfg.L2TlbWays;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned EntW = $bits(elm_l2tlb_entry_t);
  localparam int unsigned ParW = 2;  // parity of the even and of the odd bit positions
  localparam int unsigned RamW = EntW + ParW;
  localparam int unsigned PosW = $clog2(RamW);

  if ((Sets < 2) || ((1 << SetW) != Sets) || (Sets * Ways != Cfg.L2TlbEntries)) begin : gen_chk
    $fatal(1, "elm_l2tlb: L2TlbEntries / L2TlbWays must be a power of two of at least 2");
  end
  if (RamW > 256) begin : gen_chk_inj
    $fatal(1, "elm_l2tlb: the injection bit position cannot reach every stored bit");
  end
  if (SetW > VpnLevelW) begin : gen_chk_set
    $fatal(1, "elm_l2tlb: more sets than one VPN level indexes");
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

  // The VPN bits above the set index of each level are the tag, compared by vpn_match.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SetW-1:0] set_of(vpn_t vpn, elm_pg_size_e size);
    logic [SetW-1:0] s;
    case (size)
      Pg2M:    s = vpn[VpnLevelW+:SetW];
      Pg1G:    s = vpn[2*VpnLevelW+:SetW];
      default: s = vpn[SetW-1:0];
    endcase
    return s;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic vpn_match(vpn_t a, vpn_t b, elm_pg_size_e size);
    vpn_t mask;
    case (size)
      Pg2M:    mask = ~vpn_t'((1 << VpnLevelW) - 1);
      Pg1G:    mask = ~vpn_t'((1 << (2 * VpnLevelW)) - 1);
      default: mask = '1;
    endcase
    return ((a ^ b) & mask) == '0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Control: lookup probes and fills share the RAM port. A read issued in cycle k returns data
  // late in k+1 (a macro read takes the stage); it is registered and compared in k+2.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    StIdle,
    StProbe,      // three probe reads issued (k, k+1, k+2), compares in k+2 to k+4
    StFillRead,   // set of the fill read last cycle: data being registered
    StFillWrite   // compare the registered set and write the chosen way
  } state_e;

  state_e           state_q;
  state_e           state_d;
  logic [1:0]       issue_q;        // probes issued so far in StProbe
  logic             done_q;         // the lookup has been answered (a hit came first)
  vpn_t             vpn_q;
  logic [AsidW-1:0] asid_q;
  logic             lookup_load;
  elm_l2tlb_entry_t fill_q;
  logic             fill_load;

  // RAM port
  logic                ram_req;
  logic                ram_we;
  logic [SetW-1:0]     ram_addr;
  logic [RamW-1:0]     ram_wdata;
  logic [Ways-1:0]     ram_way_we;
  logic [Ways-1:0][RamW-1:0] ram_rdata;

  // Read stage (data arriving) and compare stage (data registered)
  logic             rd_valid_q;
  elm_pg_size_e     rd_size_q;
  logic [SetW-1:0]  rd_set_q;
  logic             cmp_valid_q;
  elm_pg_size_e     cmp_size_q;
  logic [SetW-1:0]  cmp_set_q;
  logic [Ways-1:0][RamW-1:0] cmp_data_q;

  // Valid and global flops
  logic [Sets-1:0][Ways-1:0] valid_q;
  logic [Sets-1:0][Ways-1:0] valid_d;
  logic [Sets-1:0][Ways-1:0] glob_q;
  logic [WayW-1:0]           rr_q;

  // Compare of the registered set
  logic [Ways-1:0]  way_hit;
  logic [Ways-1:0]  way_par_err;
  logic [Ways-1:0]  way_same;         // fill: same page already present
  elm_l2tlb_entry_t [Ways-1:0] way_ent;
  logic             any_hit;
  elm_l2tlb_entry_t hit_ent;
  logic             probe_cmp;        // a probe compare this cycle

  assign probe_cmp = (state_q == StProbe) && cmp_valid_q;

  for (genvar w = 0; w < Ways; w++) begin : gen_way_cmp
    logic set_valid;
    assign way_ent[w] = cmp_data_q[w][EntW-1:0];
    assign set_valid = valid_q[cmp_set_q][w];
    assign way_par_err[w] = probe_cmp && set_valid && par_bad(cmp_data_q[w]);
    assign way_hit[w] = probe_cmp && set_valid && !way_par_err[w] &&
        (way_ent[w].size == cmp_size_q) && vpn_match(way_ent[w].vpn, vpn_q, cmp_size_q) &&
        (way_ent[w].g || (way_ent[w].asid == asid_q));
    assign way_same[w] = set_valid && (way_ent[w].size == fill_q.size) &&
        vpn_match(way_ent[w].vpn, fill_q.vpn, fill_q.size) &&
        (way_ent[w].g || fill_q.g || (way_ent[w].asid == fill_q.asid));
  end

  assign any_hit = |way_hit;

  always_comb begin
    hit_ent = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (way_hit[w]) begin
        hit_ent = way_ent[w];
      end
    end
  end

  // Next state and the RAM port
  logic         last_cmp;
  elm_pg_size_e issue_size;

  assign last_cmp = probe_cmp && (cmp_size_q == Pg1G);
  assign issue_size = (issue_q == 2'd1) ? Pg2M : Pg1G;
  assign req_ready_o = (state_q == StIdle) && !fill_valid_i;
  assign fill_ready_o = (state_q == StIdle);
  assign lookup_load = req_valid_i && req_ready_o;
  assign fill_load = fill_valid_i && fill_ready_o;

  always_comb begin
    state_d     = state_q;
    ram_req     = 1'b0;
    ram_we      = 1'b0;
    ram_addr    = '0;
    rsp_valid_o = 1'b0;
    case (state_q)
      StIdle: begin
        if (fill_load) begin
          ram_req  = 1'b1;
          ram_addr = set_of(fill_entry_i.vpn, fill_entry_i.size);
          state_d  = StFillRead;
        end else if (lookup_load) begin
          ram_req  = 1'b1;
          ram_addr = set_of(req_vpn_i, Pg4K);
          state_d  = StProbe;
        end
      end
      StProbe: begin
        // The 2 MB and 1 GB reads follow the 4 KB read; the first hit answers, the last
        // compare ends the lookup.
        if (issue_q != 2'd3) begin
          ram_req  = 1'b1;
          ram_addr = set_of(vpn_q, issue_size);
        end
        rsp_valid_o = !done_q && (any_hit || last_cmp);
        if (last_cmp) begin
          state_d = StIdle;
        end
      end
      StFillRead: begin
        state_d = StFillWrite;
      end
      StFillWrite: begin
        // A flush in the cycle of the write drops the fill
        ram_req  = !flush_i && !sfence_i.valid;
        ram_we   = !flush_i && !sfence_i.valid;
        ram_addr = cmp_set_q;
        state_d  = StIdle;
      end
      default: state_d = StIdle;
    endcase
  end

  assign rsp_hit_o   = any_hit;
  assign rsp_entry_o = hit_ent;

  // Fill way: the way with the same page, else the first invalid, else round-robin
  logic [WayW-1:0] fill_way;

  always_comb begin
    fill_way = rr_q;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!valid_q[cmp_set_q][w]) begin
        fill_way = WayW'(w);
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (way_same[w]) begin
        fill_way = WayW'(w);
      end
    end
  end

  // Fault injection into the word of the fill write
  logic [PosW-1:0] inj_pos;
  logic [PosW-1:0] inj_pos2;
  word_t       inj_mask;
  logic        inj_hit;
  logic [15:0] fill_entry_idx;

  assign inj_pos = (inj_i.bitpos < 8'(RamW)) ? PosW'(inj_i.bitpos) : '0;
  assign inj_pos2 = (inj_pos == PosW'(RamW - 1)) ? inj_pos - 1'b1 : inj_pos + 1'b1;
  assign fill_entry_idx = 16'(cmp_set_q) * 16'(Ways) + 16'(fill_way);
  assign inj_hit = inj_i.arm && ram_we && (inj_i.any_idx || (inj_i.idx == fill_entry_idx));
  assign inj_done_o = inj_hit;

  always_comb begin
    inj_mask = '0;
    if (inj_hit) begin
      inj_mask[inj_pos] = 1'b1;
      if (inj_i.dbl) begin
        inj_mask[inj_pos2] = 1'b1;
      end
    end
  end

  assign ram_wdata = encode(fill_q) ^ inj_mask;

  always_comb begin
    ram_way_we = '0;
    if (ram_we) begin
      ram_way_we[fill_way] = 1'b1;
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : gen_ram
    elm_ram_1p #(
        .Depth(Sets),
        .Width(RamW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req && (!ram_we || ram_way_we[w])),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[w])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Valid and global bits: fill, parity invalidation, flushes
  // ---------------------------------------------------------------------------------------------
  logic [SetW-1:0] sf_set_4k;
  logic [SetW-1:0] sf_set_2m;
  logic [SetW-1:0] sf_set_1g;
  vpn_t            sf_vpn;

  assign sf_vpn    = sfence_i.vaddr[VpnW+PageOffW-1:PageOffW];
  assign sf_set_4k = set_of(sf_vpn, Pg4K);
  assign sf_set_2m = set_of(sf_vpn, Pg2M);
  assign sf_set_1g = set_of(sf_vpn, Pg1G);

  logic in_sets;

  always_comb begin
    valid_d = valid_q;
    in_sets = 1'b0;
    valid_d[cmp_set_q] = valid_q[cmp_set_q] & ~way_par_err;
    if (ram_we) begin
      valid_d[cmp_set_q][fill_way] = 1'b1;
    end
    if (sfence_i.valid) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        in_sets = !sfence_i.by_addr || (SetW'(s) == sf_set_4k) || (SetW'(s) == sf_set_2m) ||
            (SetW'(s) == sf_set_1g);
        if (in_sets) begin
          valid_d[s] = sfence_i.by_asid ? (valid_d[s] & glob_q[s]) : '0;
        end
      end
    end
    if (flush_i) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StIdle;
      valid_q  <= '0;
      rr_q     <= '0;
    end else begin
      state_q  <= state_d;
      valid_q  <= valid_d;
      if (ram_we) begin
        rr_q <= (rr_q == WayW'(Ways - 1)) ? '0 : rr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_we) begin
      glob_q[cmp_set_q][fill_way] <= fill_q.g;
    end
  end

  // Probe sequencing and the read and compare stages (control reset, data with enables)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q     <= '0;
      done_q      <= 1'b0;
      rd_valid_q  <= 1'b0;
      cmp_valid_q <= 1'b0;
    end else begin
      rd_valid_q  <= ram_req && !ram_we;
      cmp_valid_q <= rd_valid_q;
      if (lookup_load) begin
        issue_q <= 2'd1;
        done_q  <= 1'b0;
      end else if ((state_q == StProbe) && (issue_q != 2'd3)) begin
        issue_q <= issue_q + 2'd1;
      end
      if (rsp_valid_o) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_req && !ram_we) begin
      rd_set_q  <= ram_addr;
      rd_size_q <= lookup_load ? Pg4K : issue_size;
    end
    if (rd_valid_q) begin
      cmp_set_q  <= rd_set_q;
      cmp_size_q <= rd_size_q;
      cmp_data_q <= ram_rdata;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_load) begin
      vpn_q  <= req_vpn_i;
      asid_q <= req_asid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_load) begin
      fill_q <= fill_entry_i;
    end
  end

  // Corrected record of a parity error
  logic           err_valid_q;
  elm_err_event_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= |way_par_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|way_par_err) begin
      err_q          <= '0;
      err_q.src      <= ErrSrcTlb;
      err_q.sev      <= SevCorrected;
      err_q.addr     <= PaddrW'({vpn_q, {PageOffW{1'b0}}});
      err_q.syndrome <= 16'(way_par_err);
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

  a_one_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StProbe) |-> $onehot0(
      way_hit
  ))
  else $error("elm_l2tlb: more than one way hits");

  a_one_port_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fill_load && lookup_load))
  else $error("elm_l2tlb: fill and lookup accepted together");
`endif

endmodule
