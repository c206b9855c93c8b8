// elm_dm: Debug Module of one hart behind one DMI port (RISC-V Debug Specification, External
// Debug Support 1.0): dmcontrol, dmstatus, hartinfo, haltsum0, abstractcs, command,
// data0..data3 and abstractauto; halt, resume, halt on reset, ndmreset and hartreset; abstract
// commands carried out by elm_dm_cmd through the instruction feed.
// Clock and reset: clk_i free-running (a halt request reaches a hart asleep in WFI), rst_ni
// the block reset only; dmactive low holds every other register at its reset value.
// DMI handshake: a request is taken when req_valid && req_ready; its response follows in the
// next cycle and is held until rsp_ready; req_ready is low in reset and in the first cycle
// after it, and while a response waits (one request outstanding). Every response is a
// success: command errors are in cmderr.
// Run control: dbg_req_o levels toward the commit unit; dbg_rsp_i reports debug mode and the
// completion of each fed instruction. core_reset_o (registered) requests the reset of every
// unit of the core but this one; elm_hart_rst applies it once the ports are quiet and reports
// core_reset_busy_i until it is released; core_unavail_i is set by the core's reset.
// Data CSRs: data_o[0] is arg0 (data1:data0, or data0 sign-extended for a 32-bit command),
// data_o[1] arg1 (data3:data2); data_wr_i writes them from a fed instruction.
module elm_dm
  import elm_pkg::*;
  import elm_dbg_pkg::*;
