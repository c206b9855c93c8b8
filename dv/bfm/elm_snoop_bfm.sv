// elm_snoop_bfm: L2-side snoop model for the core's snoop port (AC request, CR response,
// CD data) and the second agent of the coherence tests (plusargs: testbench chapter).
// Default: no snoops. Random snoops (+snoop_pct per idle cycle, window from +snoop_base),
// part of them timed (+snoop_timed_pct) at the line states the coherence probe publishes
// (elm_coh_pkg hints); +snoop_race and +snoop_resv snoop a refill that forwarded a beat and
// a new LR reservation of an agent line at once. Agent: after an invalidating snoop of a line
// of its region the agent writes a new line to memory at the end of the snoop (the CR, or
// the last CD beat once the core's data is in memory), through wr_*_o and, for the checker,
// elm_coh_pkg::agent_wr_q; +snoop_agent runs the flag-and-data rounds (the acknowledgement
// dword read by the testbench on ack_data_i). flush_i: only a clean of every line of
// elm_coh_pkg::final_lines, flush_done_o when all are answered. AC valid is held with a stable
// payload until ac_ready; CR and CD ready are random (+snoop_ready_pct, default 80). Checks:
// one CR per AC, in AC order; after a CR with data_follows exactly 4 CD beats, last on the
// 4th; no CD beat otherwise. open_o: from AC valid until its CR is taken; cd_*_o: each CD beat
// taken with its row address. Fetch cleans (the AXI model's L2 directory): each line on
// fclean_*_i gets a clean snoop before any other snoop is sent; fclean_done_*_o pulses with
// the line when its CR is taken without data, or with its last CD beat (the cycle cd_valid_o
// carries that beat to memory). +snoop_mshr_pct: in an idle cycle with no snoop open, that
// percent chance of a snoop aimed at a D-cache MSHR line (read not sent; sent, no beat; some
// beats in), the three states in turn and, per state, the three ops in turn (an invalidate
// only to an agent line under +snoop_no_inv). Seeded from +snoop_seed (default +seed,
// default 1). Answer checks: an Invalidate answered with data_follows, data_follows without
// dirty, a dirty cleaning op without data_follows; +snoop_cr_max=N: a CR valid more than N
// cycles after its AC handshake, or a CD beat more than N cycles after the previous handshake.
// +snoop_reset_ac=HEX: that line's Invalidate is presented from the first clock edge out of
// reset (its CR must be a miss); +snoop_wfi_line=HEX: WFI rounds (sleep_i, wake_irq_o).
module elm_snoop_bfm #(
    parameter type snoop_req_t = elm_pkg::elm_snoop_req_t,
    parameter type snoop_rsp_t = elm_pkg::elm_snoop_rsp_t
) (
    // clock and reset of the core
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // snoop port of the core
    output snoop_req_t                   req_o,
    input  snoop_rsp_t                   rsp_i,
    // snoop outstanding (AC presented or taken, CR not yet taken)
    output logic                         open_o,
    // CD beat taken: row address and data
    output logic                         cd_valid_o,
    output logic [elm_pkg::AxiAddrW-1:0] cd_addr_o,
    output logic [elm_pkg::AxiDataW-1:0] cd_data_o,
    // agent write of a whole line to memory (applied by the testbench after the CD data)
    output logic                         wr_valid_o,
    output logic [elm_pkg::AxiAddrW-1:0] wr_addr_o,
    output logic [511:0]                 wr_data_o,
    // acknowledgement dword read from memory by the testbench (address +coh_ack_addr)
    output logic [elm_pkg::AxiAddrW-1:0] ack_addr_o,
    input  logic [63:0]                  ack_data_i,
    // clean snoop of a line before a fetch read of it, and its end
    input  logic                         fclean_valid_i,
    input  logic [elm_pkg::AxiAddrW-7:0] fclean_line_i,
    output logic                         fclean_done_o,
    output logic [elm_pkg::AxiAddrW-7:0] fclean_done_line_o,
    // end of test: clean the checker's lines, then report done
    input  logic                         flush_i,
    output logic                         flush_done_o,
    // core clock gated (WFI sleep) and the wake-up interrupt of the WFI rounds
    input  logic                         sleep_i = 1'b0,
    output logic                         wake_irq_o,
    // protocol error seen (sticky)
    output logic                         error_o
);
  import elm_coh_pkg::*;

  localparam int unsigned AddrW = elm_pkg::AxiAddrW;
  localparam int unsigned CdBeats = 4;
  localparam int unsigned WindowLines = 1024;
  localparam int unsigned AckPollCycles = 64;
  localparam int unsigned AgentStartCycles = 200;

  typedef enum int {
    AgIdle,   // waiting for the start, or all rounds done
    AgData,   // data lines of the round
    AgFlag,   // flag line
    AgAck,    // cleaning the acknowledgement line until it reaches the round
    AgDone
  } ag_state_e;

  typedef struct {
    elm_pkg::elm_snoop_ac_t ac;
    bit                     agent_wr;  // the agent writes the line at the end of this snoop
    bit                     fclean;    // clean snoop before a fetch read of the line
    longint unsigned        t_ac;      // cycle of the AC handshake
    bit                     late;      // reported as late (no CR within the bound)
    bit                     reset_ac;  // the snoop presented from the first edge out of reset
  } out_t;

  out_t ac_out[$];
  int unsigned pct, ready_pct, timed_pct, err_cnt, n_sent, n_cr, n_cd, n_timed, n_agent_wr;
  int unsigned cd_left;
  bit no_inv;
  line_t cd_line;
  bit cd_agent_wr;
  bit cd_fclean;
  // fetch cleans
  line_t fc_q[$];
  bit ac_fclean;  // the AC presented is a fetch clean
  int unsigned n_fclean;
  line_t base_line;
  longint unsigned rng;
  int unsigned hint_rr;
  bit [HintNum-1:0] hint_mask;
  // agent
  bit agent_proto;
  ag_state_e ag_state;
  int unsigned ag_round, ag_rounds, ag_ndata, ag_idx, ag_cnt, ag_flag;
  bit ag_busy;  // the agent's own snoop is outstanding
  int unsigned wseq;
  longint unsigned cycle;
  logic [AddrW-1:0] ack_addr;
  // flush
  int unsigned fl_idx;
  // checker self-test: agent writes reported to the checker but not written to memory
  bit no_mem_wr;
  // reservation snoops
  bit resv_on;
  bit resv_new;  // a reservation appeared and has not been snooped yet
  bit resv_prev;
  line_t resv_prev_line;
  int unsigned n_resv;
  // race snoops
  bit race;
  line_t race_line;
  int unsigned n_race;
  // MSHR-timed snoops: next state, next op per state
  int unsigned mshr_pct;
  int unsigned mshr_st;
  int unsigned mshr_op[3];
  int unsigned n_mshr;

  // ---- answer timing, the snoop out of reset and the WFI rounds ----
  typedef enum int {
    WfiWait,   // waiting for the core clock to stop (the WFI sleep)
    WfiDelay,  // in the sleep, until the AC is due
    WfiTimer,  // AC presented, until the wake-up interrupt is due
    WfiIrq,    // wake-up interrupt high
    WfiDone
  } wfi_state_e;
  int unsigned cr_max;  // bound from an AC handshake to its CR valid (0: not checked)
  int unsigned cd_wait;  // cycles a CD beat owed has not been valid
  bit cd_late;
  longint unsigned lat_max;  // longest AC handshake to CR handshake seen
  int unsigned ac_wait, ac_wait_max;  // cycles the AC presented has waited for ac_ready
  int unsigned n_late;
  bit rst_ac_on;
  bit rst_ac_pend;
  bit ac_reset;  // the AC presented is the snoop out of reset
  line_t rst_ac_line;
  bit wfi_on;
  bit ac_wfi;  // the AC presented is a WFI round's snoop
  wfi_state_e wfi_st;
  line_t wfi_line;
  int unsigned wfi_rounds, wfi_delay, wfi_wake, wfi_irq_len, wfi_k;
  logic [AddrW-1:0] wfi_stride;
  longint unsigned wfi_t;
  bit sleep_prev;

  initial begin
    int unsigned seed;
    logic [AddrW-1:0] base, lo, hi;
    if (!$value$plusargs("snoop_seed=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 64'h5851_f42d_4c95_7f2d ^ longint'(seed);
    if (!$value$plusargs("snoop_pct=%d", pct)) pct = 0;
    no_inv = $test$plusargs("snoop_no_inv");
    if (!$value$plusargs("snoop_ready_pct=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("snoop_base=%h", base)) base = 56'h8000_0000;
    if (!$value$plusargs("snoop_timed_pct=%d", timed_pct)) timed_pct = 0;
    // Hints a timed snoop may aim at (bit per elm_coh_pkg::hint_e); the prefetch hints only
    // when asked for
    if (!$value$plusargs("snoop_hint_mask=%h", hint_mask)) begin
      hint_mask = '1;
      hint_mask[HintPfQueue] = 1'b0;
      hint_mask[HintPfRefill] = 1'b0;
      hint_mask[HintRefillNoBeat] = 1'b0;
      hint_mask[HintRefillPartial] = 1'b0;
    end
    if (!$value$plusargs("snoop_mshr_pct=%d", mshr_pct)) mshr_pct = 0;
    if (!$value$plusargs("snoop_cr_max=%d", cr_max)) cr_max = 0;
    rst_ac_on = $value$plusargs("snoop_reset_ac=%h", lo);
    rst_ac_line = lo[AddrW-1:6];
    wfi_on = $value$plusargs("snoop_wfi_line=%h", lo);
    wfi_line = lo[AddrW-1:6];
    if (!$value$plusargs("snoop_wfi_stride=%h", wfi_stride)) wfi_stride = 'h40;
    if (!$value$plusargs("snoop_wfi_rounds=%d", wfi_rounds)) wfi_rounds = 9;
    if (!$value$plusargs("snoop_wfi_delay=%d", wfi_delay)) wfi_delay = 500;
    if (!$value$plusargs("snoop_wfi_wake=%d", wfi_wake)) wfi_wake = 5500;
    if (!$value$plusargs("snoop_wfi_irq_len=%d", wfi_irq_len)) wfi_irq_len = 32;
    lat_max = 0;
    n_late = 0;
    ac_wait_max = 0;
    base_line = base[AddrW-1:6];
    err_cnt = 0;
    if ($value$plusargs("coh_agent_lo=%h", lo) && $value$plusargs("coh_agent_hi=%h", hi)) begin
      agent_on = 1'b1;
      agent_lo = longint'(lo);
      agent_hi = longint'(hi);
    end
    agent_proto = $test$plusargs("snoop_agent");
    race = $test$plusargs("snoop_race");
    resv_on = $test$plusargs("snoop_resv");
    no_mem_wr = $test$plusargs("coh_selftest_no_mem_write");
    if (!$value$plusargs("snoop_agent_rounds=%d", ag_rounds)) ag_rounds = 8;
    if (!$value$plusargs("snoop_agent_data=%d", ag_ndata)) ag_ndata = 4;
    if (!$value$plusargs("coh_ack_addr=%h", ack_addr)) ack_addr = '0;
    if (agent_proto && (!agent_on || ack_addr == '0)) begin
      $fatal(1, "elm_snoop_bfm: +snoop_agent needs +coh_agent_lo, +coh_agent_hi, +coh_ack_addr");
    end
    if (agent_proto && (agent_hi - agent_lo) < 64 * (longint'(ag_ndata) + 1)) begin
      $fatal(1, "elm_snoop_bfm: agent region smaller than the flag and data lines");
    end
  end

  function automatic int unsigned rnd(input int unsigned range);
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return (range == 0) ? 0 : int'(rng[63:32] % range);
  endfunction

  function automatic void snoop_error(input string msg);
    $display("ERROR %m @%0t: snoop protocol: %s", $time, msg);
    err_cnt++;
  endfunction

  function automatic bit inv_op(input elm_pkg::elm_snoop_op_e op);
    return (op == elm_pkg::SnoopInv) || (op == elm_pkg::SnoopCleanInv);
  endfunction

  // The CR taken answers the oldest AC: its fields must fit that AC's op
  function automatic void check_cr(input out_t o, input elm_pkg::elm_snoop_cr_t cr);
    string what = $sformatf("op %0d line %h", o.ac.op, {o.ac.line_addr, 6'd0});
    if (o.ac.op == elm_pkg::SnoopInv && cr.data_follows) begin
      snoop_error($sformatf("Invalidate answered with data_follows (%s)", what));
    end
    if (cr.data_follows && !cr.dirty) snoop_error($sformatf("data_follows, not dirty (%s)", what));
    if (o.ac.op != elm_pkg::SnoopInv && cr.dirty && !cr.data_follows) begin
      snoop_error($sformatf("dirty answer of a cleaning op without data (%s)", what));
    end
    if (o.reset_ac && (cr.hit || cr.dirty)) begin
      snoop_error($sformatf("snoop of a line never read answered as a hit (%s)", what));
    end
  endfunction

  // Every AC taken has its CR valid within cr_max cycles of the handshake; every CD beat owed
  // is valid within cr_max cycles
  function automatic void check_timing();
    foreach (ac_out[i]) begin
      automatic logic [AddrW-1:0] a = {ac_out[i].ac.line_addr, 6'd0};
      if (!ac_out[i].late && (cycle - longint'(ac_out[i].t_ac) > longint'(cr_max)) &&
          !(i == 0 && rsp_i.cr_valid)) begin
        snoop_error($sformatf(
                    "no CR %0d cycles after the AC handshake (op %0d line %h, cycle %0d)",
                    cr_max,
                    ac_out[i].ac.op,
                    a,
                    ac_out[i].t_ac
                    ));
        ac_out[i].late = 1'b1;
        n_late++;
      end
    end
    cd_wait = (cd_left != 0 && !rsp_i.cd_valid) ? cd_wait + 1 : 0;
    if (cd_wait > cr_max && !cd_late) begin
      snoop_error($sformatf(
                  "no CD beat %0d cycles after the last one (line %h)", cr_max, {cd_line, 6'd0}));
      cd_late = 1'b1;
    end
  endfunction

  // Op of WFI round k: the three ops in turn (its line: wfi_stride bytes after the previous)
  function automatic elm_pkg::elm_snoop_op_e wfi_op(input int unsigned k);
    return elm_pkg::elm_snoop_op_e'(k % 3);
  endfunction

  // WFI rounds: the AC goes wfi_delay cycles into a sleep, the wake-up interrupt rises
  // wfi_wake cycles after the AC and stays high for wfi_irq_len cycles
  task automatic wfi_step();
    case (wfi_st)
      WfiWait: begin
        if (sleep_i && !sleep_prev) begin
          wfi_t = cycle;
          wfi_st = WfiDelay;
        end
      end
      WfiTimer: begin
        if (cycle - wfi_t >= longint'(wfi_wake)) begin
          wake_irq_o <= 1'b1;
          wfi_t = cycle;
          wfi_st = WfiIrq;
        end
      end
      WfiIrq: begin
        if (cycle - wfi_t >= longint'(wfi_irq_len)) begin
          wake_irq_o <= 1'b0;
          wfi_k++;
          wfi_st = (wfi_k >= wfi_rounds) ? WfiDone : WfiWait;
        end
      end
      default: ;
    endcase
    sleep_prev = sleep_i;
  endtask

  function automatic bit line_in_agent(input line_t l);
    return in_agent(longint'({l, 6'd0}));
  endfunction

  function automatic line_t flag_line();
    return line_t'(agent_lo >> 6);
  endfunction

  // New content of an agent line: the flag line keeps the published flag in its first dword
  function automatic logic [511:0] agent_data(input line_t l);
    logic [511:0] d;
    for (int j = 0; j < 8; j++) begin
      d[j*64+:64] = {16'hA6E7, 16'(wseq), 32'({l, 6'd0} + 8 * j)};
    end
    if (agent_proto && l == flag_line()) d[63:0] = 64'(ag_flag);
    return d;
  endfunction

  task automatic agent_write(input line_t l);
    logic [511:0] d;
    agent_wr_t w;
    wseq++;
    d = agent_data(l);
    w.t = $time;
    w.line = l;
    w.data = d;
    w.be = '1;
    agent_wr_q.push_back(w);
    wr_valid_o <= !no_mem_wr;
    wr_addr_o <= {l, 6'd0};
    wr_data_o <= d;
    n_agent_wr++;
  endtask

  // Op of a random or timed snoop
  function automatic elm_pkg::elm_snoop_op_e pick_op(input line_t l);
    if (line_in_agent(l)) return elm_pkg::elm_snoop_op_e'(rnd(3));
    if (no_inv) return elm_pkg::elm_snoop_op_e'(1 + rnd(2));
    return elm_pkg::elm_snoop_op_e'(rnd(3));
  endfunction

  // A hinted line (states in turn from a rotating start); 0 when none is published
  function automatic bit pick_hint(output line_t l);
    for (int k = 0; k < int'(HintNum); k++) begin
      int s = (int'(hint_rr) + k) % int'(HintNum);
      if (hint_valid[s] && hint_mask[s]) begin
        l = hint_line[s];
        hint_rr = (s + 1) % int'(HintNum);
        return 1'b1;
      end
    end
    l = '0;
    return 1'b0;
  endfunction

  task automatic send(input elm_pkg::elm_snoop_op_e op, input line_t l);
    req_o.ac_valid <= 1'b1;
    req_o.ac.op <= op;
    req_o.ac.line_addr <= l;
  endtask

  // Hint of MSHR state s of the MSHR-timed snoops
  function automatic hint_e mshr_hint(input int unsigned s);
    case (s)
      0: return HintRefillUnsent;
      1: return HintRefillNoBeat;
      default: return HintRefillPartial;
    endcase
  endfunction

  // Next MSHR-timed snoop: the first state from mshr_st whose line is published and may take
  // that state's next op; the state and its op then advance. Returns 1 when one is sent.
  task automatic mshr_step(output bit sent);
    sent = 1'b0;
    for (int unsigned k = 0; k < 3; k++) begin
      automatic int unsigned st = (mshr_st + k) % 3;
      automatic hint_e h = mshr_hint(st);
      automatic elm_pkg::elm_snoop_op_e op = elm_pkg::elm_snoop_op_e'(mshr_op[st]);
      // an invalidate outside the agent region would lose the core's data (+snoop_no_inv)
      automatic bit inv_ok = !no_inv || (op != elm_pkg::SnoopInv) || line_in_agent(hint_line[h]);
      if (!sent && hint_valid[h] && inv_ok) begin
        send(op, hint_line[h]);
        sent = 1'b1;
        mshr_op[st] = (mshr_op[st] + 1) % 3;
        mshr_st = (st + 1) % 3;
        n_mshr++;
      end
    end
  endtask

  // Next snoop of the agent's protocol, if any; returns 1 when one is sent
  task automatic agent_step(output bit sent);
    line_t l;
    sent = 1'b0;
    case (ag_state)
      AgIdle: begin
        if (cycle >= longint'(AgentStartCycles)) begin
          ag_round = 1;
          ag_idx = 0;
          ag_state = AgData;
        end
      end
      AgData: begin
        l = flag_line() + line_t'(ag_idx) + line_t'(1);
        send((rnd(2) != 0) ? elm_pkg::SnoopInv : elm_pkg::SnoopCleanInv, l);
        sent = 1'b1;
        ag_idx++;
        if (ag_idx == ag_ndata) ag_state = AgFlag;
      end
      AgFlag: begin
        ag_flag = ag_round;
        send(elm_pkg::SnoopInv, flag_line());
        sent = 1'b1;
        ag_cnt = 0;
        ag_state = AgAck;
      end
      AgAck: begin
        ag_cnt++;
        if (ack_data_i >= 64'(ag_round) && ack_data_i < 64'(ag_rounds + 1)) begin
          $display("INFO %m: agent round %0d acknowledged at cycle %0d", ag_round, cycle);
          ag_round++;
          ag_idx = 0;
          ag_state = (ag_round > ag_rounds) ? AgDone : AgData;
        end else if (ag_cnt >= AckPollCycles) begin
          ag_cnt = 0;
          send(elm_pkg::SnoopClean, line_t'(ack_addr[AddrW-1:6]));
          sent = 1'b1;
        end
      end
      default: ;
    endcase
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o <= '0;
      cd_valid_o <= 1'b0;
      wr_valid_o <= 1'b0;
      fclean_done_o <= 1'b0;
      fclean_done_line_o <= '0;
      fc_q.delete();
      ac_fclean = 1'b0;
      cd_fclean = 1'b0;
      n_fclean = 0;
      ac_out.delete();
      cd_left = 0;
      n_sent = 0;
      n_cr = 0;
      n_cd = 0;
      n_timed = 0;
      n_agent_wr = 0;
      hint_rr = 0;
      ag_state = AgIdle;
      ag_round = 0;
      ag_flag = 0;
      ag_busy = 1'b0;
      wseq = 0;
      cycle = 0;
      fl_idx = 0;
      race_line = '0;
      n_race = 0;
      resv_new = 1'b0;
      resv_prev = 1'b0;
      resv_prev_line = '0;
      n_resv = 0;
      mshr_st = 0;
      for (int s = 0; s < 3; s++) mshr_op[s] = 0;
      n_mshr = 0;
      cd_wait = 0;
      cd_late = 1'b0;
      ac_wait = 0;
      rst_ac_pend = rst_ac_on;
      ac_reset = 1'b0;
      ac_wfi = 1'b0;
      wfi_st = wfi_on ? WfiWait : WfiDone;
      wfi_k = 0;
      wfi_t = 0;
      sleep_prev = 1'b0;
      wake_irq_o <= 1'b0;
    end else begin
      cycle++;
      wr_valid_o <= 1'b0;
      fclean_done_o <= 1'b0;
      if (fclean_valid_i) fc_q.push_back(fclean_line_i);
      if (req_o.ac_valid && rsp_i.ac_ready) begin
        automatic out_t o;
        o.ac = req_o.ac;
        o.fclean = ac_fclean;
        o.agent_wr = !ac_fclean && inv_op(req_o.ac.op) && line_in_agent(req_o.ac.line_addr);
        o.t_ac = cycle;
        o.late = 1'b0;
        o.reset_ac = ac_reset;
        if (ac_wfi) begin
          $display("INFO %m: WFI round %0d: op %0d line %h taken at cycle %0d", wfi_k, req_o.ac.op,
                   {req_o.ac.line_addr, 6'd0}, cycle);
        end
        ac_out.push_back(o);
        n_sent++;
      end
      if (rsp_i.cr_valid && req_o.cr_ready) begin
        if (ac_out.size() == 0) begin
          snoop_error("CR without an outstanding AC");
        end else begin
          automatic out_t o = ac_out.pop_front();
          check_cr(o, rsp_i.cr);
          if (cycle - o.t_ac > lat_max) lat_max = cycle - o.t_ac;
          if (wfi_on) begin
            $display("INFO %m: CR of line %h at cycle %0d, %0d cycles after its AC (%s)", {
                     o.ac.line_addr, 6'd0}, cycle, cycle - o.t_ac,
                     rsp_i.cr.data_follows ? "data follows" : "no data");
          end
          cd_line = o.ac.line_addr;
          cd_agent_wr = o.agent_wr;
          cd_fclean = o.fclean;
          if (!rsp_i.cr.data_follows && o.agent_wr) agent_write(o.ac.line_addr);
          if (!rsp_i.cr.data_follows && o.fclean) begin
            fclean_done_o <= 1'b1;
            fclean_done_line_o <= o.ac.line_addr;
          end
        end
        if (cd_left != 0) snoop_error("CR before the CD beats of the previous response");
        if (rsp_i.cr.data_follows) cd_left = CdBeats;
        n_cr++;
      end
      cd_valid_o <= rsp_i.cd_valid && req_o.cd_ready && (cd_left != 0);
      if (rsp_i.cd_valid && req_o.cd_ready) begin
        if (cd_left == 0) begin
          snoop_error("CD beat without a CR with data_follows");
        end else begin
          cd_addr_o <= {cd_line, 6'(16 * (CdBeats - cd_left))};
          cd_data_o <= rsp_i.cd.data;
          cd_left--;
          if (rsp_i.cd.last != (cd_left == 0)) snoop_error("CD last on the wrong beat");
          if (cd_left == 0 && cd_agent_wr) agent_write(cd_line);
          if (cd_left == 0 && cd_fclean) begin
            fclean_done_o <= 1'b1;
            fclean_done_line_o <= cd_line;
          end
        end
        n_cd++;
      end
      ag_busy = (ac_out.size() != 0) || (cd_left != 0);
      if (hint_valid[HintReserved] && (!resv_prev || hint_line[HintReserved] != resv_prev_line))
        resv_new = 1'b1;
      if (!hint_valid[HintReserved]) resv_new = 1'b0;
      resv_prev = hint_valid[HintReserved];
      resv_prev_line = hint_line[HintReserved];
      ac_wait = (req_o.ac_valid && !rsp_i.ac_ready) ? ac_wait + 1 : 0;
      if (ac_wait > ac_wait_max) ac_wait_max = ac_wait;
      if (cr_max != 0) check_timing();
      if (wfi_on) wfi_step();
      if (!req_o.ac_valid || rsp_i.ac_ready) begin
        automatic bit sent = 1'b0;
        req_o.ac_valid <= 1'b0;
        ac_fclean = 1'b0;
        ac_reset = 1'b0;
        ac_wfi = 1'b0;
        if (rst_ac_pend) begin
          // the first edge out of reset: the L2 may present an AC from here on
          send(elm_pkg::SnoopInv, rst_ac_line);
          ac_reset = 1'b1;
          rst_ac_pend = 1'b0;
        end else if (fc_q.size() != 0) begin
          // a fetch read waits for this clean: it goes before every other snoop
          send(elm_pkg::SnoopClean, fc_q.pop_front());
          ac_fclean = 1'b1;
          n_fclean++;
        end else if (wfi_st == WfiDelay && cycle - wfi_t >= longint'(wfi_delay)) begin
          send(wfi_op(wfi_k), wfi_line + line_t'(wfi_stride[AddrW-1:6] * wfi_k));
          ac_wfi = 1'b1;
          wfi_t = cycle;
          wfi_st = WfiTimer;
        end else if (flush_i) begin
          // one clean per listed line, each after the previous is answered
          if (!ag_busy && !req_o.ac_valid && fl_idx < final_lines.size()) begin
            send(elm_pkg::SnoopClean, final_lines[fl_idx]);
            fl_idx++;
          end
        end else begin
          // the agent's protocol snoops wait for the previous snoop to end, so that its writes
          // reach memory in protocol order (data lines before the flag)
          if (agent_proto && !ag_busy && !req_o.ac_valid) agent_step(sent);
          // race: an agent line whose refill forwarded a beat to a load is invalidated at once
          // reservation: every new LR reservation on an agent line is invalidated at once (the
          // core holds the snoop for its bound, so the SC of a short LR/SC sequence succeeds)
          if (!sent && resv_on && resv_new && line_in_agent(hint_line[HintReserved])) begin
            send((rnd(2) != 0) ? elm_pkg::SnoopInv : elm_pkg::SnoopCleanInv,
                 hint_line[HintReserved]);
            sent = 1'b1;
            resv_new = 1'b0;
            n_resv++;
          end
          if (!sent && race && hint_valid[HintRefillFwd] && line_in_agent(
                  hint_line[HintRefillFwd]
              ) && hint_line[HintRefillFwd] != race_line) begin
            race_line = hint_line[HintRefillFwd];
            send((rnd(2) != 0) ? elm_pkg::SnoopInv : elm_pkg::SnoopCleanInv, race_line);
            sent = 1'b1;
            n_race++;
          end
          if (!sent && mshr_pct != 0 && !ag_busy && !req_o.ac_valid && rnd(100) < mshr_pct) begin
            mshr_step(sent);
          end
          if (!sent && pct != 0 && (timed_pct != 0 || agent_on) && rnd(100) < pct) begin
            automatic line_t l = base_line + line_t'(rnd(WindowLines));
            if (timed_pct != 0 && rnd(100) < timed_pct) begin
              automatic line_t h;
              if (pick_hint(h)) begin
                l = h;
                n_timed++;
              end
            end
            send(pick_op(l), l);
          end else if (!sent && pct != 0 && !(timed_pct != 0 || agent_on) && rnd(100) < pct) begin
            // plain random snoops: the same draws as before the agent and the hints existed
            req_o.ac_valid <= 1'b1;
            req_o.ac.op <= no_inv ? elm_pkg::elm_snoop_op_e'(1 + rnd(2)) :
                                    elm_pkg::elm_snoop_op_e'(rnd(3));
            req_o.ac.line_addr <= base_line + line_t'(rnd(WindowLines));
          end
        end
      end
      req_o.cr_ready <= rnd(100) < ready_pct;
      req_o.cd_ready <= rnd(100) < ready_pct;
    end
  end

  assign error_o = (err_cnt != 0);
  assign open_o = req_o.ac_valid || (ac_out.size() != 0);
  assign ack_addr_o = ack_addr;
  assign flush_done_o = flush_i && (fl_idx >= final_lines.size()) && !req_o.ac_valid &&
      (ac_out.size() == 0) && (cd_left == 0) && (fc_q.size() == 0);

  final begin
    if (n_sent != 0) begin
      $display("INFO %m: %0d snoops (%0d timed, %0d race, %0d reservation, %0d fetch clean), %s",
               n_sent, n_timed, n_race, n_resv, n_fclean, $sformatf("%0d CR, %0d CD beats", n_cr,
                                                                    n_cd));
      $display("INFO %m: %0d agent writes%s", n_agent_wr,
               no_mem_wr ? " (not written to memory: checker self-test)" : "");
    end
    if (mshr_pct != 0) $display("INFO %m: %0d MSHR-timed snoops", n_mshr);
    if (cr_max != 0 || rst_ac_on || wfi_on) begin
      $display("INFO %m: AC to CR handshake at most %0d cycles, %0d CR late (bound %0d)", lat_max,
               n_late, cr_max);
      $display("INFO %m: an AC waited for ac_ready at most %0d cycles", ac_wait_max);
    end
    if (wfi_on) $display("COVER snoop_wfi_rounds %0d", wfi_k);
    if (agent_proto) begin
      $display("COVER coh_agent_rounds_done %0d",
               (ag_state == AgDone) ? ag_rounds : ((ag_round > 0) ? ag_round - 1 : 0));
    end
  end

`ifndef SYNTHESIS
  a_ac_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_o.ac_valid && !rsp_i.ac_ready |=> req_o.ac_valid && $stable(
      req_o.ac
  ))
  else snoop_error("AC valid dropped or payload changed before ready");
  a_cr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_i.cr_valid && !req_o.cr_ready |=> rsp_i.cr_valid && $stable(
      rsp_i.cr
  ))
  else snoop_error("CR valid dropped or payload changed before ready");
  a_cd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_i.cd_valid && !req_o.cd_ready |=> rsp_i.cd_valid && $stable(
      rsp_i.cd
  ))
  else snoop_error("CD valid dropped or payload changed before ready");
`endif

endmodule
