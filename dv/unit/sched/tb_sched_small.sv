// Scheduler testbench with one rank

module tb_sched_small;

  tb_sched #(
    .NUM_RANKS(1)
  ) u_tb ();

endmodule
