// Escalated switch payments

class bsl_escalate_tests extends bsl_fault_tests;

  // Real-time stream: bursts kept open, the share of cycles that offer one,
  // and the banks, rows and beats that it spreads over
  localparam int STREAM_OPEN = 6;
  localparam int STREAM_OFFER_PERCENT = 30;
  localparam int STREAM_BANKS = 3;
  localparam int STREAM_ROWS = 2;
  localparam int STREAM_BEATS = 32;
  localparam int STREAM_ROW_BASE = 700;
  localparam int STREAM_SPAN = 2048;

  // Time the stream runs at 40 MHz before each switch, and the switches of
  // a stream test. A return to the payment after its escalation comes in
  // about one switch of ten, so the test that needs them runs until it has
  // seen two, or up to 40 switches.
  localparam real STREAM_SETTLE_NS = 20000.0;
  localparam int STREAM_SWITCHES = 6;
  localparam int RETURN_SWITCHES = 40;
  localparam int RETURNS_WANTED = 2;

  // Time a switch of a stream test is given beyond REF_ESCALATE, and the
  // time it is given to end once the stream has stopped
  localparam real STREAM_SWITCH_NS = 300000.0;

  // Ticks by which the real-time port's hold follows the best-effort hold
  localparam int AUDIO_WAIT_TICKS = 2048;
  localparam real STOPPED_SWITCH_NS = 400000.0;

  // Audio FIFO and blackout of the switch rows of the requirements
  localparam real AUDIO_FIFO_NS = 10000.0;
  localparam real BLACKOUT_NS = 4000.0;

  // SWITCH_STATUS.STEP of the payment, the drain and the precharge
  localparam logic [3:0] STEP_PAY = 4'd1;
  localparam logic [3:0] STEP_DRAIN = 4'd2;
  localparam logic [3:0] STEP_PRECHARGE = 4'd3;

  // Cycles after the first cycle of a later payment, drain or precharge
  // step in which the port's readies may still be high
  localparam int RETURN_READY_CYCLES = 0;

  // The switch unit counts whole reference ticks after the crossing, up to
  // one short per payment step, so the escalation is taken as certain only
  // one tick per step and this many cycles after REF_ESCALATE
  localparam int ESCALATE_LAG_CYCLES = 6;

  // The close of a rank before its REFAB and the register cycles of one
  // payment step, as the switch-time table counts them
  localparam real STEP_CLOSE_NS = 60.0;
  localparam int STEP_CYCLES = 4;

  // REFI_UNIT that puts rfcab of 511 tCK at 40 MHz just below eight units,
  // 1,278 sixteenths of a tick against 1,280, so that a payment step is
  // longer than eight units. The second puts the step just below them.
  localparam logic [15:0] EDGE_REFI_UNIT = 16'd160;
  localparam logic [15:0] STEP_REFI_UNIT = 16'd168;

  // Stream state, shared with its forked process
  bit              stream_on;
  bit              stream_running;
  int              stream_channel[$];
  int              stream_rank[$];
  int              stream_bursts;

  // Escalation monitor
  bit              escalation_watching;
  logic [3:0]      step_last;
  real             edge_last_ns;
  real             pay_ns;
  int              pay_runs;
  bit              escalated;
  longint unsigned hold_due_cycle;
  int              escalations;
  int              pay_returns;
  int              escalated_returns;
  int              ready_cycles;
  int              ready_runs;
  int              drain_ready_cycles;
  int              drain_ready_runs;
  bit              ready_was_high;
  int              switch_returns;
  real             switch_pay_ns;
  bit              switch_escalated;

  // Time an escalated payment takes after the audio it held has completed
  bit              bound_open;
  real             bound_from_ns;
  real             bound_held_ns;
  bsl_axi_txn      bound_held[$];
  int              bound_checked;
  int              bound_over;
  int              bound_skipped;
  real             bound_after_longest_ns;
  real             bound_allowed_ns;
  real             bound_held_longest_ns;

  // Switch times and blackouts of the test
  real             switch_longest_ns;
  int              switches_over;
  bit              switch_stuck;
  int              blackouts_judged;
  int              blackouts_over;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    if (!starts_with(base, "esc_")) return;
    power_up_mode = 1;
    refresh_check_mode = 1;
    refresh_grace_ns = crossing_grace(3);
    case (base)
      "esc_short_0":    refresh_cfg.escalate_wait = 16'd0;
      "esc_short_1":    refresh_cfg.escalate_wait = 16'd1;
      "esc_short_8":    refresh_cfg.escalate_wait = 16'd8;
      "esc_short_64":   refresh_cfg.escalate_wait = 16'd64;
      "esc_allbank":    refresh_cfg.per_bank = 1'b0;
      "esc_rfcab_edge": refresh_cfg.refi_unit = EDGE_REFI_UNIT;
      "esc_rfcab_step": refresh_cfg.refi_unit = STEP_REFI_UNIT;
      default: ;
    endcase
  endfunction

  virtual task run_more(string base, int cycles, output bit found);
    int switches;
    switches = (cycles > 0) ? cycles : (base == "esc_return") ? RETURN_SWITCHES : STREAM_SWITCHES;
    found = 1;
    case (base)
      "esc_short_0", "esc_short_1", "esc_short_8", "esc_short_64":
        test_short_escalate(cycles > 0 ? cycles : 20);
      "esc_return", "esc_allbank": test_stream('{0}, '{0}, 0, switches);
      "esc_ranks":      test_stream('{0, 0}, '{0, 1}, 0, switches);
      "esc_channels":   test_stream('{0, 1}, '{0, 0}, 0, switches);
      "esc_rfcab_most", "esc_rfcab_edge", "esc_rfcab_step": test_stream('{0}, '{0}, 1, switches);
      default: begin
        super.run_more(base, cycles, found);
        return;
      end
    endcase
  endtask

  // Payment steps

  // Point in force, its controller cycle and a unit of debt at 1x
  function real cycle_ns_now();
    return 3.125 * real'(1 << point_now);
  endfunction

  function real unit_ns();
    return REF_TICK_NS * real'(refresh_cfg.refi_unit) / 16.0;
  endfunction

  // One payment step of the set in force, rfcab with the close of the rank
  // and the register cycles
  function real step_ns();
    return 0.25 * cycle_ns_now() * real'(live_set[point_now].rfcab) + STEP_CLOSE_NS +
           real'(STEP_CYCLES) * cycle_ns_now();
  endfunction

  // Time of the payment steps that follow the held audio of an escalated
  // payment, ceil(U / n) steps with U at its largest, or below zero where a
  // step is not shorter than eight units
  function real escalated_steps_ns();
    real gain;
    int owed;
    gain = 8.0 - step_ns() / unit_ns();
    owed = int'(refresh_cfg.postpone_limit) - switch_target(unit_ns());
    if (gain <= 0.0) return -1.0;
    return real'(int'($ceil(real'(owed) / gain))) * step_ns();
  endfunction

  // Payment time in which the real-time port's hold is certain
  function real escalation_ns();
    return REF_TICK_NS * real'(int'(refresh_cfg.escalate_wait) + AUDIO_WAIT_TICKS + pay_runs) +
           real'(ESCALATE_LAG_CYCLES) * cycle_ns_now();
  endfunction

  // Escalation monitor

  // Follow SWITCH_STATUS.STEP and sum the payment time of each switch. Once
  // the escalation is certain, port 0 must hold AWREADY and ARREADY low for
  // the rest of the payment step and from the second cycle of every later
  // payment, drain and precharge step of the switch, and the payment must
  // end within its steps after the audio that the port held has completed.
  task watch_escalation();
    if (escalation_watching) return;
    escalation_watching = 1;
    step_last = '0;
    edge_last_ns = tb.now_ns;
    fork
      forever begin
        @(posedge tb.clk);
        escalation_cycle();
      end
    join_none
  endtask

  function void escalation_cycle();
    logic [3:0] step;
    real length_ns;
    step = tb.switch_step;
    length_ns = tb.now_ns - edge_last_ns;
    edge_last_ns = tb.now_ns;

    // Start a new switch
    if (step_last == 0 && step != 0) begin
      pay_ns = 0.0;
      pay_runs = 0;
      escalated = 0;
      switch_returns = 0;
      switch_pay_ns = 0.0;
      switch_escalated = 0;
    end

    if (step == STEP_PAY) begin
      if (step_last != STEP_PAY) begin
        pay_runs++;
        if (step_last != 0) begin
          pay_returns++;
          switch_returns++;
          if (escalated) begin
            escalated_returns++;
            hold_due_cycle = tb.cycle + RETURN_READY_CYCLES;
            open_bound();
            note($sformatf("switch %s: back in the payment after its escalation, return %0d", switch_label,
                           switch_returns));
          end
        end
      end
      pay_ns += length_ns;
      switch_pay_ns = pay_ns;
      if (!escalated && pay_ns >= escalation_ns()) begin
        escalated = 1;
        switch_escalated = 1;
        escalations++;
        hold_due_cycle = tb.cycle + 1;
        open_bound();
        note($sformatf("switch %s: payment escalated after %0.3f us of payment steps", switch_label,
                       pay_ns / 1000.0));
      end
      note_held_done();
    end else if (step_last == STEP_PAY) begin
      close_bound();
    end

    // Judge the readies of port 0 up to the end of the precharge
    if (escalated && step inside {STEP_PAY, STEP_DRAIN, STEP_PRECHARGE}) begin
      if (step != step_last && step != STEP_PAY) hold_due_cycle = tb.cycle + RETURN_READY_CYCLES;
      judge_ready(step);
    end else begin
      ready_was_high = 0;
    end
    step_last = step;
  endfunction

  // Count the cycles past the due cycle with a ready of port 0 high, and
  // fail the first few runs of them
  function void judge_ready(logic [3:0] step);
    bit ready;
    bit pay;
    ready = masters[0].vif.aw_ready === 1'b1 || masters[0].vif.ar_ready === 1'b1;
    if (tb.cycle <= hold_due_cycle || !ready) begin
      ready_was_high = 0;
      return;
    end
    pay = step == STEP_PAY;
    if (pay) ready_cycles++;
    else drain_ready_cycles++;
    if (!ready_was_high) begin
      if (pay) begin
        ready_runs++;
        if (ready_runs <= 5)
          check(0, $sformatf("switch %s: port 0 AWREADY %0b ARREADY %0b in an escalated payment, %0.3f us of payment steps",
                             switch_label, masters[0].vif.aw_ready, masters[0].vif.ar_ready, pay_ns / 1000.0));
      end else begin
        drain_ready_runs++;
        if (drain_ready_runs <= 5)
          check(0, $sformatf("switch %s: port 0 AWREADY %0b ARREADY %0b in the %s step after an escalated payment",
                             switch_label, masters[0].vif.aw_ready, masters[0].vif.ar_ready,
                             (step == STEP_DRAIN) ? "drain" : "precharge"));
      end
    end
    ready_was_high = 1;
  endfunction

  // Keep the bursts that port 0 has accepted and not completed
  function void open_bound();
    bound_open = 1;
    bound_from_ns = tb.now_ns;
    bound_held_ns = -1.0;
    bound_held.delete();
    for (int i = 0; i < masters[0].b_pend.size(); i++) bound_held.push_back(masters[0].b_pend[i]);
    for (int i = 0; i < masters[0].r_pend.size(); i++) bound_held.push_back(masters[0].r_pend[i]);
  endfunction

  function void note_held_done();
    if (!bound_open || bound_held_ns >= 0.0) return;
    foreach (bound_held[i]) if (!bound_held[i].done) return;
    bound_held_ns = tb.now_ns;
  endfunction

  // Judge the end of an escalated payment step
  function void close_bound();
    real from_ns;
    real after_ns;
    real allowed_ns;
    if (!bound_open) return;
    bound_open = 0;
    if (bound_held_ns >= 0.0 && bound_held_ns - bound_from_ns > bound_held_longest_ns)
      bound_held_longest_ns = bound_held_ns - bound_from_ns;
    from_ns = (bound_held_ns < 0.0) ? tb.now_ns : bound_held_ns;
    after_ns = tb.now_ns - from_ns;
    allowed_ns = escalated_steps_ns();
    if (allowed_ns < 0.0) begin
      bound_skipped++;
      note($sformatf("switch %s: escalated payment ended %0.3f us after its held audio, a step of %0.1f ns is not below eight units of %0.1f ns",
                     switch_label, after_ns / 1000.0, step_ns(), unit_ns()));
      return;
    end
    bound_checked++;
    bound_allowed_ns = allowed_ns;
    if (after_ns > bound_after_longest_ns) bound_after_longest_ns = after_ns;
    note($sformatf("switch %s: escalated payment step of %0.3f us, %0.3f us after its held audio, bound %0.3f us",
                   switch_label, (tb.now_ns - bound_from_ns) / 1000.0, after_ns / 1000.0, allowed_ns / 1000.0));
    if (after_ns > allowed_ns) begin
      bound_over++;
      check(0, $sformatf("switch %s: escalated payment ended %0.3f us after its held audio had completed, bound %0.3f us (step %0.1f ns, unit %0.1f ns)",
                         switch_label, after_ns / 1000.0, allowed_ns / 1000.0, step_ns(), unit_ns()));
    end
  endfunction

  function void report_escalation();
    note($sformatf("%0d payments escalated, %0d returns to the payment, %0d of them after the escalation",
                   escalations, pay_returns, escalated_returns));
    note($sformatf("%0d escalated payment steps judged, %0d past their bound, longest %0.3f us after the held audio (bound %0.3f us), held audio up to %0.3f us, %0d steps not judged",
                   bound_checked, bound_over, bound_after_longest_ns / 1000.0, bound_allowed_ns / 1000.0,
                   bound_held_longest_ns / 1000.0, bound_skipped));
    note($sformatf("port 0 ready in an escalated payment in %0d cycles over %0d runs", ready_cycles, ready_runs));
    note($sformatf("port 0 ready in the drain or precharge after an escalated payment in %0d cycles over %0d runs",
                   drain_ready_cycles, drain_ready_runs));
    measure("cycles with a port 0 ready high in an escalated payment", real'(ready_cycles), "cycles", "<=", 0.0);
    measure("cycles with a port 0 ready high in the drain or precharge after an escalated payment",
            real'(drain_ready_cycles), "cycles", "<=", 0.0);
    measure("escalated payments past their bound", real'(bound_over), "payments", "<=", 0.0);
  endfunction

  // Real-time stream

  // Random bursts of 1 to 32 beats, narrow and unaligned, half reads and
  // half writes, over three banks and two rows of each target rank
  task stream_start(int channels[$], int ranks[$]);
    stream_channel = channels;
    stream_rank = ranks;
    stream_on = 1;
    masters[0].max_reads = STREAM_OPEN;
    masters[0].max_writes = STREAM_OPEN;
    fork
      begin
        stream_running = 1;
        while (stream_on) begin
          if (masters[0].reads_outstanding() + masters[0].writes_outstanding() < STREAM_OPEN &&
              $urandom_range(99, 0) < STREAM_OFFER_PERCENT)
            stream_burst();
          @(posedge tb.clk);
        end
        stream_running = 0;
      end
    join_none
  endtask

  function void stream_burst();
    int k;
    logic [AXI_ADDR_W-1:0] base;
    k = $urandom_range(stream_channel.size() - 1, 0);
    base = dram_addr(stream_channel[k], stream_rank[k], $urandom_range(STREAM_BANKS - 1, 0),
                     STREAM_ROW_BASE + $urandom_range(STREAM_ROWS - 1, 0), 0);
    void'(random_burst(0, $urandom_range(1, 0), base, STREAM_SPAN, STREAM_BEATS));
    stream_bursts++;
  endfunction

  task stream_stop();
    stream_on = 0;
    while (stream_running) @(posedge tb.clk);
  endtask

  // Poll SWITCH_STATUS.BUSY until it falls, with the device models still
  // taking the target's set at the clock change, and report the debt and
  // the REFABs of channel 0 as it runs
  task wait_switch_end(int target, real limit_ns, output bit ended);
    logic [APB_DATA_W-1:0] data;
    real stop_at;
    tb.dev_timing_next <= live_set[target];
    tb.dev_timing_at_switch <= 1'b1;
    guard.in_switch = 1;
    stop_at = tb.now_ns + limit_ns;
    do begin
      int refab_count[MAX_RANKS];
      string text;
      refab_count = refab_seen;
      wait_ns(limit_ns / 10.0);
      text = "";
      for (int r = 0; r < num_ranks; r++) text = {text, $sformatf(", %0d REFAB of rank %0d", refab_seen[r] - refab_count[r], r)};
      note_stream_debt($sformatf("still in the switch after %0.1f us%s", limit_ns / 10000.0, text));
      reg_read(REG_SWITCH_STATUS, data);
    end while (data[0] && tb.now_ns < stop_at);
    tb.dev_timing_at_switch <= 1'b0;
    guard.in_switch = 0;
    ended = !data[0];
    note($sformatf("SWITCH_STATUS 0x%08h, STEP %0d", data, data[19:16]));
  endtask

  // Read the debt of every rank
  task note_stream_debt(string when);
    string text;
    text = "";
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        int debt;
        read_debt(c, r, debt);
        text = {text, $sformatf(" channel %0d rank %0d at %0d (device %0d)", c, r, debt, tb.dev_refresh_debt[c][r])};
      end
    end
    note($sformatf("debt %s:%s", when, text));
  endtask

  // Short escalation

  // Random switches among the four points with the nominal sets, the audio
  // DMA and saturating best-effort traffic, and a debt near the postponement
  // limit before every switch out of 40 MHz
  task test_short_escalate(int count);
    switch_setup(0);
    for (int p = 0; p < NUM_POINTS; p++) set_point(p, $urandom_range(1, 0), $urandom_range(8, 0), 2);
    watch_escalation();
    note($sformatf("REF_ESCALATE %0d ticks, %0d random switches, audio DMA and saturating best-effort traffic",
                   refresh_cfg.escalate_wait, count));
    audio_on();
    traffic_begin(6);
    repeat (600) @(posedge tb.clk);
    for (int i = 0; i < count; i++) begin
      int target;
      int debt;
      real started;
      real took;
      target = random_other_point();

      // Let the debt near its limit at 40 MHz
      if (point_now == 3) begin
        real stop_at;
        stop_at = tb.now_ns + 100000.0;
        do begin
          wait_ns(200.0);
          read_debt(0, 0, debt);
        end while (debt < int'(refresh_cfg.postpone_limit) - 2 && tb.now_ns < stop_at);
        note($sformatf("debt of channel 0 rank 0 is %0d at the request", debt));
      end

      started = tb.now_ns;
      run_switch(target, 1);
      took = tb.now_ns - started;
      if (took > switch_longest_ns) switch_longest_ns = took;
      note($sformatf("switch %0d took %0.3f us, payment steps %0.3f us%s, %0d playback underruns so far", i + 1,
                     took / 1000.0, switch_pay_ns / 1000.0, switch_escalated ? " escalated" : "",
                     audio.underruns));
      if (took > AUDIO_FIFO_NS) begin
        switches_over++;
        check(0, $sformatf("switch %s took %0.3f us from the request to the release, past the audio FIFO of %0.1f us",
                           switch_label, took / 1000.0, AUDIO_FIFO_NS / 1000.0));
      end
      wait_ns(1000.0 + 1000.0 * $urandom_range(4, 0));
      judge_blackout();
    end
    traffic_end();
    audio_off();
    drain(40000);
    if (point_now != 0) run_switch(0);
    report_blackout();
    report_escalation();
    note($sformatf("%0d blackouts judged, %0d past %0.1f us", blackouts_judged, blackouts_over, BLACKOUT_NS / 1000.0));
    note($sformatf("longest switch %0.3f us, %0d past the audio FIFO", switch_longest_ns / 1000.0, switches_over));
    measure("longest switch from request to release seen by firmware", switch_longest_ns / 1000.0, "us", "<=",
            AUDIO_FIFO_NS / 1000.0);
    measure("playback underruns", real'(audio.underruns), "", "<=", 0.0);
  endtask

  // Judge the blackout of the last switch once traffic has resumed
  function void judge_blackout();
    if (blackout_count == blackouts_judged) return;
    blackouts_judged = blackout_count;
    if (blackout_last_ns > BLACKOUT_NS) begin
      blackouts_over++;
      check(0, $sformatf("switch %s: blackout %0.3f us, payment steps %0.3f us%s", switch_label,
                         blackout_last_ns / 1000.0, switch_pay_ns / 1000.0, switch_escalated ? " escalated" : ""));
    end
  endfunction

  // Steady real-time stream

  // The reset set in every slot (or rfcab at its largest at 40 MHz), the
  // stream on the given ranks at 40 MHz, and switches to the other points
  // and back, each requested after the stream has run a while
  task test_stream(int channels[$], int ranks[$], bit rfcab_largest, int switches);
    real limit_ns;
    timing_t t;
    init_if_needed();
    watch_escalation();
    watch_refab();
    // The limit lead of the large build at 40 MHz is then above 16 units,
    // where the refresh unit raises every refresh to the limit class as its
    // page allows. The audio guard caps the lead at 16 units instead, so it
    // is not used there.
    if (rfcab_largest) begin
      t = TIMING_DEFAULT;
      t.rfcab = '1;
      commit_set(3, t);
      if (num_ranks > 1) guard.enabled = 0;
    end
    for (int p = 0; p < NUM_POINTS; p++) set_point(p, $urandom_range(1, 0), $urandom_range(8, 0), 6);
    limit_ns = REF_TICK_NS * real'(int'(refresh_cfg.escalate_wait) + AUDIO_WAIT_TICKS) + STREAM_SWITCH_NS;
    run_switch(3, 0, limit_ns);
    if (escalated_steps_ns() > 0.0) limit_ns += escalated_steps_ns();
    note($sformatf("%s refresh, REFI_UNIT %0d (unit %0.1f ns), REF_ESCALATE %0d ticks, rfcab %0d tCK at 40 MHz (%0.1f ns, %0.2f units)",
                   refresh_cfg.per_bank ? "per-bank" : "all-bank", refresh_cfg.refi_unit, unit_ns(),
                   refresh_cfg.escalate_wait, live_set[3].rfcab, 6.25 * real'(live_set[3].rfcab),
                   6.25 * real'(live_set[3].rfcab) / unit_ns()));
    note($sformatf("payment step %0.1f ns at 40 MHz, escalated steps %0.3f us", step_ns(),
                   escalated_steps_ns() / 1000.0));
    stream_start(channels, ranks);
    note($sformatf("real-time stream of %0d open bursts on %0d rank(s)", STREAM_OPEN, channels.size()));

    // Check that every rank keeps pace at 40 MHz
    if (rfcab_largest) begin
      logic [APB_DATA_W-1:0] status;
      wait_ns(STREAM_SETTLE_NS);
      read_irq_status(status);
      check(!status[IRQ_REF_MISS], $sformatf("REF_MISS raised with rfcab %0d tCK at 40 MHz below eight units",
                                             live_set[3].rfcab));
    end

    for (int k = 0; k < switches && !switch_stuck; k++) begin
      int target;
      real started;
      bit ended;
      wait_ns(STREAM_SETTLE_NS);
      note_stream_debt("at the request");
      target = $urandom_range(2, 0);
      started = tb.now_ns;
      run_switch(target, 0, limit_ns);
      note($sformatf("switch %0d to point %0d took %0.3f us, payment steps %0.3f us%s, %0d returns to the payment",
                     k + 1, target, (tb.now_ns - started) / 1000.0, switch_pay_ns / 1000.0,
                     switch_escalated ? " escalated" : "", switch_returns));
      if (tb.now_ns - started > switch_longest_ns) switch_longest_ns = tb.now_ns - started;

      // Give a switch that did not end more time once the stream has
      // stopped. The audio guard already took the target's conditions, which
      // are not in force yet, so it is stopped.
      if (step_last != 0) begin
        switch_stuck = 1;
        guard.enabled = 0;
        note_stream_debt("with the switch still running");
        stream_stop();
        started = tb.now_ns;
        wait_switch_end(target, STOPPED_SWITCH_NS, ended);
        note($sformatf("switch %s %s %0.3f us after the stream stopped", switch_label,
                       ended ? "ended" : "still running", (tb.now_ns - started) / 1000.0));
        if (!ended) $fatal(1, "%s: switch still running %0.1f us after the stream stopped", test_name,
                           STOPPED_SWITCH_NS / 1000.0);
        break;
      end
      run_switch(3, 0, limit_ns);
      if (base_name(test_name) == "esc_return" && escalated_returns >= RETURNS_WANTED) break;
    end

    stream_stop();
    drain(400000);
    if (point_now != 0) run_switch(0, 0, limit_ns);
    note($sformatf("%0d stream bursts, longest switch %0.3f us", stream_bursts, switch_longest_ns / 1000.0));
    report_escalation();
    if (base_name(test_name) == "esc_return")
      check(escalated_returns > 0, $sformatf("no switch of %0d went back to its payment after the escalation",
                                             switches));
  endtask

endclass
