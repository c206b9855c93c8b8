// elm_dcache_ldpipe: M0 and M1 stages of the load pipes and the data-array bank arbitration.
// M0: each load takes the untranslated index; its bank (index [5:4]) is read in all ways
// unless the maintenance controller uses the bank (its requests come from registers and win)
// or the other pipe's load wins the bank in another set: pipe 1's load when it is the oldest
// (the load-queue head, a registered flag of the request), else pipe 0's (a load to the
// other's bank and set shares the read). Macro enables and rows are at most two multiplexer
// levels from the load index (the row select also takes pipe 1's registered oldest flag).
// M1: the tag entries of the set are read from flops; per way, the entry's state and parity
// are checked and the load's row is SECDED-decoded (two elm_secded_72_64_dec), so that M2
// holds only the tag compare and the way select. Tags, way flags (live, dirty, first way with
// bad parity), corrected rows, syndromes and error flags and the M0 grant go into M2.
// Write history: the bank and set written (data or tag) in the last cycle; m2_hist_hit_o
// flags an M2 load whose row may be stale in the M1-registered copy.
// Latency: M0 request to M2 registers two cycles. Handshakes: none; a load is never stalled
// here, a load not granted in M0 reaches M2 with m2_go_o low and is nacked there.
module elm_dcache_ldpipe
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned NP     = Cfg.NumAddrPipes,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned Banks  = BeatsPerLine,
    localparam int unsigned SetW   = PageOffW - LineOffW,
    localparam int unsigned TagW   = PaddrW - PageOffW,
    localparam int unsigned EntryW = TagW + 3,
    localparam int unsigned RowW   = 2 * 72,
    localparam int unsigned RowDW  = RowBytes * 8
) (
    // Clock and reset
    input  logic                                    clk_i,          // clock
    input  logic                                    rst_ni,         // asynchronous reset
    // Load pipes: index in M0
    input  elm_dc_ld_req_t  [NP-1:0]                ld_req_i,       // valid and index
    // Maintenance controller: data-array requests (its registers) and tag write
    input  logic [Banks-1:0]                        ctl_dreq_i,     // bank used
    input  logic [Banks-1:0]                        ctl_dwe_i,      // write
    input  logic [Banks-1:0][Ways-1:0]              ctl_dway_i,     // macro enables
    input  logic [Banks-1:0][SetW-1:0]              ctl_dset_i,     // row
    input  logic [Banks-1:0][RowW-1:0]              ctl_dwdata_i,   // encoded row
    input  logic                                    ctl_tw_en_i,    // tag write
    input  logic            [SetW-1:0]              ctl_tw_set_i,   // its set
    // Data array: one access per bank
    output logic [Banks-1:0][Ways-1:0]              d_en_o,         // macro enables
    output logic [Banks-1:0]                        d_we_o,         // write
    output logic [Banks-1:0][SetW-1:0]              d_set_o,        // row
    output logic [Banks-1:0][RowW-1:0]              d_wdata_o,      // encoded row
    input  logic [Banks-1:0][Ways-1:0][RowW-1:0]    d_rdata_i,      // read rows (M1)
    // Tag array: load read ports (M1)
    output logic [NP-1:0]   [SetW-1:0]              m1_set_o,       // set of each pipe
    input  logic [NP-1:0]   [Ways-1:0][EntryW-1:0]  m1_entry_i,     // its entries
    // M2 registers
    output logic [NP-1:0]                           m2_valid_o,     // a load is in M2
    output logic [NP-1:0]                           m2_go_o,        // its bank was read
    output logic [NP-1:0]   [PageOffW-1:4]          m2_idx_o,       // its index (set, bank)
    output logic [NP-1:0]   [Ways-1:0][TagW-1:0]    m2_tag_o,       // tags of the set
    output logic [NP-1:0]   [Ways-1:0]              m2_live_o,      // valid, parity good
    output logic [NP-1:0]   [Ways-1:0]              m2_dirty_o,     // state Dirty
    output logic [NP-1:0]   [Ways-1:0]              m2_par_way_o,   // first bad-parity way
    output logic [NP-1:0]   [Ways-1:0][RowDW-1:0]   m2_data_o,      // corrected rows
    output logic [NP-1:0]   [Ways-1:0][15:0]        m2_syn_o,       // {upper, lower} syndromes
    output logic [NP-1:0]   [Ways-1:0]              m2_single_o,    // corrected error
    output logic [NP-1:0]   [Ways-1:0]              m2_double_o,    // uncorrectable error
    output logic [NP-1:0]                           m2_hist_hit_o   // row written last cycle
);

  // Pipe 1 compares its bank with pipe 0 only; bank and set are index fields [5:4] and [11:6].
  if ((NP < 1) || (NP > 2)) begin : gen_chk_pipes
    $fatal(1, "elm_dcache_ldpipe: NumAddrPipes must be 1 or 2");
  end
  if ((Banks != 4) || (SetW != 6)) begin : gen_chk_index
    $fatal(1, "elm_dcache_ldpipe: index fields assume 4 banks and 64 sets");
  end

  // Line states of a tag entry (bits [2:1])
  localparam logic [1:0] StInvalid = 2'b00;
  localparam logic [1:0] StDirty = 2'b11;

  logic [NP-1:0]                         m0_go;
  logic [NP-1:0]                         m1_valid_q;
  logic [NP-1:0]                         m1_go_q;
  logic [NP-1:0][PageOffW-1:4]           m1_idx_q;
  logic [NP-1:0]                         m2_valid_q;
  logic [NP-1:0]                         m2_go_q;
  logic [NP-1:0][PageOffW-1:4]           m2_idx_q;
  logic [NP-1:0][Ways-1:0][RowW-1:0]     m1_row;
  logic [NP-1:0][Ways-1:0][RowDW-1:0]    m1_data;
  logic [NP-1:0][Ways-1:0][15:0]         m1_syn;
  logic [NP-1:0][Ways-1:0][1:0]          m1_word_single;
  logic [NP-1:0][Ways-1:0][1:0]          m1_word_double;
  logic [NP-1:0][Ways-1:0]               m1_single;
  logic [NP-1:0][Ways-1:0]               m1_double;
  logic [NP-1:0][Ways-1:0]               m1_par;
  logic [NP-1:0][Ways-1:0]               m1_par_way;
  logic [NP-1:0][Ways-1:0]               m1_live;
  logic [NP-1:0][Ways-1:0]               m1_dirty;
  logic [NP-1:0][Ways-1:0][TagW-1:0]     m2_tag_q;
  logic [NP-1:0][Ways-1:0]               m2_live_q;
  logic [NP-1:0][Ways-1:0]               m2_dirty_q;
  logic [NP-1:0][Ways-1:0]               m2_par_way_q;
  logic [NP-1:0][Ways-1:0][RowDW-1:0]    m2_data_q;
  logic [NP-1:0][Ways-1:0][15:0]         m2_syn_q;
  logic [NP-1:0][Ways-1:0]               m2_single_q;
  logic [NP-1:0][Ways-1:0]               m2_double_q;
  // Write history: bank and set written (data or tag) in the last cycle
  logic [Banks-1:0]                      hist_v_q;
  logic [Banks-1:0][SetW-1:0]            hist_set_q;

  // ------------------------------------------------------------------------------------------
  // M0: bank arbitration. The controller's requests come from its registers and win. Two
  // loads to one bank in the same set share the read; in different sets pipe 0 wins, unless
  // pipe 1's load is the oldest (the load-queue head: the load at the ROB head, when that is
  // a load, so that younger loads never keep it out). The loser reaches M2 with m2_go_o low.
  // The macros see at most two multiplexers after the load index: the row is pipe 1's set when
  // pipe 1's oldest load reads the bank or pipe 0 does not, else pipe 0's (select from the
  // valids, the bank bits and the oldest flag, no set compare), then the controller's when it
  // uses the bank; the enable is the controller's (one flop per macro) or the bank's load
  // read, which needs no set compare either (the losing load leaves the read to the winner).
  // ------------------------------------------------------------------------------------------
  logic [NP-1:0] clash;  // the other pipe's load wins this pipe's bank in another set
  logic          unused_oldest;

  if (NP == 1) begin : gen_clash1
    assign clash[0]      = 1'b0;
    assign unused_oldest = ld_req_i[0].oldest;
  end else begin : gen_clash2
    logic diff_set;  // same bank, other set
    assign diff_set = ld_req_i[0].valid && ld_req_i[1].valid &&
                      (ld_req_i[0].vidx[5:4] == ld_req_i[1].vidx[5:4]) &&
                      (ld_req_i[0].vidx[11:6] != ld_req_i[1].vidx[11:6]);
    assign clash[0] = diff_set && ld_req_i[1].oldest;
    assign clash[1] = diff_set && !ld_req_i[1].oldest;
    // Pipe 0's flag is not needed: it wins a clash anyway.
    assign unused_oldest = ld_req_i[0].oldest;
  end

  for (genvar p = 0; p < NP; p++) begin : gen_m0
    assign m0_go[p] = ld_req_i[p].valid && !ctl_dreq_i[ld_req_i[p].vidx[5:4]] && !clash[p];
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic [NP-1:0]   ld_sel;   // pipe p has a load to this bank
    logic            ld_rd;    // a load reads the bank
    logic            sel_p0;   // the row is pipe 0's set
    logic [SetW-1:0] ld_set;   // its row
    for (genvar p = 0; p < NP; p++) begin : gen_sel
      assign ld_sel[p] = ld_req_i[p].valid && (ld_req_i[p].vidx[5:4] == 2'(b));
    end
    assign ld_rd = (|ld_sel) && !ctl_dreq_i[b];
    if (NP == 1) begin : gen_row1
      assign sel_p0 = 1'b1;
    end else begin : gen_row2
      assign sel_p0 = ld_sel[0] && !(ld_sel[1] && ld_req_i[1].oldest);
    end
    assign ld_set = sel_p0 ? ld_req_i[0].vidx[11:6] : ld_req_i[NP-1].vidx[11:6];
    for (genvar w = 0; w < Ways; w++) begin : gen_way
      assign d_en_o[b][w] = ctl_dway_i[b][w] || ld_rd;
    end
    assign d_we_o[b]    = ctl_dwe_i[b];
    assign d_set_o[b]   = ctl_dreq_i[b] ? ctl_dset_i[b] : ld_set;
    assign d_wdata_o[b] = ctl_dwdata_i[b];
  end

  // ------------------------------------------------------------------------------------------
  // M1: tag read, entry checks, bank select and row decode, registered into M2
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : gen_m1
    assign m1_set_o[p] = m1_idx_q[p][PageOffW-1:6];
    assign m1_row[p]   = d_rdata_i[m1_idx_q[p][5:4]];

    // Entry checks: a way with a parity error never hits; the first such way is repaired.
    always_comb begin
      for (int unsigned w = 0; w < Ways; w++) begin
        m1_par[p][w]   = ^m1_entry_i[p][w];
        m1_dirty[p][w] = (m1_entry_i[p][w][2:1] == StDirty);
        m1_live[p][w]  = (m1_entry_i[p][w][2:1] != StInvalid) && !m1_par[p][w];
      end
    end
    assign m1_par_way[p] = m1_par[p] & (~m1_par[p] + 1'b1);

    // Row decode in every way: a double error in either word makes the row uncorrectable, a
    // single error alone is corrected.
    for (genvar w = 0; w < Ways; w++) begin : gen_way
      for (genvar k = 0; k < 2; k++) begin : gen_dec
        elm_secded_72_64_dec u_dec (
            .code_i      (m1_row[p][w][72*k+:72]),
            .data_o      (m1_data[p][w][64*k+:64]),
            .syndrome_o  (m1_syn[p][w][8*k+:8]),
            .single_err_o(m1_word_single[p][w][k]),
            .double_err_o(m1_word_double[p][w][k])
        );
      end
      assign m1_double[p][w] = |m1_word_double[p][w];
      assign m1_single[p][w] = (|m1_word_single[p][w]) && !m1_double[p][w];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= '0;
      m1_go_q    <= '0;
      m2_valid_q <= '0;
      m2_go_q    <= '0;
      hist_v_q   <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        m1_valid_q[p] <= ld_req_i[p].valid;
        m1_go_q[p]    <= m0_go[p];
      end
      m2_valid_q <= m1_valid_q;
      m2_go_q    <= m1_go_q;
      for (int unsigned b = 0; b < Banks; b++) begin
        hist_v_q[b] <= (ctl_dreq_i[b] && ctl_dwe_i[b]) || ctl_tw_en_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NP; p++) begin
      if (ld_req_i[p].valid) begin
        m1_idx_q[p] <= ld_req_i[p].vidx[PageOffW-1:4];
      end
      if (m1_valid_q[p]) begin
        m2_idx_q[p]     <= m1_idx_q[p];
        m2_live_q[p]    <= m1_live[p];
        m2_dirty_q[p]   <= m1_dirty[p];
        m2_par_way_q[p] <= m1_par_way[p];
        m2_data_q[p]    <= m1_data[p];
        m2_syn_q[p]     <= m1_syn[p];
        m2_single_q[p]  <= m1_single[p];
        m2_double_q[p]  <= m1_double[p];
        for (int unsigned w = 0; w < Ways; w++) begin
          m2_tag_q[p][w] <= m1_entry_i[p][w][EntryW-1:3];
        end
      end
    end
    for (int unsigned b = 0; b < Banks; b++) begin
      hist_set_q[b] <= ctl_tw_en_i ? ctl_tw_set_i : ctl_dset_i[b];
    end
  end

  // ------------------------------------------------------------------------------------------
  // M2 outputs
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : gen_m2
    assign m2_hist_hit_o[p] = hist_v_q[m2_idx_q[p][5:4]] &&
                              (hist_set_q[m2_idx_q[p][5:4]] == m2_idx_q[p][PageOffW-1:6]);
  end
  assign m2_valid_o = m2_valid_q;
  assign m2_go_o    = m2_go_q;
  assign m2_idx_o   = m2_idx_q;
  assign m2_tag_o     = m2_tag_q;
  assign m2_live_o    = m2_live_q;
  assign m2_dirty_o   = m2_dirty_q;
  assign m2_par_way_o = m2_par_way_q;
  assign m2_data_o    = m2_data_q;
  assign m2_syn_o     = m2_syn_q;
  assign m2_single_o  = m2_single_q;
  assign m2_double_o  = m2_double_q;

`ifndef SYNTHESIS
  // The controller enables macros only of the banks it uses, and writes only there.
  for (genvar b = 0; b < Banks; b++) begin : gen_sva_bank
    a_ctl_en_used :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ((|ctl_dway_i[b]) || ctl_dwe_i[b]) |-> ctl_dreq_i[b])
    else $error("elm_dcache_ldpipe: controller enables a bank it does not use");
  end
  if (NP > 1) begin : gen_sva_clash
    // Two granted loads in one bank read the same set; pipe 1's oldest load is granted
    // whenever the controller leaves it the bank.
    a_go_one_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (m0_go[0] && m0_go[1] && (ld_req_i[0].vidx[5:4] == ld_req_i[1].vidx[5:4])) |->
        (ld_req_i[0].vidx[11:6] == ld_req_i[1].vidx[11:6]))
    else $error("elm_dcache_ldpipe: two loads granted one bank in different sets");
    a_oldest_go :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (ld_req_i[1].valid && ld_req_i[1].oldest && !ctl_dreq_i[ld_req_i[1].vidx[5:4]]) |->
        m0_go[1])
    else $error("elm_dcache_ldpipe: the oldest load on pipe 1 lost its bank to pipe 0");
  end
  for (genvar p = 0; p < NP; p++) begin : gen_sva
    a_go_bank_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        m0_go[p] |-> !ctl_dreq_i[ld_req_i[p].vidx[5:4]])
    else $error("elm_dcache_ldpipe: load granted a bank the controller uses");
    a_go_read_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        m0_go[p] |-> ((d_set_o[ld_req_i[p].vidx[5:4]] == ld_req_i[p].vidx[11:6]) &&
                      (&d_en_o[ld_req_i[p].vidx[5:4]]) && !d_we_o[ld_req_i[p].vidx[5:4]]))
    else $error("elm_dcache_ldpipe: granted load does not read its set in all ways");
    a_par_way_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) m2_valid_q[p] |-> $onehot0(
        m2_par_way_q[p]
    ))
    else $error("elm_dcache_ldpipe: more than one first way with a parity error");
  end
`endif

endmodule
