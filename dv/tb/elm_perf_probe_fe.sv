// elm_perf_probe_fe: the cause of each cycle at rename (D1), summed over the front-end segment
// of the mispredict loop (elm_perf_probe_misp calls segment() with the cycles of the first
// correct-path rename and of the critical load's rename). Exactly one cause per cycle:
//   renamed a group from its start: full width, or narrow because its last instruction is
//     predicted taken, because the D0 window of two packets ended with both present (packet
//     boundary), or because only one packet was in the fetch queue (fetch short);
//   renamed the rest of a group that rename split (one checkpoint per cycle);
//   stalled with a group: no free checkpoint, integer or FP free list, or D2 waiting for the
//     ROB, an issue queue, the load queue or the store queue (the first lacking, in that order);
//   empty (D0 had nothing): an I-cache miss held in the last three cycles, else the latest
//     front-end redirect of the last six cycles (restart or I-cache refetch behind a resumed or
//     chased packet, the F1 taken-prediction bubble, an F3 correction, the chase stopped at a
//     packet into which an instruction straddles), else the fetch queue ran empty.
// The empty-cycle causes are an attribution by recency, not a trace of the missing packet.
// Prints (final): PERF misp_fe_cycles: n <loops> segment <avg> <cause> <avg> ... and the same
// for the loops whose segment is 15 cycles or more (PERF misp_fe_cycles_long). Testbench only.
module elm_perf_probe_fe #(
    parameter int unsigned W = 4
) (
    // clock and reset of the core
    input logic                                  clk_i,
    input logic                                  rst_ni,
    // D0: the group the front end presents, and a second packet in the fetch queue
    input logic                   [W-1:0]        fe_valid_i,
    input elm_pkg::elm_fetch_instr_t [W-1:0]     fe_instr_i,
    input logic                                  fe_ready_i,
    input logic                                  fq_second_i,
    // D1: the decode group, rename progress and its stall terms
    input logic                                  d1_valid_i,
    input logic                                  d1_fire_i,
    input logic                                  d1_rest_i,      // the rest of a split group
    input logic                                  d1_kill_i,
    input logic                                  d1_ckpt_ok_i,   // first uop selectable
    input logic                                  d1_int_ok_i,    // integer free list
    input logic                                  d1_fp_ok_i,     // FP free list
    input logic                                  d2_accept_i,
    // D2: the group waiting for dispatch and the receivers' free counts
    input logic                   [W-1:0]        d2_valid_i,
    input logic                   [W-1:0]        d2_to_int_i,
    input logic                   [W-1:0]        d2_to_mem_i,
    input logic                   [W-1:0]        d2_to_fp_i,
    input logic                   [W-1:0]        d2_to_ldq_i,
    input logic                   [W-1:0]        d2_to_stq_i,
    input logic                   [7:0]          rob_free_i,
    input logic                   [7:0]          int_iq_free_i,
    input logic                   [7:0]          mem_iq_free_i,
    input logic                   [7:0]          fp_iq_free_i,
    input logic                   [7:0]          ldq_free_i,
    input logic                   [7:0]          stq_free_i,
    // front end: redirects and the chase
    input logic                                  restart_i,      // flush or mispredict
    input logic                                  f1_redirect_i,  // F1 taken prediction
    input logic                                  f3_redirect_i,  // F3 correction applied in F0
    input logic                                  chase_q_i,      // a restart is being chased
    input logic                                  chase_go_i,
    input logic                                  chase_match_i,  // a slot holds its address
    input logic                                  straddle_i,     // last queued packet straddles
    input logic                                  ic_miss_i       // I-cache miss held
);
  typedef enum int {
    CRenFull,
    CRenTaken,
    CRenPacket,
    CRenFetch,
    CRenSplit,
    CStallCkpt,
    CStallFreeInt,
    CStallFreeFp,
    CStallRob,
    CStallIntIq,
    CStallMemIq,
    CStallFpIq,
    CStallLdq,
    CStallStq,
    CStallOther,
    CEmptyIcMiss,
    CEmptyRefetch,
    CEmptyF1,
    CEmptyF3,
    CEmptyStraddle,
    CEmptyFq,
    CKill,
    CBeyond,
    NumCause
  } cause_e;

  localparam string Names[NumCause] = '{
      "renamed_full",
      "narrow_taken",
      "narrow_packet_boundary",
      "narrow_fetch_short",
      "rename_split",
      "stall_checkpoint",
      "stall_free_int",
      "stall_free_fp",
      "stall_rob",
      "stall_int_iq",
      "stall_mem_iq",
      "stall_fp_iq",
      "stall_ldq",
      "stall_stq",
      "stall_other",
      "empty_icache_miss",
      "empty_refetch",
      "empty_f1_bubble",
      "empty_f3_correction",
      "empty_chase_straddle",
      "empty_fetch_queue",
      "kill",
      "not_recorded"
  };

  typedef enum int {
    EvNone,
    EvRefetch,
    EvF1,
    EvF3,
    EvStraddle
  } ev_e;

  localparam int unsigned RingW = 14;  // cycles of history kept
  localparam longint unsigned IcWindow = 3;
  localparam longint unsigned EvWindow = 6;

  longint unsigned cycle;
  cause_e          ring     [1 << RingW];
  cause_e          grp_why_q;    // D0 reason of the group now in decode
  ev_e             ev_q;         // latest front-end redirect and its cycle
  longint unsigned ev_cyc_q;
  longint unsigned ic_cyc_q;     // last cycle with an I-cache miss held
  bit              ic_seen_q;
  longint unsigned sum      [2][NumCause];  // all loops, loops of 15 cycles or more
  longint unsigned seg_sum  [2];
  longint unsigned n_seg    [2];

  function automatic int unsigned count(logic [W-1:0] v);
    int unsigned c = 0;
    for (int unsigned s = 0; s < W; s++) c += v[s];
    return c;
  endfunction

  function automatic void clear();
    foreach (sum[k, c]) sum[k][c] = 0;
    foreach (seg_sum[k]) begin
      seg_sum[k] = 0;
      n_seg[k]   = 0;
    end
  endfunction

  // The cycles [from, to) of one loop's segment
  function automatic void segment(longint unsigned from, longint unsigned to);
    automatic longint unsigned len = (to > from) ? to - from : 0;
    for (int k = 0; k < 2; k++) begin
      if (k == 1 && len < 15) break;
      n_seg[k]++;
      seg_sum[k] += len;
      for (longint unsigned c = from; c < to; c++) begin
        if (cycle - c < (64'd1 << RingW)) begin
          sum[k][ring[c[RingW-1:0]]]++;
        end else begin
          sum[k][CBeyond]++;
        end
      end
    end
  endfunction

  initial begin
    cycle = 1;  // the numbering of elm_perf_probe_misp: the first cycle after reset is 1
    clear();
  end

  // D0 reason of a group: why it is narrower than W
  cause_e d0_why;

  always_comb begin
    automatic int unsigned n = count(fe_valid_i);
    d0_why = CRenFull;
    if (n != 0 && n < W) begin
      if (fe_instr_i[n-1].pred_taken) d0_why = CRenTaken;
      else if (fq_second_i) d0_why = CRenPacket;
      else d0_why = CRenFetch;
    end
  end

  // D2 receiver that lacks room, first in the order ROB, queues, load queue, store queue
  cause_e d2_why;

  always_comb begin
    d2_why = CStallOther;
    if (count(d2_valid_i) > int'(rob_free_i)) d2_why = CStallRob;
    else if (count(d2_to_int_i) > int'(int_iq_free_i)) d2_why = CStallIntIq;
    else if (count(d2_to_mem_i) > int'(mem_iq_free_i)) d2_why = CStallMemIq;
    else if (count(d2_to_fp_i) > int'(fp_iq_free_i)) d2_why = CStallFpIq;
    else if (count(d2_to_ldq_i) > int'(ldq_free_i)) d2_why = CStallLdq;
    else if (count(d2_to_stq_i) > int'(stq_free_i)) d2_why = CStallStq;
  end

  cause_e cause;

  always_comb begin
    if (d1_kill_i) begin
      cause = CKill;
    end else if (d1_fire_i) begin
      cause = d1_rest_i ? CRenSplit : grp_why_q;
    end else if (d1_valid_i) begin
      if (!d1_ckpt_ok_i) cause = CStallCkpt;
      else if (!d1_int_ok_i) cause = CStallFreeInt;
      else if (!d1_fp_ok_i) cause = CStallFreeFp;
      else if (!d2_accept_i) cause = d2_why;
      else cause = CStallOther;
    end else if (ic_seen_q && (cycle - ic_cyc_q) <= IcWindow) begin
      cause = CEmptyIcMiss;
    end else if (ev_q != EvNone && (cycle - ev_cyc_q) <= EvWindow) begin
      case (ev_q)
        EvF1:       cause = CEmptyF1;
        EvF3:       cause = CEmptyF3;
        EvStraddle: cause = CEmptyStraddle;
        default:    cause = CEmptyRefetch;
      endcase
    end else begin
      cause = CEmptyFq;
    end
  end

  // Front-end event of this cycle, the strongest first
  ev_e ev_now;

  always_comb begin
    ev_now = EvNone;
    if (restart_i) ev_now = EvRefetch;
    else if (f3_redirect_i) ev_now = EvF3;
    else if (chase_q_i && !chase_go_i && chase_match_i && straddle_i) ev_now = EvStraddle;
    else if (chase_go_i || (chase_q_i && !chase_go_i)) ev_now = EvRefetch;
    else if (f1_redirect_i) ev_now = EvF1;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      ring[cycle[RingW-1:0]] <= cause;
      if (fe_valid_i[0] && fe_ready_i) grp_why_q <= d0_why;
      if (ev_now != EvNone) begin
        ev_q     <= ev_now;
        ev_cyc_q <= cycle;
      end
      if (ic_miss_i) begin
        ic_cyc_q  <= cycle;
        ic_seen_q <= 1'b1;
      end
      cycle <= cycle + 1;
    end else begin
      grp_why_q <= CRenFull;
      ev_q      <= EvNone;
      ev_cyc_q  <= 0;
      ic_cyc_q  <= 0;
      ic_seen_q <= 1'b0;
    end
  end

  final begin
    automatic string tag[2] = '{"misp_fe_cycles", "misp_fe_cycles_long"};
    for (int k = 0; k < 2; k++) begin
      automatic string line;
      line = $sformatf(
          "PERF %s: n %0d segment %0.2f",
          tag[k],
          n_seg[k],
          (n_seg[k] != 0) ? real'(seg_sum[k]) / real'(n_seg[k]) : 0.0
      );
      for (int c = 0; c < NumCause; c++) begin
        line = {
          line,
          $sformatf(
              " %s %0.2f", Names[c], (n_seg[k] != 0) ? real'(sum[k][c]) / real'(n_seg[k]) : 0.0
          )
        };
      end
      $display("%s", line);
    end
  end
endmodule
