// Timing unit testbench, one rank

module bsl_timing_one_rank_tb;

  bsl_timing_tb #(
    .NUM_RANKS(1)
  ) u_tb ();

endmodule
