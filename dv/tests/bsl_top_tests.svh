// Top-level tests

class bsl_top_tests extends bsl_top_env;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
    switch_defaults();
    switch_verbose = $test$plusargs("SWITCH_VERBOSE");
  endfunction

  // A list name such as top_smoke_large selects the test smoke
  function string base_name(string name);
    string base;
    base = name;
    if (base.len() > 4 && base.substr(0, 3) == "top_") base = base.substr(4, base.len() - 1);
    foreach (suffixes[i]) begin
      int n;
      n = suffixes[i].len();
      if (base.len() > n && base.substr(base.len() - n, base.len() - 1) == suffixes[i])
        base = base.substr(0, base.len() - n - 1);
    end
    return base;
  endfunction

  string suffixes[$] = '{"_small", "_large"};

  task run(string name);
    int cycles;
    test_name = name;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 0;
    start();
    case (base_name(name))
      "smoke":         test_smoke();
      "bursts":        test_bursts();
      "same_addr":     test_same_addr();
      "full_queues":   test_full_queues();
      "backpressure":  test_backpressure();
      "errors":        test_errors();
      "reset":         test_reset();
      "random_start":  test_random_start();
      "ref_reset":     test_ref_reset();
      "apb":           test_apb();
      "fixed_bursts":  test_fixed_bursts();
      "r1_audio_masked": test_r1_audio_masked();
      "r2_grouping":   test_r2_grouping();
      "r3_stale_half": test_r3_stale_half();
      "r4_pre_hit":    test_r4_pre_hit();
      "r6_audio_latency": test_r6_audio_latency(cycles > 0 ? cycles : 10000);
      "r10_bl_pairs":  test_r10_bl_pairs();
      "min_spacing":   test_min_spacing();
      "util_seq":      test_util_seq(cycles > 0 ? cycles : 512);
      "util_mix":      test_util_mix(cycles > 0 ? cycles : 1500);
      "audio_rready_hold": test_audio_rready_hold();
      default: begin
        bit found;
        run_more(base_name(name), cycles, found);
        if (!found) $fatal(1, "no test named '%s'", name);
      end
    endcase
    finish();
  endtask

  // Tests that a derived class adds
  virtual task run_more(string base, int cycles, output bit found);
    found = 0;
  endtask

  // Best-effort port k, wrapping over the ports of the build
  function int be_port(int k);
    return 1 + (k % (num_ports - 1));
  endfunction

  // Explicit compare of a full-strobe write and its read-back
  function void compare(bsl_axi_txn w, bsl_axi_txn r);
    for (int i = 0; i <= r.len; i++)
      check(r.rdata[i] === w.data[i], $sformatf("read-back beat %0d is %h, wrote %h", i, r.rdata[i], w.data[i]));
  endfunction

  // One write, then the same bytes read back
  task test_smoke();
    bsl_axi_txn w;
    bsl_axi_txn r;
    logic [AXI_ADDR_W-1:0] a;
    for (int p = 0; p < num_ports; p++) begin
      a = dram_addr(0, 0, p, 5, 128);
      note($sformatf("port %0d writes 64 bytes at 0x%09h", p, a));
      w = write_block(p, a, 64, p);
      wait_done(w);
      check(w.bresp == RESP_OKAY, "write not OKAY");
      r = read_block(p, a, 64, p);
      wait_done(r);
      note($sformatf("port %0d read back in %0d cycles", p, r.done_cycle - r.accept_cycle));
      compare(w, r);
    end
  endtask

  // Long FIXED bursts, one at a time, on every channel
  task test_fixed_bursts();
    int lengths[$] = '{1, 16, 17, 255};
    bsl_axi_txn t;
    for (int c = 0; c < num_channels; c++) begin
      for (int p = 0; p < num_ports; p += num_ports - 1) begin
        foreach (lengths[i]) begin
          int size;
          logic [AXI_ADDR_W-1:0] a;
          size = $urandom_range(4, 0);
          a = dram_addr(c, 0, 4, 130 + i, 16 * $urandom_range(127, 0) + $urandom_range(15, 0));
          note($sformatf("channel %0d port %0d: FIXED read and write of %0d beats of %0d bytes at 0x%09h",
                         c, p, lengths[i], 1 << size, a));
          t = masters[p].read(a, lengths[i] - 1, size, BURST_FIXED, 1);
          wait_done(t, 5000);
          begin
            logic [AXI_DATA_W-1:0] data[$];
            logic [AXI_STRB_W-1:0] strb[$];
            fill(lengths[i], data, strb);
            t = new(1, p, 1, a, lengths[i] - 1, size, BURST_FIXED);
            for (int k = 0; k < lengths[i]; k++) strb[k] = t.lanes(k);
            t = masters[p].write(a, lengths[i] - 1, size, BURST_FIXED, 1, data, strb);
          end
          wait_done(t, 5000);
        end
      end
    end
  endtask

  // Every burst type, size, length and alignment, reads and writes mixed
  task test_bursts();
    logic [AXI_ADDR_W-1:0] base;
    int span;
    bsl_axi_txn t;
    span = 16384;
    base = 33'h0_0040_0000;
    note("preload the region");
    for (int a = 0; a < span; a += 256) void'(write_block(1, base + a, 256, 3));
    drain();
    foreach (masters[p]) begin
      masters[p].max_reads = 4;
      masters[p].max_writes = 4;
    end
    for (int round = 0; round < 4; round++) begin
      note($sformatf("round %0d of random bursts", round));
      for (int i = 0; i < 60; i++) begin
        for (int p = 0; p < num_ports; p++) void'(random_burst(p, $urandom_range(1, 0), base, span, 32));
      end
      drain(20000);
    end
    note("read the region back");
    for (int a = 0; a < span; a += 1024) void'(read_block(1, base + a, 1024, 1));
    drain();
    note($sformatf("%0d reads and %0d writes checked", model.reads_checked, model.writes_checked));
  endtask

  // Requests that meet on one address
  task test_same_addr();
    logic [AXI_ADDR_W-1:0] hot[$];
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    bsl_axi_txn w1;
    bsl_axi_txn w2;
    bsl_axi_txn r;
    int q;
    for (int c = 0; c < num_channels; c++) begin
      hot.push_back(dram_addr(c, 0, 2, 9, 0));
      hot.push_back(dram_addr(c, 0, 2, 9, 64));
      hot.push_back(dram_addr(c, num_ranks - 1, 2, 10, 0));
    end
    q = be_port(num_ports);

    note("forwarding: full write, read after B from another port");
    foreach (hot[i]) begin
      w1 = write_block(q, hot[i], 64, 1);
      wait_done(w1);
      r = read_block(0, hot[i], 64, 4);
      wait_done(r);
      compare(w1, r);
    end

    note("partial strobes over a full write, read after B");
    foreach (hot[i]) begin
      w1 = write_block(q, hot[i], 64, 1);
      fill(4, data, strb, 0);
      w2 = masters[q].write(hot[i], 3, 4, BURST_INCR, 2, data, strb);
      wait_done(w2);
      r = read_block(q, hot[i], 64, 3);
      wait_done(r);
    end

    note("write after write from one port, then read");
    foreach (hot[i]) begin
      w1 = write_block(q, hot[i], 64, 1);
      w2 = write_block(q, hot[i] + 32, 32, 5);
      wait_done(w2);
      r = read_block(0, hot[i], 64, 1);
      wait_done(r);
    end

    note("read and write outstanding at once, one port and across ports");
    foreach (hot[i]) begin
      r = read_block(q, hot[i], 64, 1);
      w1 = write_block(q, hot[i], 64, 2);
      void'(read_block(0, hot[i] + 32, 32, 2));
      void'(write_block(0, hot[i], 32, 3));
    end
    drain();

    note("random traffic on the hot blocks from every port");
    foreach (masters[p]) masters[p].max_reads = 6;
    for (int i = 0; i < 400; i++) begin
      int p;
      int k;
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
      if (i % 100 == 99) drain(10000);
    end
    drain(10000);
  endtask

  // Many outstanding requests to one bank to fill every queue and buffer
  task test_full_queues();
    foreach (masters[p]) begin
      masters[p].max_reads = 32;
      masters[p].max_writes = 32;
    end
    for (int c = 0; c < num_channels; c++) begin
      note($sformatf("flood channel %0d, one bank, many rows", c));
      for (int i = 0; i < 32; i++) begin
        for (int p = 0; p < num_ports; p++) begin
          void'(write_block(p, dram_addr(c, 0, 1, 100 + (i % 6), 64 * (i + 4 * p)), 64, i % 4));
          void'(read_block(p, dram_addr(c, 0, 1, 100 + ((i + 3) % 6), 64 * i), 64, i % 4));
        end
      end
      drain(200000);
    end
    note("long bursts on both ranks");
    for (int p = 0; p < num_ports; p++) begin
      void'(write_block(p, dram_addr(0, num_ranks - 1, 4, 7, 0), 1024, 0));
      void'(read_block(p, dram_addr(0, num_ranks - 1, 4, 8, 0), 1024, 0));
    end
    drain(200000);
  endtask

  // Random valid gaps and ready backpressure on B and R
  task test_backpressure();
    logic [AXI_ADDR_W-1:0] base;
    base = 33'h0_0100_0000;
    foreach (masters[p]) begin
      masters[p].aw_gap_max = 5;
      masters[p].w_gap_max = 3;
      masters[p].ar_gap_max = 5;
      masters[p].b_ready_pct = 30;
      masters[p].r_ready_pct = 25;
    end
    for (int round = 0; round < 2; round++) begin
      note($sformatf("round %0d under backpressure", round));
      for (int i = 0; i < 50; i++)
        for (int p = 0; p < num_ports; p++) void'(random_burst(p, $urandom_range(1, 0), base, 8192, 16));
      drain(100000);
    end
  endtask

  // DECERR and SLVERR among normal traffic
  task test_errors();
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    bsl_axi_txn t;
    int q;
    q = be_port(0);
    for (int p = 0; p < num_ports; p++) begin
      note($sformatf("port %0d: DECERR beyond capacity", p));
      void'(read_block(p, capacity, 64, 1));
      void'(read_block(p, capacity - 32, 64, 1));
      fill(4, data, strb);
      void'(masters[p].write(capacity - 16, 3, 4, BURST_INCR, 1, data, strb));
      void'(masters[p].write(AXI_ADDR_W'(1) << (AXI_ADDR_W - 1), 3, 4, BURST_INCR, 1, data, strb));
      void'(write_block(p, dram_addr(0, 0, 3, 3, 0), 64, 2));

      note($sformatf("port %0d: SLVERR for WRAP length, reserved burst and 4 KB crossing", p));
      fill(3, data, strb);
      void'(masters[p].write(dram_addr(0, 0, 3, 3, 0), 2, 4, BURST_WRAP, 1, data, strb));
      void'(masters[p].read(dram_addr(0, 0, 3, 3, 0), 4, 4, BURST_WRAP, 1));
      void'(masters[p].read(dram_addr(0, 0, 3, 3, 0), 3, 4, BURST_RSVD, 1));
      fill(4, data, strb);
      void'(masters[p].write(33'h0_0000_0fe0, 3, 4, BURST_INCR, 2, data, strb));
      void'(masters[p].read(33'h0_0000_1ff0, 1, 4, BURST_INCR, 2));
      void'(read_block(p, dram_addr(0, 0, 3, 3, 0), 64, 2));

      note($sformatf("port %0d: exclusive accesses answered OKAY", p));
      t = read_block(p, dram_addr(0, 0, 3, 3, 64), 64, 3);
      t.lock = 1;
      t = write_block(p, dram_addr(0, 0, 3, 3, 64), 64, 3);
      t.lock = 1;
      drain();
    end
  endtask

  // Controller reset in mid-traffic and an access in the first cycle after it
  task test_reset();
    bsl_axi_txn w;
    bsl_axi_txn r;
    bsl_axi_txn w0;
    bsl_axi_txn r0;
    longint unsigned released;
    logic [AXI_ADDR_W-1:0] a;
    a = dram_addr(0, 0, 6, 33, 0);
    w0 = write_block(1, a, 64, 0);
    wait_done(w0);
    quiesce();
    model.mark_durable();
    for (int round = 0; round < 3; round++) begin
      note($sformatf("round %0d: traffic, then a reset", round));
      for (int i = 0; i < 40; i++)
        for (int p = 0; p < num_ports; p++) void'(random_burst(p, $urandom_range(1, 0), 33'h0_0020_0000, 8192, 8));
      repeat (50 + $urandom_range(200, 0)) @(posedge tb.clk);
      controller_reset(100 + $urandom_range(20, 0), 1);
      released = tb.cycle;
      r = read_block(1, a, 64, 1);
      w = write_block(num_ports - 1, dram_addr(0, 0, 6, 34, 0), 64, 1);
      r0 = read_block(0, a, 64, 1);
      wait_done(r, 20000);
      wait_done(w, 20000);
      wait_done(r0, 20000);
      check(r.accept_cycle == released + 2,
            $sformatf("AR offered in the first cycle after the reset was accepted %0d cycles later",
                      r.accept_cycle - released - 2));
      check(w.accept_cycle == released + 2,
            $sformatf("AW offered in the first cycle after the reset was accepted %0d cycles later",
                      w.accept_cycle - released - 2));
      compare(w0, r);
      drain(40000);
    end
  endtask

  // Register offsets and values of the register reference
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_QUEUE = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING_SET = 12'h100;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'hb51c_0100;
  localparam int STATUS_REF_FAULT = 4;

  // Identification and build through the top-level port
  task test_apb();
    logic [APB_DATA_W-1:0] data;
    note("ID and BUILD");
    reg_read(REG_ID, data);
    check(data == ID_VALUE, $sformatf("ID reads 0x%08h", data));
    reg_read(REG_BUILD, data);
    check(data[3:0] == num_channels && data[7:4] == num_ranks && data[11:8] == num_ports &&
          data[15:12] == NUM_POINTS && data[23:16] == QUEUE_DEPTH, $sformatf("BUILD reads 0x%08h", data));
    note("reset values and refused accesses");
    reg_read(REG_QUEUE, data);
    check(data == 32'h0001_0502, $sformatf("QUEUE reads 0x%08h", data));
    reg_read(REG_TIMING_SET, data);
    check(data == 32'h361b_1717, $sformatf("TIMING0 of point 0 reads 0x%08h", data));
    reg_write(REG_ID, 32'h0, 1);
    reg_read(12'h558, data, 1);
    reg_read(12'ha00, data, 1);
    check(data == 0, "a refused read returns data");
    note("register traffic beside AXI traffic");
    for (int i = 0; i < 20; i++)
      for (int p = 0; p < num_ports; p++) void'(random_burst(p, $urandom_range(1, 0), 33'h0_0038_0000, 4096, 8));
    for (int i = 0; i < 20; i++) begin
      reg_read(REG_ID, data);
      check(data == ID_VALUE, "ID changes under traffic");
    end
    drain(40000);
  endtask

  // Reference reset alone in mid-traffic, the fault interrupt, and an access right after it
  task test_ref_reset();
    bsl_axi_txn w0;
    bsl_axi_txn r;
    bsl_axi_txn w;
    logic [AXI_ADDR_W-1:0] a;
    logic [APB_DATA_W-1:0] data;
    a = dram_addr(0, 0, 6, 35, 0);
    w0 = write_block(1, a, 64, 0);
    wait_done(w0);
    reg_write(REG_IRQ_ENABLE, 32'h1);
    for (int round = 0; round < 2; round++) begin
      note($sformatf("round %0d: traffic, then a 5 us reference reset", round));
      for (int i = 0; i < 40; i++)
        for (int p = 0; p < num_ports; p++) void'(random_burst(p, $urandom_range(1, 0), 33'h0_0028_0000, 8192, 8));
      repeat (50 + $urandom_range(200, 0)) @(posedge tb.clk);
      reference_reset(1);
      wait_ns(2500.0);
      reg_read(REG_STATUS, data);
      check(data[STATUS_REF_FAULT], "STATUS.REF_FAULT low during a reference reset");
      check(tb.irq === 1'b1, "no interrupt for the reference fault");
      wait_ns(2500.0);
      reference_reset(0);
      @(posedge tb.clk);
      r = read_block(1, a, 64, 1);
      w = write_block(num_ports - 1, dram_addr(0, 0, 6, 36, 0), 64, 1);
      wait_done(r, 20000);
      wait_done(w, 20000);
      compare(w0, r);
      drain(40000);
      begin
        real stop_at;
        stop_at = tb.now_ns + 1000.0;
        do reg_read(REG_STATUS, data);
        while (data[STATUS_REF_FAULT] && tb.now_ns < stop_at);
      end
      check(!data[STATUS_REF_FAULT], "STATUS.REF_FAULT still high 1 us after the reference restarted");
      reg_read(REG_IRQ_STATUS, data);
      check(data[0], "IRQ_STATUS.REF_FAULT not set");
      reg_write(REG_IRQ_STATUS, 32'h1);
      @(posedge tb.clk);
      check(tb.irq === 1'b0, "interrupt still high after its status was cleared");
    end
  endtask

  // Started from random register contents, the harness still works
  task test_random_start();
    if ($test$plusargs("random_state=")) note("design started from random register contents");
    test_smoke();
    for (int i = 0; i < 40; i++)
      for (int p = 0; p < num_ports; p++) void'(random_burst(p, $urandom_range(1, 0), 33'h0_0030_0000, 4096, 8));
    drain(40000);
  endtask

  // Keep a channel in a read group or a write group with best-effort traffic
  function void background(int port, int channel, bit writes, int count);
    for (int i = 0; i < count; i++) begin
      if (writes) void'(write_block(port, dram_addr(channel, 0, 5, 20, 64 * i), 64, 7));
      else void'(read_block(port, dram_addr(channel, 0, 5, 20, 64 * i), 64, 7));
    end
  endfunction

  // Audio read and best-effort masked write of the same 64 bytes
  task test_r1_audio_masked();
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    logic [AXI_ADDR_W-1:0] x;
    bsl_axi_txn a;
    bsl_axi_txn w;
    int q;
    model.audio_check = 1;
    q = be_port(num_ports);
    for (int c = 0; c < num_channels; c++) begin
      for (int group = 0; group < 2; group++) begin
        for (int order = 0; order < 2; order++) begin
          x = dram_addr(c, 0, 3, 40 + 4 * group + order, 0);
          note($sformatf("channel %0d, %s group, %s first", c, group ? "write" : "read",
                         order ? "masked write" : "audio read"));
          w = write_block(q, x, 64, 1);
          wait_done(w);
          background(be_port(num_ports + 1), c, group, 12);
          repeat (6) @(posedge tb.clk);
          fill(4, data, strb, 0);
          strb[1] = '0;
          if (order == 0) begin
            a = masters[0].read(x, 3, 4, BURST_INCR, 1);
            @(posedge tb.clk);
            w = masters[q].write(x, 3, 4, BURST_INCR, 2, data, strb);
          end else begin
            w = masters[q].write(x, 3, 4, BURST_INCR, 2, data, strb);
            repeat (2) @(posedge tb.clk);
            a = masters[0].read(x, 3, 4, BURST_INCR, 1);
          end
          wait_done(a, 3000);
          wait_done(w, 3000);
          note($sformatf("audio read latency %0d cycles", a.done_cycle - a.accept_cycle));
          drain(20000);
        end
      end
    end
  endtask

  // Both grouping deadlock cases under a cycle watchdog
  task test_r2_grouping();
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    logic [AXI_ADDR_W-1:0] x;
    int q;
    q = be_port(0);
    for (int c = 0; c < num_channels; c++) begin
      note($sformatf("channel %0d: masked write and dependent read in a read group", c));
      x = dram_addr(c, 0, 4, 60, 0);
      background(be_port(1), c, 0, 8);
      fill(4, data, strb, 0);
      void'(masters[q].write(x, 3, 4, BURST_INCR, 3, data, strb));
      port_idle(q);
      void'(read_block(q, x, 64, 3));
      drain(5000);

      note($sformatf("channel %0d: writes behind older reads in a write group", c));
      for (int i = 0; i < 3; i++) void'(read_block(q, dram_addr(c, 0, 4, 61 + i, 0), 64, 4));
      for (int i = 0; i < 3; i++) void'(write_block(q, dram_addr(c, 0, 4, 61 + i, 0), 64, 5));
      for (int i = 0; i < 6; i++) void'(write_block(be_port(1), dram_addr(c, 0, 6, 62, 64 * i), 64, 6));
      drain(5000);
    end
  endtask

  // Stale-half sequence and a read behind a split masked write
  task test_r3_stale_half();
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    logic [AXI_ADDR_W-1:0] x;
    bsl_axi_txn wa;
    bsl_axi_txn wb;
    bsl_axi_txn r;
    int q;
    q = be_port(0);
    for (int c = 0; c < num_channels; c++) begin
      for (int bank = 0; bank < 4; bank++) begin
        x = dram_addr(c, 0, bank, 70, 0);
        void'(write_block(q, x, 64, 0));
        drain();
        note($sformatf("channel %0d bank %0d: R0 low half, Wa low half, Wb high half, 64-byte R", c, bank));
        void'(read_block(q, dram_addr(c, 0, bank, 71, 0), 64, 1));
        void'(read_block(q, x, 32, 1));
        wa = write_block(q, x, 32, 2);
        wb = write_block(q, x + 32, 32, 2);
        wait_done(wb);
        r = read_block(q, x, 64, 3);
        wait_done(r);
        check(r.rdata[0] === wa.data[0] && r.rdata[1] === wa.data[1], "stale low half returned");
        check(r.rdata[2] === wb.data[0] && r.rdata[3] === wb.data[1], "stale high half returned");

        note($sformatf("channel %0d bank %0d: read behind a split masked write", c, bank));
        fill(4, data, strb, 0);
        strb[0] = 16'h00ff;
        strb[3] = 16'hff00;
        void'(masters[q].write(x, 3, 4, BURST_INCR, 4, data, strb));
        port_idle(q);
        void'(read_block(q, x, 64, 4));
        drain();
      end
    end
  endtask

  // Precharge by audio while an older hit waits for its column spacing
  task test_r4_pre_hit();
    int q;
    q = be_port(0);
    for (int c = 0; c < num_channels; c++) begin
      for (int i = 0; i < 6; i++) begin
        note($sformatf("channel %0d: hits to bank 3 row 80 and an audio read of row 81, try %0d", c, i));
        void'(write_block(q, dram_addr(c, 0, 3, 80, 0), 256, 0));
        drain();
        for (int k = 0; k < 4; k++) void'(read_block(q, dram_addr(c, 0, 3, 80, 64 * k), 64, 1));
        repeat (i) @(posedge tb.clk);
        void'(read_block(0, dram_addr(c, 0, 3, 81, 0), 64, 2));
        drain(5000);
      end
    end
    if (!registers_present()) note("4 tCK spacing needs the timing registers, which do not exist yet");
  endtask

  function bit registers_present();
    return 0;
  endfunction

  // Audio latency with the audio DMA reading and writing and the other ports saturating
  task test_r6_audio_latency(int cycles);
    model.audio_check = 1;
    masters[0].max_reads = 2;
    masters[0].max_writes = 2;
    audio.configure(150.0, 150.0, dram_addr(0, 0, 7, 90, 0), dram_addr(0, 0, 7, 91, 0));
    audio.start();
    note($sformatf("audio DMA at 150 MB/s each way, best-effort ports saturating for %0d cycles", cycles));
    saturate(cycles);
    audio.stop();
    drain(20000);
    audio.report();
    check(audio.underruns == 0, "playback FIFO underran");
    measure("worst audio read latency, other ports saturating", real'(model.audio_worst), "cycles", "<=",
            real'(AUDIO_LATENCY_BOUND));
  endtask

  // Random 64-byte reads and writes, two reads per write, from every best-effort port
  task saturate(int cycles);
    longint unsigned stop_at;
    stop_at = tb.cycle + cycles;
    for (int p = 1; p < num_ports; p++) begin
      masters[p].max_reads = 8;
      masters[p].max_writes = 8;
    end
    while (tb.cycle < stop_at) begin
      for (int p = 1; p < num_ports; p++) begin
        if (masters[p].ar_q.size() + masters[p].aw_q.size() < 4) begin
          logic [AXI_ADDR_W-1:0] a;
          a = dram_addr($urandom_range(num_channels - 1, 0), $urandom_range(num_ranks - 1, 0),
                        $urandom_range(7, 0), $urandom_range(255, 0), 64 * $urandom_range(31, 0));
          if ($urandom_range(2, 0) == 0) void'(write_block(p, a, 64, $urandom_range(3, 0)));
          else void'(read_block(p, a, 64, $urandom_range(3, 0)));
        end
      end
      @(posedge tb.clk);
    end
  endtask

  // Column pairs of each burst length at minimum spacing
  task test_r10_bl_pairs();
    int q;
    string pairs[$];
    q = be_port(0);
    spacing.clear();
    note("read pairs 64/32 on one row");
    for (int k = 0; k < 4; k++) begin
      void'(read_block(q, dram_addr(0, 0, 2, 95, 0), 64, 1));
      void'(read_block(q, dram_addr(0, 0, 2, 95, 64 + 32 * k), 32, 1));
      void'(read_block(q, dram_addr(0, 0, 2, 95, 128 + 32 * k), 32, 1));
      void'(read_block(q, dram_addr(0, 0, 2, 95, 192), 64, 1));
    end
    drain();
    note("write pairs 64/32 on one row");
    for (int k = 0; k < 4; k++) begin
      void'(write_block(q, dram_addr(0, 0, 2, 96, 256 * k), 64, 1));
      void'(write_block(q, dram_addr(0, 0, 2, 96, 256 * k + 64), 32, 1));
      void'(write_block(q, dram_addr(0, 0, 2, 96, 256 * k + 128), 32, 1));
      void'(write_block(q, dram_addr(0, 0, 2, 96, 256 * k + 192), 64, 1));
    end
    drain();
    note("read to write and write to read, each burst length");
    for (int k = 0; k < 4; k++) begin
      bsl_axi_txn w;
      void'(read_block(q, dram_addr(0, 0, 1, 97 + k, 0), k[0] ? 64 : 32, 1));
      void'(write_block(q, dram_addr(0, 0, 1, 97 + k, 64), k[1] ? 64 : 32, 2));
      drain();
      w = write_block(q, dram_addr(0, 0, 2, 97 + k, 0), k[0] ? 64 : 32, 2);
      wait_done(w);
      void'(read_block(q, dram_addr(0, 0, 2, 97 + k, 64), k[1] ? 64 : 32, 1));
      drain();
    end
    pairs = '{"rd32-rd16", "rd16-rd32", "rd16-rd16", "rd32-rd32", "wr32-wr16", "wr16-wr32", "wr16-wr16", "wr32-wr32",
              "rd16-wr16", "rd32-wr16", "rd16-wr32", "rd32-wr32", "wr16-rd16", "wr32-rd16", "wr16-rd32", "wr32-rd32"};
    foreach (pairs[i]) begin
      int expected;
      expected = pair_minimum(pairs[i]);
      note($sformatf("%s: smallest spacing %0d tCK, minimum %0d", pairs[i], spacing.seen(pairs[i]), expected));
      check(spacing.seen(pairs[i]) < 0 || spacing.seen(pairs[i]) >= expected, $sformatf("%s below its minimum", pairs[i]));
      check(spacing.seen(pairs[i]) == expected, $sformatf("%s not hit at exactly its minimum", pairs[i]));
    end
  endtask

  function int pair_minimum(string name);
    int extra;
    extra = (name.substr(2, 3) == "32") ? 8 : 0;
    case ({name.substr(0, 1), name.substr(5, 6)})
      "rdrd", "wrwr": return timing.ccd + extra;
      "rdwr": return timing.rtw + extra;
      default: return timing.wtr + extra;
    endcase
  endfunction

  // Each main-path constraint at exactly its programmed value
  // The directed sequences of the minimum-spacing test, on rows moved by row_offset
  task min_spacing_sequences(int q, int row_offset);
    note("rcd, rrd and faw: reads to five closed banks");
    for (int b = 0; b < 5; b++) void'(read_block(q, dram_addr(0, 0, b, 110 + row_offset, 0), 64, 1));
    drain();
    note("ras, rppb and rc: a conflict right after an activate");
    void'(read_block(q, dram_addr(0, 0, 5, 111 + row_offset, 0), 64, 1));
    void'(read_block(q, dram_addr(0, 0, 5, 112 + row_offset, 0), 64, 1));
    drain();
    note("ccd and rtp: three hits, then a conflict");
    for (int k = 0; k < 3; k++) void'(read_block(q, dram_addr(0, 0, 6, 113 + row_offset, 64 * k), 64, 1));
    void'(read_block(q, dram_addr(0, 0, 6, 114 + row_offset, 0), 64, 1));
    drain();
    note("wr: three writes, then a conflict");
    for (int k = 0; k < 3; k++) void'(write_block(q, dram_addr(0, 0, 7, 115 + row_offset, 64 * k), 64, 1));
    port_idle(q);
    void'(read_block(q, dram_addr(0, 0, 7, 116 + row_offset, 0), 64, 1));
    drain();
    note("wtr: a write, then a row hit read queued behind it");
    begin
      bsl_axi_txn w;
      w = write_block(q, dram_addr(0, 0, 1, 117 + row_offset, 0), 64, 1);
      wait_done(w);
      void'(read_block(q, dram_addr(0, 0, 1, 117 + row_offset, 64), 64, 2));
    end
    drain();
    note("rtw: a read and a write to one closed row, queued together");
    void'(read_block(q, dram_addr(0, 0, 2, 117 + row_offset, 0), 64, 2));
    void'(write_block(q, dram_addr(0, 0, 2, 117 + row_offset, 64), 64, 1));
    drain();
    note("ccdmw: two masked writes to one bank");
    begin
      logic [AXI_DATA_W-1:0] data[$];
      logic [AXI_STRB_W-1:0] strb[$];
      fill(2, data, strb, 0);
      void'(masters[q].write(dram_addr(0, 0, 3, 118 + row_offset, 0), 1, 4, BURST_INCR, 1, data, strb));
      fill(2, data, strb, 0);
      void'(masters[q].write(dram_addr(0, 0, 3, 118 + row_offset, 32), 1, 4, BURST_INCR, 1, data, strb));
    end
    drain();
  endtask

  task test_min_spacing();
    string names[$];
    int q;
    q = be_port(0);
    spacing.clear();

    // Run the sequences three times on fresh rows, so that a refresh that
    // falls into one of them leaves the others to bind
    for (int k = 0; k < 3; k++) min_spacing_sequences(q, 10 * k);
    quiesce();
    foreach (spacing.commands[name]) note($sformatf("%0d %s commands", spacing.commands[name], name));
    names = '{"rcd", "rppb", "ras", "rc", "rrd", "faw", "ccd", "wtr", "rtw", "rtp", "wr", "ccdmw"};
    foreach (names[i]) begin
      int programmed;
      int seen;
      programmed = field(names[i]);
      seen = spacing.seen(names[i]);
      note($sformatf("%s programmed %0d tCK, smallest seen %0d tCK, %s, device model hits %0d", names[i],
                     programmed, seen,
                     (seen == programmed) ? "hit" : (seen < 0 ? "not exercised" : (seen < programmed ? "VIOLATED" : "not hit")),
                     device_hits(names[i])));
      check(seen < 0 || seen >= programmed, $sformatf("%s spacing below its programmed minimum", names[i]));
      // The default faw is exactly four rrd, and the column commands between
      // the activates take CA slots, so faw can bind only with a larger set
      if (names[i] != "faw" || timing.faw > 4 * timing.rrd)
        check(seen == programmed, $sformatf("%s not hit at exactly its programmed minimum", names[i]));
    end
    if (!registers_present())
      note("the smallest and largest encodable values need the timing registers, which do not exist yet");
  endtask

  // Commands that the device models saw land exactly on a rule's minimum
  function int device_hits(string name);
    int index[$];
    int total;
    case (name)
      "rcd":   index = '{0};
      "ras":   index = '{1};
      "rc":    index = '{2};
      "rppb":  index = '{3};
      "rtp":   index = '{5};
      "wr":    index = '{6};
      "ccdmw": index = '{7};
      "rrd":   index = '{8};
      "faw":   index = '{9};
      "ccd":   index = '{14, 15};
      "rtw":   index = '{16};
      "wtr":   index = '{17};
      default: index.delete();
    endcase
    total = 0;
    for (int c = 0; c < num_channels; c++) foreach (index[i]) total += int'(tb.dev_min_hits[c][index[i]]);
    return total;
  endfunction

  function int field(string name);
    case (name)
      "rcd":   return timing.rcd;
      "rppb":  return timing.rppb;
      "rpab":  return timing.rpab;
      "ras":   return timing.ras;
      "rc":    return timing.rc;
      "rrd":   return timing.rrd;
      "faw":   return timing.faw;
      "ccd":   return timing.ccd;
      "wtr":   return timing.wtr;
      "rtw":   return timing.rtw;
      "rtp":   return timing.rtp;
      "wr":    return timing.wr;
      "ccdmw": return timing.ccdmw;
      default: return -1;
    endcase
  endfunction

  // Sequential 64-byte reads from one port on one channel
  task test_util_seq(int count);
    int q;
    int issued;
    q = be_port(0);
    masters[q].max_reads = 32;
    note($sformatf("%0d sequential 64-byte reads on channel 0", count));
    issued = 0;
    for (int i = 0; issued < count; i++) begin
      logic [AXI_ADDR_W-1:0] a;
      a = 33'h0_0100_0000 + 64 * i;
      if (channel_of(a) != 0) continue;
      void'(read_block(q, a, 64, 0));
      issued++;
    end
    repeat (200) @(posedge tb.clk);
    window_open();
    repeat (1000) @(posedge tb.clk);
    measure("data-bus utilization, 64-byte sequential reads from one port", window_utilization(0), "%", ">=", 85.0);
    drain(40000);
  endtask

  // Random 2:1 read/write mix of 64-byte accesses from three ports
  task test_util_mix(int cycles);
    real total;
    if (num_ports < 4) begin
      note("this build has fewer than three best-effort ports, so the mix runs on its one best-effort port");
    end
    fork
      saturate(cycles + 400);
    join_none
    repeat (400) @(posedge tb.clk);
    window_open();
    repeat (cycles) @(posedge tb.clk);
    total = 0;
    for (int c = 0; c < num_channels; c++) total += window_utilization(c);
    measure("data-bus utilization, random 2:1 read/write mix of 64-byte accesses", total / num_channels, "%", ">=", 55.0);
    drain(40000);
  endtask

  // Audio master stalls a 4 KB read while a best-effort port works on its channel
  task test_audio_rready_hold();
    bsl_axi_txn big;
    int done_before;
    int q;
    q = be_port(0);
    masters[0].r_hold = 1;
    big = masters[0].read(dram_addr(0, 0, 0, 120, 0), 255, 4, BURST_INCR, 1);
    repeat (100) @(posedge tb.clk);
    done_before = masters[q].reads_done + masters[q].writes_done;
    note("audio RREADY held low, best-effort port works on channel 0");
    for (int i = 0; i < 24; i++) begin
      void'(read_block(q, dram_addr(0, 0, 4, 121, 64 * i), 64, 1));
      void'(write_block(q, dram_addr(0, 0, 5, 122, 64 * i), 64, 2));
    end
    port_idle(q);
    note($sformatf("best-effort port completed %0d bursts while audio was stalled",
                   masters[q].reads_done + masters[q].writes_done - done_before));
    check(!big.done, "audio read finished while RREADY was low");
    masters[0].r_hold = 0;
    wait_done(big, 20000);
    drain();
  endtask

  // Operating-point switch support

  localparam logic [APB_ADDR_W-1:0] REG_SWITCH_TIMEOUT = 12'h388;
  localparam int IRQ_HANDSHAKE = 6;
  localparam int SWITCH_START = 8;

  // Longer than the slowest clock period (25 ns at 40 MHz), shorter than any stretch
  localparam real STRETCH_LEAST_NS = 60.0;

  // Live sets and switch settings as firmware loaded them
  timing_t         live_set[NUM_POINTS];
  bit              point_sr[NUM_POINTS];
  int              point_mrw[NUM_POINTS];
  logic [APB_DATA_W-1:0] mrw_entry[NUM_POINTS][8];
  int              point_now;

  // Switch monitor state
  bit              monitor_running;
  int              switch_target;
  bit              switch_running;
  longint unsigned stretches;
  int              stretch_violations;
  real             last_traffic_ns;
  longint unsigned last_traffic_cycle;
  real             blackout_from_ns;
  bit              blackout_open;
  bit              blackout_measure;
  real             blackout_last_ns;
  real             blackout_worst_ns;
  string           blackout_worst_what;
  int              blackout_count;
  string           switch_label;
  longint unsigned requested_cycle;
  longint unsigned switch_cycles;
  bit              exempt_open;
  bit              switch_verbose;
  event            stretch_event;
  int              prev_cycle_commands;
  logic [NUM_BANKS-1:0] open_banks[MAX_CHANNELS][MAX_RANKS];
  dfi_cmd_t        mrw_seen[MAX_CHANNELS][$];
  logic [MAX_RANKS-1:0] sre_seen[MAX_CHANNELS];
  logic [MAX_RANKS-1:0] srx_seen[MAX_CHANNELS];
  bit              after_stretch;
  longint unsigned mrw_cycle[MAX_CHANNELS][$];
  bit              gap_watch;
  real             gap_worst_ns;
  real             gap_last_ns;
  real             act_ns[MAX_CHANNELS][MAX_RANKS][$];
  real             fifth_act_gap_ns;

  function void switch_defaults();
    for (int p = 0; p < NUM_POINTS; p++) begin
      live_set[p] = TIMING_DEFAULT;
      point_sr[p] = 0;
      point_mrw[p] = 0;
      for (int n = 0; n < 8; n++) mrw_entry[p][n] = '0;
    end
    point_now = 0;
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      sre_seen[c] = '0;
      srx_seen[c] = '0;
      for (int r = 0; r < MAX_RANKS; r++) open_banks[c][r] = '0;
    end
    blackout_worst_ns = 0.0;
    blackout_last_ns = -1.0;
  endfunction

  // Watch the clock and the command bus for every switch of the test
  task start_switch_monitor();
    if (monitor_running) return;
    monitor_running = 1;
    fork
      switch_monitor();
    join_none
  endtask

  task switch_monitor();
    real edge_ns;
    real period_ns;
    edge_ns = -1.0;
    forever begin
      @(posedge tb.clk);
      if (edge_ns >= 0.0 && tb.rst_n) begin
        period_ns = $realtime / 1ns - edge_ns;
        if (period_ns > STRETCH_LEAST_NS) stretched_cycle(edge_ns, period_ns);
        sample_switch_commands(edge_ns, period_ns);
      end
      edge_ns = $realtime / 1ns;
    end
  endtask

  // A cycle held high by the clock generator, and the one in which the request rose
  function void stretched_cycle(real start_ns, real length_ns);
    stretches++;
    ->stretch_event;
    if (prev_cycle_commands != 0) begin
      stretch_violations++;
      check(0, $sformatf("%0d command(s) in the cycle that requested the clock change", prev_cycle_commands));
    end
    for (int c = 0; c < num_channels; c++)
      for (int r = 0; r < num_ranks; r++)
        check(open_banks[c][r] == 0, $sformatf("channel %0d rank %0d has banks 0b%b open at the clock change",
                                               c, r, open_banks[c][r]));
    if (switch_running) begin
      for (int c = 0; c < num_channels; c++) begin
        mrw_seen[c].delete();
        mrw_cycle[c].delete();
        srx_seen[c] = '0;
      end
      after_stretch = 1;
      blackout_from_ns = last_traffic_ns;
      blackout_open = blackout_measure;
    end
    note($sformatf("clock held high for %0.1f ns", length_ns));
  endfunction

  function bit traffic_command(cmd_e c);
    return c inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MWR, CMD_PRE};
  endfunction

  function void sample_switch_commands(real start_ns, real length_ns);
    int count;
    count = 0;
    for (int c = 0; c < num_channels; c++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        dfi_cmd_t cmd;
        real at_ns;
        int r;
        cmd = tb.cmd[c][p];
        if (cmd.cmd == CMD_NOP) continue;
        count++;
        at_ns = start_ns + real'(p) * length_ns / 4.0;
        if (length_ns > STRETCH_LEAST_NS) begin
          stretch_violations++;
          check(0, $sformatf("%s on channel %0d in a stretched clock cycle", cmd.cmd.name(), c));
        end
        r = 0;
        for (int k = MAX_RANKS - 1; k >= 0; k--) if (cmd.cs[k]) r = k;
        if (switch_verbose && switch_running && !traffic_command(cmd.cmd))
          note($sformatf("switch %s: %s channel %0d ranks 0b%b bank %0d at %0.1f ns", switch_label, cmd.cmd.name(), c,
                         cmd.cs, cmd.bank, at_ns));
        case (cmd.cmd)
          CMD_ACT: begin
            open_banks[c][r][cmd.bank] = 1'b1;
            act_ns[c][r].push_back(at_ns);
            if (act_ns[c][r].size() > 5) void'(act_ns[c][r].pop_front());
          end
          CMD_PRE: open_banks[c][r][cmd.bank] = 1'b0;
          CMD_PREA: open_banks[c][r] = '0;
          CMD_SRE: sre_seen[c] |= cmd.cs;
          CMD_SRX: if (after_stretch) srx_seen[c] |= cmd.cs;
          CMD_MRW: if (after_stretch) begin
            mrw_seen[c].push_back(cmd);
            mrw_cycle[c].push_back(tb.cycle - 1);
          end
          default: ;
        endcase
        if (traffic_command(cmd.cmd)) begin
          if (gap_watch && gap_last_ns >= 0.0 && at_ns - gap_last_ns > gap_worst_ns) gap_worst_ns = at_ns - gap_last_ns;
          gap_last_ns = at_ns;
          if (blackout_open) close_blackout(at_ns);
          last_traffic_ns = at_ns;
          last_traffic_cycle = tb.cycle;
        end
      end
    end
    prev_cycle_commands = count;
  endfunction

  function void close_blackout(real at_ns);
    real length_ns;
    blackout_open = 0;
    length_ns = at_ns - blackout_from_ns;
    blackout_last_ns = length_ns;
    blackout_count++;
    note($sformatf("blackout of switch %s: %0.3f us from the last traffic command to the first after",
                   switch_label, length_ns / 1000.0));
    if (length_ns > blackout_worst_ns) begin
      blackout_worst_ns = length_ns;
      blackout_worst_what = switch_label;
    end
  endfunction

  // Wait until no traffic command has reached the PHY for a while. Once the
  // switch monitor runs, refresh and other maintenance commands are left out,
  // because at 40 MHz a per-bank refresh falls due every 20 cycles.
  task quiesce(int quiet_cycles = 64, int limit_cycles = 20000);
    int waited;
    if (!monitor_running) begin
      super.quiesce(quiet_cycles, limit_cycles);
      return;
    end
    waited = 0;
    while (tb.cycle < last_traffic_cycle + quiet_cycles && waited < limit_cycles) begin
      @(posedge tb.clk);
      waited++;
    end
    if (waited >= limit_cycles) $fatal(1, "%s: traffic commands still issuing after %0d cycles", test_name, limit_cycles);
  endtask

  // Power-up through the registers, unless the harness did it already
  task init_if_needed();
    logic [APB_DATA_W-1:0] data;
    real stop_at;
    bit slverr;
    apb.read(REG_INIT_STATUS, data, slverr);
    if (slverr) begin
      check(0, "INIT_STATUS is not mapped");
      return;
    end
    if (data[1]) return;
    if (!data[0]) begin
      note("start initialization with short power-up waits");
      reg_write(REG_INIT_TIMES0, {16'd40, 16'd8});
      reg_write(REG_INIT_TIMES1, {16'd24576, 16'd4});
      reg_write(REG_INIT_CTRL, 32'h1);
    end
    stop_at = tb.now_ns + 400000.0;
    do begin
      repeat (50) @(posedge tb.clk);
      reg_read(REG_INIT_STATUS, data);
    end while (!data[1] && !data[2] && tb.now_ns < stop_at);
    check(data[1] && !data[2], $sformatf("initialization did not complete, INIT_STATUS 0x%08h", data));
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_INIT_DONE);
    note("initialization complete");
  endtask

  // Write a set into a point's shadow copy and commit it
  task commit_set(int point, timing_t t);
    program_timing(point, t);
    reg_write(REG_TIMING_COMMIT, 32'h1 << point);
    live_set[point] = t;
  endtask

  // Self-refresh choice and MRW table of a point
  task set_point(int point, bit self_refresh, int mrw_count, int wait_max = 0);
    point_sr[point] = self_refresh;
    point_mrw[point] = mrw_count;
    for (int n = 0; n < 8; n++) begin
      mrw_entry[point][n] = {8'h0, 8'($urandom_range(wait_max, 0)), 8'($urandom()), 2'b0, 6'(1 + n + 8 * point)};
      reg_write(REG_MRW_BASE + APB_ADDR_W'(32 * point + 4 * n), mrw_entry[point][n]);
    end
    reg_write(REG_POINT_CFG + APB_ADDR_W'(4 * point), {20'h0, 4'(mrw_count), 7'h0, self_refresh});
  endtask

  // Every field of a set converted to the clock of a point, at least 4 tCK,
  // with the column gaps kept a BL16 burst apart
  function timing_t timing_at_point(timing_t t, int point);
    timing_t s;
    s = t;
    s.rcd = T_RCD_W'(scale(t.rcd, point, T_MIN));
    s.rppb = T_RP_W'(scale(t.rppb, point, T_MIN));
    s.rpab = T_RP_W'(scale(t.rpab, point, T_MIN));
    s.ras = T_RAS_W'(scale(t.ras, point, T_MIN));
    s.rc = T_RC_W'(scale(t.rc, point, T_MIN));
    s.rrd = T_RRD_W'(scale(t.rrd, point, T_MIN));
    s.faw = T_FAW_W'(scale(t.faw, point, T_MIN));
    s.ccd = T_CCD_W'(scale(t.ccd, point, 8));
    s.ccdmw = T_CCDMW_W'(scale(t.ccdmw, point, T_MIN));
    s.rtp = T_RTP_W'(scale(t.rtp, point, T_MIN));
    s.wr = T_WR_W'(scale(t.wr, point, T_MIN));
    s.wtr = T_WTR_W'(scale(t.wtr, point, T_MIN));
    s.rtw = T_RTW_W'(scale(t.rtw, point, T_MIN));
    s.rd_rd_rank = T_RANK_W'(scale(t.rd_rd_rank, point, 8));
    s.wr_wr_rank = T_RANK_W'(scale(t.wr_wr_rank, point, 8));
    s.wr_rd_rank = T_RANK_W'(scale(t.wr_rd_rank, point, T_MIN));
    s.rd_wr_rank = T_RANK_W'(scale(t.rd_wr_rank, point, T_MIN));
    s.rfcab = T_RFCAB_W'(scale(t.rfcab, point, T_MIN));
    s.rfcpb = T_RFCPB_W'(scale(t.rfcpb, point, T_MIN));
    s.pbr2pbr = T_PBR2PBR_W'(scale(t.pbr2pbr, point, T_MIN));
    s.xp = T_XP_W'(scale(t.xp, point, T_MIN));
    s.cke = T_CKE_W'(scale(t.cke, point, T_MIN));
    s.xsr = T_XSR_W'(scale(t.xsr, point, T_MIN));
    s.sr = T_SR_W'(scale(t.sr, point, T_MIN));
    s.mrw = T_MRW_W'(scale(t.mrw, point, 10));
    s.mrd = T_MRD_W'(scale(t.mrd, point, 10));
    s.mrr = T_MRR_W'(scale(t.mrr, point, 8));
    s.zqcal = T_ZQCAL_W'(scale(t.zqcal, point, T_MIN));
    s.zqlat = T_ZQLAT_W'(scale(t.zqlat, point, T_MIN));
    return s;
  endfunction

  function int scale(int value, int point, int least);
    int v;
    v = (value + (1 << point) - 1) >> point;
    return (v < least) ? least : v;
  endfunction

  // Commit the nominal set of every point, converted to its clock
  task commit_nominal_sets();
    for (int p = 0; p < NUM_POINTS; p++) commit_set(p, timing_at_point(TIMING_DEFAULT, p));
  endtask

  // Run one switch through the registers and check its outcome
  task run_switch(int target, bit measure_blackout = 0, real limit_ns = 20000.0);
    logic [APB_DATA_W-1:0] data;
    longint unsigned stretches_before;
    real stop_at;
    real started_ns;
    bit moves;
    start_switch_monitor();
    moves = (target != point_now);
    switch_label = $sformatf("%0d->%0d%s", point_now, target, point_sr[target] ? " through self-refresh" : "");
    switch_target = target;
    stretches_before = stretches;
    for (int c = 0; c < num_channels; c++) sre_seen[c] = '0;
    after_stretch = 0;
    blackout_measure = measure_blackout && moves;
    blackout_open = 0;
    switch_running = 1;
    guard.in_switch = 1;
    if (moves) begin
      tb.dev_timing_next <= live_set[target];
      tb.dev_timing_at_switch <= 1'b1;
    end
    if (!exempt_open) model.exempt_begin(tb.cycle);
    exempt_open = 1;
    started_ns = tb.now_ns;
    note($sformatf("switch %s requested", switch_label));
    reg_write(REG_SWITCH_CTRL, (32'h1 << SWITCH_START) | APB_DATA_W'(target));
    requested_cycle = tb.cycle;

    // Wait for the switch to release traffic
    stop_at = tb.now_ns + limit_ns;
    do begin
      bit slverr;
      apb.read(REG_SWITCH_STATUS, data, slverr);
      check(!slverr, "read of SWITCH_STATUS refused");
      if (slverr) break;
    end while (data[0] && tb.now_ns < stop_at);
    switch_cycles = tb.cycle - requested_cycle;
    switch_running = 0;
    guard.in_switch = 0;
    tb.dev_timing_at_switch <= 1'b0;

    // The audio bound holds at 320 MHz outside switch windows
    if (target == 0) begin
      model.exempt_end(tb.cycle);
      exempt_open = 0;
    end
    check(!data[0], $sformatf("switch %s still busy after %0.1f us", switch_label, limit_ns / 1000.0));
    check(data[5:4] == 2'(target), $sformatf("SWITCH_STATUS.POINT reads %0d after a switch to %0d",
                                             data[5:4], target));
    note($sformatf("switch %s released traffic after %0.3f us", switch_label, (tb.now_ns - started_ns) / 1000.0));
    check(stretches - stretches_before == (moves ? 1 : 0),
          $sformatf("switch %s held the clock %0d times", switch_label, stretches - stretches_before));

    // Check the interrupt and the switch's own commands
    reg_read(REG_IRQ_STATUS, data);
    check(data[IRQ_SWITCH_DONE], $sformatf("IRQ_STATUS.SWITCH_DONE not set after switch %s", switch_label));
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_SWITCH_DONE);
    repeat (4) @(posedge tb.clk);
    if (moves && stretches != stretches_before) check_switch_commands(target);
    point_now = target;
    timing = live_set[target];
    guard.set_conditions(timing, target, refresh_cfg.per_bank);
  endtask

  // MRW table played in order to every rank, self-refresh around the clock change
  function void check_switch_commands(int target);
    logic [MAX_RANKS-1:0] all_ranks;
    all_ranks = MAX_RANKS'((1 << num_ranks) - 1);
    for (int c = 0; c < num_channels; c++) begin
      check(mrw_seen[c].size() == point_mrw[target],
            $sformatf("channel %0d: %0d MRW after the clock change, table of point %0d has %0d", c,
                      mrw_seen[c].size(), target, point_mrw[target]));
      for (int n = 0; n < mrw_seen[c].size() && n < point_mrw[target]; n++) begin
        check(mrw_seen[c][n].mr_addr == mrw_entry[target][n][5:0] && mrw_seen[c][n].mr_data == mrw_entry[target][n][15:8],
              $sformatf("channel %0d MRW %0d wrote MR%0d = 0x%02h, table has MR%0d = 0x%02h", c, n,
                        mrw_seen[c][n].mr_addr, mrw_seen[c][n].mr_data, mrw_entry[target][n][5:0],
                        mrw_entry[target][n][15:8]));
        check(mrw_seen[c][n].cs == all_ranks, $sformatf("channel %0d MRW %0d selects ranks 0b%b", c, n, mrw_seen[c][n].cs));
        if (n > 0 && n < mrw_cycle[c].size())
          check(mrw_cycle[c][n] - mrw_cycle[c][n - 1] >= longint'(mrw_entry[target][n - 1][23:16]),
                $sformatf("channel %0d MRW %0d follows the one before by %0d cycles, its wait is %0d", c, n,
                          mrw_cycle[c][n] - mrw_cycle[c][n - 1], mrw_entry[target][n - 1][23:16]));
      end
      if (point_sr[target]) begin
        check(sre_seen[c] == all_ranks, $sformatf("channel %0d: ranks 0b%b entered self-refresh for the switch", c, sre_seen[c]));
        check(srx_seen[c] == all_ranks, $sformatf("channel %0d: ranks 0b%b left self-refresh after the switch", c, srx_seen[c]));
      end
    end
  endfunction

  // Worst blackout of the test, against the requirement where the test runs
  // the nominal sets and tables
  function void report_blackout(bit against_target = 1);
    if (blackout_count == 0) begin
      note("no blackout measured");
      return;
    end
    note($sformatf("worst blackout %0.3f us over %0d switches, switch %s", blackout_worst_ns / 1000.0,
                   blackout_count, blackout_worst_what));
    if (against_target)
      measure("switch blackout, last command before to first after", blackout_worst_ns / 1000.0, "us", "<=", 4.0);
  endfunction

endclass
