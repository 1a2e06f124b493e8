// Refresh limit, audio hazard, fatal error, PHY window and power tests

class bsl_hazard_tests extends bsl_switch_tests;

  typedef struct {
    longint unsigned cycle;
    cmd_e            cmd;
    int              channel;
    logic [MAX_RANKS-1:0] cs;
    int              bank;
  } maint_seen_t;

  // Maintenance and power commands on the DFI, kept by a forked watcher
  maint_seen_t     maint_log[$];
  bit              maint_watching;

  // PHY window handshakes of channel 0 and its last write data phase
  longint unsigned upd_req_rise;
  longint unsigned upd_ack_rise;
  longint unsigned upd_ack_fall;
  longint unsigned mstr_ack_rise;
  longint unsigned mstr_ack_fall;
  longint unsigned last_wrdata;
  longint unsigned last_traffic_dfi;
  int              upd_ack_rises;
  int              mstr_ack_rises;
  bit              window_watching;

  // Interrupt rise after arming, for the fatal error tests
  bit              irq_armed;
  longint unsigned irq_rise;

  // Ranks of channel 0 in power-down, from the DFI
  logic [MAX_RANKS-1:0] rank_down;
  int              pde_while_busy;
  longint unsigned rank0_last_traffic;

  // Cycles with both ranks of channel 0 inside the lead together
  int              same_cycle_lead;
  bit              lead_watching;

  // Fatal error traffic
  bit              fatal_offering;
  bsl_axi_txn      fatal_txns[$];

  // Audio read of a sweep attempt and the cycle its request was seen, set by a forked process
  bsl_axi_txn      sweep_read;
  longint unsigned sweep_launch;

  // Highest device debt seen by the drift watcher
  int              drift_debt_most;
  bit              drift_watching;

  // Aimed-write switch of test_limit_aimed, a member because its forks read
  // it. The coverage simulator hands a forked process its own copy of a task
  // variable that the process only reads, so a local flag never stops it.
  bit              limit_aiming;

  // Bursts of traffic on rank 1 that leave it idle in between, for the
  // pull-in sweep with power-down off
  bit              rank1_cycling;
  bit              rank1_cycler_running;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    case (base)
      "maint_limit_ranks_pb", "maint_limit_ranks_ab", "maint_limit_aimed": begin
        refresh_cfg.per_bank = base != "maint_limit_ranks_ab";
        refresh_cfg.temp_interval = 24'd50;
        refresh_grace_ns = 0.0;
      end
      "maint_temp_drift", "maint_temp_drift_falls": begin
        refresh_cfg.temp_interval = 24'd50;
        refresh_cfg.escalate_wait = 16'd8;
        refresh_grace_ns = 0.0;
      end
      "maint_audio_pay_switch", "maint_audio_pay_window": begin
        refresh_cfg.per_bank = 1'b0;
        refresh_cfg.pullin_limit = 7'd8;
        refresh_cfg.switch_threshold = 7'd4;
        refresh_cfg.window_threshold = 7'd4;
      end
      "maint_audio_mrr": begin
        refresh_cfg.temp_interval = 24'd100;
        refresh_cfg.escalate_wait = 16'd8;
      end
      "maint_audio_zq": begin
        refresh_cfg.zq_interval = 28'd150;
        refresh_cfg.escalate_wait = 16'd8;
      end
      // Escalate after 2 ticks. A sleeping rank is woken at the limit class
      // and pays down to a debt of 0, and its pull-in then waits asleep
      // only until the next unit falls due and turns it into a postponed
      // refresh, at most 12 ticks later.
      "maint_audio_pullin": begin
        refresh_cfg.escalate_wait = 16'd2;
        power_cfg.pd_enable = 1'b1;
        power_cfg.pd_idle = 12'd16;
      end
      // Escalate after one tick, shorter than pbr2pbr, so that each pull-in
      // of an awake idle rank that follows the last one by less than pbr2pbr
      // escalates while it waits for the spacing
      "maint_audio_pullin_awake": refresh_cfg.escalate_wait = 16'd1;
      "maint_refresh_off_power", "maint_refresh_off_switch": begin
        refresh_cfg.enable = 1'b0;
        power_cfg.pd_enable = 1'b1;
        power_cfg.pd_idle = 12'd16;
        power_cfg.sr_enable = 1'b1;
        power_cfg.sr_idle = 20'd24;
      end
      "maint_phy_stuck_master": begin
        init_cfg.master_defer = 16'd16;
        init_cfg.master_max = 16'd40;
      end
      "maint_window_drain": refresh_cfg.window_threshold = 7'd127;
      "maint_pd_rank": begin
        power_cfg.pd_enable = 1'b1;
        power_cfg.pd_idle = 12'd16;
      end
      default: ;
    endcase
  endfunction

  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "maint_limit_ranks_pb":       test_limit_ranks();
      "maint_limit_ranks_ab":       test_limit_ranks();
      "maint_limit_aimed":          test_limit_aimed();
      "maint_temp_drift":           test_temp_drift();
      "maint_temp_drift_falls":     test_temp_drift_falls();
      "maint_audio_pay_switch":     audio_sweep("pay_switch");
      "maint_audio_pay_window":     audio_sweep("pay_window");
      "maint_audio_mrr":            audio_sweep("mrr");
      "maint_audio_zq":             audio_sweep("zq");
      "maint_audio_pullin":         audio_sweep("pullin");
      "maint_audio_pullin_awake":   audio_sweep("pullin_awake");
      "maint_refresh_off_power":    test_refresh_off_power();
      "maint_refresh_off_switch":   test_refresh_off_switch();
      "maint_fatal_init_timeout":   test_fatal("init_timeout");
      "maint_fatal_train_fail":     test_fatal("train_fail");
      "maint_fatal_switch_timeout": test_fatal("switch_timeout");
      "maint_phy_stuck_update":     test_phy_stuck(0);
      "maint_phy_stuck_master":     test_phy_stuck(1);
      "maint_window_drain":         test_window_drain();
      "maint_pd_rank":              test_pd_rank();
      default: super.run_more(base, cycles, found);
    endcase
  endtask

  // Watchers

  task watch_maintenance();
    if (maint_watching) return;
    maint_watching = 1;
    rank_down = '0;
    fork
      forever begin
        @(posedge tb.clk);
        for (int c = 0; c < num_channels; c++) begin
          for (int phase = 0; phase < NUM_PHASES; phase++) begin
            dfi_cmd_t cmd;
            maint_seen_t entry;
            cmd = tb.cmd[c][phase];
            if (c == 0 && cmd.cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MWR, CMD_PRE}) begin
              last_traffic_dfi = tb.cycle;
              if (cmd.cs[0]) rank0_last_traffic = tb.cycle;
            end
            if (!(cmd.cmd inside {CMD_REFPB, CMD_REFAB, CMD_MRR, CMD_ZQSTART, CMD_ZQLATCH, CMD_SRE,
                                  CMD_SRX, CMD_PDE, CMD_PDX, CMD_PREA})) continue;
            entry.cycle = tb.cycle;
            entry.cmd = cmd.cmd;
            entry.channel = c;
            entry.cs = cmd.cs;
            entry.bank = int'(cmd.bank);
            maint_log.push_back(entry);
            if (c == 0 && cmd.cmd == CMD_PDE) begin
              rank_down |= cmd.cs;
              if (cmd.cs[1] && tb.cycle < rank0_last_traffic + 20) pde_while_busy++;
            end
            if (c == 0 && cmd.cmd == CMD_PDX) rank_down &= ~cmd.cs;
          end
        end
      end
    join_none
  endtask

  // First entry of the log at or after a cycle. Search by halves, because
  // the waits call this every cycle and the log grows to thousands of
  // entries over a long test.
  function int first_index(longint unsigned from);
    int low;
    int high;
    low = 0;
    high = maint_log.size();
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (maint_log[middle].cycle < from) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // First command of a kind on channel 0 and a rank at or after a cycle, or 0
  function longint unsigned first_seen(cmd_e kind, int rank, longint unsigned from, output int bank);
    bank = -1;
    for (int i = first_index(from); i < maint_log.size(); i++) begin
      if (maint_log[i].cmd == kind && maint_log[i].channel == 0 && maint_log[i].cs[rank]) begin
        bank = maint_log[i].bank;
        return maint_log[i].cycle;
      end
    end
    return 0;
  endfunction

  task watch_windows();
    logic prev_upd_req;
    logic prev_upd_ack;
    logic prev_mstr_ack;
    longint unsigned prev_wr;
    if (window_watching) return;
    window_watching = 1;
    fork
      forever begin
        @(posedge tb.clk);
        if (tb.phyupd_req[0] && !prev_upd_req) upd_req_rise = tb.cycle;
        if (tb.phyupd_ack[0] && !prev_upd_ack) begin
          upd_ack_rise = tb.cycle;
          upd_ack_rises++;
        end
        if (!tb.phyupd_ack[0] && prev_upd_ack) upd_ack_fall = tb.cycle;
        if (tb.phymstr_ack[0] && !prev_mstr_ack) begin
          mstr_ack_rise = tb.cycle;
          mstr_ack_rises++;
        end
        if (!tb.phymstr_ack[0] && prev_mstr_ack) mstr_ack_fall = tb.cycle;
        if (tb.wr_phases[0] != prev_wr) last_wrdata = tb.cycle - 1;
        prev_wr = tb.wr_phases[0];
        prev_upd_req = tb.phyupd_req[0];
        prev_upd_ack = tb.phyupd_ack[0];
        prev_mstr_ack = tb.phymstr_ack[0];
      end
    join_none
  endtask

  // Saturating 64-byte traffic from the best-effort ports to channel 0, on
  // one rank or both, reads and writes or writes alone
  task channel_traffic(int rank, bit writes_only);
    traffic_enabled = 1;
    if (traffic_running) return;
    traffic_running = 1;
    for (int p = 1; p < num_ports; p++) begin
      masters[p].max_reads = 8;
      masters[p].max_writes = 8;
    end
    fork
      begin
        while (traffic_enabled) begin
          for (int p = 1; p < num_ports; p++) begin
            if (masters[p].ar_q.size() + masters[p].aw_q.size() < 4) begin
              logic [AXI_ADDR_W-1:0] a;
              int r;
              r = (rank < 0) ? $urandom_range(num_ranks - 1, 0) : rank;
              a = dram_addr(0, r, $urandom_range(7, 0), 300 + $urandom_range(63, 0), 64 * $urandom_range(31, 0));
              if (writes_only || $urandom_range(2, 0) == 0) void'(write_block(p, a, 64, $urandom_range(3, 0)));
              else void'(read_block(p, a, 64, $urandom_range(3, 0)));
            end
          end
          @(posedge tb.clk);
        end
        traffic_running = 0;
      end
    join_none
  endtask

  // Refresh limit of both ranks at 40 MHz and 4x

  // Count the cycles in which both ranks of channel 0 are inside the lead
  // with the same time left, to a tenth of a cycle at 40 MHz
  task watch_lead();
    if (lead_watching) return;
    lead_watching = 1;
    fork
      forever begin
        real left0;
        real left1;
        @(posedge tb.clk);
        left0 = tb.dev_refresh_left_ns[0][0];
        left1 = tb.dev_refresh_left_ns[0][num_ranks - 1];
        if (num_ranks > 1 && left0 < guard.lead && left1 < guard.lead && left0 - left1 < 2.5 && left1 - left0 < 2.5)
          same_cycle_lead++;
      end
    join_none
  endtask

  task test_limit_ranks();
    int debt_most;
    switch_setup(0, 0, 0);
    run_switch(3);
    note($sformatf("%s refresh at 40 MHz, limits +%0d -%0d, lead %0.1f ns",
                   refresh_cfg.per_bank ? "per-bank" : "all-bank", refresh_cfg.postpone_limit,
                   refresh_cfg.pullin_limit, guard.lead));

    // Take both ranks to 4x, then restart the debt of every rank at once
    device_temperature(8'h05);
    wait_ns(6000.0);
    refresh_cfg.enable = 1'b0;
    program_refresh();

    // Start the device's accounting with the write that turns refresh on.
    // A device that started later would be behind the unit and show a
    // refresh at the limit class as an early one to the audio guard.
    refresh_cfg.enable = 1'b1;
    fork
      program_refresh();
      device_refresh_start();
    join
    wait_ns(6000.0);
    note("both ranks restarted at 4x, saturating traffic with the audio DMA");
    watch_lead();
    audio_on();
    traffic_begin(6);
    debt_most = -128;
    for (int k = 0; k < 600; k++) begin
      wait_ns(100.0);
      for (int c = 0; c < num_channels; c++)
        for (int r = 0; r < num_ranks; r++)
          if (tb.dev_refresh_debt[c][r] > debt_most) debt_most = tb.dev_refresh_debt[c][r];
      if (k % 100 == 99) begin
        logic [APB_DATA_W-1:0] value;
        reg_read(REG_REF_STATUS, value);
        note($sformatf("%0d us: device debt %0d and %0d on channel 0, REF_STATUS 0x%08h, %0d cycles with both ranks inside the lead",
                       (k + 1) / 10, tb.dev_refresh_debt[0][0], tb.dev_refresh_debt[0][num_ranks - 1], value,
                       same_cycle_lead));
      end
    end
    traffic_end();
    audio_off();
    drain(40000);
    require_clean("at 40 MHz and 4x");
    note($sformatf("highest device debt %0d against the limit %0d", debt_most, refresh_cfg.postpone_limit));
    measure("cycles with both ranks of channel 0 inside the lead together", real'(same_cycle_lead), "cycles", ">=", 1.0);
    check(same_cycle_lead > 0 || num_ranks == 1, "the ranks never came inside the lead together");

    // Back to the nominal rate before the switch to 320 MHz
    device_temperature(8'h03);
    wait_ns(6000.0);
    run_switch(0, 0, 60000.0);
  endtask

  // Both ranks restarted at 40 MHz and 4x, as in test_limit_ranks, with
  // writes to other rows aimed at every bank that is still to be refreshed in
  // each rank's round, so that near the end of a round every bank left holds
  // queued writes and the refresh must take one of them. A write that reaches
  // such a bank just before its refresh makes the refresh wait for tRAS and
  // tWR first, and if the closes of the two ranks added up, the device debt
  // would pass the limit.
  task test_limit_aimed();
    int debt_most;
    int aimed;
    int close_calls;
    int gap_least;
    longint unsigned last_write [MAX_RANKS][NUM_BANKS];
    switch_setup(0, 0, 0);
    run_switch(3);
    note($sformatf("per-bank refresh at 40 MHz and 4x, limits +%0d -%0d, lead %0.1f ns, writes aimed at the next targets",
                   refresh_cfg.postpone_limit, refresh_cfg.pullin_limit, guard.lead));
    device_temperature(8'h05);
    wait_ns(6000.0);
    refresh_cfg.enable = 1'b0;
    program_refresh();
    refresh_cfg.enable = 1'b1;
    fork
      program_refresh();
      device_refresh_start();
    join
    wait_ns(6000.0);

    // Note the last write to every bank of channel 0, and how soon after it each REFPB came
    for (int r = 0; r < MAX_RANKS; r++)
      for (int b = 0; b < NUM_BANKS; b++) last_write[r][b] = 0;
    for (int p = 1; p < num_ports; p++) masters[p].max_writes = 8;
    aimed = 0;
    close_calls = 0;
    gap_least = 1000000;
    limit_aiming = 1;
    fork
      while (limit_aiming) begin
        @(posedge tb.clk);
        for (int phase = 0; phase < NUM_PHASES; phase++) begin
          dfi_cmd_t cmd;
          cmd = tb.cmd[0][phase];
          for (int r = 0; r < num_ranks; r++) begin
            if (!cmd.cs[r]) continue;
            if (cmd.cmd inside {CMD_WR, CMD_MWR}) last_write[r][int'(cmd.bank)] = tb.cycle;
            if (cmd.cmd == CMD_REFPB && last_write[r][int'(cmd.bank)] != 0) begin
              int gap;
              gap = int'(tb.cycle - last_write[r][int'(cmd.bank)]);
              if (gap < gap_least) gap_least = gap;
              if (gap <= 12) close_calls++;
            end
          end
        end
      end
      while (limit_aiming) begin
        @(posedge tb.clk);
        for (int r = 0; r < num_ranks; r++) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            int port;
            if (tb.refresh_round[r][b] || $countones(tb.refresh_round[r]) < 4) continue;
            port = 1 + ((r * NUM_BANKS + b) % (num_ports - 1));
            if (masters[port].aw_q.size() < 12) begin
              void'(write_block(port, dram_addr(0, r, b, 600 + $urandom_range(63, 0), 64 * $urandom_range(31, 0)),
                                64, 4));
              aimed++;
            end
          end
        end
      end
    join_none
    debt_most = -128;
    for (int k = 0; k < 600; k++) begin
      wait_ns(100.0);
      for (int c = 0; c < num_channels; c++)
        for (int r = 0; r < num_ranks; r++)
          if (tb.dev_refresh_debt[c][r] > debt_most) debt_most = tb.dev_refresh_debt[c][r];
      if (k % 100 == 99) begin
        note($sformatf("%0d us: device debt %0d and %0d on channel 0, %0d aimed writes, %0d REFPBs within 12 cycles of a write to their bank",
                       (k + 1) / 10, tb.dev_refresh_debt[0][0], tb.dev_refresh_debt[0][num_ranks - 1], aimed,
                       close_calls));
      end
    end
    limit_aiming = 0;
    drain(40000);
    require_clean("with writes aimed at the refresh targets");
    note($sformatf("highest device debt %0d against the limit %0d, closest REFPB %0d cycles after a write to its bank",
                   debt_most, refresh_cfg.postpone_limit, gap_least));
    measure("highest device debt with writes aimed at the refresh targets", real'(debt_most), "units", "<=",
            real'(refresh_cfg.postpone_limit));
    check(close_calls > 0, "no REFPB came within 12 cycles of a write to its bank");

    // Back to the nominal rate before the switch to 320 MHz
    device_temperature(8'h03);
    wait_ns(6000.0);
    run_switch(0, 0, 60000.0);
  endtask

  // Wait until the refresh unit of every rank shows a rate shift
  task wait_rate_shift(int shift, real limit_ns = 40000.0);
    real stop_at;
    bit  done;
    stop_at = tb.now_ns + limit_ns;
    do begin
      done = 1;
      for (int c = 0; c < num_channels; c++) begin
        for (int r = 0; r < num_ranks; r++) begin
          logic [APB_DATA_W-1:0] value;
          reg_read(REG_REF_STATUS + APB_ADDR_W'(8 * c + 4 * r), value);
          if (int'($signed(value[10:8])) != shift) done = 0;
        end
      end
      if (!done) wait_ns(500.0);
    end while (!done && tb.now_ns < stop_at);
    check(done, $sformatf("no rank reached rate shift %0d within %0.0f ns", shift, limit_ns));
  endtask

  // Multiplier rises read at 40 MHz and falls read at 320 MHz under
  // saturating traffic. The device model takes each new rate at the
  // reference edge from which the unit counts at it, so a unit that also
  // corrected the debt for the time since the MRR would drift from the
  // device by the longer 40 MHz window at every pair.
  task test_temp_drift();
    int pairs;
    pairs = 8;
    switch_setup(0, 0, 0);
    note($sformatf("%0d rises read at 40 MHz and falls read at 320 MHz, MR4 polled every %0d ticks",
                   pairs, refresh_cfg.temp_interval));
    drift_debt_most = -128;
    drift_watching = 1;
    fork
      while (drift_watching) begin
        @(posedge tb.clk);
        for (int c = 0; c < num_channels; c++)
          for (int r = 0; r < num_ranks; r++)
            if (tb.dev_refresh_debt[c][r] > drift_debt_most) drift_debt_most = tb.dev_refresh_debt[c][r];
      end
    join_none
    traffic_begin(6);
    // The switch out of 4x pays a blackout of 37 units under traffic first
    for (int i = 0; i < pairs; i++) begin
      run_switch(3, 0, 60000.0);
      device_temperature(8'h05);
      wait_rate_shift(2);
      wait_ns(4000.0);
      run_switch(0, 0, 60000.0);
      device_temperature(8'h03);
      wait_rate_shift(0);
      wait_ns(4000.0);
      note($sformatf("pair %0d done, highest device debt %0d against the limit %0d", i + 1,
                     drift_debt_most, refresh_cfg.postpone_limit));
    end
    traffic_end();
    drain(40000);
    drift_watching = 0;
    require_clean("after the rises and falls");
    measure("highest device debt over the rises and falls", real'(drift_debt_most), "units", "<=",
            real'(refresh_cfg.postpone_limit));
  endtask

  // Audio arrivals swept across a maintenance decision

  // Wait until rank 0 of channel 0 owes enough refresh for a switch or window
  // payment, or give up after 200000 cycles
  task wait_payment_debt();
    longint unsigned stop_at;
    stop_at = tb.cycle + 200000;
    while (tb.dev_refresh_debt[0][0] < int'(refresh_cfg.switch_threshold) + 4 && tb.cycle < stop_at)
      @(posedge tb.clk);
  endtask

  // Last PREA on channel 0 and a rank within [from, to], or 0
  function longint unsigned last_prea(int rank, longint unsigned from, longint unsigned to);
    longint unsigned at;
    at = 0;
    foreach (maint_log[i]) begin
      if (maint_log[i].cycle >= from && maint_log[i].cycle <= to && maint_log[i].cmd == CMD_PREA &&
          maint_log[i].channel == 0 && maint_log[i].cs[rank]) at = maint_log[i].cycle;
    end
    return at;
  endfunction

  // Cycles in the probe log with a request of a kind up on a rank, by class
  function string request_classes(cmd_e kind, int rank);
    int count[maint_prio_e];
    string text;
    foreach (probe_log[i]) begin
      if (probe_log[i].refresh.valid && probe_log[i].refresh.cmd == kind && probe_log[i].refresh.cs[rank])
        count[probe_log[i].refresh.prio] = count.exists(probe_log[i].refresh.prio) ? count[probe_log[i].refresh.prio] + 1 : 1;
    end
    text = $sformatf("requests up in the last %0d cycles:", PROBE_DEPTH);
    if (count.size() == 0) text = {text, " none"};
    foreach (count[prio]) text = {text, $sformatf(" %s %0d", prio.name(), count[prio])};
    return text;
  endfunction

  // Multiplier rises from 0.25x to 4x read at 320 MHz, and falls back read at
  // 40 MHz, where the readout window is longest, each followed by an idle
  // stretch in which the ranks pull in to the plain pull-in floor. A unit
  // that counted any part of the readout window at a rate other than the
  // device model's would drift from it at every pair.
  task test_temp_drift_falls();
    int pairs;
    real unit_ns;
    pairs = 8;
    switch_setup(0, 0, 0);
    watch_debt();
    unit_ns = programmed_trefi_ns() / 8.0;
    note($sformatf("%0d rises read at 320 MHz and falls read at 40 MHz with idle ranks, MR4 polled every %0d ticks",
                   pairs, refresh_cfg.temp_interval));
    device_temperature(8'h01);
    wait_rate_shift(-2);
    for (int i = 0; i < pairs; i++) begin
      device_temperature(8'h05);
      wait_rate_shift(2);
      wait_ns(4000.0);
      run_switch(3, 0, 60000.0);
      device_temperature(8'h01);
      wait_rate_shift(-2);

      // Stay idle for a few units at 0.25x, so that every rank pulls in to the floor
      wait_ns(4.0 * 4.0 * unit_ns);
      run_switch(0, 0, 60000.0);
      note($sformatf("pair %0d done, device debt from %0d to %0d against the limits -%0d and +%0d", i + 1,
                     debt_low, debt_high, refresh_cfg.pullin_limit, refresh_cfg.postpone_limit));
    end
    drain(40000);
    require_clean("after the rises and falls");
    measure("lowest device debt over the rises and falls", real'(debt_low), "units", ">=",
            -real'(refresh_cfg.pullin_limit));
  endtask

  // Audio reads aimed at an escalated maintenance request: a refresh paid for
  // a switch or a PHY window, an MRR or ZQ step past its wait, or a pull-in
  // past its wait. The request is watched at the refresh unit, and the read
  // is launched in the cycle it appears, so that the address handshake lands
  // while the request still waits for the scheduler. Best-effort traffic on
  // the rank keeps it waiting for about 30 cycles, which also moves the
  // decision by a few cycles from one request to the next, so only one of
  // the reads aimed at the decision itself must land there.
  task audio_sweep(string kind);
    int attempts;
    int hits;
    int misses;
    int aimed;
    int last_cycle;
    int on_time;
    int handshake;
    int shift;
    longint span;
    longint gap;
    cmd_e what;
    int rank;
    what = (kind == "mrr") ? CMD_MRR : (kind == "zq") ? CMD_ZQSTART : starts_with(kind, "pullin") ? CMD_REFPB : CMD_REFAB;
    rank = starts_with(kind, "pullin") ? 1 : 0;
    if (rank >= num_ranks) begin
      check(0, "the pull-in case needs a second rank");
      return;
    end
    attempts = 0;
    hits = 0;
    misses = 0;
    handshake = -1;
    watch_maintenance();
    watch_probes();
    if (kind == "pay_switch") switch_setup(0, 0, 0);
    if (kind == "pay_window") phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 40.0);
    note($sformatf("%s: audio reads launched on escalated %s requests for channel 0 rank %0d", kind, what.name(), rank));

    // Traffic that holds the request behind best-effort work. A pull-in
    // needs its own rank idle instead. Channel 0 then stays idle with
    // power-down on, and since a pull-in wakes no rank, each one waits in
    // power-down until it escalates and its wake takes the rank out.
    if (!starts_with(kind, "pullin")) channel_traffic(-1, 0);

    // With power-down off, rank 1 takes traffic for a while and then idles,
    // and pulls in one bank after another once its queue is empty
    if (kind == "pullin_awake") rank1_cycle();

    // Launch each read in the cycle the request appears
    for (int attempt = 0; attempt < 64 && hits < SWEEP_HITS; attempt++) begin
      longint unsigned decided;
      int bank;
      bit hit;
      sweep_attempt(kind, what, rank, attempt, 0);
      if (sweep_launch == 0) begin
        note($sformatf("attempt %0d: no escalated %s request on rank %0d, %s", attempt, what.name(), rank,
                       request_classes(what, rank)));
        misses++;
        if (kind == "pay_switch" || kind == "pay_window") continue;
        break;
      end
      wait_done(sweep_read, 20000);
      attempts++;
      if (sweep_read.accepted && (handshake < 0 || int'(sweep_read.accept_cycle - launch_cycle) < handshake))
        handshake = int'(sweep_read.accept_cycle - launch_cycle);
      hit = probe_hit(what, MPRI_DRAIN, rank, (what == CMD_REFPB) ? launch_bank : -1, sweep_read.accept_cycle);
      if (hit) hits++;
      decided = first_seen(what, rank, sweep_launch, bank);
      note($sformatf("attempt %0d: request up at cycle %0d, audio read accepted at %0d %s, %s on the DFI at %0d",
                     attempt, sweep_launch, sweep_read.accept_cycle,
                     hit ? "while it waited" : "after it was decided or withdrawn", what.name(), decided));
      repeat (400) @(posedge tb.clk);
    end

    // Aim more reads at the last cycle before the decision. Every other
    // attempt sends no read and measures how long the decision follows the
    // rank's closing PREA, or the request where no PREA comes. The next one
    // launches its read that much after the same point, less the cycles of
    // the DFI pipeline and the handshake.
    //
    // Aim from the PREA with the handshake of the last read, because the
    // cycle in which a queued read reaches the port depends on the order in
    // which the simulator wakes the test and the master at a clock edge.
    // Until one read lands, move that aim a cycle earlier after each late
    // read and a cycle later after each early one, so that an offset of a
    // cycle between simulators does not hold every read off the edge. A
    // decision timed from the request moves by up to ten cycles from one
    // request to the next, so that aim stays fixed.
    if (handshake < 0) handshake = 2;
    note($sformatf("audio reads take %0d cycles from their launch to their address handshake", handshake));
    aimed = 0;
    last_cycle = 0;
    on_time = 0;
    shift = 0;
    span = -1;
    gap = -1;
    for (int attempt = 0; attempt < 16 && (hits >= SWEEP_HITS || kind == "pay_switch"); attempt++) begin
      longint unsigned decided;
      longint unsigned prea;
      bit control;
      bit acked;
      bit from_prea;
      bit landed;
      int delay;
      landed = 0;
      from_prea = gap >= 5 && kind != "pay_switch";
      control = (span < 2 && !from_prea) || attempt % 2 == 0;

      // Launch from the PREA when the control saw one, otherwise from the
      // request. A switch payment is timed from its request alone.
      delay = from_prea ? int'(gap) - 3 - handshake + shift : int'(span) - 2;
      if (delay < 0) delay = 0;
      if (control) sweep_attempt(kind, what, rank, attempt, -1);
      else if (from_prea) sweep_attempt(kind, what, rank, attempt, 0, delay);
      else sweep_attempt(kind, what, rank, attempt, delay);
      if (sweep_launch == 0) continue;
      if (control) begin
        repeat (400) @(posedge tb.clk);
        decided = probe_decided(what, MPRI_DRAIN, rank, sweep_launch);
        prea = (decided != 0) ? last_prea(rank, sweep_launch, decided + DECISION_TO_DFI) : 0;
        span = (decided != 0) ? longint'(decided - sweep_launch) : -1;
        gap = (prea != 0) ? longint'(decided) - (longint'(prea) - DECISION_TO_DFI) : -1;
        note($sformatf("control %0d: request up at cycle %0d, decided %0d cycles later, %s", attempt, sweep_launch,
                       span, (gap >= 0) ? $sformatf("%0d cycles after its PREA", gap) : "with no PREA"));
        continue;
      end
      if (sweep_read == null) begin
        note($sformatf("aimed %0d: request up at cycle %0d, no PREA of the rank followed, no read", attempt,
                       sweep_launch));
        continue;
      end
      wait_done(sweep_read, 20000);
      aimed++;

      // The handshake after a PREA can differ from the one after a request
      handshake = int'(sweep_read.accept_cycle - launch_cycle);
      if (probe_up(what, MPRI_DRAIN, rank, -1, sweep_read.accept_cycle, acked) && !acked) begin
        bit up_next;
        bit acked_next;
        longint expected;
        up_next = probe_up(what, MPRI_DRAIN, rank, -1, sweep_read.accept_cycle + 1, acked_next);
        if (!up_next || acked_next) last_cycle++;

        // A read also lands on time when it comes no earlier than the cycle
        // before the decision that the control measured, while the request
        // still waits
        expected = longint'(sweep_launch) + span;
        if (from_prea) begin
          int prea_bank;
          expected = longint'(first_seen(CMD_PREA, rank, sweep_launch + 1, prea_bank)) - DECISION_TO_DFI + gap;
        end
        if (!up_next || acked_next || longint'(sweep_read.accept_cycle) + 1 >= expected) begin
          on_time++;
          landed = 1;
        end else if (from_prea && on_time == 0 && shift < 4) begin
          shift++;
        end
      end
      decided = probe_decided(what, MPRI_DRAIN, rank, sweep_launch);

      // Aim earlier after a read that came at or after the decision
      if (from_prea && !landed && on_time == 0 && decided != 0 && sweep_read.accept_cycle >= decided && shift > -4)
        shift--;
      note($sformatf("aimed %0d: request up at cycle %0d, audio read launched at %0d and accepted at %0d, request %s, %s",
                     attempt, sweep_launch, launch_cycle, sweep_read.accept_cycle,
                     (decided != 0) ? $sformatf("decided at %0d", decided) : "withdrawn",
                     landed ? "landed" : $sformatf("aim moved by %0d", shift)));
      repeat (400) @(posedge tb.clk);
    end
    rank1_cycling = 0;
    while (rank1_cycler_running) @(posedge tb.clk);
    traffic_end();
    drain(40000);
    note($sformatf("%0d reads launched as the request appeared, %0d accepted while an escalated %s request waited on their %s, %0d attempts found no request",
                   attempts, hits, what.name(), (what == CMD_REFPB) ? "bank" : "rank", misses));
    note($sformatf("%0d reads aimed at the decision, %0d accepted in the last cycle before the request was decided or withdrawn, %0d either so or while it waited no earlier than a cycle before the measured decision",
                   aimed, last_cycle, on_time));
    measure($sformatf("audio reads accepted while an escalated %s request waits on their %s", what.name(),
                      (what == CMD_REFPB) ? "bank" : "rank"), real'(hits), "reads", ">=", real'(SWEEP_HITS));
    check(hits >= SWEEP_HITS, $sformatf("%0d audio reads accepted while an escalated %s request waited, expected %0d",
                                        hits, what.name(), SWEEP_HITS));

    measure($sformatf("audio reads accepted while an escalated %s request waits, from the cycle before its measured decision on",
                      what.name()), real'(on_time), "reads", ">=", 1.0);
    check(on_time > 0, $sformatf("none of %0d reads aimed at the cycle before an escalated %s decision was accepted while the request waited",
                                 aimed, what.name()));

    // Rank 1 stays awake in the pull-in sweep with power-down off
    if (kind == "pullin_awake") begin
      int downs;
      downs = 0;
      foreach (maint_log[i]) if (maint_log[i].cmd == CMD_PDE) downs++;
      check(downs == 0, $sformatf("%0d PDE with power-down off", downs));
    end
  endtask

  // Saturating traffic on rank 1 of channel 0 for 3000 cycles, then 3000 idle ones, until stopped
  task rank1_cycle();
    rank1_cycling = 1;
    rank1_cycler_running = 1;
    fork
      begin
        while (rank1_cycling) begin
          channel_traffic(1, 0);
          repeat (3000) @(posedge tb.clk);
          traffic_end();
          repeat (3000) if (rank1_cycling) @(posedge tb.clk);
        end
        rank1_cycler_running = 0;
      end
    join_none
  endtask

  // One sweep attempt: trigger a payment, or wait for the next escalation,
  // and launch the read delay cycles after the request appears
  task sweep_attempt(string kind, cmd_e what, int rank, int attempt, int delay, int prea_delay = -1);
    sweep_read = null;
    sweep_launch = 0;
    if (kind == "pay_switch" || kind == "pay_window") begin
      wait_payment_debt();
      fork
        begin
          repeat (40) @(posedge tb.clk);
          if (kind == "pay_switch") run_switch(1);
          if (kind == "pay_window") phy_request_update(1, 40.0);
        end
        launch_on_request(what, MPRI_DRAIN, rank, $urandom_range(7, 0), attempt, 20000, sweep_read, sweep_launch, delay,
                          prea_delay);
      join
      if (kind == "pay_switch") run_switch(0);
    end else begin
      launch_on_request(what, MPRI_DRAIN, rank, $urandom_range(7, 0), attempt, 200000, sweep_read, sweep_launch, delay,
                        prea_delay);
    end
  endtask

  // Refresh turned off

  // Wait until every rank of every channel has entered self-refresh since a cycle
  task wait_all_sre(longint unsigned since, int limit_cycles, output bit all_in);
    longint unsigned stop_at;
    stop_at = tb.cycle + limit_cycles;
    do begin
      logic [MAX_RANKS-1:0] entered[MAX_CHANNELS];
      @(posedge tb.clk);
      all_in = 1;
      for (int c = 0; c < num_channels; c++) entered[c] = '0;
      for (int i = first_index(since); i < maint_log.size(); i++) begin
        if (maint_log[i].cmd == CMD_SRE) entered[maint_log[i].channel] |= maint_log[i].cs;
      end
      for (int c = 0; c < num_channels; c++)
        if (entered[c] != MAX_RANKS'((1 << num_ranks) - 1)) all_in = 0;
    end while (!all_in && tb.cycle < stop_at);
  endtask

  task test_refresh_off_power();
    watch_maintenance();
    note("refresh off, power-down after 16 cycles and self-refresh after 24 ticks");
    for (int round = 0; round < 6; round++) begin
      longint unsigned since;
      bit all_in;
      for (int k = 0; k < 8; k++) begin
        logic [AXI_ADDR_W-1:0] a;
        a = dram_addr(k % num_channels, (k / 2) % num_ranks, k % 8, 40 + round, 64 * k);
        if (k % 2 == 0) void'(write_block(be_port(k), a, 64, 1));
        else void'(read_block(be_port(k), a, 64, 1));
      end
      drain(20000);
      since = tb.cycle;
      wait_all_sre(since, 20000, all_in);
      check(all_in, $sformatf("round %0d: not every rank entered self-refresh within 20000 cycles after traffic", round));
      if (!all_in) return;
      note($sformatf("round %0d: every rank in self-refresh %0d cycles after the traffic", round, tb.cycle - since));
    end
    note($sformatf("PDE %0d, SRE %0d, SRX %0d", seen(CMD_PDE), seen(CMD_SRE), seen(CMD_SRX)));
  endtask

  task test_refresh_off_switch();
    watch_maintenance();
    switch_setup(1, 0, 0);
    note("refresh off, switches through self-refresh after self-refresh exits for traffic");
    for (int round = 0; round < 3; round++) begin
      longint unsigned since;
      bit all_in;
      bsl_axi_txn r;
      since = tb.cycle;
      wait_all_sre(since, 20000, all_in);
      check(all_in, $sformatf("round %0d: no idle self-refresh entry", round));

      // Take every rank out of self-refresh, then switch through it. Idle
      // entry is off meanwhile, so that every rank is awake at the switch.
      power_cfg.sr_enable = 1'b0;
      program_power();
      for (int c = 0; c < num_channels; c++) begin
        for (int rank = 0; rank < num_ranks; rank++) begin
          r = read_block(be_port(round), dram_addr(c, rank, round, 44, 0), 64, 1);
          wait_done(r, 20000);
        end
      end
      run_switch(1 + round % 3, 0, 30000.0);
      r = read_block(be_port(round + 1), dram_addr(0, 0, round + 1, 45, 0), 64, 1);
      wait_done(r, 20000);
      run_switch(0, 0, 30000.0);
      power_cfg.sr_enable = 1'b1;
      program_power();
    end
  endtask

  // Fatal errors

  // Bursts of 1 to 16 beats from every port until stopped
  task fatal_offer(int row);
    fatal_offering = 1;
    for (int p = 0; p < num_ports; p++) begin
      masters[p].max_reads = 4;
      masters[p].max_writes = 4;
    end
    fork
      while (fatal_offering) begin
        for (int p = 0; p < num_ports; p++) begin
          if (masters[p].ar_q.size() + masters[p].aw_q.size() < 3) begin
            logic [AXI_ADDR_W-1:0] a;
            logic [AXI_DATA_W-1:0] data[$];
            logic [AXI_STRB_W-1:0] strb[$];
            int len;
            len = $urandom_range(15, 0);
            a = dram_addr($urandom_range(num_channels - 1, 0), $urandom_range(num_ranks - 1, 0),
                          $urandom_range(7, 0), row, 256 * $urandom_range(7, 0));
            if ($urandom_range(1, 0) == 0) begin
              fill(len + 1, data, strb);
              fatal_txns.push_back(masters[p].write(a, len, 4, BURST_INCR, AXI_ID_W'($urandom_range(3, 0)), data, strb));
            end else begin
              fatal_txns.push_back(masters[p].read(a, len, 4, BURST_INCR, AXI_ID_W'($urandom_range(3, 0))));
            end
          end
        end
        repeat ($urandom_range(20, 4)) @(posedge tb.clk);
      end
    join_none
  endtask

  task watch_irq();
    irq_rise = 0;
    irq_armed = 1;
    fork
      while (irq_armed) begin
        @(posedge tb.clk);
        if (tb.irq === 1'b1 && irq_rise == 0) irq_rise = tb.cycle;
      end
    join_none
  endtask

  // Beats and W beats that the masters still have to move
  function int beats_left();
    int total;
    total = 0;
    foreach (fatal_txns[i]) begin
      if (fatal_txns[i].done) continue;
      if (fatal_txns[i].write) total += fatal_txns[i].w_done ? 0 : fatal_txns[i].len + 1;
      else total += fatal_txns[i].len + 1 - fatal_txns[i].rdata.size();
    end
    return total;
  endfunction

  // The response of every burst against the cycle of the interrupt. The error
  // is detected in cycle t, the interrupt follows in t + 1 to t + 3, so a
  // response from the cycle after the interrupt on must be SLVERR, and so must
  // every burst accepted in the interrupt cycle or later.
  function void check_fatal_responses(string what);
    int slverr_bursts;
    int okay_bursts;
    longint unsigned port_failed[MAX_PORTS];
    bsl_axi_txn by_port[MAX_PORTS][$];
    slverr_bursts = 0;
    okay_bursts = 0;
    foreach (fatal_txns[i]) by_port[fatal_txns[i].port].push_back(fatal_txns[i]);
    for (int p = 0; p < num_ports; p++) begin
      bsl_axi_txn done[$];
      int in_flight;

      // Require a burst of the port accepted before the error and still open at it
      in_flight = 0;
      foreach (by_port[p][i]) begin
        bsl_axi_txn t;
        t = by_port[p][i];
        if (t.accepted && t.accept_cycle < irq_rise && (!t.done || t.done_cycle > irq_rise)) in_flight++;
      end
      note($sformatf("%s: port %0d had %0d bursts in flight at the interrupt", what, p, in_flight));
      check(in_flight > 0, $sformatf("%s: no burst of port %0d was in flight at the interrupt", what, p));

      // Completed bursts of the port in response order
      foreach (by_port[p][i]) begin
        int at;
        if (!by_port[p][i].done) continue;
        at = done.size();
        while (at > 0 && done[at - 1].done_cycle > by_port[p][i].done_cycle) at--;
        done.insert(at, by_port[p][i]);
      end
      foreach (done[k]) begin
        bsl_axi_txn t;
        bit late;
        bit any_slverr;
        bit all_slverr;
        t = done[k];
        late = t.done_cycle > irq_rise;
        any_slverr = t.write ? t.bresp == RESP_SLVERR : 0;
        all_slverr = t.write ? t.bresp == RESP_SLVERR : 1;
        if (!t.write) begin
          bit seen_error;
          seen_error = 0;
          foreach (t.rresp[b]) begin
            if (t.rresp[b] == RESP_SLVERR) seen_error = 1;
            else if (seen_error) check(0, $sformatf("%s: %s has an OKAY beat after an SLVERR beat", what, t.describe()));
            if (t.rresp[b] == RESP_SLVERR) any_slverr = 1;
            else all_slverr = 0;
          end
        end
        if (t.accept_cycle >= irq_rise) check(all_slverr, $sformatf("%s: %s accepted at cycle %0d, after the error, not answered SLVERR",
                                                                   what, t.describe(), t.accept_cycle));
        if (late && t.write) check(any_slverr, $sformatf("%s: B of %s at cycle %0d, after the error, is not SLVERR",
                                                        what, t.describe(), t.done_cycle));
        if (late && !t.write) check(t.rresp[t.len] == RESP_SLVERR, $sformatf(
                                    "%s: last R beat of %s at cycle %0d, after the error, is not SLVERR", what, t.describe(), t.done_cycle));
        if (port_failed[p] != 0) check(t.write ? any_slverr : t.rresp[t.len] == RESP_SLVERR, $sformatf(
                                       "%s: %s, accepted at cycle %0d, ended OKAY at cycle %0d after an SLVERR response of port %0d at cycle %0d",
                                       what, t.describe(), t.accept_cycle, t.done_cycle, p, port_failed[p]));
        if (any_slverr && port_failed[p] == 0) port_failed[p] = t.done_cycle;
        if (any_slverr) slverr_bursts++;
        else okay_bursts++;
      end
    end
    note($sformatf("%s: %0d bursts ended with SLVERR and %0d with OKAY, interrupt at cycle %0d", what,
                   slverr_bursts, okay_bursts, irq_rise));
    check(slverr_bursts > 0, $sformatf("%s: no burst ended with SLVERR", what));
  endfunction

  task test_fatal(string kind);
    int errors_before;
    int shown_before;
    int bound;
    longint unsigned stop_at;
    logic [APB_DATA_W-1:0] status;
    int fatal_bit;
    fatal_bit = (kind == "init_timeout") ? IRQ_INIT_TIMEOUT : (kind == "train_fail") ? IRQ_TRAIN_FAIL : IRQ_HANDSHAKE;
    errors_before = model.errors;
    shown_before = model.max_errors_shown;
    fatal_txns.delete();
    masters[0].max_reads = 4;

    // Bursts in flight on every port as the error comes
    if (kind == "switch_timeout") begin
      switch_setup(0, 0, 0);
      commit_set(2, TIMING_DEFAULT);
      reg_write(REG_SWITCH_TIMEOUT, 32'd16);
      clear_irq('1);
      reg_write(REG_IRQ_ENABLE, 32'h1 << fatal_bit);
      model.max_errors_shown = 0;
      fatal_offer(60);
      repeat (400) @(posedge tb.clk);
      watch_irq();
      note("switch to point 2 with a switch timeout of 16 ticks against the PHY's 2 us relock");
      reg_write(REG_SWITCH_CTRL, (32'h1 << SWITCH_START) | 32'd2);
    end else begin
      controller_reset(8, 0);
      device_power_off();
      if (kind == "init_timeout") phy_setup('1, 300.0, 8'h00, 8'h04);
      else phy_setup('1, 300.0, 8'h04, 8'h00);
      init_cfg.train_enable = 8'h0f;
      init_cfg.timeout = 16'd200;
      irq_enable = 32'h1 << fatal_bit;
      model.max_errors_shown = 0;
      fatal_offer(60);
      repeat (100) @(posedge tb.clk);
      watch_irq();
      note($sformatf("power-up with training step 2 %s, bursts held at every port",
                     kind == "init_timeout" ? "hanging" : "failing"));
      power_up(0, 200000.0);
      check(init_failed, "initialization did not fail");
    end

    // Wait for the error, keep offering for a while, then let everything end
    stop_at = tb.cycle + 400000;
    while (irq_rise == 0 && tb.cycle < stop_at) @(posedge tb.clk);
    check(irq_rise != 0, $sformatf("no interrupt for the %s", kind));

    // A failed controller need not refresh until its reset
    device_refresh_start(0);
    repeat (1500) @(posedge tb.clk);
    fatal_offering = 0;
    bound = 2 * beats_left() + 200 + 4;
    note($sformatf("%s at about cycle %0d, %0d beats left, every response due within %0d cycles", kind,
                   irq_rise, beats_left(), bound));
    stop_at = tb.cycle + bound;
    while (tb.cycle < stop_at) begin
      bit busy;
      busy = 0;
      foreach (masters[p]) if (!masters[p].idle()) busy = 1;
      if (!busy) break;
      @(posedge tb.clk);
    end
    foreach (fatal_txns[i]) check(fatal_txns[i].done, $sformatf("%s: %s did not end within %0d cycles", kind,
                                                               fatal_txns[i].describe(), bound));
    read_irq_status(status);
    check(status[fatal_bit], $sformatf("%s: IRQ_STATUS 0x%08h", kind, status));
    irq_armed = 0;
    check_fatal_responses(kind);
    model.errors = errors_before;
    model.max_errors_shown = shown_before;

    // Controller reset, a clean power-up and clean traffic
    note("controller reset and a clean power-up");
    irq_enable = 32'h0003_03ff;
    init_cfg = short_init_cfg();
    controller_reset(16, 0);
    device_power_off();
    phy_setup('1);
    power_up();
    for (int p = 0; p < num_ports; p++) begin
      for (int c = 0; c < num_channels; c++) begin
        bsl_axi_txn w;
        bsl_axi_txn r;
        logic [AXI_ADDR_W-1:0] a;
        a = dram_addr(c, num_ranks - 1, p, 500 + p, 128 * c);
        w = write_block(p, a, 64, 1);
        wait_done(w, 20000);
        r = read_block(p, a, 64, 1);
        wait_done(r, 20000);
        compare(w, r);
        check(w.bresp == RESP_OKAY && r.rresp[0] == RESP_OKAY, $sformatf("port %0d: traffic after the reset not OKAY", p));
      end
    end
    note("clean traffic after the reset on every port");
  endtask

  // A PHY that keeps its request high

  task test_phy_stuck(bit master);
    logic [APB_DATA_W-1:0] status;
    bit seen_bit;
    int limit;
    int rises;
    longint unsigned held_from;
    watch_maintenance();
    watch_windows();
    limit = master ? ((init_cfg.update_max < init_cfg.master_max) ? int'(init_cfg.update_max) : int'(init_cfg.master_max))
                   : int'(init_cfg.update_max);
    reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_WINDOW);
    clear_irq('1);
    channel_traffic(-1, 0);
    repeat (500) @(posedge tb.clk);

    // Request a window and never drop it
    tb.phy_stuck_request <= 1'b1;
    phy_setup(1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 1000000.0);
    rises = master ? mstr_ack_rises : upd_ack_rises;
    note($sformatf("PHY %s request held high on channel 0, window maximum %0d cycles", master ? "master" : "update", limit));
    if (master) phy_request_master(1, 1000000.0);
    else phy_request_update(1, 1000000.0);
    held_from = tb.cycle;
    wait_irq_bit(IRQ_WINDOW, 200000.0, seen_bit, status);
    check(seen_bit, $sformatf("no WINDOW error for a window held past its maximum, IRQ_STATUS 0x%08h", status));
    repeat (50) @(posedge tb.clk);
    if (master) begin
      note($sformatf("master acknowledge high for %0d cycles", mstr_ack_fall - mstr_ack_rise));
      check(mstr_ack_fall > mstr_ack_rise && mstr_ack_fall - mstr_ack_rise == longint'(limit + 1),
            $sformatf("master acknowledge high from cycle %0d to %0d, expected %0d cycles", mstr_ack_rise,
                      mstr_ack_fall, limit + 1));
    end else begin
      note($sformatf("update acknowledge high for %0d cycles", upd_ack_fall - upd_ack_rise));
      check(upd_ack_fall > upd_ack_rise && upd_ack_fall - upd_ack_rise == longint'(limit + 1),
            $sformatf("update acknowledge high from cycle %0d to %0d, expected %0d cycles", upd_ack_rise,
                      upd_ack_fall, limit + 1));
    end

    // Traffic runs again while the request stays high, and no second grant comes
    begin
      longint unsigned before_traffic;
      before_traffic = last_traffic_dfi;
      repeat (2000) @(posedge tb.clk);
      check(last_traffic_dfi > before_traffic, "no traffic on channel 0 after the window was taken back");
      check((master ? mstr_ack_rises : upd_ack_rises) == rises + 1,
            $sformatf("%0d grants for one held request", (master ? mstr_ack_rises : upd_ack_rises) - rises));
    end

    // Drop the request, then a normal window must be granted
    tb.phy_stuck_request <= 1'b0;
    phy_setup(1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 40.0);
    repeat (100) @(posedge tb.clk);
    if (master) phy_request_master(1, 40.0);
    else phy_request_update(1, 40.0);
    begin
      longint unsigned stop_at;
      stop_at = tb.cycle + 200000;
      while ((master ? mstr_ack_rises : upd_ack_rises) < rises + 2 && tb.cycle < stop_at) @(posedge tb.clk);
      check((master ? mstr_ack_rises : upd_ack_rises) == rises + 2, "a later window was not granted");
    end

    // Inside a switch, a held master window is taken back and the switch goes on
    if (master) begin
      switch_setup(0, 0, 0);
      reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_WINDOW);
      clear_irq('1);
      tb.phy_stuck_request <= 1'b1;
      phy_setup(1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 1000000.0);
      phy_request_master(1, 1000000.0);
      run_switch(1, 0, 30000.0);
      note($sformatf("master acknowledge in the switch high for %0d cycles", mstr_ack_fall - mstr_ack_rise));
      check(mstr_ack_fall > mstr_ack_rise && mstr_ack_fall - mstr_ack_rise == longint'(init_cfg.master_max) + 1,
            $sformatf("master acknowledge in a switch high for %0d cycles, expected %0d", mstr_ack_fall - mstr_ack_rise,
                      init_cfg.master_max + 1));
      tb.phy_stuck_request <= 1'b0;
      phy_setup(1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 40.0);
      run_switch(0, 0, 30000.0);
    end
    traffic_end();
    drain(40000);
    clear_irq('1);
  endtask

  // Drain before a PHY update with writes queued

  task test_window_drain();
    int worst;
    watch_maintenance();
    watch_windows();
    phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 40.0);
    note("writes saturating channel 0, PHY updates of 40 ns, window threshold 127");
    channel_traffic(-1, 1);
    repeat (500) @(posedge tb.clk);
    worst = 0;
    for (int k = 0; k < 12; k++) begin
      int grants_before;
      longint unsigned stop_at;
      longint unsigned drain_from;
      longint unsigned latest;
      grants_before = upd_ack_rises;
      phy_request_update(1, 40.0);
      stop_at = tb.cycle + 20000;
      while (upd_ack_rises == grants_before && tb.cycle < stop_at) @(posedge tb.clk);
      check(upd_ack_rises > grants_before, $sformatf("update %0d not granted", k));

      // The drain starts after the last traffic decision on the channel and
      // after the request, which the controller sees a cycle later
      drain_from = last_traffic_dfi - DECISION_TO_DFI + 1;
      latest = (drain_from > upd_req_rise + 1) ? drain_from : upd_req_rise + 1;
      latest = (last_wrdata + 2 > latest + 12 + 3) ? last_wrdata + 2 : latest + 12 + 3;
      note($sformatf("update %0d: requested at %0d, last traffic decision %0d, last write data %0d, granted at %0d (%0d cycles)",
                     k, upd_req_rise, drain_from - 1, last_wrdata, upd_ack_rise, upd_ack_rise - upd_req_rise));
      check(upd_ack_rise >= last_wrdata + 2, $sformatf("update %0d granted %0d cycles after the last write data phase",
                                                        k, upd_ack_rise - last_wrdata));
      check(upd_ack_rise >= drain_from + 12, $sformatf("update %0d granted %0d cycles after the drain began", k,
                                                        upd_ack_rise - drain_from));
      check(upd_ack_rise <= latest, $sformatf("update %0d granted at cycle %0d, the drain allows %0d", k, upd_ack_rise,
                                               latest));
      if (int'(upd_ack_rise - upd_req_rise) > worst) worst = int'(upd_ack_rise - upd_req_rise);
      repeat (200 + $urandom_range(200, 0)) @(posedge tb.clk);
    end
    traffic_end();
    drain(40000);
    note($sformatf("longest time from request to grant with writes queued: %0d cycles", worst));
  endtask

  // Power-down of an idle rank beside a busy one

  task test_pd_rank();
    longint unsigned worst;
    if (num_ranks < 2) begin
      check(0, "power-down per rank needs two ranks");
      return;
    end
    watch_maintenance();
    model.audio_check = 1;
    note("traffic on channel 0 rank 0 only, power-down after 16 idle cycles");
    channel_traffic(0, 0);
    repeat (2000) @(posedge tb.clk);
    worst = 0;
    for (int k = 0; k < 10; k++) begin
      longint unsigned stop_at;
      int bank;
      bsl_axi_txn r;
      stop_at = tb.cycle + 20000;
      while (!rank_down[1] && tb.cycle < stop_at) @(posedge tb.clk);
      check(rank_down[1], $sformatf("round %0d: rank 1 never entered power-down beside traffic on rank 0", k));
      if (!rank_down[1]) break;
      repeat ($urandom_range(40, 1)) @(posedge tb.clk);
      r = read_block(0, dram_addr(0, 1, k % 8, 100 + k, 0), 64, 1);
      wait_done(r, 5000);
      check(first_seen(CMD_PDX, 1, r.accept_cycle, bank) != 0 &&
            first_seen(CMD_PDX, 1, r.accept_cycle, bank) <= r.done_cycle,
            $sformatf("round %0d: no PDX of rank 1 for the audio read", k));
      if (r.done_cycle - r.accept_cycle > worst) worst = r.done_cycle - r.accept_cycle;
    end
    traffic_end();
    drain(40000);
    note($sformatf("%0d PDE of rank 1 within 20 cycles of traffic on rank 0", pde_while_busy));
    check(pde_while_busy > 0, "rank 1 never entered power-down while rank 0 had traffic");
    measure("worst audio read latency waking an idle rank", real'(worst), "cycles", "<=", real'(AUDIO_LATENCY_BOUND));
  endtask

endclass
