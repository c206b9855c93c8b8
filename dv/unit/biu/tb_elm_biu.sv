// tb_elm_biu: unit testbench of elm_biu (parameter CfgSel: 0 Application, 1 Management).
// Four client drivers issue random requests with random free tags: I-cache and D-cache line
// reads (random critical row), write-backs (BiuWrLine, random lines) and device word reads and
// writes (1, 2, 4 or 8 bytes, naturally aligned, exact strobes). The AXI slave memory model
// elm_axi_mem_bfm answers with random latency, reordering, R interleaving, back-pressure and
// SLVERR/DECERR by address range (the ranges come from the same plusargs the model reads;
// addresses at or above 0x1_0000_0000 get DECERR). A reference memory written here, preloaded
// into the model, predicts every read beat (line reads: 4 beats, critical row first, beat =
// row index), write results and errors; a line or device row is never read and written by
// overlapping requests, so every prediction is exact. Checks: each request gets exactly its
// responses with its tag; AR and AW leave in grant order with the specified fields; W data;
// every R beat reaches its client in the cycle after the AXI beat, every B later; error events
// and bus_err_irq_o pulses; arbitration order and urgency among clients of one direction; a
// bound on the wait of every request; ID reuse. tb_elm_biu_axi_mon checks the AXI protocol.
// Ends with "PASS tb_elm_biu" or "FAIL tb_elm_biu: reason"; a watchdog fails a hang.
module tb_elm_biu #(
    parameter int unsigned CfgSel = 0
);
  import elm_pkg::*;

  localparam elm_cfg_t Cfg = (CfgSel == 0) ? ElmCfgApplication : ElmCfgManagement;
  localparam int unsigned NumIds = Cfg.AxiIds;
  localparam int unsigned TrafficCycles = 20000;  // cycles of random traffic
  localparam int unsigned DrainLimit = 5000;  // cycles allowed to finish the traffic
  localparam int unsigned WaitBound = 200;  // longest wait of a request for its grant
  // AXI R handshake to client response, in cycles: the beat is registered on entry and shown
  // to its client in the next cycle
  localparam int unsigned RspLat = 1;
  localparam int unsigned AgeMax = 7;  // waiting cycles after which a client is urgent
  localparam int unsigned NumTags = 16;
  localparam int unsigned NumCli = 4;
  // Testbench client numbers
  localparam int unsigned CIc = 0;
  localparam int unsigned CDc = 1;
  localparam int unsigned CWb = 2;
  localparam int unsigned CDev = 3;
  // Address map of the test
  localparam logic [PaddrW-1:0] LineBase = 56'h0000_0000_8000_0000;
  localparam int unsigned LineCount = 128;  // main-memory lines (includes the SLVERR ones)
  localparam logic [PaddrW-1:0] DecLineBase = 56'h0000_0001_0000_0000;  // DECERR lines
  localparam int unsigned DecLineCount = 16;
  localparam logic [PaddrW-1:0] DevBase = 56'h0000_0000_7FFF_FC00;
  localparam int unsigned DevRows = 64;
  localparam logic [PaddrW-1:0] MainEnd = 56'h0000_0001_0000_0000;

  typedef logic [PaddrW-1:0] addr_t;
  typedef logic [RowBytes*8-1:0] row_t;

  // ---------------------------------------------------------------------------------------------
  // Clock, reset, DUT and AXI model
  // ---------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  logic           cli_valid[NumCli];
  elm_biu_req_t   cli_req  [NumCli];
  logic           cli_ready[NumCli];
  elm_biu_rsp_t   cli_rsp  [NumCli];
  elm_axi_req_t   axi_req;
  elm_axi_rsp_t   axi_rsp;
  logic           bus_err_irq;
  elm_err_event_t err_ev;
  logic           bfm_tohost_valid;
  logic [63:0]    bfm_tohost_data;
  logic           bfm_error;
  int unsigned    mon_errs;
  int unsigned    id_use    [MaxAxiIds];

  elm_biu #(
      .Cfg      (Cfg),
      .axi_req_t(elm_axi_req_t),
      .axi_rsp_t(elm_axi_rsp_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ic_req_valid_i (cli_valid[CIc]),
      .ic_req_i       (cli_req[CIc]),
      .ic_req_ready_o (cli_ready[CIc]),
      .ic_rsp_o       (cli_rsp[CIc]),
      .dc_req_valid_i (cli_valid[CDc]),
      .dc_req_i       (cli_req[CDc]),
      .dc_req_ready_o (cli_ready[CDc]),
      .dc_rsp_o       (cli_rsp[CDc]),
      .wb_req_valid_i (cli_valid[CWb]),
      .wb_req_i       (cli_req[CWb]),
      .wb_req_ready_o (cli_ready[CWb]),
      .wb_rsp_o       (cli_rsp[CWb]),
      .dev_req_valid_i(cli_valid[CDev]),
      .dev_req_i      (cli_req[CDev]),
      .dev_req_ready_o(cli_ready[CDev]),
      .dev_rsp_o      (cli_rsp[CDev]),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .bus_err_irq_o  (bus_err_irq),
      .err_o          (err_ev),
      .safety_i       ('0),
      .quiet_o        (),
      .idle_o         (),
      .err_to_o       ()
  );

  elm_axi_mem_bfm #(
      .axi_req_t(elm_axi_req_t),
      .axi_rsp_t(elm_axi_rsp_t),
      .NumIds   (NumIds)
  ) u_bfm (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_i         (axi_req),
      .rsp_o         (axi_rsp),
      .tohost_valid_o(bfm_tohost_valid),
      .tohost_data_o (bfm_tohost_data),
      .hold_b_i      (1'b0),
      .fclean_valid_o(),
      .fclean_line_o(),
      .error_o       (bfm_error)
  );

  tb_elm_biu_axi_mon #(
      .NumIds(NumIds)
  ) u_mon (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (axi_req),
      .rsp_i    (axi_rsp),
      .err_cnt_o(mon_errs),
      .id_use_o (id_use)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Checking helpers
  // ---------------------------------------------------------------------------------------------
  int unsigned errors;
  longint      cyc;
  bit          traffic_on;

  function automatic void fail(input string msg);
    if (errors < 40) $display("ERROR tb_elm_biu @cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference memory and error map
  // ---------------------------------------------------------------------------------------------
  row_t  ref_mem[logic [PaddrW-5:0]];
  addr_t slverr_lo;
  addr_t slverr_hi;
  addr_t decerr_lo;
  addr_t decerr_hi;

  function automatic row_t ref_row(input addr_t a);
    return ref_mem.exists(a[PaddrW-1:4]) ? ref_mem[a[PaddrW-1:4]] : '0;
  endfunction

  // Response code the memory model gives an access at address a (see its header)
  function automatic elm_bus_err_e exp_err(input addr_t a);
    if (a >= MainEnd) return BusDecErr;
    if (a >= slverr_lo && a < slverr_hi) return BusSlvErr;
    if (a >= decerr_lo && a < decerr_hi) return BusDecErr;
    return BusOkay;
  endfunction

  function automatic elm_bus_err_e map_resp(input logic [1:0] resp);
    case (resp)
      AxiRespSlvErr: return BusSlvErr;
      AxiRespDecErr: return BusDecErr;
      default: return BusOkay;
    endcase
  endfunction

  function automatic logic [127:0] rnd128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Outstanding requests of the clients and address locks
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit           busy;       // presented or granted, not yet complete
    bit           granted;
    elm_biu_req_t req;
    int unsigned  beats;      // responses received
    longint       pres_cyc;   // cycle of presentation
  } slot_t;

  slot_t       slots    [NumCli][NumTags];
  int unsigned cur_tag  [NumCli];  // tag of the request on the port
  int unsigned line_rd  [longint unsigned];  // outstanding reads per line
  bit          line_wr  [longint unsigned];  // outstanding write per line
  int unsigned dev_rd   [longint unsigned];  // outstanding reads per device row
  bit          dev_wr   [longint unsigned];
  int unsigned age      [NumCli];  // model of the age counters (cycles waited)
  int unsigned max_wait [NumCli];
  int unsigned n_req    [NumCli];
  int unsigned n_err_rsp[NumCli][4];  // responses per client and error code

  function automatic longint unsigned line_of(input addr_t a);
    return longint'(a[PaddrW-1:6]);
  endfunction

  function automatic longint unsigned row_of(input addr_t a);
    return longint'(a[PaddrW-1:4]);
  endfunction

  function automatic bit is_write(input elm_biu_op_e op);
    return (op == BiuWrLine) || (op == BiuWrWord);
  endfunction

  // Priority of the specification: D-cache refill, I-cache, device, write-back
  function automatic int unsigned prio(input int unsigned c);
    case (c)
      CDc: return 0;
      CIc: return 1;
      CDev: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic addr_t rnd_line_addr();
    int unsigned r = $urandom_range(99, 0);
    if (r < 8) return DecLineBase + addr_t'($urandom_range(DecLineCount - 1, 0)) * 64;
    return LineBase + addr_t'($urandom_range(LineCount - 1, 0)) * 64;
  endfunction

  // Builds a new request for client c; returns 0 when the chosen address is busy.
  function automatic bit make_req(input int unsigned c, output elm_biu_req_t rq);
    addr_t a;
    int unsigned sz;
    rq = '0;
    rq.priv = 1'($urandom());
    rq.instr = (c == CIc);
    case (c)
      CIc, CDc: begin
        a = rnd_line_addr() + addr_t'($urandom_range(3, 0)) * 16;
        if (line_wr.exists(line_of(a))) return 1'b0;
        rq.op = BiuRdLine;
        rq.addr = a;
        rq.size = 3'd4;
      end
      CWb: begin
        a = rnd_line_addr();
        if (line_wr.exists(line_of(a)) || line_rd.exists(line_of(a))) return 1'b0;
        rq.op = BiuWrLine;
        rq.addr = a;
        rq.size = 3'd4;
        for (int i = 0; i < BeatsPerLine; i++) rq.wdata[i*128+:128] = rnd128();
        rq.wstrb = '1;
      end
      default: begin
        sz = $urandom_range(3, 0);
        a = DevBase + addr_t'($urandom_range(DevRows * 16 - 1, 0));
        a = a & ~((addr_t'(1) << sz) - 1);
        rq.size = 3'(sz);
        rq.addr = a;
        if ($urandom_range(1, 0) == 1) begin
          if (dev_wr.exists(row_of(a)) || dev_rd.exists(row_of(a))) return 1'b0;
          rq.op = BiuWrWord;
          rq.wdata[127:0] = rnd128();
          rq.wstrb = 16'(((1 << (1 << sz)) - 1) << a[3:0]);
        end else begin
          if (dev_wr.exists(row_of(a))) return 1'b0;
          rq.op = BiuRdWord;
        end
      end
    endcase
    return 1'b1;
  endfunction

  function automatic void lock_req(input elm_biu_req_t rq);
    case (rq.op)
      BiuRdLine: begin
        if (line_rd.exists(line_of(rq.addr))) line_rd[line_of(rq.addr)]++;
        else line_rd[line_of(rq.addr)] = 1;
      end
      BiuWrLine: line_wr[line_of(rq.addr)] = 1'b1;
      BiuRdWord: begin
        if (dev_rd.exists(row_of(rq.addr))) dev_rd[row_of(rq.addr)]++;
        else dev_rd[row_of(rq.addr)] = 1;
      end
      default: dev_wr[row_of(rq.addr)] = 1'b1;
    endcase
  endfunction

  function automatic void unlock_req(input elm_biu_req_t rq);
    case (rq.op)
      BiuRdLine: begin
        line_rd[line_of(rq.addr)]--;
        if (line_rd[line_of(rq.addr)] == 0) line_rd.delete(line_of(rq.addr));
      end
      BiuWrLine: line_wr.delete(line_of(rq.addr));
      BiuRdWord: begin
        dev_rd[row_of(rq.addr)]--;
        if (dev_rd[row_of(rq.addr)] == 0) dev_rd.delete(row_of(rq.addr));
      end
      default: dev_wr.delete(row_of(rq.addr));
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Expected AXI traffic, derived from the granted requests
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    int unsigned  cli;
    int unsigned  tag;
    elm_biu_req_t req;
  } gnt_t;

  typedef struct {
    bit           valid;
    int unsigned  cli;
    int unsigned  tag;
    elm_biu_req_t req;
    bit           err_seen;
  } id_ent_t;

  typedef struct {
    longint       due;
    int unsigned  cli;
    int unsigned  tag;
    row_t         data;
    elm_bus_err_e err;
    bit           last;
  } rexp_t;

  typedef struct {
    int unsigned  tag;
    elm_bus_err_e err;
  } bexp_t;

  typedef struct {
    elm_err_src_e src;
    addr_t        addr;
    logic [1:0]   resp;
  } evexp_t;

  gnt_t    pend_rd  [$];  // granted reads waiting for their AR, in grant order
  gnt_t    pend_wr  [$];  // granted writes waiting for their AW
  elm_axi_w_t exp_w [$];  // W beats still to come, in grant order
  id_ent_t id_tab   [MaxAxiIds];
  rexp_t   rexp_q   [$];
  bexp_t   bexp_q   [NumCli][$];
  evexp_t  ev_q     [$];
  int unsigned irq_exp;
  int unsigned irq_seen;

  function automatic elm_axi_ax_t exp_ax(input elm_biu_req_t rq);
    elm_axi_ax_t ax;
    ax = '0;
    ax.prot = {rq.instr, 1'b0, rq.priv};
    case (rq.op)
      BiuRdLine: begin
        ax.addr = {rq.addr[PaddrW-1:4], 4'd0};
        ax.len = 8'd3;
        ax.size = 3'd4;
        ax.burst = AxiBurstWrap;
        ax.cache = 4'b1111;
      end
      BiuWrLine: begin
        ax.addr = {rq.addr[PaddrW-1:6], 6'd0};
        ax.len = 8'd3;
        ax.size = 3'd4;
        ax.burst = AxiBurstIncr;
        ax.cache = 4'b1111;
      end
      default: begin
        ax.addr = rq.addr;
        ax.len = 8'd0;
        ax.size = rq.size;
        ax.burst = AxiBurstIncr;
        ax.cache = 4'b0000;
      end
    endcase
    return ax;
  endfunction

  function automatic void check_ax(input elm_axi_ax_t got, input gnt_t g, input string ch);
    elm_axi_ax_t e = exp_ax(g.req);
    e.id = got.id;
    if (got != e) begin
      fail({
           $sformatf(
               "%s of client %0d tag %0d: got addr %h len %0d size %0d burst %0d cache %h",
               ch,
               g.cli,
               g.tag,
               got.addr,
               got.len,
               got.size,
               got.burst,
               got.cache
           ),
           $sformatf(
               " prot %0d, expected addr %h len %0d size %0d burst %0d cache %h prot %0d",
               got.prot,
               e.addr,
               e.len,
               e.size,
               e.burst,
               e.cache,
               e.prot
           )
           });
    end
  endfunction

  // Response check against the reference model (independent of the AXI side)
  function automatic void check_rsp(input int unsigned c, input elm_biu_rsp_t r);
    slot_t s;
    int unsigned idx;
    elm_bus_err_e e;
    row_t exp_row;
    if (!slots[c][r.tag].busy || !slots[c][r.tag].granted) begin
      fail($sformatf("client %0d: response with tag %0d that has no granted request", c, r.tag));
      return;
    end
    s = slots[c][r.tag];
    e = exp_err(s.req.addr);
    n_err_rsp[c][r.err]++;
    if (r.err != e) begin
      fail($sformatf(
           "client %0d tag %0d addr %h: err %0d, expected %0d", c, r.tag, s.req.addr, r.err, e));
    end
    case (s.req.op)
      BiuRdLine: begin
        idx = (int'(s.req.addr[5:4]) + s.beats) % 4;
        if (int'(r.beat) != idx) begin
          fail($sformatf("client %0d tag %0d: beat %0d, expected row %0d", c, r.tag, r.beat, idx));
        end
        if (r.last != (s.beats == 3)) begin
          fail($sformatf("client %0d tag %0d: last %0b on response %0d", c, r.tag, r.last, s.beats
               ));
        end
        exp_row = ref_row({s.req.addr[PaddrW-1:6], 2'(idx), 4'd0});
        if (e == BusOkay && r.data != exp_row) begin
          fail($sformatf(
               "client %0d tag %0d line %h row %0d: data %h, expected %h",
               c,
               r.tag,
               s.req.addr,
               idx,
               r.data,
               exp_row
               ));
        end
      end
      BiuRdWord: begin
        exp_row = ref_row(s.req.addr);
        if (!r.last) fail($sformatf("client %0d tag %0d: word read without last", c, r.tag));
        for (int b = 0; b < (1 << s.req.size); b++) begin
          if (e == BusOkay &&
              r.data[(int'(s.req.addr[3:0])+b)*8+:8] != exp_row[(int'(s.req.addr[3:0])+b)*8+:8])
          begin
            fail($sformatf(
                 "client %0d tag %0d addr %h size %0d: data %h, expected %h",
                 c,
                 r.tag,
                 s.req.addr,
                 s.req.size,
                 r.data,
                 exp_row
                 ));
            break;
          end
        end
      end
      BiuWrLine: begin
        if (!r.last) fail($sformatf("client %0d tag %0d: write response without last", c, r.tag));
        if (e == BusOkay) begin
          for (int i = 0; i < BeatsPerLine; i++) begin
            ref_mem[{s.req.addr[PaddrW-1:6], 2'(i)}] = s.req.wdata[i*128+:128];
          end
        end
      end
      default: begin
        if (!r.last) fail($sformatf("client %0d tag %0d: write response without last", c, r.tag));
        if (e == BusOkay) begin
          exp_row = ref_row(s.req.addr);
          for (int b = 0; b < RowBytes; b++) begin
            if (s.req.wstrb[b]) exp_row[b*8+:8] = s.req.wdata[b*8+:8];
          end
          ref_mem[s.req.addr[PaddrW-1:4]] = exp_row;
        end
      end
    endcase
    slots[c][r.tag].beats++;
    if (s.req.op != BiuRdLine || s.beats == 3) begin
      slots[c][r.tag].busy = 1'b0;
      unlock_req(s.req);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Main loop: sampling at each rising edge, drivers update with nonblocking assignments
  // ---------------------------------------------------------------------------------------------
  int unsigned issue_pct[NumCli];

  always @(posedge clk) begin
    int unsigned g;
    int unsigned ngnt;
    bit          wr_g;
    bit          rsp_r_due;
    elm_biu_req_t rq;
    int unsigned tag;
    int unsigned free_tags[$];
    gnt_t        gi;
    elm_axi_w_t  wexp;
    rexp_t       re;
    int unsigned id;
    bit          found;
    if (rst_n) begin
      cyc <= cyc + 1;
      // ---- grants: one-hot, only to a requester, arbitration order ----
      ngnt = 0;
      g = 0;
      for (int c = 0; c < NumCli; c++) begin
        if (cli_ready[c] === 1'bx) fail($sformatf("client %0d ready is X", c));
        if (cli_ready[c]) begin
          ngnt++;
          g = c;
          if (!cli_valid[c]) fail($sformatf("client %0d granted without a request", c));
        end
      end
      if (ngnt > 1) fail($sformatf("%0d grants in one cycle", ngnt));
      if (ngnt == 1 && cli_valid[g]) begin
        wr_g = is_write(cli_req[g].op);
        for (int c = 0; c < NumCli; c++) begin
          if (c != g && cli_valid[c] && is_write(cli_req[c].op) == wr_g) begin
            if (age[c] >= AgeMax && age[g] < AgeMax) begin
              fail($sformatf("client %0d granted (waited %0d) over urgent client %0d", g, age[g], c
                   ));
            end else if (age[c] < AgeMax && age[g] < AgeMax && prio(c) < prio(g)) begin
              // Urgent clients take turns (round robin); the wait bound below checks them.
              fail($sformatf("client %0d granted over client %0d of higher priority", g, c));
            end
          end
        end
      end
      for (int c = 0; c < NumCli; c++) begin
        if (cli_valid[c] && !cli_ready[c]) begin
          if (age[c] < AgeMax) age[c]++;
          if (cyc - slots[c][cur_tag[c]].pres_cyc > longint'(WaitBound)) begin
            if (cyc - slots[c][cur_tag[c]].pres_cyc == longint'(WaitBound) + 1) begin
              fail($sformatf("client %0d waits more than %0d cycles for a grant", c, WaitBound));
            end
          end
        end else begin
          age[c] = 0;
        end
      end
      // ---- record grants ----
      for (int c = 0; c < NumCli; c++) begin
        if (cli_valid[c] && cli_ready[c]) begin
          tag = cur_tag[c];
          slots[c][tag].granted = 1'b1;
          if (cyc - slots[c][tag].pres_cyc > longint'(max_wait[c])) begin
            max_wait[c] = int'(cyc - slots[c][tag].pres_cyc);
          end
          gi.cli = c;
          gi.tag = tag;
          gi.req = cli_req[c];
          if (cli_req[c] != slots[c][tag].req) fail($sformatf("client %0d payload changed", c));
          if (is_write(cli_req[c].op)) begin
            pend_wr.push_back(gi);
            if (cli_req[c].op == BiuWrLine) begin
              for (int i = 0; i < BeatsPerLine; i++) begin
                wexp.data = cli_req[c].wdata[i*128+:128];
                wexp.strb = '1;
                wexp.last = (i == BeatsPerLine - 1);
                exp_w.push_back(wexp);
              end
            end else begin
              wexp.data = cli_req[c].wdata[127:0];
              wexp.strb = cli_req[c].wstrb;
              wexp.last = 1'b1;
              exp_w.push_back(wexp);
            end
          end else begin
            pend_rd.push_back(gi);
          end
        end
      end
      // ---- AXI requests: in grant order, fields as specified ----
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        if (pend_rd.size() == 0) begin
          fail($sformatf("AR addr %h without a granted read", axi_req.ar.addr));
        end else begin
          gi = pend_rd.pop_front();
          check_ax(axi_req.ar, gi, "AR");
          id = int'(axi_req.ar.id);
          if (id < MaxAxiIds) begin
            if (id_tab[id].valid) fail($sformatf("AR ID %0d still in use", id));
            id_tab[id] = '{1'b1, gi.cli, gi.tag, gi.req, 1'b0};
          end
        end
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        if (pend_wr.size() == 0) begin
          fail($sformatf("AW addr %h without a granted write", axi_req.aw.addr));
        end else begin
          gi = pend_wr.pop_front();
          check_ax(axi_req.aw, gi, "AW");
          id = int'(axi_req.aw.id);
          if (id < MaxAxiIds) begin
            if (id_tab[id].valid) fail($sformatf("AW ID %0d still in use", id));
            id_tab[id] = '{1'b1, gi.cli, gi.tag, gi.req, 1'b0};
          end
        end
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (exp_w.size() == 0) begin
          fail("W beat without a granted write");
        end else begin
          wexp = exp_w.pop_front();
          if (axi_req.w != wexp) begin
            fail($sformatf(
                 "W beat data %h strb %h last %0b, expected %h %h %0b",
                 axi_req.w.data,
                 axi_req.w.strb,
                 axi_req.w.last,
                 wexp.data,
                 wexp.strb,
                 wexp.last
                 ));
          end
        end
      end
      // ---- AXI responses: routing expectations ----
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        id = int'(axi_rsp.r.id);
        if (id >= MaxAxiIds || !id_tab[id].valid || is_write(id_tab[id].req.op)) begin
          fail($sformatf("R with ID %0d that has no read", id));
        end else begin
          re.due = cyc + longint'(RspLat);
          re.cli = id_tab[id].cli;
          re.tag = id_tab[id].tag;
          re.data = axi_rsp.r.data;
          re.err = map_resp(axi_rsp.r.resp);
          re.last = axi_rsp.r.last;
          rexp_q.push_back(re);
          if (axi_rsp.r.resp != AxiRespOkay && !id_tab[id].err_seen) begin
            id_tab[id].err_seen = 1'b1;
            ev_q.push_back('{ErrSrcBusRead, id_tab[id].req.addr, axi_rsp.r.resp});
          end
          if (axi_rsp.r.last) id_tab[id].valid = 1'b0;
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        id = int'(axi_rsp.b.id);
        if (id >= MaxAxiIds || !id_tab[id].valid || !is_write(id_tab[id].req.op)) begin
          fail($sformatf("B with ID %0d that has no write", id));
        end else begin
          bexp_q[id_tab[id].cli].push_back('{id_tab[id].tag, map_resp(axi_rsp.b.resp)});
          if (axi_rsp.b.resp != AxiRespOkay) begin
            ev_q.push_back('{ErrSrcBusWrite, id_tab[id].req.addr, axi_rsp.b.resp});
          end
          id_tab[id].valid = 1'b0;
        end
      end
      // ---- client responses: routing and timing, then the reference model ----
      for (int c = 0; c < NumCli; c++) begin
        rsp_r_due = 1'b0;
        if (rexp_q.size() != 0 && rexp_q[0].due == cyc && rexp_q[0].cli == c) begin
          rsp_r_due = 1'b1;
          re = rexp_q.pop_front();
          if (!cli_rsp[c].valid) begin
            fail($sformatf(
                 "client %0d: R beat of tag %0d not delivered %0d cycles after AXI R",
                 c,
                 re.tag,
                 RspLat
                 ));
          end else if (cli_rsp[c].tag != 4'(re.tag) || cli_rsp[c].data != re.data ||
                       cli_rsp[c].err != re.err || cli_rsp[c].last != re.last) begin
            fail({
                 $sformatf(
                     "client %0d: beat tag %0d data %h err %0d last %0b, AXI R gave tag",
                     c,
                     cli_rsp[c].tag,
                     cli_rsp[c].data,
                     cli_rsp[c].err,
                     cli_rsp[c].last
                 ),
                 $sformatf(" %0d data %h err %0d last %0b", re.tag, re.data, re.err, re.last)
                 });
          end
        end
        if (cli_rsp[c].valid === 1'bx) fail($sformatf("client %0d response valid is X", c));
        if (cli_rsp[c].valid) begin
          if (!rsp_r_due) begin
            if (bexp_q[c].size() == 0) begin
              fail($sformatf(
                   "client %0d: response tag %0d with no AXI R or B behind it", c, cli_rsp[c].tag));
            end else if (cli_rsp[c].tag != 4'(bexp_q[c][0].tag) ||
                         cli_rsp[c].err != bexp_q[c][0].err) begin
              fail($sformatf(
                   "client %0d: write response tag %0d err %0d, AXI B gave %0d %0d",
                   c,
                   cli_rsp[c].tag,
                   cli_rsp[c].err,
                   bexp_q[c][0].tag,
                   bexp_q[c][0].err
                   ));
              void'(bexp_q[c].pop_front());
            end else begin
              void'(bexp_q[c].pop_front());
            end
            if (c == CWb && cli_rsp[c].err != BusOkay) irq_exp++;
          end
          check_rsp(c, cli_rsp[c]);
        end
      end
      if (rexp_q.size() != 0 && rexp_q[0].due < cyc) begin
        fail("R beat expectation left behind (beats out of order)");
        void'(rexp_q.pop_front());
      end
      // ---- error events and the bus-error interrupt ----
      if (bus_err_irq) irq_seen++;
      if (irq_seen > irq_exp + 1 || irq_exp > irq_seen + 3) begin
        fail($sformatf("bus_err_irq_o pulses %0d, write-back errors %0d", irq_seen, irq_exp));
        irq_seen = irq_exp;
      end
      if (err_ev.valid) begin
        found = 1'b0;
        for (int i = 0; i < ev_q.size(); i++) begin
          if (ev_q[i].src == err_ev.src && ev_q[i].addr == err_ev.addr &&
              err_ev.syndrome == 16'(ev_q[i].resp)) begin
            found = 1'b1;
            ev_q.delete(i);
            break;
          end
        end
        if (!found || err_ev.sev != SevUncorrected) begin
          fail($sformatf(
               "unexpected error event src %0d sev %0d addr %h syndrome %h",
               err_ev.src,
               err_ev.sev,
               err_ev.addr,
               err_ev.syndrome
               ));
        end
      end
      // ---- drivers: hold until ready, then maybe a new request ----
      for (int c = 0; c < NumCli; c++) begin
        if (!cli_valid[c] || cli_ready[c]) begin
          cli_valid[c] <= 1'b0;
          if (traffic_on && $urandom_range(99, 0) < issue_pct[c]) begin
            free_tags.delete();
            for (int t = 0; t < NumTags; t++) if (!slots[c][t].busy) free_tags.push_back(t);
            if (free_tags.size() != 0 && make_req(c, rq)) begin
              tag = free_tags[$urandom_range(free_tags.size() - 1, 0)];
              rq.tag = 4'(tag);
              lock_req(rq);
              slots[c][tag] = '{1'b1, 1'b0, rq, 0, cyc + 1};
              cur_tag[c] = tag;
              n_req[c]++;
              cli_valid[c] <= 1'b1;
              cli_req[c] <= rq;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence: preload, reset, traffic, drain, final checks
  // ---------------------------------------------------------------------------------------------
  function automatic bit all_idle();
    for (int c = 0; c < NumCli; c++) begin
      if (cli_valid[c]) return 1'b0;
      for (int t = 0; t < NumTags; t++) if (slots[c][t].busy) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    row_t   v;
    addr_t  a;
    longint t0;
    bit     ok;
    string  why;
    errors = 0;
    cyc = 0;
    traffic_on = 1'b0;
    irq_exp = 0;
    irq_seen = 0;
    rst_n = 1'b0;
    issue_pct[CIc] = 35;
    issue_pct[CDc] = 50;
    issue_pct[CWb] = 35;
    issue_pct[CDev] = 25;
    for (int c = 0; c < NumCli; c++) begin
      cli_valid[c] = 1'b0;
      cli_req[c] = '0;
      cur_tag[c] = 0;
      age[c] = 0;
      max_wait[c] = 0;
      n_req[c] = 0;
      for (int e = 0; e < 4; e++) n_err_rsp[c][e] = 0;
      for (int t = 0; t < NumTags; t++) slots[c][t] = '{1'b0, 1'b0, '0, 0, 0};
    end
    for (int i = 0; i < MaxAxiIds; i++) id_tab[i] = '{1'b0, 0, 0, '0, 1'b0};
    ok = $value$plusargs("axi_slverr_lo=%h", slverr_lo) && $value$plusargs(
        "axi_slverr_hi=%h", slverr_hi) && $value$plusargs("axi_decerr_lo=%h", decerr_lo) &&
        $value$plusargs("axi_decerr_hi=%h", decerr_hi);
    if (!ok) begin
      $display("FAIL tb_elm_biu: +axi_slverr_lo/_hi and +axi_decerr_lo/_hi are required");
      $fatal(1);
    end
    // Preload the memory model and the reference with random rows
    #1;
    for (int i = 0; i < LineCount * 4; i++) begin
      a = LineBase + addr_t'(i) * 16;
      v = rnd128();
      ref_mem[a[PaddrW-1:4]] = v;
      u_bfm.mem_q[a[PaddrW-1:4]] = v;
    end
    for (int i = 0; i < DecLineCount * 4; i++) begin
      a = DecLineBase + addr_t'(i) * 16;
      v = rnd128();
      ref_mem[a[PaddrW-1:4]] = v;
      u_bfm.mem_q[a[PaddrW-1:4]] = v;
    end
    for (int i = 0; i < DevRows; i++) begin
      a = DevBase + addr_t'(i) * 16;
      v = rnd128();
      ref_mem[a[PaddrW-1:4]] = v;
      u_bfm.mem_q[a[PaddrW-1:4]] = v;
    end
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    traffic_on = 1'b1;
    repeat (TrafficCycles) @(posedge clk);
    traffic_on = 1'b0;
    t0 = cyc;
    while (!all_idle() && cyc - t0 < longint'(DrainLimit)) @(posedge clk);
    repeat (20) @(posedge clk);
    // ---- final checks ----
    why = "";
    if (!all_idle()) why = "requests still outstanding after the drain limit (lost responses)";
    for (int c = 0; c < NumCli; c++) begin
      for (int t = 0; t < NumTags; t++) begin
        if (slots[c][t].busy && errors < 40) begin
          $display("ERROR: client %0d tag %0d op %0d addr %h: %0d responses", c, t,
                   slots[c][t].req.op, slots[c][t].req.addr, slots[c][t].beats);
        end
      end
    end
    if (pend_rd.size() != 0 || pend_wr.size() != 0 || exp_w.size() != 0) begin
      fail($sformatf(
           "granted requests without AXI traffic: %0d reads, %0d writes, %0d W beats",
           pend_rd.size(),
           pend_wr.size(),
           exp_w.size()
           ));
    end
    for (int c = 0; c < NumCli; c++) begin
      if (bexp_q[c].size() != 0) fail($sformatf("client %0d: B responses not delivered", c));
    end
    if (rexp_q.size() != 0) fail("R beats not delivered");
    if (ev_q.size() != 0) begin
      fail($sformatf(
           "%0d bus errors without an error event (first addr %h)", ev_q.size(), ev_q[0].addr));
    end
    if (irq_seen != irq_exp) begin
      fail($sformatf("bus_err_irq_o pulses %0d, write-back errors %0d", irq_seen, irq_exp));
    end
    if (mon_errs != 0) fail($sformatf("%0d AXI protocol errors (monitor)", mon_errs));
    if (bfm_error) fail("AXI memory model reports protocol errors");
    for (int i = 0; i < NumIds; i++) begin
      if (id_use[i] < 2) fail($sformatf("ID %0d used %0d times (no reuse seen)", i, id_use[i]));
    end
    // The error paths must have run: each client saw both error codes
    for (int c = 0; c < NumCli; c++) begin
      if (n_err_rsp[c][BusSlvErr] == 0 || n_err_rsp[c][BusDecErr] == 0 ||
          n_err_rsp[c][BusOkay] == 0) begin
        fail($sformatf(
             "client %0d: responses okay %0d slverr %0d decerr %0d (error paths not run)",
             c,
             n_err_rsp[c][BusOkay],
             n_err_rsp[c][BusSlvErr],
             n_err_rsp[c][BusDecErr]
             ));
      end
      $display(
          "INFO client %0d: %0d requests, longest wait %0d cycles, okay %0d slverr %0d decerr %0d",
          c, n_req[c], max_wait[c], n_err_rsp[c][BusOkay], n_err_rsp[c][BusSlvErr],
          n_err_rsp[c][BusDecErr]);
    end
    $display("INFO write-back error interrupts %0d; ID uses:", irq_seen);
    for (int i = 0; i < NumIds; i++) $display("INFO   ID %0d: %0d", i, id_use[i]);
    if (why != "") fail(why);
    if (errors == 0) begin
      $display("PASS tb_elm_biu");
      $finish;
    end else begin
      $display("FAIL tb_elm_biu: %0d errors, first shown above", errors);
      $fatal(1);
    end
  end

  // Watchdog: the whole test must end in bounded time
  initial begin
    #(2 * (TrafficCycles + DrainLimit + 1000));
    $display("FAIL tb_elm_biu: watchdog expired at cycle %0d", cyc);
    $fatal(1);
  end

endmodule
