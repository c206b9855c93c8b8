// elm_dcache_atomic: the D-cache atomic port (port 0: LSU at the ROB head; port 1: MMU walkers).
// One operation at a time, ports taken in turn. Sequence: Look (ask the controller for a tag
// lookup of the line; a miss waits on an MSHR and looks again after its fill, a refill bus
// error answers bus_err), Run (the controller reads the line, V0-V2, and presents the decoded
// dword in its X cycle; this module computes the new dword there: AMO ALU, SC check, CAS
// compare), then the controller writes the line back (W) when anything changed. Snoops wait
// only while the controller runs the line read and write (a fixed number of cycles).
// LR reservation: one line address, set by an LR, cleared by an SC, resv_clear_i, a new LR
// and every line leaving the cache or snooped invalid (inv_i). For ResvHoldCycles after the
// LR, a snoop to the reserved line is held back (hold_o) so that an LR/SC loop completes.
// Forward progress under snoops: an invalidating snoop of the line whose sent refill the
// operation waits on is held (hold_o) until the fill, at most FillHoldCycles once all beats
// are in; first_o, after that fill, puts the lookup before a snoop in the controller.
// Uncorrectable data in a dirty line: ecc_err; in a clean line the controller invalidates it
// and the operation looks again (refill). Responses: one per accepted request, registered
// (one cycle after the X cycle, or after Look for an SC without reservation), always taken.
// Handshakes: valid/ready per port; the controller interface is request/acknowledge.
module elm_dcache_atomic
  import elm_pkg::*;
  import elm_isa_pkg::*;
