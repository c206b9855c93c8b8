// elm_safety_records_props: properties of the safety unit's error records, bound into
// elm_safety_records (elm_safety_records_props_bind.sv) to see its queues' handshakes, the
// event register and the record table. With FORMAL (SymbiYosys, elm_safety_records.sby) each
// property is an immediate assertion over registered history; otherwise (Verilator) a
// concurrent assertion. Every input is free (no environment rule).
// Clears are free inputs too, in any cycle (an event that reaches the table in the cycle of a
// clear of its record must start that record anew).
// "Cleared" below: clr_sel_i, clr_all_i or clr_ovf_i in the previous cycle.
//   p_queue      per port, against a model of the queue occupancy: an event is refused only
//                when its queue holds QueueDepth events, and a queue with events offers one
//   p_drain      a queue is popped only with an event, and some queue is popped in every
//                cycle in which one holds an event (nothing waits behind an idle drain)
//   p_lost       a refused event sets the queue-overflow bit (unless cleared)
//   p_counted    an event at the table (not cleared) is counted once: the record with its
//                source and address counts one more (saturating at 0xFFFF), or a free record
//                takes it with count 1, or, with no free record, the table-overflow bit is set
//   p_sat        a valid record's count never decreases or wraps and grows by at most one
//                per cycle (unless cleared)
//   p_cnt_valid  a record is valid exactly when its count is not zero
//   p_unique     no two valid records share source and address
//   p_sticky     the overflow bits stay set until cleared
module elm_safety_records_props
  import elm_pkg::*;
