// elm_rob_props: pointer and occupancy properties of the reorder buffer, bound into elm_rob
// (elm_rob_props_bind.sv), against a reference model of the occupancy and of the head as a
// position modulo twice the entries.
// With FORMAL (SymbiYosys, elm_rob.sby) each property is an immediate assertion and the rules
// of the environment are assumptions; otherwise (Verilator) both are concurrent assertions.
// Rules of the environment (rename/dispatch and the commit unit):
//   r_dis_cnt    dispatch slots contiguous from 0, no more than the free count
//   r_retire     no more retirements than valid head slots, none in a flush cycle
//   r_branch     a mispredicting branch is allocated (between head and tail)
// Properties:
//   p_count      the occupancy (tail - head) equals the model's count, at most Entries
//   p_free       free_o == Entries - count
//   p_ptrs       head_idx_o and tail_o are the model's head and head + count (wrap bit and
//                index below Entries)
//   p_head_valid head slot k is valid exactly when k < count, not in a flush cycle and not
//                younger than this cycle's mispredicting branch
module elm_rob_props
  import elm_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned DecodeWidth = 4,
    parameter int unsigned CommitWidth = 4
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic           [DecodeWidth-1:0]  dis_valid_i,
    input logic           [RobIdxW:0]        free_o,
    input elm_rob_idx_t                      tail_o,
    input logic           [CommitWidth-1:0]  head_valid_o,
    input elm_rob_idx_t                      head_idx_o,
    input logic           [2:0]              retire_cnt_i,
    input elm_br_update_t                    br_update_i,
    input elm_flush_t                        flush_i
);

  localparam int unsigned PosW = RobIdxW + 2;

  logic [PosW-1:0] m_head_q;   // model head: position 0 .. 2 * Entries - 1
  logic [PosW-1:0] m_count_q;  // model occupancy
  logic [PosW-1:0] m_head_d;
  logic [PosW-1:0] m_count_d;
  logic            mispredict;
  int unsigned     dis_cnt;
  int unsigned     valid_cnt;
  int unsigned     br_dist;

  function automatic logic [PosW-1:0] pos_add(logic [PosW-1:0] p, int unsigned n);
    int unsigned s = int'(p) + n;
    return PosW'((s >= 2 * Entries) ? s - 2 * Entries : s);
  endfunction

  // wrap-bit index of a model position
  function automatic elm_rob_idx_t enc(logic [PosW-1:0] p);
    if (int'(p) >= Entries) return {1'b1, RobIdxW'(int'(p) - Entries)};
    return {1'b0, RobIdxW'(p)};
  endfunction

  // position of a wrap-bit index
  function automatic int unsigned dec(elm_rob_idx_t i);
    return (i[RobIdxW] ? Entries : 0) + int'(i[RobIdxW-1:0]);
  endfunction

  assign mispredict = br_update_i.valid && br_update_i.mispredict;

  always_comb begin
    dis_cnt = 0;
    for (int unsigned s = 0; s < DecodeWidth; s++) dis_cnt += 32'(dis_valid_i[s]);
    valid_cnt = 0;
    for (int unsigned k = 0; k < CommitWidth; k++) valid_cnt += 32'(head_valid_o[k]);
    br_dist = (dec(br_update_i.rob_idx) + 2 * Entries - int'(m_head_q)) % (2 * Entries);
  end

  always_comb begin
    m_head_d  = pos_add(m_head_q, 32'(retire_cnt_i));
    m_count_d = m_count_q - PosW'(retire_cnt_i);
    if (flush_i.valid) begin
      m_count_d = '0;
    end else if (mispredict) begin
      m_count_d = PosW'(br_dist + 1 - 32'(retire_cnt_i));
    end else begin
      m_count_d = m_count_d + PosW'(dis_cnt);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_head_q  <= '0;
      m_count_q <= '0;
    end else begin
      m_head_q  <= m_head_d;
      m_count_q <= m_count_d;
    end
  end

  logic r_dis_cnt, r_retire, r_branch;
  logic p_count, p_free, p_ptrs, p_head_valid;

  assign r_dis_cnt = ((dis_valid_i & (dis_valid_i + DecodeWidth'(1))) == '0) &&
      (dis_cnt <= 32'(free_o));
  assign r_retire = (32'(retire_cnt_i) <= valid_cnt) && (!flush_i.valid || retire_cnt_i == '0);
  assign r_branch = !mispredict || flush_i.valid ||
      ((32'(br_update_i.rob_idx[RobIdxW-1:0]) < Entries) && (br_dist < 32'(m_count_q)));

  assign p_count = (32'(m_count_q) <= Entries) &&
      (32'(Entries) - 32'(free_o) == 32'(m_count_q));
  assign p_free = 32'(free_o) + 32'(m_count_q) == Entries;
  assign p_ptrs = (head_idx_o == enc(m_head_q)) &&
      (tail_o == enc(pos_add(m_head_q, 32'(m_count_q))));

  always_comb begin
    p_head_valid = 1'b1;
    for (int unsigned k = 0; k < CommitWidth; k++) begin
      if (head_valid_o[k] != ((k < 32'(m_count_q)) && !flush_i.valid &&
                              !(mispredict && (k > br_dist)))) begin
        p_head_valid = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (r_dis_cnt);
      assume (r_retire);
      assume (r_branch);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (p_count);
      assert (p_free);
      assert (p_ptrs);
      assert (p_head_valid);
    end
  end
`else
  r_dis_cnt_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_dis_cnt)
  else $error("elm_rob_props: dispatch not contiguous or beyond the free count");
  r_retire_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_retire)
  else $error("elm_rob_props: retirement beyond the valid head or in a flush");
  r_branch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_branch)
  else $error("elm_rob_props: mispredicting branch not allocated");
  p_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_count)
  else $error("elm_rob_props: occupancy differs from the reference count");
  p_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_free)
  else $error("elm_rob_props: free count differs from the reference");
  p_ptrs_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ptrs)
  else $error("elm_rob_props: head or tail differs from the reference");
  p_head_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_head_valid)
  else $error("elm_rob_props: head slot valid bits differ from the reference");
`endif

endmodule
