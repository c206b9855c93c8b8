// elm_frontend: fetch and prediction (F0 to F3) and the D0 realigner of the Elmwood core.
// F0 selects the next fetch address (commit flush > execute mispredict > F3 correction > F1
// prediction > sequential), requests one 16-byte packet from the I-cache and indexes the BTB
// and the gshare rows. F1 takes the BTB hits and gshare directions; a predicted-taken
// instruction redirects F0 (one bubble); a taken conditional branch gets a resume-buffer entry
// for its fall-through (the rest of its packet, or the bubble packet when it ends its packet).
// F2 receives the I-cache response (in order). F3 scans
// the packet, updates the global history and the return stack, checks direct targets
// (redirecting F0 on a miss or a wrong target) and writes the fetch queue. D0 presents up to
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
  localparam elm_parcel_idx_t LastParcel = elm_parcel_idx_t'(FetchParcels - 1);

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
  logic [GhistW-1:0]  ghist_chased;   // after a chased packet
  logic               straddle_q;     // the last queued packet ends with a split 32-bit instr
  logic [ParcelW-1:0] last_parcel_q;
  logic               halt_q;         // a faulting packet was queued: fetch waits for a flush
  elm_pc_t            ind_target_q;   // last resolved indirect-jump target
  logic               pf_done;        // the prefetched packet left F3


  // ---------------------------------------------------------------------------------------------
  // F0: next-PC select and request
  // ---------------------------------------------------------------------------------------------
  logic            f1_redirect;
  elm_pc_t         f1_target;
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
  logic [FqCntW-1:0] inflight_q;  // accepted requests not yet through F3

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
      .f1_pc_i       (f1_target),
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
  logic                       btb_train;
  elm_pc_t                    btb_train_pc;
  elm_cf_e                    btb_train_cf;
  elm_pc_t                    btb_train_target;
  elm_f3_scan_t               scan;
  logic                       f3_go;       // F3 packet processed this cycle
  logic                       f3_predict;  // ... as a normal packet

  assign br_end_pc = br_update_i.pc + (br_update_i.is_rvc ? PcW'(0) : PcW'(2));
  assign gs_train  = br_update_i.valid && !flush_i.valid && (br_update_i.cf == CfBranch);

  // BTB training: taken branches and mispredicted jumps at resolution, else F3 corrections.
  always_comb begin
    btb_train        = 1'b0;
    btb_train_pc     = br_end_pc;
    btb_train_cf     = br_update_i.cf;
    btb_train_target = br_update_i.target;
    if (br_update_i.valid && !flush_i.valid && br_update_i.taken &&
        (br_update_i.cf != CfNone) && ((br_update_i.cf == CfBranch) || br_update_i.mispredict))
    begin
      btb_train = 1'b1;
    end else if (f3_predict && scan.train_valid) begin
      btb_train        = 1'b1;
      btb_train_pc     = scan.train_pc;
      btb_train_cf     = scan.train_cf;
      btb_train_target = scan.train_target;
    end
  end

  // Direction predictor of the configuration. gshare: its directions serve F1 and F3. TAGE
  // (gen_tage, below the history): base directions in F1, final directions checked in F3, and
  // the packet's history-ring position in the front-end state's history field.
  logic [FetchParcels-1:0] f1_ctr_final;  // directions of the F1 packet checked in F3
  logic [GhistW-1:0]       tage_f1_hist;  // TAGE: history field of the F1 packet
  logic [GhistW-1:0]       tage_rb_hist;  // TAGE: history field of a resumed packet

  if (Cfg.BranchPredictor == BpGshare) begin : gen_gshare
    elm_gshare #(
        .Cfg(Cfg)
    ) u_gshare (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .init_busy_o   (bp_busy),
        .lookup_valid_i(fire),
        .lookup_pc_i   (fire_pc),
        .lookup_ghist_i(lookup_ghist),
        .ctr_taken_o   (f1_ctr_taken),
        .ctr_weak_nt_o (f1_ctr_weak_nt),
        .train_valid_i (gs_train),
        .train_pc_i    (br_end_pc),
        .train_ghist_i (saved.ghist),
        .train_taken_i (br_update_i.taken)
    );

    assign f1_ctr_final = f1_ctr_taken;
    assign tage_f1_hist = '0;
    assign tage_rb_hist = '0;
  end

  elm_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_valid_i(fire),
      .lookup_pc_i   (fire_pc),
      .hit_o         (btb_hit),
      .offset_o      (btb_offset),
      .cf_o          (btb_cf),
      .target_o      (btb_target),
      .train_valid_i (btb_train),
      .train_pc_i    (btb_train_pc),
      .train_cf_i    (btb_train_cf),
      .train_target_i(btb_train_target)
  );

  // ---------------------------------------------------------------------------------------------
  // F1: prediction of the packet requested in the previous cycle
  // ---------------------------------------------------------------------------------------------
  logic              f1_valid_q;
  elm_pc_t           f1_pc_q;
  elm_fe_kind_e      f1_kind_q;
  logic [GhistW-1:0] f1_ghist_q;
  logic [RbIdxW-1:0] f1_rb_idx_q;   // entry to fill (bubble)
  elm_pc_t           ras_top;
  logic [RasPtrW-1:0] ras_ptr;
  logic              rb_alloc_ok;
  logic [RbIdxW-1:0] rb_alloc_idx;
  logic              rb_alloc;      // fall-through entry of the F1 taken branch
  logic              rb_alloc_bub;  // ... filled by the bubble packet (branch in parcel 7)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      f1_pc_q     <= fire_pc;
      f1_kind_q   <= fire_pf ? KindTarget :
                     fire_bubble ? (rb_alloc_bub ? KindBubble : KindDrop) :
                     (fire_drop ? KindDrop : KindPredict);
      f1_ghist_q  <= lookup_ghist;
      f1_rb_idx_q <= fire_pf ? pf_idx : rb_alloc_idx;
    end
  end

  // Prediction select: the taken BTB hit with the lowest end parcel, and the packet's history
  // contribution (BTB-known conditional branches up to the taken instruction; F3 finds the
  // branches without a BTB entry, corrects the history and trains the BTB).
  logic                    f1_taken;
  elm_parcel_idx_t         f1_end;
  elm_cf_e                 f1_cf;
  logic [FetchParcels-1:0] f1_br_mask;
  logic [NbrW-1:0]         f1_n_nt;   // all of them: the packet predicted not taken
  logic [NbrW-1:0]         f1_n;      // up to and including the taken instruction
  logic                    f1_t_br;   // the taken instruction is a conditional branch

  elm_f1_predict #(
      .Cfg(Cfg)
  ) u_f1_predict (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .first_i     (f1_pc_q[3:1]),
      .btb_hit_i   (btb_hit),
      .btb_offset_i(btb_offset),
      .btb_cf_i    (btb_cf),
      .btb_target_i(btb_target),
      .ctr_taken_i (f1_ctr_taken),
      .ras_top_i   (ras_top),
      .taken_o     (f1_taken),
      .end_o       (f1_end),
      .cf_o        (f1_cf),
      .target_o    (f1_target),
      .br_mask_o   (f1_br_mask),
      .n_nt_o      (f1_n_nt),
      .n_o         (f1_n),
      .t_br_o      (f1_t_br)
  );

  logic f1_predict;

  assign f1_predict = f1_valid_q && !kill_fe && (f1_kind_q == KindPredict);

  // Lookup history of the request of this cycle. The packet in F1 is included: a request
  // accepted next to an F1 taken prediction is the bubble, whose directions are not used, so
  // only the not-taken count is forwarded (BTB hits only, no gshare direction in the path).
  always_comb begin
    if (flush_i.valid) begin
      lookup_ghist = '0;
    end else if (br_mispredict) begin
      lookup_ghist = ghist_resumed;
    end else if (chase_go) begin
      lookup_ghist = ghist_chased;
    end else if (f1_predict) begin
      lookup_ghist = ghist_q << f1_n_nt;
    end else begin
      lookup_ghist = ghist_q;
    end
  end
  assign f1_redirect = f1_predict && f1_taken;
  // A resume-buffer entry for a taken conditional branch: its fall-through is the rest of its
  // own packet (filled in F3 from the branch's packet) or, for a branch in the last parcel,
  // the next packet (filled by the bubble request, which must be accepted in this cycle).
  assign rb_alloc     = f1_redirect && (f1_cf == CfBranch) && rb_alloc_ok &&
      ((f1_end != LastParcel) || fire_bubble);
  assign rb_alloc_bub = rb_alloc && (f1_end == LastParcel);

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
  elm_fe_meta_t f1_meta;
  elm_fe_meta_t f2_meta;
  logic         f2_meta_valid;
  logic         rsp_take;

  always_comb begin
    f1_meta             = '0;
    f1_meta.pc          = f1_pc_q;
    f1_meta.kind        = f1_kind_q;
    f1_meta.ghist       = (Cfg.BranchPredictor == BpTage) ? tage_f1_hist : f1_ghist_q;
    f1_meta.ctr_taken   = f1_ctr_final;
    f1_meta.btb_br      = f1_br_mask;
    f1_meta.pred_taken  = f1_redirect;
    f1_meta.pred_end    = f1_end;
    f1_meta.pred_target = f1_target;
    f1_meta.rb_nt_end   = nt_end;
    if ((f1_kind_q == KindBubble) || (f1_kind_q == KindTarget)) begin
      f1_meta.rb_valid = 1'b1;
      f1_meta.rb_idx   = f1_rb_idx_q;
    end else begin
      f1_meta.rb_valid = rb_alloc || nt_alloc;
      f1_meta.rb_nt    = nt_alloc;
      f1_meta.rb_idx   = rb_alloc_idx;
    end
  end

  assign rsp_take = ic_rsp_valid_i && !ic_flush_o;

  // The bookkeeping FIFO never fills: it has one entry per packet of fetch-queue room.
  logic                               inflight_ready;
  logic [$clog2(FqEntries+1)-1:0]     inflight_count;

  elm_fifo #(
      .T          (elm_fe_meta_t),
      .Depth      (FqEntries),
      .FallThrough(1'b0)
  ) u_inflight_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_fe),
      .in_valid_i (f1_valid_q && !kill_fe),
      .in_ready_o (inflight_ready),
      .in_data_i  (f1_meta),
      .out_valid_o(f2_meta_valid),
      .out_ready_i(rsp_take),
      .out_data_o (f2_meta),
      .count_o    (inflight_count)
  );

  // ---------------------------------------------------------------------------------------------
  // F2 -> F3 register
  // ---------------------------------------------------------------------------------------------
  logic         f3_valid_q;
  elm_ic_rsp_t  f3_rsp_q;
  elm_fe_meta_t f3_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q <= 1'b0;
    end else begin
      f3_valid_q <= rsp_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      f3_rsp_q  <= ic_rsp_i;
      f3_meta_q <= f2_meta;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // F3: scan, history and return-stack update, direct-target check, fetch-queue write
  // ---------------------------------------------------------------------------------------------
  logic f3_bubble;

  assign f3_go      = f3_valid_q && !kill_fe;
  assign pf_done    = f3_go && (f3_meta_q.kind == KindTarget);
  assign f3_bubble  = (f3_meta_q.kind == KindBubble) || (f3_meta_q.kind == KindTarget);
  assign f3_predict = f3_go && (f3_meta_q.kind == KindPredict) && !halt_q;

  elm_predecode_f3 u_predecode_f3 (
      .bubble_i     (f3_bubble),
      .pc_i         ((f3_meta_q.kind == KindBubble) ? {f3_meta_q.pc[PcW-1:4], 4'b0000} :
                     f3_meta_q.pc),
      .parcel_i     (f3_rsp_q.data),
      .pdc_i        (f3_rsp_q.pdc),
      .fault_i      (f3_rsp_q.fault),
      .cause_i      (f3_rsp_q.cause),
      .straddle_i   (straddle_q && !f3_bubble),
      .last_parcel_i(last_parcel_q),
      .pred_taken_i (f3_meta_q.pred_taken),
      .pred_end_i   (f3_meta_q.pred_end),
      .pred_target_i(f3_meta_q.pred_target),
      .ctr_taken_i  (f3_meta_q.ctr_taken),
      .btb_br_i     (f3_meta_q.btb_br),
      .ras_top_i    (ras_top),
      .ind_target_i (ind_target_q),
      .scan_o       (scan)
  );

  elm_fe_packet_t f3_pkt;
  logic           f3_rb_keep;  // the taken branch keeps its resume-buffer entry
  logic           f3_nt_keep;  // ... the not-taken branch (it is where F1 saw it)

  assign f3_rb_keep = f3_meta_q.rb_valid && !f3_meta_q.rb_nt && !scan.redirect;
  assign f3_nt_keep = f3_meta_q.rb_valid && f3_meta_q.rb_nt && !scan.redirect &&
      scan.br_found[f3_meta_q.rb_nt_end];

  always_comb begin
    f3_pkt                  = scan.pkt;
    f3_pkt.rb_valid         = f3_rb_keep;
    f3_pkt.rb_nt_valid      = f3_nt_keep;
    f3_pkt.rb_nt_end        = f3_meta_q.rb_nt_end;
    f3_pkt.rb_idx           = f3_meta_q.rb_idx;
    f3_pkt.fe_state.ghist   = f3_meta_q.ghist;
    f3_pkt.fe_state.ras_ptr = ras_ptr;
    f3_pkt.fe_state.ras_top = ras_top;
  end

  // History after the F3 packet (taken on an F3 correction)
  logic [GhistW-1:0] f3_ghist_fix;

  assign f3_ghist_fix = (f3_meta_q.ghist << scan.n_br) | GhistW'(scan.taken_is_br);

  // Fall-through of a predicted-taken conditional branch before the last parcel: the rest of
  // its own packet, from the parcel after the branch, scanned with the packet's gshare
  // directions (a conditional branch in it may be predicted taken) and no F1 prediction.
  elm_f3_scan_t    tail_scan;
  elm_parcel_idx_t tail_first;
  logic            f3_tail;  // the F3 packet fills its taken branch's entry with its tail

  assign tail_first = f3_meta_q.pred_end + elm_parcel_idx_t'(1);
  assign f3_tail    = f3_go && (f3_meta_q.kind == KindPredict) && f3_meta_q.rb_valid &&
      !f3_meta_q.rb_nt && (f3_meta_q.pred_end != LastParcel);

  elm_predecode_f3 u_predecode_tail (
      .bubble_i     (1'b0),
      .pc_i         ({f3_meta_q.pc[PcW-1:4], tail_first, 1'b0}),
      .parcel_i     (f3_rsp_q.data),
      .pdc_i        (f3_rsp_q.pdc),
      .fault_i      (f3_rsp_q.fault),
      .cause_i      (f3_rsp_q.cause),
      .straddle_i   (1'b0),
      .last_parcel_i(last_parcel_q),
      .pred_taken_i (1'b0),
      .pred_end_i   ('0),
      .pred_target_i('0),
      .ctr_taken_i  (f3_meta_q.ctr_taken),
      .btb_br_i     (f3_meta_q.btb_br & ~elm_fe_below(tail_first)),
      .ras_top_i    (ras_top),
      .ind_target_i (ind_target_q),
      .scan_o       (tail_scan)
  );

  // Resume-buffer content: a bubble or target packet, or the tail of the F3 packet. The RVC
  // expansion is the same for both scans of one packet: the main scan's is taken.
  elm_f3_scan_t rb_src;
  elm_rb_data_t rb_fill_data;

  assign rb_src = f3_tail ? tail_scan : scan;

  always_comb begin
    rb_fill_data               = '0;
    rb_fill_data.pkt           = rb_src.pkt;
    rb_fill_data.pkt.exp       = scan.pkt.exp;
    rb_fill_data.taken_is_ret  = rb_src.taken_is_ret;
    rb_fill_data.next_pc       = rb_src.next_pc;
    rb_fill_data.n_br          = rb_src.n_br;
    rb_fill_data.taken_is_br   = rb_src.taken_is_br;
    rb_fill_data.ras_op        = rb_src.ras_op;
    rb_fill_data.ras_push_addr = rb_src.ras_push_addr;
    rb_fill_data.straddle      = rb_src.straddle;
    rb_fill_data.last_parcel   = rb_src.last_parcel;
  end

  // Capture of target packets from the fetch stream: the main scan of a normally predicted
  // packet that starts at its fetch address (no straddle in) and has no fetch fault.
  elm_rb_data_t cap_f3_data;

  always_comb begin
    cap_f3_data               = '0;
    cap_f3_data.pkt           = scan.pkt;
    cap_f3_data.taken_is_ret  = scan.taken_is_ret;
    cap_f3_data.next_pc       = scan.next_pc;
    cap_f3_data.n_br          = scan.n_br;
    cap_f3_data.taken_is_br   = scan.taken_is_br;
    cap_f3_data.ras_op        = scan.ras_op;
    cap_f3_data.ras_push_addr = scan.ras_push_addr;
    cap_f3_data.straddle      = scan.straddle;
    cap_f3_data.last_parcel   = scan.last_parcel;
  end

  // Restart chase (gshare only: the TAGE history is not told of a chased packet). A step needs
  // room for its packet and the request behind it, no instruction straddling in and fetch
  // running; the restart of a mispredict whose F0 guess is corrected is not chased.
  localparam bit ChaseEn = (Cfg.BranchPredictor == BpGshare);

  elm_rb_data_t chase_data;
  logic         chase_ok;

  assign chase_ok = !straddle_q && !halt_q && !f3_redir_q && !fetch_stop_i && !bp_busy &&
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
      .f3_valid_i      (f3_predict && !straddle_q && !f3_rsp_q.fault),
      .f3_pc_i         (f3_meta_q.pc),
      .f3_data_i       (cap_f3_data),
      .chase_start_i   (br_mispredict && !br_fix),
      .chase_start_pc_i(rs_hit ? rs_pc : br_update_i.target),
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
    chase_pkt.fe_state.ghist   = ghist_q;
    chase_pkt.fe_state.ras_ptr = ras_ptr;
    chase_pkt.fe_state.ras_top = ras_top;
  end

  assign ghist_chased = (ghist_q << chase_data.n_br) | GhistW'(chase_data.taken_is_br);

  // Packet of a resume-buffer hit: front-end state after the restore
  elm_fe_packet_t rb_pkt;

  always_comb begin
    rb_pkt                  = rb_hit_data.pkt;
    rb_pkt.rb_valid         = 1'b0;
    rb_pkt.rb_nt_valid      = 1'b0;
    rb_pkt.rb_idx           = '0;
    rb_pkt.fe_state.ghist   = (Cfg.BranchPredictor == BpTage) ? tage_rb_hist : ghist_restored;
    rb_pkt.fe_state.ras_ptr = saved.ras_ptr;
    rb_pkt.fe_state.ras_top = saved.ras_top;
    if (rb_hit_data.taken_is_ret) begin
      rb_pkt.pred_target = saved.ras_top;
    end
  end

  // Speculative history: restored on a flush or mispredict, repaired on an F3 correction (the
  // younger packets are dropped), else advanced by the F1 prediction.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghist_q <= '0;
    end else if (flush_i.valid) begin
      ghist_q <= '0;
    end else if (br_mispredict) begin
      ghist_q <= ghist_resumed;
    end else if (f3_predict && scan.redirect) begin
      ghist_q <= f3_ghist_fix;
    end else if (chase_go) begin
      ghist_q <= ghist_chased;
    end else if (f1_predict) begin
      ghist_q <= (ghist_q << f1_n) | GhistW'(f1_t_br);
    end
  end

  // TAGE: its own history follows the updates of ghist_q above (see the TAGE chapter).
  if (Cfg.BranchPredictor == BpTage) begin : gen_tage
    logic [FetchParcels-1:0] tage_weak_nt;  // final direction weakly not taken (not used)

    elm_tage #(
        .Cfg(Cfg)
    ) u_tage (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .busy_o        (bp_busy),
        .lookup_valid_i(fire),
        .lookup_pc_i   (fire_pc),
        .base_taken_o  (f1_ctr_taken),
        .base_weak_nt_o(f1_ctr_weak_nt),
        .pred_taken_o  (f1_ctr_final),
        .pred_weak_nt_o(tage_weak_nt),
        .f1_pos_o      (tage_f1_hist),
        .flush_i       (flush_i.valid),
        .mispredict_i  (br_mispredict),
        .br_update_i   (br_update_i),
        .br_end_pc_i   (br_end_pc),
        .rb_hit_i      (rb_hit),
        .rb_pc_i       (rb_hit_data.pkt.pc),
        .rb_n_br_i     (rb_hit_data.n_br),
        .rb_t_br_i     (rb_hit_data.taken_is_br),
        .restored_pos_o(tage_rb_hist),
        .f3_fix_i      (f3_predict && scan.redirect),
        .f3_pos_i      (f3_meta_q.ghist),
        .f3_pc_i       (f3_meta_q.pc),
        .f3_n_br_i     (scan.n_br),
        .f3_t_br_i     (scan.taken_is_br),
        .f3_btb_br_i   (f3_meta_q.btb_br),
        .f3_pred_taken_i(f3_meta_q.pred_taken),
        .f3_pred_end_i (f3_meta_q.pred_end),
        .f1_predict_i  (f1_predict),
        .f1_pc_i       (f1_pc_q),
        .f1_n_nt_i     (f1_n_nt),
        .f1_n_i        (f1_n),
        .f1_t_br_i     (f1_t_br),
        .ckpt_take_i   (ckpt_take_i),
        .train_valid_i (gs_train),
        .train_pc_i    (br_end_pc),
        .train_taken_i (br_update_i.taken)
    );

    // TAGE trains with its own checkpoint copy of the history, not the saved history field.
    logic unused_saved;

    assign unused_saved = ^saved.ghist ^ ^tage_weak_nt;
  end

  // F3 state registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      straddle_q    <= 1'b0;
      halt_q        <= 1'b0;
      f3_redir_q    <= 1'b0;
    end else begin
      f3_redir_q <= (f3_predict && scan.redirect) || br_fix;
      if (flush_i.valid) begin
        straddle_q <= 1'b0;
        halt_q     <= 1'b0;
      end else if (br_mispredict) begin
        straddle_q <= rb_hit && rb_hit_data.straddle;
        halt_q     <= rb_hit && rb_hit_data.pkt.fault;
      end else if (chase_go) begin
        straddle_q <= chase_data.straddle;
      end else if (f3_predict) begin
        straddle_q <= scan.straddle;
        halt_q     <= scan.pkt.fault;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (br_fix) begin
      f3_redir_pc_q <= br_fix_pc;
    end else if (f3_predict && scan.redirect) begin
      f3_redir_pc_q <= scan.redirect_pc;
    end
    if (br_mispredict && rb_hit) begin
      last_parcel_q <= rb_hit_data.last_parcel;
    end else if (chase_go) begin
      last_parcel_q <= chase_data.last_parcel;
    end else if (f3_predict) begin
      last_parcel_q <= scan.last_parcel;
    end
  end

  // In-flight count: +1 per accepted request, -1 per packet through F3 (any kind)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (kill_fe) begin
      inflight_q <= FqCntW'(fire);
    end else begin
      inflight_q <= inflight_q + FqCntW'(fire) - FqCntW'(f3_go);
    end
  end

  // Target of the last indirect jump or call resolved: the F3 prediction of an indirect jump
  // that has no BTB entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ind_target_q <= '0;
    end else if (br_update_i.valid && !flush_i.valid &&
                 ((br_update_i.cf == CfJalr) || (br_update_i.cf == CfCallInd))) begin
      ind_target_q <= br_update_i.target;
    end
  end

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
      .fill_idx_i (f3_meta_q.rb_idx),
      .fill_data_i(rb_fill_data),
      .cap_fill_i (cap_fill),
      .cap_idx_i  (pf_idx),
      .cap_data_i (cap_data),
      .pass_i     (f3_predict && (f3_rb_keep || f3_nt_keep)),
      .pass_idx_i (f3_meta_q.rb_idx),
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

  // Upper bits of the boot address beyond the PC width are not used; the response address is
  // only checked by an assertion; the bookkeeping FIFO status is implied by the room check.
  // Of the tail scan only the resume-buffer fields are used; the saved br_before only in the
  // restore.
  logic unused_bits;

  assign unused_bits = ^boot_addr_i[63:PcW] ^ ^f3_rsp_q.vaddr ^ inflight_ready ^
      ^inflight_count ^ ^tail_scan ^ ^rb_src ^ ^saved.br_before ^ ^chase_data;

`ifndef SYNTHESIS
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_take |-> f2_meta_valid)
  else $error("elm_frontend: I-cache response without an outstanding request");

  a_rsp_vaddr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_take |-> ic_rsp_i.vaddr[PcW-1:4] == f2_meta.pc[PcW-1:4])
  else $error("elm_frontend: I-cache response out of request order");

  // A prefetch in flight needs no fetch-queue slot.
  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !kill_fe |-> (32'(fq_count) + 32'(inflight_q)) <= (FqEntries + 32'(pf_inflight)))
  else $error("elm_frontend: more packets in flight than fetch-queue room");

  a_inflight_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(inflight_q) <= FqEntries)
  else $error("elm_frontend: more requests in flight than bookkeeping entries");

  a_req_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ic_req_valid_o |-> ic_req_o.vaddr[3:0] == 4'd0)
  else $error("elm_frontend: request not packet aligned");
`endif

endmodule
