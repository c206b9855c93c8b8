// elm_ls_pkg: types of the split-lock lockstep top (elm_lockstep): the compared output groups
// and the lockstep error record of the status port. See the lockstep chapter.
package elm_ls_pkg;

  // Compared output groups of elm_core, in record bit order. A new output port of elm_core is
  // one more value here (before LsNumGroups' use) and one more elm_ls_cmp_group instance.
  typedef enum logic [3:0] {
    LsGrpAxiAw  = 4'd0,  // AXI AW channel: aw_valid, aw when valid
    LsGrpAxiW   = 4'd1,  // AXI W channel: w_valid, w when valid
    LsGrpAxiAr  = 4'd2,  // AXI AR channel: ar_valid, ar when valid
    LsGrpAxiRdy = 4'd3,  // AXI response readies: b_ready, r_ready
    LsGrpSnpCr  = 4'd4,  // snoop CR: cr_valid, cr when valid
    LsGrpSnpCd  = 4'd5,  // snoop CD: cd_valid, cd when valid
    LsGrpSnpRdy = 4'd6,  // snoop AC ready
    LsGrpDmiRsp = 4'd7,  // DMI response: rsp_valid, data and resp when valid
    LsGrpDmiRdy = 4'd8,  // DMI request ready
    LsGrpFltCls = 4'd9,  // fault-class counts: uncorrected and fatal (core domain)
    LsGrpFault  = 4'd10  // safe-state request (clk_ref_i domain, with a tolerance)
  } elm_ls_grp_e;

  localparam int unsigned LsNumGroups = 11;
  // groups compared in the core domain: every group but LsGrpFault
  localparam int unsigned LsNumCoreGroups = LsNumGroups - 1;

  // Lockstep error record (status port ls_status_o, clk_i domain)
  typedef struct packed {
    logic                   lock;      // mode sampled at reset (1: lock)
    logic                   err;       // lockstep error, sticky until reset
    logic                   selftest;  // the self-test injection was applied
    logic                   mode_chg;  // lock_mode_i changed outside reset
    logic [LsNumGroups-1:0] first;     // groups that differed when err was set
    logic [LsNumGroups-1:0] seen;      // groups that differed since reset
    logic                   corr_a;    // a corrected fault of the main core alone
    logic                   corr_b;    // a corrected fault of the checker alone
    logic                   corr_both; // a corrected fault of both copies
  } elm_ls_status_t;

endpackage
