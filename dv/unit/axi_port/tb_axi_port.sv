// AXI port unit test tops

`timescale 1ns / 1ps

module tb_axi_port;
  tb_axi_port_env #(
    .NUM_CHANNELS(1),
    .AUDIO       (1'b0)
  ) u_env ();
endmodule

module tb_axi_port_rt;
  tb_axi_port_env #(
    .NUM_CHANNELS(1),
    .AUDIO       (1'b1)
  ) u_env ();
endmodule

module tb_axi_port_2ch;
  tb_axi_port_env #(
    .NUM_CHANNELS(2),
    .AUDIO       (1'b0)
  ) u_env ();
endmodule

module tb_axi_port_rt_2ch;
  tb_axi_port_env #(
    .NUM_CHANNELS(2),
    .AUDIO       (1'b1)
  ) u_env ();
endmodule

module tb_axi_port_rt_2rank;
  tb_axi_port_env #(
    .NUM_CHANNELS(2),
    .NUM_RANKS   (2),
    .AUDIO       (1'b1)
  ) u_env ();
endmodule
