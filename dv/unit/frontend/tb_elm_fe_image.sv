// tb_elm_fe_image: the hand-assembled program of tb_elm_frontend. A main loop (entered at the
// base address) with never-taken branches, calls of depth-1 and depth-2 functions with random
// branches in front of returns, a chain of 14 nested calls, an inner loop (taken three times of
// four), forward never/always-taken branches, random and taken-biased branches (the biased ones
// end in parcel 7, so their fall-through packet is a resume-buffer bubble), 32-bit instructions
// across packet and line boundaries, JAL and C.J, a call across a packet, random RVC fillers
// and three illegal or reserved RVC parcels, closed by the always-taken loop branch "loop".
// A separate one-branch loop at label "spin" is entered and left by commit flushes.
package tb_elm_fe_image_pkg;

  import elm_pkg::*;
  import tb_elm_fe_program_pkg::*;

  function automatic tb_elm_fe_program build(elm_pc_t base);
    tb_elm_fe_program prog;
    prog = new(base);
    prog.label("main");
    prog.branch("never0", 3'b000, "main", OcNever);  // backward, never taken
    prog.fill(2);
    prog.branch("never1", 3'b001, "m_a", OcNever);
    prog.c_branch("never2", 1'b0, "m_a", OcNever);
    prog.fill(1);
    prog.label("m_a");
    prog.jal("call_f", 5'd1, "f");  // depth 1 with a random branch and a leaf call
    prog.fill(2);
    prog.jal("call_c1", 5'd1, "c1");  // call chain of depth 14
    prog.fill(1);
    prog.label("inner");
    prog.fill(2);
    prog.branch("inner", 3'b001, "inner", OcPeriod, 4);  // backward: T T T N
    prog.branch("fwd_never", 3'b000, "skip1", OcNever);
    prog.fill(2);
    prog.label("skip1");
    prog.branch("fwd_always", 3'b100, "skip2", OcAlways);
    prog.fill(3);
    prog.label("skip2");
    prog.c_branch("c_rand", 1'b1, "skip3", OcRandom, 50);
    prog.fill(2);
    prog.label("skip3");
    // 32-bit instructions across a packet and across a line boundary
    prog.align(16, 14);
    prog.i32(prog.rand_i32(), "straddle16");
    prog.align(64, 62);
    prog.i32(prog.rand_i32(), "straddle64");
    prog.fill(1);
    // A conditional branch across a line boundary (predecode of its first half is CfNone)
    prog.align(64, 62);
    prog.branch("line_br", 3'b101, "skip4", OcAlways);
    prog.fill(2);
    prog.label("skip4");
    // Taken-biased branches ending in parcel 7: their fall-through packet is a bubble fetch
    prog.align(16, 12);
    prog.branch("rb_32", 3'b001, "rb1", OcRandom, 80);
    prog.fill(4);
    prog.label("rb1");
    prog.fill(1);
    prog.align(16, 14);
    prog.c_branch("rb_c", 1'b0, "rb2", OcRandom, 75);
    prog.fill(3);
    prog.label("rb2");
    prog.jal("jal_fwd", 5'd0, "fwd1");
    prog.fill(2);
    prog.label("fwd1");
    prog.c_j("cj_fwd", "fwd2");
    prog.fill(1);
    prog.label("fwd2");
    prog.jal("call_f2", 5'd1, "f2");  // depth 1: a random branch in front of returns
    prog.fill(6);
    prog.jal("call_f3c", 5'd1, "f3c");  // depth 2: a random branch in front of returns
    prog.fill(64);  // no call for a while: a wrong path of f3 only pops
    prog.fill_rvc(96);  // RVC expansion coverage
    prog.c16(16'h4002, "c_lwsp_x0");  // reserved: expands to zero
    prog.c16(16'h9c41, "c_reserved");  // reserved Q1 encoding
    prog.c16(16'h0000, "c_zero");  // the defined illegal instruction
    prog.align(16, 12);
    prog.branch("rb_32b", 3'b101, "rb3", OcRandom, 85);
    prog.fill(3);
    prog.label("rb3");
    prog.fill(2);
    prog.align(16, 14);
    prog.c_branch("rb_cb", 1'b1, "rb4", OcRandom, 70);
    prog.fill(2);
    prog.label("rb4");
    prog.jal("call_g", 5'd1, "g");
    prog.fill(2);
    prog.align(16, 14);
    prog.jal("call_h", 5'd1, "h");  // a call across a packet boundary
    prog.fill(1);
    prog.branch("loop", 3'b000, "main", OcAlways);  // the always-taken loop branch
    prog.fill(6);
    // f: depth 1, random branch over a leaf call
    prog.label("f");
    prog.fill(2);
    prog.branch("f_rand", 3'b001, "f_skip", OcRandom, 50);
    prog.jal("call_l1", 5'd1, "l1");
    prog.label("f_skip");
    prog.fill(1);
    prog.ret("ret_f", 1'b0);
    // f2: both directions of a random branch return soon, so a wrong path pops the return
    // stack before the mispredict is resolved
    prog.label("f2");
    prog.fill(1);
    prog.branch("f2_rand", 3'b000, "f2_b", OcRandom, 50);
    prog.ret("ret_f2a", 1'b1);
    prog.label("f2_b");
    prog.fill(1);
    prog.ret("ret_f2b", 1'b0);
    // f3c calls f3; a mispredict in f3 whose wrong path returns twice needs the return-stack
    // pointer restored (the top entry alone does not repair it)
    prog.label("f3c");
    prog.fill(1);
    prog.jal("call_f3", 5'd1, "f3");
    prog.fill(1);
    prog.ret("ret_f3c", 1'b0);
    prog.label("f3");
    prog.fill(1);
    prog.branch("f3_rand", 3'b001, "f3_b", OcRandom, 50);
    prog.ret("ret_f3a", 1'b1);
    prog.label("f3_b");
    prog.fill(1);
    prog.ret("ret_f3b", 1'b0);
    prog.label("l1");
    prog.fill(2);
    prog.ret("ret_l1", 1'b1);
    // c1 .. c14: nested calls
    for (int d = 1; d <= 14; d++) begin
      prog.label($sformatf("c%0d", d));
      prog.fill(1);
      if (d < 14) begin
        prog.jal($sformatf("call_c%0d", d + 1), 5'd1, $sformatf("c%0d", d + 1));
        prog.fill(1);
      end
      prog.ret($sformatf("ret_c%0d", d), d[0]);
    end
    // Entered and left by a commit flush: an always-taken loop branch with a history of its
    // own outcomes only, at the start of a packet and after RVC instructions, so that it never
    // ends in the packet's last parcel (the next-fetch check of the testbench applies to it)
    prog.align(16, 0);
    prog.label("spin");
    prog.fill_rvc(3);
    prog.branch("spin", 3'b001, "spin", OcAlways);
    prog.fill(2);
    prog.label("g");
    prog.fill(3);
    prog.ret("ret_g", 1'b1);
    prog.label("h");
    prog.fill(1);
    prog.ret("ret_h", 1'b0);
    prog.finish();
    return prog;
  endfunction

endpackage
