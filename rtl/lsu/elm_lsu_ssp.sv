// elm_lsu_ssp: store-set dependence predictor: store-set identifier table (SSIT,
// Cfg.SsitEntries, indexed by a fold of the PC) and last fetched store table (LFST,
// Cfg.LfstEntries, indexed by the set identifier, holding a store-queue index).
// D0 (dispatch cycle t): SSIT read for every load and store of the group; registered.
// D1 (t+1): LFST read; a load or store whose set has a last fetched store gets iq_pred_o
// (the store it waits for; an older store of the same group and set takes the place of the
// LFST entry), a load also pred_o; every store of a set becomes its set's last fetched store.
// The memory issue queue holds the uop until that store has issued its address; the address
// pipe parks a predicted load (LqWaitAddr) whose store still has no address (its address
// pass did not write it). A stale LFST entry names an older store or none (both users check).
// Training: a load refetched at the ROB head
// for a store's address check puts both PCs into one set (the store's, else the load's, else
// a new one numbered from the store's index). Every 2**ClearLog2 cycles the SSIT is cleared;
// a flush clears the LFST. The SSIT is flops (four reads and two writes per cycle); beyond
// 4,096 bits it is split into banks by the index MSB, each under that size.
// Latency: pred_o one cycle after dispatch; training written at the end of its cycle.
module elm_lsu_ssp
  import elm_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_t    Cfg       = ElmCfgApplication,
    parameter int unsigned ClearLog2 = 17,
    localparam int unsigned W = Cfg.DecodeWidth
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Dispatch
    input  elm_uop_t       [W-1:0]                 dis_uop_i,
    input  logic           [W-1:0]                 dis_valid_i,
    // Prediction of the loads dispatched in the previous cycle
    output lsu_ssp_pred_t  [W-1:0]                 pred_o,
    // Prediction of the loads and stores of the previous cycle's slots (memory issue queue)
    output elm_ssp_iq_pred_t [W-1:0]               iq_pred_o,
    // Training and flush
    input  lsu_ssp_train_t                         train_i,
    input  logic                                   flush_i
);

  localparam int unsigned NI = Cfg.SsitEntries;
  localparam int unsigned NF = Cfg.LfstEntries;
  localparam int unsigned IW = $clog2(NI);
  localparam int unsigned FW = $clog2(NF);
  localparam int unsigned EntryBits = FW + 1;
  localparam int unsigned Banks = (NI * EntryBits > 4096) ? 2 : 1;
  localparam int unsigned BankEntries = NI / Banks;

  if ((NI & (NI - 1)) != 0 || (NF & (NF - 1)) != 0 || NI > (1 << SsitIdxW) || NF < 2 ||
      NF > NI) begin : gen_chk_sizes
    $fatal(1, "elm_lsu_ssp: table sizes must be powers of two within the index width");
  end
  if (BankEntries * EntryBits > 4096) begin : gen_chk_bank
    $fatal(1, "elm_lsu_ssp: an SSIT bank exceeds 4,096 bits");
  end

  typedef struct packed {
    logic          valid;
    logic [FW-1:0] ssid;
  } ssit_t;

  typedef struct packed {
    logic         valid;
    elm_stq_idx_t stq_idx;
  } lfst_t;

  // ---------------------------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------------------------
  logic [Banks-1:0][BankEntries-1:0] ssit_valid_q;
  logic [Banks-1:0][BankEntries-1:0][FW-1:0] ssit_ssid_q;
  logic [NF-1:0] lfst_valid_q;
  elm_stq_idx_t [NF-1:0] lfst_idx_q;
  logic [ClearLog2-1:0] clear_cnt_q;
  logic clear;

  function automatic ssit_t ssit_read(logic [IW-1:0] idx);
    ssit_t r;
    r = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      if ((Banks == 1) || (idx[IW-1] == 1'(b))) begin
        r.valid = ssit_valid_q[b][idx[$clog2(BankEntries)-1:0]];
        r.ssid = ssit_ssid_q[b][idx[$clog2(BankEntries)-1:0]];
      end
    end
    return r;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_cnt_q <= '0;
    end else begin
      clear_cnt_q <= clear_cnt_q + ClearLog2'(1);
    end
  end

  assign clear = clear_cnt_q == '1;

  // ---------------------------------------------------------------------------------------------
  // D0: SSIT read
  // ---------------------------------------------------------------------------------------------
  logic [W-1:0] d1_ld_q;
  logic [W-1:0] d1_st_q;
  ssit_t [W-1:0] d1_ssit_q;
  logic [W-1:0][LdqIdxW-1:0] d1_ldq_q;
  elm_stq_idx_t [W-1:0] d1_stq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_ld_q <= '0;
      d1_st_q <= '0;
    end else begin
      for (int unsigned k = 0; k < W; k++) begin
        d1_ld_q[k] <= dis_valid_i[k] && (dis_uop_i[k].fu == FuLd) && !flush_i;
        d1_st_q[k] <= dis_valid_i[k] && (dis_uop_i[k].fu == FuSt) && !flush_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < W; k++) begin
      if (dis_valid_i[k]) begin
        d1_ssit_q[k] <= ssit_read(IW'(lsu_ssit_hash(dis_uop_i[k].pc[2*SsitIdxW:1])));
        d1_ldq_q[k] <= dis_uop_i[k].ldq_idx[LdqIdxW-1:0];
        d1_stq_q[k] <= dis_uop_i[k].stq_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // D1: LFST read with the group's older stores, and LFST update
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned k = 0; k < W; k++) begin
      lfst_t last;
      last.valid = lfst_valid_q[d1_ssit_q[k].ssid];
      last.stq_idx = lfst_idx_q[d1_ssit_q[k].ssid];
      for (int unsigned j = 0; j < k; j++) begin
        if (d1_st_q[j] && d1_ssit_q[j].valid && (d1_ssit_q[j].ssid == d1_ssit_q[k].ssid)) begin
          last.valid = 1'b1;
          last.stq_idx = d1_stq_q[j];
        end
      end
      pred_o[k].valid = d1_ld_q[k] && d1_ssit_q[k].valid && last.valid && !flush_i;
      pred_o[k].ldq_pos = d1_ldq_q[k];
      pred_o[k].stq_idx = last.stq_idx;
      // A store depends on its set's previous last fetched store in the same way (stores of
      // one set issue their addresses in program order).
      iq_pred_o[k].hint = (d1_ld_q[k] || d1_st_q[k]) && d1_ssit_q[k].valid;
      iq_pred_o[k].valid = iq_pred_o[k].hint && last.valid && !flush_i;
      iq_pred_o[k].stq_idx = last.stq_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfst_valid_q <= '0;
    end else if (flush_i || clear) begin
      lfst_valid_q <= '0;
    end else begin
      for (int unsigned k = 0; k < W; k++) begin
        if (d1_st_q[k] && d1_ssit_q[k].valid) begin
          lfst_valid_q[d1_ssit_q[k].ssid] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < W; k++) begin
      if (d1_st_q[k] && d1_ssit_q[k].valid) begin
        lfst_idx_q[d1_ssit_q[k].ssid] <= d1_stq_q[k];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Training (SSIT write of the load's and the store's entries)
  // ---------------------------------------------------------------------------------------------
  logic [IW-1:0] t_ld;
  logic [IW-1:0] t_st;
  ssit_t e_ld;
  ssit_t e_st;
  logic [FW-1:0] new_ssid;

  assign t_ld = train_i.ld_ssit[IW-1:0];
  assign t_st = train_i.st_ssit[IW-1:0];
  assign e_ld = ssit_read(t_ld);
  assign e_st = ssit_read(t_st);
  assign new_ssid = e_st.valid ? e_st.ssid : e_ld.valid ? e_ld.ssid : t_st[FW-1:0];

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    for (genvar i = 0; i < BankEntries; i++) begin : gen_entry
      localparam logic [IW-1:0] Idx = IW'(b * BankEntries + i);
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ssit_valid_q[b][i] <= 1'b0;
        end else if (clear) begin
          ssit_valid_q[b][i] <= 1'b0;
        end else if (train_i.valid && ((t_ld == Idx) || (t_st == Idx))) begin
          ssit_valid_q[b][i] <= 1'b1;
        end
      end
      always_ff @(posedge clk_i) begin
        if (train_i.valid && ((t_ld == Idx) || (t_st == Idx))) begin
          ssit_ssid_q[b][i] <= new_ssid;
        end
      end
    end
  end

  logic unused_train;

  assign unused_train = ^{train_i.ld_ssit, train_i.st_ssit};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar k = 0; k < W; k++) begin : gen_sva
    a_pred_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pred_o[k].valid |-> d1_ld_q[k])
    else $error("elm_lsu_ssp: prediction for a uop that is not a load");
  end
`endif

endmodule
