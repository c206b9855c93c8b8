// elm_lsu_pkg: types and helper functions shared by the modules of the load-store unit.
// Holds the load-queue and store-queue entry formats, the address-pipe stage payloads, the
// update records that the address pipes send to the queues, and small combinational helpers
// (byte masks, row alignment, branch-mask update, circular-queue range checks).
package elm_lsu_pkg;

  import elm_isa_pkg::*;
  import elm_pkg::*;

  localparam int unsigned PaddrHiW = PaddrW - PageOffW;  // physical page number bits
  localparam int unsigned RowOffW = 4;  // byte offset in a 16-byte row
  localparam int unsigned RowIdxW = PageOffW - RowOffW;  // row within the page
  localparam int unsigned MshrIdW = 3;
  localparam int unsigned SsitIdxW = 10;  // store-set table index (widest configuration)

  typedef logic [RowBytes-1:0] lsu_mask_t;  // byte enables within the 16-byte row
  typedef logic [RowBytes*8-1:0] lsu_row_t;

  // Load-queue entry state.
  typedef enum logic [3:0] {
    LqIdle      = 4'd0,   // allocated, not yet through M2 (issue queue owns it)
    LqInPipe    = 4'd1,   // picked for a replay or write-back slot, in an address pipe
    LqReplay    = 4'd2,   // wants a replay through its address pipe
    LqMissWait  = 4'd3,   // waits for the refill beat of its bank from MSHR mshr_id
    LqWaitData  = 4'd4,   // forwarding store wait_stq has its address but no data yet
    LqWaitDrain = 4'd5,   // bytes from two stores or an aliased store: wait until wait_stq drains
    LqDevWait   = 4'd6,   // device load, waits to be the ROB head with the store buffer empty
    LqDevPend   = 4'd7,   // device request sent, waits for the response
    LqResult    = 4'd8,   // data or exception held, wants a write-back slot
    LqDone      = 4'd9,   // completed, waits for retirement
    LqWbPipe    = 4'd10,  // picked for its write-back slot, in an address pipe
    LqAmoWait   = 4'd11,  // LR/SC/AMO translated: waits for the ROB head, the drained store
                          // buffer and its store data
    LqAmoPend   = 4'd12,  // LR/SC/AMO sent to the D-cache atomic port, waits for the response
    LqWaitAddr  = 4'd13,  // predicted dependent on store wait_stq: waits for its address
    LqWaitHead  = 4'd14   // page needs A (D) set, done only at the ROB head: waits to be the
                          // load-queue head, or replays once an instruction retires
  } lsu_lq_state_e;

  typedef struct packed {
    lsu_lq_state_e       state;
    elm_ldq_idx_t        ldq_idx;     // own index with wrap bit (for the D-cache)
    elm_rob_idx_t        rob_idx;
    elm_br_mask_t        br_mask;
    elm_stq_idx_t        stq_idx;     // store-queue tail at dispatch: older stores are before it
    logic [1:0]          size;        // log2 bytes
    logic                is_unsigned;
    elm_rtype_e          rd_type;
    elm_preg_t           pdst;
    logic                amo;         // LR, SC or AMO (its store-queue entry holds rs2)
    logic [4:0]          amo_op;      // AMO funct5
    logic [SsitIdxW-1:0] ssit;        // store-set table index of the load's PC
    logic                pred;        // predicted dependent on store pred_stq
    elm_stq_idx_t        pred_stq;
    logic                viol;        // marked by an older store's address check
    logic [SsitIdxW-1:0] viol_ssit;   // store-set table index of that store's PC
    logic                addr_known;  // vaddr, paddr_hi, mask (and split, mask2) are valid
    logic [XLEN-1:0]     vaddr;
    logic [PaddrHiW-1:0] paddr_hi;
    lsu_mask_t           mask;        // bytes in the first row
    logic                split;       // the access crosses into the next row (two passes)
    logic                second;      // first row done: the next pass reads the second row
    logic [PaddrHiW-1:0] paddr_hi2;   // page of the second row (valid with exec2)
    lsu_mask_t           mask2;       // bytes in the second row
    logic                exec;        // first-row data taken speculatively: ordering checks
    logic                exec2;       // second-row data taken speculatively: ordering checks
    logic                fwd;         // some bytes came from the store queue
    logic [MshrIdW-1:0]  mshr_id;
    elm_stq_idx_t        wait_stq;
    logic [XLEN-1:0]     data;        // LqResult: the doubleword holding the loaded bytes
    logic                exc_valid;
    exc_cause_e          exc_cause;
    logic                refetch;     // ordering violation or snoop: refetch at the ROB head
    logic                refetch_sent;
  } lsu_lq_entry_t;

  typedef struct packed {
    elm_rob_idx_t        rob_idx;
    elm_br_mask_t        br_mask;
    logic [1:0]          size;
    logic                addr_valid;  // translated address written (or a fault recorded)
    logic                addr_replay; // DTLB miss: wants a replay through its address pipe
    logic                in_pipe;     // picked for a replay
    logic [XLEN-1:0]     vaddr;
    logic [PaddrHiW-1:0] paddr_hi;
    lsu_mask_t           mask;        // bytes in the first row
    logic                split;       // the store crosses into the next row
    logic                second;      // crosses a page: the replay translates the second page
    logic [PaddrHiW-1:0] paddr_hi2;   // page of the second row
    lsu_mask_t           mask2;       // bytes in the second row
    logic                drain_lo;    // first row of a crossing store written to the D-cache
    logic                device;
    logic                exc_valid;
    logic                exc_second;  // the fault is on the second page (tval: its address)
    exc_cause_e          exc_cause;
    logic                amo;         // entry of an LR/SC/AMO: data only, performed at the head
    logic [SsitIdxW-1:0] ssit;        // store-set table index of the store's PC
    logic                data_valid;
    logic [XLEN-1:0]     data;        // register form (byte 0 is the lowest address)
    logic                completed;
    logic                dev_sent;    // device store sent to the bus
    logic                dev_done;    // device store response received
  } lsu_sq_entry_t;

  // Kind of operation in an address pipe.
  typedef enum logic [1:0] {
    PkLoad   = 2'd0,  // load, from issue or replay
    PkStore  = 2'd1,  // store address, from issue or replay
    PkResult = 2'd2,  // write-back of data or an exception held in the load queue
    PkAmo    = 2'd3   // LR/SC/AMO address: translation and checks only
  } lsu_pipe_kind_e;

  typedef struct packed {
    logic              valid;
    lsu_pipe_kind_e    kind;
    elm_rob_idx_t      rob_idx;
    elm_br_mask_t      br_mask;
    elm_ldq_idx_t      ldq_idx;
    elm_stq_idx_t      stq_idx;     // store: own index; load: store-queue tail at dispatch
    logic [1:0]        size;
    logic              is_unsigned;
    elm_rtype_e        rd_type;
    elm_preg_t         pdst;
    logic [4:0]        amo_op;      // PkAmo: AMO funct5
    logic [XLEN-1:0]   vaddr;       // first byte of the access
    logic [XLEN-1:0]   avaddr;      // address of this pass: vaddr, or the second row's base
    lsu_mask_t         mask;        // bytes in the first row
    lsu_mask_t         mask2;       // bytes in the second row (cross)
    logic              split;       // access crosses a 16-byte row: two row accesses
    logic              second;      // this pass accesses the second row
    logic [PaddrHiW-1:0] paddr_hi1; // store second pass: page of the first row
    logic              woke;        // a speculative wakeup was sent in M0
    logic              pc_valid;    // pc_lo holds the PC (issue; not a replay)
    logic [LdPcW-1:0]  pc_lo;       // PC bits [LdPcW:1] for the D-cache prefetcher
    logic [XLEN-1:0]   data;        // PkResult
    logic              exc_valid;   // PkResult
    exc_cause_e        exc_cause;   // PkResult
  } lsu_pipe_t;

  // Forwarding candidate found in M1 (partial address compare on bits [11:0]).
  typedef struct packed {
    logic              valid;       // some older store overlaps on bits [11:0]
    logic [StqIdxW-1:0] idx;        // the youngest of them
    logic              half2;       // the youngest overlaps with its second row
    logic              others_any;  // another older store overlaps too
    logic              others_only; // another store covers bytes the youngest does not
  } lsu_fwd_t;

  // Load result of M2, written into the load queue.
  typedef struct packed {
    logic               valid;
    logic [LdqIdxW-1:0] idx;
    lsu_lq_state_e      state;
    logic               addr_known;
    logic [XLEN-1:0]    vaddr;        // first byte of the access
    logic [RowIdxW-1:0] row;          // row of this pass (snoop line compare)
    logic [PaddrHiW-1:0] paddr_hi;    // page of this pass
    lsu_mask_t          mask;
    lsu_mask_t          mask2;
    logic               split;
    logic               pass2;        // result of the second-row pass: paddr_hi2 and exec2
    logic               second;       // next pass of the entry is the second-row pass
    logic               exec;
    logic               fwd;
    logic [MshrIdW-1:0] mshr_id;
    elm_stq_idx_t       wait_stq;
    logic [XLEN-1:0]    data;
    logic               exc_valid;
    exc_cause_e         exc_cause;
    logic               refetch_sent;
    logic               state_only;   // write-back of a held result: keep the address fields
  } lsu_lq_upd_t;

  // Store address result of M2, written into the store queue (also the M1 bypass).
  typedef struct packed {
    logic                valid;
    logic [StqIdxW-1:0]  idx;
    elm_rob_idx_t        rob_idx;   // owner check of the entry, as for the store data
    logic                tlb_miss;
    logic                pass2;     // result of the second-page pass: paddr_hi2 only
    logic                page2;     // first pass of a page-crossing store: second pass wanted
    logic [XLEN-1:0]     vaddr;
    logic [PaddrHiW-1:0] paddr_hi;  // page of this pass
    lsu_mask_t           mask;
    lsu_mask_t           mask2;
    logic                split;
    logic [PaddrHiW-1:0] paddr_hi2; // page of the second row (same page unless pass2/page2)
    logic                device;
    logic                exc_valid;
    exc_cause_e          exc_cause;
  } lsu_sq_upd_t;

  // Ordering check of a store address against younger executed loads (M3); a crossing store
  // also checks its second row (row + 1, in page paddr_hi2).
  typedef struct packed {
    logic                valid;
    logic [StqIdxW-1:0]  idx;
    logic [PaddrHiW-1:0] paddr_hi;
    logic [RowIdxW-1:0]  row;
    lsu_mask_t           mask;
    logic                split;
    logic [PaddrHiW-1:0] paddr_hi2;
    lsu_mask_t           mask2;
    logic [SsitIdxW-1:0] ssit;      // store-set table index of the store's PC (training)
  } lsu_st_chk_t;

  // Slot picked for a replay or write-back, injected into M0 three cycles later.
  typedef struct packed {
    logic                valid;
    logic                is_store;
    logic [LdqIdxW-1:0]  idx;       // load- or store-queue position
  } lsu_inject_t;

  // A store-queue event broadcast to the load queue (data written, entry drained).
  typedef struct packed {
    logic               valid;
    logic [StqIdxW-1:0] idx;
  } lsu_sq_event_t;

  // Store-set prediction of a dispatched load (one cycle after dispatch).
  typedef struct packed {
    logic               valid;
    logic [LdqIdxW-1:0] ldq_pos;
    elm_stq_idx_t       stq_idx;    // the last fetched store of the load's set
  } lsu_ssp_pred_t;

  // Store-set training: a load refetched at the ROB head for an older store's address.
  typedef struct packed {
    logic                valid;
    logic [SsitIdxW-1:0] ld_ssit;
    logic [SsitIdxW-1:0] st_ssit;
  } lsu_ssp_train_t;

  // Branch resolution as the queues and pipes use it (from elm_br_update_t).
  typedef struct packed {
    logic      kill;   // mispredict: kill every uop with br_mask[ckpt]
    logic      clear;  // resolution: clear bit ckpt from every mask
    elm_ckpt_t ckpt;
  } lsu_br_t;

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  function automatic logic lsu_killed(elm_br_mask_t m, lsu_br_t b);
    return b.kill && b.clear && m[b.ckpt];  // a kill is always a resolution too
  endfunction

  // A resolved checkpoint leaves every mask (a mispredicted one kills its dependents anyway).
  function automatic elm_br_mask_t lsu_mask_clear(elm_br_mask_t m, lsu_br_t b);
    elm_br_mask_t r;
    r = m;
    if (b.clear || b.kill) begin
      r[b.ckpt] = 1'b0;
    end
    return r;
  endfunction

  // Byte enables of an access in its row; bits past the row are in the upper half.
  function automatic logic [2*RowBytes-1:0] lsu_mask_wide(logic [RowOffW-1:0] off,
                                                          logic [1:0] size);
    logic [2*RowBytes-1:0] m;
    unique case (size)
      2'd0: m = 32'h1;
      2'd1: m = 32'h3;
      2'd2: m = 32'hF;
      default: m = 32'hFF;
    endcase
    return m << off;
  endfunction

  // Access not aligned to its size.
  function automatic logic lsu_unaligned(logic [2:0] off, logic [1:0] size);
    unique case (size)
      2'd0: return 1'b0;
      2'd1: return off[0];
      2'd2: return off[1:0] != 2'b00;
      default: return off != 3'b000;
    endcase
  endfunction

  // Access crosses a doubleword boundary inside the row.
  function automatic logic lsu_dw_cross(logic [2:0] off, logic [1:0] size);
    return ({1'b0, off} + ((4'd1 << size) - 4'd1)) >= 4'd8;
  endfunction

  // Store-set table index of an instruction: PC bits above the halfword, folded once.
  function automatic logic [SsitIdxW-1:0] lsu_ssit_hash(logic [2*SsitIdxW:1] pc);
    return pc[SsitIdxW:1] ^ pc[2*SsitIdxW:SsitIdxW+1];
  endfunction

  // Base address of the row after the one of addr (second pass of a crossing access).
  function automatic logic [XLEN-1:0] lsu_next_row(logic [XLEN-1:RowOffW] row_addr);
    return {row_addr + (XLEN - RowOffW)'(1), {RowOffW{1'b0}}};
  endfunction

  // Two rows overlap: same page, same row, a common byte.
  function automatic logic lsu_row_overlap(logic [PaddrHiW-1:0] pa, logic [RowIdxW-1:0] ra,
                                           lsu_mask_t ma, logic [PaddrHiW-1:0] pb,
                                           logic [RowIdxW-1:0] rb, lsu_mask_t mb);
    return (pa == pb) && (ra == rb) && ((ma & mb) != '0);
  endfunction

  // Position a register-form store value at byte offset off of a row pair; half2 gives the
  // bytes that fall into the second row.
  function automatic lsu_row_t lsu_row_place2(logic [XLEN-1:0] data, logic [RowOffW-1:0] off,
                                              logic half2);
    logic [2*RowBytes*8-1:0] w;
    w = {{(2 * RowBytes * 8 - XLEN) {1'b0}}, data} << {off, 3'b000};
    return half2 ? w[2*RowBytes*8-1:RowBytes*8] : w[RowBytes*8-1:0];
  endfunction

  // Sign- or zero-extend the loaded bytes (byte 0 first); FP single is NaN-boxed.
  function automatic logic [XLEN-1:0] lsu_load_extend(logic [XLEN-1:0] sh, logic [1:0] size,
                                                      logic is_unsigned, logic fp);
    logic [XLEN-1:0] r;
    unique case (size)
      2'd0: r = {{56{!is_unsigned && sh[7]}}, sh[7:0]};
      2'd1: r = {{48{!is_unsigned && sh[15]}}, sh[15:0]};
      2'd2: r = fp ? {32'hFFFF_FFFF, sh[31:0]} : {{32{!is_unsigned && sh[31]}}, sh[31:0]};
      default: r = sh[63:0];
    endcase
    return r;
  endfunction

  // Position a register-form store value in the row at byte offset off.
  function automatic lsu_row_t lsu_row_place(logic [XLEN-1:0] data, logic [RowOffW-1:0] off);
    return {{(RowBytes * 8 - XLEN) {1'b0}}, data} << {off, 3'b000};
  endfunction

  // Queue entries in circular order: the load and store queues are allocated in program order,
  // so the order of their positions from the head is the ROB-age order of their entries.
  localparam int unsigned LsuQMax = (MaxLdqEntries > MaxStqEntries) ? MaxLdqEntries : MaxStqEntries;
  localparam int unsigned LsuQPosW = (LdqIdxW > StqIdxW) ? LdqIdxW : StqIdxW;
  typedef logic [LsuQMax-1:0] lsu_qvec_t;

  // For each position i: some position j in [head, i) of the circular queue has req[j], that
  // is, an older entry requests. Positions at or above the queue size must have no request.
  // Each bit is one wide OR (prefix of the request vector), not a chain.
  function automatic lsu_qvec_t lsu_older_req(lsu_qvec_t req, logic [LsuQPosW-1:0] head);
    lsu_qvec_t from_head;
    lsu_qvec_t older;
    logic any_from_head;
    for (int unsigned j = 0; j < LsuQMax; j++) begin
      from_head[j] = req[j] && (LsuQPosW'(j) >= head);
    end
    any_from_head = from_head != '0;
    for (int unsigned i = 0; i < LsuQMax; i++) begin
      lsu_qvec_t below;
      below = (lsu_qvec_t'(1) << i) - lsu_qvec_t'(1);
      if (LsuQPosW'(i) >= head) begin
        older[i] = (from_head & below) != '0;
      end else begin
        older[i] = any_from_head || ((req & below) != '0);
      end
    end
    return older;
  endfunction

endpackage
