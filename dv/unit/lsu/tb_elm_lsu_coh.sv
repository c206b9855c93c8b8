// tb_elm_lsu_coh: read-read coherence check of the LSU unit testbench's snoop test, written
// from RVWMO's preserved program order (two loads of the same byte with no store to it in
// between are ordered when they return values of different writes). Another agent writes
// whole lines of the shared window, each byte of a line taking the line's next version
// number; this hart only loads there. At retirement, in program order, every byte a load
// returns must be a version not older than the one the previous load of that byte returned,
// and not newer than the version the line holds at that time.
class tb_elm_lsu_coh;
  int unsigned last_seen[longint unsigned];
  int unsigned n_checked;
  int unsigned n_newer;

  function new();
    n_checked = 0;
    n_newer = 0;
  endfunction

  // Returns the number of bytes in error (0 when the load is consistent).
  function int unsigned check(longint unsigned addr, int unsigned size_log2, longint unsigned value,
                              int unsigned line_version[int unsigned],
                              longint unsigned window_base);
    int unsigned bad;
    bad = 0;
    for (int unsigned b = 0; b < (1 << size_log2); b++) begin
      automatic longint unsigned a = addr + longint'(b);
      automatic int unsigned v = int'(value >> (8 * b)) & 32'hff;
      automatic int unsigned l = int'((a - window_base) >> 6);
      automatic int unsigned prev = last_seen.exists(a) ? last_seen[a] : 0;
      if (v < prev) begin
        $display("ERROR coherence: byte %h read version %0d after version %0d", a, v, prev);
        bad++;
      end
      if (v > line_version[l]) begin
        $display("ERROR coherence: byte %h read version %0d, the line holds %0d", a, v,
                 line_version[l]);
        bad++;
      end
      if (v > prev) n_newer++;
      last_seen[a] = v;
    end
    n_checked++;
    return bad;
  endfunction
endclass
