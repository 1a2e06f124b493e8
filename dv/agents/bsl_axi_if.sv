// AXI4 master-side signals of one port

interface bsl_axi_if (
  input logic clk
);

  import bsl_axi_pkg::*;

  logic            rst_n;
  longint unsigned cycle;
  real             now_ns;

  logic    aw_valid;
  logic    aw_ready;
  axi_ax_t aw;
  logic    w_valid;
  logic    w_ready;
  axi_w_t  w;
  logic    b_valid;
  logic    b_ready;
  axi_b_t  b;
  logic    ar_valid;
  logic    ar_ready;
  axi_ax_t ar;
  logic    r_valid;
  logic    r_ready;
  axi_r_t  r;

endinterface
