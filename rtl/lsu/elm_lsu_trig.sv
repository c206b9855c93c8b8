// elm_lsu_trig: load and store address triggers (RISC-V Debug Specification, Sdtrig,
// mcontrol6 with load or store set) for the address pipes of the load-store unit.
// cfg_i (trigger CSRs, privilege, MIE, SIE, breakpoint delegation and debug mode from the
// commit unit) is registered here. Each pipe sends its M1 access (virtual address, size and
// kind: a load or LR looks for load triggers, a store or SC for store triggers, an AMO for
// both, its load check first, as the reference model orders them); res_o answers in the same
// cycle (combinational, elm_trig_match: equal, NAPOT, GE and LT on the whole address, any
// byte of the access matching, chaining, mode enables, the M- and S-mode rules of action 0)
// and the pipe registers it into M2, where a firing trigger replaces the access by a
// breakpoint exception (no translation, no cache or bus access). evt_i reports each fire in
// M2; rec_o keeps the oldest live one (rob index, action, hit bits), killed by branch kills
// and cleared by a flush, for the commit unit.
// Latency: cfg_i to res_o 1 cycle; evt_i to rec_o 1 cycle.
module elm_lsu_trig
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned NP = Cfg.NumAddrPipes
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Trigger state from the commit unit
    input  elm_lsu_trig_cfg_t                  cfg_i,
    // M1 of each pipe: the access and its match result
    input  logic              [NP-1:0]         m1_valid_i,
    input  logic              [NP-1:0][63:0]   m1_vaddr_i,
    input  logic              [NP-1:0][1:0]    m1_size_i,   // log2 bytes
    input  logic              [NP-1:0]         m1_load_i,   // looks for load triggers
    input  logic              [NP-1:0]         m1_store_i,  // looks for store triggers
    output elm_trig_res_t     [NP-1:0]         res_o,
    // M2 of each pipe: a trigger fired on the uop (live, not killed in this cycle)
    input  logic              [NP-1:0]         evt_valid_i,
    input  elm_rob_idx_t      [NP-1:0]         evt_rob_idx_i,
    input  elm_br_mask_t      [NP-1:0]         evt_br_mask_i,  // with this cycle's clears
    input  elm_trig_res_t     [NP-1:0]         evt_res_i,
    // Record of the oldest fire, toward the commit unit
    output elm_lsu_trig_rec_t                  rec_o,
    // Branch resolution and commit flush
    input  lsu_br_t                            br_i,
    input  logic                               flush_i
);

  localparam int unsigned NumTrig = Cfg.DebugTriggers;

  if ((NumTrig < 1) || (NumTrig > MaxTriggers)) begin : gen_chk_num
    $fatal(1, "elm_lsu_trig: DebugTriggers must be 1 to MaxTriggers");
  end

  // ---------------------------------------------------------------------------------------
  // Trigger state, registered at the unit's input. A change (CSR write, privilege change,
  // debug entry or exit) is followed by a flush, so no access matches a stale state.
  // ---------------------------------------------------------------------------------------
  elm_lsu_trig_cfg_t cfg_q;
  logic              cfg_any_q;  // some trigger has load or store set

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_any_q <= 1'b0;
    end else begin
      cfg_any_q <= 1'b0;
      for (int i = 0; i < NumTrig; i++) begin
        if (cfg_i.trig[i].load || cfg_i.trig[i].store) begin
          cfg_any_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
  end

  // ---------------------------------------------------------------------------------------
  // Match of each pipe's access: a load view and a store view of the triggers (the match
  // logic looks at the exec field of its configuration).
  // ---------------------------------------------------------------------------------------
  elm_trig_cfg_t [NumTrig-1:0] cfg_ld;
  elm_trig_cfg_t [NumTrig-1:0] cfg_st;

  always_comb begin
    for (int i = 0; i < NumTrig; i++) begin
      cfg_ld[i]      = cfg_q.trig[i];
      cfg_ld[i].exec = cfg_q.trig[i].load;
      cfg_st[i]      = cfg_q.trig[i];
      cfg_st[i].exec = cfg_q.trig[i].store;
    end
  end

  for (genvar p = 0; p < NP; p++) begin : gen_pipe
    elm_trig_res_t res_ld;
    elm_trig_res_t res_st;
    logic          on;
    logic [63:0]   last;  // address of the last byte of the access
    logic [2:0]    extra;  // bytes after the first: 2^size - 1

    always_comb begin
      unique case (m1_size_i[p])
        2'd0:    extra = 3'd0;
        2'd1:    extra = 3'd1;
        2'd2:    extra = 3'd3;
        default: extra = 3'd7;
      endcase
    end
    assign last = m1_vaddr_i[p] + 64'(extra);

    elm_trig_match #(
        .NumTrig(NumTrig),
        .Range  (1'b1)
    ) u_match_ld (
        .cfg_i      (cfg_ld),
        .priv_i     (cfg_q.priv),
        .mie_i      (cfg_q.mie),
        .sie_i      (cfg_q.sie),
        .bp_deleg_i (cfg_q.bp_deleg),
        .addr_i     (m1_vaddr_i[p]),
        .addr_last_i(last),
        .res_o      (res_ld)
    );

    elm_trig_match #(
        .NumTrig(NumTrig),
        .Range  (1'b1)
    ) u_match_st (
        .cfg_i      (cfg_st),
        .priv_i     (cfg_q.priv),
        .mie_i      (cfg_q.mie),
        .sie_i      (cfg_q.sie),
        .bp_deleg_i (cfg_q.bp_deleg),
        .addr_i     (m1_vaddr_i[p]),
        .addr_last_i(last),
        .res_o      (res_st)
    );

    assign on = m1_valid_i[p] && cfg_any_q && !cfg_q.dmode;

    always_comb begin
      res_o[p] = '0;
      if (on && m1_load_i[p] && res_ld.fire) begin
        res_o[p] = res_ld;
      end else if (on && m1_store_i[p] && res_st.fire) begin
        res_o[p] = res_st;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Record of the oldest uop a trigger fired on
  // ---------------------------------------------------------------------------------------
  logic              rec_valid_q;
  elm_lsu_trig_rec_t rec_q;  // valid unused: rec_valid_q
  elm_lsu_trig_rec_t rec_d;
  elm_br_mask_t      rec_mask_q;
  elm_br_mask_t      rec_mask_d;

  always_comb begin
    rec_d       = rec_q;
    rec_d.valid = rec_valid_q;
    rec_mask_d = lsu_mask_clear(rec_mask_q, br_i);
    if (lsu_killed(rec_mask_q, br_i)) begin
      rec_d.valid = 1'b0;
    end
    for (int p = 0; p < NP; p++) begin
      logic take;  // no record, the same uop again, or an older one
      take = !rec_d.valid || (evt_rob_idx_i[p] == rec_d.rob_idx);
      take = take || elm_rob_older(evt_rob_idx_i[p], rec_d.rob_idx);
      if (evt_valid_i[p] && take) begin
        rec_d.valid   = 1'b1;
        rec_d.rob_idx = evt_rob_idx_i[p];
        rec_d.action  = evt_res_i[p].action;
        rec_d.hit     = evt_res_i[p].hit;
        rec_mask_d    = evt_br_mask_i[p];
      end
    end
    if (flush_i) begin
      rec_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= rec_d.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    rec_q      <= rec_d;
    rec_mask_q <= rec_mask_d;
  end

  always_comb begin
    rec_o       = rec_q;
    rec_o.valid = rec_valid_q;
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar p = 0; p < NP; p++) begin : gen_sva
    a_evt_fire :
    assert property (@(posedge clk_i) disable iff (!rst_ni) evt_valid_i[p] |-> evt_res_i[p].fire)
    else $error("elm_lsu_trig: fire event without a firing trigger");

    a_res_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) res_o[p].fire |-> (res_o[p].hit != '0))
    else $error("elm_lsu_trig: a trigger fires with no hit bit");

    a_no_match_dmode :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_q.dmode |-> !res_o[p].fire)
    else $error("elm_lsu_trig: a trigger matches in debug mode");
  end
`endif

endmodule
