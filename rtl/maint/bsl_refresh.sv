// Refresh, temperature polling and ZQ calibration

module bsl_refresh
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Settings and reference time
  input  refresh_cfg_t                           i_cfg,
  input  temp_entry_t [TEMP_ENTRIES-1:0]         i_temp_table,
  input  logic        [3:0]                      i_ref_ticks,
  input  logic                                   i_enable,

  // Debt payment before a switch or a PHY window
  input  logic                                   i_pay_switch,
  input  logic                                   i_pay_window,
  output logic                                   o_switch_ready,
  output logic                                   o_window_ready,

  // Channel and power state
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] i_bank_queued,
  input  logic        [MAX_RANKS-1:0]            i_rank_sr,
  input  logic        [MAX_RANKS-1:0]            i_srx,
  input  logic        [MAX_RANKS-1:0]            i_sr_want,
  output logic        [MAX_RANKS-1:0]            o_round_done,
  output logic        [MAX_RANKS-1:0]            o_wake,

  // Scheduler
  output maint_req_t                             o_req,
  input  logic                                   i_ack,
  input  mrr_data_t                              i_mrr,

  // Status and errors
  output refresh_status_t                        o_status,
  output err_event_t                             o_err_range,
  output err_event_t                             o_err_miss
);

  // Interim outputs until the unit is built
  assign o_switch_ready = 1'b1;
  assign o_window_ready = 1'b1;
  assign o_round_done = '1;
  assign o_wake = '0;
  assign o_req = '0;
  assign o_status = '0;
  assign o_err_range = '0;
  assign o_err_miss = '0;

endmodule
