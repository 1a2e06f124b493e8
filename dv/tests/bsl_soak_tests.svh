// Refresh accounting soak tests

class bsl_soak_tests extends bsl_late_tests;

  // Self-refresh rounds, and the rounds between two prints of the debt
  localparam int SOAK_SR_ROUNDS = 100;
  localparam int SOAK_SR_PRINT = 5;

  // Reference resets, half at 320 MHz and half at 40 MHz
  localparam int SOAK_REF_RESETS = 32;

  // Polls of the rank in refresh miss
  localparam int SOAK_MISS_POLLS = 6;

  // Reads that each best-effort port keeps outstanding in the soak traffic
  localparam int SOAK_OUTSTANDING = 16;

  // Reference edges kept for the split of each self-refresh
  localparam int SOAK_EDGES_KEPT = 64;

  // Reference edge times and controller cycle starts
  real             soak_edges[$];
  real             soak_cycle_start;
  bit              soak_watching;

  // Self-refresh state per rank from the DFI, and the split that the
  // specification gives for each entry and exit: at an SRE the refresh unit
  // stops counting at the last reference edge before the SRE's DFI cycle, and
  // at an SRX it resumes with the tick of the first edge in or after the
  // SRX's DFI cycle, which stands for the whole period before that edge
  bit              soak_in_sr[MAX_CHANNELS][MAX_RANKS];
  int              soak_sre[MAX_CHANNELS][MAX_RANKS];
  int              soak_srx[MAX_CHANNELS][MAX_RANKS];
  real             soak_sre_split[MAX_CHANNELS][MAX_RANKS];
  real             soak_split_sum[MAX_CHANNELS][MAX_RANKS];
  real             soak_srx_start[MAX_CHANNELS][MAX_RANKS];
  real             soak_srx_late_most;
  real             soak_srx_late_least;
  longint unsigned soak_sre_cycle[MAX_CHANNELS][MAX_RANKS];
  longint unsigned soak_srx_cycle[MAX_CHANNELS][MAX_RANKS];
  int              soak_lone_exits;

  // Lowest and highest device debt of every rank since the last print
  real             soak_debt_low[MAX_CHANNELS][MAX_RANKS];
  real             soak_debt_high[MAX_CHANNELS][MAX_RANKS];

  // Least device time left before the postponement limit, and least debt
  // plus the grace, of every rank over the whole test
  real             soak_left_min[MAX_CHANNELS][MAX_RANKS];
  real             soak_pull_min[MAX_CHANNELS][MAX_RANKS];

  // Cycles from a wake read to its SRX DFI cycle, per point and rank
  int              soak_wake_cycles[NUM_POINTS][MAX_CHANNELS][MAX_RANKS];

  // Read traffic of the refresh-miss test
  bit              soak_traffic_on;
  bit              soak_traffic_running;
  int              soak_traffic_rank;

  // MR4 codes of the refresh-miss test, hot for rank 0 and nominal for rank 1
  bit              soak_hot;
  bit              soak_code_watching;
  logic [7:0]      soak_code_now_value = 8'h03;
  int              soak_decided[$];
  int              soak_hot_reads;
  int              soak_cool_reads;
  int              soak_code_slips;

  // Least device time left and the highest device debt of a rank since a clear
  real             soak_left_least;
  real             soak_debt_most;
  int              soak_left_channel;
  int              soak_left_rank;
  bit              soak_left_watching;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
    for (int p = 0; p < NUM_POINTS; p++)
      for (int c = 0; c < MAX_CHANNELS; c++)
        for (int r = 0; r < MAX_RANKS; r++) soak_wake_cycles[p][c][r] = -1;
    soak_debt_low = '{default: 1.0e9};
    soak_debt_high = '{default: -1.0e9};
    soak_left_min = '{default: 1.0e12};
    soak_pull_min = '{default: 1.0e9};
  endfunction

  function bit soak_test(string base);
    return starts_with(base, "soak_");
  endfunction

  // The smallest postponement limit at which a refresh raised at a debt of one
  // still has the limit lead of the slowest point, in per-bank mode at 1x
  function int soak_postpone_least(int refi_unit);
    return ceil_div(lead16_of(timing_at_point(TIMING_DEFAULT, 3), 1, 3), refi_unit);
  endfunction

  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    if (!soak_test(base)) return;
    power_up_mode = 1;
    refresh_check_mode = 1;
    refresh_grace_ns = crossing_grace(3);
    refresh_cfg.window_threshold = 7'd0;
    case (base)
      "soak_sr", "soak_ref_fault": begin
        refresh_cfg.refi_unit = 16'd64;
        refresh_cfg.postpone_limit = 7'(soak_postpone_least(64));
        refresh_cfg.pullin_limit = 7'd1;
        refresh_cfg.switch_threshold = 7'd0;
        if (base == "soak_sr") begin
          power_cfg.sr_enable = 1'b1;
          power_cfg.sr_idle = 20'd8;
        end
      end
      "soak_ref_miss": begin
        refresh_cfg.refi_unit = 16'd160;
        refresh_cfg.postpone_limit = 7'd16;
        refresh_cfg.pullin_limit = 7'd8;
        refresh_cfg.temp_interval = 24'd300;
        refresh_cfg.escalate_wait = 16'd50;
      end
      default: ;
    endcase
  endfunction

  task run(string name);
    string base;
    base = base_name(name);
    if (!soak_test(base)) begin
      super.run(name);
      return;
    end
    test_name = name;
    start();
    case (base)
      "soak_sr":        test_soak_sr();
      "soak_ref_fault": test_soak_ref_fault();
      "soak_ref_miss":  test_soak_ref_miss();
      default: $fatal(1, "no test named '%s'", name);
    endcase
    if (base == "soak_ref_miss") finish_by_rank(1);
    else finish();
  endtask

  // Final checks with the device models' limit crossings judged per rank. The
  // list line gives the models +expect_violations=0, so that they print their
  // crossings without failing the run. Rank 0 of channel 0, in refresh miss,
  // may pass its postponement limit and nothing else.
  task finish_by_rank(bit rank0_in_miss);
    int errors;
    quiesce();
    for (int c = 0; c < num_channels; c++) begin
      check(tb.dev_violations[c] == tb.dev_refresh_violations[c],
            $sformatf("device model on channel %0d reports %0d violations other than refresh limits", c,
                      tb.dev_violations[c] - tb.dev_refresh_violations[c]));
      for (int r = 0; r < num_ranks; r++) begin
        bit missed;
        missed = rank0_in_miss && c == 0 && r == 0;
        note($sformatf("channel %0d rank %0d: least device time left %0.1f ns, least debt with the grace %0.2f units",
                       c, r, soak_left_min[c][r], soak_pull_min[c][r]));
        check(soak_pull_min[c][r] >= -real'(refresh_cfg.pullin_limit),
              $sformatf("channel %0d rank %0d passed its pull-in limit in the device model", c, r));
        if (!missed)
          check(soak_left_min[c][r] >= -refresh_grace_ns,
                $sformatf("channel %0d rank %0d passed its postponement limit in the device model by %0.1f ns",
                          c, r, -soak_left_min[c][r] - refresh_grace_ns));
      end
    end
    errors = model.errors + checks_failed + spacing.stretched_commands + guard.flagged;
    foreach (masters[p]) errors += masters[p].errors;
    model.report();
    guard.report(test_name);
    note($sformatf("%0d stretched clock cycles, %0d commands in them", spacing.stretched_cycles,
                   spacing.stretched_commands));
    if (errors == 0) $display("PASS %s", test_name);
    else $fatal(1, "%s: %0d errors", test_name, errors);
  endtask

  // Observation

  // Record reference edges, cycle starts and every SRE and SRX on the DFI
  task soak_watch();
    if (soak_watching) return;
    soak_watching = 1;
    soak_srx_late_most = -1.0e9;
    soak_srx_late_least = 1.0e9;
    soak_cycle_start = $realtime / 1ns;
    fork
      forever begin
        @(posedge tb.ref_clk);
        soak_edges.push_back($realtime / 1ns);
        if (soak_edges.size() > SOAK_EDGES_KEPT) void'(soak_edges.pop_front());
      end
      forever begin
        real start_ns;
        real length_ns;
        @(posedge tb.clk);
        start_ns = soak_cycle_start;
        soak_cycle_start = $realtime / 1ns;
        length_ns = soak_cycle_start - start_ns;
        for (int c = 0; c < num_channels; c++) begin
          for (int r = 0; r < num_ranks; r++) begin
            real debt;
            debt = device_debt(c, r);
            if (debt < soak_debt_low[c][r]) soak_debt_low[c][r] = debt;
            if (debt > soak_debt_high[c][r]) soak_debt_high[c][r] = debt;
            if (tb.dev_refresh_left_ns[c][r] < soak_left_min[c][r]) soak_left_min[c][r] = tb.dev_refresh_left_ns[c][r];
            if (tb.dev_refresh_left_ns[c][r] < 1.0e12
                && debt + refresh_grace_ns / tb.dev_refresh_unit_ns[c][r] < soak_pull_min[c][r])
              soak_pull_min[c][r] = debt + refresh_grace_ns / tb.dev_refresh_unit_ns[c][r];
          end
        end
        for (int c = 0; c < num_channels; c++) begin
          for (int phase = 0; phase < NUM_PHASES; phase++) begin
            dfi_cmd_t cmd;
            real at_ns;
            cmd = tb.cmd[c][phase];
            if (!(cmd.cmd inside {CMD_SRE, CMD_SRX})) continue;
            at_ns = start_ns + real'(phase) * length_ns / 4.0;
            for (int r = 0; r < num_ranks; r++) begin
              if (!cmd.cs[r]) continue;
              if (cmd.cmd == CMD_SRE) begin
                soak_in_sr[c][r] = 1;
                soak_sre[c][r]++;
                soak_sre_cycle[c][r] = tb.cycle;
                soak_sre_split[c][r] = at_ns - edge_before(start_ns);
              end else begin
                real resumed_ns;
                soak_in_sr[c][r] = 0;
                soak_srx[c][r]++;
                soak_srx_start[c][r] = start_ns;
                soak_srx_cycle[c][r] = tb.cycle;
                resumed_ns = edge_from(start_ns) - REF_TICK_NS;
                soak_split_sum[c][r] += (at_ns - resumed_ns) - soak_sre_split[c][r];
                if (at_ns - resumed_ns > soak_srx_late_most) soak_srx_late_most = at_ns - resumed_ns;
                if (at_ns - resumed_ns < soak_srx_late_least) soak_srx_late_least = at_ns - resumed_ns;
              end
            end
          end
        end
      end
    join_none
  endtask

  // Last recorded reference edge before a time
  function real edge_before(real at_ns);
    for (int i = soak_edges.size() - 1; i >= 0; i--) if (soak_edges[i] < at_ns) return soak_edges[i];
    return at_ns - REF_TICK_NS;
  endfunction

  // First reference edge at or after a time, recorded or predicted
  function real edge_from(real at_ns);
    real last;
    foreach (soak_edges[i]) if (soak_edges[i] >= at_ns) return soak_edges[i];
    last = soak_edges.size() == 0 ? at_ns : soak_edges[soak_edges.size() - 1];
    return last + REF_TICK_NS * $ceil((at_ns - last) / REF_TICK_NS);
  endfunction

  // Device debt in units, owed in real time less issued, from the time the
  // model gives before its limit. A rank in self-refresh keeps its debt.
  function real device_debt(int c, int r);
    if (tb.dev_refresh_left_ns[c][r] > 1.0e12) return real'(tb.dev_refresh_debt[c][r]);
    return real'(int'(refresh_cfg.postpone_limit) + 1) - tb.dev_refresh_left_ns[c][r] / tb.dev_refresh_unit_ns[c][r];
  endfunction

  // Device debt of every rank now and its range since the last print, with
  // the self-refresh count and split sum where the test makes self-refreshes
  function void print_debts(string what);
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        string sr_text;
        sr_text = "";
        if (soak_sre[c][r] != 0)
          sr_text = $sformatf(", %0d SRE, split sum %0.1f ns (%0.2f ticks)", soak_sre[c][r], soak_split_sum[c][r],
                              soak_split_sum[c][r] / REF_TICK_NS);
        note($sformatf("%s: channel %0d rank %0d device debt %0.2f units, from %0.2f to %0.2f since the last print%s, %0d refresh violations on the channel",
                       what, c, r, device_debt(c, r), soak_debt_low[c][r], soak_debt_high[c][r], sr_text,
                       tb.dev_refresh_violations[c]));
        soak_debt_low[c][r] = 1.0e9;
        soak_debt_high[c][r] = -1.0e9;
      end
    end
  endfunction

  // Least time left and highest debt of one rank of the device model
  task soak_watch_left(int c, int r);
    soak_left_channel = c;
    soak_left_rank = r;
    soak_left_least = 1.0e12;
    soak_debt_most = -1.0e9;
    if (soak_left_watching) return;
    soak_left_watching = 1;
    fork
      forever begin
        @(posedge tb.clk);
        if (tb.dev_refresh_left_ns[soak_left_channel][soak_left_rank] < soak_left_least)
          soak_left_least = tb.dev_refresh_left_ns[soak_left_channel][soak_left_rank];
        if (device_debt(soak_left_channel, soak_left_rank) > soak_debt_most)
          soak_debt_most = device_debt(soak_left_channel, soak_left_rank);
      end
    join_none
  endtask

  function bit all_in_sr();
    for (int c = 0; c < num_channels; c++)
      for (int r = 0; r < num_ranks; r++) if (!soak_in_sr[c][r]) return 0;
    return 1;
  endfunction

  // Self-refresh soak

  // Wake one rank with a read launched so that, by the wake latency last
  // measured at this point, its SRX lands in the DFI cycle that holds the next
  // reference edge. The refresh unit then counts the tick of that edge, the
  // whole period before it, from the exit on, so the split of every exit goes
  // the same way.
  task soak_wake(int c, int r, int tag, output bsl_axi_txn t);
    int k;
    int srx_before;
    real launch_ns;
    real period_ns;
    t = null;
    k = soak_wake_cycles[point_now][c][r];
    period_ns = 3.125 * real'(1 << point_now);
    if (k >= 0) begin
      int waited;
      waited = 0;
      forever begin
        real predicted;
        real edge_ns;
        @(posedge tb.clk);
        predicted = $realtime / 1ns + real'(k) * period_ns;
        edge_ns = edge_from(predicted);
        if (edge_ns < predicted + ((period_ns < 6.0) ? period_ns : 6.0) || waited > 64) break;
        waited++;
      end
    end else begin
      @(posedge tb.clk);
    end
    launch_ns = $realtime / 1ns;
    srx_before = soak_srx[c][r];
    if (!soak_in_sr[c][r]) begin
      soak_lone_exits++;
      note($sformatf("channel %0d rank %0d left self-refresh with no request for it: SRE in cycle %0d, SRX in cycle %0d",
                     c, r, soak_sre_cycle[c][r], soak_srx_cycle[c][r]));
      return;
    end
    t = read_block(be_port(c * num_ranks + r), dram_addr(c, r, tag % NUM_BANKS, 400 + tag % 64, 64 * (tag % 32)),
                   64, tag % 4);
    while (soak_srx[c][r] == srx_before && tb.now_ns < launch_ns + 20000.0) @(posedge tb.clk);
    check(soak_srx[c][r] != srx_before, $sformatf("channel %0d rank %0d: no SRX within 20 us of a read", c, r));
    if (soak_srx[c][r] != srx_before) begin
      int measured;
      measured = int'((soak_srx_start[c][r] - launch_ns) / period_ns + 0.5);
      if (k >= 0 && measured != k)
        note($sformatf("channel %0d rank %0d: wake read to SRX took %0d cycles at point %0d, %0d before",
                       c, r, measured, point_now, k));
      soak_wake_cycles[point_now][c][r] = measured;
    end
  endtask

  // Random 64-byte reads and writes to every rank, then a drain
  task soak_burst(int per_rank);
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        for (int i = 0; i < per_rank; i++) begin
          logic [AXI_ADDR_W-1:0] a;
          int port;
          port = be_port($urandom_range(num_ports - 2, 0));
          a = dram_addr(c, r, $urandom_range(7, 0), 300 + $urandom_range(255, 0), 64 * $urandom_range(31, 0));
          if ($urandom_range(2, 0) == 0) void'(write_block(port, a, 64, $urandom_range(3, 0)));
          else void'(read_block(port, a, 64, $urandom_range(3, 0)));
        end
      end
    end
    drain(40000);
  endtask

  task soak_wait_sr(output bit reached);
    real stop_at;
    stop_at = tb.now_ns + 30000.0;
    while (!all_in_sr() && tb.now_ns < stop_at) @(posedge tb.clk);
    reached = all_in_sr();
  endtask

  // Switch through self-refresh with every rank awake, so that the switch
  // makes the entries itself
  task soak_switch(int target);
    reg_write(REG_POWER_CTRL, {30'h0, 1'b0, power_cfg.pd_enable});
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        if (soak_in_sr[c][r]) begin
          bsl_axi_txn t;
          t = read_block(be_port(c * num_ranks + r), dram_addr(c, r, 0, 500, 0), 64, 0);
          wait_done(t, 20000);
        end
      end
    end
    run_switch(target, 0, 60000.0);
    reg_write(REG_POWER_CTRL, {30'h0, power_cfg.sr_enable, power_cfg.pd_enable});
  endtask

  // At least SOAK_SR_ROUNDS idle self-refreshes of every rank, at 320 MHz
  // and at 40 MHz, with five switches through self-refresh among them, and
  // traffic to every rank after each exit. The large build, which simulates
  // several times slower, runs more of its rounds at 40 MHz.
  task test_soak_sr();
    int points[4] = '{0, 3, 0, 3};
    int rounds_320;
    int rounds_40;
    int round;
    bit reached;
    bsl_axi_txn wakes[$];
    rounds_320 = (num_channels == 1) ? 40 : 15;
    rounds_40 = SOAK_SR_ROUNDS / 2 - rounds_320;
    soak_watch();
    switch_setup(1, 2, 2);
    note($sformatf("per-bank refresh, refi_unit %0d (a unit is %0.1f ns at 1x), limits +%0d -%0d, self-refresh after %0d idle ticks, device grace %0.1f ns, %0d and %0d rounds at 320 and 40 MHz, twice",
                   refresh_cfg.refi_unit, programmed_trefi_ns() / 8.0, refresh_cfg.postpone_limit,
                   refresh_cfg.pullin_limit, power_cfg.sr_idle, refresh_grace_ns, rounds_320, rounds_40));
    round = 0;
    for (int leg = 0; leg < 4; leg++) begin
      int rounds;
      if (points[leg] != point_now) soak_switch(points[leg]);
      rounds = (points[leg] == 0) ? rounds_320 : rounds_40;
      for (int i = 0; i < rounds; i++) begin
        soak_wait_sr(reached);
        check(reached, $sformatf("round %0d: not every rank in self-refresh within 30 us", round));
        if (!reached) return;
        repeat ($urandom_range(16, 1)) @(posedge tb.clk);
        wakes.delete();
        for (int c = 0; c < num_channels; c++) begin
          for (int r = 0; r < num_ranks; r++) begin
            bsl_axi_txn t;
            soak_wake(c, r, round * 8 + c * 2 + r, t);
            if (t != null) wakes.push_back(t);
          end
        end
        foreach (wakes[k]) wait_done(wakes[k], 20000);
        if (round % SOAK_SR_PRINT == 0) print_debts($sformatf("round %0d at point %0d", round, point_now));
        require_clean($sformatf("round %0d", round));
        soak_burst(1);
        round++;
      end
    end
    soak_switch(0);
    soak_burst(1);
    print_debts("end");

    // Every rank went through the rounds and the switches
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        check(soak_sre[c][r] >= SOAK_SR_ROUNDS, $sformatf("channel %0d rank %0d entered self-refresh %0d times",
                                                          c, r, soak_sre[c][r]));
      end
    end
    note($sformatf("SRX split from %0.1f to %0.1f ns after the resumed tick's period start",
                   soak_srx_late_least, soak_srx_late_most));
    check(soak_lone_exits == 0, $sformatf("%0d self-refresh exits with no traffic, wake or switch for the rank",
                                          soak_lone_exits));
    require_clean("after the self-refresh soak");
  endtask

  // Reference resets

  // Reference resets of several lengths in mid-traffic at 320 and 40 MHz,
  // each followed by idle time in which refresh pulls in to its limit
  task test_soak_ref_fault();
    int lengths[16] = '{1, 2, 3, 5, 8, 13, 21, 34, 55, 89, 144, 4, 7, 40, 100, 200};
    logic [APB_DATA_W-1:0] status;
    switch_setup(1, 2, 2);
    soak_watch();
    reg_write(REG_IRQ_ENABLE, irq_enable | 32'h1);
    note($sformatf("per-bank refresh, refi_unit %0d (a unit is %0.1f ns at 1x), limits +%0d -%0d, device grace %0.1f ns",
                   refresh_cfg.refi_unit, programmed_trefi_ns() / 8.0, refresh_cfg.postpone_limit,
                   refresh_cfg.pullin_limit, refresh_grace_ns));
    for (int k = 0; k < SOAK_REF_RESETS; k++) begin
      int ticks;
      if (k == SOAK_REF_RESETS / 2) run_switch(3, 0, 60000.0);
      ticks = lengths[k % 16];
      clear_irq(32'h1);
      traffic_begin(4);
      wait_ns(300.0 + real'($urandom_range(1000, 0)));
      reference_reset(1);
      wait_ns(REF_TICK_NS * real'(ticks) - 20.0);
      reference_reset(0);
      wait_ns(500.0);
      traffic_end();
      drain(40000);
      read_irq_status(status);
      check(status[0], $sformatf("reset %0d: IRQ_STATUS.REF_FAULT not set after a reference reset of %0d ticks",
                                 k, ticks));
      wait_ns(1500.0);
      print_debts($sformatf("after reference reset %0d of %0d ticks at point %0d", k, ticks, point_now));
      require_clean($sformatf("after reference reset %0d", k));
    end
    run_switch(0, 0, 60000.0);
    print_debts("end");
  endtask

  // Refresh miss

  // Random reads from every best-effort port to one rank of channel 0 and to
  // every rank of the other channel
  task soak_reads_begin(int rank);
    soak_traffic_rank = rank;
    soak_traffic_on = 1;
    if (soak_traffic_running) return;
    soak_traffic_running = 1;
    for (int p = 1; p < num_ports; p++) masters[p].max_reads = SOAK_OUTSTANDING;
    fork
      begin
        while (soak_traffic_on) begin
          for (int p = 1; p < num_ports; p++) begin
            if (masters[p].ar_q.size() < 6) begin
              int c;
              int r;
              c = (p == 1) ? num_channels - 1 : 0;
              r = (c == 0) ? soak_traffic_rank : $urandom_range(num_ranks - 1, 0);
              void'(read_block(p, dram_addr(c, r, $urandom_range(7, 0), 300 + $urandom_range(255, 0),
                                            64 * $urandom_range(31, 0)), 64, $urandom_range(3, 0)));
            end
          end
          @(posedge tb.clk);
        end
        soak_traffic_running = 0;
      end
    join_none
  endtask

  task soak_reads_end();
    soak_traffic_on = 0;
    while (soak_traffic_running) @(posedge tb.clk);
  endtask

  // MR4 code of the device model of channel 0 alone, with the rate that the
  // model takes at its next readout
  task soak_code_now(logic [7:0] code, int shift);
    tb.dev_temp_code = code;
    tb.dev_temp_shift = '{default: shift};
    tb.dev_temp_channels = MAX_CHANNELS'(1);
    tb.dev_temp_load = 1'b1;
    #1ps;
    tb.dev_temp_load = 1'b0;
  endtask

  // Give each MR4 poll of channel 0 the code of its rank: hot for rank 0
  // while soak_hot is set, nominal otherwise. The model reads the code when
  // the PHY model hands it an MRR, at the clock edge that ends the MRR's DFI
  // cycle, and an MRR decided in cycle D reaches the DFI in cycle D + 2. The
  // code therefore follows the oldest decided MRR not yet on the DFI, or else
  // the MRR request that the refresh unit presents, and changes just after a
  // clock edge.
  task soak_watch_codes();
    if (soak_code_watching) return;
    soak_code_watching = 1;
    fork
      forever begin
        maint_req_t req;
        bit acked;
        int want;
        logic [7:0] code;
        @(posedge tb.clk);
        req = tb.refresh_req[0];
        acked = tb.refresh_ack[0];
        for (int phase = 0; phase < NUM_PHASES; phase++) begin
          dfi_cmd_t cmd;
          cmd = tb.cmd[0][phase];
          if (cmd.cmd == CMD_MRR && cmd.mr_addr == 4) begin
            int rank;
            rank = cmd.cs[0] ? 0 : 1;
            if (rank == 0 && soak_code_now_value == 8'h05) soak_hot_reads++;
            if (rank == 1 && soak_code_now_value == 8'h03) soak_cool_reads++;
            if (soak_decided.size() == 0 || soak_decided[0] != rank) soak_code_slips++;
            while (soak_decided.size() != 0 && soak_decided[0] != rank) void'(soak_decided.pop_front());
            if (soak_decided.size() != 0) void'(soak_decided.pop_front());
          end
        end
        if (acked && req.valid && req.cmd == CMD_MRR) soak_decided.push_back(req.cs[0] ? 0 : 1);
        want = -1;
        if (soak_decided.size() != 0) want = soak_decided[0];
        else if (req.valid && req.cmd == CMD_MRR && !acked) want = req.cs[0] ? 0 : 1;
        if (want < 0) continue;
        code = (want == 0 && soak_hot) ? 8'h05 : 8'h03;
        if (code == soak_code_now_value) continue;
        #1ps;
        soak_code_now(code, (code == 8'h05) ? 2 : 0);
        soak_code_now_value = code;
      end
    join_none
  endtask

  // Rank 0 of channel 0 reads a hot MR4 code at 40 MHz with rfcab at its
  // largest value, so that no refresh mode keeps pace with it at 4x, while
  // random reads to rank 1 take its refreshes to the limit class and keep the
  // in-flight read slots of the channel busy. With refi_unit 160, rfcab is
  // just below eight units at 1x, so rank 1 keeps pace by either mode.
  task test_soak_ref_miss();
    timing_t t;
    int bound;
    int interval_cycles;
    int limit_before;
    int mrr_before;
    int refab_before;
    bit seen_bit;
    real stop_at;
    logic [APB_DATA_W-1:0] status;
    logic [7:0] info;
    logic [1:0] port;
    go_to_point(3);
    soak_watch();
    watch_commands();
    watch_limit();
    soak_watch_codes();
    t = refresh_set(3, 20, 0, (1 << T_RFCAB_W) - 1);
    commit_set(3, t);
    reg_write(REG_IRQ_ENABLE, irq_enable | (32'h1 << IRQ_REFRESH_MISS));
    clear_irq('1);
    run_switch(0, 0, 60000.0);
    run_switch(3, 0, 60000.0);
    interval_cycles = int'($ceil(real'(refresh_cfg.temp_interval) * REF_TICK_NS / 25.0)) + 1;
    bound = poll_miss_bound(t);
    note($sformatf("rfcab %0d and pbr2pbr %0d tCK at 40 MHz, refi_unit %0d, limits +%0d -%0d, MR4 polled every %0d ticks (%0d cycles), poll bound %0d cycles",
                   t.rfcab, t.pbr2pbr, refresh_cfg.refi_unit, refresh_cfg.postpone_limit, refresh_cfg.pullin_limit,
                   refresh_cfg.temp_interval, interval_cycles, bound));

    // Take rank 1 to its limit class under random reads
    soak_reads_begin(1);
    stop_at = tb.now_ns + 150000.0;
    while (limit_raised[1].size() == 0 && tb.now_ns < stop_at) wait_ns(500.0);
    note($sformatf("first limit-class refresh of rank 1 %0s, device debt %0.2f units",
                   limit_raised[1].size() == 0 ? "not seen in 150 us" : "seen", device_debt(0, 1)));

    // Hot code for rank 0 from the next poll on
    soak_hot = 1;
    wait_irq_bit(IRQ_REFRESH_MISS, real'(3 * interval_cycles) * 25.0, seen_bit, status);
    check(seen_bit, "IRQ_STATUS.REF_MISS not set within three poll intervals of the hot code");
    check(!seen_bit || tb.irq === 1'b1, "interrupt output low with REF_MISS set and enabled");
    read_error_info(IRQ_REFRESH_MISS, info, port);
    begin
      logic [APB_DATA_W-1:0] channel_word;
      reg_read(REG_ERR_BASE + APB_ADDR_W'(8 * IRQ_REFRESH_MISS), channel_word);
      check(channel_word == 0, $sformatf("REF_MISS capture ADDR reads %0d, expected channel 0", channel_word));
    end
    note($sformatf("IRQ_STATUS 0x%08h, REF_MISS capture rank %0d shift %0d", status, port, int'($signed(info))));
    check(port == 2'd0, $sformatf("REF_MISS capture PORT reads %0d, expected rank 0", port));
    check(int'($signed(info)) == 2, $sformatf("REF_MISS capture INFO reads shift %0d, expected 2", int'($signed(info))));
    clear_irq(32'h1 << IRQ_REFRESH_MISS);

    // Polls in the miss
    soak_watch_left(0, 1);
    limit_before = limit_raised[1].size();
    mrr_before = seen_mrr[0][0].size();
    refab_before = seen_refab[0][0];
    for (int i = 0; i < SOAK_MISS_POLLS; i++) begin
      int polled;
      polled = seen_mrr[0][0].size();
      // A poll in refresh miss is decided within about 3,100 open ticks and
      // three times 11.4 us of falling due when both other items of the
      // channel hold the late window first (specification, Poll in refresh
      // miss)
      stop_at = tb.now_ns + real'(2 * interval_cycles) * 25.0 + 3100.0 * 40.69 + 3.0 * 11400.0;
      while (seen_mrr[0][0].size() == polled && tb.now_ns < stop_at) @(posedge tb.clk);
      check(seen_mrr[0][0].size() != polled,
            $sformatf("poll %0d: no MR4 poll of rank 0 within two intervals, the late window and the bound", i));
      note($sformatf("poll %0d: rank 1 device debt %0.2f, least time left %0.1f ns, highest debt %0.2f, %0d limit-class refreshes of rank 1, %0d REFAB of rank 0",
                     i, device_debt(0, 1), soak_left_least, soak_debt_most, limit_raised[1].size() - limit_before,
                     seen_refab[0][0] - refab_before));
    end
    wait_ns(2000.0);
    read_irq_status(status);
    check(!status[IRQ_REFRESH_MISS], "REF_MISS raised again while the rank stayed in refresh miss");

    // Rank 0 stays at 4x and rank 1 at 1x
    for (int r = 0; r < num_ranks; r++) begin
      logic [APB_DATA_W-1:0] value;
      reg_read(REG_REF_STATUS + APB_ADDR_W'(4 * r), value);
      check(int'($signed(value[10:8])) == (r == 0 ? 2 : 0),
            $sformatf("rank %0d at shift %0d after the polls", r, int'($signed(value[10:8]))));
    end
    soak_reads_end();
    drain(100000);
    note($sformatf("%0d hot readouts of rank 0 and %0d nominal readouts of rank 1, %0d MRRs out of decision order",
                   soak_hot_reads, soak_cool_reads, soak_code_slips));
    check(seen_mrr[0][0].size() - mrr_before >= SOAK_MISS_POLLS,
          $sformatf("%0d MR4 polls of rank 0 on the DFI in the miss", seen_mrr[0][0].size() - mrr_before));
    check(limit_raised[1].size() - limit_before > 0, "no limit-class refresh of rank 1 during the polls");
    note($sformatf("rank 1 beside the refresh miss: least device time left %0.1f ns, highest device debt %0.2f units",
                   soak_left_least, soak_debt_most));
    print_debts("end");
  endtask

endclass