#(
    parameter elm_cfg_t     Cfg            = ElmCfgApplication,
    parameter int unsigned  ResvHoldCycles = 128,
    parameter int unsigned  FillHoldCycles = 32,
    localparam int unsigned LineW          = PaddrW - LineOffW,
    localparam int unsigned MshrW          = (Cfg.DcacheMshrs > 1) ? $clog2(Cfg.DcacheMshrs) : 1,
    localparam int unsigned HoldW          = $clog2(ResvHoldCycles + 1)
) (
    // Clock and reset
    input  logic                                   clk_i,          // clock
    input  logic                                   rst_ni,         // asynchronous reset
    // Atomic ports (0: LSU, 1: MMU walkers)
    input  logic         [DcaNumPorts-1:0]         req_valid_i,    // request offered
    input  elm_dca_req_t [DcaNumPorts-1:0]         req_i,          // the request
    output logic         [DcaNumPorts-1:0]         req_ready_o,    // request taken
    output elm_dca_rsp_t [DcaNumPorts-1:0]         rsp_o,          // one per request
    input  logic                                   resv_clear_i,   // trap: drop the reservation
    // Controller: lookup
    output logic                                   look_o,         // lookup wanted
    output logic                 [LineW-1:0]       line_o,         // its line
    output logic                 [1:0]             row_o,          // critical row of a refill
    output logic                 [PageOffW-1:4]    idx_o,          // set and bank (store check)
    input  logic                                   go_i,           // line hit: read started
    input  logic                                   miss_i,         // line missed: wait on MSHR
    input  logic                 [MshrW-1:0]       miss_id_i,      // that MSHR
    input  logic                                   mshr_free_i,    // an MSHR is freed
    input  logic                 [MshrW-1:0]       mshr_free_id_i, // which one
    input  logic                                   mshr_free_err_i, // without a fill: bus error
    input  logic                                   mshr_free_snp_i, // without a fill: snoop
    output logic                                   first_o,        // line filled: look first
    // Controller: X cycle (decoded line present) and the write of the new dword
    input  logic                                   x_i,            // X cycle
    input  logic                 [63:0]            x_dw_i,         // dword of the operation
    input  logic                                   x_double_i,     // line uncorrectable
    input  logic                                   x_dirty_i,      // line was dirty
    output logic                 [2:0]             dw_o,           // dword index in the line
    output logic                                   wr_o,           // write the new dword
    output logic                 [63:0]            wr_dw_o,        // new dword
    output logic                 [7:0]             wr_be_o,        // its byte enables
    // Lines leaving the cache or snooped invalid; snoop hold
    input  logic                                   inv_i,          // one-cycle pulse
    input  logic                 [LineW-1:0]       inv_line_i,     // the line
    input  logic                                   snp_valid_i,    // a snoop waits
    input  logic                 [LineW-1:0]       snp_line_i,     // its line
    input  logic                                   snp_inv_i,      // it invalidates
    input  logic                                   snp_mshr_hit_i, // its line has an MSHR
    input  logic                                   snp_mshr_sent_i, // whose read was sent
    input  logic                                   snp_mshr_full_i, // all its beats are in
    input  logic                                   snp_mshr_err_i, // with a bus error
    output logic                                   hold_o          // hold that snoop back
);

  if ((ResvHoldCycles < 1) || (ResvHoldCycles > 4096)) begin : gen_chk_hold
    $fatal(1, "elm_dcache_atomic: ResvHoldCycles must be 1 to 4096");
  end
  if ((FillHoldCycles < 8) || (FillHoldCycles >= ResvHoldCycles)) begin : gen_chk_fill_hold
    $fatal(1, "elm_dcache_atomic: FillHoldCycles must be 8 to ResvHoldCycles - 1");
  end
  if (DcaNumPorts != 2) begin : gen_chk_ports
    $fatal(1, "elm_dcache_atomic: two atomic ports expected");
  end

  typedef enum logic [1:0] {
    AIdle = 2'd0,  // take a request
    ALook = 2'd1,  // wait for the controller's lookup
    AWait = 2'd2,  // line missed: wait for the MSHR to be freed
    ARun  = 2'd3   // line read and write in the controller
  } at_state_e;

  at_state_e          state_q;
  at_state_e          state_d;
  elm_dca_req_t       req_q;
  logic               port_q;       // port of the operation
  logic               prio_q;       // port taken first on a tie
  logic               take;
  logic               take_port;
  logic [MshrW-1:0]   wait_id_q;
  logic               first_q;      // woken by the fill of its MSHR: lookup before a snoop
  logic               first_d;
  logic               woken;        // the MSHR waited on is freed
  logic               resv_valid_q;
  logic [LineW-1:0]   resv_line_q;
  logic [HoldW-1:0]   hold_cnt_q;
  logic [HoldW-1:0]   snp_wait_q;   // cycles the current snoop has been held
  logic               resv_hold;    // the snoop waits for the LR/SC loop
  logic               fill_hold;    // the snoop waits for the fill of the operation's line
  logic               resv_look;    // the reservation holds the line (lookup)
  logic               resv_match;   // and no trap clears it now (X)
  logic               sc_early_fail;
  logic               done_x;       // X cycle that answers (no retry)
  logic               retry_x;      // X cycle of a clean uncorrectable line: look again
  logic               done_err;     // refill bus error answers
  logic               rsp_valid_q;
  logic               rsp_port_q;
  elm_dca_rsp_t       rsp_d;
  elm_dca_rsp_t       rsp_q;
  // ALU
  logic               word;
  logic [63:0]        mem_v;        // memory value (words sign-extended)
  logic [63:0]        opd;          // operand (words sign-extended)
  logic [63:0]        sum;
  logic               lt_s;
  logic               lt_u;
  logic [63:0]        amo_res;
  logic [63:0]        new_v;
  logic               write_op;
  logic               fail;

  // ------------------------------------------------------------------------------------------
  // Port arbitration: ports in turn
  // ------------------------------------------------------------------------------------------
  assign take      = (state_q == AIdle) && (|req_valid_i);
  assign take_port = (req_valid_i[0] && req_valid_i[1]) ? prio_q : req_valid_i[1];

  always_comb begin
    req_ready_o = '0;
    if (state_q == AIdle) begin
      req_ready_o[take_port] = req_valid_i[take_port];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Reservation and snoop hold
  // ------------------------------------------------------------------------------------------
  // A trap's clear in the SC's own X cycle makes the SC fail. The lookup's early failure of
  // an SC without a reservation uses only registers: resv_clear_i goes to no output in its
  // cycle (an SC whose lookup meets the clear reads its line and fails in X instead).
  assign resv_look     = resv_valid_q && (resv_line_q == req_q.paddr[PaddrW-1:LineOffW]);
  assign resv_match    = resv_look && !resv_clear_i;
  assign sc_early_fail = (state_q == ALook) && (req_q.op == DcaSc) && !resv_look;
  // The hold ends ResvHoldCycles after the LR, and no snoop is held longer than that in
  // total (a new LR cannot extend the wait of a snoop already held).
  assign resv_hold     = resv_valid_q && (hold_cnt_q != '0) && (snp_line_i == resv_line_q) &&
                         snp_valid_i && (snp_wait_q != HoldW'(ResvHoldCycles));
  // Fill hold: an invalidating snoop of the line whose sent refill this operation waits on
  // would drop the refill after its last beat, and the operation would allocate again (with
  // no bound under repeated snoops). It waits instead until the fill frees the MSHR (the
  // operation then looks up first and performs before the snoop), for at most
  // FillHoldCycles once all beats are in (the cycles owing beats are R responses); after
  // that, or on a bus error, the snoop drops the refill as before. Its cycles count towards
  // the total bound of a held snoop (the operation may be an LR that then holds it).
  assign fill_hold     = (state_q == AWait) && snp_valid_i && (snp_line_i == line_o) &&
                         snp_inv_i && snp_mshr_hit_i && snp_mshr_sent_i && !snp_mshr_err_i &&
                         (snp_wait_q < HoldW'(FillHoldCycles));
  assign hold_o        = resv_hold || fill_hold;

  // ------------------------------------------------------------------------------------------
  // Controller interface
  // ------------------------------------------------------------------------------------------
  assign look_o  = (state_q == ALook) && !sc_early_fail;
  assign first_o = first_q;
  assign line_o  = req_q.paddr[PaddrW-1:LineOffW];
  assign row_o   = req_q.paddr[5:4];
  assign idx_o   = req_q.paddr[PageOffW-1:4];
  assign dw_o    = req_q.paddr[5:3];

  // ------------------------------------------------------------------------------------------
  // ALU on the dword read in the X cycle
  // ------------------------------------------------------------------------------------------
  assign word = (req_q.size == 2'd2);

  always_comb begin
    if (word) begin
      mem_v = req_q.paddr[2] ? {{32{x_dw_i[63]}}, x_dw_i[63:32]} :
                               {{32{x_dw_i[31]}}, x_dw_i[31:0]};
      opd   = {{32{req_q.wdata[31]}}, req_q.wdata[31:0]};
    end else begin
      mem_v = x_dw_i;
      opd   = req_q.wdata;
    end
  end

  // Sign-extended words compare correctly in 64 bits, signed and unsigned alike.
  assign sum  = mem_v + opd;
  assign lt_s = $signed(opd) < $signed(mem_v);
  assign lt_u = opd < mem_v;

  always_comb begin
    unique case (req_q.amo_op)
      F5AmoSwap: amo_res = opd;
      F5AmoAdd:  amo_res = sum;
      F5AmoXor:  amo_res = mem_v ^ opd;
      F5AmoAnd:  amo_res = mem_v & opd;
      F5AmoOr:   amo_res = mem_v | opd;
      F5AmoMin:  amo_res = lt_s ? opd : mem_v;
      F5AmoMax:  amo_res = lt_s ? mem_v : opd;
      F5AmoMinu: amo_res = lt_u ? opd : mem_v;
      F5AmoMaxu: amo_res = lt_u ? mem_v : opd;
      default:   amo_res = mem_v;
    endcase
  end

  // The CAS compares the whole dword (or word) with cmp
  always_comb begin
    write_op = 1'b0;
    fail     = 1'b0;
    new_v    = opd;
    unique case (req_q.op)
      DcaRead, DcaLr: write_op = 1'b0;
      DcaSc: begin
        write_op = resv_match;
        fail     = !resv_match;
      end
      DcaAmo: begin
        write_op = 1'b1;
        new_v    = amo_res;
      end
      DcaCas: begin
        write_op = word ? (mem_v[31:0] == req_q.cmp[31:0]) : (mem_v == req_q.cmp);
        fail     = !write_op;
      end
      default: write_op = 1'b0;
    endcase
  end

  assign retry_x = x_i && x_double_i && !x_dirty_i;
  assign done_x  = x_i && !retry_x;
  assign wr_o    = done_x && !x_double_i && write_op;
  assign wr_dw_o = word ? {new_v[31:0], new_v[31:0]} : new_v;
  assign wr_be_o = word ? (req_q.paddr[2] ? 8'hf0 : 8'h0f) : 8'hff;
  assign woken    = (state_q == AWait) && mshr_free_i && (mshr_free_id_i == wait_id_q);
  assign done_err = woken && mshr_free_err_i;

  always_comb begin
    rsp_d        = '0;
    rsp_d.valid  = 1'b1;
    rsp_d.client = req_q.client;
    if (sc_early_fail) begin
      rsp_d.fail = 1'b1;
    end else if (done_err) begin
      rsp_d.bus_err = 1'b1;
    end else if (x_double_i) begin
      rsp_d.ecc_err = 1'b1;
    end else begin
      rsp_d.rdata = (req_q.op == DcaSc) ? 64'd0 : mem_v;
      rsp_d.fail  = fail;
    end
  end

  always_comb begin
    rsp_o = '0;
    rsp_o[rsp_port_q] = rsp_q;
    rsp_o[rsp_port_q].valid = rsp_valid_q;
  end

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      AIdle: if (take) state_d = ALook;
      ALook: begin
        if (sc_early_fail) begin
          state_d = AIdle;
        end else if (go_i) begin
          state_d = ARun;
        end else if (miss_i) begin
          state_d = AWait;
        end
      end
      AWait: begin
        if (woken) begin
          state_d = mshr_free_err_i ? AIdle : ALook;
        end
      end
      ARun: begin
        if (retry_x) begin
          state_d = ALook;
        end else if (done_x) begin
          state_d = AIdle;
        end
      end
      default: state_d = AIdle;
    endcase
  end

  // First lookup: set when a fill (not a snoop's drop, not a bus error) frees the MSHR the
  // operation waits on; it lasts only for that lookup (cleared when ALook is left).
  always_comb begin
    first_d = first_q && (state_d == ALook);
    if (woken && !mshr_free_err_i && !mshr_free_snp_i) begin
      first_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= AIdle;
      first_q      <= 1'b0;
      prio_q       <= 1'b0;
      port_q       <= 1'b0;
      rsp_valid_q  <= 1'b0;
      rsp_port_q   <= 1'b0;
      resv_valid_q <= 1'b0;
      hold_cnt_q   <= '0;
      snp_wait_q   <= '0;
    end else begin
      if (!snp_valid_i) begin
        snp_wait_q <= '0;
      end else if (resv_hold || (fill_hold && snp_mshr_full_i)) begin
        snp_wait_q <= snp_wait_q + 1'b1;
      end
      state_q     <= state_d;
      first_q     <= first_d;
      rsp_valid_q <= sc_early_fail || done_err || done_x;
      if (sc_early_fail || done_err || done_x) begin
        rsp_port_q <= port_q;
      end
      if (take) begin
        port_q <= take_port;
        prio_q <= !take_port;
      end
      if (hold_cnt_q != '0) begin
        hold_cnt_q <= hold_cnt_q - 1'b1;
      end
      // Reservation: an LR sets it; an SC (either outcome), a trap and an invalidation of the
      // line clear it. The LR of the X cycle wins over nothing: no invalidation pulse occurs
      // while the controller runs this operation.
      if (done_x && !x_double_i && (req_q.op == DcaLr)) begin
        resv_valid_q <= 1'b1;
        hold_cnt_q   <= HoldW'(ResvHoldCycles);
      end else if (resv_clear_i || (done_x && (req_q.op == DcaSc)) || sc_early_fail ||
                   (inv_i && (inv_line_i == resv_line_q))) begin
        resv_valid_q <= 1'b0;
        hold_cnt_q   <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      req_q <= req_i[take_port];
    end
    if ((state_q == ALook) && miss_i) begin
      wait_id_q <= miss_id_i;
    end
    if (sc_early_fail || done_err || done_x) begin
      rsp_q <= rsp_d;
    end
    if (done_x && !x_double_i && (req_q.op == DcaLr)) begin
      resv_line_q <= req_q.paddr[PaddrW-1:LineOffW];
    end
  end

`ifndef SYNTHESIS
  a_hold_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_wait_q <= HoldW'(ResvHoldCycles))
  else $error("elm_dcache_atomic: snoop held longer than the reservation bound");
  a_fill_hold_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fill_hold && snp_mshr_full_i) |=> (snp_wait_q == $past(
      snp_wait_q
  ) + 1'b1))
  else $error("elm_dcache_atomic: fill hold cycle with all beats in not counted");
  a_fill_hold_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_hold |-> ((state_q == AWait) && (snp_line_i == line_o)))
  else $error("elm_dcache_atomic: fill hold without an operation waiting on the line");
  a_first_only_in_look :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_q |-> (state_q == ALook))
  else $error("elm_dcache_atomic: first lookup flag outside a lookup");
  a_first_after_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!first_q && !(woken && !mshr_free_err_i && !mshr_free_snp_i)) |=> !first_q)
  else $error("elm_dcache_atomic: first lookup without a fill of the awaited MSHR");
  a_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_ready_o))
  else $error("elm_dcache_atomic: both ports taken in one cycle");
  a_go_when_looking :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (go_i || miss_i) |-> look_o)
  else $error("elm_dcache_atomic: controller lookup result without a request");
  a_go_miss_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(go_i && miss_i))
  else $error("elm_dcache_atomic: lookup both hit and missed");
  a_x_when_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_i |-> (state_q == ARun))
  else $error("elm_dcache_atomic: X cycle without an operation");
  a_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> ((req_i[take_port].size == 2'd2 && req_i[take_port].paddr[1:0] == 2'b00) ||
                (req_i[take_port].size == 2'd3 && req_i[take_port].paddr[2:0] == 3'b000)))
  else $error("elm_dcache_atomic: request not naturally aligned to 4 or 8 bytes");
  a_reserved_line_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == ALook) && (req_q.op == DcaSc) && resv_look |-> !miss_i)
  else $error("elm_dcache_atomic: reserved line missing from the cache");
`endif

endmodule
