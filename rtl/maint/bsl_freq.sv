// Operating-point switch

module bsl_freq
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RANKS = 1
) (
  input  logic                                       i_clk,
  input  logic                                       i_rst_n,

  // Settings and requests
  input  freq_cfg_t                                  i_cfg,
  input  mrw_entry_t [NUM_POINTS-1:0][MRW_ENTRIES-1:0] i_mrw_table,
  input  timing_t    [NUM_POINTS-1:0]                i_timing_set,
  input  logic       [3:0]                           i_ref_ticks,
  input  logic                                       i_start,
  input  logic       [POINT_W-1:0]                   i_target,
  input  logic                                       i_boot_req,
  output logic                                       o_boot_done,
  output logic       [POINT_W-1:0]                   o_point,
  output freq_status_t                               o_status,
  output err_event_t                                 o_err,

  // Clock generator
  output logic                                       o_clkgen_req,
  output logic       [POINT_W-1:0]                   o_clkgen_point,
  input  logic                                       i_clkgen_ack,

  // PHY frequency change
  output logic       [NUM_CHANNELS-1:0]              o_phy_init_start,
  output logic       [NUM_CHANNELS-1:0][POINT_W-1:0] o_phy_freq,
  input  logic       [NUM_CHANNELS-1:0]              i_phy_init_complete,

  // Timing banks of every channel
  output logic                                       o_timing_load,
  output timing_t                                    o_timing_next,
  output logic                                       o_timing_freeze,
  output logic                                       o_timing_swap,
  output logic signed [2:0]                          o_timing_shift,

  // Channels
  output logic                                       o_hold_admit,
  output logic                                       o_hold_queue,
  output logic                                       o_pause,
  input  chan_status_t [NUM_CHANNELS-1:0]            i_chan_status,
  output logic                                       o_pay_refresh,
  input  logic       [NUM_CHANNELS-1:0]              i_refresh_ready,
  output logic                                       o_sr_enter,
  output logic                                       o_sr_exit,
  input  logic       [NUM_CHANNELS-1:0]              i_all_sr,
  output maint_req_t [NUM_CHANNELS-1:0]              o_req,
  input  logic       [NUM_CHANNELS-1:0]              i_ack,

  // PHY master window inside a switch
  output logic                                       o_quiet,
  input  logic                                       i_window_busy
);

  // Interim outputs until the unit is built
  assign o_boot_done = 1'b1;
  assign o_point = '0;
  assign o_status = '0;
  assign o_err = '0;
  assign o_clkgen_req = 1'b0;
  assign o_clkgen_point = '0;
  assign o_phy_init_start = '0;
  assign o_phy_freq = '0;
  timing_t    set_r;
  logic [1:0] hold_r;
  logic       load_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r <= TIMING_DEFAULT;
      hold_r <= '0;
      load_r <= 1'b0;
    end else begin
      set_r <= i_timing_set[0];
      load_r <= (set_r != i_timing_set[0]);
      hold_r <= {hold_r[0], (set_r != i_timing_set[0])};
    end
  end
  assign o_timing_load = load_r;
  assign o_timing_next = set_r;
  assign o_timing_freeze = 1'b0;
  assign o_timing_swap = hold_r[0] && !hold_r[1];
  assign o_timing_shift = '0;
  assign o_hold_admit = 1'b0;
  assign o_hold_queue = |hold_r;
  assign o_pause = 1'b0;
  assign o_pay_refresh = 1'b0;
  assign o_sr_enter = 1'b0;
  assign o_sr_exit = 1'b0;
  assign o_req = '0;
  assign o_quiet = 1'b0;

endmodule
