// elm_dc_nack_probe: reasons of the D-cache's load nacks, per load pipe (testbench only; bound into
// elm_dcache_pipe by elm_lsu_replay_probe_bind). A load pipe's M0 request records whether the
// controller uses its bank (bank_ctl) or the other pipe's load wins the bank in another set
// (bank_clash: pipe 1's oldest load over pipe 0's, else pipe 0's); in M2 each nack of a live load
// (tag valid) is counted by its first reason in the order of elm_dcache_m2: not granted in M0
// (bank_ctl, bank_clash), row written in the previous cycle (hist), row held in the store merge
// buffer (merge), and the rest (tag parity, double error in a clean line, MSHR of the line busy,
// MSHRs full: other). Printed at the end of the run, whole run:
//   PERF dc_nack <pipe>: loads <n> nack <n> bank_ctl <n> bank_clash <n> hist <n> merge <n>
//     other <n>
module elm_dc_nack_probe #(
    parameter elm_pkg::elm_cfg_t Cfg = elm_pkg::ElmCfgApplication,
    localparam int unsigned NP = Cfg.NumAddrPipes,
    localparam int unsigned Banks = elm_pkg::BeatsPerLine
) (
    // clock and reset of the core
    input logic                                     clk_i,
    input logic                                     rst_ni,
    // M0 requests and the controller's bank use
    input elm_pkg::elm_dc_ld_req_t [NP-1:0]         ld_req_i,
    input logic                    [Banks-1:0]      ctl_dreq_i,
    // M2: valid, grant, write history, merge-buffer hit, tag and response
    input logic                    [NP-1:0]         m2_valid_i,
    input logic                    [NP-1:0]         m2_go_i,
    input logic                    [NP-1:0]         hist_hit_i,
    input logic                    [NP-1:0]         mb_hit_i,
    input elm_pkg::elm_dc_ld_tag_t [NP-1:0]         ld_tag_i,
    input elm_pkg::elm_dc_ld_rsp_t [NP-1:0]         ld_rsp_i
);
  logic [NP-1:0][1:0] ctl_q;  // M1, M2: the controller took the bank in M0
  logic [NP-1:0][1:0] clash_q;  // M1, M2: the other pipe took the bank in M0
  longint unsigned n_load[NP];
  longint unsigned n_nack[NP];
  longint unsigned n_ctl[NP];
  longint unsigned n_clash[NP];
  longint unsigned n_hist[NP];
  longint unsigned n_merge[NP];
  longint unsigned n_other[NP];

  initial begin
    for (int p = 0; p < NP; p++) begin
      n_load[p] = 0;
      n_nack[p] = 0;
      n_ctl[p] = 0;
      n_clash[p] = 0;
      n_hist[p] = 0;
      n_merge[p] = 0;
      n_other[p] = 0;
    end
  end

  always @(posedge clk_i) begin
    for (int p = 0; p < NP; p++) begin
      automatic logic ctl = ctl_dreq_i[ld_req_i[p].vidx[5:4]];
      automatic logic clash = (NP > 1) && ld_req_i[0].valid && ld_req_i[NP-1].valid &&
          (ld_req_i[0].vidx[5:4] == ld_req_i[NP-1].vidx[5:4]) &&
          (ld_req_i[0].vidx[11:6] != ld_req_i[NP-1].vidx[11:6]) &&
          ((p == 0) == ld_req_i[NP-1].oldest);
      if (rst_ni && m2_valid_i[p] && ld_tag_i[p].valid) begin
        n_load[p]++;
        if (ld_rsp_i[p].nack) begin
          n_nack[p]++;
          if (!m2_go_i[p]) begin
            if (ctl_q[p][1]) n_ctl[p]++;
            else if (clash_q[p][1]) n_clash[p]++;
            else n_other[p]++;
          end else if (hist_hit_i[p]) n_hist[p]++;
          else if (mb_hit_i[p]) n_merge[p]++;
          else n_other[p]++;
        end
      end
      ctl_q[p] <= {ctl_q[p][0], ld_req_i[p].valid && ctl};
      clash_q[p] <= {clash_q[p][0], ld_req_i[p].valid && clash};
    end
  end

  final begin
    for (int p = 0; p < NP; p++) begin
      $display("PERF dc_nack %0d: loads %0d nack %0d bank_ctl %0d bank_clash %0d hist %0d %s", p,
               n_load[p], n_nack[p], n_ctl[p], n_clash[p], n_hist[p],
               $sformatf("merge %0d other %0d", n_merge[p], n_other[p]));
    end
  end
endmodule
