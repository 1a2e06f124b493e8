// Map, interrupt, limit, sleep and reference reset tests

class bsl_gap_tests extends bsl_release_tests;

  localparam int ERR_SOURCE_DECERR = 0;
  localparam int ERR_SOURCE_SLVERR = 1;
  localparam int ERR_SOURCE_TEMP_RANGE = 6;
  localparam int IRQ_DECERR = 1;

  // Power state of every rank, from the commands on the DFI
  logic [MAX_RANKS-1:0] rank_in_sr[MAX_CHANNELS];
  logic [MAX_RANKS-1:0] rank_in_pd[MAX_CHANNELS];
  bit                   sleep_watching;

  // Background bursts of every type, with the audio port kept to 64-byte
  // blocks inside its queue reserve where audio_blocks is set
  bit                   bursts_on;
  bit                   audio_blocks;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    if (base != "map_bursts" && base != "irq_errors" && base != "queue_settings" && base != "starve_limits" &&
        base != "switch_asleep" && base != "switch_bursts" && base != "switch_bursts_audio64" &&
        base != "ref_reset_switch")
      return;
    power_up_mode = 1;
    refresh_check_mode = 1;
    if (base == "irq_errors") refresh_cfg.temp_interval = 24'd100;
    // A PHY master window waits up to its deferral for a switch, so a short
    // one lets the windows between switches run alone within the test's wait
    if (base == "switch_bursts" || base == "switch_bursts_audio64") init_cfg.master_defer = 16'd16;
    audio_blocks = base == "switch_bursts_audio64";
    if (base == "switch_asleep") begin
      power_cfg.pd_enable = 1'b1;
      power_cfg.pd_idle = 12'd16;
      power_cfg.sr_enable = 1'b1;
      power_cfg.sr_idle = 20'd24;
    end
  endfunction

  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "map_bursts":      test_map_bursts();
      "irq_errors":      test_irq_errors();
      "queue_settings":  test_queue_settings(cycles > 0 ? cycles : 6000);
      "starve_limits":   test_starve_limits(cycles > 0 ? cycles : 12000);
      "switch_asleep":   test_switch_asleep();
      "switch_bursts", "switch_bursts_audio64": test_switch_bursts();
      "ref_reset_switch": test_ref_reset_switch();
      default: super.run_more(base, cycles, found);
    endcase
  endtask

  // Bursts under a moved map with bank hashing

  // Random bursts of every type, size and strobe pattern over two regions of
  // the moved 4 Gb map, one at the bottom and one at the top of the capacity,
  // then hot blocks hit from every port, then each region read back
  task test_map_bursts();
    logic [AXI_ADDR_W-1:0] bases[2];
    logic [AXI_ADDR_W-1:0] hot[$];
    int span;
    bsl_axi_txn outside;

    // Program the map before any traffic
    program_map(feature_map());
    repeat (4) @(posedge tb.clk);
    span = 65536;
    bases[0] = '0;
    bases[1] = AXI_ADDR_W'(capacity - longint'(span));

    // Preload both regions
    foreach (bases[b]) begin
      note($sformatf("preload 64 KB at 0x%09h", bases[b]));
      for (int a = 0; a < span; a += 256) void'(write_block(be_port(a / 256), bases[b] + AXI_ADDR_W'(a), 256, 3));
      drain(100000);
    end

    // Random bursts from every port
    foreach (masters[p]) begin
      masters[p].max_reads = 4;
      masters[p].max_writes = 4;
    end
    for (int round = 0; round < 4; round++) begin
      note($sformatf("round %0d of random bursts on both regions", round));
      for (int i = 0; i < 60; i++) begin
        for (int p = 0; p < num_ports; p++)
          void'(random_burst(p, $urandom_range(1, 0), bases[(i + p) % 2], span, 32));
      end
      drain(100000);
    end

    // Hot blocks that meet in the queue
    for (int k = 0; k < 6; k++)
      hot.push_back(bases[k % 2] + AXI_ADDR_W'(64 * $urandom_range(span / 64 - 1, 0)));
    note($sformatf("300 reads, writes and masked writes on %0d hot blocks from every port", hot.size()));
    foreach (masters[p]) masters[p].max_reads = 6;
    for (int i = 0; i < 300; i++) begin
      int p;
      int k;
      logic [AXI_DATA_W-1:0] data[$];
      logic [AXI_STRB_W-1:0] strb[$];
      p = $urandom_range(num_ports - 1, 0);
      k = $urandom_range(hot.size() - 1, 0);
      case ($urandom_range(4, 0))
        0: void'(write_block(p, hot[k], 64, $urandom_range(3, 0)));
        1: void'(write_block(p, hot[k] + 32 * $urandom_range(1, 0), 32, $urandom_range(3, 0)));
        2: begin
          fill(4, data, strb, 0);
          void'(masters[p].write(hot[k], 3, 4, BURST_INCR, AXI_ID_W'($urandom_range(3, 0)), data, strb));
        end
        3: void'(read_block(p, hot[k], 64, $urandom_range(3, 0)));
        default: void'(read_block(p, hot[k] + 32 * $urandom_range(1, 0), 32, $urandom_range(3, 0)));
      endcase
      if (i % 100 == 99) drain(20000);
    end
    drain(20000);

    // Read both regions back
    note("read both regions back");
    foreach (bases[b])
      for (int a = 0; a < span; a += 1024) void'(read_block(1, bases[b] + AXI_ADDR_W'(a), 1024, 1));
    drain(100000);

    // Check the capacity of the moved map
    outside = read_block(0, AXI_ADDR_W'(capacity), 64, 2);
    wait_done(outside, 5000);
    check(outside.rresp.size() > 0 && outside.rresp[0] == RESP_DECERR,
          $sformatf("read at the capacity 0x%09h did not return DECERR", capacity));
    note($sformatf("%0d reads and %0d writes checked", model.reads_checked, model.writes_checked));
  endtask

  // Error interrupts and captures

  // Read the two words of the capture of one source
  task read_capture(int source, output logic [APB_DATA_W-1:0] addr_word,
                    output logic [APB_DATA_W-1:0] info_word);
    reg_read(REG_ERR_BASE + APB_ADDR_W'(8 * source), addr_word);
    reg_read(REG_ERR_BASE + APB_ADDR_W'(8 * source + 4), info_word);
    note($sformatf("capture %0d: ADDR 0x%08h, INFO word 0x%08h", source, addr_word, info_word));
  endtask

  // Check a port capture against a burst
  function void check_burst_capture(string what, logic [APB_DATA_W-1:0] addr_word,
                                    logic [APB_DATA_W-1:0] info_word, bsl_axi_txn t);
    check(addr_word == t.addr[31:0], $sformatf("%s ADDR reads 0x%08h, expected 0x%08h", what, addr_word,
                                              t.addr[31:0]));
    check(info_word[0] == t.addr[32], $sformatf("%s ADDR_HIGH reads %0b, expected %0b", what, info_word[0],
                                               t.addr[32]));
    check(int'(info_word[9:8]) == t.port, $sformatf("%s PORT reads %0d, expected %0d", what, info_word[9:8],
                                                   t.port));
    check(info_word[23:16] == 8'(t.id), $sformatf("%s INFO reads 0x%02h, expected the ID 0x%02h", what,
                                                 info_word[23:16], t.id));
  endfunction

  // Interrupt output one cycle after the access phase that changed it
  task expect_irq(logic value, string why);
    @(posedge tb.clk);
    check(tb.irq === value, $sformatf("interrupt output %b after %s, expected %b", tb.irq, why, value));
  endtask

  // DECERR, SLVERR and TEMP_RANGE through the ports: each status bit set
  // whatever its enable, the first event captured with its port, address
  // and ID (or channel, rank and readout), later events not captured until
  // the clear, and the output following status and enable
  task test_irq_errors();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] addr_word;
    logic [APB_DATA_W-1:0] info_word;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    bsl_axi_txn first;
    bsl_axi_txn t;
    bit seen;
    real limit_ns;
    int rank;
    int q;

    // The 4 Gb map leaves room above the capacity in both builds
    program_map(feature_map());
    q = be_port(num_ports);

    // Start with every source clear and every enable off
    reg_write(REG_IRQ_ENABLE, 32'h0);
    clear_irq(32'h0003_07ff);
    expect_irq(1'b0, "every status cleared");
    read_irq_status(status);
    check(status == 0, $sformatf("IRQ_STATUS reads 0x%08h after the clear", status));

    // DECERR from every port, the first one captured
    note("DECERR read from every port with the interrupt disabled");
    for (int p = 0; p < num_ports; p++) begin
      t = read_block(p, AXI_ADDR_W'(capacity) + AXI_ADDR_W'(256 * p), 64, 10 + p);
      wait_done(t, 5000);
      if (p == 0) first = t;
      foreach (t.rresp[i]) check(t.rresp[i] == RESP_DECERR, $sformatf("port %0d beat %0d not DECERR", p, i));
    end
    read_irq_status(status);
    check(status[IRQ_DECERR] && !status[IRQ_SLVERR],
          $sformatf("IRQ_STATUS reads 0x%08h after the DECERR reads", status));
    check(tb.irq === 1'b0, "interrupt output high with every enable off");
    read_capture(ERR_SOURCE_DECERR, addr_word, info_word);
    check_burst_capture("DECERR", addr_word, info_word, first);

    // Enable, then clear, the DECERR interrupt
    reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_DECERR);
    expect_irq(1'b1, "enabling DECERR");
    clear_irq(32'h1 << IRQ_DECERR);
    expect_irq(1'b0, "clearing DECERR");

    // A new DECERR after the clear is captured, with address bit 32
    note("DECERR write from the last port at an address with bit 32 set");
    fill(4, data, strb);
    t = masters[num_ports - 1].write(AXI_ADDR_W'(1) << 32 | AXI_ADDR_W'(33'h1240), 3, 4, BURST_INCR, 33, data,
                                     strb);
    wait_done(t, 5000);
    check(t.bresp == RESP_DECERR, "write above the capacity not DECERR");
    repeat (2) @(posedge tb.clk);
    check(tb.irq === 1'b1, "interrupt output low after an enabled DECERR");
    read_capture(ERR_SOURCE_DECERR, addr_word, info_word);
    check_burst_capture("second DECERR", addr_word, info_word, t);
    clear_irq(32'h1 << IRQ_DECERR);
    expect_irq(1'b0, "clearing DECERR again");

    // SLVERR, its capture held over a second event
    note("SLVERR for a WRAP of 3 beats, then for a reserved burst type");
    fill(3, data, strb);
    first = masters[q].write(dram_addr(0, 0, 3, 3, 0), 2, 4, BURST_WRAP, 7, data, strb);
    wait_done(first, 5000);
    check(first.bresp == RESP_SLVERR, "WRAP write of 3 beats not SLVERR");
    t = masters[0].read(dram_addr(0, 0, 3, 3, 64), 3, 4, BURST_RSVD, 8);
    wait_done(t, 5000);
    read_irq_status(status);
    check(status[IRQ_SLVERR] && !status[IRQ_DECERR],
          $sformatf("IRQ_STATUS reads 0x%08h after the SLVERR bursts", status));
    check(tb.irq === 1'b0, "interrupt output high for a disabled SLVERR");
    read_capture(ERR_SOURCE_SLVERR, addr_word, info_word);
    check_burst_capture("SLVERR", addr_word, info_word, first);

    // The output follows the enable while the status stays set
    reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_SLVERR);
    expect_irq(1'b1, "enabling SLVERR");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    expect_irq(1'b0, "disabling SLVERR");
    reg_write(REG_IRQ_ENABLE, (32'h1 << IRQ_SLVERR) | (32'h1 << IRQ_TEMP_RANGE));
    expect_irq(1'b1, "enabling SLVERR again");
    clear_irq(32'h1 << IRQ_SLVERR);
    expect_irq(1'b0, "clearing SLVERR");

    // Normal traffic after the errors reads back
    note("clean traffic after the errors");
    for (int i = 0; i < 20; i++)
      for (int p = 0; p < num_ports; p++) void'(random_burst(p, $urandom_range(1, 0), 33'h0_0010_0000, 4096, 8));
    drain(40000);
    read_irq_status(status);
    check(status[IRQ_SLVERR:IRQ_DECERR] == 2'b00, $sformatf("IRQ_STATUS reads 0x%08h after clean traffic", status));

    // An out-of-range readout on channel 0
    note("MR4 code 0x07, an out-of-range table entry, on channel 0");
    limit_ns = 4.0 * REF_TICK_NS * real'(refresh_cfg.temp_interval) + 20000.0;
    device_temperature(8'h07, MAX_CHANNELS'(1));
    wait_irq_bit(IRQ_TEMP_RANGE, limit_ns, seen, status);
    check(seen, $sformatf("no TEMP_RANGE within %0.0f ns of the readout change", limit_ns));
    check(!status[IRQ_TEMP_MISS], "TEMP_MISS set by a readout that matches an entry");
    rank = tb.dev_mr4_first_rank[0];
    repeat (2) @(posedge tb.clk);
    check(tb.irq === 1'b1, "interrupt output low after an enabled TEMP_RANGE");
    read_capture(ERR_SOURCE_TEMP_RANGE, addr_word, info_word);
    check(addr_word == 0, $sformatf("TEMP_RANGE ADDR reads %0d, expected channel 0", addr_word));
    check(info_word[0] == 1'b0, "ADDR_HIGH set for a temperature capture");
    check(rank >= 0 && int'(info_word[9:8]) == rank, $sformatf("TEMP_RANGE PORT reads %0d, expected rank %0d",
                                                              info_word[9:8], rank));
    check(info_word[23:16] == 8'h07, $sformatf("TEMP_RANGE INFO reads 0x%02h, expected the readout 0x07",
                                               info_word[23:16]));

    // Restore the code, let the readouts in flight land, then clear
    device_temperature(8'h03, MAX_CHANNELS'(1));
    begin
      real stop_ns;
      stop_ns = tb.now_ns + limit_ns;
      while (tb.dev_mr4_first_rank[0] < 0 && tb.now_ns < stop_ns) @(posedge tb.clk);
    end
    check(tb.dev_mr4_first_rank[0] >= 0, "no MR4 readout on channel 0 after the restore");
    wait_ns(2000.0);
    clear_irq(32'h1 << IRQ_TEMP_RANGE);
    expect_irq(1'b0, "clearing TEMP_RANGE");
    wait_ns(2.0 * REF_TICK_NS * real'(refresh_cfg.temp_interval));
    read_irq_status(status);
    check(!status[IRQ_TEMP_RANGE], "TEMP_RANGE raised again after the code was restored");
    check(tb.irq === 1'b0, "interrupt output high after every enabled status was cleared");
  endtask

  // Queue reserve and write watermarks at their ends

  // The audio DMA and saturating best-effort traffic under each setting of
  // RT_RESERVED, WR_HIGH_WM and WR_LOW_WM in turn. Every burst must complete
  // and read back, with no playback underrun, and the audio latency bound is
  // checked wherever audio has a reserve, since the interface specification
  // bounds only bursts that fit it.
  task test_queue_settings(int cycles);
    int reserves[7] = '{4, 0, 1, 4, 2, 2, 2};
    int highs[7] = '{5, 5, 15, 0, 1, 15, 5};
    int lows[7] = '{1, 1, 15, 0, 15, 0, 1};
    logic [APB_DATA_W-1:0] word;
    logic [APB_DATA_W-1:0] data;
    masters[0].max_reads = 2;
    masters[0].max_writes = 2;
    audio.configure(150.0, 150.0, dram_addr(0, 0, 7, 90, 0), dram_addr(0, 0, 7, 91, 0));
    foreach (reserves[i]) begin
      int reserve;
      int high;
      int low;
      longint unsigned reads_before;
      reserve = reserves[i];
      high = highs[i];
      low = lows[i];

      // Change the setting while no traffic runs
      word = {12'h0, 4'(low), 4'h0, 4'(high), 5'h0, 3'(reserve)};
      reg_write(REG_QUEUE, word);
      reg_read(REG_QUEUE, data);
      check(data == word, $sformatf("QUEUE reads 0x%08h, wrote 0x%08h", data, word));
      note($sformatf("RT_RESERVED %0d, WR_HIGH_WM %0d, WR_LOW_WM %0d: audio DMA and saturation for %0d cycles",
                     reserve, high, low, cycles));

      // Audio and saturating best-effort traffic
      model.audio_check = reserve > 0;
      model.audio_worst = 0;
      reads_before = model.reads_checked;
      if (i == 0) audio.start();
      else begin
        audio.last_ns = tb.now_ns;
        audio.enabled = 1;
      end
      saturate(cycles);
      audio.stop();
      drain(60000);
      note($sformatf("RT_RESERVED %0d, WR_HIGH_WM %0d, WR_LOW_WM %0d: %0d reads checked, worst audio read %0d cycles",
                     reserve, high, low, model.reads_checked - reads_before, model.audio_worst));
      check(audio.underruns == 0, "playback FIFO underran");
    end
    audio.report();
  endtask

  // Starvation and aging limits at their ends

  // Weights 0, 15 and 15, ports 2 and 3 saturating channel 0 with the audio
  // DMA running, while port 1 keeps two reads outstanding, under each pair of
  // STARVE_LIMIT and AGE_LIMIT in turn. The traffic never stops for port 1,
  // so a read that waits past the progress bound is a hang.
  task test_starve_limits(int cycles);
    int starve_limits[4] = '{1023, 0, 1023, 0};
    int age_limits[4] = '{255, 0, 0, 255};
    int progress_bound;
    logic [APB_DATA_W-1:0] word;
    logic [APB_DATA_W-1:0] data;
    check(num_ports == 4, "the test needs three best-effort ports");
    for (int p = 1; p < num_ports; p++) begin
      masters[p].max_reads = 8;
      masters[p].max_writes = 8;
    end
    foreach (starve_limits[k]) begin
      longint unsigned stop_at;
      longint unsigned worst;
      int served;
      bsl_axi_txn pending[$];

      // Program the limits while no traffic runs
      word = {6'h0, 10'(starve_limits[k]), 4'd15, 4'd15, 4'd0, 4'd1};
      reg_write(REG_QOS, word);
      reg_read(REG_QOS, data);
      check(data == word, $sformatf("QOS reads 0x%08h, wrote 0x%08h", data, word));
      reg_write(REG_SCHED, {16'h0, 8'(age_limits[k]), 8'h10});
      progress_bound = 4 * (starve_limits[k] + age_limits[k]) + 4000;
      note($sformatf("STARVE_LIMIT %0d, AGE_LIMIT %0d, weights 0, 15, 15: port 1 reads against saturation for %0d cycles, progress bound %0d",
                     starve_limits[k], age_limits[k], cycles, progress_bound));

      // Saturate and watch port 1, starting the audio DMA once
      if (k == 0) audio_on();
      else begin
        audio.last_ns = tb.now_ns;
        audio.enabled = 1;
      end
      stop_at = tb.cycle + cycles;
      worst = 0;
      served = 0;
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
          pending.push_back(read_block(1, dram_addr(0, 0, $urandom_range(6, 0), 700 + $urandom_range(63, 0), 0),
                                       64, 2));
        while (pending.size() > 0 && pending[0].done) begin
          bsl_axi_txn t;
          t = pending.pop_front();
          served++;
          if (t.done_cycle - t.accept_cycle > worst) worst = t.done_cycle - t.accept_cycle;
        end
        foreach (pending[i])
          if (pending[i].accepted && tb.cycle - pending[i].accept_cycle > progress_bound)
            $fatal(1, "%s: port 1 read waits %0d cycles with STARVE_LIMIT %0d and AGE_LIMIT %0d", test_name,
                   tb.cycle - pending[i].accept_cycle, starve_limits[k], age_limits[k]);
        @(posedge tb.clk);
      end
      audio_off();
      drain(40000);
      note($sformatf("STARVE_LIMIT %0d, AGE_LIMIT %0d: port 1 completed %0d reads, worst latency %0d cycles",
                     starve_limits[k], age_limits[k], served, worst));
      check(served > 0, "port 1 was never served");
    end
  endtask

  // Switches from sleeping ranks

  // Follow SRE, SRX, PDE and PDX of every rank
  task watch_sleep();
    if (sleep_watching) return;
    sleep_watching = 1;
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      rank_in_sr[c] = '0;
      rank_in_pd[c] = '0;
    end
    fork
      forever begin
        @(posedge tb.clk);
        for (int c = 0; c < num_channels; c++) begin
          for (int p = 0; p < NUM_PHASES; p++) begin
            dfi_cmd_t cmd;
            cmd = tb.cmd[c][p];
            case (cmd.cmd)
              CMD_SRE: rank_in_sr[c] |= cmd.cs;
              CMD_SRX: rank_in_sr[c] &= ~cmd.cs;
              CMD_PDE: rank_in_pd[c] |= cmd.cs;
              CMD_PDX: rank_in_pd[c] &= ~cmd.cs;
              default: ;
            endcase
          end
        end
      end
    join_none
  endtask

  // Every rank of every channel in self-refresh, or asleep in either state
  function bit all_asleep(bit self_refresh);
    logic [MAX_RANKS-1:0] every;
    every = MAX_RANKS'((1 << num_ranks) - 1);
    for (int c = 0; c < num_channels; c++) begin
      if (self_refresh && rank_in_sr[c] != every) return 0;
      if (!self_refresh && (rank_in_pd[c] | rank_in_sr[c]) != every) return 0;
    end
    return 1;
  endfunction

  task wait_asleep(bit self_refresh, int limit_cycles, output bit reached);
    int waited;
    waited = 0;
    while (!all_asleep(self_refresh) && waited < limit_cycles) begin
      @(posedge tb.clk);
      waited++;
    end
    reached = all_asleep(self_refresh);
  endtask

  // Switches requested with every rank in self-refresh, with every rank in
  // power-down, with every rank in self-refresh and a read arriving with the
  // request, and right after the traffic drains, each to a random point with
  // or without self-refresh and an MRW table of 0 to 8 entries. A rank that
  // sleeps in self-refresh at a switch through self-refresh gets no second
  // SRE, so it counts as entered for the switch's own check.
  task test_switch_asleep();
    string modes[4] = '{"every rank in self-refresh", "every rank in power-down",
                        "every rank in self-refresh and a read with the request", "right after the drain"};
    int reached_count[4];
    logic [AXI_ADDR_W-1:0] base;
    base = 33'h0_0020_0000;
    watch_sleep();
    switch_setup(0);
    foreach (masters[p]) begin
      masters[p].max_reads = 4;
      masters[p].max_writes = 4;
    end
    note("preload 16 KB, power-down after 16 idle cycles, self-refresh after 24 idle ticks");
    for (int a = 0; a < 16384; a += 256) void'(write_block(be_port(a / 256), base + AXI_ADDR_W'(a), 256, 3));
    drain(100000);
    foreach (reached_count[m]) reached_count[m] = 0;

    for (int round = 0; round < 16; round++) begin
      int mode;
      int target;
      bit self_refresh;
      int mrw_count;
      bit reached;
      logic [MAX_RANKS-1:0] sleeping[MAX_CHANNELS];
      bsl_axi_txn woken;
      mode = round % 4;

      // Traffic of every burst type, then idle
      for (int i = 0; i < 24; i++)
        for (int p = 0; p < num_ports; p++) void'(random_burst(p, $urandom_range(1, 0), base, 16384, 16));
      drain(100000);
      reached = 1;
      case (mode)
        0, 2: wait_asleep(1, 40000, reached);
        1: wait_asleep(0, 40000, reached);
        default: ;
      endcase
      if (mode == 1) reached = reached && !all_asleep(1);
      if (reached) reached_count[mode]++;

      // A random target, with or without self-refresh
      target = random_other_point();
      self_refresh = $urandom_range(1, 0);
      mrw_count = (round % 3 == 0) ? 0 : $urandom_range(8, 1);
      set_point(target, self_refresh, mrw_count, 2);
      for (int c = 0; c < MAX_CHANNELS; c++) sleeping[c] = rank_in_sr[c];
      note($sformatf("round %0d: %s (%0s), switch to point %0d %s, %0d MRW entries", round, modes[mode],
                     reached ? "reached" : "not reached", target,
                     self_refresh ? "through self-refresh" : "in precharged idle", mrw_count));
      if (self_refresh) begin
        fork
          begin
            repeat (2) @(posedge tb.clk);
            for (int c = 0; c < num_channels; c++) sre_seen[c] |= sleeping[c];
          end
        join_none
      end
      woken = null;
      if (mode == 2) woken = read_block(be_port(round), base + AXI_ADDR_W'(1024 * (round % 16)), 64, 2);
      run_switch(target, 0, 30000.0);
      if (woken != null) wait_done(woken, 40000);

      // Write and read back every rank of every channel at the new point
      for (int c = 0; c < num_channels; c++) begin
        for (int r = 0; r < num_ranks; r++) begin
          bsl_axi_txn w;
          bsl_axi_txn rd;
          w = write_block(be_port(round + r), dram_addr(c, r, round % 8, 300 + round, 64 * r), 64, 1);
          wait_done(w, 40000);
          rd = read_block(be_port(round + r + 1), dram_addr(c, r, round % 8, 300 + round, 64 * r), 64, 1);
          wait_done(rd, 40000);
          compare(w, rd);
        end
      end
    end

    // Back to point 0 and read the region back. Ranks that sleep in
    // self-refresh count as entered, as in the rounds.
    if (point_now != 0) begin
      logic [MAX_RANKS-1:0] asleep[MAX_CHANNELS];
      for (int c = 0; c < MAX_CHANNELS; c++) asleep[c] = rank_in_sr[c];
      if (point_sr[0]) begin
        fork
          begin
            repeat (2) @(posedge tb.clk);
            for (int c = 0; c < num_channels; c++) sre_seen[c] |= asleep[c];
          end
        join_none
      end
      run_switch(0, 0, 30000.0);
    end
    note("read the region back");
    for (int a = 0; a < 16384; a += 1024) void'(read_block(1, base + AXI_ADDR_W'(a), 1024, 1));
    drain(100000);
    foreach (modes[m]) note($sformatf("%s: %0d of 4 switches requested in that state", modes[m], reached_count[m]));
    check(reached_count[0] >= 2 && reached_count[1] >= 2 && reached_count[2] >= 2,
          "fewer than two switches from each sleeping state");
  endtask

  // Bursts of every type across switches and PHY windows

  // Random bursts of every type, size and strobe pattern from every port,
  // kept in flight until stopped
  task bursts_start(logic [AXI_ADDR_W-1:0] base, int span);
    bursts_on = 1;
    fork
      while (bursts_on) begin
        for (int p = 0; p < num_ports; p++) begin
          if (masters[p].ar_q.size() + masters[p].aw_q.size() >= 3) continue;
          if (p == 0 && audio_blocks) begin
            logic [AXI_ADDR_W-1:0] a;
            a = base + AXI_ADDR_W'(64 * $urandom_range(span / 64 - 1, 0));
            if ($urandom_range(1, 0)) void'(write_block(0, a, 64, 1));
            else void'(read_block(0, a, 64, 1));
          end else begin
            void'(random_burst(p, $urandom_range(1, 0), base, span, 16));
          end
        end
        @(posedge tb.clk);
      end
    join_none
  endtask

  // Twelve events 800 to 3,000 cycles apart while the bursts run: eight
  // switches to random points with random self-refresh choice and MRW tables
  // of 0 to 8 entries, and four PHY windows of 40 ns on channel 0, updates
  // and master windows in turn. Then the region is read back at point 0.
  task test_switch_bursts();
    logic [AXI_ADDR_W-1:0] base;
    int windows;
    base = 33'h0_0030_0000;
    watch_windows();
    switch_setup(0);
    phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 40.0);
    foreach (masters[p]) begin
      masters[p].max_reads = 4;
      masters[p].max_writes = 4;
    end
    if (audio_blocks) begin
      masters[0].max_reads = 2;
      masters[0].max_writes = 2;
    end
    note($sformatf("preload 16 KB, then bursts of every type from every port across switches and PHY windows%s",
                   audio_blocks ? ", 64-byte blocks on the audio port" : ""));
    for (int a = 0; a < 16384; a += 256) void'(write_block(be_port(a / 256), base + AXI_ADDR_W'(a), 256, 3));
    drain(100000);
    bursts_start(base, 16384);
    windows = 0;
    for (int k = 0; k < 12; k++) begin
      repeat ($urandom_range(3000, 800)) @(posedge tb.clk);
      if (k % 3 != 2) begin
        int target;
        target = random_other_point();
        set_point(target, $urandom_range(1, 0), $urandom_range(8, 0), 2);
        run_switch(target, 0, 30000.0);
      end else begin
        int grants_before;
        longint unsigned stop_at;
        bit master;
        master = windows % 2;
        grants_before = master ? mstr_ack_rises : upd_ack_rises;
        note($sformatf("PHY %s window of 40 ns on channel 0 at point %0d", master ? "master" : "update", point_now));
        if (master) phy_request_master(1, 40.0);
        else phy_request_update(1, 40.0);
        stop_at = tb.cycle + 20000;
        while ((master ? mstr_ack_rises : upd_ack_rises) == grants_before && tb.cycle < stop_at) @(posedge tb.clk);
        check((master ? mstr_ack_rises : upd_ack_rises) > grants_before,
              $sformatf("PHY %s window %0d not granted within 20,000 cycles", master ? "master" : "update", windows));
        windows++;
      end
    end
    bursts_on = 0;
    drain(100000);
    if (point_now != 0) run_switch(0, 0, 30000.0);
    note("read the region back");
    for (int a = 0; a < 16384; a += 1024) void'(read_block(1, base + AXI_ADDR_W'(a), 1024, 1));
    drain(100000);
    note($sformatf("%0d reads and %0d writes checked", model.reads_checked, model.writes_checked));
  endtask

  // Reference reset across switches

  // Bursts of every type from every port. Six times a reference reset of 2
  // to 5 us: asserted before a switch to a random point, asserted 0 to 1.5 us
  // into one, or asserted with a switch running through all of it, each
  // switch through self-refresh or not at random. After each reset a read
  // offered right after the release, and STATUS.REF_FAULT low again.
  task test_ref_reset_switch();
    logic [AXI_ADDR_W-1:0] base;
    logic [APB_DATA_W-1:0] data;
    base = 33'h0_0050_0000;
    switch_setup(0);
    foreach (masters[p]) begin
      masters[p].max_reads = 4;
      masters[p].max_writes = 4;
    end
    note("preload 16 KB, then bursts of every type from every port and reference resets across switches");
    for (int a = 0; a < 16384; a += 256) void'(write_block(be_port(a / 256), base + AXI_ADDR_W'(a), 256, 3));
    drain(100000);
    bursts_start(base, 16384);
    for (int k = 0; k < 6; k++) begin
      int target;
      real hold_ns;
      bsl_axi_txn r;
      repeat ($urandom_range(3000, 1000)) @(posedge tb.clk);
      target = random_other_point();
      set_point(target, $urandom_range(1, 0), $urandom_range(8, 0), 2);
      hold_ns = 2000.0 + 1000.0 * $urandom_range(3, 0);
      case (k % 3)
        0: begin
          note($sformatf("reset %0d: reference reset of %0.0f ns, then a switch inside it", k, hold_ns));
          reference_reset(1);
          fork
            run_switch(target, 0, 30000.0);
            begin
              wait_ns(hold_ns);
              reference_reset(0);
            end
          join
        end
        1: begin
          real into_ns;
          into_ns = 100.0 * $urandom_range(15, 0);
          note($sformatf("reset %0d: a switch, with a reference reset of %0.0f ns %0.0f ns into it", k, hold_ns,
                         into_ns));
          fork
            run_switch(target, 0, 30000.0);
            begin
              wait_ns(into_ns);
              reference_reset(1);
              wait_ns(hold_ns);
              reference_reset(0);
            end
          join
        end
        default: begin
          note($sformatf("reset %0d: a reference reset held through a whole switch", k));
          reference_reset(1);
          run_switch(target, 0, 30000.0);
          reference_reset(0);
        end
      endcase
      @(posedge tb.clk);
      r = read_block(be_port(k), base + AXI_ADDR_W'(2048 * (k % 8)), 64, 2);
      wait_done(r, 40000);
      begin
        real stop_at;
        stop_at = tb.now_ns + 2000.0;
        do reg_read(REG_STATUS, data);
        while (data[STATUS_REF_FAULT] && tb.now_ns < stop_at);
      end
      check(!data[STATUS_REF_FAULT], $sformatf("STATUS.REF_FAULT still high 2 us after reference reset %0d", k));
    end
    bursts_on = 0;
    drain(100000);
    if (point_now != 0) run_switch(0, 0, 30000.0);
    reg_read(REG_IRQ_STATUS, data);
    check(data[0], "IRQ_STATUS.REF_FAULT not set by the reference resets");
    clear_irq(32'h1);
    note("read the region back");
    for (int a = 0; a < 16384; a += 1024) void'(read_block(1, base + AXI_ADDR_W'(a), 1024, 1));
    drain(100000);
  endtask

endclass
