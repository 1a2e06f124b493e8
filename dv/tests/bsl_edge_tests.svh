// Edge-case tests at the ports

class bsl_edge_tests extends bsl_switch_tests;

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
  endfunction

  // Select a test of this class by its base name
  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "edge_w_before_aw":     test_w_before_aw(4'b0100);
      "edge_wlast_ignored":   test_w_before_aw(4'b1011);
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

endclass
