// elm_rename_map: speculative and committed map tables of one register class, with the
// checkpoint copies of the speculative table.
// D1 read: each source of each slot reads the speculative table, overridden by the pdst of
// the youngest older slot of the same group that writes the same register (intra-group RAW);
// each destination reads its old_pdst the same way (intra-group WAW). The writes of the
// selected slots (sel_i, a prefix of the group) update the table at the clock edge (the
// youngest slot wins). A checkpoint copy is the
// table just after the checkpointed branch: the writes of the slots up to and including the
// branch (ckpt_incl_i). Restore (mispredict) copies a checkpoint back; a commit flush copies
// the committed table, including the retirements of the same cycle. Flush wins.
// ZeroReg = 1 (integer class): architectural x0 stays mapped to physical register 0 and is
// never written. Latency: reads combinational; updates at the clock edge.
module elm_rename_map
  import elm_pkg::*;
#(
    parameter int unsigned Width = 4,  // rename slots
    parameter int unsigned NumRetire = 4,
    parameter int unsigned NumCkpt = 8,
    parameter bit ZeroReg = 1'b1,
    localparam int unsigned CkptIdxW = (NumCkpt > 1) ? $clog2(NumCkpt) : 1
) (
    // Clock and reset
    input  logic                               clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // D1 group: architectural sources and the destinations of this class
    input  logic      [Width-1:0][4:0]         rs1_i,
    input  logic      [Width-1:0][4:0]         rs2_i,
    input  logic      [Width-1:0][4:0]         rs3_i,
    input  logic      [Width-1:0]              rd_en_i,     // slot writes a reg of this class
    input  logic      [Width-1:0][4:0]         rd_i,
    input  elm_preg_t [Width-1:0]              pdst_i,
    output elm_preg_t [Width-1:0]              prs1_o,
    output elm_preg_t [Width-1:0]              prs2_o,
    output elm_preg_t [Width-1:0]              prs3_o,
    output elm_preg_t [Width-1:0]              old_pdst_o,
    input  logic      [Width-1:0]              sel_i,       // slots that rename this cycle
    input  logic                               update_i,    // the group renames this cycle
    // Checkpoint take: copy of the table after the slots in ckpt_incl_i
    input  logic                               ckpt_take_i,
    input  logic      [CkptIdxW-1:0]           ckpt_idx_i,
    input  logic      [Width-1:0]              ckpt_incl_i,
    // Mispredict restore and commit flush
    input  logic                               restore_i,
    input  logic      [CkptIdxW-1:0]           restore_idx_i,
    input  logic                               flush_i,
    // Retirement: committed table writes, in program order
    input  logic      [NumRetire-1:0]          ret_en_i,
    input  logic      [NumRetire-1:0][4:0]     ret_rd_i,
    input  elm_preg_t [NumRetire-1:0]          ret_pdst_i
);

  if ((Width < 1) || (Width > MaxWidth)) begin : gen_chk_width
    $fatal(1, "elm_rename_map: Width must be 1 to MaxWidth");
  end
  if ((NumRetire < 1) || (NumRetire > MaxWidth)) begin : gen_chk_retire
    $fatal(1, "elm_rename_map: NumRetire must be 1 to MaxWidth");
  end
  if ((NumCkpt < 1) || (NumCkpt > MaxCheckpoints)) begin : gen_chk_ckpt
    $fatal(1, "elm_rename_map: NumCkpt must be 1 to MaxCheckpoints");
  end

  localparam int unsigned ArchRegs = 32;

  typedef elm_preg_t [ArchRegs-1:0] map_t;

  map_t                spec_q;
  map_t                commit_q;
  map_t [NumCkpt-1:0]  ckpt_q;

  // -----------------------------------------------------------------------------------------
  // D1 reads with intra-group bypass
  // -----------------------------------------------------------------------------------------
  function automatic elm_preg_t lookup(map_t m, logic [Width-1:0] en, logic [Width-1:0][4:0] rd,
                                       elm_preg_t [Width-1:0] pdst, int unsigned slot,
                                       logic [4:0] r);
    elm_preg_t p;
    p = m[r];
    for (int unsigned j = 0; j < slot; j++) begin
      if (en[j] && (rd[j] == r)) begin
        p = pdst[j];
      end
    end
    return p;
  endfunction

  for (genvar s = 0; s < Width; s++) begin : gen_read
    assign prs1_o[s] = lookup(spec_q, rd_en_i, rd_i, pdst_i, s, rs1_i[s]);
    assign prs2_o[s] = lookup(spec_q, rd_en_i, rd_i, pdst_i, s, rs2_i[s]);
    assign prs3_o[s] = lookup(spec_q, rd_en_i, rd_i, pdst_i, s, rs3_i[s]);
    assign old_pdst_o[s] = lookup(spec_q, rd_en_i, rd_i, pdst_i, s, rd_i[s]);
  end

  // -----------------------------------------------------------------------------------------
  // Table updates
  // -----------------------------------------------------------------------------------------
  logic [Width-1:0] wr_en;  // x0 never written in the integer class

  for (genvar s = 0; s < Width; s++) begin : gen_wr_en
    assign wr_en[s] = sel_i[s] && rd_en_i[s] && !(ZeroReg && (rd_i[s] == 5'd0));
  end

  map_t group_map;  // table after the whole group
  map_t ckpt_map;  // table after the checkpointed branch

  always_comb begin
    group_map = spec_q;
    ckpt_map = spec_q;
    for (int unsigned s = 0; s < Width; s++) begin
      if (wr_en[s]) begin
        group_map[rd_i[s]] = pdst_i[s];
        if (ckpt_incl_i[s]) begin
          ckpt_map[rd_i[s]] = pdst_i[s];
        end
      end
    end
  end

  map_t commit_d;

  always_comb begin
    commit_d = commit_q;
    for (int unsigned c = 0; c < NumRetire; c++) begin
      if (ret_en_i[c] && !(ZeroReg && (ret_rd_i[c] == 5'd0))) begin
        commit_d[ret_rd_i[c]] = ret_pdst_i[c];
      end
    end
  end

  map_t spec_d;

  always_comb begin
    if (flush_i) begin
      spec_d = commit_d;
    end else if (restore_i) begin
      spec_d = ckpt_q[restore_idx_i];
    end else if (update_i) begin
      spec_d = group_map;
    end else begin
      spec_d = spec_q;
    end
  end

  // Reset: architectural register r maps to physical register r
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < ArchRegs; r++) begin
        spec_q[r] <= PregW'(r);
        commit_q[r] <= PregW'(r);
      end
    end else begin
      spec_q <= spec_d;
      commit_q <= commit_d;
    end
  end

  // Checkpoint copies: datapath, meaningful only while the checkpoint is allocated
  always_ff @(posedge clk_i) begin
    if (ckpt_take_i) begin
      ckpt_q[ckpt_idx_i] <= ckpt_map;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (ZeroReg) begin : gen_chk_zero
    a_zero_mapped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (spec_q[0] == '0) && (commit_q[0] == '0))
    else $error("elm_rename_map: x0 not mapped to physical register 0");

    a_no_x0_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        update_i |-> ((sel_i & rd_en_i & ~wr_en) == '0))
    else $error("elm_rename_map: allocation for x0");
  end

  a_ckpt_incl_subset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_take_i |-> update_i)
  else $error("elm_rename_map: checkpoint taken without a rename");

  a_no_update_on_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (flush_i || restore_i) |-> !update_i)
  else $error("elm_rename_map: rename in a restore cycle");
`endif

endmodule
