// tb_elm_biu_timers: unit test of elm_biu_timers against tb_elm_biu_timers_ref.
// The testbench plays the BIU's ID pool: it grants free IDs at random, answers each
// transaction after a random latency or drops it, steps each termination (term_last after
// one to four cycles), and sends the late response of a quarantined ID after a random delay
// or never; an ID returns to the pool after its response, or after its late response and the
// end of its termination. Phases, each entered with a reset under traffic: several prescaler
// and limit settings; timers off (no ID may expire), then switched on; abandon pulses.
// Every cycle: quarantine, termination valid, ID and start equal the model's; a started ID
// had expired; a first expiry comes between timeout - 1 and timeout tick periods after the
// grant (the chapter's bound). Coverage counts at the end must be nonzero.
// NumIds is 16 (Application) or 4 (Management); PASS tb_elm_biu_timers is the last line.
module tb_elm_biu_timers #(
    parameter int unsigned NumIds = 16
);
  localparam int unsigned TimerW = 8;
  localparam int unsigned IdIdxW = (NumIds > 1) ? $clog2(NumIds) : 1;
  localparam int unsigned PhaseCycles = 6000;
  localparam int unsigned NumPhases = 7;

  logic              clk;
  logic              rst_n;
  logic [15:0]       tick_div;
  logic [TimerW-1:0] timeout;
  logic              abandon;
  logic [NumIds-1:0] busy;
  logic [NumIds-1:0] rsp_ids;
  logic              alloc;
  logic [IdIdxW-1:0] alloc_id;
  logic              late_done;
  logic [IdIdxW-1:0] late_id;
  logic              term_valid;
  logic [IdIdxW-1:0] term_id;
  logic              term_start;
  logic              term_last;
  logic [NumIds-1:0] quar;

  elm_biu_timers #(
      .NumIds(NumIds),
      .TimerW(TimerW)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .tick_div_i  (tick_div),
      .timeout_i   (timeout),
      .abandon_i   (abandon),
      .busy_i      (busy),
      .rsp_ids_i   (rsp_ids),
      .alloc_i     (alloc),
      .alloc_id_i  (alloc_id),
      .late_done_i (late_done),
      .late_id_i   (late_id),
      .term_valid_o(term_valid),
      .term_id_o   (term_id),
      .term_start_o(term_start),
      .term_last_i (term_last),
      .quar_o      (quar)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_elm_biu_timers_ref ref_model;

  // ID pool of the testbench
  bit       pool_busy[NumIds];
  longint   grant_at[NumIds];
  int       grant_timeout[NumIds];
  longint   rsp_at[NumIds];     // planned response cycle, -1: dropped
  longint   late_at[NumIds];    // late response cycle of a quarantined ID, -1: never
  bit       late_seen[NumIds];
  bit       first_exp_seen[NumIds];
  bit       rsp_now[NumIds];
  bit       busy_now[NumIds];
  int       term_len;
  int       term_age;
  longint   cyc;
  int       errors;
  // phase settings
  int       drop_pct;
  int       never_pct;
  int       alloc_pct;
  bit       abandon_phase;
  // coverage
  int       n_start;
  int       n_late;
  int       n_reuse;
  int       n_race;
  int       n_abandon;
  int       n_off_long;
  int       n_never;
  int       n_bound;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic int unsigned period();
    return 32'(tick_div) + 1;
  endfunction

  // Settings of phase k: prescaler, limit, drop rate
  task automatic set_phase(int k);
    abandon_phase = 1'b0;
    drop_pct = 25;
    never_pct = 15;
    alloc_pct = 30;
    case (k)
      0: begin
        tick_div = 16'd0;
        timeout = 8'd3;
      end
      1: begin
        tick_div = 16'd4;
        timeout = 8'd5;
      end
      2: begin
        tick_div = 16'd2;
        timeout = 8'd0;
      end  // off, switched on mid-phase
      3: begin
        tick_div = 16'd9;
        timeout = 8'd200;
        abandon_phase = 1'b1;
      end
      4: begin
        tick_div = 16'd1;
        timeout = 8'd1;
      end
      5: begin
        tick_div = 16'd299;
        timeout = 8'd2;
        alloc_pct = 5;
      end
      default: begin
        tick_div = 16'd3;
        timeout = 8'd255;
        drop_pct = 60;
        alloc_pct = 60;
      end
    endcase
    ref_model.tick_div = 32'(tick_div);
    ref_model.timeout = 32'(timeout);
  endtask

  function automatic longint resp_latency();
    int unsigned lim;
    lim = (timeout == 0) ? 40 : (32'(timeout) + 1) * period();
    // mostly well inside the limit, sometimes near it or past it (then it arrives late)
    case ($urandom_range(
        9
    ))
      0: return longint'(lim) - 2 + longint'($urandom_range(4));
      1: return longint'(lim) + longint'($urandom_range(3 * lim));
      default: return 1 + longint'($urandom_range(lim / 2 + 1));
    endcase
  endfunction

  // Drive the inputs of the cycle (after the rising edge)
  task automatic drive();
    int free_ids[$];
    bit any_quar;
    alloc = 1'b0;
    alloc_id = '0;
    late_done = 1'b0;
    late_id = '0;
    rsp_ids = '0;
    term_last = 1'b0;
    abandon = abandon_phase && ($urandom_range(999) < 3);
    any_quar = 1'b0;
    for (int i = 0; i < NumIds; i++) begin
      rsp_now[i] = 1'b0;
      busy_now[i] = pool_busy[i];
      any_quar |= ref_model.quar[i];
    end
    // responses: normal ones, and at most one late response per cycle
    for (int i = 0; i < NumIds; i++) begin
      if (!pool_busy[i]) continue;
      if (!ref_model.quar[i] && !(ref_model.term_active && ref_model.term_id == i) &&
          (rsp_at[i] == cyc)) begin
        rsp_now[i] = 1'b1;
      end else if (ref_model.quar[i] && !late_seen[i] && (late_at[i] >= 0) &&
                   (late_at[i] <= cyc) && !late_done) begin
        rsp_now[i] = 1'b1;
        late_done = 1'b1;
        late_id = IdIdxW'(i);
      end
    end
    for (int i = 0; i < NumIds; i++) rsp_ids[i] = rsp_now[i];
    // termination steps
    if (ref_model.term_active && !ref_model.start_pending) begin
      term_age++;
      term_last = (term_age >= term_len);
    end
    // a grant of a free ID
    for (int i = 0; i < NumIds; i++) begin
      if (!pool_busy[i]) free_ids.push_back(i);
    end
    if ((free_ids.size() != 0) && ($urandom_range(99) < alloc_pct)) begin
      int id;
      id = free_ids[$urandom_range(free_ids.size() - 1)];
      alloc = 1'b1;
      alloc_id = IdIdxW'(id);
      if (any_quar) n_reuse++;
    end
    for (int i = 0; i < NumIds; i++) busy[i] = pool_busy[i];
  endtask

  // Check the outputs of the cycle and advance the model and the pool (before the edge)
  task automatic check_and_step();
    bit bsy[];
    bit rsp[];
    bsy = new[NumIds];
    rsp = new[NumIds];
    for (int i = 0; i < NumIds; i++) begin
      bsy[i] = busy_now[i];
      rsp[i] = rsp_now[i];
    end
    ref_model.eval(bsy, rsp, abandon);
    if (term_start !== ref_model.start)
      fail($sformatf("term_start %0b, model %0b", term_start, ref_model.start));
    if (term_valid !== ref_model.term_active)
      fail($sformatf("term_valid %0b, model %0b", term_valid, ref_model.term_active));
    if (ref_model.term_active && (term_id != IdIdxW'(ref_model.term_id)))
      fail($sformatf("term_id %0d, model %0d", term_id, ref_model.term_id));
    for (int i = 0; i < NumIds; i++) begin
      if (quar[i] !== ref_model.quar[i])
        fail($sformatf("ID %0d quarantine %0b, model %0b", i, quar[i], ref_model.quar[i]));
      // a response in the cycle the ID would have expired
      if (rsp[i] && bsy[i] && !ref_model.quar[i] && (timeout != 0) && (ref_model.cnt[i] >= timeout))
        n_race++;
      // first expiry: the chapter's bound, in tick periods after the grant
      if (ref_model.expired[i] && !first_exp_seen[i]) begin
        first_exp_seen[i] = 1'b1;
        if (abandon) begin
          n_abandon++;
        end else if (grant_timeout[i] == int'(timeout)) begin
          longint d;
          d = cyc - grant_at[i] - 1;
          n_bound++;
          if ((d < (longint'(timeout) - 1) * longint'(period()) + 1) ||
              (d > longint'(timeout) * longint'(period())))
            fail($sformatf(
                 "ID %0d expired %0d cycles after its grant (limit %0d x %0d)",
                 i,
                 d + 1,
                 timeout,
                 period()
                 ));
        end
      end
      if (bsy[i] && (timeout == 0) && !ref_model.quar[i] && (cyc - grant_at[i] == 300))
        n_off_long++;
    end
    // pool updates of the cycle
    for (int i = 0; i < NumIds; i++) begin
      if (rsp[i] && !ref_model.quar[i]) begin
        pool_busy[i] = 1'b0;  // normal response: the ID is free from the next cycle
      end
      if (late_done && (late_id == IdIdxW'(i))) begin
        late_seen[i] = 1'b1;
        n_late++;
      end
    end
    if (ref_model.term_active && term_last && !ref_model.start_pending) begin
      // the termination ends; its ID returns once the late response has come
      if (late_seen[ref_model.term_id] || (late_done && late_id == IdIdxW'(ref_model.term_id)))
        pool_busy[ref_model.term_id] = 1'b0;
    end
    for (int i = 0; i < NumIds; i++) begin
      if (late_done && (late_id == IdIdxW'(i)) &&
          !(ref_model.term_active && (ref_model.term_id == i)))
        pool_busy[i] = 1'b0;
    end
    if (alloc) begin
      int id;
      id = int'(alloc_id);
      pool_busy[id] = 1'b1;
      grant_at[id] = cyc;
      grant_timeout[id] = int'(timeout);
      late_seen[id] = 1'b0;
      first_exp_seen[id] = 1'b0;
      rsp_at[id] = ($urandom_range(99) < drop_pct) ? -1 : cyc + resp_latency();
    end
    ref_model.advance(bsy, alloc, int'(alloc_id), late_done, int'(late_id), term_last);
  endtask

  // The termination that started last cycle: its ID (visible now) and its late response
  task automatic resolve_start();
    int id;
    if (!ref_model.start_pending) return;
    id = int'(term_id);
    if (!ref_model.resolve(id)) fail($sformatf("termination of ID %0d, which had not expired", id));
    n_start++;
    term_age = 0;
    term_len = 1 + $urandom_range(3);
    if (rsp_at[id] >= cyc) begin
      late_at[id] = rsp_at[id];  // the response comes, now late
    end else if ($urandom_range(99) < never_pct) begin
      late_at[id] = -1;  // never: the ID stays quarantined
      n_never++;
    end else begin
      late_at[id] = cyc + 1 + longint'($urandom_range(400));
    end
  endtask

  task automatic pool_reset();
    for (int i = 0; i < NumIds; i++) begin
      pool_busy[i] = 1'b0;
      rsp_at[i] = -1;
      late_at[i] = -1;
      late_seen[i] = 1'b0;
      first_exp_seen[i] = 1'b0;
      grant_at[i] = 0;
      grant_timeout[i] = 0;
    end
    term_age = 0;
    term_len = 1;
  endtask

  initial begin
    ref_model = new(NumIds, TimerW);
    errors = 0;
    cyc = 0;
    n_start = 0;
    n_late = 0;
    n_reuse = 0;
    n_race = 0;
    n_abandon = 0;
    n_off_long = 0;
    n_never = 0;
    n_bound = 0;
    busy = '0;
    rsp_ids = '0;
    alloc = 1'b0;
    alloc_id = '0;
    late_done = 1'b0;
    late_id = '0;
    term_last = 1'b0;
    abandon = 1'b0;
    pool_reset();
    for (int k = 0; k < NumPhases; k++) begin
      // reset under traffic (the pool is emptied with the design)
      rst_n = 1'b0;
      set_phase(k);
      pool_reset();
      ref_model.reset();
      busy = '0;
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      // each iteration models the cycle up to the next rising edge
      for (int c = 0; c < PhaseCycles; c++) begin
        cyc++;
        if ((k == 2) && (c == PhaseCycles / 2)) begin
          timeout = 8'd4;  // timers switched on: IDs counted meanwhile expire at once
          ref_model.timeout = 32'(timeout);
        end
        resolve_start();
        drive();
        #1;
        check_and_step();
        @(posedge clk);
        #1;
      end
      $display("phase %0d: tick_div %0d timeout %0d, terminations so far %0d", k, tick_div,
               timeout, n_start);
    end
    $display("terminations %0d, late responses %0d, never late %0d, grants while quarantined %0d",
             n_start, n_late, n_never, n_reuse);
    $display("bound checks %0d, abandon expiries %0d, response at the limit %0d, off and long %0d",
             n_bound, n_abandon, n_race, n_off_long);
    if (n_start == 0) fail("cover: no termination");
    if (n_late == 0) fail("cover: no late response");
    if (n_never == 0) fail("cover: no ID left quarantined");
    if (n_reuse == 0) fail("cover: no grant while an ID was quarantined");
    if (n_bound == 0) fail("cover: no expiry bound checked");
    if (n_abandon == 0) fail("cover: no abandon expiry");
    if (n_off_long == 0) fail("cover: no long transaction with the timers off");
    if (errors == 0) $display("PASS tb_elm_biu_timers");
    else $display("FAIL tb_elm_biu_timers: %0d errors", errors);
    $finish;
  end

endmodule
