// elm_ls_pkg: types of the split-lock lockstep top (elm_lockstep): the compared output groups
// and the lockstep error record of the status port. See the lockstep chapter.
package elm_ls_pkg;

  // Compared output groups of elm_core, in record bit order. A new output port of elm_core is
  // one more value here (before LsNumGroups' use) and one more elm_ls_cmp_group instance.
  typedef enum logic [2:0] {
    LsGrpAxiAw  = 3'd0,  // AXI AW channel: aw_valid, aw when valid
    LsGrpAxiW   = 3'd1,  // AXI W channel: w_valid, w when valid
    LsGrpAxiAr  = 3'd2,  // AXI AR channel: ar_valid, ar when valid
    LsGrpAxiRdy = 3'd3,  // AXI response readies: b_ready, r_ready
    LsGrpSnpCr  = 3'd4,  // snoop CR: cr_valid, cr when valid
    LsGrpSnpCd  = 3'd5,  // snoop CD: cd_valid, cd when valid
    LsGrpSnpRdy = 3'd6,  // snoop AC ready
    LsGrpFault  = 3'd7   // fault outputs and safe-state request (clk_ref_i domain)
  } elm_ls_grp_e;

  localparam int unsigned LsNumGroups = 8;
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
  } elm_ls_status_t;

endpackage
