// elm_dm_ref_pkg: reference model of the Debug Module register map, written from the RISC-V
// Debug Specification (Debug Module Registers, Abstract Commands) and the choices of the
// debug chapter: the expected read value of dmcontrol, dmstatus, hartinfo, abstractcs,
// abstractauto, haltsum0 and data0..3, and the cmderr a command leaves, for one hart. The
// testbench calls it on every DMI access it makes (while no command is busy) and on the end
// of each command; the hart state (halted, in reset) comes from the hart model.
package elm_dm_ref_pkg;

  class elm_dm_ref;
    bit          dmactive;
    bit          hartreset;
    bit          ndmreset;
    bit [9:0]    hartsel;
    bit          havereset = 1'b1;
    bit          resumeack;
    bit [2:0]    cmderr;
    bit [3:0]    autoexec;
    bit [31:0]   data[4];
    bit [31:0]   command;

    // cmderr of a command started with the hart halted or not (Abstract Commands)
    function automatic bit [2:0] check(bit [31:0] c, bit halted);
      if (c[31:24] == 8'd0) begin
        if (c[18] || (c[22:20] != 3'd2 && c[22:20] != 3'd3) || c[15:0] > 16'h103F) return 3'd2;
      end else if (c[31:24] == 8'd2) begin
        if (c[23] || c[22:20] > 3'd3 || c[15:14] != 2'd0) return 3'd2;
      end else begin
        return 3'd2;
      end
      if (!halted) return 3'd4;
      return 3'd0;
    endfunction

    function automatic bit [31:0] read(bit [6:0] addr, bit halted, bit unavail);
      bit sel = (hartsel == 0);
      if (!dmactive && addr != 7'h10) return 32'd0;
      case (addr)
        7'h04, 7'h05, 7'h06, 7'h07: return data[addr[1:0]];
        7'h10: return {2'b00, hartreset, 3'b000, hartsel, 14'd0, ndmreset, dmactive};
        7'h11: begin
          bit [31:0] s = '0;
          s[3:0] = 4'd3;
          s[5] = 1'b1;
          s[7] = 1'b1;
          s[9:8] = {2{sel && halted && !unavail}};
          s[11:10] = {2{sel && !halted && !unavail}};
          s[13:12] = {2{sel && unavail}};
          s[15:14] = {2{!sel}};
          s[17:16] = {2{sel && resumeack}};
          s[19:18] = {2{sel && havereset}};
          return s;
        end
        7'h12: return 32'h0020_27B4;
        7'h16: return {21'd0, cmderr, 4'd0, 4'd4};
        7'h18: return {28'd0, autoexec};
        7'h40: return {31'd0, sel && halted && !unavail};
        default: return 32'd0;
      endcase
    endfunction

    // Effects of a DMI write that the register map defines by itself; returns 1 when the write
    // starts a command (the testbench then waits for its end and calls cmd_end).
    function automatic bit write(bit [6:0] addr, bit [31:0] v, bit halted);
      bit st = 1'b0;
      if (!dmactive) begin
        if (addr == 7'h10) dmactive = v[0];
      end else if (addr >= 7'h04 && addr <= 7'h07) begin
        data[addr[1:0]] = v;
        if (autoexec[addr[1:0]]) st = start(halted);
      end else if (addr == 7'h10) begin
        dmactive = v[0];
        ndmreset = v[1];
        hartsel = v[25:16];
        if (v[25:16] == 0) begin
          hartreset = v[29];
          if (v[28]) havereset = 1'b0;
          if (v[30] && !v[31] && halted) resumeack = 1'b0;
        end
        if (!v[0]) reset();
      end else if (addr == 7'h16) begin
        cmderr = cmderr & ~v[10:8];
      end else if (addr == 7'h17) begin
        command = v;
        st = start(halted);
      end else if (addr == 7'h18) begin
        autoexec = v[3:0];
      end
      return st;
    endfunction

    function automatic bit start(bit halted);
      bit [2:0] e;
      if (cmderr != 0) return 1'b0;
      e = check(command, halted);
      if (e != 0) begin
        cmderr = e;
        return 1'b0;
      end
      return (command[31:24] != 8'd0) || command[17];
    endfunction

    // End of a command: the error the hart model predicts, and aarpostincrement
    function automatic void cmd_end(bit [2:0] err);
      if (err != 0) cmderr = err;
      else if (command[31:24] == 8'd0 && command[19]) command[15:0] = command[15:0] + 1;
    endfunction

    function automatic void reset();
      hartreset = 0;
      ndmreset = 0;
      hartsel = 0;
      havereset = 1;
      resumeack = 0;
      cmderr = 0;
      autoexec = 0;
      command = 0;
      foreach (data[i]) data[i] = 0;
    endfunction
  endclass

endpackage
