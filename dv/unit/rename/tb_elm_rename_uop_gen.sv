// tb_elm_rename_uop_gen: random decoded uops for tb_elm_rename, as the decode unit makes them.
// Integer uops only: ALU, multiply, divide, load, store, conditional branch and JALR (both
// needs_ckpt), system uops without a queue (FuNone) and uops with a decode-time exception.
// x0 as a source or destination has the register type RtNone, as decode gives it. Every uop
// has a unique serial number in pc (pc = serial * 4) so the model can follow it; each
// checkpointed uop has a unique front-end state and a random resume-buffer binding.
package tb_elm_rename_uop_gen_pkg;

  import elm_pkg::*;

  class tb_elm_rename_uop_gen;
    int unsigned serial;
    // Mix in percent, changed by the test between phases
    int unsigned pct_branch;
    int unsigned pct_jalr;
    int unsigned pct_load;
    int unsigned pct_store;
    int unsigned pct_none;
    int unsigned pct_exc;
    int unsigned pct_x0;     // a register field is x0
    int unsigned num_hot;    // registers are drawn mostly from x1..x(num_hot) (dependences)

    function new();
      serial     = 1;
      pct_branch = 15;
      pct_jalr   = 3;
      pct_load   = 15;
      pct_store  = 10;
      pct_none   = 2;
      pct_exc    = 1;
      pct_x0     = 8;
      num_hot    = 8;
    endfunction

    function logic [4:0] rand_reg();
      if ($urandom_range(99) < pct_x0) return 5'd0;
      if ($urandom_range(99) < 70) return 5'($urandom_range(num_hot, 1));
      return 5'($urandom_range(31, 1));
    endfunction

    static function elm_rtype_e int_type(logic [4:0] r);
      return (r == 5'd0) ? RtNone : RtInt;
    endfunction

    function elm_uop_t base_uop();
      elm_uop_t u;
      u        = '0;
      u.pc     = elm_pc_t'(serial) << 2;
      u.raw    = $urandom();
      u.imm    = $urandom();
      u.op     = 5'($urandom_range(31));
      u.src1   = Src1Rs1;
      u.src2   = Src2Rs2;
      serial++;
      return u;
    endfunction

    // An ALU uop that writes rd (1..31) and reads rs1 and rs2.
    function elm_uop_t alu_uop(logic [4:0] rd);
      elm_uop_t u;
      u          = base_uop();
      u.fu       = FuAlu;
      u.iq       = IqInt;
      u.op       = 5'(AluAdd);
      u.rs1      = rand_reg();
      u.rs2      = rand_reg();
      u.rd       = rd;
      u.rs1_type = int_type(u.rs1);
      u.rs2_type = int_type(u.rs2);
      u.rd_type  = int_type(rd);
      return u;
    endfunction

    // A uop that reads rs1 = a and rs2 = b and writes nothing (reads the reset mapping).
    function elm_uop_t read_uop(logic [4:0] a, logic [4:0] b);
      elm_uop_t u;
      u          = base_uop();
      u.fu       = FuAlu;
      u.iq       = IqInt;
      u.rs1      = a;
      u.rs2      = b;
      u.rs1_type = int_type(a);
      u.rs2_type = int_type(b);
      u.rd_type  = RtNone;
      return u;
    endfunction

    function elm_uop_t rand_uop();
      elm_uop_t    u;
      int unsigned r;
      u = base_uop();
      r = $urandom_range(99);
      u.rs1 = rand_reg();
      u.rs2 = rand_reg();
      u.rd  = rand_reg();
      if (r < pct_branch) begin
        u.fu         = FuBr;
        u.iq         = IqInt;
        u.cf         = CfBranch;
        u.op         = 5'($urandom_range(5));
        u.needs_ckpt = 1'b1;
        u.rd         = 5'd0;
      end else if (r < pct_branch + pct_jalr) begin
        u.fu         = FuBr;
        u.iq         = IqInt;
        u.cf         = CfJalr;
        u.op         = 5'(BrJalr);
        u.needs_ckpt = 1'b1;
        u.rs2        = 5'd0;
      end else if (r < pct_branch + pct_jalr + pct_load) begin
        u.fu  = FuLd;
        u.iq  = IqMem;
        u.rs2 = 5'd0;
      end else if (r < pct_branch + pct_jalr + pct_load + pct_store) begin
        u.fu = FuSt;
        u.iq = IqMem;
        u.rd = 5'd0;
      end else if (r < pct_branch + pct_jalr + pct_load + pct_store + pct_none) begin
        u.fu  = FuNone;
        u.iq  = IqNone;
        u.sys = SysFence;
        u.rd  = 5'd0;
        u.rs1 = 5'd0;
        u.rs2 = 5'd0;
      end else if (r < 90) begin
        u.fu = FuAlu;
        u.iq = IqInt;
        if ($urandom_range(3) == 0) begin
          u.rs2  = 5'd0;
          u.src2 = Src2Imm;
        end
      end else if (r < 96) begin
        u.fu = FuMul;
        u.iq = IqInt;
      end else begin
        u.fu = FuDiv;
        u.iq = IqInt;
      end
      u.rs1_type = int_type(u.rs1);
      u.rs2_type = int_type(u.rs2);
      u.rd_type  = int_type(u.rd);
      if (!u.needs_ckpt && ($urandom_range(99) < pct_exc)) begin
        // Decode-time exception: no destination, enters the ROB complete.
        u.exc_valid = 1'b1;
        u.exc_cause = elm_isa_pkg::ExcIllegalInstr;
        u.rd        = 5'd0;
        u.rd_type   = RtNone;
      end
      if (u.needs_ckpt) begin
        u.rb_valid = 1'($urandom_range(1));
        u.rb_idx   = RbIdxW'($urandom_range(MaxResumeBuf - 1));
      end
      return u;
    endfunction

    // Front-end state: unique per uop (made from its serial number).
    static function elm_fe_state_t fe_state_of(elm_uop_t u);
      elm_fe_state_t s;
      s.ghist   = u.pc[GhistW+1:2];
      s.ras_ptr = u.pc[RasPtrW+GhistW+1:GhistW+2];
      s.ras_top = u.pc ^ elm_pc_t'(40'h55_5555_5555);
      return s;
    endfunction

  endclass

endpackage
