// Operating-point switch steps

package bsl_freq_pkg;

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

  // Cycles the PHY master window is given to start after o_quiet rises
  localparam int QUIET_CYCLES = 3;

  // Frozen cycles ahead of the clock request. Three cover the decision-to-DFI
  // registers and a PHY master grant that raced the fall of o_quiet.
  localparam int FREEZE_LEAD = 3;

  localparam int DWELL_W = 2;

endpackage
