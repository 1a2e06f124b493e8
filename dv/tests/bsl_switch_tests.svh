// Operating-point switch, register and main-path tests

class bsl_switch_tests extends bsl_maint_tests;

  localparam logic [APB_ADDR_W-1:0] REG_CNT_CTRL = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_STATUS = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_CNT = 12'h900;
  localparam logic [APB_ADDR_W-1:0] REG_QOS = 12'h038;
  localparam int ERR_HANDSHAKE = 5;

  // Best-effort background traffic
  bit              traffic_enabled;
  bit              traffic_running;
  bit              traffic_reads_only;
  int              traffic_rows;

  // Row-hit stream switch, a member because its fork reads it
  bit              row_hits_streaming;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
    traffic_rows = 256;
  endfunction

  // Switch and main-path tests run the power-up sequence and refresh accounting
  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    if (!(starts_with(base, "sw_") || starts_with(base, "mp_") || base == "counters")) return;
    power_up_mode = 1;
    refresh_check_mode = 1;
    case (base)
      "sw_debt_audio": begin
        refresh_cfg.per_bank = 1'b0;
        refresh_cfg.postpone_limit = 7'd16;
        refresh_cfg.switch_threshold = 7'd10;
      end
      "sw_row_hits": begin
        refresh_cfg.postpone_limit = 7'd64;
        refresh_cfg.temp_interval = 24'd100;
      end
      "sw_blackout_4x": begin
        refresh_cfg.temp_interval = 24'd100;
      end
      default: ;
    endcase
  endfunction

  // Select a test of this class by its base name
  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "sw_blackout_idle": test_sw_blackout(0);
      "sw_blackout_sr":   test_sw_blackout(1);
      "sw_underrun":      test_sw_underrun(cycles > 0 ? cycles : 100);
      "sw_debt_audio":    test_sw_debt_audio();
      "sw_raw":           test_sw_raw();
      "sw_faw":           test_sw_faw();
      "sw_row_hits":      test_sw_row_hits();
      "sw_sr_320":        test_sw_sr_320();
      "sw_mrw_40":        test_sw_mrw_40();
      "sw_min_spacing":   test_sw_min_spacing();
      "sw_same_point":    test_sw_same_point();
      "sw_timeout":       test_sw_timeout();
      "sw_stretch":       test_sw_stretch();
      "sw_blackout_4x":   test_sw_blackout_4x();
      "regs_doc":         test_regs_doc();
      "regs_header":      test_regs_header();
      "counters":         test_counters();
      "mp_starve":        test_mp_starve(cycles > 0 ? cycles : 6000);
      "mp_fwd_stream":    test_mp_fwd_stream();
      "mp_audio_rready":  test_mp_audio_rready();
      default: super.run_more(base, cycles, found);
    endcase

    // End at 320 MHz, where refresh leaves the command bus quiet for the final checks
    if (starts_with(base, "sw_") && base != "sw_timeout" && point_now != 0) run_switch(0);
  endtask

  // Traffic helpers

  // Random 64-byte reads and writes from every best-effort port until stopped,
  // or reads alone while traffic_reads_only is set
  task traffic_begin(int outstanding = 4);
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
            if (masters[p].ar_q.size() + masters[p].aw_q.size() < outstanding) begin
              logic [AXI_ADDR_W-1:0] a;
              a = dram_addr($urandom_range(num_channels - 1, 0), $urandom_range(num_ranks - 1, 0),
                            $urandom_range(7, 0), 300 + $urandom_range(traffic_rows - 1, 0),
                            64 * $urandom_range(31, 0));
              if (!traffic_reads_only && $urandom_range(2, 0) == 0) void'(write_block(p, a, 64, $urandom_range(3, 0)));
              else void'(read_block(p, a, 64, $urandom_range(3, 0)));
            end
          end
          @(posedge tb.clk);
        end
        traffic_running = 0;
      end
    join_none
  endtask

  task traffic_end();
    traffic_enabled = 0;
    while (traffic_running) @(posedge tb.clk);
  endtask

  // Audio DMA at 150 MB/s each way, on rings in bank 7 of channel 0
  task audio_on();
    model.audio_check = 1;
    masters[0].max_reads = 4;
    masters[0].max_writes = 4;
    audio.configure(150.0, 150.0, dram_addr(0, 0, 7, 90, 0), dram_addr(0, 0, 7, 91, 0));
    audio.start();
  endtask

  task audio_off();
    audio.stop();
    port_idle(0, 40000);
    audio.report();
    check(audio.underruns == 0, $sformatf("playback FIFO underran %0d times", audio.underruns));
    check(audio.overflows == 0, $sformatf("capture FIFO overflowed %0d times", audio.overflows));
  endtask

  // Nominal sets converted to each point's clock, and the switch table
  task switch_setup(bit self_refresh, int mrw_40 = 8, int mrw_other = 2);
    init_if_needed();
    commit_nominal_sets();
    for (int p = 0; p < NUM_POINTS; p++) set_point(p, self_refresh, (p == 3) ? mrw_40 : mrw_other);
  endtask

  function int random_other_point();
    int p;
    do p = $urandom_range(NUM_POINTS - 1, 0);
    while (p == point_now);
    return p;
  endfunction

  // Switch tests

  // Every ordered pair of points once, under traffic and the audio DMA
  task test_sw_blackout(bit self_refresh);
    int order[$] = '{1, 2, 3, 0, 2, 1, 3, 2, 0, 3, 1, 0};
    switch_setup(self_refresh);
    note($sformatf("every pair of points %s, 8 MRW entries at 40 MHz and 2 elsewhere",
                   self_refresh ? "through self-refresh" : "in precharged idle"));
    audio_on();
    traffic_begin();
    repeat (600) @(posedge tb.clk);
    foreach (order[i]) begin
      run_switch(order[i], 1);
      repeat (300 + $urandom_range(300, 0)) @(posedge tb.clk);
    end
    traffic_end();
    audio_off();
    drain(40000);
    report_blackout();
  endtask

  // Random switches with the audio FIFO watched for underrun
  task test_sw_underrun(int count);
    switch_setup(0);
    for (int p = 0; p < NUM_POINTS; p++) set_point(p, $urandom_range(1, 0), $urandom_range(8, 0), 2);
    note($sformatf("%0d random switches, audio DMA and saturating best-effort traffic", count));
    audio_on();
    traffic_begin();
    repeat (600) @(posedge tb.clk);
    for (int i = 0; i < count; i++) begin
      run_switch(random_other_point(), 1);
      wait_ns(1000.0 + 1000.0 * $urandom_range(4, 0));
      if (i % 10 == 9)
        note($sformatf("%0d switches, %0d playback underruns, worst blackout %0.3f us", i + 1, audio.underruns,
                       blackout_worst_ns / 1000.0));
    end
    traffic_end();
    audio_off();
    drain(40000);
    report_blackout();
  endtask

  // Switch requested with the debt at its postponement limit of 16 and audio
  // reads pending. In all-bank mode a refresh needs the whole rank, so under
  // traffic to every bank it waits until the debt reaches the limit level
  // (two below the limit), and each REFAB then pays eight units.
  task test_sw_debt_audio();
    int debt;
    int highest;
    real stop_at;
    bsl_axi_txn reads[$];
    switch_setup(1);
    audio_on();
    traffic_begin(6);
    for (int round = 0; round < 3; round++) begin
      if (point_now != 0) run_switch(0);
      note($sformatf("round %0d: saturating traffic until the debt of channel 0 rank 0 nears 14", round));
      highest = -128;
      stop_at = tb.now_ns + 100000.0;
      do begin
        wait_ns(100.0);
        read_debt(0, 0, debt);
        if (debt > highest) highest = debt;
      end while (debt < 13 && tb.now_ns < stop_at);
      reads.delete();
      for (int k = 0; k < 4; k++) reads.push_back(read_block(0, dram_addr(0, 0, k, 95, 64 * k), 64, 3));
      note($sformatf("debt %0d, audio reads pending and a switch requested at once", debt));
      check(debt >= 13, $sformatf("the debt reached at most %0d, below the limit level of 14, in 100 us", highest));
      run_switch(1 + $urandom_range(2, 0), 1);
      foreach (reads[k]) wait_done(reads[k], 20000);
      read_debt(0, 0, debt);
      note($sformatf("debt of channel 0 rank 0 after the switch is %0d", debt));
      repeat (300) @(posedge tb.clk);
    end
    traffic_end();
    audio_off();
    drain(40000);
    report_blackout(0);
  endtask

  // A write, and a read of the same bytes issued after its B, queued across
  // a switch: the read must return the written data
  task test_sw_raw();
    switch_setup(0);
    for (int i = 0; i < 12; i++) begin
      int variant;
      int target;
      int wp;
      int rp;
      logic [AXI_ADDR_W-1:0] x;
      bsl_axi_txn w;
      bsl_axi_txn r;
      variant = i % 3;
      target = random_other_point();
      wp = 1 + (i % (num_ports - 1));
      rp = (i % 2 == 0) ? wp : 0;
      x = dram_addr(i % num_channels, (i / 2) % num_ranks, i % 8, 150 + i, 64 * (i % 8));
      note($sformatf("switch to %0d, write from port %0d and read from port %0d of 0x%09h, %s", target, wp, rp, x,
                     (variant == 0) ? "write just before the request" :
                     (variant == 1) ? "write during the switch" : "read with the request"));
      if (variant != 1) w = write_block(wp, x, 64, 1);
      if (variant == 2) wait_done(w, 20000);
      fork
        run_switch(target);
        begin
          if (variant == 1) begin
            repeat (20) @(posedge tb.clk);
            w = write_block(wp, x, 64, 1);
          end
          wait_done(w, 20000);
          r = read_block(rp, x, 64, 2);
          wait_done(r, 20000);
        end
      join
      compare(w, r);
    end
    drain();
  endtask

  // Four activates just before a switch and the fifth just after
  task test_sw_faw();
    timing_t t;
    init_if_needed();
    for (int p = 0; p < NUM_POINTS; p++) begin
      t = timing_at_point(TIMING_DEFAULT, p);
      t.faw = '1;
      t.rrd = 4;
      t.ras = 8;
      t.rc = 16;
      commit_set(p, t);
      set_point(p, 0, 0);
    end
    note("faw at 127 tCK at every point, rrd at 4");
    run_switch(1);
    run_switch(0);
    for (int i = 0; i < 6; i++) begin
      int target;
      int row;
      target = (point_now == 0) ? 3 : 0;
      row = 160 + 2 * i;
      note($sformatf("reads to banks 0 to 3, a switch to %0d and a read to bank 4", target));
      for (int b = 0; b < 4; b++) void'(read_block(1, dram_addr(0, 0, b, row, 0), 32, 1));
      fork
        run_switch(target);
        begin
          repeat (2) @(posedge tb.clk);
          void'(read_block(1, dram_addr(0, 0, 4, row, 0), 32, 1));
        end
      join
      drain();
      if (act_ns[0][0].size() == 5)
        note($sformatf("fifth activate %0.1f ns after the first of the window, faw is %0.1f ns before and %0.1f ns after",
                       act_ns[0][0][4] - act_ns[0][0][0], 127.0 * 0.78125 * (1 << ((target == 0) ? 3 : 0)),
                       127.0 * 0.78125 * (1 << target)));
    end
  endtask

  // Switches in precharged idle at 4x with the reset refresh settings and a
  // short temperature poll. The units of a blackout at this rate pass the
  // postponement limit from the switch threshold, so the payment must go
  // further.
  task test_sw_blackout_4x();
    int order[$] = '{3, 0, 2, 3, 1, 0};
    int debt;
    real stop_at;
    int wait_max[4] = '{72, 36, 18, 8};
    int fast;
    switch_setup(0);

    // Stretch each blackout toward 4 us with MRW waits of about 0.9 us
    for (int p = 0; p < NUM_POINTS; p++) set_point(p, 0, 8, wait_max[p]);
    note("reset refresh settings but MR4 polled every 100 ticks, readout of tREFI x0.25, switches in precharged idle near 4 us");
    device_temperature(8'h05);
    wait_ns(10000.0);

    // Wait for the readout on every rank. Both the controller and the device
    // model take the new rate only at an MRR of MR4, so at the reset poll
    // interval of 4 ms every switch would run at 1x.
    stop_at = tb.now_ns + 20000.0;
    do begin
      wait_ns(500.0);
      count_shift(2, fast);
    end while (fast < num_channels * num_ranks && tb.now_ns < stop_at);
    note($sformatf("%0d of %0d ranks read MR4 at shift 2", fast, num_channels * num_ranks));
    check(fast == num_channels * num_ranks, "not every rank took the rate of 4x before the switches");

    traffic_begin(6);
    foreach (order[i]) begin
      // Let the debt of channel 0 rank 0 pass the switch threshold first
      stop_at = tb.now_ns + 50000.0;
      do begin
        wait_ns(100.0);
        read_debt(0, 0, debt);
      end while (debt < 12 && tb.now_ns < stop_at);
      note($sformatf("debt of channel 0 rank 0 is %0d at the switch request", debt));

      // Allow 60 us, because at 4x refresh pays down only about one unit in
      // 350 ns against the growth of the debt under traffic
      run_switch(order[i], 1, 60000.0);
      read_debt(0, 0, debt);
      note($sformatf("debt of channel 0 rank 0 after the switch is %0d", debt));
    end
    traffic_end();
    drain(40000);
    report_blackout(0);
    note("back to the nominal rate before the final checks");
    device_temperature(8'h03);
    wait_ns(10000.0);
  endtask

  // Ranks whose refresh status shows a rate shift
  task count_shift(int shift, output int count);
    count = 0;
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        logic [APB_DATA_W-1:0] value;
        reg_read(REG_REF_STATUS + APB_ADDR_W'(8 * c + 4 * r), value);
        if (int'($signed(value[10:8])) == shift) count++;
      end
    end
  endtask

  // Switch under a steady stream of row hits to one bank at four times the refresh rate
  task test_sw_row_hits();
    longint unsigned started;
    switch_setup(0, 0, 0);
    note("per-bank refresh, postponement limit 64, MR4 readout of tREFI x0.25 (rate shift 2)");
    device_temperature(8'h05);
    wait_ns(10000.0);
    row_hits_streaming = 1;
    fork
      while (row_hits_streaming) begin
        if (masters[1].ar_q.size() < 4) void'(read_block(1, dram_addr(0, 0, 0, 170, 64 * $urandom_range(31, 0)), 64, 1));
        @(posedge tb.clk);
      end
    join_none
    wait_ns(5000.0);
    for (int i = 0; i < 4; i++) begin
      started = tb.cycle;
      run_switch((point_now + 1) % 2, 1, 30000.0);
      note($sformatf("switch under row hits completed in %0d cycles", tb.cycle - started));
      wait_ns(5000.0);
    end
    row_hits_streaming = 0;
    drain(40000);
    report_blackout(0);
    note("back to the nominal rate before the final checks");
    device_temperature(8'h03);
    wait_ns(10000.0);
  endtask

  // Into 320 MHz through self-refresh with tSR at its largest value
  task test_sw_sr_320();
    timing_t t;
    init_if_needed();
    for (int p = 0; p < NUM_POINTS; p++) begin
      t = timing_at_point(TIMING_DEFAULT, p);
      t.sr = '1;
      commit_set(p, t);
      set_point(p, p == 0, (p == 3) ? 8 : 0);
    end
    note("tSR at 31 tCK everywhere, self-refresh for switches into point 0, 8 MRW entries at 40 MHz");
    traffic_begin();
    for (int i = 0; i < 4; i++) begin
      run_switch(3, 1);
      repeat (200) @(posedge tb.clk);
      run_switch(0, 1);
      repeat (200) @(posedge tb.clk);
    end
    traffic_end();
    drain(40000);
    report_blackout(0);
  endtask

  // The 8-entry MRW table at 40 MHz with the largest mode-register spacings
  task test_sw_mrw_40();
    timing_t t;
    init_if_needed();
    for (int p = 0; p < NUM_POINTS; p++) begin
      t = timing_at_point(TIMING_DEFAULT, p);
      if (p == 3) begin
        t.mrw = '1;
        t.mrd = '1;
      end
      commit_set(p, t);
      set_point(p, p == 3 && num_ranks > 1, (p == 3) ? 8 : 1, (p == 3) ? 40 : 0);
    end
    note("8 MRW entries at 40 MHz with waits of up to 40 cycles, mrw and mrd at 31 tCK");
    traffic_begin();
    for (int i = 0; i < 3; i++) begin
      run_switch(3, 1);
      repeat (200) @(posedge tb.clk);
      run_switch(i, 1);
      repeat (200) @(posedge tb.clk);
    end
    traffic_end();
    drain(40000);
    report_blackout(0);
  endtask

  // The first commands after a switch meet every constraint at exactly its
  // minimum, with the largest set in force before it
  task test_sw_min_spacing();
    string rules[$];
    init_if_needed();
    for (int p = 0; p < NUM_POINTS; p++) set_point(p, 0, 0);
    for (int target = 0; target < NUM_POINTS; target++) begin
      int from;
      from = (target + 1) % NUM_POINTS;
      note($sformatf("4 tCK set at point %0d, largest set at point %0d", target, from));
      for (int p = 0; p < NUM_POINTS; p++) commit_set(p, (p == target) ? timing_all_4() : timing_all_max());
      if (point_now != from) run_switch(from);
      // Leave commands under the largest set in flight as the switch starts,
      // and count exact minimums from the clock change on
      for (int c = 0; c < num_channels; c++) begin
        void'(write_block(num_ports - 1, dram_addr(c, 0, 7, fresh_row(), 0), 64, 1));
        for (int b = 0; b < 3; b++) void'(read_block(1, dram_addr(c, 0, b + 4, fresh_row(), 0), 64, 1));
      end
      repeat (6) @(posedge tb.clk);
      fork
        begin
          @(stretch_event);
          spacing.clear();
          foreach (rule_names[i]) hits_start[rule_names[i]] = rule_hits(rule_names[i]);
        end
      join_none
      fork
        run_switch(target);
        begin
          repeat (10) @(posedge tb.clk);
          for (int c = 0; c < num_channels; c++) begin
            for (int b = 0; b < 5; b++) void'(read_block(1, dram_addr(c, 0, b, fresh_row(), 0), 32, 1));
            for (int k = 0; k < 3; k++) void'(write_block(num_ports - 1, dram_addr(c, 0, 6, 400 + target, 64 * k), 64, 1));
          end
        end
      join
      drain();
      note("first commands after the switch");
      require_hits('{"rcd", "rrd", "ccd_rd", "ccd_wr"});
      all_scenarios();
      required_rules(rules, no_rules);
      require_hits(rules);
    end
    report_totals();
  endtask

  // A request for the point in force completes at once and traffic runs on
  task test_sw_same_point();
    switch_setup(1);
    traffic_begin();
    repeat (400) @(posedge tb.clk);
    for (int i = 0; i < 6; i++) begin
      if (i == 3) run_switch(2);
      repeat (200) @(posedge tb.clk);
      gap_worst_ns = 0.0;
      gap_last_ns = -1.0;
      gap_watch = 1;
      run_switch(point_now);
      repeat (100) @(posedge tb.clk);
      gap_watch = 0;
      note($sformatf("switch to the point in force took %0d cycles, longest gap between traffic commands %0.1f ns",
                     switch_cycles, gap_worst_ns));
      check(switch_cycles <= 16, "a switch to the point in force took more than 16 cycles");
      check(gap_worst_ns < 400.0, "traffic paused during a switch to the point in force");
    end
    traffic_end();
    drain(40000);
  endtask

  // A PHY handshake longer than the timeout raises the error and the interrupt
  task test_sw_timeout();
    logic [APB_DATA_W-1:0] data;
    real stop_at;
    switch_setup(0);
    reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_HANDSHAKE);
    note("switch timeout of 16 reference ticks (0.65 us) against the PHY's 2 us relock");
    reg_write(REG_SWITCH_TIMEOUT, 32'd16);
    start_switch_monitor();
    switch_target = 2;
    switch_running = 1;
    reg_write(REG_SWITCH_CTRL, (32'h1 << SWITCH_START) | 32'd2);
    stop_at = tb.now_ns + 10000.0;
    do begin
      wait_ns(100.0);
      reg_read(REG_IRQ_STATUS, data);
    end while (!data[IRQ_HANDSHAKE] && tb.now_ns < stop_at);
    switch_running = 0;
    check(data[IRQ_HANDSHAKE], "IRQ_STATUS.HANDSHAKE not set within 10 us");
    check(tb.irq === 1'b1, "interrupt output low with HANDSHAKE set and enabled");
    reg_read(REG_ERR_BASE + APB_ADDR_W'(8 * ERR_HANDSHAKE + 4), data);
    note($sformatf("HANDSHAKE capture INFO 0x%02h", data[23:16]));
    reg_read(REG_SWITCH_STATUS, data);
    note($sformatf("SWITCH_STATUS after the timeout: busy %0d, point %0d, step %0d", data[0], data[5:4], data[19:16]));
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_HANDSHAKE);
    @(posedge tb.clk);
    reg_read(REG_IRQ_STATUS, data);
    check(!data[IRQ_HANDSHAKE], "IRQ_STATUS.HANDSHAKE still set after its clear");
    check(tb.irq === 1'b0, "interrupt output still high after the clear");
  endtask

  // No command in a stretched cycle or in the cycle that asks for it, over many switches
  task test_sw_stretch();
    longint unsigned stretches_start;
    int moves;
    switch_setup(0, 2, 1);
    for (int p = 0; p < NUM_POINTS; p++) set_point(p, p[0], 1);
    audio_on();
    traffic_begin();
    stretches_start = stretches;
    moves = 0;
    for (int i = 0; i < 20; i++) begin
      run_switch(random_other_point());
      moves++;
      repeat ($urandom_range(400, 20)) @(posedge tb.clk);
    end
    traffic_end();
    audio_off();
    drain(40000);
    note($sformatf("%0d switches, %0d stretched cycles, %0d commands in or just before them", moves,
                   stretches - stretches_start, stretch_violations));
    check(stretches - stretches_start == moves, "stretched cycles do not match the switches");
    check(stretch_violations == 0, "commands issued while the clock was stretched");
  endtask

  // Register tests

  // One field as the register reference or the header describes it
  typedef struct {
    string reg_name;
    string name;
    int    offset;
    int    lsb;
    int    msb;
    string access;
    bit    has_reset;
    longint reset;
    bit    fixed_small;
  } field_desc_t;

  field_desc_t     doc_fields[$];

  function string trim(string s);
    int a;
    int b;
    a = 0;
    b = s.len() - 1;
    while (a <= b && (s[a] == " " || s[a] == "\t" || s[a] == "\n" || s[a] == "\r")) a++;
    while (b >= a && (s[b] == " " || s[b] == "\t" || s[b] == "\n" || s[b] == "\r")) b--;
    return (a > b) ? "" : s.substr(a, b);
  endfunction

  function bit starts_with(string s, string prefix);
    return s.len() >= prefix.len() && s.substr(0, prefix.len() - 1) == prefix;
  endfunction

  function bit ends_with(string s, string suffix);
    return s.len() >= suffix.len() && s.substr(s.len() - suffix.len(), s.len() - 1) == suffix;
  endfunction

  function bit underline(string s, byte mark);
    foreach (s[i]) if (s[i] != mark) return 0;
    return 1;
  endfunction

  // A number as the register tables write it: 0x hex or decimal
  function bit parse_number(string s, output longint value);
    s = trim(s);
    value = 0;
    if (s.len() == 0) return 0;
    if (starts_with(s, "0x") || starts_with(s, "0X")) begin
      string digits;
      digits = s.substr(2, s.len() - 1);
      for (int i = 0; i < digits.len(); i++) begin
        byte ch;
        ch = digits[i];
        if (ch >= "0" && ch <= "9") value = value * 16 + (ch - "0");
        else if (ch >= "a" && ch <= "f") value = value * 16 + (ch - "a" + 10);
        else if (ch >= "A" && ch <= "F") value = value * 16 + (ch - "A" + 10);
        else if (ch == "u" || ch == "U") break;
        else return 0;
      end
      return 1;
    end
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] < "0" || s[i] > "9") return 0;
      value = value * 10 + (s[i] - "0");
    end
    return 1;
  endfunction

  // The reset entry of a field for this build: "0x1", "0x1 small, 0x2 large" or "input"
  function bit reset_for_build(string s, output longint value);
    int comma;
    s = trim(s);
    comma = -1;
    for (int i = 0; i < s.len(); i++) if (s[i] == ",") comma = i;
    if (comma >= 0) begin
      string small_part;
      string large_part;
      small_part = trim(s.substr(0, comma - 1));
      large_part = trim(s.substr(comma + 1, s.len() - 1));
      if (ends_with(small_part, " small")) small_part = small_part.substr(0, small_part.len() - 7);
      if (ends_with(large_part, " large")) large_part = large_part.substr(0, large_part.len() - 7);
      return parse_number((num_channels > 1) ? large_part : small_part, value);
    end
    return parse_number(s, value);
  endfunction

  // Start offsets of the registers that the document places relative to a base
  function void copies(string reg_name, output int bases[$]);
    bases.delete();
    if (starts_with(reg_name, "TIMING") && reg_name != "TIMING_COMMIT")
      for (int p = 0; p < NUM_POINTS; p++) bases.push_back(256 + 64 * p);
    else if (reg_name == "REF_STATUS")
      for (int c = 0; c < 2; c++) for (int r = 0; r < 2; r++) bases.push_back('h280 + 8 * c + 4 * r);
    else if (reg_name == "POINT_CFG")
      for (int p = 0; p < NUM_POINTS; p++) bases.push_back('h390 + 4 * p);
    else if (reg_name == "ERR_ADDR" || reg_name == "ERR_INFO")
      for (int e = 0; e < bsl_cfg_pkg::NUM_ERR; e++) bases.push_back('h500 + 8 * e);
    else if (reg_name == "MRW_ENTRY")
      for (int p = 0; p < NUM_POINTS; p++) for (int n = 0; n < 8; n++) bases.push_back('h600 + 32 * p + 4 * n);
    else if (reg_name == "INIT_MRW_ENTRY")
      for (int n = 0; n < 16; n++) bases.push_back('h700 + 4 * n);
    else if (reg_name == "TEMP_ENTRY")
      for (int n = 0; n < 8; n++) bases.push_back('h800 + 4 * n);
    else if (starts_with(reg_name, "CNT_") && reg_name != "CNT_CTRL" && reg_name != "CNT_STATUS")
      for (int p = 0; p < 4; p++) for (int d = 0; d < 2; d++) bases.push_back('h900 + 64 * p + 32 * d);
    else bases.push_back(0);
  endfunction

  // Read the field tables of the register reference
  task parse_register_doc(string path);
    int fd;
    string line;
    string section_reg;
    string previous;
    string cells[$];
    int current_offset;
    bit relative;
    bit in_table;
    bit header_done;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(0, $sformatf("cannot open %s", path));
      return;
    end
    doc_fields.delete();
    section_reg = "";
    in_table = 0;
    while (!$feof(fd)) begin
      string t;
      if ($fgets(line, fd) == 0) break;
      t = trim(line);

      // Section titles carry the register name in parentheses
      if (t.len() > 2 && (underline(t, "~") || underline(t, "-") || underline(t, "="))) begin
        int open_at;
        open_at = -1;
        for (int i = previous.len() - 1; i >= 0; i--) if (previous[i] == "(") begin
          open_at = i;
          break;
        end
        section_reg = (open_at >= 0 && previous[previous.len() - 1] == ")") ?
                      previous.substr(open_at + 1, previous.len() - 2) : "";
        in_table = 0;
        previous = t;
        continue;
      end
      previous = t;
      if (t == ".. list-table::") begin
        in_table = 1;
        header_done = 0;
        cells.delete();
        continue;
      end
      if (!in_table) continue;

      // Rows start with "* -", later cells with "-"
      if (starts_with(t, "* -") || t == "* -") begin
        if (cells.size() > 0) take_row(cells, section_reg, current_offset, relative, header_done);
        cells.delete();
        cells.push_back(trim(t.substr(3, t.len() - 1)));
      end else if (starts_with(t, "- ") || t == "-") begin
        cells.push_back(trim(t.substr(1, t.len() - 1)));
      end else if (t.len() > 0 && !starts_with(t, ":") && cells.size() > 0) begin
        cells[$] = {cells[$], " ", t};
      end else if (t.len() == 0 && cells.size() > 0 && !starts_with(line, "   ")) begin
        take_row(cells, section_reg, current_offset, relative, header_done);
        cells.delete();
        in_table = 0;
      end
    end
    if (in_table && cells.size() > 0) take_row(cells, section_reg, current_offset, relative, header_done);
    $fclose(fd);
  endtask

  // One row of a field table: offset, field, bits, access, reset, meaning
  function void take_row(string cells[$], string reg_name, inout int current_offset, inout bit relative,
                         inout bit header_done);
    field_desc_t f;
    longint value;
    int colon;
    if (!header_done) begin
      header_done = 1;
      if (cells.size() < 6 || cells[0] != "offset" || cells[1] != "field") header_done = 0;
      return;
    end
    if (cells.size() < 6) return;
    if (cells[0] != "") begin
      relative = starts_with(cells[0], "+");
      if (!parse_number(relative ? cells[0].substr(1, cells[0].len() - 1) : cells[0], value)) return;
      current_offset = int'(value);
    end
    f.reg_name = reg_name;
    f.name = cells[1];
    f.offset = current_offset;
    colon = -1;
    for (int i = 0; i < cells[2].len(); i++) if (cells[2][i] == ":") colon = i;
    if (colon < 0) begin
      if (!parse_number(cells[2], value)) return;
      f.msb = int'(value);
      f.lsb = int'(value);
    end else begin
      if (!parse_number(cells[2].substr(0, colon - 1), value)) return;
      f.msb = int'(value);
      if (!parse_number(cells[2].substr(colon + 1, cells[2].len() - 1), value)) return;
      f.lsb = int'(value);
    end
    f.access = cells[3];
    f.has_reset = reset_for_build(cells[4], value);
    f.reset = value;
    f.fixed_small = 0;
    if (has_text(cells[5], "fixed at")) f.fixed_small = 1;
    if (!relative) doc_fields.push_back(f);
    else begin
      int bases[$];
      copies(reg_name, bases);
      foreach (bases[k]) begin
        field_desc_t g;
        g = f;
        g.offset = bases[k] + current_offset;
        doc_fields.push_back(g);
      end
    end
  endfunction

  // Whether a register belongs to a channel, rank or port that this build lacks
  function bit absent_in_build(int offset);
    if (offset >= 'h280 && offset < 'h290) begin
      int c;
      int r;
      c = (offset - 'h280) / 8;
      r = ((offset - 'h280) % 8) / 4;
      return c >= num_channels || r >= num_ranks;
    end
    if (offset >= 'h900 && offset < 'ha00) return (offset - 'h900) / 64 >= num_ports;
    return 0;
  endfunction

  function logic [APB_DATA_W-1:0] field_mask(field_desc_t f);
    logic [APB_DATA_W-1:0] m;
    m = '0;
    for (int b = f.lsb; b <= f.msb; b++) m[b] = 1'b1;
    return m;
  endfunction

  // Group the fields by address
  function void by_address(field_desc_t fields[$], output int addresses[$], output int index[int][$]);
    addresses.delete();
    index.delete();
    foreach (fields[i]) begin
      if (!index.exists(fields[i].offset)) addresses.push_back(fields[i].offset);
      index[fields[i].offset].push_back(i);
    end
    addresses.sort();
  endfunction

  // Check reset values and access types of every register through the port
  task check_registers(field_desc_t fields[$], string source);
    int addresses[$];
    int index[int][$];
    int regs_checked;
    int fields_checked;
    by_address(fields, addresses, index);
    regs_checked = 0;
    fields_checked = 0;
    foreach (addresses[a]) begin
      int offset;
      logic [APB_DATA_W-1:0] data;
      logic [APB_DATA_W-1:0] known_mask;
      logic [APB_DATA_W-1:0] expected;
      logic [APB_DATA_W-1:0] rw_mask;
      logic [APB_DATA_W-1:0] fixed_mask;
      logic [APB_DATA_W-1:0] used_mask;
      bit all_ro;
      bit any_trigger;
      bit absent;
      offset = addresses[a];
      absent = absent_in_build(offset);
      known_mask = '0;
      expected = '0;
      rw_mask = '0;
      fixed_mask = '0;
      used_mask = '0;
      all_ro = 1;
      any_trigger = 0;
      for (int k = 0; k < index[offset].size(); k++) begin
        field_desc_t f;
        f = fields[index[offset][k]];
        fields_checked++;
        used_mask |= field_mask(f);
        if (f.access != "RO") all_ro = 0;
        if (f.access == "WO") any_trigger = 1;
        if (f.access == "RW") begin
          if (f.fixed_small && ((f.name == "TWO_CHANNELS" && num_channels == 1) ||
                                (f.name == "TWO_RANKS" && num_ranks == 1)))
            fixed_mask |= field_mask(f);
          else rw_mask |= field_mask(f);
        end
        if (f.has_reset) begin
          known_mask |= field_mask(f);
          expected |= (APB_DATA_W'(f.reset) << f.lsb) & field_mask(f);
        end
        if (f.access == "WO") known_mask |= field_mask(f);
      end
      if (absent) begin
        known_mask = '1;
        expected = '0;
        rw_mask = '0;
      end

      // Reset value, and bits that no field uses read 0
      reg_read(APB_ADDR_W'(offset), data);
      check((data & ~used_mask) == 0, $sformatf("%s: 0x%03h reads 0x%08h, bits outside its fields set", source,
                                                offset, data));
      check((data & known_mask) == (expected & known_mask),
            $sformatf("%s: 0x%03h reads 0x%08h after reset, expected 0x%08h in bits 0x%08h", source, offset, data,
                      expected, known_mask));
      regs_checked++;

      // Access types
      if (all_ro) begin
        reg_write(APB_ADDR_W'(offset), ~data, 1);
      end else if (!any_trigger) begin
        logic [APB_DATA_W-1:0] original;
        logic [APB_DATA_W-1:0] pattern;
        original = data;
        for (int k = 0; k < 3; k++) begin
          pattern = (k == 0) ? '1 : (k == 1) ? '0 : {$urandom()};
          reg_write(APB_ADDR_W'(offset), pattern);
          reg_read(APB_ADDR_W'(offset), data);
          check((data & ~used_mask) == 0, $sformatf("%s: 0x%03h wrote 0x%08h, unused bits read 0x%08h", source,
                                                    offset, pattern, data & ~used_mask));
          check((data & rw_mask) == (pattern & rw_mask),
                $sformatf("%s: 0x%03h wrote 0x%08h, RW bits 0x%08h read 0x%08h", source, offset, pattern, rw_mask, data));
          check((data & fixed_mask) == (expected & fixed_mask),
                $sformatf("%s: 0x%03h fixed bits 0x%08h moved to 0x%08h", source, offset, fixed_mask, data));
          check((data & ~(rw_mask | fixed_mask) & known_mask) == (original & ~(rw_mask | fixed_mask) & known_mask),
                $sformatf("%s: 0x%03h read-only bits changed to 0x%08h after a write", source, offset, data));
        end
        reg_write(APB_ADDR_W'(offset), original);
      end else begin
        check(data == 0, $sformatf("%s: write-only register 0x%03h reads 0x%08h", source, offset, data));
      end
    end
    note($sformatf("%s: %0d registers and %0d fields checked", source, regs_checked, fields_checked));
  endtask

  // Every word that no register holds answers PSLVERR, reads 0 and takes no write
  task check_unmapped(field_desc_t fields[$]);
    int addresses[$];
    int index[int][$];
    int refused;
    by_address(fields, addresses, index);
    refused = 0;
    for (int offset = 0; offset < 4096; offset += 4) begin
      logic [APB_DATA_W-1:0] data;
      if (index.exists(offset)) continue;
      reg_read(APB_ADDR_W'(offset), data, 1);
      check(data == 0, $sformatf("refused read of 0x%03h returns 0x%08h", offset, data));
      reg_write(APB_ADDR_W'(offset), '0, 1);
      refused++;
    end
    note($sformatf("%0d unmapped words refused", refused));
  endtask

  task test_regs_doc();
    logic [APB_DATA_W-1:0] data;
    controller_reset(20);
    @(posedge tb.clk);
    parse_register_doc("doc/registers.rst");
    note($sformatf("%0d fields read from the register reference", doc_fields.size()));
    check(doc_fields.size() > 100, "too few fields in the register reference");
    check_registers(doc_fields, "register reference");
    check_unmapped(doc_fields);
    note("refused starts");
    reg_write(REG_SWITCH_CTRL, (32'h1 << SWITCH_START) | 32'h1, 1);
    reg_read(REG_SWITCH_STATUS, data);
    check(!data[0], "a refused switch start set SWITCH_STATUS.BUSY");
    init_if_needed();
    reg_write(REG_INIT_CTRL, 32'h1, 1);
  endtask

  // Read the offsets, fields and reset values of the C header
  task parse_register_header(string path, output field_desc_t fields[$], output int failures);
    int fd;
    string line;
    longint offsets[string];
    longint resets[string];
    longint shifts[string];
    longint masks[string];
    string access_of[string];
    string pending_access;
    fd = $fopen(path, "r");
    failures = 0;
    fields.delete();
    if (fd == 0) begin
      check(0, $sformatf("cannot open %s", path));
      failures++;
      return;
    end
    pending_access = "RW";
    while (!$feof(fd)) begin
      string t;
      string name;
      string value_text;
      longint value;
      int n;
      if ($fgets(line, fd) == 0) break;
      t = trim(line);
      if (starts_with(t, "/*")) begin
        pending_access = "RW";
        foreach (t[i]) begin
          if (t.len() - i >= 9 && t.substr(i, i + 8) == "read-only") pending_access = "RO";
          if (t.len() - i >= 10 && t.substr(i, i + 9) == "write-only") pending_access = "WO";
        end
        continue;
      end
      if (!starts_with(t, "#define BSL_")) continue;

      // A register placed by a macro of its index, relative to its table
      if (has_text(t, "_OFFSET(")) begin
        string reg_name;
        int at;
        at = find_text(t, "_OFFSET(");
        reg_name = t.substr(12, at - 1);
        value = 0;
        if (find_text(t, "+ 0x") >= 0 && ends_with(t, "u)")) begin
          string tail;
          tail = t.substr(find_last(t, "+ 0x") + 2, t.len() - 2);
          void'(parse_number(tail, value));
        end
        if (reg_name != "TIMING_SET" && reg_name != "CNT") begin
          offsets[reg_name] = value;
          access_of[reg_name] = pending_access;
        end
        continue;
      end
      name = "";
      value_text = "";
      n = $sscanf(t, "#define %s %s", name, value_text);
      if (n < 2) begin
        if (!ends_with(name, "_H")) begin
          check(0, $sformatf("header line without a value: %s", t));
          failures++;
        end
        continue;
      end
      if (!parse_number(value_text, value)) continue;
      name = name.substr(4, name.len() - 1);
      if (ends_with(name, "_OFFSET")) begin
        offsets[name.substr(0, name.len() - 8)] = value;
        access_of[name.substr(0, name.len() - 8)] = pending_access;
      end else if (ends_with(name, "_RESET_SMALL")) begin
        if (num_channels == 1) resets[name.substr(0, name.len() - 13)] = value;
      end else if (ends_with(name, "_RESET_LARGE")) begin
        if (num_channels > 1) resets[name.substr(0, name.len() - 13)] = value;
      end else if (ends_with(name, "_RESET")) resets[name.substr(0, name.len() - 7)] = value;
      else if (ends_with(name, "_SHIFT")) shifts[name.substr(0, name.len() - 7)] = value;
      else if (ends_with(name, "_MASK")) masks[name.substr(0, name.len() - 6)] = value;
    end
    $fclose(fd);

    // Every mask needs its shift, and every field its register
    foreach (masks[field_name]) begin
      string reg_name;
      field_desc_t f;
      int bases[$];
      reg_name = "";
      foreach (offsets[r]) if (starts_with(field_name, {r, "_"}) && r.len() > reg_name.len()) reg_name = r;
      if (reg_name == "") continue;
      if (!shifts.exists(field_name)) begin
        check(0, $sformatf("header field %s has a mask but no shift", field_name));
        failures++;
        continue;
      end
      if ((masks[field_name] >> shifts[field_name]) << shifts[field_name] != masks[field_name] ||
          masks[field_name][shifts[field_name]] != 1'b1) begin
        check(0, $sformatf("header field %s: mask 0x%08h does not start at shift %0d", field_name,
                           masks[field_name], shifts[field_name]));
        failures++;
      end
      f.reg_name = reg_name;
      f.name = field_name.substr(reg_name.len() + 1, field_name.len() - 1);
      f.lsb = int'(shifts[field_name]);
      f.msb = f.lsb;
      while (f.msb < 31 && masks[field_name][f.msb + 1]) f.msb++;
      f.access = access_of[reg_name];
      f.has_reset = resets.exists(reg_name);
      f.reset = f.has_reset ? (resets[reg_name] >> f.lsb) & ((longint'(1) << (f.msb - f.lsb + 1)) - 1) : 0;
      f.fixed_small = (f.name == "TWO_CHANNELS" || f.name == "TWO_RANKS");
      if (offsets[reg_name] < 'h40 && copies_header(reg_name, bases)) begin
        foreach (bases[k]) begin
          field_desc_t g;
          g = f;
          g.offset = bases[k] + int'(offsets[reg_name]);
          fields.push_back(g);
        end
      end else begin
        f.offset = int'(offsets[reg_name]);
        fields.push_back(f);
      end
    end
  endtask

  function int find_text(string s, string part);
    for (int i = 0; i + part.len() <= s.len(); i++) if (s.substr(i, i + part.len() - 1) == part) return i;
    return -1;
  endfunction

  function int find_last(string s, string part);
    for (int i = s.len() - part.len(); i >= 0; i--) if (s.substr(i, i + part.len() - 1) == part) return i;
    return -1;
  endfunction

  function bit has_text(string s, string part);
    return find_text(s, part) >= 0;
  endfunction

  // Registers whose header offset is relative to a set, table or block base
  function bit copies_header(string reg_name, output int bases[$]);
    string doc_name;
    doc_name = reg_name;
    if (starts_with(reg_name, "CNT_") && reg_name != "CNT_CTRL" && reg_name != "CNT_STATUS") doc_name = "CNT_BLOCK";
    copies(doc_name == "CNT_BLOCK" ? "CNT_BURSTS" : doc_name, bases);
    return !(bases.size() == 1 && bases[0] == 0);
  endfunction

  // Header, document and register file agree
  task test_regs_header();
    field_desc_t from_header[$];
    int failures;
    int matched;
    controller_reset(20);
    @(posedge tb.clk);
    parse_register_header("include/bsl_regs.h", from_header, failures);
    note($sformatf("%0d fields read from the header, %0d malformed lines", from_header.size(), failures));
    parse_register_doc("doc/registers.rst");
    note($sformatf("%0d fields read from the register reference", doc_fields.size()));

    // Compare field by field with the document
    matched = 0;
    foreach (doc_fields[i]) begin
      bit found;
      found = 0;
      foreach (from_header[j]) begin
        if (from_header[j].offset != doc_fields[i].offset || from_header[j].lsb != doc_fields[i].lsb) continue;
        found = 1;
        matched++;
        check(from_header[j].msb == doc_fields[i].msb,
              $sformatf("0x%03h %s.%s: header bits %0d:%0d, reference %0d:%0d", doc_fields[i].offset,
                        doc_fields[i].reg_name, doc_fields[i].name, from_header[j].msb, from_header[j].lsb,
                        doc_fields[i].msb, doc_fields[i].lsb));
        if (from_header[j].has_reset && doc_fields[i].has_reset && !absent_in_build(doc_fields[i].offset))
          check(from_header[j].reset == doc_fields[i].reset,
                $sformatf("0x%03h %s.%s: header reset 0x%0h, reference 0x%0h", doc_fields[i].offset,
                          doc_fields[i].reg_name, doc_fields[i].name, from_header[j].reset, doc_fields[i].reset));
        if (doc_fields[i].access == "RO" || doc_fields[i].access == "WO")
          check(from_header[j].access == doc_fields[i].access,
                $sformatf("0x%03h %s.%s: header says %s, reference %s", doc_fields[i].offset,
                          doc_fields[i].reg_name, doc_fields[i].name, from_header[j].access, doc_fields[i].access));
        break;
      end
      check(found, $sformatf("0x%03h %s.%s bits %0d:%0d is missing from the header", doc_fields[i].offset,
                             doc_fields[i].reg_name, doc_fields[i].name, doc_fields[i].msb, doc_fields[i].lsb));
    end
    note($sformatf("%0d fields of the reference found in the header", matched));
    foreach (from_header[j]) begin
      bit found;
      found = 0;
      foreach (doc_fields[i]) if (from_header[j].offset == doc_fields[i].offset && from_header[j].lsb == doc_fields[i].lsb) found = 1;
      check(found, $sformatf("header field %s.%s at 0x%03h bit %0d is not in the reference", from_header[j].reg_name,
                             from_header[j].name, from_header[j].offset, from_header[j].lsb));
    end

    // The register file as the header describes it, with the access types of
    // the reference where the header comments give none
    foreach (from_header[j]) begin
      foreach (doc_fields[i]) begin
        if (from_header[j].offset == doc_fields[i].offset && from_header[j].lsb == doc_fields[i].lsb) begin
          from_header[j].access = doc_fields[i].access;
          from_header[j].fixed_small = doc_fields[i].fixed_small;
        end
      end
    end
    check_registers(from_header, "header");
  endtask

  // Per-port counters

  // Counter word of a port and direction
  function logic [APB_ADDR_W-1:0] counter_address(int port, bit write, int word);
    return REG_CNT + APB_ADDR_W'(64 * port + (write ? 32 : 0) + 4 * word);
  endfunction

  // Read the snapshot of every port and compare it with the reference model
  task compare_counters(string label);
    for (int p = 0; p < num_ports; p++) begin
      for (int d = 0; d < 2; d++) begin
        logic [APB_DATA_W-1:0] w[6];
        longint unsigned bursts;
        longint unsigned bytes;
        longint unsigned sum;
        longint unsigned worst;
        for (int k = 0; k < 6; k++) reg_read(counter_address(p, d, k), w[k]);
        bursts = w[0];
        bytes = {w[2][15:0], w[1]};
        sum = {w[4][15:0], w[3]};
        worst = w[5][15:0];
        note($sformatf("%s port %0d %s: %0d bursts, %0d bytes, latency sum %0d worst %0d; model %0d, %0d, %0d, %0d",
                       label, p, d ? "writes" : "reads", bursts, bytes, sum, worst, model.stat_bursts[p][d],
                       model.stat_bytes[p][d], model.stat_latency_sum[p][d], model.stat_latency_max[p][d]));
        check(bursts == model.stat_bursts[p][d], $sformatf("port %0d %s burst count", p, d ? "write" : "read"));
        check(bytes == model.stat_bytes[p][d], $sformatf("port %0d %s byte count", p, d ? "write" : "read"));
        check(sum == model.stat_latency_sum[p][d], $sformatf("port %0d %s summed latency", p, d ? "write" : "read"));
        check(worst == model.stat_latency_max[p][d], $sformatf("port %0d %s worst latency", p, d ? "write" : "read"));
      end
    end
  endtask

  // Write CNT_CTRL and tell the model the cycle in which the write acts
  task counter_control(bit start, bit stop, bit snapshot);
    logic [APB_DATA_W-1:0] value;
    value = {29'h0, snapshot, stop, start};
    reg_write(REG_CNT_CTRL, value);
    model.stat_control(tb.cycle, start, stop, snapshot);
  endtask

  task random_full_bursts(int count);
    for (int i = 0; i < count; i++) begin
      for (int p = 0; p < num_ports; p++) begin
        logic [AXI_ADDR_W-1:0] a;
        int len;
        a = dram_addr($urandom_range(num_channels - 1, 0), $urandom_range(num_ranks - 1, 0), $urandom_range(7, 0),
                      500 + $urandom_range(15, 0), 16 * $urandom_range(63, 0));
        len = $urandom_range(15, 0);
        if ((a & 12'hfff) + 16 * (len + 1) > 4096) len = 0;
        if ($urandom_range(1, 0)) begin
          logic [AXI_DATA_W-1:0] data[$];
          logic [AXI_STRB_W-1:0] strb[$];
          fill(len + 1, data, strb);
          void'(masters[p].write(a, len, 4, BURST_INCR, AXI_ID_W'($urandom_range(3, 0)), data, strb));
        end else begin
          void'(masters[p].read(a, len, 4, BURST_INCR, AXI_ID_W'($urandom_range(3, 0))));
        end
      end
    end
  endtask

  // Counters over firmware windows, with traffic crossing the window edges
  task test_counters();
    logic [APB_DATA_W-1:0] data;
    init_if_needed();
    note("window 1: idle edges");
    counter_control(1, 0, 0);
    reg_read(REG_CNT_STATUS, data);
    check(data[0], "CNT_STATUS.RUNNING low in an open window");
    random_full_bursts(40);
    drain(40000);
    counter_control(0, 0, 1);
    compare_counters("window 1");

    note("window 2: snapshot while traffic runs, then stop and a last snapshot");
    counter_control(1, 0, 0);
    random_full_bursts(40);
    repeat (300) @(posedge tb.clk);
    counter_control(0, 0, 1);
    compare_counters("window 2 open");
    repeat (200) @(posedge tb.clk);
    counter_control(0, 1, 0);
    reg_read(REG_CNT_STATUS, data);
    check(!data[0], "CNT_STATUS.RUNNING high after STOP");
    drain(40000);
    counter_control(0, 0, 1);
    compare_counters("window 2 closed");

    note("window 3: START and SNAPSHOT together under traffic");
    counter_control(1, 0, 0);
    masters[1].b_ready_pct = 50;
    masters[1].r_ready_pct = 50;
    random_full_bursts(30);
    repeat (250) @(posedge tb.clk);
    counter_control(1, 0, 1);
    compare_counters("window 3 first half");
    drain(40000);
    counter_control(0, 0, 1);
    compare_counters("window 3 second half");
    reg_read(REG_CNT_STATUS, data);
    check(data[15:8] == 0, $sformatf("CNT_STATUS.SATURATED reads 0x%02h", data[15:8]));
  endtask

  // Main-path tests

  // A low-weight best-effort port under audio and heavy best-effort load gets served
  task test_mp_starve(int cycles);
    longint unsigned stop_at;
    longint unsigned worst;
    int served;
    bsl_axi_txn pending[$];
    init_if_needed();
    reg_write(REG_QOS, {6'h0, 10'd64, 4'd15, 4'd15, 4'd1, 4'd1});
    note("weights 1, 15, 15, starvation limit 64 cycles, audio DMA and ports 2 and 3 saturating on channel 0");
    audio_on();
    stop_at = tb.cycle + cycles;
    worst = 0;
    served = 0;
    for (int p = 1; p < num_ports; p++) begin
      masters[p].max_reads = 8;
      masters[p].max_writes = 8;
    end
    while (tb.cycle < stop_at) begin
      for (int p = 2; p < num_ports; p++) begin
        if (masters[p].ar_q.size() + masters[p].aw_q.size() < 6) begin
          logic [AXI_ADDR_W-1:0] a;
          a = dram_addr(0, $urandom_range(num_ranks - 1, 0), $urandom_range(6, 0), 600 + $urandom_range(63, 0),
                        64 * $urandom_range(31, 0));
          if ($urandom_range(1, 0)) void'(write_block(p, a, 64, 1));
          else void'(read_block(p, a, 64, 1));
        end
      end
      if (pending.size() < 2)
        pending.push_back(read_block(1, dram_addr(0, 0, $urandom_range(6, 0), 700 + $urandom_range(63, 0), 0), 64, 2));
      while (pending.size() > 0 && pending[0].done) begin
        bsl_axi_txn t;
        t = pending.pop_front();
        served++;
        if (t.done_cycle - t.accept_cycle > worst) worst = t.done_cycle - t.accept_cycle;
      end
      foreach (pending[i])
        if (pending[i].accepted && tb.cycle - pending[i].accept_cycle > 3000)
          $fatal(1, "%s: port 1 read waits %0d cycles", test_name, tb.cycle - pending[i].accept_cycle);
      @(posedge tb.clk);
    end
    audio_off();
    drain(40000);
    note($sformatf("port 1 completed %0d reads, worst latency %0d cycles", served, worst));
    check(served > 0, "port 1 was never served");
  endtask

  // Forwarded reads in an unbroken stream leave a waiting DRAM read a bounded wait
  task test_mp_fwd_stream();
    logic [AXI_ADDR_W-1:0] x;
    bsl_axi_txn victim;
    int q;
    init_if_needed();
    q = be_port(0);
    for (int c = 0; c < num_channels; c++) begin
      x = dram_addr(c, 0, 2, 720, 0);
      note($sformatf("channel %0d: writes and forwarded reads of 0x%09h back to back, a DRAM read from port %0d",
                     c, x, num_ports - 1));
      masters[q].max_reads = 16;
      masters[q].max_writes = 16;
      for (int round = 0; round < 4; round++) begin
        longint unsigned stop_at;
        victim = null;
        stop_at = tb.cycle + 1500;
        while (tb.cycle < stop_at) begin
          if (masters[q].aw_q.size() < 2) void'(write_block(q, x, 64, 1));
          if (masters[q].ar_q.size() < 6) void'(read_block(q, x, 64, 2));
          if (victim == null && tb.cycle + 1300 == stop_at)
            victim = read_block(num_ports - 1, dram_addr(c, 0, 3, 721 + round, 0), 64, 3);
          if (victim != null && victim.accepted && !victim.done && tb.cycle - victim.accept_cycle > 1000)
            $fatal(1, "%s: DRAM read held %0d cycles behind forwarded reads", test_name, tb.cycle - victim.accept_cycle);
          @(posedge tb.clk);
        end
        wait_done(victim, 2000);
        note($sformatf("DRAM read behind the stream took %0d cycles", victim.done_cycle - victim.accept_cycle));
        drain();
      end
    end
  endtask

  // Large audio reads with RREADY held low leave best-effort traffic running
  task test_mp_audio_rready();
    int lengths[$] = '{16, 128, 256};
    init_if_needed();
    for (int c = 0; c < num_channels; c++) begin
      foreach (lengths[i]) begin
        bsl_axi_txn big;
        int done_start;
        int q;
        axi_burst_e kind;
        q = be_port(i);
        kind = (i == 0) ? BURST_FIXED : BURST_INCR;
        masters[0].r_hold = 1;
        big = masters[0].read(dram_addr(c, 0, 0, 730 + i, 0), lengths[i] - 1, 4, kind, 1);
        repeat (100) @(posedge tb.clk);
        done_start = masters[q].reads_done + masters[q].writes_done;
        note($sformatf("channel %0d: audio %s read of %0d beats with RREADY low, port %0d works", c, kind.name(),
                       lengths[i], q));
        for (int k = 0; k < 24; k++) begin
          void'(read_block(q, dram_addr(c, 0, 4, 740 + i, 64 * k), 64, 1));
          void'(write_block(q, dram_addr(c, 0, 5, 740 + i, 64 * k), 64, 2));
        end
        port_idle(q, 20000);
        note($sformatf("port %0d completed %0d bursts while the audio read was stalled", q,
                       masters[q].reads_done + masters[q].writes_done - done_start));
        check(!big.done, "audio read finished while RREADY was low");
        masters[0].r_hold = 0;
        wait_done(big, 20000);
        drain();
      end
    end
  endtask

endclass
