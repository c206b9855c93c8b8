// tb_elm_fe_program: the instruction image of tb_elm_frontend and its architectural
// control-flow model. A small two-pass assembler places 32-bit and RVC instructions (labels,
// alignment to a parcel offset in the 16-byte packet or the 64-byte line), and records for
// every instruction its length and control-flow kind. The model walks the program as a hart
// would: a conditional branch's k-th execution takes the outcome of a fixed table (always,
// never, a period, or a pseudo-random draw with a given taken percentage, from its pc and k),
// JAL goes to its target, a call pushes its return address on the model's call stack and a
// return pops it. Unwritten memory reads as C.NOP parcels.
package tb_elm_fe_program_pkg;

  import elm_pkg::*;
  import tb_elm_fe_rvc_ref_pkg::*;

  typedef enum int unsigned {
    KNone,
    KBranch,  // conditional branch (32-bit or C.BEQZ/C.BNEZ)
    KJal,     // JAL x0 or C.J
    KCall,    // JAL ra
    KRet      // JALR x0, 0(ra) or C.JR ra
  } tb_kind_e;

  typedef enum int unsigned {
    OcAlways,
    OcNever,
    OcPeriod,  // taken except every param-th execution
    OcRandom   // taken with param percent
  } tb_outcome_e;

  typedef struct {
    int unsigned len;  // bytes
    tb_kind_e    kind;
    string       label;  // target
    logic [31:0] word;   // 32-bit encoding before the offset is patched, or the RVC parcel
    bit          rvc;
    tb_outcome_e oc;
    int unsigned param;
    string       name;   // for messages and statistics
  } tb_ins_t;

  // One instruction of the architectural stream.
  typedef struct {
    elm_pc_t     pc;
    logic [31:0] raw;
    logic [31:0] instr;
    bit          rvc;
    tb_kind_e    kind;
    bit          taken;
    elm_pc_t     next_pc;
    string       name;
    int unsigned depth;  // call depth before the instruction
  } tb_step_t;

  class tb_elm_fe_program;
    logic        [15:0] mem      [elm_pc_t];
    tb_ins_t            ins      [elm_pc_t];
    elm_pc_t            lab      [string];
    int unsigned        exec_cnt [elm_pc_t];
    elm_pc_t            cur;
    elm_pc_t            entry;
    // Architectural state of the model
    elm_pc_t            pc;
    elm_pc_t            stack    [$];
    int unsigned        errors;

    function new(elm_pc_t base);
      cur    = base;
      entry  = base;
      pc     = base;
      errors = 0;
    endfunction

    // ---------------------------------------------------------------------------------------
    // Assembler
    // ---------------------------------------------------------------------------------------
    function void label(string name);
      lab[name] = cur;
    endfunction

    static function tb_ins_t blank();
      tb_ins_t i;
      i.len   = 0;
      i.kind  = KNone;
      i.label = "";
      i.word  = '0;
      i.rvc   = 1'b0;
      i.oc    = OcAlways;
      i.param = 0;
      i.name  = "";
      return i;
    endfunction

    function void put(tb_ins_t i);
      ins[cur] = i;
      cur      = cur + elm_pc_t'(i.len);
    endfunction

    function void i32(logic [31:0] w, string name = "");
      tb_ins_t i;
      i       = blank();
      i.len   = 4;
      i.kind  = KNone;
      i.word  = w;
      i.name  = name;
      put(i);
    endfunction

    function void c16(logic [15:0] p, string name = "");
      tb_ins_t i;
      i      = blank();
      i.len  = 2;
      i.kind = KNone;
      i.word = {16'h0, p};
      i.rvc  = 1'b1;
      i.name = name;
      put(i);
    endfunction

    // A random legal RVC instruction that is no control transfer and no HINT.
    function logic [15:0] rand_rvc();
      logic [15:0] p;
      logic [31:0] e;
      forever begin
        p = 16'($urandom());
        if (p[1:0] == 2'b11) continue;
        // Bias towards the stack-pointer forms (C.ADDI16SP needs rd = x2)
        if ($urandom_range(3) == 0) p[11:7] = 5'd2;
        e = rvc_expand(p);
        if (e == '0) continue;
        if ((e[6:0] == OpBranch) || (e[6:0] == OpJal) || (e[6:0] == OpJalr) ||
            (e[6:0] == OpSystem)) begin
          continue;
        end
        if (((e[6:0] == OpImm) || (e[6:0] == OpImm32) || (e[6:0] == OpLui) ||
             (e[6:0] == OpReg) || (e[6:0] == OpReg32) || (e[6:0] == OpLoad)) &&
            (e[11:7] == 5'd0)) begin
          continue;
        end
        if ((e[6:0] == OpImm) && ((e[14:12] == 3'b001) || (e[14:12] == 3'b101)) &&
            (e[25:20] == '0)) begin
          continue;  // shift by zero: HINT
        end
        return p;
      end
    endfunction

    function logic [31:0] rand_i32();
      logic [4:0] rd;
      logic [4:0] rs1;
      logic [4:0] rs2;
      rd  = 5'($urandom_range(31, 1));
      rs1 = 5'($urandom_range(31));
      rs2 = 5'($urandom_range(31));
      case ($urandom_range(
          6
      ))
        0: return enc_i(OpImm, 3'($urandom_range(7) & 3'b110), rd, rs1, 12'($urandom()));
        1: return enc_r(OpReg, 3'b000, 7'b0100000, rd, rs1, rs2);
        2: return enc_r(OpReg, 3'($urandom_range(7)), 7'b0000000, rd, rs1, rs2);
        3: return enc_u(OpLui, rd, 20'($urandom()));
        4: return enc_i(OpLoad, 3'b011, rd, rs1, 12'($urandom()));
        5: return enc_s(OpStore, 3'b011, rs1, rs2, 12'($urandom()));
        default: return enc_i(OpImm32, 3'b000, rd, rs1, 12'($urandom()));
      endcase
    endfunction

    // n random non-control RVC instructions.
    function void fill_rvc(int unsigned n);
      for (int unsigned k = 0; k < n; k++) c16(rand_rvc());
    endfunction

    // n random non-control instructions, RVC and 32-bit mixed.
    function void fill(int unsigned n);
      for (int unsigned k = 0; k < n; k++) begin
        if ($urandom_range(1) == 0) c16(rand_rvc());
        else i32(rand_i32());
      end
    endfunction

    // Pad with C.NOP until cur modulo m equals off.
    function void align(int unsigned m, int unsigned off);
      while ((int'(cur) % m) != off) c16(16'h0001);
    endfunction

    function void branch(string name, logic [2:0] f3, string target, tb_outcome_e oc,
                         int unsigned param = 0);
      tb_ins_t i;
      i       = blank();
      i.len   = 4;
      i.kind  = KBranch;
      i.label = target;
      i.word  = enc_b(f3, 5'($urandom_range(31)), 5'($urandom_range(31)), 13'd0);
      i.oc    = oc;
      i.param = param;
      i.name  = name;
      put(i);
    endfunction

    // C.BEQZ (bnez = 0) or C.BNEZ (bnez = 1) on rs1' = x8 + r.
    function void c_branch(string name, bit bnez, string target, tb_outcome_e oc,
                           int unsigned param = 0);
      tb_ins_t i;
      i       = blank();
      i.len   = 2;
      i.kind  = KBranch;
      i.label = target;
      i.word  = {16'h0, bnez ? 3'b111 : 3'b110, 3'b000, 3'($urandom_range(7)), 5'b00000, 2'b01};
      i.rvc   = 1'b1;
      i.oc    = oc;
      i.param = param;
      i.name  = name;
      put(i);
    endfunction

    function void jal(string name, logic [4:0] rd, string target);
      tb_ins_t i;
      i       = blank();
      i.len   = 4;
      i.kind  = (rd == 5'd1) ? KCall : KJal;
      i.label = target;
      i.word  = enc_j(rd, 21'd0);
      i.name  = name;
      put(i);
    endfunction

    function void c_j(string name, string target);
      tb_ins_t i;
      i       = blank();
      i.len   = 2;
      i.kind  = KJal;
      i.label = target;
      i.word  = {16'h0, 16'ha001};
      i.rvc   = 1'b1;
      i.name  = name;
      put(i);
    endfunction

    // Return: JALR x0, 0(ra), or C.JR ra.
    function void ret(string name, bit rvc);
      tb_ins_t i;
      i      = blank();
      i.kind = KRet;
      i.rvc  = rvc;
      i.len  = rvc ? 2 : 4;
      i.word = rvc ? {16'h0, 4'b1000, 5'd1, 5'd0, 2'b10} : enc_i(OpJalr, 3'b000, 5'd0, 5'd1, 12'd0);
      i.name = name;
      put(i);
    endfunction

    // Second pass: patch the offsets and write the parcels.
    function void finish();
      foreach (ins[a]) begin
        tb_ins_t     i;
        logic [31:0] w;
        int          off;
        i = ins[a];
        w = i.word;
        if (i.label != "") begin
          if (!lab.exists(i.label)) $fatal(1, "tb_elm_fe_program: no label %s", i.label);
          off = int'(lab[i.label]) - int'(a);
          if (i.kind == KBranch && !i.rvc) begin
            w = enc_b(w[14:12], w[19:15], w[24:20], 13'(off));
          end else if (i.kind == KBranch) begin
            logic [12:0] o;
            o = 13'(off);
            w[15:0] = {w[15:13], o[8], o[4:3], w[9:7], o[7:6], o[2:1], o[5], 2'b01};
          end else if (!i.rvc) begin
            w = enc_j(w[11:7], 21'(off));
          end else begin
            logic [11:0] o;
            o = 12'(off);
            w[15:0] = {3'b101, o[11], o[4], o[9:8], o[10], o[6], o[7], o[3:1], o[5], 2'b01};
          end
        end
        ins[a].word = w;
        mem[a] = w[15:0];
        if (i.len == 4) mem[a+2] = w[31:16];
      end
    endfunction

    function logic [15:0] parcel(elm_pc_t a);
      if (mem.exists(a)) return mem[a];
      return 16'h0001;  // C.NOP
    endfunction

    // ---------------------------------------------------------------------------------------
    // Outcome table and architectural model
    // ---------------------------------------------------------------------------------------
    static function int unsigned mix(int unsigned x);
      x = x ^ (x >> 16);
      x = x * 32'h7feb352d;
      x = x ^ (x >> 15);
      x = x * 32'h846ca68b;
      x = x ^ (x >> 16);
      return x;
    endfunction

    function bit outcome(elm_pc_t a, int unsigned k);
      tb_ins_t i;
      i = ins[a];
      case (i.oc)
        OcAlways: return 1'b1;
        OcNever:  return 1'b0;
        OcPeriod: return (k % i.param) != (i.param - 1);
        default:  return (mix(int'(a[31:0]) ^ (k * 32'h9e37_79b9)) % 100) < i.param;
      endcase
    endfunction

    // Restart the model (commit flush to a known pc): empty call stack.
    function void restart(elm_pc_t a);
      pc = a;
      stack.delete();
    endfunction

    // The next instruction of the architectural stream; advances the model.
    function tb_step_t step();
      tb_step_t s;
      tb_ins_t  i;
      s.pc    = pc;
      s.depth = stack.size();
      if (!ins.exists(pc)) begin
        // Only padding is outside the table
        i      = blank();
        i.len  = 2;
        i.rvc  = 1'b1;
        i.kind = KNone;
        i.word = {16'h0, parcel(pc)};
      end else begin
        i = ins[pc];
      end
      s.rvc   = i.rvc;
      s.kind  = i.kind;
      s.name  = i.name;
      s.raw   = i.rvc ? {16'h0, parcel(pc)} : {parcel(pc + 2), parcel(pc)};
      s.instr = i.rvc ? rvc_expand(parcel(pc)) : s.raw;
      s.taken = 1'b0;
      s.next_pc = pc + elm_pc_t'(i.len);
      case (i.kind)
        KBranch: begin
          int unsigned k;
          k = exec_cnt.exists(pc) ? exec_cnt[pc] : 0;
          exec_cnt[pc] = k + 1;
          s.taken = outcome(pc, k);
          if (s.taken) s.next_pc = lab[i.label];
        end
        KJal: begin
          s.taken   = 1'b1;
          s.next_pc = lab[i.label];
        end
        KCall: begin
          s.taken   = 1'b1;
          s.next_pc = lab[i.label];
          stack.push_back(pc + elm_pc_t'(i.len));
        end
        KRet: begin
          s.taken = 1'b1;
          if (stack.size() == 0) begin
            $display("ERROR tb_elm_fe_program: return at %h with an empty call stack", pc);
            errors++;
          end else begin
            s.next_pc = stack.pop_back();
          end
        end
        default: ;
      endcase
      pc = s.next_pc;
      return s;
    endfunction

  endclass

endpackage
