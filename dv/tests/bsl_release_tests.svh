// Late window, refresh-miss poll and controller update tests

class bsl_release_tests extends bsl_feature_tests;

  // Longest grant and its bound at each multiplier shift, 1x to 4x
  longint          late_longest[3];
  longint          late_bound[3];

  // Controller update requests of channel 0, from the PHY interface
  longint unsigned ctrlupd_rise[$];
  real             ctrlupd_rise_ns[$];
  bit              ctrlupd_watching;

  // Light audio traffic of the refresh-miss test
  bit              trickle_on;
  bit              trickle_running;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    case (base)
      "audio_window_late_refab": begin
        refresh_cfg.temp_interval = 24'd100;
        refresh_cfg.escalate_wait = 16'd8;
        window_response = 400;
      end
      // Poll at a short interval, so that each poll of a rank in refresh miss
      // falls due as soon as the one before it is decided
      "maint_poll_no_pace": begin
        refresh_cfg.temp_interval = 24'd200;
        refresh_grace_ns = crossing_grace(3);
      end
      "maint_ctrlupd_audio", "maint_ctrlupd_audio_late": begin
        init_cfg.ctrlupd_enable = 1'b1;
        init_cfg.ctrlupd_interval = 24'd100;
        init_cfg.update_max = 8'd20;
        window_response = 400;

        // Take the largest threshold that the rule allows, so that the grant
        // bound is short against the run. The late variant keeps the reset
        // threshold, so that a forced update pays beside audio and goes late.
        if (base == "maint_ctrlupd_audio")
          refresh_cfg.window_threshold = 7'(largest_threshold(timing_at_point(TIMING_DEFAULT, 0), 1, 0, 0));
      end
      default: ;
    endcase
  endfunction

  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "audio_window_late_refab":  test_window_late_refab();
      "maint_poll_no_pace":       test_poll_no_pace();
      "maint_ctrlupd_audio":     test_ctrlupd_audio(0);
      "maint_ctrlupd_audio_late": test_ctrlupd_audio(1);
      default: super.run_more(base, cycles, found);
    endcase
  endtask

  // Per-channel command counts

  function int refab_seen(int channel, int rank = -1);
    int total;
    total = 0;
    for (int r = 0; r < num_ranks; r++) if (rank < 0 || rank == r) total += seen_refab[channel][r];
    return total;
  endfunction

  // Late PHY window payment by REFAB under audio

  // PHY update requests at 320 MHz with the reset timing set and settings,
  // at multipliers where the specification pays a late payment with REFAB,
  // while the audio stream keeps every bank of rank 0 busy. The payment
  // yields to audio until the window's response time, then goes late.
  task test_window_late_refab();
    int shifts[$];
    int shift_now;
    int granted;
    int late_windows;
    int late_refabs;
    longint unsigned audio_most;
    timing_t t;
    t = timing_at_point(TIMING_DEFAULT, 0);
    shifts = (num_ranks > 1) ? '{1, 1, 2, 2} : '{2, 2, 2, 2};
    for (int s = 0; s < 3; s++) begin
      late_longest[s] = -1;
      late_bound[s] = 0;
    end
    watch_windows();
    watch_commands();
    reg_write(REG_WINDOW_RESPONSE, APB_DATA_W'(window_response));
    guard.window_response = window_response;
    note($sformatf("reset timing set at 320 MHz, refi_unit %0d, postponement limit %0d, window threshold %0d, response %0d cycles",
                   refresh_cfg.refi_unit, refresh_cfg.postpone_limit, refresh_cfg.window_threshold, window_response));

    // Audio on every bank of rank 0, best-effort traffic everywhere
    phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 40.0);
    traffic_begin();
    note("12 audio reads kept outstanding over every bank of channel 0 rank 0, best-effort traffic on every port");

    shift_now = 0;
    granted = upd_ack_rises;
    late_windows = 0;
    late_refabs = 0;
    audio_most = 0;
    foreach (shifts[k]) begin
      bit per_bank;
      bit reached;
      bit late_marked;
      int debt;
      int refab_late;
      int refab_late_rank0;
      int refab_before;
      int refab_before_rank0;
      longint bound;
      longint unsigned asked;
      longint unsigned waited;
      longint unsigned window_worst;

      // Read the multiplier of the window with the audio stopped, because
      // an MR4 poll never passes waiting audio on its rank
      if (shifts[k] != shift_now) begin
        if (stream_running) stream_stop();
        device_temperature(8'(3 + shifts[k]));
        wait_rate_shift(shifts[k]);
        shift_now = shifts[k];
      end
      stream_start(0, 12);
      per_bank = late_per_bank(t, 0, shift_now);
      bound = grant_bound(t, per_bank, 0, shift_now, window_response);
      note($sformatf("window %0d at shift %0d: late payment %s, late refresh spacing %0d cycles, unit %0.1f cycles, grant bound %0d cycles",
                     k, shift_now, per_bank ? "per-bank" : "by REFAB", refresh_wait_cycles(t, per_bank),
                     unit_cycles(int'(refresh_cfg.refi_unit), 0, shift_now), bound));
      check(!per_bank, $sformatf("the specification pays a late payment per-bank at shift %0d in this build", shift_now));
      check(bound > 0, $sformatf("the specification gives no grant bound at shift %0d", shift_now));
      if (bound <= 0) break;

      wait_window_debt(200000, reached);
      debt = tb.dev_refresh_debt[0][0];
      check(reached, $sformatf("window %0d: the debt of rank 0 stayed at %0d, not above the threshold %0d", k, debt,
                               refresh_cfg.window_threshold));

      // Time the window's own audio reads from a fresh worst case
      audio_most = (model.audio_worst > audio_most) ? model.audio_worst : audio_most;
      model.audio_worst = 0;
      asked = tb.cycle;
      phy_request_update(1, 40.0);

      // Count the REFABs of channel 0 from the cycle in which the request goes late
      late_marked = 0;
      refab_before = refab_seen(0);
      refab_before_rank0 = refab_seen(0, 0);
      while (upd_ack_rises == granted && tb.cycle < asked + 4 * bound + 2000) begin
        @(posedge tb.clk);
        if (!late_marked && upd_req_rise >= asked && tb.cycle >= upd_req_rise + longint'(window_response)) begin
          late_marked = 1;
          refab_before = refab_seen(0);
          refab_before_rank0 = refab_seen(0, 0);
        end
      end
      refab_late = late_marked ? refab_seen(0) - refab_before : 0;
      refab_late_rank0 = late_marked ? refab_seen(0, 0) - refab_before_rank0 : 0;
      if (upd_ack_rises == granted) begin
        note($sformatf("window %0d: no grant within %0d cycles, audio stopped", k, tb.cycle - asked));
        stream_stop();
        while (upd_ack_rises == granted && tb.cycle < asked + 4 * bound + 400000) @(posedge tb.clk);
        stream_start(0, 12);
      end
      granted = upd_ack_rises;
      waited = upd_ack_rise - upd_req_rise;

      // Let the audio reads held by the window complete
      repeat (400) @(posedge tb.clk);
      window_worst = model.audio_worst;
      if (longint'(waited) > late_longest[shift_now]) begin
        late_longest[shift_now] = longint'(waited);
        late_bound[shift_now] = bound;
      end
      if (late_marked && refab_late > 0) begin
        late_windows++;
        late_refabs += refab_late;
      end
      note($sformatf("window %0d: requested at device debt %0d, granted %0d cycles after the request (bound %0d), %s, %0d REFAB on channel 0 after that (%0d on rank 0), worst audio read %0d cycles",
                     k, debt, waited, bound, late_marked ? "late" : "never late", refab_late, refab_late_rank0,
                     window_worst));
      check(longint'(waited) <= bound, $sformatf("window %0d granted %0d cycles after its request, bound %0d", k,
                                                 waited, bound));
      audio_most = (window_worst > audio_most) ? window_worst : audio_most;

      // Space the windows by more than the audio bound
      repeat (2000) @(posedge tb.clk);
    end
    stream_stop();
    traffic_end();
    drain(40000);
    model.audio_worst = (model.audio_worst > audio_most) ? model.audio_worst : audio_most;
    note($sformatf("%0d audio stream reads, %0d PHY updates granted, %0d windows paid late by REFAB with %0d REFAB",
                   stream_reads, tb.phy_phyupd_count[0], late_windows, late_refabs));
    for (int s = 1; s < 3; s++) begin
      if (late_longest[s] < 0) continue;
      measure($sformatf("longest PHY update grant with a late payment at shift %0d", s), real'(late_longest[s]),
              "cycles", "<=", real'(late_bound[s]));
    end
    measure("worst audio read latency with late PHY window payments by REFAB", real'(model.audio_worst), "cycles",
            "<=", real'(AUDIO_LATENCY_BOUND));
    check(late_windows > 0, "no window went late and paid with REFAB");
    require_clean("after the late windows");
    take_temperature(8'h03, 0);
  endtask

  // MR4 poll of a rank that no refresh mode keeps pace with

  // Audio reads at a low rate on every channel and rank, so that port 0
  // carries traffic too
  task trickle_start();
    trickle_on = 1;
    if (trickle_running) return;
    trickle_running = 1;
    masters[0].max_reads = 4;
    fork
      begin
        while (trickle_on) begin
          if (masters[0].reads_outstanding() < 2)
            void'(read_block(0, dram_addr($urandom_range(num_channels - 1, 0), $urandom_range(num_ranks - 1, 0),
                                           $urandom_range(7, 0), 700 + $urandom_range(15, 0),
                                           64 * $urandom_range(31, 0)), 64, 7));
          repeat (40) @(posedge tb.clk);
        end
        trickle_running = 0;
      end
    join_none
  endtask

  task trickle_stop();
    trickle_on = 0;
    while (trickle_running) @(posedge tb.clk);
  endtask

  // First MR4 poll of a rank on the DFI at or after a cycle, or 0
  function longint unsigned first_poll(int channel, int rank, longint unsigned from);
    for (int i = 0; i < seen_mrr[channel][rank].size(); i++)
      if (seen_mrr[channel][rank][i] >= from) return seen_mrr[channel][rank][i];
    return 0;
  endfunction

  // Longest time between MR4 polls of one rank over [from, to], from the
  // first poll after from, and up to to after the last
  function longint unsigned longest_poll_gap(longint unsigned from, longint unsigned to);
    longint unsigned most;
    most = 0;
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        longint unsigned last;
        last = first_poll(c, r, from);
        if (last == 0 || last > to) begin
          if (to - from > most) most = to - from;
          continue;
        end
        for (int i = 0; i < seen_mrr[c][r].size(); i++) begin
          if (seen_mrr[c][r][i] <= last || seen_mrr[c][r][i] > to) continue;
          if (seen_mrr[c][r][i] - last > most) most = seen_mrr[c][r][i] - last;
          last = seen_mrr[c][r][i];
        end
        if (to - last > most) most = to - last;
      end
    end
    return most;
  endfunction

  // tRFCab of ten units and the largest per-bank spacings at 40 MHz and 4x
  // on every rank, so that no refresh mode keeps pace and the limit REFABs of
  // each rank follow one another.
  // The device model's accounting and the audio guard are off, because the
  // DRAM cannot be refreshed in time and the guard judges from that
  // accounting.
  task test_poll_no_pace();
    int rfcab_tck;
    int refab_before;
    int interval_cycles;
    int poll_wait;
    bit seen_bit;
    bit dropped;
    longint unsigned miss_cycle;
    longint unsigned fall_cycle;
    longint unsigned late_most;
    longint unsigned gap_most;
    logic [APB_DATA_W-1:0] status;
    timing_t t;
    go_to_point(3);
    watch_commands();
    take_temperature(8'h05, 2);
    rfcab_tck = int'($ceil(10.0 * programmed_trefi_ns() / 32.0 / 6.25));
    device_refresh_start(0);
    refresh_check_mode = 0;
    guard.enabled = 0;
    t = refresh_set(3, (1 << T_PBR2PBR_W) - 1, (1 << T_RFCPB_W) - 1, rfcab_tck);
    commit_set(3, t);
    reg_write(REG_IRQ_ENABLE, irq_enable | (32'h1 << IRQ_REFRESH_MISS));
    clear_irq('1);
    run_switch(0, 0, 60000.0);
    run_switch(3, 0, 60000.0);

    // A poll falls due every interval, and each must reach the DFI within the bound
    interval_cycles = int'($ceil(real'(refresh_cfg.temp_interval) * REF_TICK_NS / 25.0)) + 1;
    poll_wait = poll_miss_wait(t);
    note($sformatf("rfcab %0d, pbr2pbr %0d and rfcpb %0d tCK at 40 MHz and 4x, a unit is %0.1f ns, MR4 polled every %0d ticks (%0d cycles), poll bound %0d cycles",
                   rfcab_tck, t.pbr2pbr, t.rfcpb, programmed_trefi_ns() / 32.0, refresh_cfg.temp_interval,
                   interval_cycles, poll_wait));

    // Traffic on every port
    traffic_begin(4);
    trickle_start();
    wait_irq_bit(IRQ_REFRESH_MISS, 40000.0, seen_bit, status);
    miss_cycle = tb.cycle;
    note($sformatf("IRQ_STATUS 0x%08h at the refresh miss", status));
    check(seen_bit, "no refresh-miss interrupt within 40 us");

    // Polls at 4x in the miss, counted from one interval after it was seen
    refab_before = refab_seen(0);
    wait_ns(30000.0 + 25.0 * real'(poll_wait));
    gap_most = longest_poll_gap(miss_cycle + interval_cycles, tb.cycle);
    note($sformatf("%0d REFAB on channel 0 in the miss at 4x, longest time between MR4 polls of a rank %0d cycles",
                   refab_seen(0) - refab_before, gap_most));

    // Let the temperature fall and time the next poll of every rank
    device_temperature(8'h03);
    fall_cycle = tb.cycle;
    late_most = 0;
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        longint unsigned stop_at;
        longint unsigned polled;
        stop_at = fall_cycle + 4 * (interval_cycles + poll_wait);
        while (first_poll(c, r, fall_cycle) == 0 && tb.cycle < stop_at) @(posedge tb.clk);
        polled = first_poll(c, r, fall_cycle);
        if (polled == 0) begin
          note($sformatf("channel %0d rank %0d: no MR4 poll within %0d cycles of the fall", c, r, tb.cycle - fall_cycle));
          if (tb.cycle - fall_cycle > late_most) late_most = tb.cycle - fall_cycle;
        end else begin
          note($sformatf("channel %0d rank %0d: MR4 poll on the DFI %0d cycles after the fall", c, r, polled - fall_cycle));
          if (polled - fall_cycle > late_most) late_most = polled - fall_cycle;
        end
      end
    end
    check(late_most <= longint'(interval_cycles + poll_wait),
          $sformatf("an MR4 poll came %0d cycles after the fall, one interval and the bound are %0d cycles", late_most,
                    interval_cycles + poll_wait));
    check(gap_most <= longint'(interval_cycles + poll_wait),
          $sformatf("%0d cycles between MR4 polls of a rank in the miss, one interval and the bound are %0d cycles",
                    gap_most, interval_cycles + poll_wait));

    // The readout lowers the multiplier of every rank
    wait_rate_shift(0, 20000.0);
    dropped = 1;
    for (int c = 0; c < num_channels; c++)
      for (int r = 0; r < num_ranks; r++) begin
        logic [APB_DATA_W-1:0] value;
        reg_read(REG_REF_STATUS + APB_ADDR_W'(8 * c + 4 * r), value);
        if (int'($signed(value[10:8])) != 0) dropped = 0;
      end
    note($sformatf("multiplier %s after the fall", dropped ? "back at 1x on every rank" : "still raised"));
    measure("longest time between MR4 polls of a rank in a refresh miss", real'(gap_most), "cycles", "<=",
            real'(interval_cycles + poll_wait));
    measure("MR4 poll after the temperature fell in a refresh miss", real'(late_most), "cycles", "<=",
            real'(interval_cycles + poll_wait));

    // Traffic completes once every rank keeps pace again
    trickle_stop();
    traffic_end();
    clear_irq(32'h1 << IRQ_REFRESH_MISS);
    commit_set(3, timing_at_point(TIMING_DEFAULT, 3));
    if (dropped) begin
      drain(40000);
      run_switch(0, 0, 60000.0);
    end else begin
      note("traffic left queued, because the ranks never left the refresh miss");
    end
  endtask

  // Cycles from a poll of a rank in refresh miss falling due to its MRR on
  // the DFI at 40 MHz, from the specification's Poll in refresh miss: 1,024
  // ticks in the late window and the bound below, after each other item of
  // the channel has held the window once
  function int poll_miss_wait(timing_t t);
    int window;
    window = int'($ceil(1024.0 * REF_TICK_NS / 25.0));
    return (num_ranks + 1) * (window + poll_miss_bound(t)) + 5;
  endfunction

  // Cycles from a late item, or a poll in refresh miss, being late and open
  // to its command on the DFI, from the specification's Poll in refresh miss
  function int poll_miss_bound(timing_t t);
    int w;
    int c;
    int f;
    w = larger(refresh_wait_tck(t, 1), refresh_wait_tck(t, 0));
    c = ceil_div(w + 16, 4);
    f = 17 + ceil_div(int'(t.rddata), 4);
    return (num_ranks + 1) * (c + f) + DECISION_TO_DFI;
  endfunction

  // Controller update under unbroken audio

  // Record the first cycle of every controller update request of channel 0
  task watch_ctrlupd();
    logic prev;
    if (ctrlupd_watching) return;
    ctrlupd_watching = 1;
    prev = 1'b0;
    fork
      forever begin
        @(posedge tb.clk);
        if (tb.ctrlupd_req[0] && !prev) begin
          ctrlupd_rise.push_back(tb.cycle);
          ctrlupd_rise_ns.push_back(tb.now_ns);
        end
        prev = tb.ctrlupd_req[0];
      end
    join_none
  endtask

  // Longest time from one controller update request to the next, for the
  // requests after a start, and up to now after the last
  function longint unsigned longest_request_gap(real from_ns, output int requests);
    real last_ns;
    real most_ns;
    requests = 0;
    most_ns = 0.0;
    last_ns = init_done_ns;
    foreach (ctrlupd_rise_ns[i]) begin
      if (ctrlupd_rise_ns[i] > from_ns) begin
        requests++;
        if (ctrlupd_rise_ns[i] - last_ns > most_ns) most_ns = ctrlupd_rise_ns[i] - last_ns;
      end
      last_ns = ctrlupd_rise_ns[i];
    end
    if (tb.now_ns - last_ns > most_ns) most_ns = tb.now_ns - last_ns;
    return longint'($ceil(most_ns / 3.125));
  endfunction

  // A controller update falls due CTRLUPD_INTERVAL ticks after the last
  // request and is forced one interval later, so under unbroken audio the
  // requests come at most two intervals, two ticks and a PHY update grant
  // bound apart
  task test_ctrlupd_audio(bit expect_late);
    int requests;
    int idle_updates;
    longint bound;
    longint gap_bound;
    longint unsigned longest;
    real started_ns;
    timing_t t;
    t = timing_at_point(TIMING_DEFAULT, 0);
    watch_ctrlupd();
    reg_write(REG_WINDOW_RESPONSE, APB_DATA_W'(window_response));
    guard.window_response = window_response;
    guard.ctrlupd_ticks = int'(init_cfg.ctrlupd_interval);
    bound = grant_bound(t, late_per_bank(t, 0, 0), 0, 0, window_response);
    gap_bound = longint'($ceil(real'(2 * init_cfg.ctrlupd_interval + 2) * REF_TICK_NS / 3.125)) + bound;
    note($sformatf("controller updates every %0d ticks, window %0d cycles, window threshold %0d, response %0d cycles, PHY update grant bound %0d cycles, requests at most %0d cycles apart",
                   init_cfg.ctrlupd_interval, init_cfg.update_max, refresh_cfg.window_threshold, window_response, bound,
                   gap_bound));
    phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 40.0);

    // Updates on an idle channel first
    wait_ns(2.0 * real'(init_cfg.ctrlupd_interval) * REF_TICK_NS + 1000.0);
    idle_updates = ctrlupd_rise.size();
    note($sformatf("%0d controller updates on the idle channel 0", idle_updates));
    check(idle_updates > 0, "no controller update on an idle channel");

    // Unbroken audio on every bank of rank 0, best-effort traffic everywhere
    traffic_begin();
    stream_start(0, 12);
    started_ns = tb.now_ns;
    note("12 audio reads kept outstanding over every bank of channel 0 rank 0, best-effort traffic on every port");
    repeat (3 * gap_bound) @(posedge tb.clk);
    longest = longest_request_gap(started_ns, requests);
    note($sformatf("%0d controller updates on channel 0 in %0.1f us of unbroken audio, longest time from one request to the next %0d cycles, %0d refreshes passed audio as late payments",
                   requests, (tb.now_ns - started_ns) / 1000.0, longest, guard.late_passed));
    stream_stop();
    traffic_end();
    drain(40000);
    measure("longest time between controller update requests under unbroken audio", real'(longest), "cycles", "<=",
            real'(gap_bound));
    measure("worst audio read latency with controller updates under unbroken audio", real'(model.audio_worst),
            "cycles", "<=", real'(AUDIO_LATENCY_BOUND));
    check(requests > 0, "no controller update under unbroken audio");
    if (expect_late) check(guard.late_passed > 0, "no forced controller update paid refresh beside audio after it went late");
    check(longest <= gap_bound, $sformatf("%0d cycles from one controller update request to the next, bound %0d",
                                          longest, gap_bound));
    require_clean("after the controller updates");
  endtask

endclass
