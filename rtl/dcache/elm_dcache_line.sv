// elm_dcache_line: line sequencer and datapath of the maintenance controller
// (elm_dcache_ctrl). State: Idle (the controller chooses an operation; the RMW pipeline runs),
// V0 (read of four banks in one way), V1 (way select), V2 (SECDED decode), FW (fill write of
// four banks and the tag), X (atomic dword), W (atomic line write or invalidation). A fill
// with a dirty victim runs V0-V2 (into the write-back buffer) then FW, a clean one FW at
// once; a cleaning snoop of a dirty line V0-V2; an atomic hit V0-V2, X and, when something
// changed or a single error was corrected, W. Each sequence lasts at most five cycles.
// Holds the line register and the state of the operation in progress: a fill (the MSHR line
// with the line's merge-buffer stores applied, its victim way and line), a line read for a
// snoop or an atomic (way, set, line, dirty), and the atomic's decode results and new line.
// Data array: the requests of the line sequences (V0 read of four banks, FW fill write, W
// atomic write) and of the RMW's R read and W write, registered from their next-cycle values
// (enables, write enables and rows leave flops; the write data comes through the encoders).
// Shared SECDED: four (72,64) decoder pairs decode the V1 rows in V2 (victim, snooped or
// atomic line); bank 0's pair also decodes the RMW's D2 row outside V2. Four encoder pairs
// encode the line register in FW and atomic W; bank 0's pair encodes the RMW's W row
// otherwise. V2 decodes into the write-back buffer (fill) or the line register (atomic).
// Latency: registers load in the controller's pick, V1, V2 and X cycles; decodes are
// combinational from them. Handshakes: none (the controller sequences it).
module elm_dcache_line
  import elm_pkg::*;
