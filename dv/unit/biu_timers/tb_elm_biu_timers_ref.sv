// tb_elm_biu_timers_ref: reference model of the BIU response timers, written from the bus
// interface chapter (response timers and ID quarantine): a prescaled tick every tick_div + 1
// cycles; per ID a count cleared at the grant and advanced on each tick while the ID is
// outstanding and not quarantined; an ID expires when its count reaches timeout (0 = off),
// or at once on abandon, unless its response arrives in that cycle or it is the ID being
// terminated; one termination at a time; an ID is quarantined from the start of its
// termination until its late response. eval() gives the expected outputs of a cycle from the
// state and the inputs of that cycle; advance() moves the state to the next cycle. Which
// expired ID is terminated first is the design's choice: resolve() takes it (the testbench
// reads it from term_id in the next cycle) after checking that it had expired.
class tb_elm_biu_timers_ref;
  int unsigned num_ids;
  int unsigned tick_div;
  int unsigned timeout;
  int unsigned max_cnt;
  // state
  int unsigned div;
  int unsigned cnt[];
  bit quar[];
  bit term_active;
  int unsigned term_id;
  bit start_pending;  // a termination started last cycle, its ID not yet known
  bit start_set[];    // the IDs that had expired then
  // expected outputs of the cycle
  bit tick;
  bit expired[];
  bit any_expired;
  bit start;

  function new(int unsigned n, int unsigned cnt_bits);
    num_ids = n;
    max_cnt = (1 << cnt_bits) - 1;
    cnt = new[n];
    quar = new[n];
    expired = new[n];
    start_set = new[n];
    reset();
  endfunction

  function void reset();
    div = 0;
    term_active = 0;
    term_id = 0;
    start_pending = 0;
    foreach (cnt[i]) begin
      cnt[i] = 0;
      quar[i] = 0;
    end
  endfunction

  // Expected outputs of the cycle (busy and rsp are the ID pool's inputs of the cycle).
  function void eval(bit busy[], bit rsp[], bit abandon);
    tick = (div == tick_div);
    any_expired = 0;
    for (int unsigned i = 0; i < num_ids; i++) begin
      expired[i] = busy[i] && !quar[i] && !rsp[i] && !(term_active && (term_id == i)) &&
          (abandon || ((timeout != 0) && (cnt[i] >= timeout)));
      any_expired |= expired[i];
    end
    start = !term_active && any_expired;
  endfunction

  // Next state (late: the late response of a quarantined ID; term_last ends the termination
  // in progress).
  function void advance(bit busy[], bit alloc, int unsigned alloc_id, bit late,
                        int unsigned late_id, bit term_last);
    for (int unsigned i = 0; i < num_ids; i++) begin
      if (alloc && (alloc_id == i)) cnt[i] = 0;
      else if (tick && busy[i] && !quar[i] && (cnt[i] != max_cnt)) cnt[i]++;
      if (late && (late_id == i)) quar[i] = 0;
      start_set[i] = expired[i];
    end
    if (start) begin
      term_active = 1;
      start_pending = 1;
    end else if (term_active && term_last) begin
      term_active = 0;
    end
    div = tick ? 0 : div + 1;
  endfunction

  // The ID of the termination that started last cycle: 1 when it had expired.
  function bit resolve(int unsigned id);
    start_pending = 0;
    term_id = id;
    quar[id] = 1;
    return start_set[id];
  endfunction
endclass
