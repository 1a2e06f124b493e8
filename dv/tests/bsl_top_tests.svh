// Top-level tests

class bsl_top_tests extends bsl_top_env;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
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
      "timing_commit": test_timing_commit();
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
      controller_reset(100 + $urandom_range(20, 0));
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
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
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
    reg_read(12'h200, data, 1);
    reg_read(12'h500, data, 1);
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

  // A committed set for the point in force waits for the next switch
  task test_timing_commit();
    logic [APB_DATA_W-1:0] data;
    note("commit the smallest set to point 0, the point in force");
    program_timing(0, timing_minimum());
    reg_read(REG_TIMING_SET, data);
    check(data == 32'h0404_0404, $sformatf("shadow TIMING0 of point 0 reads 0x%08h", data));
    reg_write(12'h080, 32'h1);
    note("traffic must still meet the reset-default set");
    for (int i = 0; i < 30; i++)
      for (int p = 0; p < num_ports; p++) void'(random_burst(p, $urandom_range(1, 0), 33'h0_0050_0000, 16384, 8));
    drain(40000);
    test_min_spacing();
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
  task test_min_spacing();
    string names[$];
    int q;
    q = be_port(0);
    spacing.clear();
    note("rcd, rrd and faw: reads to five closed banks");
    for (int b = 0; b < 5; b++) void'(read_block(q, dram_addr(0, 0, b, 110, 0), 64, 1));
    drain();
    note("ras, rppb and rc: a conflict right after an activate");
    void'(read_block(q, dram_addr(0, 0, 5, 111, 0), 64, 1));
    void'(read_block(q, dram_addr(0, 0, 5, 112, 0), 64, 1));
    drain();
    note("ccd and rtp: three hits, then a conflict");
    for (int k = 0; k < 3; k++) void'(read_block(q, dram_addr(0, 0, 6, 113, 64 * k), 64, 1));
    void'(read_block(q, dram_addr(0, 0, 6, 114, 0), 64, 1));
    drain();
    note("wr: three writes, then a conflict");
    for (int k = 0; k < 3; k++) void'(write_block(q, dram_addr(0, 0, 7, 115, 64 * k), 64, 1));
    port_idle(q);
    void'(read_block(q, dram_addr(0, 0, 7, 116, 0), 64, 1));
    drain();
    note("wtr: a write, then a row hit read queued behind it");
    begin
      bsl_axi_txn w;
      w = write_block(q, dram_addr(0, 0, 1, 117, 0), 64, 1);
      wait_done(w);
      void'(read_block(q, dram_addr(0, 0, 1, 117, 64), 64, 2));
    end
    drain();
    note("rtw: a read and a write to one closed row, queued together");
    void'(read_block(q, dram_addr(0, 0, 2, 117, 0), 64, 2));
    void'(write_block(q, dram_addr(0, 0, 2, 117, 64), 64, 1));
    drain();
    note("ccdmw: two masked writes to one bank");
    begin
      logic [AXI_DATA_W-1:0] data[$];
      logic [AXI_STRB_W-1:0] strb[$];
      fill(2, data, strb, 0);
      void'(masters[q].write(dram_addr(0, 0, 3, 118, 0), 1, 4, BURST_INCR, 1, data, strb));
      fill(2, data, strb, 0);
      void'(masters[q].write(dram_addr(0, 0, 3, 118, 32), 1, 4, BURST_INCR, 1, data, strb));
    end
    drain();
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

endclass
