// Reference-time crossing

module bsl_reftime
  import bsl_pkg::*;
(
  input  logic       i_ref_clk,
  input  logic       i_ref_rst_n,
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  logic [7:0] i_fallback_cycles,
  output logic [3:0] o_ticks,
  output logic       o_fault
);

endmodule
