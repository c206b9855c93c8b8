// elm_coh_checker: top-level memory scoreboard (testbench only; bound into every elm_core by
// elm_coh_checker_bind; on with +coh_check). Model of main memory, written from the ISA and the
// coherence contract, never read from the design: the program image (+elf_image), committed
// stores applied at retirement, LR/SC/AMOs when their D-cache response returns (they run at
// the ROB head) and the second agent's line writes at the end of their snoop. Lines written
// by the agent keep every version with the time it became visible.
// Checks, at each load's retirement (address from its load-queue entry, value from the
// register file as the commit monitor prints it): a byte of a line the agent never wrote
// equals the model; a byte of an agent line equals a version that was visible at some time
// between the load's dispatch and its retirement, and no older version than an older load of
// that byte saw (same-address load order; after an invalidation's response a load that
// performs later cannot see the old data). SC: a success needs an LR reservation on the line
// with no agent write to the line since the LR; the written value goes into the model only on
// success; an AMO's read value and its result. A core store into an agent line is reported
// (its time of performing is not known to the model). Publishes the expected bytes for the
// final image (elm_coh_pkg). Errors stop the test through elm_coh_pkg::end_reason.
module elm_coh_checker #(
    parameter elm_pkg::elm_cfg_t Cfg = elm_pkg::ElmCfgApplication,
    localparam int unsigned CW = Cfg.CommitWidth,
    localparam int unsigned NL = Cfg.LdqEntries,
    localparam int unsigned NS = Cfg.StqEntries,
    localparam int unsigned DW = Cfg.DecodeWidth,
    localparam int unsigned IntPhysRegs = Cfg.IntPhysRegs,
    localparam int unsigned FpPhysRegs = Cfg.FpPhysRegs
) (
    // clock and reset of the core
    input logic                                        clk_i,
    input logic                                        rst_ni,
    // retire slots of the commit unit, slot 0 oldest
    input elm_pkg::elm_retire_t       [CW-1:0]         retire_i,
    // physical register files (data [63:0], check bits [71:64])
    input logic                       [71:0]           rf_i   [IntPhysRegs],
    input logic                       [71:0]           fp_rf_i[FpPhysRegs],
    // load queue, store queue (commit pointer), dispatch
    input elm_lsu_pkg::lsu_lq_entry_t [NL-1:0]         lq_i,
    input elm_pkg::elm_ldq_idx_t                       lq_head_i,
    input elm_lsu_pkg::lsu_sq_entry_t [NS-1:0]         sq_i,
    input elm_pkg::elm_stq_idx_t                       sq_cmt_i,
    input elm_pkg::elm_uop_t          [DW-1:0]         dis_uop_i,
    input logic                       [DW-1:0]         dis_valid_i,
    // LR/SC/AMO response at the ROB head (load-queue head)
    input logic                                        amo_done_i,
    input logic                       [63:0]           amo_data_i,
    input logic                                        amo_exc_i
);
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_lsu_pkg::*;
  import elm_coh_pkg::*;

  localparam longint unsigned MainLo = 64'h8000_0000;
  localparam int unsigned MaxErrors = 10;

  typedef longint unsigned addr_t;
  typedef struct {
    time          t;
    logic [511:0] d;
  } lver_t;

  bit on;
  byte unsigned mem[addr_t];  // latest value of every byte written or loaded from the image
  lver_t lvers[addr_t][$];  // versions of agent lines, by line address
  int unsigned seen[addr_t];  // highest version index a retired load of the byte saw
  time disp_t[NL];
  bit final_has[addr_t];
  // LR reservation of the model and the pending atomic result
  bit resv_valid;
  addr_t resv_line;
  time resv_t;
  bit at_valid;
  logic [63:0] at_rd;  // expected rd (load form)
  int unsigned n_err, n_ld, n_ld_agent, n_st, n_sc_ok, n_sc_fail, n_amo, n_agent_wr, n_old_seen;

  function automatic void err(input string msg);
    n_err++;
    if (n_err <= MaxErrors) $display("ERROR coherence checker @%0t: %s", $time, msg);
    if (end_reason == "") end_reason = {"coherence checker: ", msg};
  endfunction

  function automatic addr_t line_of(input addr_t a);
    return a & ~addr_t'(63);
  endfunction

  function automatic byte unsigned rd_byte(input addr_t a);
    return mem.exists(a) ? mem[a] : 8'h00;
  endfunction

  function automatic void expect_line(input addr_t l);
    if (!final_has.exists(l)) begin
      final_has[l] = 1'b1;
      final_lines.push_back(line_t'(l >> 6));
    end
  endfunction

  function automatic logic [511:0] line_data(input addr_t l);
    logic [511:0] d;
    for (int b = 0; b < 64; b++) d[b*8+:8] = rd_byte(l + addr_t'(b));
    return d;
  endfunction

  // a write of the core (store, SC, AMO) at time t
  function automatic void core_write(input addr_t a, input byte unsigned v, input bit atomic);
    addr_t l = line_of(a);
    if (lvers.exists(l)) begin
      if (!atomic) err($sformatf("store to 0x%0h: a line the agent writes (not modeled)", a));
      else begin
        lver_t nv;
        nv.t = $time;
        nv.d = lvers[l][lvers[l].size()-1].d;
        nv.d[9'((a-l)*8)+:8] = v;
        lvers[l].push_back(nv);
      end
    end
    mem[a] = v;
    exp_byte[a] = v;
    expect_line(l);
  endfunction

  function automatic void load_image();
    string path;
    int fd;
    logic [51:0] row;
    logic [127:0] data;
    if (!$value$plusargs("elf_image=%s", path)) return;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      err($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        fd, "%h %h\n", row, data
    ) == 2) begin
      for (int b = 0; b < 16; b++) mem[addr_t'({row, 4'd0})+addr_t'(b)] = data[b*8+:8];
    end
    $fclose(fd);
  endfunction

  initial begin
    on = $test$plusargs("coh_check");
    checker_on = on;
    n_err = 0;
    n_ld = 0;
    n_ld_agent = 0;
    n_st = 0;
    n_sc_ok = 0;
    n_sc_fail = 0;
    n_amo = 0;
    n_agent_wr = 0;
    n_old_seen = 0;
    resv_valid = 1'b0;
    at_valid = 1'b0;
    if (on) load_image();
  end

  // byte address k of an access (the bytes past its page are in the second page)
  function automatic addr_t byte_addr(input logic [PaddrHiW-1:0] hi, input logic [PaddrHiW-1:0] hi2,
                                      input logic [63:0] va, input int k);
    logic [12:0] off = {1'b0, va[11:0]} + 13'(k);
    return off[12] ? addr_t'({hi2, off[11:0]}) : addr_t'({hi, off[11:0]});
  endfunction

  function automatic logic [63:0] rf_val(input logic [71:0] code);
    return code[63:0];  // the check bits are not used: no errors are injected in these tests
  endfunction

  // legal version of byte a for a load dispatched at t0 that saw value v
  function automatic void check_agent_byte(input addr_t a, input byte unsigned v, input time t0,
                                           input string what);
    addr_t l = line_of(a);
    int unsigned lo = seen.exists(a) ? seen[a] : 0;
    int found = -1;
    for (int k = int'(lo); k < lvers[l].size(); k++) begin
      time t_end = (k + 1 < lvers[l].size()) ? lvers[l][k+1].t : $time;
      if (lvers[l][k].d[9'((a-l)*8)+:8] == v && t_end >= t0 && lvers[l][k].t <= $time) begin
        found = k;
        break;
      end
    end
    if (found < 0) begin
      err($sformatf(
          "%s: byte 0x%0h = 0x%02h is no legal value (versions %0d..%0d, newest 0x%02h)",
          what,
          a,
          v,
          lo,
          lvers[l].size() - 1,
          lvers[l][lvers[l].size()-1].d[9'((a-l)*8)+:8]
          ));
    end else begin
      if (found + 1 < lvers[l].size()) n_old_seen++;
      seen[a] = found;
    end
  endfunction

  // agent writes, in order, up to now
  task automatic take_agent_writes();
    while (agent_wr_q.size() != 0 && agent_wr_q[0].t <= $time) begin
      agent_wr_t w = agent_wr_q.pop_front();
      addr_t l = addr_t'({w.line, 6'd0});
      lver_t nv;
      if (!lvers.exists(l)) begin
        lver_t v0;
        v0.t = 0;
        v0.d = line_data(l);
        lvers[l].push_back(v0);
      end
      nv.t = w.t;
      nv.d = lvers[l][lvers[l].size()-1].d;
      for (int b = 0; b < 64; b++) begin
        if (w.be[b]) begin
          nv.d[b*8+:8] = w.data[b*8+:8];
          mem[l+addr_t'(b)] = w.data[b*8+:8];
          exp_byte[l+addr_t'(b)] = w.data[b*8+:8];
        end
      end
      lvers[l].push_back(nv);
      expect_line(l);
      n_agent_wr++;
      if (resv_valid && resv_line == l) resv_valid = 1'b0;
    end
  endtask

  function automatic logic [63:0] amo_alu(input logic [4:0] op, input logic [63:0] m,
                                          input logic [63:0] s, input bit word);
    logic [63:0] a = word ? {{32{m[31]}}, m[31:0]} : m;
    logic [63:0] b = word ? {{32{s[31]}}, s[31:0]} : s;
    logic [63:0] au = word ? {32'd0, m[31:0]} : m;
    logic [63:0] bu = word ? {32'd0, s[31:0]} : s;
    case (op)
      F5AmoSwap: return s;
      F5AmoAdd: return m + s;
      F5AmoXor: return m ^ s;
      F5AmoAnd: return m & s;
      F5AmoOr: return m | s;
      F5AmoMin: return ($signed(a) < $signed(b)) ? m : s;
      F5AmoMax: return ($signed(a) > $signed(b)) ? m : s;
      F5AmoMinu: return (au < bu) ? m : s;
      F5AmoMaxu: return (au > bu) ? m : s;
      default: return s;
    endcase
  endfunction

  // LR/SC/AMO performed: the load-queue head, rs2 in the store queue at the commit pointer
  task automatic take_atomic();
    lsu_lq_entry_t e = lq_i[lq_head_i[LdqIdxW-1:0]];
    lsu_sq_entry_t s = sq_i[sq_cmt_i[StqIdxW-1:0]];
    int nb = 1 << e.size;
    addr_t a = addr_t'({e.paddr_hi, e.vaddr[11:0]});
    addr_t l = line_of(a);
    logic [63:0] m = '0;
    logic [63:0] nv;
    bit word = (e.size == 2'd2);
    if (amo_exc_i || a < MainLo) return;
    for (int b = 0; b < nb; b++) m[b*8+:8] = rd_byte(a + addr_t'(b));
    at_valid = 1'b1;
    if (e.amo_op == F5Lr) begin
      resv_valid = 1'b1;
      resv_line = l;
      resv_t = $time;
      at_rd = word ? {{32{m[31]}}, m[31:0]} : m;
      // the LR's value is checked at retirement like a load
      at_valid = 1'b0;
    end else if (e.amo_op == F5Sc) begin
      bit fail = amo_data_i[0];
      at_rd = 64'(fail);
      if (!fail) begin
        if (!resv_valid || resv_line != l) begin
          err($sformatf(
              "SC to 0x%0h succeeded without a reservation on its line (lost to an %s)",
              a,
              "agent write, another LR or none taken"
              ));
        end
        for (int b = 0; b < nb; b++) core_write(a + addr_t'(b), s.data[b*8+:8], 1'b1);
        n_sc_ok++;
      end else begin
        n_sc_fail++;
      end
      resv_valid = 1'b0;
    end else begin
      nv = amo_alu(e.amo_op, m, s.data, word);
      at_rd = word ? {{32{m[31]}}, m[31:0]} : m;
      for (int b = 0; b < nb; b++) core_write(a + addr_t'(b), nv[b*8+:8], 1'b1);
      n_amo++;
    end
  endtask

  // a load (or LR) retires with register value v
  task automatic check_load(input lsu_lq_entry_t e, input time t0, input logic [63:0] v,
                            input bit fp, input logic [63:0] pc);
    int nb = 1 << e.size;
    logic [63:0] ext;
    bit agent = 1'b0;
    string what = $sformatf("load at pc 0x%0h", pc);
    addr_t a0 = byte_addr(e.paddr_hi, e.paddr_hi2, e.vaddr, 0);
    if (a0 < MainLo) return;  // device region: not memory
    n_ld++;
    // the register's bits above the access: zero or sign extension, NaN boxing
    if (nb < 8) begin
      if (fp) ext = '1;
      else if (e.is_unsigned) ext = '0;
      else ext = v[nb*8-1] ? '1 : '0;
      for (int b = nb; b < 8; b++) begin
        if (v[b*8+:8] != ext[b*8+:8]) begin
          err($sformatf("%s: value 0x%016h is not extended from %0d bytes", what, v, nb));
          return;
        end
      end
    end
    for (int b = 0; b < nb; b++) begin
      addr_t a = byte_addr(e.paddr_hi, e.paddr_hi2, e.vaddr, b);
      if (lvers.exists(line_of(a))) begin
        agent = 1'b1;
        check_agent_byte(a, v[b*8+:8], t0, what);
      end else if (v[b*8+:8] != rd_byte(a)) begin
        err($sformatf(
            "%s: byte 0x%0h = 0x%02h, the model holds 0x%02h", what, a, v[b*8+:8], rd_byte(a)));
      end
    end
    if (agent) n_ld_agent++;
  endtask

  always @(posedge clk_i) begin
    if (on && rst_ni) begin
      automatic int nld = 0;
      automatic int nst = 0;
      take_agent_writes();
      for (int k = 0; k < int'(CW); k++) begin
        if (retire_i[k].valid && retire_i[k].is_load) begin
          automatic int i = (int'(lq_head_i[LdqIdxW-1:0]) + nld) % NL;
          automatic lsu_lq_entry_t e = lq_i[i];
          automatic logic [63:0] v;
          automatic bit no_rd;
          automatic bit fp = retire_i[k].rd_fp;
          automatic logic [63:0] pc =
              {{24{retire_i[k].pc[$bits(retire_i[k].pc)-1]}}, retire_i[k].pc};
          v = fp ? rf_val(fp_rf_i[int'(retire_i[k].pdst)]) : rf_val(rf_i[int'(retire_i[k].pdst)]);
          no_rd = !retire_i[k].rd_we || (!fp && retire_i[k].rd == 5'd0);
          if (!e.amo || e.amo_op == F5Lr) begin
            if (!no_rd) check_load(e, disp_t[i], v, fp, pc);
          end else if (at_valid) begin
            if (!no_rd && v != at_rd) begin
              err($sformatf(
                  "%s at pc 0x%0h: rd 0x%016h, expected 0x%016h",
                  (e.amo_op == F5Sc) ? "SC" : "AMO",
                  pc,
                  v,
                  at_rd
                  ));
            end
            at_valid = 1'b0;
          end
          nld++;
        end
        if (retire_i[k].valid && retire_i[k].is_store && !retire_i[k].is_load) begin
          automatic int i = (int'(sq_cmt_i[StqIdxW-1:0]) + nst) % NS;
          automatic lsu_sq_entry_t s = sq_i[i];
          if (!s.device) begin
            for (int b = 0; b < (1 << s.size); b++) begin
              automatic addr_t a = byte_addr(s.paddr_hi, s.paddr_hi2, s.vaddr, b);
              if (a >= MainLo) core_write(a, s.data[b*8+:8], 1'b0);
            end
            n_st++;
          end
        end
        if (retire_i[k].valid && retire_i[k].is_store) nst++;
      end
      if (amo_done_i) take_atomic();
      for (int k = 0; k < int'(DW); k++) begin
        if (dis_valid_i[k] && (dis_uop_i[k].fu == FuLd || dis_uop_i[k].fu == FuAmo)) begin
          disp_t[int'(dis_uop_i[k].ldq_idx[LdqIdxW-1:0])%NL] = $time;
        end
      end
    end
  end

  final begin
    if (on) begin
      $display(
          "INFO coherence checker: %0d loads (%0d of agent lines, %0d saw a version %s), %0d %s",
          n_ld, n_ld_agent, n_old_seen, "older than the newest", n_st, "stores");
      $display("INFO coherence checker: %0d SC succeeded, %0d failed, %0d AMOs, %0d %s, %0d errors",
               n_sc_ok, n_sc_fail, n_amo, n_agent_wr, "agent writes", n_err);
      $display("COVER coh_load_agent_line %0d", n_ld_agent);
      $display("COVER coh_load_older_version %0d", n_old_seen);
      $display("COVER coh_sc_fail %0d", n_sc_fail);
      $display("COVER coh_sc_success %0d", n_sc_ok);
    end
  end
endmodule
