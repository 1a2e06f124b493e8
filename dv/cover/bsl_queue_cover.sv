// Command queue cover points

module bsl_queue_cover
  import bsl_pkg::*;
(
  input logic            i_clk,
  input logic            i_rst_n,
  input logic [QIDX_W:0] o_free_count
);

  full_queue: cover property (@(posedge i_clk) disable iff (!i_rst_n) o_free_count == '0);

endmodule

bind bsl_cmd_queue bsl_queue_cover u_queue_cover (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .o_free_count(o_free_count)
);
