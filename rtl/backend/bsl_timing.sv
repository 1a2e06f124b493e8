// Per-channel timing constraint counters

module bsl_timing
  import bsl_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // Commands issued this cycle
  input  issue_t      [1:0]             i_issue,

  // Legality for the coming cycle, registered
  output rank_legal_t [MAX_RANKS-1:0]   o_legal,

  // Timing banks
  input  logic                          i_load_valid,
  input  timing_t                       i_load,
  input  logic                          i_freeze,
  input  logic                          i_swap,
  input  logic signed [2:0]             i_shift,
  output timing_t                       o_timing
);

endmodule
