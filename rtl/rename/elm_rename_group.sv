// elm_rename_group: selection of the uops that rename in this cycle (D1).
// The decode group is taken whole by decode's handshake, but rename may split it: at most
// one checkpoint is taken per cycle, so a second uop with needs_ckpt waits for the next
// cycle, and with no free checkpoint the group stops before its first needs_ckpt uop. The
// part not yet renamed starts at offset start_i of the decode group (a register of the
// rename unit); it is shifted to slot 0 here so that rename and dispatch slots stay
// contiguous from slot 0. sel_o marks the uops of this cycle, ckpt_slot_o the one that
// takes the checkpoint, ckpt_incl_o the uops up to and including it (whose map writes go
// into the checkpoint) and rest_done_o that the decode group is then finished.
// Latency: combinational. Handshake: none (the caller combines it with the stall checks).
module elm_rename_group
  import elm_pkg::*;
#(
    parameter int unsigned Width = 4,
    localparam int unsigned SlotW = (Width > 1) ? $clog2(Width) : 1
) (
    // Decode group (D0/D1 register) and the offset of its first uop not yet renamed
    input  logic          [Width-1:0]   dec_valid_i,
    input  elm_uop_t      [Width-1:0]   dec_uop_i,
    input  elm_fe_state_t [Width-1:0]   dec_fe_state_i,
    input  logic          [SlotW-1:0]   start_i,
    // A checkpoint can be allocated in this cycle
    input  logic                        ckpt_avail_i,
    // Remaining uops shifted to slot 0
    output logic          [Width-1:0]   grp_valid_o,
    output elm_uop_t      [Width-1:0]   grp_uop_o,
    output elm_fe_state_t [Width-1:0]   grp_fe_state_o,
    // Cut of this cycle
    output logic          [Width-1:0]   sel_o,
    output logic                        ckpt_valid_o,  // a selected uop takes a checkpoint
    output logic          [SlotW-1:0]   ckpt_slot_o,
    output logic          [Width-1:0]   ckpt_incl_o,
    output logic                        rest_done_o,   // the decode group is finished
    output logic          [SlotW-1:0]   next_start_o   // offset of the rest otherwise
);

  if ((Width < 1) || (Width > MaxWidth)) begin : gen_chk_width
    $fatal(1, "elm_rename_group: Width must be 1 to MaxWidth");
  end

  // -----------------------------------------------------------------------------------------
  // Shift the remaining uops to slot 0
  // -----------------------------------------------------------------------------------------
  always_comb begin
    grp_valid_o = '0;
    grp_uop_o = dec_uop_i;
    grp_fe_state_o = dec_fe_state_i;
    for (int unsigned s = 0; s < Width; s++) begin
      for (int unsigned o = 0; o < Width; o++) begin
        if ((32'(start_i) == o) && (s + o < Width)) begin
          grp_valid_o[s] = dec_valid_i[s+o];
          grp_uop_o[s] = dec_uop_i[s+o];
          grp_fe_state_o[s] = dec_fe_state_i[s+o];
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Cut: before the second needs_ckpt uop, or before the first with no checkpoint free
  // -----------------------------------------------------------------------------------------
  logic [SlotW:0] sel_cnt;

  always_comb begin
    logic cut;
    cut = 1'b0;
    sel_o = '0;
    ckpt_valid_o = 1'b0;
    ckpt_slot_o = '0;
    for (int unsigned s = 0; s < Width; s++) begin
      if (grp_valid_o[s] && !cut) begin
        if (grp_uop_o[s].needs_ckpt) begin
          if (!ckpt_avail_i || ckpt_valid_o) begin
            cut = 1'b1;
          end else begin
            ckpt_valid_o = 1'b1;
            ckpt_slot_o = SlotW'(s);
          end
        end
        sel_o[s] = !cut;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Width; s++) begin
      ckpt_incl_o[s] = sel_o[s] && ckpt_valid_o && (SlotW'(s) <= ckpt_slot_o);
    end
  end

  always_comb begin
    sel_cnt = '0;
    for (int unsigned s = 0; s < Width; s++) begin
      sel_cnt = sel_cnt + (SlotW + 1)'(sel_o[s]);
    end
  end

  assign rest_done_o = (sel_o == grp_valid_o);
  assign next_start_o = SlotW'(start_i + sel_cnt[SlotW-1:0]);

endmodule
