// elm_tage_update: update of the TAGE tables by resolved conditional branches, without a table
// read. U0 (the resolution cycle): the base row, the rows and tags of the components from the
// branch's lookup history (its checkpoint copy) and the prediction record carried from the
// lookup (provider, the counter read, alternate prediction, final direction) are registered.
// U1: the counter, useful-bit, alternate-counter and allocation updates of the TAGE chapter
// from the record and the useful bits (flops, read here), and at most one entry write per
// table (a base bank per parcel; a tagged RAM row through the write mask of the entry): the
// provider's counter, the allocated entry, or the base counter. A branch without a valid
// record does not update. The useful bits are cleared in one cycle by the periodic reset and
// during the reset sweep.
// Latency: the writes take effect at the end of U1 (a lookup whose F0 is in U0 reads the old
// entries). Handshakes: none (one resolution per cycle at most, one update per cycle);
// requests are dropped during init_i.
module elm_tage_update
  import elm_pkg::*;
  import elm_fe_pkg::*;
  import elm_tage_pkg::*;
(
    // Clock and reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            init_i,         // reset sweep
    // Training request (branch resolution, U0)
    input  logic                            train_valid_i,
    input  elm_pc_t                         train_pc_i,     // branch's last parcel
    input  logic                            train_taken_i,
    input  tage_hist_t                      train_hist_i,
    input  tage_path_t                      train_path_i,
    input  logic                            rec_valid_i,    // the branch has a record
    input  tage_rec_t                       rec_i,
    // Entry writes (U1): parcel slot_o of each table
    output elm_parcel_idx_t                 slot_o,
    output logic                            base_we_o,
    output tage_base_idx_t                  base_waddr_o,
    output logic           [1:0]            base_wdata_o,
    output logic           [TageTables-1:0] we_o,
    output tage_row_idx_t  [TageTables-1:0] waddr_o,
    output tage_entry_t    [TageTables-1:0] wdata_o,
    // Alternate-use counter MSB (F1 prediction)
    output logic                            use_alt_o
);

  localparam int unsigned ProvW = $clog2(TageTables);

  typedef struct packed {
    tage_base_idx_t                  base_idx;
    tage_row_idx_t [TageTables-1:0]  idx;
    tage_tag_t     [TageTables-1:0]  tag;
    elm_parcel_idx_t                 slot;
    logic                            taken;
    tage_rec_t                       rec;
  } upd_t;

  // ---------------------------------------------------------------------------------------------
  // U0: rows and tags of the branch, record
  // ---------------------------------------------------------------------------------------------
  upd_t u0;
  logic u0_valid;

  always_comb begin
    u0          = '0;
    u0.base_idx = tage_base_index(train_pc_i[11:4]);
    for (int unsigned t = 0; t < TageTables; t++) begin
      u0.idx[t] = tage_index(t, train_pc_i[17:4], train_hist_i, train_path_i);
      u0.tag[t] = tage_tag(t, train_pc_i[19:11], train_hist_i);
    end
    u0.slot  = train_pc_i[3:1];
    u0.taken = train_taken_i;
    u0.rec   = rec_i;
  end

  assign u0_valid = train_valid_i && rec_valid_i && !init_i;

  logic u1_valid_q;
  upd_t u1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_valid_q <= 1'b0;
    end else begin
      u1_valid_q <= u0_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (u0_valid) begin
      u1_q <= u0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // U1: decisions from the record and the useful bits
  // ---------------------------------------------------------------------------------------------
  tage_rec_t                                      rec;
  logic                                           taken;
  logic                                           prov_dir;
  logic                                           prov_weak;
  logic                                           mispred;   // final direction wrong
  logic                                           differ;    // provider and alternate differ
  logic           [TageTables-1:0]                prov_sel;
  logic           [TageTables-1:0]                cand;      // components above the provider
  logic           [TageTables-1:0]                free;      // ... with useful bits 0
  logic           [TageTables-1:0]                alloc;     // the lowest free one
  logic           [TageTables-1:0][TageUW-1:0]    u_cur;
  logic           [TageTables-1:0][TageUW-1:0]    u_new;
  logic           [TageTables-1:0]                u_we;
  tage_u_row_t    [TageTables-1:0][TageRows-1:0]  u_q;
  logic           [TageUseAltW-1:0]               use_alt_q;

  assign rec       = u1_q.rec;
  assign taken     = u1_q.taken;
  assign prov_dir  = rec.ctr[TageCtrW-1];
  assign prov_weak = (rec.ctr == 3'd3) || (rec.ctr == 3'd4);
  assign mispred   = (rec.final_dir != taken);
  assign differ    = rec.hit && (prov_dir != rec.alt_dir);

  always_comb begin
    for (int unsigned t = 0; t < TageTables; t++) begin
      u_cur[t]    = u_q[t][u1_q.idx[t]][u1_q.slot];
      prov_sel[t] = rec.hit && (rec.prov == ProvW'(t));
      cand[t]     = mispred && (!rec.hit || (ProvW'(t) > rec.prov));
      free[t]     = cand[t] && (u_cur[t] == '0);
    end
    alloc = free & ~(free - TageTables'(1));  // lowest set bit
  end

  always_comb begin
    for (int unsigned t = 0; t < TageTables; t++) begin
      u_new[t] = u_cur[t];
      u_we[t]  = 1'b0;
      if (prov_sel[t] && differ) begin
        u_we[t] = 1'b1;
        if (prov_dir == taken) begin
          u_new[t] = (u_cur[t] == '1) ? u_cur[t] : (u_cur[t] + TageUW'(1));
        end else begin
          u_new[t] = (u_cur[t] == '0) ? u_cur[t] : (u_cur[t] - TageUW'(1));
        end
      end else if (alloc[t]) begin
        u_we[t]  = 1'b1;
        u_new[t] = '0;
      end else if (cand[t] && (free == '0)) begin
        u_we[t]  = 1'b1;
        u_new[t] = u_cur[t] - TageUW'(1);  // every candidate is above 0 here
      end
    end
  end

  // Entry writes: the provider's counter from the counter read at the lookup, or the allocated
  // entry; the base counter without a provider.
  logic [1:0] base_ctr;

  assign base_ctr = rec.ctr[1:0];
  assign slot_o   = u1_q.slot;

  always_comb begin
    base_we_o    = u1_valid_q && !rec.hit;
    base_waddr_o = u1_q.base_idx;
    base_wdata_o = base_ctr;
    if (taken && (base_ctr != 2'd3)) begin
      base_wdata_o = base_ctr + 2'd1;
    end else if (!taken && (base_ctr != 2'd0)) begin
      base_wdata_o = base_ctr - 2'd1;
    end
    for (int unsigned t = 0; t < TageTables; t++) begin
      we_o[t]        = u1_valid_q && (prov_sel[t] || alloc[t]);
      waddr_o[t]     = u1_q.idx[t];
      wdata_o[t].tag = u1_q.tag[t];
      if (alloc[t]) begin
        wdata_o[t].ctr = taken ? 3'd4 : 3'd3;
      end else if (taken && (rec.ctr != '1)) begin
        wdata_o[t].ctr = rec.ctr + TageCtrW'(1);
      end else if (!taken && (rec.ctr != '0)) begin
        wdata_o[t].ctr = rec.ctr - TageCtrW'(1);
      end else begin
        wdata_o[t].ctr = rec.ctr;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Alternate-use counter, update count and useful bits (with the periodic reset)
  // ---------------------------------------------------------------------------------------------
  logic [TageTickW-1:0] tick_q;
  logic                 phase_q;   // the next periodic reset clears the LSB
  logic                 u_reset;   // periodic reset after this update
  logic [TageUW-1:0]    u_keep;    // bits kept by the reset of this cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_alt_q <= TageUseAltInit;
      tick_q    <= '0;
      phase_q   <= 1'b0;
    end else if (u1_valid_q) begin
      tick_q <= tick_q + TageTickW'(1);
      if (u_reset) begin
        phase_q <= !phase_q;
      end
      if (prov_weak && differ) begin
        if ((rec.alt_dir == taken) && (use_alt_q != '1)) begin
          use_alt_q <= use_alt_q + TageUseAltW'(1);
        end else if ((rec.alt_dir != taken) && (use_alt_q != '0)) begin
          use_alt_q <= use_alt_q - TageUseAltW'(1);
        end
      end
    end
  end

  assign u_reset = u1_valid_q && (tick_q == '1);
  assign u_keep  = init_i ? '0 : !u_reset ? '1 : phase_q ? 2'b10 : 2'b01;

  // Useful-bit flops: no reset, cleared during the reset sweep (init_i).
  for (genvar t = 0; t < TageTables; t++) begin : gen_u_table
    for (genvar r = 0; r < TageRows; r++) begin : gen_u_row
      logic row_we;

      assign row_we = u1_valid_q && u_we[t] && (u1_q.idx[t] == TageRowW'(r));

      always_ff @(posedge clk_i) begin
        for (int unsigned q = 0; q < FetchParcels; q++) begin
          if (row_we && (u1_q.slot == ParcelIdxW'(q))) begin
            u_q[t][r][q] <= u_new[t] & u_keep;
          end else if (init_i || u_reset) begin
            u_q[t][r][q] <= u_q[t][r][q] & u_keep;
          end
        end
      end
    end
  end

  assign use_alt_o = use_alt_q[TageUseAltW-1];

  logic unused_bits;

  assign unused_bits = ^train_pc_i;

`ifndef SYNTHESIS
  a_alloc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alloc))
  else $error("elm_tage_update: more than one allocation");

  a_prov_not_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (prov_sel & alloc) == '0)
  else $error("elm_tage_update: allocation into the provider");

  a_prov_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(prov_sel))
  else $error("elm_tage_update: more than one provider");

  a_no_write_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_i |-> (!base_we_o && (we_o == '0)))
  else $error("elm_tage_update: table write during the reset sweep");
`endif

endmodule
