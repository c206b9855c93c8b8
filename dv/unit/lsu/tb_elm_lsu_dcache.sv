// tb_elm_lsu_dcache: D-cache model for the LSU unit testbench. The memory starts as
// tb_elm_lsu_model::init_byte (the shared window of the snoop test as version 0).
// Loads: a random nack (replay) is drawn per pipe and cycle; otherwise a load hits. With
// +lsu_miss the model keeps a set of present lines (empty at reset, random evictions): a
// load to an absent line allocates one of NumMshr MSHRs (or merges into the line's MSHR
// while the beat of its bank is still to come, or comes in this cycle) and gets miss_ok,
// else a nack. After a random refill latency (up to +lsu_refill_lat, default 30 cycles) the
// MSHR broadcasts four beats, one per cycle, critical row first, with the memory data of
// that cycle; the line is present after the last beat.
// Stores are accepted with random back-pressure and written at once, so a load whose M2 or
// beat comes after the acceptance sees the store (the LSU's assumption on the D-cache). With
// +lsu_mb each accepted store also stays pending for 1 to +lsu_mb_lat (default 8) cycles, as
// in a merge buffer: st_idle_o is low while one is pending, and a load to the set and bank
// (address [11:4]) of a pending store is nacked, as the D-cache does.
// Snoops (+lsu_snoop): another agent writes a whole line of the shared window (every byte
// becomes the line's new version number) and the line is invalidated in the same cycle,
// with snoop_inv_valid_o; lines under refill are not snooped.
// Atomic port: LR, SC and AMOs performed on the memory one cycle after acceptance, with the
// reservation of one line (set by LR, cleared by SC, a snoop of the line or resv_clear_i).
module tb_elm_lsu_dcache #(
    parameter int unsigned     NP          = 2,
    parameter int unsigned     NumMshr     = 8,
    parameter int unsigned     NackPct     = 10,
    parameter int unsigned     StBusyPct   = 30,
    parameter longint unsigned SnoopBase   = 64'h8000_2000,
    parameter int unsigned     SnoopLines  = 2
) (
    // clock and reset
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // load pipes (tag in M2, response in the same cycle) and refill beats
    input  elm_pkg::elm_dc_ld_tag_t [NP-1:0]        tag_i,
    output elm_pkg::elm_dc_ld_rsp_t [NP-1:0]        rsp_o,
    output elm_pkg::elm_dc_refill_t                 refill_o,
    // committed stores
    input  logic                                    st_valid_i,
    input  elm_pkg::elm_dc_st_req_t                 st_req_i,
    output logic                                    st_ready_o,
    output logic                                    st_idle_o,
    // snoop invalidation of a line
    output logic                                    snoop_valid_o,
    output logic [elm_pkg::PaddrW-1:elm_pkg::LineOffW] snoop_line_o,
    // atomic port
    input  logic                                    dca_valid_i,
    input  elm_pkg::elm_dca_req_t                   dca_req_i,
    output logic                                    dca_ready_o,
    output elm_pkg::elm_dca_rsp_t                   dca_rsp_o,
    input  logic                                    resv_clear_i
);
  import elm_isa_pkg::*;
  import elm_pkg::*;

  byte unsigned mem[longint unsigned];
  bit present[longint unsigned];  // by line number (address >> 6)
  int unsigned version[int unsigned];  // shared-window line -> version
  bit [NP-1:0] nack_q;
  bit miss_en;
  bit snoop_en;
  bit mb_en;
  int unsigned mb_lat;
  int unsigned mb_row[$];  // address [11:4] of the pending stores
  int unsigned mb_cnt[$];  // cycles each stays pending
  int unsigned refill_lat;
  int unsigned snoop_per_mille;
  int unsigned evict_per_mille;
  // Counters printed by the testbench
  int unsigned n_miss;
  int unsigned n_merge;
  int unsigned n_beats;
  int unsigned n_snoop;
  int unsigned n_atomic;
  int unsigned n_mb_nack;

  // MSHRs
  bit              m_valid [NumMshr];
  longint unsigned m_line  [NumMshr];
  int unsigned     m_crit  [NumMshr];
  int unsigned     m_wait  [NumMshr];
  int unsigned     m_sched [NumMshr];  // beats scheduled, the one on refill_o included

  // Reservation and atomic response
  bit              resv_valid;
  longint unsigned resv_line;
  bit              dca_busy_q;
  elm_dca_req_t    dca_req_q;

  function automatic byte unsigned rd(longint unsigned a);
    return mem.exists(a) ? mem[a] : tb_elm_lsu_model::init_byte(a);
  endfunction

  function automatic longint unsigned rd64(longint unsigned a, int unsigned n);
    longint unsigned v;
    v = 0;
    for (int unsigned b = 0; b < n; b++) v |= longint'(rd(a + longint'(b))) << (8 * b);
    return v;
  endfunction

  function automatic bit mb_hit(logic [elm_pkg::PaddrW-1:0] a);
    foreach (mb_row[k]) begin
      if (mb_row[k] == int'(a[11:4])) return 1;
    end
    return 0;
  endfunction

  assign st_idle_o = mb_row.size() == 0;

  function automatic bit in_snoop_window(longint unsigned a);
    return (a >= SnoopBase) && (a < SnoopBase + 64 * SnoopLines);
  endfunction

  initial begin
    miss_en = $test$plusargs("lsu_miss");
    snoop_en = $test$plusargs("lsu_snoop");
    mb_en = $test$plusargs("lsu_mb");
    if (!$value$plusargs("lsu_mb_lat=%d", mb_lat)) mb_lat = 8;
    n_mb_nack = 0;
    if (!$value$plusargs("lsu_refill_lat=%d", refill_lat)) refill_lat = 30;
    if (!$value$plusargs("lsu_snoop_per_mille=%d", snoop_per_mille)) snoop_per_mille = 20;
    if (!$value$plusargs("lsu_evict_per_mille=%d", evict_per_mille)) evict_per_mille = 150;
    for (int unsigned m = 0; m < NumMshr; m++) m_valid[m] = 0;
    for (longint unsigned a = SnoopBase; a < SnoopBase + 64 * SnoopLines; a++) mem[a] = 0;
    for (int unsigned l = 0; l < SnoopLines; l++) version[l] = 0;
    resv_valid = 0;
    n_miss = 0;
    n_merge = 0;
    n_beats = 0;
    n_snoop = 0;
    n_atomic = 0;
  end

  // ---------------------------------------------------------------------------------------------
  // Load responses: hit, miss accepted (new or merged MSHR) or nack
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    RspHit,
    RspNew,
    RspMerge,
    RspNack
  } rsp_kind_e;

  // Position of a bank in the wrap order of an MSHR, and whether its beat is still to come
  // (or on refill_o in this cycle).
  function automatic bit beat_to_come(int unsigned m, int unsigned bank);
    int unsigned pos;
    int unsigned past;
    pos  = (bank + 4 - m_crit[m]) % 4;
    past = m_sched[m] - ((refill_o.valid && (refill_o.mshr_id == 3'(m))) ? 1 : 0);
    return pos >= past;
  endfunction

  // Decisions of the pipes in order; a pipe sees the MSHR a lower pipe allocates.
  function automatic void decide(output rsp_kind_e kind[NP], output int unsigned id[NP]);
    bit taken[NumMshr];
    longint unsigned new_line[NumMshr];
    for (int unsigned m = 0; m < NumMshr; m++) taken[m] = m_valid[m];
    for (int unsigned p = 0; p < NP; p++) begin
      automatic longint unsigned line = longint'(tag_i[p].paddr) >> 6;
      automatic int unsigned bank = int'(tag_i[p].paddr[5:4]);
      kind[p] = RspNack;
      id[p] = 0;
      if (nack_q[p] || !tag_i[p].valid || mb_hit(tag_i[p].paddr)) begin
        kind[p] = RspNack;
      end else if (!miss_en || present.exists(line)) begin
        kind[p] = RspHit;
      end else begin
        automatic int found = -1;
        for (int unsigned m = 0; m < NumMshr; m++) begin
          if (m_valid[m] && (m_line[m] == line)) found = int'(m);
          if (!m_valid[m] && taken[m] && (new_line[m] == line)) found = int'(m);
        end
        if (found >= 0) begin
          if (!m_valid[found] || beat_to_come(found, bank)) begin
            kind[p] = RspMerge;
            id[p] = found;
          end
        end else if (tag_i[p].cacheable) begin
          for (int unsigned m = 0; m < NumMshr; m++) begin
            if (!taken[m] && (kind[p] == RspNack)) begin
              taken[m] = 1;
              new_line[m] = line;
              kind[p] = RspNew;
              id[p] = m;
            end
          end
        end
      end
    end
  endfunction

  always_comb begin
    rsp_kind_e   kind[NP];
    int unsigned id  [NP];
    decide(kind, id);
    for (int p = 0; p < NP; p++) begin
      rsp_o[p] = '0;
      rsp_o[p].hit = kind[p] == RspHit;
      rsp_o[p].miss_ok = (kind[p] == RspNew) || (kind[p] == RspMerge);
      rsp_o[p].mshr_id = 3'(id[p]);
      rsp_o[p].nack = kind[p] == RspNack;
      for (int b = 0; b < 16; b++) begin
        rsp_o[p].data[8*b+:8] = rd(longint'({tag_i[p].paddr[55:4], 4'h0}) + longint'(b));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // State: MSHRs and beats, stores, evictions, snoops, atomics
  // ---------------------------------------------------------------------------------------------
  function automatic longint unsigned amo_result(logic [4:0] op, longint unsigned old,
                                                 longint unsigned src, bit word);
    longint signed so;
    longint signed ss;
    so = word ? longint'(int'(old[31:0])) : longint'(old);
    ss = word ? longint'(int'(src[31:0])) : longint'(src);
    case (op)
      F5AmoSwap: return src;
      F5AmoAdd:  return old + src;
      F5AmoXor:  return old ^ src;
      F5AmoAnd:  return old & src;
      F5AmoOr:   return old | src;
      F5AmoMin:  return (so < ss) ? old : src;
      F5AmoMax:  return (so > ss) ? old : src;
      F5AmoMinu: return ((word ? {32'd0, old[31:0]} : old) < (word ? {32'd0, src[31:0]} : src)) ?
                        old : src;
      F5AmoMaxu: return ((word ? {32'd0, old[31:0]} : old) > (word ? {32'd0, src[31:0]} : src)) ?
                        old : src;
      default:   return old;
    endcase
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_o <= '0;
      snoop_valid_o <= 1'b0;
      snoop_line_o <= '0;
      st_ready_o <= 1'b0;
      dca_ready_o <= 1'b0;
      dca_rsp_o <= '0;
      dca_busy_q <= 1'b0;
      nack_q <= '0;
      for (int unsigned m = 0; m < NumMshr; m++) m_valid[m] = 0;
    end else begin
      rsp_kind_e   kind[NP];
      int unsigned id  [NP];
      bit          beat_sent;
      decide(kind, id);
      // Pending stores of the merge buffer; a load nacked for one is counted
      for (int unsigned p = 0; p < NP; p++) begin
        if (tag_i[p].valid && !nack_q[p] && mb_hit(tag_i[p].paddr)) n_mb_nack++;
      end
      for (int k = mb_cnt.size() - 1; k >= 0; k--) begin
        if (mb_cnt[k] <= 1) begin
          mb_cnt.delete(k);
          mb_row.delete(k);
        end else begin
          mb_cnt[k]--;
        end
      end
      if (mb_en && st_valid_i && st_ready_o) begin
        mb_row.push_back(int'(st_req_i.paddr[11:4]));
        mb_cnt.push_back($urandom_range(mb_lat, 1));
      end
      // Stores accepted in this cycle
      if (st_valid_i && st_ready_o) begin
        for (int b = 0; b < 16; b++) begin
          if (st_req_i.be[b]) begin
            mem[longint'(st_req_i.paddr)+longint'(b)] = st_req_i.data[8*b+:8];
          end
        end
      end
      // The beat on refill_o this cycle completes its MSHR after the last one
      for (int unsigned m = 0; m < NumMshr; m++) begin
        if (m_valid[m] && (m_sched[m] == 4) && refill_o.valid && (refill_o.mshr_id == 3'(m))) begin
          present[m_line[m]] = 1;
          m_valid[m] = 0;
        end
      end
      // New MSHRs
      for (int unsigned p = 0; p < NP; p++) begin
        if (kind[p] == RspNew) begin
          m_valid[id[p]] = 1;
          m_line[id[p]]  = longint'(tag_i[p].paddr) >> 6;
          m_crit[id[p]]  = int'(tag_i[p].paddr[5:4]);
          m_wait[id[p]]  = $urandom_range(refill_lat);
          m_sched[id[p]] = 0;
          n_miss++;
        end
        if (kind[p] == RspMerge) n_merge++;
      end
      // Next beat: the lowest MSHR whose latency has passed
      refill_o <= '0;
      beat_sent = 0;
      for (int unsigned m = 0; m < NumMshr; m++) begin
        if (m_valid[m] && (m_wait[m] > 0)) begin
          m_wait[m]--;
        end else if (m_valid[m] && (m_sched[m] < 4) && !beat_sent) begin
          automatic int unsigned beat = (m_crit[m] + m_sched[m]) % 4;
          automatic elm_dc_refill_t r;
          r = '0;
          r.valid = 1'b1;
          r.mshr_id = 3'(m);
          r.beat = 2'(beat);
          for (int b = 0; b < 16; b++) begin
            r.data[8*b+:8] = rd((m_line[m] << 6) + longint'(beat) * 16 + longint'(b));
          end
          refill_o <= r;
          m_sched[m]++;
          beat_sent = 1;
          n_beats++;
        end
      end
      // Evictions of lines not under refill (the window and the shared window)
      if (miss_en && ($urandom_range(999) < evict_per_mille)) begin
        automatic
        longint unsigned
        line = (longint'($urandom_range(
            4
        )) + (longint'(64'h8000_0FC0) >> 6));
        if ($urandom_range(1) == 0)
          line = (SnoopBase >> 6) + longint'($urandom_range(SnoopLines - 1));
        if (present.exists(line)) present.delete(line);
      end
      // Snoop: another agent writes a line of the shared window and invalidates it here
      snoop_valid_o <= 1'b0;
      if (snoop_en && ($urandom_range(999) < snoop_per_mille)) begin
        automatic int unsigned l = $urandom_range(SnoopLines - 1);
        automatic longint unsigned line = (SnoopBase >> 6) + longint'(l);
        automatic bit busy = 0;
        for (int unsigned m = 0; m < NumMshr; m++) begin
          if (m_valid[m] && (m_line[m] == line)) busy = 1;
        end
        if (!busy && (version[l] < 250)) begin
          version[l]++;
          for (int b = 0; b < 64; b++) mem[(line<<6)+longint'(b)] = byte'(version[l]);
          if (present.exists(line)) present.delete(line);
          if (resv_valid && (resv_line == line)) resv_valid = 0;
          snoop_valid_o <= 1'b1;
          snoop_line_o <= (PaddrW - LineOffW)'(line);
          n_snoop++;
        end
      end
      // Atomic port: accept, perform one cycle later, respond
      dca_rsp_o <= '0;
      if (resv_clear_i) resv_valid = 0;
      if (dca_busy_q) begin
        automatic longint unsigned a = longint'(dca_req_q.paddr);
        automatic bit word = dca_req_q.size == 2'd2;
        automatic int unsigned n = word ? 4 : 8;
        automatic longint unsigned old = rd64(a, n);
        automatic longint unsigned nv = old;
        automatic bit fail = 0;
        automatic bit wr = 0;
        case (dca_req_q.op)
          DcaLr: begin
            resv_valid = 1;
            resv_line = a >> 6;
          end
          DcaSc: begin
            fail = !(resv_valid && (resv_line == (a >> 6)));
            resv_valid = 0;
            wr = !fail;
            nv = dca_req_q.wdata;
          end
          DcaAmo: begin
            wr = 1;
            nv = amo_result(dca_req_q.amo_op, old, dca_req_q.wdata, word);
          end
          default: ;
        endcase
        if (wr) begin
          for (int unsigned b = 0; b < n; b++) mem[a+longint'(b)] = byte'(nv >> (8 * b));
        end
        dca_rsp_o.valid  <= 1'b1;
        dca_rsp_o.client <= dca_req_q.client;
        dca_rsp_o.rdata  <= word ? 64'(longint'(int'(old[31:0]))) : old;
        dca_rsp_o.fail   <= fail;
        dca_busy_q <= 1'b0;
        n_atomic++;
      end else if (dca_valid_i && dca_ready_o) begin
        dca_req_q  <= dca_req_i;
        dca_busy_q <= 1'b1;
      end
      dca_ready_o <= !dca_busy_q && !(dca_valid_i && dca_ready_o) && ($urandom_range(3) != 0);
      for (int p = 0; p < NP; p++) begin
        nack_q[p] <= ($urandom_range(99) < NackPct);
      end
      st_ready_o <= ($urandom_range(99) >= StBusyPct);
    end
  end
endmodule
