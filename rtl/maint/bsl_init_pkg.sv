// Initialization steps and PHY window kinds

package bsl_init_pkg;

  import bsl_pkg::*;

  // Power-up step, as firmware reads it in the initialization status
  typedef enum logic [3:0] {
    STEP_BOOT       = 4'd0,
    STEP_WAIT_START = 4'd1,
    STEP_RESET      = 4'd2,
    STEP_CKE_WAIT   = 4'd3,
    STEP_CKE        = 4'd4,
    STEP_FIRST_CMD  = 4'd5,
    STEP_PHY_INIT   = 4'd6,
    STEP_MRW        = 4'd7,
    STEP_ZQ         = 4'd8,
    STEP_TRAIN      = 4'd9,
    STEP_DONE       = 4'd10,
    STEP_FAILED     = 4'd11
  } init_step_e;

  // What a PHY window was opened for, reported with a window overrun
  typedef enum logic [1:0] {
    WINDOW_PHYUPD  = 2'd0,
    WINDOW_CTRLUPD = 2'd1,
    WINDOW_MASTER  = 2'd2
  } window_kind_e;

  // PHY window of one channel
  typedef enum logic [2:0] {
    WSTATE_IDLE   = 3'd0,
    WSTATE_PAY    = 3'd1,
    WSTATE_DRAIN  = 3'd2,
    WSTATE_CLOSE  = 3'd3,
    WSTATE_QUIET  = 3'd4,
    WSTATE_GRANT  = 3'd5,
    WSTATE_END    = 3'd6,
    WSTATE_SWITCH = 3'd7
  } window_state_e;

  // Cycles from the last maintenance decision until its command has left
  // the DFI pipeline
  localparam int QUIET_CYCLES = DECISION_TO_DFI + 2;

  // Cycles that a drain lasts at least, so that a power-state exit requested
  // before the pause has left the DFI pipeline. The exit waits at most tCKE
  // or tSR at their largest encoding.
  localparam int EXIT_WAIT_W = (T_CKE_W > T_SR_W) ? T_CKE_W : T_SR_W;
  localparam int EXIT_TAIL_CYCLES = ((1 << EXIT_WAIT_W) - 1 + NUM_PHASES - 1) / NUM_PHASES
      + DECISION_TO_DFI + 2;

endpackage