#(
    parameter int unsigned NumRecords = 8,
    parameter int unsigned NumPorts   = NumErrPorts,
    parameter int unsigned QueueDepth = 4,
    localparam int unsigned RecIdxW   = (NumRecords > 1) ? $clog2(NumRecords) : 1
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input elm_err_event_t [NumPorts-1:0]        err_i,
    input logic                                 clr_sel_i,
    input logic                                 clr_all_i,
    input logic                                 clr_ovf_i,
    // internal state and handshakes
    input logic           [NumPorts-1:0]        q_in_ready,
    input logic           [NumPorts-1:0]        q_out_valid,
    input logic           [NumPorts-1:0]        q_pop,
    input logic                                 ev_valid_q,
    input elm_err_event_t                       ev_q,
    input logic           [NumRecords-1:0]      rec_valid_q,
    input elm_err_event_t [NumRecords-1:0]      rec_q,
    input logic           [NumRecords-1:0][15:0] rec_cnt_q,
    input logic                                 table_ovf_q,
    input logic                                 queue_ovf_q
);

  localparam logic [15:0] CountMax = 16'hFFFF;
  localparam int unsigned OccW = $clog2(QueueDepth + 1);

  logic [NumPorts-1:0][OccW-1:0] occ_q;
  logic                          clr_q;
  logic                          lost_q;
  logic                          ev_valid_prev_q;
  elm_err_event_t                ev_prev_q;
  logic [NumRecords-1:0]         valid_prev_q;
  elm_err_event_t [NumRecords-1:0] rec_prev_q;
  logic [NumRecords-1:0][15:0]   cnt_prev_q;
  logic                          tovf_prev_q;
  logic                          qovf_prev_q;
  logic                          past_q;  // one cycle out of reset: the history is valid
  logic [NumPorts-1:0]           lost;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_lost
    assign lost[p] = err_i[p].valid && !q_in_ready[p];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q  <= '0;
      past_q <= 1'b0;
    end else begin
      past_q <= 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        occ_q[p] <= occ_q[p] + OccW'(err_i[p].valid && q_in_ready[p]) - OccW'(q_pop[p]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    clr_q           <= clr_sel_i || clr_all_i || clr_ovf_i;
    lost_q          <= |lost;
    ev_valid_prev_q <= ev_valid_q;
    ev_prev_q       <= ev_q;
    valid_prev_q    <= rec_valid_q;
    rec_prev_q      <= rec_q;
    cnt_prev_q      <= rec_cnt_q;
    tovf_prev_q     <= table_ovf_q;
    qovf_prev_q     <= queue_ovf_q;
  end

  // count plus one, saturating at CountMax
  function automatic logic [15:0] sat_inc(logic [15:0] c);
    return (c == CountMax) ? CountMax : c + 16'd1;
  endfunction

  logic p_queue, p_drain, p_lost, p_counted, p_sat, p_cnt_valid, p_unique, p_sticky;

  always_comb begin
    p_queue = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      if (32'(occ_q[p]) > QueueDepth) p_queue = 1'b0;
      if (q_in_ready[p] != (32'(occ_q[p]) < QueueDepth)) p_queue = 1'b0;
      if (q_out_valid[p] != (occ_q[p] != '0)) p_queue = 1'b0;
    end
  end

  // at most one pop: clearing the lowest set bit leaves nothing
  assign p_drain = ((q_pop & ~q_out_valid) == '0) && ((q_out_valid == '0) || (q_pop != '0)) &&
      ((q_pop & (q_pop - NumPorts'(1))) == '0);
  assign p_lost = !past_q || !lost_q || clr_q || queue_ovf_q;
  assign p_sticky = !past_q || clr_q || ((!tovf_prev_q || table_ovf_q) &&
                                          (!qovf_prev_q || queue_ovf_q));

  always_comb begin
    logic matched;
    logic taken;
    logic all_valid;
    matched   = 1'b0;
    taken     = 1'b0;
    all_valid = &valid_prev_q;
    p_counted = 1'b1;
    if (past_q && ev_valid_prev_q && !clr_q) begin
      for (int r = 0; r < NumRecords; r++) begin
        if (valid_prev_q[r] && rec_prev_q[r].src == ev_prev_q.src &&
            rec_prev_q[r].addr == ev_prev_q.addr) begin
          matched = 1'b1;
          if (rec_cnt_q[r] != sat_inc(cnt_prev_q[r])) p_counted = 1'b0;
        end
        if (!valid_prev_q[r] && rec_valid_q[r] && rec_cnt_q[r] == 16'd1 &&
            rec_q[r].src == ev_prev_q.src && rec_q[r].addr == ev_prev_q.addr) begin
          taken = 1'b1;
        end
      end
      if (!matched && !(all_valid ? table_ovf_q : taken)) p_counted = 1'b0;
    end
  end

  always_comb begin
    p_sat = 1'b1;
    p_cnt_valid = 1'b1;
    p_unique = 1'b1;
    for (int r = 0; r < NumRecords; r++) begin
      if (rec_valid_q[r] != (rec_cnt_q[r] != '0)) p_cnt_valid = 1'b0;
      if (past_q && !clr_q && valid_prev_q[r] &&
          (!rec_valid_q[r] || rec_cnt_q[r] < cnt_prev_q[r] ||
           rec_cnt_q[r] > cnt_prev_q[r] + 16'd1)) begin
        p_sat = 1'b0;
      end
      for (int s = r + 1; s < NumRecords; s++) begin
        if (rec_valid_q[r] && rec_valid_q[s] && rec_q[r].src == rec_q[s].src &&
            rec_q[r].addr == rec_q[s].addr) begin
          p_unique = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (p_queue);
      assert (p_drain);
      assert (p_lost);
      assert (p_counted);
      assert (p_sat);
      assert (p_cnt_valid);
      assert (p_unique);
      assert (p_sticky);
    end
  end
`else
  p_queue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_queue)
  else $error("elm_safety_records_props: queue refuses or hides an event with room");
  p_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_drain)
  else $error("elm_safety_records_props: drain pops an empty queue or idles");
  p_lost_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_lost)
  else $error("elm_safety_records_props: a refused event left no overflow bit");
  p_counted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_counted)
  else $error("elm_safety_records_props: an event was not counted, recorded or flagged");
  p_sat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_sat)
  else $error("elm_safety_records_props: record count decreased, wrapped or jumped");
  p_cnt_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_cnt_valid)
  else $error("elm_safety_records_props: record valid bit and count disagree");
  p_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_unique)
  else $error("elm_safety_records_props: two records with the same source and address");
  p_sticky_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_sticky)
  else $error("elm_safety_records_props: an overflow bit dropped without a clear");
`endif

endmodule
