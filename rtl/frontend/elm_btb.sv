// elm_btb: branch target buffer, Cfg.BtbEntries entries, Cfg.BtbWays ways, indexed by the
// packet address. An entry holds the tag, the parcel of the instruction's last half, its
// control-flow class and its target; one packet can have several entries in different ways.
// Lookup: index in F0 (lookup_valid_i), per-way hit and fields in F1.
// Training (one per cycle): T0 reads a copy of the keys (tag and offset) of every way of the
// set (so lookups never stall), T1 finds the entry of the same instruction (or a victim: an
// invalid way, else the set's round-robin way), writes that way's entry and the set's key row
// with the new key merged in. A training read of the set written in the previous cycle takes
// the written key row. Valid bits are flops (reset); entries and keys are behind the RAM
// wrapper: one entry RAM per way and one key RAM with all ways in a row. The macro-or-flop
// choice is made on the whole entry array (all ways), so a BTB over FlopMaxBits never sits
// in flops.
module elm_btb
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Lookup (F0 index, F1 result)
    input  logic                                     lookup_valid_i,
    input  elm_pc_t                                  lookup_pc_i,
    output logic            [Cfg.BtbWays-1:0]        hit_o,      // valid entry, tag match
    output elm_parcel_idx_t [Cfg.BtbWays-1:0]        offset_o,   // last parcel of the instr
    output elm_cf_e         [Cfg.BtbWays-1:0]        cf_o,
    output elm_pc_t         [Cfg.BtbWays-1:0]        target_o,
    // Training
    input  logic                                     train_valid_i,
    input  elm_pc_t                                  train_pc_i,     // instr's last parcel
    input  elm_cf_e                                  train_cf_i,
    input  elm_pc_t                                  train_target_i
);

  localparam int unsigned Ways = Cfg.BtbWays;
  localparam int unsigned Sets = Cfg.BtbEntries / Cfg.BtbWays;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned TagW = PcW - 4 - SetW;
  // Arrays above this size are macros (the RAM wrapper's default threshold)
  localparam int unsigned FlopMaxBits = 4096;

  if ((Sets < 2) || ((1 << SetW) != Sets) || (Sets * Ways != Cfg.BtbEntries)) begin : gen_chk_sets
    $fatal(1, "elm_btb: BtbEntries / BtbWays must be a power of two of at least 2");
  end
  if ((Ways < 1) || ((1 << $clog2(Ways)) != Ways)) begin : gen_chk_ways
    $fatal(1, "elm_btb: BtbWays must be a power of two");
  end

  typedef logic [SetW-1:0] set_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [WayW-1:0] way_t;

  typedef struct packed {
    tag_t            tag;
    elm_parcel_idx_t offset;
  } key_t;

  typedef struct packed {
    key_t              key;
    elm_cf_e           cf;
    logic [PcW-1:1]    target;  // bit 0 of a target is always zero
  } entry_t;

  // Set index and tag of an address
  set_t lookup_set;
  tag_t lookup_tag;
  set_t train_set;
  tag_t train_tag;

  assign lookup_set = lookup_pc_i[4+:SetW];
  assign lookup_tag = lookup_pc_i[PcW-1:4+SetW];
  assign train_set  = train_pc_i[4+:SetW];
  assign train_tag  = train_pc_i[PcW-1:4+SetW];

  // ---------------------------------------------------------------------------------------------
  // Valid bits and replacement state (flops)
  // ---------------------------------------------------------------------------------------------
  logic [Ways-1:0][Sets-1:0] valid_q;
  way_t [Sets-1:0]           rr_q;

  // ---------------------------------------------------------------------------------------------
  // Lookup: F0 reads every way, F1 compares the tags
  // ---------------------------------------------------------------------------------------------
  tag_t            f1_tag_q;
  logic [Ways-1:0] f1_valid_q;
  entry_t [Ways-1:0] f1_entry;

  // The way valid bits are control state (they gate hit_o): reset; the tag is payload.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= '0;
    end else if (lookup_valid_i) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        f1_valid_q[w] <= valid_q[w][lookup_set];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      f1_tag_q <= lookup_tag;
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      hit_o[w]    = f1_valid_q[w] && (f1_entry[w].key.tag == f1_tag_q);
      offset_o[w] = f1_entry[w].key.offset;
      cf_o[w]     = f1_entry[w].cf;
      target_o[w] = {f1_entry[w].target, 1'b0};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Training pipeline
  // ---------------------------------------------------------------------------------------------
  logic            t1_valid_q;
  set_t            t1_set_q;
  key_t            t1_key_q;
  elm_cf_e         t1_cf_q;
  logic [PcW-1:1]  t1_target_q;
  key_t [Ways-1:0] t1_keys_rd;   // key-copy read data
  key_t [Ways-1:0] t1_keys;      // ... with the write of the previous cycle
  key_t [Ways-1:0] wr_keys;      // key row written in T1
  logic            wr_en;
  way_t            wr_way;
  logic            fwd_valid_q;  // the write of the previous cycle
  set_t            fwd_set_q;
  key_t [Ways-1:0] fwd_keys_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q  <= 1'b0;
      fwd_valid_q <= 1'b0;
    end else begin
      t1_valid_q  <= train_valid_i;
      fwd_valid_q <= wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (train_valid_i) begin
      t1_set_q    <= train_set;
      t1_key_q    <= '{tag: train_tag, offset: train_pc_i[3:1]};
      t1_cf_q     <= train_cf_i;
      t1_target_q <= train_target_i[PcW-1:1];
    end
    if (wr_en) begin
      fwd_set_q  <= t1_set_q;
      fwd_keys_q <= wr_keys;
    end
  end

  // The key RAM returns the old row on a read of the set written in the same cycle; that
  // write is the previous cycle's in T1 and is taken from the forwarding register.
  assign t1_keys = (fwd_valid_q && (fwd_set_q == t1_set_q)) ? fwd_keys_q : t1_keys_rd;

  // Find the instruction's entry, else an invalid way, else the round-robin way.
  logic [Ways-1:0] t1_match;
  logic [Ways-1:0] t1_free;
  logic            t1_any_match;
  logic            t1_any_free;
  way_t            t1_match_way;
  way_t            t1_free_way;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      key_t k;
      logic v;
      k = t1_keys[w];
      v = valid_q[w][t1_set_q];
      t1_match[w] = v && (k == t1_key_q);
      t1_free[w]  = !v;
    end
  end

  always_comb begin
    t1_any_match = 1'b0;
    t1_any_free  = 1'b0;
    t1_match_way = '0;
    t1_free_way  = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (t1_match[w]) begin
        t1_any_match = 1'b1;
        t1_match_way = way_t'(w);
      end
      if (t1_free[w]) begin
        t1_any_free = 1'b1;
        t1_free_way = way_t'(w);
      end
    end
  end

  assign wr_en  = t1_valid_q;
  assign wr_way = t1_any_match ? t1_match_way : (t1_any_free ? t1_free_way : rr_q[t1_set_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      rr_q    <= '0;
    end else if (wr_en) begin
      valid_q[wr_way][t1_set_q] <= 1'b1;
      if (!t1_any_match && !t1_any_free) begin
        rr_q[t1_set_q] <= rr_q[t1_set_q] + WayW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Arrays: per way the entry (lookup); one key row per set (training)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned EntryBits = Sets * $bits(entry_t);
  // The decision is taken for the whole entry array: a way is a macro when all ways together
  // exceed FlopMaxBits.
  localparam int unsigned WayFlopMaxBits = (EntryBits * Ways > FlopMaxBits) ? 1 : EntryBits;

  entry_t wr_entry;

  assign wr_entry = '{key: t1_key_q, cf: t1_cf_q, target: t1_target_q};

  always_comb begin
    wr_keys         = t1_keys;
    wr_keys[wr_way] = t1_key_q;
  end

  elm_ram_1r1w #(
      .Depth      (Sets),
      .Width      (Ways * $bits(key_t)),
      .FlopMaxBits(FlopMaxBits)
  ) u_key_ram (
      .clk_i  (clk_i),
      .we_i   (wr_en),
      .waddr_i(t1_set_q),
      .wdata_i(wr_keys),
      .re_i   (train_valid_i),
      .raddr_i(train_set),
      .rdata_o(t1_keys_rd)
  );

  for (genvar w = 0; w < Ways; w++) begin : gen_way
    logic way_we;

    assign way_we = wr_en && (wr_way == way_t'(w));

    elm_ram_1r1w #(
        .Depth      (Sets),
        .Width      ($bits(entry_t)),
        .FlopMaxBits(WayFlopMaxBits)
    ) u_entry_ram (
        .clk_i  (clk_i),
        .we_i   (way_we),
        .waddr_i(t1_set_q),
        .wdata_i(wr_entry),
        .re_i   (lookup_valid_i),
        .raddr_i(lookup_set),
        .rdata_o(f1_entry[w])
    );
  end

  // Targets and parcel addresses are even; the lookup address's parcel bits are checked in F1.
  logic unused_bits;

  assign unused_bits = train_target_i[0] ^ train_pc_i[0] ^ ^lookup_pc_i[3:0];

`ifndef SYNTHESIS
  a_one_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t1_valid_q |-> $onehot0(t1_match))
  else $error("elm_btb: an instruction has more than one entry");
`endif

endmodule
