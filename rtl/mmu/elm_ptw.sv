// elm_ptw: one Sv39 page-table walker (privileged specification, "Virtual Address Translation
// Process" for Sv39). start_i takes a walk (VPN, ASID, root PPN, access, permission context,
// A/D allowance); the walk starts at the deepest walk-cache hit, checks each PTE address with
// PMP (as an S-mode read) and PMA (cacheable memory), reads the PTE through the D-cache atomic
// port (DcaRead, one request at a time), caches non-leaf PTEs in the walk cache and ends at a
// leaf or a fault. A leaf whose access is permitted and needs A (or D for a store) is updated
// with DcaCas when ad_allow (fetch, or a data access at the ROB head); a failed compare ends
// in a retry. The result (done state, done_o for one cycle) is an L2 TLB entry, a page fault,
// an access fault or a retry; an entry is written into the L2 TLB (l2_fill_valid_o/ready)
// before done_o. stale_i (SFENCE.VMA, flush, control change) marks the walk stale: a retry,
// fills nothing, an outstanding D-cache request still completes first.
// Latency: 3 cycles per PTE plus the D-cache response time; 2 more for an A/D update.
module elm_ptw
  import elm_pkg::*;
  import elm_isa_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    input  logic               clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Walk request
    input  logic               start_i,
    input  elm_ptw_cmd_t       cmd_i,
    output logic               busy_o,
    output elm_ptw_cmd_t       cmd_o,       // the walk in progress (merge compare)
    output logic               stale_o,
    input  logic               stale_i,
    input  elm_pmp_state_t     pmp_i,
    // Walk cache
    output logic               wc_lookup_o,
    output logic [VpnW-1:0]    wc_vpn_o,
    output logic [AsidW-1:0]   wc_asid_o,     // ASID of the walk (lookup and fill)
    input  logic               wc_hit_i,
    input  logic               wc_level0_i,
    input  logic [PageNumW-1:0]    wc_ppn_i,
    input  logic               wc_global_i,
    output logic               wc_fill_o,
    output logic               wc_fill_level0_o,
    output logic [PageNumW-1:0]    wc_fill_ppn_o,
    output logic               wc_fill_global_o,
    // D-cache atomic port (arbitrated in elm_mmu)
    output logic               dca_valid_o,
    output elm_dca_req_t       dca_req_o,
    input  logic               dca_ready_i,
    input  logic               dca_rsp_valid_i,
    input  elm_dca_rsp_t       dca_rsp_i,
    // L2 TLB fill
    output logic               l2_fill_valid_o,
    output elm_l2tlb_entry_t   l2_fill_o,
    input  logic               l2_fill_ready_i,
    // Result
    output logic               done_o,
    output elm_tlb_fill_e      done_kind_o,
    output elm_l2tlb_entry_t   done_entry_o,
    // Events for coverage: an A/D update is in flight
    output logic               cas_busy_o
);

  localparam int unsigned PteFlagW = 10;  // V R W X U G A D and RSW
  localparam int unsigned PteRsvdLsb = PteFlagW + PageNumW;  // bits 63:54 reserved

  typedef enum logic [3:0] {
    StIdle,
    StCache,    // walk-cache lookup, first PTE address
    StCheck,    // PMP and PMA check of the PTE address
    StRead,     // PTE read request
    StWait,     // PTE read response
    StEval,     // evaluate the registered PTE
    StCas,      // A/D compare-and-swap request
    StCasWait,  // A/D response
    StL2Fill,   // write the L2 TLB
    StDone
  } state_e;

  state_e           state_q;
  state_e           state_d;
  elm_ptw_cmd_t     cmd_q;
  logic             stale_q;
  logic [1:0]       level_q;       // level of the PTE being read
  logic [1:0]       level_d;
  logic [PageNumW-1:0]  table_q;       // PPN of the table being read
  logic [PageNumW-1:0]  table_d;
  logic             glob_q;        // a PTE on the path had G set
  logic             glob_d;
  logic [63:0]      pte_q;
  logic             pte_err_q;     // bus or ECC error of the PTE read
  logic             fail_q;        // CAS compare failed
  elm_tlb_fill_e    kind_q;
  elm_tlb_fill_e    kind_d;
  elm_l2tlb_entry_t ent_q;
  elm_l2tlb_entry_t ent_d;
  logic             path_load;
  logic             kind_load;

  // ---------------------------------------------------------------------------------------------
  // PTE address and its PMP/PMA check (an implicit S-mode read of cacheable memory)
  // ---------------------------------------------------------------------------------------------
  logic [VpnLevelW-1:0] vpn_field;
  logic [PaddrW-1:0]    pte_addr;
  elm_pmp_perm_t        pte_pmp;
  elm_pma_attr_t        pte_pma;
  logic                 pte_uniform;
  logic                 pte_addr_ok;

  always_comb begin
    case (level_q)
      2'd2:    vpn_field = cmd_q.vpn[2*VpnLevelW+:VpnLevelW];
      2'd1:    vpn_field = cmd_q.vpn[VpnLevelW+:VpnLevelW];
      default: vpn_field = cmd_q.vpn[VpnLevelW-1:0];
    endcase
  end

  assign pte_addr = {table_q, vpn_field, 3'b000};

  elm_phys_check #(
      .Cfg(Cfg)
  ) u_pte_check (
      .pmp_i    (pmp_i),
      .page_i   (table_q),
      .size_i   (Pg4K),
      .pmp_o    (pte_pmp),
      .pma_o    (pte_pma),
      .uniform_o(pte_uniform)
  );

  assign pte_addr_ok = pte_pmp.su_r && pte_pma.hit && pte_pma.read && pte_pma.cacheable &&
      !pte_pma.device;

  // ---------------------------------------------------------------------------------------------
  // PTE evaluation (StEval, registered PTE)
  // ---------------------------------------------------------------------------------------------
  logic            p_v;
  logic            p_r;
  logic            p_w;
  logic            p_x;
  logic            p_u;
  logic            p_g;
  logic            p_a;
  logic            p_d;
  logic [PageNumW-1:0] p_ppn;
  logic            p_leaf;
  logic            p_invalid;
  logic            p_misaligned;
  elm_pte_perm_t   p_perm;
  logic            p_perm_ok;
  logic            p_need_ad;
  elm_pg_size_e    p_size;

  assign {p_d, p_a, p_g, p_u, p_x, p_w, p_r, p_v} = pte_q[7:0];
  assign p_ppn = pte_q[PteFlagW+:PageNumW];
  assign p_leaf = p_r || p_x;
  // Invalid, reserved W-without-R, reserved high bits, or a non-leaf with D, A or U set
  assign p_invalid = !p_v || (p_w && !p_r) || (pte_q[63:PteRsvdLsb] != '0) ||
      (!p_leaf && (p_d || p_a || p_u));
  assign p_misaligned = ((level_q == 2'd2) && (p_ppn[2*VpnLevelW-1:0] != '0)) ||
      ((level_q == 2'd1) && (p_ppn[VpnLevelW-1:0] != '0));
  assign p_size = (level_q == 2'd2) ? Pg1G : ((level_q == 2'd1) ? Pg2M : Pg4K);
  assign p_perm = '{r: p_r, w: p_w, x: p_x, u: p_u, a: p_a, d: p_d};
  assign p_perm_ok = elm_pte_perm_ok(p_perm, cmd_q.access, cmd_q.eff_priv, cmd_q.sum,
                                     cmd_q.mxr);
  assign p_need_ad = p_perm_ok && (!p_a || ((cmd_q.access == AccStore) && !p_d));

  // Entry of the leaf (with A and D as they will be after an update)
  always_comb begin
    ent_d      = '0;
    ent_d.vpn  = cmd_q.vpn;
    ent_d.asid = cmd_q.asid;
    ent_d.g    = glob_q || p_g;
    ent_d.size = p_size;
    ent_d.perm = p_perm;
    ent_d.ppn  = p_ppn;
    if (p_need_ad && cmd_q.ad_allow) begin
      ent_d.perm.a = 1'b1;
      ent_d.perm.d = p_d || (cmd_q.access == AccStore);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Walk control
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d   = state_q;
    level_d   = level_q;
    table_d   = table_q;
    glob_d    = glob_q;
    kind_d    = kind_q;
    path_load = 1'b0;
    kind_load = 1'b0;
    case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StCache;
        end
      end
      StCache: begin
        path_load = 1'b1;
        state_d   = StCheck;
        if (wc_hit_i) begin
          level_d = wc_level0_i ? 2'd0 : 2'd1;
          table_d = wc_ppn_i;
          glob_d  = wc_global_i;
        end else begin
          level_d = 2'd2;
          table_d = cmd_q.root;
          glob_d  = 1'b0;
        end
      end
      StCheck: begin
        if (stale_q) begin
          kind_d    = FillRetry;
          kind_load = 1'b1;
          state_d   = StDone;
        end else if (!pte_addr_ok) begin
          kind_d    = FillAccessFault;
          kind_load = 1'b1;
          state_d   = StDone;
        end else begin
          state_d = StRead;
        end
      end
      StRead: begin
        if (dca_ready_i) begin
          state_d = StWait;
        end
      end
      StWait: begin
        if (dca_rsp_valid_i) begin
          state_d = StEval;
        end
      end
      StEval: begin
        kind_load = 1'b1;
        kind_d    = FillEntry;
        if (stale_q) begin
          kind_d  = FillRetry;
          state_d = StDone;
        end else if (pte_err_q) begin
          kind_d  = FillAccessFault;
          state_d = StDone;
        end else if (p_invalid || (!p_leaf && (level_q == 2'd0)) || (p_leaf && p_misaligned)) begin
          kind_d  = FillPageFault;
          state_d = StDone;
        end else if (!p_leaf) begin
          path_load = 1'b1;
          level_d   = level_q - 2'd1;
          table_d   = p_ppn;
          glob_d    = glob_q || p_g;
          kind_load = 1'b0;
          state_d   = StCheck;
        end else if (p_need_ad && cmd_q.ad_allow) begin
          state_d = StCas;
        end else begin
          state_d = StL2Fill;
        end
      end
      StCas: begin
        if (dca_ready_i) begin
          state_d = StCasWait;
        end
      end
      StCasWait: begin
        if (dca_rsp_valid_i) begin
          state_d = StL2Fill;
        end
      end
      StL2Fill: begin
        // A stale walk or a failed update fills nothing
        if (stale_q || fail_q) begin
          kind_d    = FillRetry;
          kind_load = 1'b1;
          state_d   = StDone;
        end else if (l2_fill_ready_i) begin
          state_d = StDone;
        end
      end
      StDone: begin
        state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
  end

  // Walk cache: the non-leaf PTE just read (level 2 or 1), unless the walk is stale
  assign wc_lookup_o      = (state_q == StCache);
  assign wc_vpn_o         = cmd_q.vpn;
  assign wc_asid_o        = cmd_q.asid;
  assign wc_fill_o        = (state_q == StEval) && !stale_q && !pte_err_q && !p_invalid &&
      !p_leaf && (level_q != 2'd0);
  assign wc_fill_level0_o = (level_q == 2'd1);
  assign wc_fill_ppn_o    = p_ppn;
  assign wc_fill_global_o = glob_q || p_g;

  // D-cache requests: PTE read, then the CAS of the leaf
  always_comb begin
    dca_req_o        = '0;
    dca_req_o.paddr  = pte_addr;
    dca_req_o.size   = 2'd3;
    dca_req_o.op     = (state_q == StCas) ? DcaCas : DcaRead;
    dca_req_o.cmp    = pte_q;
    dca_req_o.wdata  = pte_q | 64'(1 << 6) |
        ((cmd_q.access == AccStore) ? 64'(1 << 7) : 64'd0);
  end

  assign dca_valid_o = (state_q == StRead) || (state_q == StCas);

  // Never offered in the cycle of a flush: the L2 TLB takes no fill that the flush missed
  // A fill offered in the cycle of a flush is dropped by the L2 TLB, which sees the flush one
  // cycle later while the fill is still in its pipeline (stale_i stays off this output: it
  // comes straight from the core's flush and SFENCE.VMA).
  assign l2_fill_valid_o = (state_q == StL2Fill) && !stale_q && !fail_q;
  assign l2_fill_o       = ent_q;

  assign busy_o       = (state_q != StIdle);
  assign cmd_o        = cmd_q;
  assign stale_o      = stale_q;
  assign done_o       = (state_q == StDone);
  assign done_kind_o  = (stale_q && (kind_q != FillRetry)) ? FillRetry : kind_q;
  // The walk's VPN and ASID also for a fault (the micro-TLB's fault record is tagged with them)
  always_comb begin
    done_entry_o      = ent_q;
    done_entry_o.vpn  = cmd_q.vpn;
    done_entry_o.asid = cmd_q.asid;
  end
  assign cas_busy_o = (state_q == StCas) || (state_q == StCasWait);

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      stale_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_i && (state_q == StIdle)) begin
        stale_q <= stale_i;
      end else if (stale_i && busy_o) begin
        stale_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && (state_q == StIdle)) begin
      cmd_q <= cmd_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (path_load) begin
      level_q <= level_d;
      table_q <= table_d;
      glob_q  <= glob_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == StWait) && dca_rsp_valid_i) begin
      pte_q     <= dca_rsp_i.rdata;
      pte_err_q <= dca_rsp_i.bus_err || dca_rsp_i.ecc_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StEval) begin
      fail_q <= 1'b0;
    end else if ((state_q == StCasWait) && dca_rsp_valid_i) begin
      fail_q <= dca_rsp_i.fail || dca_rsp_i.bus_err || dca_rsp_i.ecc_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (kind_load) begin
      kind_q <= kind_d;
    end
    if (state_q == StEval) begin
      ent_q <= ent_d;
    end
  end

  logic unused_pte;
  assign unused_pte = ^{pte_q[9:8], pte_uniform, pte_pmp.m_r, pte_pmp.m_w, pte_pmp.m_x,
                        pte_pmp.su_w, pte_pmp.su_x, pte_pma.exec, pte_pma.amo, pte_pma.write,
                        dca_rsp_i.client, dca_rsp_i.valid};

`ifndef SYNTHESIS
  a_dca_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dca_valid_o && !dca_ready_i) |=> (dca_valid_o && $stable(
      dca_req_o
  )))
  else $error("elm_ptw: D-cache request changed before it was accepted");

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dca_rsp_valid_i |-> ((state_q == StWait) || (state_q == StCasWait)))
  else $error("elm_ptw: D-cache response without a request");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (state_q == StIdle))
  else $error("elm_ptw: walk started while busy");

  // A fill offered and not taken stays offered, unless a flush or SFENCE.VMA of that cycle
  // makes the walk stale (the L2 TLB drops such a fill itself).
  a_l2_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (l2_fill_valid_o && !l2_fill_ready_i && !stale_i) |=> l2_fill_valid_o)
  else $error("elm_ptw: L2 TLB fill withdrawn");
`endif

endmodule