#(
    parameter elm_cfg_t Cfg       = ElmCfgApplication,
    parameter type      dmi_req_t = elm_dmi_req_t,
    parameter type      dmi_rsp_t = elm_dmi_rsp_t
) (
    // Clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Debug Module Interface
    input  dmi_req_t                dmi_req_i,
    output dmi_rsp_t                dmi_rsp_o,
    // Core reset: ndmreset or hartreset request, the sequencer's state, the core's reset state
    output logic                    core_reset_o,
    input  logic                    core_reset_busy_i,
    input  logic                    core_unavail_i,
    // Run control
    output elm_dbg_req_t            dbg_req_o,
    input  elm_dbg_rsp_t            dbg_rsp_i,
    // Instruction feed toward decode
    output logic                    feed_valid_o,
    output logic             [31:0] feed_instr_o,
    input  logic                    feed_taken_i,
    // Data CSRs of the hart (0x7B4 arg0, 0x7B5 arg1)
    output logic [1:0]       [63:0] data_o,
    input  elm_dbg_data_wr_t        data_wr_i
);

  // One hart; the configuration's struct widths must fit (the Cfg of the core it serves).
  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_dm: configuration does not fit the elm_pkg widths");
  end

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  logic                            dmactive_q;
  logic                            haltreq_q;
  logic                            hartreset_q;
  logic                            ndmreset_q;
  logic                            resethaltreq_q;
  logic        [HartselW-1:0]      hartsel_q;
  logic                            havereset_q;
  logic                            resumeack_q;
  logic                            resume_pend_q;  // resumereq seen, DRET not yet retired
  logic                            resume_run_q;   // the resume sequence has been started
  logic                            rsthalt_pend_q; // halt on reset pending
  logic                            ndm_pend_q;     // ndmreset's core reset not yet released
  logic                            mem_dirty_q;    // memory written in this halt: FENCE.I
  logic        [DmDataCount-1:0][31:0] data_q;
  logic        [31:0]              command_q;
  logic        [DmDataCount-1:0]   autoexec_q;
  elm_cmderr_e                     cmderr_q;
  logic                            cmd_run_q;      // the sequencer runs an abstract command
  logic                            rsp_valid_q;
  logic        [DmiDataW-1:0]      rsp_data_q;
  logic                            up_q;           // out of reset: requests may be taken

  // Sequencer
  logic        seq_start;
  logic        seq_resume;
  logic        seq_busy;
  logic        seq_end;
  elm_cmderr_e seq_err;
  logic        seq_size64;
  logic        seq_mem_write;

  // ---------------------------------------------------------------------------------------
  // Hart status (hart 0 only)
  // ---------------------------------------------------------------------------------------
  logic sel_ok;
  logic halted;
  logic running;
  logic unavail;
  logic cmd_busy;

  assign sel_ok   = (hartsel_q == '0);
  assign unavail  = core_unavail_i;
  assign halted   = dbg_rsp_i.halted && !unavail;
  assign running  = !dbg_rsp_i.halted && !unavail;
  assign cmd_busy = cmd_run_q;

  // ---------------------------------------------------------------------------------------
  // DMI request decode
  // ---------------------------------------------------------------------------------------
  logic                req_take;
  logic                rd;
  logic                wr;
  logic [DmiAddrW-1:0] addr;
  logic [31:0]         wdata;
  logic                is_data;
  logic [1:0]          data_idx;

  assign req_take = dmi_req_i.req_valid && up_q && !rsp_valid_q;
  assign rd       = req_take && (dmi_req_i.op == DmiOpRead);
  assign wr       = req_take && (dmi_req_i.op == DmiOpWrite);
  assign addr     = dmi_req_i.addr;
  assign wdata    = dmi_req_i.data;
  assign is_data  = (addr >= DmData0) && (addr <= DmData3);
  assign data_idx = 2'(addr - DmData0);

  // Read data
  logic [31:0] dmstatus;
  logic [31:0] rdata;

  always_comb begin
    dmstatus      = '0;
    dmstatus[3:0] = DmVersion;
    dmstatus[5]   = 1'b1;  // hasresethaltreq
    dmstatus[7]   = 1'b1;  // authenticated
    dmstatus[9:8] = {2{sel_ok && halted}};
    dmstatus[11:10] = {2{sel_ok && running}};
    dmstatus[13:12] = {2{sel_ok && unavail}};
    dmstatus[15:14] = {2{!sel_ok}};
    dmstatus[17:16] = {2{sel_ok && resumeack_q}};
    dmstatus[19:18] = {2{sel_ok && havereset_q}};
    dmstatus[24]  = ndmreset_q || ndm_pend_q;  // ndmresetpending
  end

  always_comb begin
    rdata = '0;
    if (is_data) begin
      rdata = cmd_busy ? '0 : data_q[data_idx];
    end else begin
      unique case (addr)
        DmControl: begin
          rdata[29]    = hartreset_q;
          rdata[25:16] = hartsel_q;
          rdata[1]     = ndmreset_q;
          rdata[0]     = dmactive_q;
        end
        DmStatus: rdata = dmstatus;
        DmHartinfo: begin
          rdata[23:20] = 4'd2;  // nscratch
          rdata[15:12] = 4'd2;  // datasize: two data CSRs
          rdata[11:0]  = CsrDdata0;
        end
        DmAbstractcs: begin
          rdata[12]   = cmd_busy;
          rdata[10:8] = cmderr_q;
          rdata[3:0]  = 4'(DmDataCount);
        end
        DmAbstractauto: rdata[DmDataCount-1:0] = autoexec_q;
        DmHaltsum0: rdata[0] = sel_ok && halted;
        default: rdata = '0;
      endcase
    end
    if (!dmactive_q && (addr != DmControl)) begin
      rdata = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Abstract command checks (Abstract Commands): not supported before halt/resume
  // ---------------------------------------------------------------------------------------
  // aarpostincrement, transfer and write need no check here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elm_cmderr_e cmd_check(logic [31:0] c, logic hart_ok);
    if (c[31:24] == CmdAccessReg) begin
      if (c[18] || ((c[22:20] != 3'd2) && (c[22:20] != 3'd3)) || (c[15:0] > RegnoFprLast)) begin
        return CmdErrNotSupp;
      end
    end else if (c[31:24] == CmdAccessMem) begin
      if (c[23] || (c[22:20] > 3'd3) || (c[15:14] != 2'd0)) begin
        return CmdErrNotSupp;
      end
    end else begin
      return CmdErrNotSupp;
    end
    if (!hart_ok) begin
      return CmdErrHaltResume;
    end
    return CmdErrNone;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // Register updates
  // ---------------------------------------------------------------------------------------
  logic        exec_req;    // command write, or an autoexec data access
  logic        busy_access; // a register that may not change while busy is accessed
  elm_cmderr_e check;
  logic [31:0] command_new;
  logic        transfer;

  assign command_new = (wr && (addr == DmCommand)) ? wdata : command_q;
  assign transfer    = (command_new[31:24] != CmdAccessReg) || command_new[17];
  assign exec_req    = (wr && (addr == DmCommand)) ||
      (req_take && is_data && autoexec_q[data_idx] && (dmi_req_i.op != DmiOpNop));
  assign busy_access = (wr && ((addr == DmCommand) || (addr == DmAbstractcs) ||
      (addr == DmAbstractauto))) || (req_take && is_data && (dmi_req_i.op != DmiOpNop));
  assign check       = cmd_check(command_new, halted && !resume_pend_q);
  assign seq_start   = dmactive_q && exec_req && !cmd_busy && (cmderr_q == CmdErrNone) &&
      (check == CmdErrNone) && transfer && !seq_busy;
  assign seq_resume  = dmactive_q && resume_pend_q && !resume_run_q && !seq_busy && halted &&
      !seq_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dmactive_q     <= 1'b0;
      haltreq_q      <= 1'b0;
      hartreset_q    <= 1'b0;
      ndmreset_q     <= 1'b0;
      resethaltreq_q <= 1'b0;
      hartsel_q      <= '0;
      havereset_q    <= 1'b1;
      resumeack_q    <= 1'b0;
      resume_pend_q  <= 1'b0;
      resume_run_q   <= 1'b0;
      rsthalt_pend_q <= 1'b0;
      ndm_pend_q     <= 1'b0;
      mem_dirty_q    <= 1'b0;
      command_q      <= '0;
      autoexec_q     <= '0;
      cmderr_q       <= CmdErrNone;
      cmd_run_q      <= 1'b0;
    end else if (!dmactive_q) begin
      // Inactive: only dmactive can be written; everything else keeps its reset value.
      if (wr && (addr == DmControl)) begin
        dmactive_q <= wdata[0];
      end
      haltreq_q      <= 1'b0;
      hartreset_q    <= 1'b0;
      ndmreset_q     <= 1'b0;
      resethaltreq_q <= 1'b0;
      hartsel_q      <= '0;
      havereset_q    <= 1'b1;
      resumeack_q    <= 1'b0;
      resume_pend_q  <= 1'b0;
      resume_run_q   <= 1'b0;
      rsthalt_pend_q <= 1'b0;
      ndm_pend_q     <= 1'b0;
      mem_dirty_q    <= 1'b0;
      command_q      <= '0;
      autoexec_q     <= '0;
      cmderr_q       <= CmdErrNone;
      cmd_run_q      <= 1'b0;
    end else begin
      // dmcontrol
      if (wr && (addr == DmControl)) begin
        dmactive_q  <= wdata[0];
        ndmreset_q  <= wdata[1];
        hartsel_q   <= wdata[25:16];
        if (wdata[25:16] == '0) begin
          haltreq_q   <= wdata[31];
          hartreset_q <= wdata[29];
          if (wdata[30] && !wdata[31] && halted) begin
            resume_pend_q <= 1'b1;
            resumeack_q   <= 1'b0;
          end
          if (wdata[28]) begin
            havereset_q <= 1'b0;
          end
        end
        if (wdata[3]) begin
          resethaltreq_q <= 1'b1;
        end else if (wdata[2]) begin
          resethaltreq_q <= 1'b0;
        end
      end
      // Hart reset and halt on reset
      if (unavail) begin
        havereset_q   <= 1'b1;
        resume_pend_q <= 1'b0;
        resume_run_q  <= 1'b0;
        cmd_run_q     <= 1'b0;
        if (resethaltreq_q) begin
          rsthalt_pend_q <= 1'b1;
        end
      end else if (halted) begin
        rsthalt_pend_q <= 1'b0;
      end
      // The sequencer may apply the reset long after ndmreset has been cleared.
      if (ndmreset_q) begin
        ndm_pend_q <= 1'b1;
      end else if (!core_reset_busy_i && !unavail) begin
        ndm_pend_q <= 1'b0;
      end
      // Resume: the sequencer feeds DRET; acknowledged when debug mode has been left
      if (seq_resume) begin
        resume_run_q <= 1'b1;
        mem_dirty_q  <= 1'b0;
      end
      if (resume_run_q && !dbg_rsp_i.halted) begin
        resume_pend_q <= 1'b0;
        resume_run_q  <= 1'b0;
        resumeack_q   <= 1'b1;
      end
      if (seq_mem_write) begin
        mem_dirty_q <= 1'b1;
      end
      // abstractcs, command, abstractauto; busy errors first
      if (busy_access && cmd_busy) begin
        if (cmderr_q == CmdErrNone) begin
          cmderr_q <= CmdErrBusy;
        end
      end else begin
        if (wr && (addr == DmAbstractcs)) begin
          cmderr_q <= elm_cmderr_e'(cmderr_q & ~wdata[10:8]);
        end
        if (wr && (addr == DmAbstractauto)) begin
          autoexec_q <= wdata[DmDataCount-1:0];
        end
        if (wr && (addr == DmCommand)) begin
          command_q <= wdata;
        end
        if (exec_req && (cmderr_q == CmdErrNone) && (check != CmdErrNone)) begin
          cmderr_q <= check;
        end
      end
      if (seq_start) begin
        cmd_run_q <= 1'b1;
      end
      if (seq_end && cmd_run_q) begin
        cmd_run_q <= 1'b0;
        if (seq_err != CmdErrNone) begin
          cmderr_q <= seq_err;
        end else if ((command_q[31:24] == CmdAccessReg) && command_q[19]) begin
          command_q[15:0] <= command_q[15:0] + 16'd1;  // aarpostincrement
        end
      end
    end
  end

  // Data registers: DMI writes while idle, hart writes while a command runs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q <= '0;
    end else if (!dmactive_q) begin
      data_q <= '0;
    end else begin
      if (wr && is_data && !cmd_busy) begin
        data_q[data_idx] <= wdata;
      end
      if (data_wr_i.valid && !data_wr_i.idx) begin
        data_q[0] <= data_wr_i.wdata[31:0];
        if (seq_size64) begin
          data_q[1] <= data_wr_i.wdata[63:32];
        end
      end
      if (data_wr_i.valid && data_wr_i.idx) begin
        data_q[2] <= data_wr_i.wdata[31:0];
        data_q[3] <= data_wr_i.wdata[63:32];
      end
    end
  end

  assign data_o[0] = seq_size64 ? {data_q[1], data_q[0]} : {{32{data_q[0][31]}}, data_q[0]};
  assign data_o[1] = {data_q[3], data_q[2]};

  // ---------------------------------------------------------------------------------------
  // DMI response
  // ---------------------------------------------------------------------------------------
  // req_ready stays low while the block is in reset (the transport may already present a
  // request, which waits) and rises at the first edge after the release.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (req_take) begin
      rsp_valid_q <= 1'b1;
    end else if (dmi_req_i.rsp_ready) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      rsp_data_q <= rd ? rdata : '0;
    end
  end

  always_comb begin
    dmi_rsp_o           = '0;
    dmi_rsp_o.req_ready = up_q && !rsp_valid_q;
    dmi_rsp_o.rsp_valid = rsp_valid_q;
    dmi_rsp_o.data      = rsp_data_q;
    dmi_rsp_o.resp      = DmiRespSuccess;
  end

  // ---------------------------------------------------------------------------------------
  // Run control and the sequencer
  // ---------------------------------------------------------------------------------------
  assign core_reset_o         = ndmreset_q || hartreset_q;
  assign dbg_req_o.halt       = dmactive_q && haltreq_q;
  assign dbg_req_o.reset_halt = dmactive_q && rsthalt_pend_q;

  elm_dm_cmd u_cmd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (!dmactive_q || unavail),
      .start_i     (seq_start),
      .cmd_i       (command_new),
      .resume_i    (seq_resume),
      .fencei_i    (mem_dirty_q),
      .busy_o      (seq_busy),
      .end_o       (seq_end),
      .err_o       (seq_err),
      .size64_o    (seq_size64),
      .mem_write_o (seq_mem_write),
      .feed_valid_o(feed_valid_o),
      .feed_instr_o(feed_instr_o),
      .feed_taken_i(feed_taken_i),
      .dbg_i       (dbg_rsp_i)
  );

`ifndef SYNTHESIS
  a_rsp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dmi_rsp_o.rsp_valid && !dmi_req_i.rsp_ready |=> dmi_rsp_o.rsp_valid && $stable(
      dmi_rsp_o.data
  ))
  else $error("elm_dm: DMI response dropped or changed before it was taken");

  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dmi_rsp_o.rsp_valid |-> !dmi_rsp_o.req_ready)
  else $error("elm_dm: request accepted while a response waits");

  a_take_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take |-> dmi_rsp_o.req_ready)
  else $error("elm_dm: DMI request taken without req_ready");

  a_hart_write_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_wr_i.valid |-> seq_busy)
  else $error("elm_dm: data CSR written by the hart outside a command");
`endif

endmodule
