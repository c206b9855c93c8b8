// elm_axi_rand_master: random AXI4 master driver and checker for the BFM self-test.
// Issues NumTxns random reads and writes (INCR len 0..3 and WRAP len 1/3 at 128 bits in a
// 1 KB main-memory window, single-beat narrow accesses with exact strobes in a device
// window, and accesses to the +axi_slverr_lo/_hi range and to an unmapped address), on
// random IDs, with random valid delays, W beats sent independently of AW (so W may lead AW),
// and random R/B ready. Checks every R beat (ID of an outstanding read of that ID, data
// from its own byte-level expected memory, RESP, RLAST) and every B (ID, RESP). A read is
// issued only when no write to its 64-byte lines is outstanding and vice versa, so expected
// data is exact under any legal reordering. Then issues one FIXED read (expects SLVERR).
// In fixed-latency mode (+axi_fixed_latency=N) it keeps R ready high and checks the first
// beat arrives N cycles after the AR handshake with beats back to back.
// Reports counts of reordered responses, interleaved beats, W-before-AW and stall cycles.
module elm_axi_rand_master #(
    parameter type axi_req_t = elm_pkg::elm_axi_req_t,
    parameter type axi_rsp_t = elm_pkg::elm_axi_rsp_t,
    parameter int unsigned NumIds = 16,
    parameter int unsigned NumTxns = 2000
) (
    // clock and reset
    input  logic     clk_i,
    input  logic     rst_ni,
    // AXI4 master port
    output axi_req_t req_o,
    input  axi_rsp_t rsp_i,
    // end of the sequence and its result
    output logic     done_o,
    output int       errors_o
);
  localparam int unsigned AddrW = elm_pkg::AxiAddrW;
  localparam int unsigned DataW = elm_pkg::AxiDataW;
  localparam logic [AddrW-1:0] MainWin = 56'h0000_0000_8000_1000;
  localparam logic [AddrW-1:0] DevWin = 56'h0000_0000_1000_0000;
  localparam logic [AddrW-1:0] Unmapped = 56'h0000_0001_0000_0040;
  localparam int unsigned WinBytes = 1024;
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [DataW-1:0] data_t;

  typedef struct {
    elm_pkg::elm_axi_ax_t ax;
    data_t                data[4];
    logic [15:0]          strb[4];
    logic [1:0]           resp;
    longint               t_issue;
  } txn_t;

  logic [7:0] exp_mem[addr_t];
  int unsigned rd_lines[addr_t];
  int unsigned wr_lines[addr_t];
  txn_t ar_pend[$];
  txn_t aw_pend[$];
  elm_pkg::elm_axi_w_t w_pend[$];
  txn_t rd_out[NumIds][$];
  txn_t wr_out[NumIds][$];
  int unsigned rd_beat[NumIds];
  longint ar_hs_cyc[NumIds][$];

  int unsigned issued, completed, n_reorder, n_interleave, n_w_early, n_stall, n_fixed_chk;
  int errors;
  int unsigned last_rd_id;
  bit in_burst;
  longint cyc;
  int unsigned fixed_lat;
  addr_t slverr_lo, slverr_hi;
  longint unsigned rng;
  bit fixed_sent;
  bit next_beat_due;
  bit r_beat_prev;
  bit r_beat_now;
  int unsigned w_beats_sent, aw_sent_beats;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 64'hd1b5_4a32_d192_ed03 ^ longint'(seed);
    if (!$value$plusargs("axi_fixed_latency=%d", fixed_lat)) fixed_lat = 0;
    if (!$value$plusargs("axi_slverr_lo=%h", slverr_lo)) slverr_lo = '0;
    if (!$value$plusargs("axi_slverr_hi=%h", slverr_hi)) slverr_hi = '0;
  end

  function automatic int unsigned rnd(input int unsigned range);
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return (range == 0) ? 0 : int'(rng[63:32] % range);
  endfunction

  function automatic void fail(input string msg);
    $display("ERROR %m @%0t: %s", $time, msg);
    errors++;
  endfunction

  function automatic addr_t beat_addr(input elm_pkg::elm_axi_ax_t ax, input int beat);
    addr_t nb = addr_t'(1) << ax.size;
    addr_t tot = nb * (addr_t'(ax.len) + 1);
    addr_t al = ax.addr & ~(nb - 1);
    if (ax.burst == BurstWrap)
      return (ax.addr & ~(tot - 1)) | ((al + addr_t'(beat) * nb) & (tot - 1));
    return (beat == 0) ? ax.addr : al + addr_t'(beat) * nb;
  endfunction

  // lines (64 B) touched by a burst
  function automatic void lines_of(input elm_pkg::elm_axi_ax_t ax, output addr_t l[$]);
    l.delete();
    for (int b = 0; b <= int'(ax.len); b++) begin
      addr_t ln = beat_addr(ax, b) >> 6;
      if (!(ln inside {l})) l.push_back(ln);
    end
  endfunction

  function automatic bit lines_free(input addr_t l[$], input bit is_write);
    foreach (l[i]) begin
      if (is_write && rd_lines.exists(l[i]) && rd_lines[l[i]] != 0) return 0;
      if (!is_write && wr_lines.exists(l[i]) && wr_lines[l[i]] != 0) return 0;
    end
    return 1;
  endfunction

  function automatic logic [1:0] exp_resp(input elm_pkg::elm_axi_ax_t ax);
    if (ax.burst == BurstFixed) return 2'b10;
    if (ax.addr >= 56'h1_0000_0000) return 2'b11;
    if (ax.addr >= slverr_lo && ax.addr < slverr_hi) return 2'b10;
    return 2'b00;
  endfunction

  // build one random transaction
  function automatic txn_t make_txn(output bit is_write);
    txn_t t;
    int kind = int'(rnd(100));
    t.ax = '0;
    t.ax.id = 4'(rnd(NumIds));
    t.ax.cache = 4'h3;
    is_write = rnd(2) == 1;
    if (kind < 70) begin
      t.ax.size = 3'd4;
      if (rnd(3) == 0) begin
        t.ax.burst = BurstWrap;
        t.ax.len = (rnd(2) != 0) ? 8'd3 : 8'd1;
      end else begin
        t.ax.burst = BurstIncr;
        t.ax.len = 8'(rnd(4));
      end
      t.ax.addr = MainWin + addr_t'(rnd(WinBytes / 16 - 4) * 16);
    end else if (kind < 90) begin
      t.ax.burst = BurstIncr;
      t.ax.size = 3'(rnd(4));
      t.ax.addr = DevWin + addr_t'(rnd(256)) & ~((addr_t'(1) << t.ax.size) - 1);
      t.ax.len = 0;
    end else if (kind < 96 && slverr_hi > slverr_lo) begin
      t.ax.burst = BurstIncr;
      t.ax.size = 3'd4;
      t.ax.len = 8'(rnd(4));
      t.ax.addr = slverr_lo + addr_t'(rnd(16) * 16);
    end else begin
      t.ax.burst = BurstIncr;
      t.ax.size = 3'd3;
      t.ax.len = 0;
      t.ax.addr = Unmapped;
    end
    t.resp = exp_resp(t.ax);
    for (int b = 0; b < 4; b++) begin
      addr_t a = beat_addr(t.ax, b);
      int nbytes = 1 << t.ax.size;
      t.data[b] = {rnd(32'hffff_ffff), rnd(32'hffff_ffff), rnd(32'hffff_ffff),
                   rnd(32'hffff_ffff)};
      t.strb[b] = 16'(((1 << nbytes) - 1) << a[3:0]);
      if (t.ax.size == 3'd4 && rnd(4) == 0) t.strb[b] = 16'(rnd(32'h1_0000));
    end
    return t;
  endfunction

  // expected data of a read beat, from the expected memory
  function automatic data_t exp_row(input addr_t a);
    data_t d = '0;
    for (int i = 0; i < 16; i++) begin
      addr_t ba = {a[AddrW-1:4], 4'(i)};
      if (exp_mem.exists(ba)) d[i*8+:8] = exp_mem[ba];
    end
    return d;
  endfunction

  // try to issue one transaction
  function automatic void issue();
    bit is_write;
    automatic txn_t t = make_txn(is_write);
    addr_t l[$];
    lines_of(t.ax, l);
    if (!lines_free(l, is_write)) return;
    t.t_issue = cyc;
    if (is_write) begin
      foreach (l[i]) wr_lines[l[i]] = (wr_lines.exists(l[i]) ? wr_lines[l[i]] : 0) + 1;
      if (t.resp == 2'b00) begin
        for (int b = 0; b <= int'(t.ax.len); b++) begin
          addr_t a = beat_addr(t.ax, b);
          for (int i = 0; i < 16; i++) begin
            if (t.strb[b][i]) exp_mem[{a[AddrW-1:4], 4'(i)}] = t.data[b][i*8+:8];
          end
        end
      end
      aw_pend.push_back(t);
      for (int b = 0; b <= int'(t.ax.len); b++) begin
        w_pend.push_back('{data: t.data[b], strb: t.strb[b], last: b == int'(t.ax.len)});
      end
    end else begin
      foreach (l[i]) rd_lines[l[i]] = (rd_lines.exists(l[i]) ? rd_lines[l[i]] : 0) + 1;
      for (int b = 0; b <= int'(t.ax.len); b++) t.data[b] = exp_row(beat_addr(t.ax, b));
      ar_pend.push_back(t);
    end
    issued++;
  endfunction

  function automatic void release_lines(input elm_pkg::elm_axi_ax_t ax, input bit is_write);
    addr_t l[$];
    lines_of(ax, l);
    foreach (l[i]) begin
      if (is_write) wr_lines[l[i]]--;
      else rd_lines[l[i]]--;
    end
  endfunction

  // oldest outstanding transaction over all IDs (for reorder counting)
  function automatic longint oldest(input bit is_write);
    longint o = -1;
    for (int i = 0; i < NumIds; i++) begin
      if (is_write && wr_out[i].size() != 0 && (o < 0 || wr_out[i][0].t_issue < o))
        o = wr_out[i][0].t_issue;
      if (!is_write && rd_out[i].size() != 0 && (o < 0 || rd_out[i][0].t_issue < o))
        o = rd_out[i][0].t_issue;
    end
    return o;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o <= '0;
      ar_pend.delete();
      aw_pend.delete();
      w_pend.delete();
      for (int i = 0; i < NumIds; i++) begin
        rd_out[i].delete();
        wr_out[i].delete();
        ar_hs_cyc[i].delete();
        rd_beat[i] = 0;
      end
      cyc = 0;
      issued = 0;
      completed = 0;
      errors = 0;
      n_reorder = 0;
      n_interleave = 0;
      n_w_early = 0;
      n_stall = 0;
      n_fixed_chk = 0;
      in_burst = 0;
      fixed_sent = 0;
      next_beat_due = 0;
      r_beat_prev = 0;
      r_beat_now = 0;
      w_beats_sent = 0;
      aw_sent_beats = 0;
      done_o <= 1'b0;
    end else begin
      cyc++;
      // ---- handshakes of the previous cycle's requests ----
      if (req_o.ar_valid && rsp_i.ar_ready) begin
        automatic txn_t t = ar_pend.pop_front();
        rd_out[t.ax.id].push_back(t);
        ar_hs_cyc[t.ax.id].push_back(cyc);
      end
      if (req_o.aw_valid && rsp_i.aw_ready) begin
        automatic txn_t t = aw_pend.pop_front();
        wr_out[t.ax.id].push_back(t);
        aw_sent_beats += int'(t.ax.len) + 1;
      end
      if (req_o.w_valid && rsp_i.w_ready) begin
        void'(w_pend.pop_front());
        w_beats_sent++;
        if (w_beats_sent > aw_sent_beats) n_w_early++;
      end
      if ((req_o.ar_valid && !rsp_i.ar_ready) || (req_o.aw_valid && !rsp_i.aw_ready)
          || (req_o.w_valid && !rsp_i.w_ready))
        n_stall++;
      // ---- R ----
      if (next_beat_due && !rsp_i.r_valid) fail("fixed-latency mode: gap between R beats");
      next_beat_due = 1'b0;
      r_beat_prev = r_beat_now;
      r_beat_now = rsp_i.r_valid && req_o.r_ready;
      if (rsp_i.r_valid && req_o.r_ready) begin
        automatic int id = int'(rsp_i.r.id);
        if (rd_out[id].size() == 0) begin
          fail($sformatf("R beat for ID %0d without outstanding read", id));
        end else begin
          automatic txn_t t = rd_out[id][0];
          automatic int b = int'(rd_beat[id]);
          if (b == 0 && t.t_issue != oldest(1'b0)) n_reorder++;
          if (in_burst && id != int'(last_rd_id)) n_interleave++;
          if (b == 0 && fixed_lat != 0) begin
            // exactly N when the R channel was idle in the previous cycle, else at least N
            automatic longint lat = cyc - ar_hs_cyc[id][0];
            if (lat < longint'(fixed_lat) || (!r_beat_prev && lat != longint'(fixed_lat))) begin
              fail($sformatf("fixed latency %0d, expected %0d", lat, fixed_lat));
            end
            if (!r_beat_prev) n_fixed_chk++;
          end
          if (rsp_i.r.resp != t.resp)
            fail($sformatf("R resp %0d, expected %0d (addr %h)", rsp_i.r.resp, t.resp, t.ax.addr));
          if (t.resp == 2'b00 && rsp_i.r.data != t.data[b]) begin
            fail($sformatf(
                 "R data %h, expected %h (id %0d addr %h beat %0d)",
                 rsp_i.r.data,
                 t.data[b],
                 id,
                 beat_addr(
                     t.ax, b
                 ),
                 b
                 ));
          end
          if (rsp_i.r.last != (b == int'(t.ax.len))) fail("RLAST on the wrong beat");
          last_rd_id = 32'(id);
          in_burst = !rsp_i.r.last;
          if (rsp_i.r.last || b == int'(t.ax.len)) begin
            void'(rd_out[id].pop_front());
            void'(ar_hs_cyc[id].pop_front());
            rd_beat[id] = 0;
            release_lines(t.ax, 1'b0);
            completed++;
          end else begin
            rd_beat[id]++;
            // fixed-latency mode: beats back to back, next beat valid in the next cycle
            next_beat_due = (fixed_lat != 0);
          end
        end
      end
      // ---- B ----
      if (rsp_i.b_valid && req_o.b_ready) begin
        automatic int id = int'(rsp_i.b.id);
        if (wr_out[id].size() == 0) begin
          fail($sformatf("B for ID %0d without outstanding write", id));
        end else begin
          automatic txn_t t = wr_out[id][0];
          if (t.t_issue != oldest(1'b1)) n_reorder++;
          void'(wr_out[id].pop_front());
          if (rsp_i.b.resp != t.resp)
            fail($sformatf("B resp %0d, expected %0d (addr %h)", rsp_i.b.resp, t.resp, t.ax.addr));
          release_lines(t.ax, 1'b1);
          completed++;
        end
      end
      // ---- new requests ----
      if (issued < NumTxns && ar_pend.size() + aw_pend.size() < 8 && rnd(3) != 0) issue();
      if (issued >= NumTxns && !fixed_sent && completed == issued) begin
        txn_t t;
        t.ax = '0;
        t.ax.id = 0;
        t.ax.addr = MainWin;
        t.ax.size = 3'd4;
        t.ax.burst = BurstFixed;
        t.resp = 2'b10;
        t.t_issue = cyc;
        ar_pend.push_back(t);
        fixed_sent = 1;
        issued++;
      end
      if (!req_o.ar_valid || rsp_i.ar_ready) begin
        req_o.ar_valid <= 1'b0;
        if (ar_pend.size() != 0 && rnd(4) != 0) begin
          req_o.ar_valid <= 1'b1;
          req_o.ar <= ar_pend[0].ax;
        end
      end
      if (!req_o.aw_valid || rsp_i.aw_ready) begin
        req_o.aw_valid <= 1'b0;
        // AW is presented less eagerly than W, so W beats often lead their AW
        if (aw_pend.size() != 0 && rnd(4) == 0) begin
          req_o.aw_valid <= 1'b1;
          req_o.aw <= aw_pend[0].ax;
        end
      end
      if (!req_o.w_valid || rsp_i.w_ready) begin
        req_o.w_valid <= 1'b0;
        if (w_pend.size() != 0 && rnd(3) != 0) begin
          req_o.w_valid <= 1'b1;
          req_o.w <= w_pend[0];
        end
      end
      req_o.r_ready <= (fixed_lat != 0) ? 1'b1 : (rnd(4) != 0);
      req_o.b_ready <= rnd(4) != 0;
      done_o <= fixed_sent && completed == issued;
    end
  end

  assign errors_o = errors;

  final begin
    $display("INFO %m: issued %0d completed %0d reordered %0d interleaved %0d W-before-AW %0d",
             issued, completed, n_reorder, n_interleave, n_w_early);
    $display("INFO %m: request stall cycles %0d fixed-latency checks %0d", n_stall, n_fixed_chk);
  end

endmodule
