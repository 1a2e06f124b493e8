// AXI4 slave port

module bsl_axi_port
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int PORT_ID = 0,
  parameter bit AUDIO = 1'b0
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  addr_map_t                            i_amap,
  input  logic                                 i_fail,

  // AXI4 slave
  input  logic                                 i_aw_valid,
  output logic                                 o_aw_ready,
  input  axi_ax_t                              i_aw,
  input  logic                                 i_w_valid,
  output logic                                 o_w_ready,
  input  axi_w_t                               i_w,
  output logic                                 o_b_valid,
  input  logic                                 i_b_ready,
  output axi_b_t                               o_b,
  input  logic                                 i_ar_valid,
  output logic                                 o_ar_ready,
  input  axi_ax_t                              i_ar,
  output logic                                 o_r_valid,
  input  logic                                 i_r_ready,
  output axi_r_t                               o_r,

  // Pieces, one head per channel
  output logic     [NUM_CHANNELS-1:0]          o_piece_valid,
  output piece_t   [NUM_CHANNELS-1:0]          o_piece,
  input  logic     [NUM_CHANNELS-1:0]          i_piece_take,
  output logic                                 o_wbeat_valid,
  output wbeat_t                               o_wbeat,

  // Read data from each channel
  input  rret_t    [NUM_CHANNELS-1:0]          i_rret,

  // Real-time port only
  input  logic     [NUM_CHANNELS-1:0][QIDX_W:0] i_rt_space,
  output logic     [NUM_CHANNELS-1:0]          o_audio_pending,
  output logic     [NUM_CHANNELS-1:0]          o_audio_wake
);

endmodule
