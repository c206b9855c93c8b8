// tb_elm_tage: unit testbench of elm_tage (Application configuration with TAGE) against the
// reference model tb_elm_tage_model. It plays a front end: a packet is looked up (F0), its
// base directions form the F1 history update, its final directions an F3 correction where
// they differ, every branch of the predicted region takes a checkpoint and resolves with its
// actual direction (a mispredict restores the history, with a resumed packet's bits at
// random, then at random chased packets; the next lookup may be in the mispredict or the last
// chase cycle), and flushes clear the history.
// Checked: the base (F1) and final (F2) directions of all 8 parcels of every lookup (made with no
// update in flight), and every table entry, useful bit and the alternate counter after every
// update; the model updates from the record of its own lookup. Bursts of resolutions in
// back-to-back cycles run next to lookups (not compared) that share the tables' cycles.
// Streams: +stream=<file> (lines "<hex pc> <0|1>" of conditional branches in program order,
// each one looked up as its own packet), else a random program of +packets=N packets
// (default 30000) with biased, loop, correlated and fixed branches. Final line:
// "PASS tb_elm_tage" or "FAIL tb_elm_tage: <reason>".
module tb_elm_tage;
  import elm_pkg::*;
  import elm_fe_pkg::*;
  import elm_tage_pkg::*;

  localparam elm_cfg_t Cfg = ElmCfgApplicationTage;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT ports
  logic                    busy;
  logic                    lookup_valid;
  elm_pc_t                 lookup_pc;
  logic [FetchParcels-1:0] base_taken;
  logic [FetchParcels-1:0] base_weak_nt;
  logic [FetchParcels-1:0] pred_weak_nt;
  logic [FetchParcels-1:0] pred_taken;
  logic [GhistW-1:0]       f1_pos;
  logic                    flush;
  logic                    mispredict;
  elm_br_update_t          br_update;
  elm_pc_t                 br_end_pc;
  logic                    rb_hit;
  elm_pc_t                 rb_pc;
  logic [NbrW-1:0]         rb_n_br;
  logic                    rb_t_br;
  logic [GhistW-1:0]       restored_pos;
  logic                    f3_fix;
  logic [GhistW-1:0]       f3_pos;
  elm_pc_t                 f3_pc;
  logic [NbrW-1:0]         f3_n_br;
  logic                    f3_t_br;
  logic [FetchParcels-1:0] f3_btb_br;
  logic                    f3_pred_taken;
  elm_parcel_idx_t         f3_pred_end;
  logic                    chase;
  elm_pc_t                 chase_pc;
  logic [NbrW-1:0]         chase_n_br;
  logic                    chase_t_br;
  logic [GhistW-1:0]       chase_pos;
  logic                    f1_predict;
  elm_pc_t                 f1_pc;
  logic [NbrW-1:0]         f1_n_nt;
  logic [NbrW-1:0]         f1_n;
  logic                    f1_t_br;
  elm_ckpt_take_t          ckpt_take;
  logic                    train_valid;
  elm_pc_t                 train_pc;
  logic                    train_taken;

  elm_tage #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .busy_o        (busy),
      .lookup_valid_i(lookup_valid),
      .lookup_pc_i   (lookup_pc),
      .base_taken_o  (base_taken),
      .base_weak_nt_o(base_weak_nt),
      .pred_taken_o  (pred_taken),
      .pred_weak_nt_o(pred_weak_nt),
      .f1_pos_o      (f1_pos),
      .flush_i       (flush),
      .mispredict_i  (mispredict),
      .br_update_i   (br_update),
      .br_end_pc_i   (br_end_pc),
      .rb_hit_i      (rb_hit),
      .rb_pc_i       (rb_pc),
      .rb_n_br_i     (rb_n_br),
      .rb_t_br_i     (rb_t_br),
      .restored_pos_o(restored_pos),
      .f3_fix_i      (f3_fix),
      .f3_pos_i      (f3_pos),
      .f3_pc_i       (f3_pc),
      .f3_n_br_i     (f3_n_br),
      .f3_t_br_i     (f3_t_br),
      .f3_btb_br_i   (f3_btb_br),
      .f3_pred_taken_i(f3_pred_taken),
      .f3_pred_end_i (f3_pred_end),
      .chase_i       (chase),
      .chase_pc_i    (chase_pc),
      .chase_n_br_i  (chase_n_br),
      .chase_t_br_i  (chase_t_br),
      .chase_pos_o   (chase_pos),
      .f1_predict_i  (f1_predict),
      .f1_pc_i       (f1_pc),
      .f1_n_nt_i     (f1_n_nt),
      .f1_fwd_t_br_i (1'b0),
      .f1_n_i        (f1_n),
      .f1_t_br_i     (f1_t_br),
      .ckpt_take_i   (ckpt_take),
      .train_valid_i (train_valid),
      .train_pc_i    (train_pc),
      .train_taken_i (train_taken)
  );

  tb_elm_tage_model m;
  int unsigned      errors = 0;
  int unsigned      n_lookups = 0;
  int unsigned      n_checked = 0;
  int unsigned      n_updates = 0;
  int unsigned      n_misp = 0;
  int unsigned      n_f3 = 0;
  int unsigned      n_rb = 0;
  int unsigned      n_flush = 0;
  int unsigned      n_final_differs = 0;
  int unsigned      n_busy = 0;
  int unsigned      n_norec = 0;
  int unsigned      n_chase = 0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
    if (errors > 20) begin
      $display("FAIL tb_elm_tage: %0d errors", errors);
      $fatal(1);
    end
  endtask

  task automatic idle_inputs();
    lookup_valid = 1'b0;
    lookup_pc    = '0;
    flush        = 1'b0;
    mispredict   = 1'b0;
    br_update    = '0;
    br_end_pc    = '0;
    rb_hit       = 1'b0;
    rb_pc        = '0;
    rb_n_br      = '0;
    rb_t_br      = 1'b0;
    f3_fix       = 1'b0;
    f3_pos       = '0;
    f3_pc        = '0;
    f3_n_br      = '0;
    f3_t_br      = 1'b0;
    f3_btb_br    = '0;
    f3_pred_taken = 1'b0;
    f3_pred_end  = '0;
    chase        = 1'b0;
    chase_pc     = '0;
    chase_n_br   = '0;
    chase_t_br   = 1'b0;
    f1_predict   = 1'b0;
    f1_pc        = '0;
    f1_n_nt      = '0;
    f1_n         = '0;
    f1_t_br      = 1'b0;
    ckpt_take    = '0;
    train_valid  = 1'b0;
    train_pc     = '0;
    train_taken  = 1'b0;
  endtask

  // One cycle: inputs are driven after the falling edge, outputs read before the rising one.
  task automatic cycle();
    @(posedge clk);
    @(negedge clk);
  endtask

  function automatic bit dut_idle();
    return !u_dut.u_update.u1_valid_q;
  endfunction

  task automatic wait_idle();
    int n = 0;
    while (!dut_idle() || busy) begin
      cycle();
      n++;
      if (n > 1000) begin
        fail("update queue does not drain");
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Table comparison
  // ---------------------------------------------------------------------------------------------
  // Entry of parcel q of row r of component c (a row of the component's RAM holds its
  // eight entries, parcel 0 in the low bits).
  function automatic tage_entry_t dut_entry(int c, int r, int q);
    tage_row_t row;
    case (c)
      0: row = u_dut.gen_table[0].u_ram.gen_flop.mem_q[r];
      1: row = u_dut.gen_table[1].u_ram.gen_flop.mem_q[r];
      2: row = u_dut.gen_table[2].u_ram.gen_flop.mem_q[r];
      3: row = u_dut.gen_table[3].u_ram.gen_flop.mem_q[r];
      default: row = '0;
    endcase
    return row[q];
  endfunction

  function automatic logic [1:0] dut_base(int r, int q);
    logic [1:0] b;
    case (q)
      0: b = u_dut.gen_bank[0].u_base_ram.gen_flop.mem_q[r];
      1: b = u_dut.gen_bank[1].u_base_ram.gen_flop.mem_q[r];
      2: b = u_dut.gen_bank[2].u_base_ram.gen_flop.mem_q[r];
      3: b = u_dut.gen_bank[3].u_base_ram.gen_flop.mem_q[r];
      4: b = u_dut.gen_bank[4].u_base_ram.gen_flop.mem_q[r];
      5: b = u_dut.gen_bank[5].u_base_ram.gen_flop.mem_q[r];
      6: b = u_dut.gen_bank[6].u_base_ram.gen_flop.mem_q[r];
      7: b = u_dut.gen_bank[7].u_base_ram.gen_flop.mem_q[r];
      default: b = '0;
    endcase
    return b;
  endfunction

  task automatic compare_tables(string when);
    int bad = 0;
    for (int r = 0; r < m.BaseRows; r++) begin
      for (int q = 0; q < FetchParcels; q++) begin
        logic [1:0] b = dut_base(r, q);
        if ((int'(b) != m.base[r][q]) && (bad++ < 4)) begin
          fail($sformatf("%s: base[%0d][%0d] = %0d, model %0d", when, r, q, b, m.base[r][q]));
        end
      end
    end
    for (int c = 0; c < m.Comps; c++) begin
      for (int r = 0; r < m.Rows; r++) begin
        tage_row_t row;
        for (int q = 0; q < FetchParcels; q++) row[q] = dut_entry(c, r, q);
        for (int q = 0; q < FetchParcels; q++) begin
          int du = int'(u_dut.u_update.u_q[c][r][q]);
          if (((int'(row[q].tag) != m.tag[c][r][q]) || (int'(row[q].ctr) != m.ctr[c][r][q]) ||
               (du != m.u[c][r][q])) && (
              bad++
              < 4)) begin
            fail($sformatf(
                 "%s: T%0d[%0d][%0d] tag %h ctr %0d u %0d, model tag %h ctr %0d u %0d",
                 when,
                 c + 1,
                 r,
                 q,
                 row[q].tag,
                 row[q].ctr,
                 du,
                 m.tag[c][r][q],
                 m.ctr[c][r][q],
                 m.u[c][r][q]
                 ));
          end
        end
      end
    end
    if ((int'(u_dut.u_update.use_alt_q) != m.use_alt) && (bad++ < 4)) begin
      fail($sformatf("%s: use_alt %0d, model %0d", when, u_dut.u_update.use_alt_q, m.use_alt));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Program of the random stream: packets with up to three branches each
  // ---------------------------------------------------------------------------------------------
  localparam int NumPkts = 96;
  typedef enum int {
    BhBiased,
    BhLoop,
    BhCorr,
    BhFixed
  } beh_e;

  typedef struct {
    int  nbr;
    int  slot[3];
    beh_e beh[3];
    int  arg[3];      // bias percent, loop period, history distance, direction
    int  arg2[3];     // second history distance of a correlated branch
    int  cnt[3];      // loop counter
    int  tgt[3];      // next packet when taken
    int  ft;          // next packet when no branch is taken
  } pkt_t;

  pkt_t            prog[NumPkts];
  longint unsigned pkt_base = 64'h8000_0000;

  function automatic longint unsigned pkt_addr(int i);
    // spread over the index bits, with some far packets that alias in the rows
    return pkt_base + (longint'(i) * 16 * 37) % (1 << 18);
  endfunction

  task automatic make_program();
    for (int i = 0; i < NumPkts; i++) begin
      int s = $urandom_range(0, 5);
      prog[i].nbr = $urandom_range(1, 3);
      prog[i].ft  = $urandom_range(0, NumPkts - 1);
      for (int j = 0; j < 3; j++) begin
        prog[i].slot[j] = s;
        s = s + $urandom_range(1, 2);
        if (s > 7) s = 7;
        prog[i].beh[j]  = beh_e'($urandom_range(0, 3));
        prog[i].arg[j]  = $urandom_range(0, 100);
        prog[i].arg2[j] = $urandom_range(0, 40);
        prog[i].cnt[j]  = 0;
        prog[i].tgt[j]  = $urandom_range(0, NumPkts - 1);
        if (prog[i].beh[j] == BhLoop) prog[i].arg[j] = $urandom_range(2, 12);
        if (prog[i].beh[j] == BhCorr) prog[i].arg[j] = $urandom_range(0, 40);
        if (prog[i].beh[j] == BhFixed) prog[i].arg[j] = $urandom_range(0, 1);
      end
      // distinct slots
      if (prog[i].nbr > 1 && prog[i].slot[1] <= prog[i].slot[0]) prog[i].nbr = 1;
      if (prog[i].nbr > 2 && prog[i].slot[2] <= prog[i].slot[1]) prog[i].nbr = 2;
    end
  endtask

  function automatic bit outcome(int i, int j);
    case (prog[i].beh[j])
      BhBiased: return ($urandom_range(0, 99) < prog[i].arg[j]);
      BhLoop: begin
        prog[i].cnt[j]++;
        if (prog[i].cnt[j] >= prog[i].arg[j]) begin
          prog[i].cnt[j] = 0;
          return 1'b0;
        end
        return 1'b1;
      end
      BhCorr: return m.hist[prog[i].arg[j]] ^ m.hist[prog[i].arg2[j]];
      default: return prog[i].arg[j][0];
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One packet: lookup, F1, F3, checkpoints, resolutions
  // ---------------------------------------------------------------------------------------------
  // A lookup left pending in a mispredict cycle (made there, finished by the next packet).
  bit lookup_pending = 1'b0;
  bit [7:0] pend_fin, pend_bas;  // model
  tb_elm_tage_model::rec_t pend_rec[8];
  bit [7:0] pend_dut_bas;  // design, read in the F1 cycle
  logic [GhistW-1:0] pend_pos;
  bit pend_check;

  // Drives the F0 lookup of addr in the current cycle and returns the model's directions.
  function automatic void model_lookup(longint unsigned addr, output bit [7:0] fin,
                                       output bit [7:0] bas,
                                       output tb_elm_tage_model::rec_t rec[8]);
    m.predict(addr, m.hist_vec(), m.path_vec(), fin, bas, rec);
  endfunction

  // Branches of a packet: slots (ascending) and actual directions (computed when reached).
  // Returns the index of the next packet of the random program (or -1 in stream mode).
  task automatic run_packet(longint unsigned addr, int first, int nbr, int slots[8],
                            bit actual_fixed[8], bit use_fixed, int pi, output int next_pi);
    bit [7:0] fin, bas;
    bit check;
    tb_elm_tage_model::rec_t rec[8];
    longint unsigned h_pkt;
    int p_pkt;
    int n1, n3;
    bit t1, t3;
    int region;          // branches in the final region
    bit dirp[8];         // final (predicted) direction per branch
    logic [GhistW-1:0] pos;
    int misp_j;
    bit act[8];
    bit burst_pkt;       // resolutions back to back, next to lookups
    bit pend_f2;         // the lookup was made in the previous packet's mispredict cycle
    next_pi = -1;

    // F0 (unless the lookup was made in the previous packet's mispredict cycle)
    if (lookup_pending) begin
      fin = pend_fin;
      bas = pend_bas;
      rec = pend_rec;
      check = pend_check;
    end else begin
      check = dut_idle() && !busy;
      model_lookup(addr, fin, bas, rec);
      lookup_valid = 1'b1;
      lookup_pc = elm_pc_t'(addr) | elm_pc_t'(first * 2);
      cycle();
      lookup_valid = 1'b0;
    end
    h_pkt = m.hist_vec();
    p_pkt = m.path_vec();
    n_lookups++;

    // F1: compare the base directions, then the F1 history update from them; the final
    // directions are read in F2 (the cycle after F1)
    begin
      bit [7:0] dbas = lookup_pending ? pend_dut_bas : base_taken;
      bit [7:0] mbwk;  // model: base weakly not taken
      bit pend = lookup_pending;
      pos = lookup_pending ? pend_pos : f1_pos;
      lookup_pending = 1'b0;
      pend_f2 = pend;
      for (int q = 0; q < FetchParcels; q++) begin
        mbwk[q] = (m.base[m.bits(addr, 11, 4)][q] == 1);
      end
      if (check && !pend) begin
        if (base_weak_nt !== mbwk) begin
          fail($sformatf(
               "lookup %0d at %h: base weak not taken %b, model %b",
               n_lookups,
               addr,
               base_weak_nt,
               mbwk
               ));
        end
      end
      if (check) begin
        n_checked++;
        if (dbas !== bas) begin
          fail($sformatf("lookup %0d at %h: base %b, model %b", n_lookups, addr, dbas, bas));
        end
      end else begin
        fail($sformatf("lookup %0d at %h made with an update in flight", n_lookups, addr));
        bas = dbas;
      end
    end
    n1 = 0;
    t1 = 1'b0;
    for (int j = 0; j < nbr; j++) begin
      n1++;
      if (bas[slots[j]]) begin
        t1 = 1'b1;
        break;
      end
    end
    // at random F1 misses the last branch of its region (a BTB miss): F3 corrects it
    if ((n1 > 0) && !t1 && ($urandom_range(0, 9) == 0)) n1--;
    f1_predict = 1'b1;
    f1_pc = elm_pc_t'(addr);
    f1_n = NbrW'(n1);
    f1_n_nt = NbrW'(n1);
    f1_t_br = t1;
    cycle();
    f1_predict = 1'b0;

    // F2: the final directions (held by the design until its next lookup)
    begin
      bit [7:0] dfin = pred_taken;
      bit [7:0] mwk;  // model: final weakly not taken
      for (int q = 0; q < FetchParcels; q++) begin
        mwk[q] = !rec[q].final_dir && ((rec[q].prov >= 0) ? ((rec[q].ctr == 3) ||
            (rec[q].ctr == 4)) : (rec[q].ctr == 1));
      end
      if (check && !pend_f2) begin
        if (pred_weak_nt !== mwk) begin
          fail($sformatf(
               "lookup %0d at %h: weak not taken %b, model %b", n_lookups, addr, pred_weak_nt, mwk
               ));
        end
      end
      if (check) begin
        if (dfin !== fin) begin
          fail($sformatf("lookup %0d at %h: final %b, model %b", n_lookups, addr, dfin, fin));
        end
      end else begin
        fin = dfin;
      end
    end
    // F3 is the cycle after F2 (the record of the packet is written in F2)
    cycle();

    // F3: the final directions
    region = 0;
    t3 = 1'b0;
    for (int j = 0; j < nbr; j++) begin
      region++;
      dirp[j] = fin[slots[j]];
      if (fin[slots[j]]) begin
        t3 = 1'b1;
        break;
      end
    end
    n3 = region;
    if ((n3 != n1) || (t3 != t1)) begin
      n_f3++;
      if (fin != bas) n_final_differs++;
      f3_fix  = 1'b1;
      f3_pos  = pos;
      f3_pc   = elm_pc_t'(addr);
      f3_n_br = NbrW'(n3);
      f3_t_br = t3;
      // the F1 prediction as F3 sees it: the BTB-known branches and the taken one
      f3_btb_br = '0;
      for (int j = 0; j < n1; j++) f3_btb_br[slots[j]] = 1'b1;
      f3_pred_taken = t1;
      f3_pred_end = t1 ? elm_parcel_idx_t'(slots[n1-1]) : '0;
      // F1 gave the packet no history bit: its record may have been replaced, none is kept
      if (n1 == 0) begin
        n_norec++;
        foreach (rec[q]) rec[q].valid = 1'b0;
      end
      cycle();
      f3_fix = 1'b0;
      f3_btb_br = '0;
      f3_pred_taken = 1'b0;
      f3_pred_end = '0;
    end

    // Checkpoints of the region's branches (tags 0 ...), then resolution in order
    for (int j = 0; j < region; j++) begin
      ckpt_take.valid = 1'b1;
      ckpt_take.ckpt = elm_ckpt_t'(j);
      ckpt_take.fe_state = '0;
      ckpt_take.fe_state.ghist = pos;
      ckpt_take.fe_state.br_before = 3'(j);
      cycle();
      ckpt_take = '0;
    end
    cycle();  // a branch resolves at the earliest two cycles after its checkpoint take
    misp_j = -1;
    burst_pkt = ($urandom_range(0, 2) == 0);
    for (int j = 0; j < region; j++) begin
      bit burst;
      longint unsigned baddr;
      act[j] = use_fixed ? actual_fixed[j] : outcome(pi, j);
      baddr = addr + longint'(slots[j] * 2);
      burst = burst_pkt;
      if (!burst) wait_idle();
      br_update        = '0;
      br_update.valid  = 1'b1;
      br_update.ckpt   = elm_ckpt_t'(j);
      br_update.taken  = act[j];
      br_update.pc     = elm_pc_t'(baddr);
      br_update.is_rvc = 1'b1;
      br_update.cf     = CfBranch;
      br_update.mispredict = (act[j] != dirp[j]);
      br_end_pc        = elm_pc_t'(baddr);
      train_valid      = 1'b1;
      train_pc         = elm_pc_t'(baddr);
      train_taken      = act[j];
      n_updates++;
      // lookups next to a burst (not compared), so that the update queue fills
      if (burst && (act[j] == dirp[j]) && !busy) begin
        lookup_valid = 1'b1;
        lookup_pc    = elm_pc_t'(pkt_addr($urandom_range(0, NumPkts - 1)));
      end
      if (act[j] != dirp[j]) begin
        misp_j = j;
        n_misp++;
        mispredict = 1'b1;
        // architectural history: the packet's bits up to the branch, then a resumed packet
        for (int k = 0; k <= j; k++) m.push((k == j) ? act[j] : 1'b0, addr);
        if ($urandom_range(0, 4) == 0) begin
          int rn = $urandom_range(0, 3);
          bit rt = (rn > 0) && $urandom_range(0, 1);
          longint unsigned ra = pkt_addr($urandom_range(0, NumPkts - 1));
          n_rb++;
          rb_hit  = 1'b1;
          rb_pc   = elm_pc_t'(ra);
          rb_n_br = NbrW'(rn);
          rb_t_br = rt;
          m.push_run(rn, rt, ra);
        end
        // the next packet's lookup in the mispredict cycle, at random
        if (!use_fixed && dut_idle() && ($urandom_range(0, 1) == 0)) begin
          int nxt = act[j] ? prog[pi].tgt[j] : prog[pi].ft;
          lookup_pending = 1'b1;
          pend_check = dut_idle() && !busy;
          model_lookup(pkt_addr(nxt), pend_fin, pend_bas, pend_rec);
          lookup_valid = 1'b1;
          lookup_pc = elm_pc_t'(pkt_addr(nxt));
          next_pi = nxt;
        end
      end
      // the design reads the tables for a lookup of this cycle before this update
      m.update(baddr, act[j], h_pkt, p_pkt, rec[slots[j]]);
      cycle();
      if (lookup_pending) begin
        pend_dut_bas = base_taken;
        pend_pos     = f1_pos;
      end
      if (busy) n_busy++;
      idle_inputs();
      if (!burst || (misp_j >= 0)) begin
        wait_idle();
        compare_tables($sformatf("update %0d", n_updates));
      end
      if (misp_j >= 0) break;
    end
    wait_idle();
    compare_tables($sformatf("update %0d", n_updates));
    if (misp_j < 0) begin
      for (int k = 0; k < region; k++) m.push((k == region - 1) ? dirp[k] : 1'b0, addr);
    end
    // Restart chase after a mispredict, at random: one or two captured packets are queued
    // without a lookup (their bits go into the history); the next lookup may be made in the
    // last chase cycle, with the chased bits.
    if ((misp_j >= 0) && !lookup_pending && ($urandom_range(0, 2) == 0)) begin
      int steps = $urandom_range(1, 2);
      for (int k = 0; k < steps; k++) begin
        int cn = $urandom_range(0, 3);
        bit ct = (cn > 0) && $urandom_range(0, 1);
        longint unsigned ca = pkt_addr($urandom_range(0, NumPkts - 1));
        n_chase++;
        chase      = 1'b1;
        chase_pc   = elm_pc_t'(ca);
        chase_n_br = NbrW'(cn);
        chase_t_br = ct;
        m.push_run(cn, ct, ca);
        if (!use_fixed && (k == steps - 1) && ($urandom_range(0, 1) == 0)) begin
          int nxt = act[misp_j] ? prog[pi].tgt[misp_j] : prog[pi].ft;
          lookup_pending = 1'b1;
          pend_check = dut_idle() && !busy;
          model_lookup(pkt_addr(nxt), pend_fin, pend_bas, pend_rec);
          lookup_valid = 1'b1;
          lookup_pc = elm_pc_t'(pkt_addr(nxt));
          next_pi = nxt;
        end
        cycle();
        if (lookup_pending) begin
          pend_dut_bas = base_taken;
          pend_pos     = f1_pos;
        end
        idle_inputs();
      end
    end
    if (!use_fixed && (next_pi < 0)) begin
      int jt = -1;
      int last = (misp_j >= 0) ? misp_j : region - 1;
      for (int k = 0; k <= last && k < region; k++) if (act[k]) jt = k;
      next_pi = (jt >= 0) ? prog[pi].tgt[jt] : prog[pi].ft;
    end
  endtask

  task automatic do_flush();
    n_flush++;
    flush = 1'b1;
    m.clear_history();
    cycle();
    flush = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------
  initial begin
    string stream;
    int    packets;
    int    fd;
    m = new();
    idle_inputs();
    if (!$value$plusargs("packets=%d", packets)) packets = 30000;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (busy) cycle();
    compare_tables("after the reset sweep");
    if ($value$plusargs("stream=%s", stream)) begin
      longint unsigned pc;
      int t;
      int n;
      n = 0;
      fd = $fopen(stream, "r");
      if (fd == 0) begin
        $display("FAIL tb_elm_tage: cannot open stream %s", stream);
        $fatal(1);
      end
      while ($fscanf(
          fd, "%h %d\n", pc, t
      ) == 2) begin
        int  slots[8];
        bit  act[8];
        int  dummy;
        slots[0] = int'(pc[3:1]);
        act[0] = t[0];
        run_packet({pc[63:4], 4'b0000}, slots[0], 1, slots, act, 1'b1, 0, dummy);
        n++;
        if ($urandom_range(0, 999) == 0) do_flush();
      end
      $fclose(fd);
      if (n == 0) begin
        $display("FAIL tb_elm_tage: empty stream %s", stream);
        $fatal(1);
      end
      $display("INFO stream %s: %0d branches", stream, n);
    end else begin
      int pi;
      pi = 0;
      make_program();
      for (int k = 0; k < packets; k++) begin
        int  slots[8];
        bit  act[8];
        int  nxt;
        for (int j = 0; j < prog[pi].nbr; j++) slots[j] = prog[pi].slot[j];
        run_packet(pkt_addr(pi), prog[pi].slot[0], prog[pi].nbr, slots, act, 1'b0, pi, nxt);
        pi = nxt;
        if (!lookup_pending && ($urandom_range(0, 499) == 0)) do_flush();
      end
    end
    $display("INFO lookups %0d (checked %0d), updates %0d (useful resets %0d), mispredicts %0d",
             n_lookups, n_checked, n_updates, m.resets, n_misp);
    $display("INFO F3 corrections %0d (final differs from base: %0d), resumed packets %0d, %s%0d",
             n_f3, n_final_differs, n_rb, "flushes ", n_flush);
    $display("INFO busy cycles after a resolution %0d, branches without a record %0d", n_busy,
             n_norec);
    $display("INFO chased packets %0d", n_chase);
    if (errors == 0 && n_checked > 0 && n_updates > 0) $display("PASS tb_elm_tage");
    else $display("FAIL tb_elm_tage: %0d errors", errors);
    $finish;
  end

endmodule
