// tb_elm_tage_model: reference model of the TAGE direction predictor, written from the TAGE
// chapter of the specification (sizes, hashes, prediction, update and useful-bit reset), in
// integer arithmetic. It holds the tables and the architectural history (directions and path
// bits, most recent first); the testbench gives it each lookup and each update in the order
// the design sees them. A lookup returns the prediction record of every parcel; the update of a
// branch works from its record (the state read at the lookup), as the specification says,
// and from the useful bits as they are at the update.
class tb_elm_tage_model;

  // Prediction record of one parcel (valid: the branch has one and updates)
  typedef struct {
    bit valid;
    int prov;      // -1: no component hits
    int ctr;       // the provider's counter, else the base counter
    bit alt_dir;
    bit final_dir;
  } rec_t;

  localparam int Comps = 4;
  localparam int Rows = 128;
  localparam int BaseRows = 256;
  localparam int Parcels = 8;
  localparam int TagBits = 9;
  localparam int HistBits = 64;
  localparam int PathBits = 16;
  localparam int Period = 8192;
  localparam int Len[Comps] = '{5, 12, 27, 64};

  int base[BaseRows][Parcels];
  int tag[Comps][Rows][Parcels];
  int ctr[Comps][Rows][Parcels];
  int u[Comps][Rows][Parcels];
  int use_alt;
  int updates;
  int resets;

  // architectural history: hist[0], path[0] most recent
  bit hist[HistBits];
  bit path[PathBits];

  function new();
    reset();
  endfunction

  function void reset();
    foreach (base[r, q]) base[r][q] = 2;
    foreach (tag[c, r, q]) begin
      tag[c][r][q] = 0;
      ctr[c][r][q] = 4;
      u[c][r][q]   = 0;
    end
    use_alt = 8;
    updates = 0;
    resets  = 0;
    clear_history();
  endfunction

  function void clear_history();
    foreach (hist[i]) hist[i] = 1'b0;
    foreach (path[i]) path[i] = 1'b0;
  endfunction

  // One history bit with its path bit (bit 4 of its packet's address).
  function void push(bit d, longint unsigned pkt_addr);
    for (int i = HistBits - 1; i > 0; i--) hist[i] = hist[i-1];
    for (int i = PathBits - 1; i > 0; i--) path[i] = path[i-1];
    hist[0] = d;
    path[0] = pkt_addr[4];
  endfunction

  // n history bits of one packet: n - 1 zeros, then t.
  function void push_run(int n, bit t, longint unsigned pkt_addr);
    for (int k = 0; k < n; k++) push((k == n - 1) ? t : 1'b0, pkt_addr);
  endfunction

  function longint unsigned hist_vec();
    longint unsigned v = 0;
    for (int i = 0; i < HistBits; i++) if (hist[i]) v |= (64'd1 << i);
    return v;
  endfunction

  function int path_vec();
    int v = 0;
    for (int i = 0; i < PathBits; i++) if (path[i]) v |= (1 << i);
    return v;
  endfunction

  static function int fold(longint unsigned x, int len, int w);
    int r = 0;
    for (int c = 0; c < len; c += w) begin
      int chunk = 0;
      for (int b = 0; b < w; b++) if ((c + b < len) && x[c+b]) chunk |= (1 << b);
      r ^= chunk;
    end
    return r;
  endfunction

  static function int bits(longint unsigned a, int hi, int lo);
    return int'((a >> lo) & ((64'd1 << (hi - lo + 1)) - 1));
  endfunction

  static function int row_of(int c, longint unsigned a, longint unsigned h, int p);
    int pl = (Len[c] < PathBits) ? Len[c] : PathBits;
    return bits(a, 10, 4) ^ bits(a, 17, 11) ^ fold(h, Len[c], 7) ^ fold(longint'(p), pl, 7);
  endfunction

  static function int tag_of(int c, longint unsigned a, longint unsigned h);
    return (bits(a, 19, 11) ^ fold(h, Len[c], TagBits) ^ (fold(h, Len[c], TagBits - 1) << 1)) &
        ((1 << TagBits) - 1);
  endfunction

  // Provider, alternate and final direction of parcel q of the packet at a.
  function void choose(longint unsigned a, longint unsigned h, int p, int q, output int prov,
                       output bit prov_dir, output bit alt_dir, output bit is_weak,
                       output bit final_dir);
    int  alt;
    bit  base_dir;
    base_dir = (base[bits(a, 11, 4)][q] >= 2);
    prov = -1;
    alt = -1;
    for (int c = Comps - 1; c >= 0; c--) begin
      if (tag[c][row_of(c, a, h, p)][q] == tag_of(c, a, h)) begin
        if (prov < 0) prov = c;
        else if (alt < 0) alt = c;
      end
    end
    prov_dir = base_dir;
    alt_dir = base_dir;
    is_weak = 1'b0;
    if (alt >= 0) alt_dir = (ctr[alt][row_of(alt, a, h, p)][q] >= 4);
    if (prov >= 0) begin
      int v = ctr[prov][row_of(prov, a, h, p)][q];
      prov_dir = (v >= 4);
      is_weak = (v == 3) || (v == 4);
    end
    if (prov < 0) final_dir = base_dir;
    else if (is_weak && (use_alt >= 8)) final_dir = alt_dir;
    else final_dir = prov_dir;
  endfunction

  // Final and base directions of every parcel of the packet at a with history (h, p).
  function void predict(longint unsigned a, longint unsigned h, int p, output bit [7:0] fin,
                        output bit [7:0] bas, output rec_t rec[8]);
    for (int q = 0; q < Parcels; q++) begin
      int prov;
      bit pd, ad, wk, fd;
      choose(a, h, p, q, prov, pd, ad, wk, fd);
      fin[q] = fd;
      bas[q] = (base[bits(a, 11, 4)][q] >= 2);
      rec[q].valid     = 1'b1;
      rec[q].prov      = prov;
      rec[q].ctr       = (prov >= 0) ? ctr[prov][row_of(prov, a, h, p)][q] :
          base[bits(a, 11, 4)][q];
      rec[q].alt_dir   = ad;
      rec[q].final_dir = fd;
    end
  endfunction

  // Update by a resolved branch whose last parcel is at address a (its packet's history h, p)
  // with the record r of its parcel; a branch without a record does not update.
  function void update(longint unsigned a, bit taken, longint unsigned h, int p, rec_t r);
    int q = bits(a, 3, 1);
    int prov = r.prov;
    bit pd = (r.ctr >= 4);
    bit wk = (r.ctr == 3) || (r.ctr == 4);
    bit ad = r.alt_dir;
    if (!r.valid) return;
    if (prov >= 0) begin
      int row = row_of(prov, a, h, p);
      int v = r.ctr;
      if (taken && v < 7) v++;
      if (!taken && v > 0) v--;
      tag[prov][row][q] = tag_of(prov, a, h);
      ctr[prov][row][q] = v;
      if (wk && (pd != ad)) begin
        if (ad == taken) begin
          if (use_alt < 15) use_alt++;
        end else if (use_alt > 0) use_alt--;
      end
      if (pd != ad) begin
        if (pd == taken) begin
          if (u[prov][row][q] < 3) u[prov][row][q]++;
        end else if (u[prov][row][q] > 0) u[prov][row][q]--;
      end
    end else begin
      int v = r.ctr;
      if (taken && v < 3) v++;
      if (!taken && v > 0) v--;
      base[bits(a, 11, 4)][q] = v;
    end
    if ((r.final_dir != taken) && (prov < Comps - 1)) begin
      int first = -1;
      for (int c = prov + 1; c < Comps; c++) begin
        if ((first < 0) && (u[c][row_of(c, a, h, p)][q] == 0)) first = c;
      end
      if (first >= 0) begin
        int row = row_of(first, a, h, p);
        tag[first][row][q] = tag_of(first, a, h);
        ctr[first][row][q] = taken ? 4 : 3;
        u[first][row][q] = 0;
      end else begin
        for (int c = prov + 1; c < Comps; c++) u[c][row_of(c, a, h, p)][q]--;
      end
    end
    updates++;
    if (updates % Period == 0) begin
      foreach (u[c, rr, qq]) u[c][rr][qq] &= (resets % 2 == 0) ? 1 : 2;
      resets++;
    end
  endfunction

endclass
