// elm_retire_report: retirement report and counter events of the trap controller. The
// retire_cnt_i oldest head slots retire in this cycle; each is reported on retire_o in the
// next cycle (the cycle in which the ROB head has moved), with the privilege it retired in.
// The counter events of the decision cycle (events_o) are registered with the report.
// Latency: one cycle. The valid bits and the events are reset; the payload of a slot is a
// datapath register loaded only when that slot retires (don't-care while its valid is low).
module elm_retire_report
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_commit_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // ROB head, the count that retires this cycle, and the privilege mode
    input  elm_rob_entry_t [Cfg.CommitWidth-1:0] rob_head_i,
    input  logic           [Cfg.CommitWidth-1:0] rob_head_valid_i,
    input  logic           [2:0]                 retire_cnt_i,
    input  priv_e                                priv_i,
    // Decisions of this cycle that are counted
    input  logic                                 exc_taken_i,
    input  logic                                 irq_taken_i,
    input  logic                                 flush_i,
    input  logic                                 refetch_i,
    // Registered retirement report and counter events
    output elm_retire_t    [Cfg.CommitWidth-1:0] retire_o,
    output elm_commit_events_t                   events_o
);

  localparam int unsigned CommitW = Cfg.CommitWidth;

  // ---------------------------------------------------------------------------------------
  // Retirement report: valid bits reset, payload registered only when a slot retires
  // ---------------------------------------------------------------------------------------
  logic        [CommitW-1:0] retire_valid_q;
  elm_retire_t [CommitW-1:0] retire_q;

  for (genvar k = 0; k < CommitW; k++) begin : gen_retire
    logic slot_retire;
    assign slot_retire = (3'(k) < retire_cnt_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        retire_valid_q[k] <= 1'b0;
      end else begin
        retire_valid_q[k] <= slot_retire;
      end
    end

    always_ff @(posedge clk_i) begin
      if (slot_retire) begin
        retire_q[k].valid    <= 1'b1;
        retire_q[k].pc       <= rob_head_i[k].pc;
        retire_q[k].instr    <= rob_head_i[k].raw;
        retire_q[k].is_rvc   <= rob_head_i[k].is_rvc;
        retire_q[k].rd_we    <= (rob_head_i[k].rd_type != RtNone);
        retire_q[k].rd_fp    <= (rob_head_i[k].rd_type == RtFp);
        retire_q[k].rd       <= rob_head_i[k].rd;
        retire_q[k].pdst     <= rob_head_i[k].pdst;
        retire_q[k].is_load  <= rob_head_i[k].is_load;
        retire_q[k].is_store <= rob_head_i[k].is_store;
        retire_q[k].priv     <= priv_i;
        retire_q[k].old_pdst <= rob_head_i[k].old_pdst;
      end
    end

    always_comb begin
      retire_o[k]       = retire_q[k];
      retire_o[k].valid = retire_valid_q[k];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Counter events (registered with the retirement report)
  // ---------------------------------------------------------------------------------------
  elm_commit_events_t events_d;
  elm_commit_events_t events_q;

  always_comb begin
    events_d = '0;
    events_d.retired   = retire_cnt_i;
    events_d.no_retire = (retire_cnt_i == '0);
    events_d.exc_taken = exc_taken_i;
    events_d.irq_taken = irq_taken_i;
    events_d.flush     = flush_i;
    events_d.rob_empty = !rob_head_valid_i[0];
    events_d.head_wait = rob_head_valid_i[0] && !rob_head_i[0].complete;
    events_d.refetch   = refetch_i;
    for (int k = 0; k < CommitW; k++) begin
      if (3'(k) < retire_cnt_i) begin
        events_d.loads    = events_d.loads + 3'(rob_head_i[k].is_load);
        events_d.stores   = events_d.stores + 3'(rob_head_i[k].is_store);
        events_d.branches = events_d.branches + 3'(rob_head_i[k].is_br);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_d;
    end
  end

  assign events_o = events_q;

  // The other head fields belong to the trap controller.
  logic unused_head;
  assign unused_head = ^{rob_head_i, rob_head_valid_i};

`ifndef SYNTHESIS
  a_retire_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_cnt_i <= 3'(CommitW))
  else $error("elm_retire_report: retire count above CommitWidth");

  a_one_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (retire_cnt_i > 3'd1) |-> (events_d.stores <= 3'd1))
  else $error("elm_retire_report: more than one store retired in a cycle");
`endif

endmodule
