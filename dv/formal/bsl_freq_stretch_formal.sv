// No command while the clock is stretched

module bsl_freq_stretch_formal
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_freq_pkg::*;
  import bsl_init_pkg::*;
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

  // Clock generator and PHY
  input logic                                      clkgen_ack,
  input logic                                      phy_init_complete,

  // Channel replies
  input chan_status_t                              chan_status,
  input logic                                      refresh_ready,
  input logic                                      refresh_sr,
  input logic                                      all_sr,
  input logic                                      ack,

  // Payment reports, and the escalation wait narrowed to three bits
  input logic       [2:0]                          pay_wait,
  input logic                                      pay_blocked,

  // Initialization settings, PHY training and windows
  input init_cfg_t                                 init_cfg,
  input mrw_entry_t [INIT_MRW_ENTRIES-1:0]         init_mrw_table,
  input logic                                      init_start,
  input logic                                      cke_done,
  input logic                                      phy_train_done,
  input logic                                      phy_train_fail,
  input logic                                      phyupd_req,
  input logic                                      ctrlupd_ack,
  input logic                                      phymstr_req,
  input logic                                      phy_error,
  input logic                                      window_ready,

  // Decisions of the channel model
  input logic                                      queue_decide,
  input logic                                      maint_decide,
  input logic                                      init_ack
);

  localparam int PIPE_DEPTH = DECISION_TO_DFI;
  localparam int EXIT_LIMIT = EXIT_PAUSE_CYCLES - PAUSE_CYCLES;
  localparam int PAUSED_W = 5;
  localparam int PAY_TICKS_W = 17;
  // Wait of the real-time port past the best-effort hold, narrowed like the
  // escalation wait
  localparam int AUDIO_WAIT = 2;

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
  logic                     hold_best_effort;
  logic                     hold_accept;
  logic                     hold_queue;
  logic                     pause;
  logic                     pay_refresh;
  logic                     sr_enter;
  logic                     sr_exit;
  maint_req_t               request;
  logic                     quiet;
  logic                     boot_req;
  logic                     window_busy;

  init_status_t             init_status;
  err_event_t               init_err_timeout;
  err_event_t               init_err_train;
  err_event_t               init_err_phy;
  err_event_t               init_err_window;
  logic                     init_ready;
  logic                     init_pause;
  logic                     init_fail;
  logic                     cke_req;
  logic                     dram_reset_n;
  logic                     init_phy_start;
  logic                     phy_train_req;
  logic [TRAIN_STEP_W-1:0]  phy_train_step;
  logic                     phyupd_ack;
  logic                     ctrlupd_req;
  logic                     phymstr_ack;
  logic                     init_hold_queue;
  logic                     init_pay_refresh;
  logic [MAX_RANKS-1:0]     init_wake;
  maint_req_t               init_req;
  logic                     init_decide;

  logic                     started = 1'b0;
  logic                     decide;
  logic [PIPE_DEPTH-1:0]    pipe_r;
  logic                     stretch_r;
  logic                     pause_r;
  logic                     busy_r;
  logic                     clkgen_req_r;
  logic                     clkgen_ack_r;
  logic [PAUSED_W-1:0]      paused_r;
  logic                     init_req_r;
  logic                     carried_r;
  logic [PAY_TICKS_W-1:0]   pay_ticks_r;
  logic                     escalated_r;
  logic [2:0]               pay_wait_r;

  bsl_freq #(
    .NUM_CHANNELS    (1),
    .NUM_RANKS       (1),
    .AUDIO_WAIT_TICKS(AUDIO_WAIT)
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
    .o_hold_best_effort (hold_best_effort),
    .o_hold_accept      (hold_accept),
    .o_hold_queue       (hold_queue),
    .o_pause            (pause),
    .i_chan_status      (chan_status),
    .o_pay_refresh      (pay_refresh),
    .i_refresh_ready    (refresh_ready),
    .i_refresh_sr       (refresh_sr),
    .o_pay_self_refresh (),
    .i_pay_wait         (16'(pay_wait)),
    .i_pay_blocked      (pay_blocked),
    .i_audio_held       ('0),
    .o_sr_enter         (sr_enter),
    .o_sr_exit          (sr_exit),
    .i_all_sr           (all_sr),
    .o_req              (request),
    .i_ack              (ack),
    .o_quiet            (quiet),
    .i_window_busy      (window_busy)
  );

  bsl_init #(
    .NUM_CHANNELS(1),
    .NUM_RANKS   (1)
  ) u_init (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_cfg              (init_cfg),
    .i_mrw_table        (init_mrw_table),
    .i_start            (init_start),
    .i_ref_ticks        (ref_ticks),
    .o_status           (init_status),
    .o_err_timeout      (init_err_timeout),
    .o_err_train        (init_err_train),
    .o_err_phy          (init_err_phy),
    .o_err_window       (init_err_window),
    .o_ready            (init_ready),
    .o_pause            (init_pause),
    .o_fail             (init_fail),
    .o_boot_req         (boot_req),
    .i_boot_done        (boot_done),
    .o_cke_req          (cke_req),
    .i_cke_done         (cke_done),
    .o_dram_reset_n     (dram_reset_n),
    .o_phy_init_start   (init_phy_start),
    .i_phy_init_complete(phy_init_complete),
    .o_phy_train_req    (phy_train_req),
    .o_phy_train_step   (phy_train_step),
    .i_phy_train_done   (phy_train_done),
    .i_phy_train_fail   (phy_train_fail),
    .i_phyupd_req       (phyupd_req),
    .o_phyupd_ack       (phyupd_ack),
    .o_ctrlupd_req      (ctrlupd_req),
    .i_ctrlupd_ack      (ctrlupd_ack),
    .i_phymstr_req      (phymstr_req),
    .o_phymstr_ack      (phymstr_ack),
    .i_phy_error        (phy_error),
    .i_chan_status      (chan_status),
    .o_hold_queue       (init_hold_queue),
    .o_pay_refresh      (init_pay_refresh),
    .i_refresh_ready    (window_ready),
    .o_wake             (init_wake),
    .o_req              (init_req),
    .i_ack              (init_ack),
    .i_point            (point),
    .i_switch_busy      (status.busy),
    .i_switch_quiet     (quiet),
    .o_window_busy      (window_busy)
  );

  // Model the channel from decision to DFI. The scheduler decides a request
  // of initialization in the cycle of its acknowledge.
  assign init_decide = init_ack;
  assign decide = queue_decide || maint_decide || init_decide || ack;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      pipe_r <= '0;
      stretch_r <= 1'b0;
      pause_r <= 1'b0;
      busy_r <= 1'b0;
      clkgen_req_r <= 1'b0;
      clkgen_ack_r <= 1'b0;
      paused_r <= '0;
      init_req_r <= 1'b0;
      carried_r <= 1'b0;
      pay_ticks_r <= '0;
      escalated_r <= 1'b0;
      pay_wait_r <= '0;
    end else begin
      pipe_r <= {pipe_r[PIPE_DEPTH-2:0], decide};
      stretch_r <= clkgen_req || clkgen_ack;
      pause_r <= pause;
      busy_r <= status.busy;
      clkgen_req_r <= clkgen_req;
      clkgen_ack_r <= clkgen_ack;
      init_req_r <= init_req.valid && !init_ack;
      carried_r <= init_req.valid && !init_ack && (carried_r || !busy_r);
      pay_wait_r <= pay_wait;

      // Sum the reference ticks over the payment steps of a switch
      if (status.step == STEP_IDLE) begin
        pay_ticks_r <= '0;
        escalated_r <= 1'b0;
      end else if (status.step == STEP_PAY) begin
        if (!pay_ticks_r[PAY_TICKS_W-1]) begin
          pay_ticks_r <= pay_ticks_r + PAY_TICKS_W'(ref_ticks);
        end
        if (pay_ticks_r >= PAY_TICKS_W'(pay_wait) + PAY_TICKS_W'(AUDIO_WAIT)) begin
          escalated_r <= 1'b1;
        end
      end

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

      // The register file refuses a switch before initialization is done
      assume (!start || init_ready);

      // Keep the escalation wait steady inside a switch. A longer wait
      // written after the escalation releases the ports at a return from the
      // precharge until the longer wait is spent.
      assume ((status.step == STEP_IDLE) || (pay_wait == pay_wait_r));

      // The scheduler acknowledges only a request of initialization, which
      // raises none once the switch is busy (checked below). A PHY master
      // window that was closing the banks when the switch started keeps its
      // PREA until it is decided. That PREA is legal within tPPD of the
      // switch's own PREA of the rank, and the maintenance commands that can
      // come between them end well inside the pause lead that a power exit
      // may use. In a switch with self-refresh the rank sleeps from its SRE
      // to the switch's exit. The model has no timing, so this bound is
      // assumed for a request carried into the switch.
      assume (!init_ack || init_req.valid);
      assume (!init_ack || !carried_r || !pause_r || (!sr_enter && paused_r <= PAUSED_W'(EXIT_LIMIT))
          || sr_exit);

      // Acknowledges answer a request, and the clock generator keeps the
      // four-phase handshake
      assume (!ack || request.valid);
      assume (!(clkgen_ack && !clkgen_ack_r) || clkgen_req);
      assume (!(!clkgen_ack && clkgen_ack_r) || !clkgen_req);
    end
  end

  // Shorten power-up in the cover run only and stop the reference ticks,
  // which leaves the wide tick counters at 0. The covers then need fewer
  // steps, and the proof itself keeps every setting and tick free.
`ifdef REACH
  always_comb begin
    assume (init_cfg.reset_ticks == '0 && init_cfg.cke_ticks == '0 && init_cfg.first_cmd_ticks == '0);
    assume (init_cfg.mrw_count == '0 && init_cfg.train_enable == '0 && init_cfg.timeout == '0);
    assume (cfg.timeout == '0 && mrw_table == '0 && init_mrw_table == '0 && timing_set == '0);
    assume (ref_ticks == '0 && !init_cfg.ctrlupd_enable && init_cfg.master_defer == '0);
  end
`endif

  // Check the stretch and the decisions around it
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (!stretch_r || !pipe_r[PIPE_DEPTH-1]);
      assert (!decide || !(timing_freeze || clkgen_req || clkgen_ack));
      assert (!init_req.valid || init_req_r || !busy_r);
      assert (!((status.step inside {STEP_PAY, STEP_DRAIN, STEP_PRECHARGE}) && escalated_r)
          || hold_accept);
    end
  end

  // Reach the boot stretch and a PREA carried into a switch. A stretch of a
  // switch needs the whole power-up first, and the cover run does not reach
  // it within a quarter of an hour.
  always_comb begin
    if (rst_n) begin
      cover (clkgen_ack && boot_req);
      cover (carried_r && init_ack && busy_r);
    end
  end
`else
  f_no_command_stretched :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(clkgen_req || clkgen_ack) |-> !pipe_r[PIPE_DEPTH-1]);

  f_no_decision_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      (timing_freeze || clkgen_req || clkgen_ack) |-> !decide);

  f_init_quiet_in_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      (init_req.valid && !init_req_r) |-> !busy_r);

  f_accept_escalated :
  assert property (@(posedge clk) disable iff (!rst_n)
      (status.step inside {STEP_PAY, STEP_DRAIN, STEP_PRECHARGE}) && escalated_r |-> hold_accept);
`endif

endmodule
