// No command while the clock is stretched

module bsl_freq_stretch_formal
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_freq_pkg::*;
(
  input logic                                      clk,
  input logic                                      rst_n,

  // Switch settings and requests
  input freq_cfg_t                                 cfg,
  input mrw_entry_t [NUM_POINTS-1:0][MRW_ENTRIES-1:0] mrw_table,
  input timing_t    [NUM_POINTS-1:0]               timing_set,
  input logic       [3:0]                          ref_ticks,
  input logic                                      start,
  input logic       [POINT_W-1:0]                  target,
  input logic                                      boot_req,

  // Clock generator and PHY
  input logic                                      clkgen_ack,
  input logic                                      phy_init_complete,

  // Channel replies
  input chan_status_t                              chan_status,
  input logic                                      refresh_ready,
  input logic                                      all_sr,
  input logic                                      ack,
  input logic                                      window_busy,

  // Decisions of the channel model
  input logic                                      queue_decide,
  input logic                                      maint_decide,
  input logic                                      init_decide
);

  localparam int PIPE_DEPTH = DECISION_TO_DFI;
  localparam int EXIT_LIMIT = EXIT_PAUSE_CYCLES - PAUSE_CYCLES;
  localparam int PAUSED_W = 5;

  logic                     boot_done;
  logic [POINT_W-1:0]       point;
  freq_status_t             status;
  err_event_t               err;
  logic                     clkgen_req;
  logic [POINT_W-1:0]       clkgen_point;
  logic                     phy_init_start;
  logic [POINT_W-1:0]       phy_freq;
  logic                     timing_load;
  timing_t                  timing_next;
  logic                     timing_freeze;
  logic                     timing_swap;
  logic signed [2:0]        timing_shift;
  logic                     hold_admit;
  logic                     hold_queue;
  logic                     pause;
  logic                     pay_refresh;
  logic                     sr_enter;
  logic                     sr_exit;
  maint_req_t               request;
  logic                     quiet;

  logic                     started = 1'b0;
  logic                     decide;
  logic [PIPE_DEPTH-1:0]    pipe_r;
  logic                     stretch_r;
  logic                     pause_r;
  logic                     quiet_r;
  logic                     quiet_rr;
  logic                     busy_r;
  logic                     window_busy_r;
  logic                     clkgen_req_r;
  logic                     clkgen_ack_r;
  logic [PAUSED_W-1:0]      paused_r;

  bsl_freq #(
    .NUM_CHANNELS(1),
    .NUM_RANKS   (1)
  ) u_freq (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_cfg              (cfg),
    .i_mrw_table        (mrw_table),
    .i_timing_set       (timing_set),
    .i_ref_ticks        (ref_ticks),
    .i_start            (start),
    .i_target           (target),
    .i_boot_req         (boot_req),
    .o_boot_done        (boot_done),
    .o_point            (point),
    .o_status           (status),
    .o_err              (err),
    .o_clkgen_req       (clkgen_req),
    .o_clkgen_point     (clkgen_point),
    .i_clkgen_ack       (clkgen_ack),
    .o_phy_init_start   (phy_init_start),
    .o_phy_freq         (phy_freq),
    .i_phy_init_complete(phy_init_complete),
    .o_timing_load      (timing_load),
    .o_timing_next      (timing_next),
    .o_timing_freeze    (timing_freeze),
    .o_timing_swap      (timing_swap),
    .o_timing_shift     (timing_shift),
    .o_hold_admit       (hold_admit),
    .o_hold_queue       (hold_queue),
    .o_pause            (pause),
    .i_chan_status      (chan_status),
    .o_pay_refresh      (pay_refresh),
    .i_refresh_ready    (refresh_ready),
    .o_sr_enter         (sr_enter),
    .o_sr_exit          (sr_exit),
    .i_all_sr           (all_sr),
    .o_req              (request),
    .i_ack              (ack),
    .o_quiet            (quiet),
    .i_window_busy      (window_busy)
  );

  // Model the channel from decision to DFI
  assign decide = queue_decide || maint_decide || init_decide || ack;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      pipe_r <= '0;
      stretch_r <= 1'b0;
      pause_r <= 1'b0;
      quiet_r <= 1'b0;
      quiet_rr <= 1'b0;
      busy_r <= 1'b0;
      window_busy_r <= 1'b0;
      clkgen_req_r <= 1'b0;
      clkgen_ack_r <= 1'b0;
      paused_r <= '0;
    end else begin
      pipe_r <= {pipe_r[PIPE_DEPTH-2:0], decide};
      stretch_r <= clkgen_req || clkgen_ack;
      pause_r <= pause;
      quiet_r <= quiet;
      quiet_rr <= quiet_r;
      busy_r <= status.busy;
      window_busy_r <= window_busy;
      clkgen_req_r <= clkgen_req;
      clkgen_ack_r <= clkgen_ack;
      if (!pause) begin
        paused_r <= '0;
      end else if (paused_r != '1) begin
        paused_r <= paused_r + 1'b1;
      end
    end
  end

  // Keep to the neighbours' rules
  always_ff @(posedge clk) begin
    if (!started) assume (!rst_n);
    if (rst_n) begin
      // The scheduler reads the queue hold in the decision cycle, and no rank
      // is awake for traffic before initialization, which waits for the boot.
      assume (!queue_decide || (!hold_queue && boot_done));

      // Refresh and power raise nothing once the pause is seen. A request that
      // was pending can still be decided in the first paused cycle, and a
      // power exit asked for earlier holds until decided, which tCKE or tSR at
      // their largest delay by eight cycles. In a switch with self-refresh no
      // exit is pending. The self-refresh exit of the switch and the wake of a
      // rank that a switch MRW names are allowed.
      assume (!maint_decide || !pause_r || (!sr_enter && paused_r <= PAUSED_W'(EXIT_LIMIT))
          || sr_exit || request.valid);
      assume (!maint_decide || boot_done);

      // Initialization sends its power-up commands after the boot, and a PHY
      // window backs off once the switch is busy, so only a PREA that it asked
      // for earlier can still be decided. That PREA is legal within tRAS,
      // which is far shorter than the pay, drain and precharge steps ahead of
      // the pause. No command is sent inside a window.
      assume (!init_decide || (boot_done && !pause_r));

      // Inside a switch a window claims the channel only while quiet, and is
      // granted at most one cycle later
      assume (!(window_busy && !window_busy_r) || !busy_r || quiet || quiet_r || quiet_rr);

      // Acknowledges answer a request, and the clock generator keeps the
      // four-phase handshake
      assume (!ack || request.valid);
      assume (!(clkgen_ack && !clkgen_ack_r) || clkgen_req);
      assume (!(!clkgen_ack && clkgen_ack_r) || !clkgen_req);
    end
  end

  // Check the stretch and the decisions around it
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (!stretch_r || !pipe_r[PIPE_DEPTH-1]);
      assert (!decide || !(timing_freeze || clkgen_req || clkgen_ack));
    end
  end

  // Reach a stretch after traffic and a paused power exit
  always_comb begin
    if (rst_n) begin
      cover (clkgen_ack && !sr_enter && paused_r > PAUSED_W'(EXIT_LIMIT));
      cover (maint_decide && pause_r && paused_r == PAUSED_W'(EXIT_LIMIT));
    end
  end
`else
  f_no_command_stretched :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(clkgen_req || clkgen_ack) |-> !pipe_r[PIPE_DEPTH-1]);

  f_no_decision_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      (timing_freeze || clkgen_req || clkgen_ack) |-> !decide);
`endif

endmodule
