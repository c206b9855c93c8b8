// elm_rob_bank: one bank of the reorder buffer, the entries whose index modulo the dispatch
// width equals Bank. Row r holds ROB entry r * NumBanks + Bank.
// Static fields (written once at dispatch) and the completion state (complete, exception,
// refetch, FP flags) are flops. One dispatch write port and one head read port per bank;
// every completion port can update any row of the bank in the same cycle.
// Latency: the read port is combinational (raddr_i to rdata_o); writes take effect at the
// next edge. A completion that hits the row being dispatched cannot happen (the top accepts
// completions only for allocated entries); dispatch has priority.
// Several completions of the same entry in one cycle merge: complete and refetch OR, FP flags
// OR, the exception of the lowest-numbered port wins unless the entry is already excepting.
// The tval field of rdata_o is zero: the top keeps one tval for the whole ROB.
// The bank holds no control state; its reset input serves the assertions only.
module elm_rob_bank
  import elm_isa_pkg::*;
  import elm_pkg::*;
#(
    parameter int unsigned Rows        = 24,
    parameter int unsigned NumBanks    = 4,
    parameter int unsigned Bank        = 0,
    parameter int unsigned NumComplete = 5,
    localparam int unsigned RowW  = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1
) (
    // Clock and reset (reset for the assertions only)
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Dispatch write port
    input  logic                            dis_we_i,     // write a new entry
    input  logic           [RowW-1:0]       dis_row_i,    // row of the new entry
    input  elm_uop_t                        dis_uop_i,    // dispatched uop
    // Completion ports (already checked against the allocated range by the top)
    input  logic           [NumComplete-1:0] cpl_accept_i, // completion p is for a live entry
    input  elm_complete_t  [NumComplete-1:0] complete_i,   // completion payloads
    // Head read port
    input  logic           [RowW-1:0]       rd_row_i,     // row to read
    output elm_rob_entry_t                  rd_entry_o    // entry of that row (tval zero)
);

  if (Rows < 1) begin : gen_chk_rows
    $fatal(1, "elm_rob_bank: Rows must be at least 1");
  end
  if ((NumBanks < 2) || ((NumBanks & (NumBanks - 1)) != 0)) begin : gen_chk_banks
    $fatal(1, "elm_rob_bank: NumBanks must be a power of two, at least 2");
  end
  if (Bank >= NumBanks) begin : gen_chk_bank
    $fatal(1, "elm_rob_bank: Bank out of range");
  end

  localparam logic [BankW-1:0] BankSel = BankW'(Bank);

  // Fields written once at dispatch
  typedef struct packed {
    elm_pc_t    pc;
    logic [31:0] raw;
    logic       is_rvc;
    logic [4:0] rd;
    elm_rtype_e rd_type;
    elm_preg_t  pdst;
    elm_preg_t  old_pdst;
    logic       is_load;
    logic       is_store;
    logic       is_csr;
    logic       is_br;
    elm_sys_e   sys;
    logic       serialize;
    logic       flush_after;
  } rob_static_t;

  // Completion state of one entry
  typedef struct packed {
    logic       complete;
    logic       exc_valid;
    exc_cause_e exc_cause;
    logic       refetch;
    logic [4:0] fflags;
  } rob_status_t;

  rob_static_t static_q[Rows];
  rob_status_t status_q[Rows];
  rob_static_t dis_static;
  rob_status_t dis_status;

  // ---------------------------------------------------------------------------------------
  // Dispatch: static fields and the initial completion state. Uops without a functional unit
  // and uops with a decode-time exception need no execution: complete at dispatch.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    dis_static.pc          = dis_uop_i.pc;
    dis_static.raw         = dis_uop_i.raw;
    dis_static.is_rvc      = dis_uop_i.is_rvc;
    dis_static.rd          = dis_uop_i.rd;
    dis_static.rd_type     = dis_uop_i.rd_type;
    dis_static.pdst        = dis_uop_i.pdst;
    dis_static.old_pdst    = dis_uop_i.old_pdst;
    // An LR/SC/AMO holds a load-queue and a store-queue entry: both are freed at retirement.
    dis_static.is_load     = (dis_uop_i.fu == FuLd) || (dis_uop_i.fu == FuAmo);
    dis_static.is_store    = (dis_uop_i.fu == FuSt) || (dis_uop_i.fu == FuAmo);
    dis_static.is_csr      = (dis_uop_i.fu == FuCsr);
    dis_static.is_br       = dis_uop_i.needs_ckpt;
    dis_static.sys         = dis_uop_i.sys;
    dis_static.serialize   = dis_uop_i.serialize;
    dis_static.flush_after = dis_uop_i.flush_after;
  end

  always_comb begin
    dis_status.complete  = (dis_uop_i.fu == FuNone) || dis_uop_i.exc_valid;
    dis_status.exc_valid = dis_uop_i.exc_valid;
    dis_status.exc_cause = dis_uop_i.exc_cause;
    dis_status.refetch   = 1'b0;
    dis_status.fflags    = '0;
  end

  // Only the fields kept by the ROB are used from the dispatched uop.
  logic unused_uop;
  assign unused_uop = ^dis_uop_i;

  always_ff @(posedge clk_i) begin
    if (dis_we_i) begin
      static_q[dis_row_i] <= dis_static;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Completion: per row, merge every port that addresses it
  // ---------------------------------------------------------------------------------------
  for (genvar r = 0; r < Rows; r++) begin : gen_row
    logic [NumComplete-1:0] hit;
    logic                   hit_any;
    logic                   hit_exc;
    exc_cause_e             hit_cause;
    logic                   hit_refetch;
    logic [4:0]             hit_fflags;
    rob_status_t            status_d;

    for (genvar p = 0; p < NumComplete; p++) begin : gen_hit
      assign hit[p] = cpl_accept_i[p] &&
          (complete_i[p].rob_idx[BankW-1:0] == BankSel) &&
          (complete_i[p].rob_idx[RobIdxW-1:BankW] == (RobIdxW - BankW)'(r));
    end

    // Merge of the ports that hit this row; the lowest port with an exception gives its cause.
    always_comb begin
      hit_exc     = 1'b0;
      hit_cause   = ExcInstrMisaligned;
      hit_refetch = 1'b0;
      hit_fflags  = '0;
      for (int p = NumComplete - 1; p >= 0; p--) begin
        if (hit[p]) begin
          hit_refetch = hit_refetch || complete_i[p].refetch;
          hit_fflags  = hit_fflags | complete_i[p].fflags;
          if (complete_i[p].exc_valid) begin
            hit_exc   = 1'b1;
            hit_cause = complete_i[p].exc_cause;
          end
        end
      end
    end

    assign hit_any = |hit;

    // An exception, once recorded, is never replaced or cleared by a completion.
    always_comb begin
      status_d = status_q[r];
      if (dis_we_i && (dis_row_i == RowW'(r))) begin
        status_d = dis_status;
      end else if (hit_any) begin
        status_d.complete = 1'b1;
        status_d.refetch  = status_q[r].refetch || hit_refetch;
        status_d.fflags   = status_q[r].fflags | hit_fflags;
        if (!status_q[r].exc_valid && hit_exc) begin
          status_d.exc_valid = 1'b1;
          status_d.exc_cause = hit_cause;
        end
      end
    end

    // Per-entry state is meaningful only while the entry is allocated (head..tail), so it
    // needs no reset: dispatch initializes it.
    always_ff @(posedge clk_i) begin
      if ((dis_we_i && (dis_row_i == RowW'(r))) || hit_any) begin
        status_q[r] <= status_d;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Head read port
  // ---------------------------------------------------------------------------------------
  always_comb begin
    rob_static_t rs;
    rob_status_t st;
    rs = static_q[rd_row_i];
    st = status_q[rd_row_i];
    rd_entry_o.pc          = rs.pc;
    rd_entry_o.raw         = rs.raw;
    rd_entry_o.is_rvc      = rs.is_rvc;
    rd_entry_o.rd          = rs.rd;
    rd_entry_o.rd_type     = rs.rd_type;
    rd_entry_o.pdst        = rs.pdst;
    rd_entry_o.old_pdst    = rs.old_pdst;
    rd_entry_o.is_load     = rs.is_load;
    rd_entry_o.is_store    = rs.is_store;
    rd_entry_o.is_csr      = rs.is_csr;
    rd_entry_o.is_br       = rs.is_br;
    rd_entry_o.sys         = rs.sys;
    rd_entry_o.serialize   = rs.serialize;
    rd_entry_o.flush_after = rs.flush_after;
    rd_entry_o.complete    = st.complete;
    rd_entry_o.exc_valid   = st.exc_valid;
    rd_entry_o.exc_cause   = st.exc_cause;
    rd_entry_o.tval        = '0;
    rd_entry_o.refetch     = st.refetch;
    rd_entry_o.fflags      = st.fflags;
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  if ((1 << RowW) != Rows) begin : gen_sva_rows
    a_dis_row_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dis_we_i |-> (32'(dis_row_i) < Rows))
    else $error("elm_rob_bank: dispatch row out of range");
  end

  for (genvar p = 0; p < NumComplete; p++) begin : gen_sva_cpl
    // An accepted completion of this bank addresses an existing row.
    a_cpl_row_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (cpl_accept_i[p] && (complete_i[p].rob_idx[BankW-1:0] == BankSel)) |->
        (32'(complete_i[p].rob_idx[RobIdxW-1:BankW]) < Rows))
    else $error("elm_rob_bank: completion row out of range");
  end

  for (genvar r = 0; r < Rows; r++) begin : gen_sva_row
    logic       sva_exc;
    exc_cause_e sva_cause;
    logic       sva_dis_row;

    assign sva_exc     = status_q[r].exc_valid;
    assign sva_cause   = status_q[r].exc_cause;
    assign sva_dis_row = dis_we_i && (dis_row_i == RowW'(r));

    // Completions are accepted only for allocated entries, never for the row being written.
    a_no_cpl_on_dispatch :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sva_dis_row |-> !gen_row[r].hit_any)
    else $error("elm_rob_bank: completion of the row being dispatched");

    // A recorded exception stays until the row is written again (checked against a copy of
    // the previous cycle).
    logic       sva_hold_q;
    exc_cause_e sva_cause_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sva_hold_q <= 1'b0;
      end else begin
        sva_hold_q <= sva_exc && !sva_dis_row;
      end
    end

    always_ff @(posedge clk_i) begin
      sva_cause_q <= sva_cause;
    end

    a_exc_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sva_hold_q |-> sva_exc)
    else $error("elm_rob_bank: recorded exception cleared by a completion");

    a_exc_cause_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sva_hold_q |-> (sva_cause == sva_cause_q))
    else $error("elm_rob_bank: recorded exception changed by a completion");
  end
`endif

endmodule
