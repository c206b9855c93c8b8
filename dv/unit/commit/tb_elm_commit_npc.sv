// tb_elm_commit_npc: unit testbench of the commit unit's architectural next pc. A random
// program trace (instructions of 2 and 4 bytes, JAL and C.J with random immediates encoded in
// their instruction words, branches and indirect jumps with random targets) is dispatched into
// a ROB model, resolved out of order (branch resolutions of random age, mispredicts that kill
// the younger entries, which are dispatched again), retired in groups of up to CommitWidth,
// and interrupted by commit flushes (a restart at the oldest unretired instruction) and by
// debug-mode episodes (a flush to the feed address, fed instructions that retire, DRET's flush
// to the saved pc). Whenever the ROB model is empty the module's next pc must be the pc of the
// next instruction of the trace (the expected value is the trace itself); after reset, the
// boot address. Stretches without branches longer than two ROB wraps age the branch record. CfgSel
// 0: Application (96 entries, 4 wide), 1: Management (32, 2).
// Prints PASS tb_elm_commit_npc or FAIL with the reason; +cycles=N (default 200000).
module tb_elm_commit_npc #(
    parameter int unsigned CfgSel = 0
);
  import elm_isa_pkg::*;
  import elm_pkg::*;

  localparam elm_cfg_t Cfg = (CfgSel == 1) ? ElmCfgManagement : ElmCfgApplication;
  localparam int unsigned W = Cfg.CommitWidth;
  localparam int unsigned NumEntries = Cfg.RobEntries;
  localparam int unsigned TraceLen = 1 << 16;
  localparam logic [63:0] BootAddr = 64'h0000_0000_8000_0000;

  typedef enum int {
    KNormal,
    KJal,
    KCj,
    KBranch
  } kind_e;

  typedef struct {
    elm_pc_t     pc;
    logic        rvc;
    logic [31:0] raw;
    kind_e       kind;
    elm_pc_t     next;
  } instr_t;

  instr_t trace[TraceLen];
  bit     resolved[TraceLen];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  elm_rob_entry_t [W-1:0] head;
  elm_rob_idx_t           head_idx;
  logic           [2:0]   retire_cnt;
  logic                   dmode;
  elm_flush_t             flush;
  logic                   flush_feed;
  elm_br_update_t         bru;
  elm_pc_t                npc;

  elm_commit_npc #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .boot_addr_i   (BootAddr),
      .rob_head_i    (head),
      .rob_head_idx_i(head_idx),
      .retire_cnt_i  (retire_cnt),
      .dmode_i       (dmode),
      .flush_i       (flush),
      .flush_feed_i  (flush_feed),
      .br_update_i   (bru),
      .npc_o         (npc)
  );

  function automatic elm_rob_idx_t idx_of(int unsigned i);
    return {1'(i / NumEntries), RobIdxW'(i % NumEntries)};
  endfunction

  // JAL rd, imm (J-type) and C.J imm (CJ format), from the instruction set's encodings
  function automatic logic [31:0] enc_jal(logic [20:0] imm);
    return {imm[20], imm[10:1], imm[11], imm[19:12], 5'd1, 7'b1101111};
  endfunction

  function automatic logic [31:0] enc_cj(logic [11:0] imm);
    return {
      16'd0, 3'b101, imm[11], imm[4], imm[9:8], imm[10], imm[6], imm[7], imm[3:1], imm[5], 2'b01
    };
  endfunction

  function automatic void make_trace();
    elm_pc_t pc = BootAddr[PcW-1:0];
    int unsigned run = 0;  // a stretch without branches, longer than two ROB wraps
    for (int i = 0; i < TraceLen; i++) begin
      automatic int unsigned k = $urandom_range(0, 9);
      if (run != 0) begin
        run--;
        k = 0;
      end else if ($urandom_range(0, 499) == 0) begin
        run = 2 * NumEntries + $urandom_range(0, NumEntries);
      end
      trace[i].pc = pc;
      if (k < 5) begin
        trace[i].kind = KNormal;
        trace[i].rvc  = 1'($urandom_range(0, 1));
        // ADDI (32-bit) or C.ADDI (quadrant 1, funct3 0): neither is a jump
        trace[i].raw  = trace[i].rvc ? 32'h0000_0505 : 32'h0015_0513;
        trace[i].next = pc + (trace[i].rvc ? PcW'(2) : PcW'(4));
      end else if (k < 7) begin
        automatic logic [20:0] imm = {21'($urandom) & ~21'd1};
        trace[i].kind = KJal;
        trace[i].rvc  = 1'b0;
        trace[i].raw  = enc_jal(imm);
        trace[i].next = pc + PcW'($signed(imm));
      end else if (k < 8) begin
        automatic logic [11:0] imm = {12'($urandom) & ~12'd1};
        trace[i].kind = KCj;
        trace[i].rvc  = 1'b1;
        trace[i].raw  = enc_cj(imm);
        trace[i].next = pc + PcW'($signed(imm));
      end else begin
        trace[i].kind = KBranch;
        trace[i].rvc  = 1'($urandom_range(0, 1));
        trace[i].raw  = 32'h0000_0063;
        trace[i].next = ($urandom_range(0, 1) != 0) ? pc + (trace[i].rvc ? PcW'(2) : PcW'(4)) :
            {PcW'({$urandom, $urandom}) & ~PcW'(1)};
      end
      pc = trace[i].next;
    end
  endfunction

  function automatic elm_rob_entry_t entry_of(int unsigned i);
    elm_rob_entry_t e = '0;
    e.pc     = trace[i].pc;
    e.raw    = trace[i].raw;
    e.is_rvc = trace[i].rvc;
    e.is_br  = (trace[i].kind == KBranch);
    return e;
  endfunction

  int unsigned rtr;  // next trace index to retire (the ROB head)
  int unsigned dsp;  // next trace index to dispatch (the ROB tail)
  int unsigned errors;
  longint checks, empty_checks, mispredicts, flushes, episodes;

  function automatic void fail(string why);
    $display("ERROR tb_elm_commit_npc: %s", why);
    errors++;
  endfunction

  initial begin
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    make_trace();
    head = '0;
    head_idx = '0;
    retire_cnt = '0;
    dmode = 1'b0;
    flush = '0;
    flush_feed = 1'b0;
    bru = '0;
    rtr = 0;
    dsp = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (npc !== BootAddr[PcW-1:0]) fail($sformatf("after reset: npc %h", npc));
    rst_n = 1'b1;
    for (int c = 0; c < cycles && rtr + 2 * NumEntries < TraceLen; c++) begin
      @(negedge clk);
      // the state of the last edge: with the ROB empty the next pc is the next instruction's
      if (dsp == rtr && !dmode) begin
        empty_checks++;
        if (npc !== trace[rtr].pc) begin
          fail($sformatf("cycle %0d: npc %h, next instruction %0d at %h", c, npc, rtr, trace[rtr].pc
               ));
        end
      end
      checks++;
      retire_cnt = '0;
      flush = '0;
      flush_feed = 1'b0;
      bru = '0;
      if (dmode) begin
        // fed instructions retire at the feed address; DRET returns to the saved pc
        head = '0;
        head[0].pc = DbgFeedPc;
        head[0].raw = 32'h0015_0513;
        head_idx = idx_of(rtr);
        if ($urandom_range(0, 7) == 0) begin
          retire_cnt = 3'd1;
          flush = '{valid: 1'b1, pc: trace[rtr].pc};
          @(posedge clk);
          dmode = 1'b0;
          continue;
        end
        retire_cnt = 3'($urandom_range(0, 1));
        @(posedge clk);
        continue;
      end
      head_idx = idx_of(rtr);
      for (int k = 0; k < W; k++) head[k] = entry_of(rtr + k);
      // branch resolution: a random unresolved branch of the window, some mispredicted
      begin
        automatic int cand[$];
        for (int i = rtr; i < dsp; i++)
        if (trace[i].kind == KBranch && !resolved[i]) cand.push_back(i);
        if (cand.size() != 0 && $urandom_range(0, 2) != 0) begin
          automatic int b = cand[$urandom_range(0, cand.size()-1)];
          bru.valid = 1'b1;
          bru.rob_idx = idx_of(b);
          bru.target = trace[b].next;
          bru.mispredict = ($urandom_range(0, 5) == 0);
          resolved[b] = 1'b1;
          if (bru.mispredict) begin
            mispredicts++;
            for (int i = b + 1; i < dsp; i++) resolved[i] = 1'b0;
            dsp = b + 1;
          end
        end
      end
      // retirement of a complete prefix (branches complete when resolved), or a flush
      if ($urandom_range(0, 199) == 0) begin
        flushes++;
        flush = '{valid: 1'b1, pc: trace[rtr].pc};
        bru.valid = bru.valid && ($urandom_range(0, 1) != 0);  // a resolution killed by it
        for (int i = rtr; i < dsp; i++) resolved[i] = 1'b0;
        dsp = rtr;
      end else if ($urandom_range(0, 299) == 0) begin
        episodes++;
        flush = '{valid: 1'b1, pc: DbgFeedPc};
        flush_feed = 1'b1;
        for (int i = rtr; i < dsp; i++) resolved[i] = 1'b0;
        dsp = rtr;
        @(posedge clk);
        dmode = 1'b1;
        continue;
      end else begin
        automatic int unsigned n = 0;
        automatic int unsigned lim = $urandom_range(0, W);
        while (n < lim && rtr + n < dsp &&
               (trace[rtr+n].kind != KBranch || (resolved[rtr+n] &&
                !(bru.valid && bru.rob_idx == idx_of(
            rtr + n
        )))))
        n++;
        retire_cnt = 3'(n);
      end
      @(posedge clk);
      rtr += int'(retire_cnt);
      // dispatch in bursts, so that the ROB is often empty
      if (!flush.valid && $urandom_range(0, 3) == 0) begin
        automatic int unsigned n = $urandom_range(1, W);
        if (dsp + n - rtr <= NumEntries) dsp += n;
      end
    end
    $display(
        "INFO tb_elm_commit_npc: %0d cycles, %0d retired, %0d checks with the ROB empty, %0d mispredicts, %0d flushes, %0d debug episodes",
        checks, rtr, empty_checks, mispredicts, flushes, episodes);
    if (errors == 0 && empty_checks > 1000) $display("PASS tb_elm_commit_npc");
    else $display("FAIL tb_elm_commit_npc: %0d errors, %0d checks", errors, empty_checks);
    $finish;
  end

endmodule
