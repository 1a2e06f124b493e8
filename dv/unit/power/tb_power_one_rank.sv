// Power unit testbench, one rank

module tb_power_one_rank;

  tb_power #(
    .NUM_RANKS(1)
  ) u_tb ();

endmodule
