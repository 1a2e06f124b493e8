// PHY window, switch hold and switch request tests beside audio

class bsl_audio_rule_tests extends bsl_hazard_tests;

  localparam logic [APB_ADDR_W-1:0] REG_WINDOW_RESPONSE = 12'h42c;

  // Window conditions of the test in force
  int              window_point;
  int              window_shift;
  int              window_response;

  // Audio reads kept outstanding over every bank of one rank of channel 0
  bit              stream_on;
  bit              stream_running;
  int              stream_depth;
  int              stream_rank;
  int              stream_reads;

  // Real-time port of the switch hold test, sampled every cycle
  bit              port_watching;
  int              hold_count;
  int              hold_cycles_now;
  int              hold_longest;
  int              run_holds_now;
  int              run_holds_most;
  longint unsigned run_start;
  longint unsigned run_longest;
  longint unsigned last_hold_end;
  int              run_stall_now;
  int              run_stall_longest;
  real             run_stall_ns;
  real             run_stall_longest_ns;
  real             hold_longest_ns;
  real             hold_start_ns;
  real             last_sample_ns;
  int              stall_now;
  int              stall_longest;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  virtual function void configure_maintenance();
    string base;
    timing_t t;
    base = base_name(test_name);
    super.configure_maintenance();
    if (!(starts_with(base, "audio_window_") || base == "sw_hold_run" || base == "sw_accept_cycle")) return;
    power_up_mode = 1;
    refresh_check_mode = 1;
    case (base)
      "audio_window_320", "audio_window_40_4x": begin
        window_point = (base == "audio_window_320") ? 0 : 3;
        window_shift = (base == "audio_window_320") ? 0 : 2;
        refresh_cfg.temp_interval = 24'd100;

        // At 40 MHz and 4x the reset tREFI leaves no grant bound, because the
        // late refreshes of the ranks take longer than the unit that falls due
        // meanwhile. Lengthen the unit until they fit in it with a quarter to spare.
        t = timing_at_point(TIMING_DEFAULT, window_point);
        while (real'(num_ranks * refresh_wait_cycles(t, 1)) * 1.25 >
               unit_cycles(int'(refresh_cfg.refi_unit), window_point, window_shift))
          refresh_cfg.refi_unit += 16'd64;

        // Keep the reset threshold where the rule allows it, so that a window
        // pays many units and its payment meets the audio
        if (largest_threshold(t, 1, window_point, window_shift) < int'(refresh_cfg.window_threshold))
          refresh_cfg.window_threshold = 7'(largest_threshold(t, 1, window_point, window_shift));
        window_response = (window_point == 0) ? 400 : 60;
      end
      "sw_hold_run": begin
        refresh_cfg.per_bank = 1'b0;
        refresh_cfg.switch_threshold = 7'd0;
        refresh_cfg.temp_interval = 24'd100;
      end
      "sw_accept_cycle": begin
        refresh_cfg.per_bank = 1'b0;
        refresh_cfg.switch_threshold = 7'd0;
        refresh_cfg.pullin_limit = 7'd0;
      end
      default: ;
    endcase
  endfunction

  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "audio_window_320":   test_window_audio();
      "audio_window_40_4x": test_window_audio();
      "sw_hold_run":        test_sw_hold_run();
      "sw_accept_cycle":    test_sw_accept_cycle();
      default: super.run_more(base, cycles, found);
    endcase
  endtask

  // Window rules of the specification

  function int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function int larger(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Close and wait terms of the refresh unit's limit lead, in tCK
  function int refresh_close_tck(timing_t t, bit per_bank);
    int close;
    close = larger(int'(t.ras), int'(t.rcd) + larger(int'(t.wr) + 8, int'(t.rtp) + 8));
    return close + (per_bank ? int'(t.rppb) : larger(int'(t.rppb), int'(t.rpab)));
  endfunction

  function int refresh_wait_tck(timing_t t, bit per_bank);
    int wait_tck;
    wait_tck = larger(refresh_close_tck(t, per_bank), larger(int'(t.cke) + int'(t.xp),
                      larger(int'(t.zqlat), larger(int'(t.mrd), int'(t.mrr)))));
    if (per_bank) return larger(wait_tck, larger(int'(t.rfcpb), int'(t.pbr2pbr))) + int'(t.faw);
    return larger(wait_tck, int'(t.rfcab));
  endfunction

  // Spacing of late refreshes, c in the grant bound
  function int refresh_wait_cycles(timing_t t, bit per_bank);
    return ceil_div(refresh_wait_tck(t, per_bank) + 16, 4);
  endfunction

  function int lead16_of(timing_t t, bit per_bank, int point);
    int path;
    path = num_ranks * (refresh_wait_tck(t, per_bank) + 16) + 32;
    return ceil_div(5 * path * (1 << point), 16) + 16;
  endfunction

  // Longest drain and longest hold of an update window, in cycles
  function int window_drain(timing_t t);
    return larger(12, larger(17 + ceil_div(int'(t.rddata), 4), 3 + ceil_div(int'(t.wrdata) + 16, 4)));
  endfunction

  function int window_hold(timing_t t);
    return window_drain(t) + int'(init_cfg.update_max) + 2;
  endfunction

  // A unit of debt in controller cycles
  function real unit_cycles(int refi_unit, int point, int shift);
    return 0.8138 * real'(refi_unit) / (2.0 ** (point + shift));
  endfunction

  function int largest_threshold(timing_t t, bit per_bank, int point, int shift);
    int hold16;
    real scaled;
    hold16 = ceil_div(5 * window_hold(t) * (1 << point), 4);
    scaled = real'(lead16_of(t, per_bank, point) + hold16) * (2.0 ** shift) / real'(refresh_cfg.refi_unit);
    return int'(refresh_cfg.postpone_limit) - 1 - int'($ceil(scaled));
  endfunction

  // Bound from a PHY update request to its grant, or -1 where none is given.
  // An all-bank payment pays eight units a refresh.
  function longint grant_bound(timing_t t, bit per_bank, int point, int shift, int response);
    int c;
    int extra;
    real u;
    longint refreshes;
    c = refresh_wait_cycles(t, per_bank);
    extra = int'(refresh_cfg.postpone_limit) + 1 - int'(refresh_cfg.window_threshold);
    if (!per_bank) extra = ceil_div(extra, 8);
    u = unit_cycles(int'(refresh_cfg.refi_unit), point, shift);
    if (!per_bank) u = 8.0 * u;
    if (real'(num_ranks * c) >= u) return -1;
    refreshes = longint'($ceil(real'(num_ranks * extra) * u / (u - real'(num_ranks * c))));
    return longint'(response) + refreshes * c + window_drain(t) + 5;
  endfunction

  // Whether a late window payment stays per-bank, because the ranks taking
  // turns still gain a unit per turn
  function bit late_per_bank(timing_t t, int point, int shift);
    return real'(num_ranks * refresh_wait_cycles(t, 1)) < unit_cycles(int'(refresh_cfg.refi_unit), point, shift);
  endfunction

  // Audio stream

  // Keep depth audio reads outstanding, one 64-byte block after another over
  // the eight banks of a rank, on one row per bank
  task stream_start(int rank, int depth);
    stream_on = 1;
    stream_rank = rank;
    stream_depth = depth;
    model.audio_check = 1;
    masters[0].max_reads = 32;
    if (stream_running) return;
    stream_running = 1;
    fork
      begin
        int bank;
        int column;
        bank = 0;
        column = 0;
        while (stream_on) begin
          while (stream_on && masters[0].reads_outstanding() < stream_depth) begin
            void'(read_block(0, dram_addr(0, stream_rank, bank, 120 + bank, 64 * column), 64, 5));
            stream_reads++;
            bank = (bank + 1) % NUM_BANKS;
            if (bank == 0) column = (column + 1) % 32;
          end
          @(posedge tb.clk);
        end
        stream_running = 0;
      end
    join_none
  endtask

  task stream_stop();
    stream_on = 0;
    while (stream_running) @(posedge tb.clk);
    port_idle(0, 20000);
  endtask

  // PHY update windows under audio on every bank of a rank

  // Wait until rank 0 of channel 0 owes more than the window threshold, or give up
  task wait_window_debt(int limit_cycles, output bit reached);
    longint unsigned stop_at;
    stop_at = tb.cycle + limit_cycles;
    while (tb.dev_refresh_debt[0][0] <= int'(refresh_cfg.window_threshold) + 1 && tb.cycle < stop_at)
      @(posedge tb.clk);
    reached = tb.dev_refresh_debt[0][0] > int'(refresh_cfg.window_threshold) + 1;
  endtask

  task test_window_audio();
    timing_t t;
    longint bound;
    longint longest;
    int granted;
    int windows;
    int depth;
    windows = 4;
    depth = 12;
    watch_windows();
    if (window_point != 0) begin
      switch_setup(0, 0, 0);
      run_switch(window_point);

      // The audio bound is checked at this point too
      model.exempt_end(tb.cycle);
      exempt_open = 0;
    end
    if (window_shift != 0) begin
      device_temperature(8'h05);
      wait_rate_shift(window_shift);
    end
    t = timing_at_point(TIMING_DEFAULT, window_point);
    reg_write(REG_WINDOW_RESPONSE, APB_DATA_W'(window_response));
    guard.window_response = window_response;
    bound = grant_bound(t, 1, window_point, window_shift, window_response);
    note($sformatf("point %0d, rate shift %0d, refi_unit %0d, postponement limit %0d, window threshold %0d, response %0d cycles",
                   window_point, window_shift, refresh_cfg.refi_unit, refresh_cfg.postpone_limit,
                   refresh_cfg.window_threshold, window_response));
    note($sformatf("late refresh spacing %0d cycles, unit %0.1f cycles, drain up to %0d cycles, grant bound %0d cycles",
                   refresh_wait_cycles(t, 1), unit_cycles(int'(refresh_cfg.refi_unit), window_point, window_shift),
                   window_drain(t), bound));
    check(bound > 0, "the specification gives no grant bound at these settings");
    if (bound <= 0) return;

    // Audio on every bank of rank 0, best-effort traffic everywhere
    phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 40.0);
    traffic_begin();
    stream_start(0, depth);
    note($sformatf("%0d audio reads kept outstanding over every bank of channel 0 rank 0, best-effort traffic on every port",
                   depth));

    longest = 0;
    granted = 0;
    for (int k = 0; k < windows; k++) begin
      bit reached;
      longint unsigned asked;
      longint unsigned waited;
      int debt;
      wait_window_debt(200000, reached);
      debt = tb.dev_refresh_debt[0][0];
      check(reached, $sformatf("window %0d: the debt of rank 0 stayed at %0d, not above the threshold %0d", k, debt,
                               refresh_cfg.window_threshold));
      asked = tb.cycle;
      phy_request_update(1, 40.0);

      // Wait well past the bound, then break the audio so that the test ends
      while (upd_ack_rises == granted && tb.cycle < asked + 4 * bound + 2000) @(posedge tb.clk);
      if (upd_ack_rises == granted) begin
        note($sformatf("window %0d: no grant within %0d cycles, audio stopped", k, tb.cycle - asked));
        stream_stop();
        while (upd_ack_rises == granted && tb.cycle < asked + 4 * bound + 400000) @(posedge tb.clk);
        stream_start(0, depth);
      end
      granted = upd_ack_rises;
      waited = upd_ack_rise - upd_req_rise;
      if (longint'(waited) > longest) longest = longint'(waited);
      note($sformatf("window %0d: requested at device debt %0d, request up at cycle %0d, granted %0d cycles later, bound %0d",
                     k, debt, upd_req_rise, waited, bound));
      check(longint'(waited) <= bound, $sformatf("window %0d granted %0d cycles after its request, bound %0d", k,
                                                 waited, bound));

      // Space the windows by more than the audio bound
      repeat (2000) @(posedge tb.clk);
    end
    stream_stop();
    traffic_end();
    drain(40000);
    note($sformatf("%0d audio stream reads, %0d PHY updates granted", stream_reads, tb.phy_phyupd_count[0]));
    measure("longest PHY update grant under audio on every bank of a rank", real'(longest), "cycles", "<=",
            real'(bound));
    measure("worst audio read latency with PHY update windows under audio on every bank", real'(model.audio_worst),
            "cycles", "<=", real'(AUDIO_LATENCY_BOUND));
    require_clean("after the windows");
  endtask

  // Runs of real-time port holds in a switch payment

  // Time the holds of the real-time port while a switch pays refresh and the
  // runs of holds with at most eight accepting cycles between them. The
  // stall of a run counts its cycles in which an audio address waited at the
  // port, and the longest wait counts one address's wait within a payment.
  task watch_port();
    if (port_watching) return;
    port_watching = 1;
    fork
      forever begin
        bit held;
        bit waiting;
        @(posedge tb.clk);
        held = tb.pay_switch && !masters[0].vif.ar_ready && !masters[0].vif.aw_ready;
        waiting = (masters[0].vif.ar_valid && !masters[0].vif.ar_ready) ||
                  (masters[0].vif.aw_valid && !masters[0].vif.aw_ready);
        stall_now = (waiting && tb.pay_switch) ? stall_now + 1 : 0;
        if (stall_now > stall_longest) stall_longest = stall_now;

        // Start a hold, and a run unless the last hold ended just before
        if (held && hold_cycles_now == 0) begin
          hold_count++;
          hold_start_ns = last_sample_ns;
          if (run_holds_now == 0 || tb.cycle > last_hold_end + 9) begin
            run_holds_now = 0;
            run_stall_now = 0;
            run_stall_ns = 0.0;
            run_start = tb.cycle;
          end
          run_holds_now++;
          if (run_holds_now > run_holds_most) run_holds_most = run_holds_now;
        end
        if (run_holds_now > 0 && tb.cycle <= last_hold_end + 9 || held) begin
          if (waiting) begin
            run_stall_now++;
            run_stall_ns += tb.now_ns - last_sample_ns;
          end
          if (run_stall_now > run_stall_longest) run_stall_longest = run_stall_now;
          if (run_stall_ns > run_stall_longest_ns) run_stall_longest_ns = run_stall_ns;
        end
        if (held) begin
          hold_cycles_now++;
          if (hold_cycles_now > hold_longest) hold_longest = hold_cycles_now;
          if (tb.now_ns - hold_start_ns > hold_longest_ns) hold_longest_ns = tb.now_ns - hold_start_ns;
        end else if (hold_cycles_now > 0) begin
          hold_cycles_now = 0;
          last_hold_end = tb.cycle;
          if (last_hold_end - run_start > run_longest) run_longest = last_hold_end - run_start;
        end
        last_sample_ns = tb.now_ns;
      end
    join_none
  endtask

  // Switches between 320 and 40 MHz in all-bank mode with the switch
  // threshold at 0 and audio on every bank of rank 0, so that each REFAB of
  // the payment waits on audio and holds the real-time port, one hold after
  // another
  task test_sw_hold_run();
    int switches;
    int hold_bound;
    switches = 4;
    hold_bound = AUDIO_LATENCY_BOUND + ceil_div(refresh_close_tck(timing, refresh_cfg.per_bank), 4) + 4;
    switch_setup(0);
    watch_port();
    audio_on();
    traffic_begin();
    stream_start(0, 4);
    note($sformatf("%0d switches with the switch threshold at 0, audio DMA and 4 audio reads outstanding over every bank of rank 0",
                   switches));
    for (int i = 0; i < switches; i++) begin
      int debt;
      wait_debt_above(16, 40000, debt);
      note($sformatf("switch %0d requested at device debt %0d", i, debt));
      run_switch((i % 2 == 0) ? 3 : 0, 1, 40000.0);
      note($sformatf("after switch %0d: %0d holds, longest %0d cycles, longest run %0d cycles with up to %0d holds, run stall up to %0d cycles, longest address wait %0d cycles",
                     i, hold_count, hold_longest, run_longest, run_holds_most, run_stall_longest, stall_longest));
    end
    stream_stop();
    traffic_end();
    audio_off();
    drain(40000);
    report_blackout();
    note($sformatf("audio DMA: %0d playback bursts, worst read latency %0d cycles, lowest playback level %0.2f us",
                   audio.play_bursts, audio.worst_latency, audio.lowest_level_us()));
    measure("real-time port holds in switch payments", real'(hold_count), "holds", ">=", 1.0);
    measure("longest real-time port hold in a switch payment", real'(hold_longest), "cycles", "<=", real'(hold_bound));
    note($sformatf("longest hold %0d cycles (%0.1f ns at its longest), longest run of holds %0d cycles, up to %0d holds in a run, audio addresses waiting in %0d cycles (%0.1f ns at the most) of a run, longest wait of one address %0d cycles",
                   hold_longest, hold_longest_ns, run_longest, run_holds_most, run_stall_longest, run_stall_longest_ns,
                   stall_longest));
    measure("audio DMA stall over a run of real-time port holds", run_stall_longest_ns / 1000.0, "us", "<=",
            audio.fifo_us);
    measure("audio DMA playback time left at its lowest", audio.lowest_level_us(), "us", ">=", 0.0);
    check(hold_count > 0, "no switch payment held the real-time port");
    check(run_holds_most >= 2, $sformatf("no run of holds, at most %0d hold in a run", run_holds_most));
    check(hold_longest <= hold_bound, $sformatf("a real-time port hold lasted %0d cycles, bound %0d", hold_longest,
                                                hold_bound));
  endtask

  // Wait until rank 0 of channel 0 owes more than a debt, or give up
  task wait_debt_above(int level, int limit_cycles, output int debt);
    longint unsigned stop_at;
    stop_at = tb.cycle + limit_cycles;
    do begin
      @(posedge tb.clk);
      debt = tb.dev_refresh_debt[0][0];
    end while (debt <= level && tb.cycle < stop_at);
  endtask

  // Switch requested in the cycle of an audio acceptance

  // Launch one audio read to rank 0 delay cycles after the switch's APB
  // write starts, or none for a negative delay. The write acts in its access cycle, which the testbench
  // sees as the cycle in which reg_write returns.
  longint unsigned accept_request;
  bsl_axi_txn      accept_read;

  task switch_beside_read(int target, int delay, int tag);
    accept_read = null;
    fork
      run_switch(target, 0, 40000.0);
      if (delay >= 0) begin
        repeat (delay) @(posedge tb.clk);
        accept_read = read_block(0, dram_addr(0, 0, tag % NUM_BANKS, 140 + tag % 4, 64 * (tag % 32)), 64, 6);
      end
    join
    accept_request = requested_cycle;
  endtask

  // Switches from 320 MHz on an idle, precharged rank that owes four to
  // eight units. With no pull-in, an idle rank in all-bank mode owes up to
  // eight units between its REFABs. A control switch with no read times the
  // payment's REFAB from the request. Each other switch aims one audio read
  // to rank 0 at a handshake a chosen number of cycles after the request:
  // in the request cycle itself, and in the last four cycles before the
  // REFAB's decision, in which the read is still on its way to the queue
  // when the REFAB could be decided. The launch is moved after each attempt
  // until the handshake lands.
  task test_sw_accept_cycle();
    int offset;
    int target;
    int tries;
    int landed[$];
    int held;
    int attempts;
    longint control_gap;
    string places;
    switch_setup(0, 0, 0);
    watch_maintenance();
    note("switches from 320 MHz with a payment owed on an idle rank 0, audio reads to rank 0 accepted from the request cycle on");
    offset = 0;
    held = 0;
    attempts = 0;
    control_gap = -1;
    for (int i = 0; i < 40; i++) begin
      longint diff;
      longint unsigned refab;
      int bank;
      int debt;
      bit control;

      // Pick the next handshake to aim at, once the control has timed the REFAB
      control = control_gap < 0 || i % 4 == 0;
      if (!control) begin
        target = (landed.size() == 0) ? 0 : int'(control_gap) - DECISION_TO_DFI - landed.size();
        if (landed.size() > 4 || target < 0) break;
      end

      wait_debt_above(3, 40000, debt);
      attempts++;
      switch_beside_read(1, control ? -1 : offset, i);
      refab = first_seen(CMD_REFAB, 0, accept_request, bank);
      if (refab != 0 && refab >= accept_request + switch_cycles) refab = 0;
      if (control) begin
        if (refab != 0) control_gap = longint'(refab - accept_request);
        note($sformatf("control %0d: device debt %0d, switch requested at %0d, %s", i, debt, accept_request,
                       (refab != 0) ? $sformatf("payment REFAB of rank 0 on the DFI %0d cycles later", control_gap) :
                       "no REFAB of rank 0 in the switch"));
      end else begin
        wait_done(accept_read, 20000);
        diff = longint'(accept_read.accept_cycle) - longint'(accept_request);
        note($sformatf("aimed %0d: device debt %0d, handshake aimed %0d cycles after the switch request, came %0d cycles after it, %s",
                       i, debt, target, diff, (refab != 0) ?
                       $sformatf("payment REFAB of rank 0 on the DFI %0d cycles after the request", refab - accept_request) :
                       "no REFAB of rank 0 in the switch"));

        // Move the launch until the handshake lands on its target
        if (diff == longint'(target) && refab != 0) begin
          landed.push_back(target);
          if (longint'(refab - accept_request) > control_gap) held++;
          tries = 0;
        end else begin
          offset += target - int'(diff);
          if (offset < 0) offset = 0;
          tries++;
          if (tries > 4) break;
        end
      end
      repeat (200) @(posedge tb.clk);
      run_switch(0, 0, 40000.0);
      repeat (200) @(posedge tb.clk);
    end
    drain(40000);
    foreach (landed[k]) places = {places, $sformatf(" %0d", landed[k])};
    note($sformatf("%0d switches, the payment REFAB %0d cycles after a request with no read, reads landed at%s cycles after the request, %0d of them pushing the REFAB later",
                   attempts, control_gap, places, held));
    measure("audio reads accepted from the cycle of a switch request to the last cycle before its REFAB's decision",
            real'(landed.size()), "reads", ">=", 5.0);
    check(landed.size() >= 1 && landed[0] == 0, "no audio read was accepted in the cycle of a switch request that paid refresh on its rank");
    check(landed.size() >= 5, $sformatf("only %0d of the five aimed handshakes landed", landed.size()));
    check(held >= 1, "no aimed read pushed the payment's REFAB later");
  endtask

endclass
