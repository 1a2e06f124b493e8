// Rank power states

module bsl_power
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Settings and reference time
  input  power_cfg_t                             i_cfg,
  input  logic        [3:0]                      i_ref_ticks,
  input  logic                                   i_enable,

  // Power-up: raise CKE of every rank
  input  logic                                   i_cke_req,
  output logic                                   o_cke_done,

  // Activity and wake requests
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] i_bank_queued,
  input  logic                                   i_busy,
  input  logic                                   i_audio_wake,
  input  logic        [MAX_RANKS-1:0]            i_wake,

  // Self-refresh for a switch
  input  logic                                   i_sr_enter,
  input  logic                                   i_sr_exit,
  output logic                                   o_all_sr,

  // Refresh coordination
  input  logic        [MAX_RANKS-1:0]            i_round_done,
  output logic        [MAX_RANKS-1:0]            o_sr_want,
  output logic        [MAX_RANKS-1:0]            o_rank_sr,
  output logic        [MAX_RANKS-1:0]            o_srx,

  // Scheduler
  output logic        [MAX_RANKS-1:0]            o_rank_awake,
  output maint_req_t                             o_req,
  input  logic                                   i_ack,

  output power_status_t                          o_status
);

  // Interim outputs until the unit is built
  assign o_cke_done = 1'b1;
  assign o_all_sr = 1'b0;
  assign o_sr_want = '0;
  assign o_rank_sr = '0;
  assign o_srx = '0;
  assign o_rank_awake = '1;
  assign o_req = '0;
  assign o_status = '0;

endmodule
