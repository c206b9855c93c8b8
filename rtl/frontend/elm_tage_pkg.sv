// elm_tage_pkg: sizes, history lengths and hash functions of the TAGE direction predictor
// (elm_tage), as the TAGE chapter of the specification gives them: a base table of two-bit
// counters and four tagged components, rows of one entry per parcel, geometric global-history
// lengths and a path history. Also the provider and alternate choice of the F1 prediction and
// the prediction record that carries it to the update.
package elm_tage_pkg;

  import elm_pkg::*;

  localparam int unsigned TageTables = 4;  // tagged components T1 to T4
  localparam int unsigned TageBaseRows = 256;
  localparam int unsigned TageBaseRowW = 8;
  localparam int unsigned TageRows = 128;  // per tagged component
  localparam int unsigned TageRowW = 7;
  localparam int unsigned TageTagW = 9;
  localparam int unsigned TageCtrW = 3;
  localparam int unsigned TageUW = 2;  // useful bits
  localparam int unsigned TageHistW = 64;  // longest global history
  localparam int unsigned TagePathW = 16;  // path history
  localparam int unsigned TagePosW = 8;  // history-ring position
  localparam int unsigned TageRingEntries = 1 << TagePosW;
  localparam int unsigned TageUseAltW = 4;
  localparam int unsigned TageTickW = 13;  // updates between useful-bit resets: 2**TageTickW
  localparam int unsigned TageRecKeyW = 5;  // record table: indexed by the low position bits
  localparam int unsigned TageRecEntries = 1 << TageRecKeyW;

  // Storage of the tables (bits), as written in the specification
  localparam int unsigned TageBaseBits = TageBaseRows * FetchParcels * 2;
  localparam int unsigned TageTaggedBits = TageTables * TageRows * FetchParcels *
      (TageTagW + TageCtrW);
  localparam int unsigned TageUsefulBits = TageTables * TageRows * FetchParcels * TageUW;
  localparam int unsigned TageStorageBits = TageBaseBits + TageTaggedBits + TageUsefulBits;

  localparam logic [1:0] TageBaseInit = 2'd2;  // weakly taken
  localparam logic [TageCtrW-1:0] TageCtrInit = 3'd4;
  localparam logic [TageUseAltW-1:0] TageUseAltInit = 4'd8;

  typedef logic [TageHistW-1:0] tage_hist_t;
  typedef logic [TagePathW-1:0] tage_path_t;
  typedef logic [TagePosW-1:0] tage_pos_t;
  typedef logic [TageRowW-1:0] tage_row_idx_t;
  typedef logic [TageBaseRowW-1:0] tage_base_idx_t;
  typedef logic [TageTagW-1:0] tage_tag_t;

  // One tagged entry; a row holds FetchParcels of them (parcel 0 in the low bits).
  typedef struct packed {
    tage_tag_t             tag;
    logic [TageCtrW-1:0]   ctr;
  } tage_entry_t;

  typedef tage_entry_t [FetchParcels-1:0] tage_row_t;
  typedef logic [FetchParcels-1:0][1:0] tage_base_row_t;
  typedef logic [FetchParcels-1:0][TageUW-1:0] tage_u_row_t;

  // Global-history length of component t (0 is T1).
  function automatic int unsigned tage_hist_len(int unsigned t);
    int unsigned l;
    case (t)
      0: l = 5;
      1: l = 12;
      2: l = 27;
      default: l = 64;
    endcase
    return l;
  endfunction

  // XOR of the w-bit chunks of x[len-1:0] (at most 16 bits wide).
  function automatic logic [15:0] tage_fold(tage_hist_t x, int unsigned len, int unsigned w);
    logic [15:0] r;
    r = '0;
    for (int unsigned i = 0; i < TageHistW; i++) begin
      if (i < len) begin
        r[i%w] = r[i%w] ^ x[i];
      end
    end
    return r;
  endfunction

  // The hash functions take the packet-address bits they use (a[k] is address bit k).
  function automatic tage_base_idx_t tage_base_index(logic [11:4] a);
    return a[11:4];
  endfunction

  function automatic tage_row_idx_t tage_index(int unsigned t, logic [17:4] a, tage_hist_t h,
                                               tage_path_t p);
    int unsigned l;
    int unsigned pl;
    l  = tage_hist_len(t);
    pl = (l < TagePathW) ? l : TagePathW;
    return a[10:4] ^ a[17:11] ^ TageRowW'(tage_fold(
        h, l, TageRowW
    )) ^ TageRowW'(tage_fold(
        TageHistW'(p), pl, TageRowW
    ));
  endfunction

  function automatic tage_tag_t tage_tag(int unsigned t, logic [19:11] a, tage_hist_t h);
    int unsigned l;
    l = tage_hist_len(t);
    return a[19:11] ^ TageTagW'(tage_fold(
        h, l, TageTagW
    )) ^ TageTagW'({tage_fold(
        h, l, TageTagW - 1
    ), 1'b0});
  endfunction

  // Provider and alternate of one parcel.
  typedef struct packed {
    logic                          hit;        // some component hits
    logic [$clog2(TageTables)-1:0] prov;       // the one with the longest history
    logic [TageCtrW-1:0]           prov_ctr;
    logic                          prov_dir;
    logic                          prov_weak;  // provider counter 3 or 4
    logic                          alt_dir;    // next hit below, else the base
    logic                          final_dir;
  } tage_choice_t;

  // Prediction record of one parcel, carried from the lookup (F2) to the update: provider (if
  // any), the counter the lookup read (the provider's, else the base counter), the alternate
  // prediction and the final direction.
  typedef struct packed {
    logic                          hit;
    logic [$clog2(TageTables)-1:0] prov;
    logic [TageCtrW-1:0]           ctr;        // provider counter, else {0, base counter}
    logic                          alt_dir;
    logic                          final_dir;
  } tage_rec_t;

  typedef tage_rec_t [FetchParcels-1:0] tage_pkt_rec_t;

  // Record-table entry of one packet: written in F2 at the packet's history position.
  typedef struct packed {
    logic                              valid;
    logic [TagePosW-TageRecKeyW-1:0]   pos_hi;  // position bits above the table index
    tage_pkt_rec_t                     rec;
  } tage_rec_entry_t;

  function automatic tage_choice_t tage_choose(logic [TageTables-1:0] hit,
                                               logic [TageTables-1:0][TageCtrW-1:0] ctr,
                                               logic base_dir, logic use_alt);
    tage_choice_t c;
    c = '0;
    c.alt_dir = base_dir;
    c.prov_dir = base_dir;
    for (int unsigned t = 0; t < TageTables; t++) begin
      if (hit[t]) begin
        c.alt_dir  = c.hit ? c.prov_dir : base_dir;
        c.hit      = 1'b1;
        c.prov      = ($clog2(TageTables))'(t);
        c.prov_ctr  = ctr[t];
        c.prov_dir  = ctr[t][TageCtrW-1];
        c.prov_weak = (ctr[t] == 3'd3) || (ctr[t] == 3'd4);
      end
    end
    if (!c.hit) begin
      c.final_dir = base_dir;
    end else if (c.prov_weak && use_alt) begin
      c.final_dir = c.alt_dir;
    end else begin
      c.final_dir = c.prov_dir;
    end
    return c;
  endfunction

endpackage
