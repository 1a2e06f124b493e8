// Four-activate window cover points

module bsl_faw_cover (
  input logic i_clk,
  input int   i_swap_windows
);

  int seen_r = 0;

  always @(posedge i_clk) seen_r <= i_swap_windows;

  corner_faw_across_swap: cover property (@(posedge i_clk) i_swap_windows > seen_r);

endmodule

bind bsl_phy_model bsl_faw_cover u_faw_cover (
  .i_clk         (i_clk),
  .i_swap_windows(u_dev.faw_swap_windows)
);
