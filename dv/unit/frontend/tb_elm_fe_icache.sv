// tb_elm_fe_icache: behavioral I-cache behind the fetch port of elm_frontend, serving the
// image of a tb_elm_fe_program. Contract (unit interfaces chapter): one 16-byte aligned request
// per cycle (valid/ready), responses in request order, two cycles after the request on a hit,
// later on a miss (random extra latency; the line is then present); ic_flush_o drops every
// request accepted before its cycle (no response, also none in the flush cycle itself), the
// request accepted in the flush cycle is kept. Predecode per parcel as elm_pkg's
// elm_predecode, with cf CfNone for a 32-bit start in the last parcel of a line. Requests to
// the 4 KB at fault_base answer with an access fault.
package tb_elm_fe_icache_pkg;

  import elm_pkg::*;
  import tb_elm_fe_program_pkg::*;

  typedef struct {
    elm_pc_t     vaddr;
    int unsigned due;   // first cycle the response may be given
    bit          miss;
  } tb_ic_req_t;

  class tb_elm_fe_icache;
    tb_elm_fe_program prog;
    tb_ic_req_t       q       [$];
    bit               present [elm_pc_t];  // line addresses
    // Knobs
    int unsigned      p_ready;   // percent of cycles with ready high
    int unsigned      p_evict;   // per mille of cycles evicting a random present line
    int unsigned      miss_min;
    int unsigned      miss_max;
    int unsigned      max_pend;
    elm_pc_t          fault_base;  // requests in [fault_base, fault_base + 4 KB) fault
    // Statistics
    int unsigned      n_req;
    int unsigned      n_miss;
    int unsigned      n_rsp;
    int unsigned      n_dropped;
    int unsigned      errors;

    function new(tb_elm_fe_program image);
      prog      = image;
      p_ready   = 100;
      p_evict   = 0;
      miss_min  = 4;
      miss_max  = 20;
      max_pend  = 6;
      fault_base = '1;
      n_req     = 0;
      n_miss    = 0;
      n_rsp     = 0;
      n_dropped = 0;
      errors    = 0;
    endfunction

    static function elm_pc_t line_of(elm_pc_t a);
      return a & ~(elm_pc_t'(LineBytes) - 1);
    endfunction

    function bit ready();
      if (q.size() >= max_pend) return 1'b0;
      return $urandom_range(99) < p_ready;
    endfunction

    // Response of the cycle, if the oldest request is due.
    function bit rsp_due(int unsigned cycle);
      return (q.size() > 0) && (q[0].due <= cycle);
    endfunction

    function elm_ic_rsp_t make_rsp(elm_pc_t vaddr);
      elm_ic_rsp_t r;
      r       = '0;
      r.vaddr = vaddr;
      if ((vaddr >= fault_base) && (vaddr < fault_base + 4096)) begin
        r.fault = 1'b1;
        r.cause = elm_isa_pkg::ExcInstrAccess;
        return r;
      end
      for (int i = 0; i < FetchParcels; i++) begin
        elm_pc_t     a;
        logic [15:0] cur;
        logic [15:0] nxt;
        bit          same_line;
        a         = vaddr + elm_pc_t'(2 * i);
        cur       = prog.parcel(a);
        same_line = line_of(a + 2) == line_of(a);
        nxt       = same_line ? prog.parcel(a + 2) : 16'h0;
        r.data[16*i+:16] = cur;
        r.pdc[i] = elm_predecode({nxt, cur});
        if (!same_line && r.pdc[i].is32) r.pdc[i].cf = CfNone;
      end
      return r;
    endfunction

    // End of a cycle: response given, flush, request accepted (in this order).
    function void update(int unsigned cycle, bit rsp_given, bit flush, bit req_fire,
                         elm_pc_t req_vaddr);
      if (rsp_given) begin
        void'(q.pop_front());
        n_rsp++;
      end
      if (flush) begin
        n_dropped += q.size();
        q.delete();
      end
      if ((p_evict > 0) && ($urandom_range(999) < p_evict) && (present.size() > 0)) begin
        elm_pc_t keys[$];
        foreach (present[k]) keys.push_back(k);
        present.delete(keys[$urandom_range(keys.size()-1)]);
      end
      if (req_fire) begin
        tb_ic_req_t r;
        if (req_vaddr[3:0] != 4'h0) begin
          $display("ERROR %0t: I-cache request %h is not packet aligned", $time, req_vaddr);
          errors++;
        end
        r.vaddr = req_vaddr & ~(elm_pc_t'(FetchBytes) - 1);
        r.miss  = !present.exists(line_of(r.vaddr));
        r.due   = cycle + 2;
        if (r.miss) begin
          r.due = r.due + $urandom_range(miss_max, miss_min);
          present[line_of(r.vaddr)] = 1'b1;
          n_miss++;
        end
        // In order: never before the previous response
        if ((q.size() > 0) && (r.due <= q[$].due)) r.due = q[$].due + 1;
        q.push_back(r);
        n_req++;
      end
    endfunction

  endclass

endpackage
