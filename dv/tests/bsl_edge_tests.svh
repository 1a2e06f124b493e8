// Edge-case tests at the ports

class bsl_edge_tests extends bsl_audio_rule_tests;

  localparam int REF_ENABLE = 0;
  localparam int REF_TEMP_ENABLE = 2;
  localparam int REF_ZQ_ENABLE = 3;

  // W beats that the test drives itself on one port, ahead of their AW. The
  // driver is forked, so everything it shares with the tests is a member.
  bsl_axi_txn      early_q[$];
  int              early_port;
  int              early_last_mode;
  bit              early_running;
  bit              early_shown;
  int              early_beat;
  bit              early_last;
  int              early_handshakes;
  bsl_axi_txn      early_done[$];
  longint unsigned early_first_w[$];

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  // Every edge test runs the power-up sequence and refresh accounting
  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    if (!starts_with(base, "edge_")) return;
    power_up_mode = 1;
    refresh_check_mode = 1;
    if (base == "edge_ref_enables") begin
      refresh_cfg.temp_interval = 24'd100;
      refresh_cfg.zq_interval = 28'd300;
      refresh_cfg.escalate_wait = 16'd50;
    end
  endfunction

  // Select a test of this class by its base name
  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "edge_w_before_aw":     test_w_before_aw(4'b0100);
      "edge_wlast_ignored":   test_w_before_aw(4'b1011);
      "edge_ref_enables":     test_ref_enables();
      "edge_phy_error_reset": test_phy_error_reset();
      "edge_qos_weight":      test_qos_weight(cycles > 0 ? cycles : 40);
      "edge_reset_handshake": test_reset_handshake();
      "edge_first_cycle":     test_first_cycle();
      default: super.run_more(base, cycles, found);
    endcase
  endtask

  // W data ahead of the address

  // Drive the W channel of early_port from early_q. The master keeps driving
  // its own W valid low at every edge, so the driver overrides it 1 ps later.
  task early_driver();
    virtual bsl_axi_if vif;
    vif = masters[early_port].vif;
    early_running = 1;
    early_shown = 0;
    early_beat = 0;
    while (early_running) begin
      @(posedge vif.clk);

      // Take the handshake of the cycle that just ended
      if (early_shown && vif.w_valid && vif.w_ready && vif.rst_n) begin
        bsl_axi_txn t;
        t = early_q[0];
        if (early_beat == 0) early_first_w.push_back(vif.cycle);
        early_handshakes++;
        early_beat++;
        early_shown = 0;
        if (early_beat > t.len) begin
          t.w_done = 1;
          t.last_w_cycle = vif.cycle;
          early_done.push_back(t);
          void'(early_q.pop_front());
          early_beat = 0;
        end
      end

      // Offer the next beat with WLAST as the mode says, and hold it until taken
      #1ps;
      if (early_q.size() > 0) begin
        if (!early_shown) begin
          case (early_last_mode)
            0:       early_last = 1'b0;
            1:       early_last = 1'b1;
            2:       early_last = early_beat == early_q[0].len;
            default: early_last = 1'($urandom_range(1, 0));
          endcase
        end
        vif.w.data <= early_q[0].data[early_beat];
        vif.w.strb <= early_q[0].strb[early_beat];
        vif.w.last <= early_last;
        vif.w_valid <= 1'b1;
        early_shown = 1;
      end else begin
        vif.w_valid <= 1'b0;
      end
    end
  endtask

  // A write burst whose W beats the test offers and whose AW the master offers later
  function bsl_axi_txn early_burst(int port, logic [AXI_ADDR_W-1:0] addr, int len, int size, bit random_strobes);
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    bsl_axi_txn t;
    t = new(1, port, AXI_ID_W'($urandom_range(3, 0)), addr, len, size, BURST_INCR);
    fill(len + 1, data, strb);
    for (int i = 0; i <= len; i++) begin
      strb[i] = t.lanes(i);
      if (random_strobes) strb[i] &= AXI_STRB_W'({$urandom(), $urandom()});
    end
    t.data = data;
    t.strb = strb;
    return t;
  endfunction

  function void early_address(bsl_axi_txn t);
    masters[t.port].aw_q.push_back(t);
    masters[t.port].w_all.push_back(t);
  endfunction

  // Check the W handshakes against the AW handshakes of the bursts done so far
  function void check_early_order(string what);
    foreach (early_done[i]) begin
      check(early_done[i].accepted, $sformatf("%s: W beats of %s taken with no AW accepted", what,
                                               early_done[i].describe()));
      check(early_first_w[i] > early_done[i].accept_cycle, $sformatf(
            "%s: first W beat of %s taken in cycle %0d, AW accepted in cycle %0d", what,
            early_done[i].describe(), early_first_w[i], early_done[i].accept_cycle));
    end
  endfunction

  // W beats offered before their AW, on the real-time port and a best-effort
  // port, with WLAST set in each mode whose bit is set: never, on every beat,
  // on the last beat only, or at random
  task test_w_before_aw(logic [3:0] modes);
    string mode_names[4] = '{"never set", "set on every beat", "set on the last beat", "random"};
    int ports[$];
    int lengths[$] = '{0, 1, 3, 7, 15, 63};
    ports = '{0, num_ports - 1};
    foreach (ports[k]) begin
      bsl_axi_txn written[$];
      int port;
      port = ports[k];
      early_port = port;
      early_q.delete();
      early_done.delete();
      early_first_w.delete();
      early_handshakes = 0;
      fork
        early_driver();
      join_none

      for (int mode = 0; mode < 4; mode++) begin
        if (!modes[mode]) continue;
        early_last_mode = mode;

        // Offer each burst's data alone and hold back its AW
        note($sformatf("port %0d: W before AW one burst at a time, WLAST %s", port, mode_names[mode]));
        foreach (lengths[i]) begin
          bsl_axi_txn t;
          int taken;
          t = early_burst(port, dram_addr(i % num_channels, 0, 2 + mode, 400 + 8 * k + mode, 16 * i),
                          lengths[i], 4, mode == 3);
          taken = early_handshakes;
          early_q.push_back(t);
          repeat (24) @(posedge tb.clk);
          check(early_handshakes == taken, $sformatf("port %0d: %0d W beats taken with no AW offered", port,
                                                     early_handshakes - taken));
          early_address(t);
          written.push_back(t);
          wait_done(t, 20000);
          check(t.bresp == RESP_OKAY, $sformatf("%s answered %s", t.describe(), t.bresp.name()));
        end

        // Offer a run of bursts back to back with the AWs trailing at random gaps
        note($sformatf("port %0d: eight bursts back to back, AWs trailing, WLAST %s", port, mode_names[mode]));
        masters[port].aw_gap_max = 12;
        for (int i = 0; i < 8; i++) begin
          bsl_axi_txn t;
          t = early_burst(port, dram_addr(i % num_channels, 0, 6, 420 + 8 * k + mode, 128 * i + 16 * (i % 3)),
                          $urandom_range(7, 0), $urandom_range(4, 2), mode != 2);
          early_q.push_back(t);
          written.push_back(t);
        end
        repeat (16) @(posedge tb.clk);
        for (int i = written.size() - 8; i < written.size(); i++) early_address(written[i]);
        for (int i = written.size() - 8; i < written.size(); i++) wait_done(written[i], 20000);
        masters[port].aw_gap_max = 0;
        check_early_order($sformatf("port %0d, WLAST %s", port, mode_names[mode]));
      end

      // Let a stray B show, then read every burst back through the reference model
      repeat (200) @(posedge tb.clk);
      check(masters[port].b_pend.size() == 0, "writes still waiting for B");
      early_running = 0;
      repeat (2) @(posedge tb.clk);
      note($sformatf("port %0d: %0d bursts written with %0d W beats, one B each, reading back", port,
                     written.size(), early_handshakes));
      foreach (written[i]) begin
        bsl_axi_txn r;
        r = masters[port].read(written[i].addr, written[i].len, written[i].size, BURST_INCR, written[i].id);
        if (i == written.size() - 1) wait_done(r, 20000);
      end
      drain(40000);
    end
    require_clean("after the early W bursts");
  endtask

  // Refresh, polling and calibration enables

  function logic [APB_DATA_W-1:0] ref_ctrl_value(bit enable, bit temp_enable, bit zq_enable);
    return {refresh_cfg.refi_unit, 12'h0, zq_enable, temp_enable, refresh_cfg.per_bank, enable};
  endfunction

  function int count_mrr();
    int total;
    total = 0;
    for (int c = 0; c < num_channels; c++)
      for (int r = 0; r < num_ranks; r++) total += seen_mrr[c][r].size();
    return total;
  endfunction

  function int count_zq();
    int total;
    total = 0;
    for (int c = 0; c < num_channels; c++)
      for (int r = 0; r < num_ranks; r++) total += seen_zq[c][r].size();
    return total;
  endfunction

  function int count_refresh();
    return seen(CMD_REFPB) + seen(CMD_REFAB);
  endfunction

  // First ZQSTART seen at or after a cycle, 0 if none
  function longint unsigned first_zq_after(longint unsigned from);
    longint unsigned first;
    first = 0;
    for (int c = 0; c < num_channels; c++)
      for (int r = 0; r < num_ranks; r++)
        for (int i = 0; i < seen_zq[c][r].size(); i++)
          if (seen_zq[c][r][i] >= from && (first == 0 || seen_zq[c][r][i] < first)) first = seen_zq[c][r][i];
    return first;
  endfunction

  // Wait until a command count moves past a value, or give up after a bound
  task wait_count_above(int kind_select, int value, int limit_cycles, output bit moved);
    int waited;
    int now_count;
    waited = 0;
    do begin
      @(posedge tb.clk);
      waited++;
      case (kind_select)
        0:       now_count = count_refresh();
        1:       now_count = count_mrr();
        default: now_count = count_zq();
      endcase
    end while (now_count <= value && waited < limit_cycles);
    moved = now_count > value;
  endtask

  // Each enable of REF_CTRL cleared in traffic and set again
  task test_ref_enables();
    real tick_cycles;
    int count_before;
    int latches;
    longint unsigned cleared_at;
    longint unsigned set_at;
    longint unsigned first;
    longint unsigned earliest;
    longint unsigned latest;
    bit moved;
    logic [APB_DATA_W-1:0] value;
    tick_cycles = REF_TICK_NS / 3.125;
    watch_commands();
    traffic_start(4);
    wait_ns(30000.0);
    note($sformatf("%0d refreshes, %0d MR4 polls and %0d ZQ calibrations so far", count_refresh(), count_mrr(),
                   count_zq()));
    check(count_refresh() > 0 && count_mrr() > 0 && count_zq() > 0, "refresh, polls or calibrations missing");

    // Refresh enable cleared: debt gone, nothing issued
    reg_write(REG_REF_CTRL, ref_ctrl_value(0, 1, 1));
    device_refresh_start(0);
    repeat (4) @(posedge tb.clk);
    count_before = count_refresh();
    note("REF_CTRL.ENABLE cleared");
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        int debt;
        read_debt(c, r, debt);
        check(debt == 0, $sformatf("channel %0d rank %0d: debt %0d after ENABLE was cleared", c, r, debt));
      end
    end
    wait_ns(25000.0);
    check(count_refresh() == count_before, $sformatf("%0d refreshes issued with ENABLE clear", count_refresh() - count_before));
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        int debt;
        read_debt(c, r, debt);
        check(debt == 0, $sformatf("channel %0d rank %0d: debt %0d while ENABLE is clear", c, r, debt));
      end
    end

    // Refresh enable set again, counted from zero
    reg_write(REG_REF_CTRL, ref_ctrl_value(1, 1, 1));
    device_refresh_start(1);
    note("REF_CTRL.ENABLE set again");
    wait_count_above(0, count_before, 20000, moved);
    check(moved, "no refresh after ENABLE was set again");
    wait_ns(20000.0);
    require_clean("after the refresh enable was cleared and set");

    // Polling cleared as an MR4 read goes out, so that its readout may be ignored
    count_before = count_mrr();
    wait_count_above(1, count_before, 20000, moved);
    check(moved, "no MR4 poll to clear polling behind");
    reg_write(REG_REF_CTRL, ref_ctrl_value(1, 0, 1));
    repeat (4) @(posedge tb.clk);
    count_before = count_mrr();
    note("REF_CTRL.TEMP_ENABLE cleared behind an MR4 read");
    wait_ns(4.0 * REF_TICK_NS * real'(refresh_cfg.temp_interval));
    check(count_mrr() == count_before, $sformatf("%0d MR4 polls with TEMP_ENABLE clear", count_mrr() - count_before));
    reg_write(REG_REF_CTRL, ref_ctrl_value(1, 1, 1));
    note("REF_CTRL.TEMP_ENABLE set again");
    wait_count_above(1, count_before,
                     int'(tick_cycles * real'(refresh_cfg.temp_interval + refresh_cfg.escalate_wait)) + 400, moved);
    check(moved, "polling did not resume after TEMP_ENABLE was set again");
    require_clean("after polling was cleared and set");

    // Calibration cleared between a ZQSTART and its ZQLATCH
    count_before = count_zq();
    wait_count_above(2, count_before, int'(tick_cycles * real'(refresh_cfg.zq_interval + refresh_cfg.escalate_wait)) + 400,
                     moved);
    check(moved, "no ZQSTART to clear calibration behind");
    latches = seen(CMD_ZQLATCH);
    reg_write(REG_REF_CTRL, ref_ctrl_value(1, 1, 0));
    cleared_at = tb.cycle;
    note($sformatf("REF_CTRL.ZQ_ENABLE cleared %0d cycles after a ZQSTART", cleared_at - seen_zq_last()));
    repeat (4) @(posedge tb.clk);
    latches = seen(CMD_ZQLATCH) - latches;
    check(latches == 0, $sformatf("%0d ZQLATCH decided before the ZQ_ENABLE write", latches));
    latches = seen(CMD_ZQLATCH);
    count_before = count_zq();
    wait_ns(2.0 * REF_TICK_NS * real'(refresh_cfg.zq_interval));
    check(seen(CMD_ZQLATCH) == latches, $sformatf("%0d ZQLATCH after ZQ_ENABLE was cleared",
                                                       seen(CMD_ZQLATCH) - latches));
    check(count_zq() == count_before, $sformatf("%0d ZQSTART with ZQ_ENABLE clear", count_zq() - count_before));

    // Calibration set again, its interval counted from the write
    reg_write(REG_REF_CTRL, ref_ctrl_value(1, 1, 1));
    set_at = tb.cycle;
    note("REF_CTRL.ZQ_ENABLE set again");
    wait_count_above(2, count_before, int'(tick_cycles * real'(refresh_cfg.zq_interval + refresh_cfg.escalate_wait)) + 400,
                     moved);
    check(moved, "calibration did not resume after ZQ_ENABLE was set again");
    first = first_zq_after(set_at);
    earliest = set_at + longint'(tick_cycles * real'(refresh_cfg.zq_interval - 2));
    latest = set_at + longint'(tick_cycles * real'(refresh_cfg.zq_interval + refresh_cfg.escalate_wait)) + 400;
    note($sformatf("first ZQSTART %0d cycles after ZQ_ENABLE was set, interval %0d cycles", first - set_at,
                   longint'(tick_cycles * real'(refresh_cfg.zq_interval))));
    check(first >= earliest && first <= latest, $sformatf(
          "first ZQSTART %0d cycles after ZQ_ENABLE was set, expected %0d to %0d", first - set_at,
          earliest - set_at, latest - set_at));

    // Let a full calibration and more refresh run, then stop
    wait_ns(2.0 * REF_TICK_NS * real'(refresh_cfg.zq_interval));
    traffic_stop();
    report_refresh("end");
    reg_read(REG_REF_CTRL, value);
    check(value[3:0] == {1'b1, 1'b1, refresh_cfg.per_bank, 1'b1}, $sformatf("REF_CTRL reads 0x%08h", value));
    require_clean("after calibration was cleared and set");
  endtask

  function longint unsigned seen_zq_last();
    longint unsigned last;
    last = 0;
    for (int c = 0; c < num_channels; c++)
      for (int r = 0; r < num_ranks; r++)
        if (seen_zq[c][r].size() > 0 && seen_zq[c][r][$] > last) last = seen_zq[c][r][$];
    return last;
  endfunction

  // PHY error through a reset

  // A read accepted in the first cycle after a reset, reads in the cycle after
  // it on two ports and a later write, all answered SLVERR within the
  // failed-state bound
  task fatal_after_reset(longint unsigned released);
    bsl_axi_txn first_read;
    bsl_axi_txn next_read;
    bsl_axi_txn audio_read;
    bsl_axi_txn w;
    logic [APB_DATA_W-1:0] value;
    logic [7:0] info;
    logic [1:0] port;
    int errors_before;
    int shown_before;
    int beats;
    longint unsigned t;
    errors_before = model.errors;
    shown_before = model.max_errors_shown;
    model.max_errors_shown = 0;
    first_read = read_block(be_port(0), dram_addr(0, 0, 5, 500, 0), 64, 1);
    next_read = read_block(be_port(0), dram_addr(0, 0, 5, 501, 0), 64, 1);
    masters[0].ar_gap = 1;
    audio_read = read_block(0, dram_addr(0, 0, 5, 503, 0), 64, 2);
    masters[0].aw_gap = 3;
    w = write_block(0, dram_addr(0, 0, 5, 502, 0), 64, 2);
    beats = 4 * 4;
    t = released + 2;
    wait_done(audio_read, 2 * beats + 400);
    wait_done(first_read, 2 * beats + 400);
    wait_done(next_read, 2 * beats + 400);
    wait_done(w, 2 * beats + 400);
    check(first_read.accept_cycle == t, $sformatf("AR of the first cycle accepted in cycle %0d, expected %0d",
                                                  first_read.accept_cycle, t));
    check(next_read.accept_cycle > t, "second AR accepted in the first cycle");
    foreach (next_read.rresp[i])
      check(next_read.rresp[i] == RESP_SLVERR, $sformatf("read after the first cycle: beat %0d answered %s", i,
                                                         next_read.rresp[i].name()));
    foreach (first_read.rresp[i])
      check(first_read.rresp[i] == RESP_SLVERR, $sformatf("read of the first cycle: beat %0d answered %s", i,
                                                          first_read.rresp[i].name()));
    check(audio_read.accept_cycle == t + 1, $sformatf("port 0 AR held back one cycle accepted in cycle %0d, expected %0d",
                                                      audio_read.accept_cycle, t + 1));
    foreach (audio_read.rresp[i])
      check(audio_read.rresp[i] == RESP_SLVERR, $sformatf("port 0 read of cycle t + 1: beat %0d answered %s", i,
                                                          audio_read.rresp[i].name()));
    check(w.accept_cycle > t, "AW held back three cycles accepted in the first cycle");
    check(w.bresp == RESP_SLVERR, $sformatf("write after the first cycle answered %s", w.bresp.name()));
    check(next_read.done_cycle <= t + 2 + 2 * 8 + 200, $sformatf("port %0d: last response %0d cycles after t + 2",
                                                                  be_port(0), next_read.done_cycle - t - 2));
    check(w.done_cycle <= t + 2 + 2 * 8 + 200 && audio_read.done_cycle <= t + 2 + 2 * 8 + 200,
          $sformatf("port 0: last response %0d cycles after t + 2",
                    (w.done_cycle > audio_read.done_cycle ? w.done_cycle : audio_read.done_cycle) - t - 2));
    note($sformatf("reads accepted in cycles %0d, %0d and %0d, write in %0d, all SLVERR by cycle %0d, t = %0d",
                   first_read.accept_cycle, next_read.accept_cycle, audio_read.accept_cycle, w.accept_cycle,
                   next_read.done_cycle > w.done_cycle ? next_read.done_cycle : w.done_cycle, t));
    model.errors = errors_before;
    model.max_errors_shown = shown_before;

    // The first refused handshake is the one of cycle t + 1, so the failed
    // state started in cycle t and the read of cycle t raised no event
    read_irq_status(value);
    check(value[IRQ_SLVERR], $sformatf("no SLVERR event after the reset, IRQ_STATUS 0x%08h", value));
    read_error_info(1, info, port);
    reg_read(REG_ERR_BASE + APB_ADDR_W'(8), value);
    note($sformatf("first SLVERR event captured on port %0d at 0x%08h", port, value));
    check(port == 2'd0 && value == audio_read.addr[31:0], $sformatf(
          "first SLVERR event captured on port %0d at 0x%08h, expected port 0 at 0x%08h", port, value,
          audio_read.addr[31:0]));
  endtask

  // PHY error held high through a controller reset, then dropped and reset again
  task test_phy_error_reset();
    logic [APB_DATA_W-1:0] status;
    longint unsigned released;
    bit seen_bit;
    traffic_start(4);
    wait_ns(5000.0);
    traffic_on = 0;
    drain(50000);

    // Raise the error and keep it high
    phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0, 1);
    wait_irq_bit(IRQ_PHY, 2000.0, seen_bit, status);
    check(seen_bit, $sformatf("no PHY error before the reset, IRQ_STATUS 0x%08h", status));
    note("PHY error raised, held high through a controller reset");
    controller_reset(16, 0);
    released = tb.cycle;
    fatal_after_reset(released);
    read_irq_status(status);
    check(status[IRQ_PHY], $sformatf("IRQ_STATUS.PHY not set after the reset, IRQ_STATUS 0x%08h", status));
    reg_read(REG_INIT_STATUS, status);
    note($sformatf("after the reset: INIT_STATUS 0x%08h", status));

    // Drop the error, reset again and run clean traffic
    phy_setup('1);
    repeat (8) @(posedge tb.clk);
    note("PHY error dropped, second controller reset");
    controller_reset(16, 0);
    power_up();
    read_irq_status(status);
    check(!status[IRQ_PHY], $sformatf("IRQ_STATUS.PHY set after the error was dropped, 0x%08h", status));
    clean_traffic(1);
  endtask

  // A write and read-back on every port at fresh rows, then random traffic
  task clean_traffic(int tag);
    for (int p = 0; p < num_ports; p++) begin
      bsl_axi_txn w;
      bsl_axi_txn r;
      logic [AXI_ADDR_W-1:0] a;
      a = dram_addr(p % num_channels, 0, 4, 800 + 8 * tag + p, 64 * p);
      w = write_block(p, a, 64, 1);
      wait_done(w, 20000);
      check(w.bresp == RESP_OKAY, $sformatf("port %0d: write answered %s", p, w.bresp.name()));
      r = read_block(p, a, 64, 1);
      wait_done(r, 20000);
      compare(w, r);
    end
    traffic_start(2);
    wait_ns(10000.0);
    traffic_stop();
    note("clean traffic done");
    require_clean("clean traffic");
  endtask

  // QoS weights

  // Random weights written every few cycles under saturating traffic
  task test_qos_weight(int changes);
    logic [APB_DATA_W-1:0] qos;
    int done_before[MAX_PORTS];
    int progress[MAX_PORTS];
    reg_read(REG_QOS, qos);
    note($sformatf("QOS reads 0x%08h, saturating traffic and %0d weight changes", qos, changes));
    traffic_start(0);
    wait_ns(3000.0);
    for (int n = 0; n < changes; n++) begin
      logic [APB_DATA_W-1:0] value;
      value = qos;
      for (int p = 1; p < MAX_PORTS; p++) value[4 * p +: 4] = 4'($urandom_range(15, 0));
      repeat ($urandom_range(60, 1)) @(posedge tb.clk);
      reg_write(REG_QOS, value);
    end

    // Hold two opposite settings long enough to see every port served
    for (int round = 0; round < 2; round++) begin
      logic [APB_DATA_W-1:0] value;
      value = qos;
      for (int p = 1; p < MAX_PORTS; p++) value[4 * p +: 4] = ((p == 1) ^ round[0]) ? 4'd15 : 4'd1;
      reg_write(REG_QOS, value);
      for (int p = 1; p < num_ports; p++) done_before[p] = masters[p].reads_done + masters[p].writes_done;
      wait_ns(15000.0);
      for (int p = 1; p < num_ports; p++) begin
        progress[p] = masters[p].reads_done + masters[p].writes_done - done_before[p];
        note($sformatf("weights 0x%04h: port %0d completed %0d bursts in 15 us", value[15:0], p, progress[p]));
        check(progress[p] > 0, $sformatf("port %0d completed no burst under weights 0x%04h", p, value[15:0]));
      end
    end
    traffic_stop();
    reg_write(REG_QOS, qos);
    require_clean("after the weight changes");
  endtask

  // Resets in the middle of handshakes

  // Start a switch without waiting for it
  task switch_start(int target);
    tb.dev_timing_next <= live_set[target];
    tb.dev_timing_at_switch <= 1'b1;
    reg_write(REG_SWITCH_CTRL, (32'h1 << SWITCH_START) | APB_DATA_W'(target));
    note($sformatf("switch to point %0d started", target));
  endtask

  // After the reset the timing sets are back at their reset values, and the
  // boot handshake brings every model to point 0
  task reset_and_boot(int cycles);
    tb.dev_timing_next <= TIMING_DEFAULT;
    controller_reset(cycles, 0);
    switch_defaults();
    timing = TIMING_DEFAULT;
    power_up();
    tb.dev_timing_at_switch <= 1'b0;
    load_device_timing(TIMING_DEFAULT);
  endtask

  // Wait for the controller clock to run at 320 MHz again
  task check_clock_320(string what);
    real edge_ns;
    real period_ns;
    @(posedge tb.clk);
    edge_ns = $realtime / 1ns;
    @(posedge tb.clk);
    period_ns = $realtime / 1ns - edge_ns;
    check(period_ns > 3.0 && period_ns < 3.3, $sformatf("%s: clock period %0.3f ns, expected 3.125", what, period_ns));
  endtask

  task test_reset_handshake();
    int waited;
    switch_setup(0);
    set_point(1, 1'b1, 2);

    // Reset while the clock generator holds the request
    traffic_start(4);
    wait_ns(3000.0);
    traffic_on = 0;
    switch_start(3);

    // Assert the reset as the generator takes the request, so that the
    // stretched edge already samples it and the request falls before the acknowledge
    waited = 0;
    while (!tb.clkgen_busy && waited < 20000) begin
      @(posedge tb.clk or posedge tb.clkgen_busy);
      waited++;
    end
    check(tb.clkgen_busy && !tb.clkgen_stretching, "the clock generator never took the switch request");
    note("controller reset during the clock-generator handshake");
    reset_and_boot(16);
    check_clock_320("after the reset in the clock handshake");
    clean_traffic(2);

    // Reset while the PHY relocks for a switch
    switch_setup(1);
    set_point(1, 1'b1, 2);
    traffic_start(4);
    wait_ns(3000.0);
    traffic_on = 0;
    switch_start(1);
    waited = 0;
    while (tb.phy_init_complete[0] !== 1'b0 && waited < 40000) begin
      @(posedge tb.clk);
      waited++;
    end
    check(tb.phy_init_complete[0] === 1'b0, "the PHY never started to relock");
    wait_ns(500.0);
    check(tb.phy_init_complete[0] === 1'b0, "the PHY relock ended before the reset");
    note("controller reset during the PHY frequency handshake");
    reset_and_boot(16);
    check_clock_320("after the reset in the PHY handshake");
    clean_traffic(3);

    // A full switch out and back after both resets
    switch_setup(0);
    run_switch(2);
    run_switch(0);
    clean_traffic(4);
  endtask

  // Accesses in the first cycle after a reset

  // AR and AW on every port and one APB access, all in the first cycle
  task test_first_cycle();
    for (int round = 0; round < 2; round++) begin
      bsl_axi_txn reads[$];
      bsl_axi_txn writes[$];
      logic [APB_DATA_W-1:0] rdata;
      longint unsigned released;
      bit ready;
      bit slverr;
      traffic_start(2);
      wait_ns(5000.0);
      traffic_on = 0;
      apb_lock.get(1);
      controller_reset(20, 0);
      released = tb.cycle;

      // Offer everything now, so it is valid in the first cycle after the reset
      for (int p = 0; p < num_ports; p++) begin
        reads.push_back(read_block(p, dram_addr(p % num_channels, 0, 1, 900 + 8 * round + p, 0), 64, 3));
        writes.push_back(write_block(p, dram_addr(p % num_channels, 0, 1, 920 + 8 * round + p, 0), 64, 3));
      end
      apb_vif.psel <= 1'b1;
      apb_vif.penable <= 1'b0;
      apb_vif.pwrite <= round == 0;
      apb_vif.paddr <= (round == 0) ? REG_IRQ_ENABLE : REG_ID;
      apb_vif.pwdata <= 32'h0000_0155;
      apb_vif.pstrb <= (round == 0) ? 4'hf : 4'h0;
      @(posedge tb.clk);
      apb_vif.penable <= 1'b1;
      @(posedge tb.clk);
      ready = apb_vif.pready;
      rdata = apb_vif.prdata;
      slverr = apb_vif.pslverr;
      apb_vif.psel <= 1'b0;
      apb_vif.penable <= 1'b0;
      apb_lock.put(1);
      check(ready === 1'b1, $sformatf("round %0d: APB access in the first cycle not completed in it", round));
      check(slverr === 1'b0, $sformatf("round %0d: APB access in the first cycle answered PSLVERR", round));
      if (round == 0) begin
        reg_read(REG_IRQ_ENABLE, rdata);
        check(rdata == 32'h0000_0155, $sformatf("IRQ_ENABLE written in the first cycle reads 0x%08h", rdata));
      end else begin
        check(rdata == ID_VALUE, $sformatf("ID read in the first cycle returned 0x%08h", rdata));
      end
      note($sformatf("round %0d: APB %s in the first cycle completed", round, round == 0 ? "write" : "read"));

      // Ports hold the bursts until initialization completes
      power_up();
      foreach (reads[p]) begin
        wait_done(reads[p], 40000);
        wait_done(writes[p], 40000);
        check(reads[p].accept_cycle == released + 2, $sformatf(
              "port %0d: AR of the first cycle accepted %0d cycles late", p, reads[p].accept_cycle - released - 2));
        check(writes[p].accept_cycle == released + 2, $sformatf(
              "port %0d: AW of the first cycle accepted %0d cycles late", p, writes[p].accept_cycle - released - 2));
        check(writes[p].bresp == RESP_OKAY, $sformatf("port %0d: write answered %s", p, writes[p].bresp.name()));
      end
      foreach (writes[p]) begin
        bsl_axi_txn r;
        r = read_block(p, writes[p].addr, 64, 3);
        wait_done(r, 20000);
        compare(writes[p], r);
      end
      note($sformatf("round %0d: %0d AR and %0d AW of the first cycle accepted in it and served", round,
                     reads.size(), writes.size()));
    end
    clean_traffic(5);
  endtask

endclass
