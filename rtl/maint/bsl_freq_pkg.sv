// Operating-point switch steps

package bsl_freq_pkg;

  import bsl_pkg::*;

  // Step codes, as the register file reports them in the switch status
  typedef enum logic [3:0] {
    STEP_IDLE         = 4'd0,
    STEP_PAY          = 4'd1,
    STEP_DRAIN        = 4'd2,
    STEP_PRECHARGE    = 4'd3,
    STEP_SELF_REFRESH = 4'd4,
    STEP_QUIET        = 4'd5,
    STEP_FREEZE       = 4'd6,
    STEP_CLOCK        = 4'd7,
    STEP_RELOCK       = 4'd8,
    STEP_EXIT         = 4'd9,
    STEP_MRW          = 4'd10,
    STEP_MRW_WAIT     = 4'd11,
    STEP_FAILED       = 4'd15
  } freq_step_e;

  // Cycles a step waits before it trusts the registered channel status
  localparam int SETTLE_CYCLES = 3;

  // Cycles of pause ahead of o_quiet. A refresh or power request can still be
  // decided in the first paused cycle, and its command then needs two more
  // cycles to leave the DFI registers.
  localparam int PAUSE_CYCLES = 3;

  // Pause ahead of o_quiet in a switch without self-refresh. Power holds a
  // power-down or self-refresh exit that was asked for before the pause until
  // it is decided, which tCKE or tSR at their largest can delay by eight cycles.
  localparam int EXIT_WAIT_W = (T_CKE_W > T_SR_W) ? T_CKE_W : T_SR_W;
  localparam int EXIT_PAUSE_CYCLES = ((1 << EXIT_WAIT_W) - 1 + NUM_PHASES - 1) / NUM_PHASES
      + PAUSE_CYCLES;

  // Cycles the PHY master window is given to start after o_quiet rises
  localparam int QUIET_CYCLES = 3;

  // Frozen cycles ahead of the clock request. Three cover the decision-to-DFI
  // registers and a PHY master grant that raced the fall of o_quiet.
  localparam int FREEZE_LEAD = 3;

  localparam int DWELL_W = 4;

  // Cycles of the channel's report and the port's hold registers
  localparam int ACCEPT_HOLD_REGS = 3;

endpackage
