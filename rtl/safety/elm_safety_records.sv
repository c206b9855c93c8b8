// elm_safety_records: error-event queue and the table of sticky error records.
// Function: every reporting port has its own elm_fifo (QueueDepth entries); a round-robin
// arbiter moves one event per cycle from the queues into the table. Merge rule: an event whose
// source and address equal those of a valid record counts in that record (saturating count,
// severity raised to the worse one, latest syndrome); otherwise it takes the lowest free
// record; with no free record the table-overflow bit is set. An event that reaches the table
// in the cycle of a software clear starts its record anew (no event is lost to a clear). A push
// into a full queue sets the
// queue-overflow bit; neither case drops an event without a trace.
// The payload of a record has no reset (datapath, written with an enable); the read view
// of an empty record is zero.
// Latency: an event reaches its queue's output one cycle after its port reports it and the
// table one cycle after the grant; a record read (rd_sel_i) is combinational.
// Handshake: the ports are one-cycle valid pulses (no back-pressure); clearing is a pulse.
// SVA: one-hot grant, no valid event is accepted into a full queue, no duplicate records.
module elm_safety_records
  import elm_pkg::*;
#(
    parameter int unsigned NumRecords = 8,
    parameter int unsigned NumPorts   = NumErrPorts,
    parameter int unsigned QueueDepth = 4,
    localparam int unsigned RecIdxW   = (NumRecords > 1) ? $clog2(NumRecords) : 1
) (
    // Clock and reset
    input  logic                          clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Error events from the units (one-cycle pulses)
    input  elm_err_event_t [NumPorts-1:0] err_i,
    // Record read (CSR view) and clearing
    input  logic           [RecIdxW-1:0]  rd_sel_i,
    output elm_err_event_t                rd_rec_o,    // valid = the record holds an error
    output logic           [15:0]         rd_count_o,
    output logic           [NumRecords-1:0] valid_o,
    input  logic                          clr_sel_i,   // clear the record rd_sel_i
    input  logic                          clr_all_i,   // clear every record and both overflows
    input  logic                          clr_ovf_i,   // clear both overflow bits
    // Overflow status
    output logic                          table_ovf_o, // an event found no free record
    output logic                          queue_ovf_o  // an event found its queue full
);

  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam logic [15:0] CountMax = 16'hFFFF;

  if (NumRecords < 1 || NumRecords > 16) begin : gen_chk_rec
    $fatal(1, "elm_safety_records: NumRecords must be 1..16 (one CSR select field)");
  end
  if (QueueDepth < 2) begin : gen_chk_depth
    $fatal(1, "elm_safety_records: QueueDepth must be at least 2");
  end

  // ---------------------------------------------------------------------------------------
  // Per-port queues and the round-robin drain
  // ---------------------------------------------------------------------------------------
  logic           [NumPorts-1:0] q_in_ready;
  logic           [NumPorts-1:0] q_out_valid;
  logic           [NumPorts-1:0] q_pop;
  elm_err_event_t [NumPorts-1:0] q_out;
  logic           [NumPorts-1:0] q_lost;
  logic           [NumPorts-1:0] gnt;
  logic           [PortIdxW-1:0] gnt_idx;
  logic                          gnt_valid;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_queue
    logic [$clog2(QueueDepth+1)-1:0] unused_count;

    elm_fifo #(
        .T          (elm_err_event_t),
        .Depth      (QueueDepth),
        .FallThrough(1'b0),
        .CheckIn    (1'b0)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (err_i[p].valid),
        .in_ready_o (q_in_ready[p]),
        .in_data_i  (err_i[p]),
        .out_valid_o(q_out_valid[p]),
        .out_ready_i(q_pop[p]),
        .out_data_o (q_out[p]),
        .count_o    (unused_count)
    );

    assign q_lost[p] = err_i[p].valid && !q_in_ready[p];
    assign q_pop[p]  = gnt[p];
  end

  elm_rr_arb #(
      .N(NumPorts)
  ) u_drain_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (q_out_valid),
      .advance_i(gnt_valid),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (gnt_valid)
  );

  // Registered head event (one cycle from the grant to the table update)
  logic           ev_valid_q;
  elm_err_event_t ev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gnt_valid) begin
      ev_q <= q_out[gnt_idx];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Record table: match, allocate, update
  // ---------------------------------------------------------------------------------------
  logic           [NumRecords-1:0] rec_valid_q;
  elm_err_event_t [NumRecords-1:0] rec_q;
  logic           [NumRecords-1:0][15:0] rec_cnt_q;
  logic           [NumRecords-1:0] match;
  logic                            match_any;
  logic           [RecIdxW-1:0]    match_idx;
  logic           [RecIdxW-1:0]    free_idx;
  logic                            no_free;
  logic                            merge;
  logic                            renew;
  logic                            alloc;
  logic                            alloc_first;
  logic                            ovf_set;
  logic                            table_ovf_q;
  logic                            queue_ovf_q;
  logic                            unused_no_match;

  always_comb begin
    for (int unsigned r = 0; r < NumRecords; r++) begin
      match[r] = rec_valid_q[r] && (rec_q[r].src == ev_q.src) && (rec_q[r].addr == ev_q.addr);
    end
  end

  elm_lzc #(
      .Width   (NumRecords),
      .Trailing(1'b1)
  ) u_match_lzc (
      .in_i   (match),
      .cnt_o  (match_idx),
      .empty_o(unused_no_match)
  );

  elm_lzc #(
      .Width   (NumRecords),
      .Trailing(1'b1)
  ) u_free_lzc (
      .in_i   (~rec_valid_q),
      .cnt_o  (free_idx),
      .empty_o(no_free)
  );

  // An event of the cycle of a software clear is never lost: an event that would merge into
  // the record being cleared starts that record anew (renew), and an event of the cycle of a
  // clear of every record takes the first record (alloc_first).
  assign match_any   = |match;
  assign merge       = ev_valid_q && match_any && !clr_all_i &&
      !(clr_sel_i && (match_idx == rd_sel_i));
  assign renew       = ev_valid_q && match_any && !clr_all_i && clr_sel_i &&
      (match_idx == rd_sel_i);
  assign alloc       = ev_valid_q && !match_any && !no_free && !clr_all_i;
  assign alloc_first = ev_valid_q && clr_all_i;
  assign ovf_set     = ev_valid_q && !match_any && no_free && !clr_all_i;

  // Valid bits and counts (control state)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_cnt_q   <= '0;
    end else if (clr_all_i) begin
      rec_valid_q    <= NumRecords'(alloc_first);
      rec_cnt_q      <= '0;
      rec_cnt_q[0]   <= {15'd0, alloc_first};
    end else begin
      if (clr_sel_i) begin
        rec_valid_q[rd_sel_i] <= 1'b0;
        rec_cnt_q[rd_sel_i]   <= '0;
      end
      if (merge && (rec_cnt_q[match_idx] != CountMax)) begin
        rec_cnt_q[match_idx] <= rec_cnt_q[match_idx] + 16'd1;
      end
      if (renew) begin
        rec_valid_q[match_idx] <= 1'b1;
        rec_cnt_q[match_idx]   <= 16'd1;
      end
      if (alloc) begin
        rec_valid_q[free_idx] <= 1'b1;
        rec_cnt_q[free_idx]   <= 16'd1;
      end
    end
  end

  // Record payload (datapath, written with an enable)
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      rec_q[free_idx] <= ev_q;
    end
    if (alloc_first) begin
      rec_q[0] <= ev_q;
    end
    if (renew) begin
      rec_q[match_idx] <= ev_q;
    end
    if (merge) begin
      rec_q[match_idx].syndrome <= ev_q.syndrome;
      if (ev_q.sev > rec_q[match_idx].sev) begin
        rec_q[match_idx].sev <= ev_q.sev;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_ovf_q <= 1'b0;
      queue_ovf_q <= 1'b0;
    end else if (clr_all_i || clr_ovf_i) begin
      table_ovf_q <= 1'b0;
      queue_ovf_q <= 1'b0;
    end else begin
      table_ovf_q <= table_ovf_q || ovf_set;
      queue_ovf_q <= queue_ovf_q || (|q_lost);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read view
  // ---------------------------------------------------------------------------------------
  // The payload has no reset: an empty record (not valid) reads zero.
  always_comb begin
    rd_rec_o       = rec_valid_q[rd_sel_i] ? rec_q[rd_sel_i] : '0;
    rd_rec_o.valid = rec_valid_q[rd_sel_i];
    rd_count_o     = rec_cnt_q[rd_sel_i];
  end

  assign valid_o     = rec_valid_q;
  assign table_ovf_o = table_ovf_q;
  assign queue_ovf_o = queue_ovf_q;

  // The queued event's own valid bit is implied by the grant.
  logic unused_ev_valid;
  assign unused_ev_valid = ev_q.valid;

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt))
  else $error("elm_safety_records: drain grant not one-hot");

  a_gnt_has_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~q_out_valid) == '0)
  else $error("elm_safety_records: drain grant without a queued event");

  a_match_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_valid_q |-> $onehot0(match))
  else $error("elm_safety_records: two records hold the same source and address");

  a_lost_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|q_lost) && !clr_all_i && !clr_ovf_i |=> queue_ovf_q)
  else $error("elm_safety_records: an event was lost without the overflow bit");
`endif

endmodule
