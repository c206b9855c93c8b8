// elm_tage_update: update of the TAGE tables by resolved conditional branches. A training
// request computes the base row, the rows and tags of the components (from the branch's
// lookup history) and enters the update queue. U0: the head entry reads every table in a cycle
// without a lookup (the read ports are shared with F0). U1: provider, alternate and final
// direction from the rows read (a row written in the U0 cycle is forwarded), then the counter,
// useful-bit, alternate-counter and allocation updates of the TAGE chapter and one row write
// per table. The useful bits are flops here (read at U1, cleared in one cycle by the periodic
// reset and during the reset sweep).
// Latency: a request is written two cycles after it reaches the queue head with a free read
// port. Handshakes: busy_o is raised with three entries queued (fetch requests stop, so the read
// ports free up); requests are dropped during init_i.
module elm_tage_update
  import elm_pkg::*;
  import elm_fe_pkg::*;
  import elm_tage_pkg::*;
(
    // Clock and reset
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       init_i,       // reset sweep
    output logic                                       busy_o,       // queue nearly full
    // Training request (branch resolution)
    input  logic                                       train_valid_i,
    input  elm_pc_t                                    train_pc_i,   // branch's last parcel
    input  logic                                       train_taken_i,
    input  tage_hist_t                                 train_hist_i,
    input  tage_path_t                                 train_path_i,
    // Table reads (U0 request, U1 data), in cycles without a lookup
    input  logic                                       lookup_i,     // read ports used by F0
    output logic                                       rd_valid_o,
    output tage_base_idx_t                             rd_base_idx_o,
    output tage_row_idx_t  [TageTables-1:0]            rd_idx_o,
    input  tage_base_row_t                             base_row_i,
    input  tage_row_t      [TageTables-1:0]            row_i,
    // Table writes (U1)
    output logic                                       base_we_o,
    output tage_base_idx_t                             base_waddr_o,
    output tage_base_row_t                             base_wdata_o,
    output logic           [TageTables-1:0]            we_o,
    output tage_row_idx_t  [TageTables-1:0]            waddr_o,
    output tage_row_t      [TageTables-1:0]            wdata_o,
    // Alternate-use counter MSB (F1 prediction)
    output logic                                       use_alt_o
);

  localparam int unsigned ProvW = $clog2(TageTables);
  localparam int unsigned UqCntW = $clog2(TageUqDepth + 1);

  typedef struct packed {
    tage_base_idx_t                  base_idx;
    tage_row_idx_t [TageTables-1:0]  idx;
    tage_tag_t     [TageTables-1:0]  tag;
    elm_parcel_idx_t                 slot;
    logic                            taken;
  } uq_entry_t;

  // ---------------------------------------------------------------------------------------------
  // Update queue
  // ---------------------------------------------------------------------------------------------
  uq_entry_t         push_e;
  uq_entry_t         head_e;
  logic              head_valid;
  logic              pop;
  logic              push_ready;
  logic [UqCntW-1:0] uq_count;

  always_comb begin
    push_e          = '0;
    push_e.base_idx = tage_base_index(train_pc_i[11:4]);
    for (int unsigned t = 0; t < TageTables; t++) begin
      push_e.idx[t] = tage_index(t, train_pc_i[17:4], train_hist_i, train_path_i);
      push_e.tag[t] = tage_tag(t, train_pc_i[19:11], train_hist_i);
    end
    push_e.slot  = train_pc_i[3:1];
    push_e.taken = train_taken_i;
  end

  assign pop = head_valid && !lookup_i && !init_i;

  elm_fifo #(
      .T          (uq_entry_t),
      .Depth      (TageUqDepth),
      .FallThrough(1'b0),
      .CheckIn    (1'b0)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (train_valid_i && !init_i),
      .in_ready_o (push_ready),
      .in_data_i  (push_e),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head_e),
      .count_o    (uq_count)
  );

  assign busy_o        = (32'(uq_count) >= TageUqDepth - 1);
  assign rd_valid_o    = pop;
  assign rd_base_idx_o = head_e.base_idx;
  assign rd_idx_o      = head_e.idx;

  // ---------------------------------------------------------------------------------------------
  // U1: rows read (with forwarding of the previous cycle's writes), choice
  // ---------------------------------------------------------------------------------------------
  logic                            u1_valid_q;
  uq_entry_t                       u1_q;
  logic                            fwd_base_q;
  tage_base_idx_t                  fwd_base_idx_q;
  tage_base_row_t                  fwd_base_row_q;
  logic           [TageTables-1:0] fwd_q;
  tage_row_idx_t  [TageTables-1:0] fwd_idx_q;
  tage_row_t      [TageTables-1:0] fwd_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_valid_q <= 1'b0;
      fwd_base_q <= 1'b0;
      fwd_q      <= '0;
    end else begin
      u1_valid_q <= pop;
      fwd_base_q <= base_we_o;
      fwd_q      <= we_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      u1_q <= head_e;
    end
    if (base_we_o) begin
      fwd_base_idx_q <= base_waddr_o;
      fwd_base_row_q <= base_wdata_o;
    end
    for (int unsigned t = 0; t < TageTables; t++) begin
      if (we_o[t]) begin
        fwd_idx_q[t] <= waddr_o[t];
        fwd_row_q[t] <= wdata_o[t];
      end
    end
  end

  tage_base_row_t                                 base_row;
  tage_row_t      [TageTables-1:0]                row;
  logic           [TageTables-1:0]                hit;
  logic           [TageTables-1:0][TageCtrW-1:0]  ctr;
  logic           [TageTables-1:0][TageUW-1:0]    u_cur;
  logic           [1:0]                           base_ctr;
  tage_choice_t                                   ch;
  tage_u_row_t    [TageTables-1:0][TageRows-1:0]  u_q;
  logic           [TageUseAltW-1:0]               use_alt_q;

  assign base_row = (fwd_base_q && (fwd_base_idx_q == u1_q.base_idx)) ? fwd_base_row_q :
      base_row_i;
  assign base_ctr = base_row[u1_q.slot];

  always_comb begin
    for (int unsigned t = 0; t < TageTables; t++) begin
      row[t]   = (fwd_q[t] && (fwd_idx_q[t] == u1_q.idx[t])) ? fwd_row_q[t] : row_i[t];
      hit[t]   = (row[t][u1_q.slot].tag == u1_q.tag[t]);
      ctr[t]   = row[t][u1_q.slot].ctr;
      u_cur[t] = u_q[t][u1_q.idx[t]][u1_q.slot];
    end
  end

  assign ch = tage_choose(hit, ctr, base_ctr[1], use_alt_q[TageUseAltW-1]);

  // ---------------------------------------------------------------------------------------------
  // U1: updates
  // ---------------------------------------------------------------------------------------------
  logic                              taken;
  logic                              mispred;     // final direction wrong
  logic                              differ;      // provider and alternate differ
  logic [TageTables-1:0]             cand;        // components above the provider
  logic [TageTables-1:0]             free;        // ... with useful bits 0
  logic [TageTables-1:0]             alloc;       // the lowest free one
  logic [TageTables-1:0]             prov_sel;
  logic [TageTables-1:0][TageUW-1:0] u_new;
  logic [TageTables-1:0]             u_we;

  assign taken   = u1_q.taken;
  assign mispred = (ch.final_dir != taken);
  assign differ  = ch.hit && (ch.prov_dir != ch.alt_dir);

  always_comb begin
    for (int unsigned t = 0; t < TageTables; t++) begin
      prov_sel[t] = ch.hit && (ch.prov == ProvW'(t));
      cand[t]     = mispred && (!ch.hit || (ProvW'(t) > ch.prov));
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
        if (ch.prov_dir == taken) begin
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

  // Row writes: the provider's counter, or the allocated entry; the base without a provider.
  always_comb begin
    base_we_o    = 1'b0;
    base_waddr_o = u1_q.base_idx;
    base_wdata_o = base_row;
    if (u1_valid_q && !ch.hit) begin
      base_we_o = 1'b1;
      if (taken && (base_ctr != 2'd3)) begin
        base_wdata_o[u1_q.slot] = base_ctr + 2'd1;
      end else if (!taken && (base_ctr != 2'd0)) begin
        base_wdata_o[u1_q.slot] = base_ctr - 2'd1;
      end
    end
    for (int unsigned t = 0; t < TageTables; t++) begin
      we_o[t]    = 1'b0;
      waddr_o[t] = u1_q.idx[t];
      wdata_o[t] = row[t];
      if (u1_valid_q && prov_sel[t]) begin
        we_o[t] = 1'b1;
        if (taken && (ctr[t] != '1)) begin
          wdata_o[t][u1_q.slot].ctr = ctr[t] + TageCtrW'(1);
        end else if (!taken && (ctr[t] != '0)) begin
          wdata_o[t][u1_q.slot].ctr = ctr[t] - TageCtrW'(1);
        end
      end else if (u1_valid_q && alloc[t]) begin
        we_o[t]                   = 1'b1;
        wdata_o[t][u1_q.slot].tag = u1_q.tag[t];
        wdata_o[t][u1_q.slot].ctr = taken ? 3'd4 : 3'd3;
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
      if (ch.hit && ch.prov_weak && differ) begin
        if ((ch.alt_dir == taken) && (use_alt_q != '1)) begin
          use_alt_q <= use_alt_q + TageUseAltW'(1);
        end else if ((ch.alt_dir != taken) && (use_alt_q != '0)) begin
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

  // The queue never refuses a request: busy_o stops the lookups that would keep it full.
  logic unused_bits;

  assign unused_bits = ^train_pc_i;

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (train_valid_i && !init_i) |-> push_ready)
  else $error("elm_tage_update: training request with the update queue full");

  a_no_read_with_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |-> !lookup_i)
  else $error("elm_tage_update: update read in a lookup cycle");

  a_alloc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alloc))
  else $error("elm_tage_update: more than one allocation");

  a_prov_not_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (prov_sel & alloc) == '0)
  else $error("elm_tage_update: allocation into the provider");
`endif

endmodule
