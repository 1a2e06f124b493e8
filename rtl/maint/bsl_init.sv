// Power-up, training and PHY windows

module bsl_init
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RANKS = 1
) (
  input  logic                                       i_clk,
  input  logic                                       i_rst_n,

  // Settings and requests
  input  init_cfg_t                                  i_cfg,
  input  mrw_entry_t [INIT_MRW_ENTRIES-1:0]          i_mrw_table,
  input  logic                                       i_start,
  input  logic       [3:0]                           i_ref_ticks,
  output init_status_t                               o_status,
  output err_event_t                                 o_err_timeout,
  output err_event_t                                 o_err_train,
  output err_event_t                                 o_err_phy,
  output err_event_t                                 o_err_window,
  output logic                                       o_ready,
  output logic                                       o_fail,

  // Boot point through the switch unit, CKE through the power units
  output logic                                       o_boot_req,
  input  logic                                       i_boot_done,
  output logic                                       o_cke_req,
  input  logic       [NUM_CHANNELS-1:0]              i_cke_done,

  // PHY
  output logic       [NUM_CHANNELS-1:0]              o_dram_reset_n,
  output logic       [NUM_CHANNELS-1:0]              o_phy_init_start,
  input  logic       [NUM_CHANNELS-1:0]              i_phy_init_complete,
  output logic       [NUM_CHANNELS-1:0]              o_phy_train_req,
  output logic       [NUM_CHANNELS-1:0][TRAIN_STEP_W-1:0] o_phy_train_step,
  input  logic       [NUM_CHANNELS-1:0]              i_phy_train_done,
  input  logic       [NUM_CHANNELS-1:0]              i_phy_train_fail,
  input  logic       [NUM_CHANNELS-1:0]              i_phyupd_req,
  output logic       [NUM_CHANNELS-1:0]              o_phyupd_ack,
  output logic       [NUM_CHANNELS-1:0]              o_ctrlupd_req,
  input  logic       [NUM_CHANNELS-1:0]              i_ctrlupd_ack,
  input  logic       [NUM_CHANNELS-1:0]              i_phymstr_req,
  output logic       [NUM_CHANNELS-1:0]              o_phymstr_ack,
  input  logic       [NUM_CHANNELS-1:0]              i_phy_error,

  // Channels
  input  chan_status_t [NUM_CHANNELS-1:0]            i_chan_status,
  output logic       [NUM_CHANNELS-1:0]              o_hold_queue,
  output logic       [NUM_CHANNELS-1:0]              o_pay_refresh,
  input  logic       [NUM_CHANNELS-1:0]              i_refresh_ready,
  output logic       [NUM_CHANNELS-1:0][MAX_RANKS-1:0] o_wake,
  output maint_req_t [NUM_CHANNELS-1:0]              o_req,
  input  logic       [NUM_CHANNELS-1:0]              i_ack,

  // Switch coordination
  input  logic                                       i_switch_busy,
  input  logic                                       i_switch_quiet,
  output logic                                       o_window_busy
);

  // Interim outputs until the unit is built
  assign o_status = '0;
  assign o_err_timeout = '0;
  assign o_err_train = '0;
  assign o_err_phy = '0;
  assign o_err_window = '0;
  assign o_ready = 1'b1;
  assign o_fail = 1'b0;
  assign o_boot_req = 1'b0;
  assign o_cke_req = 1'b0;
  assign o_dram_reset_n = '1;
  assign o_phy_init_start = '0;
  assign o_phy_train_req = '0;
  assign o_phy_train_step = '0;
  assign o_phyupd_ack = '0;
  assign o_ctrlupd_req = '0;
  assign o_phymstr_ack = '0;
  assign o_hold_queue = '0;
  assign o_pay_refresh = '0;
  assign o_wake = '0;
  assign o_req = '0;
  assign o_window_busy = 1'b0;

endmodule
