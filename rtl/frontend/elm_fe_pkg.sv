// elm_fe_pkg: types local to the front end (fetch packet, request bookkeeping, resume-buffer
// entry content, F3 scan results). Not used outside rtl/frontend.
package elm_fe_pkg;

  import elm_isa_pkg::*;
  import elm_pkg::*;

  localparam int unsigned ParcelW = 16;
  localparam int unsigned ParcelIdxW = 3;  // parcel index inside a packet
  localparam int unsigned NbrW = 4;  // number of conditional branches in a packet, 0 to 8

  typedef logic [ParcelIdxW-1:0] elm_parcel_idx_t;
  typedef logic [FetchParcels-1:0][ParcelW-1:0] elm_parcels_t;
  typedef logic [FetchParcels-1:0][ILEN-1:0] elm_exp_t;

  // One fetch-queue packet (written by F3 or by a resume-buffer hit, read by D0). Prediction
  // fields describe the predicted-taken instruction whose LAST parcel is taken_end.
  typedef struct packed {
    elm_pc_t                pc;           // packet address, [3:0] zero
    elm_parcels_t           parcel;       // raw parcels
    elm_exp_t               exp;          // RVC expansion per parcel (all zero when illegal)
    logic [FetchParcels-1:0] start;       // a valid instruction starts at this parcel
    logic                   taken;        // the packet ends with a predicted-taken instruction
    elm_parcel_idx_t        taken_end;    // last parcel of that instruction
    elm_pc_t                pred_target;
    logic                   rb_valid;     // the taken branch owns resume-buffer entry rb_idx
    logic                   rb_nt_valid;  // ... else the not-taken branch ending at rb_nt_end
    elm_parcel_idx_t        rb_nt_end;
    logic [RbIdxW-1:0]      rb_idx;
    logic [FetchParcels-1:0] hist_br;     // branches in the history, by last parcel
    elm_fe_state_t          fe_state;     // lookup history and RAS state at packet entry
    logic                   fault;        // fetch fault on this packet
    exc_cause_e             fault_cause;
  } elm_fe_packet_t;

  // What a fetch request is for.
  typedef enum logic [1:0] {
    KindPredict = 2'd0,  // normal packet: predicted in F1, scanned in F3, queued
    KindBubble  = 2'd1,  // fall-through packet after a predicted-taken branch: resume buffer
    KindDrop    = 2'd2,  // fetched in a redirect bubble without an entry: discarded
    KindTarget  = 2'd3   // target packet of a weakly not-taken branch: resume buffer
  } elm_fe_kind_e;

  // Bookkeeping of one accepted request, from F1 to F3 (in request order).
  typedef struct packed {
    elm_pc_t                 pc;          // fetch address; [3:1] is the first parcel
    elm_fe_kind_e            kind;
    logic [GhistW-1:0]       ghist;       // history used for the gshare row of this packet
    logic                    pred_taken;  // F1 redirected after this packet
    elm_parcel_idx_t         pred_end;    // last parcel of the predicted-taken instruction
    elm_pc_t                 pred_target;
    logic [FetchParcels-1:0] ctr_taken;   // gshare direction per parcel
    logic [FetchParcels-1:0] btb_br;      // BTB conditional-branch hits (from the first parcel)
    logic                    rb_valid;    // KindPredict: entry of the taken branch (or of the
    logic                    rb_nt;       // not-taken branch ending at rb_nt_end when rb_nt);
    elm_parcel_idx_t         rb_nt_end;   // KindBubble, KindTarget: entry to fill
    logic [RbIdxW-1:0]       rb_idx;
  } elm_fe_meta_t;

  typedef enum logic [1:0] {
    RasNone = 2'd0,
    RasPush = 2'd1,
    RasPop  = 2'd2
  } elm_ras_op_e;

  // F3 scan result of one packet.
  typedef struct packed {
    elm_fe_packet_t  pkt;            // fe_state and rb fields are filled by the caller
    logic            taken_is_ret;   // the taken instruction is a return
    logic            redirect;       // F1 prediction or history wrong: restart at redirect_pc
    elm_pc_t         redirect_pc;
    elm_pc_t         next_pc;        // where fetch continues after this packet
    logic [NbrW-1:0] n_br;           // conditional branches shifted into the history
    logic            taken_is_br;    // the last of them is the taken one (history bit 1)
    logic [FetchParcels-1:0] br_found;  // conditional branches found in the packet, by last parcel
    elm_ras_op_e     ras_op;
    elm_pc_t         ras_push_addr;
    logic            straddle;       // the last parcel starts a 32-bit instruction
    logic [ParcelW-1:0] last_parcel;
    logic            train_valid;    // BTB training from the direct-target check
    elm_pc_t         train_pc;       // address of the last parcel of the instruction
    elm_cf_e         train_cf;
    elm_pc_t         train_target;
  } elm_f3_scan_t;

  // Resume-buffer entry: the F3 scan of a fall-through packet, completed on resume.
  typedef struct packed {
    elm_fe_packet_t  pkt;
    logic            taken_is_ret;
    elm_pc_t         next_pc;
    logic [NbrW-1:0] n_br;           // conditional branches shifted into the history
    logic            taken_is_br;    // the last of them is predicted taken (history bit 1)
    elm_ras_op_e     ras_op;
    elm_pc_t         ras_push_addr;
    logic            straddle;
    logic [ParcelW-1:0] last_parcel;
  } elm_rb_data_t;

  // Number of set bits of a parcel mask (conditional branches shifted into the history).
  function automatic logic [NbrW-1:0] elm_fe_count(logic [FetchParcels-1:0] m);
    logic [NbrW-1:0] n;
    n = '0;
    for (int unsigned p = 0; p < FetchParcels; p++) begin
      n = n + NbrW'(m[p]);
    end
    return n;
  endfunction

  // Parcels strictly before parcel e.
  function automatic logic [FetchParcels-1:0] elm_fe_below(elm_parcel_idx_t e);
    logic [FetchParcels-1:0] m;
    for (int unsigned p = 0; p < FetchParcels; p++) begin
      m[p] = (p < 32'(e));
    end
    return m;
  endfunction

  // Fold the global history into an index of idx_w bits (XOR of idx_w-bit chunks).
  function automatic logic [GhistW-1:0] elm_fe_fold(logic [GhistW-1:0] h, int unsigned idx_w);
    logic [GhistW-1:0] r;
    r = '0;
    for (int unsigned c = 0; c < GhistW; c += idx_w) begin
      for (int unsigned b = 0; b < idx_w; b++) begin
        if (c + b < GhistW) begin
          r[b] = r[b] ^ h[c+b];
        end
      end
    end
    return r;
  endfunction

endpackage
