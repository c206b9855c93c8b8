// tb_elm_lsu: unit testbench of elm_lsu. It plays the rest of the core around the unit: a
// random program of loads and stores (every size, misaligned, crossing rows, a line and a
// page, repeated PCs so that store sets train) dispatched in order, address and store-data
// parts issued in random order (loads run ahead of older stores and are caught by the
// ordering check), completions and write-backs collected, retirement in order with a flush
// and re-dispatch for every refetch report, and a D-cache model (tb_elm_lsu_dcache) with
// random nacks and store back-pressure. Expected values come from tb_elm_lsu_model (program
// order semantics): every retired load's value, and after the store buffer drains the D-cache
// image over the window. Checks also that no exception is raised and that the run ends.
// Plusargs add traffic to the same program: +lsu_miss (D-cache misses, refill beats after a
// random latency, evictions), +lsu_snoop (another agent writes lines of a shared window that
// this hart only loads, with snoop invalidations; read-read coherence by tb_elm_lsu_coh),
// +lsu_dev (device-region loads and stores, checked against the device's access log: same
// accesses in program order, none speculative, each with the store buffer empty) and
// +lsu_amo (LR, SC and AMOs issued at the ROB head, younger uops refetched after SC and AMOs,
// ordinary loads and stores to the same words) and +lsu_br (branch resolutions with random
// mispredicts that kill the ops after a virtual branch, issue included, and dispatch them
// again; a completion is accepted as by the ROB), +lsu_mb (the D-cache model's merge buffer:
// stores stay pending, loads to their rows are nacked). Prints counts of each kind of event.
module tb_elm_lsu #(
    parameter int unsigned CfgSel = 0,
    parameter int unsigned NumOps = 1500
);
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_lsu_pkg::*;

  localparam elm_cfg_t Cfg = (CfgSel == 0) ? ElmCfgApplication : ElmCfgManagement;
  localparam int unsigned NP = Cfg.NumAddrPipes;
  localparam int unsigned W = Cfg.DecodeWidth;
  localparam int unsigned CW = Cfg.CommitWidth;
  localparam longint unsigned Base = 64'h8000_0FC0;  // window crosses the page at +0x40
  localparam int unsigned Window = 128;
  localparam int unsigned MaxInflight = (Cfg.RobEntries > 52) ? 48 : Cfg.RobEntries - 4;
  localparam int unsigned PcCount = 24;
  localparam longint unsigned SnoopBase = 64'h8000_2000;  // shared window: two lines
  localparam int unsigned SnoopLines = 2;
  localparam longint unsigned DevBase = 64'h1000_0000;  // device window (PMA device region)
  localparam longint unsigned AmoBase = 64'h8000_3000;  // LR, SC, AMO words

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Unit and D-cache model
  // ---------------------------------------------------------------------------------------------
  elm_uop_t [W-1:0] dis_uop;
  logic [W-1:0] dis_valid;
  elm_ldq_idx_t ldq_tail;
  logic [LdqIdxW:0] ldq_free;
  elm_stq_idx_t stq_tail;
  logic [StqIdxW:0] stq_free;
  elm_mem_issue_t [NP-1:0] mem_issue;
  elm_std_issue_t std_issue;
  logic [NP-1:0] mem_block;
  /* verilator lint_off UNUSEDSIGNAL */
  elm_ssp_iq_pred_t [W-1:0] ssp_iq_pred;  // issue-queue wait: issue here is in random order
  /* verilator lint_on UNUSEDSIGNAL */
  elm_wakeup_t [NP-1:0] ld_wakeup;
  elm_wakeup_t [NP-1:0] ld_cancel;
  elm_wb_t [NP-1:0] ld_wb;
  elm_complete_t [NP:0] complete;
  elm_csr_ctrl_t csr_ctrl;
  elm_dc_ld_req_t [NP-1:0] dc_ld_req;
  elm_dc_ld_tag_t [NP-1:0] dc_ld_tag;
  elm_dc_ld_rsp_t [NP-1:0] dc_ld_rsp;
  logic dc_st_valid;
  elm_dc_st_req_t dc_st_req;
  logic dc_st_ready;
  logic dc_st_idle;
  logic dev_req_valid;
  elm_biu_req_t dev_req;
  logic dev_req_ready;
  elm_biu_rsp_t dev_rsp;
  logic dca_req_valid;
  elm_dca_req_t dca_req;
  logic dca_req_ready;
  elm_dca_rsp_t dca_rsp;
  elm_dc_refill_t dc_refill;
  logic snoop_valid;
  logic [PaddrW-1:LineOffW] snoop_line;
  logic dca_resv_clear;
  elm_retire_t [CW-1:0] retire;
  elm_rob_idx_t rob_head;
  logic sb_empty;
  logic dev_ld_pending;
  elm_flush_t flush;
  elm_br_update_t br_update;
  logic dtlb_miss_valid;
  elm_tlb_miss_t dtlb_miss;
  logic dtlb_miss_ready;
  elm_tlb_fill_t dtlb_fill;
  /* verilator lint_off UNUSEDSIGNAL */
  elm_err_event_t dtlb_err;  // parity errors of the DTLB: none are injected here
  /* verilator lint_on UNUSEDSIGNAL */

  // Prefetcher stand-in: next-page lookups at random into idle DTLB slots (pages of the
  // test's windows and the device page, whose answer must not be ok); every answer is checked
  // against the M-mode identity map of tb_elm_lsu_mmu.
  logic                        pfx_valid;
  logic [63:0]                 pfx_vaddr;
  logic                        pfx_ready;
  logic                        pfx_rsp_valid;
  logic                        pfx_rsp_ok;
  logic [PaddrW-PageOffW-1:0]  pfx_rsp_page;
  logic                        pfx_wait_q;
  logic [63:0]                 pfx_vaddr_q;
  int unsigned                 pfx_ok_n = 0;
  int unsigned                 pfx_lookups = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfx_valid  <= 1'b0;
      pfx_vaddr  <= '0;
      pfx_wait_q <= 1'b0;
    end else begin
      pfx_wait_q <= pfx_valid && pfx_ready;
      if (pfx_valid && pfx_ready) begin
        pfx_vaddr_q <= pfx_vaddr;
      end
      if (!pfx_valid || pfx_ready) begin
        pfx_valid <= ($urandom_range(3) == 0);
        case ($urandom_range(
            3
        ))
          0: pfx_vaddr <= DevBase & ~64'hFFF;
          1: pfx_vaddr <= SnoopBase & ~64'hFFF;
          2: pfx_vaddr <= AmoBase & ~64'hFFF;
          default: pfx_vaddr <= (Base & ~64'hFFF) + 64'h1000;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && pfx_rsp_valid) begin
      if (!pfx_wait_q) begin
        $display("ERROR tb_elm_lsu: prefetch translation answer without a lookup");
        $fatal(1);
      end
      pfx_lookups++;
      if (pfx_rsp_ok) begin
        pfx_ok_n++;
        if (pfx_rsp_page != pfx_vaddr_q[PaddrW-1:PageOffW] ||
            pfx_vaddr_q[PaddrW-1:PageOffW] == DevBase[PaddrW-1:PageOffW]) begin
          $display("ERROR tb_elm_lsu: prefetch translation of %h answered ok with page %h",
                   pfx_vaddr_q, pfx_rsp_page);
          $fatal(1);
        end
      end
    end
  end

  final $display("INFO tb_elm_lsu: prefetch lookups %0d, ok %0d", pfx_lookups, pfx_ok_n);

  elm_lsu #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .dis_uop_i        (dis_uop),
      .dis_valid_i      (dis_valid),
      .ldq_tail_o       (ldq_tail),
      .ldq_free_o       (ldq_free),
      .stq_tail_o       (stq_tail),
      .stq_free_o       (stq_free),
      .mem_issue_i      (mem_issue),
      .std_issue_i      (std_issue),
      .mem_block_o      (mem_block),
      .ssp_iq_pred_o    (ssp_iq_pred),
      .ld_wakeup_o      (ld_wakeup),
      .ld_cancel_o      (ld_cancel),
      .ld_wb_o          (ld_wb),
      .complete_o       (complete),
      .csr_ctrl_i       (csr_ctrl),
      .tlb_flush_i      (1'b0),
      .tlb_sfence_i     ('0),
      .dtlb_miss_valid_o(dtlb_miss_valid),
      .dtlb_miss_o      (dtlb_miss),
      .dtlb_miss_ready_i(dtlb_miss_ready),
      .dtlb_fill_i      (dtlb_fill),
      .dtlb_err_o       (dtlb_err),
      .dtlb_inj_i       ('0),
      .dtlb_inj_done_o  (),
      .dc_ld_req_o      (dc_ld_req),
      .dc_ld_tag_o      (dc_ld_tag),
      .dc_ld_rsp_i      (dc_ld_rsp),
      .dc_refill_i      (dc_refill),
      .dc_ld_vpage_o    (),
      .pf_xlat_valid_i  (pfx_valid),
      .pf_xlat_vaddr_i  (pfx_vaddr),
      .pf_xlat_ready_o  (pfx_ready),
      .pf_xlat_rsp_valid_o(pfx_rsp_valid),
      .pf_xlat_rsp_ok_o (pfx_rsp_ok),
      .pf_xlat_rsp_page_o(pfx_rsp_page),
      .pf_xlat_flush_o  (),
      .dc_st_valid_o    (dc_st_valid),
      .dc_st_req_o      (dc_st_req),
      .dc_st_ready_i    (dc_st_ready),
      .dc_st_idle_i     (dc_st_idle),
      .snoop_inv_valid_i(snoop_valid),
      .dca_ext_wr_i     (1'b0),
      .snoop_inv_line_i (snoop_line),
      .dev_req_valid_o  (dev_req_valid),
      .dev_req_o        (dev_req),
      .dev_req_ready_i  (dev_req_ready),
      .dev_rsp_i        (dev_rsp),
      .dca_req_valid_o  (dca_req_valid),
      .dca_req_o        (dca_req),
      .dca_req_ready_i  (dca_req_ready),
      .dca_rsp_i        (dca_rsp),
      .dca_resv_clear_o (dca_resv_clear),
      .retire_i         (retire),
      .rob_head_i       (rob_head),
      .sb_empty_o       (sb_empty),
      .dev_ld_pending_o (dev_ld_pending),
      .trig_cfg_i       ('0),  // no trigger armed
      .trig_rec_o       (),
      .br_update_i      (br_update),
      .flush_i          (flush)
  );

  tb_elm_lsu_mmu #(
      .Cfg(Cfg)
  ) u_mmu (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .miss_valid_i(dtlb_miss_valid),
      .miss_i      (dtlb_miss),
      .miss_ready_o(dtlb_miss_ready),
      .fill_o      (dtlb_fill)
  );

  tb_elm_lsu_dcache #(
      .NP        (NP),
      .NumMshr   (Cfg.DcacheMshrs),
      .SnoopBase (SnoopBase),
      .SnoopLines(SnoopLines)
  ) u_dcache (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tag_i        (dc_ld_tag),
      .rsp_o        (dc_ld_rsp),
      .refill_o     (dc_refill),
      .st_valid_i   (dc_st_valid),
      .st_req_i     (dc_st_req),
      .st_ready_o   (dc_st_ready),
      .st_idle_o    (dc_st_idle),
      .snoop_valid_o(snoop_valid),
      .snoop_line_o (snoop_line),
      .dca_valid_i  (dca_req_valid),
      .dca_req_i    (dca_req),
      .dca_ready_o  (dca_req_ready),
      .dca_rsp_o    (dca_rsp),
      .resv_clear_i (dca_resv_clear)
  );

  tb_elm_lsu_dev u_dev (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(dev_req_valid),
      .req_i      (dev_req),
      .req_ready_o(dev_req_ready),
      .rsp_o      (dev_rsp)
  );

  always_comb begin
    csr_ctrl = '0;
    csr_ctrl.priv = PrivM;
  end

  // ---------------------------------------------------------------------------------------------
  // Program and the state of each operation
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit              is_store;
    bit              is_amo;       // LR, SC or AMO (amo_op); is_store is 0
    logic [4:0]      amo_op;
    bit              is_dev;       // device region
    int unsigned     size;
    bit              is_unsigned;
    longint unsigned addr;
    longint unsigned data;
    int unsigned     pc_slot;
  } op_t;

  op_t prog[NumOps];
  // In-flight state, by program index
  bit dispatched[NumOps];
  bit addr_issued[NumOps];
  bit data_issued[NumOps];
  bit completed[NumOps];
  bit refetch[NumOps];
  bit got_wb[NumOps];
  longint unsigned wb_val[NumOps];
  int unsigned disp_cycle[NumOps];
  elm_rob_idx_t rob_of[NumOps];
  elm_stq_idx_t stq_of[NumOps];
  elm_ldq_idx_t ldq_of[NumOps];
  elm_preg_t pdst_of[NumOps];
  int unsigned by_pdst[int unsigned];
  int unsigned by_rob[int unsigned];

  tb_elm_lsu_model model;
  tb_elm_lsu_coh coh;
  bit miss_mode;
  bit snoop_mode;
  bit dev_mode;
  bit amo_mode;
  bit flush_next;  // flush after a retired SC or AMO (decode's flush_after)
  int unsigned n_dev;
  int unsigned n_amo;
  int unsigned n_sc_fail;
  int unsigned n_shared;
  int unsigned head;  // oldest not retired
  int unsigned next;  // next to dispatch
  int unsigned cycle;
  int unsigned errors;
  int unsigned n_refetch;
  int unsigned n_split;
  int unsigned n_wait_addr;
  // Branch resolution (+lsu_br): a virtual branch before an op holds a checkpoint and an ROB
  // entry until it resolves, at random and out of order; a mispredict kills every op after
  // the branch, which are dispatched again (the program does not change).
  bit br_mode;
  bit ck_live[Cfg.Checkpoints];
  int unsigned ck_pos[Cfg.Checkpoints];  // first op after the branch
  elm_rob_idx_t ck_rob[Cfg.Checkpoints];
  elm_br_mask_t mask_of[NumOps];  // unresolved checkpoints of each op
  int unsigned n_br_ok;
  int unsigned n_br_kill;
  int unsigned n_m0_kill;  // address parts issued in the cycle of their kill
  int unsigned n_cpl_killed;  // completions presented for ops killed in that cycle
  int unsigned n_kept_fwd;  // loads that took bytes from a drained store kept by the queue
  int unsigned killed_at[int unsigned];  // ROB index -> cycle of its op's last kill
  elm_rob_idx_t rob_next;
  logic [NP-1:0][2:0] block_hist;

  // ROB entries from a to b (b not included), in allocation order.
  function automatic int unsigned rob_span(elm_rob_idx_t a, elm_rob_idx_t b);
    return ((a[RobIdxW] != b[RobIdxW]) ? Cfg.RobEntries : 0) + int'(b[RobIdxW-1:0]) -
        int'(a[RobIdxW-1:0]);
  endfunction

  // The ROB head: the oldest unresolved branch if it is older than the oldest op.
  function automatic elm_rob_idx_t rob_oldest();
    automatic int unsigned best = NumOps;
    automatic elm_rob_idx_t r = (head < next) ? rob_of[head] : rob_next;
    for (int unsigned c = 0; c < Cfg.Checkpoints; c++) begin
      if (ck_live[c] && ck_pos[c] <= head && ck_pos[c] < best) begin
        best = ck_pos[c];
        r = ck_rob[c];
      end
    end
    return r;
  endfunction

  function automatic elm_rob_idx_t rob_inc(elm_rob_idx_t r);
    if (r[RobIdxW-1:0] == RobIdxW'(Cfg.RobEntries - 1)) return {!r[RobIdxW], RobIdxW'(0)};
    return r + 1'b1;
  endfunction

  function automatic elm_ldq_idx_t ldq_add(elm_ldq_idx_t p, int unsigned k);
    int unsigned s;
    s = int'(p[LdqIdxW-1:0]) + k;
    if (s >= Cfg.LdqEntries) return {!p[LdqIdxW], LdqIdxW'(s - Cfg.LdqEntries)};
    return {p[LdqIdxW], LdqIdxW'(s)};
  endfunction

  function automatic elm_stq_idx_t stq_add(elm_stq_idx_t p, int unsigned k);
    int unsigned s;
    s = int'(p[StqIdxW-1:0]) + k;
    if (s >= Cfg.StqEntries) return {!p[StqIdxW], StqIdxW'(s - Cfg.StqEntries)};
    return {p[StqIdxW], StqIdxW'(s)};
  endfunction

  task automatic gen_program();
    for (int i = 0; i < NumOps; i++) begin
      prog[i].is_store = ($urandom_range(99) < 45);
      prog[i].size = $urandom_range(3);
      prog[i].is_unsigned = 1'($urandom_range(1));
      // Mostly around the row, line and page boundaries of the window; sometimes aligned.
      if ($urandom_range(3) == 0) begin
        prog[i].addr = Base + longint'($urandom_range(Window / 8 - 1) * 8);
      end else begin
        prog[i].addr = Base + longint'($urandom_range(Window - 8));
      end
      prog[i].data = {$urandom, $urandom};
      prog[i].pc_slot = $urandom_range(PcCount - 1);
      prog[i].is_amo = 0;
      prog[i].amo_op = '0;
      prog[i].is_dev = 0;
      if (snoop_mode && !prog[i].is_store && ($urandom_range(99) < 30)) begin
        // a load of the shared window, inside it
        prog[i].addr = SnoopBase + longint'($urandom_range(64 * SnoopLines - 8));
      end
      if (dev_mode && ($urandom_range(99) < 8)) begin
        prog[i].is_dev = 1;
        prog[i].addr = DevBase + (longint'($urandom_range(63)) & ~((64'd1 << prog[i].size) - 1));
      end
      if (amo_mode && !prog[i].is_dev && ($urandom_range(99) < 25)) begin
        // naturally aligned words and doublewords of the AMO window, sometimes an AMO
        prog[i].size = 2 + $urandom_range(1);
        prog[i].addr = AmoBase + (longint'($urandom_range(31)) & ~((64'd1 << prog[i].size) - 1));
        if ($urandom_range(99) < 40) begin
          automatic
          logic [4:0]
          ops[11] = '{
              F5Lr,
              F5Sc,
              F5AmoSwap,
              F5AmoAdd,
              F5AmoXor,
              F5AmoAnd,
              F5AmoOr,
              F5AmoMin,
              F5AmoMax,
              F5AmoMinu,
              F5AmoMaxu
          };
          prog[i].is_store = 0;
          prog[i].is_amo = 1;
          prog[i].is_unsigned = 0;
          prog[i].amo_op = ops[$urandom_range(10)];
          // an LR is often followed by an SC to the same address
          if ((prog[i].amo_op == F5Lr) && (i + 2 < NumOps) && ($urandom_range(99) < 70)) begin
            prog[i+1] = prog[i];
            prog[i+1].is_store = ($urandom_range(1) == 0);
            prog[i+1].is_amo = 0;
            prog[i+1].addr = AmoBase + 32 + longint'($urandom_range(3) * 8);
            prog[i+1].size = 3;
            prog[i+1].pc_slot = $urandom_range(PcCount - 1);
            prog[i+2] = prog[i];
            prog[i+2].amo_op = F5Sc;
            prog[i+2].data = {$urandom, $urandom};
            prog[i+2].pc_slot = $urandom_range(PcCount - 1);
            i += 2;
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Per-cycle driver (inputs at the falling edge, outputs sampled 1 ns later)
  // ---------------------------------------------------------------------------------------------
  task automatic drive_cycle();
    int unsigned k;
    int unsigned nl;
    int unsigned ns;
    bit do_flush;
    dis_valid = '0;
    dis_uop = '0;
    mem_issue = '0;
    std_issue = '0;
    retire = '0;
    flush = '0;
    br_update = '0;
    br_update = '0;
    do_flush = 1'b0;
    rob_head = rob_oldest();
    // Flush of the uops younger than a retired SC or AMO
    if (flush_next) begin
      flush_next = 0;
      flush.valid = 1'b1;
      model.flush();
      for (int unsigned i = head; i < next; i++) begin
        dispatched[i] = 0;
        killed_at[int'(rob_of[i])] = cycle;
      end
      if (head < next) rob_next = rob_of[head];
      next = head;
      foreach (ck_live[c]) ck_live[c] = 0;
      return;
    end
    // Retirement of the oldest op (one per cycle), or its refetch flush
    if (head < next && completed[head] && (mask_of[head] == '0)) begin
      if (refetch[head]) begin
        do_flush = 1'b1;
        n_refetch++;
      end else begin
        retire_op(head);
        retire[0].valid = 1'b1;
        retire[0].is_load = !prog[head].is_store;
        retire[0].is_store = prog[head].is_store || prog[head].is_amo;
        retire[0].pdst = pdst_of[head];
        flush_next = prog[head].is_amo && (prog[head].amo_op != F5Lr);
        head++;
      end
    end
    if (do_flush) begin
      flush.valid = 1'b1;
      model.flush();
      for (int unsigned i = head; i < next; i++) begin
        dispatched[i] = 0;
        killed_at[int'(rob_of[i])] = cycle;
      end
      next = head;
      rob_next = rob_of[head];
      foreach (ck_live[c]) ck_live[c] = 0;
      return;
    end
    // Branch resolution of this cycle; the ops it kills may still issue in this cycle
    if (br_mode && $urandom_range(3) == 0) begin
      automatic int unsigned c = $urandom_range(Cfg.Checkpoints - 1);
      if (ck_live[c]) begin
        br_update.valid = 1'b1;
        br_update.ckpt = elm_ckpt_t'(c);
        br_update.rob_idx = ck_rob[c];
        br_update.mispredict = $urandom_range(2) == 0;
      end
    end
    // Issue: random address parts and one store-data part, ops dispatched in earlier cycles
    for (int unsigned p = 0; p < NP; p++) begin
      if (!block_hist[p][2] && $urandom_range(3) != 0) begin
        int unsigned tries;
        tries = 0;
        while (tries < 8) begin
          automatic int unsigned i = head + $urandom_range((next > head) ? next - head - 1 : 0);
          // LR, SC and AMOs are serializing: their address part issues at the ROB head
          if (i < next && dispatched[i] && !addr_issued[i] && disp_cycle[i] < cycle &&
              (!prog[i].is_amo || ((i == head) && (mask_of[i] == '0)))) begin
            addr_issued[i] = 1;
            mem_issue[p].valid = 1'b1;
            mem_issue[p].uop = make_uop(i);
            mem_issue[p].base = prog[i].addr;
            if (((prog[i].addr & 15) + (1 << prog[i].size)) > 16) n_split++;
            break;
          end
          tries++;
        end
      end
    end
    for (int unsigned t = 0; t < 8; t++) begin
      automatic int unsigned i = head + $urandom_range((next > head) ? next - head - 1 : 0);
      if (i < next && dispatched[i] && has_data(
              i
          ) && !data_issued[i] && disp_cycle[i] < cycle) begin
        data_issued[i] = 1;
        std_issue.valid = 1'b1;
        std_issue.stq_idx = stq_of[i];
        std_issue.rob_idx = rob_of[i];
        std_issue.data = prog[i].data;
        std_issue.br_mask = mask_of[i];
        break;
      end
    end
    // The branch resolution: its checkpoint leaves every mask, or the ops after the branch
    // are killed (no dispatch in a mispredict cycle, as in the core)
    if (br_update.valid) begin
      automatic int unsigned c = int'(br_update.ckpt);
      ck_live[c] = 0;
      if (br_update.mispredict) begin
        automatic int unsigned pos = ck_pos[c];
        n_br_kill++;
        for (int unsigned p = 0; p < NP; p++) begin
          if (mem_issue[p].valid && mem_issue[p].uop.br_mask[c]) n_m0_kill++;
        end
        for (int unsigned i = pos; i < next; i++) begin
          dispatched[i] = 0;
          killed_at[int'(rob_of[i])] = cycle;
        end
        for (int unsigned c2 = 0; c2 < Cfg.Checkpoints; c2++) begin
          if (ck_live[c2] && ck_pos[c2] >= pos) ck_live[c2] = 0;
        end
        next = pos;
        rob_next = rob_inc(ck_rob[c]);
        return;
      end
      n_br_ok++;
      for (int unsigned i = head; i < next; i++) mask_of[i][c] = 1'b0;
    end
    // Dispatch in order
    nl = 0;
    ns = 0;
    k = 0;
    while (k < W && next < NumOps && next - head < MaxInflight &&
           (prog[next].is_amo ? ((ns < stq_free) && (nl < ldq_free)) :
            prog[next].is_store ? (ns < stq_free) : (nl < ldq_free))) begin
      automatic int unsigned i = next;
      // ROB entries in use: ops and unresolved branches
      if (rob_span(rob_oldest(), rob_next) >= MaxInflight) break;
      dispatched[i] = 1;
      addr_issued[i] = 0;
      data_issued[i] = 0;
      completed[i] = 0;
      refetch[i] = 0;
      got_wb[i] = 0;
      disp_cycle[i] = cycle;
      // A new branch before this op (not on the checkpoint resolved in this cycle)
      if (br_mode && $urandom_range(5) == 0) begin
        for (int unsigned c = 0; c < Cfg.Checkpoints; c++) begin
          if (!ck_live[c] && !(br_update.valid && (int'(br_update.ckpt) == c))) begin
            ck_live[c] = 1;
            ck_pos[c] = i;
            ck_rob[c] = rob_next;
            rob_next = rob_inc(rob_next);
            break;
          end
        end
      end
      mask_of[i] = '0;
      for (int unsigned c = 0; c < Cfg.Checkpoints; c++) mask_of[i][c] = ck_live[c];
      rob_of[i] = rob_next;
      rob_next = rob_inc(rob_next);
      ldq_of[i] = ldq_add(ldq_tail, nl);
      stq_of[i] = stq_add(stq_tail, ns);
      pdst_of[i] = elm_preg_t'(i % 100);
      by_pdst[int'(pdst_of[i])] = i;
      by_rob[int'(rob_of[i])] = i;
      dis_valid[k] = 1'b1;
      dis_uop[k] = make_uop(i);
      if (prog[i].is_store || prog[i].is_amo) ns++;
      if (!prog[i].is_store) nl++;
      next++;
      k++;
    end
  endtask

  // Stores, SC and AMOs send rs2 through the store-data port.
  function automatic bit has_data(int unsigned i);
    return prog[i].is_store || (prog[i].is_amo && (prog[i].amo_op != F5Lr));
  endfunction

  function automatic bit in_shared(longint unsigned a);
    return (a >= SnoopBase) && (a < SnoopBase + 64 * SnoopLines);
  endfunction

  // Checks of a retiring op against the reference model, the coherence check or the device
  // log, and the model update.
  task automatic retire_op(int unsigned i);
    automatic op_t o = prog[i];
    if (o.is_dev) begin
      n_dev++;
      if (u_dev.log.size() == 0) begin
        $display("ERROR op %0d: device access at %h retires, the device saw none", i, o.addr);
        errors++;
      end else begin
        automatic longint unsigned exp = 0;
        automatic int unsigned off = int'(o.addr & 15);
        automatic int unsigned n = 1 << o.size;
        automatic bit ok = 1;
        automatic logic [127:0] wd = u_dev.log[0].wdata;
        automatic logic [127:0] rdat = u_dev.log[0].rdata;
        ok = (u_dev.log[0].write == o.is_store) && (u_dev.log[0].addr == o.addr) &&
            (u_dev.log[0].size_log2 == o.size);
        for (int unsigned b = 0; b < n; b++) begin
          exp |= longint'(rdat[8*(off+b)+:8]) << (8 * b);
          if (o.is_store && ((wd[8*(off+b)+:8] != o.data[8*b+:8]) ||
                             !u_dev.log[0].wstrb[off+b])) begin
            ok = 0;
          end
        end
        if (o.is_store && ($countones(u_dev.log[0].wstrb) != n)) ok = 0;
        if (!o.is_unsigned && n < 8 && exp[8*n-1]) exp |= ~((64'd1 << (8 * n)) - 1);
        if (!o.is_store && (!got_wb[i] || (wb_val[i] != exp))) ok = 0;
        if (!ok) begin
          $display("ERROR op %0d device %s addr %h size %0d: device saw %s %h size %0d, got %h", i,
                   o.is_store ? "store" : "load", o.addr, n, u_dev.log[0].write ? "write" : "read",
                   u_dev.log[0].addr, 1 << u_dev.log[0].size_log2, wb_val[i]);
          errors++;
        end
        void'(u_dev.log.pop_front());
      end
    end else if (o.is_amo) begin
      automatic longint unsigned exp = model.atomic(o.addr, o.size, o.amo_op, o.data);
      n_amo++;
      if ((o.amo_op == F5Sc) && (exp != 0)) n_sc_fail++;
      if (!got_wb[i] || (wb_val[i] != exp)) begin
        $display("ERROR op %0d atomic funct5 %b addr %h size %0d: got %h (wb %0d) expected %h", i,
                 o.amo_op, o.addr, 1 << o.size, wb_val[i], got_wb[i], exp);
        errors++;
      end
    end else if (o.is_store) begin
      model.apply_store(o.addr, o.size, o.data);
    end else if (in_shared(o.addr)) begin
      n_shared++;
      if (!got_wb[i]) begin
        $display("ERROR op %0d shared load addr %h: no write-back", i, o.addr);
        errors++;
      end else begin
        errors += coh.check(o.addr, o.size, wb_val[i], u_dcache.version, SnoopBase);
      end
    end else begin
      automatic longint unsigned exp = model.load_value(o.addr, o.size, o.is_unsigned);
      if (!got_wb[i] || wb_val[i] != exp) begin
        $display("ERROR op %0d load addr %h size %0d: got %h (wb %0d) expected %h", i, o.addr,
                 1 << o.size, wb_val[i], got_wb[i], exp);
        errors++;
      end
    end
  endtask

  function automatic elm_uop_t make_uop(int unsigned i);
    elm_uop_t u;
    u = '0;
    u.pc = elm_pc_t'(64'h8000_0000 + prog[i].pc_slot * 4);
    u.fu = prog[i].is_amo ? FuAmo : prog[i].is_store ? FuSt : FuLd;
    u.iq = IqMem;
    u.mem_size = 2'(prog[i].size);
    u.mem_unsigned = prog[i].is_unsigned;
    u.rs1_type = RtInt;
    u.rs2_type = has_data(i) ? RtInt : RtNone;
    u.rd_type = prog[i].is_store ? RtNone : RtInt;
    if (prog[i].is_amo) begin
      u.op = prog[i].amo_op;
      u.serialize = 1'b1;
      u.flush_after = prog[i].amo_op != F5Lr;
    end
    u.pdst = pdst_of[i];
    u.rob_idx = rob_of[i];
    u.ldq_idx = ldq_of[i];
    u.stq_idx = stq_of[i];
    u.br_mask = mask_of[i];
    return u;
  endfunction

  task automatic sample_cycle();
    for (int unsigned p = 0; p <= NP; p++) begin
      automatic bit known = complete[p].valid && by_rob.exists(int'(complete[p].rob_idx));
      automatic int unsigned r = int'(complete[p].rob_idx);
      // The unit's promise (Kill and flush): no completion after the cycle of its op's kill
      if (complete[p].valid && killed_at.exists(r) && (killed_at[r] == cycle - 1)) begin
        $display("ERROR: completion port %0d: ROB index %0d completes in the cycle after its kill",
                 p, complete[p].rob_idx);
        errors++;
      end
      if (known && br_update.valid && br_update.mispredict &&
          (by_rob[int'(complete[p].rob_idx)] >= next)) begin
        n_cpl_killed++;
      end
      if (complete[p].valid && by_rob.exists(int'(complete[p].rob_idx))) begin
        automatic int unsigned i = by_rob[int'(complete[p].rob_idx)];
        if (i >= head && i < next) begin
          completed[i] = 1;
          if (complete[p].refetch) refetch[i] = 1;
          if (complete[p].exc_valid) begin
            $display("ERROR op %0d: unexpected exception %0d", i, complete[p].exc_cause);
            errors++;
          end
        end
      end
    end
    for (int unsigned p = 0; p < NP; p++) begin
      if (ld_wb[p].valid && by_pdst.exists(int'(ld_wb[p].pdst))) begin
        automatic int unsigned i = by_pdst[int'(ld_wb[p].pdst)];
        got_wb[i] = 1;
        wb_val[i] = ld_wb[p].data;
      end
    end
    // Device accesses and atomics only for the ROB head, with the store buffer drained
    if (dev_req_valid && dev_req_ready && !(head < next && prog[head].is_dev &&
        (longint'(dev_req.addr) == prog[head].addr) && sb_empty)) begin
      $display("ERROR: device request %h while the head is op %0d (addr %h), sb_empty %0d",
               dev_req.addr, head, prog[head].addr, sb_empty);
      errors++;
    end
    if (dca_req_valid && dca_req_ready && !(head < next && prog[head].is_amo &&
        (longint'(dca_req.paddr) == prog[head].addr) && sb_empty)) begin
      $display("ERROR: atomic request %h while the head is op %0d (addr %h), sb_empty %0d",
               dca_req.paddr, head, prog[head].addr, sb_empty);
      errors++;
    end
    for (int unsigned i = 0; i < Cfg.LdqEntries; i++) begin
      if (dut.lq_valid[i] && dut.lq_entries[i].state == LqWaitAddr &&
          dut.u_ldq.ent_q[i].state != dut.u_ldq.ent_d[i].state) begin
        n_wait_addr++;
      end
    end
  endtask

  always @(posedge clk) begin
    for (int unsigned p = 0; p < NP; p++) begin
      block_hist[p] <= {block_hist[p][1:0], mem_block[p]};
    end
  end

  // Loads of each pipe that take bytes from a drained store the queue keeps
  for (genvar p = 0; p < NP; p++) begin : gen_kept_cnt
    always @(posedge clk) begin
      if (rst_n && dut.gen_pipe[p].u_pipe.u_m2.lq_upd_o.valid &&
          !dut.gen_pipe[p].u_pipe.u_m2.lq_upd_o.state_only &&
          dut.gen_pipe[p].u_pipe.u_m2.lq_upd_o.fwd && dut.gen_pipe[p].u_pipe.u_m2.s_kept) begin
        n_kept_fwd++;
      end
    end
  end

  initial begin
    model = new();
    coh = new();
    miss_mode = $test$plusargs("lsu_miss");
    snoop_mode = $test$plusargs("lsu_snoop");
    dev_mode = $test$plusargs("lsu_dev");
    amo_mode = $test$plusargs("lsu_amo");
    br_mode = $test$plusargs("lsu_br");
    br_update = '0;
    foreach (ck_live[c]) ck_live[c] = 0;
    foreach (mask_of[i]) mask_of[i] = '0;
    n_br_ok = 0;
    n_br_kill = 0;
    n_m0_kill = 0;
    n_cpl_killed = 0;
    n_kept_fwd = 0;
    flush_next = 0;
    n_dev = 0;
    n_amo = 0;
    n_sc_fail = 0;
    n_shared = 0;
    errors = 0;
    n_refetch = 0;
    n_split = 0;
    n_wait_addr = 0;
    head = 0;
    next = 0;
    cycle = 0;
    rob_next = '0;
    block_hist = '0;
    dis_valid = '0;
    dis_uop = '0;
    mem_issue = '0;
    std_issue = '0;
    retire = '0;
    flush = '0;
    br_update = '0;
    rob_head = '0;
    gen_program();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (head < NumOps && cycle < 200000) begin
      @(negedge clk);
      cycle++;
      drive_cycle();
      #1;
      sample_cycle();
    end
    @(negedge clk);
    dis_valid = '0;
    mem_issue = '0;
    std_issue = '0;
    retire = '0;
    flush = '0;
    br_update = '0;
    repeat (200) @(negedge clk);
    if (head < NumOps) begin
      $display("ERROR: only %0d of %0d operations retired in %0d cycles", head, NumOps, cycle);
      errors++;
    end
    if (!sb_empty) begin
      $display("ERROR: the store buffer did not drain");
      errors++;
    end
    for (longint unsigned a = Base; a < Base + longint'(Window) + 8; a++) begin
      if (u_dcache.rd(a) != model.byte_at(a)) begin
        $display("ERROR: memory byte %h is %h, expected %h", a, u_dcache.rd(a), model.byte_at(a));
        errors++;
      end
    end
    for (longint unsigned a = AmoBase; a < AmoBase + 64; a++) begin
      if (u_dcache.rd(a) != model.byte_at(a)) begin
        $display("ERROR: memory byte %h is %h, expected %h", a, u_dcache.rd(a), model.byte_at(a));
        errors++;
      end
    end
    if (u_dev.log.size() != 0) begin
      $display("ERROR: %0d device accesses that no retired op made", u_dev.log.size());
      errors++;
    end
    $display("INFO misses %0d (merged %0d), refill beats %0d, snoops %0d, shared loads %0d",
             u_dcache.n_miss, u_dcache.n_merge, u_dcache.n_beats, u_dcache.n_snoop, n_shared);
    $display("INFO device accesses %0d, atomics %0d (SC failed %0d), coherent newer reads %0d",
             n_dev, n_amo, n_sc_fail, coh.n_newer);
    $display(
        "INFO %0d operations, %0d cycles, %0d refetches, %0d split accesses issued, %0d store-set waits",
        NumOps, cycle, n_refetch, n_split, n_wait_addr);
    $display("INFO branch resolutions %0d correct, %0d mispredicts (%0d address parts issued in",
             n_br_ok, n_br_kill, n_m0_kill);
    $display("INFO the cycle of their kill, %0d completions of ops killed in their cycle)",
             n_cpl_killed);
    $display("INFO loads forwarded from drained stores %0d, loads nacked for the merge buffer %0d",
             n_kept_fwd, u_dcache.n_mb_nack);
    if ($test$plusargs("lsu_mb") && (n_kept_fwd == 0)) begin
      $display("ERROR: +lsu_mb ran without a load forwarded from a drained store");
      errors++;
    end
    if (br_mode && ((n_br_kill == 0) || (n_m0_kill == 0))) begin
      $display("ERROR: +lsu_br ran without a mispredict or without an issue in a kill cycle");
      errors++;
    end
    if (errors == 0) $display("PASS tb_elm_lsu");
    else $display("FAIL tb_elm_lsu: %0d errors", errors);
    $finish;
  end
endmodule
