// elm_pmp_csrs: physical memory protection CSRs: pmpcfg0/2/.../14 and pmpaddr0-63 of RV64, of
// which the first Regions entries are implemented (storage only; the address checks belong to
// the MMU, which gets every entry on pmp_o). Unimplemented entries read zero, ignore writes
// and are zero on pmp_o; the odd pmpcfg addresses do not exist in RV64 (no hit).
// Grain 2^(G+2) bytes: with G >= 1, A = NA4 is not selectable (a write of NA4 gives NAPOT);
// with G >= 2, pmpaddr bits G-2:0 read as ones under NAPOT, bits G-1:0 read zero under OFF
// and TOR (the stored bits are kept, as the privileged specification asks). pmp_o carries
// the values as read. WARL: pmpcfg bits 6:5 read zero; W without R is not kept (W clears).
// Lock: an entry with L set ignores writes to its pmpcfg byte and its pmpaddr; pmpaddr i also
// ignores writes when entry i + 1 is locked with A = TOR. Locks clear only at reset.
// Latency: rdata_o and pmp_o are combinational from the registers; writes take effect at the
// next edge.
module elm_pmp_csrs
  import elm_isa_pkg::*;
  import elm_pkg::*;
#(
    parameter int unsigned Regions = 16,
    parameter int unsigned G       = 10  // grain 2^(G+2) bytes
) (
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // CSR read port
    input  logic [CsrAddrW-1:0] raddr_i,
    output logic                hit_o,     // raddr_i is a PMP CSR
    output logic [63:0]         rdata_o,
    // CSR write port (already checked for legality)
    input  logic                we_i,
    input  logic [CsrAddrW-1:0] waddr_i,
    input  logic [63:0]         wdata_i,
    // Entries for the address checks
    output elm_pmp_state_t      pmp_o
);

  if (Regions > 64) begin : gen_chk_regions
    $fatal(1, "elm_pmp_csrs: at most 64 regions");
  end
  if (Regions > MaxPmpRegions) begin : gen_chk_state
    $fatal(1, "elm_pmp_csrs: more regions than elm_pmp_state_t holds");
  end
  if ((G < 1) || (G > 20)) begin : gen_chk_grain
    $fatal(1, "elm_pmp_csrs: grain G must be 1 to 20");
  end

  localparam int unsigned AddrW = PaddrW - 2;
  localparam int unsigned NumRegs = (Regions > 0) ? Regions : 1;
  localparam logic [1:0] ATor = 2'd1;
  localparam logic [1:0] ANa4 = 2'd2;
  localparam logic [1:0] ANapot = 2'd3;
  // Low pmpaddr bits forced by the grain: ones under NAPOT (G - 1 bits), zero otherwise (G)
  localparam logic [AddrW-1:0] NapotOnes = AddrW'((64'd1 << (G - 1)) - 1);
  localparam logic [AddrW-1:0] GrainMask = AddrW'((64'd1 << G) - 1);

  typedef struct packed {
    logic       l;
    logic [1:0] a;
    logic       x;
    logic       w;
    logic       r;
  } pmp_cfg_t;

  pmp_cfg_t               cfg_q [NumRegs];
  logic     [AddrW-1:0]   addr_q[NumRegs];

  // pmpcfg registers are at pmpcfg0 + 2n (entries 8n to 8n + 7), bits 3:1 of the address
  // give n; pmpaddr i is at pmpaddr0 + i.
  localparam logic [CsrAddrW-1:0] AddrCfgFirst = CsrAddrW'(CsrPmpcfg0);
  localparam logic [CsrAddrW-1:0] AddrCfgLast = CsrAddrW'(CsrPmpcfg14);
  localparam logic [CsrAddrW-1:0] AddrPmpaddrFirst = CsrAddrW'(CsrPmpaddr0);
  localparam logic [CsrAddrW-1:0] AddrPmpaddrLast = CsrAddrW'(CsrPmpaddr63);
  // Entry number of a pmpaddr address (64 entries)
  localparam int unsigned EntryW = 6;

  logic r_is_cfg;
  logic r_is_addr;
  logic w_is_cfg;
  logic w_is_addr;

  assign r_is_cfg  = (raddr_i >= AddrCfgFirst) && (raddr_i <= AddrCfgLast) && !raddr_i[0];
  assign r_is_addr = (raddr_i >= AddrPmpaddrFirst) && (raddr_i <= AddrPmpaddrLast);
  assign w_is_cfg  = (waddr_i >= AddrCfgFirst) && (waddr_i <= AddrCfgLast) && !waddr_i[0];
  assign w_is_addr = (waddr_i >= AddrPmpaddrFirst) && (waddr_i <= AddrPmpaddrLast);

  function automatic logic [7:0] cfg_byte(pmp_cfg_t c);
    return {c.l, 2'b00, c.a, c.x, c.w, c.r};
  endfunction

  // pmpaddr as read: the grain's low bits depend on the entry's mode
  function automatic logic [AddrW-1:0] addr_view(logic [1:0] mode, logic [AddrW-1:0] a);
    return (mode == ANapot) ? (a | NapotOnes) : (a & ~GrainMask);
  endfunction

  logic [AddrW-1:0] addr_rd[NumRegs];

  for (genvar i = 0; i < Regions; i++) begin : gen_view
    assign addr_rd[i] = addr_view(cfg_q[i].a, addr_q[i]);
  end

  always_comb begin
    pmp_o = '0;
    for (int i = 0; i < Regions; i++) begin
      pmp_o[i].cfg  = cfg_byte(cfg_q[i]);
      pmp_o[i].addr = addr_rd[i];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------------------
  always_comb begin
    logic [EntryW-1:0] idx;
    hit_o   = r_is_cfg || r_is_addr;
    rdata_o = '0;
    idx     = EntryW'(raddr_i - AddrPmpaddrFirst);
    for (int i = 0; i < Regions; i++) begin
      if (r_is_cfg && (raddr_i[3:1] == 3'(i / 8))) begin
        rdata_o[8*(i%8)+:8] = cfg_byte(cfg_q[i]);
      end
      if (r_is_addr && (idx == EntryW'(i))) begin
        rdata_o = 64'(addr_rd[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------------------
  for (genvar i = 0; i < Regions; i++) begin : gen_entry
    logic     cfg_we;
    logic     addr_we;
    logic     addr_locked;
    pmp_cfg_t cfg_new;
    logic [7:0] wbyte;

    assign wbyte = wdata_i[8*(i%8)+:8];

    // Bits 6:5 of a pmpcfg byte are reserved and read zero.
    logic unused_rsvd;
    assign unused_rsvd = ^wbyte[6:5];
    assign cfg_we = we_i && w_is_cfg && (waddr_i[3:1] == 3'(i / 8)) && !cfg_q[i].l;

    if (i + 1 < Regions) begin : gen_tor_lock
      assign addr_locked = cfg_q[i].l || (cfg_q[i+1].l && (cfg_q[i+1].a == ATor));
    end else begin : gen_no_tor_lock
      assign addr_locked = cfg_q[i].l;
    end
    assign addr_we = we_i && w_is_addr && (EntryW'(waddr_i - AddrPmpaddrFirst) == EntryW'(i)) &&
        !addr_locked;

    always_comb begin
      cfg_new.l = wbyte[7];
      cfg_new.a = (wbyte[4:3] == ANa4) ? ANapot : wbyte[4:3];
      cfg_new.x = wbyte[2];
      cfg_new.r = wbyte[0];
      cfg_new.w = wbyte[1] && wbyte[0];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[i] <= '0;
      end else if (cfg_we) begin
        cfg_q[i] <= cfg_new;
      end
    end

    // Architectural state visible to software: reset to zero like pmpcfg.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        addr_q[i] <= '0;
      end else if (addr_we) begin
        addr_q[i] <= wdata_i[AddrW-1:0];
      end
    end
  end

endmodule
