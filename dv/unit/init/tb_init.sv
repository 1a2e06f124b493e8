// Initialization unit testbench

`timescale 1ns / 1ps

module tb_init;

  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_init_pkg::*;

  parameter int NUM_CHANNELS = 2;
  parameter int NUM_RANKS = 2;

  localparam realtime CLK_PERIOD = 3.125;
  localparam int REF_KHZ = 24576;
  localparam int CLK_KHZ = 320000;
  localparam int READ_CYCLES = 14;
  localparam int WRITE_CYCLES = DECISION_TO_DFI + (3 + 63 + 15) / 4;
  localparam int BOOT_CYCLES = 12;
  localparam int CKE_CYCLES = 5;
  localparam int PHY_INIT_CYCLES = 30;
  localparam int TRAIN_CYCLES = 20;
  localparam int REFRESH_SPACING = 6;
  localparam int DEBT_GROWTH = 150;
  localparam int WINDOW_THRESHOLD = 4;
  localparam int MAX_ERRORS = 20;
  localparam logic [MAX_RANKS-1:0] RANK_MASK = MAX_RANKS'((1 << NUM_RANKS) - 1);

  // Drain lengths, and the latest power-state exit after a pause
  localparam int SHORT_DRAIN_CYCLES = 12;
  localparam int LONGEST_DRAIN_CYCLES = WRITE_CYCLES + 2;
  localparam int EXIT_CYCLES = 8;

  // Cycles from the interval to the request of a controller update, besides
  // the refresh payment, and to the start of that payment
  localparam int CTRLUPD_LATE_CYCLES = LONGEST_DRAIN_CYCLES + 2;
  localparam int CTRLUPD_PAY_CYCLES = 2;

  // Cycles without a window's hold before a controller update starts its
  // payment, the audio latency bound
  localparam int UPDATE_GAP_CYCLES = 150;

  typedef struct {
    cmd_e                 cmd;
    logic [MAX_RANKS-1:0] cs;
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;
    longint               cycle;
  } cmd_log_t;

  // DUT ports
  logic                                                  clk = 1'b0;
  logic                                                  rst_n = 1'b0;
  init_cfg_t                                             cfg;
  mrw_entry_t   [INIT_MRW_ENTRIES-1:0]                   mrw_table;
  logic                                                  start = 1'b0;
  logic         [                 3:0]                   ref_ticks = '0;
  init_status_t                                          status;
  err_event_t                                            err_timeout;
  err_event_t                                            err_train;
  err_event_t                                            err_phy;
  err_event_t                                            err_window;
  logic                                                  ready;
  logic                                                  done_ready;
  logic                    [NUM_CHANNELS-1:0]            pause;
  logic                                                  fail;
  logic                                                  boot_req;
  logic                                                  boot_done = 1'b0;
  logic                                                  cke_req;
  logic         [    NUM_CHANNELS-1:0]                   cke_done = '0;
  logic         [    NUM_CHANNELS-1:0]                   dram_reset_n;
  logic         [    NUM_CHANNELS-1:0]                   phy_init_start;
  logic         [    NUM_CHANNELS-1:0]                   phy_init_complete = '1;
  logic         [    NUM_CHANNELS-1:0]                   train_req;
  logic         [    NUM_CHANNELS-1:0][TRAIN_STEP_W-1:0] train_step;
  logic         [    NUM_CHANNELS-1:0]                   train_done = '0;
  logic         [    NUM_CHANNELS-1:0]                   train_fail = '0;
  logic         [    NUM_CHANNELS-1:0]                   phyupd_req = '0;
  logic         [    NUM_CHANNELS-1:0]                   phyupd_ack;
  logic         [    NUM_CHANNELS-1:0]                   ctrlupd_req;
  logic         [    NUM_CHANNELS-1:0]                   ctrlupd_ack = '0;
  logic         [    NUM_CHANNELS-1:0]                   phymstr_req = '0;
  logic         [    NUM_CHANNELS-1:0]                   phymstr_ack;
  logic         [    NUM_CHANNELS-1:0]                   phy_error = '0;
  chan_status_t [    NUM_CHANNELS-1:0]                   chan_status;
  logic         [    NUM_CHANNELS-1:0]                   hold_queue;
  logic         [    NUM_CHANNELS-1:0]                   pay_refresh;
  logic         [    NUM_CHANNELS-1:0]                   window_late;
  logic         [    NUM_CHANNELS-1:0]                   refresh_ready = '0;
  logic         [    NUM_CHANNELS-1:0][   MAX_RANKS-1:0] wake;
  maint_req_t   [    NUM_CHANNELS-1:0]                   req;
  logic         [    NUM_CHANNELS-1:0]                   ack = '0;
  logic         [         POINT_W-1:0]                   point = '0;
  logic                                                  switch_busy = 1'b0;
  logic                                                  switch_quiet = 1'b0;
  logic                                                  window_busy;

  always #(CLK_PERIOD / 2.0) clk = ~clk;

  bsl_init #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS   (NUM_RANKS)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_mrw_table        (mrw_table),
      .i_start            (start),
      .i_ref_ticks        (ref_ticks),
      .o_status           (status),
      .o_err_timeout      (err_timeout),
      .o_err_train        (err_train),
      .o_err_phy          (err_phy),
      .o_err_window       (err_window),
      .o_ready            (done_ready),
      .o_pause            (pause),
      .o_fail             (fail),
      .o_boot_req         (boot_req),
      .i_boot_done        (boot_done),
      .o_cke_req          (cke_req),
      .i_cke_done         (cke_done),
      .o_dram_reset_n     (dram_reset_n),
      .o_phy_init_start   (phy_init_start),
      .i_phy_init_complete(phy_init_complete),
      .o_phy_train_req    (train_req),
      .o_phy_train_step   (train_step),
      .i_phy_train_done   (train_done),
      .i_phy_train_fail   (train_fail),
      .i_phyupd_req       (phyupd_req),
      .o_phyupd_ack       (phyupd_ack),
      .o_ctrlupd_req      (ctrlupd_req),
      .i_ctrlupd_ack      (ctrlupd_ack),
      .i_phymstr_req      (phymstr_req),
      .o_phymstr_ack      (phymstr_ack),
      .i_phy_error        (phy_error),
      .i_chan_status      (chan_status),
      .o_hold_queue       (hold_queue),
      .o_pay_refresh      (pay_refresh),
      .o_window_late      (window_late),
      .i_refresh_ready    (refresh_ready),
      .o_wake             (wake),
      .o_req              (req),
      .i_ack              (ack),
      .i_point            (point),
      .i_switch_busy      (switch_busy),
      .i_switch_quiet     (switch_quiet),
      .o_window_busy      (window_busy)
  );

  // Traffic runs once initialization is done and no window holds a channel
  assign ready = done_ready && (pause == '0);

  // Test settings
  string                         test_name;
  int                            tick_every;
  bit                            real_ticks;
  bit                            verbose;
  bit                            boot_stuck;
  bit                            traffic_on;
  logic       [NUM_CHANNELS-1:0] traffic_paused;
  bit                            audio_queued;
  logic       [             7:0] train_fail_mask;
  int                            train_fail_channel;
  logic       [NUM_CHANNELS-1:0] phy_init_stuck;
  int                            drain_write_max;
  bit                            audio_block;

  // Progress and results
  longint                        cycle = 0;
  longint                        max_cycles = 4000000;
  longint                        ticks_total = 0;
  longint                        cycle_ticks = 0;
  int                            errors = 0;
  int                            ref_accumulator = 0;

  // Sequence events, in reference ticks and cycles
  longint                        start_ticks;
  longint                        boot_done_ticks;
  longint                        reset_release_ticks;
  longint                        cke_req_ticks;
  longint                        cke_done_ticks;
  longint                        phy_start_ticks;
  longint                        ready_cycle;
  cmd_log_t                      init_cmds            [NUM_CHANNELS] [$];
  int                            trained              [NUM_CHANNELS] [$];

  // Channel stand-ins
  longint                        dfi_due              [NUM_CHANNELS] [$];
  longint                        read_end             [NUM_CHANNELS];
  longint                        write_end            [NUM_CHANNELS];
  int                            debt                 [NUM_CHANNELS];
  longint                        last_refresh         [NUM_CHANNELS];
  logic       [   MAX_RANKS-1:0] open_ranks           [NUM_CHANNELS];
  int                            queue_cmds_in_pay    [NUM_CHANNELS];
  int                            prea_count           [NUM_CHANNELS];
  longint                        power_exit_at        [NUM_CHANNELS];
  bit                            write_queued         [NUM_CHANNELS];
  longint                        drain_start          [NUM_CHANNELS];
  longint                        drain_done           [NUM_CHANNELS];
  int                            floor_drains         [NUM_CHANNELS];
  int                            data_drains          [NUM_CHANNELS];

  // Late windows: the first cycle of each PHY request, whether it is
  // ignored after an overrun, and what the payment in progress is for
  longint                        phyupd_since         [NUM_CHANNELS];
  longint                        master_since         [NUM_CHANNELS];
  bit                            phyupd_ignored       [NUM_CHANNELS];
  bit                            master_ignored       [NUM_CHANNELS];
  int                            pay_kind             [NUM_CHANNELS];
  bit                            pay_granted          [NUM_CHANNELS];
  int                            late_cycles          [NUM_CHANNELS];
  int                            late_windows         [NUM_CHANNELS];
  longint                        late_rise            [NUM_CHANNELS];

  // Controller update interval, in reference ticks from the last request
  longint                        update_mark          [NUM_CHANNELS];
  longint                        update_due           [NUM_CHANNELS];
  bit                            update_clean         [NUM_CHANNELS];
  int                            update_pay           [NUM_CHANNELS];
  bit                            update_started       [NUM_CHANNELS];
  bit                            update_busy          [NUM_CHANNELS];
  bit                            update_busy_d        [NUM_CHANNELS];
  int                            update_spacings      [NUM_CHANNELS];
  int                            update_starts        [NUM_CHANNELS];

  // Forced controller updates: the tick count from the due point, the first
  // cycle of the forced request and of the payment after it, and the debt then
  longint                        forced_mark          [NUM_CHANNELS];
  longint                        forced_at            [NUM_CHANNELS];
  longint                        forced_at_q          [NUM_CHANNELS];
  longint                        forced_pay_start     [NUM_CHANNELS];
  int                            forced_debt          [NUM_CHANNELS];
  int                            forced_held          [NUM_CHANNELS];
  int                            forced_updates       [NUM_CHANNELS];
  bit                            forced_check;

  // Holds before each controller update: the last cycle of the latest hold
  // that has ended, the first cycle of the latest payment, and the updates
  // forced while a window held the channel
  longint                        hold_end             [NUM_CHANNELS];
  longint                        pay_rise             [NUM_CHANNELS];
  int                            gap_updates          [NUM_CHANNELS];

  // PHY stand-ins
  longint                        phy_ready_at         [NUM_CHANNELS];
  int                            train_state          [NUM_CHANNELS];
  int                            train_current        [NUM_CHANNELS];
  longint                        train_end            [NUM_CHANNELS];
  int                            ctrlupd_delay        [NUM_CHANNELS];
  int                            ctrlupd_count        [NUM_CHANNELS];
  int                            ctrlupd_length       [NUM_CHANNELS];
  int                            grant_count          [NUM_CHANNELS];
  int                            window_length        [NUM_CHANNELS];
  longint                        request_cycle        [NUM_CHANNELS];
  longint                        grant_at             [NUM_CHANNELS];

  // Error events
  int                            timeout_events;
  int                            train_events;
  int                            phy_events;
  int                            window_events;
  err_event_t                    last_timeout;
  err_event_t                    last_train;
  err_event_t                    last_phy;
  err_event_t                    last_window;

  // Previous cycle
  logic                          ready_d = 1'b0;
  logic                          maint_on_d = 1'b0;
  logic       [NUM_CHANNELS-1:0] pay_d = '0;
  logic       [NUM_CHANNELS-1:0] late_d = '0;
  logic       [NUM_CHANNELS-1:0] refresh_ready_d = '0;
  logic       [NUM_CHANNELS-1:0] hold_d = '0;
  logic       [NUM_CHANNELS-1:0] start_d = '0;
  logic       [NUM_CHANNELS-1:0] grant_d = '0;
  logic       [NUM_CHANNELS-1:0] ctrlupd_d = '0;
  logic       [NUM_CHANNELS-1:0] update_timer_d = '0;
  logic       [NUM_CHANNELS-1:0] reset_n_d = '0;
  logic                          cke_req_d = 1'b0;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("%0t: cycle %0d: %s", $realtime, cycle, message);
      if (errors >= MAX_ERRORS) begin
        $fatal(1, "too many errors");
      end
    end
  endfunction

  function automatic bit has_prefix(string text, string prefix);
    return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // Controller cycles per reference tick, rounded up
  function automatic int tick_cycles();
    return real_ticks ? (CLK_KHZ + REF_KHZ - 1) / REF_KHZ : tick_every;
  endfunction

  // Controller updates of the channel that has had the fewest
  function automatic int fewest_updates();
    int fewest;
    fewest = ctrlupd_count[0];
    for (int c = 1; c < NUM_CHANNELS; c++) begin
      if (ctrlupd_count[c] < fewest) fewest = ctrlupd_count[c];
    end
    return fewest;
  endfunction

  // The later of a cycle and a cycle a fixed distance after the last hold
  function automatic longint after_gap(longint from, longint last_hold, int distance);
    if (last_hold >= 0 && last_hold + distance > from) return last_hold + distance;
    return from;
  endfunction

  // Clear every stand-in at a controller reset
  task automatic clear_state();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      init_cmds[c].delete();
      trained[c].delete();
      dfi_due[c].delete();
      read_end[c] = 0;
      write_end[c] = 0;
      last_refresh[c] = 0;
      open_ranks[c] = '0;
      queue_cmds_in_pay[c] = 0;
      prea_count[c] = 0;
      power_exit_at[c] = -1;
      write_queued[c] = 1'b0;
      drain_start[c] = -1;
      drain_done[c] = -1;
      floor_drains[c] = 0;
      data_drains[c] = 0;
      phyupd_since[c] = -1;
      master_since[c] = -1;
      phyupd_ignored[c] = 1'b0;
      master_ignored[c] = 1'b0;
      pay_kind[c] = -1;
      pay_granted[c] = 1'b0;
      late_cycles[c] = 0;
      late_windows[c] = 0;
      late_rise[c] = -1;
      update_mark[c] = -1;
      update_due[c] = -1;
      update_clean[c] = 1'b0;
      update_pay[c] = 0;
      update_started[c] = 1'b0;
      update_starts[c] = 0;
      update_spacings[c] = 0;
      forced_mark[c] = -1;
      forced_at[c] = -1;
      forced_at_q[c] = -1;
      forced_pay_start[c] = -1;
      forced_debt[c] = 0;
      forced_held[c] = 0;
      forced_updates[c] = 0;
      hold_end[c] = -1;
      pay_rise[c] = -1;
      gap_updates[c] = 0;
      phy_ready_at[c] = -1;
      train_state[c] = 0;
      ctrlupd_count[c] = 0;
      ctrlupd_length[c] = 0;
      grant_count[c] = 0;
      window_length[c] = 0;
    end
    start_ticks = -1;
    boot_done_ticks = -1;
    reset_release_ticks = -1;
    cke_req_ticks = -1;
    cke_done_ticks = -1;
    phy_start_ticks = -1;
    ready_cycle = -1;
    timeout_events = 0;
    train_events = 0;
    phy_events = 0;
    window_events = 0;
  endtask

  // Reference ticks, at the real ratio or one every few cycles. They change
  // on the falling edge so that every check at the rising edge sees the
  // count and tick total of the cycle that ends there.
  always @(negedge clk) begin
    int next_ticks;
    cycle++;
    if (cycle > max_cycles) begin
      $error("tb_init: cycle watchdog, %s still running after %0d cycles", test_name, max_cycles);
      $finish;
    end
    next_ticks = 0;
    if (real_ticks) begin
      ref_accumulator += REF_KHZ;
      if (ref_accumulator >= CLK_KHZ) begin
        ref_accumulator -= CLK_KHZ;
        next_ticks = 1;
      end
    end else if (cycle % tick_every == 0) begin
      next_ticks = 1;
    end
    ref_ticks   = 4'(next_ticks);
    cycle_ticks = longint'(next_ticks);
    ticks_total += cycle_ticks;
  end

  // Switch unit and power unit stand-ins for boot and CKE
  int boot_count = 0;
  int cke_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      boot_done <= 1'b0;
      cke_done  <= '0;
      boot_count = 0;
      cke_count  = 0;
    end else begin
      if (boot_req) begin
        check(dram_reset_n == '0, "boot handshake with the DRAM out of reset");
        boot_count++;
        if (boot_count >= BOOT_CYCLES && !boot_stuck) begin
          boot_done <= 1'b1;
          if (boot_done_ticks < 0) boot_done_ticks = ticks_total;
        end
      end else begin
        boot_count = 0;
        boot_done <= 1'b0;
      end
      if (cke_req) begin
        cke_count++;
        if (cke_count >= CKE_CYCLES) begin
          cke_done <= '1;
          if (cke_done_ticks < 0) cke_done_ticks = ticks_total;
        end
      end
    end
  end

  // Sequence timing against the programmed waits
  always @(posedge clk) begin
    if (rst_n) begin
      if ((dram_reset_n != '0) && (reset_n_d == '0)) begin
        longint from;
        reset_release_ticks = ticks_total - cycle_ticks;
        check(dram_reset_n == '1, "DRAM reset released on some channels only");
        check(start_ticks >= 0, "DRAM reset released before start");
        from = (start_ticks > boot_done_ticks) ? start_ticks : boot_done_ticks;
        check(reset_release_ticks - from >= longint'(cfg.reset_ticks), $sformatf(
              "DRAM reset held %0d ticks, below %0d", reset_release_ticks - from, cfg.reset_ticks));
        check(
            reset_release_ticks - from <= longint'(cfg.reset_ticks) + 2, $sformatf(
            "DRAM reset held %0d ticks, far above %0d", reset_release_ticks - from, cfg.reset_ticks
            ));
      end
      if (cke_req && !cke_req_d) begin
        cke_req_ticks = ticks_total - cycle_ticks;
        check(reset_release_ticks >= 0, "CKE requested in DRAM reset");
        check(cke_req_ticks - reset_release_ticks >= longint'(cfg.cke_ticks), $sformatf(
              "CKE after %0d ticks, below %0d", cke_req_ticks - reset_release_ticks, cfg.cke_ticks
              ));
        check(cke_req_ticks - reset_release_ticks <= longint'(cfg.cke_ticks) + 2,
              "CKE far later than its wait");
      end
      if ((phy_init_start != '0) && (start_d == '0) && (phy_start_ticks < 0)) begin
        phy_start_ticks = ticks_total - cycle_ticks;
        check(phy_init_start == '1, "PHY started on some channels only");
        check(cke_done_ticks >= 0, "PHY started before CKE");
        check(phy_start_ticks - cke_done_ticks >= longint'(cfg.first_cmd_ticks), $sformatf(
              "PHY start %0d ticks after CKE, below %0d",
              phy_start_ticks - cke_done_ticks,
              cfg.first_cmd_ticks
              ));
      end
      if (ready && !ready_d) begin
        ready_cycle = cycle;
        check(status.done && !status.busy, "ready without done status");
      end
      if (!ready && ready_d) begin
        check(hold_queue != '0, "ready dropped with no window holding a channel");
      end
      check(!ready || status.done, "ready before initialization completed");
    end
    ready_d <= ready;
    maint_on_d <= ready && !switch_busy;
    reset_n_d <= dram_reset_n;
    start_d <= phy_init_start;
    cke_req_d <= cke_req;
  end

  // Error events
  always @(posedge clk) begin
    if (rst_n) begin
      if (err_timeout.valid) begin
        timeout_events++;
        last_timeout = err_timeout;
        $display("tb_init: cycle %0d: timeout event, step %0d", cycle, err_timeout.info);
      end
      if (err_train.valid) begin
        train_events++;
        last_train = err_train;
        $display("tb_init: cycle %0d: training failure event, channel %0d step %0d", cycle,
                 err_train.port, err_train.info);
      end
      if (err_phy.valid) begin
        phy_events++;
        last_phy = err_phy;
        $display("tb_init: cycle %0d: PHY error event, channel %0d", cycle, err_phy.port);
      end
      if (err_window.valid) begin
        window_events++;
        last_window = err_window;
        $display("tb_init: cycle %0d: window overrun event, channel %0d kind %0d", cycle,
                 err_window.port, err_window.info);
      end
    end
  end

  // Channel stand-ins: scheduler, queue traffic, refresh and power
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    always @(posedge clk) begin
      bit window_open;
      bit maint_on;
      if (!rst_n) begin
        ack[c] <= 1'b0;
        chan_status[c] <= '0;
        refresh_ready[c] <= 1'b0;
      end else begin
        // Acknowledged maintenance request
        if (req[c].valid && ack[c]) begin
          cmd_log_t entry;
          check(dram_reset_n[c] && cke_done[c], "DRAM command before reset release and CKE");
          entry.cmd = req[c].cmd;
          entry.cs = req[c].cs;
          entry.mr_addr = req[c].mr_addr;
          entry.mr_data = req[c].mr_data;
          entry.cycle = cycle;
          if (!status.done) init_cmds[c].push_back(entry);
          if (req[c].cmd == CMD_PREA) begin
            open_ranks[c] = open_ranks[c] & ~req[c].cs;
            prea_count[c]++;
          end
          dfi_due[c].push_back(cycle + DECISION_TO_DFI);
        end
        ack[c] <= req[c].valid && !(ack[c]) && chance(60);

        // Queue traffic, stopped only by the hold
        if (traffic_on && !traffic_paused[c] && ready_d && !hold_queue[c] && !switch_busy && chance(50)) begin
          int kind;
          kind = int'($urandom % 3);
          if (kind == 0) read_end[c] = cycle + READ_CYCLES;
          if (kind == 1) write_end[c] = cycle + WRITE_CYCLES;
          write_queued[c] = chance(20);
          if (drain_write_max >= 0) write_queued[c] = 1'b1;
          if (kind == 2) open_ranks[c] = open_ranks[c] | MAX_RANKS'(1 << ($urandom % NUM_RANKS));
          dfi_due[c].push_back(cycle + DECISION_TO_DFI);
          if (pay_refresh[c]) queue_cmds_in_pay[c]++;
        end

        // Refresh, requested a cycle after the enable that it saw
        if (cycle % DEBT_GROWTH == 0) debt[c]++;
        maint_on = ready_d && !switch_busy;
        if (maint_on && (debt[c] > 0) && (cycle - last_refresh[c] >= REFRESH_SPACING)
            && (pay_d[c] || debt[c] > 2 * WINDOW_THRESHOLD)
            && (!audio_block || (pay_d[c] && late_d[c]))) begin
          debt[c]--;
          last_refresh[c] = cycle;
          dfi_due[c].push_back(cycle + DECISION_TO_DFI);
        end
        refresh_ready[c] <= (debt[c] <= WINDOW_THRESHOLD);

        // A rank in power-down leaves it at most EXIT_CYCLES after the enable falls
        if (maint_on_d && !(ready && !switch_busy) && chance(50)) begin
          power_exit_at[c] = cycle + 1 + longint'($urandom % EXIT_CYCLES);
        end
        if (cycle == power_exit_at[c]) dfi_due[c].push_back(cycle + DECISION_TO_DFI);

        if (verbose) begin
          $display(
              "cycle %0d ch%0d: state %0d kind %0d hold %b ready %b pay %b req %b ack %b upd %b/%b mstr %b/%b ctl %b/%b sw %b/%b due %0d",
              cycle, c, u_dut.g_window[c].u_window.state_r, u_dut.g_window[c].u_window.kind_r,
              hold_queue[c], ready, pay_refresh[c], req[c].valid, ack[c], phyupd_req[c],
              phyupd_ack[c], phymstr_req[c], phymstr_ack[c], ctrlupd_req[c], ctrlupd_ack[c],
              switch_busy, switch_quiet, dfi_due[c].size() != 0 ? dfi_due[c][0] : -1);
        end

        // No command on the DFI bus while the PHY owns it
        window_open = (phyupd_req[c] && phyupd_ack[c]) || (ctrlupd_req[c] && ctrlupd_ack[c])
            || phymstr_ack[c] || train_req[c] || !phy_init_complete[c] || phy_init_start[c];
        while (dfi_due[c].size() != 0 && dfi_due[c][0] <= cycle) begin
          if (dfi_due[c][0] == cycle) begin
            check(!window_open, $sformatf("channel %0d: command inside a PHY window", c));
          end
          void'(dfi_due[c].pop_front());
        end

        // Refresh paid before the hold
        if (hold_queue[c] && !hold_d[c] && !switch_busy) begin
          check(pay_d[c] && refresh_ready_d[c], $sformatf(
                "channel %0d: queue held before the refresh debt was paid", c));

          // Leave write data in flight past the hold, with writes queued
          if (drain_write_max >= 0) begin
            write_end[c] = cycle + longint'($urandom % (drain_write_max + 1));
            write_queued[c] = 1'b1;
          end
        end

        chan_status[c].audio_queued <= audio_queued;
        chan_status[c].queue_empty <= !traffic_on;
        chan_status[c].inflight_empty <= (read_end[c] < cycle + 1);
        chan_status[c].wdb_empty <= (write_end[c] < cycle + 1) && !write_queued[c];
        chan_status[c].wdata_empty <= (write_end[c] <= cycle + 1);
        chan_status[c].banks_closed <= ~open_ranks[c];
      end
      pay_d[c] <= pay_refresh[c];
      late_d[c] <= window_late[c];
      refresh_ready_d[c] <= refresh_ready[c];
      hold_d[c] <= hold_queue[c];
    end
  end

  // Late windows: a PHY update, PHY master or forced controller update whose
  // request has waited the response time is flagged late until its grant,
  // and nothing else is
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_late
    bit     phyupd_valid_d;
    bit     master_valid_d;
    longint phyupd_since_d;
    longint master_since_d;
    bit     pay_prev;
    always @(posedge clk) begin
      bit serving;
      bit expected;
      bit granted_now;
      if (!rst_n) begin
        phyupd_valid_d = 1'b0;
        master_valid_d = 1'b0;
        phyupd_since_d = -1;
        master_since_d = -1;
        pay_prev = 1'b0;
      end else begin
        // Track requests ignored after an overrun until the PHY drops them
        if (err_window.valid && err_window.port == PORT_W'(c)) begin
          if (err_window.info == 8'(WINDOW_PHYUPD)) phyupd_ignored[c] = 1'b1;
          if (err_window.info == 8'(WINDOW_MASTER)) master_ignored[c] = 1'b1;
        end
        if (!phyupd_req[c]) phyupd_ignored[c] = 1'b0;
        if (!phymstr_req[c]) master_ignored[c] = 1'b0;

        // Name what a new payment is for, from the requests of the cycle before
        granted_now = phyupd_ack[c] || phymstr_ack[c] || ctrlupd_req[c];
        if (pay_refresh[c] && !pay_prev) begin
          pay_granted[c] = 1'b0;
          if (phyupd_valid_d) pay_kind[c] = int'(WINDOW_PHYUPD);
          else if (master_valid_d && !cfg.ctrlupd_enable) pay_kind[c] = int'(WINDOW_MASTER);
          else if (master_valid_d) pay_kind[c] = -1;
          else pay_kind[c] = int'(WINDOW_CTRLUPD);
        end
        if (granted_now) pay_granted[c] = 1'b1;
        serving = pay_refresh[c] || (hold_queue[c] && !granted_now && !pay_granted[c]);

        // Compare the flag with the wait of the request served
        expected = 1'b0;
        if (serving && pay_kind[c] == int'(WINDOW_PHYUPD)) begin
          expected = phyupd_valid_d && (cycle - phyupd_since_d >= longint'(cfg.response));
        end else if (serving && pay_kind[c] == int'(WINDOW_MASTER)) begin
          expected = master_valid_d && (cycle - master_since_d >= longint'(cfg.response));
        end else if (serving && pay_kind[c] == int'(WINDOW_CTRLUPD)) begin
          expected = (forced_at_q[c] >= 0) && (cycle - forced_at_q[c] >= longint'(cfg.response));
        end
        if (serving && pay_kind[c] >= 0) begin
          check(window_late[c] == expected, $sformatf(
                "channel %0d: late flag %b, expected %b", c, window_late[c], expected));
        end
        if (window_late[c]) begin
          check(serving, $sformatf("channel %0d: late flag outside a wait for a grant", c));
          check((phyupd_valid_d && cycle - phyupd_since_d >= longint'(cfg.response))
                || (master_valid_d && cycle - master_since_d >= longint'(cfg.response))
                || (forced_at_q[c] >= 0 && cycle - forced_at_q[c] >= longint'(cfg.response)),
                $sformatf("channel %0d: late flag before any request waited its response time", c));
          late_cycles[c]++;
          if (!late_d[c]) begin
            late_windows[c]++;
            late_rise[c] = cycle;
          end
        end

        // Note the first cycle of each request that the unit sees
        if (phyupd_req[c] && !phyupd_ignored[c]) begin
          if (phyupd_since[c] < 0) phyupd_since[c] = cycle;
        end else begin
          phyupd_since[c] = -1;
        end
        if (phymstr_req[c] && !master_ignored[c]) begin
          if (master_since[c] < 0) master_since[c] = cycle;
        end else begin
          master_since[c] = -1;
        end
        phyupd_valid_d = (phyupd_since[c] >= 0);
        master_valid_d = (master_since[c] >= 0);
        phyupd_since_d = phyupd_since[c];
        master_since_d = master_since[c];
        pay_prev = pay_refresh[c];
      end
    end
  end

  // PHY stand-ins
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_phy
    always @(posedge clk) begin
      if (!rst_n) begin
        train_done[c]  <= 1'b0;
        train_fail[c]  <= 1'b0;
        ctrlupd_ack[c] <= 1'b0;
        train_state[c] = 0;
      end else begin
        // Initialization start and complete
        if (phy_init_start[c] && !start_d[c]) begin
          phy_init_complete[c] <= 1'b0;
          phy_ready_at[c] = phy_init_stuck[c] ? -1 : cycle + PHY_INIT_CYCLES;
        end else if (cycle == phy_ready_at[c]) begin
          phy_init_complete[c] <= 1'b1;
        end

        // Training steps
        case (train_state[c])
          0:
          if (train_req[c]) begin
            train_state[c] = 1;
            train_current[c] = int'(train_step[c]);
            train_end[c] = cycle + TRAIN_CYCLES;
            trained[c].push_back(int'(train_step[c]));
          end
          1: begin
            check(train_req[c], "training request withdrawn before done");
            check(int'(train_step[c]) == train_current[c], "training step changed");
            if (cycle >= train_end[c]) begin
              train_done[c] <= 1'b1;
              train_fail[c] <= train_fail_mask[train_current[c]] && (c == train_fail_channel);
              train_state[c] = 2;
            end
          end
          default:
          if (!train_req[c]) begin
            train_done[c] <= 1'b0;
            train_fail[c] <= 1'b0;
            train_state[c] = 0;
          end
        endcase

        // Controller update acknowledge
        if (ctrlupd_req[c]) begin
          ctrlupd_length[c]++;
          if (ctrlupd_length[c] > ctrlupd_delay[c]) ctrlupd_ack[c] <= 1'b1;
        end else begin
          if (ctrlupd_length[c] != 0) begin
            ctrlupd_count[c]++;
            check(ctrlupd_length[c] == int'(cfg.update_max), $sformatf(
                  "controller update held %0d cycles, not %0d", ctrlupd_length[c], cfg.update_max));
          end
          ctrlupd_length[c] = 0;
          ctrlupd_ack[c] <= 1'b0;
        end

        // Note the first cycle from the twelfth of a drain with no data in flight
        if (hold_queue[c] && !hold_d[c] && !switch_busy) begin
          drain_start[c] = cycle;
          drain_done[c]  = -1;
        end
        if (hold_queue[c] && drain_start[c] >= 0 && drain_done[c] < 0
            && cycle >= drain_start[c] + SHORT_DRAIN_CYCLES - 1
            && chan_status[c].inflight_empty && chan_status[c].wdata_empty) begin
          drain_done[c] = cycle;
        end

        // Grants find no data in flight, and a PHY master finds every bank closed
        if ((phyupd_ack[c] || phymstr_ack[c] || ctrlupd_req[c]) && !grant_d[c]) begin
          grant_count[c]++;
          // Outside the quiet part of a switch a grant follows a drain
          if (!switch_quiet) begin
            check(drain_start[c] >= 0 && cycle - drain_start[c] >= SHORT_DRAIN_CYCLES, $sformatf(
                  "channel %0d: drain of %0d cycles", c, cycle - drain_start[c]));
            if (!phymstr_ack[c]) begin
              check(drain_done[c] >= 0 && cycle == drain_done[c] + 1, $sformatf(
                    "channel %0d: granted %0d cycles into the drain, status clear from cycle %0d",
                    c, cycle - drain_start[c], drain_done[c] - drain_start[c]));
              if (drain_done[c] == drain_start[c] + SHORT_DRAIN_CYCLES - 1) floor_drains[c]++;
              else data_drains[c]++;
            end
            check(hold_d[c], $sformatf("channel %0d: granted without a drain", c));
            check(read_end[c] < cycle, $sformatf("channel %0d: granted with a read in flight", c));
            check(write_end[c] < cycle, $sformatf(
                  "channel %0d: granted with write data in flight", c));
            check(hold_queue[c], "granted without the queue held");
          end
          if (phymstr_ack[c]) begin
            check(open_ranks[c] == '0, $sformatf("channel %0d: PHY master with banks open", c));
          end
          check(window_busy, "granted window not reported busy");
        end
        grant_d[c] <= phyupd_ack[c] || phymstr_ack[c] || ctrlupd_req[c];
        if (phyupd_ack[c]) window_length[c]++;
      end
    end
  end

  // Controller update spacing against the programmed interval
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_interval
    bit held_d;
    always @(posedge clk) begin
      bit     timer_on;
      longint ticks_before;
      longint spacing;
      longint late;
      longint bound;
      longint update_from;
      longint forced_from;
      if (!rst_n) begin
        update_mark[c] = -1;
        update_due[c]  = -1;
        forced_at[c]   = -1;
        held_d = 1'b0;
      end else begin
        timer_on = status.done && cfg.ctrlupd_enable;
        ticks_before = ticks_total - cycle_ticks;

        // Note the end of each hold and the start of each payment
        if (held_d && !hold_queue[c]) hold_end[c] = cycle - 1;
        held_d = hold_queue[c];
        if (pay_refresh[c] && !pay_d[c]) pay_rise[c] = cycle;

        // Start counting when the timer is enabled
        if (!timer_on) begin
          update_mark[c] = -1;
          update_due[c]  = -1;
          forced_at[c]   = -1;
        end else if (!update_timer_d[c]) begin
          update_mark[c] = ticks_before;
          update_due[c]  = -1;
          forced_at[c]   = -1;
        end

        // Force an update still due a whole interval after it fell due. The
        // unit sees the due point a cycle after this model does.
        if (update_due[c] >= 0 && forced_at[c] < 0 && cycle > update_due[c]
            && ticks_before - forced_mark[c] >= longint'(cfg.ctrlupd_interval)) begin
          forced_at[c] = cycle;
          forced_debt[c] = debt[c];
          forced_held[c] = 0;
          forced_pay_start[c] = -1;
        end

        // The refresh stand-in pays nothing while a window holds another channel
        if (forced_at[c] >= 0 && (pause & ~(NUM_CHANNELS'(1) << c)) != '0) forced_held[c]++;
        if (forced_at[c] >= 0 && forced_pay_start[c] < 0 && pay_refresh[c] && !pay_d[c]) begin
          forced_pay_start[c] = cycle;
        end
        forced_at_q[c] <= forced_at[c];

        // A controller update starts its payment only after the gap that
        // follows the last hold, so time it from the later of the two
        update_from = after_gap(update_due[c], hold_end[c], UPDATE_GAP_CYCLES);
        forced_from = after_gap(forced_at[c], hold_end[c], UPDATE_GAP_CYCLES + 1);

        // Check each request against the interval
        if (ctrlupd_req[c] && !ctrlupd_d[c]) begin
          spacing = ticks_before - update_mark[c];
          check(update_mark[c] >= 0 && spacing >= longint'(cfg.ctrlupd_interval), $sformatf(
                "channel %0d: controller update after %0d ticks, below the interval", c, spacing));

          // No audio read accepted before the last hold ended waits for this one
          if (hold_end[c] >= 0) begin
            check(pay_rise[c] - hold_end[c] >= longint'(UPDATE_GAP_CYCLES + 2), $sformatf(
                  "channel %0d: controller update paid from cycle %0d after the last hold, granted in cycle %0d",
                  c, pay_rise[c] - hold_end[c], cycle - hold_end[c]));
          end
          if (forced_at[c] >= 0 && forced_at[c] <= hold_end[c]) begin
            gap_updates[c]++;
            $display("tb_init: cycle %0d: channel %0d controller update forced %0d cycles before a hold ended, paid from cycle %0d and granted in cycle %0d after that end",
                     cycle, c, hold_end[c] - forced_at[c], pay_rise[c] - hold_end[c],
                     cycle - hold_end[c]);
          end
          if (update_due[c] >= 0 && update_clean[c]) begin
            late = cycle - update_from - update_pay[c];
            check(late <= longint'(CTRLUPD_LATE_CYCLES), $sformatf(
                  "channel %0d: controller update %0d cycles after its interval", c, late));
            update_spacings[c]++;
          end

          // Under unbroken audio an update starts only when forced, and is
          // granted within the late bound from there
          if (forced_at[c] >= 0) forced_updates[c]++;
          if (forced_check) begin
            check(forced_at[c] >= 0, $sformatf(
                  "channel %0d: controller update with audio queued before it was forced", c));
            if (forced_at[c] >= 0) begin
              bound = longint'(cfg.response) + LONGEST_DRAIN_CYCLES + 6 + forced_held[c]
                  + longint'(forced_debt[c] - WINDOW_THRESHOLD + 3
                             + (cycle - forced_at[c]) / DEBT_GROWTH) * REFRESH_SPACING;
              check(forced_pay_start[c] == forced_from + 1, $sformatf(
                    "channel %0d: forced controller update paid from %0d cycles after it was forced, expected %0d",
                    c, forced_pay_start[c] - forced_at[c], forced_from + 1 - forced_at[c]));
              check(cycle - forced_from <= bound, $sformatf(
                    "channel %0d: forced controller update granted %0d cycles after it was forced and the gap had passed, bound %0d",
                    c, cycle - forced_from, bound));
              check(cycle - update_due[c]
                      <= longint'(cfg.ctrlupd_interval + 1) * longint'(tick_cycles())
                         + (forced_from - forced_at[c]) + bound,
                    $sformatf("channel %0d: controller update granted %0d cycles after it fell due",
                              c, cycle - update_due[c]));
              $display("tb_init: cycle %0d: channel %0d forced controller update granted %0d cycles after it fell due, %0d after it was forced",
                       cycle, c, cycle - update_due[c], cycle - forced_at[c]);
            end
          end
          forced_at[c] = -1;

          // Restart the interval after the request's own ticks, which the
          // unit counts no more
          update_mark[c] = ticks_total;
          update_due[c]  = -1;
        end else if (update_mark[c] >= 0 && update_due[c] < 0
            && ticks_before - update_mark[c] >= longint'(cfg.ctrlupd_interval)) begin
          update_due[c]   = cycle;
          forced_mark[c]  = ticks_total;
          update_clean[c] = 1'b1;
          update_pay[c]   = 0;
          update_started[c] = 1'b0;
        end

        // Time the lateness only on a channel that nothing else holds, now
        // or in the cycle before, which the unit may still be leaving
        update_busy[c] = audio_queued || switch_busy || phyupd_req[c] || phymstr_req[c]
            || ctrlupd_ack[c];
        if (update_due[c] >= 0) begin
          update_from = after_gap(update_due[c], hold_end[c], UPDATE_GAP_CYCLES);
          if (update_busy[c] || update_busy_d[c] || chan_status[c].audio_queued) begin
            update_clean[c] = 1'b0;
          end
          if (pay_refresh[c]) update_pay[c]++;

          // Time the start of the payment exactly, since the drain after it
          // varies by more than a reference tick
          if (update_clean[c] && !update_started[c] && pay_refresh[c] && !pay_d[c]) begin
            update_started[c] = 1'b1;
            update_starts[c]++;
            check(cycle - update_from <= longint'(CTRLUPD_PAY_CYCLES), $sformatf(
                  "channel %0d: controller update paid from %0d cycles after its interval and gap", c,
                  cycle - update_from));
          end
          late = cycle - update_from - update_pay[c];
          if (update_clean[c] && late > longint'(CTRLUPD_LATE_CYCLES)) begin
            check(0, $sformatf(
                  "channel %0d: no controller update %0d cycles after its interval", c, late));
            update_clean[c] = 1'b0;
          end
        end
        update_timer_d[c] <= timer_on;
        update_busy_d[c] <= update_busy[c];
      end
      ctrlupd_d[c] <= ctrlupd_req[c];
    end
  end

  // PHY-requested windows
  task automatic phyupd_window(int c, int length);
    phyupd_req[c] <= 1'b1;
    request_cycle[c] = cycle;
    window_length[c] = 0;
    @(posedge clk);
    while (!phyupd_ack[c]) @(posedge clk);
    grant_at[c] = cycle;
    $display("tb_init: cycle %0d: channel %0d PHY update granted after %0d cycles", cycle, c,
             cycle - request_cycle[c]);
    repeat (length) @(posedge clk);
    phyupd_req[c] <= 1'b0;
    @(posedge clk);
    while (phyupd_ack[c]) @(posedge clk);
  endtask

  task automatic phymstr_window(int c, int length);
    phymstr_req[c] <= 1'b1;
    request_cycle[c] = cycle;
    window_length[c] = 0;
    @(posedge clk);
    while (!phymstr_ack[c]) @(posedge clk);
    grant_at[c] = cycle;
    $display("tb_init: cycle %0d: channel %0d PHY master granted after %0d cycles", cycle, c,
             cycle - request_cycle[c]);
    repeat (length) @(posedge clk);
    phymstr_req[c] <= 1'b0;
    @(posedge clk);
    while (phymstr_ack[c]) @(posedge clk);
  endtask

  // Switch stand-in: quiet after a drain, then wait while a window runs
  task automatic run_switch(int drain_cycles);
    switch_busy <= 1'b1;
    repeat (drain_cycles) @(posedge clk);

    // Precharge once no window holds the bus, then let the commands leave
    while (window_busy) @(posedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      open_ranks[c] = '0;
      dfi_due[c].push_back(cycle + DECISION_TO_DFI);
    end
    repeat (QUIET_CYCLES) @(posedge clk);
    switch_quiet <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    while (window_busy) @(posedge clk);
    switch_quiet <= 1'b0;
    repeat (10) @(posedge clk);
    switch_busy <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    clear_state();
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  // Firmware stand-in: start once the tables are loaded
  task automatic start_init();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    start_ticks = ticks_total;
  endtask

  task automatic wait_ready(longint limit);
    longint deadline;
    deadline = cycle + limit;
    while (!ready && !fail && cycle < deadline) @(posedge clk);
    check(ready, $sformatf("not ready within %0d cycles", limit));
  endtask

  // Compare the commands and steps of the sequence with the tables
  task automatic check_sequence(int train_limit);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int index;
      int expected[$];
      index = 0;
      for (int i = 0; i < int'(cfg.mrw_count); i++) begin
        if (index >= init_cmds[c].size()) begin
          check(0, $sformatf("channel %0d: MRW %0d missing", c, i));
          break;
        end
        check(
            init_cmds[c][index].cmd == CMD_MRW && init_cmds[c][index].cs == RANK_MASK
              && init_cmds[c][index].mr_addr == mrw_table[i].mr_addr
              && init_cmds[c][index].mr_data == mrw_table[i].mr_data,
            $sformatf("channel %0d: MRW %0d differs from the table", c, i));
        if (i > 0) begin
          check(
              init_cmds[c][index].cycle - init_cmds[c][index-1].cycle
                > longint'(mrw_table[i-1].wait_cycles),
              $sformatf("channel %0d: MRW %0d before the wait of its predecessor", c, i));
        end
        index++;
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int latch = 0; latch < 2; latch++) begin
          if (index >= init_cmds[c].size()) begin
            check(0, $sformatf("channel %0d: ZQ of rank %0d missing", c, r));
            break;
          end
          check(
              init_cmds[c][index].cmd == (latch != 0 ? CMD_ZQLATCH : CMD_ZQSTART)
                && init_cmds[c][index].cs == MAX_RANKS'(1 << r),
              $sformatf("channel %0d: ZQ command %0d out of order", c, index));
          index++;
        end
      end
      check(index == init_cmds[c].size(), $sformatf(
            "channel %0d: %0d extra commands", c, init_cmds[c].size() - index));
      for (int s = 0; s < TRAIN_STEPS && s <= train_limit; s++) begin
        if (cfg.train_enable[s]) expected.push_back(s);
      end
      check(
          trained[c].size() == expected.size(), $sformatf(
          "channel %0d: %0d training steps run, %0d expected", c, trained[c].size(), expected.size()
          ));
      for (int i = 0; i < expected.size() && i < trained[c].size(); i++) begin
        check(trained[c][i] == expected[i], $sformatf(
              "channel %0d: training step %0d is %0d", c, i, trained[c][i]));
      end
    end
  endtask

  // Settings with short waits and a random table
  task automatic short_settings();
    cfg = INIT_CFG_DEFAULT;
    cfg.reset_ticks = 16'd20;
    cfg.cke_ticks = 16'd30;
    cfg.first_cmd_ticks = 16'd5;
    cfg.mrw_count = 5'd6;
    cfg.train_enable = 8'b1011_0101;
    cfg.timeout = 16'd400;
    cfg.update_max = 8'd20;
    cfg.master_max = 16'd60;
    cfg.master_defer = 16'd40;
    cfg.ctrlupd_enable = 1'b0;
    cfg.ctrlupd_interval = 24'd60;
    for (int i = 0; i < INIT_MRW_ENTRIES; i++) begin
      mrw_table[i].mr_addr = MR_ADDR_W'($urandom);
      mrw_table[i].mr_data = MR_DATA_W'($urandom);
      mrw_table[i].wait_cycles = 8'($urandom % 12);
    end
  endtask

  task automatic power_up();
    reset_dut();
    wait_cycles(3);
    start_init();
    wait_ready(20000);
    check_sequence(TRAIN_STEPS);
    $display("tb_init: cycle %0d: initialization complete", cycle);
  endtask

  // Tests
  task automatic test_full();
    short_settings();
    reset_dut();
    check(boot_req, "no boot request after reset");
    check(!ready && dram_reset_n == '0, "ready or DRAM out of reset after controller reset");
    wait_cycles(BOOT_CYCLES + 40);
    check(!ready && status.step == STEP_WAIT_START, "initialization ran without a start");
    start_init();
    wait_ready(20000);
    check_sequence(TRAIN_STEPS);
    check(!fail && timeout_events == 0 && train_events == 0, "errors in a clean power-up");
    $display("tb_init: cycle %0d: ready after %0d MRW, %0d ZQ commands", cycle, cfg.mrw_count,
             2 * NUM_RANKS);

    // Reset the controller in mid-sequence, with the start arriving during boot
    rst_n <= 1'b0;
    wait_cycles(3);
    clear_state();
    rst_n <= 1'b1;
    start_init();
    wait_cycles(BOOT_CYCLES + 40 * tick_every + 60);
    $display("tb_init: cycle %0d: controller reset at step %0d", cycle, status.step);
    rst_n <= 1'b0;
    wait_cycles(3);
    clear_state();
    rst_n <= 1'b1;
    wait_cycles(2);
    check(boot_req && dram_reset_n == '0, "sequence did not restart from boot");
    start_init();
    wait_ready(20000);
    check_sequence(TRAIN_STEPS);
    $display("tb_init: cycle %0d: ready again after the reset", cycle);
  endtask

  task automatic test_spec();
    cfg = INIT_CFG_DEFAULT;
    for (int i = 0; i < INIT_MRW_ENTRIES; i++) mrw_table[i] = '0;
    cfg.mrw_count = 5'd2;
    mrw_table[0].mr_addr = 6'd13;
    mrw_table[0].mr_data = 8'h40;
    mrw_table[0].wait_cycles = 8'd10;
    mrw_table[1].mr_addr = 6'd2;
    mrw_table[1].mr_data = 8'h52;
    cfg.train_enable = 8'h0f;
    reset_dut();
    start_init();
    $display("tb_init: running the specification's waits at 320 MHz, about 2.2 ms");
    wait_ready(1_000_000);
    check_sequence(TRAIN_STEPS);
    $display("tb_init: cycle %0d: ready, reset %0d ticks, CKE after %0d more", cycle,
             reset_release_ticks - start_ticks, cke_req_ticks - reset_release_ticks);
  endtask

  task automatic test_train_fail();
    short_settings();
    train_fail_mask = 8'b0010_0000;
    train_fail_channel = NUM_CHANNELS - 1;
    reset_dut();
    start_init();
    while (!fail && cycle < 20000) @(posedge clk);
    wait_cycles(50);
    check(fail && !ready, "training failure did not stop initialization");
    check(train_events == 1 && last_train.info == 8'd5, $sformatf(
          "%0d training events, step %0d", train_events, last_train.info));
    check(last_train.port == PORT_W'(train_fail_channel), "failure reported on the wrong channel");
    check(status.failed && status.step == STEP_FAILED && !status.busy && status.train_step == 3'd5,
          "status after failure");
    check(train_req == '0, "training still requested after the failure");
    check_sequence(5);
    $display("tb_init: cycle %0d: failed at step %0d as expected", cycle, last_train.info);
  endtask

  task automatic test_timeout();
    short_settings();
    cfg.timeout = 16'd50;
    phy_init_stuck = '0;
    phy_init_stuck[0] = 1'b1;
    reset_dut();
    start_init();
    while (!fail && cycle < 20000) @(posedge clk);
    wait_cycles(20);
    check(fail && !ready, "timeout did not stop initialization");
    check(timeout_events == 1 && last_timeout.info == 8'(STEP_PHY_INIT), $sformatf(
          "%0d timeout events, step %0d", timeout_events, last_timeout.info));
    check(phy_init_start == '0, "PHY start still raised after the timeout");
    $display("tb_init: cycle %0d: timed out in the PHY start as expected", cycle);

    // A boot handshake that never completes also times out
    boot_stuck = 1'b1;
    phy_init_stuck = '0;
    reset_dut();
    while (!fail && cycle < 20000) @(posedge clk);
    wait_cycles(5);
    check(timeout_events == 1 && last_timeout.info == 8'(STEP_BOOT), "boot timeout");
    check(!boot_req, "boot request still raised after the timeout");
    boot_stuck = 1'b0;
  endtask

  task automatic test_phy_error();
    short_settings();
    power_up();
    traffic_on = 1'b1;
    wait_cycles(100);
    phy_error[NUM_CHANNELS-1] <= 1'b1;
    wait_cycles(10);
    check(fail && phy_events == 1 && last_phy.port == PORT_W'(NUM_CHANNELS - 1),
          "PHY error not reported");
    check(ready, "traffic stopped by a PHY error after initialization");
    phy_error[NUM_CHANNELS-1] <= 1'b0;
    wait_cycles(20);
    phy_error[0] <= 1'b1;
    wait_cycles(10);
    check(phy_events == 2, "second PHY error not reported");
    phy_error <= '0;

    // An error during the sequence stops it
    reset_dut();
    start_init();
    wait_cycles(200);
    phy_error[0] <= 1'b1;
    wait_cycles(10);
    check(fail && !ready && status.step == STEP_FAILED, "PHY error during the sequence");
    phy_error <= '0;
  endtask

  task automatic test_phyupd();
    short_settings();
    power_up();
    traffic_on = 1'b1;
    for (int round = 0; round < 6; round++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) debt[c] = 3 * WINDOW_THRESHOLD;
      wait_cycles(50 + int'($urandom % 50));
      fork
        phyupd_window(0, 10);
        if (NUM_CHANNELS > 1 && round % 2 == 1) phyupd_window(NUM_CHANNELS - 1, 8);
      join
      check(window_length[0] <= int'(cfg.update_max), "update window longer than its maximum");
      check(queue_cmds_in_pay[0] > 0, "queue traffic stopped while the refresh was paid");
      wait_cycles(30);
      check(ready && hold_queue == '0, "traffic not released after the window");
    end
    check(window_events == 0 && !fail, "errors in update windows within their maximum");
    $display("tb_init: cycle %0d: %0d update grants on channel 0", cycle, grant_count[0]);
  endtask

  task automatic test_ctrlupd();
    short_settings();
    cfg.ctrlupd_enable   = 1'b1;
    cfg.ctrlupd_interval = 24'd60;
    for (int c = 0; c < NUM_CHANNELS; c++) ctrlupd_delay[c] = 2;
    audio_queued = 1'b1;
    power_up();
    traffic_on = 1'b1;

    // Hold the update off with audio until just before it would be forced
    wait_cycles(2 * int'(cfg.ctrlupd_interval) * tick_cycles() - 40);
    check(ctrlupd_count[0] == 0 && grant_count[0] == 0,
          "controller update requested with audio queued");
    audio_queued = 1'b0;
    wait_cycles(3000);
    check(ctrlupd_count[0] >= 3, $sformatf("%0d controller updates", ctrlupd_count[0]));
    check(update_spacings[0] >= 2, $sformatf(
          "%0d controller update spacings timed", update_spacings[0]));
    $display("tb_init: cycle %0d: %0d controller update spacings timed on channel 0", cycle,
             update_spacings[0]);

    // A PHY that never acknowledges still gets its window closed
    ctrlupd_delay[0] = 1_000_000;
    wait_cycles(1000);
    ctrlupd_delay[0] = 2;
    check(ready || hold_queue != '0, "traffic stuck after a refused controller update");
    check(window_events == 0 && !fail, "errors in controller updates");
    $display("tb_init: cycle %0d: %0d controller updates on channel 0", cycle, ctrlupd_count[0]);
  endtask

  task automatic test_master_switch();
    short_settings();
    cfg.master_defer = 16'd2000;
    power_up();
    traffic_on = 1'b1;
    wait_cycles(100);
    fork
      phymstr_window(0, 30);
      begin
        wait_cycles(40);
        check(!phymstr_ack[0], "PHY master granted outside a switch before its deferral ended");
        run_switch(25);
      end
    join
    check(grant_count[0] == 1 && window_events == 0, "PHY master inside a switch");
    check(prea_count[0] == 0, "precharge requested for a window inside a switch");

    // A switch that starts before the request is served at once
    fork
      run_switch(30);
      begin
        wait_cycles(3);
        phymstr_window(0, 10);
      end
    join
    check(grant_count[0] == 2 && window_events == 0, "PHY master in a running switch");

    // A PHY update that arrives during a switch waits for its end
    fork
      run_switch(40);
      begin
        wait_cycles(5);
        phyupd_window(0, 6);
        check(!switch_busy, "PHY update granted during a switch");
      end
    join
    check(grant_count[0] == 3 && window_events == 0, "PHY update after a switch");
    $display("tb_init: cycle %0d: PHY master windows granted inside switches", cycle);
  endtask

  task automatic test_master_alone();
    longint defer_start;
    short_settings();
    power_up();
    traffic_on = 1'b1;
    wait_cycles(200);
    defer_start = ticks_total;
    phymstr_window(0, 15);
    check(ticks_total - defer_start >= longint'(cfg.master_defer),
          "PHY master run alone before its deferral ended");
    check(prea_count[0] > 0 || open_ranks[0] == '0, "no precharge before a PHY master");
    check(grant_count[0] == 1 && window_events == 0, "PHY master alone");
    $display("tb_init: cycle %0d: PHY master alone after %0d ticks, %0d PREA", cycle,
             ticks_total - defer_start, prea_count[0]);
  endtask

  // Payments held off by audio until the window is late
  task automatic test_window_late();
    int debt_start;
    longint bound;
    short_settings();
    cfg.response = 16'd60;
    power_up();
    traffic_on = 1'b1;
    audio_block = 1'b1;

    // A PHY update pays only once late, and is granted within the bound
    for (int round = 0; round < 3; round++) begin
      debt_start = 3 * WINDOW_THRESHOLD;
      for (int c = 0; c < NUM_CHANNELS; c++) debt[c] = debt_start;
      wait_cycles(30);
      phyupd_window(0, 8);
      bound = longint'(cfg.response) + longint'(debt_start - WINDOW_THRESHOLD + 1) * REFRESH_SPACING
          + LONGEST_DRAIN_CYCLES + 5;
      check(late_windows[0] == round + 1, $sformatf(
            "%0d late windows after %0d PHY updates", late_windows[0], round + 1));
      $display("tb_init: cycle %0d: late flag %0d cycles after the request, grant after %0d",
               cycle, late_rise[0] - request_cycle[0], grant_at[0] - request_cycle[0]);
      check(late_rise[0] - request_cycle[0] == longint'(cfg.response) + 1, $sformatf(
            "late flag rose %0d cycles after the request", late_rise[0] - request_cycle[0]));
      check(grant_at[0] - request_cycle[0] <= bound, $sformatf(
            "late PHY update granted %0d cycles after its request, bound %0d",
            grant_at[0] - request_cycle[0], bound));
      wait_cycles(20);
    end

    // A response time of 0 makes the payment late from its first cycle
    cfg.response = 16'd0;
    debt[0] = 3 * WINDOW_THRESHOLD;
    wait_cycles(20);
    phyupd_window(0, 8);
    check(late_windows[0] == 4, "a payment with a response time of 0 was not late");
    cfg.response = 16'd60;

    // A PHY master alone has waited out its deferral, so it is late at once
    debt[0] = 3 * WINDOW_THRESHOLD;
    phymstr_window(0, 10);
    check(late_windows[0] == 5, "PHY master alone after its deferral not late");

    // A controller update whose payment is held off waits until it is
    // forced, and then goes late like a PHY update
    debt[0] = 3 * WINDOW_THRESHOLD;
    cfg.ctrlupd_enable = 1'b1;
    while (ctrlupd_count[0] == 0 && cycle < max_cycles) @(posedge clk);
    check(late_windows[0] == 6 && forced_updates[0] == 1, $sformatf(
          "controller update with its payment held off: %0d late windows, %0d forced",
          late_windows[0], forced_updates[0]));
    audio_block = 1'b0;
    wait_cycles(2 * int'(cfg.ctrlupd_interval) * tick_cycles());
    check(ctrlupd_count[0] > 1, "controller update not run once its payment was free");
    check(late_windows[0] == 6, "controller update late with its payment free");
    check(window_events == 0 && !fail, "errors in late windows");
    $display("tb_init: cycle %0d: %0d late windows, %0d late cycles on channel 0", cycle,
             late_windows[0], late_cycles[0]);
    audio_block = 1'b0;
  endtask

  // Unbroken audio: each controller update is forced a whole interval after
  // it falls due and is granted within the late bound
  task automatic test_ctrlupd_audio();
    longint deadline;
    short_settings();
    cfg.ctrlupd_enable = 1'b1;
    cfg.ctrlupd_interval = 24'd60;
    cfg.response = 16'd40;
    audio_queued = 1'b1;
    power_up();
    traffic_on = 1'b1;
    audio_block = 1'b1;
    forced_check = 1'b1;

    // Set the debt once, because a reset in mid-payment on the other channel
    // would lengthen that payment. About three units accrue between one
    // payment and the next forced update, so each payment waits to be late.
    for (int c = 0; c < NUM_CHANNELS; c++) debt[c] = 3 * WINDOW_THRESHOLD;
    for (int round = 0; round < 4; round++) begin
      deadline = cycle + 3 * longint'(cfg.ctrlupd_interval) * tick_cycles() + 1000;
      while (fewest_updates() <= round && cycle < deadline) @(posedge clk);
      if (fewest_updates() <= round) begin
        check(0, $sformatf("no controller update %0d under unbroken audio by cycle %0d",
                           round + 1, cycle));
        break;
      end

      // The payment of a forced update is late from exactly its response time
      check(late_rise[0] == forced_pay_start[0] - 1 + longint'(cfg.response), $sformatf(
            "late flag %0d cycles after the update was forced", late_rise[0] - forced_pay_start[0] + 1));
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check(forced_updates[c] >= 4, $sformatf(
            "channel %0d: %0d forced controller updates under unbroken audio", c, forced_updates[c]));
    end
    check(late_windows[0] >= 4, $sformatf("%0d late windows on channel 0", late_windows[0]));
    check(window_events == 0 && !fail, "errors in forced controller updates");
    forced_check = 1'b0;
    audio_block = 1'b0;
  endtask

  // A PHY update that ends while a controller update is forced: the update
  // waits out the gap after the window's hold before it pays
  task automatic test_ctrlupd_gap();
    longint deadline;
    short_settings();
    cfg.ctrlupd_enable = 1'b1;
    cfg.ctrlupd_interval = 24'd60;
    cfg.response = 16'd40;
    audio_queued = 1'b1;
    power_up();
    traffic_on = 1'b1;
    forced_check = 1'b1;
    for (int round = 0; round < 3; round++) begin
      // Request the PHY update three ticks before the controller update is
      // forced, so that it goes first and holds the channel meanwhile
      deadline = cycle + 3 * longint'(cfg.ctrlupd_interval) * tick_cycles() + 1000;
      while (!(update_due[0] >= 0
               && ticks_total - forced_mark[0] >= longint'(cfg.ctrlupd_interval) - 3)
             && cycle < deadline) begin
        @(posedge clk);
      end
      phyupd_window(0, 10);
      $display("tb_init: cycle %0d: PHY update ended, controller update forced %0d cycles ago",
               cycle, forced_at[0] >= 0 ? cycle - forced_at[0] : -1);
      while (gap_updates[0] <= round && cycle < deadline) @(posedge clk);
      check(gap_updates[0] == round + 1, $sformatf(
            "round %0d: no controller update granted after a PHY update that ended while it was forced",
            round));
      if (gap_updates[0] <= round) break;
    end
    check(window_events == 0 && !fail, "errors in forced controller updates after PHY updates");
    forced_check = 1'b0;
  endtask

  task automatic test_overrun();
    short_settings();
    cfg.update_max = 8'd12;
    power_up();
    traffic_on = 1'b1;
    wait_cycles(100);
    phyupd_window(0, 30);
    wait_cycles(5);
    check(window_events == 1 && last_window.info == 8'(WINDOW_PHYUPD) && last_window.port == 0,
          "update window overrun not reported once");
    phyupd_window(0, 5);
    wait_cycles(5);
    check(window_events == 1, "overrun reported for a short window");
    phymstr_window(0, 40);
    wait_cycles(5);
    check(window_events == 2 && last_window.info == 8'(WINDOW_MASTER),
          "PHY master overrun not reported");
    check(!fail && ready, "an overrun stopped traffic");
  endtask

  // A PHY that keeps its request high: the window is taken back at its limit,
  // and the request is ignored until the PHY drops it
  task automatic stuck_window(int c, bit master, int limit, bit in_switch);
    longint grant_cycle;
    int     events_before;
    int     ack_cycles;
    events_before = window_events;
    if (master) phymstr_req[c] <= 1'b1;
    else phyupd_req[c] <= 1'b1;
    @(posedge clk);
    while (!(master ? phymstr_ack[c] : phyupd_ack[c])) @(posedge clk);
    grant_cycle = cycle;
    ack_cycles  = 0;
    while (master ? phymstr_ack[c] : phyupd_ack[c]) begin
      ack_cycles++;
      @(posedge clk);
    end
    $display("tb_init: cycle %0d: channel %0d %s taken back after %0d cycles", cycle, c,
             master ? "PHY master" : "PHY update", ack_cycles);
    check(ack_cycles == limit + 1, $sformatf(
          "channel %0d: stuck window acknowledged for %0d cycles, limit %0d", c, ack_cycles, limit));
    @(posedge clk);
    if (!in_switch) check(!hold_queue[c] && !pause[c], "channel still held after the take-back");
    wait_cycles(2);
    check(window_events == events_before + 1 && last_window.port == PORT_W'(c)
            && last_window.info == 8'(master ? WINDOW_MASTER : WINDOW_PHYUPD),
          "take-back without exactly one window error");
  endtask

  // The request stays high and must start no window
  task automatic ignored_for(int c, bit master, int cycles);
    repeat (cycles) begin
      @(posedge clk);
      check(!(master ? phymstr_ack[c] : phyupd_ack[c]), "ignored request granted again");
      if (!master) check(!hold_queue[c] || switch_busy, "ignored request holds the channel");
    end
  endtask

  task automatic test_stuck();
    int events;
    short_settings();
    cfg.update_max = 8'd16;
    cfg.master_max = 16'd40;
    cfg.master_defer = 16'd20;
    power_up();
    traffic_on = 1'b1;
    wait_cycles(100);

    // PHY update, then a new window once the request has fallen
    stuck_window(0, 1'b0, int'(cfg.update_max), 1'b0);
    ignored_for(0, 1'b0, 400);
    check(ready, "traffic stopped behind an ignored PHY update");
    phyupd_req[0] <= 1'b0;
    wait_cycles(2);
    events = window_events;
    phyupd_window(0, 5);
    check(window_events == events && grant_count[0] == 2, "no new PHY update window after the drop");

    // PHY master alone, at the smaller limit, ignored through a switch
    stuck_window(0, 1'b1, int'(cfg.update_max), 1'b0);
    fork
      ignored_for(0, 1'b1, 300);
      begin
        wait_cycles(50);
        run_switch(20);
      end
    join
    check(grant_count[0] == 3, "ignored PHY master granted inside a switch");
    phymstr_req[0] <= 1'b0;
    wait_cycles(2);

    // PHY master inside a switch, taken back at its own limit so the switch ends
    fork
      begin
        wait_cycles(3);
        stuck_window(0, 1'b1, int'(cfg.master_max), 1'b1);
      end
      run_switch(25);
    join
    check(!switch_busy, "switch stuck behind a PHY master");
    ignored_for(0, 1'b1, 200);
    phymstr_req[0] <= 1'b0;
    wait_cycles(2);
    phymstr_window(0, 8);
    wait_cycles(3);
    check(grant_count[0] == 5 && window_events == 3, "no new PHY master window after the drop");
    check(!fail && ready, "a take-back stopped traffic");
  endtask

  // A PHY master inside a switch at each point, with the reset maximum. The
  // PHY raises its request as the switch starts and drops it in cycle 94 of
  // the window. The maximum is counted in 320 MHz cycles, so the channel is
  // taken back in cycle ceil(MAX / divider) of the window if that comes first.
  task automatic test_master_points();
    int     events;
    int     divider;
    int     limit;
    int     expected;
    int     ack_cycles;
    int     hold_cycles;
    longint grant_cycle;
    realtime window_ns;
    realtime bound_ns;
    short_settings();
    cfg.master_max = INIT_CFG_DEFAULT.master_max;
    cfg.master_defer = 16'd2000;
    hold_cycles = 94;
    power_up();
    traffic_on = 1'b1;
    for (int p = NUM_POINTS - 1; p >= 0; p--) begin
      point = POINT_W'(p);
      divider = 1 << p;
      limit = (int'(cfg.master_max) + divider - 1) / divider;
      events = window_events;
      wait_cycles(100);
      fork
        run_switch(25);
        begin
          phymstr_req[0] <= 1'b1;
          @(posedge clk);
          while (!phymstr_ack[0]) @(posedge clk);
          grant_cycle = cycle;
          ack_cycles  = 0;
          while (phymstr_ack[0]) begin
            ack_cycles++;
            if (cycle - grant_cycle == longint'(hold_cycles - 1)) phymstr_req[0] <= 1'b0;
            @(posedge clk);
          end
          while (cycle - grant_cycle < longint'(hold_cycles)) @(posedge clk);
          phymstr_req[0] <= 1'b0;
        end
      join
      wait_cycles(3);

      // Compare the acknowledge with the maximum in real time
      window_ns = realtime'(ack_cycles * divider) * CLK_PERIOD;
      bound_ns = realtime'(int'(cfg.master_max) + 2 * divider) * CLK_PERIOD;
      expected = (limit < hold_cycles) ? limit + 1 : hold_cycles + 1;
      $display("tb_init: cycle %0d: point %0d, PHY master in a switch acknowledged %0d cycles, %0.1f ns",
               cycle, p, ack_cycles, window_ns);
      check(ack_cycles == expected, $sformatf(
            "point %0d: PHY master in a switch acknowledged %0d cycles, expected %0d", p,
            ack_cycles, expected));
      check(window_ns <= bound_ns, $sformatf(
            "point %0d: PHY master in a switch lasted %0.1f ns, above %0.1f ns", p, window_ns,
            bound_ns));
      if (limit < hold_cycles) begin
        check(window_events == events + 1 && last_window.info == 8'(WINDOW_MASTER), $sformatf(
              "point %0d: PHY master taken back without one window error", p));
      end else begin
        check(window_events == events, $sformatf(
              "point %0d: window error for a PHY master within its maximum", p));
      end
      check(!switch_busy, "switch stuck behind a PHY master");
    end

    // A PHY master alone still counts controller cycles
    point = POINT_W'(NUM_POINTS - 1);
    wait_cycles(100);
    stuck_window(0, 1'b1, int'(cfg.update_max), 1'b0);
    phymstr_req[0] <= 1'b0;
    wait_cycles(5);
    check(!fail && ready, "a take-back stopped traffic");
  endtask

  // Drains against the write data status, with writes queued behind them
  task automatic test_drain();
    short_settings();
    drain_write_max = 30;
    power_up();
    traffic_on = 1'b1;
    for (int round = 0; round < 40; round++) begin
      wait_cycles(20 + int'($urandom % 60));
      phyupd_window(0, 4);
    end
    $display("tb_init: cycle %0d: %0d drains at 12 cycles, %0d ended by write data", cycle,
             floor_drains[0], data_drains[0]);
    check(floor_drains[0] > 0 && data_drains[0] > 0, "drains of one kind only");
    check(window_events == 0 && !fail, "errors in drains");
  endtask

  // One channel's PHY: random update and master requests
  task automatic random_phy(int c, int count);
    int updates;
    updates = 0;
    for (int i = 0; i < count; i++) begin
      wait_cycles(20 + int'($urandom % 300));
      if (chance(60)) begin
        // Pause the channel's traffic before every other update, so that
        // some drains end at the floor. Under unbroken traffic nearly every
        // drain waits for data.
        updates++;
        if (updates % 2 == 0) begin
          traffic_paused[c] = 1'b1;
          wait_cycles(LONGEST_DRAIN_CYCLES);
        end
        phyupd_window(c, 2 + int'($urandom % 13));
        traffic_paused[c] = 1'b0;
        check(window_length[c] <= int'(cfg.update_max), "update window longer than its maximum");
      end else begin
        phymstr_window(c, 2 + int'($urandom % 13));
      end
    end
  endtask

  task automatic test_windows_random();
    int switches;
    short_settings();
    cfg.ctrlupd_enable = 1'b1;
    cfg.ctrlupd_interval = 24'd200;
    cfg.master_defer = 16'd100;
    cfg.response = 16'd24;
    power_up();
    traffic_on = 1'b1;
    switches   = 0;
    fork
      random_phy(0, 40);
      if (NUM_CHANNELS > 1) random_phy(NUM_CHANNELS - 1, 40);
      begin
        while (switches < 12) begin
          wait_cycles(300 + int'($urandom % 600));
          for (int c = 0; c < NUM_CHANNELS; c++) debt[c] = int'($urandom % (3 * WINDOW_THRESHOLD));
          run_switch(10 + int'($urandom % 30));
          switches++;
        end
      end
      begin
        while (switches < 12) begin
          wait_cycles(50 + int'($urandom % 400));
          audio_queued = chance(30);
        end
      end
    join

    // Leave every channel alone until one more controller update payment is
    // timed. Which updates the random phase holds depends on the random
    // stream, and in some simulators it holds every one of a channel.
    audio_queued = 1'b0;
    begin
      int starts_before[NUM_CHANNELS];
      longint stop_at;
      bit waiting;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        starts_before[c] = update_starts[c];
        debt[c] = 3 * WINDOW_THRESHOLD;
      end
      $display("tb_init: cycle %0d: quiet until every channel times a controller update payment", cycle);
      stop_at = cycle + 4 * longint'(cfg.ctrlupd_interval) * tick_cycles();
      do begin
        @(posedge clk);
        waiting = 1'b0;
        for (int c = 0; c < NUM_CHANNELS; c++) if (update_starts[c] == starts_before[c]) waiting = 1'b1;
      end while (waiting && cycle < stop_at);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        $display("tb_init: channel %0d: %0d controller update payments timed in the quiet stretch", c,
                 update_starts[c] - starts_before[c]);
      end
    end
    check(window_events == 0 && !fail, "errors in windows within their maximum");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      $display("tb_init: channel %0d: %0d grants, %0d controller updates, %0d PREA", c,
               grant_count[c], ctrlupd_count[c], prea_count[c]);
      $display("tb_init: channel %0d: %0d drains at 12 cycles, %0d ended by data, %0d update spacings timed",
               c, floor_drains[c], data_drains[c], update_spacings[c]);
      $display("tb_init: channel %0d: %0d controller update payments timed", c, update_starts[c]);
      $display("tb_init: channel %0d: %0d late windows, %0d forced controller updates", c,
               late_windows[c], forced_updates[c]);
      check(grant_count[c] > 40, "too few windows granted");
      check(floor_drains[c] > 0 && data_drains[c] > 0, "drains of one length only");
      check(late_windows[c] > 0, "no window was late");
      check(update_starts[c] > 0, "no controller update payment timed");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "init_full";
    if (!$value$plusargs("tick_every=%d", tick_every)) tick_every = 4;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    real_ticks = $test$plusargs("real_ticks");
    verbose = $test$plusargs("verbose");
    boot_stuck = 1'b0;
    traffic_on = 1'b0;
    traffic_paused = '0;
    audio_queued = 1'b0;
    train_fail_mask = '0;
    train_fail_channel = 0;
    phy_init_stuck = '0;
    drain_write_max = -1;
    audio_block = 1'b0;
    forced_check = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      debt[c] = 0;
      ctrlupd_delay[c] = 2;
    end
    clear_state();
    short_settings();
    $display("tb_init: %s, %0d channels, %0d ranks", test_name, NUM_CHANNELS, NUM_RANKS);

    if (has_prefix(test_name, "init_full")) test_full();
    else if (has_prefix(test_name, "init_spec")) test_spec();
    else if (has_prefix(test_name, "init_train_fail")) test_train_fail();
    else if (has_prefix(test_name, "init_timeout")) test_timeout();
    else if (has_prefix(test_name, "init_phy_error")) test_phy_error();
    else if (has_prefix(test_name, "init_phyupd")) test_phyupd();
    else if (has_prefix(test_name, "init_ctrlupd_audio")) test_ctrlupd_audio();
    else if (has_prefix(test_name, "init_ctrlupd_gap")) test_ctrlupd_gap();
    else if (has_prefix(test_name, "init_ctrlupd")) test_ctrlupd();
    else if (has_prefix(test_name, "init_master_switch")) test_master_switch();
    else if (has_prefix(test_name, "init_master_points")) test_master_points();
    else if (has_prefix(test_name, "init_master_alone")) test_master_alone();
    else if (has_prefix(test_name, "init_overrun")) test_overrun();
    else if (has_prefix(test_name, "init_stuck")) test_stuck();
    else if (has_prefix(test_name, "init_drain")) test_drain();
    else if (has_prefix(test_name, "init_windows_random")) test_windows_random();
    else if (has_prefix(test_name, "init_window_late")) test_window_late();
    else check(0, $sformatf("unknown test %s", test_name));

    wait_cycles(20);
    $display("tb_init: %0d cycles, %0d errors", cycle, errors);
    if (errors == 0) $display("PASS %s", test_name);
    $finish;
  end

endmodule
