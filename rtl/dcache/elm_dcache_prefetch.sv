// elm_dcache_prefetch: stride prefetcher of the D-cache, trained by the loads in M2.
// Table: Cfg-sized, direct-mapped on the load PC, each entry holding a PC tag, the last
// physical address, the stride (signed, within a 4 KB page), a 2-bit confidence (up on a
// repeated stride, down otherwise, the stride replaced at zero) and its last target line.
// From confidence 2 a load asks for a line. Strides up to a line run ahead in a stream table
// (Streams entries, fully associative on the physical page, round-robin replacement) shared
// by all PCs: the target is the line after the stream's last target (or after the load's
// line once the loads have caught up) while it is less than DistLo (confidence 2) or DistHi
// (confidence 3) lines ahead of the load. Longer strides ask for 2 or 4 strides ahead, per
// entry, within the page. Next page: a stream that reaches the end of its page asks for the
// translation of the next virtual page (xlat_*: the LSU looks it up in an idle DTLB slot;
// ok only for a hit in a cacheable, readable, non-device page without fault; any other
// answer is dropped and asked again after a back-off) and, linked to that physical page,
// runs on into it (one page ahead at most); the loads reaching it take the stream over.
// xlat_flush_i (SFENCE.VMA, TLB flush) drops every link, the pending translation and the
// queue. Queue: Depth lines; a target equal to a queued one or held by an MSHR counts as
// asked; one that finds the queue full is asked again at the next load. The controller
// takes the head in an idle cycle.
// Latency: training registered (one cycle to the queue). Handshakes: head valid / take;
// translation request valid / ready, its answer in the cycle after ready.
module elm_dcache_prefetch
  import elm_pkg::*;
