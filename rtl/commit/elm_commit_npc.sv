// elm_commit_npc: architectural next pc of the commit unit: the pc of the next instruction to
// retire (the one after everything retired, or the restart pc of the last commit flush), for
// a debug halt taken while the ROB is empty (dpc). After reset it is boot_addr_i.
// Updates (at the end of the decision cycle): a commit flush (not one to the debug feed
// address) gives its restart pc, DRET's included; a retirement outside debug mode gives the
// successor of the last retired instruction: pc + 2 or 4, the target of a JAL or C.J (pc +
// immediate, from its encoding), or for a checkpointed branch or indirect jump the resolved
// next pc of the branch resolution. That target is kept from br_update_i for the youngest
// resolved branch in flight: a resolution replaces the record when it is younger, or a
// mispredict (which kills every younger one); a commit flush clears it, and so does the ROB
// head passing it. When the ROB is empty the last retired instruction was the youngest in
// flight, so a checkpointed one is the record.
// Latency: npc_o is combinational from registers (one add of the kept base and offset).
module elm_commit_npc
  import elm_isa_pkg::*;
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic           [63:0]                boot_addr_i,
    // ROB head and the count that retires this cycle; debug mode (fed instructions)
    input  elm_rob_entry_t [Cfg.CommitWidth-1:0] rob_head_i,
    input  elm_rob_idx_t                         rob_head_idx_i,
    input  logic           [2:0]                 retire_cnt_i,
    input  logic                                 dmode_i,
    // Commit flush of this cycle, and whether it restarts at the debug feed address
    input  elm_flush_t                           flush_i,
    input  logic                                 flush_feed_i,
    // Branch resolution (ALU0, registered)
    input  elm_br_update_t                       br_update_i,
    // Next pc
    output elm_pc_t                              npc_o
);

  localparam int unsigned CommitW = Cfg.CommitWidth;
  localparam int unsigned OffW = 21;  // JAL immediate
  localparam logic [2:0] RvcFunctJ = 3'b101;  // C.J in quadrant 1

  // ---------------------------------------------------------------------------------------
  // Resolved target of the youngest branch in flight
  // ---------------------------------------------------------------------------------------
  logic         rec_valid_q;
  elm_rob_idx_t rec_idx_q;
  elm_pc_t      rec_target_q;
  logic         rec_take;
  logic         rec_stale;

  assign rec_take = br_update_i.valid && !flush_i.valid &&
      (!rec_valid_q || br_update_i.mispredict || elm_rob_older(rec_idx_q, br_update_i.rob_idx));
  // Checked every cycle: the head moves at most CommitWidth entries past the record, far from
  // the index wrap, so the age compare holds.
  assign rec_stale = rec_valid_q && elm_rob_older(rec_idx_q, rob_head_idx_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else if (rec_take) begin
      rec_valid_q <= 1'b1;
    end else if (flush_i.valid || rec_stale) begin
      rec_valid_q <= 1'b0;
    end
  end

  // Datapath: used only with rec_valid_q
  always_ff @(posedge clk_i) begin
    if (rec_take) begin
      rec_idx_q    <= br_update_i.rob_idx;
      rec_target_q <= br_update_i.target;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Last retired instruction and its successor, kept as base + offset
  // ---------------------------------------------------------------------------------------
  elm_rob_entry_t  last;
  logic            last_jal;
  logic [OffW-1:0] last_off;

  always_comb begin
    last = rob_head_i[0];
    for (int k = 1; k < CommitW; k++) begin
      if (retire_cnt_i == 3'(k + 1)) begin
        last = rob_head_i[k];
      end
    end
  end

  always_comb begin
    logic [31:0] r;
    r = last.raw;
    if (last.is_rvc) begin
      // C.J: imm[11|4|9:8|10|6|7|3:1|5] = inst[12|11|10:9|8|7|6|5:3|2]
      last_jal = (r[1:0] == RvcQ1) && (r[15:13] == RvcFunctJ);
      last_off = OffW'($signed({r[12], r[8], r[10:9], r[6], r[7], r[2], r[11], r[5:3], 1'b0}));
      if (!last_jal) begin
        last_off = OffW'(2);
      end
    end else begin
      last_jal = (r[6:0] == OpcJal);
      last_off = last_jal ? {r[31], r[19:12], r[20], r[30:21], 1'b0} : OffW'(4);
    end
  end

  logic            npc_valid_q;
  elm_pc_t         npc_base_q;
  logic [OffW-1:0] npc_off_q;
  logic            npc_flush;
  logic            npc_retire;

  assign npc_flush  = flush_i.valid && !flush_feed_i;
  assign npc_retire = (retire_cnt_i != '0) && !dmode_i && !flush_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      npc_valid_q <= 1'b0;
    end else if (npc_flush || npc_retire) begin
      npc_valid_q <= 1'b1;
    end
  end

  // Datapath: used only with npc_valid_q
  always_ff @(posedge clk_i) begin
    if (npc_flush) begin
      npc_base_q <= flush_i.pc;
      npc_off_q  <= '0;
    end else if (npc_retire) begin
      if (last.is_br) begin
        npc_base_q <= rec_target_q;
        npc_off_q  <= '0;
      end else begin
        npc_base_q <= last.pc;
        npc_off_q  <= last_off;
      end
    end
  end

  assign npc_o = npc_valid_q ? npc_base_q + PcW'($signed(npc_off_q)) : boot_addr_i[PcW-1:0];

  // The other fields of the head and of the branch resolution are the trap controller's and
  // the front end's.
  logic unused_in;
  assign unused_in = ^{rob_head_i, last, br_update_i, boot_addr_i[63:PcW]};

`ifndef SYNTHESIS
  // A checkpointed branch or indirect jump that retires last has been resolved, and the
  // record is its resolution when the ROB head passes it.
  a_br_resolved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) npc_retire && last.is_br |-> rec_valid_q)
  else $error("elm_commit_npc: a branch retired without a resolution record");
`endif

endmodule
