// Rank power state types

package bsl_power_pkg;

  // Power state of one rank. A rank leaves reset with CKE low and takes no
  // command but the power-up PDX until it is awake.
  typedef enum logic [1:0] {
    RANK_OFF   = 2'd0,
    RANK_AWAKE = 2'd1,
    RANK_PD    = 2'd2,
    RANK_SR    = 2'd3
  } rank_state_e;

endpackage
