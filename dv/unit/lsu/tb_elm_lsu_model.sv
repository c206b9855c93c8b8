// tb_elm_lsu_model: reference model of the load-store unit's ordering rules for one hart,
// written from the ISA's memory semantics: every load returns, byte by byte, the value of the
// youngest older store to that byte in program order, else the initial memory; stores reach
// memory in program order. The testbench applies stores at their retirement (apply_store) and
// asks for a load's value at its retirement (load_value), when exactly the older stores have
// been applied. Misaligned and split accesses are byte lists like any other. The final image
// (byte_at) is compared with the D-cache model's memory after the store buffer has drained.
// LR, SC and AMOs follow the A extension: an AMO returns the old value (a word sign-extended)
// and writes op(old, rs2) of its size; LR returns the value and reserves its reservation set
// (the 64-byte line, this design's choice); SC writes and returns 0 when the reservation
// holds for its address, else returns 1 and writes nothing; SC and every flush (trap,
// refetch) end the reservation.
class tb_elm_lsu_model;
  byte unsigned mem[longint unsigned];
  bit resv_valid;
  longint unsigned resv_line;

  function new();
    resv_valid = 0;
    resv_line = 0;
  endfunction

  function byte unsigned byte_at(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : init_byte(addr);
  endfunction

  // Initial memory: a fixed function of the address (the D-cache model uses the same one).
  static function byte unsigned init_byte(longint unsigned addr);
    return byte'(addr * 8'd37 + (addr >> 8));
  endfunction

  function void apply_store(longint unsigned addr, int unsigned size_log2, longint unsigned data);
    for (int unsigned b = 0; b < (1 << size_log2); b++) begin
      mem[addr+longint'(b)] = byte'(data >> (8 * b));
    end
  endfunction

  function longint unsigned load_value(longint unsigned addr, int unsigned size_log2,
                                       bit is_unsigned);
    longint unsigned v;
    int unsigned n;
    n = 1 << size_log2;
    v = 0;
    for (int unsigned b = 0; b < n; b++) begin
      v |= longint'(byte_at(addr + longint'(b))) << (8 * b);
    end
    if (!is_unsigned && n < 8 && v[8*n-1]) begin
      v |= ~((64'd1 << (8 * n)) - 1);
    end
    return v;
  endfunction

  function void flush();
    resv_valid = 0;
  endfunction

  // Performs LR (op F5Lr), SC (F5Sc) or an AMO of size_log2 (2 or 3); returns rd.
  function longint unsigned atomic(longint unsigned addr, int unsigned size_log2, logic [4:0] op,
                                   longint unsigned src);
    longint unsigned old;
    longint unsigned nv;
    longint signed so;
    longint signed ss;
    longint unsigned us;
    bit word;
    word = size_log2 == 2;
    old = load_value(addr, size_log2, 1'b0);  // a word sign-extended
    so = longint'(old);
    ss = word ? longint'(int'(src[31:0])) : longint'(src);
    us = longint'(ss);  // sign extension keeps the unsigned order of words
    if (op == elm_isa_pkg::F5Lr) begin
      resv_valid = 1;
      resv_line = addr >> 6;
      return old;
    end
    if (op == elm_isa_pkg::F5Sc) begin
      if (resv_valid && (resv_line == (addr >> 6))) begin
        resv_valid = 0;
        apply_store(addr, size_log2, src);
        return 0;
      end
      resv_valid = 0;
      return 1;
    end
    case (op)
      elm_isa_pkg::F5AmoSwap: nv = src;
      elm_isa_pkg::F5AmoAdd:  nv = old + src;
      elm_isa_pkg::F5AmoXor:  nv = old ^ src;
      elm_isa_pkg::F5AmoAnd:  nv = old & src;
      elm_isa_pkg::F5AmoOr:   nv = old | src;
      elm_isa_pkg::F5AmoMin:  nv = (so < ss) ? old : src;
      elm_isa_pkg::F5AmoMax:  nv = (so > ss) ? old : src;
      elm_isa_pkg::F5AmoMinu: nv = (old < us) ? old : src;
      elm_isa_pkg::F5AmoMaxu: nv = (old > us) ? old : src;
      default:   nv = old;
    endcase
    apply_store(addr, size_log2, nv);
    return old;
  endfunction
endclass
