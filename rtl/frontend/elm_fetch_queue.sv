// elm_fetch_queue: queue of Cfg.FetchQueueEntries fetch packets (flops, circular buffer).
// One push per cycle (F3 or a resume-buffer packet); D0 reads the two oldest packets and pops
// zero, one or two of them. A pushed packet is visible at the head the next cycle, so an empty
// queue adds no cycle between F3 and D0. The producer never pushes into a full queue: fetch
// requests are only issued with room reserved for every packet in flight.
// flush_i drops every packet at the edge; a push of the same cycle is kept as the only packet
// (the first packet of the new path, from the resume buffer).
module elm_fetch_queue
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned CntW = $clog2(Cfg.FetchQueueEntries + 1)
) (
    // Clock and reset
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,      // drop all packets
    // Write (F3 or resume buffer)
    input  logic               push_i,
    input  elm_fe_packet_t     push_pkt_i,
    // Read (D0)
    output logic [1:0]         head_valid_o,  // [0] oldest packet present, [1] second one
    output elm_fe_packet_t [1:0] head_pkt_o,
    input  logic [1:0]         pop_cnt_i,     // packets consumed this cycle (0 to 2)
    // Occupancy
    output logic [CntW-1:0]    count_o
);

  localparam int unsigned Depth = Cfg.FetchQueueEntries;
  localparam int unsigned PtrW = $clog2(Depth);

  if ((Depth < 2) || ((1 << PtrW) != Depth)) begin : gen_chk_depth
    $fatal(1, "elm_fetch_queue: FetchQueueEntries must be a power of two of at least 2");
  end

  typedef logic [PtrW-1:0] ptr_t;

  elm_fe_packet_t [Depth-1:0] mem_q;
  ptr_t                       head_q;
  ptr_t                       tail_q;
  logic [CntW-1:0]            count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      head_q  <= '0;
      tail_q  <= PtrW'(push_i);
      count_q <= CntW'(push_i);
    end else begin
      head_q  <= head_q + PtrW'(pop_cnt_i);
      tail_q  <= tail_q + PtrW'(push_i);
      count_q <= count_q + CntW'(push_i) - CntW'(pop_cnt_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[flush_i?'0 : tail_q] <= push_pkt_i;
    end
  end

  assign head_valid_o[0] = (count_q != '0);
  assign head_valid_o[1] = (count_q > CntW'(1));
  assign head_pkt_o[0]   = mem_q[head_q];
  assign head_pkt_o[1]   = mem_q[head_q+PtrW'(1)];
  assign count_o         = count_q;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && !flush_i |-> (count_q - CntW'(pop_cnt_i)) < CntW'(Depth))
  else $error("elm_fetch_queue: push into a full queue");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |-> CntW'(pop_cnt_i) <= count_q)
  else $error("elm_fetch_queue: pop of more packets than present");
`endif

endmodule
