// Late maintenance under unbroken audio

class bsl_late_tests extends bsl_gap_tests;

  // Lateness threshold beyond escalate_wait, in reference ticks
  localparam int LATE_EXTRA_TICKS = 2048;

  // Cycles from a counted reference edge to the first late cycle: the
  // crossing and the age register
  localparam int LATE_CROSSING = 5;

  // Ticks before its late threshold in which a late item holds the late
  // window, the only one in which it counts
  localparam int LATE_WINDOW_TICKS = 1024;

  // Controller cycles in a reference tick at 320 MHz, rounded up
  localparam int TICK_CYCLES = 14;

  // Poll interval of the late poll tests, longer than a late poll's whole
  // wait, so that each poll falls due on its own grid point
  localparam int LATE_POLL_INTERVAL = 2200;

  // Poll interval while the multiplier is read before the audio starts
  localparam int EARLY_POLL_INTERVAL = 100;

  // ZQ interval of the first sequence, and the one that keeps a second away
  localparam int LATE_ZQ_INTERVAL = 200;
  localparam int ZQ_INTERVAL_FAR = 28'hfffffff;

  // Audio reads kept outstanding by the stream
  localparam int LATE_STREAM_DEPTH = 40;

  // Controller update interval that forces an update about every 200 ticks
  // under unbroken audio
  localparam int CLOSING_CTRLUPD_TICKS = 100;

  // Rising edges of the reference clock, as the controller cycle of each
  longint unsigned edge_cycles[$];
  bit              edges_watching;

  // Maintenance commands on the DFI per channel and rank
  longint unsigned late_mrr[MAX_CHANNELS][MAX_RANKS][$];
  longint unsigned late_zq_start[MAX_CHANNELS][MAX_RANKS][$];
  longint unsigned late_zq_latch[MAX_CHANNELS][MAX_RANKS][$];
  bit              dfi_watching;

  // Longest run of cycles without ARVALID on the audio port while the stream runs
  bit              gap_watching;
  bit              gap_on;
  int              gap_now;
  int              gap_most;
  longint unsigned gap_cycles;

  // Limit-class refresh requests of each rank of channel 0: the cycle in
  // which each was raised and the cycle in which it left the request
  bit              limit_watching;
  longint unsigned limit_raised[MAX_RANKS][$];
  longint unsigned limit_ended[MAX_RANKS][$];
  bit              limit_open[MAX_RANKS];

  // Least time left before the postponement limit and highest debt per
  // channel and rank, since the last clear
  bit              left_watching;
  real             left_least[MAX_CHANNELS][MAX_RANKS];
  int              debt_most[MAX_CHANNELS][MAX_RANKS];

  // Decision cycles of late maintenance on channel 0, which audio reads may
  // wait for beyond their bound
  longint unsigned passed_at[$];

  // Last MR4 poll of each rank of channel 0 that a poll round took
  longint unsigned round_mrr[MAX_RANKS];

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  function bit late_test(string base);
    return base == "maint_zq_audio" || base == "maint_poll_late_audio" || starts_with(base, "maint_poll_late_limit")
        || base == "maint_poll_late_ctrlupd";
  endfunction

  // Record the reference edges from time zero, before initialization
  // completes, so that every tick the refresh unit counts is known
  task run(string name);
    if (late_test(base_name(name))) watch_edges();
    super.run(name);
  endtask

  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    if (base == "sw_sr_exit_lead_4x") refresh_cfg.temp_interval = 24'd100;
    if (!late_test(base)) return;
    refresh_cfg.escalate_wait = 16'd8;

    // Tell the audio guard which late items run
    guard.temp_enable = (base != "maint_zq_audio");
    guard.zq_enable = (base == "maint_zq_audio");
    case (base)
      "maint_zq_audio": begin
        refresh_cfg.temp_enable = 1'b0;
        refresh_cfg.zq_interval = 28'(LATE_ZQ_INTERVAL);
      end
      "maint_poll_late_audio": begin
        refresh_cfg.zq_enable = 1'b0;
        refresh_cfg.temp_interval = 24'(LATE_POLL_INTERVAL);
      end
      "maint_poll_late_ctrlupd": begin
        refresh_cfg.zq_enable = 1'b0;
        refresh_cfg.temp_interval = 24'(LATE_POLL_INTERVAL);
        init_cfg.ctrlupd_enable = 1'b1;
        init_cfg.ctrlupd_interval = 24'(CLOSING_CTRLUPD_TICKS);
        window_response = 400;
      end
      default: begin
        refresh_cfg.zq_enable = 1'b0;
        refresh_cfg.temp_interval = 24'(EARLY_POLL_INTERVAL);
      end
    endcase
  endfunction

  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "maint_zq_audio":           test_zq_audio();
      "maint_poll_late_audio":    test_poll_late_audio();
      "maint_poll_late_ctrlupd":  test_poll_late_ctrlupd();
      "sw_sr_exit_lead_4x":       test_sw_sr_exit_lead_4x();
      "maint_poll_late_limit_4x": test_poll_late_limit(2);
      "maint_poll_late_limit_1x": test_poll_late_limit(0);
      default: super.run_more(base, cycles, found);
    endcase
  endtask

  // Observation

  task watch_edges();
    if (edges_watching) return;
    edges_watching = 1;
    fork
      forever begin
        @(posedge tb.ref_clk);
        edge_cycles.push_back(tb.cycle);
      end
    join_none
  endtask

  // Index of the first recorded edge in a cycle after the given one
  function int edge_index_after(longint unsigned cycle);
    int low;
    int high;
    low = 0;
    high = edge_cycles.size();
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (edge_cycles[middle] > cycle) high = middle;
      else low = middle + 1;
    end
    return low;
  endfunction

  // Cycle of the n-th reference edge in a cycle after the given one, or 0
  // while that edge has not come yet
  function longint unsigned edge_after(longint unsigned cycle, int n);
    int index;
    index = edge_index_after(cycle) + n - 1;
    return (index < edge_cycles.size()) ? edge_cycles[index] : 0;
  endfunction

  // Reference edges in cycles after the first and up to the second
  function int edges_between(longint unsigned from, longint unsigned to);
    return edge_index_after(to) - edge_index_after(from);
  endfunction

  // Wait for the n-th edge after a cycle and give its cycle
  task wait_edge(longint unsigned from, int n, output longint unsigned at);
    while (edge_after(from, n) == 0) @(posedge tb.clk);
    at = edge_after(from, n);
  endtask

  // Wait for the n-th edge after a cycle and give the first late cycle of a
  // count that reaches n there
  task late_cycle(longint unsigned from, int n, output longint unsigned late);
    while (edge_after(from, n) == 0) @(posedge tb.clk);
    late = edge_after(from, n) + LATE_CROSSING;
  endtask

  task watch_dfi();
    if (dfi_watching) return;
    dfi_watching = 1;
    fork
      forever begin
        @(posedge tb.clk);
        for (int c = 0; c < num_channels; c++) begin
          for (int phase = 0; phase < NUM_PHASES; phase++) begin
            dfi_cmd_t cmd;
            cmd = tb.cmd[c][phase];
            for (int r = 0; r < num_ranks; r++) begin
              if (!cmd.cs[r]) continue;
              case (cmd.cmd)
                CMD_MRR:     if (cmd.mr_addr == 4) late_mrr[c][r].push_back(tb.cycle);
                CMD_ZQSTART: late_zq_start[c][r].push_back(tb.cycle);
                CMD_ZQLATCH: late_zq_latch[c][r].push_back(tb.cycle);
                default: ;
              endcase
            end
          end
        end
      end
    join_none
  endtask

  // First entry of a list at or after a cycle, or 0
  function longint unsigned first_from(longint unsigned list[$], longint unsigned from);
    foreach (list[i]) if (list[i] >= from) return list[i];
    return 0;
  endfunction

  task watch_gap();
    if (gap_watching) return;
    gap_watching = 1;
    fork
      forever begin
        @(posedge tb.clk);
        if (!gap_on) continue;
        gap_cycles++;
        gap_now = masters[0].vif.ar_valid ? 0 : gap_now + 1;
        if (gap_now > gap_most) gap_most = gap_now;
      end
    join_none
  endtask

  // Follow the refresh unit's request of channel 0 and note every REFPB or
  // REFAB of a rank from the cycle it reaches the limit class to the cycle
  // in which it is decided, withdrawn or replaced
  task watch_limit();
    if (limit_watching) return;
    limit_watching = 1;
    fork
      forever begin
        maint_req_t req;
        bit limit;
        @(posedge tb.clk);
        req = tb.refresh_req[0];
        for (int r = 0; r < num_ranks; r++) begin
          limit = req.valid && req.cs[r] && req.prio == MPRI_LIMIT && req.cmd inside {CMD_REFPB, CMD_REFAB};
          if (limit && !limit_open[r]) begin
            limit_raised[r].push_back(tb.cycle);
            limit_open[r] = 1;
          end
          if (limit_open[r] && (!limit || tb.refresh_ack[0])) begin
            limit_ended[r].push_back(tb.cycle);
            limit_open[r] = 0;
          end
        end
      end
    join_none
  endtask

  // Whether a limit-class refresh of a rank waited in a cycle
  function bit limit_waiting(int rank, longint unsigned at);
    for (int i = limit_raised[rank].size() - 1; i >= 0; i--) begin
      longint unsigned ended;
      if (limit_raised[rank][i] > at) continue;
      ended = (i < limit_ended[rank].size()) ? limit_ended[rank][i] : tb.cycle;
      return ended >= at;
    end
    return 0;
  endfunction

  // Longest wait from raise to end of the limit-class refreshes of a rank
  // raised in a span of cycles
  function longint unsigned longest_limit_wait(int rank, longint unsigned from, longint unsigned to);
    longint unsigned most;
    most = 0;
    foreach (limit_raised[rank][i]) begin
      if (limit_raised[rank][i] < from || limit_raised[rank][i] > to || i >= limit_ended[rank].size()) continue;
      if (limit_ended[rank][i] - limit_raised[rank][i] > most) most = limit_ended[rank][i] - limit_raised[rank][i];
    end
    return most;
  endfunction

  // Whether a limit-class refresh of a rank was raised in a span of cycles
  function bit limit_raised_in(int rank, longint unsigned from, longint unsigned to);
    foreach (limit_raised[rank][i]) if (limit_raised[rank][i] >= from && limit_raised[rank][i] <= to) return 1;
    return 0;
  endfunction

  task watch_left();
    clear_left();
    if (left_watching) return;
    left_watching = 1;
    fork
      forever begin
        @(posedge tb.clk);
        for (int c = 0; c < num_channels; c++) begin
          for (int r = 0; r < num_ranks; r++) begin
            if (tb.dev_refresh_left_ns[c][r] < left_least[c][r]) left_least[c][r] = tb.dev_refresh_left_ns[c][r];
            if (tb.dev_refresh_debt[c][r] > debt_most[c][r]) debt_most[c][r] = tb.dev_refresh_debt[c][r];
          end
        end
      end
    join_none
  endtask

  function void clear_left();
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        left_least[c][r] = 1.0e12;
        debt_most[c][r] = -128;
      end
    end
  endfunction

  // Unbroken audio

  // Reads over every bank of rank 0 of channel 0 with best-effort traffic on
  // every other port. The audio bound is judged here and not by the
  // reference model, because reads that late maintenance passes are
  // outside it.
  task audio_begin();
    watch_gap();
    traffic_begin();
    stream_start(0, LATE_STREAM_DEPTH);
    masters[0].max_reads = 2 * LATE_STREAM_DEPTH;
    model.audio_check = 0;
    gap_on = 1;
    note($sformatf("%0d audio reads kept outstanding over every bank of channel 0 rank 0, best-effort traffic on every port",
                   LATE_STREAM_DEPTH));
  endtask

  task audio_end();
    gap_on = 0;
    stream_stop();
    traffic_end();
    drain(40000);
    note($sformatf("audio port: longest run without ARVALID %0d cycles over %0d cycles of the stream", gap_most,
                   gap_cycles));
    check(gap_most < 3, $sformatf("the audio stream left a gap of %0d cycles, so it was not unbroken", gap_most));
  endtask

  // Split the audio reads into those outstanding at a late maintenance
  // decision, which the latency bound does not cover, and the others
  task audio_split(output longint unsigned worst_passed, output longint unsigned worst_other,
                   output int passed, output int others);
    bsl_axi_txn reads[$];
    worst_passed = 0;
    worst_other = 0;
    passed = 0;
    others = 0;
    reads = masters[0].r_all;
    foreach (reads[i]) begin
      bsl_axi_txn t;
      bit was_passed;
      longint unsigned latency;
      t = reads[i];
      if (!t.done || t.abandoned || t.expected != RESP_OKAY) continue;
      latency = t.done_cycle - t.accept_cycle;
      was_passed = 0;
      foreach (passed_at[k]) if (t.accept_cycle <= passed_at[k] && t.done_cycle > passed_at[k]) was_passed = 1;
      if (was_passed) begin
        passed++;
        if (latency > worst_passed) worst_passed = latency;
      end else begin
        others++;
        if (latency > worst_other) worst_other = latency;
      end
    end
  endtask

  // Bounds of the specification

  // c and F of Poll in refresh miss, in cycles
  function int late_c(timing_t t);
    return ceil_div(larger(refresh_wait_tck(t, 1), refresh_wait_tck(t, 0)) + 16, 4);
  endfunction

  function int late_f(timing_t t);
    return 17 + ceil_div(int'(t.rddata), 4);
  endfunction

  // A late ZQ step takes one more turn than a late poll
  function int zq_bound(timing_t t);
    return poll_miss_bound(t) + late_c(t) + late_f(t);
  endfunction

  // ZQ calibration under unbroken audio

  // Every ZQ step of channel 0, in sequence order. A step is open from the
  // decision of the step before it, or for the first start from the
  // sequence falling due, and is late escalate_wait and 2,048 ticks later.
  // Each is taken from the latest cycle in which it can have become open,
  // so an early figure is not counted against the design.
  task test_zq_audio();
    timing_t t;
    int bound;
    int steps;
    int late_wait;
    longint unsigned enabled;
    longint unsigned open_from;
    longint unsigned worst;
    longint unsigned worst_passed;
    longint unsigned worst_other;
    int passed;
    int others;
    bit missed;
    t = timing_at_point(TIMING_DEFAULT, 0);
    bound = zq_bound(t);
    late_wait = int'(refresh_cfg.escalate_wait) + LATE_EXTRA_TICKS;
    enabled = init_done_cycle + 2;
    watch_dfi();
    note($sformatf("ZQ every %0d ticks, escalation after %0d ticks, a step is late after %0d open ticks, bound %0d cycles (c %0d, F %0d, %0d rank(s))",
                   refresh_cfg.zq_interval, refresh_cfg.escalate_wait, late_wait, bound, late_c(t), late_f(t),
                   num_ranks));
    audio_begin();

    // The first sequence falls due zq_interval ticks after initialization
    steps = 0;
    worst = 0;
    missed = 0;
    open_from = edge_after(enabled, int'(refresh_cfg.zq_interval));
    while (open_from == 0) begin
      @(posedge tb.clk);
      open_from = edge_after(enabled, int'(refresh_cfg.zq_interval));
    end
    for (int r = 0; r < num_ranks && !missed; r++) begin
      for (int latch = 0; latch < 2 && !missed; latch++) begin
        longint unsigned late;
        longint unsigned seen_at;
        string step;
        step = $sformatf("ZQ %s of rank %0d", latch ? "latch" : "start", r);
        late_cycle(open_from, late_wait, late);
        seen_at = 0;
        while (tb.cycle < late + bound + 2000) begin
          if (latch) seen_at = first_from(late_zq_latch[0][r], open_from);
          else seen_at = first_from(late_zq_start[0][r], open_from);
          if (seen_at != 0) break;
          @(posedge tb.clk);
        end

        // Keep a second sequence away once the first has started
        if (r == 0 && latch == 0 && seen_at != 0) begin
          reg_write(REG_REF_ZQ_INTERVAL, APB_DATA_W'(ZQ_INTERVAL_FAR));
          guard.zq_interval = ZQ_INTERVAL_FAR;
        end
        if (seen_at == 0) begin
          note($sformatf("%s: not on the DFI %0d cycles after it was late (open from cycle %0d, late in cycle %0d)",
                         step, tb.cycle - late, open_from, late));
          check(0, $sformatf("%s never reached the DFI under unbroken audio, late since cycle %0d, bound %0d cycles",
                             step, late, bound));
          missed = 1;
        end else if (seen_at < late) begin
          note($sformatf("%s: on the DFI in cycle %0d, %0d cycles before it was late", step, seen_at, late - seen_at));
          steps++;
          passed_at.push_back(seen_at - DECISION_TO_DFI);
          open_from = seen_at - DECISION_TO_DFI;
        end else begin
          note($sformatf("%s: late in cycle %0d, on the DFI in cycle %0d, %0d cycles after it was late (bound %0d)",
                         step, late, seen_at, seen_at - late, bound));
          check(seen_at - late <= longint'(bound), $sformatf("%s reached the DFI %0d cycles after it was late, bound %0d",
                                                             step, seen_at - late, bound));
          if (seen_at - late > worst) worst = seen_at - late;
          steps++;
          passed_at.push_back(seen_at - DECISION_TO_DFI);
          open_from = seen_at - DECISION_TO_DFI;
        end
      end
    end
    audio_end();
    audio_split(worst_passed, worst_other, passed, others);
    for (int c = 1; c < num_channels; c++) begin
      note($sformatf("channel %0d, without audio: %0d ZQ starts and %0d latches on rank 0", c,
                     late_zq_start[c][0].size(), late_zq_latch[c][0].size()));
    end
    note($sformatf("%0d of %0d ZQ steps of channel 0 on the DFI, %0d audio reads outstanding at a ZQ step, %0d others",
                   steps, 2 * num_ranks, passed, others));
    measure("ZQ steps of channel 0 on the DFI under unbroken audio", real'(steps), "steps", ">=",
            real'(2 * num_ranks));
    if (steps > 0) measure("longest time from a late ZQ step to the DFI", real'(worst), "cycles", "<=", real'(bound));
    measure("worst latency of audio reads that no late ZQ step passed", real'(worst_other), "cycles", "<=",
            real'(AUDIO_LATENCY_BOUND));
    if (passed > 0) note($sformatf("worst latency of audio reads outstanding at a ZQ step: %0d cycles", worst_passed));
    check(worst_other <= AUDIO_LATENCY_BOUND, $sformatf("an audio read that no ZQ step passed took %0d cycles",
                                                        worst_other));
    require_clean("after ZQ calibration under audio");
  endtask

  // MR4 poll under unbroken audio

  // Wait for the polls of every rank of channel 0 that fell due in one
  // cycle, and judge each from the latest cycle in which it can be late. A
  // rank whose poll of the round before was still waiting when this one fell
  // due owes it once more, and its count starts again in the cycle after
  // that MRR was decided, so its MRR is searched after that one and its own
  // late cycle counts from there. The first one decided held the late window
  // first. Each later one counts its last 1,024 ticks only once the one
  // before it is decided, so it is late no earlier than that.
  task late_round(longint unsigned due, longint unsigned late, int late_wait, int bound,
                  output longint unsigned seen[MAX_RANKS], output longint unsigned judged[MAX_RANKS],
                  output longint unsigned own_late[MAX_RANKS]);
    longint unsigned deadline;
    longint unsigned freed;
    longint unsigned from[MAX_RANKS];
    bit done[MAX_RANKS];
    bit all;
    deadline = late;
    freed = 0;
    for (int r = 0; r < MAX_RANKS; r++) begin
      from[r] = due;
      own_late[r] = late;
      if (r >= num_ranks) continue;
      if (round_mrr[r] >= due) begin
        from[r] = round_mrr[r] + 1;
        late_cycle(round_mrr[r] - DECISION_TO_DFI, late_wait, own_late[r]);
        note($sformatf("rank %0d still owed its poll of the round before when this one fell due, so its count starts in cycle %0d",
                       r, round_mrr[r] - DECISION_TO_DFI + 1));
      end
      if (own_late[r] > deadline) deadline = own_late[r];
      if (round_mrr[r] >= due && round_mrr[r] - DECISION_TO_DFI > freed) freed = round_mrr[r] - DECISION_TO_DFI;
    end
    deadline += bound + 2000 + (num_ranks - 1) * (LATE_WINDOW_TICKS * TICK_CYCLES + bound);
    do begin
      all = 1;
      for (int r = 0; r < num_ranks; r++) begin
        seen[r] = first_from(late_mrr[0][r], from[r]);
        if (seen[r] == 0) all = 0;
      end
      if (!all) @(posedge tb.clk);
    end while (!all && tb.cycle < deadline);
    for (int r = 0; r < MAX_RANKS; r++) begin
      done[r] = 0;
      judged[r] = own_late[r];
    end
    for (int k = 0; k < num_ranks; k++) begin
      int next;
      next = -1;
      for (int r = 0; r < num_ranks; r++)
        if (!done[r] && seen[r] != 0 && (next < 0 || seen[r] < seen[next])) next = r;
      if (next < 0) break;
      done[next] = 1;
      round_mrr[next] = seen[next];
      if (freed != 0) begin
        longint unsigned handed;

        // A poll decided before the window could come back to it was not
        // late by its count, and counts from now
        handed = edge_after(freed, LATE_WINDOW_TICKS);
        handed = (handed == 0) ? tb.cycle : handed + LATE_CROSSING;
        if (handed > judged[next]) judged[next] = handed;
      end
      freed = seen[next] - DECISION_TO_DFI;
    end
  endtask

  // Three polls fall due under unbroken audio, each on its own grid point
  // of the poll interval from initialization. A poll is late
  // escalate_wait and 2,048 open ticks after it fell due.
  task test_poll_late_audio();
    timing_t t;
    int bound;
    int polls;
    int late_wait;
    int late_count;
    int passed;
    int others;
    longint unsigned enabled;
    longint worst;
    longint unsigned worst_passed;
    longint unsigned worst_other;
    t = timing_at_point(TIMING_DEFAULT, 0);
    bound = poll_miss_bound(t);
    late_wait = int'(refresh_cfg.escalate_wait) + LATE_EXTRA_TICKS;
    enabled = init_done_cycle + 2;
    polls = 3;
    foreach (round_mrr[r]) round_mrr[r] = 0;
    watch_dfi();
    note($sformatf("MR4 polled every %0d ticks, escalation after %0d ticks, a poll is late after %0d open ticks, bound %0d cycles (c %0d, F %0d, %0d rank(s))",
                   refresh_cfg.temp_interval, refresh_cfg.escalate_wait, late_wait, bound, late_c(t), late_f(t),
                   num_ranks));
    audio_begin();
    worst = -1000000;
    late_count = 0;
    for (int k = 1; k <= polls; k++) begin
      longint unsigned late;
      longint unsigned due;
      longint unsigned seen[MAX_RANKS];
      longint unsigned judged[MAX_RANKS];
      longint unsigned own_late[MAX_RANKS];
      late_cycle(enabled, k * int'(refresh_cfg.temp_interval) + late_wait, late);
      due = edge_after(enabled, k * int'(refresh_cfg.temp_interval));
      late_round(due, late, late_wait, bound, seen, judged, own_late);
      for (int r = 0; r < num_ranks; r++) begin
        longint waited;
        if (seen[r] == 0) begin
          check(0, $sformatf("poll %0d of rank %0d not on the DFI %0d cycles after it was late, bound %0d", k, r,
                             tb.cycle - judged[r], bound));
          continue;
        end
        waited = longint'(seen[r]) - longint'(judged[r]);
        note($sformatf("poll %0d of rank %0d: due in cycle %0d, late in cycle %0d at the latest, on the DFI %0d cycles later (bound %0d)",
                       k, r, due, judged[r], waited, bound));
        check(waited <= longint'(bound), $sformatf("poll %0d of rank %0d reached the DFI %0d cycles after it was late, bound %0d",
                                                   k, r, waited, bound));
        if (waited > worst) worst = waited;
        if (seen[r] + TICK_CYCLES >= own_late[r]) late_count++;
        passed_at.push_back(seen[r] - DECISION_TO_DFI);
      end
    end

    // Let the reads that the last poll passed complete
    repeat (400) @(posedge tb.clk);
    audio_end();
    audio_split(worst_passed, worst_other, passed, others);
    note($sformatf("%0d late polls on channel 0, %0d audio reads outstanding at one, %0d others, guard passed %0d late polls",
                   late_count, passed, others, guard.late_polls));
    if (late_count > 0)
      measure("longest time from a late poll to its MRR on the DFI", real'(worst), "cycles", "<=", real'(bound));
    measure("worst latency of audio reads that no late poll passed", real'(worst_other), "cycles", "<=",
            real'(AUDIO_LATENCY_BOUND));
    if (passed > 0)
      measure("worst latency of audio reads outstanding at a late poll", real'(worst_passed), "cycles", "<=", 203.0);
    check(late_count == polls * num_ranks, $sformatf("%0d of %0d polls of channel 0 were late", late_count,
                                                     polls * num_ranks));
    check(worst_other <= AUDIO_LATENCY_BOUND, $sformatf("an audio read that no late poll passed took %0d cycles",
                                                        worst_other));
    check(worst_passed <= 203, $sformatf("an audio read that a late poll passed took %0d cycles, the specification gives 203",
                                         worst_passed));
    require_clean("after late polls under audio");
  endtask

  // Late poll between controller updates

  // Unbroken audio keeps every poll back until it is late, and forced
  // controller updates hold the channel about every 200 ticks, each one
  // closing the polls. A poll must still reach the DFI once it has been
  // open for the late wait. The deadline gives the holds as many ticks
  // again, far more than they take.
  task test_poll_late_ctrlupd();
    timing_t t;
    int bound;
    int late_wait;
    int requests;
    int missed;
    longint unsigned enabled;
    longint unsigned due;
    longint unsigned deadline;
    longint unsigned longest;
    real started_ns;
    t = timing_at_point(TIMING_DEFAULT, 0);
    bound = poll_miss_bound(t);
    late_wait = int'(refresh_cfg.escalate_wait) + LATE_EXTRA_TICKS;
    enabled = init_done_cycle + 2;
    watch_dfi();
    watch_ctrlupd();
    reg_write(REG_WINDOW_RESPONSE, APB_DATA_W'(window_response));
    guard.window_response = window_response;
    guard.ctrlupd_ticks = int'(init_cfg.ctrlupd_interval);
    phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0, 0, 2, 0, 0.0, 40.0);
    note($sformatf("MR4 polled every %0d ticks, a poll is late after %0d open ticks, controller updates every %0d ticks, bound %0d cycles after the late point",
                   refresh_cfg.temp_interval, late_wait, init_cfg.ctrlupd_interval, bound));
    audio_begin();
    started_ns = tb.now_ns;

    // Wait for the first poll to fall due, then for twice its late wait
    wait_edge(enabled, int'(refresh_cfg.temp_interval), due);
    note($sformatf("first poll due in cycle %0d", due));
    wait_edge(due, 2 * late_wait, deadline);
    deadline += longint'(bound);
    while (tb.cycle < deadline) @(posedge tb.clk);
    longest = longest_request_gap(started_ns, requests);
    note($sformatf("%0d controller update requests on channel 0 in %0.1f us of audio, longest %0d cycles apart",
                   requests, (tb.now_ns - started_ns) / 1000.0, longest));
    missed = 0;
    for (int r = 0; r < num_ranks; r++) begin
      longint unsigned seen;
      seen = first_from(late_mrr[0][r], due);
      if (seen == 0) begin
        note($sformatf("poll of rank %0d: due in cycle %0d, not on the DFI by cycle %0d", r, due, deadline));
        missed++;
      end else begin
        note($sformatf("poll of rank %0d: due in cycle %0d, on the DFI in cycle %0d", r, due, seen));
      end
    end
    audio_end();
    check(requests > 1, "no controller updates held the channel during the audio");
    check(missed == 0, $sformatf("%0d of %0d polls of channel 0 not decided %0d ticks after they fell due under unbroken audio with controller updates",
                                 missed, num_ranks, 2 * late_wait));
    require_clean("after polls between controller updates");
  endtask

  // Self-refresh entry of a switch under audio

  // A switch from 40 MHz at 4x goes through self-refresh, and the entry
  // waits while a rank has less than the limit lead plus tXSR left. With
  // tXSR at its largest value that lead is longer than the units from the
  // payment target to the limit, so the rank must refresh further before
  // the entry. Audio held at the real-time port during the entry must not
  // keep those refreshes back for good.
  task test_sw_sr_exit_lead_4x();
    timing_t slow;
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] debt;
    real stop_at;
    int fast;
    switch_setup(0);
    slow = timing_at_point(TIMING_DEFAULT, 3);
    slow.xsr = '1;
    commit_set(3, slow);
    note($sformatf("nominal sets, tXSR of %0d tCK at 40 MHz, readout of tREFI x0.25, switches in precharged idle",
                   slow.xsr));
    device_temperature(8'h05);
    stop_at = tb.now_ns + 20000.0;
    do begin
      wait_ns(500.0);
      count_shift(2, fast);
    end while (fast < num_channels * num_ranks && tb.now_ns < stop_at);
    check(fast == num_channels * num_ranks, "not every rank took the rate of 4x before the switches");
    run_switch(3, 0, 60000.0);

    // Keep audio waiting at the port through the next switch
    stream_start(0, 12);
    note("12 audio reads kept outstanding over every bank of channel 0 rank 0");
    repeat (2000) @(posedge tb.clk);
    run_switch(0, 1, 100000.0);
    reg_read(REG_SWITCH_STATUS, status);
    guard.in_switch = status[0];
    reg_read(REG_REF_STATUS, debt);
    note($sformatf("SWITCH_STATUS 0x%08h (step %0d), debt of channel 0 rank 0 is %0d", status, status[19:16],
                   $signed(debt[7:0])));

    // Stop here while the switch still runs, because the stream cannot drain
    if (status[0]) return;
    stream_stop();
    drain(40000);
    device_temperature(8'h03);
    wait_ns(10000.0);
  endtask

  // Late poll beside limit-class refresh

  // Edge index, counted from the enable, of the first edge after a cycle
  function int edge_index(longint unsigned enabled, longint unsigned cycle);
    return edges_between(enabled, cycle) + 1;
  endfunction

  // Reference edge that led to the last limit-class raise of a rank of
  // channel 0, as an index from the enable, or 0 when none was seen
  function int last_raise_edge(longint unsigned enabled);
    longint unsigned last;
    last = 0;
    for (int r = 0; r < num_ranks; r++)
      if (limit_raised[r].size() > 0 && limit_raised[r][$] > last) last = limit_raised[r][$];
    return (last == 0) ? 0 : edges_between(enabled, last - 6);
  endfunction

  // Read a new multiplier on every rank, and note for rank 0 of channel 0
  // the cycle in which the device model takes it and the cycles between
  // which REF_STATUS first shows it. The refresh unit counts at the new
  // multiplier from the first reference edge at or after the start of the
  // cycle three before the one in which it loads the value.
  task take_rate_noted(logic [7:0] code, int shift);
    real             unit_before;
    longint unsigned device_cycle;
    longint unsigned read_from;
    longint unsigned read_to;
    logic [APB_DATA_W-1:0] value;
    unit_before = tb.dev_refresh_unit_ns[0][0];
    device_cycle = 0;
    fork
      begin
        while (tb.dev_refresh_unit_ns[0][0] > 1.01 * tb.dev_refresh_trefi_ns / (8.0 * (2.0 ** shift)))
          @(posedge tb.clk);
        device_cycle = tb.cycle;
      end
    join_none
    device_temperature(code);
    read_from = tb.cycle;
    read_to = tb.cycle;
    do begin
      read_from = read_to;
      read_to = tb.cycle;
      reg_read(REG_REF_STATUS, value);
    end while (int'($signed(value[10:8])) != shift && tb.cycle < read_to + 100000);
    if (shift != 0) begin
      longint unsigned first_edge;
      longint unsigned last_edge;
      longint unsigned shown;
      shown = tb.cycle;
      while ((device_cycle == 0 || edge_after(shown - 4, 1) == 0) && tb.cycle < shown + 100000) @(posedge tb.clk);
      first_edge = edge_after(read_from - 4, 1);
      last_edge = edge_after(shown - 4, 1);
      note($sformatf("rank 0 of channel 0 at rate shift %0d: REF_STATUS showed it in the read of cycles %0d to %0d and not in the one from cycle %0d, so the unit counts at it from a reference edge in cycles %0d to %0d, and the device model took it in cycle %0d (unit %0.2f ns, before %0.2f ns)",
                     shift, read_to, shown, read_from, first_edge, last_edge, device_cycle, tb.dev_refresh_unit_ns[0][0],
                     unit_before));
    end
    wait_rate_shift(shift);
  endtask

  // The poll is read at the multiplier of the test with no audio, the
  // interval is then lengthened and the audio started. Each poll's
  // escalation wait is chosen so that it goes late at a chosen offset from
  // a limit-class refresh of rank 0 predicted from the last ones, while the
  // debt rides the limit lead.
  task test_poll_late_limit(int shift);
    int offsets[6] = '{0, -1, 1, -2, 2, -3};
    timing_t t;
    int bound;
    int base;
    int aimed_hits;
    int passed;
    int others;
    real period;
    longint unsigned enabled;
    longint unsigned worst;
    longint unsigned worst_passed;
    longint unsigned worst_other;
    longint unsigned early_polls;
    longint unsigned held_most;
    logic [APB_DATA_W-1:0] irq;
    t = timing_at_point(TIMING_DEFAULT, 0);
    bound = poll_miss_bound(t);
    enabled = init_done_cycle + 2;
    period = real'(refresh_cfg.refi_unit) / (16.0 * (2.0 ** shift));
    foreach (round_mrr[r]) round_mrr[r] = 0;
    watch_dfi();
    watch_limit();
    watch_left();

    // Read the multiplier of the test
    take_rate_noted((shift == 2) ? 8'h05 : 8'h03, shift);

    // Lengthen the interval half-way between two grid points, and find the
    // grid point from which the next poll counts
    while (edges_between(enabled, tb.cycle) % EARLY_POLL_INTERVAL != EARLY_POLL_INTERVAL / 2) @(posedge tb.clk);
    base = edges_between(enabled, tb.cycle) - EARLY_POLL_INTERVAL / 2;
    reg_write(REG_REF_TEMP_INTERVAL, APB_DATA_W'(LATE_POLL_INTERVAL));
    guard.temp_interval = LATE_POLL_INTERVAL;
    early_polls = tb.cycle;
    while (edges_between(enabled, tb.cycle) < base + EARLY_POLL_INTERVAL + 40) @(posedge tb.clk);
    if (first_from(late_mrr[0][0], early_polls) != 0) base += EARLY_POLL_INTERVAL;
    note($sformatf("rate shift %0d, unit %0.2f ticks, MR4 polled every %0d ticks from tick %0d, late poll bound %0d cycles",
                   shift, period, LATE_POLL_INTERVAL, base, bound));
    clear_left();
    audio_begin();

    worst = 0;
    aimed_hits = 0;
    held_most = 0;
    foreach (offsets[k]) begin
      int due_index;
      int escalate;
      int raise_edge;
      longint unsigned late;
      longint unsigned seen_at;
      longint unsigned due;
      bit waiting;
      bit raised;
      longint unsigned held;
      longint unsigned seen[MAX_RANKS];
      longint unsigned judged[MAX_RANKS];
      longint unsigned own_late[MAX_RANKS];
      longint unsigned last_seen;
      int aimed;
      due_index = base + (k + 1) * LATE_POLL_INTERVAL;

      // Aim the late edge at a predicted limit-class raise. The escalation
      // wait is read at the late compare, so it is written shortly before.
      while (edges_between(enabled, tb.cycle) < due_index + LATE_EXTRA_TICKS - 4) @(posedge tb.clk);
      raise_edge = last_raise_edge(enabled);
      escalate = 8 + k;
      if (raise_edge > 0) begin
        real predicted;
        predicted = real'(raise_edge);
        while (predicted < real'(due_index + LATE_EXTRA_TICKS + 8 - offsets[k])) predicted += period;
        escalate = int'($floor(predicted + 0.5)) + offsets[k] - due_index - LATE_EXTRA_TICKS;
      end
      reg_write(REG_REF_ESCALATE, APB_DATA_W'(escalate));
      guard.escalate_wait = escalate;
      late_cycle(enabled, due_index + escalate + LATE_EXTRA_TICKS, late);
      due = edge_after(enabled, due_index);
      late_round(due, late, escalate + LATE_EXTRA_TICKS, bound, seen, judged, own_late);

      // Judge the poll that went late first, which the escalation wait aimed.
      // With two ranks the other one waits for the late window, and a rank
      // that still owed its poll of the round before counts from that MRR.
      aimed = 0;
      for (int r = 1; r < num_ranks; r++) if (judged[r] < judged[aimed]) aimed = r;
      seen_at = seen[aimed];
      late = judged[aimed];
      if (seen_at == 0) begin
        check(0, $sformatf("poll %0d of rank %0d not on the DFI %0d cycles after it was late, bound %0d", k, aimed,
                           tb.cycle - late, bound));
        continue;
      end
      for (int r = 0; r < num_ranks; r++) begin
        if (seen[r] == 0) begin
          check(0, $sformatf("poll %0d of rank %0d not on the DFI %0d cycles after it was late, bound %0d", k, r,
                             tb.cycle - judged[r], bound));
          continue;
        end
        passed_at.push_back(seen[r] - DECISION_TO_DFI);
        if (r == aimed || seen[r] < judged[r]) continue;
        if (seen[r] - judged[r] > worst) worst = seen[r] - judged[r];
        check(seen[r] - judged[r] <= longint'(bound), $sformatf("poll %0d of rank %0d reached the DFI %0d cycles after it was late, bound %0d",
                                                              k, r, seen[r] - judged[r], bound));
      end

      // The poll can be late up to one tick before the estimate, and a
      // refresh that reaches the limit class behind the polls of the round
      // shows in the cycle after the last of them is decided
      last_seen = seen_at;
      for (int r = 0; r < num_ranks; r++) if (seen[r] > last_seen) last_seen = seen[r];
      waiting = 0;
      raised = 0;
      for (int r = 0; r < num_ranks; r++) begin
        if (limit_waiting(r, late - TICK_CYCLES)) waiting = 1;
        if (limit_raised_in(r, late - TICK_CYCLES, last_seen - DECISION_TO_DFI + 2)) raised = 1;
      end
      if (waiting || raised) aimed_hits++;

      // Let the refreshes held behind the poll land
      repeat (4 * late_c(t)) @(posedge tb.clk);
      held = 0;
      for (int r = 0; r < num_ranks; r++)
        if (longest_limit_wait(r, late - TICK_CYCLES, seen_at + 2 * late_c(t)) > held)
          held = longest_limit_wait(r, late - TICK_CYCLES, seen_at + 2 * late_c(t));
      if (held > held_most) held_most = held;
      note($sformatf("poll %0d: aimed %0d ticks from a limit-class raise, escalation %0d ticks, late in cycle %0d, MRR of rank %0d on the DFI %0d cycles later (bound %0d), limit-class refresh of channel 0 %s at lateness and %s while the poll waited, longest limit-class wait around the poll %0d cycles, least time left on rank 0 so far %0.1f ns, debt %0d",
                     k, offsets[k], escalate, late, aimed, longint'(seen_at) - longint'(late), bound,
                     waiting ? "waiting" : "not waiting", raised ? "raised" : "not raised", held, left_least[0][0],
                     tb.dev_refresh_debt[0][0]));
      if (seen_at >= late) begin
        if (seen_at - late > worst) worst = seen_at - late;
        check(seen_at - late <= longint'(bound), $sformatf("poll %0d reached the DFI %0d cycles after it was late, bound %0d",
                                                           k, seen_at - late, bound));
      end
    end
    reg_write(REG_REF_ESCALATE, APB_DATA_W'(refresh_cfg.escalate_wait));
    guard.escalate_wait = int'(refresh_cfg.escalate_wait);
    audio_end();
    audio_split(worst_passed, worst_other, passed, others);
    note($sformatf("%0d limit-class refreshes of rank 0 raised under audio, longest wait %0d cycles, %0d of %0d late polls met one, longest wait of one beside a late poll %0d cycles, %0d audio reads outstanding at a late poll, %0d others",
                   limit_raised[0].size(), longest_limit_wait(0, 0, tb.cycle), aimed_hits, $size(offsets), held_most,
                   passed, others));
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        note($sformatf("channel %0d rank %0d: highest device debt %0d against the limit %0d, least time left %0.1f ns, %0d refresh violations",
                       c, r, debt_most[c][r], refresh_cfg.postpone_limit, left_least[c][r],
                       tb.dev_refresh_violations[c]));
      end
    end
    measure("least device time left before the postponement limit beside late polls, device grace included",
            left_least[0][0], "ns", ">=", -refresh_grace_ns);
    measure("longest time from a late poll to its MRR on the DFI", real'(worst), "cycles", "<=", real'(bound));
    measure("worst latency of audio reads that no late poll passed", real'(worst_other), "cycles", "<=",
            real'(AUDIO_LATENCY_BOUND));
    if (passed > 0) note($sformatf("worst latency of audio reads outstanding at a late poll: %0d cycles", worst_passed));
    check(limit_raised[0].size() > 0, "no refresh of rank 0 reached the limit class under audio");
    check(aimed_hits > 0, "no late poll went late while a limit-class refresh of channel 0 waited");
    for (int c = 0; c < num_channels; c++)
      check(tb.dev_refresh_violations[c] == 0, $sformatf("device model on channel %0d saw the postponement limit passed %0d times",
                                                         c, tb.dev_refresh_violations[c]));
    check(worst_other <= AUDIO_LATENCY_BOUND, $sformatf("an audio read that no late poll passed took %0d cycles",
                                                        worst_other));
    read_irq_status(irq);
    note($sformatf("IRQ_STATUS 0x%08h", irq));
  endtask

endclass
