// elm_rb_capture: target packets captured from the fetch stream for the resume buffer. A target
// entry (elm_rb_prefetch) whose address is not held here sets the watch address; the next
// normally predicted packet that F3 scans at exactly that address (no instruction straddling
// in, no fetch fault) is written into a capture slot (round robin, or the slot already holding
// that address) with its F3 scan. A later target entry for that address is filled from the
// slot in the cycle after its allocation, without an I-cache request. The loop head of a
// backward branch passes F3 in every taken iteration, so a branch that F1 predicts not taken
// and that resolves taken resumes from its target packet.
// Latency: lookup combinational on the registered address of the waiting target entry; a
// capture is written at the end of the F3 cycle. Every slot and the watch are cleared by a
// commit flush (instruction memory may have changed: fence.i, address-space change).
module elm_rb_capture
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter int unsigned Slots = 2
) (
    // Clock and reset
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         flush_i,       // commit flush: drop every slot and the watch
    // Lookup (address of the waiting target entry)
    input  elm_pc_t      look_pc_i,
    output logic         look_hit_o,
    output elm_rb_data_t look_data_o,
    // Watch: a lookup that missed names the address to capture
    input  logic         watch_i,
    input  elm_pc_t      watch_pc_i,
    // F3 packet: a normally predicted packet with its scan as resume-buffer content
    input  logic         f3_valid_i,    // predicted packet, no straddle in, no fault
    input  elm_pc_t      f3_pc_i,       // its fetch address ([3:1] first parcel)
    input  elm_rb_data_t f3_data_i
);

  if ((Slots < 1) || (Slots > 8)) begin : gen_chk_slots
    $fatal(1, "elm_rb_capture: Slots must be between 1 and 8");
  end

  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;

  logic    [Slots-1:0] valid_q;
  elm_pc_t [Slots-1:0] pc_q;
  logic    [SlotW-1:0] rr_q;         // next slot to replace
  logic                watch_q;
  elm_pc_t             watch_pc_q;

  // Lookup: slots hold distinct addresses (SVA below), so the select is AND-OR.
  logic         [Slots-1:0] look_vec;
  elm_rb_data_t [Slots-1:0] slot_data;

  always_comb begin
    look_data_o = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      look_vec[s] = valid_q[s] && (pc_q[s] == look_pc_i);
      look_data_o = look_data_o | ({$bits(elm_rb_data_t){look_vec[s]}} & slot_data[s]);
    end
  end

  assign look_hit_o = |look_vec;

  // Capture: the watched address passes F3
  logic             cap;
  logic [Slots-1:0] same;       // slot already holding the address
  logic [SlotW-1:0] cap_slot;

  assign cap = f3_valid_i && watch_q && (f3_pc_i == watch_pc_q);

  always_comb begin
    cap_slot = rr_q;
    for (int unsigned s = 0; s < Slots; s++) begin
      same[s] = valid_q[s] && (pc_q[s] == watch_pc_q);
      if (same[s]) begin
        cap_slot = SlotW'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      rr_q    <= '0;
      watch_q <= 1'b0;
    end else if (flush_i) begin
      valid_q <= '0;
      rr_q    <= '0;
      watch_q <= 1'b0;
    end else begin
      if (cap) begin
        valid_q[cap_slot] <= 1'b1;
        watch_q           <= 1'b0;
        if (same == '0) begin
          rr_q <= (32'(rr_q) == Slots - 1) ? '0 : rr_q + SlotW'(1);
        end
      end
      if (watch_i) begin
        watch_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_i) begin
      watch_pc_q <= watch_pc_i;
    end
  end

  // Slot contents: separate registers per slot (a register file of flops, not a RAM).
  for (genvar s = 0; s < Slots; s++) begin : gen_slot
    elm_rb_data_t data_s_q;

    always_ff @(posedge clk_i) begin
      if (cap && (cap_slot == SlotW'(s))) begin
        pc_q[s]  <= watch_pc_q;
        data_s_q <= f3_data_i;
      end
    end

    assign slot_data[s] = data_s_q;
  end

`ifndef SYNTHESIS
  for (genvar a = 0; a < Slots; a++) begin : gen_sva_a
    for (genvar b = a + 1; b < Slots; b++) begin : gen_sva_b
      a_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(valid_q[a] && valid_q[b] && (pc_q[a] == pc_q[b])))
      else $error("elm_rb_capture: two slots hold one address");
    end
  end

  a_lookup_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(look_vec))
  else $error("elm_rb_capture: several slots match the lookup");

  a_same_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(same))
  else $error("elm_rb_capture: several slots hold the watched address");
`endif

endmodule
