// elm_tage_hist: speculative global and path history of the TAGE predictor. A ring of
// TageRingEntries (direction, path bit) pairs is written at the position head_q; the last
// TageHistW directions and TagePathW path bits are also kept in shift registers for the F0
// lookup. The front end carries a packet's position (its lookup head) in the front-end state;
// a checkpoint take copies the history below that position from the ring, so that a
// mispredict restores the history from the copy and a resolved branch trains with it. The
// updates follow the front end's 12-bit history: flush (cleared), mispredict (checkpoint copy,
// the resolved branch, the resumed packet), F3 correction (reloaded from the ring at the F3
// packet's position), a chased packet and the F1 prediction (shifted).
// Latency: lookup and restore outputs are combinational (F0, mispredict cycle); the state is
// written at the edge. Handshakes: none; a checkpoint take in a flush or mispredict cycle is
// ignored.
module elm_tage_hist
  import elm_pkg::*;
  import elm_fe_pkg::*;
  import elm_tage_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplicationTage
) (
    // Clock and reset
    input  logic            clk_i,
    input  logic            rst_ni,
    // Flush and mispredict of this cycle
    input  logic            flush_i,
    input  logic            mispredict_i,
    input  elm_br_update_t  br_update_i,
    input  elm_pc_t         br_end_pc_i,    // last parcel of the resolved instruction
    input  logic            rb_hit_i,       // the resumed packet's history bits follow
    input  elm_pc_t         rb_pc_i,
    input  logic [NbrW-1:0] rb_n_br_i,
    input  logic            rb_t_br_i,
    // F3 correction: the F3 packet's position and history bits
    input  logic            f3_fix_i,
    input  tage_pos_t       f3_pos_i,
    input  elm_pc_t         f3_pc_i,
    input  logic [NbrW-1:0] f3_n_br_i,
    input  logic            f3_t_br_i,
    // Chased packet (queued from a capture slot; its bits go in at head_o)
    input  logic            chase_i,
    input  elm_pc_t         chase_pc_i,
    input  logic [NbrW-1:0] chase_n_br_i,
    input  logic            chase_t_br_i,
    output tage_pos_t       head_o,         // position of a chased packet
    // F1 predicted packet: forwarded count and taken bit (lookup of the request next to it:
    // its BTB-known branches not taken, or a next-fetch entry's), count and taken bit (history)
    input  logic            f1_predict_i,
    input  elm_pc_t         f1_pc_i,
    input  logic [NbrW-1:0] f1_n_nt_i,
    input  logic            f1_fwd_t_br_i,
    input  logic [NbrW-1:0] f1_n_i,
    input  logic            f1_t_br_i,
    // Checkpoint take (rename)
    input  elm_ckpt_take_t  ckpt_take_i,
    // F0 lookup history and position of this cycle's request
    output tage_hist_t      lookup_hist_o,
    output tage_path_t      lookup_path_o,
    output tage_pos_t       lookup_pos_o,
    // Position after the resolved instruction (the resumed packet's lookup position)
    output tage_pos_t       restored_pos_o,
    // Lookup history of the resolving branch's packet (training)
    output tage_hist_t      train_hist_o,
    output tage_path_t      train_path_o
);

  localparam int unsigned Ckpts = Cfg.Checkpoints;
  localparam int unsigned CkptIdxW = $clog2(Ckpts);
  localparam int unsigned Ring = TageRingEntries;

  if ((Ckpts < 2) || (Ckpts > MaxCheckpoints)) begin : gen_chk_ckpts
    $fatal(1, "elm_tage_hist: Checkpoints out of range");
  end
  if ((TagePosW > GhistW) || (TageHistW + TagePathW > Ring / 2)) begin : gen_chk_ring
    $fatal(1, "elm_tage_hist: the ring position must fit the front-end history field");
  end

  typedef struct packed {
    tage_pos_t  pos;        // the packet's lookup position
    logic [2:0] br_before;  // conditional branches of the packet before the branch
    tage_hist_t hist;       // history below pos
    tage_path_t path;
  } ckpt_t;

  // A run of history bits written at one position: n - 1 zeros then t, all with path bit pb.
  typedef struct packed {
    logic            valid;
    tage_pos_t       start;
    logic [NbrW-1:0] n;
    logic            t;
    logic            pb;
  } seg_t;

  function automatic tage_hist_t shift_h(tage_hist_t h, logic [NbrW-1:0] n, logic t);
    return (h << n) | tage_hist_t'(t && (n != '0));
  endfunction

  function automatic tage_path_t shift_p(tage_path_t p, logic [NbrW-1:0] n, logic pb);
    return (p << n) | (pb ? ~(tage_path_t'('1) << n) : '0);
  endfunction

  // Path bit of a history bit: address bit 4 of its packet.
  function automatic logic path_bit(logic [4:4] a);
    return a[4];
  endfunction

  logic      [Ring-1:0] dir_q;   // ring: direction per position
  logic      [Ring-1:0] pbit_q;  // ring: path bit per position
  tage_pos_t            head_q;
  tage_hist_t           hist_q;  // the TageHistW directions below head_q
  tage_path_t           path_q;
  ckpt_t     [Ckpts-1:0] ckpt_q;

  // ---------------------------------------------------------------------------------------------
  // Ring reads: the history below a position (rotate, then the top bits in reverse order)
  // ---------------------------------------------------------------------------------------------
  function automatic tage_hist_t ring_hist(logic [Ring-1:0] r, tage_pos_t pos);
    logic [2*Ring-1:0] rot;
    tage_hist_t        h;
    rot = {r, r} >> pos;
    for (int unsigned k = 0; k < TageHistW; k++) begin
      h[k] = rot[Ring-1-k];
    end
    return h;
  endfunction

  function automatic tage_path_t ring_path(logic [Ring-1:0] r, tage_pos_t pos);
    logic [2*Ring-1:0] rot;
    tage_path_t        p;
    rot = {r, r} >> pos;
    for (int unsigned k = 0; k < TagePathW; k++) begin
      p[k] = rot[Ring-1-k];
    end
    return p;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Restore after the resolved instruction and after the resumed packet
  // ---------------------------------------------------------------------------------------------
  ckpt_t           saved;
  logic            is_br;
  logic [NbrW-1:0] n_b;       // the branch's packet: bits before it and its own
  tage_hist_t      hist_r;
  tage_path_t      path_r;
  tage_pos_t       pos_r;
  tage_hist_t      hist_s;
  tage_path_t      path_s;
  tage_pos_t       pos_s;

  assign saved  = ckpt_q[br_update_i.ckpt[CkptIdxW-1:0]];
  assign is_br  = (br_update_i.cf == CfBranch);
  assign n_b    = NbrW'(saved.br_before) + NbrW'(is_br);
  assign hist_r = shift_h(saved.hist, n_b, is_br && br_update_i.taken);
  assign path_r = shift_p(saved.path, n_b, path_bit(br_end_pc_i[4]));
  assign pos_r  = saved.pos + TagePosW'(n_b);
  assign hist_s = rb_hit_i ? shift_h(hist_r, rb_n_br_i, rb_t_br_i) : hist_r;
  assign path_s = rb_hit_i ? shift_p(path_r, rb_n_br_i, path_bit(rb_pc_i[4])) : path_r;
  assign pos_s  = rb_hit_i ? (pos_r + TagePosW'(rb_n_br_i)) : pos_r;

  assign restored_pos_o = pos_r;
  assign head_o         = head_q;
  assign train_hist_o   = saved.hist;
  assign train_path_o   = saved.path;

  // ---------------------------------------------------------------------------------------------
  // F0 lookup history (the front end's lookup-history select)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    if (flush_i) begin
      lookup_hist_o = '0;
      lookup_path_o = '0;
      lookup_pos_o  = '0;
    end else if (mispredict_i) begin
      lookup_hist_o = hist_s;
      lookup_path_o = path_s;
      lookup_pos_o  = pos_s;
    end else if (chase_i) begin
      lookup_hist_o = shift_h(hist_q, chase_n_br_i, chase_t_br_i);
      lookup_path_o = shift_p(path_q, chase_n_br_i, path_bit(chase_pc_i[4]));
      lookup_pos_o  = head_q + TagePosW'(chase_n_br_i);
    end else if (f1_predict_i) begin
      lookup_hist_o = shift_h(hist_q, f1_n_nt_i, f1_fwd_t_br_i);
      lookup_path_o = shift_p(path_q, f1_n_nt_i, path_bit(f1_pc_i[4]));
      lookup_pos_o  = head_q + TagePosW'(f1_n_nt_i);
    end else begin
      lookup_hist_o = hist_q;
      lookup_path_o = path_q;
      lookup_pos_o  = head_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next head, shift registers and ring segments
  // ---------------------------------------------------------------------------------------------
  tage_hist_t f3_hist;
  tage_path_t f3_path;
  tage_hist_t hist_d;
  tage_path_t path_d;
  tage_pos_t  head_d;
  seg_t       seg_a;   // the branch's packet, the F3 packet, a chased or the F1 packet
  seg_t       seg_b;   // the resumed packet

  assign f3_hist = ring_hist(dir_q, f3_pos_i);
  assign f3_path = ring_path(pbit_q, f3_pos_i);

  always_comb begin
    hist_d = hist_q;
    path_d = path_q;
    head_d = head_q;
    seg_a  = '0;
    seg_b  = '0;
    if (mispredict_i) begin
      hist_d = hist_s;
      path_d = path_s;
      head_d = pos_s;
      seg_a  = '{valid: 1'b1, start: saved.pos, n: n_b, t: is_br && br_update_i.taken,
                 pb: path_bit(br_end_pc_i[4])};
      seg_b  = '{valid: rb_hit_i, start: pos_r, n: rb_n_br_i, t: rb_t_br_i,
                 pb: path_bit(rb_pc_i[4])};
    end else if (f3_fix_i) begin
      hist_d = shift_h(f3_hist, f3_n_br_i, f3_t_br_i);
      path_d = shift_p(f3_path, f3_n_br_i, path_bit(f3_pc_i[4]));
      head_d = f3_pos_i + TagePosW'(f3_n_br_i);
      seg_a  = '{valid: 1'b1, start: f3_pos_i, n: f3_n_br_i, t: f3_t_br_i,
                 pb: path_bit(f3_pc_i[4])};
    end else if (chase_i) begin
      hist_d = shift_h(hist_q, chase_n_br_i, chase_t_br_i);
      path_d = shift_p(path_q, chase_n_br_i, path_bit(chase_pc_i[4]));
      head_d = head_q + TagePosW'(chase_n_br_i);
      seg_a  = '{valid: 1'b1, start: head_q, n: chase_n_br_i, t: chase_t_br_i,
                 pb: path_bit(chase_pc_i[4])};
    end else if (f1_predict_i) begin
      hist_d = shift_h(hist_q, f1_n_i, f1_t_br_i);
      path_d = shift_p(path_q, f1_n_i, path_bit(f1_pc_i[4]));
      head_d = head_q + TagePosW'(f1_n_i);
      seg_a  = '{valid: 1'b1, start: head_q, n: f1_n_i, t: f1_t_br_i, pb: path_bit(f1_pc_i[4])};
    end
  end

  // Ring write: up to FetchParcels bits per segment; a flush clears the ring.
  logic [Ring-1:0] dir_d;
  logic [Ring-1:0] pbit_d;

  always_comb begin
    dir_d  = dir_q;
    pbit_d = pbit_q;
    for (int unsigned k = 0; k < FetchParcels; k++) begin
      if (seg_a.valid && (k < 32'(seg_a.n))) begin
        dir_d[seg_a.start+TagePosW'(k)]  = (k == 32'(seg_a.n) - 1) ? seg_a.t : 1'b0;
        pbit_d[seg_a.start+TagePosW'(k)] = seg_a.pb;
      end
      if (seg_b.valid && (k < 32'(seg_b.n))) begin
        dir_d[seg_b.start+TagePosW'(k)]  = (k == 32'(seg_b.n) - 1) ? seg_b.t : 1'b0;
        pbit_d[seg_b.start+TagePosW'(k)] = seg_b.pb;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_q  <= '0;
      pbit_q <= '0;
      head_q <= '0;
      hist_q <= '0;
      path_q <= '0;
    end else if (flush_i) begin
      dir_q  <= '0;
      pbit_q <= '0;
      head_q <= '0;
      hist_q <= '0;
      path_q <= '0;
    end else begin
      dir_q  <= dir_d;
      pbit_q <= pbit_d;
      head_q <= head_d;
      hist_q <= hist_d;
      path_q <= path_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Checkpoint copies: the history below the branch's packet position, read from the ring
  // ---------------------------------------------------------------------------------------------
  tage_pos_t take_pos;

  assign take_pos = ckpt_take_i.fe_state.ghist[TagePosW-1:0];

  always_ff @(posedge clk_i) begin
    if (ckpt_take_i.valid && !flush_i && !mispredict_i) begin
      ckpt_q[ckpt_take_i.ckpt[CkptIdxW-1:0]] <= '{
          pos: take_pos,
          br_before: ckpt_take_i.fe_state.br_before,
          hist: ring_hist(dir_q, take_pos),
          path: ring_path(pbit_q, take_pos)
      };
    end
  end

  // Of the resolution only the tag, class and direction are used; of the checkpoint take only
  // the tag, the position and br_before.
  logic unused_bits;

  assign unused_bits = br_update_i.valid ^ br_update_i.mispredict ^ ^br_update_i.rob_idx ^
      ^br_update_i.target ^ ^br_update_i.pc ^ br_update_i.is_rvc ^ ^br_end_pc_i ^
      ^rb_pc_i ^ ^f3_pc_i ^ ^f1_pc_i ^ ^chase_pc_i ^ ^ckpt_take_i.fe_state.ghist ^
      ^ckpt_take_i.fe_state.ras_ptr ^ ^ckpt_take_i.fe_state.ras_top ^ ckpt_take_i.rb_valid ^
      ^ckpt_take_i.rb_idx ^ ^ckpt_take_i.ckpt;

`ifndef SYNTHESIS
  a_seg_t_needs_bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (seg_a.valid && seg_a.t) |-> (seg_a.n != '0))
  else $error("elm_tage_hist: taken history bit without a history bit");

  a_seg_n :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(seg_a.n) <= FetchParcels) && (32'(seg_b.n) <= FetchParcels))
  else $error("elm_tage_hist: more history bits than parcels in one packet");

  // A chased packet is queued alone: no F1 prediction or F3 correction in its cycle.
  a_chase_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chase_i |-> (!f1_predict_i && !f3_fix_i && !mispredict_i && !flush_i))
  else $error("elm_tage_hist: chased packet next to another history update");

  a_take_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ckpt_take_i.valid |-> (32'(ckpt_take_i.ckpt) < Ckpts))
  else $error("elm_tage_hist: checkpoint tag not below Checkpoints");

  // The front end's history field holds only the ring position in this configuration.
  a_take_pos :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ckpt_take_i.valid |-> (ckpt_take_i.fe_state.ghist[GhistW-1:TagePosW] == '0))
  else $error("elm_tage_hist: checkpoint history field is not a ring position");
`endif

endmodule
