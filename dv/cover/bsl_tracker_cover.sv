// Read tracker cover points

module bsl_tracker_cover (
  input logic i_clk,
  input logic i_rst_n,
  input logic o_full
);

  full_read_slots: cover property (@(posedge i_clk) disable iff (!i_rst_n) o_full);

endmodule

bind bsl_dp_tracker bsl_tracker_cover u_tracker_cover (
  .i_clk  (i_clk),
  .i_rst_n(i_rst_n),
  .o_full (o_full)
);
