// Refresh rule tests

class bsl_refresh_rule_tests extends bsl_corner_tests;

  localparam int IRQ_REFRESH_MISS = 10;

  // Highest device debt of any rank when the clock is first held for a switch,
  // and the most that any rank stood above its own payment target then
  int              stretch_debt_most;
  int              stretch_over_most;
  int              stretch_over_debt;
  int              stretch_over_target;
  bit              stretch_watching;

  // Refresh commands on the DFI outside switch windows
  int              quiet_refpb;
  int              quiet_refab;
  bit              mode_watching;

  // Writes aimed at the refresh targets
  bit              aiming;
  int              aimed_writes;
  int              aim_bank[MAX_RANKS];
  longint unsigned aim_cycle[MAX_RANKS];

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  // Grace of the device model: one reference tick and four cycles of the slowest point used
  function real crossing_grace(int point);
    return REF_TICK_NS + 4.0 * 3.125 * real'(1 << point);
  endfunction

  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    case (base)
      "maint_temp_drift_load_40", "maint_temp_drift_load_320",
      "maint_temp_drift_pd_40", "maint_temp_drift_pd_320": begin
        refresh_cfg.temp_interval = 24'd50;
        refresh_cfg.escalate_wait = 16'd8;
        refresh_grace_ns = crossing_grace(ends_with(base, "_40") ? 3 : 0);
        if (starts_with(base, "maint_temp_drift_pd")) begin
          power_cfg.pd_enable = 1'b1;
          power_cfg.pd_idle = 12'd16;
        end
      end
      "maint_switch_poll_rise": begin
        refresh_cfg.temp_interval = 24'd50;
        refresh_cfg.escalate_wait = 16'd8;
        refresh_grace_ns = crossing_grace(3);
      end
      "maint_pbr_largest_4x": begin
        refresh_cfg.temp_interval = 24'd50;
        refresh_cfg.escalate_wait = 16'd8;
        init_cfg.update_max = 8'd40;
        refresh_grace_ns = crossing_grace(3);
      end
      "maint_rfcab_miss": begin
        refresh_cfg.temp_interval = 24'd50;
        refresh_grace_ns = crossing_grace(3);
      end
      "maint_switch_debt_40": begin
        refresh_cfg.postpone_limit = 7'd64;
        refresh_cfg.switch_threshold = 7'd40;
        refresh_grace_ns = crossing_grace(3);
      end
      "maint_pb_nominal_4x_40", "maint_pb_nominal_4x_320": begin
        refresh_cfg.temp_interval = 24'd50;
        refresh_cfg.escalate_wait = 16'd8;
        refresh_grace_ns = crossing_grace(ends_with(base, "_40") ? 3 : 0);
      end
      "maint_aimed_pair_least", "maint_aimed_pair_most": begin
        refresh_cfg.temp_interval = 24'd50;
        refresh_cfg.escalate_wait = 16'd8;
        refresh_grace_ns = crossing_grace(3);
      end
      default: ;
    endcase
  endfunction

  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "maint_temp_drift_load_40":  test_temp_pairs(3, 1);
      "maint_temp_drift_load_320": test_temp_pairs(0, 1);
      "maint_temp_drift_pd_40":    test_temp_pairs(3, 0);
      "maint_temp_drift_pd_320":   test_temp_pairs(0, 0);
      "maint_switch_poll_rise":    test_switch_poll_rise();
      "maint_pbr_largest_4x":      test_pbr_largest_4x();
      "maint_rfcab_miss":          test_rfcab_miss();
      "maint_switch_debt_40":      test_switch_debt_40();
      "maint_pb_nominal_4x_40":    test_pb_nominal_4x(3);
      "maint_pb_nominal_4x_320":   test_pb_nominal_4x(0);
      "maint_aimed_pair_least":    test_aimed_pair(0);
      "maint_aimed_pair_most":     test_aimed_pair(1);
      default: begin
        super.run_more(base, cycles, found);
        return;
      end
    endcase
    if (point_now != 0) run_switch(0, 0, 60000.0);
  endtask

  // Shared pieces

  // Take an MR4 code and wait until every rank shows its shift
  task take_temperature(logic [7:0] code, int shift);
    device_temperature(code);
    wait_rate_shift(shift);
  endtask

  // Go to a point with the nominal sets and short MRW tables
  task go_to_point(int point);
    switch_setup(0, 2, 2);
    if (point != 0) run_switch(point, 0, 60000.0);
  endtask

  // Payment target of a switch for a rank whose refresh unit is the given
  // length. At 4x the target is raised to 19 units inside the postponement
  // limit where the switch threshold is lower. A unit is tREFI / 32 at 4x
  // and tREFI / 16 at 2x, so tREFI / 24 tells the two apart.
  function int switch_target(real unit_ns);
    int target;
    target = int'(refresh_cfg.switch_threshold);
    if (unit_ns < programmed_trefi_ns() / 24.0 && int'(refresh_cfg.postpone_limit) - 19 > target)
      target = int'(refresh_cfg.postpone_limit) - 19;
    return target;
  endfunction

  // Clear the samples of the clock hold before a switch
  function void clear_stretch_debt();
    stretch_debt_most = -128;
    stretch_over_most = -128;
    stretch_over_debt = 0;
    stretch_over_target = 0;
  endfunction

  // Sample the device debt of every rank when the clock is first held high
  task watch_stretch_debt();
    if (stretch_watching) return;
    stretch_watching = 1;
    clear_stretch_debt();
    fork
      forever begin
        @(posedge tb.clkgen_stretching);
        for (int c = 0; c < num_channels; c++)
          for (int r = 0; r < num_ranks; r++) begin
            int debt;
            int target;
            debt = tb.dev_refresh_debt[c][r];
            target = switch_target(tb.dev_refresh_unit_ns[c][r]);
            if (debt > stretch_debt_most) stretch_debt_most = debt;
            if (debt - target > stretch_over_most) begin
              stretch_over_most = debt - target;
              stretch_over_debt = debt;
              stretch_over_target = target;
            end
          end
      end
    join_none
  endtask

  // Count REFPB and REFAB on the DFI while no switch runs
  task watch_refresh_mode();
    if (mode_watching) return;
    mode_watching = 1;
    quiet_refpb = 0;
    quiet_refab = 0;
    fork
      forever begin
        @(posedge tb.clk);
        if (switch_running || tb.pay_switch) continue;
        for (int c = 0; c < num_channels; c++) begin
          for (int phase = 0; phase < NUM_PHASES; phase++) begin
            if (tb.cmd[c][phase].cmd == CMD_REFPB) quiet_refpb++;
            if (tb.cmd[c][phase].cmd == CMD_REFAB) quiet_refab++;
          end
        end
      end
    join_none
  endtask

  // Wait until the controller shows a debt of at least a level on channel 0 rank 0
  task wait_debt_at(int level, real limit_ns);
    int debt;
    real stop_at;
    stop_at = tb.now_ns + limit_ns;
    do begin
      wait_ns(200.0);
      read_debt(0, 0, debt);
    end while (debt < level && tb.now_ns < stop_at);
    note($sformatf("debt of channel 0 rank 0 is %0d, waited for %0d", debt, level));
  endtask

  function void report_debt(string what);
    note($sformatf("%s: device debt from %0d to %0d against the limits -%0d and +%0d, %0d refresh violations",
                   what, debt_low, debt_high, refresh_cfg.pullin_limit, refresh_cfg.postpone_limit,
                   tb.dev_refresh_violations[0] + tb.dev_refresh_violations[num_channels - 1]));
  endfunction

  // A set of the nominal values at a point with changed refresh spacings
  function timing_t refresh_set(int point, int pbr2pbr, int rfcpb, int rfcab);
    timing_t t;
    t = timing_at_point(TIMING_DEFAULT, point);
    if (pbr2pbr > 0) t.pbr2pbr = T_PBR2PBR_W'(pbr2pbr);
    if (rfcpb > 0) t.rfcpb = T_RFCPB_W'(rfcpb);
    if (rfcab > 0) t.rfcab = T_RFCAB_W'(rfcab);
    return t;
  endfunction

  // Tests

  // Pairs of changes between 4x and 0.25x at one point, either under
  // saturating traffic or with idle ranks in power-down, where each rank pulls
  // in to the floor at 0.25x before the rise is read
  task test_temp_pairs(int point, bit loaded);
    int pairs;
    pairs = 12;
    go_to_point(point);
    watch_debt();
    note($sformatf("%0d pairs of 4x and 0.25x at point %0d %s, MR4 polled every %0d ticks, device grace %0.1f ns",
                   pairs, point, loaded ? "under saturating traffic" : "with idle ranks in power-down",
                   refresh_cfg.temp_interval, refresh_grace_ns));
    if (loaded) traffic_begin(6);
    // Under traffic stay at 0.25x until the debt has climbed back to the
    // limit, so that a fall counted late would show there
    for (int i = 0; i < pairs; i++) begin
      take_temperature(8'h05, 2);
      wait_ns(3000.0);
      take_temperature(8'h01, -2);
      wait_ns(loaded ? 16000.0 : 8000.0);
      report_debt($sformatf("pair %0d", i + 1));
    end
    if (loaded) traffic_end();
    drain(40000);
    take_temperature(8'h03, 0);
    require_clean("after the pairs of changes");
    measure("highest device debt over the pairs", real'(debt_high), "units", "<=",
            real'(refresh_cfg.postpone_limit));
    measure("lowest device debt over the pairs", real'(debt_low), "units", ">=",
            -real'(refresh_cfg.pullin_limit));
  endtask

  // Switches requested a few cycles after an MR4 poll went out on channel 0,
  // with a code for 4x waiting, so that the readout lands in the payment or
  // the drain
  task test_switch_poll_rise();
    int rounds;
    int targets[4] = '{3, 0, 1, 0};
    int mrr_before;
    longint unsigned mrr_cycle;
    longint unsigned stop_cycle;
    int late_polls;
    int raised;
    rounds = 8;
    go_to_point(0);
    watch_commands();
    watch_debt();
    watch_stretch_debt();
    note($sformatf("%0d switches requested while an MR4 poll that reads 4x is in flight, threshold %0d, limit %0d",
                   rounds, refresh_cfg.switch_threshold, refresh_cfg.postpone_limit));
    traffic_begin(6);
    late_polls = 0;
    raised = 0;
    for (int i = 0; i < rounds; i++) begin
      int target;
      int polls;
      int stretch_before;
      logic [APB_DATA_W-1:0] value;
      target = targets[i % 4];
      if (target == point_now) target = (point_now == 0) ? 2 : 0;
      take_temperature(8'h03, 0);
      wait_debt_at(int'(refresh_cfg.switch_threshold), 40000.0);
      device_temperature(8'h05);

      // Request the switch as soon as the next poll of rank 0 is on the DFI
      mrr_before = seen_mrr[0][0].size();
      stop_cycle = tb.cycle + 100000;
      while (seen_mrr[0][0].size() == mrr_before && tb.cycle < stop_cycle) @(posedge tb.clk);
      check(seen_mrr[0][0].size() > mrr_before, "no MR4 poll of channel 0 rank 0 went out");
      mrr_cycle = tb.cycle;
      clear_stretch_debt();
      run_switch(target, 1, 60000.0);
      note($sformatf({"switch %0d requested %0d cycles after the poll, device debt at the clock hold %0d, ",
                      "%0d against a payment target of %0d"}, i + 1, requested_cycle - mrr_cycle, stretch_debt_most,
                     stretch_over_debt, stretch_over_target));

      // No poll from the request to the last MRW of the switch. A poll decided
      // in the request cycle, which can follow the write's access phase by
      // one cycle, reaches the DFI up to DECISION_TO_DFI cycles later.
      polls = 0;
      for (int c = 0; c < num_channels; c++)
        for (int r = 0; r < num_ranks; r++)
          for (int k = 0; k < seen_mrr[c][r].size(); k++)
            if (seen_mrr[c][r][k] > requested_cycle + 1 + DECISION_TO_DFI && mrw_cycle[0].size() > 0 &&
                seen_mrr[c][r][k] <= mrw_cycle[0][mrw_cycle[0].size() - 1]) begin
              polls++;
              note($sformatf("MR4 poll of channel %0d rank %0d on the DFI %0d cycles after the request", c, r,
                             seen_mrr[c][r][k] - requested_cycle));
            end
      late_polls += polls;
      check(polls == 0, $sformatf("%0d MR4 polls went out during switch %0d", polls, i + 1));
      // The readout raises rank 0 to 4x, where the payment stops at the
      // higher 4x target. One unit more covers the growth up to the
      // self-refresh entry and the crossing's grace.
      check(stretch_over_most <= 1,
            $sformatf("device debt %0d at the clock hold of switch %0d, payment target %0d, threshold %0d",
                      stretch_over_debt, i + 1, stretch_over_target, refresh_cfg.switch_threshold));
      reg_read(REG_REF_STATUS, value);
      if (int'($signed(value[10:8])) == 2) raised++;
      check(int'($signed(value[10:8])) == 2, $sformatf("rank 0 shows shift %0d after the readout in switch %0d",
                                                      int'($signed(value[10:8])), i + 1));
    end
    traffic_end();
    drain(40000);
    take_temperature(8'h03, 0);
    require_clean("after the switches with a poll in flight");
    report_debt("switches with a poll in flight");
    measure("MR4 polls during the switches", real'(late_polls), "polls", "<=", 0.0);
    measure("readouts that raised rank 0 to 4x during a switch", real'(raised), "switches", ">=", real'(rounds));
  endtask

  // pbr2pbr and tRFCpb at their largest at 40 MHz and 4x, with traffic,
  // switches to 320 MHz and back and PHY update windows. Per-bank refresh
  // cannot keep pace, so the unit must pay with all-bank refresh.
  task test_pbr_largest_4x();
    int switches;
    switches = 6;
    switch_setup(0, 2, 2);
    commit_set(3, refresh_set(3, (1 << T_PBR2PBR_W) - 1, (1 << T_RFCPB_W) - 1, 0));
    phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 100.0);
    watch_commands();
    watch_debt();
    watch_refresh_mode();
    run_switch(3, 0, 60000.0);
    take_temperature(8'h05, 2);
    note($sformatf("pbr2pbr %0d and rfcpb %0d tCK at 40 MHz and 4x, a unit is %0.1f ns, %0d switches and PHY updates",
                   live_set[3].pbr2pbr, live_set[3].rfcpb, tb.dev_refresh_unit_ns[0][0], switches));
    traffic_begin(4);
    for (int i = 0; i < switches; i++) begin
      wait_ns(8000.0);
      phy_request_update('1, 100.0);
      wait_ns(4000.0);
      run_switch(0, 0, 60000.0);
      wait_ns(3000.0);
      run_switch(3, 0, 60000.0);
      report_debt($sformatf("round %0d, %0d REFAB and %0d REFPB outside switches", i + 1, quiet_refab, quiet_refpb));
    end
    traffic_end();
    drain(40000);
    for (int c = 0; c < num_channels; c++)
      check(tb.phy_phyupd_count[c] >= switches, $sformatf("channel %0d granted %0d PHY updates of %0d", c,
                                                           tb.phy_phyupd_count[c], switches));
    check(quiet_refab > 0, "no REFAB outside the switches at 40 MHz and 4x with the largest per-bank spacings");
    take_temperature(8'h03, 0);
    require_clean("with the largest per-bank spacings at 40 MHz and 4x");
    measure("highest device debt with the largest per-bank spacings", real'(debt_high), "units", "<=",
            real'(refresh_cfg.postpone_limit));
  endtask

  // tRFCab at eight units at 40 MHz and 4x, so no mode keeps pace: the
  // refresh-miss error is raised and traffic keeps completing. The device
  // model's accounting is off, because the DRAM cannot be refreshed in time.
  task test_rfcab_miss();
    int units_tck;
    bit seen_bit;
    logic [APB_DATA_W-1:0] status;
    timing_t t;
    go_to_point(3);
    take_temperature(8'h05, 2);
    units_tck = int'($ceil(programmed_trefi_ns() / 4.0 / 6.25));
    device_refresh_start(0);
    t = refresh_set(3, 0, 0, units_tck);
    commit_set(3, t);
    reg_write(REG_IRQ_ENABLE, irq_enable | (32'h1 << IRQ_REFRESH_MISS));

    // Clear the status before the set takes effect, because the error is raised once
    clear_irq('1);
    run_switch(0, 0, 60000.0);
    run_switch(3, 0, 60000.0);
    note($sformatf("rfcab %0d tCK at 40 MHz and 4x, eight units are %0.1f ns", units_tck,
                   programmed_trefi_ns() / 4.0));
    traffic_begin(4);
    wait_irq_bit(IRQ_REFRESH_MISS, 40000.0, seen_bit, status);
    note($sformatf("IRQ_STATUS 0x%08h, interrupt output %0b", status, tb.irq));
    check(seen_bit, "no refresh-miss interrupt within 40 us");
    check(!seen_bit || tb.irq === 1'b1, "interrupt output low with the refresh-miss status set and enabled");
    if (seen_bit) begin
      logic [7:0] info;
      logic [1:0] port;
      read_error_info(IRQ_REFRESH_MISS, info, port);
      note($sformatf("refresh-miss error of rank %0d at shift %0d", port, int'($signed(info))));
      check(int'($signed(info)) == 2, $sformatf("refresh-miss error gives shift %0d, expected 2", int'($signed(info))));
    end
    wait_ns(20000.0);
    traffic_end();
    drain(40000);
    measure("refresh-miss interrupt seen", real'(seen_bit), "", ">=", 1.0);
    // Read the fall while the set still misses, so that the poll of every rank
    // must reach the DFI between its refreshes
    clear_irq(32'h1 << IRQ_REFRESH_MISS);
    commit_set(3, timing_at_point(TIMING_DEFAULT, 3));
    take_temperature(8'h03, 0);
  endtask

  // Switches out of 40 MHz with the debt at the postponement limit, the
  // smallest switch threshold and the audio DMA running
  task test_switch_debt_40();
    int rounds;
    int debt;
    int highest;
    real stop_at;
    real longest_us;
    rounds = 4;
    switch_setup(0, 8, 2);
    watch_debt();
    watch_stretch_debt();
    audio_on();
    traffic_begin(6);
    longest_us = 0.0;
    note($sformatf("%0d switches from 40 MHz with the debt at the limit %0d, threshold %0d, audio DMA on",
                   rounds, refresh_cfg.postpone_limit, refresh_cfg.switch_threshold));
    for (int i = 0; i < rounds; i++) begin
      real started;
      run_switch(3, 0, 60000.0);
      highest = -128;
      stop_at = tb.now_ns + 200000.0;
      do begin
        wait_ns(200.0);
        read_debt(0, 0, debt);
        if (debt > highest) highest = debt;
      end while (debt < int'(refresh_cfg.postpone_limit) - 2 && tb.now_ns < stop_at);
      check(debt >= int'(refresh_cfg.postpone_limit) - 2,
            $sformatf("the debt reached at most %0d in 200 us", highest));
      started = tb.now_ns;
      run_switch(0, 1, 60000.0);
      if ((tb.now_ns - started) / 1000.0 > longest_us) longest_us = (tb.now_ns - started) / 1000.0;
      note($sformatf("switch %0d from debt %0d took %0.3f us, %0d playback underruns so far", i + 1, debt,
                     (tb.now_ns - started) / 1000.0, audio.underruns));
      check(tb.now_ns - started <= 10000.0, $sformatf("switch %0d took %0.3f us from the request to the release",
                                                    i + 1, (tb.now_ns - started) / 1000.0));
    end
    traffic_end();
    audio_off();
    drain(40000);
    report_debt("switches with the debt at the limit");
    report_blackout(0);
    measure("longest switch from request to release seen by firmware", longest_us, "us", "<=", 10.0);
    measure("playback underruns", real'(audio.underruns), "", "<=", 0.0);
  endtask

  // Nominal 8 Gb values at 4x stay per-bank
  task test_pb_nominal_4x(int point);
    go_to_point(point);
    watch_debt();
    take_temperature(8'h05, 2);
    watch_refresh_mode();
    note($sformatf("nominal values at point %0d and 4x, pbr2pbr %0d and rfcpb %0d tCK, a unit is %0.1f ns",
                   point, live_set[point].pbr2pbr, live_set[point].rfcpb, tb.dev_refresh_unit_ns[0][0]));
    traffic_begin(4);
    wait_ns(40000.0);
    traffic_end();
    drain(40000);
    note($sformatf("%0d REFPB and %0d REFAB on the DFI at 4x", quiet_refpb, quiet_refab));
    check(quiet_refpb > 0, "no REFPB at 4x");
    check(quiet_refab == 0, $sformatf("%0d REFAB at 4x with the nominal values", quiet_refab));
    take_temperature(8'h03, 0);
    require_clean("at 4x with the nominal values");
    measure("REFAB at 4x with the nominal values", real'(quiet_refab), "commands", "<=", 0.0);
  endtask

  // Writes to other rows aimed at the next refresh target of each rank of
  // channel 0, at 40 MHz and 4x, so that the second rank's target takes
  // writes while it waits behind the other rank's refresh
  task test_aimed_pair(bit largest);
    int period;
    switch_setup(0, 2, 2);
    commit_set(3, refresh_set(3, largest ? (1 << T_PBR2PBR_W) - 1 : T_MIN, 0, 0));
    watch_commands();
    watch_debt();
    run_switch(3, 0, 60000.0);
    take_temperature(8'h05, 2);
    note($sformatf("pbr2pbr %0d tCK at 40 MHz and 4x, a unit is %0.1f ns, writes aimed at every refresh target",
                   live_set[3].pbr2pbr, tb.dev_refresh_unit_ns[0][0]));
    for (int p = 1; p < num_ports; p++) masters[p].max_writes = 8;
    aimed_writes = 0;
    for (int r = 0; r < MAX_RANKS; r++) aim_bank[r] = -1;
    aiming = 1;
    fork
      while (aiming) begin
        @(posedge tb.clk);
        for (int r = 0; r < num_ranks; r++) begin
          int bank;
          int port;

          // Aim at the refresh candidate, or else the next bank owed in the round
          bank = -1;
          if (tb.refresh_cand[r].valid && tb.refresh_cand[r].cmd == CMD_REFPB) bank = int'(tb.refresh_cand[r].bank);
          for (int b = 0; b < NUM_BANKS && bank < 0; b++) if (!tb.refresh_round[r][b]) bank = b;
          if (bank < 0) continue;
          if (bank == aim_bank[r] && tb.cycle < aim_cycle[r] + 8) continue;
          port = 1 + ((aimed_writes + r) % (num_ports - 1));
          if (masters[port].aw_q.size() >= 4) continue;
          void'(write_block(port, dram_addr(0, r, bank, 600 + $urandom_range(63, 0), 64 * $urandom_range(31, 0)),
                            64, 4));
          aim_bank[r] = bank;
          aim_cycle[r] = tb.cycle;
          aimed_writes++;
        end
      end
    join_none
    for (period = 0; period < 6; period++) begin
      wait_ns(10000.0);
      report_debt($sformatf("%0d us, %0d aimed writes", 10 * (period + 1), aimed_writes));
    end
    aiming = 0;
    drain(40000);
    take_temperature(8'h03, 0);
    require_clean("with writes aimed at the targets of both ranks");
    measure("highest device debt with writes aimed at both ranks' targets", real'(debt_high), "units", "<=",
            real'(refresh_cfg.postpone_limit));
  endtask

endclass
