// elm_fe_nfp: next-fetch predictor read in F0. A direct-mapped table of taken predictions,
// indexed by the packet address of the request and tagged by its upper bits and its first
// fetched parcel; an entry holds what F1 predicted for that request: the end parcel and target
// of the taken instruction and the packet's history contribution (conditional branches up to
// it, and whether it is one). On a hit the front end's next request is the target (no F1
// bubble); F1 checks the entry against the BTB and the direction predictor and redirects F0 on
// any difference. F1 writes an entry for a taken prediction the table did not give, and clears
// the entry whose prediction F1 found not taken or not allocatable.
// Latency: the lookup is combinational from the request address (F0); a write or clear of a
// cycle is seen by the lookups of the next. Handshakes: none; a write and a clear of the same
// cycle are exclusive (one F1 packet).
module elm_fe_nfp
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter int unsigned Entries = 16,
    parameter int unsigned TagW    = 12
) (
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // F0 lookup of the request address
    input  elm_pc_t              lookup_pc_i,
    output logic                 hit_o,
    output elm_parcel_idx_t      end_o,
    output elm_pc_t              target_o,
    output logic [NbrW-1:0]      n_o,
    output logic                 t_br_o,
    // F1 write of a taken prediction, or clear, at the F1 request address
    input  logic                 wr_i,
    input  logic                 clr_i,
    input  elm_pc_t              wr_pc_i,
    input  elm_parcel_idx_t      wr_end_i,
    input  elm_pc_t              wr_target_i,
    input  logic [NbrW-1:0]      wr_n_i,
    input  logic                 wr_t_br_i
);

  localparam int unsigned IdxW = $clog2(Entries);

  if ((Entries < 2) || ((1 << IdxW) != Entries)) begin : gen_chk_entries
    $fatal(1, "elm_fe_nfp: Entries must be a power of two of at least 2");
  end
  if ((TagW < 1) || (TagW + IdxW + 4 > PcW)) begin : gen_chk_tag
    $fatal(1, "elm_fe_nfp: TagW does not fit the address above the index");
  end

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [TagW-1:0] tag_t;

  typedef struct packed {
    tag_t            tag;
    elm_parcel_idx_t first;   // first fetched parcel of the request
    elm_parcel_idx_t pend;    // end parcel of the taken instruction
    elm_pc_t         target;
    logic [NbrW-1:0] n;
    logic            t_br;
  } nfp_entry_t;

  idx_t lk_idx;  // lookup: index and tag of the request address
  tag_t lk_tag;
  idx_t wr_idx;  // write: of the F1 request address
  tag_t wr_tag;

  assign lk_idx = lookup_pc_i[4+:IdxW];
  assign lk_tag = lookup_pc_i[4+IdxW+:TagW];
  assign wr_idx = wr_pc_i[4+:IdxW];
  assign wr_tag = wr_pc_i[4+IdxW+:TagW];

  logic       [Entries-1:0] valid_q;
  nfp_entry_t [Entries-1:0] entry_q;

  // Lookup: one entry by index, tag and first parcel compared
  nfp_entry_t rd;

  assign rd       = entry_q[lk_idx];
  assign hit_o    = valid_q[lk_idx] && (rd.tag == lk_tag) &&
      (rd.first == lookup_pc_i[3:1]);
  assign end_o    = rd.pend;
  assign target_o = rd.target;
  assign n_o      = rd.n;
  assign t_br_o   = rd.t_br;

  // Write and clear: the valid bits are control state, the entries datapath with an enable
  nfp_entry_t wr;

  always_comb begin
    wr.tag    = wr_tag;
    wr.first  = wr_pc_i[3:1];
    wr.pend   = wr_end_i;
    wr.target = wr_target_i;
    wr.n      = wr_n_i;
    wr.t_br   = wr_t_br_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (wr_i) begin
      valid_q[wr_idx] <= 1'b1;
    end else if (clr_i) begin
      valid_q[wr_idx] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_i) begin
      entry_q[wr_idx] <= wr;
    end
  end

  // Only the packet address above bit 3 and the first parcel are looked at.
  logic unused_pc;

  assign unused_pc = lookup_pc_i[0] ^ wr_pc_i[0] ^ ^lookup_pc_i[PcW-1:4+IdxW+TagW] ^
      ^wr_pc_i[PcW-1:4+IdxW+TagW];

`ifndef SYNTHESIS
  a_wr_clr_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_i && clr_i))
  else $error("elm_fe_nfp: write and clear in the same cycle");

  a_target_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_i |-> !wr_target_i[0])
  else $error("elm_fe_nfp: odd target written");
`endif

endmodule
