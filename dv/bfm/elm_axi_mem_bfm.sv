// elm_axi_mem_bfm: AXI4 slave memory model for the Elmwood top-level testbench.
// Sparse memory of 128-bit rows (SV associative array), loaded from an image file
// (+elf_image=FILE, lines "<row address hex> <128-bit data hex>", made from the ELF).
// Handshakes: AW, W, AR accepted with random ready back-pressure; W may precede AW and
// pairs with AWs in AW order. Latency: per transaction, uniform in
// [+axi_lat_min, +axi_lat_max] cycles from AR (read) or from the last W beat (write)
// to the first R beat / the B response; +axi_fixed_latency=N makes every read return
// its first beat N cycles after the AR handshake and its beats back to back, without
// back-pressure, gaps or reordering. Responses of different IDs are reordered
// (+axi_no_reorder: oldest first), R beats of different IDs interleave
// (+axi_no_interleave: whole bursts), B/R valid has random gaps (+axi_gap_pct).
// Same-ID responses stay in order. Bursts: INCR and WRAP, len 0..3; FIXED and other
// violations get SLVERR and count as protocol errors. +axi_slverr_lo/_hi and
// +axi_decerr_lo/_hi (hex, [lo, hi)) inject errors; +axi_wr_slverr_lo/_hi and
// +axi_wr_decerr_lo/_hi do so for writes only (write-back errors on lines whose refill
// succeeded); addresses outside main memory and the device region get DECERR.
// +axi_drop_addr=HEX: a transaction covering this byte (or, with +axi_drop_hi=HEX, the range
// [drop_addr, drop_hi)) never gets a response; with +axi_drop_reads or +axi_drop_writes only
// that kind. +axi_drop_wr_lo/_hi=HEX drop writes in a second range. +axi_drop_count=N drops
// at most N transactions, +axi_drop_once at most one per 64-byte line and direction;
// +axi_late_cycles=N sends a dropped response N cycles late instead of never. open_txns()
// counts the transactions still owed a response (dropped ones excluded). A write to tohost
// (0x6000_0000) is reported on tohost_*_o. +axi_hold_b_on_snoop: no B response starts while
// hold_b_i is high (the testbench drives it while a snoop is outstanding: an L2 that orders
// write responses behind its snoops).
// L2 directory model (FetchClean; coherence contract of the integration chapter): a cacheable
// data read grants the core a unique copy of its line, which the model remembers; a fetch read
// (ARPROT[2]) of such a line is answered only after a clean snoop of it: fclean_*_o asks the
// snoop BFM for it, fclean_done_*_i reports its end (CR, and the CD data in memory), and the
// read's beats start the cycle after, once no accepted write of the line still owes W beats
// (+axi_no_fetch_clean: no clean snoops, fetches read memory as it is).
// Device test page (+axi_dev_regs=HEX, a 4 KiB-aligned page of the device region; off without
// it): every read (at its AR) and write (at its W beat) of an 8-byte word at page offset
// 0x000-0x37F is counted, and the counts are kept in memory at offset 0x400 + the word's offset
// ({reads[31:0], writes[31:0]}, read back by the program; the image load clears them). A write
// to offset 0x780 sets the interrupt lines dev_irq_q (bit 0 irq_m_ext, bit 1 irq_m_timer, ORed
// by the testbench with the interrupt model's) to its bits 1:0 and cancels an armed timer; a
// write of D > 0 to 0x788 raises bit 1 D cycles after the write (until 0x780 is written); a
// read of the counted word 0x378 is answered +axi_dev_slow=N cycles (default 40) later than its
// latency gives.
// +axi_dev_log prints every access to the page ("DEV rd/wr ...").
// Seeded from +axi_seed (default +seed, default 1) with its own generator.
module elm_axi_mem_bfm #(
    parameter type axi_req_t = elm_pkg::elm_axi_req_t,
    parameter type axi_rsp_t = elm_pkg::elm_axi_rsp_t,
    parameter int unsigned NumIds = 16,
    // L2 directory model on (a snoop model answers fclean_*_o); off, fetches read memory
    parameter bit FetchClean = 1'b0
) (
    // clock and reset
    input  logic        clk_i,
    input  logic        rst_ni,
    // AXI4 slave port
    input  axi_req_t    req_i,
    output axi_rsp_t    rsp_o,
    // test mailbox: one-cycle pulse when tohost is written, with the written value
    output logic        tohost_valid_o,
    output logic [63:0] tohost_data_o,
    // hold B responses (with +axi_hold_b_on_snoop)
    input  logic        hold_b_i,
    // clean snoop wanted before a fetch read of a line the core may hold dirty
    output logic                       fclean_valid_o,
    output logic [elm_pkg::AxiAddrW-7:0] fclean_line_o,
    // that clean snoop ended (tied low where no snoop model is connected)
    input  logic                       fclean_done_i = 1'b0,
    input  logic [elm_pkg::AxiAddrW-7:0] fclean_done_line_i = '0,
    // protocol error seen (sticky until the end of the simulation)
    output logic        error_o
);
  localparam int unsigned IdW = elm_pkg::AxiIdW;
  localparam int unsigned NumIdSlots = 1 << IdW;
  localparam int unsigned AddrW = elm_pkg::AxiAddrW;
  localparam int unsigned DataW = elm_pkg::AxiDataW;
  localparam int unsigned StrbW = elm_pkg::AxiStrbW;
  localparam int unsigned RowW = AddrW - 4;
  localparam int unsigned MaxLen = 3;
  localparam int unsigned WBufMax = 16;
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam logic [AddrW-1:0] MainBase = 56'h0000_0000_8000_0000;
  localparam logic [AddrW-1:0] MainEnd = 56'h0000_0001_0000_0000;
  localparam logic [AddrW-1:0] DevEnd = 56'h0000_0000_8000_0000;
  localparam logic [AddrW-1:0] TohostAddr = 56'h0000_0000_6000_0000;

  typedef logic [IdW-1:0] id_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [DataW-1:0] data_t;

  // one outstanding read or write burst
  typedef struct {
    id_t         id;
    addr_t       addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [1:0]  resp;
    logic        drop;
    int unsigned beat;
    longint      ready_cyc;
    logic        clean_wait;  // fetch read waiting for its clean snoop
    logic        clean_done;  // that snoop ended
  } txn_t;

  typedef struct {
    data_t             data;
    logic [StrbW-1:0]  strb;
    logic              last;
  } wbeat_t;

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------
  data_t mem_q[logic [RowW-1:0]];

  function automatic data_t row_read(input addr_t addr);
    logic [RowW-1:0] row = addr[AddrW-1:4];
    return mem_q.exists(row) ? mem_q[row] : '0;
  endfunction

  function automatic void row_write(input addr_t addr, input data_t data,
                                    input logic [StrbW-1:0] strb);
    logic [RowW-1:0] row = addr[AddrW-1:4];
    data_t cur = mem_q.exists(row) ? mem_q[row] : '0;
    for (int b = 0; b < int'(StrbW); b++) begin
      if (strb[b]) cur[b*8+:8] = data[b*8+:8];
    end
    mem_q[row] = cur;
  endfunction

  // 64-bit read for the testbench (naturally aligned address)
  function automatic logic [63:0] peek64(input addr_t addr);
    data_t row = row_read(addr);
    return addr[3] ? row[127:64] : row[63:0];
  endfunction

  // (re)load the image file; returns the number of rows loaded, -1 if it cannot be opened
  function automatic int load_image(input string path);
    int fd;
    int n = 0;
    logic [RowW-1:0] row;
    data_t data;
    mem_q.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fscanf(
        fd, "%h %h\n", row, data
    ) == 2) begin
      mem_q[row] = data;
      n++;
    end
    $fclose(fd);
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration from plusargs
  // ---------------------------------------------------------------------------
  longint unsigned rng_q;
  int unsigned lat_min, lat_max, fixed_lat, bp_pct, gap_pct;
  bit no_reorder, no_interleave, drop_en;
  bit drop_reads_only, drop_writes_only, drop_wr_en;
  addr_t drop_hi, drop_wr_lo, drop_wr_hi;
  int unsigned drop_count;
  bit drop_once;
  bit dropped_lines[addr_t];
  int unsigned late_cycles;
  int unsigned n_dropped;
  // +axi_ar_stall_lo/hi=<hex> +axi_ar_stall_cycles=<n>: a read address in [lo, hi) waits n
  // cycles with AR ready low before it is taken (a slave that stops taking reads)
  bit ar_stall_en;
  addr_t ar_stall_lo, ar_stall_hi;
  int unsigned ar_stall_cycles;
  int unsigned ar_wait_q;
  logic ar_stall_addr;
  logic ar_stall;
  addr_t slverr_lo, slverr_hi, decerr_lo, decerr_hi, drop_addr;
  addr_t wr_slverr_lo, wr_slverr_hi, wr_decerr_lo, wr_decerr_hi;
  int unsigned err_cnt;
  // L2 directory model
  typedef logic [AddrW-7:0] line_t;
  bit fetch_clean_en;
  bit core_unique[line_t];  // lines granted to the core by a data read
  int unsigned n_fetch_clean;

  initial begin
    int unsigned seed;
    string img;
    if (!$value$plusargs("axi_seed=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    rng_q = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    if (!$value$plusargs("axi_lat_min=%d", lat_min)) lat_min = 1;
    if (!$value$plusargs("axi_lat_max=%d", lat_max)) lat_max = 16;
    if (lat_max < lat_min) lat_max = lat_min;
    if (lat_min < 1) lat_min = 1;
    if (!$value$plusargs("axi_fixed_latency=%d", fixed_lat)) fixed_lat = 0;
    if (!$value$plusargs("axi_bp_pct=%d", bp_pct)) bp_pct = 20;
    if (!$value$plusargs("axi_gap_pct=%d", gap_pct)) gap_pct = 20;
    no_reorder = $test$plusargs("axi_no_reorder");
    fetch_clean_en = FetchClean && !$test$plusargs("axi_no_fetch_clean");
    n_fetch_clean = 0;
    hold_b_en = $test$plusargs("axi_hold_b_on_snoop");
    n_b_held = 0;
    no_interleave = $test$plusargs("axi_no_interleave");
    if (fixed_lat != 0) begin
      bp_pct = 0;
      gap_pct = 0;
      no_reorder = 1'b1;
      no_interleave = 1'b1;
    end
    if (!$value$plusargs("axi_slverr_lo=%h", slverr_lo)) slverr_lo = '0;
    if (!$value$plusargs("axi_slverr_hi=%h", slverr_hi)) slverr_hi = '0;
    if (!$value$plusargs("axi_decerr_lo=%h", decerr_lo)) decerr_lo = '0;
    if (!$value$plusargs("axi_decerr_hi=%h", decerr_hi)) decerr_hi = '0;
    if (!$value$plusargs("axi_wr_slverr_lo=%h", wr_slverr_lo)) wr_slverr_lo = '0;
    if (!$value$plusargs("axi_wr_slverr_hi=%h", wr_slverr_hi)) wr_slverr_hi = '0;
    if (!$value$plusargs("axi_wr_decerr_lo=%h", wr_decerr_lo)) wr_decerr_lo = '0;
    if (!$value$plusargs("axi_wr_decerr_hi=%h", wr_decerr_hi)) wr_decerr_hi = '0;
    drop_en = $value$plusargs("axi_drop_addr=%h", drop_addr);
    if (!drop_en) drop_addr = '0;
    drop_reads_only = $test$plusargs("axi_drop_reads");
    drop_writes_only = $test$plusargs("axi_drop_writes");
    if (!$value$plusargs("axi_drop_hi=%h", drop_hi)) drop_hi = drop_addr + 1;
    drop_wr_en = $value$plusargs("axi_drop_wr_lo=%h", drop_wr_lo);
    if (!$value$plusargs("axi_drop_wr_hi=%h", drop_wr_hi)) drop_wr_hi = drop_wr_lo + 1;
    if (!$value$plusargs("axi_drop_count=%d", drop_count)) drop_count = 0;
    drop_once = $test$plusargs("axi_drop_once");
    if (!$value$plusargs("axi_late_cycles=%d", late_cycles)) late_cycles = 0;
    ar_stall_en = $value$plusargs("axi_ar_stall_lo=%h", ar_stall_lo);
    if (!$value$plusargs("axi_ar_stall_hi=%h", ar_stall_hi)) ar_stall_hi = ar_stall_lo + 1;
    if (!$value$plusargs("axi_ar_stall_cycles=%d", ar_stall_cycles)) ar_stall_cycles = 0;
    n_dropped = 0;
    err_cnt = 0;
    if ($value$plusargs("elf_image=%s", img)) begin
      automatic int n = load_image(img);
      if (n < 0) begin
        $display("FAIL %m: cannot open +elf_image=%s", img);
        $fatal(1, "elm_axi_mem_bfm: image file missing");
      end
      $display("INFO %m: loaded %0d rows from %s", n, img);
    end
    $display("INFO %m: seed %0d latency %0d..%0d fixed %0d bp %0d%% gap %0d%% reorder %0b", seed,
             lat_min, lat_max, fixed_lat, bp_pct, gap_pct, !no_reorder);
  end

  // xorshift64 generator private to this model
  function automatic int unsigned rnd(input int unsigned range);
    rng_q ^= rng_q << 13;
    rng_q ^= rng_q >> 7;
    rng_q ^= rng_q << 17;
    return (range == 0) ? 0 : int'(rng_q[63:32] % range);
  endfunction

  function automatic bit chance(input int unsigned pct);
    return rnd(100) < pct;
  endfunction

  function automatic void proto_error(input string msg);
    $display("ERROR %m @%0t: AXI protocol: %s", $time, msg);
    err_cnt++;
  endfunction

  // ---------------------------------------------------------------------------
  // Device test page
  // ---------------------------------------------------------------------------
  localparam addr_t DevCntEnd = 56'h380;  // counted words: page offset below
  localparam addr_t DevIrqOff = 56'h780;  // interrupt lines
  localparam addr_t DevArmOff = 56'h788;  // timer arm
  localparam addr_t DevSlowOff = 56'h378;  // slow read (a counted word)
  bit dev_en;
  bit dev_log;
  addr_t dev_base;
  int unsigned dev_slow;
  longint dev_arm_cyc;  // cycle at which bit 1 rises, -1 when not armed
  logic [1:0] dev_irq_q;  // interrupt lines, read by the testbench
  int unsigned dev_n_rd, dev_n_wr;

  initial begin
    dev_en = $value$plusargs("axi_dev_regs=%h", dev_base);
    if (!dev_en) dev_base = '0;
    dev_base[11:0] = '0;
    dev_log = $test$plusargs("axi_dev_log");
    if (!$value$plusargs("axi_dev_slow=%d", dev_slow)) dev_slow = 40;
    dev_arm_cyc = -1;
    dev_irq_q = '0;
    dev_n_rd = 0;
    dev_n_wr = 0;
    if (dev_en)
      $display("INFO %m: device test page at %h, slow read %0d cycles", dev_base, dev_slow);
  end

  function automatic bit dev_hit(input addr_t a);
    return dev_en && (a[AddrW-1:12] == dev_base[AddrW-1:12]);
  endfunction

  // count an access of a counted word (in memory at offset 0x400 + its offset)
  function automatic void dev_count(input addr_t a, input bit is_write);
    addr_t ca = {dev_base[AddrW-1:12], 2'b01, a[9:3], 3'd0};
    logic [63:0] c = peek64(ca);
    if (is_write) c[31:0] = c[31:0] + 1;
    else c[63:32] = c[63:32] + 1;
    row_write(ca, ca[3] ? {c, 64'd0} : {64'd0, c}, ca[3] ? 16'hFF00 : 16'h00FF);
  endfunction

  // a read of the page accepted at cycle cyc; returns the extra wait of a slow read
  function automatic longint dev_read(input addr_t a, input longint cyc);
    if (!dev_hit(a)) return 0;
    if (dev_log) $display("DEV rd %h cycle %0d", a, cyc);
    if (a[11:0] < DevCntEnd[11:0]) begin
      dev_count(a, 1'b0);
      dev_n_rd++;
    end
    return (a[11:3] == DevSlowOff[11:3]) ? longint'(dev_slow) : 0;
  endfunction

  // a write beat of the page performed at cycle cyc (data in its row lane)
  function automatic void dev_write(input addr_t a, input data_t data, input longint cyc);
    logic [63:0] v = a[3] ? data[127:64] : data[63:0];
    if (!dev_hit(a)) return;
    if (dev_log) $display("DEV wr %h %h cycle %0d", a, v, cyc);
    if (a[11:0] < DevCntEnd[11:0]) begin
      dev_count(a, 1'b1);
      dev_n_wr++;
    end
    if (a[11:3] == DevIrqOff[11:3]) begin
      dev_irq_q = v[1:0];
      dev_arm_cyc = -1;
    end
    if (a[11:3] == DevArmOff[11:3] && v != 0) dev_arm_cyc = cyc + longint'(v);
  endfunction

  final begin
    if (dev_en)
      $display("INFO %m: device test page: %0d reads, %0d writes counted", dev_n_rd, dev_n_wr);
  end

  // ---------------------------------------------------------------------------
  // Address helpers
  // ---------------------------------------------------------------------------
  function automatic addr_t beat_addr(input txn_t t, input int unsigned beat);
    addr_t nbytes = addr_t'(1) << t.size;
    addr_t total = nbytes * (addr_t'(t.len) + 1);
    addr_t aligned = t.addr & ~(nbytes - 1);
    if (t.burst == BurstWrap) begin
      return (t.addr & ~(total - 1)) | ((aligned + addr_t'(beat) * nbytes) & (total - 1));
    end
    return (beat == 0) ? t.addr : aligned + addr_t'(beat) * nbytes;
  endfunction

  function automatic bit in_range(input addr_t a, input addr_t lo, input addr_t hi);
    return (a >= lo) && (a < hi);
  endfunction

  // response code and protocol checks of a new burst
  function automatic txn_t new_txn(input elm_pkg::elm_axi_ax_t ax, input bit is_write,
                                   input longint cyc);
    txn_t t;
    addr_t last_byte;
    addr_t lo;
    addr_t hi;
    t.id = ax.id;
    t.addr = ax.addr;
    t.len = ax.len;
    t.size = ax.size;
    t.burst = ax.burst;
    t.beat = 0;
    t.ready_cyc = cyc;
    t.resp = RespOkay;
    t.clean_wait = 1'b0;
    t.clean_done = 1'b0;
    last_byte = beat_addr(t, 32'(ax.len)) + (addr_t'(1) << ax.size) - 1;
    if (int'(ax.id) >= int'(NumIds)) proto_error($sformatf("ID %0d out of range", ax.id));
    if (ax.burst == BurstFixed || ax.burst == 2'b11) begin
      proto_error($sformatf("burst type %0d rejected (addr %h)", ax.burst, ax.addr));
      t.resp = RespSlvErr;
    end
    if (ax.len > 8'(MaxLen)) begin
      proto_error($sformatf("len %0d > %0d (addr %h)", ax.len, MaxLen, ax.addr));
      t.resp = RespSlvErr;
      t.len = 8'(MaxLen);
    end
    if (ax.size > 3'd4 || (ax.len != 0 && ax.size != 3'd4)) begin
      proto_error($sformatf("size %0d with len %0d (addr %h)", ax.size, ax.len, ax.addr));
      t.resp = RespSlvErr;
    end
    if (ax.addr < MainBase && ax.len != 0) begin
      proto_error($sformatf("device access with len %0d (addr %h)", ax.len, ax.addr));
      t.resp = RespSlvErr;
    end
    if (t.resp == RespOkay) begin
      if (!in_range(ax.addr, '0, MainEnd)) t.resp = RespDecErr;
      else if (in_range(ax.addr, slverr_lo, slverr_hi)) t.resp = RespSlvErr;
      else if (in_range(ax.addr, decerr_lo, decerr_hi)) t.resp = RespDecErr;
      else if (is_write && in_range(ax.addr, wr_slverr_lo, wr_slverr_hi)) t.resp = RespSlvErr;
      else if (is_write && in_range(ax.addr, wr_decerr_lo, wr_decerr_hi)) t.resp = RespDecErr;
    end
    if (ax.burst == BurstWrap) begin
      lo = ax.addr & ~((addr_t'(1) << ax.size) * (addr_t'(ax.len) + 1) - 1);
      hi = lo + (addr_t'(1) << ax.size) * (addr_t'(ax.len) + 1);
    end else begin
      lo = ax.addr;
      hi = last_byte + 1;
    end
    t.drop = ((drop_en && (lo < drop_hi) && (drop_addr < hi) && !(drop_reads_only && is_write) &&
               !(drop_writes_only && !is_write)) ||
              (drop_wr_en && is_write && (lo < drop_wr_hi) && (drop_wr_lo < hi))) &&
        ((drop_count == 0) || (n_dropped < drop_count)) &&
        !(drop_once && dropped_lines.exists(addr_t'({ax.addr[AddrW-1:6], is_write})));
    if (t.drop && drop_once) dropped_lines[addr_t'({ax.addr[AddrW-1:6], is_write})] = 1'b1;
    if (t.drop) begin
      n_dropped++;
      $display("INFO %m: %s response of %s id %0d addr %h",
               (late_cycles != 0) ? "delaying" : "dropping", is_write ? "write" : "read", ax.id,
               ax.addr);
      if (late_cycles != 0) begin
        // late instead of lost: released late_cycles after its normal time (the write's
        // ready time is set when its last W beat arrives, see drain_w)
        t.drop = 1'b0;
        t.ready_cyc = longint'(late_cycles);
        t.beat = 0;
      end
    end else begin
      t.ready_cyc = 0;
    end
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // Transaction state
  // ---------------------------------------------------------------------------
  txn_t   rd_q[$];
  txn_t   aw_q[$];
  wbeat_t w_q[$];
  txn_t   b_q[$];
  bit     hold_b_en;
  int unsigned n_b_held;  // cycles a ready B response was held behind a snoop
  longint cyc_q;
  int     r_sel;
  int     b_sel;
  int unsigned rd_out[NumIdSlots];
  int unsigned wr_out[NumIdSlots];

  logic aw_ready_q, w_ready_q, ar_ready_q;
  logic r_valid_q, b_valid_q;
  elm_pkg::elm_axi_r_t r_q;
  elm_pkg::elm_axi_b_t b_q_out;
  logic tohost_valid_q;
  logic [63:0] tohost_data_q;

  // index of the next read to send a beat from, -1 if none is eligible
  function automatic int pick_read();
    int cand[$];
    bit seen[NumIdSlots];
    for (int i = 0; i < NumIdSlots; i++) seen[i] = 1'b0;
    for (int i = 0; i < rd_q.size(); i++) begin
      if (no_interleave && rd_q[i].beat != 0) return i;
    end
    for (int i = 0; i < rd_q.size(); i++) begin
      automatic int id = int'(rd_q[i].id);
      if (!seen[id]) begin
        seen[id] = 1'b1;
        if (!rd_q[i].drop && !rd_q[i].clean_wait && rd_q[i].ready_cyc <= cyc_q) cand.push_back(i);
        else if (no_reorder) break;
      end
      if (no_reorder && cand.size() != 0) break;
    end
    if (cand.size() == 0) return -1;
    return no_reorder ? cand[0] : cand[rnd(cand.size())];
  endfunction

  // an accepted write of the line still owes W beats (its data is not in memory yet)
  function automatic bit write_pending(input line_t l);
    foreach (aw_q[i]) if (aw_q[i].addr[AddrW-1:6] == l) return 1'b1;
    return 1'b0;
  endfunction

  // fetch reads whose clean snoop has ended become eligible the next cycle
  function automatic void release_fetches();
    foreach (rd_q[i]) begin
      if (fclean_done_i && rd_q[i].clean_wait && rd_q[i].addr[AddrW-1:6] == fclean_done_line_i)
        rd_q[i].clean_done = 1'b1;
      if (rd_q[i].clean_wait && rd_q[i].clean_done && !write_pending(rd_q[i].addr[AddrW-1:6])) begin
        rd_q[i].clean_wait = 1'b0;
        if (rd_q[i].ready_cyc <= cyc_q) rd_q[i].ready_cyc = cyc_q + 1;
      end
    end
  endfunction

  function automatic int pick_write();
    int cand[$];
    bit seen[NumIdSlots];
    for (int i = 0; i < NumIdSlots; i++) seen[i] = 1'b0;
    for (int i = 0; i < b_q.size(); i++) begin
      automatic int id = int'(b_q[i].id);
      if (!seen[id]) begin
        seen[id] = 1'b1;
        if (!b_q[i].drop && b_q[i].ready_cyc <= cyc_q) cand.push_back(i);
        else if (no_reorder) break;
      end
      if (no_reorder && cand.size() != 0) break;
    end
    if (cand.size() == 0) return -1;
    return no_reorder ? cand[0] : cand[rnd(cand.size())];
  endfunction

  // Transactions accepted and still owed a response (dropped ones are never answered).
  function automatic int open_txns();
    int n = 0;
    foreach (rd_q[i]) if (!rd_q[i].drop) n++;
    foreach (aw_q[i]) if (!aw_q[i].drop) n++;
    foreach (b_q[i]) if (!b_q[i].drop) n++;
    return n;
  endfunction

  function automatic int unsigned latency();
    return (fixed_lat != 0) ? fixed_lat - 1 : lat_min - 1 + rnd(lat_max - lat_min + 1);
  endfunction

  // apply W beats to the oldest AWs (AXI4: W data is in AW order)
  bit th_hit;

  function automatic void drain_w();
    while (aw_q.size() != 0 && w_q.size() != 0) begin
      wbeat_t wb = w_q.pop_front();
      addr_t a = beat_addr(aw_q[0], aw_q[0].beat);
      bit is_last = (aw_q[0].beat == int'(aw_q[0].len));
      if (wb.last != is_last) begin
        proto_error($sformatf(
                    "WLAST %0b on beat %0d of len %0d (id %0d addr %h)",
                    wb.last,
                    aw_q[0].beat,
                    aw_q[0].len,
                    aw_q[0].id,
                    aw_q[0].addr
                    ));
      end
      if (aw_q[0].addr < MainBase && aw_q[0].resp == RespOkay) begin
        logic [StrbW-1:0] exp = StrbW'(((1 << (1 << aw_q[0].size)) - 1) << a[3:0]);
        if (wb.strb != exp) begin
          proto_error($sformatf(
                      "device write strobes %h, expected %h (addr %h size %0d)",
                      wb.strb,
                      exp,
                      a,
                      aw_q[0].size
                      ));
        end
      end
      if (aw_q[0].resp == RespOkay && !aw_q[0].drop) begin
        row_write(a, wb.data, wb.strb);
        dev_write(a, wb.data, cyc_q);
        if (a[AddrW-1:4] == TohostAddr[AddrW-1:4] && wb.strb[7:0] != '0) begin
          th_hit = 1'b1;
        end
      end
      if (is_last) begin
        automatic txn_t t = aw_q.pop_front();
        t.ready_cyc = t.ready_cyc + cyc_q + longint'(latency());
        b_q.push_back(t);
      end else begin
        aw_q[0].beat++;
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      for (int i = 0; i < NumIdSlots; i++) begin
        rd_out[i] = 0;
        wr_out[i] = 0;
      end
      cyc_q <= 0;
      ar_wait_q <= 0;
      fclean_valid_o <= 1'b0;
      fclean_line_o <= '0;
      r_sel = -1;
      b_sel = -1;
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      ar_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      r_q <= '0;
      b_q_out <= '0;
      tohost_valid_q <= 1'b0;
      tohost_data_q <= '0;
      dev_irq_q = '0;
      dev_arm_cyc = -1;
    end else begin
      cyc_q <= cyc_q + 1;
      if (dev_arm_cyc >= 0 && cyc_q >= dev_arm_cyc) begin
        dev_irq_q[1] = 1'b1;
        dev_arm_cyc  = -1;
      end
      tohost_valid_q <= 1'b0;
      fclean_valid_o <= 1'b0;
      // ---- request channels ----
      ar_wait_q <= (ar_stall_addr && !rsp_o.ar_ready) ? ar_wait_q + 1 : 0;
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        automatic txn_t t = new_txn(req_i.ar, 1'b0, cyc_q);
        automatic line_t l = req_i.ar.addr[AddrW-1:6];
        automatic bit cacheable = (req_i.ar.cache == 4'b1111) && (req_i.ar.addr >= MainBase);
        t.ready_cyc = t.ready_cyc + cyc_q + longint'(latency());
        t.ready_cyc = t.ready_cyc + dev_read(req_i.ar.addr, cyc_q);
        if (cacheable && !req_i.ar.prot[2]) core_unique[l] = 1'b1;
        if (fetch_clean_en && cacheable && req_i.ar.prot[2] && core_unique.exists(
                l
            ) && t.resp == RespOkay) begin
          t.clean_wait = 1'b1;
          fclean_valid_o <= 1'b1;
          fclean_line_o <= l;
          n_fetch_clean++;
        end
        rd_q.push_back(t);
        rd_out[req_i.ar.id]++;
      end
      if (req_i.aw_valid && aw_ready_q) begin
        aw_q.push_back(new_txn(req_i.aw, 1'b1, cyc_q));
        wr_out[req_i.aw.id]++;
      end
      if (req_i.w_valid && w_ready_q) begin
        w_q.push_back('{data: req_i.w.data, strb: req_i.w.strb, last: req_i.w.last});
      end
      th_hit = 1'b0;
      drain_w();
      release_fetches();
      if (th_hit) begin
        tohost_valid_q <= 1'b1;
        tohost_data_q <= peek64(TohostAddr);
      end
      // ---- R channel ----
      if (r_valid_q && req_i.r_ready) begin
        if (r_sel < 0 || rd_out[r_q.id] == 0 || rd_q[r_sel].id != r_q.id) begin
          proto_error($sformatf("R with ID %0d that has no outstanding read", r_q.id));
        end
        rd_q[r_sel].beat++;
        if (r_q.last) begin
          rd_out[rd_q[r_sel].id]--;
          rd_q.delete(r_sel);
        end
        r_sel = -1;
      end
      if (!r_valid_q || req_i.r_ready) begin
        r_sel = chance(gap_pct) ? -1 : pick_read();
        if (r_sel >= 0) begin
          automatic txn_t t = rd_q[r_sel];
          r_valid_q <= 1'b1;
          r_q.id <= t.id;
          r_q.data <= row_read(beat_addr(t, t.beat));
          r_q.resp <= t.resp;
          r_q.last <= (t.beat == int'(t.len));
        end else begin
          r_valid_q <= 1'b0;
        end
      end
      // ---- B channel ----
      if (b_valid_q && req_i.b_ready) begin
        if (b_sel < 0 || wr_out[b_q_out.id] == 0 || b_q[b_sel].id != b_q_out.id) begin
          proto_error($sformatf("B with ID %0d that has no outstanding write", b_q_out.id));
        end
        wr_out[b_q[b_sel].id]--;
        b_q.delete(b_sel);
        b_sel = -1;
      end
      if (!b_valid_q || req_i.b_ready) begin
        b_sel = (chance(gap_pct) || (hold_b_en && hold_b_i)) ? -1 : pick_write();
        if (hold_b_en && hold_b_i && b_q.size() != 0) n_b_held++;
        if (b_sel >= 0) begin
          b_valid_q <= 1'b1;
          b_q_out.id <= b_q[b_sel].id;
          b_q_out.resp <= b_q[b_sel].resp;
        end else begin
          b_valid_q <= 1'b0;
        end
      end
      // ---- ready back-pressure for the next cycle ----
      ar_ready_q <= !chance(bp_pct);
      aw_ready_q <= !chance(bp_pct);
      w_ready_q <= !chance(bp_pct) && (w_q.size() < WBufMax);
    end
  end

  assign ar_stall_addr = ar_stall_en && req_i.ar_valid && (req_i.ar.addr >= ar_stall_lo) &&
      (req_i.ar.addr < ar_stall_hi);
  assign ar_stall = ar_stall_addr && (ar_wait_q < ar_stall_cycles);

  always_comb begin
    rsp_o = '0;
    rsp_o.aw_ready = aw_ready_q;
    rsp_o.w_ready = w_ready_q;
    rsp_o.ar_ready = ar_ready_q && !ar_stall;
    rsp_o.r_valid = r_valid_q;
    rsp_o.r = r_q;
    rsp_o.b_valid = b_valid_q;
    rsp_o.b = b_q_out;
  end

  assign tohost_valid_o = tohost_valid_q;
  assign tohost_data_o = tohost_data_q;
  assign error_o = (err_cnt != 0);

  // ---------------------------------------------------------------------------
  // Protocol assertions (master side and this model's own responses)
  // ---------------------------------------------------------------------------
  final begin
    if (hold_b_en) $display("INFO %m: B responses held behind snoops for %0d cycles", n_b_held);
    if (n_fetch_clean != 0) begin
      $display("INFO %m: %0d fetch reads waited for a clean snoop of their line", n_fetch_clean);
    end
  end

`ifndef SYNTHESIS
  function automatic bit wrap_ok(input elm_pkg::elm_axi_ax_t ax);
    return (ax.len == 8'd1 || ax.len == 8'd3) && ((ax.addr & ((addr_t'(1) << ax.size) - 1)) == '0);
  endfunction

  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.aw_valid && !rsp_o.aw_ready |=> req_i.aw_valid && $stable(
      req_i.aw
  ))
  else proto_error("AW valid dropped or payload changed before ready");
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.w_valid && !rsp_o.w_ready |=> req_i.w_valid && $stable(
      req_i.w
  ))
  else proto_error("W valid dropped or payload changed before ready");
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.ar_valid && !rsp_o.ar_ready |=> req_i.ar_valid && $stable(
      req_i.ar
  ))
  else proto_error("AR valid dropped or payload changed before ready");
  a_ar_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.ar_valid && rsp_o.ar_ready && req_i.ar.burst == BurstWrap
                   |-> wrap_ok(
      req_i.ar
  ))
  else
    proto_error(
        $sformatf(
        "AR WRAP len %0d / alignment (addr %h size %0d)", req_i.ar.len, req_i.ar.addr, req_i.ar.size
        ));
  a_aw_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.aw_valid && rsp_o.aw_ready && req_i.aw.burst == BurstWrap
                   |-> wrap_ok(
      req_i.aw
  ))
  else
    proto_error(
        $sformatf(
        "AW WRAP len %0d / alignment (addr %h size %0d)", req_i.aw.len, req_i.aw.addr, req_i.aw.size
        ));
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_o.r_valid && !req_i.r_ready |=> rsp_o.r_valid && $stable(
      rsp_o.r
  ))
  else proto_error("R valid dropped or payload changed before ready");
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_o.b_valid && !req_i.b_ready |=> rsp_o.b_valid && $stable(
      rsp_o.b
  ))
  else proto_error("B valid dropped or payload changed before ready");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_i.aw_valid, req_i.w_valid, req_i.ar_valid, req_i.r_ready, req_i.b_ready}
  ))
  else proto_error("X/Z on AXI valid or ready");
`endif

endmodule
