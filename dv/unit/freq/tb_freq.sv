// Operating-point switch testbench

module tb_freq
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_freq_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    parameter int NUM_RANKS = 2
);

  timeunit 1ns; timeprecision 1ps;

  localparam realtime REF_HALF = 1000.0 / 24.576 / 2.0;
  localparam logic [MAX_RANKS-1:0] ALL_RANKS = MAX_RANKS'((1 << NUM_RANKS) - 1);
  localparam realtime SWITCH_WATCHDOG = 40_000.0;
  localparam int AUDIO_WAIT_TICKS = 2048;
  localparam realtime BLACKOUT_LIMIT = 4_000.0;

  // Clock from the clock-generator model, with an acknowledge that a test can mute
  logic               clk;
  logic               clkgen_req;
  logic [POINT_W-1:0] clkgen_point;
  logic               clkgen_ack_model;
  logic               clkgen_ack;
  bit                 clkgen_mute = 1'b0;

  bsl_clkgen_model u_clkgen (
      .o_clk  (clk),
      .i_req  (clkgen_req),
      .i_point(clkgen_point),
      .o_ack  (clkgen_ack_model)
  );

  assign clkgen_ack = clkgen_ack_model && !clkgen_mute;

  // Reference ticks per controller cycle
  logic       ref_clk = 1'b0;
  int         ref_edges = 0;
  int         ref_seen = 0;
  logic [3:0] ref_ticks;

  always #(REF_HALF) ref_clk = ~ref_clk;

  always @(posedge ref_clk) ref_edges++;

  always @(posedge clk) begin
    int delta;
    delta = ref_edges - ref_seen;
    ref_seen = ref_edges;
    ref_ticks <= 4'(delta > 15 ? 15 : delta);
  end

  // Unit under test
  logic                                             rst_n;
  freq_cfg_t                                        cfg;
  mrw_entry_t   [  NUM_POINTS-1:0][MRW_ENTRIES-1:0] mrw_table;
  timing_t      [  NUM_POINTS-1:0]                  timing_set;
  logic                                             start;
  logic         [     POINT_W-1:0]                  target;
  logic                                             boot_req;
  logic                                             boot_done;
  logic         [     POINT_W-1:0]                  point;
  freq_status_t                                     status;
  err_event_t                                       err;
  logic         [NUM_CHANNELS-1:0]                  phy_init_start;
  logic         [NUM_CHANNELS-1:0][    POINT_W-1:0] phy_freq;
  logic         [NUM_CHANNELS-1:0]                  phy_init_complete;
  logic                                             timing_load;
  timing_t                                          timing_next;
  logic                                             timing_freeze;
  logic                                             timing_swap;
  logic signed  [             2:0]                  timing_shift;
  logic                                             hold_admit;
  logic                                             hold_best_effort;
  logic                                             hold_accept;
  logic                                             hold_queue;
  logic                                             pause;
  chan_status_t [NUM_CHANNELS-1:0]                  chan_status;
  logic                                             pay_refresh;
  logic         [NUM_CHANNELS-1:0]                  refresh_ready;
  logic         [NUM_CHANNELS-1:0]                  chan_refresh_ready;
  logic         [NUM_CHANNELS-1:0]                  refresh_sr = '0;
  logic                                             pay_self_refresh;
  logic         [NUM_CHANNELS-1:0]                  pay_blocked;
  logic         [NUM_CHANNELS-1:0]                  chan_pay_blocked;
  logic         [NUM_CHANNELS-1:0]                  audio_held;
  logic         [NUM_CHANNELS-1:0]                  chan_audio_held;
  logic                                             sr_enter;
  logic                                             sr_exit;
  logic         [NUM_CHANNELS-1:0]                  all_sr;
  maint_req_t   [NUM_CHANNELS-1:0]                  req;
  logic         [NUM_CHANNELS-1:0]                  ack;
  logic                                             quiet;
  logic                                             window_busy;

  int pay_wait = 2048;
  realtime switch_watchdog = SWITCH_WATCHDOG;

  bsl_freq #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS   (NUM_RANKS)
  ) u_dut (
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
      .o_pay_self_refresh (pay_self_refresh),
      .i_pay_wait         (16'(pay_wait)),
      .i_pay_blocked      (pay_blocked),
      .i_audio_held       (audio_held),
      .o_sr_enter         (sr_enter),
      .o_sr_exit          (sr_exit),
      .i_all_sr           (all_sr),
      .o_req              (req),
      .i_ack              (ack),
      .o_quiet            (quiet),
      .i_window_busy      (window_busy)
  );

  // Channels and PHYs
  logic                                   traffic = 1'b0;
  int                                     refresh_period = 40;
  int                                     power_down_pct = 0;
  int                                     wake_pct = 0;
  int                                     threshold = 2;
  logic                                   audio_block = 1'b0;
  logic                                   port_audio = 1'b0;
  logic                                   audio_stream = 1'b0;
  logic                                   forced_report = 1'b0;
  logic                                   forced_audio = 1'b0;
  logic                                   late_report = 1'b0;
  int                                     pay_ticks = 0;
  int                                     max_ack_delay = 3;
  logic [NUM_CHANNELS-1:0]                cmd_valid;
  cmd_e [NUM_CHANNELS-1:0]                cmd;
  logic [NUM_CHANNELS-1:0][MAX_RANKS-1:0] cmd_cs;
  logic [NUM_CHANNELS-1:0][MR_ADDR_W-1:0] cmd_mr_addr;
  logic [NUM_CHANNELS-1:0][MR_DATA_W-1:0] cmd_mr_data;
  logic [NUM_CHANNELS-1:0]                chan_drained;
  logic [NUM_CHANNELS-1:0]                chan_closed;
  logic [NUM_CHANNELS-1:0]                chan_any_sr;
  logic [NUM_CHANNELS-1:0]                chan_any_pd;
  int                                     chan_debt           [NUM_CHANNELS];
  int                                     chan_errors         [NUM_CHANNELS];
  int                                     phy_errors          [NUM_CHANNELS];
  int                                     phy_relocks         [NUM_CHANNELS];
  bit                                     phy_stuck           [NUM_CHANNELS];
  real                                    relock_ns = 2000.0;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    tb_freq_channel #(
        .NUM_RANKS(NUM_RANKS),
        .CHANNEL  (c)
    ) u_chan (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_traffic       (traffic),
        .i_refresh_period(refresh_period),
        .i_threshold     (threshold),
        .i_max_ack_delay (max_ack_delay),
        .i_power_down_pct(power_down_pct),
        .i_wake_pct      (wake_pct),
        .i_audio_block   (audio_block),
        .i_port_audio    (port_audio),
        .i_audio_stream  (audio_stream),
        .i_hold_admit    (hold_admit),
        .i_hold_accept   (hold_accept),
        .i_hold_queue    (hold_queue),
        .i_pause         (pause),
        .i_pay_refresh   (pay_refresh),
        .i_sr_enter      (sr_enter),
        .i_sr_exit       (sr_exit),
        .i_req           (req[c]),
        .o_ack           (ack[c]),
        .o_status        (chan_status[c]),
        .o_refresh_ready (chan_refresh_ready[c]),
        .o_pay_blocked   (chan_pay_blocked[c]),
        .o_audio_held    (chan_audio_held[c]),
        .o_all_sr        (all_sr[c]),
        .o_cmd_valid     (cmd_valid[c]),
        .o_cmd           (cmd[c]),
        .o_cmd_cs        (cmd_cs[c]),
        .o_cmd_mr_addr   (cmd_mr_addr[c]),
        .o_cmd_mr_data   (cmd_mr_data[c]),
        .o_drained       (chan_drained[c]),
        .o_closed        (chan_closed[c]),
        .o_any_sr        (chan_any_sr[c]),
        .o_any_pd        (chan_any_pd[c]),
        .o_debt          (chan_debt[c]),
        .o_errors        (chan_errors[c])
    );

    tb_freq_phy #(
        .CHANNEL(c)
    ) u_phy (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_init_start   (phy_init_start[c]),
        .i_freq         (phy_freq[c]),
        .o_init_complete(phy_init_complete[c])
    );

    always @(posedge clk) begin
      phy_errors[c] = u_phy.errors;
      phy_relocks[c] = u_phy.relock_count;
      u_phy.relock_ns = relock_ns;
      u_phy.stuck = phy_stuck[c];
    end
  end

  // Hold a late report back until the best-effort ports are held, so that
  // the escalation comes first. A test can also raise channel 0's report,
  // which keeps that channel from being ready, and the audio that its port
  // holds.
  assign pay_blocked = (chan_pay_blocked | NUM_CHANNELS'(forced_report))
      & {NUM_CHANNELS{!late_report || hold_best_effort}};
  assign audio_held = chan_audio_held | NUM_CHANNELS'(forced_audio);
  assign refresh_ready = chan_refresh_ready & ~NUM_CHANNELS'(forced_report);

  // Longest pulse of the specification after the blocked channel's audio
  // has issued, in which the real-time port is held and admitted: the close
  // of a bank, the longest refresh of the rank in the set in force, the
  // decision and three register cycles
  function automatic int pulse_bound(timing_t t);
    int close;
    int refresh;
    close = int'(t.ras);
    if (int'(t.rcd) + int'(t.wr) + 8 > close) close = int'(t.rcd) + int'(t.wr) + 8;
    if (int'(t.rcd) + int'(t.rtp) + 8 > close) close = int'(t.rcd) + int'(t.rtp) + 8;
    close += (t.rpab > t.rppb) ? int'(t.rpab) : int'(t.rppb);
    refresh = int'(t.rfcab);
    if (int'(t.rfcpb) > refresh) refresh = int'(t.rfcpb);
    if (int'(t.pbr2pbr) > refresh) refresh = int'(t.pbr2pbr);
    return (close + refresh + NUM_PHASES - 1) / NUM_PHASES + 1 + 3;
  endfunction

  // PHY master window stand-in: granted after a number of quiet cycles
  bit   in_switch = 1'b0;
  bit   window_pending = 1'b0;
  int   window_delay = 0;
  int   window_cycles = 20;
  int   window_quiet = 0;
  int   window_left = 0;
  int   windows_granted = 0;
  int   windows_late = 0;
  logic master_busy;
  bit   grant_bad = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      master_busy <= 1'b0;
      window_left  = 0;
      window_quiet = 0;
    end else if (window_left > 0) begin
      window_left--;
      master_busy <= (window_left > 0);
    end else if (window_pending && quiet) begin
      if (window_quiet >= window_delay) begin
        window_pending = 1'b0;
        window_left = window_cycles;
        master_busy <= 1'b1;
        windows_granted++;
        if (window_delay >= QUIET_CYCLES - 1) windows_late++;
        grant_bad = timing_freeze || clkgen_req || clkgen_ack || !in_switch;
      end
      window_quiet++;
    end else begin
      window_quiet = 0;
    end
  end

  // PHY update window stand-in: granted before a switch starts, so it runs on into the switch
  int   update_cycles = 0;
  int   update_left = 0;
  int   updates_run = 0;
  logic update_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      update_busy <= 1'b0;
      update_left = 0;
    end else if (update_cycles > 0) begin
      update_left   = update_cycles;
      update_cycles = 0;
      update_busy <= 1'b1;
      updates_run++;
    end else if (update_left > 0) begin
      update_left--;
      update_busy <= (update_left > 0);
    end
  end

  assign window_busy = master_busy || update_busy;

  // Checker state
  string                         test_name;
  int                            errors = 0;
  int                            expected_point = 0;
  bit                            in_boot = 1'b0;
  bit                            expect_err = 1'b0;
  int                            err_seen = 0;
  err_event_t                    last_err;
  int                            sw_target;
  bit                            sw_sr;
  bit                            rank_4x;
  int                            switches_4x = 0;
  int                            sw_count;
  bit                            sw_clock;
  bit                            sw_swap;
  bit                            sw_srx;
  bit                            sw_load;
  int                            sw_mrw                [NUM_CHANNELS];
  longint                        sw_mrw_cycle          [NUM_CHANNELS];
  int                            sw_mrw_acks           [NUM_CHANNELS];
  longint                        sw_mrw_ack_cycle      [NUM_CHANNELS];
  int                            releases_timed = 0;
  int                            admit_leads = 0;
  longint                        admit_lead_cycle = -1;
  int                            switches_done = 0;
  int                            switches_sr = 0;
  int                            switches_pd = 0;
  int                            exits_paused = 0;
  logic                          pause_d = 1'b0;
  logic                          pause_dd = 1'b0;
  int                            mrw_total = 0;
  int                            shifts_seen           [           7];
  longint                        cycle = 0;
  realtime                       last_edge = 0.0;
  realtime                       last_length = 0.0;
  realtime                       last_dfi_time = 0.0;
  realtime                       blackout_start = 0.0;
  bit                            blackout_open = 1'b0;
  realtime                       blackout_max = 0.0;
  realtime                       blackout_last = 0.0;
  logic       [NUM_CHANNELS-1:0] dfi_valid = '0;
  cmd_e       [NUM_CHANNELS-1:0] dfi_cmd;
  logic                          freeze_d = 1'b0;
  logic                          hold_admit_d = 1'b0;
  logic                          hold_best_effort_d = 1'b0;
  logic                          hold_accept_d = 1'b0;
  logic [NUM_CHANNELS-1:0]       pay_blocked_d = '0;
  int                            accept_holds = 0;
  int                            accept_cycles = 0;
  int                            accept_longest = 0;
  int                            pulse_cycles = 0;
  int                            pulse_longest = 0;
  int                            after_audio           [NUM_CHANNELS];
  int                            after_audio_longest = 0;
  int                            escalations = 0;
  logic                          hold_queue_d = 1'b0;
  logic       [NUM_CHANNELS-1:0] refresh_ready_d = '0;
  freq_step_e                    step_seen_d = STEP_IDLE;
  int                            drain_pulses = 0;
  int                            pay_returns = 0;
  int                            escalated_returns = 0;
  int                            pay_ticks_d = 0;
  bit                            escalation_due = 1'b0;
  bit                            audio_due = 1'b0;
  int                            audio_escalations = 0;
  logic                          back_to_pay;
  logic                          clkgen_req_d = 1'b0;
  logic                          sr_enter_d = 1'b0;
  logic                          quiet_d = 1'b0;
  logic                          window_busy_d = 1'b0;
  maint_req_t [NUM_CHANNELS-1:0] req_d = '0;
  logic       [NUM_CHANNELS-1:0] ack_d = '0;
  int                            paused_cycles = 0;
  int                            window_prea_waits = 0;
  logic       [NUM_CHANNELS-1:0] phy_start_d = '0;
  timing_t    [  NUM_POINTS-1:0] set_d;

  // Switch sent back to its payment by a channel not ready after the precharge
  assign back_to_pay = hold_queue_d && !hold_queue && !sw_swap && pay_refresh
      && (refresh_ready_d != '1);

  task automatic fail(string message);
    errors++;
    $error("%0t: %s", $realtime, message);
  endtask

  // Sequence checks, on the values of the cycle that ended at this edge
  always @(posedge clk) begin
    realtime length;
    length = $realtime - last_edge;
    cycle++;

    if (rst_n) begin
      // No decision while frozen, and no command on the DFI in a stretched or changed cycle
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (cmd_valid[c] && freeze_d) begin
          fail($sformatf("channel %0d: %s decided while frozen", c, cmd[c].name()));
        end
        if (dfi_valid[c] && last_length > 0.0
            && (length > last_length + 0.002 || length < last_length - 0.002)) begin
          fail($sformatf("channel %0d: command in a stretched or changed cycle", c));
        end
      end
      if (dfi_valid != '0) last_dfi_time = last_edge;

      // Blackout, from the last command before the clock request to the first after the resume
      if (clkgen_req && !clkgen_req_d && !in_boot) begin
        blackout_start = last_dfi_time;
        blackout_open  = 1'b1;
      end
      if (blackout_open && !hold_queue && dfi_valid != '0) begin
        blackout_last = last_edge - blackout_start;
        if (blackout_last > blackout_max) blackout_max = blackout_last;
        blackout_open = 1'b0;
        $display("%0t: blackout %0.1f ns into point %0d", $realtime, blackout_last, expected_point);
      end

      // Admission stops only once refresh is paid, and stops again in the
      // drain at the end of each hold of the real-time port
      if (hold_admit && !hold_admit_d && step_seen_d != STEP_DRAIN) begin
        if (!in_switch) fail("admission held outside a switch");
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (chan_debt[c] > threshold + 1) begin
            fail($sformatf("channel %0d: drain started with debt %0d", c, chan_debt[c]));
          end
        end
      end
      if (hold_admit && !hold_best_effort) fail("best-effort ports run while admission is held");

      // Best-effort ports are held in the payment only once it has waited
      if (hold_best_effort && !hold_best_effort_d && !hold_admit) begin
        if (!in_switch || !pay_refresh) fail("best-effort ports held outside a payment");
        if (pay_ticks < pay_wait) fail($sformatf("best-effort ports held after %0d ticks", pay_ticks));
        escalations++;
      end
      // Hold the best-effort ports in a payment step whose wait was spent
      // before the cycle, and the real-time port from 2,048 ticks later to
      // the end of the precharge, also on a return from the precharge
      escalation_due = pay_ticks_d >= pay_wait;
      if (status.step == STEP_PAY && !audio_due && pay_ticks_d >= pay_wait + AUDIO_WAIT_TICKS) begin
        audio_escalations++;
      end
      audio_due = pay_ticks_d >= pay_wait + AUDIO_WAIT_TICKS;
      if (status.step == STEP_PAY && escalation_due && !hold_best_effort) begin
        fail($sformatf("best-effort ports not held in a payment escalated after %0d ticks",
                       pay_ticks_d));
      end
      if (status.step inside {STEP_PAY, STEP_DRAIN, STEP_PRECHARGE} && audio_due && !hold_accept) begin
        fail($sformatf("real-time port accepting in step %0d after %0d ticks of payment",
                       status.step, pay_ticks_d));
      end

      // Count the wait over every payment, drain and precharge step of the switch
      pay_ticks_d = pay_ticks;
      if (!pay_refresh) begin
        pay_ticks = 0;
      end else if (status.step inside {STEP_PAY, STEP_DRAIN, STEP_PRECHARGE}) begin
        pay_ticks += int'(ref_ticks);
      end

      // The real-time port is held only while a reported payment waits, from
      // a payment escalated for audio to the end of the precharge, and in the
      // drain from a report to the end of the step
      if (hold_accept) begin
        bit kept;
        bit escalated;
        kept = hold_accept_d && status.step == STEP_DRAIN && step_seen_d == STEP_DRAIN;
        escalated = status.step inside {STEP_PAY, STEP_DRAIN, STEP_PRECHARGE} && audio_due;
        if (!pay_refresh || (hold_admit && !kept && !escalated)) begin
          fail("real-time port held outside the payment");
        end
        if (pay_blocked_d == '0 && !kept && !escalated) begin
          fail("real-time port held with no payment reported blocked");
        end
        if (!hold_accept_d) accept_holds++;
        accept_cycles++;
        if (accept_cycles > accept_longest) accept_longest = accept_cycles;
      end else begin
        accept_cycles = 0;
        if (hold_accept_d && status.step == STEP_DRAIN && step_seen_d == STEP_DRAIN) begin
          fail("real-time port accepting again before the drain ended");
        end
      end
      pulse_cycles = (hold_accept && !hold_admit) ? pulse_cycles + 1 : 0;
      if (pulse_cycles > pulse_longest) pulse_longest = pulse_cycles;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        after_audio[c] = (hold_accept && !hold_admit && pay_blocked_d[c] && !audio_held[c]) ?
            after_audio[c] + 1 : 0;
        if (after_audio[c] > after_audio_longest) after_audio_longest = after_audio[c];
        if (after_audio[c] > pulse_bound(timing_next)) begin
          fail($sformatf("real-time port held and admitted %0d cycles after channel %0d's audio, bound %0d",
                         after_audio[c], c, pulse_bound(timing_next)));
        end
      end

      // The queue is held only once every channel is drained and no payment
      // waits on audio held at the port
      if (hold_queue && !hold_queue_d) begin
        if (!hold_admit) fail("queue held while admission runs");
        if (pay_blocked_d != '0) fail("queue held while a payment waits on held audio");
        if (chan_drained != '1)
          fail($sformatf("queue held before the drain ended (%b)", chan_drained));
      end

      // Self-refresh only with every bank closed
      if (sr_enter && !sr_enter_d) begin
        if (!sw_sr) fail("self-refresh entered for a point that does not ask for it");
        if (chan_closed != '1) fail("self-refresh requested with a bank open");
      end

      // Clock request: traffic held, banks closed, refresh and power quiet
      if (clkgen_req && !clkgen_req_d) begin
        if (in_boot) begin
          if (clkgen_point != 0) fail("boot clock request not for point 0");
          if (hold_admit || hold_queue || pause) fail("boot holds traffic");
        end else begin
          if (!hold_admit || !hold_queue || !pause) fail("clock request with traffic running");
          if (chan_closed != '1) fail("clock request with a bank open");
          if (sw_sr && all_sr != '1) fail("clock request before self-refresh entry");
          if (!sw_sr && chan_any_sr != '0) fail("clock request with a rank in self-refresh");
          if (int'(clkgen_point) != sw_target) fail("clock request for the wrong point");
        end
        if (!freeze_d || !timing_freeze) fail("clock request without a frozen lead");
        if (!in_boot && chan_any_pd != '0) switches_pd++;
        sw_clock = 1'b1;
      end
      if ((clkgen_req || clkgen_ack) && window_busy)
        fail("PHY master window across the clock change");

      // The channel is quiet only after a pause lead, and only inside the quiet step
      if (quiet) begin
        if (!in_switch || timing_freeze || clkgen_req || clkgen_ack || !hold_queue || !pause) begin
          fail("quiet outside the quiet step of a switch");
        end
        if (!quiet_d && paused_cycles < PAUSE_CYCLES) begin
          fail($sformatf("quiet after %0d paused cycles", paused_cycles));
        end
      end
      paused_cycles = pause ? paused_cycles + 1 : 0;
      if (grant_bad) begin
        fail("PHY master window granted outside the quiet step");
        grant_bad = 1'b0;
      end

      // No command decided while quiet, and none on the DFI during a PHY window
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (cmd_valid[c] && quiet_d) begin
          fail($sformatf("channel %0d: %s decided while quiet", c, cmd[c].name()));
        end
        if (dfi_valid[c] && master_busy) begin
          fail($sformatf(
               "channel %0d: %s on the DFI inside a PHY master window", c, dfi_cmd[c].name()));
        end
        if (dfi_valid[c] && update_busy && dfi_cmd[c] inside {CMD_PREA, CMD_SRE}) begin
          fail($sformatf(
               "channel %0d: %s on the DFI inside a PHY update window", c, dfi_cmd[c].name()));
        end
      end

      // No switch request and no self-refresh entry starts while a PHY window is busy
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (req[c].valid && !(req_d[c].valid && !ack_d[c]) && window_busy_d) begin
          fail($sformatf(
               "channel %0d: %s requested while a PHY window was busy", c, req[c].cmd.name()));
        end
        if (update_busy && status.step == STEP_PRECHARGE && !chan_closed[c]) begin
          window_prea_waits++;
        end
      end
      if (sr_enter && !sr_enter_d && window_busy_d) begin
        fail("self-refresh entry asked for while a PHY window was busy");
      end
      if ((clkgen_req || clkgen_ack) && req != '0) fail("switch request during the clock change");

      // Timing set load and swap
      if (timing_load) begin
        int set_point;
        set_point = in_boot ? 0 : sw_target;
        if (!in_switch && !in_boot) fail("timing set loaded outside a switch");
        if (timing_next != set_d[set_point]) fail("loaded timing set is not the live set");
        if (sw_clock) fail("timing set loaded after the clock request");
        sw_load = 1'b1;
      end
      if (timing_swap) begin
        int new_point;
        new_point = in_boot ? 0 : sw_target;
        if (!in_switch && !in_boot) fail("timing bank swapped outside a switch");
        if (!sw_load) fail("timing bank swapped without a load");
        if (!timing_freeze) fail("timing bank swapped while not frozen");
        if (u_clkgen.get_point() != new_point) fail("timing bank swapped before the clock change");
        if (int'(timing_shift) != expected_point - new_point) begin
          fail($sformatf("shift %0d for point %0d to %0d", timing_shift, expected_point, new_point
               ));
        end
        shifts_seen[int'(timing_shift)+3]++;
        expected_point = new_point;
        sw_swap = 1'b1;
      end
      if (point != POINT_W'(expected_point)) fail("point in force differs from the last swap");

      // PHY relock at the new clock
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (phy_init_start[c] && !phy_start_d[c]) begin
          if (!sw_swap) fail($sformatf("PHY %0d started before the clock change", c));
          if (int'(phy_freq[c]) != expected_point) fail($sformatf("PHY %0d frequency wrong", c));
        end
      end

      // Commands of the switch
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!cmd_valid[c]) continue;
        case (cmd[c])
          CMD_SRE:  if (sw_clock) fail($sformatf("channel %0d: SRE after the clock request", c));
          CMD_PDX:  if (pause_d && !sw_swap) exits_paused++;
          CMD_PDE: begin
            if (pause_d && pause_dd) begin
              fail($sformatf("channel %0d: %s in the pause before the swap", c, cmd[c].name()));
            end
          end
          CMD_SRX: begin
            if (!in_switch || !sw_sr || !sw_swap)
              fail($sformatf("channel %0d: SRX out of turn", c));
            if (cmd_cs[c] != ALL_RANKS) fail($sformatf("channel %0d: SRX not to every rank", c));
            sw_srx = 1'b1;
          end
          CMD_MRW: begin
            mrw_entry_t entry;
            int index;
            index = sw_mrw[c];
            if (!in_switch || !sw_swap || (sw_sr && !sw_srx) || index >= sw_count) begin
              fail($sformatf("channel %0d: MRW out of turn", c));
            end else begin
              entry = mrw_table[sw_target][index];
              if (cmd_mr_addr[c] != entry.mr_addr || cmd_mr_data[c] != entry.mr_data) begin
                fail($sformatf("channel %0d: MRW %0d carries the wrong entry", c, index));
              end
              if (cmd_cs[c] != ALL_RANKS) fail($sformatf("channel %0d: MRW not to every rank", c));
              if (index > 0 && cycle - sw_mrw_cycle[c]
                  < longint'(mrw_table[sw_target][index-1].wait_cycles) + 1) begin
                fail($sformatf("channel %0d: MRW %0d before its wait", c, index));
              end
            end
            sw_mrw[c]++;
            sw_mrw_cycle[c] = cycle;
            mrw_total++;
          end
          CMD_PREA: if (!hold_queue_d) fail($sformatf("channel %0d: PREA before the drain", c));
          default:  ;
        endcase
      end

      // Admission opens with the second-to-last MRW request, a cycle before
      // the request of a one-entry table, or with the queue
      if (admit_lead_cycle >= 0 && cycle == admit_lead_cycle + 1) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (!req[c].valid || req[c].cmd != CMD_MRW) begin
            fail($sformatf("channel %0d: last MRW not requested in the cycle after admission opened", c));
          end
        end
        admit_lead_cycle = -1;
      end
      if (!hold_admit && hold_admit_d && in_switch) begin
        if (hold_queue) begin
          if (sw_count == 0) fail("admission opened ahead of an empty table");
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            if (sw_count > 0 && sw_mrw_acks[c] != ((sw_count > 1) ? sw_count - 2 : 0)) begin
              fail($sformatf("channel %0d: admission opened after %0d of %0d MRW entries", c,
                             sw_mrw_acks[c], sw_count));
            end
            if (sw_count > 1 && (!req[c].valid || req[c].cmd != CMD_MRW)) begin
              fail($sformatf("channel %0d: admission opened without the second-to-last MRW", c));
            end
          end
          if (sw_count == 1) begin
            if (req != '0) fail("MRW requested in the cycle admission opened");
            admit_lead_cycle = cycle;
          end
          admit_leads++;
        end else if (status.step == STEP_DRAIN) begin
          // A payment that waits on audio held at the port admits that port
          // alone in the drain
          if (!hold_accept || !hold_best_effort) fail("drain admitted more than the held audio");
          drain_pulses++;
        end else if (back_to_pay) begin
          // A channel not ready at the end of the precharge sends the switch
          // back to its payment, with the best-effort ports held only once
          // the payment has escalated
          pay_returns++;
          if (audio_due) escalated_returns++;
          $display("tb_freq: cycle %0d: switch back to its payment", cycle);
        end else if (sw_count != 0) begin
          fail("admission held until the queue was released");
        end
      end

      // The queue is released in the cycle after the last MRW and its wait
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (ack[c] && req[c].valid && req[c].cmd == CMD_MRW) begin
          sw_mrw_acks[c]++;
          sw_mrw_ack_cycle[c] = cycle;
        end
      end
      if (!hold_queue && hold_queue_d && in_switch && sw_count > 0 && !back_to_pay) begin
        longint last_ack;
        longint due;
        bit all_acked;
        last_ack  = 0;
        all_acked = 1'b1;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (sw_mrw_acks[c] != sw_count) all_acked = 1'b0;
          if (sw_mrw_ack_cycle[c] > last_ack) last_ack = sw_mrw_ack_cycle[c];
        end
        due = last_ack + 1 + longint'(mrw_table[sw_target][sw_count-1].wait_cycles);
        if (!all_acked) begin
          fail("queue released before every MRW was acknowledged");
        end else if (cycle != due) begin
          fail($sformatf("queue released %0d cycles after the last MRW, expected %0d",
                         cycle - last_ack, due - last_ack));
        end
        releases_timed++;
      end

      // Resume
      if (!hold_queue && hold_queue_d && in_switch && !back_to_pay) begin
        if (!sw_swap) fail("traffic resumed without a swap");
        if (sw_sr && chan_any_sr != '0) fail("traffic resumed in self-refresh");
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (sw_mrw[c] != sw_count) begin
            fail($sformatf("channel %0d: %0d of %0d MRW entries", c, sw_mrw[c], sw_count));
          end
        end
      end

      // Errors
      if (err.valid) begin
        err_seen++;
        last_err = err;
        if (!expect_err) fail($sformatf("unexpected error, info 0x%02x", err.info));
      end
    end

    // Pipeline of the decision-to-DFI registers
    dfi_valid <= cmd_valid;
    dfi_cmd <= cmd;
    freeze_d <= timing_freeze;
    hold_admit_d <= hold_admit;
    hold_best_effort_d <= hold_best_effort;
    hold_accept_d <= hold_accept;
    pay_blocked_d <= pay_blocked;
    hold_queue_d <= hold_queue;
    refresh_ready_d <= refresh_ready;
    step_seen_d <= freq_step_e'(status.step);
    clkgen_req_d <= clkgen_req;
    sr_enter_d <= sr_enter;
    quiet_d <= quiet;
    pause_d <= pause;
    pause_dd <= pause_d;
    window_busy_d <= window_busy;
    req_d <= req;
    ack_d <= ack;
    phy_start_d <= phy_init_start;
    set_d <= timing_set;
    last_length = length;
    last_edge   = $realtime;
  end

  // Step trace
  bit trace = 1'b0;
  freq_step_e step_d = STEP_IDLE;

  always @(posedge clk) begin
    if (trace && status.step != step_d) begin
      freq_step_e step;
      step = freq_step_e'(status.step);
      $display("%0t: step %s, last command at %0t", $realtime, step.name(), last_dfi_time);
    end
    step_d <= freq_step_e'(status.step);
  end

  // Timing-set commits at random times
  int commit_pct = 0;

  always @(posedge clk) begin
    if ($urandom_range(999) < commit_pct) begin
      timing_set[$urandom_range(NUM_POINTS-1)] <= timing_t
          '({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end
  end

  // Stimulus helpers
  function automatic void random_tables(int max_wait);
    for (int p = 0; p < NUM_POINTS; p++) begin
      cfg.point[p].self_refresh = 1'($urandom_range(1));
      cfg.point[p].mrw_count = 4'($urandom_range(9));
      for (int e = 0; e < MRW_ENTRIES; e++) begin
        mrw_table[p][e].mr_addr = MR_ADDR_W'($urandom);
        mrw_table[p][e].mr_data = MR_DATA_W'($urandom);
        mrw_table[p][e].wait_cycles = 8'($urandom_range(max_wait));
      end
    end
  endfunction

  task automatic controller_reset();
    rst_n <= 1'b0;
    start <= 1'b0;
    boot_req <= 1'b0;
    repeat (8) @(posedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) phy_stuck[c] = 1'b0;
    in_switch = 1'b0;
    in_boot = 1'b0;
    blackout_open = 1'b0;
    rst_n <= 1'b1;
    expected_point = 0;
    @(posedge clk);
  endtask

  // Boot after reset: clock generator and PHYs to point 0, no DRAM command
  task automatic boot();
    realtime limit;
    int relocks[NUM_CHANNELS];
    logic was_traffic;
    was_traffic = traffic;
    traffic = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) relocks[c] = phy_relocks[c];
    in_boot  = 1'b1;
    sw_load  = 1'b0;
    sw_clock = 1'b0;
    sw_swap  = 1'b0;
    boot_req <= 1'b1;
    limit = $realtime + switch_watchdog;
    while (!boot_done && $realtime < limit) begin
      @(posedge clk);
      if (req != '0 || hold_admit || cmd_valid != '0) fail("DRAM command or hold during boot");
    end
    if (!boot_done) fail("boot did not finish");
    if (u_clkgen.get_point() != 0) fail("clock generator not at point 0 after boot");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (phy_relocks[c] == relocks[c]) fail($sformatf("PHY %0d not relocked at boot", c));
    end
    @(posedge clk);
    in_boot = 1'b0;
    traffic = was_traffic;
    $display("%0t: boot done at point %0d", $realtime, u_clkgen.get_point());
  endtask

  // One switch request, checked to its end
  task automatic switch_to(int new_point);
    realtime limit;
    bit same;
    same = (new_point == expected_point);
    sw_target = new_point;
    sw_sr = cfg.point[new_point].self_refresh;

    // Report a rank at 4x on some channels, which sends the switch through
    // self-refresh whatever its table entry says
    refresh_sr = '0;
    if (rank_4x && !same && $urandom_range(2) == 0) begin
      refresh_sr = NUM_CHANNELS'($urandom_range((1 << NUM_CHANNELS) - 1, 1));
      sw_sr = 1'b1;
      switches_4x++;
    end
    sw_count = (cfg.point[new_point].mrw_count > MRW_ENTRIES) ? MRW_ENTRIES :
        int'(cfg.point[new_point].mrw_count);
    sw_clock = 1'b0;
    sw_swap = 1'b0;
    sw_srx = 1'b0;
    sw_load = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      sw_mrw[c] = 0;
      sw_mrw_acks[c] = 0;
      sw_mrw_ack_cycle[c] = 0;
    end
    in_switch = !same;
    @(posedge clk);
    start  <= 1'b1;
    target <= POINT_W'(new_point);
    @(posedge clk);
    start <= 1'b0;
    if (same) begin
      repeat (20) begin
        @(posedge clk);
        if (status.busy || hold_admit || pay_refresh) fail("request for the point in force ran");
      end
      if (status.target != POINT_W'(new_point)) fail("status target not updated");
      return;
    end
    @(posedge clk);
    if (!status.busy) fail("switch did not start");
    limit = $realtime + switch_watchdog;
    while (status.busy && $realtime < limit) @(posedge clk);
    if (status.busy) begin
      fail($sformatf("switch to %0d stuck in step %0d", new_point, status.step));
      return;
    end
    @(posedge clk);
    in_switch = 1'b0;
    if (u_clkgen.get_point() != new_point) fail("clock generator not at the target");
    if (!sw_swap) fail("switch ended without a swap");
    switches_done++;
    if (sw_sr) switches_sr++;
    refresh_sr = '0;
    $display("%0t: switch %0d to point %0d done, self-refresh %0d, %0d MRW", $realtime,
             switches_done, new_point, sw_sr, sw_count);
  endtask

  // Pick a random point other than the one in force
  function automatic int other_point();
    return (expected_point + 1 + $urandom_range(NUM_POINTS - 2)) % NUM_POINTS;
  endfunction

  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Test sequences
  initial begin
    int count;
    int start_point;
    string run_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "freq_sequence";
    if (!$value$plusargs("name=%s", run_name)) run_name = test_name;
    if (!$value$plusargs("switches=%d", count)) count = 20;
    if (!$value$plusargs("start_point=%d", start_point)) start_point = 0;
    trace = $test$plusargs("trace");
    rank_4x = $test$plusargs("rank_4x");
    $display("%s: %0d channels, %0d ranks", test_name, NUM_CHANNELS, NUM_RANKS);

    cfg = FREQ_CFG_DEFAULT;
    random_tables(6);
    for (int p = 0; p < NUM_POINTS; p++) timing_set[p] = TIMING_DEFAULT;
    set_d = timing_set;
    for (int c = 0; c < NUM_CHANNELS; c++) phy_stuck[c] = 1'b0;
    rst_n = 1'b0;
    start = 1'b0;
    target = '0;
    boot_req = 1'b0;
    #0.1 u_clkgen.point = start_point;

    controller_reset();
    boot();
    traffic = 1'b1;
    commit_pct = 5;

    case (test_name)
      // Every ordered pair of points, with and without self-refresh
      "freq_sequence", "freq_sequence_small": begin
        int order[$];
        for (int from = 0; from < NUM_POINTS; from ++) begin
          for (int to = 0; to < NUM_POINTS; to++) begin
            if (from != to) begin
              order.push_back(from);
              order.push_back(to);
            end
          end
        end
        for (int i = 0; i < order.size(); i++) begin
          cfg.point[order[i]].self_refresh = 1'(i % 3 == 0);
          cfg.point[order[i]].mrw_count = 4'(i % 10);
          switch_to(order[i]);
          settle($urandom_range(40, 5));
        end
      end

      // Random switches, some to the point in force, tables and waits changed between them
      "freq_random", "freq_random_small": begin
        for (int i = 0; i < count; i++) begin
          max_ack_delay = $urandom_range(4);
          threshold = $urandom_range(4);
          refresh_period = $urandom_range(60, 10);
          if (i % 10 == 0) random_tables(8);
          switch_to($urandom_range(NUM_POINTS - 1));
          settle($urandom_range(100));
        end
      end

      // Release timed against the last MRW, with and without a last wait
      "freq_release", "freq_release_small": begin
        for (int i = 0; i < count; i++) begin
          int to;
          to = other_point();
          max_ack_delay = $urandom_range(3);
          cfg.point[to].self_refresh = 1'($urandom_range(1));
          cfg.point[to].mrw_count = 4'($urandom_range(1, MRW_ENTRIES));
          for (int e = 0; e < MRW_ENTRIES; e++) begin
            mrw_table[to][e].wait_cycles = (i % 2 == 0) ? 8'd0 : 8'($urandom_range(3));
          end
          switch_to(to);
          settle($urandom_range(30, 5));
        end
        if (releases_timed != switches_done || admit_leads != switches_done) begin
          fail($sformatf("%0d releases timed and %0d admission leads in %0d switches",
                         releases_timed, admit_leads, switches_done));
        end
      end

      // Requests for the point in force complete at once
      "freq_same_point": begin
        for (int i = 0; i < 8; i++) begin
          switch_to(expected_point);
          switch_to(other_point());
        end
      end

      // Boot from another point, then switches
      "freq_boot": begin
        for (int i = 0; i < 4; i++) begin
          switch_to((expected_point + 1) % NUM_POINTS);
          settle(20);
        end
        rst_n <= 1'b0;
        settle(2);
        u_clkgen.point = 3;
        controller_reset();
        boot();
        switch_to(2);
      end

      // PHY master windows inside every switch, some granted in the last quiet cycle
      "freq_window": begin
        for (int i = 0; i < count; i++) begin
          window_pending = 1'b1;
          window_delay   = $urandom_range(QUIET_CYCLES - 1);
          window_cycles  = $urandom_range(60, 1);
          switch_to(other_point());
          if (window_pending) fail("PHY master window not granted inside the switch");
          window_pending = 1'b0;
        end
        $display("%0d windows granted, %0d in the last quiet cycle", windows_granted, windows_late);
        if (windows_late == 0) fail("no window granted in the last quiet cycle");
      end

      // PHY master requests that arrive once the freeze has started wait for the next switch
      "freq_window_late": begin
        int late_requests;
        late_requests = 0;
        for (int i = 0; i < count; i++) begin
          int lead;
          int granted_before;
          lead = $urandom_range(12);
          granted_before = windows_granted;
          window_delay = $urandom_range(QUIET_CYCLES - 1);
          window_cycles = $urandom_range(40, 1);
          fork
            switch_to(other_point());
            begin
              wait (timing_freeze);
              repeat (lead) @(posedge clk);
              if (!window_pending) late_requests++;
              window_pending = 1'b1;
            end
          join
          if (windows_granted - granted_before > 1)
            fail("more than one PHY master window in a switch");
          settle($urandom_range(30, 2));
          if (!window_pending) fail("late PHY master window granted after the switch");
        end
        switch_to((expected_point + 1) % NUM_POINTS);
        if (window_pending) fail("late PHY master window not granted in the next switch");
        window_pending = 1'b0;
        $display("%0d late requests, %0d windows granted", late_requests, windows_granted);
        if (late_requests == 0) fail("no PHY master request arrived during a freeze");
      end

      // PHY update windows granted just before each switch run on into its first steps
      "freq_update_window": begin
        for (int i = 0; i < count; i++) begin
          cfg.point[i%NUM_POINTS].self_refresh = 1'($urandom_range(1));
          update_cycles = $urandom_range(80, 1);
          switch_to(other_point());
          settle($urandom_range(20, 2));
        end
        $display("%0d update windows, %0d channel cycles of precharge held by one", updates_run,
                 window_prea_waits);
        if (window_prea_waits == 0) fail("no update window overlapped the precharge step");
      end

      // Ranks in power-down when a switch starts, woken by its MRW after the swap
      "freq_power_down": begin
        power_down_pct = 300;
        wake_pct = 150;
        for (int i = 0; i < count; i++) begin
          if (i % 8 == 0) random_tables(4);
          if (i % 4 == 0) cfg.point[i%NUM_POINTS].mrw_count = 4'd0;
          switch_to(other_point());
          settle($urandom_range(60, 2));
        end
        if (switches_pd == 0) fail("no switch saw a rank in power-down");
        if (exits_paused == 0) fail("no power-down exit was decided in a pause");
      end

      // Clock generator that never acknowledges
      "freq_clkgen_timeout": begin
        switch_to(1);
        cfg.timeout = 16'd200;
        clkgen_mute = 1'b1;
        expect_err  = 1'b1;
        fork
          switch_to(3);
        join_none
        wait (err_seen != 0);
        settle(400);
        if (last_err.info[3:0] != STEP_CLOCK) fail("timeout not reported in the clock step");
        if (status.step != STEP_FAILED || !status.busy) fail("unit not in its failed state");
        if (!hold_admit || !hold_queue || !pause || !timing_freeze || !clkgen_req) begin
          fail("failed state does not hold the controller");
        end
        if (err_seen != 1) fail("error reported more than once");
        disable fork;
        clkgen_mute = 1'b0;
        expect_err  = 1'b0;
        in_switch   = 1'b0;
        $display("%0t: clock-generator timeout reported, info 0x%02x", $realtime, last_err.info);
        controller_reset();
        boot();
        switch_to(2);
      end

      // PHY of the last channel never relocks
      "freq_phy_timeout": begin
        switch_to(2);
        cfg.timeout = 16'd300;
        phy_stuck[NUM_CHANNELS-1] = 1'b1;
        expect_err = 1'b1;
        fork
          switch_to(0);
        join_none
        wait (err_seen != 0);
        settle(100);
        if (last_err.info[3:0] != STEP_RELOCK) fail("timeout not reported in the relock step");
        if (int'(last_err.port) != NUM_CHANNELS - 1) fail("timeout names the wrong channel");
        if (status.step != STEP_FAILED || !hold_admit || !hold_queue || !pause) begin
          fail("failed state does not hold the controller");
        end
        disable fork;
        expect_err = 1'b0;
        in_switch  = 1'b0;
        $display("%0t: PHY timeout reported, info 0x%02x", $realtime, last_err.info);
        controller_reset();
        boot();
        switch_to(1);
      end

      // Controller reset in the middle of switches
      "freq_reset": begin
        for (int i = 0; i < count; i++) begin
          fork
            switch_to(other_point());
          join_none
          settle($urandom_range(1) ? $urandom_range(120, 2) : $urandom_range(1200, 2));
          disable fork;
          $display("%0t: reset in step %0d", $realtime, status.step);
          controller_reset();
          boot();
          switch_to(3);
        end
      end

      // Payment blocked by audio entries on every bank until the real-time
      // port is held, reported at once or only after the escalation
      "freq_pay_wait": begin
        audio_block = 1'b1;
        pay_wait = 200;
        threshold = 0;
        for (int i = 0; i < count; i++) begin
          late_report = (i % 2 == 1);
          settle(400);
          switch_to(other_point());
        end
      end

      // Audio that refills the queue after each pulse takes longer to issue
      // than the pulse's refresh pays, so only the escalation ends the payment
      "freq_pay_stream": begin
        audio_block = 1'b1;
        refresh_period = 6;
        pay_wait = 100;
        switch_watchdog = 200_000.0;
        for (int i = 0; i < count; i++) begin
          threshold = $urandom_range(3);
          switch_to(other_point());
          settle($urandom_range(40, 2));
        end
        if (audio_escalations == 0) fail("no payment escalated for audio");
      end

      // Debt that outruns the payment in the first precharge of each switch
      // sends the escalated payment back from the precharge
      "freq_pay_stream_return": begin
        audio_block = 1'b1;
        port_audio = 1'b1;
        pay_wait = 100;
        switch_watchdog = 200_000.0;
        for (int i = 0; i < count; i++) begin
          int period;
          int level;
          bit ended;
          level = $urandom_range(3);
          period = $urandom_range(8, 6);
          threshold = level;
          refresh_period = period;
          max_ack_delay = $urandom_range(3);
          ended = 1'b0;
          fork
            begin
              switch_to(other_point());
              ended = 1'b1;
            end
            begin
              wait (status.step == STEP_PRECHARGE || ended);
              if (!ended) begin
                threshold = -1;
                refresh_period = 1;
                wait (status.step == STEP_PAY || ended);
              end
              threshold = level;
              refresh_period = period;
            end
          join
          settle($urandom_range(40, 2));
        end
        if (escalated_returns == 0) fail("no escalated payment came back from the precharge");
      end

      // Audio held at the real-time port during the drain and the precharge
      // while the debt passes the threshold
      "freq_drain_pay": begin
        port_audio = 1'b1;
        for (int i = 0; i < count; i++) begin
          threshold = $urandom_range(3);
          refresh_period = $urandom_range(24, 6);
          max_ack_delay = $urandom_range(3);
          if (i % 8 == 0) random_tables(4);
          switch_to(other_point());
          settle($urandom_range(40, 2));
        end
        if (drain_pulses == 0) fail("no payment waited on held audio in the drain");
      end

      // A steady audio stream at the real-time port and a unit every six
      // cycles, so that each unit of debt in the drain would wait on new audio
      "freq_drain_stream": begin
        port_audio = 1'b1;
        audio_stream = 1'b1;
        refresh_period = 6;
        for (int i = 0; i < count; i++) begin
          threshold = $urandom_range(3);
          max_ack_delay = $urandom_range(3);
          if (i % 8 == 0) random_tables(4);
          switch_to(other_point());
          settle($urandom_range(40, 2));
        end
        if (drain_pulses == 0) fail("no payment waited on held audio in the drain");
      end

      // A report raised in the drain and held for the longest pulse that the
      // specification allows in the set in force
      "freq_drain_pulse": begin
        int expected;
        expected = 0;
        for (int i = 0; i < count; i++) begin
          int cycles;
          fork
            switch_to(other_point());
            begin
              wait (status.step == STEP_DRAIN);
              cycles = pulse_bound(timing_next);
              forced_report <= 1'b1;
              repeat (cycles) @(posedge clk);
              forced_report <= 1'b0;
            end
          join
          $display("%0t: report held %0d cycles in the drain", $realtime, cycles);
          if (cycles > expected) expected = cycles;
          settle($urandom_range(40, 2));
        end
        if (after_audio_longest != expected) begin
          fail($sformatf("longest pulse %0d cycles, expected %0d", after_audio_longest, expected));
        end
      end

      // Audio that the port accepted before the hold keeps the payment
      // blocked for far longer than the audio latency bound (a 256-beat
      // read behind a limit-class REFAB), and the report then stays for the
      // longest time that the specification allows after that audio, in the
      // reset set and in random sets
      "freq_hold_audio": begin
        int expected;
        int longest;
        expected = 0;
        longest  = 0;
        commit_pct = 0;
        for (int p = 0; p < NUM_POINTS; p++) timing_set[p] = TIMING_DEFAULT;
        for (int i = 0; i < count; i++) begin
          int audio_cycles;
          int cycles;

          // Take the reset set for the first half, then random commits
          if (i == count / 2) commit_pct = 5;
          fork
            switch_to(other_point());
            begin
              wait (status.step == STEP_PAY);
              cycles = pulse_bound(timing_next);
              audio_cycles = 64 * 4 + (int'(timing_next.rfcab) + NUM_PHASES - 1) / NUM_PHASES
                  + $urandom_range(40);
              forced_audio  <= 1'b1;
              forced_report <= 1'b1;
              repeat (audio_cycles) @(posedge clk);
              forced_audio <= 1'b0;
              repeat (cycles - 1) @(posedge clk);
              forced_report <= 1'b0;
            end
          join
          $display("%0t: report held %0d cycles with audio held, then %0d cycles", $realtime,
                   audio_cycles, cycles - 1);
          if (cycles > expected) expected = cycles;
          if (audio_cycles + cycles - 1 > longest) longest = audio_cycles + cycles - 1;
          settle($urandom_range(40, 2));
        end
        if (after_audio_longest != expected) begin
          fail($sformatf("longest pulse after the audio %0d cycles, expected %0d",
                         after_audio_longest, expected));
        end
        if (pulse_longest != longest) begin
          fail($sformatf("longest pulse %0d cycles, expected %0d", pulse_longest, longest));
        end
      end

      // Blackout of the longest switches
      "freq_blackout": begin
        max_ack_delay = 2;
        for (int p = 0; p < NUM_POINTS; p++) begin
          cfg.point[p].self_refresh = 1'b1;
          cfg.point[p].mrw_count = 4'(MRW_ENTRIES);
          for (int e = 0; e < MRW_ENTRIES; e++) mrw_table[p][e].wait_cycles = 8'd0;
        end
        for (int i = 0; i < 4; i++) begin
          switch_to(3);
          settle(100);
          if (blackout_open || blackout_last > BLACKOUT_LIMIT)
            fail("blackout into 40 MHz too long");
          switch_to(0);
          settle(100);
          if (blackout_open || blackout_last > BLACKOUT_LIMIT)
            fail("blackout into 320 MHz too long");
        end
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase

    settle(50);
    for (int c = 0; c < NUM_CHANNELS; c++) errors += chan_errors[c] + phy_errors[c];
    $display("%s: %0d switches, %0d through self-refresh, %0d MRW, largest blackout %0.1f ns",
             test_name, switches_done, switches_sr, mrw_total, blackout_max);
    $display("%s: %0d queue releases timed against the last MRW, %0d admissions opened ahead of it",
             test_name, releases_timed, admit_leads);
    $display("%s: %0d real-time port holds, longest %0d cycles, %0d best-effort escalations",
             test_name, accept_holds, accept_longest, escalations);
    $display("%s: %0d holds of the real-time port in the drain, %0d returns to the payment, %0d escalated",
             test_name, drain_pulses, pay_returns, escalated_returns);
    $display("%s: longest pulse of the real-time port held and admitted %0d cycles, %0d after the audio",
             test_name, pulse_longest, after_audio_longest);
    if (test_name == "freq_pay_wait" && (accept_holds == 0 || escalations == 0)) begin
      fail("payment ran without a real-time port hold or an escalation");
    end
    $display("%s: %0d switches with a rank in power-down at the clock request, %0d exits paused",
             test_name, switches_pd, exits_paused);
    $display("%s: shifts -3 to 3 seen %0d %0d %0d %0d %0d %0d %0d, %0d errors", test_name,
             shifts_seen[0], shifts_seen[1], shifts_seen[2], shifts_seen[3], shifts_seen[4],
             shifts_seen[5], shifts_seen[6], errors);
    if (rank_4x) begin
      $display("%s: %0d switches sent through self-refresh by a rank at 4x", test_name, switches_4x);
      if (switches_4x == 0) fail("no switch with a rank at 4x");
    end
    if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
    $display("PASS %s", run_name);
    $finish;
  end

endmodule
