// elm_icache_miss: I-cache miss slots (Cfg.IcacheMisses line buffers), next-line prefetch and
// the refill request port to the bus interface unit.
// Allocation: alloc_i from F2 takes a free slot for a demand miss (state Req); when a second
// slot is free, no prefetch is active and the next line is in the same 4 KB page, that slot
// takes the next line as a prefetch (state PfProbe: the top reads the tags of its set when the
// array port is free, PfWait: the result comes two cycles later; present drops the prefetch).
// Refill: one BIU request register (BiuRdLine, critical row first, tag = slot index), loaded
// from the lowest slot in Req when empty; beats are written into the slot's line buffer by row.
// Lookup: lk_line_i (physical line) and lk_row_i match an allocated slot without no_fill and,
// when the row and the next row have arrived (parcel 7 predecode needs the next row), give the
// row's data, predecode and bus error for a forwarded response; lk_pend_o flags a no_fill slot
// of the line (F2 replays, never allocates a second slot). Combinational from flops.
// Fill: after the last beat a slot without error or no_fill waits one cycle in FillWait with
// fill_req_o high; the top writes the line then (never refused). Every slot then spends one
// cycle in Drain, still matching, so a request whose array read came before the write finds it.
// no_fill: set by a snoop invalidation of the slot's line or by FENCE.I; the slot no longer
// answers lookups (its data may predate the store the fence or snoop orders) nor fills.
// SVA: BIU request held and stable until accepted, responses only for waiting slots.
module elm_icache_miss
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg   = ElmCfgApplication,
    parameter int unsigned VIdxW = 1,  // set index bits above the page offset
    localparam int unsigned IdxW = PageOffW - LineOffW + VIdxW,
    localparam int unsigned NumSlots = Cfg.IcacheMisses,
    localparam int unsigned SlotW = (NumSlots > 1) ? $clog2(NumSlots) : 1,
    localparam int unsigned PdcW = $bits(elm_pdc_t)
) (
    // Clock and reset
    input  logic                                clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Demand allocation from F2
    input  logic                                alloc_i,
    input  logic [PaddrW-1:LineOffW]            alloc_line_i,
    input  logic [IdxW-1:0]                     alloc_idx_i,
    input  logic [1:0]                          alloc_row_i,     // critical row
    input  logic                                alloc_priv_i,    // AxPROT[0]
    output logic                                alloc_ok_o,      // a slot is free
    // Lookup from F2
    input  logic [PaddrW-1:LineOffW]            lk_line_i,
    input  logic [1:0]                          lk_row_i,
    output logic                                lk_match_o,      // an allocated slot has the line
    output logic                                lk_ready_o,      // the row can be forwarded
    output logic [FetchBytes*8-1:0]             lk_data_o,
    output elm_pdc_t [FetchParcels-1:0]         lk_pdc_o,
    output logic                                lk_err_o,        // bus error on the row
    output logic                                lk_pend_o,       // a no_fill slot has the line
    // Prefetch tag probe (array port granted by the top)
    output logic                                pf_probe_req_o,
    output logic [IdxW-1:0]                     pf_probe_idx_o,
    output logic [PaddrW-1:PageOffW]            pf_probe_ppn_o,
    input  logic                                pf_probe_gnt_i,
    input  logic                                pf_probe_done_i, // result of the probe
    input  logic                                pf_probe_present_i,
    // Line fill (always taken in the cycle it is requested)
    output logic                                fill_req_o,
    output logic [IdxW-1:0]                     fill_idx_o,
    output logic [PaddrW-1:PageOffW]            fill_ppn_o,
    output logic [LineBytes*8-1:0]              fill_data_o,
    output elm_pdc_t [4*FetchParcels-1:0]       fill_pdc_o,
    // Coherence: snoop invalidation and FENCE.I stop pending fills
    input  logic                                snp_mark_i,
    input  logic [PaddrW-1:LineOffW]            snp_line_i,
    input  logic                                fence_i,
    // Bus interface unit
    output logic                                biu_req_valid_o,
    output elm_biu_req_t                        biu_req_o,
    input  logic                                biu_req_ready_i,
    input  elm_biu_rsp_t                        biu_rsp_i
);

  localparam int unsigned LineParcels = 4 * FetchParcels;
  localparam logic [PageOffW-LineOffW-1:0] LastLineInPage = '1;

  if (NumSlots < 1 || NumSlots > 16) begin : gen_chk_slots
    $fatal(1, "elm_icache_miss: Cfg.IcacheMisses must be 1 to 16");
  end

  typedef enum logic [2:0] {
    SlotFree     = 3'd0,
    SlotPfProbe  = 3'd1,  // prefetch: waiting for the tag probe
    SlotPfWait   = 3'd2,  // prefetch: probe in flight
    SlotReq      = 3'd3,  // waiting for the BIU request register
    SlotWait     = 3'd4,  // beats arriving
    SlotFillWait = 3'd5,  // line complete, written this cycle
    SlotDrain    = 3'd6   // one more cycle of matching after the write
  } slot_state_e;

  slot_state_e [NumSlots-1:0]                     st_q;
  slot_state_e [NumSlots-1:0]                     st_d;
  logic        [NumSlots-1:0][PaddrW-1:LineOffW]  line_q;
  logic        [NumSlots-1:0][IdxW-1:0]           idx_q;
  logic        [NumSlots-1:0][1:0]                crit_q;
  logic        [NumSlots-1:0]                     priv_q;
  logic        [NumSlots-1:0]                     pf_q;
  logic        [NumSlots-1:0]                     no_fill_q;
  logic        [NumSlots-1:0]                     no_fill_d;
  logic        [NumSlots-1:0][3:0]                row_vld_q;
  logic        [NumSlots-1:0][3:0]                row_vld_d;
  logic        [NumSlots-1:0][3:0]                row_err_q;
  logic        [NumSlots-1:0][3:0]                row_err_d;
  logic        [NumSlots-1:0][LineBytes*8-1:0]    data_q;

  // ---------------------------------------------------------------------------------------------
  // Slot selection
  // ---------------------------------------------------------------------------------------------
  logic [NumSlots-1:0] free_vec;
  logic [NumSlots-1:0] pf_vec;
  logic [NumSlots-1:0] req_vec;
  logic [NumSlots-1:0] fillw_vec;
  logic [SlotW-1:0]    dem_slot;
  logic [SlotW-1:0]    pf_slot;
  logic                dem_found;
  logic                pf_found;
  logic                pf_alloc;
  logic [SlotW-1:0]    req_slot;
  logic [SlotW-1:0]    fill_slot;
  logic [SlotW-1:0]    probe_slot;
  logic [SlotW-1:0]    wait_slot;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      free_vec[s]  = (st_q[s] == SlotFree);
      pf_vec[s]    = pf_q[s] && (st_q[s] != SlotFree);
      req_vec[s]   = (st_q[s] == SlotReq);
      fillw_vec[s] = (st_q[s] == SlotFillWait);
    end
  end

  // Lowest free slot for the demand miss, the next free one for the prefetch
  always_comb begin
    dem_slot  = '0;
    dem_found = 1'b0;
    pf_slot   = '0;
    pf_found  = 1'b0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (free_vec[s] && dem_found && !pf_found) begin
        pf_slot  = SlotW'(s);
        pf_found = 1'b1;
      end
      if (free_vec[s] && !dem_found) begin
        dem_slot  = SlotW'(s);
        dem_found = 1'b1;
      end
    end
  end

  // First slot in a state (priority encoders)
  function automatic logic [SlotW-1:0] first_of(logic [NumSlots-1:0] vec);
    logic [SlotW-1:0] idx;
    idx = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (vec[s]) begin
        idx = SlotW'(s);
      end
    end
    return idx;
  endfunction

  logic [NumSlots-1:0] probe_vec;
  logic [NumSlots-1:0] pfwait_vec;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      probe_vec[s]  = (st_q[s] == SlotPfProbe);
      pfwait_vec[s] = (st_q[s] == SlotPfWait);
    end
  end

  assign req_slot   = first_of(req_vec);
  assign fill_slot  = first_of(fillw_vec);
  assign probe_slot = first_of(probe_vec);
  assign wait_slot  = first_of(pfwait_vec);

  // The next line must not be in a slot already (more than two slots)
  logic pf_dup;

  always_comb begin
    pf_dup = 1'b0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      pf_dup = pf_dup || ((st_q[s] != SlotFree) && (line_q[s] == alloc_line_i + 1'b1));
    end
  end

  assign alloc_ok_o = dem_found;
  assign pf_alloc   = alloc_i && dem_found && pf_found && (pf_vec == '0) && !pf_dup &&
      (alloc_line_i[PageOffW-1:LineOffW] != LastLineInPage);

  // ---------------------------------------------------------------------------------------------
  // BIU request register: loaded from the lowest slot in Req while empty
  // ---------------------------------------------------------------------------------------------
  logic         biu_valid_q;
  elm_biu_req_t biu_req_q;
  logic         biu_load;

  assign biu_load = !biu_valid_q && (req_vec != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      biu_valid_q <= 1'b0;
    end else if (biu_load) begin
      biu_valid_q <= 1'b1;
    end else if (biu_req_ready_i) begin
      biu_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (biu_load) begin
      biu_req_q       <= '0;
      biu_req_q.op    <= BiuRdLine;
      biu_req_q.addr  <= {line_q[req_slot], crit_q[req_slot], 4'b0};
      biu_req_q.size  <= 3'd4;
      biu_req_q.tag   <= 4'(req_slot);
      biu_req_q.instr <= 1'b1;
      biu_req_q.priv  <= priv_q[req_slot];
    end
  end

  assign biu_req_valid_o = biu_valid_q;
  assign biu_req_o       = biu_req_q;

  // ---------------------------------------------------------------------------------------------
  // Slot state machines
  // ---------------------------------------------------------------------------------------------
  logic [SlotW-1:0] rsp_slot;

  assign rsp_slot = biu_rsp_i.tag[SlotW-1:0];

  always_comb begin
    st_d      = st_q;
    no_fill_d = no_fill_q;
    row_vld_d = row_vld_q;
    row_err_d = row_err_q;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      // Beats into the line buffer
      if (biu_rsp_i.valid && (rsp_slot == SlotW'(s))) begin
        row_vld_d[s][biu_rsp_i.beat] = 1'b1;
        row_err_d[s][biu_rsp_i.beat] = (biu_rsp_i.err != BusOkay);
      end
      case (st_q[s])
        SlotPfProbe: begin
          if (pf_probe_gnt_i && (probe_slot == SlotW'(s))) begin
            st_d[s] = SlotPfWait;
          end
        end
        SlotPfWait: begin
          if (pf_probe_done_i && (wait_slot == SlotW'(s))) begin
            st_d[s] = pf_probe_present_i ? SlotFree : SlotReq;
          end
        end
        SlotReq: begin
          if (biu_load && (req_slot == SlotW'(s))) begin
            st_d[s] = SlotWait;
          end
        end
        SlotWait: begin
          if (biu_rsp_i.valid && (rsp_slot == SlotW'(s)) && biu_rsp_i.last) begin
            st_d[s] = (no_fill_q[s] || (row_err_d[s] != '0)) ? SlotDrain : SlotFillWait;
          end
        end
        SlotFillWait: begin
          // The lowest waiting slot is written this cycle; a no_fill slot is dropped.
          if ((fill_slot == SlotW'(s)) || no_fill_q[s]) begin
            st_d[s] = SlotDrain;
          end
        end
        SlotDrain: st_d[s] = SlotFree;
        default: ;
      endcase
      // Coherence: the line must not enter the cache
      if (fence_i || (snp_mark_i && (snp_line_i == line_q[s]))) begin
        no_fill_d[s] = 1'b1;
      end
    end
    // Allocation (only free slots)
    if (alloc_i && dem_found) begin
      st_d[dem_slot]      = SlotReq;
      no_fill_d[dem_slot] = 1'b0;
      row_vld_d[dem_slot] = '0;
      row_err_d[dem_slot] = '0;
    end
    if (pf_alloc) begin
      st_d[pf_slot]      = SlotPfProbe;
      no_fill_d[pf_slot] = 1'b0;
      row_vld_d[pf_slot] = '0;
      row_err_d[pf_slot] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q      <= {NumSlots{SlotFree}};
      no_fill_q <= '0;
      row_vld_q <= '0;
      row_err_q <= '0;
      pf_q      <= '0;
    end else begin
      st_q      <= st_d;
      no_fill_q <= no_fill_d;
      row_vld_q <= row_vld_d;
      row_err_q <= row_err_d;
      if (alloc_i && dem_found) begin
        pf_q[dem_slot] <= 1'b0;
      end
      if (pf_alloc) begin
        pf_q[pf_slot] <= 1'b1;
      end
    end
  end

  // Slot payload: address at allocation, data per beat
  always_ff @(posedge clk_i) begin
    if (alloc_i && dem_found) begin
      line_q[dem_slot] <= alloc_line_i;
      idx_q[dem_slot]  <= alloc_idx_i;
      crit_q[dem_slot] <= alloc_row_i;
      priv_q[dem_slot] <= alloc_priv_i;
    end
    if (pf_alloc) begin
      line_q[pf_slot] <= alloc_line_i + 1'b1;
      idx_q[pf_slot]  <= alloc_idx_i + 1'b1;  // same page: no carry out of the page bits
      crit_q[pf_slot] <= 2'd0;
      priv_q[pf_slot] <= alloc_priv_i;
    end
    if (biu_rsp_i.valid) begin
      data_q[rsp_slot][biu_rsp_i.beat*AxiDataW+:AxiDataW] <= biu_rsp_i.data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Predecode of the line buffers (the same function as at refill, so that a forwarded packet
  // and a later hit carry the same predecode)
  // ---------------------------------------------------------------------------------------------
  function automatic elm_pdc_t pdc_parcel(logic [15:0] cur, logic [15:0] nxt, logic last);
    elm_pdc_t p;
    p = elm_predecode({nxt, cur});
    // The upper half of a 32-bit instruction in the last parcel is in the next line
    if (last && p.is32) begin
      p.cf = CfNone;
    end
    return p;
  endfunction

  elm_pdc_t [NumSlots-1:0][LineParcels-1:0] slot_pdc;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      for (int unsigned i = 0; i < LineParcels; i++) begin
        slot_pdc[s][i] = pdc_parcel(
          data_q[s][16*i+:16],
          (i < LineParcels - 1) ? data_q[s][16*(i+1)+:16] : 16'h0,
          (i == LineParcels - 1)
        );
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lookup for F2
  // ---------------------------------------------------------------------------------------------
  logic [NumSlots-1:0] lk_any;  // allocated slots with the line
  logic [NumSlots-1:0] lk_hit;  // the same without no_fill: may answer the request
  logic [SlotW-1:0]    lk_slot;
  logic [1:0]          lk_next;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      lk_any[s] = (st_q[s] != SlotFree) && (line_q[s] == lk_line_i);
      lk_hit[s] = lk_any[s] && !no_fill_q[s];
    end
  end

  assign lk_slot    = first_of(lk_hit);
  assign lk_next    = lk_row_i + 1'b1;
  assign lk_match_o = |lk_hit;
  assign lk_pend_o  = |(lk_any & no_fill_q);
  assign lk_ready_o = lk_match_o && row_vld_q[lk_slot][lk_row_i] &&
      ((lk_row_i == 2'd3) || row_vld_q[lk_slot][lk_next]);
  assign lk_data_o  = data_q[lk_slot][lk_row_i*AxiDataW+:AxiDataW];
  assign lk_err_o   = row_err_q[lk_slot][lk_row_i];

  always_comb begin
    for (int unsigned i = 0; i < FetchParcels; i++) begin
      lk_pdc_o[i] = slot_pdc[lk_slot][lk_row_i*FetchParcels+i];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Prefetch probe and fill outputs
  // ---------------------------------------------------------------------------------------------
  assign pf_probe_req_o = (probe_vec != '0);
  assign pf_probe_idx_o = idx_q[probe_slot];
  assign pf_probe_ppn_o = line_q[probe_slot][PaddrW-1:PageOffW];

  assign fill_req_o  = (fillw_vec != '0) && !no_fill_q[fill_slot];
  assign fill_idx_o  = idx_q[fill_slot];
  assign fill_ppn_o  = line_q[fill_slot][PaddrW-1:PageOffW];
  assign fill_data_o = data_q[fill_slot];
  assign fill_pdc_o  = slot_pdc[fill_slot];

  // PdcW is used by the top for the row format only.
  if (PdcW != 4) begin : gen_chk_pdc
    $fatal(1, "elm_icache_miss: the row format assumes a 4-bit predecode per parcel");
  end

`ifndef SYNTHESIS
  a_biu_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_req_valid_o && !biu_req_ready_i |=> biu_req_valid_o && $stable(
      biu_req_o
  ))
  else $error("elm_icache_miss: BIU request dropped or changed before accepted");

  a_rsp_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_rsp_i.valid |-> (biu_rsp_i.tag < 4'(NumSlots)) && (st_q[rsp_slot] == SlotWait))
  else $error("elm_icache_miss: refill beat for a slot that is not waiting");

  a_one_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lk_any))
  else $error("elm_icache_miss: two slots hold the same line");

  a_one_prefetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pf_vec))
  else $error("elm_icache_miss: more than one prefetch slot");

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> (lk_any == '0) ||
      (lk_line_i != alloc_line_i))
  else $error("elm_icache_miss: allocation of a line already in a slot");
`endif

endmodule
