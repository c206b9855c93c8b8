// elm_fe_spec: speculative front-end state between packets. The global history after every
// packet that has left F1 (restored on a flush or mispredict, repaired by an F3 correction,
// advanced by a chased packet and by the F1 prediction) and the lookup history of this
// cycle's request; the F3 carry state of the last queued packet (an instruction straddling
// into the next packet, its last parcel, a fetch fault that halts fetch until a flush); the
// registered F3 correction of F0 (also the corrected restart guess of a mispredict); the
// target of the last resolved indirect jump or call (F3's guess for one without a BTB entry).
// Latency: lookup_ghist_o is combinational (F0); the rest are registers written in the cycle
// of their event, read in the next. Handshakes: none.
module elm_fe_spec
  import elm_pkg::*;
  import elm_fe_pkg::*;
(
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Commit flush, execute mispredict and the state a mispredict restores
    input  logic                 flush_i,
    input  logic                 mispredict_i,
    input  logic [GhistW-1:0]    ghist_resumed_i,     // after the resolved branch and resumed
    input  logic                 rb_hit_i,            // a resumed packet is queued
    input  logic                 rb_straddle_i,
    input  logic                 rb_fault_i,
    input  logic [ParcelW-1:0]   rb_last_parcel_i,
    input  logic                 br_fix_i,            // the restart guess is corrected
    input  elm_pc_t              br_fix_pc_i,
    // Resolution of an indirect jump or call
    input  logic                 ind_resolve_i,
    input  elm_pc_t              ind_resolve_target_i,
    // Chased packet
    input  logic                 chase_i,
    input  logic [NbrW-1:0]      chase_n_br_i,
    input  logic                 chase_t_br_i,
    input  logic                 chase_straddle_i,
    input  logic [ParcelW-1:0]   chase_last_parcel_i,
    // F1 prediction of a normal packet
    input  logic                 f1_predict_i,
    input  logic [NbrW-1:0]      f1_fwd_n_i,          // its history bits up to the request
    input  logic                 f1_fwd_t_br_i,       // ... the last one taken
    input  logic [NbrW-1:0]      f1_n_i,              // up to the taken instruction
    input  logic                 f1_t_br_i,
    // F3 scan of a normal packet
    input  logic                 f3_predict_i,
    input  logic                 f3_redirect_i,
    input  elm_pc_t              f3_redirect_pc_i,
    input  logic [GhistW-1:0]    f3_ghist_fix_i,
    input  logic                 f3_straddle_i,
    input  logic                 f3_fault_i,
    input  logic [ParcelW-1:0]   f3_last_parcel_i,
    // State
    output logic [GhistW-1:0]    ghist_o,
    output logic [GhistW-1:0]    lookup_ghist_o,
    output logic                 straddle_o,
    output logic [ParcelW-1:0]   last_parcel_o,
    output logic                 halt_o,
    output logic                 f3_redir_o,          // F0 takes f3_redir_pc_o
    output elm_pc_t              f3_redir_pc_o,
    output elm_pc_t              ind_target_o
);

  logic [GhistW-1:0]  ghist_q;
  logic               straddle_q;
  logic [ParcelW-1:0] last_parcel_q;
  logic               halt_q;
  logic               f3_redir_q;
  elm_pc_t            f3_redir_pc_q;
  elm_pc_t            ind_target_q;
  logic [GhistW-1:0]  ghist_chased;  // after the chased packet

  assign ghist_chased = (ghist_q << chase_n_br_i) | GhistW'(chase_t_br_i);

  // Lookup history of the request of this cycle. The packet in F1 is included (elm_fe_f1
  // forwards its contribution without the F1 directions in the path: from the next-fetch
  // entry when that gave this request, else every BTB-known branch not taken; a request next
  // to an F1 redirect is dropped or is the bubble, whose directions are not used).
  always_comb begin
    if (flush_i) begin
      lookup_ghist_o = '0;
    end else if (mispredict_i) begin
      lookup_ghist_o = ghist_resumed_i;
    end else if (chase_i) begin
      lookup_ghist_o = ghist_chased;
    end else if (f1_predict_i) begin
      lookup_ghist_o = (ghist_q << f1_fwd_n_i) | GhistW'(f1_fwd_t_br_i);
    end else begin
      lookup_ghist_o = ghist_q;
    end
  end

  // Speculative history: restored on a flush or mispredict, repaired on an F3 correction (the
  // younger packets are dropped), else advanced by the chased packet or the F1 prediction.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghist_q <= '0;
    end else if (flush_i) begin
      ghist_q <= '0;
    end else if (mispredict_i) begin
      ghist_q <= ghist_resumed_i;
    end else if (f3_predict_i && f3_redirect_i) begin
      ghist_q <= f3_ghist_fix_i;
    end else if (chase_i) begin
      ghist_q <= ghist_chased;
    end else if (f1_predict_i) begin
      ghist_q <= (ghist_q << f1_n_i) | GhistW'(f1_t_br_i);
    end
  end

  // F3 carry state and the registered F0 correction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      straddle_q <= 1'b0;
      halt_q     <= 1'b0;
      f3_redir_q <= 1'b0;
    end else begin
      f3_redir_q <= (f3_predict_i && f3_redirect_i) || br_fix_i;
      if (flush_i) begin
        straddle_q <= 1'b0;
        halt_q     <= 1'b0;
      end else if (mispredict_i) begin
        straddle_q <= rb_hit_i && rb_straddle_i;
        halt_q     <= rb_hit_i && rb_fault_i;
      end else if (chase_i) begin
        straddle_q <= chase_straddle_i;
      end else if (f3_predict_i) begin
        straddle_q <= f3_straddle_i;
        halt_q     <= f3_fault_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (br_fix_i) begin
      f3_redir_pc_q <= br_fix_pc_i;
    end else if (f3_predict_i && f3_redirect_i) begin
      f3_redir_pc_q <= f3_redirect_pc_i;
    end
    if (mispredict_i && rb_hit_i) begin
      last_parcel_q <= rb_last_parcel_i;
    end else if (chase_i) begin
      last_parcel_q <= chase_last_parcel_i;
    end else if (f3_predict_i) begin
      last_parcel_q <= f3_last_parcel_i;
    end
  end

  // Target of the last indirect jump or call resolved
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ind_target_q <= '0;
    end else if (ind_resolve_i) begin
      ind_target_q <= ind_resolve_target_i;
    end
  end

  assign ghist_o       = ghist_q;
  assign straddle_o    = straddle_q;
  assign last_parcel_o = last_parcel_q;
  assign halt_o        = halt_q;
  assign f3_redir_o    = f3_redir_q;
  assign f3_redir_pc_o = f3_redir_pc_q;
  assign ind_target_o  = ind_target_q;

`ifndef SYNTHESIS
  // A flush clears the history and the carry state.
  a_flush_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i |=> (ghist_q == '0) && !straddle_q && !halt_q)
  else $error("elm_fe_spec: state not cleared by a flush");
`endif

endmodule
