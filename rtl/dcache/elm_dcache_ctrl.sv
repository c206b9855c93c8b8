// elm_dcache_ctrl: maintenance controller: every array access that is not a load.
// One operation at a time in priority order: snoop, MSHR fill, repair (scrub or invalidate
// asked by a load pipe or the store lookup), atomic lookup, store RMW, prefetch lookup. The
// first lookup of an atomic after the fill of its line goes before the snoop and the fill.
// A non-store operation starts only when the RMW pipeline is empty; no store enters it while
// a higher operation waits. No operation waits on an AXI response.
// Fill: victim (first invalid way, else round robin), the line's merge-buffer stores merged;
// a dirty victim is read (V0 read, V1 way select, V2 ECC decode) into the write-back buffer;
// FW writes the four banks and the tag in one cycle.
// Snoop: waits only for the beats of a sent refill read of an invalidating op; then a sent
// MSHR is answered from its state (invalidating ops drop it, no fill), a write-back entry
// with its data (taken: an unsent write is dropped), a tag hit updates the state in the
// probe cycle and a dirty line is read through V0-V2 for a cleaning op.
// Atomic: V0-V2 line read, X (new dword from elm_dcache_atomic), W (line and tag Dirty).
// Store RMW pipeline, one row per cycle: L here (tag lookup; a miss waits on an MSHR), then
// R, D1, D2, W in elm_dcache_rmw. elm_dcache_opsel chooses the operation, elm_dcache_tagport
// compares the tags and drives the tag write of the cycle; elm_dcache_line holds the line
// register, the data-array requests (registered: the top nacks loads in M0 on them) and the
// shared SECDED decoders and encoders; elm_dcache_err the error event.
// Latency: see stages above. Handshakes: request/grant ports of the submodules.
module elm_dcache_ctrl
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg       = ElmCfgApplication,
    parameter int unsigned MbEntries = 4,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned Banks  = BeatsPerLine,
    localparam int unsigned SetW   = PageOffW - LineOffW,
    localparam int unsigned TagW   = PaddrW - PageOffW,
    localparam int unsigned EntryW = TagW + 3,
    localparam int unsigned RowW   = 2 * 72,
    localparam int unsigned RowDW  = RowBytes * 8,
    localparam int unsigned LineW  = PaddrW - LineOffW,
    localparam int unsigned RowAW  = PaddrW - 4,
    localparam int unsigned DataW  = LineBytes * 8,
    localparam int unsigned MshrW  = (Cfg.DcacheMshrs > 1) ? $clog2(Cfg.DcacheMshrs) : 1,
    localparam int unsigned MbIdxW = (MbEntries > 1) ? $clog2(MbEntries) : 1
) (
    // Clock and reset
    input  logic                                   clk_i,            // clock
    input  logic                                   rst_ni,           // asynchronous reset
    // Tag array: read port and write port
    output logic            [SetW-1:0]             tr_set_o,         // set to read
    input  logic [Ways-1:0] [EntryW-1:0]           tr_entry_i,       // its entries
    input  logic            [Ways-1:0]             tr_rr_way_i,      // its round-robin way
    output logic                                   tw_en_o,          // write an entry
    output logic            [SetW-1:0]             tw_set_o,         // set
    output logic            [Ways-1:0]             tw_way_o,         // one-hot way
    output logic            [TagW-1:0]             tw_tag_o,         // tag
    output logic            [1:0]                  tw_state_o,       // state
    output logic                                   tw_rr_adv_o,      // advance the pointer
    output logic                                   fill_wr_o,        // this write is a fill
    // Data array: one access per bank
    output logic [Banks-1:0]                       dreq_o,           // bank used
    output logic [Banks-1:0]                       dwe_o,            // write
    output logic [Banks-1:0][Ways-1:0]             dway_o,           // macros
    output logic [Banks-1:0][SetW-1:0]             dset_o,           // row
    output logic [Banks-1:0][RowW-1:0]             dwdata_o,         // encoded row
    input  logic [Banks-1:0][Ways-1:0][RowW-1:0]   drdata_i,         // read rows
    // MSHR fill
    input  logic                                   fill_req_i,       // an MSHR has its line
    input  logic            [MshrW-1:0]            fill_id_i,        // which
    input  logic            [LineW-1:0]            fill_line_i,      // its line address
    input  logic            [DataW-1:0]            fill_data_i,      // its line
    input  logic                                   fill_err_i,       // refill bus error
    output logic                                   fill_take_o,      // fill started
    output logic                                   mshr_free_o,      // free an MSHR
    output logic                                   mshr_snp_o,       // freed by a snoop
    output logic            [MshrW-1:0]            mshr_free_id_o,   // which
    // MSHR lookup and allocation for a store miss; snoop line check
    output logic            [LineW-1:0]            st_line_o,        // line of the L stage
    output logic            [1:0]                  st_row_o,         // its row
    input  logic                                   st_mshr_hit_i,    // an MSHR holds it
    input  logic            [MshrW-1:0]            st_mshr_id_i,     // that MSHR
    output logic                                   st_alloc_o,       // allocate for it
    output logic                                   st_alloc_pf_o,    // the allocation: prefetch
    input  logic                                   st_alloc_gnt_i,   // allocated
    input  logic            [MshrW-1:0]            st_alloc_id_i,    // new MSHR
    input  logic                                   snp_mshr_hit_i,   // snoop line has an MSHR
    input  logic            [MshrW-1:0]            snp_mshr_id_i,    // that MSHR
    input  logic                                   snp_mshr_sent_i,  // its read was sent
    input  logic                                   snp_mshr_full_i,  // all its beats are in
    input  logic                                   snp_mshr_err_i,   // with a bus error
    // Atomic operation (elm_dcache_atomic)
    input  logic                                   amo_look_i,       // lookup wanted
    input  logic            [LineW-1:0]            amo_line_i,       // its line
    input  logic            [1:0]                  amo_row_i,        // critical row
    input  logic                                   amo_mb_hit_i,     // stores to its row wait
    input  logic                                   amo_first_i,      // its line was just filled
    output logic                                   amo_go_o,         // hit: line read starts
    output logic                                   amo_miss_o,       // miss: waits on an MSHR
    output logic            [MshrW-1:0]            amo_miss_id_o,    // that MSHR
    output logic                                   mshr_free_err_o,  // freed without a fill
    output logic                                   amo_x_o,          // X cycle
    output logic            [63:0]                 amo_x_dw_o,       // dword of the operation
    output logic                                   amo_x_double_o,   // line uncorrectable
    output logic                                   amo_x_dirty_o,    // line was dirty
    input  logic            [2:0]                  amo_dw_i,         // dword index
    input  logic                                   amo_wr_i,         // write the new dword
    input  logic            [63:0]                 amo_wr_dw_i,      // new dword
    input  logic            [7:0]                  amo_wr_be_i,      // its byte enables
    // Prefetch (elm_dcache_prefetch queue head)
    input  logic                                   pf_valid_i,       // a line to prefetch
    input  logic            [LineW-1:0]            pf_line_i,        // its address
    output logic                                   pf_take_o,        // head used or dropped
    output logic                                   pf_issue_o,       // MSHR allocated (pulse)
    input  logic                                   mshr_pf_room_i,   // MSHR for a prefetch
    input  logic                                   bus_busy_i,       // refill request waits
    // Write-back buffer
    input  logic                                   wb_free_i,        // an entry is free
    output logic                                   wb_alloc_o,       // write a victim
    output logic            [LineW-1:0]            wb_line_o,        // its line
    output logic            [DataW-1:0]            wb_data_o,        // its data
    input  logic                                   wb_snp_hit_i,     // snoop line is there
    input  logic            [DataW-1:0]            wb_snp_data_i,    // its data
    output logic                                   wb_snp_take_o,    // snoop took the entry
    // Merge buffer
    input  logic                                   mb_pick_valid_i,  // a Pend entry exists
    input  logic            [MbIdxW-1:0]           mb_pick_idx_i,    // chosen entry
    input  logic            [RowAW-1:0]            mb_pick_row_i,    // its row address
    output logic                                   mb_pick_o,        // take it
    output logic            [MbIdxW-1:0]           mb_rd_idx_o,      // entry read in D2
    input  logic            [RowDW-1:0]            mb_rd_data_i,     // its data
    input  logic            [RowBytes-1:0]         mb_rd_be_i,       // its byte enables
    output logic            [MbEntries-1:0]        mb_done_o,        // entries written
    output logic            [MbEntries-1:0]        mb_retry_o,       // entries back to Pend
    output logic                                   mb_wait_o,        // entry waits on MSHR
    output logic            [MbIdxW-1:0]           mb_wait_idx_o,    // which entry
    output logic            [MshrW-1:0]            mb_wait_id_o,     // which MSHR
    input  logic            [Banks-1:0]            mb_fm_hit_i,      // rows with stores
    input  logic            [Banks-1:0][RowDW-1:0] mb_fm_data_i,     // their data
    input  logic            [Banks-1:0][RowBytes-1:0] mb_fm_be_i,    // their enables
    output logic                                   mb_fm_take_o,     // merged into the fill
    output logic                                   mb_fm_err_o,      // refill error: retry
    input  logic                                   mb_fm_drop_i,     // retried store dropped
    output logic                                   mb_rel_o,         // MSHR freed
    output logic            [MshrW-1:0]            mb_rel_id_o,      // which
    output logic                                   mb_st_block_o,    // accept no store
    output logic                                   fill_st_pend_o,   // fill holds stores
    output logic                                   st_lost_o,        // stores dropped (pulse)
    // Snoop
    input  logic                                   snp_valid_i,      // snoop to apply
    input  elm_snoop_op_e                          snp_op_i,         // its op
    input  logic            [LineW-1:0]            snp_line_i,       // its line
    output logic                                   snp_done_o,       // applied
    output logic                                   snp_hit_o,        // line present
    output logic                                   snp_dirty_o,      // was dirty
    output logic                                   snp_data_o,       // line follows
    output logic            [DataW-1:0]            snp_line_data_o,  // the line
    // Repair requests from the load pipes
    input  logic                                   rep_valid_i,      // new request
    input  logic                                   rep_scrub_i,      // scrub (else inval.)
    input  logic                                   rep_ecc_i,        // inval. for a double err.
    input  logic            [SetW-1:0]             rep_set_i,        // set
    input  logic            [Ways-1:0]             rep_way_i,        // one-hot way
    input  logic            [1:0]                  rep_bank_i,       // bank (scrub)
    input  logic            [TagW-1:0]             rep_tag_i,        // tag as read
    output logic                                   rep_busy_o,       // slot is full
    // Line leaving the cache or snooped (LSU reservation and load ordering)
    output logic                                   lsu_inv_o,        // one-cycle pulse
    output logic            [LineW-1:0]            lsu_inv_line_o,   // the line
    // Error event
    output elm_err_event_t                         err_o             // one event per cycle
);

  // The merge buffer (elm_dcache_merge) has at least two entries; the indices assume it.
  if (MbEntries < 2) begin : gen_chk_mb
    $fatal(1, "elm_dcache_ctrl: MbEntries must be at least 2");
  end

  // Controller state (the line sequencer in elm_dcache_line)
  logic                        st_idle;
  logic                        st_v2;
  logic                        st_fw;
  logic                        st_amox;
  logic                        st_amow;
  logic                        go_snp_rd;     // the snoop reads a dirty line for its CD
  // RMW pipeline: R and W stage outputs
  logic                        rmw_busy;
  logic                        r_valid;
  logic       [1:0]            r_bank;
  logic       [SetW-1:0]       r_set;
  logic       [Ways-1:0]       r_way;
  logic                        r_nx_valid;    // R and W of the next cycle (request registers)
  logic       [1:0]            r_nx_bank;
  logic       [SetW-1:0]       r_nx_set;
  logic       [Ways-1:0]       r_nx_way;
  logic                        w_nx_wr;
  logic       [1:0]            w_nx_bank;
  logic       [SetW-1:0]       w_nx_set;
  logic       [Ways-1:0]       w_nx_way;
  logic                        w_wr;
  logic       [RowW-1:0]       w_code;        // W row, poisoned where needed
  logic                        w_valid;
  logic                        w_scrub;
  logic                        w_dirty;
  logic                        w_inval;
  logic       [1:0]            w_bank;
  logic       [SetW-1:0]       w_set;
  logic       [Ways-1:0]       w_way;
  logic       [TagW-1:0]       w_tag;
  logic                        w_single;
  logic                        w_double;
  logic       [15:0]           w_syn;
  logic       [RowW-1:0]       d2_row;        // D2 raw row to the shared decoder
  logic       [RowDW-1:0]      w_data;        // W merged row to the shared encoder
  // Line datapath state (elm_dcache_line)
  logic       [MshrW-1:0]      fill_id_q;
  logic       [LineW-1:0]      fill_line_q;
  logic                        fill_dirty_q;
  logic       [Ways-1:0]       rd_way_q;      // victim or snooped way
  logic       [SetW-1:0]       rd_set_q;
  logic       [LineW-1:0]      rd_line_q;     // victim line address
  logic                        rd_valid_q;    // victim was valid (LSU pulse at FW)
  logic                        rd_snoop_q;    // line read is for a snoop
  logic                        rd_amo_q;      // line read is for an atomic operation
  logic                        rd_dirty_q;    // atomic: the line was dirty
  logic                        amo_dbl_q;     // atomic: uncorrectable error in the line
  logic                        amo_wr_q;      // atomic: W writes the line
  logic                        amo_inv_q;     // atomic: W invalidates the clean line
  // Repair slot
  logic                        rep_q;
  logic                        rep_scrub_q;
  logic                        rep_ecc_q;     // invalidation for a data double error
  logic                        rep_keep;      // ECC repair finds the line Dirty now
  logic       [SetW-1:0]       rep_set_q;
  logic       [Ways-1:0]       rep_way_q;
  logic       [1:0]            rep_bank_q;
  logic       [TagW-1:0]       rep_tag_q;
  logic                        rep_set_l;     // L stage posts a parity repair
  // Operation choice (Idle)
  logic                        go_snp;
  logic                        go_fill;
  logic                        go_fill_err;
  logic                        go_rep;
  logic                        go_st;
  logic                        go_amo;
  logic                        amo_elig;
  logic                        amo_pri;       // atomic lookup before a snoop and a fill
  logic                        idle_free;     // Idle with the RMW pipeline empty
  logic                        snp_elig;
  logic                        snp_on_mshr;
  logic                        snp_kill;
  logic       [TagW-1:0]       cmp_tag;
  logic       [Ways-1:0]       way_match;
  logic       [Ways-1:0]       way_tag_eq;
  logic       [Ways-1:0]       par_first;
  logic       [TagW-1:0]       par_tag;
  logic       [Ways-1:0]       way_dirty;
  logic       [Ways-1:0]       way_par;
  logic       [Ways-1:0]       victim;
  logic                        victim_valid;
  logic                        victim_dirty;
  logic       [TagW-1:0]       victim_tag;
  logic                        lk_hit;
  logic                        lk_dirty;
  logic                        st_conflict;
  // Shared ECC (elm_dcache_line)
  logic       [RowDW-1:0]      d2_data;
  logic       [1:0]            d2_single;
  logic       [1:0]            d2_double;
  logic       [15:0]           syn0;
  logic       [RowW-1:0]       w_enc;
  logic       [DataW-1:0]      vline;
  logic                        v2_single;
  logic                        v2_double;
  // ------------------------------------------------------------------------------------------
  // Operation choice and the controller tag read (elm_dcache_opsel)
  // ------------------------------------------------------------------------------------------
  elm_dcache_opsel #(
      .Cfg      (Cfg),
      .MbEntries(MbEntries)
  ) u_opsel (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .st_idle_i      (st_idle),
      .rmw_busy_i     (rmw_busy),
      .st_conflict_i  (st_conflict),
      .w_inval_i      (w_inval),
      .snp_valid_i    (snp_valid_i),
      .snp_op_i       (snp_op_i),
      .snp_line_i     (snp_line_i),
      .snp_mshr_hit_i (snp_mshr_hit_i),
      .snp_mshr_sent_i(snp_mshr_sent_i),
      .snp_mshr_full_i(snp_mshr_full_i),
      .snp_mshr_err_i (snp_mshr_err_i),
      .fill_req_i     (fill_req_i),
      .fill_err_i     (fill_err_i),
      .fill_line_i    (fill_line_i),
      .wb_free_i      (wb_free_i),
      .rep_valid_i    (rep_q),
      .rep_set_i      (rep_set_q),
      .rep_tag_i      (rep_tag_q),
      .amo_look_i     (amo_look_i),
      .amo_line_i     (amo_line_i),
      .amo_row_i      (amo_row_i),
      .amo_mb_hit_i   (amo_mb_hit_i),
      .amo_first_i    (amo_first_i),
      .pf_valid_i     (pf_valid_i),
      .pf_line_i      (pf_line_i),
      .mshr_pf_room_i (mshr_pf_room_i),
      .bus_busy_i     (bus_busy_i),
      .mb_pick_valid_i(mb_pick_valid_i),
      .mb_pick_idx_i  (mb_pick_idx_i),
      .mb_pick_row_i  (mb_pick_row_i),
      .tr_set_o       (tr_set_o),
      .cmp_tag_o      (cmp_tag),
      .lk_hit_i       (lk_hit),
      .victim_dirty_i (victim_dirty),
      .way_par_i      (way_par),
      .st_line_o      (st_line_o),
      .st_row_o       (st_row_o),
      .st_mshr_hit_i  (st_mshr_hit_i),
      .st_mshr_id_i   (st_mshr_id_i),
      .st_alloc_o     (st_alloc_o),
      .st_alloc_pf_o  (st_alloc_pf_o),
      .st_alloc_gnt_i (st_alloc_gnt_i),
      .st_alloc_id_i  (st_alloc_id_i),
      .idle_free_o    (idle_free),
      .snp_elig_o     (snp_elig),
      .snp_on_mshr_o  (snp_on_mshr),
      .snp_kill_o     (snp_kill),
      .go_snp_o       (go_snp),
      .go_fill_o      (go_fill),
      .go_fill_err_o  (go_fill_err),
      .go_rep_o       (go_rep),
      .go_amo_o       (go_amo),
      .go_st_o        (go_st),
      .rep_set_l_o    (rep_set_l),
      .amo_elig_o     (amo_elig),
      .amo_pri_o      (amo_pri),
      .amo_go_o       (amo_go_o),
      .amo_miss_o     (amo_miss_o),
      .amo_miss_id_o  (amo_miss_id_o),
      .pf_take_o      (pf_take_o),
      .pf_issue_o     (pf_issue_o),
      .mb_pick_o      (mb_pick_o),
      .mb_wait_o      (mb_wait_o),
      .mb_wait_idx_o  (mb_wait_idx_o),
      .mb_wait_id_o   (mb_wait_id_o)
  );

  elm_dcache_tagport #(
      .Cfg(Cfg)
  ) u_tagport (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tr_entry_i    (tr_entry_i),
      .tr_rr_way_i   (tr_rr_way_i),
      .tr_set_i      (tr_set_o),
      .cmp_tag_i     (cmp_tag),
      .way_match_o   (way_match),
      .way_tag_eq_o  (way_tag_eq),
      .way_dirty_o   (way_dirty),
      .way_par_o     (way_par),
      .par_first_o   (par_first),
      .par_tag_o     (par_tag),
      .lk_hit_o      (lk_hit),
      .lk_dirty_o    (lk_dirty),
      .victim_o      (victim),
      .victim_valid_o(victim_valid),
      .victim_dirty_o(victim_dirty),
      .victim_tag_o  (victim_tag),
      .st_fw_i       (st_fw),
      .st_amow_i     (st_amow),
      .fill_line_i   (fill_line_q),
      .fill_dirty_i  (fill_dirty_q),
      .rd_way_i      (rd_way_q),
      .rd_set_i      (rd_set_q),
      .rd_line_i     (rd_line_q),
      .rd_valid_i    (rd_valid_q),
      .rd_dirty_i    (rd_dirty_q),
      .amo_wr_i      (amo_wr_q),
      .amo_inv_i     (amo_inv_q),
      .w_valid_i     (w_valid),
      .w_scrub_i     (w_scrub),
      .w_inval_i     (w_inval),
      .w_set_i       (w_set),
      .w_way_i       (w_way),
      .w_tag_i       (w_tag),
      .go_snp_i      (go_snp),
      .snp_op_i      (snp_op_i),
      .snp_on_mshr_i (snp_on_mshr),
      .snp_mshr_err_i(snp_mshr_err_i),
      .wb_snp_hit_i  (wb_snp_hit_i),
      .wb_snp_data_i (wb_snp_data_i),
      .wb_snp_take_o (wb_snp_take_o),
      .st_v2_i       (st_v2),
      .rd_snoop_i    (rd_snoop_q),
      .vline_i       (vline),
      .snp_done_o    (snp_done_o),
      .snp_hit_o     (snp_hit_o),
      .snp_dirty_o   (snp_dirty_o),
      .snp_data_o    (snp_data_o),
      .snp_line_data_o(snp_line_data_o),
      .go_rep_i      (go_rep),
      .rep_scrub_i   (rep_scrub_q),
      .rep_way_i     (rep_way_q),
      .tw_en_o       (tw_en_o),
      .tw_set_o      (tw_set_o),
      .tw_way_o      (tw_way_o),
      .tw_tag_o      (tw_tag_o),
      .tw_state_o    (tw_state_o),
      .tw_rr_adv_o   (tw_rr_adv_o),
      .lsu_inv_o     (lsu_inv_o),
      .lsu_inv_line_o(lsu_inv_line_o)
  );

  elm_dcache_rmw #(
      .Cfg      (Cfg),
      .MbEntries(MbEntries)
  ) u_rmw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .st_hit_i    (go_st && lk_hit),
      .st_idx_i    (mb_pick_idx_i),
      .st_row_i    (mb_pick_row_i),
      .st_way_i    (way_match),
      .st_dirty_i  (lk_dirty),
      .scrub_i     (go_rep && rep_scrub_q),
      .scrub_bank_i(rep_bank_q),
      .scrub_set_i (rep_set_q),
      .scrub_way_i (rep_way_q),
      .scrub_tag_i (rep_tag_q),
      .l_conflict_o(st_conflict),
      .busy_o      (rmw_busy),
      .r_valid_o   (r_valid),
      .r_bank_o    (r_bank),
      .r_set_o     (r_set),
      .r_way_o     (r_way),
      .r_nx_valid_o(r_nx_valid),
      .r_nx_bank_o (r_nx_bank),
      .r_nx_set_o  (r_nx_set),
      .r_nx_way_o  (r_nx_way),
      .drdata_i    (drdata_i),
      .w_wr_o      (w_wr),
      .w_code_o    (w_code),
      .w_nx_wr_o   (w_nx_wr),
      .w_nx_bank_o (w_nx_bank),
      .w_nx_set_o  (w_nx_set),
      .w_nx_way_o  (w_nx_way),
      .w_valid_o   (w_valid),
      .w_scrub_o   (w_scrub),
      .w_dirty_o   (w_dirty),
      .w_inval_o   (w_inval),
      .w_bank_o    (w_bank),
      .w_set_o     (w_set),
      .w_way_o     (w_way),
      .w_tag_o     (w_tag),
      .w_single_o  (w_single),
      .w_double_o  (w_double),
      .w_syn_o     (w_syn),
      .dec_row_o   (d2_row),
      .dec_data_i  (d2_data),
      .dec_single_i(d2_single),
      .dec_double_i(d2_double),
      .dec_syn_i   (syn0),
      .enc_data_o  (w_data),
      .enc_code_i  (w_enc),
      .mb_rd_idx_o (mb_rd_idx_o),
      .mb_rd_data_i(mb_rd_data_i),
      .mb_rd_be_i  (mb_rd_be_i),
      .mb_done_o   (mb_done_o),
      .mb_retry_o  (mb_retry_o)
  );

  // A cleaning snoop of a dirty line present in the tags reads it (V0-V2) for its CD
  assign go_snp_rd = go_snp && !wb_snp_hit_i && lk_hit && lk_dirty && (snp_op_i != SnoopInv);

  assign fill_take_o   = go_fill;
  assign mb_fm_take_o  = go_fill;
  // A refill bus error sends the line's stores back to Pend (a new refill); stores that
  // already met an error on the line are dropped.
  assign mb_fm_err_o   = go_fill_err;
  // A committed store whose refill failed twice is lost: bus-error interrupt and record
  assign st_lost_o     = go_fill_err && (|mb_fm_hit_i) && mb_fm_drop_i;
  assign mb_st_block_o = go_fill || go_fill_err;
  // Stores merged into a fill are not in the array until FW (st_idle_o waits for them).
  assign fill_st_pend_o = !st_idle && !rd_snoop_q && !rd_amo_q && fill_dirty_q;

  // MSHR free: at the fill write, at once for a refill with a bus error, or by an
  // invalidating snoop of its line once all beats are in (no fill)
  assign mshr_free_o     = go_fill_err || st_fw || snp_kill;
  assign mshr_snp_o      = snp_kill;
  assign mshr_free_err_o = go_fill_err;
  always_comb begin
    if (go_fill_err) begin
      mshr_free_id_o = fill_id_i;
    end else if (snp_kill) begin
      mshr_free_id_o = snp_mshr_id_i;
    end else begin
      mshr_free_id_o = fill_id_q;
    end
  end
  assign mb_rel_o       = mshr_free_o;
  assign mb_rel_id_o    = mshr_free_id_o;

  // ------------------------------------------------------------------------------------------
  // Atomic X cycle: the dword of the operation and the line with the new dword merged
  // ------------------------------------------------------------------------------------------
  assign amo_x_o        = st_amox;
  assign amo_x_double_o = amo_dbl_q;
  assign amo_x_dirty_o  = rd_dirty_q;

  // ------------------------------------------------------------------------------------------
  // Fill write (fault injection of the arrays)
  // ------------------------------------------------------------------------------------------
  assign fill_wr_o = st_fw;

  // ------------------------------------------------------------------------------------------
  // Line datapath: line register, data-array requests, shared SECDED decoders and encoders
  // ------------------------------------------------------------------------------------------
  elm_dcache_line #(
      .Cfg(Cfg)
  ) u_line (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .go_fill_i     (go_fill),
      .go_snp_i      (go_snp),
      .go_snp_rd_i   (go_snp_rd),
      .amo_go_i      (amo_go_o),
      .idle_o        (st_idle),
      .st_v2_o       (st_v2),
      .st_fw_o       (st_fw),
      .st_amox_o     (st_amox),
      .st_amow_o     (st_amow),
      .victim_i      (victim),
      .victim_dirty_i(victim_dirty),
      .victim_tag_i  (victim_tag),
      .victim_valid_i(victim_valid),
      .way_match_i   (way_match),
      .lk_dirty_i    (lk_dirty),
      .fill_id_i     (fill_id_i),
      .fill_line_i   (fill_line_i),
      .fill_data_i   (fill_data_i),
      .mb_fm_hit_i   (mb_fm_hit_i),
      .mb_fm_data_i  (mb_fm_data_i),
      .mb_fm_be_i    (mb_fm_be_i),
      .snp_line_i    (snp_line_i),
      .amo_line_i    (amo_line_i),
      .amo_dw_i      (amo_dw_i),
      .amo_wr_i      (amo_wr_i),
      .amo_wr_dw_i   (amo_wr_dw_i),
      .amo_wr_be_i   (amo_wr_be_i),
      .amo_x_dw_o    (amo_x_dw_o),
      .fill_id_o     (fill_id_q),
      .fill_line_o   (fill_line_q),
      .fill_dirty_o  (fill_dirty_q),
      .rd_way_o      (rd_way_q),
      .rd_set_o      (rd_set_q),
      .rd_line_o     (rd_line_q),
      .rd_valid_o    (rd_valid_q),
      .rd_snoop_o    (rd_snoop_q),
      .rd_amo_o      (rd_amo_q),
      .rd_dirty_o    (rd_dirty_q),
      .amo_dbl_o     (amo_dbl_q),
      .amo_wr_o      (amo_wr_q),
      .amo_inv_o     (amo_inv_q),
      .vline_o       (vline),
      .v2_single_o   (v2_single),
      .v2_double_o   (v2_double),
      .syn0_o        (syn0),
      .r_nx_valid_i  (r_nx_valid),
      .r_nx_bank_i   (r_nx_bank),
      .r_nx_set_i    (r_nx_set),
      .r_nx_way_i    (r_nx_way),
      .w_nx_wr_i     (w_nx_wr),
      .w_nx_bank_i   (w_nx_bank),
      .w_nx_set_i    (w_nx_set),
      .w_nx_way_i    (w_nx_way),
      .w_code_i      (w_code),
      .r_valid_i     (r_valid),
      .r_bank_i      (r_bank),
      .r_set_i       (r_set),
      .r_way_i       (r_way),
      .w_wr_i        (w_wr),
      .w_bank_i      (w_bank),
      .w_set_i       (w_set),
      .w_way_i       (w_way),
      .d2_row_i      (d2_row),
      .d2_data_o     (d2_data),
      .d2_single_o   (d2_single),
      .d2_double_o   (d2_double),
      .w_data_i      (w_data),
      .w_enc_o       (w_enc),
      .dreq_o        (dreq_o),
      .dwe_o         (dwe_o),
      .dway_o        (dway_o),
      .dset_o        (dset_o),
      .dwdata_o      (dwdata_o),
      .drdata_i      (drdata_i)
  );

  // Write-back buffer allocation at V2 of a fill
  assign wb_alloc_o = st_v2 && !rd_snoop_q && !rd_amo_q;
  assign wb_line_o  = rd_line_q;
  assign wb_data_o  = vline;
  assign rep_busy_o = rep_q;
  assign rep_keep   = go_rep && !rep_scrub_q && rep_ecc_q &&
                      (|(way_tag_eq & way_dirty & ~way_par & rep_way_q));

  // ------------------------------------------------------------------------------------------
  // Error event of the cycle (the most severe kind), registered
  // ------------------------------------------------------------------------------------------
  elm_dcache_err u_err (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .w_valid_i     (w_valid),
      .w_scrub_i     (w_scrub),
      .w_single_i    (w_single),
      .w_double_i    (w_double),
      .w_dirty_i     (w_dirty),
      .w_syn_i       (w_syn),
      .w_tag_i       (w_tag),
      .w_set_i       (w_set),
      .w_bank_i      (w_bank),
      .v2_i          (st_v2),
      .v2_single_i   (v2_single),
      .v2_double_i   (v2_double),
      .v2_syn_i      (syn0),
      .rd_line_i     (rd_line_q),
      .rd_amo_i      (rd_amo_q),
      .rd_dirty_i    (rd_dirty_q),
      .lk_par_i      (rep_set_l && !rep_q),
      .lk_par_dirty_i(|(par_first & way_dirty)),
      .lk_amo_i      (amo_elig),
      .amo_line_i    (amo_line_i),
      .st_row_i      (mb_pick_row_i),
      .rep_keep_i    (rep_keep),
      .rep_tag_i     (rep_tag_q),
      .rep_set_i     (rep_set_q),
      .rep_bank_i    (rep_bank_q),
      .fill_err_i    (go_fill_err),
      .mb_fm_hit_i   (mb_fm_hit_i),
      .mb_fm_drop_i  (mb_fm_drop_i),
      .fill_line_i   (fill_line_i),
      .err_o         (err_o)
  );

  // ------------------------------------------------------------------------------------------
  // Repair slot
  // ------------------------------------------------------------------------------------------
  elm_dcache_repair #(
      .Cfg(Cfg)
  ) u_repair (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ld_valid_i(rep_valid_i),
      .ld_scrub_i(rep_scrub_i),
      .ld_ecc_i  (rep_ecc_i),
      .ld_set_i  (rep_set_i),
      .ld_way_i  (rep_way_i),
      .ld_bank_i (rep_bank_i),
      .ld_tag_i  (rep_tag_i),
      .lk_valid_i(rep_set_l),
      .lk_set_i  (tr_set_o),
      .lk_way_i  (par_first),
      .lk_tag_i  (par_tag),
      .go_i      (go_rep),
      .valid_o   (rep_q),
      .scrub_o   (rep_scrub_q),
      .ecc_o     (rep_ecc_q),
      .set_o     (rep_set_q),
      .way_o     (rep_way_q),
      .bank_o    (rep_bank_q),
      .tag_o     (rep_tag_q)
  );

