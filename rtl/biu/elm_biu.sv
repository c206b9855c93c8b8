// elm_biu: bus interface unit. Arbitrates four clients (I-cache refill and prefetch, D-cache
// refill, D-cache write-back, device accesses) onto one AXI4 master.
// Request: valid/ready per client, granted in the cycle it is presented when an AXI ID is free
// and its channel has room (ready depends on valid); priority D-cache refill, I-cache,
// device, write-back, with an age bound (elm_biu_arb). A granted transaction holds its own AXI
// ID from the free pool until its last R beat or its B response; the ID table (flops) keeps
// client, tag, operation, beat index and address; elm_biu_timers keeps the response timers
// and the quarantine of timed-out IDs. AR, AW and W: elm_biu_req_chan (AR and AW one cycle
// after the grant, W in AW order). All AXI master outputs are driven by flops or by state.
// R and B are registered on entry; RREADY is always high and BREADY drops only while a
// registered B waits behind an R beat for the same client (one response per client and
// cycle). Responses (elm_biu_rsp_t) reach the client one cycle after the AXI beat, with the
// client's tag, the row index (WRAP order) and the error code.
// Errors: SLVERR/DECERR go to the client in err; the first error of a transaction also raises
// err_o (ErrSrcBusRead or ErrSrcBusWrite, SevUncorrected, address); a write-back error pulses
// bus_err_irq_o. Timeouts (safety_i.timeout, or safety_i.abandon at the drain limit): the
// client gets its missing beats or its B with BusTimeout, err_to_o records it, a write-back
// timeout pulses bus_err_irq_o; the late response is discarded and releases the quarantined
// ID. safety_i.stop grants nothing new; quiet_o: nothing open but quarantined IDs; idle_o:
// no ID outstanding (quarantined included), nothing to send. SVA: response IDs and burst
// lengths, ID pool and table, client request handshakes.
module elm_biu
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg       = ElmCfgApplication,
    parameter type      axi_req_t = elm_axi_req_t,
    parameter type      axi_rsp_t = elm_axi_rsp_t
) (
    // Clock and reset
    input  logic           clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // I-cache refill and prefetch
    input  logic           ic_req_valid_i,
    input  elm_biu_req_t   ic_req_i,
    output logic           ic_req_ready_o,
    output elm_biu_rsp_t   ic_rsp_o,
    // D-cache refill
    input  logic           dc_req_valid_i,
    input  elm_biu_req_t   dc_req_i,
    output logic           dc_req_ready_o,
    output elm_biu_rsp_t   dc_rsp_o,
    // D-cache write-back
    input  logic           wb_req_valid_i,
    input  elm_biu_req_t   wb_req_i,
    output logic           wb_req_ready_o,
    output elm_biu_rsp_t   wb_rsp_o,
    // Device accesses from the load-store unit
    input  logic           dev_req_valid_i,
    input  elm_biu_req_t   dev_req_i,
    output logic           dev_req_ready_o,
    output elm_biu_rsp_t   dev_rsp_o,
    // AXI4 master
    output axi_req_t       axi_req_o,
    input  axi_rsp_t       axi_rsp_i,
    // Imprecise bus-error interrupt (write-back error) and error events
    output logic           bus_err_irq_o,
    output elm_err_event_t err_o,
    // Response timers and safe-state drain (safety unit)
    input  elm_biu_safety_t safety_i,
    output logic           quiet_o,
    output logic           idle_o,
    output elm_err_event_t err_to_o
);

  // Clients in priority order (index 0 first)
  localparam int unsigned NumCli = 4;
  localparam int unsigned CliW = 2;
  localparam logic [CliW-1:0] CliDc = 2'd0;
  localparam logic [CliW-1:0] CliIc = 2'd1;
  localparam logic [CliW-1:0] CliDev = 2'd2;
  localparam logic [CliW-1:0] CliWb = 2'd3;

  localparam int unsigned NumIds = Cfg.AxiIds;
  localparam int unsigned IdIdxW = (Cfg.AxiIds > 1) ? $clog2(Cfg.AxiIds) : 1;
  localparam int unsigned AgeW = 3;  // a client waiting 2^AgeW-1 cycles is urgent
  localparam int unsigned TimerW = 8;  // response-timer count per ID, in prescaled ticks

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_biu: configuration does not fit the shared struct widths");
  end
  if (NumIds > (1 << AxiIdW)) begin : gen_chk_ids
    $fatal(1, "elm_biu: Cfg.AxiIds exceeds the AXI ID width");
  end

  // One outstanding transaction
  typedef struct packed {
    logic [CliW-1:0]   client;
    logic [3:0]        tag;      // client's slot, returned with every response
    elm_biu_op_e       op;
    logic [1:0]        beat;     // row index of the next R beat (WRAP order)
    logic [1:0]        cnt;      // R beats received so far
    logic              err_seen; // an error of this transaction was already recorded
    logic [PaddrW-1:0] addr;     // request address, for the error record
  } id_entry_t;

  // ---------------------------------------------------------------------------------------------
  // Client request vectors (priority order)
  // ---------------------------------------------------------------------------------------------
  logic         [NumCli-1:0] cli_valid;
  elm_biu_req_t [NumCli-1:0] cli_req;
  logic         [NumCli-1:0] cli_write;
  logic         [NumCli-1:0] cli_elig;
  logic         [NumCli-1:0] gnt;
  logic         [CliW-1:0]   gnt_idx;
  logic                      gnt_valid;
  elm_biu_req_t              gnt_req;
  logic                      gnt_write;

  assign cli_valid[CliDc]  = dc_req_valid_i;
  assign cli_valid[CliIc]  = ic_req_valid_i;
  assign cli_valid[CliDev] = dev_req_valid_i;
  assign cli_valid[CliWb]  = wb_req_valid_i;
  assign cli_req[CliDc]    = dc_req_i;
  assign cli_req[CliIc]    = ic_req_i;
  assign cli_req[CliDev]   = dev_req_i;
  assign cli_req[CliWb]    = wb_req_i;

  assign dc_req_ready_o  = gnt[CliDc];
  assign ic_req_ready_o  = gnt[CliIc];
  assign dev_req_ready_o = gnt[CliDev];
  assign wb_req_ready_o  = gnt[CliWb];

  // ---------------------------------------------------------------------------------------------
  // ID pool
  // ---------------------------------------------------------------------------------------------
  logic      [NumIds-1:0] id_free_q;
  logic      [NumIds-1:0] id_free_d;
  id_entry_t [NumIds-1:0] idt_q;
  logic      [IdIdxW-1:0] alloc_id;
  logic                   no_free_id;
  logic                   alloc;

  elm_lzc #(
      .Width   (NumIds),
      .Trailing(1'b1)
  ) u_free_lzc (
      .in_i   (id_free_q),
      .cnt_o  (alloc_id),
      .empty_o(no_free_id)
  );

  // ---------------------------------------------------------------------------------------------
  // Room in the address and write-data channel buffers (elm_biu_req_chan)
  // ---------------------------------------------------------------------------------------------
  logic ar_in_ready;
  logic aw_in_ready;
  logic wf_in_ready;
  logic chan_pending;

  // Response stage 1 (declared here: BREADY is an AXI output)
  logic       r_valid_q;
  elm_axi_r_t r_q;
  logic       b_valid_q;
  elm_axi_b_t b_q;
  logic       b_ready;
  logic       b_consume;

  // ---------------------------------------------------------------------------------------------
  // Arbitration: eligible = valid, an ID free and room in the channel buffers
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned c = 0; c < NumCli; c++) begin
      cli_write[c] = (cli_req[c].op == BiuWrLine) || (cli_req[c].op == BiuWrWord);
      cli_elig[c]  = cli_valid[c] && !no_free_id && !safety_i.stop &&
          (cli_write[c] ? (aw_in_ready && wf_in_ready) : ar_in_ready);
    end
  end

  // Bounded priority: urgent clients first (round-robin), else the fixed order
  elm_biu_arb #(
      .NumCli(NumCli),
      .AgeW  (AgeW)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (cli_valid),
      .elig_i   (cli_elig),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  assign gnt_valid = |gnt;
  assign gnt_req   = cli_req[gnt_idx];
  assign gnt_write = cli_write[gnt_idx];

  // ---------------------------------------------------------------------------------------------
  // AR, AW and W channels; AXI master outputs (from flops or from state)
  // ---------------------------------------------------------------------------------------------
  logic        ar_out_valid;
  elm_axi_ax_t ar_out;
  logic        aw_out_valid;
  elm_axi_ax_t aw_out;
  logic        w_out_valid;
  elm_axi_w_t  w_out;

  elm_biu_req_chan #(
      .NumIds(NumIds)
  ) u_req_chan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .gnt_valid_i(gnt_valid),
      .gnt_write_i(gnt_write),
      .gnt_req_i  (gnt_req),
      .gnt_id_i   (alloc_id),
      .ar_ready_o (ar_in_ready),
      .aw_ready_o (aw_in_ready),
      .wf_ready_o (wf_in_ready),
      .ar_valid_o (ar_out_valid),
      .ar_o       (ar_out),
      .ar_ready_i (axi_rsp_i.ar_ready),
      .aw_valid_o (aw_out_valid),
      .aw_o       (aw_out),
      .aw_ready_i (axi_rsp_i.aw_ready),
      .w_valid_o  (w_out_valid),
      .w_o        (w_out),
      .w_ready_i  (axi_rsp_i.w_ready),
      .pending_o  (chan_pending)
  );

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar_out;
    axi_req_o.ar_valid = ar_out_valid;
    axi_req_o.aw       = aw_out;
    axi_req_o.aw_valid = aw_out_valid;
    axi_req_o.w        = w_out;
    axi_req_o.w_valid  = w_out_valid;
    axi_req_o.r_ready  = 1'b1;
    axi_req_o.b_ready  = b_ready;
  end

  // ---------------------------------------------------------------------------------------------
  // Response stage 1: R and B registered on entry
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      r_valid_q <= axi_rsp_i.r_valid;
      if (b_ready) begin
        b_valid_q <= axi_rsp_i.b_valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_rsp_i.r_valid) begin
      r_q <= axi_rsp_i.r;
    end
    if (b_ready && axi_rsp_i.b_valid) begin
      b_q <= axi_rsp_i.b;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Response stage 2: ID table lookup and routing to the client
  // ---------------------------------------------------------------------------------------------
  id_entry_t    r_ent;
  id_entry_t    b_ent;
  logic [IdIdxW-1:0] r_id;
  logic [IdIdxW-1:0] b_id;

  // IDs above Cfg.AxiIds - 1 are never issued (checked by SVA)
  assign r_id = r_q.id[IdIdxW-1:0];
  assign b_id = b_q.id[IdIdxW-1:0];
  logic         r_err;
  logic         b_err;
  elm_bus_err_e r_code;
  elm_bus_err_e b_code;
  logic         r_done;
  logic         r_late;
  logic         b_late;
  logic [NumIds-1:0] quar;  // quarantined IDs (elm_biu_timers)

  assign r_ent  = idt_q[r_id];
  assign b_ent  = idt_q[b_id];
  assign r_err  = r_q.resp[1];
  assign b_err  = b_q.resp[1];
  assign r_code = !r_err ? BusOkay : (r_q.resp[0] ? BusDecErr : BusSlvErr);
  assign b_code = !b_err ? BusOkay : (b_q.resp[0] ? BusDecErr : BusSlvErr);
  assign r_done = r_valid_q && r_q.last && !r_late;

  // A B response waits when the R beat of this cycle goes to the same client, both record
  // an error (one response per client and one error event per cycle) or both are late
  // responses of quarantined IDs (one release per cycle).
  assign b_consume = b_valid_q &&
      !(r_valid_q && ((r_ent.client == b_ent.client) || (r_err && b_err) ||
                      (quar[r_id] && quar[b_id])));
  assign b_ready = !b_valid_q || b_consume;

  // ---------------------------------------------------------------------------------------------
  // Response timers and quarantine: late beats of a quarantined ID go to no client
  // ---------------------------------------------------------------------------------------------
  logic [NumIds-1:0] rsp_ids;
  logic              term_valid;
  logic [IdIdxW-1:0] term_id;
  logic              unused_term_start;
  id_entry_t         term_ent;
  logic              term_write;
  logic              term_last_beat;
  logic              term_step;
  logic              term_last;
  logic              late_done;
  logic [IdIdxW-1:0] late_id;

  // IDs with a response this cycle: their termination does not start now.
  always_comb begin
    rsp_ids = '0;
    if (r_valid_q) begin
      rsp_ids[r_id] = 1'b1;
    end
    if (b_valid_q) begin
      rsp_ids[b_id] = 1'b1;
    end
  end

  assign r_late = r_valid_q && quar[r_id];
  assign b_late = b_consume && quar[b_id];
  assign late_done = (r_late && r_q.last) || b_late;
  assign late_id = (r_late && r_q.last) ? r_id : b_id;

  assign term_ent = idt_q[term_id];
  assign term_write = (term_ent.op == BiuWrLine) || (term_ent.op == BiuWrWord);
  assign term_last_beat = term_write || (term_ent.op == BiuRdWord) || (term_ent.cnt == 2'd3);
  // One response per client and cycle: a real response to the same client goes first.
  assign term_step = term_valid &&
      !(r_valid_q && !r_late && (r_ent.client == term_ent.client)) &&
      !(b_consume && !b_late && (b_ent.client == term_ent.client));
  assign term_last = term_step && term_last_beat;

  elm_biu_timers #(
      .NumIds(NumIds),
      .TimerW(TimerW)
  ) u_timers (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tick_div_i  (safety_i.tick_div),
      .timeout_i   (safety_i.timeout),
      .abandon_i   (safety_i.abandon),
      .busy_i      (~id_free_q),
      .rsp_ids_i   (rsp_ids),
      .alloc_i     (alloc),
      .alloc_id_i  (alloc_id),
      .late_done_i (late_done),
      .late_id_i   (late_id),
      .term_valid_o(term_valid),
      .term_id_o   (term_id),
      .term_start_o(unused_term_start),
      .term_last_i (term_last),
      .quar_o      (quar)
  );

  assign quiet_o = ((~id_free_q & ~quar) == '0) && !term_valid && !chan_pending;
  // A termination or a quarantine holds its ID, so a free pool means neither is left.
  assign idle_o  = (&id_free_q) && !chan_pending;

  elm_biu_rsp_t [NumCli-1:0] cli_rsp;

  always_comb begin
    cli_rsp = '0;
    if (term_step) begin
      cli_rsp[term_ent.client].valid = 1'b1;
      cli_rsp[term_ent.client].tag   = term_ent.tag;
      cli_rsp[term_ent.client].beat  = term_write ? 2'd0 : term_ent.beat;
      cli_rsp[term_ent.client].last  = term_last_beat;
      cli_rsp[term_ent.client].err   = BusTimeout;
    end
    if (r_valid_q && !r_late) begin
      cli_rsp[r_ent.client].valid = 1'b1;
      cli_rsp[r_ent.client].tag   = r_ent.tag;
      cli_rsp[r_ent.client].beat  = r_ent.beat;
      cli_rsp[r_ent.client].last  = r_q.last;
      cli_rsp[r_ent.client].data  = r_q.data;
      cli_rsp[r_ent.client].err   = r_code;
    end
    if (b_consume && !b_late) begin
      cli_rsp[b_ent.client].valid = 1'b1;
      cli_rsp[b_ent.client].tag   = b_ent.tag;
      cli_rsp[b_ent.client].last  = 1'b1;
      cli_rsp[b_ent.client].err   = b_code;
    end
  end

  assign dc_rsp_o  = cli_rsp[CliDc];
  assign ic_rsp_o  = cli_rsp[CliIc];
  assign dev_rsp_o = cli_rsp[CliDev];
  assign wb_rsp_o  = cli_rsp[CliWb];

  // ---------------------------------------------------------------------------------------------
  // ID table and free pool
  // ---------------------------------------------------------------------------------------------
  assign alloc = gnt_valid;

  always_comb begin
    id_free_d = id_free_q;
    if (alloc) begin
      id_free_d[alloc_id] = 1'b0;
    end
    if (r_done) begin
      id_free_d[r_id] = 1'b1;
    end
    if (b_consume && !b_late) begin
      id_free_d[b_id] = 1'b1;
    end
    // A quarantined ID returns to the pool when both its late response and its termination
    // are over.
    if (late_done && !(term_valid && (term_id == late_id) && !term_last)) begin
      id_free_d[late_id] = 1'b1;
    end
    if (term_last && (!quar[term_id] || (late_done && (late_id == term_id)))) begin
      id_free_d[term_id] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_free_q <= '1;
    end else begin
      id_free_q <= id_free_d;
    end
  end

  // Table payload: written at allocation, beat index and error flag updated per response.
  // An allocation never hits the ID of a response in the same cycle (that ID is still busy).
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      idt_q[alloc_id].client   <= gnt_idx;
      idt_q[alloc_id].tag      <= gnt_req.tag;
      idt_q[alloc_id].op       <= gnt_req.op;
      idt_q[alloc_id].beat     <= gnt_req.addr[5:4];
      idt_q[alloc_id].cnt      <= '0;
      idt_q[alloc_id].err_seen <= 1'b0;
      idt_q[alloc_id].addr     <= gnt_req.addr;
    end
    if (term_step && !term_write) begin
      idt_q[term_id].beat <= term_ent.beat + 1'b1;
      idt_q[term_id].cnt  <= term_ent.cnt + 1'b1;
    end
    if (r_valid_q && !r_late) begin
      idt_q[r_id].beat <= r_ent.beat + 1'b1;
      idt_q[r_id].cnt  <= r_ent.cnt + 1'b1;
      if (r_err) begin
        idt_q[r_id].err_seen <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error events and the write-back bus-error interrupt
  // ---------------------------------------------------------------------------------------------
  elm_err_event_t err_d;
  logic           err_valid_q;
  elm_err_event_t err_pl_q;
  logic           irq_d;
  logic           irq_q;

  always_comb begin
    err_d = '0;
    irq_d = 1'b0;
    if (b_consume && !b_late && b_err) begin
      err_d.valid    = 1'b1;
      err_d.src      = ErrSrcBusWrite;
      err_d.sev      = SevUncorrected;
      err_d.addr     = b_ent.addr;
      err_d.syndrome = 16'(b_q.resp);
      irq_d          = (b_ent.client == CliWb);
    end else if (r_valid_q && !r_late && r_err && !r_ent.err_seen) begin
      err_d.valid    = 1'b1;
      err_d.src      = ErrSrcBusRead;
      err_d.sev      = SevUncorrected;
      err_d.addr     = r_ent.addr;
      err_d.syndrome = 16'(r_q.resp);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      irq_q       <= 1'b0;
    end else begin
      err_valid_q <= err_d.valid;
      irq_q       <= irq_d || (term_last && term_write && (term_ent.client == CliWb));
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_d.valid) begin
      err_pl_q <= err_d;
    end
  end

  always_comb begin
    err_o       = err_pl_q;
    err_o.valid = err_valid_q;
  end

  assign bus_err_irq_o = irq_q;

  // Timeout record: one per termination, when the client has received its last response.
  logic           to_valid_q;
  elm_err_event_t to_pl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      to_valid_q <= 1'b0;
    end else begin
      to_valid_q <= term_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (term_last) begin
      to_pl_q.valid    <= 1'b1;
      to_pl_q.src      <= ErrSrcTimeout;
      to_pl_q.sev      <= SevUncorrected;
      to_pl_q.addr     <= term_ent.addr;
      to_pl_q.syndrome <= 16'({term_ent.op, 4'(term_id)});
    end
  end

  always_comb begin
    err_to_o       = to_pl_q;
    err_to_o.valid = to_valid_q;
  end

  // The table's operation field is used by the assertions only.
  logic unused_fields;

  assign unused_fields = ^{b_ent.beat, b_ent.cnt, b_ent.err_seen, r_ent.op, b_ent.op,
                           err_pl_q.valid, r_q.id, b_q.id, to_pl_q.valid, unused_term_start,
                           term_ent.err_seen};

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Responses from the slave (protocol checks of the interconnect)
  // ---------------------------------------------------------------------------------------------
  a_r_id_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> !id_free_q[r_id])
  else $error("elm_biu: R beat for an ID that is not outstanding");

  a_b_id_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> !id_free_q[b_id])
  else $error("elm_biu: B response for an ID that is not outstanding");

  if (IdIdxW < AxiIdW) begin : gen_sva_id_range
    a_r_id_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        r_valid_q |-> r_q.id[AxiIdW-1:IdIdxW] == '0)
    else $error("elm_biu: R beat with an ID that is never issued");

    a_b_id_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        b_valid_q |-> b_q.id[AxiIdW-1:IdIdxW] == '0)
    else $error("elm_biu: B response with an ID that is never issued");
  end

  a_r_is_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_q |-> (r_ent.op == BiuRdLine) || (r_ent.op == BiuRdWord))
  else $error("elm_biu: R beat for a write transaction");

  a_b_is_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q |-> (b_ent.op == BiuWrLine) || (b_ent.op == BiuWrWord))
  else $error("elm_biu: B response for a read transaction");

  a_r_last_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_q && !r_late |-> r_q.last == (r_ent.cnt == ((r_ent.op == BiuRdLine) ? 2'd3 : 2'd0)))
  else $error("elm_biu: RLAST does not match the burst length");

  // ---------------------------------------------------------------------------------------------
  // Arbitration and ID pool
  // ---------------------------------------------------------------------------------------------
  a_gnt_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~cli_valid) == '0)
  else $error("elm_biu: grant without request");

  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |=> $past(quiet_o))
  else $error("elm_biu: idle but not quiet");

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> id_free_q[alloc_id])
  else $error("elm_biu: allocated ID is not free");


  for (genvar c = 0; c < NumCli; c++) begin : gen_sva_cli
    a_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cli_valid[c] && !gnt[c] |=> cli_valid[c])
    else $error("elm_biu: client request dropped before grant");

    a_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cli_valid[c] && !gnt[c] |=> $stable(
        cli_req[c]
    ))
    else $error("elm_biu: client request changed before grant");
  end
`endif

endmodule
