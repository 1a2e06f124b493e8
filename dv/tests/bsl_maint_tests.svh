// Refresh, power-state, power-up and PHY window tests

class bsl_maint_tests extends bsl_spacing_tests;

  // Device model rule indices, in the order of its rule table
  localparam int RULE_RFCPB = 11;
  localparam int RULE_PBR2PBR = 12;
  localparam int RULE_RFCAB = 13;
  localparam int RULE_XP = 22;
  localparam int RULE_CKE = 23;
  localparam int RULE_SR = 24;
  localparam int RULE_XSR = 25;
  localparam int RULE_MRW = 26;
  localparam int RULE_MRD = 27;
  localparam int RULE_MRR = 28;
  localparam int RULE_ZQCAL = 29;
  localparam int RULE_ZQLAT = 30;

  // Error capture sources
  localparam int ERR_SOURCE_INIT_TIMEOUT = 2;
  localparam int ERR_SOURCE_TRAIN_FAIL = 3;
  localparam int ERR_SOURCE_PHY = 4;
  localparam int ERR_SOURCE_WINDOW = 8;

  // Maintenance commands seen on the DFI, in controller cycles
  longint unsigned seen_mrr[MAX_CHANNELS][MAX_RANKS][$];
  longint unsigned seen_zq[MAX_CHANNELS][MAX_RANKS][$];
  longint unsigned seen_sre[MAX_CHANNELS][MAX_RANKS][$];
  longint unsigned seen_pde[MAX_CHANNELS][MAX_RANKS][$];
  int              seen_refpb[MAX_CHANNELS][MAX_RANKS];
  int              seen_refab[MAX_CHANNELS][MAX_RANKS];
  int              seen_kind[cmd_e];
  int              refpb_bank[MAX_CHANNELS][MAX_RANKS][NUM_BANKS];
  int              srx_phase[NUM_PHASES];
  bit              watching;

  // Background traffic
  bit              traffic_on;
  int              traffic_gap;

  // Audio read watch of test_audio_refpb_bank. Variables that a forked process
  // shares with its task are class members, because some simulators give a
  // fork..join_none its own copy of the task's locals.
  bit              refpb_watch_stop;
  bit              refpb_watch_waiting;
  bsl_axi_txn      refpb_watch_read;

  // Device refresh debt extremes since the last clear
  int              debt_low;
  int              debt_high;

  // Audio reads that a sweep must land beside an undecided maintenance request
  localparam int SWEEP_HITS = 3;

  // Launch offsets that the self-refresh entry sweep steps through, and the
  // shortest tSR that a read launched at the entry decision still meets
  localparam int SR_SWEEP_OFFSETS = 4;
  localparam int SR_AIM_LATE_TCK = 16;

  // Launch offsets that the power-down entry sweep steps through, and its passes
  localparam int PD_SWEEP_OFFSETS = 4;
  localparam int PD_SWEEP_PASSES = 6;

  // Maintenance requests of channel 0 over the last PROBE_DEPTH cycles
  localparam int PROBE_DEPTH = 8192;

  typedef struct {
    longint unsigned cycle;
    maint_req_t      refresh;
    bit              refresh_ack;
    maint_req_t      power;
    bit              power_ack;
    bit              sr_want;
    bit              round_done;
  } probe_t;

  probe_t          probe_log[PROBE_DEPTH];
  bit              probe_watching;
  int              launch_bank;
  longint unsigned launch_cycle;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  // A maintenance test always runs the power-up sequence and refresh accounting
  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    if (base.len() < 6 || base.substr(0, 5) != "maint_") return;
    power_up_mode = 1;
    refresh_check_mode = 1;
    case (base)
      "maint_refresh_temps", "maint_refresh_allbank": begin
        refresh_cfg.temp_interval = 24'd100;
        refresh_cfg.escalate_wait = 16'd50;
        refresh_cfg.per_bank = base == "maint_refresh_temps";
      end
      "maint_refresh_limits_low": begin
        refresh_cfg.per_bank = 1'b0;
        refresh_cfg.postpone_limit = 7'd8;
        refresh_cfg.pullin_limit = 7'd8;
      end
      "maint_refresh_limits_high": begin
        refresh_cfg.per_bank = 1'b0;
        refresh_cfg.postpone_limit = 7'd127;
        refresh_cfg.pullin_limit = 7'd127;
      end
      "maint_refresh_power", "maint_sr_audio_entry", "maint_sr_phase", "maint_sr_phase_two": begin
        power_cfg.pd_enable = 1'b1;
        power_cfg.pd_idle = 12'd16;
        power_cfg.sr_enable = 1'b1;
        power_cfg.sr_idle = 20'd24;
      end
      "maint_polling_saturated": begin
        refresh_cfg.temp_interval = 24'd200;
        refresh_cfg.zq_interval = 28'd1000;
        refresh_cfg.escalate_wait = 16'd50;
      end
      "maint_power_up_full": init_cfg = bsl_cfg_pkg::INIT_CFG_DEFAULT;
      "maint_training_pass": begin
        init_cfg.train_enable = 8'hff;
        init_mrw = '{'{mr_addr: 6'd1, mr_data: 8'h34, wait_cycles: 8'd0},
                     '{mr_addr: 6'd2, mr_data: 8'h1b, wait_cycles: 8'd3},
                     '{mr_addr: 6'd3, mr_data: 8'h31, wait_cycles: 8'd0},
                     '{mr_addr: 6'd11, mr_data: 8'h00, wait_cycles: 8'd0}};
      end
      "maint_update_windows", "maint_update_debt_limit": begin
        init_cfg.ctrlupd_enable = 1'b1;
        init_cfg.ctrlupd_interval = 24'd400;
        init_cfg.update_max = 8'd20;
        if (base == "maint_update_debt_limit") begin
          refresh_cfg.per_bank = 1'b0;
          refresh_cfg.postpone_limit = 7'd16;
        end
      end
      default: ;
    endcase
  endfunction

  // Select a test of this class by its base name
  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "maint_refresh_temps":       test_refresh_temps();
      "maint_refresh_allbank":     test_refresh_temps();
      "maint_refresh_limits_low":  test_refresh_limits();
      "maint_refresh_limits_high": test_refresh_limits();
      "maint_refresh_power":       test_refresh_power();
      "maint_refresh_ref_reset":   test_refresh_ref_reset();
      "maint_min_spacing_low":     test_maint_spacing(0);
      "maint_min_spacing_high":    test_maint_spacing(1);
      "maint_audio_latency":       test_r6_audio_latency(cycles > 0 ? cycles : 40000);
      "maint_util_seq":            test_util_seq(cycles > 0 ? cycles : 4096);
      "maint_util_mix":            test_util_mix(cycles > 0 ? cycles : 8000);
      "maint_audio_refpb_bank":    test_audio_refpb_bank();
      "maint_sr_audio_entry":      test_sr_audio_entry();
      "maint_sr_phase":            test_sr_phase(1);
      "maint_sr_phase_two":        test_sr_phase(2);
      "maint_polling_saturated":   test_polling_saturated();
      "maint_power_up":            test_power_up(0);
      "maint_power_up_switch":     test_power_up(1);
      "maint_power_up_full":       test_power_up_full();
      "maint_training_pass":       test_training_pass();
      "maint_training_fail":       test_training_fail();
      "maint_training_timeout":    test_training_timeout();
      "maint_phy_error":           test_phy_error();
      "maint_update_windows":      test_update_windows();
      "maint_update_debt_limit":   test_update_debt_limit();
      default: super.run_more(base, cycles, found);
    endcase
  endtask

  // Shared pieces

  // Record the maintenance commands on every channel from now on
  task watch_commands();
    if (watching) return;
    watching = 1;
    fork
      forever begin
        @(posedge tb.clk);
        for (int c = 0; c < num_channels; c++) begin
          for (int phase = 0; phase < NUM_PHASES; phase++) begin
            dfi_cmd_t cmd;
            cmd = tb.cmd[c][phase];
            if (cmd.cmd == CMD_NOP) continue;
            seen_kind[cmd.cmd] = seen_kind.exists(cmd.cmd) ? seen_kind[cmd.cmd] + 1 : 1;
            if (c == 0 && cmd.cmd == CMD_SRX) srx_phase[phase]++;
            for (int r = 0; r < num_ranks; r++) begin
              if (!cmd.cs[r]) continue;
              case (cmd.cmd)
                CMD_MRR:     if (cmd.mr_addr == 4) seen_mrr[c][r].push_back(tb.cycle);
                CMD_ZQSTART: seen_zq[c][r].push_back(tb.cycle);
                CMD_SRE:     seen_sre[c][r].push_back(tb.cycle);
                CMD_PDE:     seen_pde[c][r].push_back(tb.cycle);
                CMD_REFAB:   seen_refab[c][r]++;
                CMD_REFPB: begin
                  seen_refpb[c][r]++;
                  refpb_bank[c][r][cmd.bank]++;
                end
                default: ;
              endcase
            end
          end
        end
      end
    join_none
  endtask

  // Record the refresh and power requests of channel 0 every cycle. The
  // probes read zero on the synthesized netlist, so a sweep finds no request there.
  task watch_probes();
    if (probe_watching) return;
    probe_watching = 1;
    fork
      forever begin
        probe_t entry;
        @(posedge tb.clk);
        entry.cycle = tb.cycle;
        entry.refresh = tb.refresh_req[0];
        entry.refresh_ack = tb.refresh_ack[0];
        entry.power = tb.power_req[0];
        entry.power_ack = tb.power_ack[0];
        entry.sr_want = tb.sr_want[0];
        entry.round_done = tb.round_done[0];
        probe_log[tb.cycle % PROBE_DEPTH] = entry;
      end
    join_none
  endtask

  // Match a request against a kind, class, rank and bank (any bank if negative)
  function bit request_matches(maint_req_t req, cmd_e kind, maint_prio_e prio, int rank, int bank);
    bit same_kind;
    same_kind = (req.cmd == kind) || (kind == CMD_ZQSTART && req.cmd == CMD_ZQLATCH);
    return req.valid && same_kind && req.cs[rank] && req.prio == prio && (bank < 0 || int'(req.bank) == bank);
  endfunction

  // Whether a matching request was up in a cycle, and whether it was decided then
  function bit probe_up(cmd_e kind, maint_prio_e prio, int rank, int bank, longint unsigned at, output bit acked);
    probe_t entry;
    bit power;
    entry = probe_log[at % PROBE_DEPTH];
    acked = 0;
    if (entry.cycle != at) return 0;
    power = kind inside {CMD_SRE, CMD_PDE};
    acked = power ? entry.power_ack : entry.refresh_ack;
    return request_matches(power ? entry.power : entry.refresh, kind, prio, rank, bank);
  endfunction

  // Cycle in which a matching request that is up in a given cycle was
  // decided, or 0 if it was withdrawn first
  function longint unsigned probe_decided(cmd_e kind, maint_prio_e prio, int rank, longint unsigned from);
    for (longint unsigned at = from; at < from + PROBE_DEPTH / 2 && at < tb.cycle; at++) begin
      bit acked;
      if (!probe_up(kind, prio, rank, -1, at, acked)) return 0;
      if (acked) return at;
    end
    return 0;
  endfunction

  // A read accepted in a cycle in which a matching request waits undecided,
  // or in the cycle before one is raised, arrives before its decision
  function bit probe_hit(cmd_e kind, maint_prio_e prio, int rank, int bank, longint unsigned accepted);
    bit acked;
    bit up_now;
    bit up_next;
    up_now = probe_up(kind, prio, rank, bank, accepted, acked);
    if (up_now) return !acked;
    up_next = probe_up(kind, prio, rank, bank, accepted + 1, acked);
    return up_next;
  endfunction

  function int seen(cmd_e kind);
    return seen_kind.exists(kind) ? seen_kind[kind] : 0;
  endfunction

  // Track the extremes of the device models' refresh debt
  task watch_debt();
    debt_low = 0;
    debt_high = 0;
    fork
      forever begin
        @(posedge tb.clk);
        for (int c = 0; c < num_channels; c++) begin
          for (int r = 0; r < num_ranks; r++) begin
            if (tb.dev_refresh_debt[c][r] < debt_low) debt_low = tb.dev_refresh_debt[c][r];
            if (tb.dev_refresh_debt[c][r] > debt_high) debt_high = tb.dev_refresh_debt[c][r];
          end
        end
      end
    join_none
  endtask

  // Random 64-byte traffic from every best-effort port until traffic_stop, with
  // traffic_gap idle cycles between requests of a port
  task traffic_start(int gap = 0);
    traffic_on = 1;
    traffic_gap = gap;
    for (int p = 1; p < num_ports; p++) begin
      masters[p].max_reads = 8;
      masters[p].max_writes = 8;
    end
    fork
      while (traffic_on) begin
        for (int p = 1; p < num_ports; p++) begin
          if (masters[p].ar_q.size() + masters[p].aw_q.size() < 4) begin
            logic [AXI_ADDR_W-1:0] a;
            a = dram_addr($urandom_range(num_channels - 1, 0), $urandom_range(num_ranks - 1, 0),
                          $urandom_range(7, 0), $urandom_range(255, 0), 64 * $urandom_range(31, 0));
            if ($urandom_range(2, 0) == 0) void'(write_block(p, a, 64, $urandom_range(3, 0)));
            else void'(read_block(p, a, 64, $urandom_range(3, 0)));
          end
        end
        repeat (1 + traffic_gap) @(posedge tb.clk);
      end
    join_none
  endtask

  task traffic_stop();
    traffic_on = 0;
    drain(100000);
  endtask

  // Per-bank units a rank has paid, from the commands seen
  function int paid_units(int c, int r);
    return seen_refpb[c][r] + NUM_BANKS * seen_refab[c][r];
  endfunction

  function void report_refresh(string what);
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        note($sformatf("%s: channel %0d rank %0d, %0d REFPB and %0d REFAB, device debt %0d",
                       what, c, r, seen_refpb[c][r], seen_refab[c][r], tb.dev_refresh_debt[c][r]));
      end
    end
  endfunction

  // Require the device models to report no violation so far
  function void require_clean(string what);
    for (int c = 0; c < num_channels; c++) begin
      check(tb.dev_violations[c] == 0, $sformatf("%s: device model on channel %0d reports %0d violations",
                                                 what, c, tb.dev_violations[c]));
    end
  endfunction

  // Exact-minimum hits of one device rule, summed over channels
  function int hits(int rule);
    int total;
    total = 0;
    for (int c = 0; c < num_channels; c++) total += int'(tb.dev_min_hits[c][rule]);
    return total;
  endfunction

  // Wait for the controller's status to show an event, or give up after limit_ns
  task wait_irq_bit(int bit_index, real limit_ns, output bit seen_bit, output logic [APB_DATA_W-1:0] status);
    real stop_at;
    stop_at = tb.now_ns + limit_ns;
    do begin
      read_irq_status(status);
    end while (!status[bit_index] && tb.now_ns < stop_at);
    seen_bit = status[bit_index];
  endtask

  // Refresh accounting

  // Temperature steps through every rate while traffic runs, polled every 4 us
  task test_refresh_temps();
    logic [7:0] codes[$] = '{8'h03, 8'h05, 8'h01, 8'h04, 8'h02, 8'h06, 8'h03};
    watch_commands();
    watch_debt();
    note($sformatf("%s refresh, temperature polled every %0d ticks, escalated after %0d",
                   refresh_cfg.per_bank ? "per-bank" : "all-bank", refresh_cfg.temp_interval,
                   refresh_cfg.escalate_wait));
    traffic_start(6);
    foreach (codes[i]) begin
      device_temperature(codes[i]);
      wait_ns(30000.0);
      for (int c = 0; c < num_channels; c++) begin
        for (int r = 0; r < num_ranks; r++) begin
          logic [APB_DATA_W-1:0] value;
          int shift;
          void'(temp_shift(codes[i], shift));
          reg_read(REG_REF_STATUS + APB_ADDR_W'(8 * c + 4 * r), value);
          note($sformatf("code 0x%02h: channel %0d rank %0d REF_STATUS 0x%08h", codes[i], c, r, value));
          check(value[23:16] == codes[i], $sformatf("rank %0d readout 0x%02h, code 0x%02h", r, value[23:16], codes[i]));
          check(int'($signed(value[10:8])) == shift, $sformatf("rank %0d shift %0d, expected %0d", r,
                int'($signed(value[10:8])), shift));
        end
      end
      require_clean($sformatf("after code 0x%02h", codes[i]));
    end
    traffic_stop();
    report_refresh("temperature steps");
    note($sformatf("device debt ranged from %0d to %0d", debt_low, debt_high));
    check(seen(CMD_MRR) > 0, "no MRR of MR4 seen");
  endtask

  // Debt driven to the pull-in limit while idle, then to the postponement limit
  // under saturating traffic, in all-bank mode
  task test_refresh_limits();
    real unit_ns;
    watch_commands();
    watch_debt();
    unit_ns = programmed_trefi_ns() / 8.0;
    note($sformatf("idle for %0d units to reach the pull-in limit %0d", refresh_cfg.pullin_limit + 16,
                   refresh_cfg.pullin_limit));
    wait_ns(unit_ns * real'(refresh_cfg.pullin_limit + 16));
    measure("lowest device debt while idle", real'(debt_low), "units", "<=", real'(-int'(refresh_cfg.pullin_limit) + 8));
    check(debt_low <= -int'(refresh_cfg.pullin_limit) + 8, "pull-in never came near its limit");
    debt_high = 0;
    note($sformatf("saturating traffic for %0d units to reach the postponement limit %0d",
                   2 * refresh_cfg.postpone_limit + 32, refresh_cfg.postpone_limit));
    traffic_start(0);
    wait_ns(unit_ns * real'(2 * refresh_cfg.postpone_limit + 32));
    traffic_stop();
    measure("highest device debt under traffic", real'(debt_high), "units", ">=", real'(int'(refresh_cfg.postpone_limit) - 8));
    report_refresh("limits");
  endtask

  // Bursts of traffic between idle gaps long enough for power-down and self-refresh
  task test_refresh_power();
    int gaps_ns[$] = '{300, 600, 1200, 2500, 4000, 1100, 1300, 6000};
    watch_commands();
    note("traffic bursts with idle gaps, power-down after 16 cycles, self-refresh after 24 ticks");
    for (int round = 0; round < 24; round++) begin
      for (int k = 0; k < 12; k++) begin
        logic [AXI_ADDR_W-1:0] a;
        a = dram_addr($urandom_range(num_channels - 1, 0), $urandom_range(num_ranks - 1, 0),
                      $urandom_range(7, 0), $urandom_range(255, 0), 64 * $urandom_range(31, 0));
        if (k % 3 == 0) void'(write_block(be_port(k), a, 64, 1));
        else void'(read_block(be_port(k), a, 64, 1));
      end
      drain(50000);
      wait_ns(real'(gaps_ns[round % gaps_ns.size()]));
    end

    // Back-to-back self-refresh periods, each woken by one read
    note("short self-refresh periods, each ended by one read");
    for (int k = 0; k < 8; k++) begin
      bsl_axi_txn r;
      wait_ns(1.1 * REF_TICK_NS * real'(power_cfg.sr_idle) + 400.0);
      r = read_block(be_port(k), dram_addr(0, 0, k, 40, 0), 64, 2);
      wait_done(r, 20000);
    end
    report_refresh("power states");
    note($sformatf("PDE %0d, PDX %0d, SRE %0d, SRX %0d", seen(CMD_PDE), seen(CMD_PDX), seen(CMD_SRE), seen(CMD_SRX)));
    check(seen(CMD_PDE) > 0, "no power-down entry seen");
    check(seen(CMD_SRE) >= 8, $sformatf("%0d self-refresh entries, expected at least 8", seen(CMD_SRE)));
  endtask

  // Reference domain reset alone twice in mid-traffic
  task test_refresh_ref_reset();
    watch_commands();
    traffic_start(4);
    for (int k = 0; k < 2; k++) begin
      wait_ns(15000.0);
      reference_reset(1);
      wait_ns(5000.0);
      reference_reset(0);
      require_clean($sformatf("after reference reset %0d", k));
    end
    wait_ns(30000.0);
    traffic_stop();
    report_refresh("reference resets");
  endtask

  // Minimum spacing of the maintenance constraints

  function timing_t maint_timing(bit largest);
    timing_t t;
    t = TIMING_DEFAULT;
    if (largest) begin
      t.rfcab = '1;
      t.rfcpb = '1;
      t.pbr2pbr = '1;
      t.xp = '1;
      t.cke = '1;
      t.xsr = '1;
      t.sr = '1;
      t.mrw = '1;
      t.mrd = '1;
      t.mrr = '1;
      t.zqcal = '1;
      t.zqlat = '1;
    end else begin
      t.rfcab = 4;
      t.rfcpb = 4;
      t.pbr2pbr = 4;
      t.xp = 4;
      t.cke = 4;
      t.xsr = 4;
      t.sr = 4;
      t.mrw = 4;
      t.mrd = 4;
      t.mrr = 4;
      t.zqcal = 4;
      t.zqlat = 4;
    end
    return t;
  endfunction

  // Point 1 carries the set under test and a four-entry MRW table with no waits
  task test_maint_spacing(bit largest);
    timing_t t;
    bsl_cfg_pkg::mrw_entry_t entries[$];
    int rules[$] = '{RULE_RFCAB, RULE_RFCPB, RULE_PBR2PBR, RULE_XP, RULE_CKE, RULE_SR, RULE_XSR,
                     RULE_MRW, RULE_MRD, RULE_MRR, RULE_ZQCAL, RULE_ZQLAT};
    string names[$] = '{"rfcab", "rfcpb", "pbr2pbr", "xp", "cke", "sr", "xsr", "mrw", "mrd",
                        "mrr", "zqcal", "zqlat"};
    int mrd_before;
    watch_commands();
    t = maint_timing(largest);
    for (int i = 0; i < 4; i++) entries.push_back('{mr_addr: 6'(10 + i), mr_data: 8'(i), wait_cycles: 8'd0});
    commit_timing(1, t);
    program_point(1, 1'b0, entries);
    note($sformatf("switch to point 1 with the maintenance constraints at their %s values",
                   largest ? "largest" : "smallest"));
    switch_to(1, t);

    // All-bank refresh under traffic
    refresh_cfg.per_bank = 1'b0;
    refresh_cfg.temp_interval = 24'd60;
    refresh_cfg.zq_interval = 28'd300;

    // Escalate soon, so that a ZQ latch closes a rank with queued work and
    // the next ACT waits for exactly tZQLAT
    refresh_cfg.escalate_wait = 16'd8;
    program_refresh();
    traffic_start(2);
    wait_ns(25000.0);

    // Per-bank refresh under traffic, then idle pull-in
    refresh_cfg.per_bank = 1'b1;
    program_refresh();
    wait_ns(25000.0);
    traffic_stop();
    wait_ns(20000.0);

    // Power-down and self-refresh, each read arriving one cycle later than the
    // last after the previous one completes, across both idle timers. Audio
    // reads wake a rank as their address arrives, so every other read is one.
    power_cfg.pd_enable = 1'b1;
    power_cfg.pd_idle = 12'd8;
    power_cfg.sr_enable = 1'b1;
    power_cfg.sr_idle = 20'd12;
    program_power();
    for (int k = 0; k < 320; k++) begin
      bsl_axi_txn r;
      r = read_block(k % 2 == 0 ? 0 : be_port(k), dram_addr(0, 0, k % 8, 60, 0), 64, 1);
      wait_done(r, 20000);
      repeat (k / 2) @(posedge tb.clk);
    end

    // Audio reads around a self-refresh entry, so that SRX follows at tSR
    sr_entry_sweep(RULE_SR);

    // Audio reads around a power-down entry, so that PDX follows at tCKE.
    // Self-refresh is off meanwhile, so that every entry is a power-down.
    power_cfg.sr_enable = 1'b0;
    program_power();
    pd_entry_sweep(RULE_CKE);
    power_cfg.sr_enable = 1'b1;
    program_power();

    // Switch away and back twice with traffic queued, for MRW and tMRD
    traffic_start(0);
    for (int k = 0; k < 2; k++) begin
      switch_to(0, TIMING_DEFAULT);
      wait_ns(2000.0);
      switch_to(1, t);
      wait_ns(2000.0);
    end
    traffic_stop();
    power_cfg = bsl_cfg_pkg::POWER_CFG_DEFAULT;
    program_power();
    drain();
    quiesce();

    // Restart the debt at zero for an idle pull-in with tRRD at its smallest
    // as well. Per-bank refreshes of two banks also keep tRRD, so with the
    // nominal tRRD tpbR2pbR binds only when a new round starts on the bank
    // that ended the last one.
    if (!largest && hits(RULE_PBR2PBR) == 0) begin
      timing_t pull_set;
      pull_set = t;
      pull_set.rrd = 4;
      commit_timing(0, pull_set);
      switch_to(0, pull_set);
      refresh_cfg.enable = 1'b0;
      program_refresh();
      refresh_cfg.enable = 1'b1;
      program_refresh();
      device_refresh_start();
      note("idle per-bank pull-in from zero debt with tRRD of 4 tCK");
      wait_ns(10000.0);
    end

    // Calibrate often under traffic until a command follows a ZQ latch at
    // exactly tZQLAT, which the traffic phases above reach only by chance
    if (hits(RULE_ZQLAT) == 0) begin
      refresh_cfg.zq_interval = 28'd40;
      program_refresh();
      note("ZQ calibration every 40 ticks under traffic until a command meets tZQLAT exactly");
      traffic_start(2);
      for (int k = 0; k < 50 && hits(RULE_ZQLAT) == 0; k++) wait_ns(2000.0);
      traffic_stop();
      drain();
      quiesce();
    end

    // Power up again with a table of no waits, so that ZQ start follows the
    // last MRW as soon as tMRD allows. A controller reset brings back the
    // reset timing sets, so this tMRD is the reset value.
    mrd_before = hits(RULE_MRD);
    init_mrw = entries;
    controller_reset(16, 0);
    load_device_timing(TIMING_DEFAULT);
    timing = TIMING_DEFAULT;
    power_up();
    note($sformatf("mrd: %0d commands at exactly the minimum of %0d tCK in power-up",
                   hits(RULE_MRD) - mrd_before, TIMING_DEFAULT.mrd));
    foreach (rules[i]) begin
      note($sformatf("%s: %0d commands at exactly the minimum of %0d tCK", names[i], hits(rules[i]),
                     rule_value(names[i], names[i] == "mrd" && !largest ? TIMING_DEFAULT : t)));
      check(hits(rules[i]) > 0, $sformatf("%s never hit at its minimum", names[i]));
    end

    // The power-up hit above is at the reset value, so tMRD must also have
    // been hit while the test's own set was in force
    note($sformatf("mrd: %0d commands at exactly the minimum of %0d tCK before power-up",
                   mrd_before, t.mrd));
    check(mrd_before > 0, $sformatf("mrd never hit at %0d tCK", t.mrd));
  endtask

  // One audio read per attempt at the self-refresh entry of channel 0 rank
  // 0, until the rule has a new exact hit. The entry comes a varying time
  // after the rank goes idle, depending on whether the refresh round ahead
  // of it is done and on the constraints that hold it, so each read is
  // launched from an event of that entry. A read launched at the entry
  // decision wakes the rank within tSR only when tSR is SR_AIM_LATE_TCK or
  // more. A shorter tSR needs a read in the decision cycle itself, so the
  // read is launched from the refresh that completes the round, at an
  // offset that steps by a cycle per aimed attempt.
  task sr_entry_sweep(int rule);
    int start_hits;
    int aimed;
    bit from_round;
    start_hits = hits(rule);
    aimed = 0;
    from_round = int'(timing.sr) < SR_AIM_LATE_TCK;
    note($sformatf("self-refresh entry sweep with tSR of %0d tCK, reads launched from the %s",
                   timing.sr, from_round ? "refresh that completes the round" : "entry decision"));
    for (int attempt = 0; attempt < 64 && hits(rule) == start_hits; attempt++) begin
      bsl_axi_txn w;
      bsl_axi_txn r;
      logic [AXI_ADDR_W-1:0] a;
      longint unsigned idle_from;
      longint unsigned trigger;
      longint unsigned stop_at;
      int offset;
      int sre_count;
      bit decided;
      a = dram_addr(0, 0, attempt % 8, 52, 64 * (attempt % 32));
      w = write_block(0, a, 64, 2);
      wait_done(w, 20000);
      idle_from = tb.cycle;
      sre_count = seen_sre[0][0].size();

      // Wait for the round to complete or the entry to be decided
      trigger = 0;
      decided = 0;
      stop_at = tb.cycle + 20000;
      while (trigger == 0 && tb.cycle < stop_at) begin
        @(posedge tb.clk);
        if (from_round && round_completes()) begin
          trigger = tb.cycle;
        end else if (tb.power_ack[0] && request_matches(tb.power_req[0], CMD_SRE, MPRI_ENTRY, 0, -1)) begin
          trigger = tb.cycle;
          decided = 1;
        end
      end
      check(trigger != 0, $sformatf("attempt %0d: no refresh round and no self-refresh entry while idle", attempt));
      if (trigger == 0) return;

      // Launch the read offset cycles after the round completes
      offset = 0;
      if (!decided) begin
        offset = aimed % SR_SWEEP_OFFSETS;
        aimed++;
        repeat (offset) @(posedge tb.clk);
      end
      r = read_block(0, a, 64, 1);
      wait_done(r, 20000);
      compare(w, r);
      note($sformatf("attempt %0d: %s %0d cycles after the write response, read launched %0d and accepted %0d cycles later, %s, %0d exact hits",
                     attempt, decided ? "entry decided" : "round completed", trigger - idle_from,
                     offset, r.accept_cycle - trigger,
                     (seen_sre[0][0].size() > sre_count)
                         ? $sformatf("SRE on the DFI %0d cycles after the read",
                                     longint'(seen_sre[0][0][sre_count]) - longint'(r.accept_cycle))
                         : "no entry",
                     hits(rule) - start_hits));
    end
    note($sformatf("%0d new exact hits from the self-refresh entry sweep", hits(rule) - start_hits));
  endtask

  // Wait for a command of one kind to channel 0 rank 0 on the DFI, and
  // return its cycle, or 0 after limit_cycles
  task wait_rank_command(cmd_e kind, longint unsigned limit_cycles, output longint unsigned at);
    longint unsigned stop_at;
    at = 0;
    stop_at = tb.cycle + limit_cycles;
    while (at == 0 && tb.cycle < stop_at) begin
      @(posedge tb.clk);
      for (int phase = 0; phase < NUM_PHASES; phase++) begin
        if (tb.cmd[0][phase].cmd == kind && tb.cmd[0][phase].cs[0]) at = tb.cycle;
      end
    end
  endtask

  // Two audio reads per attempt to channel 0 rank 0, until the rule has a
  // new exact hit. Power-down is offered a number of quiet cycles after the
  // rank's last read, so the first attempt measures the distance from the
  // RD of the first read to the PDE on the DFI, with no second read. Each
  // later attempt launches its second read at that distance from its RD
  // plus an offset that steps by a cycle per attempt. A refresh in the
  // quiet time moves the entry, so an attempt whose entry came before its
  // second read takes the distance it saw.
  task pd_entry_sweep(int rule);
    int start_hits;
    longint distance;
    start_hits = hits(rule);
    watch_commands();
    distance = -1;
    for (int attempt = -1; attempt < PD_SWEEP_PASSES * PD_SWEEP_OFFSETS && hits(rule) == start_hits;
         attempt++) begin
      bsl_axi_txn first;
      bsl_axi_txn second;
      longint unsigned rd_at;
      longint unsigned pde_at;
      int pde_count;
      int offset;

      // Start from power-down
      repeat (64) @(posedge tb.clk);
      pde_count = seen_pde[0][0].size();
      first = read_block(0, dram_addr(0, 0, 3, 54, 0), 64, 1);
      wait_rank_command(CMD_RD, 2000, rd_at);
      check(rd_at != 0, $sformatf("attempt %0d: no RD for the first read", attempt));
      if (rd_at == 0) return;

      // Measure the distance with no second read
      if (attempt < 0) begin
        wait_rank_command(CMD_PDE, 2000, pde_at);
        wait_done(first, 20000);
        check(pde_at != 0, "no power-down entry after the first read");
        if (pde_at == 0) return;
        distance = longint'(pde_at - rd_at);
        note($sformatf("power-down entry on the DFI %0d cycles after the RD", distance));
        continue;
      end

      // Launch the second read around the entry
      offset = attempt % PD_SWEEP_OFFSETS - PD_SWEEP_OFFSETS;
      repeat (distance + offset) @(posedge tb.clk);
      second = read_block(0, dram_addr(0, 0, 3, 54, 64), 64, 1);
      wait_done(first, 20000);
      wait_done(second, 20000);
      pde_at = 0;
      for (int i = pde_count; i < seen_pde[0][0].size(); i++) begin
        if (pde_at == 0 && seen_pde[0][0][i] > rd_at) pde_at = seen_pde[0][0][i];
      end
      note($sformatf("attempt %0d: second read launched %0d cycles after the RD, accepted at %0d, %s, %0d exact hits",
                     attempt, distance + offset, longint'(second.accept_cycle - rd_at),
                     (pde_at != 0) ? $sformatf("PDE on the DFI at %0d", longint'(pde_at - rd_at)) : "no entry",
                     hits(rule) - start_hits));

      // Follow an entry that came before the second read
      if (pde_at != 0 && pde_at <= second.accept_cycle) distance = longint'(pde_at - rd_at);
    end
    note($sformatf("%0d new exact hits from the power-down entry sweep", hits(rule) - start_hits));
  endtask

  function int rule_value(string name, timing_t t);
    case (name)
      "rfcab":   return int'(t.rfcab);
      "rfcpb":   return int'(t.rfcpb);
      "pbr2pbr": return int'(t.pbr2pbr);
      "xp":      return int'(t.xp);
      "cke":     return int'(t.cke);
      "sr":      return int'(t.sr);
      "xsr":     return int'(t.xsr);
      "mrw":     return int'(t.mrw);
      "mrd":     return int'(t.mrd);
      "mrr":     return int'(t.mrr);
      "zqcal":   return int'(t.zqcal);
      "zqlat":   return int'(t.zqlat);
      default:   return 0;
    endcase
  endfunction

  // Audio and refresh

  // Audio reads keep one bank busy, and its per-bank refresh waits while it can.
  // A REFPB counts against the rule from the cycle after the read could have
  // reached the queue until its RD reaches the DFI.
  task test_audio_refpb_bank();
    int audio_bank;
    int on_bank_while_queued;
    audio_bank = 5;
    watch_commands();
    watch_debt();
    refpb_watch_stop = 0;
    refpb_watch_waiting = 0;
    refpb_watch_read = null;
    on_bank_while_queued = 0;
    note($sformatf("audio reads on bank %0d, best-effort traffic elsewhere", audio_bank));
    fork
      while (!refpb_watch_stop) begin
        @(posedge tb.clk);
        if (refpb_watch_read != null && refpb_watch_read.accepted && !refpb_watch_waiting
            && tb.cycle == refpb_watch_read.accept_cycle + 4 + DECISION_TO_DFI) begin
          refpb_watch_waiting = 1;
        end
        for (int phase = 0; phase < NUM_PHASES; phase++) begin
          dfi_cmd_t cmd;
          cmd = tb.cmd[0][phase];
          if (!cmd.cs[0] || cmd.bank != audio_bank) continue;
          if (cmd.cmd == CMD_RD) refpb_watch_waiting = 0;
          if (cmd.cmd == CMD_REFPB && refpb_watch_waiting
              && tb.dev_refresh_debt[0][0] < int'(refresh_cfg.postpone_limit)) begin
            on_bank_while_queued++;
            note($sformatf("REFPB to the audio bank while the read accepted at cycle %0d waits, device debt %0d",
                           refpb_watch_read.accept_cycle, tb.dev_refresh_debt[0][0]));
          end
        end
      end
    join_none
    for (int k = 0; k < 400; k++) begin
      bsl_axi_txn r;
      r = read_block(0, dram_addr(0, 0, audio_bank, 70 + k % 4, 64 * (k % 32)), 64, 1);
      refpb_watch_read = r;
      if (k % 8 == 0) void'(read_block(be_port(k), dram_addr(0, 0, (audio_bank + 1 + k % 7) % 8, 80, 0), 64, 2));
      wait_done(r, 5000);
      refpb_watch_waiting = 0;
      repeat ($urandom_range(30, 4)) @(posedge tb.clk);
    end
    refpb_watch_stop = 1;
    drain();
    note($sformatf("%0d REFPB on the audio bank, %0d of them while an audio read waited below the limit",
                   refpb_bank[0][0][audio_bank], on_bank_while_queued));
    for (int b = 0; b < NUM_BANKS; b++) note($sformatf("bank %0d: %0d REFPB", b, refpb_bank[0][0][b]));
    check(on_bank_while_queued == 0, "a postponable per-bank refresh went to the audio bank while audio waited");
    check(seen_refpb[0][0] > 0, "no per-bank refresh seen");
    measure("worst audio read latency, refresh due on its bank", real'(model.audio_worst), "cycles", "<=",
            real'(AUDIO_LATENCY_BOUND));
  endtask

  // Audio sweeps

  // Launch an audio read to channel 0 delay cycles after a matching request
  // is first seen up and undecided, or give up after limit_cycles. A negative
  // delay sends no read. With prea_delay set, the read goes that many cycles
  // after the rank's next PREA on the DFI, and none goes if no PREA comes. A
  // per-bank refresh gives its bank to the read, and other kinds take audio_bank.
  task launch_on_request(cmd_e kind, maint_prio_e prio, int rank, int audio_bank, int tag,
                         longint unsigned limit_cycles, output bsl_axi_txn read, output longint unsigned raised,
                         input int delay = 0, input int prea_delay = -1);
    longint unsigned stop_at;
    bit power;
    power = kind inside {CMD_SRE, CMD_PDE};
    read = null;
    raised = 0;
    stop_at = tb.cycle + limit_cycles;
    while (tb.cycle < stop_at) begin
      maint_req_t req;
      bit acked;
      @(posedge tb.clk);
      req = power ? tb.power_req[0] : tb.refresh_req[0];
      acked = power ? tb.power_ack[0] : tb.refresh_ack[0];
      if (!request_matches(req, kind, prio, rank, -1) || acked) continue;
      raised = tb.cycle;
      if (kind == CMD_REFPB) audio_bank = int'(req.bank);
      launch_bank = audio_bank;
      if (delay < 0) return;
      repeat (delay) @(posedge tb.clk);

      // Count from the rank's PREA on the DFI instead, where asked
      if (prea_delay >= 0) begin
        bit seen_prea;
        seen_prea = 0;
        stop_at = tb.cycle + 2000;
        while (!seen_prea && tb.cycle < stop_at) begin
          @(posedge tb.clk);
          for (int phase = 0; phase < NUM_PHASES; phase++)
            if (tb.cmd[0][phase].cmd == CMD_PREA && tb.cmd[0][phase].cs[rank]) seen_prea = 1;
        end
        if (!seen_prea) return;
        repeat (prea_delay) @(posedge tb.clk);
      end
      launch_cycle = tb.cycle;
      read = read_block(0, dram_addr(0, rank, audio_bank, 90 + tag % 8, 64 * (tag % 32)), 64, 1);
      return;
    end
  endtask

  // Whether a refresh decided in the cycle just sampled completes the round
  // that rank 0 of channel 0 owes before self-refresh
  function bit round_completes();
    maint_req_t req;
    req = tb.refresh_req[0];
    if (!tb.sr_want[0] || !tb.refresh_ack[0] || !req.valid || !req.cs[0]) return 0;
    if (req.cmd == CMD_REFAB) return 1;
    return req.cmd == CMD_REFPB && ((tb.round_banks[0] | (NUM_BANKS'(1) << req.bank)) == '1);
  endfunction

  // Self-refresh exit in a chosen DFI phase. An exit requested in the entry
  // cycle waits exactly tSR, so an entry at phase 0 and a tSR of 4k+p tCK
  // (SR_TCK, 20+p by default) put the SRX in phase p.
  task test_sr_phase(int phase_wanted);
    timing_t t;
    bsl_cfg_pkg::mrw_entry_t entries[$];
    int sr_tck;
    int srx_wanted;
    if (!$value$plusargs("SR_TCK=%d", sr_tck)) sr_tck = 20 + phase_wanted;
    srx_wanted = sr_tck % NUM_PHASES;
    t = TIMING_DEFAULT;
    t.sr = T_SR_W'(sr_tck);
    commit_timing(1, t);
    program_point(1, 1'b0, entries);
    note($sformatf("switch to point 1 with tSR of %0d tCK", sr_tck));
    switch_to(1, t);
    test_sr_audio_entry();

    // Report where the exits landed
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      note($sformatf("SRX on channel 0 in phase %0d: %0d", phase, srx_phase[phase]));
    end
    check(srx_phase[srx_wanted] > 0, $sformatf("no SRX in phase %0d", srx_wanted));
  endtask

  // Whether the probe log shows the round done first in a cycle, after a
  // cycle in which the rank wanted self-refresh
  function bit round_done_rose(longint unsigned at);
    probe_t now;
    probe_t previous;
    now = probe_log[at % PROBE_DEPTH];
    previous = probe_log[(at - 1) % PROBE_DEPTH];
    return now.cycle == at && previous.cycle == at - 1 && now.round_done && !previous.round_done && previous.sr_want;
  endfunction

  // Audio reads that arrive at a self-refresh entry decision. The power unit
  // offers the entry once the refresh round ahead of it is done, and the
  // round is done in the cycle after the refresh that completes it is
  // decided. Each attempt goes idle after a write and launches the read when
  // that refresh is decided, so that it is accepted in the cycle in which
  // the entry is first offered, one cycle before the entry can be decided.
  // Every other attempt waits one cycle more, so that the read comes in the
  // decision cycle itself and the entry goes ahead with the rank woken at once.
  task test_sr_audio_entry();
    int exact;
    int offered;
    int during;
    int attempts;
    longint unsigned worst;
    longint unsigned bound;
    watch_commands();
    watch_probes();
    exact = 0;
    offered = 0;
    during = 0;
    attempts = 0;
    worst = 0;

    // Wake budget: the audio bound plus tSR and tXSR in controller cycles
    bound = AUDIO_LATENCY_BOUND + (longint'(timing.sr) + longint'(timing.xsr) + 3) / 4;
    for (int attempt = 0; attempt < 32 && (offered < SWEEP_HITS || during < SWEEP_HITS); attempt++) begin
      bsl_axi_txn w;
      bsl_axi_txn r;
      logic [AXI_ADDR_W-1:0] a;
      longint unsigned idle_from;
      longint unsigned completed;
      longint unsigned sre_dfi;
      longint unsigned stop_at;
      int sre_count;
      bit late;
      bit entered;
      late = attempts % 2;
      a = dram_addr(0, 0, attempt % 8, 50, 64 * (attempt % 32));
      w = write_block(0, a, 64, 2);
      wait_done(w, 20000);
      idle_from = tb.cycle;
      sre_count = seen_sre[0][0].size();

      // Wait for the refresh that completes the round
      completed = 0;
      entered = 0;
      stop_at = tb.cycle + 20000;
      while (completed == 0 && !entered && tb.cycle < stop_at) begin
        @(posedge tb.clk);
        if (round_completes()) completed = tb.cycle;
        if (tb.power_req[0].valid && tb.power_req[0].cmd == CMD_SRE) entered = 1;
      end
      if (completed == 0) begin
        note($sformatf("attempt %0d: %s", attempt, entered ? "entry offered with the round already done, no read aimed"
                                                             : "no refresh round within 20000 cycles"));
        check(entered, $sformatf("attempt %0d: no refresh round and no self-refresh entry while idle", attempt));
        if (!entered) break;
        r = read_block(0, a, 64, 1);
        wait_done(r, 20000);
        continue;
      end

      // Launch in the decision cycle of that refresh, or one cycle later
      if (late) @(posedge tb.clk);
      r = read_block(0, a, 64, 1);
      wait_done(r, 20000);
      compare(w, r);
      attempts++;
      if (r.done_cycle - r.accept_cycle > worst) worst = r.done_cycle - r.accept_cycle;
      begin
        bit acked;
        if (round_done_rose(r.accept_cycle)) offered++;
        if (probe_up(CMD_SRE, MPRI_ENTRY, 0, -1, r.accept_cycle, acked)) during++;
      end
      sre_dfi = (seen_sre[0][0].size() > sre_count) ? seen_sre[0][0][sre_count] : 0;
      if (sre_dfi != 0 && sre_dfi >= r.accept_cycle && sre_dfi - r.accept_cycle <= DECISION_TO_DFI + 1) exact++;
      note($sformatf("attempt %0d: round completed %0d cycles after the write response, read accepted %0d cycles after that, %s, served in %0d cycles",
                     attempt, completed - idle_from, r.accept_cycle - completed,
                     (sre_dfi != 0) ? $sformatf("SRE on the DFI %0d cycles after the read", longint'(sre_dfi) - longint'(r.accept_cycle))
                                    : "no entry",
                     r.done_cycle - r.accept_cycle));
    end
    note($sformatf("%0d attempts: %0d reads as the entry was first offered, %0d while the entry request was up, %0d in the entry cycle",
                   attempts, offered, during, exact));
    measure("audio reads accepted as a self-refresh entry is first offered", real'(offered), "reads", ">=",
            real'(SWEEP_HITS));
    measure("audio reads accepted while a self-refresh entry request is up", real'(during), "reads", ">=",
            real'(SWEEP_HITS));
    measure("audio reads arriving in the self-refresh entry cycle", real'(exact), "reads", ">=", 1.0);
    measure("worst audio read latency across self-refresh entry", real'(worst), "cycles", "<=", real'(bound));
    check(offered >= SWEEP_HITS, $sformatf("%0d audio reads accepted as the entry was first offered, expected %0d",
                                          offered, SWEEP_HITS));
    check(during >= SWEEP_HITS, $sformatf("%0d audio reads accepted while the entry request was up, expected %0d",
                                          during, SWEEP_HITS));
    check(exact > 0, "no audio read arrived in the cycle of a self-refresh entry");
    check(worst <= bound, $sformatf("audio read took %0d cycles, wake bound %0d", worst, bound));
  endtask

  // Temperature polls and ZQ calibrations keep their intervals under saturation
  task test_polling_saturated();
    real tick_cycles;
    longint unsigned mrr_worst;
    longint unsigned zq_worst;
    longint unsigned mrr_bound;
    longint unsigned zq_bound;
    watch_commands();
    tick_cycles = REF_TICK_NS / 3.125;
    traffic_start(0);
    wait_ns(300000.0);
    traffic_stop();
    mrr_worst = 0;
    zq_worst = 0;
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        for (int i = 1; i < seen_mrr[c][r].size(); i++) begin
          if (seen_mrr[c][r][i] - seen_mrr[c][r][i-1] > mrr_worst) mrr_worst = seen_mrr[c][r][i] - seen_mrr[c][r][i-1];
        end
        for (int i = 1; i < seen_zq[c][r].size(); i++) begin
          if (seen_zq[c][r][i] - seen_zq[c][r][i-1] > zq_worst) zq_worst = seen_zq[c][r][i] - seen_zq[c][r][i-1];
        end
        note($sformatf("channel %0d rank %0d: %0d MR4 polls, %0d ZQ calibrations", c, r,
                       seen_mrr[c][r].size(), seen_zq[c][r].size()));
        check(seen_mrr[c][r].size() >= 2 && seen_zq[c][r].size() >= 2, "too few polls or calibrations");
      end
    end

    // An interval may stretch by the escalation wait and the commands it waits behind
    mrr_bound = longint'(tick_cycles * real'(refresh_cfg.temp_interval + refresh_cfg.escalate_wait)) + 400;
    zq_bound = longint'(tick_cycles * real'(refresh_cfg.zq_interval + refresh_cfg.escalate_wait)) + 400;
    measure("longest MR4 poll interval under saturation", real'(mrr_worst), "cycles", "<=", real'(mrr_bound));
    measure("longest ZQ interval under saturation", real'(zq_worst), "cycles", "<=", real'(zq_bound));
    check(mrr_worst <= mrr_bound, "temperature poll interval not kept");
    check(zq_worst <= zq_bound, "ZQ interval not kept");
  endtask

  // Power-up and resets

  // A read and a write presented in the first cycle after a reset ends
  task first_cycle_access(int port, int tag);
    bsl_axi_txn w;
    bsl_axi_txn r;
    logic [AXI_ADDR_W-1:0] a;
    a = dram_addr(0, 0, 3, 200 + tag, 0);
    w = write_block(port, a, 64, 1);
    wait_done(w, 400000);
    r = read_block(port, a, 64, 1);
    wait_done(r, 20000);
    compare(w, r);
    note($sformatf("port %0d: write accepted at cycle %0d, read back in %0d cycles", port, w.accept_cycle,
                   r.done_cycle - r.accept_cycle));
  endtask

  // Power-up, then a controller reset alone and a reference reset alone in
  // mid-traffic, each with an access in the first cycle after it ends
  task test_power_up(bit with_switch);
    watch_commands();
    for (int c = 0; c < num_channels; c++) begin
      check(tb.dev_power_up_count[c] == 1, $sformatf("channel %0d: %0d power-up sequences seen",
                                                   c, tb.dev_power_up_count[c]));
    end
    note($sformatf("initialization took %0d cycles", init_done_cycle));
    traffic_start(2);
    wait_ns(10000.0);
    if (with_switch) begin
      timing_t t;
      bsl_cfg_pkg::mrw_entry_t none[$];
      t = TIMING_DEFAULT;
      commit_timing(1, t);
      program_point(1, 1'b1, none);
      switch_to(1, t);
      wait_ns(5000.0);
    end

    // Controller reset alone
    traffic_on = 0;
    controller_reset(16, 0);
    fork
      first_cycle_access(be_port(0), 0);
      power_up();
    join
    for (int c = 0; c < num_channels; c++) begin
      check(tb.dev_power_up_count[c] == 2, $sformatf("channel %0d: %0d power-up sequences after the reset",
                                                   c, tb.dev_power_up_count[c]));
    end
    require_clean("after the controller reset");

    // Reference reset alone, with an access as it ends
    traffic_start(2);
    wait_ns(10000.0);
    reference_reset(1);
    wait_ns(3000.0);
    reference_reset(0);
    first_cycle_access(0, 1);
    wait_ns(10000.0);
    traffic_stop();
    require_clean("after the reference reset");
  endtask

  // The full waits of the specification, reset values of INIT_TIMES0 and INIT_TIMES1
  task test_power_up_full();
    bsl_axi_txn w;
    note($sformatf("initialization with the full waits took %0.1f us", init_done_ns / 1000.0));
    check(init_done_ns >= 1000.0 * (200.0 + 2000.0 + 2.0), "initialization ended before the full waits");
    w = write_block(be_port(0), dram_addr(0, 0, 1, 10, 0), 64, 1);
    wait_done(w, 20000);
  endtask

  // Training

  task test_training_pass();
    logic [APB_DATA_W-1:0] status;
    reg_read(REG_INIT_STATUS, status);
    check(status[INIT_DONE] && !status[INIT_FAILED], $sformatf("INIT_STATUS 0x%08h", status));
    read_irq_status(status);
    check(status[IRQ_INIT_DONE] && !status[IRQ_TRAIN_FAIL], $sformatf("IRQ_STATUS 0x%08h", status));
    check(tb.irq === 1'b1, "INIT_DONE interrupt not raised");
    for (int c = 0; c < num_channels; c++) begin
      note($sformatf("channel %0d: %0d training steps run", c, tb.phy_train_count[c]));
      check(tb.phy_train_count[c] == 8, $sformatf("channel %0d ran %0d training steps, expected 8", c,
                                                 tb.phy_train_count[c]));
    end
    clear_irq(APB_DATA_W'(1) << IRQ_INIT_DONE);
    first_cycle_access(be_port(0), 2);
  endtask

  // Requests after a failure complete with SLVERR, which the reference model does
  // not predict, so the test checks them itself and silences the model meanwhile
  task check_slverr(string what);
    bsl_axi_txn w;
    bsl_axi_txn r;
    int errors_before;
    int shown_before;
    errors_before = model.errors;
    shown_before = model.max_errors_shown;
    model.max_errors_shown = 0;
    w = write_block(be_port(0), dram_addr(0, 0, 2, 30, 0), 64, 1);
    r = read_block(0, dram_addr(0, 0, 2, 31, 0), 64, 1);
    wait_done(w, 20000);
    wait_done(r, 20000);
    check(w.bresp == RESP_SLVERR, $sformatf("%s: write answered %s, expected SLVERR", what, w.bresp.name()));
    foreach (r.rresp[i]) check(r.rresp[i] == RESP_SLVERR, $sformatf("%s: read beat %0d answered %s", what, i,
                                                                   r.rresp[i].name()));
    note($sformatf("%s: write and read answered SLVERR", what));
    model.errors = errors_before;
    model.max_errors_shown = shown_before;
  endtask

  // Initialization with step k failing, for every step, each after a controller reset
  task test_training_fail();
    for (int step = 0; step < 8; step++) begin
      logic [APB_DATA_W-1:0] status;
      logic [7:0] info;
      logic [1:0] port;
      bit seen_bit;
      controller_reset(8, 0);
      device_power_off();
      phy_setup('1, 300.0, 8'(1 << step));
      init_cfg.train_enable = 8'hff;
      power_up(0, 60000.0);
      check(init_failed, $sformatf("step %0d failing did not fail initialization", step));
      wait_irq_bit(IRQ_TRAIN_FAIL, 1000.0, seen_bit, status);
      check(seen_bit && status[IRQ_INIT_DONE], $sformatf("step %0d: IRQ_STATUS 0x%08h", step, status));
      check(tb.irq === 1'b1, "no interrupt on a training failure");
      read_error_info(ERR_SOURCE_TRAIN_FAIL, info, port);
      check(info == 8'(step), $sformatf("TRAIN_FAIL captured step %0d, expected %0d", info, step));
      note($sformatf("step %0d failed as set, IRQ_STATUS 0x%08h", step, status));
      check_slverr($sformatf("after step %0d failed", step));
      clear_irq('1);
    end
    phy_setup('1);
  endtask

  // A training step that never completes ends in the initialization timeout
  task test_training_timeout();
    logic [APB_DATA_W-1:0] status;
    bit seen_bit;
    controller_reset(8, 0);
    device_power_off();
    phy_setup('1, 300.0, 8'h00, 8'h04);
    init_cfg.train_enable = 8'h0f;
    init_cfg.timeout = 16'd200;
    power_up(0, 100000.0);
    check(init_failed, "a hung training step did not fail initialization");
    wait_irq_bit(IRQ_INIT_TIMEOUT, 1000.0, seen_bit, status);
    check(seen_bit, $sformatf("no INIT_TIMEOUT, IRQ_STATUS 0x%08h", status));
    note($sformatf("hung step 2 timed out, IRQ_STATUS 0x%08h", status));
    check_slverr("after the timeout");
    clear_irq('1);
    phy_setup('1);
  endtask

  // A PHY error in mid-traffic stops service with SLVERR
  task test_phy_error();
    logic [APB_DATA_W-1:0] status;
    bit seen_bit;
    traffic_start(4);
    wait_ns(5000.0);
    traffic_on = 0;
    drain(50000);
    phy_setup(1, 1000.0, 8'h00, 8'h00, 2000.0, 1);
    wait_irq_bit(IRQ_PHY, 2000.0, seen_bit, status);
    check(seen_bit, $sformatf("no PHY error interrupt, IRQ_STATUS 0x%08h", status));
    check(tb.irq === 1'b1, "no interrupt on a PHY error");
    note($sformatf("PHY error reported, IRQ_STATUS 0x%08h", status));
    check_slverr("after the PHY error");
    phy_setup('1);
    clear_irq('1);
  endtask

  // PHY windows

  // Update windows under saturating traffic with an audio stream
  task test_update_windows();
    logic [APB_DATA_W-1:0] status;
    bit seen_bit;
    watch_commands();
    model.audio_check = 1;
    masters[0].max_reads = 2;
    masters[0].max_writes = 2;
    audio.configure(150.0, 150.0, dram_addr(0, 0, 7, 90, 0), dram_addr(0, 0, 7, 91, 0));
    audio.start();
    note("PHY update every 8 us of 40 ns, controller update every 400 ticks, traffic saturating");
    phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 8000.0, 40.0);
    traffic_start(0);
    wait_ns(80000.0);
    phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 40.0);
    wait_ns(2000.0);
    for (int c = 0; c < num_channels; c++) begin
      note($sformatf("channel %0d: %0d PHY updates, %0d controller updates, longest grant %0d cycles, %0d cut",
                     c, tb.phy_phyupd_count[c], tb.phy_ctrlupd_count[c], tb.phy_phyupd_longest[c],
                     tb.phy_phyupd_cut[c]));
      check(tb.phy_phyupd_count[c] >= 5, "too few PHY update windows");
      check(tb.phy_ctrlupd_count[c] >= 2, "too few controller update windows");
      check(tb.phy_phyupd_longest[c] <= longint'(init_cfg.update_max) + 1,
            $sformatf("update grant of %0d cycles, longer than UPDATE_MAX", tb.phy_phyupd_longest[c]));
    end
    measure("worst audio read latency with update windows", real'(model.audio_worst), "cycles", "<=",
            real'(AUDIO_LATENCY_BOUND));

    // One PHY window longer than UPDATE_MAX raises WINDOW, and stands outside the bound
    model.exempt_from.push_back(tb.cycle);
    model.exempt_to.push_back(tb.cycle + 1000000);
    phy_request_update(1, 400.0);
    wait_irq_bit(IRQ_WINDOW, 5000.0, seen_bit, status);
    check(seen_bit, $sformatf("an update window over its maximum raised no WINDOW error, IRQ_STATUS 0x%08h", status));
    wait_ns(2000.0);
    model.exempt_to[model.exempt_to.size() - 1] = tb.cycle;
    clear_irq('1);
    wait_ns(10000.0);
    traffic_stop();
    audio.stop();
    drain(20000);
    audio.report();
    check(audio.underruns == 0, "playback FIFO underran");
  endtask

  // A PHY update request while the refresh debt sits near its postponement limit
  task test_update_debt_limit();
    int reached;
    watch_debt();
    note($sformatf("all-bank refresh, postponement limit %0d, saturating traffic, then PHY updates as the debt nears it",
                   refresh_cfg.postpone_limit));
    traffic_start(0);
    phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 40.0);
    reached = 0;
    for (int k = 0; k < 4; k++) begin
      int count_before[MAX_CHANNELS];
      int waited;
      int debt_now;
      bit done;

      // Wait for a rank's debt to come within three units of the limit
      waited = 0;
      do begin
        @(posedge tb.clk);
        waited++;
        debt_now = -1000;
        for (int c = 0; c < num_channels; c++) begin
          for (int r = 0; r < num_ranks; r++) begin
            if (tb.dev_refresh_debt[c][r] > debt_now) debt_now = tb.dev_refresh_debt[c][r];
          end
        end
      end while (debt_now < int'(refresh_cfg.postpone_limit) - 3 && waited < 60000);
      if (debt_now >= int'(refresh_cfg.postpone_limit) - 3) reached++;
      for (int c = 0; c < num_channels; c++) count_before[c] = tb.phy_phyupd_count[c];
      phy_request_update('1, 40.0);
      waited = 0;
      do begin
        @(posedge tb.clk);
        waited++;
        done = 1;
        for (int c = 0; c < num_channels; c++) if (tb.phy_phyupd_count[c] == count_before[c]) done = 0;
      end while (!done && waited < 20000);
      check(done, $sformatf("PHY update %0d not granted within 20000 cycles", k));
      note($sformatf("PHY update %0d requested at device debt %0d, granted and closed after %0d cycles", k,
                     debt_now, waited));
    end
    traffic_stop();
    measure("PHY updates requested within three units of the postponement limit", real'(reached), "requests",
            ">=", 4.0);
  endtask

endclass