`ifndef SYNTHESIS
  // A snoop is kept waiting only by the beats of a sent refill read, or for the first lookup
  // of an atomic after its fill
  a_snoop_waits_only_on_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (snp_valid_i && !snp_elig) |->
      ((snp_mshr_hit_i && snp_mshr_sent_i && !snp_mshr_full_i) || amo_pri))
  else $error("elm_dcache_ctrl: snoop held for a reason other than refill beats");
  // The first lookup after a fill is taken in the next idle cycle (or a repair goes first)
  a_amo_first_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (amo_pri && idle_free) |-> (go_amo || go_rep || rep_set_l))
  else $error("elm_dcache_ctrl: first atomic lookup after its fill not taken");
  a_snoop_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (snp_elig && idle_free) |-> go_snp)
  else $error("elm_dcache_ctrl: eligible snoop not applied in an idle cycle");
  a_kill_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_kill |-> snp_mshr_full_i)
  else $error("elm_dcache_ctrl: MSHR dropped before all its beats arrived");
  a_victim_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_fill |-> $onehot(victim))
  else $error("elm_dcache_ctrl: victim way not one-hot");
  a_fill_wb_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_alloc_o |-> wb_free_i)
  else $error("elm_dcache_ctrl: write-back allocation without room");
  a_ops_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !st_idle |-> !rmw_busy)
  else $error("elm_dcache_ctrl: RMW pipeline busy during a fill or line read");
`endif

endmodule