#(
    parameter elm_cfg_t     Cfg     = ElmCfgApplication,
    parameter int unsigned  Entries = 16,
    parameter int unsigned  Depth   = 4,
    parameter int unsigned  DistLo  = 4,   // lines ahead at confidence 2 (strides up to a line)
    parameter int unsigned  DistHi  = 16,  // lines ahead at confidence 3
    parameter int unsigned  Streams = 4,   // run-ahead streams (pages)
    parameter bit           CrossPage = 1'b1,  // streams continue into the next page
    parameter int unsigned  XlatBackoff = 16,  // cycles between asks after a dropped one
    localparam int unsigned NP      = Cfg.NumAddrPipes,
    localparam int unsigned LineW   = PaddrW - LineOffW,
    localparam int unsigned IdxW    = $clog2(Entries),
    localparam int unsigned PcTagW  = LdPcW - IdxW,
    localparam int unsigned StrideW = PageOffW + 1,
    localparam int unsigned LineIdxW = PageOffW - LineOffW,
    localparam int unsigned PageW   = PaddrW - PageOffW,
    localparam int unsigned StrIdxW = (Streams > 1) ? $clog2(Streams) : 1,
    localparam int unsigned HoldW   = $clog2(XlatBackoff + 1)
) (
    // Clock and reset
    input  logic                              clk_i,         // clock
    input  logic                              rst_ni,        // asynchronous reset
    // Training: loads in M2
    input  logic [NP-1:0]                     train_i,       // a cacheable load with its PC
    input  logic [NP-1:0][LdPcW-1:0]          train_pc_i,    // PC bits [LdPcW:1]
    input  logic [NP-1:0][PaddrW-1:0]         train_addr_i,  // physical address
    input  logic [NP-1:0][PaddrW-PageOffW-1:0] train_vpage_i, // virtual address [55:12]
    // Next-page translation (through the LSU's DTLB) and its invalidation
    output logic                              xlat_valid_o,  // translate xlat_vaddr_o
    output logic                 [63:0]       xlat_vaddr_o,  // page-aligned virtual address
    input  logic                              xlat_ready_i,  // looked up this cycle
    input  logic                              xlat_rsp_valid_i,  // answer (cycle after ready)
    input  logic                              xlat_rsp_ok_i,     // a prefetch may read it
    input  logic                 [PaddrW-PageOffW-1:0] xlat_rsp_page_i,  // its physical page
    input  logic                              xlat_flush_i,  // SFENCE.VMA or TLB flush
    // MSHR filter (lookup port): line of the new target, held by an MSHR
    output logic                 [LineW-1:0]  mshr_lk_line_o,
    input  logic                              mshr_lk_hit_i,
    // Queue head to the controller
    output logic                              head_valid_o,  // a line to prefetch
    output logic                 [LineW-1:0]  head_line_o,   // its address
    input  logic                              head_take_i    // taken (issued or dropped)
);

  if ((Entries < 2) || ((1 << IdxW) != Entries) || (IdxW >= LdPcW)) begin : gen_chk_entries
    $fatal(1, "elm_dcache_prefetch: Entries must be a power of two below 2^LdPcW");
  end
  if ((Depth < 1) || (Depth > 8)) begin : gen_chk_depth
    $fatal(1, "elm_dcache_prefetch: Depth must be 1 to 8");
  end
  if ((Streams < 1) || (Streams > 8)) begin : gen_chk_streams
    $fatal(1, "elm_dcache_prefetch: Streams must be 1 to 8");
  end
  if ((DistLo < 1) || (DistHi < DistLo) || (DistHi >= (1 << LineIdxW))) begin : gen_chk_dist
    $fatal(1, "elm_dcache_prefetch: need 1 <= DistLo <= DistHi < lines per page");
  end

  typedef struct packed {
    logic [PcTagW-1:0]   tag;
    logic [PaddrW-1:0]   last;
    logic [StrideW-1:0]  stride;
    logic [1:0]          conf;
    logic [LineIdxW-1:0] pf_idx;   // line index in the page of the last target
  } pf_ent_t;

  logic    [Entries-1:0] ent_valid_q;
  pf_ent_t [Entries-1:0] tab_q;
  // Training stage register (one per pipe)
  logic    [NP-1:0]              tr_q;
  logic    [NP-1:0][LdPcW-1:0]   tr_pc_q;
  logic    [NP-1:0][PaddrW-1:0]  tr_addr_q;
  // Update per pipe (pipe 1 only on another entry than pipe 0)
  logic    [NP-1:0]              up_valid;
  logic    [NP-1:0][IdxW-1:0]    up_idx;
  logic    [NP-1:0][PcTagW-1:0]  up_tag;
  logic    [NP-1:0][PaddrW-1:0]  up_addr;
  pf_ent_t [NP-1:0]              up_old;
  pf_ent_t [NP-1:0]              up_new;
  logic    [NP-1:0][1:0]         new_conf;
  logic    [NP-1:0]              up_hit;
  logic    [NP-1:0]              up_same_page;
  logic    [NP-1:0][StrideW-1:0] up_stride;
  logic    [NP-1:0]              up_match;
  logic    [NP-1:0]              up_ask;
  logic    [NP-1:0][PaddrW-1:0]  tgt_addr;
  logic    [NP-1:0][LineW-1:0]   tgt_line;
  logic    [NP-1:0]              tgt_ok;
  logic    [NP-1:0]              neg;
  logic    [NP-1:0]              short_stride;
  logic    [NP-1:0]              hi_conf;
  logic    [NP-1:0][PaddrW-1:0]  step;
  logic    [NP-1:0][PaddrW-1:0]  stride_sx;
  logic    [NP-1:0][LineIdxW-1:0] cur_idx;     // line of the load in its page
  logic    [NP-1:0][Streams-1:0] own_hit;      // stream of the load's page
  logic    [NP-1:0][Streams-1:0] nxt_hit;      // stream linked to the load's page (no own)
  logic    [NP-1:0][Streams-1:0] st_hit;       // the load's stream (own, else linked)
  logic    [NP-1:0]              promote;      // the load's stream is a linked one
  logic    [NP-1:0][LineIdxW-1:0] st_last;     // its last target, seen from the load's page
  logic    [NP-1:0]              st_cross;     // that target is in the linked page
  logic    [NP-1:0]              st_link;      // a link in the load's direction
  logic    [NP-1:0][PageW-1:0]   st_link_page; // its physical page
  logic    [NP-1:0][LineIdxW+1:0] ahead;       // lines from the load to the last target
  logic    [NP-1:0]              behind;       // no stream, or the load has reached it
  logic    [NP-1:0][LineIdxW-1:0] base_idx;    // line the run-ahead target follows
  logic    [NP-1:0]              base_next;    // that line is in the linked page
  logic    [NP-1:0]              ra_room;      // run-ahead: below the distance
  logic    [NP-1:0]              ra_edge;      // run-ahead: the base is the page's last line
  logic    [NP-1:0]              ra_stop;      // run-ahead: no target beyond the base
  logic    [NP-1:0]              ra_cross;     // run-ahead target in the linked page
  logic    [NP-1:0][LineW-1:0]   ra_line;      // run-ahead target
  logic    [NP-1:0]              xl_want;      // at the page end, next page not yet asked
  logic    [NP-1:0][PageW-1:0]   xl_vpage;     // the next virtual page
  logic    [NP-1:0][PaddrW-1:0]  far_addr;     // long-stride target
  logic    [NP-1:0]              tgt_taken;    // the target was queued or already asked
  // Stream table
  logic    [Streams-1:0]         st_valid_q;
  logic    [Streams-1:0][PageW-1:0] st_page_q;
  logic    [Streams-1:0][LineIdxW-1:0] st_last_q;
  logic    [Streams-1:0]         st_cross_q;    // last target in the linked page
  logic    [Streams-1:0]         st_nxt_q;      // linked to the next page
  logic    [Streams-1:0]         st_nxt_neg_q;  // the link's direction (descending)
  logic    [Streams-1:0][PageW-1:0] st_nxt_page_q;  // physical page of the next page
  logic                          sel_promote;   // the chosen target's stream moves page
  logic                          sel_cross;     // the chosen target is in the linked page
  logic    [LineIdxW-1:0]        sel_last;      // its stream's last target (load's view)
  logic    [PageW-1:0]           sel_link_page; // the linked page
  // Next-page translation request
  logic                          xr_valid_q;    // waiting for an idle DTLB slot
  logic                          xr_wait_q;     // looked up, answer this cycle
  logic    [StrIdxW-1:0]         xr_st_q;       // the stream
  logic    [PageW-1:0]           xr_page_q;     // its page when asked
  logic                          xr_neg_q;      // its direction
  logic    [PageW-1:0]           xr_vpage_q;    // the virtual page asked for
  logic                          xr_new;        // a new request
  logic    [StrIdxW-1:0]         xr_new_st;
  logic    [PageW-1:0]           xr_new_page;
  logic                          xr_new_neg;
  logic    [PageW-1:0]           xr_new_vpage;
  logic                          xr_link;       // the answer links its stream
  logic    [HoldW-1:0]           xr_hold_q;     // back-off after an answer that was not ok
  logic    [NP-1:0][PageW-1:0]   tr_vpage_q;
  logic    [StrIdxW-1:0]         st_rr_q;
  logic                          sel_short;     // the chosen target runs ahead
  logic    [Streams-1:0]         sel_st_hit;    // its stream
  logic    [LineIdxW-1:0]        sel_cur;       // its load's line
  logic                          sel_taken;     // it was queued or already asked
  logic                          unused_tgt;  // the byte offsets of the targets
  // Target chosen for the queue (pipe 0 first)
  logic                          sel_valid;
  logic    [LineW-1:0]           sel_line;
  logic    [PaddrW-PageOffW-1:0] sel_page;
  // Queue
  logic    [Depth-1:0]           q_valid_q;
  logic    [Depth-1:0][LineW-1:0] q_line_q;
  logic                          q_dup;
  logic                          q_push;
  logic    [Depth-1:0]           q_valid_pop;
  logic    [Depth-1:0]           q_slot;
  logic    [Depth-1:0]           q_valid_d;
  logic                          q_full;
  logic                          sel_p1;        // pipe 1's target was chosen

  // ------------------------------------------------------------------------------------------
  // Training inputs are registered (M2 timing is the load pipe's critical path)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tr_q <= '0;
    end else begin
      tr_q <= train_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NP; p++) begin
      if (train_i[p]) begin
        tr_pc_q[p]   <= train_pc_i[p];
        tr_addr_q[p] <= train_addr_i[p];
        tr_vpage_q[p] <= train_vpage_i[p];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table updates: one per pipe and cycle; pipe 1 is dropped when it hits pipe 0's entry
  // (a repeated PC in one cycle only slows the confidence)
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : gen_up
    if (p == 0) begin : gen_first
      assign up_valid[p] = tr_q[p];
    end else begin : gen_other
      assign up_valid[p] = tr_q[p] && !(tr_q[0] && (tr_pc_q[p][IdxW-1:0] == tr_pc_q[0][IdxW-1:0]));
    end
    assign up_idx[p]       = tr_pc_q[p][IdxW-1:0];
    assign up_tag[p]       = tr_pc_q[p][LdPcW-1:IdxW];
    assign up_addr[p]      = tr_addr_q[p];
    assign up_old[p]       = tab_q[up_idx[p]];
    assign up_hit[p]       = ent_valid_q[up_idx[p]] && (up_old[p].tag == up_tag[p]);
    assign up_same_page[p] = (up_old[p].last[PaddrW-1:PageOffW] ==
                              up_addr[p][PaddrW-1:PageOffW]);
    assign up_stride[p]    = {1'b0, up_addr[p][PageOffW-1:0]} -
                             {1'b0, up_old[p].last[PageOffW-1:0]};
    assign up_match[p]     = up_hit[p] && up_same_page[p] &&
                             (up_stride[p] == up_old[p].stride) && (up_stride[p] != '0);

    // Confidence: up on a repeated stride, down otherwise
    always_comb begin
      new_conf[p] = up_old[p].conf;
      if (!up_hit[p]) begin
        new_conf[p] = '0;
      end else if (up_match[p]) begin
        new_conf[p] = (up_old[p].conf == 2'd3) ? 2'd3 : up_old[p].conf + 2'd1;
      end else if (up_same_page[p] && (up_old[p].conf != 2'd0)) begin
        new_conf[p] = up_old[p].conf - 2'd1;
      end
    end

    always_comb begin
      up_new[p]      = up_old[p];
      up_new[p].last = up_addr[p];
      up_new[p].conf = new_conf[p];
      if (!up_hit[p]) begin
        up_new[p].tag    = up_tag[p];
        up_new[p].stride = '0;
        up_new[p].pf_idx = up_addr[p][PageOffW-1:LineOffW];
      end else if (!up_same_page[p]) begin
        // A stream entering the next page keeps its stride and confidence
        up_new[p].pf_idx = up_addr[p][PageOffW-1:LineOffW];
      end else if (!up_match[p] && (up_old[p].conf == 2'd0)) begin
        up_new[p].stride = up_stride[p];
      end
      if (tgt_taken[p] && !short_stride[p]) begin
        up_new[p].pf_idx = tgt_line[p][LineIdxW-1:0];
      end
    end

    // Strides up to a line (either sign) run ahead by lines; longer ones step by strides.
    assign neg[p]          = up_old[p].stride[StrideW-1];
    assign stride_sx[p]    = {{(PaddrW - StrideW) {up_old[p].stride[StrideW-1]}},
                              up_old[p].stride};
    assign short_stride[p] = neg[p] ? (up_old[p].stride >= -StrideW'(LineBytes))
                                    : (up_old[p].stride <= StrideW'(LineBytes));
    assign hi_conf[p]      = (new_conf[p] == 2'd3);

    // Run-ahead: the stream of the load's page, or the stream linked to it (which the load
    // takes over: its target there is seen from the load's page, a target it had not reached
    // there makes the load "behind"), and the lines from the load's line to the stream's
    // last target in the stride's direction, counting a target in the linked page 64 lines on.
    assign cur_idx[p] = up_addr[p][PageOffW-1:LineOffW];
    always_comb begin
      st_last[p]      = '0;
      st_cross[p]     = 1'b0;
      st_link[p]      = 1'b0;
      st_link_page[p] = '0;
      for (int unsigned k = 0; k < Streams; k++) begin
        own_hit[p][k] = st_valid_q[k] && (st_page_q[k] == up_addr[p][PaddrW-1:PageOffW]);
        nxt_hit[p][k] = CrossPage && st_valid_q[k] && st_nxt_q[k] &&
                        (st_nxt_page_q[k] == up_addr[p][PaddrW-1:PageOffW]);
      end
      promote[p] = !(|own_hit[p]) && (|nxt_hit[p]);
      // The lowest linked stream, when there is no own stream
      st_hit[p] = own_hit[p];
      if (promote[p]) begin
        st_hit[p] = nxt_hit[p] & (~nxt_hit[p] + 1'b1);
      end
      for (int unsigned k = 0; k < Streams; k++) begin
        if (st_hit[p][k] && !promote[p]) begin
          // A last target in a page linked in the other direction does not count
          st_link[p]      = st_nxt_q[k] && (st_nxt_neg_q[k] == neg[p]);
          st_cross[p]     = st_cross_q[k] && st_link[p];
          st_last[p]      = (st_cross_q[k] && !st_link[p]) ? cur_idx[p] : st_last_q[k];
          st_link_page[p] = st_nxt_page_q[k];
        end
        if (st_hit[p][k] && promote[p]) begin
          st_last[p] = st_cross_q[k] ? st_last_q[k] : cur_idx[p];
        end
      end
    end
    always_comb begin
      if (neg[p]) begin
        ahead[p] = {1'b0, st_cross[p], cur_idx[p]} - {2'b00, st_last[p]};
      end else begin
        ahead[p] = {1'b0, st_cross[p], st_last[p]} - {2'b00, cur_idx[p]};
      end
    end
    assign behind[p]    = !(|st_hit[p]) || ahead[p][LineIdxW+1] || (ahead[p] == '0);
    assign base_idx[p]  = behind[p] ? cur_idx[p] : st_last[p];
    assign base_next[p] = !behind[p] && st_cross[p];
    assign ra_room[p]   = behind[p] ||
                          (ahead[p] < (LineIdxW + 2)'(hi_conf[p] ? DistHi : DistLo));
    assign ra_edge[p]   = neg[p] ? (base_idx[p] == '0) : (&base_idx[p]);
    // At the end of the load's page the target is the first line of the linked page; at the
    // end of the linked page there is none (one page ahead at most).
    assign ra_stop[p]   = ra_edge[p] && (base_next[p] || !st_link[p]);
    assign ra_cross[p]  = base_next[p] || ra_edge[p];
    always_comb begin
      if (ra_edge[p]) begin
        ra_line[p] = {st_link_page[p], neg[p] ? {LineIdxW{1'b1}} : {LineIdxW{1'b0}}};
      end else begin
        ra_line[p] = {
          base_next[p] ? st_link_page[p] : up_addr[p][PaddrW-1:PageOffW],
          neg[p] ? (base_idx[p] - 1'b1) : (base_idx[p] + 1'b1)
        };
      end
    end
    // Translation of the next page: asked by a stream whose run-ahead reached the end of
    // its own page without a link
    assign xl_want[p]  = CrossPage && up_ask[p] && short_stride[p] && (|st_hit[p]) &&
                         ra_room[p] && ra_edge[p] && !base_next[p] && !st_link[p];
    assign xl_vpage[p] = neg[p] ? (tr_vpage_q[p] - 1'b1) : (tr_vpage_q[p] + 1'b1);

    always_comb begin
      step[p] = hi_conf[p] ? (stride_sx[p] << 2) : (stride_sx[p] << 1);
    end
    assign far_addr[p] = up_addr[p] + step[p];

    assign tgt_addr[p] = short_stride[p] ? {ra_line[p], {LineOffW{1'b0}}} : far_addr[p];
    assign tgt_line[p] = tgt_addr[p][PaddrW-1:LineOffW];
    assign up_ask[p]   = up_valid[p] && up_match[p] && (new_conf[p] >= 2'd2);
    assign tgt_ok[p]   = short_stride[p] ?
        (ra_room[p] && !ra_stop[p]) :
        ((tgt_line[p][LineW-1:LineIdxW] == up_addr[p][PaddrW-1:PageOffW]) &&
         (tgt_line[p][LineIdxW-1:0] != up_old[p].pf_idx) &&
         (tgt_line[p] != up_addr[p][PaddrW-1:LineOffW]));
    // The entry (long strides) or the stream moves its last target on when the target was
    // queued or already asked; one that found the queue full, or lost to pipe 0's target,
    // is asked for again.
    if (p == 0) begin : gen_taken0
      assign tgt_taken[p] = up_ask[p] && tgt_ok[p] && !sel_p1 && sel_taken;
    end else begin : gen_takenx
      assign tgt_taken[p] = up_ask[p] && tgt_ok[p] && sel_p1 && sel_taken;
    end
  end

  always_comb begin
    unused_tgt = 1'b0;
    for (int unsigned p = 0; p < NP; p++) begin
      unused_tgt = unused_tgt ^ (^tgt_addr[p][LineOffW-1:0]);
    end
  end

  // One target per cycle goes to the queue: pipe 0's first
  always_comb begin
    sel_valid     = 1'b0;
    sel_p1        = 1'b0;
    sel_short     = 1'b0;
    sel_st_hit    = '0;
    sel_cur       = '0;
    sel_line      = '0;
    sel_page      = '0;
    sel_promote   = 1'b0;
    sel_cross     = 1'b0;
    sel_last      = '0;
    sel_link_page = '0;
    for (int p = NP - 1; p >= 0; p--) begin
      if (up_ask[p] && tgt_ok[p]) begin
        sel_valid     = 1'b1;
        sel_p1        = (p != 0);
        sel_short     = short_stride[p];
        sel_st_hit    = st_hit[p];
        sel_cur       = cur_idx[p];
        sel_line      = tgt_line[p];
        sel_page      = up_addr[p][PaddrW-1:PageOffW];
        sel_promote   = promote[p];
        sel_cross     = short_stride[p] && ra_cross[p];
        sel_last      = st_last[p];
        sel_link_page = st_link_page[p];
      end
    end
  end

  assign sel_taken = q_dup || mshr_lk_hit_i || !q_full;

  // ------------------------------------------------------------------------------------------
  // Stream table: the chosen run-ahead target updates its stream, or takes a new one (round
  // robin) that starts from it (taken) or from its load's line (to be asked again). A linked
  // stream chosen from a load of its linked page moves to that page (the link is used up).
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_valid_q <= '0;
      st_rr_q    <= '0;
    end else if (sel_valid && sel_short && !(|sel_st_hit)) begin
      st_valid_q[st_rr_q] <= 1'b1;
      st_rr_q <= (st_rr_q == StrIdxW'(Streams - 1)) ? '0 : st_rr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Streams; k++) begin
      if (sel_valid && sel_short && sel_st_hit[k]) begin
        if (sel_taken) begin
          st_last_q[k] <= sel_line[LineIdxW-1:0];
        end else if (sel_promote) begin
          st_last_q[k] <= sel_last;
        end
        if (sel_promote) begin
          st_page_q[k] <= sel_page;
        end
      end else if (sel_valid && sel_short && !(|sel_st_hit) && (st_rr_q == StrIdxW'(k))) begin
        st_page_q[k] <= sel_page;
        st_last_q[k] <= sel_taken ? sel_line[LineIdxW-1:0] : sel_cur;
      end
    end
  end

  // Links: control state of the streams (reset, flushed by SFENCE.VMA and TLB flushes)
  assign xr_link = xr_wait_q && xlat_rsp_valid_i && xlat_rsp_ok_i && !xlat_flush_i &&
                   st_valid_q[xr_st_q] && (st_page_q[xr_st_q] == xr_page_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_cross_q <= '0;
      st_nxt_q   <= '0;
    end else if (xlat_flush_i) begin
      st_cross_q <= '0;
      st_nxt_q   <= '0;
    end else begin
      for (int unsigned k = 0; k < Streams; k++) begin
        if (sel_valid && sel_short && sel_st_hit[k]) begin
          if (sel_taken) begin
            st_cross_q[k] <= sel_cross && !sel_promote;
          end else if (sel_promote) begin
            st_cross_q[k] <= 1'b0;
          end
          if (sel_promote) begin
            st_nxt_q[k] <= 1'b0;
          end
        end else if (sel_valid && sel_short && !(|sel_st_hit) && (st_rr_q == StrIdxW'(k))) begin
          st_cross_q[k] <= 1'b0;
          st_nxt_q[k]   <= 1'b0;
        end
        if (xr_link && (xr_st_q == StrIdxW'(k))) begin
          st_nxt_q[k] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Streams; k++) begin
      if (xr_link && (xr_st_q == StrIdxW'(k))) begin
        st_nxt_page_q[k] <= xlat_rsp_page_i;
        st_nxt_neg_q[k]  <= xr_neg_q;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Next-page translation: one request at a time (pipe 0 first). A miss, a fault, a device or
  // non-cacheable page, or a page a load could not read answers not ok and is dropped: the
  // stream stays at the end of its page (no walk is waited for) and asks again XlatBackoff
  // cycles after the answer at the earliest, while its loads still reach that end.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xr_hold_q <= '0;
    end else if (xr_wait_q && xlat_rsp_valid_i && !xlat_rsp_ok_i) begin
      xr_hold_q <= HoldW'(XlatBackoff);
    end else if (xr_hold_q != '0) begin
      xr_hold_q <= xr_hold_q - 1'b1;
    end
  end

  always_comb begin
    xr_new       = 1'b0;
    xr_new_st    = '0;
    xr_new_page  = '0;
    xr_new_neg   = 1'b0;
    xr_new_vpage = '0;
    for (int p = NP - 1; p >= 0; p--) begin
      if (xl_want[p]) begin
        xr_new       = !xr_valid_q && !xr_wait_q && (xr_hold_q == '0) && !xlat_flush_i;
        xr_new_st    = '0;
        for (int unsigned k = 0; k < Streams; k++) begin
          if (st_hit[p][k]) begin
            xr_new_st = xr_new_st | StrIdxW'(k);
          end
        end
        xr_new_page  = up_addr[p][PaddrW-1:PageOffW];
        xr_new_neg   = neg[p];
        xr_new_vpage = xl_vpage[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xr_valid_q <= 1'b0;
      xr_wait_q  <= 1'b0;
    end else if (xlat_flush_i) begin
      xr_valid_q <= 1'b0;
      xr_wait_q  <= 1'b0;
    end else begin
      xr_wait_q <= xr_valid_q && xlat_ready_i;
      if (xr_new) begin
        xr_valid_q <= 1'b1;
      end else if (xlat_ready_i) begin
        xr_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (xr_new) begin
      xr_st_q    <= xr_new_st;
      xr_page_q  <= xr_new_page;
      xr_neg_q   <= xr_new_neg;
      xr_vpage_q <= xr_new_vpage;
    end
  end

  // Page-aligned 64-bit address: bits [63:56] copy bit 55 (a canonical Sv39 address has
  // bits [63:39] equal; in Bare and M-mode an address above the physical space faults)
  assign xlat_valid_o = xr_valid_q;
  assign xlat_vaddr_o = {{(64 - PaddrW) {xr_vpage_q[PageW-1]}}, xr_vpage_q, {PageOffW{1'b0}}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        if (up_valid[p]) begin
          ent_valid_q[up_idx[p]] <= 1'b1;
        end
      end
    end
  end

  // Entry payload (datapath: valid bits above gate it)
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NP; p++) begin
      if (up_valid[p]) begin
        tab_q[up_idx[p]] <= up_new[p];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Queue: push at the tail (filtered), pop at the head
  // ------------------------------------------------------------------------------------------
  assign mshr_lk_line_o = sel_line;

  always_comb begin
    q_dup = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      q_dup = q_dup | (q_valid_q[i] && (q_line_q[i] == sel_line));
    end
  end

  assign q_full       = &q_valid_q && !head_take_i;
  assign q_push       = sel_valid && !q_dup && !mshr_lk_hit_i && !q_full;
  assign head_valid_o = q_valid_q[0];
  assign head_line_o  = q_line_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_q <= '0;
    end else if (xlat_flush_i) begin
      // Targets may come from a translation SFENCE.VMA or a TLB flush has just removed
      q_valid_q <= '0;
    end else begin
      q_valid_q <= q_valid_d;
    end
  end

  // Valid bits after the pop, and the slot the push takes (the first empty one)
  always_comb begin
    q_valid_pop = head_take_i ? (q_valid_q >> 1) : q_valid_q;
    q_slot      = ~q_valid_pop & (q_valid_pop + 1'b1);
    q_valid_d   = q_push ? (q_valid_pop | q_slot) : q_valid_pop;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (q_push && q_slot[i]) begin
        q_line_q[i] <= sel_line;
      end else if (head_take_i && (i + 1 < Depth)) begin
        q_line_q[i] <= q_line_q[(i+1)%Depth];
      end
    end
  end

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_take_i |-> head_valid_o)
  else $error("elm_dcache_prefetch: head taken from an empty queue");
  a_same_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      q_push |-> (sel_cross ? (sel_line[LineW-1:LineIdxW] == sel_link_page)
                            : (sel_line[LineW-1:LineIdxW] == sel_page)))
  else $error("elm_dcache_prefetch: prefetch target outside the load's page and its link");
  a_cross_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (q_push && sel_cross) |-> (CrossPage && !sel_promote && (|(sel_st_hit & st_nxt_q))))
  else $error("elm_dcache_prefetch: target in a page without a link");
  a_xlat_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xlat_rsp_valid_i |-> (xr_wait_q || xlat_flush_i || $past(
      xlat_flush_i
  )))
  else $error("elm_dcache_prefetch: translation answer without a request");
  a_xlat_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xlat_ready_i |-> xlat_valid_o)
  else $error("elm_dcache_prefetch: translation taken without a request");
  for (genvar a = 0; a < Streams; a++) begin : gen_sva_st
    for (genvar b = a + 1; b < Streams; b++) begin : gen_pair
      a_stream_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(st_valid_q[a] && st_valid_q[b] && (st_page_q[a] == st_page_q[b])))
      else $error("elm_dcache_prefetch: two streams hold one page");
    end
  end
  a_queue_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((q_valid_q + 1'b1) & q_valid_q) == '0)
  else $error("elm_dcache_prefetch: queue valid bits not contiguous from the head");
`endif

endmodule
