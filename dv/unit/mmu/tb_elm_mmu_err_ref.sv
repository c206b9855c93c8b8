// tb_elm_mmu_err_ref: the MMU chapter's error-reporting rule, written from the chapter (section
// "Parity, scrub and error records"): which array a record comes from, how long a bad entry
// that no lookup matches may stay unreported, and which stored-word bits are tag fields.
// Arrays: 0 L2 TLB, 1 walk cache, 2 ITLB, 3 DTLB (the order of the testbench's injections).
// Bounds, in cycles from the write of the bad word when no other error is found meanwhile:
//   micro-TLB and walk cache: Entries + 2 (the scrub checks one entry a cycle, the record is
//   registered at the array and leaves the queue one cycle later);
//   L2 TLB: ScrubSets * ScrubGap + 5 after the last lookup or fill (one scrub read every
//   ScrubGap = 8 idle cycles, ScrubSets the sets of the 4 KB array, a read takes 3 cycles to
//   its compare, then the record register and the queue).
// Record source at the MMU's error port: an L2 TLB record names its bad ways in syndrome
// bits 11:0 (never zero); a walk-cache record has them zero.
// Testbench only.
class tb_elm_mmu_err_ref;
  localparam int unsigned ArrL2 = 0;
  localparam int unsigned ArrWc = 1;
  localparam int unsigned ArrItlb = 2;
  localparam int unsigned ArrDtlb = 3;
  localparam int unsigned L2ScrubGap = 8;
  // Walk-cache word (the chapter's layout): ppn 43:0, g 44, asid 60:45, tag 78:61, level 79
  localparam int unsigned WcAsidLsb = 45;
  localparam int unsigned WcTagLsb = 61;

  elm_pkg::elm_cfg_t cfg;

  function new(elm_pkg::elm_cfg_t c);
    cfg = c;
  endfunction

  // Sets of the L2 TLB's 4 KB array (the scrub steps through them)
  function int unsigned l2_sets();
    int unsigned n;
    n = cfg.L2TlbEntries / cfg.L2TlbWays;
    return (n < 2) ? 2 : n;
  endfunction

  function int unsigned bound(int unsigned arr);
    case (arr)
      ArrL2:   return l2_sets() * L2ScrubGap + 5;
      ArrWc:   return cfg.WalkCacheEntries + 2;
      ArrItlb: return cfg.ItlbEntries + 2;
      default: return cfg.DtlbEntries + 2;
    endcase
  endfunction

  // Array of a record on the MMU's error port (0 L2 TLB, 1 walk cache)
  function int unsigned mmu_arr(elm_pkg::elm_err_event_t ev);
    return (ev.syndrome[11:0] != '0) ? ArrL2 : ArrWc;
  endfunction

  // Lowest bit of a field of a packed entry, from a value with only that field set
  function int unsigned lsb_of(logic [255:0] v);
    for (int unsigned i = 0; i < 256; i++) begin
      if (v[i]) return i;
    end
    return 0;
  endfunction

  // The k-th tag-field bit of the stored word of an array (k = 0..3): bits of the page or VPN
  // (low, middle, top of the field) and one ASID bit
  function int unsigned tag_bit(int unsigned arr, int unsigned k);
    elm_pkg::elm_tlb_entry_t   ue;
    elm_pkg::elm_l2tlb_entry_t le;
    int unsigned               page_lsb;
    int unsigned               asid_lsb;
    int unsigned               page_w;
    int unsigned               word_off;
    case (arr)
      ArrL2: begin
        le = '0;
        le.vpn = '1;
        page_lsb = lsb_of(256'(le));
        le = '0;
        le.asid = '1;
        asid_lsb = lsb_of(256'(le));
        page_w = elm_pkg::VpnW;
        word_off = 0;  // the L2 TLB word is {parity, entry}
      end
      ArrWc: begin
        page_lsb = WcTagLsb;
        asid_lsb = WcAsidLsb;
        page_w = elm_pkg::VpnW - elm_pkg::VpnLevelW;
        word_off = 0;
      end
      default: begin
        ue = '0;
        ue.page = '1;
        page_lsb = lsb_of(256'(ue));
        ue = '0;
        ue.asid = '1;
        asid_lsb = lsb_of(256'(ue));
        page_w = elm_pkg::PageNumW;
        word_off = 1;  // the micro-TLB word is {entry, parity}, parity at bit 0
      end
    endcase
    case (k)
      0: return word_off + page_lsb;
      1: return word_off + page_lsb + page_w / 2;
      2: return word_off + page_lsb + page_w - 1;
      default: return word_off + asid_lsb + 3;
    endcase
  endfunction

endclass
