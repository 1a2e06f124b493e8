// Synthesized controller behind the RTL top's parameters and port types

module bsl_top
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RANKS = 1,
  parameter int NUM_PORTS = 2
) (
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  logic                                          i_ref_clk,
  input  logic                                          i_ref_rst_n,

  // AXI4 slave ports, port 0 is the real-time port
  input  logic     [NUM_PORTS-1:0]                      i_axi_aw_valid,
  output logic     [NUM_PORTS-1:0]                      o_axi_aw_ready,
  input  axi_ax_t  [NUM_PORTS-1:0]                      i_axi_aw,
  input  logic     [NUM_PORTS-1:0]                      i_axi_w_valid,
  output logic     [NUM_PORTS-1:0]                      o_axi_w_ready,
  input  axi_w_t   [NUM_PORTS-1:0]                      i_axi_w,
  output logic     [NUM_PORTS-1:0]                      o_axi_b_valid,
  input  logic     [NUM_PORTS-1:0]                      i_axi_b_ready,
  output axi_b_t   [NUM_PORTS-1:0]                      o_axi_b,
  input  logic     [NUM_PORTS-1:0]                      i_axi_ar_valid,
  output logic     [NUM_PORTS-1:0]                      o_axi_ar_ready,
  input  axi_ax_t  [NUM_PORTS-1:0]                      i_axi_ar,
  output logic     [NUM_PORTS-1:0]                      o_axi_r_valid,
  input  logic     [NUM_PORTS-1:0]                      i_axi_r_ready,
  output axi_r_t   [NUM_PORTS-1:0]                      o_axi_r,

  // APB4 register port
  input  logic                                          i_apb_psel,
  input  logic                                          i_apb_penable,
  input  logic                                          i_apb_pwrite,
  input  logic     [APB_ADDR_W-1:0]                     i_apb_paddr,
  input  logic     [APB_DATA_W-1:0]                     i_apb_pwdata,
  input  logic     [APB_DATA_W/8-1:0]                   i_apb_pstrb,
  input  logic     [2:0]                                i_apb_pprot,
  output logic                                          o_apb_pready,
  output logic     [APB_DATA_W-1:0]                     o_apb_prdata,
  output logic                                          o_apb_pslverr,

  // Clock generator handshake
  output logic                                          o_clkgen_req,
  output logic     [POINT_W-1:0]                        o_clkgen_point,
  input  logic                                          i_clkgen_ack,

  // PHY control, per channel
  output logic     [NUM_CHANNELS-1:0]                   o_dram_reset_n,
  output logic     [NUM_CHANNELS-1:0]                   o_phy_init_start,
  output logic     [NUM_CHANNELS-1:0][POINT_W-1:0]      o_phy_freq,
  input  logic     [NUM_CHANNELS-1:0]                   i_phy_init_complete,
  output logic     [NUM_CHANNELS-1:0]                   o_phy_train_req,
  output logic     [NUM_CHANNELS-1:0][2:0]              o_phy_train_step,
  input  logic     [NUM_CHANNELS-1:0]                   i_phy_train_done,
  input  logic     [NUM_CHANNELS-1:0]                   i_phy_train_fail,
  input  logic     [NUM_CHANNELS-1:0]                   i_phyupd_req,
  output logic     [NUM_CHANNELS-1:0]                   o_phyupd_ack,
  output logic     [NUM_CHANNELS-1:0]                   o_ctrlupd_req,
  input  logic     [NUM_CHANNELS-1:0]                   i_ctrlupd_ack,
  input  logic     [NUM_CHANNELS-1:0]                   i_phymstr_req,
  output logic     [NUM_CHANNELS-1:0]                   o_phymstr_ack,
  input  logic     [NUM_CHANNELS-1:0]                   i_phy_error,

  // DFI-style command and data, per channel
  output dfi_cmd_t [NUM_CHANNELS-1:0][NUM_PHASES-1:0]   o_dfi_cmd,
  output logic     [NUM_CHANNELS-1:0][NUM_PHASES-1:0]   o_dfi_wrdata_en,
  output logic     [NUM_CHANNELS-1:0][DFI_DATA_W-1:0]   o_dfi_wrdata,
  output logic     [NUM_CHANNELS-1:0][DFI_MASK_W-1:0]   o_dfi_wrdata_mask,
  input  logic     [NUM_CHANNELS-1:0][NUM_PHASES-1:0]   i_dfi_rddata_valid,
  input  logic     [NUM_CHANNELS-1:0][DFI_DATA_W-1:0]   i_dfi_rddata,

  output logic                                          o_irq
);

  // The netlist is built for one parameter set and has flat vector ports
  bsl_top_netlist u_netlist (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_ref_clk          (i_ref_clk),
    .i_ref_rst_n        (i_ref_rst_n),
    .i_axi_aw_valid     (i_axi_aw_valid),
    .o_axi_aw_ready     (o_axi_aw_ready),
    .i_axi_aw           (i_axi_aw),
    .i_axi_w_valid      (i_axi_w_valid),
    .o_axi_w_ready      (o_axi_w_ready),
    .i_axi_w            (i_axi_w),
    .o_axi_b_valid      (o_axi_b_valid),
    .i_axi_b_ready      (i_axi_b_ready),
    .o_axi_b            (o_axi_b),
    .i_axi_ar_valid     (i_axi_ar_valid),
    .o_axi_ar_ready     (o_axi_ar_ready),
    .i_axi_ar           (i_axi_ar),
    .o_axi_r_valid      (o_axi_r_valid),
    .i_axi_r_ready      (i_axi_r_ready),
    .o_axi_r            (o_axi_r),
    .i_apb_psel         (i_apb_psel),
    .i_apb_penable      (i_apb_penable),
    .i_apb_pwrite       (i_apb_pwrite),
    .i_apb_paddr        (i_apb_paddr),
    .i_apb_pwdata       (i_apb_pwdata),
    .i_apb_pstrb        (i_apb_pstrb),
    .i_apb_pprot        (i_apb_pprot),
    .o_apb_pready       (o_apb_pready),
    .o_apb_prdata       (o_apb_prdata),
    .o_apb_pslverr      (o_apb_pslverr),
    .o_clkgen_req       (o_clkgen_req),
    .o_clkgen_point     (o_clkgen_point),
    .i_clkgen_ack       (i_clkgen_ack),
    .o_dram_reset_n     (o_dram_reset_n),
    .o_phy_init_start   (o_phy_init_start),
    .o_phy_freq         (o_phy_freq),
    .i_phy_init_complete(i_phy_init_complete),
    .o_phy_train_req    (o_phy_train_req),
    .o_phy_train_step   (o_phy_train_step),
    .i_phy_train_done   (i_phy_train_done),
    .i_phy_train_fail   (i_phy_train_fail),
    .i_phyupd_req       (i_phyupd_req),
    .o_phyupd_ack       (o_phyupd_ack),
    .o_ctrlupd_req      (o_ctrlupd_req),
    .i_ctrlupd_ack      (i_ctrlupd_ack),
    .i_phymstr_req      (i_phymstr_req),
    .o_phymstr_ack      (o_phymstr_ack),
    .i_phy_error        (i_phy_error),
    .o_dfi_cmd          (o_dfi_cmd),
    .o_dfi_wrdata_en    (o_dfi_wrdata_en),
    .o_dfi_wrdata       (o_dfi_wrdata),
    .o_dfi_wrdata_mask  (o_dfi_wrdata_mask),
    .i_dfi_rddata_valid (i_dfi_rddata_valid),
    .i_dfi_rddata       (i_dfi_rddata),
    .o_irq              (o_irq)
  );

endmodule
