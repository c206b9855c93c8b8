// elm_frontend: fetch and prediction (F0 to F3) and the D0 realigner of the Elmwood core.
// F0 selects the next fetch address (commit flush > execute mispredict > F3 correction > F1
// prediction > sequential), requests one 16-byte packet from the I-cache and indexes the BTB
// and the direction predictor (elm_fe_dir). F1 takes the BTB hits and the F1 directions; a
// predicted-taken instruction redirects F0 (one bubble); a taken conditional branch gets a
// resume-buffer entry for its fall-through (the rest of its packet, or the bubble packet).
// F2 receives the I-cache response (in order, elm_fe_inflight). F3 (elm_fe_f3) scans the
// packet, updates the global history and the return stack, checks direct targets and the
// directions (redirecting F0 on a difference) and writes the fetch queue. D0 presents up to
// Cfg.DecodeWidth realigned instructions. Packets captured from the fetch stream
// (elm_rb_capture) fill target entries and serve a mispredict's restart (the chase).
// Latency: a mispredict on br_update_i restarts F0 in the same cycle; its first instruction is
// at dec_valid_o 4 cycles later on an I-cache hit, 1 cycle later on a resume-buffer hit, 2
// cycles later when the restart address is in a capture slot.
// Handshakes: ic_req valid/ready (request held until accepted unless ic_flush_o); responses
// in order, two or more cycles after the request, dropped in an ic_flush_o cycle; the decode
// group is taken whole when dec_ready_i is high. Requests are issued only with room in the
// fetch queue for every packet in flight, so F3 never stalls.
module elm_frontend
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic            [                 63:0] boot_addr_i,      // first fetch after reset
    // I-cache fetch port (F0 request, F2 response, in order)
    output logic                                    ic_req_valid_o,
    output elm_ic_req_t                             ic_req_o,
    input  logic                                    ic_req_ready_i,
    output logic                                    ic_flush_o,       // drop fetches in flight
    input  logic                                    ic_rsp_valid_i,
    input  elm_ic_rsp_t                             ic_rsp_i,
    // Decode (D0): contiguous valid slots from 0, the whole group taken when dec_ready_i
    output logic            [Cfg.DecodeWidth-1:0]   dec_valid_o,
    output elm_fetch_instr_t [Cfg.DecodeWidth-1:0]  dec_instr_o,
    input  logic                                    dec_ready_i,
    // Rename: front-end state of each checkpoint taken
    input  elm_ckpt_take_t                          ckpt_take_i,
    // Branch resolution (ALU0, registered) and commit flush
    input  elm_br_update_t                          br_update_i,
    input  elm_flush_t                              flush_i,
    // Fetch stop (WFI sleep, safe state): no new requests while high
    input  logic                                    fetch_stop_i
);

  localparam int unsigned FqEntries = Cfg.FetchQueueEntries;
  localparam int unsigned FqCntW = $clog2(FqEntries + 1);
  localparam int unsigned Ways = Cfg.BtbWays;

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_frontend: configuration does not fit the shared struct widths");
  end
  if (Cfg.DecodeWidth > FetchParcels) begin : gen_chk_width
    $fatal(1, "elm_frontend: DecodeWidth must not exceed the parcels of a packet");
  end

  // ---------------------------------------------------------------------------------------------
  // Kill conditions of this cycle
  // ---------------------------------------------------------------------------------------------
  logic    br_mispredict;  // execute mispredict (not overridden by a flush)
  logic    kill_all;       // flush or mispredict: everything in the front end is dropped
  logic    f3_redir_q;     // F3 correction registered: F1 to F3 are dropped
  elm_pc_t f3_redir_pc_q;
  logic    kill_fe;        // F1 to F3 and the requests in flight are dropped

  logic    chase_go;       // a captured packet of the restart path is queued (see below)
  elm_pc_t chase_pc;       // ... fetch restarts behind it

  assign br_mispredict = br_update_i.valid && br_update_i.mispredict && !flush_i.valid;
  assign kill_all      = flush_i.valid || br_mispredict;
  assign kill_fe       = kill_all || f3_redir_q || chase_go;

  // ---------------------------------------------------------------------------------------------
  // Checkpointed front-end state and restore
  // ---------------------------------------------------------------------------------------------
  elm_fe_state_t     saved;              // state of the resolving checkpoint
  logic              rb_hit;
  elm_rb_data_t      rb_hit_data;
  logic [GhistW-1:0] ghist_restored;     // after the resolved branch
  logic [GhistW-1:0] ghist_resumed;      // ... and after the resumed packet on a hit
  elm_ras_op_e       restore_op;         // return-stack operation applied again
  elm_pc_t           restore_push_addr;
  logic              rs_hit;             // F0 restarts behind a resume-buffer entry
  elm_pc_t           rs_pc;
  logic              br_fix;             // ... whose packet did not resume or ends in a return
  elm_pc_t           br_fix_pc;

  elm_fe_restore #(
      .Cfg(Cfg)
  ) u_fe_restore (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ckpt_take_i        (ckpt_take_i),
      .kill_i             (kill_all),
      .br_update_i        (br_update_i),
      .rb_hit_i           (rb_hit),
      .rb_hit_data_i      (rb_hit_data),
      .saved_o            (saved),
      .ghist_restored_o   (ghist_restored),
      .ghist_resumed_o    (ghist_resumed),
      .restore_op_o       (restore_op),
      .restore_push_addr_o(restore_push_addr)
  );

  // The F0 restart select of a mispredict takes the resume-buffer entry of the checkpoint in
  // the resolved direction without the target compare of a target entry, and the address
  // behind the packet without the return-stack top of a packet ending in a return. When that
  // guess is wrong (no hit after the compare, or a return), the next cycle corrects F0 as an F3
  // correction does (the fetch queue, with a resumed packet, is kept): to the target, or to the
  // restored stack top.
  assign br_fix    = br_mispredict && rs_hit && (!rb_hit || rb_hit_data.taken_is_ret);
  assign br_fix_pc = rb_hit ? saved.ras_top : br_update_i.target;

  // ---------------------------------------------------------------------------------------------
  // Speculative history, F3 carry state, fetch halt after a fault
  // ---------------------------------------------------------------------------------------------
  logic [GhistW-1:0]  ghist_q;        // after every packet that has left F1
  logic [GhistW-1:0]  lookup_ghist;
  logic               straddle_q;     // the last queued packet ends with a split 32-bit instr
  logic [ParcelW-1:0] last_parcel_q;
  logic               halt_q;         // a faulting packet was queued: fetch waits for a flush
  elm_pc_t            ind_target_q;   // last resolved indirect-jump target
  logic               pf_done;        // the prefetched packet left F3


  // ---------------------------------------------------------------------------------------------
  // F0: next-PC select and request
  // ---------------------------------------------------------------------------------------------
  logic            f1_redirect;
  elm_pc_t         f1_redirect_pc;
  elm_pc_t         f1_target;
  logic            nfp_hit;       // next-fetch predictor hit on the request address
  elm_pc_t         nfp_target;
  logic            nfp_used;      // ... and the next request is its target
  logic            room;
  logic            bp_busy;       // direction predictor: reset sweep
  logic            fire;
  elm_pc_t         fire_pc;
  logic            fire_bubble;
  logic            fire_drop;
  logic            fire_pf;
  logic            pf_valid;
  elm_pc_t         pf_pc;
  logic [RbIdxW-1:0] pf_idx;
  logic            pf_inflight;
  elm_pc_t         req_addr;
  logic [FqCntW-1:0] fq_count;
  logic [FqCntW-1:0] inflight_q;  // accepted requests not yet through F3 (elm_fe_inflight)

  // Room: after an F3 correction nothing is in flight any more; after a flush or mispredict
  // only the resumed packet can be queued (elm_fetch_pc adds that case).
  always_comb begin
    if (chase_go) begin
      room = 1'b1;  // the chase step checked room for its packet and the request
    end else if (f3_redir_q) begin
      room = (fq_count < FqCntW'(FqEntries));
    end else begin
      room = ((fq_count + inflight_q) < FqCntW'(FqEntries));
    end
  end

  elm_fetch_pc u_fetch_pc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .boot_pc_i     (boot_addr_i[PcW-1:0]),
      .flush_i       (flush_i.valid),
      .flush_pc_i    (flush_i.pc),
      .br_i          (br_mispredict),
      .br_pc_i       (br_update_i.target),
      .rs_hit_i      (rs_hit),
      .rs_pc_i       (rs_pc),
      .f3_i          (f3_redir_q || chase_go),
      .f3_pc_i       (({PcW{f3_redir_q}} & f3_redir_pc_q) | ({PcW{chase_go}} & chase_pc)),
      .f1_i          (f1_redirect),
      .f1_pc_i       (f1_redirect_pc),
      .nfp_hit_i     (nfp_hit),
      .nfp_pc_i      (nfp_target),
      .nfp_used_o    (nfp_used),
      .room_i        (room),
      .stop_i        (fetch_stop_i || bp_busy || (halt_q && !kill_all)),
      .pf_i          (pf_valid && (32'(inflight_q) < FqEntries)),
      .pf_pc_i       (pf_pc),
      .fire_pf_o     (fire_pf),
      .ic_req_valid_o(ic_req_valid_o),
      .ic_req_addr_o (req_addr),
      .ic_req_ready_i(ic_req_ready_i),
      .ic_flush_o    (ic_flush_o),
      .fire_o        (fire),
      .fire_pc_o     (fire_pc),
      .fire_bubble_o (fire_bubble),
      .fire_drop_o   (fire_drop)
  );

  assign ic_req_o.vaddr = req_addr;

  // ---------------------------------------------------------------------------------------------
  // Predictors (indexed in F0, read in F1)
  // ---------------------------------------------------------------------------------------------
  logic [FetchParcels-1:0]    f1_ctr_taken;
  logic [FetchParcels-1:0]    f1_ctr_weak_nt;
  logic [Ways-1:0]            btb_hit;
  elm_parcel_idx_t [Ways-1:0] btb_offset;
  elm_cf_e [Ways-1:0]         btb_cf;
  elm_pc_t [Ways-1:0]         btb_target;
  logic                       gs_train;
  elm_pc_t                    br_end_pc;  // address of the resolved instruction's last parcel
  elm_f3_scan_t               scan;
  logic                       f3_go;       // F3 packet processed this cycle
  logic                       f3_predict;  // ... as a normal packet

  assign br_end_pc = br_update_i.pc + (br_update_i.is_rvc ? PcW'(0) : PcW'(2));
  assign gs_train  = br_update_i.valid && !flush_i.valid && (br_update_i.cf == CfBranch);

  // Direction predictor of the configuration (elm_fe_dir, below the history): F1 directions,
  // the directions F3 checks, and the history field of a packet.
  logic [FetchParcels-1:0] f2_ctr_final;  // directions of the F2 response's packet for F3
  logic [GhistW-1:0]       dir_f1_hist;   // history field of the F1 packet
  logic [GhistW-1:0]       dir_rb_hist;   // history field of a resumed packet
  logic [GhistW-1:0]       dir_chase_hist;  // history field of a chased packet
  // ---------------------------------------------------------------------------------------------
  // BTB and F1 (elm_fe_f1): prediction of the packet requested in the previous cycle
  // ---------------------------------------------------------------------------------------------
  logic                    f1_valid_q;
  elm_pc_t                 f1_pc_q;
  elm_fe_kind_e            f1_kind_q;
  logic [GhistW-1:0]       f1_ghist_q;
  logic [RbIdxW-1:0]       f1_rb_idx_q;   // entry to fill (bubble)
  elm_pc_t                 ras_top;
  logic [RasPtrW-1:0]      ras_ptr;
  logic                    rb_alloc_ok;
  logic [RbIdxW-1:0]       rb_alloc_idx;
  logic                    rb_alloc;      // fall-through entry of the F1 taken branch
  logic                    f1_predict;    // normally predicted packet in F1
  logic                    f1_taken;
  logic                    f1_pred_taken; // ... of a normally predicted packet
  elm_parcel_idx_t         f1_end;
  logic [FetchParcels-1:0] f1_br_mask;
  logic [NbrW-1:0]         f1_n;          // up to and including the taken instruction
  logic                    f1_t_br;       // the taken instruction is a conditional branch
  logic [NbrW-1:0]         f1_fwd_n;      // forwarded to the lookup history of this cycle
  logic                    f1_fwd_t_br;

  elm_fe_f1 #(
      .Cfg(Cfg)
  ) u_fe_f1 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .kill_i           (kill_fe),
      .fire_i           (fire),
      .fire_pc_i        (fire_pc),
      .fire_pf_i        (fire_pf),
      .fire_bubble_i    (fire_bubble),
      .fire_drop_i      (fire_drop),
      .lookup_ghist_i   (lookup_ghist),
      .nfp_used_i       (nfp_used),
      .pf_idx_i         (pf_idx),
      .br_valid_i       (br_update_i.valid && !flush_i.valid),
      .br_taken_i       (br_update_i.taken),
      .br_mispredict_i  (br_update_i.mispredict),
      .br_cf_i          (br_update_i.cf),
      .br_target_i      (br_update_i.target),
      .br_end_pc_i      (br_end_pc),
      .f3_train_i       (f3_predict && scan.train_valid),
      .f3_train_pc_i    (scan.train_pc),
      .f3_train_cf_i    (scan.train_cf),
      .f3_train_target_i(scan.train_target),
      .ctr_taken_i      (f1_ctr_taken),
      .ras_top_i        (ras_top),
      .rb_alloc_ok_i    (rb_alloc_ok),
      .rb_alloc_idx_i   (rb_alloc_idx),
      .f1_valid_o       (f1_valid_q),
      .f1_pc_o          (f1_pc_q),
      .f1_kind_o        (f1_kind_q),
      .f1_ghist_o       (f1_ghist_q),
      .f1_rb_idx_o      (f1_rb_idx_q),
      .nfp_hit_o        (nfp_hit),
      .nfp_target_o     (nfp_target),
      .btb_hit_o        (btb_hit),
      .btb_offset_o     (btb_offset),
      .btb_cf_o         (btb_cf),
      .btb_target_o     (btb_target),
      .predict_o        (f1_predict),
      .taken_o          (f1_taken),
      .pred_taken_o     (f1_pred_taken),
      .redirect_o       (f1_redirect),
      .redirect_pc_o    (f1_redirect_pc),
      .end_o            (f1_end),
      .target_o         (f1_target),
      .br_mask_o        (f1_br_mask),
      .n_o              (f1_n),
      .t_br_o           (f1_t_br),
      .fwd_n_o          (f1_fwd_n),
      .fwd_t_br_o       (f1_fwd_t_br),
      .rb_alloc_o       (rb_alloc)
  );

  // Target prefetch of a weakly not-taken branch of the F1 packet, or its fill from a packet
  // captured from the fetch stream
  logic            nt_alloc;
  logic            cap_hit;
  logic            cap_fill;
  logic            cap_watch;
  elm_rb_data_t    cap_data;
  elm_parcel_idx_t nt_end;
  elm_pc_t         nt_target;

  elm_rb_prefetch #(
      .Cfg(Cfg)
  ) u_rb_prefetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .f1_predict_i    (f1_predict),
      .f1_first_i      (f1_pc_q[3:1]),
      .btb_hit_i       (btb_hit),
      .btb_offset_i    (btb_offset),
      .btb_cf_i        (btb_cf),
      .btb_target_i    (btb_target),
      .ctr_taken_i     (f1_ctr_taken),
      .ctr_weak_nt_i   (f1_ctr_weak_nt),
      .f1_taken_i      (f1_taken),
      .f1_end_i        (f1_end),
      .rb_alloc_ok_i   (rb_alloc_ok),
      .rb_alloc_idx_i  (rb_alloc_idx),
      .rb_alloc_taken_i(rb_alloc),
      .nt_alloc_o      (nt_alloc),
      .nt_end_o        (nt_end),
      .nt_target_o     (nt_target),
      .pf_valid_o      (pf_valid),
      .pf_pc_o         (pf_pc),
      .pf_idx_o        (pf_idx),
      .fire_pf_i       (fire_pf),
      .pf_done_i       (pf_done),
      .pf_inflight_o   (pf_inflight),
      .cap_hit_i       (cap_hit),
      .cap_fill_o      (cap_fill),
      .watch_o         (cap_watch),
      .kill_i          (kill_fe)
  );

  // Bookkeeping of requests in flight (pushed in F1, popped by the response in F2)
  elm_fe_meta_t f2_meta;
  logic         rsp_take;

  elm_fe_inflight #(
      .Cfg(Cfg)
  ) u_fe_inflight (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kill_i        (kill_fe),
      .fire_i        (fire),
      .f1_valid_i    (f1_valid_q),
      .f1_pc_i       (f1_pc_q),
      .f1_kind_i     (f1_kind_q),
      .f1_hist_i     (dir_f1_hist),
      .f1_ctr_taken_i(f1_ctr_taken),
      .f1_br_mask_i  (f1_br_mask),
      .f1_taken_i    (f1_pred_taken),
      .f1_end_i      (f1_end),
      .f1_target_i   (f1_target),
      .f1_rb_idx_i   (f1_rb_idx_q),
      .rb_alloc_i    (rb_alloc),
      .nt_alloc_i    (nt_alloc),
      .rb_alloc_idx_i(rb_alloc_idx),
      .nt_end_i      (nt_end),
      .rsp_valid_i   (ic_rsp_valid_i),
      .rsp_vaddr_i   (ic_rsp_i.vaddr[PcW-1:0]),
      .ic_flush_i    (ic_flush_o),
      .rsp_take_o    (rsp_take),
      .f2_meta_o     (f2_meta),
      .f3_go_i       (f3_go),
      .inflight_o    (inflight_q)
  );

  // ---------------------------------------------------------------------------------------------
  // F2 -> F3 register and F3 (elm_fe_f3): scan, fetch-queue packet, resume-buffer fill
  // ---------------------------------------------------------------------------------------------
  elm_fe_meta_t   f3_meta;
  logic           f3_fault;
  logic           f3_bubble;
  elm_fe_packet_t f3_pkt;
  logic           f3_rb_pass;
  logic [GhistW-1:0] f3_ghist_fix;
  logic           f3_tail;
  elm_rb_data_t   rb_fill_data;
  elm_rb_data_t   cap_f3_data;

  elm_fe_f3 u_fe_f3 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rsp_take_i    (rsp_take),
      .rsp_i         (ic_rsp_i),
      .meta_i        (f2_meta),
      .ctr_taken_i   (f2_ctr_final),
      .kill_i        (kill_fe),
      .halt_i        (halt_q),
      .straddle_i    (straddle_q),
      .last_parcel_i (last_parcel_q),
      .ras_top_i     (ras_top),
      .ras_ptr_i     (ras_ptr),
      .ind_target_i  (ind_target_q),
      .go_o          (f3_go),
      .predict_o     (f3_predict),
      .bubble_o      (f3_bubble),
      .pf_done_o     (pf_done),
      .meta_o        (f3_meta),
      .fault_o       (f3_fault),
      .scan_o        (scan),
      .pkt_o         (f3_pkt),
      .rb_pass_o     (f3_rb_pass),
      .ghist_fix_o   (f3_ghist_fix),
      .tail_o        (f3_tail),
      .rb_fill_data_o(rb_fill_data),
      .cap_data_o    (cap_f3_data)
  );

  // Restart chase. A step needs room for its packet and the request behind it and fetch
  // running (a slot is keyed by address and straddle state, so the chase passes a packet into
  // which an instruction straddles); the restart of a mispredict whose F0 guess is corrected is
  // not chased. The direction predictor's history takes the chased packet's bits (with TAGE
  // too: elm_tage takes the chased packet; its branches have no prediction record).
  localparam bit ChaseEn = 1'b1;

  elm_rb_data_t chase_data;
  logic         chase_ok;

  assign chase_ok = !halt_q && !f3_redir_q && !fetch_stop_i && !bp_busy &&
      (32'(fq_count) + 2 <= FqEntries);

  elm_rb_capture #(
      .Slots  (Cfg.ResumeBufEntries),
      .ChaseEn(ChaseEn)
  ) u_rb_capture (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i.valid),
      .look_pc_i       (pf_pc),
      .look_hit_o      (cap_hit),
      .look_data_o     (cap_data),
      .watch_i         (cap_watch),
      .watch_pc_i      (pf_pc),
      .f3_valid_i      (f3_predict && !f3_fault),
      .f3_pc_i         (f3_meta.pc),
      .f3_sin_i        (straddle_q),
      .f3_data_i       (cap_f3_data),
      .chase_start_i   (br_mispredict && !br_fix),
      .chase_start_pc_i(rs_hit ? rs_pc : br_update_i.target),
      .chase_start_sin_i(rs_hit && rb_hit_data.straddle),
      .chase_br_end_i  (br_end_pc),
      .chase_br_taken_i(br_update_i.taken),
      .chase_stop_i    (kill_all),
      .chase_ok_i      (chase_ok),
      .chase_go_o      (chase_go),
      .chase_data_o    (chase_data),
      .chase_pc_o      (chase_pc)
  );

  // Chased packet: front-end state of this cycle; the history after it
  elm_fe_packet_t chase_pkt;

  always_comb begin
    chase_pkt                  = chase_data.pkt;
    chase_pkt.rb_valid         = 1'b0;
    chase_pkt.rb_nt_valid      = 1'b0;
    chase_pkt.rb_idx           = '0;
    chase_pkt.fe_state.ghist   = dir_chase_hist;
    chase_pkt.fe_state.ras_ptr = ras_ptr;
    chase_pkt.fe_state.ras_top = ras_top;
  end


  // Packet of a resume-buffer hit: front-end state after the restore
  elm_fe_packet_t rb_pkt;

  always_comb begin
    rb_pkt                  = rb_hit_data.pkt;
    rb_pkt.rb_valid         = 1'b0;
    rb_pkt.rb_nt_valid      = 1'b0;
    rb_pkt.rb_idx           = '0;
    rb_pkt.fe_state.ghist   = dir_rb_hist;
    rb_pkt.fe_state.ras_ptr = saved.ras_ptr;
    rb_pkt.fe_state.ras_top = saved.ras_top;
    if (rb_hit_data.taken_is_ret) begin
      rb_pkt.pred_target = saved.ras_top;
    end
  end

  // Speculative history (restored on a flush or mispredict, repaired on an F3 correction,
  // else advanced by a chased packet or the F1 prediction), the lookup history, the F3 carry
  // state and the last resolved indirect target
  elm_fe_spec u_fe_spec (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush_i.valid),
      .mispredict_i        (br_mispredict),
      .ghist_resumed_i     (ghist_resumed),
      .rb_hit_i            (rb_hit),
      .rb_straddle_i       (rb_hit_data.straddle),
      .rb_fault_i          (rb_hit_data.pkt.fault),
      .rb_last_parcel_i    (rb_hit_data.last_parcel),
      .br_fix_i            (br_fix),
      .br_fix_pc_i         (br_fix_pc),
      .ind_resolve_i       (br_update_i.valid && !flush_i.valid &&
                            ((br_update_i.cf == CfJalr) || (br_update_i.cf == CfCallInd))),
      .ind_resolve_target_i(br_update_i.target),
      .chase_i             (chase_go),
      .chase_n_br_i        (chase_data.n_br),
      .chase_t_br_i        (chase_data.taken_is_br),
      .chase_straddle_i    (chase_data.straddle),
      .chase_last_parcel_i (chase_data.last_parcel),
      .f1_predict_i        (f1_predict),
      .f1_fwd_n_i          (f1_fwd_n),
      .f1_fwd_t_br_i       (f1_fwd_t_br),
      .f1_n_i              (f1_n),
      .f1_t_br_i           (f1_t_br),
      .f3_predict_i        (f3_predict),
      .f3_redirect_i       (scan.redirect),
      .f3_redirect_pc_i    (scan.redirect_pc),
      .f3_ghist_fix_i      (f3_ghist_fix),
      .f3_straddle_i       (scan.straddle),
      .f3_fault_i          (scan.pkt.fault),
      .f3_last_parcel_i    (scan.last_parcel),
      .ghist_o             (ghist_q),
      .lookup_ghist_o      (lookup_ghist),
      .straddle_o          (straddle_q),
      .last_parcel_o       (last_parcel_q),
      .halt_o              (halt_q),
      .f3_redir_o          (f3_redir_q),
      .f3_redir_pc_o       (f3_redir_pc_q),
      .ind_target_o        (ind_target_q)
  );

  // Direction predictor. TAGE's own history follows the updates of ghist_q above (see the
  // TAGE chapter).
  elm_fe_dir #(
      .Cfg(Cfg)
  ) u_fe_dir (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .busy_o          (bp_busy),
      .lookup_valid_i  (fire),
      .lookup_pc_i     (fire_pc),
      .lookup_ghist_i  (lookup_ghist),
      .f1_taken_o      (f1_ctr_taken),
      .f1_weak_nt_o    (f1_ctr_weak_nt),
      .f1_ghist_i      (f1_ghist_q),
      .f1_hist_o       (dir_f1_hist),
      .f1_push_i       (f1_valid_q && !kill_fe),
      .kill_i          (kill_fe),
      .rsp_take_i      (rsp_take),
      .f2_meta_dir_i   (f2_meta.ctr_taken),
      .f2_dir_o        (f2_ctr_final),
      .flush_i         (flush_i.valid),
      .mispredict_i    (br_mispredict),
      .br_update_i     (br_update_i),
      .br_end_pc_i     (br_end_pc),
      .rb_hit_i        (rb_hit),
      .rb_data_i       (rb_hit_data),
      .ghist_restored_i(ghist_restored),
      .rb_hist_o       (dir_rb_hist),
      .f3_fix_i        (f3_predict && scan.redirect),
      .f3_meta_i       (f3_meta),
      .f3_scan_i       (scan),
      .chase_i         (chase_go),
      .chase_data_i    (chase_data),
      .ghist_i         (ghist_q),
      .chase_hist_o    (dir_chase_hist),
      .f1_predict_i    (f1_predict),
      .f1_pc_i         (f1_pc_q),
      .f1_n_nt_i       (f1_fwd_n),
      .f1_fwd_t_br_i   (f1_fwd_t_br),
      .f1_n_i          (f1_n),
      .f1_t_br_i       (f1_t_br),
      .ckpt_take_i     (ckpt_take_i),
      .train_valid_i   (gs_train),
      .train_ghist_i   (saved.ghist)
  );


  elm_ras #(
      .Cfg(Cfg)
  ) u_ras (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .top_o              (ras_top),
      .ptr_o              (ras_ptr),
      .op_i               (f3_predict ? scan.ras_op : RasNone),
      .push_addr_i        (scan.ras_push_addr),
      .restore_i          (br_mispredict),
      .restore_ptr_i      (saved.ras_ptr),
      .restore_top_i      (saved.ras_top),
      .restore_op_i       (restore_op),
      .restore_push_addr_i(restore_push_addr)
  );

  elm_resume_buf #(
      .Cfg(Cfg)
  ) u_resume_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_ok_o (rb_alloc_ok),
      .alloc_idx_o(rb_alloc_idx),
      .alloc_i    (rb_alloc || nt_alloc),
      .alloc_tgt_i(nt_alloc),
      .alloc_tgt_pc_i(nt_target),
      .fill_i     ((f3_go && f3_bubble) || f3_tail),
      .fill_idx_i (f3_meta.rb_idx),
      .fill_data_i(rb_fill_data),
      .cap_fill_i (cap_fill),
      .cap_idx_i  (pf_idx),
      .cap_data_i (cap_data),
      .pass_i     (f3_predict && f3_rb_pass),
      .pass_idx_i (f3_meta.rb_idx),
      .fe_kill_i  (f3_redir_q || chase_go),
      .ic_flush_i (ic_flush_o),
      .ckpt_take_i(ckpt_take_i),
      .br_update_i(br_update_i),
      .flush_i    (flush_i),
      .hit_o      (rb_hit),
      .hit_data_o (rb_hit_data),
      .rs_hit_o   (rs_hit),
      .rs_pc_o    (rs_pc)
  );

  // ---------------------------------------------------------------------------------------------
  // Fetch queue and D0 realigner
  // ---------------------------------------------------------------------------------------------
  logic                 fq_push;
  elm_fe_packet_t       fq_push_pkt;
  logic [1:0]           fq_head_valid;
  elm_fe_packet_t [1:0] fq_head_pkt;
  logic [1:0]           fq_pop_cnt;

  assign fq_push     = (br_mispredict && rb_hit) || f3_predict || chase_go;
  assign fq_push_pkt = (br_mispredict && rb_hit) ? rb_pkt : (chase_go ? chase_pkt : f3_pkt);

  elm_fetch_queue #(
      .Cfg(Cfg)
  ) u_fetch_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (kill_all),
      .push_i      (fq_push),
      .push_pkt_i  (fq_push_pkt),
      .head_valid_o(fq_head_valid),
      .head_pkt_o  (fq_head_pkt),
      .pop_cnt_i   (fq_pop_cnt),
      .count_o     (fq_count)
  );

  elm_realign #(
      .Cfg(Cfg)
  ) u_realign (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill_all),
      .head_valid_i(fq_head_valid),
      .head_pkt_i  (fq_head_pkt),
      .pop_cnt_o   (fq_pop_cnt),
      .dec_valid_o (dec_valid_o),
      .dec_instr_o (dec_instr_o),
      .dec_ready_i (dec_ready_i)
  );

  // Upper bits of the boot address beyond the PC width are not used; the saved br_before is
  // used only in the restore; the F3 scan and the F3 bookkeeping entry are used in part.
  logic unused_bits;

  assign unused_bits = ^boot_addr_i[63:PcW] ^ ^saved.br_before ^ ^chase_data ^ ^scan ^ ^f3_meta;

`ifndef SYNTHESIS
  // A prefetch in flight needs no fetch-queue slot.
  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !kill_fe |-> (32'(fq_count) + 32'(inflight_q)) <= (FqEntries + 32'(pf_inflight)))
  else $error("elm_frontend: more packets in flight than fetch-queue room");

  a_req_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ic_req_valid_o |-> ic_req_o.vaddr[3:0] == 4'd0)
  else $error("elm_frontend: request not packet aligned");
`endif

endmodule
