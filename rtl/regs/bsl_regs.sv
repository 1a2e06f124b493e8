// APB4 register file

module bsl_regs
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RANKS = 1,
  parameter int NUM_PORTS = 2
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,

  // APB4
  input  logic                                  i_apb_psel,
  input  logic                                  i_apb_penable,
  input  logic                                  i_apb_pwrite,
  input  logic         [APB_ADDR_W-1:0]         i_apb_paddr,
  input  logic         [APB_DATA_W-1:0]         i_apb_pwdata,
  input  logic         [APB_DATA_W/8-1:0]       i_apb_pstrb,
  input  logic         [2:0]                    i_apb_pprot,
  output logic                                  o_apb_pready,
  output logic         [APB_DATA_W-1:0]         o_apb_prdata,
  output logic                                  o_apb_pslverr,

  // Settings
  output addr_map_t                             o_amap,
  output ctrl_cfg_t                             o_ctrl_cfg,
  output timing_t      [NUM_POINTS-1:0]         o_timing_set,
  output logic         [NUM_POINTS-1:0]         o_timing_commit,
  output logic         [7:0]                    o_ref_fallback_cycles,

  // Status
  input  logic         [POINT_W-1:0]            i_point,
  input  chan_status_t [NUM_CHANNELS-1:0]       i_chan_status,
  input  logic                                  i_ref_fault,
  output logic                                  o_irq
);

endmodule
