// Switch corner-case tests

class bsl_corner_tests extends bsl_edge_tests;

  // Shared with the forked watcher, so they are members
  bsl_axi_txn      raw_write;
  bsl_axi_txn      raw_read;
  bit              raw_watching;
  bit              raw_corner_seen;
  int              raw_pay_cycles;
  int              raw_queued_cycles;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    case (base)
      "sw_debt_limit_audio": begin
        power_up_mode = 1;
        refresh_check_mode = 1;
        refresh_cfg.per_bank = 1'b0;
        refresh_cfg.postpone_limit = 7'd16;
        refresh_cfg.switch_threshold = 7'd10;
      end
      "sw_raw_queued": begin
        power_up_mode = 1;
        refresh_check_mode = 1;
        refresh_cfg.per_bank = 1'b0;
        refresh_cfg.switch_threshold = 7'd1;
      end
      default: ;
    endcase
  endfunction

  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "sw_debt_limit_audio": test_sw_debt_limit_audio();
      "sw_raw_queued":       test_sw_raw_queued();
      default: begin
        super.run_more(base, cycles, found);
        return;
      end
    endcase
    if (point_now != 0) run_switch(0);
  endtask

  // Poll the debt of channel 0 rank 0 until it reaches a level or time runs out
  task wait_debt(int level, real limit_ns, output int debt, output int highest);
    real stop_at;
    highest = -128;
    stop_at = tb.now_ns + limit_ns;
    do begin
      wait_ns(50.0);
      read_debt(0, 0, debt);
      if (debt > highest) highest = debt;
    end while (debt < level && tb.now_ns < stop_at);
  endtask

  // Switch requested at the limit level with audio reads pending
  task test_sw_debt_limit_audio();
    int debt;
    int highest;
    int level;
    int reached;
    bit pending;
    bsl_axi_txn reads[$];
    level = int'(refresh_cfg.postpone_limit) - 2;
    switch_setup(1);
    audio_on();
    traffic_begin(6);
    reached = 0;
    for (int round = 0; round < 2; round++) begin
      if (point_now != 0) run_switch(0);
      note($sformatf("round %0d: saturating traffic until the debt of channel 0 rank 0 reaches %0d", round, level));
      wait_debt(level, 100000.0, debt, highest);
      check(debt >= level, $sformatf("the debt reached at most %0d, below the limit level of %0d, in 100 us",
                                     highest, level));

      // Offer the audio reads and request the switch in the same cycles. The
      // reads go to the last rank, so on the large build the payment of
      // rank 0 does not wait behind them.
      reads.delete();
      for (int k = 0; k < 4; k++)
        reads.push_back(read_block(0, dram_addr(0, num_ranks - 1, k, 95, 64 * k), 64, 3));
      pending = 0;
      foreach (reads[k]) if (!reads[k].done) pending = 1;
      if (debt >= level && pending) reached++;
      note($sformatf("corner %s: debt %0d against limit %0d, audio reads %s at the switch request",
                     (debt >= level && pending) ? "reached" : "missed", debt, refresh_cfg.postpone_limit,
                     pending ? "pending" : "complete"));
      run_switch(1 + $urandom_range(2, 0), 1);

      // Audio data is checked by the reference model as each read completes
      foreach (reads[k]) wait_done(reads[k], 20000);
      foreach (reads[k]) check(reads[k].rresp.size() > 0 && reads[k].rresp[0] == RESP_OKAY,
                               $sformatf("audio read %0d did not return OKAY", k));
      read_debt(0, 0, debt);
      note($sformatf("debt of channel 0 rank 0 after the switch is %0d", debt));
      repeat (300) @(posedge tb.clk);
    end
    traffic_end();
    audio_off();
    drain(40000);
    report_blackout(0);
    note($sformatf("switch at the limit level with audio pending reached in %0d of 2 rounds", reached));
    check(reached > 0, "switch at the limit level with audio pending was never reached");
  endtask

  // Watch the queue of channel 0 for the write and the dependent read both
  // queued while the switch pays refresh, as the cover point counts it
  task raw_watch();
    raw_watching = 1;
    raw_pay_cycles = 0;
    raw_queued_cycles = 0;
    fork
      begin
        while (raw_watching) begin
          if (tb.pay_switch) raw_pay_cycles++;
          if (tb.raw_queued[0]) raw_queued_cycles++;
          if (tb.pay_switch && tb.raw_queued[0]) raw_corner_seen = 1;
          @(posedge tb.clk);
        end
      end
    join_none
  endtask

  // 64-byte write with byte 0 masked. The low half is then not full, so a
  // read behind it depends on it instead of taking its data from the buffer.
  function bsl_axi_txn masked_write(int port, logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    fill(4, data, strb);
    strb[0][0] = 1'b0;
    return masters[port].write(addr, 3, 4, BURST_INCR, AXI_ID_W'(1), data, strb);
  endfunction

  // Write, then a read of the same 64 bytes before its B, with the switch
  // requested once the read waits for the write in the queue. Without the B
  // the read may still pass the write at admission, so its data is left to
  // the reference model, which knows the order in the queue.
  task test_sw_raw_queued();
    int debt;
    int highest;
    int reached;
    switch_setup(0);
    traffic_begin(4);
    reached = 0;
    for (int i = 0; i < 6; i++) begin
      int target;
      int wp;
      int rp;
      int waited;
      logic [AXI_ADDR_W-1:0] x;
      target = random_other_point();
      wp = 1 + (i % (num_ports - 1));
      rp = 1 + ((wp - 1 + (i % 2)) % (num_ports - 1));
      x = dram_addr(0, 0, i % 8, 150 + i, 64 * (i % 8));

      // Let the debt grow so that the switch has refresh to pay
      wait_debt(4, 20000.0, debt, highest);
      note($sformatf("switch to %0d with debt %0d, write from port %0d and read from port %0d of 0x%09h",
                     target, debt, wp, rp, x));
      raw_write = null;
      raw_read = null;
      raw_corner_seen = 0;
      raw_watch();

      // Keep the write in the queue behind a read group. Under mixed traffic
      // the write count soon reaches the watermark, and the write leaves
      // before the read arrives.
      traffic_reads_only = 1;
      raw_write = masked_write(wp, x);
      while (!raw_write.w_done && !raw_write.done) @(posedge tb.clk);
      repeat (4) @(posedge tb.clk);
      raw_read = read_block(rp, x, 64, 2);

      // Request the switch while the read waits for the write
      waited = 0;
      while (!tb.raw_queued[0] && !raw_read.done && waited < 2000) begin
        @(posedge tb.clk);
        waited++;
      end
      note($sformatf("read %s behind the write after %0d cycles", tb.raw_queued[0] ? "queued" : "not queued",
                     waited));
      run_switch(target);
      traffic_reads_only = 0;
      wait_done(raw_write, 20000);
      wait_done(raw_read, 20000);
      raw_watching = 0;
      @(posedge tb.clk);
      if (raw_corner_seen) reached++;
      note($sformatf("corner %s: %0d cycles of payment, %0d cycles with the read queued behind the write, read returned %s data",
                     raw_corner_seen ? "reached" : "missed", raw_pay_cycles, raw_queued_cycles,
                     (raw_read.rdata.size() > 1 && raw_read.rdata[1] == raw_write.data[1]) ? "the written" : "older"));
    end
    traffic_end();
    drain(40000);
    note($sformatf("write and read queued across a switch reached in %0d of 6 switches", reached));
    check(reached > 0, "write and read queued across a switch was never reached");
  endtask

endclass
