// Switch payments near the postponement limit

class bsl_limit_tests extends bsl_escalate_tests;

  // Light traffic on every port: bursts kept open per port, beats, banks
  // and rows, and the share of cycles with RREADY high
  localparam int LIGHT_OPEN = 2;
  localparam int LIGHT_BEATS = 3;
  localparam int LIGHT_BANKS = 8;
  localparam int LIGHT_ROWS = 3;
  localparam int LIGHT_ROW_BASE = 400;
  localparam int LIGHT_READY_PERCENT = 90;

  // Switch pairs out of 40 MHz and back
  localparam int LIMIT_PAIRS = 3;

  // A switch whose payment step is not shorter than eight units has no
  // bound in the specification, so it is given this long and fails past it
  localparam real UNBOUNDED_SWITCH_NS = 20000000.0;

  // Progress lines printed during one switch
  localparam int PROGRESS_LINES = 20;

  // Light traffic state, shared with its forked process
  bit              light_on;
  bit              light_running;
  int              light_bursts;

  // Switch progress printer
  bit              progress_on;
  bit              progress_running;

  // Switch times of the test
  string           limit_labels[$];
  real             limit_took_ns[$];
  real             limit_bound_ns[$];
  int              limit_over;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    if (!starts_with(base, "limit_")) return;
    power_up_mode = 1;
    refresh_check_mode = 1;
    refresh_grace_ns = crossing_grace(3);
    case (base)
      "limit_edge":  refresh_cfg.refi_unit = EDGE_REFI_UNIT;
      "limit_pulse": refresh_cfg.refi_unit = STEP_REFI_UNIT;
      default: ;
    endcase
  endfunction

  virtual task run_more(string base, int cycles, output bit found);
    int pairs;
    pairs = (cycles > 0) ? cycles : LIMIT_PAIRS;
    found = 1;
    case (base)
      "limit_largest": test_limit_largest(pairs);
      "limit_edge":    test_limit_edge(pairs);
      "limit_pulse":   test_limit_pulse(pairs);
      default: begin
        super.run_more(base, cycles, found);
        return;
      end
    endcase
  endtask

  // Timing sets

  // Every field at its largest encodable value, with a legal pair of PHY
  // latencies
  function timing_t largest_set();
    timing_t t;
    t = '1;
    t.wrdata = 6'd30;
    t.rddata = 7'd60;
    return t;
  endfunction

  // The reset set with rfcab at its largest
  function timing_t rfcab_largest_set();
    timing_t t;
    t = TIMING_DEFAULT;
    t.rfcab = '1;
    return t;
  endfunction

  // Light traffic

  // Random bursts of 1 to 3 beats from every port, at most two open per
  // port, over eight banks and three rows of every rank
  task light_start();
    light_on = 1;
    foreach (masters[p]) begin
      masters[p].max_reads = LIGHT_OPEN;
      masters[p].max_writes = LIGHT_OPEN;
      masters[p].r_ready_pct = LIGHT_READY_PERCENT;
    end
    fork
      begin
        light_running = 1;
        while (light_on) begin
          foreach (masters[p])
            if (masters[p].reads_outstanding() + masters[p].writes_outstanding() < LIGHT_OPEN) light_burst(p);
          @(posedge tb.clk);
        end
        light_running = 0;
      end
    join_none
    note($sformatf("light traffic on %0d ports, %0d bursts open each, RREADY high in %0d%% of cycles",
                   num_ports, LIGHT_OPEN, LIGHT_READY_PERCENT));
  endtask

  // INCR or FIXED of 1 to 3 beats, or WRAP of 2, of any size and alignment
  function void light_burst(int port);
    int size;
    int beats;
    bit write;
    axi_burst_e burst;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    bsl_axi_txn t;
    size = $urandom_range(4, 0);
    case ($urandom_range(2, 0))
      0: begin
        burst = BURST_INCR;
        beats = $urandom_range(LIGHT_BEATS, 1);
      end
      1: begin
        burst = BURST_FIXED;
        beats = $urandom_range(LIGHT_BEATS, 1);
      end
      default: begin
        burst = BURST_WRAP;
        beats = 2;
      end
    endcase
    addr = dram_addr($urandom_range(num_channels - 1, 0), $urandom_range(num_ranks - 1, 0),
                     $urandom_range(LIGHT_BANKS - 1, 0), LIGHT_ROW_BASE + $urandom_range(LIGHT_ROWS - 1, 0),
                     $urandom_range(1023, 0));
    if (burst == BURST_WRAP) addr = (addr >> size) << size;
    write = $urandom_range(1, 0);
    id = AXI_ID_W'($urandom_range(3, 0));
    light_bursts++;
    if (!write) begin
      void'(masters[port].read(addr, beats - 1, size, burst, id));
      return;
    end
    t = new(1, port, id, addr, beats - 1, size, burst);
    fill(beats, data, strb, 1);
    for (int i = 0; i < beats; i++) strb[i] = t.lanes(i);
    void'(masters[port].write(addr, beats - 1, size, burst, id, data, strb));
  endfunction

  task light_stop();
    light_on = 0;
    while (light_running) @(posedge tb.clk);
    foreach (masters[p]) masters[p].r_ready_pct = 100;
  endtask

  // Switch with its bound

  // Time a switch may take from the point in force. Where a payment step
  // is shorter than eight units, this is the two stages of the escalation,
  // the escalated steps and the allowance that the stream tests give the
  // held audio, the drain and the rest of the switch. Otherwise the
  // specification gives no bound.
  function real switch_bound_ns();
    if (escalated_steps_ns() < 0.0) return UNBOUNDED_SWITCH_NS;
    return REF_TICK_NS * real'(int'(refresh_cfg.escalate_wait) + AUDIO_WAIT_TICKS) +
           escalated_steps_ns() + STREAM_SWITCH_NS;
  endfunction

  // Print the step, the device models' debts and the REFABs of channel 0
  // a few times while a switch runs. Only testbench probes are read, because
  // the switch poll holds the register port.
  task progress_start(real bound_ns);
    progress_on = 1;
    fork
      begin
        real started;
        real next_ns;
        int refab_count[MAX_RANKS];
        progress_running = 1;
        started = tb.now_ns;
        next_ns = started + bound_ns / real'(PROGRESS_LINES);
        refab_count = refab_seen;
        while (progress_on) begin
          @(posedge tb.clk);
          if (progress_on && tb.now_ns >= next_ns) begin
            string text;
            text = "";
            for (int c = 0; c < num_channels; c++)
              for (int r = 0; r < num_ranks; r++)
                text = {text, $sformatf(" channel %0d rank %0d at %0d", c, r, tb.dev_refresh_debt[c][r])};
            for (int r = 0; r < num_ranks; r++)
              text = {text, $sformatf(", %0d REFAB of rank %0d", refab_seen[r] - refab_count[r], r)};
            note($sformatf("switch %s: STEP %0d after %0.1f us, device debt%s", switch_label, tb.switch_step,
                           (tb.now_ns - started) / 1000.0, text));
            refab_count = refab_seen;
            next_ns += bound_ns / real'(PROGRESS_LINES);
          end
        end
        progress_running = 0;
      end
    join_none
  endtask

  task progress_stop();
    progress_on = 0;
    while (progress_running) @(posedge tb.clk);
  endtask

  // Run one switch against its bound and keep its time. A switch that has
  // not ended by then stops the traffic and is given more time without it,
  // to show whether the traffic alone held it.
  task limit_switch(int target, output bit ended);
    int from;
    real bound_ns;
    real started;
    real took;
    from = point_now;
    bound_ns = switch_bound_ns();
    note($sformatf("switch %0d->%0d: payment step %0.1f ns against a unit of %0.1f ns, bound %0.1f us%s",
                   point_now, target, step_ns(), unit_ns(), bound_ns / 1000.0,
                   (bound_ns == UNBOUNDED_SWITCH_NS) ? " (none in the specification)" : ""));
    started = tb.now_ns;
    progress_start(bound_ns);
    run_switch(target, 0, bound_ns);
    progress_stop();
    took = tb.now_ns - started;
    ended = step_last == 0;
    limit_labels.push_back(switch_label);
    limit_took_ns.push_back(took);
    limit_bound_ns.push_back(bound_ns);
    if (took > switch_longest_ns) switch_longest_ns = took;
    note($sformatf("switch %s %s after %0.3f us, bound %0.1f us, payment steps %0.3f us%s, %0d returns to the payment",
                   switch_label, ended ? "ended" : "still running", took / 1000.0, bound_ns / 1000.0,
                   switch_pay_ns / 1000.0, switch_escalated ? " escalated" : "", switch_returns));
    if (ended) return;

    // Give the switch more time without traffic. The run above has moved
    // the point on, but the escalation bound still needs the point left.
    point_now = from;
    limit_over++;
    switch_stuck = 1;
    guard.enabled = 0;
    note_stream_debt("with the switch still running");
    stream_stop();
    light_stop();
    started = tb.now_ns;
    wait_switch_end(target, STOPPED_SWITCH_NS, ended);
    note($sformatf("switch %s %s %0.3f us after the traffic stopped", switch_label,
                   ended ? "ended" : "still running", (tb.now_ns - started) / 1000.0));
    if (!ended) $fatal(1, "%s: switch still running %0.1f us after the traffic stopped", test_name,
                       STOPPED_SWITCH_NS / 1000.0);
    point_now = target;
    timing = live_set[target];
    ended = 0;
  endtask

  // Switches from 40 MHz to the given points and back, each after the
  // traffic has run a while
  task limit_pairs(int targets[$]);
    foreach (targets[k]) begin
      bit ended;
      wait_ns(STREAM_SETTLE_NS);
      note_stream_debt("at the request");
      limit_switch(targets[k], ended);
      if (!ended) return;
      wait_ns(STREAM_SETTLE_NS);
      limit_switch(3, ended);
      if (!ended) return;
    end
  endtask

  // Random self-refresh choice and MRW tables of up to eight entries with
  // waits of up to 6 cycles at every point
  task limit_points();
    for (int p = 0; p < NUM_POINTS; p++) begin
      set_point(p, $urandom_range(1, 0), $urandom_range(8, 0), 6);
      note($sformatf("point %0d: %s, %0d MRW entries", p, point_sr[p] ? "self-refresh" : "precharged idle",
                     point_mrw[p]));
    end
  endtask

  // Print every switch time and end at 320 MHz with every burst complete
  task limit_finish();
    stream_stop();
    light_stop();
    drain(400000);
    if (point_now != 0) begin
      bit ended;
      limit_switch(0, ended);
    end
    note($sformatf("%0d stream bursts, %0d light bursts", stream_bursts, light_bursts));
    foreach (limit_labels[i])
      note($sformatf("switch %0d (%s): %0.3f us, bound %0.1f us", i + 1, limit_labels[i], limit_took_ns[i] / 1000.0,
                     limit_bound_ns[i] / 1000.0));
    report_escalation();
    measure("switches past their bound", real'(limit_over), "switches", "<=", 0.0);
    note($sformatf("longest switch %0.3f us", switch_longest_ns / 1000.0));
  endtask

  // Tests

  // Every field of point 3 at its largest, light traffic on every port and
  // switches from 40 MHz to 320 MHz and back
  task test_limit_largest(int pairs);
    int targets[$];
    bit ended;
    init_if_needed();
    watch_escalation();
    watch_refab();
    commit_set(3, largest_set());
    // The limit lead of the large build with this set is above 16 units,
    // which the audio guard caps, as in the stream tests
    if (num_ranks > 1) guard.enabled = 0;
    limit_points();
    limit_switch(3, ended);
    note($sformatf("every field of point 3 at its largest, REFI_UNIT %0d (unit %0.1f ns), rfcab %0.2f units",
                   refresh_cfg.refi_unit, unit_ns(), 6.25 * real'(live_set[3].rfcab) / unit_ns()));
    light_start();
    repeat (pairs) targets.push_back(0);
    if (ended) limit_pairs(targets);
    limit_finish();
  endtask

  // The reset set with rfcab at its largest at point 3, REFI_UNIT 160 and
  // the stream, switching from 40 MHz to random other points and back
  task test_limit_edge(int pairs);
    int targets[$];
    bit ended;
    logic [APB_DATA_W-1:0] status;
    init_if_needed();
    watch_escalation();
    watch_refab();
    commit_set(3, rfcab_largest_set());
    if (num_ranks > 1) guard.enabled = 0;
    limit_points();
    limit_switch(3, ended);
    note($sformatf("rfcab %0d tCK at 40 MHz, REFI_UNIT %0d (unit %0.1f ns), rfcab %0.3f units", live_set[3].rfcab,
                   refresh_cfg.refi_unit, unit_ns(), 6.25 * real'(live_set[3].rfcab) / unit_ns()));
    stream_start('{0}, '{0});

    // Check that the rank keeps pace by the refresh unit's compare
    wait_ns(STREAM_SETTLE_NS);
    read_irq_status(status);
    check(!status[IRQ_REF_MISS], "REF_MISS raised with rfcab just below eight units");

    repeat (pairs) targets.push_back($urandom_range(2, 0));
    if (ended) limit_pairs(targets);
    limit_finish();
  endtask

  // REFI_UNIT 168, rfcab at its largest at point 3 and the stream, then
  // every field of point 3 at its largest with light traffic, each with
  // switches from 40 MHz to 80 MHz and back. The switch unit's own hold
  // assertion judges every pulse.
  task test_limit_pulse(int pairs);
    int targets[$];
    bit ended;
    init_if_needed();
    watch_escalation();
    watch_refab();
    commit_set(3, rfcab_largest_set());
    if (num_ranks > 1) guard.enabled = 0;
    limit_points();
    limit_switch(3, ended);
    note($sformatf("rfcab %0d tCK at 40 MHz, REFI_UNIT %0d (unit %0.1f ns), hold bound %0d cycles",
                   live_set[3].rfcab, refresh_cfg.refi_unit, unit_ns(), hold_bound(live_set[3])));
    stream_start('{0}, '{0});
    repeat (pairs) targets.push_back(2);
    if (ended) limit_pairs(targets);
    if (switch_stuck) begin
      limit_finish();
      return;
    end

    // Take the largest set into point 3 from point 2
    stream_stop();
    drain(400000);
    limit_switch(2, ended);
    commit_set(3, largest_set());
    light_start();
    if (ended) limit_switch(3, ended);
    note($sformatf("every field of point 3 at its largest, hold bound %0d cycles", hold_bound(live_set[3])));
    if (ended) limit_pairs(targets);
    limit_finish();
  endtask

endclass
