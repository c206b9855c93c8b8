// elm_decode: D0 decode of up to Cfg.DecodeWidth instructions into uops, registered into the
// D0/D1 pipeline register that feeds rename.
// Latency: one cycle; a group taken from the front end in cycle t is on ren_valid_o in t+1.
// Handshakes: fe_valid_i/fe_ready_o take the whole group (slots contiguous from 0) when the
// register is empty or rename takes its group (ren_ready_i) in the same cycle, so a full
// pipeline runs without bubbles. ren_valid_o and ren_uop_o are held until ren_ready_i.
// Kill: everything in decode is younger than every uop in the back end, so a mispredict
// (br_update_i.valid && mispredict) or a commit flush empties the register in that cycle;
// a group offered in the same cycle is dropped.
// Decoding itself is elm_decode_slot per slot (RV64GC with the privilege checks).
// Debug instruction feed: while dbg_valid_i is high (the hart is halted and fetch is held)
// the Debug Module's instruction is decoded as slot 0 alone instead of the front end's group
// (fe_ready_o is low); dbg_taken_o pulses when decode takes it.
module elm_decode
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                                    clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Front end (D0)
    input  logic             [Cfg.DecodeWidth-1:0]  fe_valid_i,
    input  elm_fetch_instr_t [Cfg.DecodeWidth-1:0]  fe_instr_i,
    output logic                                    fe_ready_o,
    // Rename (D0/D1 register): the whole group taken when ren_ready_i
    output logic             [Cfg.DecodeWidth-1:0]  ren_valid_o,
    output elm_uop_t         [Cfg.DecodeWidth-1:0]  ren_uop_o,
    output elm_fe_state_t    [Cfg.DecodeWidth-1:0]  ren_fe_state_o,
    input  logic                                    ren_ready_i,
    // Debug Module instruction feed (a 32-bit instruction, pc DbgFeedPc)
    input  logic                                    dbg_valid_i,
    input  logic             [31:0]                 dbg_instr_i,
    output logic                                    dbg_taken_o,
    // Privilege state for illegal-instruction checks
    input  elm_csr_ctrl_t                           csr_ctrl_i,
    // Mispredict and commit flush: everything in decode is younger, drop it
    // Only the valid and mispredict flags matter here: any kill empties decode.
    /* verilator lint_off UNUSEDSIGNAL */
    input  elm_br_update_t                          br_update_i,
    input  elm_flush_t                              flush_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Width = Cfg.DecodeWidth;

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_decode: configuration does not fit the elm_pkg widths");
  end

  // -----------------------------------------------------------------------------------------
  // Combinational decode of the offered group
  // -----------------------------------------------------------------------------------------
  elm_uop_t         [Width-1:0] dec_uop;
  elm_fe_state_t    [Width-1:0] fe_state_in;  // front-end state passed to rename with the uop
  logic             [Width-1:0] in_valid;     // the front end's group or the fed instruction
  elm_fetch_instr_t [Width-1:0] in_instr;

  always_comb begin
    in_valid = fe_valid_i;
    in_instr = fe_instr_i;
    if (dbg_valid_i) begin
      in_valid       = Width'(1);
      in_instr[0]    = '0;
      in_instr[0].pc = DbgFeedPc;
      in_instr[0].instr = dbg_instr_i;
      in_instr[0].raw = dbg_instr_i;
    end
  end

  for (genvar s = 0; s < Width; s++) begin : gen_slot
    assign fe_state_in[s] = in_instr[s].fe_state;
    elm_decode_slot u_slot (
        .instr_i   (in_instr[s]),
        .csr_ctrl_i(csr_ctrl_i),
        .uop_o     (dec_uop[s])
    );
  end

  // -----------------------------------------------------------------------------------------
  // D0/D1 register control
  // -----------------------------------------------------------------------------------------
  logic [Width-1:0] valid_q;
  logic [Width-1:0] valid_d;
  logic             kill;
  logic             load;
  logic             in_ready;

  assign kill = flush_i.valid || (br_update_i.valid && br_update_i.mispredict);
  assign in_ready = !(|valid_q) || ren_ready_i;
  assign fe_ready_o = in_ready && !dbg_valid_i;
  assign dbg_taken_o = dbg_valid_i && in_ready && !kill;
  assign load = in_ready && (|in_valid);

  always_comb begin
    valid_d = valid_q;
    if (kill) begin
      valid_d = '0;
    end else if (in_ready) begin
      valid_d = in_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // Datapath: loaded with the group, no reset
  elm_uop_t      [Width-1:0] uop_q;
  elm_fe_state_t [Width-1:0] fe_state_q;

  always_ff @(posedge clk_i) begin
    if (load) begin
      uop_q <= dec_uop;
      fe_state_q <= fe_state_in;
    end
  end

  assign ren_valid_o = valid_q;
  assign ren_uop_o = uop_q;
  assign ren_fe_state_o = fe_state_q;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Slots are contiguous from slot 0 on both sides
  a_fe_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((fe_valid_i & (fe_valid_i + 1'b1)) == '0))
  else $error("elm_decode: front-end valid slots not contiguous from slot 0");

  a_ren_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((ren_valid_o & (ren_valid_o + 1'b1)) == '0))
  else $error("elm_decode: rename valid slots not contiguous from slot 0");

  // Front end holds its offer until taken (a kill may drop it). The group may grow while it
  // waits (the realigner adds instructions as packets arrive) but never loses a slot.
  a_fe_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|fe_valid_i) && !fe_ready_o && !kill |=> kill ||
      ((fe_valid_i & $past(
      fe_valid_i
  )) == $past(
      fe_valid_i
  )))
  else $error("elm_decode: front-end group lost a slot before it was taken");

  a_fe_slot0_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fe_valid_i[0] && !fe_ready_o && !kill |=> kill || (fe_instr_i[0].pc == $past(
      fe_instr_i[0].pc
  )))
  else $error("elm_decode: front-end group changed before it was taken");

  // Output group held, payload stable, until rename takes it
  a_ren_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|ren_valid_o) && !ren_ready_i && !kill |=> (ren_valid_o == $past(
      ren_valid_o
  )))
  else $error("elm_decode: rename group dropped before it was taken");

  a_ren_uop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|ren_valid_o) && !ren_ready_i && !kill |=> $stable(
      ren_uop_o
  ) && $stable(
      ren_fe_state_o
  ))
  else $error("elm_decode: rename payload changed before it was taken");

  // Nothing survives a kill
  a_kill_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill |=> (ren_valid_o == '0))
  else $error("elm_decode: uops survived a mispredict or flush");
`endif

endmodule
