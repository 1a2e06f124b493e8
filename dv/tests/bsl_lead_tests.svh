// Leads longer than the fine compare and self-refresh entry at 4x

class bsl_lead_tests extends bsl_limit_tests;

  // Time that any one switch of these tests is given. The switch-time table
  // has no term for a self-refresh entry that waits for its lead plus tXSR,
  // nor a payment term where a step is eight units or more, so beyond the
  // payment term only this limit applies.
  localparam real LEAD_SWITCH_NS = 5000000.0;

  // Time at 40 MHz before the switch of the entry tests
  localparam real ENTRY_SETTLE_NS = 150000.0;

  // MR4 poll interval of the 4x test, in reference ticks
  localparam int LEAD_POLL_TICKS = 400;

  // Units that can fall due between the debt read and the request
  localparam int READ_LAG_UNITS = 1;

  // Switch times and payment terms of the test
  string           lead_times[$];
  real             lead_longest_ns;
  int              payments_judged;
  int              payments_over;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    if (!starts_with(base, "lead_")) return;
    power_up_mode = 1;
    refresh_check_mode = 1;
    refresh_grace_ns = crossing_grace(3);
    if (ends_with(base, "_160")) refresh_cfg.refi_unit = EDGE_REFI_UNIT;
    if (ends_with(base, "_168")) refresh_cfg.refi_unit = STEP_REFI_UNIT;

    // Map every MR4 readout to 4x with table entry 0 alone. The testbench's
    // lookup for the device models walks the packed table from its highest
    // entry, so with other valid entries it would find another shift.
    if (base == "lead_sr_4x") begin
      temp_table = '0;
      temp_table[0].valid = 1'b1;
      temp_table[0].mask = '0;
      temp_table[0].match = '0;
      temp_table[0].shift = 3'd2;
      temp_table[0].out_of_range = 1'b0;
      refresh_cfg.temp_interval = 24'(LEAD_POLL_TICKS);
    end
  endfunction

  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "lead_sr_entry", "lead_sr_entry_160", "lead_sr_entry_168": test_lead_sr_entry();
      "lead_stream_160", "lead_stream_168": test_lead_stream();
      "lead_sr_4x": test_lead_sr_4x();
      default: super.run_more(base, cycles, found);
    endcase
  endtask

  // Switch steps

  // Highest debt and rate shift over every rank
  task read_rank_state(output int debt_most, output int shift_most);
    debt_most = -128;
    shift_most = -4;
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        logic [APB_DATA_W-1:0] value;
        reg_read(REG_REF_STATUS + APB_ADDR_W'(8 * c + 4 * r), value);
        if (int'($signed(value[7:0])) > debt_most) debt_most = int'($signed(value[7:0]));
        if (int'($signed(value[10:8])) > shift_most) shift_most = int'($signed(value[10:8]));
      end
    end
  endtask

  // Payment term of the switch-time table at the point in force, ceil(U / n)
  // steps and one more for the register cycles and a poll readout in flight
  // at the request, or below zero where a step is not shorter than eight units
  function real payment_term_ns(int debt, int shift);
    real unit;
    real gain;
    int owed;
    unit = unit_ns() / (2.0 ** shift);
    gain = 8.0 - step_ns() / unit;
    if (gain <= 0.0) return -1.0;
    owed = debt + READ_LAG_UNITS - switch_target(unit);
    if (owed < 0) owed = 0;
    return real'(int'($ceil(real'(owed) / gain)) + 1) * step_ns();
  endfunction

  // Run one switch and print its time. Without traffic, and where the switch
  // goes through self-refresh so that its payment target is known, its
  // payment steps are judged against the payment term. A switch that has not
  // ended within the limit under the stream is given more time once the
  // stream has stopped, and one that still runs ends the test.
  task lead_switch(int target, bit streaming, output bit ended);
    logic [APB_DATA_W-1:0] status;
    int debt;
    int shift;
    real started;
    real took;
    real term;
    bit judged;

    // Read the debt and the multiplier at the request
    read_rank_state(debt, shift);
    note_stream_debt("at the request");
    judged = !streaming && target != point_now && (point_sr[target] || shift >= 2);
    term = judged ? payment_term_ns(debt, shift) : -1.0;

    // Run the switch
    started = tb.now_ns;
    run_switch(target, 0, LEAD_SWITCH_NS);
    took = tb.now_ns - started;
    ended = step_last == 0;
    lead_times.push_back($sformatf("%s %0.3f us%s", switch_label, took / 1000.0, ended ? "" : " without ending"));
    if (took > lead_longest_ns) lead_longest_ns = took;
    note($sformatf("switch %s took %0.3f us, payment steps %0.3f us%s, %0d returns to the payment", switch_label,
                   took / 1000.0, switch_pay_ns / 1000.0, switch_escalated ? " escalated" : "", switch_returns));

    // Judge the payment steps
    if (judged && term < 0.0) begin
      note($sformatf("switch %s: no payment term, a step of %0.1f ns is not below eight units of %0.1f ns",
                     switch_label, step_ns(), unit_ns() / (2.0 ** shift)));
    end else if (judged && step_last != STEP_PAY) begin
      payments_judged++;
      note($sformatf("switch %s: payment steps %0.3f us, term %0.3f us for a debt of %0d at rate shift %0d",
                     switch_label, switch_pay_ns / 1000.0, term / 1000.0, debt, shift));
      if (switch_pay_ns > term) begin
        payments_over++;
        check(0, $sformatf("switch %s: payment steps took %0.3f us, past the payment term of %0.3f us",
                           switch_label, switch_pay_ns / 1000.0, term / 1000.0));
      end
    end
    if (ended) return;

    // Report a switch that has not ended
    reg_read(REG_SWITCH_STATUS, status);
    note($sformatf("switch %s still in STEP %0d after %0.1f us, SWITCH_STATUS 0x%08h", switch_label,
                   status[19:16], LEAD_SWITCH_NS / 1000.0, status));
    note_stream_debt("with the switch still running");
    if (!streaming)
      $fatal(1, "%s: switch %s still in STEP %0d after %0.1f us without traffic", test_name, switch_label,
             status[19:16], LEAD_SWITCH_NS / 1000.0);

    // Stop the stream and the audio guard, which already took the target's
    // conditions, and give the switch more time
    switch_stuck = 1;
    guard.enabled = 0;
    stream_stop();
    started = tb.now_ns;
    wait_switch_end(target, STOPPED_SWITCH_NS, ended);
    note($sformatf("switch %s %s %0.3f us after the stream stopped", switch_label, ended ? "ended" : "still running",
                   (tb.now_ns - started) / 1000.0));
    if (!ended)
      $fatal(1, "%s: switch %s still running %0.1f us after the stream stopped", test_name, switch_label,
             STOPPED_SWITCH_NS / 1000.0);
  endtask

  // Reset set with rfcab at its largest at 40 MHz. The audio guard caps the
  // limit lead at 16 units, below the lead of the large build with this set,
  // so it is not used there.
  task commit_rfcab_largest();
    timing_t t;
    t = TIMING_DEFAULT;
    t.rfcab = '1;
    commit_set(3, t);
    if (num_ranks > 1) guard.enabled = 0;
    note($sformatf("%s refresh, REFI_UNIT %0d (unit %0.1f ns), rfcab %0d tCK at 40 MHz (%0.1f ns, %0.2f units)",
                   refresh_cfg.per_bank ? "per-bank" : "all-bank", refresh_cfg.refi_unit, unit_ns(), t.rfcab,
                   6.25 * real'(t.rfcab), 6.25 * real'(t.rfcab) / unit_ns()));
  endtask

  // Check that no rank lacks a refresh mode at 40 MHz
  task check_no_miss();
    logic [APB_DATA_W-1:0] status;
    read_irq_status(status);
    check(!status[IRQ_REF_MISS], $sformatf("REF_MISS raised with rfcab %0d tCK at 40 MHz below eight units",
                                           live_set[3].rfcab));
  endtask

  function void lead_report();
    foreach (lead_times[i]) note($sformatf("switch %0d: %s", i + 1, lead_times[i]));
    note($sformatf("%0d payments judged against the payment term, %0d past it", payments_judged, payments_over));
    measure("longest switch from request to release", lead_longest_ns / 1000.0, "us", "<=", LEAD_SWITCH_NS / 1000.0);
    measure("payments past the payment term of the switch-time table", real'(payments_over), "payments", "<=", 0.0);
  endfunction

  // Self-refresh entry with a long lead

  // The reset set with rfcab at its largest at 40 MHz and point 2 through
  // self-refresh, no traffic, a switch to 40 MHz and after 150 us one to
  // point 2. The entry waits while a rank would leave self-refresh inside its
  // limit lead plus tXSR, a lead of more than 16 units in the large build.
  task test_lead_sr_entry();
    bit ended;
    init_if_needed();
    watch_escalation();
    watch_refab();
    commit_rfcab_largest();
    for (int p = 0; p < NUM_POINTS; p++)
      set_point(p, (p == 2) ? 1'b1 : 1'($urandom_range(1, 0)), $urandom_range(8, 0), 6);
    lead_switch(3, 0, ended);
    wait_ns(ENTRY_SETTLE_NS);
    check_no_miss();
    lead_switch(2, 0, ended);
    lead_report();
  endtask

  // Switch payment with a long lead under the stream

  // The reset set with rfcab at its largest at 40 MHz, no self-refresh, and
  // under the stream a switch from 40 MHz to each other point and back.
  // The blackout check of the payment uses the limit lead, more than 16
  // units in the large build.
  task test_lead_stream();
    int targets[$] = '{0, 1, 2};
    bit ended;
    init_if_needed();
    watch_escalation();
    watch_refab();
    commit_rfcab_largest();
    for (int p = 0; p < NUM_POINTS; p++) set_point(p, 1'b0, $urandom_range(8, 0), 6);
    lead_switch(3, 0, ended);
    note($sformatf("payment step %0.1f ns at 40 MHz, escalated steps %0.3f us", step_ns(),
                   escalated_steps_ns() / 1000.0));

    // Start the stream and check the pace at 40 MHz
    stream_start('{0}, '{0});
    note($sformatf("real-time stream of %0d open bursts on rank 0 of channel 0", STREAM_OPEN));
    wait_ns(STREAM_SETTLE_NS);
    check_no_miss();

    // Switch to each other point and back
    targets.shuffle();
    foreach (targets[k]) begin
      wait_ns(STREAM_SETTLE_NS);
      lead_switch(targets[k], 1, ended);
      if (switch_stuck) break;
      lead_switch(3, 1, ended);
      if (switch_stuck) break;
    end

    // Stop the stream and let every burst complete
    stream_stop();
    drain(400000);
    if (point_now != 0) run_switch(0, 0, LEAD_SWITCH_NS);
    note($sformatf("%0d stream bursts", stream_bursts));
    report_escalation();
    lead_report();
  endtask

  // Self-refresh entry at 4x

  // Nominal sets with tXSR at its largest at 40 MHz, and a table that maps
  // every readout to 4x, so every switch goes through self-refresh. From
  // 40 MHz a switch to each other point and back, first without traffic and
  // then under the stream.
  task test_lead_sr_4x();
    int targets[$] = '{0, 1, 2};
    timing_t slow;
    bit ended;
    init_if_needed();
    device_temperature(8'h03);
    watch_escalation();
    watch_refab();
    commit_nominal_sets();
    slow = timing_at_point(TIMING_DEFAULT, 3);
    slow.xsr = '1;
    commit_set(3, slow);
    for (int p = 0; p < NUM_POINTS; p++) set_point(p, 1'($urandom_range(1, 0)), $urandom_range(8, 0), 6);
    note($sformatf("nominal sets, tXSR of %0d tCK at 40 MHz, every readout at 4x, MR4 polled every %0d ticks",
                   slow.xsr, refresh_cfg.temp_interval));
    wait_rate_shift(2);
    lead_switch(3, 0, ended);

    // Switch without traffic. Each request waits until the refresh round
    // that every rank owes after the exit of the switch before is long paid,
    // because the payment term does not count that round.
    targets.shuffle();
    foreach (targets[k]) begin
      wait_ns(STREAM_SETTLE_NS);
      lead_switch(targets[k], 0, ended);
      wait_ns(STREAM_SETTLE_NS);
      lead_switch(3, 0, ended);
    end

    // Switch under the stream
    stream_start('{0}, '{0});
    note($sformatf("real-time stream of %0d open bursts on rank 0 of channel 0", STREAM_OPEN));
    targets.shuffle();
    foreach (targets[k]) begin
      wait_ns(STREAM_SETTLE_NS);
      lead_switch(targets[k], 1, ended);
      if (switch_stuck) break;
      lead_switch(3, 1, ended);
      if (switch_stuck) break;
    end

    // Stop the stream and let every burst complete
    stream_stop();
    drain(400000);
    if (point_now != 0) run_switch(0, 0, LEAD_SWITCH_NS);
    note($sformatf("%0d stream bursts", stream_bursts));
    report_escalation();
    lead_report();
  endtask

endclass
