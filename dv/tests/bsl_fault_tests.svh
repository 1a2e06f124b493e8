// Fault cases seen at the ports

class bsl_fault_tests extends bsl_soak_tests;

  localparam int IRQ_REF_MISS = 10;

  // Short bursts that every port offers in refresh miss, and the cycles they
  // are given to complete, far above a fair share of a channel at 40 MHz
  localparam int MISS_BURSTS = 10;
  localparam int MISS_BOUND_CYCLES = 40000;

  // Cycles that a single-beat read is held at the port, past the 16-bit worst latency
  localparam int SATURATE_HOLD_CYCLES = 66000;
  localparam int LATENCY_MAX = 65535;

  // Idle time that lets refresh pull in, and the limits before and after the write
  localparam int PULLIN_IDLE_CYCLES = 3000;
  localparam int PULLIN_BEFORE = 3;
  localparam int PULLIN_AFTER = 1;

  // Random switches of the payment test, and the bursts the audio port keeps open
  localparam int PAY_SWITCHES = 10;
  localparam int PAY_AUDIO_OUTSTANDING = 3;

  // Register stages of the hold after the refresh is decided
  localparam int HOLD_STAGE_CYCLES = 4;

  // SWITCH_STATUS.STEP of the drain, and the cycles between the end of
  // the drain and the port's readies
  localparam logic [3:0] SWITCH_STEP_DRAIN = 4'd2;
  localparam int HOLD_DRAIN_CYCLES = 2;

  // PHY master windows inside a switch, in cycles of the point being left.
  // Eight cycles at 40 MHz count 64 against the reset MAX of 96.
  localparam int MASTER_WINDOW_CYCLES = 94;
  localparam int MASTER_SHORT_CYCLES = 8;
  localparam real BLACKOUT_LIMIT_US = 4.0;

  // Audio stream of the payment stream tests, on three banks and two rows of
  // rank 0 of channel 0. A burst is offered in 30% of the cycles in which
  // fewer than the limit are outstanding.
  localparam int STREAM_OFFER_PERCENT = 30;
  localparam int STREAM_BEATS_MAX = 32;
  localparam int STREAM_ROW = 700;
  localparam int STREAM_ROW_SPAN = 2048;
  localparam int STREAM_BANKS[3] = '{1, 4, 6};

  // A switch out of 40 MHz under the stream must end within the escalation
  // wait, the audio's 2,048 ticks after it and this much more. One that
  // does not stops the stream, and this much more is given for the switch
  // to end without it.
  localparam int STREAM_AUDIO_WAIT_TICKS = 2048;
  localparam real STREAM_MARGIN_NS = 40000.0;
  localparam real STREAM_AFTER_NS = 200000.0;

  // Real-time port holds of the current switch, before its clock step
  bit              hold_watching;
  int              hold_run;
  longint unsigned hold_start;
  int              hold_bursts[$];
  bsl_audio_guard::piece_t hold_pieces[$];
  longint unsigned hold_piece_last[$];
  int              hold_after_longest;
  int              hold_longest;
  int              hold_count;
  int              hold_over;
  int              hold_drain_exempt;
  bit              drain_step;
  longint unsigned hold_drain_end;
  longint unsigned hold_clock_step;
  longint unsigned hold_refresh_cycle;
  longint unsigned hold_pending_refresh[$];
  int              hold_pending_length[$];
  int              hold_pending_after[$];
  longint unsigned hold_pending_issued[$];
  longint unsigned hold_pending_end[$];
  int              hold_pending_point[$];
  int              hold_pending_bound[$];
  bit              pay_audio_long;
  bit              pay_traffic_on;

  // REFAB count of every rank of channel 0
  bit              refab_watching;
  int              refab_seen[MAX_RANKS];

  // First rise of the PHY master request after a mark
  bit              master_watching;
  longint unsigned master_req_rise;
  longint unsigned switch_write_cycle;

  // Audio stream and its port holds in each switch
  bit              stream_on;
  int              stream_outstanding;
  int              stream_offered;
  bit              stream_watching;
  int              stream_run;
  real             stream_run_from_ns;
  int              stream_hold_longest;
  real             stream_hold_longest_ns;
  longint unsigned stream_held_cycles;
  longint unsigned stream_switch_cycles;
  int              stream_debt_most;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  function bit fault_test(string base);
    return starts_with(base, "fault_");
  endfunction

  // Cycles that a hold of the real-time port may last after the held audio
  // has issued its last column command, from the set in force
  function int hold_bound(timing_t t);
    int close;
    int refresh;
    close = most(int'(t.ras), int'(t.rcd) + most(int'(t.wr) + 8, int'(t.rtp) + 8)) + most(int'(t.rpab), int'(t.rppb));
    refresh = most(most(int'(t.rfcab), int'(t.rfcpb)), int'(t.pbr2pbr));
    return ceil_div(close + refresh, 4) + HOLD_STAGE_CYCLES;
  endfunction

  function int most(int a, int b);
    return (a > b) ? a : b;
  endfunction

  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    if (!fault_test(base)) return;
    power_up_mode = 1;
    refresh_check_mode = 1;
    case (base)
      "fault_ref_miss_traffic": begin
        refresh_cfg.enable = 1'b1;
        refresh_cfg.per_bank = 1'b1;
        refresh_cfg.temp_enable = 1'b0;
        refresh_cfg.refi_unit = 16'd64;
        refresh_grace_ns = crossing_grace(3);
      end
      "fault_pullin_write": begin
        refresh_cfg.per_bank = 1'b0;
        refresh_cfg.pullin_limit = 7'(PULLIN_BEFORE);
      end
      "fault_pay_hold", "fault_pay_hold_audio32": begin
        refresh_grace_ns = crossing_grace(3);
        pay_audio_long = base == "fault_pay_hold_audio32";
      end
      "fault_master_switch_40", "fault_master_switch_80", "fault_master_switch_40_short": begin
        refresh_grace_ns = crossing_grace(3);
      end
      "fault_pay_stream", "fault_pay_stream_one": begin
        refresh_grace_ns = crossing_grace(3);
        stream_outstanding = (base == "fault_pay_stream_one") ? 1 : 6;
      end
      default: ;
    endcase
  endfunction

  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "fault_ref_miss_traffic": test_ref_miss_traffic();
      "fault_lat_saturated":    test_lat_saturated();
      "fault_pay_hold", "fault_pay_hold_audio32": test_pay_hold();
      "fault_pullin_write":     test_pullin_write();
      "fault_master_switch_40": test_master_switch(3, 0, MASTER_WINDOW_CYCLES);
      "fault_master_switch_80": test_master_switch(2, 3, MASTER_WINDOW_CYCLES);
      "fault_master_switch_40_short": test_master_switch(3, 0, MASTER_SHORT_CYCLES);
      "fault_pay_stream", "fault_pay_stream_one": test_pay_stream();
      default: super.run_more(base, cycles, found);
    endcase
  endtask

  // Observation

  // Count the REFABs of every rank of channel 0 on the DFI
  task watch_refab();
    if (refab_watching) return;
    refab_watching = 1;
    fork
      forever begin
        @(posedge tb.clk);
        for (int p = 0; p < NUM_PHASES; p++) begin
          dfi_cmd_t cmd;
          cmd = tb.cmd[0][p];
          if (cmd.cmd == CMD_REFAB)
            for (int r = 0; r < num_ranks; r++) if (cmd.cs[r]) refab_seen[r]++;
        end
      end
    join_none
  endtask

  // Time every run of cycles in which port 0 has AWREADY and ARREADY both
  // low while a switch runs and before its clock step, and keep the audio
  // bursts that the port had accepted when it began. A hold that starts in
  // the drain lasts until the drain ends, so a run that ends as STEP leaves
  // the drain is a drain hold. The end of the drain is taken from STEP,
  // because the switch can go back to the payment from the precharge with
  // no PREA, SRE or clock request to mark it. A run that the clock step cuts
  // short is not judged. Any other run that lasts past the bound after its
  // audio has issued is a payment hold past its bound.
  task watch_holds();
    if (hold_watching) return;
    hold_watching = 1;
    fork
      forever begin
        bit held;
        @(posedge tb.clk);
        for (int c = 0; c < num_channels; c++)
          for (int p = 0; p < NUM_PHASES; p++)
            if (tb.cmd[c][p].cmd inside {CMD_REFAB, CMD_REFPB}) hold_refresh_cycle = tb.cycle;
        if (drain_step && tb.switch_step != SWITCH_STEP_DRAIN) hold_drain_end = tb.cycle;
        drain_step = tb.switch_step == SWITCH_STEP_DRAIN;
        if (after_stretch || tb.clkgen_busy) hold_clock_step = tb.cycle;
        held = switch_running && !after_stretch && masters[0].vif.aw_ready === 1'b0 &&
            masters[0].vif.ar_ready === 1'b0;
        if (held) begin
          if (hold_run == 0) begin
            hold_start = tb.cycle;
            hold_bursts.delete();
            hold_pieces = guard.waiting;
            hold_piece_last.delete();
            foreach (hold_pieces[i]) begin
              hold_piece_last.push_back(0);
              if (!(hold_pieces[i].burst inside {hold_bursts})) hold_bursts.push_back(hold_pieces[i].burst);
            end
          end
          hold_run++;
          note_held_columns();
        end else if (hold_run > 0) begin
          end_hold(tb.cycle - 1);
        end
        judge_holds();
      end
    join_none
  endtask

  // Keep the last column command on the DFI that can serve each held audio
  // piece. A best-effort command to the same block moves it later, which
  // only makes the check more lenient.
  function void note_held_columns();
    for (int c = 0; c < num_channels; c++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        dfi_cmd_t cmd;
        cmd = tb.cmd[c][p];
        if (!(cmd.cmd inside {CMD_RD, CMD_WR, CMD_MWR})) continue;
        foreach (hold_pieces[i]) begin
          if (hold_pieces[i].channel == c && hold_pieces[i].write == (cmd.cmd != CMD_RD) &&
              cmd.cs[hold_pieces[i].rank] && int'(cmd.bank) == hold_pieces[i].bank &&
              int'(cmd.col[9:5]) == hold_pieces[i].block)
            hold_piece_last[i] = tb.cycle;
        end
      end
    end
  endfunction

  // Count the held cycles after the last column command of the audio that
  // the port held when the hold began. The guard ends the wait of a piece
  // at its first column command, or at its response where it needs none.
  // Audio of either channel counts, because the ports do not show which
  // channel pays.
  function void end_hold(longint unsigned last_cycle);
    longint unsigned issued;
    issued = hold_start - 1;
    foreach (hold_bursts[i]) begin
      if (guard.burst_waiting(hold_bursts[i])) issued = last_cycle;
      else if (guard.gone_cycle.exists(hold_bursts[i]) && guard.gone_cycle[hold_bursts[i]] > issued)
        issued = guard.gone_cycle[hold_bursts[i]];
    end
    foreach (hold_piece_last[i])
      if (hold_piece_last[i] > issued && hold_piece_last[i] <= last_cycle) issued = hold_piece_last[i];
    hold_count++;
    if (hold_run > hold_longest) hold_longest = hold_run;
    hold_pending_after.push_back((last_cycle > issued) ? int'(last_cycle - issued) : 0);
    hold_pending_issued.push_back(issued);
    hold_pending_length.push_back(hold_run);
    hold_pending_end.push_back(last_cycle);
    hold_pending_point.push_back(point_now);
    hold_pending_refresh.push_back(hold_refresh_cycle);
    hold_pending_bound.push_back(hold_bound(timing));
    hold_run = 0;
  endfunction

  // Judge each hold once the cycles that mark a drain hold have passed
  function void judge_holds();
    while (hold_pending_length.size() != 0) begin
      if (hold_drain_end + HOLD_DRAIN_CYCLES >= hold_pending_end[0]) begin
        if (hold_pending_after[0] > hold_pending_bound[0]) begin
          hold_drain_exempt++;
          note($sformatf("switch %s: port 0 held %0d cycles up to the end of the drain", switch_label,
                         hold_pending_length[0]));
        end
      end else if (hold_clock_step + HOLD_DRAIN_CYCLES >= hold_pending_end[0]) begin
        if (hold_pending_after[0] > hold_pending_bound[0])
          note($sformatf("switch %s: port 0 held %0d cycles up to the clock step", switch_label,
                         hold_pending_length[0]));
      end else if (tb.cycle > hold_pending_end[0] + HOLD_DRAIN_CYCLES) begin
        if (hold_pending_after[0] > hold_after_longest) hold_after_longest = hold_pending_after[0];
        if (hold_pending_after[0] > hold_pending_bound[0]) begin
          hold_over++;
          check(0, $sformatf("switch %s: port 0 held %0d cycles in the payment at point %0d up to cycle %0d, %0d after the last column command of its audio in cycle %0d, bound %0d, last refresh on the DFI in cycle %0d",
                             switch_label, hold_pending_length[0], hold_pending_point[0], hold_pending_end[0],
                             hold_pending_after[0], hold_pending_issued[0], hold_pending_bound[0],
                             hold_pending_refresh[0]));
        end
      end else begin
        break;
      end
      void'(hold_pending_length.pop_front());
      void'(hold_pending_after.pop_front());
      void'(hold_pending_issued.pop_front());
      void'(hold_pending_end.pop_front());
      void'(hold_pending_point.pop_front());
      void'(hold_pending_refresh.pop_front());
      void'(hold_pending_bound.pop_front());
    end
  endfunction

  // Note the first rise of the PHY master request of channel 0 after the mark is cleared
  task watch_master_request();
    if (master_watching) return;
    master_watching = 1;
    fork
      begin
        logic prev;
        prev = 1'b0;
        forever begin
          @(posedge tb.clk);
          if (tb.phymstr_req[0] && !prev && master_req_rise == 0) master_req_rise = tb.cycle;
          prev = tb.phymstr_req[0];
        end
      end
    join_none
  endtask

  // Refresh miss

  // Reset timing set at 40 MHz with REFI_UNIT 64: rfcab is above eight units,
  // so no mode keeps pace and REF_MISS rises. Every port then offers short
  // bursts, which must complete while the channel stays in refresh miss. The
  // device model's accounting is off at 40 MHz, because the DRAM cannot be
  // refreshed in time there.
  task test_ref_miss_traffic();
    bit seen_bit;
    logic [APB_DATA_W-1:0] status;
    bsl_axi_txn bursts[$];
    longint unsigned offered;
    longint unsigned waited;
    int refab_before[MAX_RANKS];
    int done;
    init_if_needed();
    watch_refab();
    set_point(0, 0, 2);
    set_point(3, 0, 2);
    reg_write(REG_IRQ_ENABLE, irq_enable | (32'h1 << IRQ_REF_MISS));
    clear_irq('1);

    // Move to 40 MHz with the reset set in its slot. The audio guard judges
    // refresh against the device model's accounting, so it stops with it.
    device_refresh_start(0);
    guard.enabled = 0;
    run_switch(3, 0, 60000.0);
    note($sformatf("rfcab %0d tCK at 40 MHz is %0.1f ns, eight units are %0.1f ns", timing.rfcab,
                   6.25 * real'(timing.rfcab), programmed_trefi_ns()));
    wait_irq_bit(IRQ_REF_MISS, 100000.0, seen_bit, status);
    note($sformatf("IRQ_STATUS 0x%08h", status));
    check(seen_bit, "REF_MISS not raised in IRQ_STATUS within 100 us");

    // Offer the bursts and wait for them
    for (int r = 0; r < MAX_RANKS; r++) refab_before[r] = refab_seen[r];
    offered = tb.cycle;
    for (int k = 0; k < MISS_BURSTS; k++) begin
      for (int p = 0; p < num_ports; p++) begin
        logic [AXI_ADDR_W-1:0] a;
        a = dram_addr(k % num_channels, (k / 2) % num_ranks, (p + k) % 8, 620 + k, 64 * p);
        if ((k + p) % 2 == 0) bursts.push_back(write_block(p, a, 64, k % 4));
        else bursts.push_back(read_block(p, a, 64, k % 4));
      end
    end
    note($sformatf("%0d bursts of 64 bytes offered, %0d on every port", bursts.size(), MISS_BURSTS));
    waited = 0;
    do begin
      @(posedge tb.clk);
      waited++;
      done = 0;
      foreach (bursts[i]) if (bursts[i].done) done++;
    end while (done < bursts.size() && waited < MISS_BOUND_CYCLES);
    note($sformatf("%0d of %0d bursts completed in %0d cycles (%0.1f us)", done, bursts.size(), waited,
                   25.0 * real'(waited) / 1000.0));
    for (int r = 0; r < num_ranks; r++) begin
      int refabs;
      int most;
      refabs = refab_seen[r] - refab_before[r];
      most = int'(waited) / ceil_div(int'(timing.rfcab), 4) + 1;
      note($sformatf("rank %0d of channel 0: %0d REFAB in those cycles, back to back at most %0d", r, refabs,
                     most));
      check(refabs <= most, $sformatf("rank %0d: %0d REFAB in %0d cycles, more than rfcab allows", r, refabs,
                                      waited));
    end
    check(done == bursts.size(), $sformatf("%0d of %0d bursts still open after %0d cycles in refresh miss",
                                           bursts.size() - done, bursts.size(), MISS_BOUND_CYCLES));
    if (done == bursts.size())
      measure("cycles for 10 bursts per port in refresh miss", real'(waited), "cycles", "<=",
              real'(MISS_BOUND_CYCLES));
  endtask

  // Worst-latency saturation

  // One single-beat read on every port with RREADY low for 66,000 cycles
  task test_lat_saturated();
    logic [APB_DATA_W-1:0] status;
    bsl_axi_txn reads[$];
    init_if_needed();
    counter_control(1, 0, 0);
    for (int p = 0; p < num_ports; p++) begin
      masters[p].r_hold = 1;
      reads.push_back(masters[p].read(dram_addr(0, 0, p, 640, 0), 0, 4, BURST_INCR, 1));
    end
    note($sformatf("one single-beat read on every port, RREADY low for %0d cycles", SATURATE_HOLD_CYCLES));
    repeat (SATURATE_HOLD_CYCLES) @(posedge tb.clk);
    foreach (masters[p]) masters[p].r_hold = 0;
    foreach (reads[i]) wait_done(reads[i], 5000);
    counter_control(0, 0, 1);

    // Read the worst latency and the status
    reg_read(REG_CNT_STATUS, status);
    note($sformatf("CNT_STATUS 0x%08h", status));
    for (int p = 0; p < num_ports; p++) begin
      logic [APB_DATA_W-1:0] worst;
      reg_read(counter_address(p, 0, 5), worst);
      note($sformatf("port %0d: CNT_LAT_MAX of reads %0d, SATURATED bit %0d reads %0b", p, worst[15:0], 2 * p,
                     status[8+2*p]));
      check(worst[15:0] == 16'(LATENCY_MAX), $sformatf("port %0d: CNT_LAT_MAX reads %0d, expected %0d", p,
                                                      worst[15:0], LATENCY_MAX));
      check(status[8+2*p], $sformatf("port %0d: CNT_STATUS.SATURATED bit %0d is 0 with the worst latency at %0d",
                                     p, 2 * p, LATENCY_MAX));
    end
  endtask

  // Switch payments with the reset set

  // Random bursts from the best-effort ports, and audio bursts of 16-byte
  // beats, up to four (two pieces) or reads up to 32 beats, with at most
  // three bursts open on the audio port
  task pay_traffic_start(logic [AXI_ADDR_W-1:0] base, int span);
    pay_traffic_on = 1;
    fork
      while (pay_traffic_on) begin
        for (int p = 1; p < num_ports; p++) begin
          if (masters[p].ar_q.size() + masters[p].aw_q.size() < 3)
            void'(random_burst(p, $urandom_range(1, 0), base, span, 16));
        end
        if (masters[0].reads_outstanding() + masters[0].writes_outstanding() < PAY_AUDIO_OUTSTANDING) begin
          logic [AXI_ADDR_W-1:0] a;
          bit write;
          int beats;
          write = $urandom_range(1, 0);
          beats = (pay_audio_long && !write) ? $urandom_range(32, 1) : $urandom_range(4, 1);
          a = base + AXI_ADDR_W'(16 * $urandom_range(span / 16 - 1, 0));
          if (a / 4096 != (a + 16 * beats - 1) / 4096) a = (a / 4096) * 4096;
          if (write) void'(write_block(0, a, 16 * beats, 1));
          else void'(read_block(0, a, 16 * beats, 1));
        end
        @(posedge tb.clk);
      end
    join_none
  endtask

  // Reset set in every slot, per-bank refresh at the reset settings, random
  // traffic and switches among random points with random MRW tables
  task test_pay_hold();
    logic [AXI_ADDR_W-1:0] base;
    base = 33'h0_0060_0000;
    init_if_needed();
    watch_holds();
    foreach (masters[p]) begin
      masters[p].max_reads = 4;
      masters[p].max_writes = 4;
    end
    note($sformatf("reset set at every point, hold bound %0d cycles after the held audio has issued, audio %s",
                   hold_bound(TIMING_DEFAULT),
                   pay_audio_long ? "reads up to 32 beats" : "bursts up to 4 beats"));
    pay_traffic_start(base, 16384);
    for (int k = 0; k < PAY_SWITCHES; k++) begin
      int target;
      repeat ($urandom_range(3000, 800)) @(posedge tb.clk);
      target = random_other_point();
      set_point(target, $urandom_range(1, 0), $urandom_range(8, 0), 2);
      run_switch(target, 0, 200000.0);
      note($sformatf("%0d port 0 holds so far, longest %0d cycles", hold_count, hold_longest));
    end
    pay_traffic_on = 0;
    drain(100000);
    if (point_now != 0) run_switch(0, 0, 200000.0);
    note($sformatf("%0d holds of port 0 in switches, longest %0d cycles, %0d up to a drain end", hold_count,
                   hold_longest, hold_drain_exempt));
    note($sformatf("%0d payment holds past the bound, longest payment hold %0d cycles after its audio, bound %0d",
                   hold_over, hold_after_longest, hold_bound(TIMING_DEFAULT)));
    measure("payment holds of port 0 past the bound", real'(hold_over), "holds", "<=", 0.0);
  endtask

  // Switch payments under an audio stream

  // Offer random audio bursts on port 0, reads and writes in turn, to three
  // banks and two rows of rank 0 of channel 0
  task stream_start();
    stream_on = 1;
    fork
      while (stream_on) begin
        if (masters[0].reads_outstanding() + masters[0].writes_outstanding() < stream_outstanding &&
            $urandom_range(99, 0) < STREAM_OFFER_PERCENT) begin
          logic [AXI_ADDR_W-1:0] row_base;
          row_base = dram_addr(0, 0, STREAM_BANKS[$urandom_range(2, 0)], STREAM_ROW + $urandom_range(1, 0), 0);
          void'(random_burst(0, stream_offered % 2 == 0, row_base, STREAM_ROW_SPAN, STREAM_BEATS_MAX));
          stream_offered++;
        end
        @(posedge tb.clk);
      end
    join_none
  endtask

  // Time the runs of cycles in which port 0 has AWREADY and ARREADY both low
  // while a switch runs, and keep the highest debt of the stream's rank by
  // the device model
  task watch_stream_holds();
    if (stream_watching) return;
    stream_watching = 1;
    fork
      forever begin
        @(posedge tb.clk);
        if (!switch_running) begin
          stream_run = 0;
          continue;
        end
        stream_switch_cycles++;
        if (tb.dev_refresh_debt[0][0] > stream_debt_most) stream_debt_most = tb.dev_refresh_debt[0][0];
        if (masters[0].vif.aw_ready === 1'b0 && masters[0].vif.ar_ready === 1'b0) begin
          if (stream_run == 0) stream_run_from_ns = tb.now_ns;
          stream_run++;
          stream_held_cycles++;
          if (stream_run > stream_hold_longest) stream_hold_longest = stream_run;
          if (tb.now_ns - stream_run_from_ns > stream_hold_longest_ns)
            stream_hold_longest_ns = tb.now_ns - stream_run_from_ns;
        end else begin
          stream_run = 0;
        end
      end
    join_none
  endtask

  // Run one switch under the stream and judge its time from the request to
  // SWITCH_STATUS idle. Return late when the bound has passed, after the
  // stream has stopped and the switch has ended without it.
  task stream_switch(int target, real bound_ns, output real took_ns, output bit late);
    int debt_before;
    int debt_after;
    real started_ns;
    real released_ns;
    late = 0;
    read_debt(0, 0, debt_before);
    stream_hold_longest = 0;
    stream_hold_longest_ns = 0.0;
    stream_held_cycles = 0;
    stream_switch_cycles = 0;
    stream_debt_most = -128;
    started_ns = tb.now_ns;
    fork
      run_switch(target, 0, bound_ns + STREAM_AFTER_NS);
      begin
        while (!switch_running) @(posedge tb.clk);
        while (switch_running && tb.now_ns < started_ns + bound_ns) @(posedge tb.clk);
        released_ns = tb.now_ns;
        if (switch_running) begin
          late = 1;
          stream_on = 0;
          check(0, $sformatf("switch %s still busy %0.1f us after its request under the audio stream, in step %0d with a debt of %0d on channel 0 rank 0 by the device model",
                             switch_label, bound_ns / 1000.0, tb.switch_step, tb.dev_refresh_debt[0][0]));
          note($sformatf("audio stream stopped with %0d bursts open on port 0",
                         masters[0].reads_outstanding() + masters[0].writes_outstanding()));
          while (switch_running) @(posedge tb.clk);
          released_ns = tb.now_ns;
          note($sformatf("switch ended %0.1f us after the stream stopped", (released_ns - started_ns - bound_ns) / 1000.0));
        end
      end
    join
    took_ns = released_ns - started_ns;
    read_debt(0, 0, debt_after);
    note($sformatf("switch %s took %0.1f us (bound %0.1f us), port 0 held at most %0d cycles (%0.2f us) and in %0d of %0d cycles, debt of channel 0 rank 0 %0d at the request, up to %0d by the device model, %0d after",
                   switch_label, took_ns / 1000.0, bound_ns / 1000.0, stream_hold_longest,
                   stream_hold_longest_ns / 1000.0, stream_held_cycles, stream_switch_cycles, debt_before,
                   stream_debt_most, debt_after));
  endtask

  // Reset set in every slot and the reset refresh settings. Switches from
  // point 3 to the other points and back while port 0 keeps a stream of
  // audio bursts open on one rank.
  task test_pay_stream();
    real bound_ns;
    real took_ns;
    real worst_ns;
    bit late;
    int targets[$] = '{0, 1, 2};
    bound_ns = REF_TICK_NS * real'(int'(refresh_cfg.escalate_wait) + STREAM_AUDIO_WAIT_TICKS)
        + STREAM_MARGIN_NS;
    init_if_needed();
    watch_stream_holds();
    for (int p = 0; p < NUM_POINTS; p++) set_point(p, $urandom_range(1, 0), $urandom_range(8, 0), 6);
    run_switch(3, 0, 60000.0);

    // Start the stream and let it settle at 40 MHz
    note($sformatf("audio stream of %0d open bursts on rank 0 of channel 0, switch bound %0.1f us",
                   stream_outstanding, bound_ns / 1000.0));
    stream_start();
    repeat ($urandom_range(3000, 800)) @(posedge tb.clk);

    // Leave 40 MHz for each other point, then for a random one
    targets.shuffle();
    targets.push_back($urandom_range(2, 0));
    worst_ns = 0.0;
    foreach (targets[k]) begin
      stream_switch(targets[k], bound_ns, took_ns, late);
      if (took_ns > worst_ns) worst_ns = took_ns;
      if (late) break;
      repeat ($urandom_range(3000, 800)) @(posedge tb.clk);
      stream_switch(3, bound_ns, took_ns, late);
      if (late) break;
      repeat ($urandom_range(3000, 800)) @(posedge tb.clk);
    end

    // Stop the stream and report
    stream_on = 0;
    drain(100000);
    note($sformatf("%0d audio bursts offered", stream_offered));
    measure("longest switch out of 40 MHz under the audio stream", worst_ns / 1000.0, "us", "<=",
            bound_ns / 1000.0);
  endtask

  // Pull-in limit lowered while refresh runs

  // Tell the device models new refresh limits without restarting their accounting
  task device_refresh_limits(int postpone, int pullin);
    tb.dev_refresh_postpone <= postpone;
    tb.dev_refresh_pullin <= pullin;
    tb.dev_limits_load <= 1'b1;
    @(posedge tb.clk);
    tb.dev_limits_load <= 1'b0;
  endtask

  // All-bank refresh with PULLIN_LIMIT 3 takes each REFAB at a debt of 6, so
  // the credit is 2 just after it. The limit is lowered to 1 at that moment.
  task test_pullin_write();
    int credit_most;
    int debt;
    real stop_at;
    init_if_needed();
    repeat (PULLIN_IDLE_CYCLES) @(posedge tb.clk);
    stop_at = tb.now_ns + 20000.0;
    do read_debt(0, 0, debt);
    while (debt > -2 && tb.now_ns < stop_at);
    credit_most = -debt;
    note($sformatf("channel 0 rank 0: credit %0d after %0d idle cycles", credit_most, PULLIN_IDLE_CYCLES));
    check(credit_most >= 2, $sformatf("credit never reached 2 within 20 us after %0d idle cycles",
                                      PULLIN_IDLE_CYCLES));

    // Lower the pull-in limit with refresh still enabled
    note($sformatf("REF_LIMITS written with PULLIN_LIMIT %0d, credit up to %0d", PULLIN_AFTER, credit_most));
    refresh_cfg.pullin_limit = 7'(PULLIN_AFTER);
    reg_write(REG_REF_LIMITS, {1'b0, refresh_cfg.window_threshold, 1'b0, refresh_cfg.switch_threshold, 1'b0,
                               refresh_cfg.pullin_limit, 1'b0, refresh_cfg.postpone_limit});

    // Give the device models the new limit once a refresh decided before the write has reached the DFI
    repeat (4) @(posedge tb.clk);
    device_refresh_limits(int'(refresh_cfg.postpone_limit), PULLIN_AFTER);

    // Run idle, then with traffic, then idle again
    repeat (PULLIN_IDLE_CYCLES) @(posedge tb.clk);
    traffic_begin(4);
    repeat (4 * PULLIN_IDLE_CYCLES) @(posedge tb.clk);
    traffic_end();
    drain(40000);
    repeat (PULLIN_IDLE_CYCLES) @(posedge tb.clk);
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        read_debt(c, r, debt);
        note($sformatf("channel %0d rank %0d: debt %0d at the end", c, r, debt));
        check(-debt <= PULLIN_AFTER, $sformatf("channel %0d rank %0d: credit %0d above the new limit %0d", c, r,
                                               -debt, PULLIN_AFTER));
      end
    end
  endtask

  // PHY master window inside a switch

  // The PHY raises its master request as a switch from one point to another
  // starts, and drops it a number of cycles of the point being left after
  // the acknowledge. Inside a switch the window counts the divider of the
  // point in force each cycle, so it is taken back with a WINDOW error in
  // the first cycle whose count reaches PHY_MASTER.MAX.
  task test_master_switch(int from_point, int to_point, int window_cycles);
    real window_ns;
    int grants_before;
    int divider;
    int ack_most;
    bit overrun;
    logic [APB_DATA_W-1:0] status;
    logic [7:0] info;
    logic [1:0] channel;
    divider = 1 << from_point;
    window_ns = real'(window_cycles) * 3.125 * real'(divider);
    ack_most = ceil_div(int'(init_cfg.master_max), divider) + 1;
    overrun = window_cycles * divider >= int'(init_cfg.master_max);
    switch_setup(0);
    phy_setup('1, 1000.0, 8'h00, 8'h00, 2000.0);
    watch_windows();
    watch_master_request();
    traffic_begin(4);
    run_switch(from_point, 0, 60000.0);
    repeat (2000) @(posedge tb.clk);
    clear_irq(32'h1 << IRQ_WINDOW);

    // Start the switch and raise the request with the SWITCH_CTRL write
    grants_before = mstr_ack_rises;
    master_req_rise = 0;
    note($sformatf("switch %0d->%0d with a PHY master request of %0d cycles (%0.1f ns, %0d at 320 MHz) raised at its start, MAX %0d",
                   from_point, to_point, window_cycles, window_ns, window_cycles * divider, init_cfg.master_max));
    fork
      run_switch(to_point, 1, 60000.0);
      begin
        @(posedge tb.clk iff (apb_vif.psel && !apb_vif.penable && apb_vif.pwrite &&
                              apb_vif.paddr == REG_SWITCH_CTRL));
        phy_request_master(1, window_ns);
      end
      begin
        @(posedge tb.clk iff (apb_vif.psel && apb_vif.penable && apb_vif.pready && apb_vif.pwrite &&
                              apb_vif.paddr == REG_SWITCH_CTRL));
        switch_write_cycle = tb.cycle;
      end
    join
    traffic_end();
    drain(40000);
    if (point_now != 0) run_switch(0, 0, 60000.0);

    // Check the window, its error and the blackout
    note($sformatf("SWITCH_CTRL write ended in cycle %0d, PHY master request rose in cycle %0d", switch_write_cycle,
                   master_req_rise));
    check(mstr_ack_rises > grants_before, "PHY master window not granted in the switch");
    note($sformatf("PHY master acknowledge from cycle %0d to %0d, %0d cycles, at most %0d", mstr_ack_rise,
                   mstr_ack_fall, mstr_ack_fall - mstr_ack_rise, ack_most));
    reg_read(REG_IRQ_STATUS, status);
    if (overrun) begin
      check(status[IRQ_WINDOW], $sformatf("no WINDOW error for a window of %0d cycles at 320 MHz, MAX %0d",
                                          window_cycles * divider, init_cfg.master_max));
      read_error_info(ERR_SOURCE_WINDOW, info, channel);
      note($sformatf("WINDOW capture: channel %0d, window %0d", channel, info));
      check(channel == 2'd0 && info == 8'd2, $sformatf(
            "WINDOW capture names channel %0d window %0d, expected channel 0 window 2 (PHY master)", channel, info));
      check(mstr_ack_fall - mstr_ack_rise == longint'(ack_most), $sformatf(
            "PHY master acknowledge high for %0d cycles, expected %0d", mstr_ack_fall - mstr_ack_rise, ack_most));
    end else begin
      check(!status[IRQ_WINDOW], $sformatf("WINDOW error raised by a window of %0d cycles at 320 MHz, MAX %0d",
                                           window_cycles * divider, init_cfg.master_max));
      check(mstr_ack_fall - mstr_ack_rise <= longint'(ack_most), $sformatf(
            "PHY master acknowledge high for %0d cycles, at most %0d", mstr_ack_fall - mstr_ack_rise, ack_most));
    end
    clear_irq(32'h1 << IRQ_WINDOW);
    check(blackout_last_ns >= 0.0, "no blackout measured for the switch");
    note($sformatf("blackout of the switch %0d->%0d with the window: %0.3f us", from_point, to_point,
                   blackout_last_ns / 1000.0));
    check(blackout_last_ns <= 1000.0 * BLACKOUT_LIMIT_US, $sformatf(
          "blackout %0.3f us, limit %0.1f us", blackout_last_ns / 1000.0, BLACKOUT_LIMIT_US));
    measure("switch blackout with a PHY master window", blackout_last_ns / 1000.0, "us", "<=", BLACKOUT_LIMIT_US);
  endtask

endclass
