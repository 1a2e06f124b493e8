// Scheduler types

package bsl_sched_pkg;

  import bsl_pkg::*;

  // Candidates: queue entries, then maintenance sources, then page closes
  localparam int NUM_CAND = QUEUE_DEPTH + NUM_MAINT + MAX_RANKS;
  localparam int MAINT_BASE = QUEUE_DEPTH;
  localparam int PAGE_BASE = QUEUE_DEPTH + NUM_MAINT;

  // Priority classes, highest value wins
  typedef enum logic [3:0] {
    CLS_ENTRY      = 4'd0,
    CLS_BACKGROUND = 4'd1,
    CLS_POSTPONED  = 4'd2,
    CLS_OTHER      = 4'd3,
    CLS_HIT        = 4'd4,
    CLS_AGED       = 4'd5,
    CLS_DRAIN      = 4'd6,
    CLS_EXIT       = 4'd7,
    CLS_AUDIO      = 4'd8,
    CLS_LIMIT      = 4'd9,
    CLS_WINDOW     = 4'd10,
    CLS_HOLD       = 4'd11
  } cls_e;

  function automatic cls_e maint_class(maint_prio_e prio);
    case (prio)
      MPRI_HOLD:       return CLS_HOLD;
      MPRI_WINDOW:     return CLS_WINDOW;
      MPRI_LIMIT:      return CLS_LIMIT;
      MPRI_EXIT:       return CLS_EXIT;
      MPRI_DRAIN:      return CLS_DRAIN;
      MPRI_POSTPONED:  return CLS_POSTPONED;
      MPRI_BACKGROUND: return CLS_BACKGROUND;
      default:         return CLS_ENTRY;
    endcase
  endfunction

  // What a candidate does once picked
  typedef enum logic [1:0] {
    KIND_ACT  = 2'd0,
    KIND_PRE  = 2'd1,
    KIND_COL  = 2'd2,
    KIND_MISC = 2'd3
  } kind_e;

  // One candidate, built from registered state before the pick
  typedef struct packed {
    logic                 valid;
    cls_e                 cls;
    phase_mask_t          legal;
    kind_e                kind;
    logic                 no_ca;
    logic                 long_ca;
    logic                 rank_level;
    logic                 act_like;
    logic                 pre_like;
    logic                 closing;
    logic                 last;
    dp_op_e               dp_op;
    logic                 half;
    dfi_cmd_t             cmd;
  } cand_t;

  // Phases of the next cycle that a command started at phase p still holds
  function automatic logic [PHASE_W-1:0] ca_spill(logic [PHASE_W-1:0] phase, logic long_ca);
    logic [PHASE_W:0] finish;
    finish = {1'b0, phase} + (long_ca ? 3'd4 : 3'd2);
    return (finish > 3'd4) ? PHASE_W'(finish - 3'd4) : '0;
  endfunction

  // Cycles after the decision cycle in which a read burst started at phase p
  // still holds the data bus (BL16 is 8 tCK, BL32 is 16 tCK)
  function automatic logic [2:0] burst_cycles(logic [PHASE_W-1:0] phase, logic bl32);
    logic [4:0] finish;
    finish = {3'b000, phase} + (bl32 ? 5'd16 : 5'd8);
    return 3'((finish - 5'd1) >> 2);
  endfunction

endpackage