#(
    parameter elm_cfg_t     Cfg    = ElmCfgApplication,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned Banks  = BeatsPerLine,
    localparam int unsigned SetW   = PageOffW - LineOffW,
    localparam int unsigned TagW   = PaddrW - PageOffW,
    localparam int unsigned RowW   = 2 * 72,
    localparam int unsigned RowDW  = RowBytes * 8,
    localparam int unsigned LineW  = PaddrW - LineOffW,
    localparam int unsigned DataW  = LineBytes * 8,
    localparam int unsigned MshrW  = (Cfg.DcacheMshrs > 1) ? $clog2(Cfg.DcacheMshrs) : 1
) (
    // Clock and reset
    input  logic                                   clk_i,           // clock
    input  logic                                   rst_ni,          // asynchronous reset
    // Operation started in this Idle cycle, and the state
    input  logic                                   go_fill_i,       // fill picked
    input  logic                                   go_snp_i,        // snoop applied
    input  logic                                   go_snp_rd_i,     // it reads a dirty line
    input  logic                                   amo_go_i,        // atomic hit: read
    output logic                                   idle_o,          // Idle
    output logic                                   st_v2_o,         // V2: line decode
    output logic                                   st_fw_o,         // FW: fill write
    output logic                                   st_amox_o,       // X: atomic dword
    output logic                                   st_amow_o,       // W: atomic line write
    // Lookup results of the Idle cycle
    input  logic            [Ways-1:0]             victim_i,        // victim way (fill)
    input  logic                                   victim_dirty_i,  // it must be written back
    input  logic            [TagW-1:0]             victim_tag_i,    // its tag
    input  logic                                   victim_valid_i,  // it holds a line
    input  logic            [Ways-1:0]             way_match_i,     // hit way (snoop, atomic)
    input  logic                                   lk_dirty_i,      // hit line is Dirty
    // Fill source: the MSHR line and the merge-buffer stores of the line
    input  logic            [MshrW-1:0]            fill_id_i,       // MSHR
    input  logic            [LineW-1:0]            fill_line_i,     // line address
    input  logic            [DataW-1:0]            fill_data_i,     // line buffer
    input  logic            [Banks-1:0]            mb_fm_hit_i,     // rows with stores
    input  logic            [Banks-1:0][RowDW-1:0] mb_fm_data_i,    // their data
    input  logic            [Banks-1:0][RowBytes-1:0] mb_fm_be_i,   // their enables
    // Line of the snoop and the atomic
    input  logic            [LineW-1:0]            snp_line_i,      // snooped line
    input  logic            [LineW-1:0]            amo_line_i,      // atomic's line
    // Atomic X cycle
    input  logic            [2:0]                  amo_dw_i,        // dword index
    input  logic                                   amo_wr_i,        // write the new dword
    input  logic            [63:0]                 amo_wr_dw_i,     // new dword
    input  logic            [7:0]                  amo_wr_be_i,     // its byte enables
    output logic            [63:0]                 amo_x_dw_o,      // dword of the operation
    // Registered operation state
    output logic            [MshrW-1:0]            fill_id_o,       // MSHR of the fill
    output logic            [LineW-1:0]            fill_line_o,     // filled line
    output logic                                   fill_dirty_o,    // stores merged: Dirty
    output logic            [Ways-1:0]             rd_way_o,        // victim or read way
    output logic            [SetW-1:0]             rd_set_o,        // its set
    output logic            [LineW-1:0]            rd_line_o,       // victim or read line
    output logic                                   rd_valid_o,      // victim held a line
    output logic                                   rd_snoop_o,      // line read for a snoop
    output logic                                   rd_amo_o,        // line read for an atomic
    output logic                                   rd_dirty_o,      // atomic: line was Dirty
    output logic                                   amo_dbl_o,       // atomic: double error
    output logic                                   amo_wr_o,        // atomic: W writes
    output logic                                   amo_inv_o,       // atomic: W invalidates
    // V2 decode of the line
    output logic            [DataW-1:0]            vline_o,         // corrected line
    output logic                                   v2_single_o,     // a corrected word
    output logic                                   v2_double_o,     // an uncorrectable word
    output logic            [15:0]                 syn0_o,          // bank 0 syndromes
    // RMW pipeline: R read and W write of the next cycle (the values R and W take at the
    // edge), the W row's code, shared decoder (D2) and encoder (W) of bank 0
    input  logic                                   r_nx_valid_i,    // R reads a row
    input  logic            [1:0]                  r_nx_bank_i,     // its bank
    input  logic            [SetW-1:0]             r_nx_set_i,      // its set
    input  logic            [Ways-1:0]             r_nx_way_i,      // its way
    input  logic                                   w_nx_wr_i,       // W writes a row
    input  logic            [1:0]                  w_nx_bank_i,     // its bank
    input  logic            [SetW-1:0]             w_nx_set_i,      // its set
    input  logic            [Ways-1:0]             w_nx_way_i,      // its way
    input  logic            [RowW-1:0]             w_code_i,        // code of the W row
    input  logic                                   r_valid_i,       // R reads now (SVA)
    input  logic            [1:0]                  r_bank_i,        // its bank (SVA)
    input  logic            [SetW-1:0]             r_set_i,         // its set (SVA)
    input  logic            [Ways-1:0]             r_way_i,         // its way (SVA)
    input  logic                                   w_wr_i,          // W writes now (SVA)
    input  logic            [1:0]                  w_bank_i,        // its bank (SVA)
    input  logic            [SetW-1:0]             w_set_i,         // its set (SVA)
    input  logic            [Ways-1:0]             w_way_i,         // its way (SVA)
    input  logic            [RowW-1:0]             d2_row_i,        // D2 raw row
    output logic            [RowDW-1:0]            d2_data_o,       // corrected row
    output logic            [1:0]                  d2_single_o,     // per word single error
    output logic            [1:0]                  d2_double_o,     // per word double error
    input  logic            [RowDW-1:0]            w_data_i,        // W merged row
    output logic            [RowW-1:0]             w_enc_o,         // its code
    // Data array: one access per bank, from registers
    output logic            [Banks-1:0]            dreq_o,          // bank used
    output logic            [Banks-1:0]            dwe_o,           // write
    output logic            [Banks-1:0][Ways-1:0]  dway_o,          // macro enables
    output logic            [Banks-1:0][SetW-1:0]  dset_o,          // row
    output logic            [Banks-1:0][RowW-1:0]  dwdata_o,        // encoded row
    input  logic [Banks-1:0][Ways-1:0][RowW-1:0]   drdata_i         // read rows
);

  typedef enum logic [2:0] {
    CIdle  = 3'd0,  // choose an operation; RMW pipeline runs
    CRdV0  = 3'd1,  // line read request (victim or snooped line)
    CRdV1  = 3'd2,  // way select of the read rows
    CRdV2  = 3'd3,  // ECC decode of the line
    CFillW = 3'd4,  // refill write of four banks and the tag
    CAmoX  = 3'd5,  // atomic: new dword computed and merged into the line register
    CAmoW  = 3'd6   // atomic: line write (four banks) and tag Dirty, or invalidation
  } ctl_state_e;

  ctl_state_e                       state_q;
  ctl_state_e                       state_d;
  logic                             st_v0;
  logic                             st_v1;
  logic                             st_v2;
  logic                             st_fw;
  logic                             st_amox;
  logic                             st_amow;
  logic [MshrW-1:0]                 fill_id_q;
  logic [LineW-1:0]                 fill_line_q;
  logic [DataW-1:0]                 fill_data_q;
  logic                             fill_dirty_q;
  logic [Ways-1:0]                  rd_way_q;
  logic [Ways-1:0]                  rd_way_d;
  logic [SetW-1:0]                  rd_set_q;
  logic [SetW-1:0]                  rd_set_d;
  logic [LineW-1:0]                 rd_line_q;
  logic                             rd_valid_q;
  logic                             rd_snoop_q;
  logic                             rd_amo_q;
  logic                             rd_dirty_q;
  logic                             amo_dbl_q;
  logic                             amo_single_q;
  logic                             amo_wr_q;
  logic                             amo_inv_q;
  logic [Banks-1:0][RowW-1:0]       vrow_q;
  logic [DataW-1:0]                 fill_merged;
  logic [DataW-1:0]                 amo_line_new;
  logic [Banks-1:0][1:0][63:0]      dec_in_data;
  logic [Banks-1:0][RowW-1:0]       dec_in;
  logic [Banks-1:0][RowDW-1:0]      dec_data;
  logic [Banks-1:0][15:0]           dec_syn;
  logic [Banks-1:0][1:0]            dec_single;
  logic [Banks-1:0][1:0]            dec_double;
  logic [Banks-1:0][RowDW-1:0]      enc_in;
  logic [Banks-1:0][RowW-1:0]       enc_out;
  logic                             unused_syn;
  // Data-array request of the next cycle and its registers
  logic                             line_rd_nx;    // V0 next: four banks read
  logic                             line_wr_nx;    // FW or atomic W next: four banks written
  logic [Banks-1:0]                 dreq_d;
  logic [Banks-1:0]                 dreq_q;
  logic [Banks-1:0]                 dwe_d;
  logic [Banks-1:0]                 dwe_q;
  logic [Banks-1:0][Ways-1:0]       den_d;
  logic [Banks-1:0][Ways-1:0]       den_q;
  logic [Banks-1:0][SetW-1:0]       dset_d;
  logic [Banks-1:0][SetW-1:0]       dset_q;
  logic [Banks-1:0]                 dwsel_d;       // the bank writes the RMW's W row
  logic [Banks-1:0]                 dwsel_q;

  // Error records carry the syndromes of the first row only.
  assign unused_syn = ^dec_syn[Banks-1:1];

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CIdle: begin
        if (go_fill_i) begin
          state_d = victim_dirty_i ? CRdV0 : CFillW;
        end else if (go_snp_rd_i || amo_go_i) begin
          state_d = CRdV0;
        end
      end
      CRdV0:   state_d = CRdV1;
      CRdV1:   state_d = CRdV2;
      CRdV2: begin
        if (rd_snoop_q) begin
          state_d = CIdle;
        end else if (rd_amo_q) begin
          state_d = CAmoX;
        end else begin
          state_d = CFillW;
        end
      end
      // An uncorrectable line is never written back (its decoded data is not the data): a
      // clean one is invalidated, a dirty one is left as it is.
      CAmoX: begin
        if (amo_dbl_q ? !rd_dirty_q : (amo_wr_i || amo_single_q)) begin
          state_d = CAmoW;
        end else begin
          state_d = CIdle;
        end
      end
      CAmoW:   state_d = CIdle;
      CFillW:  state_d = CIdle;
      default: state_d = CIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CIdle;
    end else begin
      state_q <= state_d;
    end
  end

  assign st_v0   = (state_q == CRdV0);
  assign st_v1   = (state_q == CRdV1);
  assign st_v2   = (state_q == CRdV2);
  assign st_fw   = (state_q == CFillW);
  assign st_amox = (state_q == CAmoX);
  assign st_amow = (state_q == CAmoW);
  assign idle_o    = (state_q == CIdle);
  assign st_v2_o   = st_v2;
  assign st_fw_o   = st_fw;
  assign st_amox_o = st_amox;
  assign st_amow_o = st_amow;

  assign fill_id_o    = fill_id_q;
  assign fill_line_o  = fill_line_q;
  assign fill_dirty_o = fill_dirty_q;
  assign rd_way_o     = rd_way_q;
  assign rd_set_o     = rd_set_q;
  assign rd_line_o    = rd_line_q;
  assign rd_valid_o   = rd_valid_q;
  assign rd_snoop_o   = rd_snoop_q;
  assign rd_amo_o     = rd_amo_q;
  assign rd_dirty_o   = rd_dirty_q;
  assign amo_dbl_o    = amo_dbl_q;
  assign amo_wr_o     = amo_wr_q;
  assign amo_inv_o    = amo_inv_q;

  // ------------------------------------------------------------------------------------------
  // Fill line with the merge-buffer stores of the line applied; atomic dword and new line
  // ------------------------------------------------------------------------------------------
  always_comb begin
    fill_merged = fill_data_i;
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned k = 0; k < RowBytes; k++) begin
        if (mb_fm_hit_i[b] && mb_fm_be_i[b][k]) begin
          fill_merged[RowDW*b+8*k+:8] = mb_fm_data_i[b][8*k+:8];
        end
      end
    end
  end

  assign amo_x_dw_o = fill_data_q[64*amo_dw_i+:64];

  always_comb begin
    amo_line_new = fill_data_q;
    for (int unsigned k = 0; k < 8; k++) begin
      if (amo_wr_i && amo_wr_be_i[k]) begin
        amo_line_new[64*amo_dw_i+8*k+:8] = amo_wr_dw_i[8*k+:8];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Data array requests, registered: the request of the next cycle is built from the values
  // the sequencer and the RMW stages take at the edge, so every macro enable, write enable
  // and row address leaves a flop (one enable flop per macro group, bank by way) and no
  // decode of the RMW stages or the state sits between them and the macros.
  // ------------------------------------------------------------------------------------------
  // Way and set of the line operation picked in this Idle cycle (the fill's set is rd_set)
  always_comb begin
    rd_way_d = rd_way_q;
    rd_set_d = rd_set_q;
    if (go_fill_i) begin
      rd_way_d = victim_i;
      rd_set_d = fill_line_i[SetW-1:0];
    end else if (go_snp_i) begin
      rd_way_d = way_match_i;
      rd_set_d = snp_line_i[SetW-1:0];
    end else if (amo_go_i) begin
      rd_way_d = way_match_i;
      rd_set_d = amo_line_i[SetW-1:0];
    end
  end

  // The atomic W writes unless X found a clean line uncorrectable (amo_inv at W).
  assign line_rd_nx = (state_d == CRdV0);
  assign line_wr_nx = (state_d == CFillW) ||
                      ((state_d == CAmoW) && !(amo_dbl_q && !rd_dirty_q));

  always_comb begin
    dreq_d  = '0;
    dwe_d   = '0;
    den_d   = '0;
    dwsel_d = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      dset_d[b] = rd_set_d;
    end
    // The whole line is written from the line register (no write mask in the macros)
    if (line_rd_nx || line_wr_nx) begin
      dreq_d = '1;
      dwe_d  = {Banks{line_wr_nx}};
      den_d  = {Banks{rd_way_d}};
    end
    if (r_nx_valid_i) begin
      dreq_d[r_nx_bank_i] = 1'b1;
      den_d[r_nx_bank_i]  = r_nx_way_i;
      dset_d[r_nx_bank_i] = r_nx_set_i;
    end
    if (w_nx_wr_i) begin
      dreq_d[w_nx_bank_i]  = 1'b1;
      dwe_d[w_nx_bank_i]   = 1'b1;
      den_d[w_nx_bank_i]   = w_nx_way_i;
      dset_d[w_nx_bank_i]  = w_nx_set_i;
      dwsel_d[w_nx_bank_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dreq_q  <= '0;
      dwe_q   <= '0;
      den_q   <= '0;
      dwsel_q <= '0;
    end else begin
      dreq_q  <= dreq_d;
      dwe_q   <= dwe_d;
      den_q   <= den_d;
      dwsel_q <= dwsel_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < Banks; b++) begin
      if (dreq_d[b]) begin
        dset_q[b] <= dset_d[b];
      end
    end
  end

  // Write data: the line register's code (FW, atomic W) or the RMW's W row, combinational
  // from registers through the encoders.
  assign dreq_o = dreq_q;
  assign dwe_o  = dwe_q;
  assign dway_o = den_q;
  assign dset_o = dset_q;
  for (genvar b = 0; b < Banks; b++) begin : gen_dwdata
    assign dwdata_o[b] = dwsel_q[b] ? w_code_i : enc_out[b];
  end

  // ------------------------------------------------------------------------------------------
  // Shared SECDED decoders (V2: four rows; D2: row 0) and encoders (FW: four rows; W: row 0)
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      dec_in[b] = vrow_q[b];
      enc_in[b] = fill_data_q[RowDW*b+:RowDW];
    end
    if (!st_v2) begin
      dec_in[0] = d2_row_i;
    end
    if (!st_fw && !st_amow) begin
      enc_in[0] = w_data_i;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_ecc
    for (genvar k = 0; k < 2; k++) begin : gen_word
      elm_secded_72_64_dec u_dec (
          .code_i      (dec_in[b][72*k+:72]),
          .data_o      (dec_in_data[b][k]),
          .syndrome_o  (dec_syn[b][8*k+:8]),
          .single_err_o(dec_single[b][k]),
          .double_err_o(dec_double[b][k])
      );
      elm_secded_72_64_enc u_enc (
          .data_i(enc_in[b][64*k+:64]),
          .code_o(enc_out[b][72*k+:72])
      );
      assign dec_data[b][64*k+:64] = dec_in_data[b][k];
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_vline
    assign vline_o[RowDW*b+:RowDW] = dec_data[b];
  end
  assign v2_single_o = |dec_single;
  assign v2_double_o = |dec_double;
  assign syn0_o      = dec_syn[0];
  assign d2_data_o   = dec_data[0];
  assign d2_single_o = dec_single[0];
  assign d2_double_o = dec_double[0];
  assign w_enc_o     = enc_out[0];

  // ------------------------------------------------------------------------------------------
  // Registers (datapath; the controller's state says which are current)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (go_fill_i || go_snp_i || amo_go_i) begin
      rd_way_q <= rd_way_d;
      rd_set_q <= rd_set_d;
    end
    if (go_fill_i) begin
      fill_id_q    <= fill_id_i;
      fill_line_q  <= fill_line_i;
      fill_data_q  <= fill_merged;
      fill_dirty_q <= |mb_fm_hit_i;
      rd_line_q    <= {victim_tag_i, fill_line_i[SetW-1:0]};
      rd_valid_q   <= victim_valid_i;
      rd_snoop_q   <= 1'b0;
      rd_amo_q     <= 1'b0;
    end else if (go_snp_i) begin
      rd_line_q  <= snp_line_i;
      rd_valid_q <= 1'b0;
      rd_snoop_q <= 1'b1;
      rd_amo_q   <= 1'b0;
    end else if (amo_go_i) begin
      rd_line_q  <= amo_line_i;
      rd_valid_q <= 1'b0;
      rd_snoop_q <= 1'b0;
      rd_amo_q   <= 1'b1;
      rd_dirty_q <= lk_dirty_i;
    end
    // Atomic: the decoded (corrected) line at V2, the new dword merged at X
    if (st_v2 && rd_amo_q) begin
      fill_data_q  <= vline_o;
      amo_dbl_q    <= v2_double_o;
      amo_single_q <= v2_single_o;
    end
    if (st_amox) begin
      fill_data_q <= amo_line_new;
      amo_wr_q    <= amo_wr_i;
      amo_inv_q   <= amo_dbl_q && !rd_dirty_q;
    end
    if (st_v1) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        vrow_q[b] <= drdata_i[b][0];
        for (int unsigned w = 0; w < Ways; w++) begin
          if (rd_way_q[w]) begin
            vrow_q[b] <= drdata_i[b][w];
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Every non-idle sequence (V0-V2 with FW, X or W) ends within five cycles (this bounds a
  // snoop's wait, with the RMW pipeline's drain of four).
  logic [2:0] busy_cnt_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_cnt_q <= '0;
    end else begin
      busy_cnt_q <= (state_q == CIdle) ? 3'd0 : busy_cnt_q + 3'd1;
    end
  end
  a_busy_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_cnt_q <= 3'd5)
  else $error("elm_dcache_line: controller operation longer than five cycles");
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (go_fill_i || go_snp_rd_i || amo_go_i) |-> (state_q == CIdle))
  else $error("elm_dcache_line: operation started outside Idle");
  // Reference: the request as a function of this cycle's registers (the form before the
  // request registers); the registered request must equal it.
  logic [Banks-1:0]           ref_req;
  logic [Banks-1:0]           ref_we;
  logic [Banks-1:0][Ways-1:0] ref_en;
  logic [Banks-1:0][SetW-1:0] ref_set;
  always_comb begin
    ref_req = '0;
    ref_we  = '0;
    ref_en  = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      ref_set[b] = rd_set_q;
    end
    if (st_v0 || st_fw || (st_amow && !amo_inv_q)) begin
      ref_req = '1;
      ref_we  = {Banks{!st_v0}};
      ref_en  = {Banks{rd_way_q}};
      if (st_fw) begin
        for (int unsigned b = 0; b < Banks; b++) begin
          ref_set[b] = fill_line_q[SetW-1:0];
        end
      end
    end
    if (r_valid_i) begin
      ref_req[r_bank_i] = 1'b1;
      ref_en[r_bank_i]  = r_way_i;
      ref_set[r_bank_i] = r_set_i;
    end
    if (w_wr_i) begin
      ref_req[w_bank_i] = 1'b1;
      ref_we[w_bank_i]  = 1'b1;
      ref_en[w_bank_i]  = w_way_i;
      ref_set[w_bank_i] = w_set_i;
    end
  end
  for (genvar b = 0; b < Banks; b++) begin : gen_sva_req
    a_req_reg :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dreq_q[b] == ref_req[b]) && (dwe_q[b] == ref_we[b]) && (den_q[b] == ref_en[b]) &&
        (!ref_req[b] || (dset_q[b] == ref_set[b])))
    else $error("elm_dcache_line: registered data-array request differs from its stages");
    a_req_en :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dreq_q[b] == (|den_q[b]))
    else $error("elm_dcache_line: bank use without a macro enable, or the reverse");
    a_wsel_w :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dwsel_q[b] == (w_wr_i && (w_bank_i == 2'(b))))
    else $error("elm_dcache_line: W row selected for a bank the RMW does not write");
  end
  a_go_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({go_fill_i, go_snp_i, amo_go_i}))
  else $error("elm_dcache_line: two operations started in one cycle");
`endif

endmodule
