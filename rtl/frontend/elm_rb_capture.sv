// elm_rb_capture: packets captured from the fetch stream, and the restart chase that serves a
// mispredict's restart from them. A lookup that misses (a target entry of elm_rb_prefetch, or
// a chase step) sets the watch address and straddle state; the next normally predicted packet
// that F3 scans at exactly that address in that state (a 32-bit instruction straddling in or
// not; no fetch fault) is written into a slot (round robin, or the slot already holding that
// key) with its F3 scan. A target entry (no straddle in) is filled from its slot in the cycle
// after its allocation.
// Chase (ChaseEn): a mispredict registers its restart address (the target, or the address
// behind the resumed packet) and its slot match; in each following cycle in which the match
// holds a packet without a return-stack operation and the caller allows it (chase_ok_i), the
// slot's packet is given to the fetch queue (chase_go_o) and fetch restarts behind it
// (chase_pc_o), the requests in flight being dropped; the match of that address, in the
// straddle state the packet leaves, is registered for the next cycle. The chase ends at the
// first key without a usable slot. The restart does not take a slot whose scan predicts the
// mispredicted branch the way it mispredicted (it would repeat the mispredict: a loop branch
// captured once not taken would be replayed not taken at every restart).
// Latency: a packet of the restart path is queued one cycle after the mispredict instead of
// four; one packet per cycle. Every slot, the watch and the chase are cleared by a commit flush.
module elm_rb_capture
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter int unsigned Slots   = 2,
    parameter bit          ChaseEn = 1'b1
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
    input  logic         f3_valid_i,    // predicted packet, no fault
    input  elm_pc_t      f3_pc_i,       // its fetch address ([3:1] first parcel)
    input  logic         f3_sin_i,      // ... a 32-bit instruction straddles into it
    input  elm_rb_data_t f3_data_i,
    // Restart chase
    input  logic         chase_start_i,    // mispredict restart without an F0 correction
    input  elm_pc_t      chase_start_pc_i, // its restart address
    input  logic         chase_start_sin_i,// ... entered with an instruction straddling in
    input  elm_pc_t      chase_br_end_i,   // last parcel of the mispredicted branch
    input  logic         chase_br_taken_i, // ... its resolved direction
    input  logic         chase_stop_i,     // flush, mispredict or F3 correction this cycle
    input  logic         chase_ok_i,       // fetch-queue room, fetch running
    output logic         chase_go_o,       // queue chase_data_o, restart fetch at chase_pc_o
    output elm_rb_data_t chase_data_o,
    output elm_pc_t      chase_pc_o
);

  if ((Slots < 1) || (Slots > 8)) begin : gen_chk_slots
    $fatal(1, "elm_rb_capture: Slots must be between 1 and 8");
  end

  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;

  logic    [Slots-1:0] valid_q;
  elm_pc_t [Slots-1:0] pc_q;
  logic    [Slots-1:0] sin_q;        // the slot's packet was scanned with a straddle in
  logic    [SlotW-1:0] rr_q;         // next slot to replace
  logic                watch_q;
  elm_pc_t             watch_pc_q;
  logic                watch_sin_q;
  // Restart chase state (below)
  logic             chase_q;     // a restart is being chased
  logic [Slots-1:0] chase_vec_q; // usable slots of chase_pc_q (registered match)
  elm_pc_t          chase_pc_q;  // address of the next packet of the restart path
  logic             chase_sin_q; // ... and its straddle state
  logic             chase_miss;  // the chase ends at an address no slot holds

  // Lookup (a target entry: no straddle in): slots hold distinct keys (SVA below), so the
  // select is AND-OR.
  logic         [Slots-1:0] look_vec;
  elm_rb_data_t [Slots-1:0] slot_data;

  always_comb begin
    look_data_o = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      look_vec[s] = valid_q[s] && !sin_q[s] && (pc_q[s] == look_pc_i);
      look_data_o = look_data_o | ({$bits(elm_rb_data_t){look_vec[s]}} & slot_data[s]);
    end
  end

  assign look_hit_o = |look_vec;

  // Capture: the watched address passes F3
  logic             cap;
  logic [Slots-1:0] same;       // slot already holding the address
  logic [SlotW-1:0] cap_slot;

  assign cap = f3_valid_i && watch_q && (f3_pc_i == watch_pc_q) && (f3_sin_i == watch_sin_q);

  always_comb begin
    cap_slot = rr_q;
    for (int unsigned s = 0; s < Slots; s++) begin
      same[s] = valid_q[s] && (pc_q[s] == watch_pc_q) && (sin_q[s] == watch_sin_q);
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
      if (watch_i || chase_miss) begin
        watch_q <= 1'b1;
      end
    end
  end

  // A chase that ends at a key no slot holds watches it (that address is being fetched).
  always_ff @(posedge clk_i) begin
    if (chase_miss) begin
      watch_pc_q  <= chase_pc_q;
      watch_sin_q <= chase_sin_q;
    end else if (watch_i) begin
      watch_pc_q  <= watch_pc_i;
      watch_sin_q <= 1'b0;
    end
  end

  // Slot contents: separate registers per slot (a register file of flops, not a RAM).
  for (genvar s = 0; s < Slots; s++) begin : gen_slot
    elm_rb_data_t data_s_q;

    always_ff @(posedge clk_i) begin
      if (cap && (cap_slot == SlotW'(s))) begin
        pc_q[s]  <= watch_pc_q;
        sin_q[s] <= watch_sin_q;
        data_s_q <= f3_data_i;
      end
    end

    assign slot_data[s] = data_s_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Restart chase
  // ---------------------------------------------------------------------------------------------
  // Slots that can be queued at address pc in straddle state sin: valid, holding that key, no
  // return-stack operation.
  function automatic logic [Slots-1:0] usable(elm_pc_t pc, logic sin, logic [Slots-1:0] v,
                                              elm_pc_t [Slots-1:0] tags, logic [Slots-1:0] sins,
                                              elm_rb_data_t [Slots-1:0] d);
    logic [Slots-1:0] m;
    for (int unsigned k = 0; k < Slots; k++) begin
      m[k] = v[k] && (tags[k] == pc) && (sins[k] == sin) && (d[k].ras_op == RasNone) &&
          !d[k].taken_is_ret;
    end
    return m;
  endfunction


  if (ChaseEn) begin : gen_chase
    elm_pc_t          next_pc;
    logic [Slots-1:0] stale;  // slots that predict the mispredicted branch as it mispredicted
    logic             unused_br_bit;

    assign unused_br_bit = chase_br_end_i[0];

    always_comb begin
      for (int unsigned s = 0; s < Slots; s++) begin
        automatic elm_parcel_idx_t bp = chase_br_end_i[3:1];
        automatic logic at_b = slot_data[s].pkt.taken && (slot_data[s].pkt.taken_end == bp);
        automatic logic reach = (pc_q[s][3:1] <= bp) &&
            !(slot_data[s].pkt.taken && (slot_data[s].pkt.taken_end < bp));
        stale[s] = (pc_q[s][PcW-1:4] == chase_br_end_i[PcW-1:4]) && reach &&
            (chase_br_taken_i ? !at_b : at_b);
      end
    end

    always_comb begin
      chase_data_o = '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        chase_data_o = chase_data_o | ({$bits(elm_rb_data_t) {chase_vec_q[s]}} & slot_data[s]);
      end
    end

    assign next_pc    = chase_data_o.next_pc;
    assign chase_go_o = chase_q && (chase_vec_q != '0) && chase_ok_i && !chase_stop_i;
    assign chase_pc_o = next_pc;
    assign chase_miss = chase_q && (chase_vec_q == '0) && !chase_stop_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chase_q <= 1'b0;
      end else if (flush_i) begin
        chase_q <= 1'b0;
      end else begin
        chase_q <= chase_start_i || chase_go_o;
      end
    end

    always_ff @(posedge clk_i) begin
      if (chase_start_i) begin
        chase_vec_q <= usable(chase_start_pc_i, chase_start_sin_i, valid_q, pc_q, sin_q,
                              slot_data) & ~stale;
        chase_pc_q  <= chase_start_pc_i;
        chase_sin_q <= chase_start_sin_i;
      end else if (chase_go_o) begin
        chase_vec_q <= usable(next_pc, chase_data_o.straddle, valid_q, pc_q, sin_q, slot_data);
        chase_pc_q  <= next_pc;
        chase_sin_q <= chase_data_o.straddle;
      end
    end
  end else begin : gen_no_chase
    assign chase_data_o = '0;
    assign chase_go_o   = 1'b0;
    assign chase_pc_o   = '0;
    assign chase_miss   = 1'b0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chase_q <= 1'b0;
      end else begin
        chase_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      chase_vec_q <= '0;
      chase_pc_q  <= '0;
      chase_sin_q <= 1'b0;
    end

    logic unused_chase;

    assign unused_chase = chase_start_i ^ ^chase_start_pc_i ^ chase_start_sin_i ^ chase_stop_i ^
        chase_ok_i ^ chase_q ^ ^chase_vec_q ^ ^chase_pc_q ^ ^chase_br_end_i ^ chase_br_taken_i;
  end

`ifndef SYNTHESIS
  // No capture is written while a chase step is possible: a capture needs an F3 packet, which
  // a mispredict or a chase step drops.
  a_chase_no_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chase_go_o |-> !$past(cap))
  else $error("elm_rb_capture: chase step on a match registered in a capture cycle");

  a_chase_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chase_q |-> $onehot0(chase_vec_q))
  else $error("elm_rb_capture: several slots match the chase address");

  for (genvar a = 0; a < Slots; a++) begin : gen_sva_a
    for (genvar b = a + 1; b < Slots; b++) begin : gen_sva_b
      a_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(valid_q[a] && valid_q[b] && (pc_q[a] == pc_q[b]) && (sin_q[a] == sin_q[b])))
      else $error("elm_rb_capture: two slots hold one key");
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
