// Refresh unit testbench

module tb_refresh
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int NUM_RANKS = 2
);

  timeunit 1ns;
  timeprecision 1ps;

  // Debt is modelled in quarter-sixteenths of a reference tick, so every rate
  // shift from -2 to 2 divides exactly
  localparam longint TICK_Q = 64;
  localparam int ACK_DELAY_MAX = 4;
  // Cycles from an MRR's acknowledge to its readout, as the channel's
  // datapath takes them at every point
  localparam int MRR_DELAY = 14;
  // Units before the postponement limit over which the leads are compared
  // exactly
  localparam int LEAD_UNITS = 32;

  logic                                  clk;
  logic                                  rst_n;
  refresh_cfg_t                          cfg;
  temp_entry_t [TEMP_ENTRIES-1:0]        temp_table;
  logic        [3:0]                     ref_ticks;
  logic                                  enable;
  timing_t                               timing;
  logic        [POINT_W-1:0]             point;
  logic                                  pay_switch;
  logic                                  pay_window;
  logic                                  window_late;
  logic                                  switch_ready;
  logic                                  window_ready;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] bank_queued;
  logic                                  audio_pending;
  logic        [MAX_RANKS-1:0]           rank_sr;
  logic        [MAX_RANKS-1:0]           srx;
  logic        [MAX_RANKS-1:0]           sr_want;
  logic        [MAX_RANKS-1:0]           round_done;
  logic        [MAX_RANKS-1:0]           wake;
  maint_req_t                            req;
  logic                                  ack;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] limit_banks;
  logic                                  switch_sr;
  mrr_data_t                             mrr;
  refresh_status_t                       status;
  err_event_t                            err_range;
  err_event_t                            err_miss;

  bsl_refresh #(
    .NUM_RANKS(NUM_RANKS)
  ) u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_cfg           (cfg),
    .i_temp_table    (temp_table),
    .i_ref_ticks     (ref_ticks),
    .i_enable        (enable),
    .i_timing        (timing),
    .i_point         (point),
    .i_pay_switch    (pay_switch),
    .i_pay_self_refresh(1'b0),
    .i_pay_window    (pay_window),
    .i_window_late   (window_late),
    .o_switch_ready  (switch_ready),
    .o_switch_sr     (switch_sr),
    .o_window_ready  (window_ready),
    .i_bank_queued   (bank_queued),
    .i_bank_ready    ('1),
    .i_audio_pending (audio_pending),
    .i_audio_wake    (1'b0),
    .i_audio_banks   ('0),
    .i_rank_sr       (rank_sr),
    .i_srx           (srx),
    .i_sr_want       (sr_want),
    .o_round_done    (round_done),
    .o_wake          (wake),
    .o_req           (req),
    .i_ack           (ack),
    .o_limit_banks   (limit_banks),
    .i_mrr           (mrr),
    .o_status        (status),
    .o_err_range     (err_range),
    .o_err_miss      (err_miss),
    .o_err_refresh_miss()
  );

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  // Stimulus knobs
  // The reference ticks per cycle of a 40 MHz point average 0.6
  int          tick_max;
  int          ack_delay_max;
  // Audio bursts start in this many of every thousand cycles
  int          audio_per_mille;
  bit          model_on;
  // Hold every command to a rank for tRFCab after its REFAB
  bit          hold_rfcab;
  // Reference ticks at the real rate of the point, 0.0768 * 2 ** point a cycle
  bit          real_ticks;
  int          tick_fraction;
  // Decide a late item, and the next limit refresh of each rank after it,
  // as late as the specification allows
  bit          slow_late;
  // Decide every limit-class request as late as the specification allows
  bit          slow_limit;
  logic [MAX_RANKS-1:0] slow_ranks;
  maint_req_t  prev_req_q;
  bit          prev_ack_q;
  int          slow_left;
  int          late_refreshes;
  longint      least_left_q;
  logic [7:0]  code [MAX_RANKS];
  // Ranks left in refresh miss on purpose, whose debt may pass the limit and
  // which count as ready for a switch, a window and self-refresh entry
  logic [MAX_RANKS-1:0] miss_ranks;
  int          limit_rank_count [MAX_RANKS];
  // Cycles left in the rest of a rank in refresh miss after its REFAB, and
  // whether the request of the next cycle is built inside it
  int          rest_left [MAX_RANKS];
  bit          built_rest [MAX_RANKS];
  // Hold every decision, and the ranks left over a postponement limit that
  // a write lowered, with the cycle of that write
  bit          hold_ack;
  logic [MAX_RANKS-1:0] over_limit;
  longint      over_cycle;
  // Pull-in limit that built the request now presented, and the one that
  // a decision keeps: a refresh presented in the first cycle after a write
  // was built under the old limit and may still be decided under it
  int          built_pullin;
  int          decided_pullin;

  // Independent model
  int          accumulator [MAX_RANKS];
  int          debt [MAX_RANKS];
  int          shift [MAX_RANKS];
  int          built_debt [MAX_RANKS];
  int          built_acc [MAX_RANKS];
  int          built_shift [MAX_RANKS];
  int          built_rate [MAX_RANKS];
  maint_req_t  checked_req;
  bit          checked_ack;
  bit          held;
  bit          built_pay_switch;
  // A switch payment built in the last cycle of the payment, or held when
  // it ends, is still decided
  maint_req_t  switch_seen_req;
  bit          switch_seen_ack;
  bit          switch_held;
  bit          pay_switch_q;
  int          prior_debt [MAX_RANKS];
  int          prior_pullin;
  bit          built_sr [MAX_RANKS];
  // Limit class held while a switch pays, from the cycle in which the
  // rank's refresh reaches it until its debt is at or below the payment
  // level, and the ranks whose hold ended in the payment
  bit          built_hold [MAX_RANKS];
  bit          hold_ended [MAX_RANKS];
  int          held_limit_taken;
  int          drain_after_hold;
  // Cycles for which a rank has been clear of the self-refresh entry hold
  int          clear_cycles [MAX_RANKS];
  bit          built_enable;
  bit          built_audio;
  int          audio_after;
  bit          enable_seen;
  int          enable_age;
  logic [4:0]  sr_history [MAX_RANKS];
  // Split periods of each rank, timed in 1/48 of a 320 MHz cycle
  int          part [MAX_RANKS];
  int          carry [MAX_RANKS];
  bit          resumed [MAX_RANKS];
  bit          whole [MAX_RANKS];
  int          quiet_ticks;
  int          stretch_ticks;
  logic [NUM_BANKS-1:0] round_banks [MAX_RANKS];
  bit          round_owed [MAX_RANKS];
  bit          prior_round_owed [MAX_RANKS];
  bit          built_round [MAX_RANKS];
  int          debt_low [MAX_RANKS];
  int          debt_high [MAX_RANKS];
  int          refab_count [MAX_RANKS];
  int          refpb_count [MAX_RANKS];
  int          mrr_count [MAX_RANKS];
  int          zq_count [MAX_RANKS];
  longint      last_mrr [MAX_RANKS];
  bit          poll_wait [MAX_RANKS];
  bit          prior_poll;
  int          refab_switch_count;
  longint      longest_mrr_gap [MAX_RANKS];
  longint      ticks_total;
  int          zq_open;
  int          range_expected;
  int          miss_expected;
  int          range_seen;
  int          miss_seen;
  int          limit_count;
  int          limit_waits;
  int          audio_cycles;
  int          failures;
  int          failures_shown;
  longint      cycle;
  longint      queued_changed;
  longint      srx_cycle;
  longint      enabled_cycle;

  // Poll timer of each rank and the waits in ticks of the polls of ranks in
  // refresh miss
  bit          poll_started;
  longint      poll_clock;
  int          poll_count [MAX_RANKS];
  bit          poll_due [MAX_RANKS];
  int          miss_polls [MAX_RANKS];
  longint      longest_miss_wait [MAX_RANKS];

  // Ticks each poll has been due, and the waits of late polls
  int          poll_due_ticks [MAX_RANKS];
  longint      poll_late_cycle [MAX_RANKS];
  int          late_polls [MAX_RANKS];
  longint      longest_late_wait [MAX_RANKS];
  int          longest_poll_ticks [MAX_RANKS];

  // ZQ sequence as the settings place it, and the ticks its current step
  // has been due
  int          zq_clock;
  bit          zq_busy;
  int          zq_rank;
  bit          zq_latch;
  int          zq_step_ticks;
  int          zq_steps;
  int          longest_zq_step;
  // Cycles left in which a late item may hold the late window
  int          late_window_left;

  // Scheduler model
  maint_req_t  prev_req;
  int          rfcab_left [MAX_RANKS];
  logic [MAX_RANKS-1:0] rank_refreshing;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0] seen_queued;
  longint      req_since;
  int          mrr_rank [$];
  longint      mrr_due [$];

  task automatic fail(string text);
    failures++;
    if (failures <= failures_shown) $error("cycle %0d: %s", cycle, text);
  endtask

  function automatic int lowest_rank(logic [MAX_RANKS-1:0] cs);
    for (int r = 0; r < MAX_RANKS; r++) if (cs[r]) return r;
    return -1;
  endfunction

  // Rate shift a readout selects, -99 when no entry matches
  function automatic int table_shift(logic [7:0] readout, output bit out_of_range);
    out_of_range = 1'b0;
    for (int i = 0; i < TEMP_ENTRIES; i++) begin
      if (temp_table[i].valid
          && (readout & temp_table[i].mask) == (temp_table[i].match & temp_table[i].mask)) begin
        out_of_range = temp_table[i].out_of_range;
        return int'($signed(temp_table[i].shift));
      end
    end
    return -99;
  endfunction

  // Accumulator step per reference tick, 16 * 2 ** shift
  function automatic int tick_step(int rank);
    return shift[rank] >= 0 ? 16 << shift[rank] : 16 >> -shift[rank];
  endfunction

  // Tell whether the ticks of this cycle count for a rank, and carry the
  // normal-mode time of the periods split by the start, an SRE or an SRX.
  // A split period is worth its part, timed from the cycles with half a
  // cycle taken off where accrual stops and added where it starts, and
  // every other period of normal mode a whole tick (625). A single tick
  // counts only while the carry plus its worth is above zero, as decided in
  // the cycle before. Several ticks in one cycle always count in normal mode
  // and never in self-refresh.
  function automatic bit carry_step(int r);
    bit active;
    bit active_next;
    bit paused;
    bit paused_next;
    bit accrue;
    bit accrue_next;
    bit arrive;
    bit single;
    bit count;
    int cycle_time;
    int worth;
    int worth_next;
    active = enable_seen && enable_age >= 5 && cfg.enable;
    active_next = enable_seen && enable_age >= 4 && cfg.enable;
    paused = sr_history[r][4];
    paused_next = sr_history[r][3];
    accrue = active && !paused;
    accrue_next = active_next && !paused_next;
    arrive = ref_ticks != 0;
    single = ref_ticks == 1;
    if (paused) count = active && single && whole[r];
    else count = active && !(single && !whole[r]);
    worth = (resumed[r] || paused) ? part[r] : 625;
    if (active && arrive) carry[r] += worth - (count ? 625 : 0);
    if (carry[r] > 4095) carry[r] = 4095;
    if (carry[r] < -4095) carry[r] = -4095;
    cycle_time = 48 << point;
    if (arrive) part[r] = 0;
    if (accrue) part[r] += cycle_time;
    if (accrue_next && !accrue) part[r] += cycle_time / 2;
    else if (accrue && !accrue_next) part[r] -= cycle_time / 2;
    if (part[r] > 2047) part[r] = 2047;
    if (arrive) resumed[r] = 1'b0;
    if (accrue_next && !accrue) resumed[r] = 1'b1;
    if (!cfg.enable) begin
      carry[r] = 0;
      part[r] = 0;
      resumed[r] = 1'b0;
    end
    worth_next = (resumed[r] || paused_next) ? part[r] : 625;
    whole[r] = carry[r] + worth_next > 0;
    return count;
  endfunction

  function automatic int most(int a, int b);
    return a > b ? a : b;
  endfunction

  // Wait term of the limit lead in tCK, per-bank or all-bank
  function automatic int mode_wait(bit all_bank);
    int close;
    int span;
    close = most(int'(timing.ras), int'(timing.rcd) + most(int'(timing.wr) + 8, int'(timing.rtp) + 8));
    if (!all_bank) begin
      close += int'(timing.rppb);
      span = most(close, most(int'(timing.rfcpb), int'(timing.pbr2pbr)));
    end else begin
      close += most(int'(timing.rppb), int'(timing.rpab));
      span = most(close, int'(timing.rfcab));
    end
    span = most(span, int'(timing.cke) + int'(timing.xp));
    span = most(span, most(int'(timing.zqlat), most(int'(timing.mrd), int'(timing.mrr))));
    if (!all_bank) span += int'(timing.faw);
    return span;
  endfunction

  // Lead of the limit class in sixteenths of a reference tick, from the
  // timing set and point in force
  function automatic int mode_lead(bit all_bank);
    int path;
    path = NUM_RANKS * (mode_wait(all_bank) + 16) + 32;
    return (5 * path * (1 << point) + 15) / 16 + 16;
  endfunction

  function automatic int lead_sixteenths();
    return mode_lead(!cfg.per_bank);
  endfunction

  // Wait term of the limit lead in tCK, of the refresh mode in force
  function automatic int lead_wait();
    return mode_wait(!cfg.per_bank);
  endfunction

  // A per-bank rank that cannot keep pace at a multiplier takes the
  // all-bank lead
  function automatic bit all_bank_at(int shift_value);
    return !cfg.per_bank || !pace_at(shift_value);
  endfunction

  // Cycles in which a limit-class request is decided, and the longest wait
  // of an MRR for an in-flight read slot
  function automatic int limit_cycles();
    return (lead_wait() + 16 + 3) / 4;
  endfunction

  function automatic int slot_cycles();
    return 17 + (int'(timing.rddata) + 3) / 4;
  endfunction

  // Lead while a late item holds the late window: one more request of the
  // wait term and the MRR's wait for a read slot
  function automatic int mode_late_lead(bit all_bank);
    int path;
    path = (NUM_RANKS + 1) * (mode_wait(all_bank) + 16) + 32 + 4 * slot_cycles();
    return (5 * path * (1 << point) + 15) / 16 + 16;
  endfunction

  function automatic int late_lead_sixteenths();
    return mode_late_lead(!cfg.per_bank);
  endfunction

  // Tell whether the time left before a debt passes the limit, k units less
  // the accumulator, is below the lead. Beyond LEAD_UNITS the compare of
  // LEAD_UNITS stands in.
  function automatic bit short_of(int debt_value, int acc_value, int shift_value, int lead16);
    longint left;
    longint lead;
    int     k;
    k = int'(cfg.postpone_limit) + 1 - debt_value;
    if (k <= 0) return 1'b1;
    if (k > LEAD_UNITS) k = LEAD_UNITS;
    // Four times both sides, so that 0.25x stays whole
    left = 4 * (longint'(k) * longint'(cfg.refi_unit) - longint'(acc_value));
    lead = longint'(lead16) << (shift_value + 2);
    return left < lead;
  endfunction

  function automatic bit short_of_lead(int debt_value, int acc_value, int shift_value);
    return short_of(debt_value, acc_value, shift_value, mode_lead(all_bank_at(shift_value)));
  endfunction

  // Time left before the debt passes the limit, in controller cycles at the
  // real tick rate of the point
  function automatic real cycles_left(int debt_value, int acc_value, int shift_value);
    real left_ticks;
    left_ticks = real'((int'(cfg.postpone_limit) + 1 - debt_value) * int'(cfg.refi_unit)
        - acc_value) / (16.0 * (2.0 ** shift_value));
    return left_ticks / (0.0768 * (2.0 ** point));
  endfunction

  // Lead plus tXSR, for a rank that enters self-refresh
  function automatic int lead_exit_sixteenths(int shift_value);
    int sum;
    sum = mode_lead(all_bank_at(shift_value)) + (5 * int'(timing.xsr) * (1 << point) + 15) / 16;
    return sum > 4095 ? 4095 : sum;
  endfunction

  // Self-refresh entry waits while the time left is below the lead plus
  // tXSR and the rank can still pay
  function automatic bit exit_short(int debt_value, int acc_value, int shift_value);
    longint left;
    int     k;
    k = int'(cfg.postpone_limit) + 1 - debt_value;
    if (!can_pay(debt_value, int'(cfg.pullin_limit), shift_value)) return 1'b0;
    if (k <= 0) return 1'b1;
    if (k > LEAD_UNITS) k = LEAD_UNITS;
    left = 4 * (longint'(k) * longint'(cfg.refi_unit) - longint'(acc_value));
    return left < (longint'(lead_exit_sixteenths(shift_value)) << (shift_value + 2));
  endfunction

  // A refresh is no longer postponable once its time left is below the lead
  function automatic bit past_lead(int debt_value, int acc_value, int shift_value);
    if (debt_value < 1) return 1'b0;
    return short_of_lead(debt_value, acc_value, shift_value);
  endfunction

  // The same against the late lead, which the unit may take while a late
  // item holds the late window
  function automatic bit past_late_lead(int debt_value, int acc_value, int shift_value);
    if (debt_value < 1) return 1'b0;
    return short_of(debt_value, acc_value, shift_value, mode_late_lead(all_bank_at(shift_value)));
  endfunction

  // Units of a 4 us blackout (1573 sixteenths) at the multiplier and one
  // spare, the 1x count rounded up first, 31 when refi_unit is below 93
  function automatic int blackout_units(int shift_value);
    int units;
    units = (1573 + int'(cfg.refi_unit) - 1) / int'(cfg.refi_unit);
    if (17 * int'(cfg.refi_unit) < 1573) units = 31;
    if (shift_value >= 0) return (units << shift_value) + 1;
    return ((units + (1 << -shift_value) - 1) >> -shift_value) + 1;
  endfunction

  // A switch must not start while the blackout would take the rank past its
  // lead. The blackout scales by the multiplier in force, the compare by the
  // one the limit compare takes. A rank at 4x sends the switch through
  // self-refresh, where the debt holds, so no rank pays for the blackout then.
  function automatic bit switch_short(int debt_value, int acc_value, int shift_value,
                                      int rate_shift);
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (built_shift[r] == 2) return 1'b0;
    end
    return short_of_lead(debt_value + blackout_units(rate_shift), acc_value, shift_value);
  endfunction

  // Debt that a switch pays down to, no lower than 19 units inside the
  // limit at 4x
  function automatic int switch_level(int shift_value);
    if (shift_value == 2 && int'(cfg.switch_threshold) < int'(cfg.postpone_limit) - 19) begin
      return int'(cfg.postpone_limit) - 19;
    end
    return int'(cfg.switch_threshold);
  endfunction

  // A rank can still gain while its refresh keeps one unit inside the
  // pull-in limit: by REFPB where per-bank refresh keeps pace, and
  // otherwise only by REFAB, which needs room for eight units
  function automatic bit can_pay(int debt_value, int pullin_limit, int shift_value);
    int pullin;
    pullin = pullin_limit > 1 ? pullin_limit - 1 : 0;
    return debt_value + pullin >= (all_bank_at(shift_value) ? NUM_BANKS : 1);
  endfunction

  // Room for a REFAB within the pull-in limit
  function automatic bit refab_room(int debt_value, int pullin_limit);
    return debt_value - NUM_BANKS >= 1 - pullin_limit;
  endfunction

  // Nominal set at a point: the reset set, which is for 320 MHz, in longer
  // tCK, never below the smallest encodable value
  function automatic int slower(int value, int p);
    int cycles;
    cycles = (value + (1 << p) - 1) >> p;
    return cycles < 4 ? 4 : cycles;
  endfunction

  function automatic timing_t point_timing(int p);
    timing_t value;
    value = TIMING_DEFAULT;
    value.ras = 7'(slower(int'(value.ras), p));
    value.wr = 7'(slower(int'(value.wr), p));
    value.rtp = 5'(slower(int'(value.rtp), p));
    value.rppb = 6'(slower(int'(value.rppb), p));
    value.rpab = 6'(slower(int'(value.rpab), p));
    value.rfcpb = 8'(slower(int'(value.rfcpb), p));
    value.pbr2pbr = 7'(slower(int'(value.pbr2pbr), p));
    value.rfcab = 9'(slower(int'(value.rfcab), p));
    value.faw = 7'(slower(int'(value.faw), p));
    value.cke = 5'(slower(int'(value.cke), p));
    value.xp = 5'(slower(int'(value.xp), p));
    value.zqlat = 6'(slower(int'(value.zqlat), p));
    value.mrd = 5'(slower(int'(value.mrd), p));
    value.mrr = 4'(slower(int'(value.mrr), p));
    value.xsr = 9'(slower(int'(value.xsr), p));
    return value;
  endfunction

  // A poll is late once it has been due for the escalation wait and 2,048
  // ticks more, where nothing but audio keeps it back
  function automatic bit late_enough(int ticks);
    return ticks >= int'(cfg.escalate_wait) + 2048;
  endfunction

  // The late window starts 1,024 ticks before an item is late
  function automatic bit near_late(int ticks);
    return ticks >= int'(cfg.escalate_wait) + 1024;
  endfunction

  // A rank is in refresh miss when tRFCab, taken to sixteenths of a tick,
  // is at least eight units at its multiplier
  function automatic bit in_miss(int rank);
    longint rfcab16;
    rfcab16 = (5 * longint'(timing.rfcab) * (1 << point) + 15) / 16;
    return cfg.enable && ((rfcab16 << (shift[rank] + 2)) >= 32 * longint'(cfg.refi_unit));
  endfunction

  // Rest after a REFAB of a rank in refresh miss: twice tRFCab in cycles
  function automatic int rest_cycles();
    return 2 * ((int'(timing.rfcab) + 3) / 4);
  endfunction

  // Per-bank refresh keeps pace while pbr2pbr is below one unit and tRFCpb
  // below eight, both taken to sixteenths of a tick
  function automatic bit pace_at(int shift_value);
    longint pbr2pbr16;
    longint rfcpb16;
    pbr2pbr16 = (5 * longint'(timing.pbr2pbr) * (1 << point) + 15) / 16;
    rfcpb16 = (5 * longint'(timing.rfcpb) * (1 << point) + 15) / 16;
    return ((pbr2pbr16 << (shift_value + 2)) < 4 * longint'(cfg.refi_unit))
        && ((rfcpb16 << (shift_value + 2)) < 32 * longint'(cfg.refi_unit));
  endfunction

  function automatic bit per_bank_pace(int rank);
    return pace_at(shift[rank]);
  endfunction

  function automatic int refresh_pay();
    return cfg.per_bank ? 1 : NUM_BANKS;
  endfunction

  // Units that one refresh command pays
  function automatic int command_pay(maint_req_t r);
    return (r.cmd == CMD_REFAB) ? NUM_BANKS : 1;
  endfunction

  function automatic bit is_refresh(maint_req_t r);
    return r.valid && (r.cmd == CMD_REFAB || r.cmd == CMD_REFPB);
  endfunction

  function automatic bit rank_busy(int rank);
    return bank_queued[rank] != '0;
  endfunction

  // Reference time, quiet around the first enable so that its cycle is clear
  always @(posedge clk) begin
    if (!rst_n || quiet_ticks > 0) begin
      ref_ticks <= '0;
    end else if (stretch_ticks > 0) begin
      ref_ticks <= 4'(stretch_ticks);
      stretch_ticks = 0;
    end else if (real_ticks) begin
      tick_fraction += 768 << point;
      ref_ticks <= 4'(tick_fraction / 10000);
      tick_fraction = tick_fraction % 10000;
    end else begin
      ref_ticks <= 4'($urandom_range(tick_max, 0));
    end
  end

  // Audio pieces on their way to the queue
  always @(posedge clk) begin
    if (!rst_n) begin
      audio_pending <= 1'b0;
      audio_after = 0;
    end else if (audio_after > 0) begin
      audio_after--;
      if (audio_after == 0) audio_pending <= 1'b0;
    end else if ($urandom_range(999, 0) < audio_per_mille) begin
      audio_pending <= 1'b1;
      audio_after = $urandom_range(6, 1);
    end
  end

  // Note the wait of a ZQ step and move the sequence on
  task automatic take_zq_step(int rank, bit latch);
    if (!zq_busy || rank != zq_rank || latch != zq_latch) begin
      fail($sformatf("ZQ %s rank %0d out of its sequence", latch ? "latch" : "start", rank));
      return;
    end
    zq_steps++;
    if (zq_step_ticks > longest_zq_step) longest_zq_step = zq_step_ticks;
    zq_step_ticks = 0;
    zq_latch = !latch;
    if (latch) begin
      zq_rank++;
      if (zq_rank >= NUM_RANKS) begin
        zq_busy = 1'b0;
        zq_rank = 0;
      end
    end
  endtask

  // Check one acknowledged command against the model and pay it
  task automatic take_command(maint_req_t cmd);
    int rank;
    int bank;
    rank = lowest_rank(cmd.cs);
    bank = int'(cmd.bank);
    if (!cmd.valid) return;
    if (rank < 0 || rank >= NUM_RANKS) begin
      fail($sformatf("command %s with chip select %b", cmd.cmd.name(), cmd.cs));
      return;
    end
    case (cmd.cmd)
      CMD_REFAB, CMD_REFPB: begin
        // Per-bank mode pays a switch with REFAB below the limit class, as
        // every nominal set keeps per-bank pace
        if (!cfg.per_bank && cmd.cmd == CMD_REFPB) begin
          fail($sformatf("REFPB rank %0d in all-bank mode", rank));
        end
        if (cfg.per_bank && cmd.cmd == CMD_REFAB && per_bank_pace(rank)) begin
          if (!(built_pay_switch || switch_held) || cmd.prio != MPRI_DRAIN) begin
            fail($sformatf("REFAB rank %0d at class %s in per-bank mode outside a switch payment",
                           rank, cmd.prio.name()));
          end
          refab_switch_count++;
        end

        // Pull-in only on a rank that has been idle
        if (cmd.prio == MPRI_BACKGROUND && seen_queued[rank] != '0 && debt[rank] <= 0
            && !sr_want[rank] && req_since > queued_changed + 2) begin
          fail($sformatf("pull-in %s on rank %0d with queued work, debt %0d", cmd.cmd.name(), rank,
                         debt[rank]));
        end
        if (cmd.prio == MPRI_LIMIT && real_ticks && !miss_ranks[rank]) begin
          real left;
          left = cycles_left(debt[rank], accumulator[rank], shift[rank]);
          if (left < real'(least_left_q)) least_left_q = longint'(left);
          if (left < 2.0) begin
            fail($sformatf("limit %s rank %0d reaches the DRAM %0.1f cycles after its debt passes the limit",
                           cmd.cmd.name(), rank, 2.0 - left));
          end
        end
        if (cmd.prio == MPRI_LIMIT) begin
          limit_count++;
          limit_rank_count[rank]++;
          if (limit_count <= 3) begin
            $display("cycle %0d: %s rank %0d at limit priority, model debt %0d", cycle,
                     cmd.cmd.name(), rank, debt[rank]);
          end
        end

        // Rounds and the preference for an idle bank
        if (cmd.cmd == CMD_REFPB) begin
          if (round_banks[rank][bank]) begin
            fail($sformatf("REFPB rank %0d bank %0d twice in one round %b", rank, bank,
                           round_banks[rank]));
          end
          if (seen_queued[rank][bank] && req_since > queued_changed + 2) begin
            for (int b = 0; b < NUM_BANKS; b++) begin
              if (!round_banks[rank][b] && !seen_queued[rank][b]) begin
                fail($sformatf("REFPB rank %0d bank %0d has queued work while bank %0d is idle",
                               rank, bank, b));
                break;
              end
            end
          end
          round_banks[rank][bank] = 1'b1;
          if (round_banks[rank] == '1) begin
            round_banks[rank] = '0;
            round_owed[rank] = 1'b0;
          end
          refpb_count[rank]++;
        end else begin
          round_banks[rank] = '0;
          round_owed[rank] = 1'b0;
          refab_count[rank]++;
        end

        // A decision leaves the debt within the pull-in limit
        if (prior_debt[rank] - command_pay(cmd) < -decided_pullin) begin
          fail($sformatf("%s rank %0d decided at debt %0d past the pull-in limit %0d",
                         cmd.cmd.name(), rank, prior_debt[rank], decided_pullin));
        end
        debt[rank] -= command_pay(cmd);
      end
      CMD_MRR: begin
        if (cmd.mr_addr != 6'd4) fail($sformatf("MRR of MR%0d", cmd.mr_addr));
        mrr_rank.push_back(rank);
        mrr_due.push_back(cycle + MRR_DELAY);
        if (built_pay_switch) fail($sformatf("MR4 poll of rank %0d during a switch payment", rank));
        poll_wait[rank] = 1'b1;
        if (last_mrr[rank] >= 0 && cycle - last_mrr[rank] > longest_mrr_gap[rank]) begin
          longest_mrr_gap[rank] = cycle - last_mrr[rank];
        end
        last_mrr[rank] = cycle;
        mrr_count[rank]++;
      end
      CMD_ZQSTART: begin
        if (zq_open >= 0) fail($sformatf("ZQSTART rank %0d while rank %0d calibrates", rank, zq_open));
        zq_open = rank;
        take_zq_step(rank, 1'b0);
      end
      CMD_ZQLATCH: begin
        if (zq_open != rank) fail($sformatf("ZQLATCH rank %0d without its ZQSTART", rank));
        zq_open = -1;
        zq_count[rank]++;
        take_zq_step(rank, 1'b1);
      end
      default: fail($sformatf("unexpected command %s", cmd.cmd.name()));
    endcase
  endtask

  // The scheduler cannot decide a command for a rank in self-refresh
  function automatic bit target_asleep(maint_req_t r);
    int rank;
    rank = lowest_rank(r.cs);
    return rank >= 0 && rank < NUM_RANKS && rank_sr[rank];
  endfunction

  // The scheduler ranks postponable and background requests below queued
  // work on their target, so those go out only now and then while it waits
  function automatic bit target_busy(maint_req_t r);
    int rank;
    rank = lowest_rank(r.cs);
    if (rank < 0 || r.prio >= MPRI_DRAIN) return 1'b0;
    if (r.cmd == CMD_REFPB) return bank_queued[rank][r.bank];
    return rank_busy(rank);
  endfunction

  // Queued work as the unit saw it when it raised the request in force
  always @(posedge clk) begin
    if (req != prev_req) begin
      seen_queued = bank_queued;
      req_since = cycle;
    end
    prev_req = req;
  end

  // Scheduler: decide in the current cycle, after a random wait and at once at
  // the limit, the way the decision cycle acknowledges
  logic ack_ready;
  logic ack_lucky;
  int   ack_wait;
  logic slow_block;

  assign ack = req.valid && !hold_ack && !target_asleep(req)
               && (ack_ready || req.prio >= MPRI_LIMIT)
               && (!target_busy(req) || ack_lucky)
               && !(hold_rfcab && ((req.cs & rank_refreshing) != '0)) && !slow_block;

  // Cycles to hold a limit-class request newly presented: a late item takes
  // the longest decision time, c and for an MRR the wait for a read slot,
  // and so does the next limit refresh of each rank after it
  function automatic int slow_cycles(maint_req_t r);
    int rank;
    rank = lowest_rank(r.cs);
    if (!r.valid || r.prio != MPRI_LIMIT) return 0;
    if (slow_limit) return (r.cmd == CMD_MRR) ? limit_cycles() + slot_cycles() : limit_cycles();
    if (!slow_late) return 0;
    if (r.cmd == CMD_MRR) return limit_cycles() + slot_cycles();
    if (r.cmd == CMD_ZQSTART || r.cmd == CMD_ZQLATCH) return limit_cycles();
    if (rank >= 0 && slow_ranks[rank]) return limit_cycles();
    return 0;
  endfunction

  function automatic bit newly_presented();
    return req.valid && (!prev_req_q.valid || prev_ack_q || req != prev_req_q);
  endfunction

  always_comb begin
    if (newly_presented()) slow_block = slow_cycles(req) > 0;
    else slow_block = (slow_late || slow_limit) && req.valid && slow_left > 0;
  end

  // Update the hold with nonblocking assignments, because the acknowledge
  // follows it combinationally and the unit samples that on the same edge
  always @(posedge clk) begin
    int                   left;
    logic [MAX_RANKS-1:0] ranks;
    left = slow_left;
    ranks = slow_ranks;
    if (!rst_n) begin
      left = 0;
      ranks = '0;
    end else begin
      if (newly_presented()) begin
        left = slow_cycles(req);
        if (slow_late && req.prio == MPRI_LIMIT && !is_refresh(req)) begin
          ranks = MAX_RANKS'((1 << NUM_RANKS) - 1);
        end else if (left > 0) begin
          ranks[lowest_rank(req.cs)] = 1'b0;
        end
      end
      if (left > 0) left--;
    end
    slow_left <= left;
    slow_ranks <= ranks;
    prev_req_q <= req;
    prev_ack_q <= ack;
  end

  // Count tRFCab down after each REFAB of a rank
  always @(posedge clk) begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (!rst_n) begin
        rfcab_left[r] = 0;
      end else if (ack && req.cmd == CMD_REFAB && req.cs[r]) begin
        rfcab_left[r] = (int'(timing.rfcab) + 3) / 4;
      end else if (rfcab_left[r] > 0) begin
        rfcab_left[r]--;
      end
      rank_refreshing[r] <= rfcab_left[r] > 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_ready <= 1'b0;
      ack_lucky <= 1'b0;
      ack_wait = 0;
    end else begin
      if (ack || !req.valid) ack_wait = $urandom_range(ack_delay_max, 0);
      else if (ack_wait > 0) ack_wait--;
      ack_ready <= ack_wait == 0 && !ack;
      ack_lucky <= $urandom_range(399, 0) == 0;
    end
  end

  // Poll timer: every temp_interval ticks from the first enable a poll
  // falls due, and the timer restarts as it does
  always @(posedge clk) begin
    if (!rst_n || !cfg.temp_enable) begin
      poll_started = 1'b0;
      for (int r = 0; r < MAX_RANKS; r++) begin
        poll_count[r] = 0;
        poll_due[r] = 1'b0;
        poll_due_ticks[r] = 0;
        poll_late_cycle[r] = -1;
      end
    end else begin
      poll_clock++;
      if (poll_started) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          int  next;
          bit  was_due;
          next = poll_count[r] + int'(ref_ticks);
          was_due = poll_due[r];
          if (ack && req.cmd == CMD_MRR && req.cs[r]) begin
            poll_due[r] = 1'b0;
            if (was_due && poll_due_ticks[r] > longest_poll_ticks[r]) begin
              longest_poll_ticks[r] = poll_due_ticks[r];
            end
            if (was_due && poll_late_cycle[r] >= 0) begin
              late_polls[r]++;
              if (poll_clock - poll_late_cycle[r] > longest_late_wait[r]) begin
                longest_late_wait[r] = poll_clock - poll_late_cycle[r];
              end
            end
            poll_late_cycle[r] = -1;
            if (was_due && in_miss(r)) begin
              miss_polls[r]++;
              // Before it is late it is an ordinary poll
              if (req.prio == MPRI_DRAIN
                  && poll_due_ticks[r] + 4 * (tick_max + 1) < int'(cfg.escalate_wait)) begin
                fail($sformatf("poll of rank %0d in refresh miss at class %s after %0d ticks", r,
                               req.prio.name(), poll_due_ticks[r]));
              end
              // It passes audio only after 1,024 ticks in the late window
              if (req.prio == MPRI_LIMIT && poll_due_ticks[r] + 4 * (tick_max + 1) < 1024) begin
                fail($sformatf("poll of rank %0d in refresh miss at the limit class after %0d ticks",
                               r, poll_due_ticks[r]));
              end
              if (poll_due_ticks[r] > longest_miss_wait[r]) begin
                longest_miss_wait[r] = poll_due_ticks[r];
              end
            end
          end
          if (poll_due[r]) begin
            poll_due_ticks[r] += int'(ref_ticks);
            if (poll_late_cycle[r] < 0 && late_enough(poll_due_ticks[r])) begin
              poll_late_cycle[r] = poll_clock;
            end
          end
          if (!was_due && next >= int'(cfg.temp_interval)) begin
            poll_count[r] = 0;
            poll_due[r] = 1'b1;
            poll_due_ticks[r] = 0;
            poll_late_cycle[r] = -1;
          end else begin
            poll_count[r] = next;
          end
        end
      end
      if (enable) poll_started = 1'b1;
    end
  end

  // MRR readout of the rank's code
  always @(posedge clk) begin
    mrr <= '0;
    if (rst_n && mrr_due.size() != 0 && mrr_due[0] <= cycle) begin
      int rank;
      rank = mrr_rank.pop_front();
      void'(mrr_due.pop_front());
      mrr.valid <= 1'b1;
      mrr.rank <= RANK_W'(rank);
      mrr.data <= code[rank];
    end
  end

  // The limit class and the self-refresh lead take a new postponement limit
  // a cycle later than the other settings, so a request presented in the two
  // cycles after the write keeps the class it was built with
  function automatic bit limit_settling(int rank);
    return rank >= 0 && rank < MAX_RANKS && over_limit[rank] && cycle <= over_cycle + 2;
  endfunction

  // Refresh class of a rank in the cycle that builds the next request: past
  // its lead, or held there while a switch pays
  function automatic bit at_limit(int rank);
    return past_lead(built_debt[rank], built_acc[rank], built_shift[rank]) || built_hold[rank];
  endfunction

  // A rank asks at the limit class in the cycle that builds the next request
  function automatic bit asks_limit(int rank);
    return cfg.enable && !built_sr[rank] && !built_rest[rank] && at_limit(rank)
        && built_debt[rank] - refresh_pay() >= 1 - built_pullin;
  endfunction

  // A rank in refresh miss gives way to a rank that keeps pace
  function automatic bit gives_way(int rank, int other);
    return in_miss(rank) && !in_miss(other);
  endfunction

  // Pass the turn on after a limit-class refresh or the poll of a rank in
  // refresh miss. A rank that asks at the limit class then, and still asks
  // when the same rank's next limit-class refresh is decided, has been
  // passed over. Giving way is judged at both refreshes, because a readout
  // in between can end the refresh miss of either rank.
  logic [MAX_RANKS-1:0] turn_owed;
  int          turn_rank;
  int          turn_passes;

  task automatic check_turn();
    int rank;
    rank = lowest_rank(req.cs);
    if (rank < 0 || rank >= NUM_RANKS) return;
    if (is_refresh(req) && req.prio == MPRI_LIMIT && rank == turn_rank) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (turn_owed[r] && asks_limit(r) && !gives_way(r, rank)) begin
          fail($sformatf("limit %s of rank %0d again while rank %0d waits at the limit class",
                         req.cmd.name(), rank, r));
        end
      end
    end
    if (is_refresh(req)) turn_owed[rank] = 1'b0;
    if (req.prio == MPRI_LIMIT && (is_refresh(req) || (req.cmd == CMD_MRR && in_miss(rank)))) begin
      turn_rank = rank;
      turn_owed = '0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (r != rank && asks_limit(r) && !gives_way(r, rank)) begin
          turn_owed[r] = 1'b1;
          turn_passes++;
        end
      end
    end
  endtask

  // Check the request on o_req against the state of the cycle that built it
  task automatic check_request();
    int rank;
    rank = lowest_rank(req.cs);
    if (!built_enable) begin
      if (req.valid) begin
        fail($sformatf("%s requested in the cycle after enable was low", req.cmd.name()));
      end
      return;
    end
    if (req.valid && rank >= 0 && rank < NUM_RANKS && built_sr[rank]) begin
      fail($sformatf("%s requested for rank %0d in self-refresh", req.cmd.name(), rank));
    end

    // Polls and calibration escalate no higher than drain class, except the
    // poll of a rank in refresh miss and a late poll, give or take the ticks
    // of the cycles around it
    if (req.valid && !is_refresh(req) && req.prio > MPRI_DRAIN
        && !(req.cmd == CMD_MRR && req.prio == MPRI_LIMIT
             && (in_miss(rank) || late_enough(poll_due_ticks[rank] + 4 * tick_max)))
        && !((req.cmd == CMD_ZQSTART || req.cmd == CMD_ZQLATCH) && req.prio == MPRI_LIMIT
             && late_enough(zq_step_ticks + 4 * (tick_max + 1)))) begin
      fail($sformatf("%s rank %0d at class %s", req.cmd.name(), rank, req.prio.name()));
    end

    // A held request keeps the class and the reason it was built with, such
    // as a switch payment that has just ended
    held = req.valid && req == checked_req && !checked_ack;
    checked_req = req;
    checked_ack = ack;

    // Class of a refresh, from the debt less any payment just decided
    if (is_refresh(req) && rank >= 0 && rank < NUM_RANKS) begin
      if (built_debt[rank] - command_pay(req) < 1 - built_pullin) begin
        fail($sformatf("%s rank %0d requested at debt %0d, pull-in limit %0d", req.cmd.name(),
                       rank, built_debt[rank], built_pullin));
      end
      // A rank in refresh miss stays at or below the postponed class in its
      // rest after a REFAB
      if (built_rest[rank]) begin
        if (req.prio > MPRI_POSTPONED) begin
          fail($sformatf("%s rank %0d at class %s %0d cycles after its REFAB in refresh miss",
                         req.cmd.name(), rank, req.prio.name(),
                         rest_cycles() - rest_left[rank]));
        end
      end else if (!(held && req.prio == MPRI_LIMIT) && !limit_settling(rank)
          && ((req.prio != MPRI_LIMIT && at_limit(rank))
              || (req.prio == MPRI_LIMIT
                  && !at_limit(rank)
                  && !(late_window_left > 0
                       && past_late_lead(built_debt[rank], built_acc[rank], built_shift[rank]))))) begin
        fail($sformatf("%s rank %0d at class %s with debt %0d, accumulator %0d, shift %0d, lead %0d, late lead %0d%s%s",
                       req.cmd.name(), rank, req.prio.name(), built_debt[rank], built_acc[rank],
                       built_shift[rank], mode_lead(all_bank_at(built_shift[rank])),
                       mode_late_lead(all_bank_at(built_shift[rank])),
                       late_window_left > 0 ? " in the late window" : "",
                       built_hold[rank] ? ", limit held for the switch" : ""));
      end

      // Count the limit-class refreshes that only the switch hold keeps there
      if (ack && req.prio == MPRI_LIMIT && built_hold[rank] && !held
          && !past_lead(built_debt[rank], built_acc[rank], built_shift[rank])) begin
        held_limit_taken++;
      end
      if (ack && req.prio == MPRI_DRAIN && built_pay_switch && hold_ended[rank]) drain_after_hold++;

      // A per-bank rank that cannot keep pace pays its limit class, a switch
      // payment and its self-refresh round by REFAB where the pull-in limit
      // leaves room for one
      if (cfg.per_bank && !pace_at(built_shift[rank]) && req.cmd == CMD_REFPB && !held
          && refab_room(built_debt[rank], built_pullin)
          && (req.prio == MPRI_LIMIT || built_round[rank]
              || (built_pay_switch && req.prio == MPRI_DRAIN
                  && built_debt[rank] > switch_level(built_shift[rank])))) begin
        fail($sformatf("REFPB rank %0d at class %s and debt %0d without per-bank pace, where a REFAB has room%s",
                       rank, req.prio.name(), built_debt[rank],
                       built_round[rank] ? " for the self-refresh round" : ""));
      end
      if (!built_round[rank] && built_debt[rank] <= 0 && !held
          && !(built_pay_switch
               && switch_short(built_debt[rank], built_acc[rank], built_shift[rank],
                            built_rate[rank])
               && built_debt[rank] - command_pay(req) >= 1 - built_pullin)
          && built_debt[rank] - command_pay(req) < 8 - built_pullin) begin
        fail($sformatf("%s rank %0d at class %s pulled in at debt %0d, pull-in limit %0d",
                       req.cmd.name(), rank, req.prio.name(), built_debt[rank], built_pullin));
      end
      if (req.prio == MPRI_POSTPONED && built_debt[rank] <= 0 && !held) begin
        fail($sformatf("%s rank %0d postponed with debt %0d", req.cmd.name(), rank,
                       built_debt[rank]));
      end
    end

    // No postponable refresh, and no MRR or ZQ below the limit class, while
    // audio is on its way
    if (req.valid && built_audio
        && (is_refresh(req) ? req.prio < MPRI_DRAIN : req.prio < MPRI_LIMIT)) begin
      fail($sformatf("%s rank %0d at class %s while audio is on its way", req.cmd.name(), rank,
                     req.prio.name()));
    end

    // Keep best-effort work off the target of a rank at the limit class
    // that waits behind the request, the whole rank for REFAB
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (limit_banks[r] != '0 && req.valid && req.cs[r]) begin
        fail($sformatf("rank %0d targets %b kept free while its own request is presented", r,
                       limit_banks[r]));
      end
      if (cfg.enable && !built_sr[r] && !req.cs[r] && !built_rest[r] && !limit_settling(r)
          && past_lead(prior_debt[r], built_acc[r], built_shift[r])
          && prior_debt[r] - refresh_pay() >= 1 - int'(cfg.pullin_limit)) begin
        limit_waits++;
        if ((cfg.per_bank && per_bank_pace(r)) ? !$onehot(limit_banks[r])
                                               : (limit_banks[r] != '1)) begin
          fail($sformatf("rank %0d at the limit class behind the request, targets kept free %b",
                         r, limit_banks[r]));
        end
      end
    end

    // A rank past its lead, or held at the limit class in a switch, must be
    // asking at limit class
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (cfg.enable && !built_sr[r] && !built_rest[r] && !limit_settling(r) && at_limit(r)
          && built_debt[r] - refresh_pay() >= 1 - int'(cfg.pullin_limit)
          && !(req.valid && req.prio == MPRI_LIMIT)) begin
        fail($sformatf("rank %0d at debt %0d, accumulator %0d, %s, but the request is %s %s",
                       r, built_debt[r], built_acc[r],
                       built_hold[r] ? "held at the limit class for the switch" : "past its lead",
                       req.valid ? req.cmd.name() : "none",
                       req.valid ? req.prio.name() : ""));
      end
    end
  endtask

  // Model debt, fed by the same ticks, acknowledges and readouts
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      enable_seen = 1'b0;
      enable_age = 0;
      for (int r = 0; r < MAX_RANKS; r++) sr_history[r] = '0;
      built_enable = 1'b0;
      built_audio = 1'b0;
      audio_cycles = 0;
      zq_clock = 0;
      zq_busy = 1'b0;
      zq_rank = 0;
      zq_latch = 1'b0;
      zq_step_ticks = 0;
      late_window_left = 0;
      tick_fraction = 0;
      for (int r = 0; r < MAX_RANKS; r++) begin
        accumulator[r] = 0;
        debt[r] = 0;
        built_debt[r] = 0;
        prior_debt[r] = 0;
        built_sr[r] = 1'b0;
        part[r] = 0;
        carry[r] = 0;
        resumed[r] = 1'b0;
        whole[r] = 1'b1;
        rest_left[r] = 0;
        built_rest[r] = 1'b0;
        built_hold[r] = 1'b0;
        hold_ended[r] = 1'b0;
      end
      turn_owed = '0;
      turn_rank = -1;
      prior_pullin = int'(cfg.pullin_limit);
    end else begin
      decided_pullin = most(int'(cfg.pullin_limit), built_pullin);
      if (model_on) check_request();

      // Record what builds the next request
      audio_cycles = audio_pending ? 3 : (audio_cycles > 0 ? audio_cycles - 1 : 0);
      built_audio = audio_cycles > 0;
      built_enable = enable;
      built_pay_switch = pay_switch;
      built_pullin = int'(cfg.pullin_limit);
      prior_pullin = int'(cfg.pullin_limit);
      for (int r = 0; r < NUM_RANKS; r++) begin
        built_debt[r] = debt[r];
        built_acc[r] = accumulator[r];
        built_shift[r] = shift[r];
        built_rate[r] = shift[r];
        prior_debt[r] = debt[r];
        built_sr[r] = rank_sr[r];
        prior_round_owed[r] = round_owed[r];
      end
      if (ack && is_refresh(req)) built_debt[lowest_rank(req.cs)] -= command_pay(req);
      prior_poll = ack && req.valid && req.cmd == CMD_MRR;
      for (int r = 0; r < NUM_RANKS; r++) prior_poll |= poll_wait[r];

      // Start on the first enable, whose cycle carries no ticks
      if (enable && !enable_seen) begin
        enable_seen = 1'b1;
        for (int r = 0; r < MAX_RANKS; r++) begin
          accumulator[r] = 0;
          debt[r] = 0;
        end
      end

      // Grow at the rate in force, at most one unit per cycle. A readout's
      // multiplier counts from the next cycle's ticks, with nothing made up.
      // Counting starts with the ticks of the fifth cycle after the first
      // enable, and a self-refresh holds the ticks of the fifth cycle after
      // the rank state rises up to those of the fifth cycle after it falls,
      // except those that the carry of the split periods takes or leaves.
      if (enable_seen) begin
        ticks_total += longint'(ref_ticks);
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (!carry_step(r)) continue;
          accumulator[r] += int'(ref_ticks) * tick_step(r);
          if (accumulator[r] >= int'(cfg.refi_unit)) begin
            accumulator[r] -= int'(cfg.refi_unit);
            if (debt[r] < 127) debt[r]++;
          end
          if (accumulator[r] > 2 ** 18 - 1) accumulator[r] = 2 ** 18 - 1;
        end
      end

      // Step the ZQ sequence: due every zq_interval ticks from the start of
      // the last one, and not before the last one ends
      if (!cfg.zq_enable) begin
        zq_clock = 0;
        zq_busy = 1'b0;
        zq_rank = 0;
        zq_latch = 1'b0;
        zq_step_ticks = 0;
      end else if (enable_seen) begin
        if (zq_busy) zq_step_ticks += int'(ref_ticks);
        if (!zq_busy && zq_clock + int'(ref_ticks) >= int'(cfg.zq_interval)) begin
          zq_clock = 0;
          zq_busy = 1'b1;
          zq_rank = 0;
          zq_latch = 1'b0;
          zq_step_ticks = 0;
        end else begin
          zq_clock += int'(ref_ticks);
        end
      end

      // A late item may hold the late window from 1,024 ticks before it is
      // late, and the poll of a rank in refresh miss from the time it falls
      // due. The unit takes a few cycles to drop the late lead after it.
      begin
        bit near;
        int spread;
        spread = 4 * (tick_max + 1);
        near = cfg.zq_enable && zq_busy && near_late(zq_step_ticks + spread);
        for (int r = 0; r < NUM_RANKS; r++) begin
          near |= cfg.temp_enable && poll_due[r]
              && (in_miss(r) || near_late(poll_due_ticks[r] + spread));
        end
        if (near) late_window_left = 6;
        else if (late_window_left > 0) late_window_left--;
      end

      // Age the start and the self-refresh state
      if (enable_seen && enable_age < 5) enable_age++;
      for (int r = 0; r < MAX_RANKS; r++) sr_history[r] = {sr_history[r][3:0], rank_sr[r]};

      // Pay what the scheduler decides, and owe a round from each SRX
      if (!req.valid || switch_seen_ack || req != switch_seen_req) switch_held = 1'b0;
      if (req.valid && (pay_switch || pay_switch_q)) switch_held = 1'b1;
      switch_seen_req = req;
      switch_seen_ack = ack;
      pay_switch_q = pay_switch;
      if (ack) check_turn();
      if (ack) take_command(req);

      // Start the rest of a rank in refresh miss at its REFAB
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (ack && req.cmd == CMD_REFAB && req.cs[r] && in_miss(r)) rest_left[r] = rest_cycles();
        else if (rest_left[r] > 0) rest_left[r]--;
        built_rest[r] = in_miss(r) && rest_left[r] > 0;
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (srx[r]) begin
          round_owed[r] = 1'b1;
          round_banks[r] = '0;
        end
      end

      // Refresh off clears the debt and owes no round
      if (!cfg.enable) begin
        for (int r = 0; r < MAX_RANKS; r++) begin
          accumulator[r] = 0;
          debt[r] = 0;
          round_banks[r] = '0;
          round_owed[r] = 1'b0;
        end
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        built_round[r] = (round_owed[r] && (sr_want[r] || pay_switch))
            || (sr_want[r] && !rank_sr[r] && exit_short(debt[r], accumulator[r], shift[r]));
      end

      // Self-refresh between ZQ start and latch drops the latch, and a rank
      // in self-refresh is skipped
      if (zq_open >= 0 && rank_sr[zq_open]) zq_open = -1;
      if (zq_busy && rank_sr[zq_rank] && !(ack && (req.cmd == CMD_ZQSTART || req.cmd == CMD_ZQLATCH))) begin
        zq_latch = 1'b0;
        zq_step_ticks = 0;
        zq_rank++;
        if (zq_rank >= NUM_RANKS) begin
          zq_busy = 1'b0;
          zq_rank = 0;
        end
      end

      // Apply a readout's shift from the next cycle on
      if (mrr.valid) begin
        int new_shift;
        int rank;
        bit out_of_range;
        rank = int'(mrr.rank);
        poll_wait[rank] = 1'b0;
        new_shift = table_shift(mrr.data, out_of_range);
        $display("cycle %0d: MR4 readout 0x%02h on rank %0d, table shift %0d, debt %0d", cycle,
                 mrr.data, rank, new_shift, debt[rank]);
        if (new_shift == -99) begin
          miss_expected++;
        end else begin
          if (out_of_range) range_expected++;
          shift[rank] = new_shift;
        end
      end

      for (int r = 0; r < NUM_RANKS; r++) begin
        if (debt[r] < debt_low[r]) debt_low[r] = debt[r];
        if (debt[r] > debt_high[r]) debt_high[r] = debt[r];
      end
      if (err_miss.valid) miss_seen++;
      if (err_range.valid) range_seen++;
      if (quiet_ticks > 0) quiet_ticks--;

      // The limit class is raised only by the lead, also in a switch
      for (int r = 0; r < NUM_RANKS; r++) begin
        built_hold[r] = 1'b0;
        hold_ended[r] = 1'b0;
      end
    end
  end

  // Print the request, the decision and the model of every cycle in a span
  longint      trace_from;
  longint      trace_to;

  always @(negedge clk) begin
    if (rst_n && cycle >= trace_from && cycle <= trace_to) begin
      $display("cycle %0d: request %s %s cs %b bank %0d%s, debt %0d/%0d, accumulator %0d/%0d, pay switch %0b, switch ready %0b, round done %b",
               cycle, req.valid ? req.cmd.name() : "none", req.valid ? req.prio.name() : "", req.cs,
               req.bank, ack ? " decided" : "", debt[0], debt[1], accumulator[0], accumulator[1],
               pay_switch, switch_ready, round_done[NUM_RANKS-1:0]);
    end
  end

  // Keep a late poll presented. From the first cycle in which a poll is late
  // and open it is requested at the limit class and never held back for
  // audio, so a limit-class request is presented in every following cycle
  // until the poll is decided. The lateness is read from the unit, because
  // the model does not follow the late window.
  logic [MAX_RANKS-1:0] late_open_q;
  logic [MAX_RANKS-1:0] late_taken_q;
  int          late_kept;

  always @(negedge clk) begin
    logic [MAX_RANKS-1:0] late_open;
    late_open = u_dut.poll_late & u_dut.poll_open;
    if (!rst_n) begin
      late_open = '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (late_open_q[r] && late_open[r] && !late_taken_q[r]) late_kept++;
        if (late_open_q[r] && late_open[r] && !late_taken_q[r]
            && !(req.valid && req.prio == MPRI_LIMIT)) begin
          fail($sformatf("late poll of rank %0d waits, but the request is %s %s", r,
                         req.valid ? req.cmd.name() : "none", req.valid ? req.prio.name() : ""));
        end
      end
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      late_taken_q[r] = ack && req.cmd == CMD_MRR && req.cs[r];
    end
    late_open_q = late_open;
  end

  // Checks every cycle
  always @(negedge clk) begin
    if (rst_n && model_on) begin
      bit switch_expected;
      bit window_expected;
      bit sr_expected;
      switch_expected = 1'b1;
      window_expected = 1'b1;
      for (int r = 0; r < NUM_RANKS; r++) begin
        int shown;
        shown = int'($signed(status.debt[r]));
        if (shown != debt[r]) begin
          fail($sformatf("rank %0d debt shows %0d, model %0d", r, shown, debt[r]));
        end
        // A write may lower a limit under the debt or credit already taken,
        // so only a debt that falls past the pull-in limit fails, and a debt
        // over a lowered postponement limit must come back under it
        if (debt[r] < -decided_pullin && debt[r] < prior_debt[r]) begin
          fail($sformatf("rank %0d debt fell to %0d, under the pull-in limit %0d", r, debt[r],
                         decided_pullin));
        end
        if (over_limit[r] && debt[r] <= int'(cfg.postpone_limit)) begin
          over_limit[r] = 1'b0;
          $display("cycle %0d: rank %0d back at debt %0d, %0d cycles after the limit write", cycle,
                   r, debt[r], cycle - over_cycle);
        end
        if (over_limit[r] && cycle > over_cycle + 400) begin
          fail($sformatf("rank %0d debt %0d still over the postponement limit %0d", r, debt[r],
                         cfg.postpone_limit));
          over_limit[r] = 1'b0;
        end
        if (debt[r] > int'(cfg.postpone_limit) && enable && cycle > enabled_cycle + 400
            && !miss_ranks[r] && !over_limit[r]) begin
          fail($sformatf("rank %0d debt %0d over the postponement limit %0d", r, debt[r],
                         cfg.postpone_limit));
        end
        if (cfg.enable && cycle > 20 && !rank_sr[r] && !built_sr[r] && round_done[r]
            && !limit_settling(r)
            && exit_short(debt[r], accumulator[r], shift[r]) && !miss_ranks[r]) begin
          fail($sformatf("rank %0d reports its round done at debt %0d, accumulator %0d, inside the lead plus tXSR",
                         r, debt[r], accumulator[r]));
        end
        // A rank that owes no round and is clear of the lead plus tXSR
        // must allow the entry within a few cycles
        if (cfg.enable && cycle > 20 && !rank_sr[r] && !built_sr[r] && !round_owed[r]
            && !limit_settling(r) && cycle > srx_cycle + 3
            && !exit_short(debt[r], accumulator[r], shift[r])) begin
          clear_cycles[r]++;
        end else begin
          clear_cycles[r] = 0;
        end
        if (clear_cycles[r] > 3 && !round_done[r]) begin
          fail($sformatf("rank %0d holds self-refresh entry at debt %0d, accumulator %0d, clear of the lead plus tXSR",
                         r, debt[r], accumulator[r]));
          clear_cycles[r] = 0;
        end
        if (round_owed[r] && round_done[r] && cycle > srx_cycle + 3) begin
          fail($sformatf("rank %0d reports its round done after SRX, banks %b", r, round_banks[r]));
        end
        if (!built_sr[r]
            && (prior_debt[r] > switch_level(built_shift[r]) || prior_round_owed[r]
                || (switch_short(prior_debt[r], built_acc[r], built_shift[r], built_rate[r])
                    && can_pay(prior_debt[r], prior_pullin, built_shift[r])))) begin
          switch_expected = 1'b0;
        end
        if (!built_sr[r] && prior_debt[r] > int'(cfg.window_threshold)) window_expected = 1'b0;
      end

      // Readiness is registered from the debt and pull-in limit of the cycle
      // before, and is low while an MR4 poll waits for its readout. A rank in
      // refresh miss counts as ready, which this model does not follow. The
      // pace of each rank is taken in from the settings after the first
      // enable, so readiness is judged from the cycle in which counting starts.
      if (prior_poll) switch_expected = 1'b0;
      if (switch_ready != switch_expected && miss_ranks == '0 && enable_age >= 5) begin
        fail($sformatf("switch ready %0b, model %0b", switch_ready, switch_expected));
      end
      if (window_ready != window_expected && miss_ranks == '0) begin
        fail($sformatf("window ready %0b, model %0b", window_ready, window_expected));
      end

      // A rank at 4x asks for a switch through self-refresh
      sr_expected = 1'b0;
      for (int r = 0; r < NUM_RANKS; r++) sr_expected |= (built_shift[r] == 2);
      if (switch_sr != sr_expected) begin
        fail($sformatf("switch through self-refresh %0b, model %0b", switch_sr, sr_expected));
      end
    end
  end

  // Phases

  function automatic temp_entry_t [TEMP_ENTRIES-1:0] rate_table();
    temp_entry_t [TEMP_ENTRIES-1:0] entries;
    automatic int shifts[6] = '{-2, -1, 0, 1, 2, 2};
    entries = '0;
    for (int i = 0; i < 6; i++) begin
      entries[i].valid = 1'b1;
      entries[i].mask = 8'h07;
      entries[i].match = 8'(i + 1);
      entries[i].shift = 3'(shifts[i]);
    end
    entries[6].valid = 1'b1;
    entries[6].mask = 8'h07;
    entries[6].match = 8'h07;
    entries[6].shift = 3'sd2;
    entries[6].out_of_range = 1'b1;
    return entries;
  endfunction

  task automatic clear_stats();
    late_kept = 0;
    turn_passes = 0;
    for (int r = 0; r < MAX_RANKS; r++) begin
      debt_low[r] = debt[r];
      debt_high[r] = debt[r];
      refab_count[r] = 0;
      refpb_count[r] = 0;
      mrr_count[r] = 0;
      zq_count[r] = 0;
      longest_mrr_gap[r] = 0;
      last_mrr[r] = -1;
      miss_polls[r] = 0;
      longest_miss_wait[r] = 0;
      late_polls[r] = 0;
      longest_late_wait[r] = 0;
      longest_poll_ticks[r] = 0;
      limit_rank_count[r] = 0;
    end
    zq_steps = 0;
    longest_zq_step = 0;
    least_left_q = 1 << 30;
  endtask

  task automatic set_queued(logic [MAX_RANKS-1:0][NUM_BANKS-1:0] value);
    bank_queued <= value;
    queued_changed = cycle;
  endtask

  task automatic run_cycles(int count, int queue_change = 0);
    for (int i = 0; i < count; i++) begin
      @(posedge clk);
      if (queue_change > 0 && i % queue_change == queue_change - 1) begin
        logic [MAX_RANKS-1:0][NUM_BANKS-1:0] value;
        for (int r = 0; r < MAX_RANKS; r++) value[r] = NUM_BANKS'($urandom());
        set_queued(value);
      end
    end
  endtask

  // A poll may wait for its interval, the escalation wait and the ticks' spread
  task automatic check_poll_gaps(string phase);
    longint bound;
    bound = longint'(real'(cfg.temp_interval + cfg.escalate_wait) * 2.4 / real'(tick_max)) + 64;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (longest_mrr_gap[r] > bound) begin
        fail($sformatf("%s: rank %0d polled after %0d cycles, bound %0d", phase, r,
                       longest_mrr_gap[r], bound));
      end
    end
  endtask

  task automatic report(string phase);
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("%s: rank %0d, %0d REFPB %0d REFAB %0d MRR %0d ZQ, debt %0d (from %0d to %0d), shift %0d, longest MRR gap %0d cycles",
               phase, r, refpb_count[r], refab_count[r], mrr_count[r], zq_count[r], debt[r],
               debt_low[r], debt_high[r], shift[r], longest_mrr_gap[r]);
    end
  endtask

  task automatic reset_dut(refresh_cfg_t value);
    rst_n <= 1'b0;
    enable <= 1'b0;
    cfg <= value;
    repeat (4) @(posedge clk);
    for (int r = 0; r < MAX_RANKS; r++) begin
      shift[r] = 0;
      round_banks[r] = '0;
      round_owed[r] = 1'b0;
      poll_wait[r] = 1'b0;
    end
    zq_open = -1;
    mrr_rank.delete();
    mrr_due.delete();
    quiet_ticks = 8;
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    enable <= 1'b1;
    @(posedge clk);
    clear_stats();
  endtask

  // Mixed queued work, per-bank, nominal rate
  task automatic phase_mixed();
    $display("phase mixed: per-bank refresh, random queued work, random acknowledge delay");
    set_queued('0);
    run_cycles(30000, 500);
    report("mixed");
    check_poll_gaps("mixed");
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (refpb_count[r] + refab_count[r] == 0) fail($sformatf("rank %0d never refreshed", r));
    end
  endtask

  // Every bank busy: debt climbs to the limit and refresh goes out at limit priority
  task automatic phase_postpone();
    logic [MAX_RANKS-1:0][NUM_BANKS-1:0] all;
    int limit_start;
    all = '1;
    limit_start = limit_count;
    $display("phase postpone: every bank queued");
    clear_stats();
    set_queued(all);
    run_cycles(40000);
    report("postpone");
    check_poll_gaps("postpone");
    if (limit_count == limit_start) fail("no refresh at limit class");
  endtask

  // Nothing queued: refresh is pulled in to the limit
  task automatic phase_pullin();
    int reach;
    $display("phase pull-in: nothing queued");
    clear_stats();
    set_queued('0);
    run_cycles(40000);
    report("pull-in");
    check_poll_gaps("pull-in");
    // Plain pull-in stops eight units inside the limit, the spare unit included
    reach = (refresh_pay() == 1 ? 8 : 15) - int'(cfg.pullin_limit);
    if (reach > 0) reach = 0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (debt_low[r] > reach) begin
        fail($sformatf("rank %0d pulled in only to %0d, expected %0d with limit %0d", r, debt_low[r],
                       reach, cfg.pullin_limit));
      end
    end
  endtask

  // Temperature codes through every rate, one poll interval each
  task automatic phase_rates();
    logic [7:0] codes[8] = '{8'h03, 8'h05, 8'h01, 8'h04, 8'h02, 8'h07, 8'h00, 8'h03};
    $display("phase rates: MR4 codes through every shift, a range error and a miss");
    foreach (codes[i]) begin
      for (int r = 0; r < NUM_RANKS; r++) code[r] = codes[i] + 8'(r == 1 && i % 2 == 0 ? 8'h08 : 8'h00);
      clear_stats();
      run_cycles(8000, 700);
      report($sformatf("code 0x%02h", codes[i]));
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (int'($signed(status.shift[r])) != shift[r]) begin
          fail($sformatf("rank %0d shift %0d, table gives %0d", r, int'($signed(status.shift[r])),
                         shift[r]));
        end
        if (mrr_count[r] == 0) fail($sformatf("rank %0d not polled", r));
      end
    end
    if (range_expected == 0 || miss_expected == 0) fail("range or miss case not reached");
  endtask

  // Self-refresh holds the debt, and SRX owes a full round
  task automatic phase_self_refresh();
    int held;
    $display("phase self-refresh: rank 0 in self-refresh, then SRX");
    clear_stats();
    set_queued('0);
    rank_sr[0] <= 1'b1;
    repeat (20) @(posedge clk);
    held = debt[0];
    run_cycles(6000);
    if (debt[0] != held) fail($sformatf("debt moved in self-refresh from %0d to %0d", held, debt[0]));
    rank_sr[0] <= 1'b0;
    srx[0] <= 1'b1;
    srx_cycle = cycle;
    @(posedge clk);
    srx[0] <= 1'b0;
    sr_want[0] <= 1'b1;
    run_cycles(8000);

    // Give entry more time where the other rank takes turns at its limit
    for (int i = 0; i < 32 && (round_owed[0] || !round_done[0]); i++) run_cycles(1000);
    $display("self-refresh entry allowed after %0d cycles", cycle - srx_cycle);
    sr_want[0] <= 1'b0;
    if (round_owed[0]) fail("no full round after SRX");
    if (!round_done[0]) fail("round done still low after a full round");
    report("self-refresh");
  endtask

  // Self-refresh entry at 4x with the debt near its limit: the entry waits
  // and the rank pays until the lead plus tXSR is left
  task automatic phase_sr_lead();
    logic [MAX_RANKS-1:0][NUM_BANKS-1:0] all;
    int held_cycles;
    int waited;
    int tick_saved;
    int paid_held;
    int gaps;
    bit paid_last;
    all = '1;
    tick_saved = tick_max;
    tick_max = 1;
    $display("phase self-refresh lead: entry held at 4x inside the lead plus tXSR of %0d sixteenths",
             lead_exit_sixteenths(2));
    for (int r = 0; r < NUM_RANKS; r++) code[r] = 8'h05;
    set_queued(all);
    run_cycles(6000);
    set_queued('0);
    $display("rank 0 at debt %0d before the entry request", debt[0]);
    held_cycles = 0;
    waited = 0;
    paid_held = 0;
    gaps = 0;
    paid_last = 1'b0;
    sr_want[0] <= 1'b1;
    @(posedge clk);

    // Count the refreshes paid while the entry is held, and the cycles after
    // them with no request although the rank is still short and no audio
    // holds refresh back. The view after a payment takes the lead compare of
    // the cycle before, so a unit that falls due in the acknowledge cycle
    // can leave one such cycle.
    while (waited < 20000) begin
      @(negedge clk);
      if (round_done[0]) break;
      if (exit_short(debt[0], accumulator[0], shift[0])) begin
        held_cycles++;
        if (paid_last && !req.valid && !built_audio) begin
          gaps++;
          $display("cycle %0d: no request after a paid refresh, debt %0d, accumulator %0d", cycle,
                   debt[0], accumulator[0]);
        end
      end
      paid_last = ack && is_refresh(req) && req.cs[0];
      if (paid_last) paid_held++;
      waited++;
    end
    if (!round_done[0]) fail("self-refresh entry still held after 20000 cycles");
    $display("entry allowed after %0d cycles at debt %0d, %0d of them inside the lead plus tXSR",
             waited, debt[0], held_cycles);
    if (held_cycles == 0 && cfg.postpone_limit > 8) fail("the entry was never held");
    $display("%0d refreshes paid while the entry was held, %0d cycles after them without a request",
             paid_held, gaps);
    if (gaps > 1) fail("refreshes owed for the entry did not follow the ones before at once");

    // Enter and leave with the round paid. The wish drops between edges,
    // so that the model and the unit see it fall in the same cycle.
    @(negedge clk);
    rank_sr[0] <= 1'b1;
    sr_want[0] <= 1'b0;
    repeat (200) @(posedge clk);
    rank_sr[0] <= 1'b0;
    srx[0] <= 1'b1;
    srx_cycle = cycle;
    @(posedge clk);
    srx[0] <= 1'b0;
    sr_want[0] <= 1'b1;
    run_cycles(6000);
    @(negedge clk);
    sr_want[0] <= 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) code[r] = 8'h03;
    tick_max = tick_saved;
    run_cycles(6000);
    report("self-refresh lead");
  endtask

  // Disabled: no request, debt grows
  task automatic phase_disabled();
    int start;
    $display("phase disabled");
    start = debt[0];
    enable <= 1'b0;
    run_cycles(1500);
    if (debt[0] <= start) fail("debt did not grow while disabled");
    enable <= 1'b1;
    enabled_cycle = cycle;
    run_cycles(20000);
    report("disabled");
  endtask

  // Raise a switch payment while a limit-class refresh is presented, and
  // hold the decisions for three cycles so that the unit sees the switch
  // with the rank at the limit class
  task automatic switch_at_limit();
    int waited;
    int rank;
    waited = 0;
    while (!(is_refresh(req) && req.prio == MPRI_LIMIT) && waited < 40000) begin
      @(negedge clk);
      waited++;
    end
    if (!(is_refresh(req) && req.prio == MPRI_LIMIT)) begin
      fail("no limit-class refresh before the switch");
      pay_switch <= 1'b1;
      return;
    end
    rank = lowest_rank(req.cs);
    hold_ack = 1'b1;
    pay_switch <= 1'b1;
    $display("cycle %0d: switch raised under %s rank %0d at the limit class, debt %0d", cycle,
             req.cmd.name(), rank, debt[rank]);
    repeat (3) @(posedge clk);
    @(negedge clk);
    hold_ack = 1'b0;
  endtask

  // Payment before a switch, raised under a limit-class refresh
  task automatic phase_switch();
    int waited;
    logic [MAX_RANKS-1:0][NUM_BANKS-1:0] all;
    all = '1;
    $display("phase switch: debt built up, then paid below the switch threshold");
    set_queued(all);
    run_cycles(15000);
    switch_at_limit();
    waited = 0;
    while (!switch_ready && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!switch_ready) fail("switch never ready");
    $display("switch ready after %0d cycles", waited);
    pay_switch <= 1'b0;
    set_queued('0);
    run_cycles(2000);
  endtask

  // A stretched clock cycle in a switch carries 15 ticks at 4x, which come
  // out one unit per cycle
  task automatic phase_stretch();
    int start_debt;
    int tick_saved;
    $display("phase stretch: 15 ticks in one cycle at 4x while disabled");
    for (int r = 0; r < NUM_RANKS; r++) code[r] = 8'h05;
    set_queued('0);
    run_cycles(6000);
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (shift[r] != 2) fail($sformatf("rank %0d shift %0d before the stretch", r, shift[r]));
    end
    // Pay down at the real tick rate with prompt acknowledges
    tick_saved = tick_max;
    tick_max = 1;
    ack_delay_max = 0;
    pay_switch <= 1'b1;
    for (int i = 0; i < 20000 && !switch_ready; i++) @(posedge clk);
    if (!switch_ready) fail("switch never ready before the stretch");
    enable <= 1'b0;
    pay_switch <= 1'b0;
    run_cycles(4);
    start_debt = debt[0];
    stretch_ticks = 15;
    run_cycles(40);
    $display("stretch: rank 0 debt from %0d to %0d", start_debt, debt[0]);
    if (debt[0] < start_debt + 5 && debt[0] < 127) begin
      fail($sformatf("debt grew only from %0d to %0d", start_debt, debt[0]));
    end
    enable <= 1'b1;
    enabled_cycle = cycle;
    tick_max = tick_saved;
    ack_delay_max = ACK_DELAY_MAX;
    for (int r = 0; r < NUM_RANKS; r++) code[r] = 8'h03;
    run_cycles(6000);
    report("stretch");
  endtask

  // A switch without self-refresh at 2x: the payment leaves room for a 4 us
  // blackout and the lead after it
  task automatic phase_blackout();
    int  tick_saved;
    longint ticks_start;
    bit  short_at_pause [MAX_RANKS];
    logic [MAX_RANKS-1:0][NUM_BANKS-1:0] all;
    all = '1;
    $display("phase blackout: switch payment at 2x, then 99 ticks with refresh paused");
    for (int r = 0; r < NUM_RANKS; r++) code[r] = 8'h04;
    set_queued(all);
    run_cycles(6000);
    set_queued('0);
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (shift[r] != 1) fail($sformatf("rank %0d shift %0d before the blackout", r, shift[r]));
    end

    // Pay down for the switch
    tick_saved = tick_max;
    tick_max = 1;
    ack_delay_max = 0;
    pay_switch <= 1'b1;
    for (int i = 0; i < 20000 && !switch_ready; i++) @(posedge clk);
    if (!switch_ready) fail("switch never ready before the blackout");
    enable <= 1'b0;
    pay_switch <= 1'b0;
    @(negedge clk);
    for (int r = 0; r < NUM_RANKS; r++) begin
      // A unit can come out between the readiness and the pause
      short_at_pause[r] = switch_short(debt[r], accumulator[r], shift[r], shift[r]) && !can_pay(debt[r] - 1, int'(cfg.pullin_limit), shift[r]);
      $display("rank %0d paused at debt %0d for %0d blackout units%s", r, debt[r],
               blackout_units(shift[r]), short_at_pause[r] ? ", limits too tight to cover it" : "");
    end

    // Let 4 us of reference time pass
    ticks_start = ticks_total;
    while (ticks_total < ticks_start + 99) @(posedge clk);
    @(negedge clk);
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("rank %0d debt %0d after the blackout, limit %0d", r, debt[r], cfg.postpone_limit);
      if (!short_at_pause[r] && (short_of_lead(debt[r], accumulator[r], shift[r])
                                 || debt[r] > int'(cfg.postpone_limit))) begin
        fail($sformatf("rank %0d at debt %0d, accumulator %0d, short of its lead after the blackout",
                       r, debt[r], accumulator[r]));
      end
    end
    enable <= 1'b1;
    enabled_cycle = cycle;
    tick_max = tick_saved;
    ack_delay_max = ACK_DELAY_MAX;
    for (int r = 0; r < NUM_RANKS; r++) code[r] = 8'h03;
    run_cycles(6000);
    report("blackout");
  endtask

  // Ranks in refresh miss at 4x whose limit REFABs follow one another: once
  // the temperature falls, the next poll of each rank must go out and bring
  // the rank back to 1x. A poll in refresh miss is a late item that is late
  // after 1,024 ticks in the late window. It may first wait while each other
  // item holds the window once, for 1,024 ticks and its decision, and each
  // decision waits for the held request, one request of every other rank
  // and its own rank's tRFCab. The second round runs the same with audio on
  // its way in almost every cycle, and the third also decides every
  // limit-class request in the longest time, c and for an MRR F more, so
  // that other requests are decided while a late poll waits.
  task automatic phase_poll_no_pace(bit with_audio, bit slow);
    int decide;
    int bound;
    int waited;
    bit back;
    decide = ((NUM_RANKS + 1) * ((int'(timing.rfcab) + 3) / 4 + 2) + 4) * tick_max;
    if (slow) begin
      decide += (NUM_RANKS + 1) * (limit_cycles() + slot_cycles()) * tick_max;
    end
    bound = 1024 + decide + NUM_RANKS * (1024 + decide);
    $display("phase poll in refresh miss%s%s: tRFCab %0d tCK, poll bound %0d ticks",
             with_audio ? " under audio" : "", slow ? " with slow limit decisions" : "",
             timing.rfcab, bound);
    for (int r = 0; r < NUM_RANKS; r++) code[r] = 8'h05;
    set_queued('0);
    audio_per_mille = 0;
    waited = 0;
    while (waited < 20000) begin
      bit all_miss;
      run_cycles(100);
      waited += 100;
      all_miss = 1'b1;
      for (int r = 0; r < NUM_RANKS; r++) all_miss &= in_miss(r) && debt[r] > int'(cfg.postpone_limit);
      if (all_miss) break;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("rank %0d at shift %0d, debt %0d, %sin refresh miss", r, shift[r], debt[r],
               in_miss(r) ? "" : "not ");
      if (!in_miss(r)) fail($sformatf("rank %0d did not reach refresh miss", r));
    end

    // Let the temperature fall and wait for the next poll of every rank
    if (with_audio) audio_per_mille = 1000;
    @(negedge clk);
    slow_limit = slow;
    clear_stats();
    for (int r = 0; r < NUM_RANKS; r++) code[r] = 8'h03;
    waited = 0;
    back = 1'b0;
    while (!back && waited < 4 * (int'(cfg.temp_interval) + bound) / tick_max) begin
      run_cycles(100);
      waited += 100;
      back = 1'b1;
      for (int r = 0; r < NUM_RANKS; r++) back &= (shift[r] == 0);
    end
    @(negedge clk);
    slow_limit = 1'b0;
    audio_per_mille = 0;
    report(with_audio ? "poll in refresh miss under audio" : "poll in refresh miss");
    $display("%0d cycles with a late poll waiting, %0d turns passed on at the limit class",
             late_kept, turn_passes);
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("rank %0d: %0d polls in refresh miss, longest wait from due to decision %0d ticks",
               r, miss_polls[r], longest_miss_wait[r]);
      if (shift[r] != 0) begin
        fail($sformatf("rank %0d still at shift %0d %0d cycles after the temperature fell", r,
                       shift[r], waited));
      end
      if (miss_polls[r] == 0) fail($sformatf("rank %0d not polled in refresh miss", r));
      if (longest_miss_wait[r] > bound) begin
        fail($sformatf("poll of rank %0d in refresh miss waited %0d ticks, bound %0d", r,
                       longest_miss_wait[r], bound));
      end
    end
    run_cycles(4000);
  endtask

  // Audio on its way with no three-cycle gap while the polls of ranks that
  // keep pace and the ZQ steps fall due. Each must pass the audio once it is
  // late, after waiting for the late window while each other item holds it
  // at most once, and then wait only for the held request and one request
  // of every other rank, each decided at once at the limit.
  task automatic phase_poll_audio();
    int decide;
    int bound;
    decide = ((NUM_RANKS + 1) * 2 + 4) * (tick_max + 1);
    bound = int'(cfg.escalate_wait) + 2048 + decide + NUM_RANKS * (1024 + decide);
    $display("phase poll under unbroken audio: late after %0d ticks, decided within %0d ticks",
             int'(cfg.escalate_wait) + 2048, bound);
    for (int r = 0; r < NUM_RANKS; r++) code[r] = 8'h03;
    set_queued('0);
    audio_per_mille = 1000;
    run_cycles(200);
    clear_stats();
    run_cycles(7 * 2 * int'(cfg.temp_interval));
    audio_per_mille = 0;
    report("poll under unbroken audio");
    check_zq_steps(NUM_RANKS);
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("rank %0d: %0d late polls, longest wait from due to decision %0d ticks", r,
               late_polls[r], longest_poll_ticks[r]);
      if (in_miss(r)) fail($sformatf("rank %0d in refresh miss", r));
      if (late_polls[r] < 3) begin
        fail($sformatf("rank %0d polled %0d times late under unbroken audio, %0d MRR in all", r,
                       late_polls[r], mrr_count[r]));
      end
      if (longest_poll_ticks[r] > bound) begin
        fail($sformatf("poll of rank %0d waited %0d ticks, bound %0d", r, longest_poll_ticks[r],
                       bound));
      end
    end
    run_cycles(4000);
  endtask

  // Every ZQ step must reach the DFI once it has been open for the
  // escalation wait and 2,048 ticks, the 1,024 ticks and the decision of each
  // other late item that holds the late window first, and its own decision
  task automatic check_zq_steps(int others);
    int bound;
    int decide;
    decide = ((NUM_RANKS + 1) * 2 + 4) * (tick_max + 1);
    bound = int'(cfg.escalate_wait) + 2048 + decide + others * (1024 + decide);
    $display("%0d ZQ steps, longest wait %0d ticks, bound %0d ticks", zq_steps, longest_zq_step,
             bound);
    if (zq_steps < 2 * NUM_RANKS) begin
      fail($sformatf("%0d ZQ steps under unbroken audio, %0d expected at least", zq_steps,
                     2 * NUM_RANKS));
    end
    if (longest_zq_step > bound) begin
      fail($sformatf("a ZQ step waited %0d ticks, bound %0d", longest_zq_step, bound));
    end
  endtask

  // ZQ calibration alone under audio with no three-cycle gap: each step is
  // late after the escalation wait and 2,048 ticks and then passes the audio
  task automatic phase_zq_audio();
    $display("phase ZQ under unbroken audio: late after %0d ticks", int'(cfg.escalate_wait) + 2048);
    set_queued('0);
    audio_per_mille = 1000;
    run_cycles(200);
    clear_stats();
    run_cycles(3 * 2 * int'(cfg.zq_interval));
    audio_per_mille = 0;
    report("ZQ under unbroken audio");
    check_zq_steps(0);
    run_cycles(4000);
  endtask

  // A late MR4 poll under unbroken audio while both ranks pay at the limit
  // class. The stand-in scheduler decides the late item, and then the next
  // limit refresh of each rank, in the longest time the specification
  // gives, and every other limit request at once. Every limit refresh must
  // still reach the DRAM before its debt passes the limit.
  task automatic phase_late_lead(int code_value);
    int target;
    int waited;
    bit ready;
    $display("phase late poll against the limit lead: c %0d cycles, F %0d cycles, lead %0d and late lead %0d sixteenths",
             limit_cycles(), slot_cycles(), lead_sixteenths(), late_lead_sixteenths());

    // Take the multiplier from early polls, with no audio
    for (int r = 0; r < NUM_RANKS; r++) code[r] = 8'(code_value);
    set_queued('0);
    audio_per_mille = 0;
    waited = 0;
    ready = 1'b0;
    while (!ready && waited < 200000) begin
      run_cycles(100);
      waited += 100;
      ready = 1'b1;
      for (int r = 0; r < NUM_RANKS; r++) ready &= (mrr_count[r] > 0) && !poll_wait[r];
    end
    target = shift[0];
    $display("multiplier shift %0d after %0d cycles", target, waited);
    cfg.temp_interval <= 24'd4000;
    run_cycles(4);

    // Keep every bank busy under audio, so that refresh goes out at the limit
    set_queued('1);
    audio_per_mille = 1000;

    // Switch the slow decisions between edges, since the acknowledge follows
    // them combinationally
    @(negedge clk);
    slow_late = 1'b1;
    clear_stats();
    run_cycles(int'(real'(14000) / (0.0768 * (2.0 ** point))));
    @(negedge clk);
    slow_late = 1'b0;
    audio_per_mille = 0;
    set_queued('0);
    report("late poll against the limit lead");
    $display("%0d limit refreshes, the least time left at a limit decision %0d cycles", limit_count,
             least_left_q);
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("rank %0d: %0d late polls, debt up to %0d, limit %0d", r, late_polls[r],
               debt_high[r], cfg.postpone_limit);
      if (shift[r] != target) fail($sformatf("rank %0d at shift %0d, %0d expected", r, shift[r], target));
      if (late_polls[r] < 2) begin
        fail($sformatf("rank %0d polled %0d times late, 2 expected at least", r, late_polls[r]));
      end
      if (debt_high[r] > int'(cfg.postpone_limit)) begin
        fail($sformatf("rank %0d debt reached %0d, over the limit %0d", r, debt_high[r],
                       cfg.postpone_limit));
      end
    end
    run_cycles(4000);
  endtask

  // Rank 0 in refresh miss at 4x, rank 1 at 1x with every bank busy under
  // audio, so that its refreshes go out at the limit class between the limit
  // REFABs of rank 0. The stand-in scheduler decides each limit-class poll
  // only after the wait for an in-flight read slot, F, and the next limit
  // refresh of each rank after it as late as the specification allows.
  // Every limit refresh of rank 1 must still reach the DRAM before its debt
  // passes the limit.
  task automatic phase_miss_lead();
    int waited;
    bit ready;
    $display("phase poll in refresh miss against the limit lead: c %0d cycles, F %0d cycles, lead %0d and late lead %0d sixteenths",
             limit_cycles(), slot_cycles(), lead_sixteenths(), late_lead_sixteenths());

    // Take the multiplier of each rank from its first poll, with no audio
    miss_ranks[0] = 1'b1;
    code[0] = 8'h05;
    code[1] = 8'h03;
    set_queued('0);
    audio_per_mille = 0;
    waited = 0;
    ready = 1'b0;
    while (!ready && waited < 200000) begin
      run_cycles(100);
      waited += 100;
      ready = in_miss(0);
      for (int r = 0; r < NUM_RANKS; r++) ready &= (mrr_count[r] > 0) && !poll_wait[r];
    end
    $display("shifts %0d and %0d after %0d cycles", shift[0], shift[1], waited);
    if (!in_miss(0)) fail("rank 0 did not reach refresh miss");
    if (in_miss(1)) fail("rank 1 in refresh miss at 1x");

    // Keep every bank busy under audio, so that rank 1 pays at the limit
    set_queued('1);
    audio_per_mille = 1000;
    @(negedge clk);
    slow_late = 1'b1;
    clear_stats();
    run_cycles(int'(real'(30000) / (0.0768 * (2.0 ** point))));
    @(negedge clk);
    slow_late = 1'b0;
    audio_per_mille = 0;
    set_queued('0);
    report("poll in refresh miss against the limit lead");
    $display("%0d limit refreshes of rank 1, the least time left at a limit decision %0d cycles",
             limit_rank_count[1], least_left_q);
    $display("rank 0: %0d polls in refresh miss; rank 1: %0d late polls, debt up to %0d, limit %0d",
             miss_polls[0], late_polls[1], debt_high[1], cfg.postpone_limit);
    if (!in_miss(0)) fail("rank 0 left refresh miss");
    if (miss_polls[0] < 4) fail($sformatf("rank 0 polled %0d times in refresh miss, 4 expected at least",
                                          miss_polls[0]));
    if (limit_rank_count[1] < 20) begin
      fail($sformatf("%0d limit refreshes of rank 1, 20 expected at least", limit_rank_count[1]));
    end
    if (debt_high[1] > int'(cfg.postpone_limit)) begin
      fail($sformatf("rank 1 debt reached %0d, over the limit %0d", debt_high[1], cfg.postpone_limit));
    end
    run_cycles(4000);
  endtask

  // Every rank in refresh miss at 1x under queued work on every bank. Queue
  // work can reach a rank in any cycle in which the rank is not in tRFCab
  // after a REFAB, no refresh of it at the drain class or above is
  // presented, and no limit-class target of it is kept free. After each
  // REFAB the rank must be free again within tRFCab and the decision of one
  // limit request, and it must still get about one REFAB per rest.
  int  free_cycles [MAX_RANKS];
  int  blocked_run [MAX_RANKS];
  int  longest_blocked [MAX_RANKS];
  bit  share_on;

  always @(negedge clk) begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      bit blocked;
      if (!share_on) begin
        free_cycles[r] = 0;
        blocked_run[r] = 0;
        longest_blocked[r] = 0;
      end else begin
        blocked = rank_refreshing[r] || limit_banks[r] != '0
            || (req.valid && req.cs[r] && req.prio >= MPRI_DRAIN);
        if (blocked) begin
          blocked_run[r]++;
          if (blocked_run[r] > longest_blocked[r]) longest_blocked[r] = blocked_run[r];
        end else begin
          blocked_run[r] = 0;
          free_cycles[r]++;
        end
      end
    end
  end

  task automatic phase_miss_share();
    int run_length;
    int blocked_bound;
    int refab_least;
    $display("phase refresh miss under queued work: tRFCab %0d tCK, rest %0d cycles after each REFAB",
             timing.rfcab, rest_cycles());
    for (int r = 0; r < NUM_RANKS; r++) code[r] = 8'h03;
    miss_ranks = MAX_RANKS'((1 << NUM_RANKS) - 1);
    set_queued('1);
    run_cycles(2000);
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!in_miss(r)) fail($sformatf("rank %0d not in refresh miss at shift %0d", r, shift[r]));
    end

    // Measure the share of each rank that the queue gets
    clear_stats();
    run_length = 40000;
    share_on = 1'b1;
    run_cycles(run_length);
    share_on = 1'b0;
    set_queued('0);
    report("refresh miss under queued work");
    blocked_bound = (int'(timing.rfcab) + 3) / 4 + limit_cycles();
    refab_least = run_length / (rest_cycles() + limit_cycles()) / 2;
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("rank %0d: free for queue work in %0d of %0d cycles, longest closed stretch %0d cycles (bound %0d), %0d REFAB (at least %0d), %0d polls in refresh miss",
               r, free_cycles[r], run_length, longest_blocked[r], blocked_bound, refab_count[r],
               refab_least, miss_polls[r]);
      if (free_cycles[r] < run_length / 3) begin
        fail($sformatf("rank %0d free for queue work in only %0d of %0d cycles", r,
                       free_cycles[r], run_length));
      end
      if (longest_blocked[r] > blocked_bound) begin
        fail($sformatf("rank %0d closed to queue work for %0d cycles, bound %0d", r,
                       longest_blocked[r], blocked_bound));
      end
      if (refab_count[r] < refab_least) begin
        fail($sformatf("rank %0d got %0d REFAB in refresh miss, %0d expected at least", r,
                       refab_count[r], refab_least));
      end
      if (miss_polls[r] < 2) begin
        fail($sformatf("rank %0d polled %0d times in refresh miss, 2 expected at least", r,
                       miss_polls[r]));
      end
    end
    run_cycles(4000);
  endtask

  // Owe a refresh round on every rank through a short self-refresh
  task automatic owe_round();
    rank_sr <= '1;
    repeat (20) @(posedge clk);
    rank_sr <= '0;
    srx <= MAX_RANKS'((1 << NUM_RANKS) - 1);
    srx_cycle = cycle;
    @(posedge clk);
    srx <= '0;
  endtask

  // Hold a refresh presented at a credit of 1 across a write of the pull-in
  // limit from 3 to 1, and decide it from the second cycle after the write
  task automatic write_under_held();
    int         waited;
    bit         ready;
    int         rank;
    maint_req_t stale;
    $display("phase limit write: a refresh held across the write");
    owe_round();
    waited = 0;
    ready = 1'b0;
    while (!ready && waited < 20000) begin
      @(negedge clk);
      waited++;
      ready = req.valid && !ack && is_refresh(req) && debt[lowest_rank(req.cs)] == -1;
    end
    if (!ready) fail("no refresh presented at a credit of 1");
    hold_ack = 1'b1;
    stale = req;
    rank = lowest_rank(req.cs);
    $display("cycle %0d: %s rank %0d held at debt %0d", cycle, req.cmd.name(), rank, debt[rank]);

    // Write in the next cycle, and release the decisions a cycle after it
    @(posedge clk);
    cfg.pullin_limit <= LIMIT_W'(1);
    repeat (2) @(posedge clk);
    hold_ack = 1'b0;
    #0.1;
    if (req == stale && debt[rank] < 1) begin
      fail($sformatf("%s rank %0d still presented at debt %0d after the write", stale.cmd.name(),
                     rank, debt[rank]));
    end
    run_cycles(20000);
    report("held across the write");
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (round_owed[r]) fail($sformatf("rank %0d round not paid after the write", r));
    end

    // Owe a round again at the old limit for the write under a credit of 2
    cfg.pullin_limit <= LIMIT_W'(3);
    owe_round();
    waited = 0;
    ready = 1'b0;
    while (!ready && waited < 20000) begin
      @(negedge clk);
      waited++;
      ready = !(req.valid && is_refresh(req));
      for (int r = 0; r < NUM_RANKS; r++) ready &= debt[r] <= 1 - int'(cfg.pullin_limit);
    end
    if (!ready) fail("credit of 2 never reached again on every rank");
  endtask

  // Lower the pull-in limit under the credit of every rank, then the
  // postponement limit under the debt. Later decisions keep the new limits.
  task automatic phase_limit_write(bit held_write);
    int  waited;
    bit  ready;
    int  write_debt [MAX_RANKS];
    $display("phase limit write: pull-in limit %0d, postponement limit %0d", cfg.pullin_limit,
             cfg.postpone_limit);
    audio_per_mille = 0;
    set_queued('0);
    run_cycles(3000);

    // Owe a round on every rank, which pulls in up to one unit inside the limit
    owe_round();
    sr_want <= MAX_RANKS'((1 << NUM_RANKS) - 1);
    waited = 0;
    ready = 1'b0;
    while (!ready && waited < 20000) begin
      @(negedge clk);
      waited++;
      ready = !(req.valid && is_refresh(req));
      for (int r = 0; r < NUM_RANKS; r++) ready &= debt[r] <= 1 - int'(cfg.pullin_limit);
    end
    if (!ready) fail("credit of 2 never reached on every rank");
    if (held_write) write_under_held();

    // Lower the pull-in limit from 3 to 1 under a credit of 2
    @(posedge clk);
    for (int r = 0; r < NUM_RANKS; r++) write_debt[r] = debt[r];
    cfg.pullin_limit <= LIMIT_W'(1);
    @(posedge clk);
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("cycle %0d: pull-in limit written to 1 with rank %0d at debt %0d", cycle, r,
               write_debt[r]);
    end
    clear_stats();
    run_cycles(20000);
    report("pull-in limit lowered");

    // The round is still paid, and every debt comes back within the new limit
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (write_debt[r] > -2) fail($sformatf("rank %0d had a credit of only %0d at the write", r,
                                             -write_debt[r]));
      if (round_owed[r]) fail($sformatf("rank %0d round not paid after the write", r));
      if (debt[r] < -1) fail($sformatf("rank %0d debt %0d left past the new pull-in limit", r,
                                       debt[r]));
    end

    // Pull in again with the new limit, which takes no unit below 0
    sr_want <= '0;
    clear_stats();
    run_cycles(10000);
    report("pull-in at the new limit");
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (debt_low[r] < -1) fail($sformatf("rank %0d pulled in to %0d past the limit 1", r,
                                           debt_low[r]));
    end

    // Postpone every rank over 2, then lower the postponement limit under the debt
    set_queued('1);
    waited = 0;
    ready = 1'b0;
    while (!ready && waited < 40000) begin
      @(negedge clk);
      waited++;
      ready = 1'b1;
      for (int r = 0; r < NUM_RANKS; r++) ready &= debt[r] >= 5;
    end
    if (!ready) fail("debt of 5 never reached on every rank");
    @(posedge clk);
    for (int r = 0; r < NUM_RANKS; r++) write_debt[r] = debt[r];
    cfg.postpone_limit <= LIMIT_W'(2);
    over_limit = MAX_RANKS'((1 << NUM_RANKS) - 1);
    over_cycle = cycle + 1;
    @(posedge clk);
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("cycle %0d: postponement limit written to 2 with rank %0d at debt %0d", cycle, r,
               write_debt[r]);
    end
    clear_stats();
    run_cycles(20000);
    report("postponement limit lowered");
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (over_limit[r]) fail($sformatf("rank %0d never came back under the new limit", r));
    end
    set_queued('0);
    run_cycles(2000);
  endtask

  // Take the multiplier of a readout code from the first poll of every rank
  task automatic take_code(int code_value);
    int waited;
    bit ready;
    for (int r = 0; r < NUM_RANKS; r++) code[r] = 8'(code_value);
    waited = 0;
    ready = 1'b0;
    while (!ready && waited < 200000) begin
      run_cycles(100);
      waited += 100;
      ready = 1'b1;
      for (int r = 0; r < NUM_RANKS; r++) ready &= (mrr_count[r] > 0) && !poll_wait[r];
    end
    if (!ready) fail($sformatf("no readout of code 0x%02h on every rank", code_value));
    $display("multiplier shift %0d after %0d cycles", shift[0], waited);
  endtask

  // Wait for the switch to be ready, at most 20,000 cycles
  task automatic wait_switch_ready(output int waited);
    waited = 0;
    while (!switch_ready && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
  endtask

  // A lead between 16 and 32 units is compared exactly, so a switch is ready
  // and a rank allows self-refresh entry as soon as the time left clears it,
  // long before the pull-in limit
  task automatic phase_mid_lead(int code_value);
    logic [MAX_RANKS-1:0][NUM_BANKS-1:0] all;
    int waited;
    int unit16;
    all = '1;
    set_queued('0);
    take_code(code_value);
    unit16 = int'(cfg.refi_unit) >> shift[0];
    $display("phase lead between 16 and 32 units: lead %0d and lead plus tXSR %0d sixteenths, unit %0d sixteenths at shift %0d",
             mode_lead(all_bank_at(shift[0])), lead_exit_sixteenths(shift[0]), unit16, shift[0]);
    if (lead_exit_sixteenths(shift[0]) <= 16 * unit16
        || lead_exit_sixteenths(shift[0]) >= LEAD_UNITS * unit16) begin
      fail("lead plus tXSR not between 16 and 32 units");
    end

    // Pay for a switch with every bank busy, from a debt well above the
    // threshold but short of the limit lead, so that no limit class is held
    set_queued(all);
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (debt[0] < int'(cfg.switch_threshold) + 4 && waited < 20000);
    $display("rank 0 at debt %0d before the switch request", debt[0]);
    pay_switch <= 1'b1;
    wait_switch_ready(waited);
    if (!switch_ready) fail("switch never ready");
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("switch ready after %0d cycles with rank %0d at debt %0d, blackout %0d units", waited,
               r, debt[r], blackout_units(shift[r]));
      if (debt[r] <= 2 - int'(cfg.pullin_limit)) begin
        fail($sformatf("switch ready only with rank %0d at debt %0d, the pull-in limit", r, debt[r]));
      end
    end
    pay_switch <= 1'b0;
    run_cycles(2000);

    // Ask for self-refresh entry from the limit lead, with nothing queued
    run_cycles(6000);
    set_queued('0);
    $display("rank 0 at debt %0d before the entry request", debt[0]);
    sr_want[0] <= 1'b1;
    waited = 0;
    while (!round_done[0] && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (!round_done[0]) fail("self-refresh entry still held after 20000 cycles");
    $display("entry allowed after %0d cycles at debt %0d", waited, debt[0]);
    if (debt[0] <= 2 - int'(cfg.pullin_limit)) begin
      fail($sformatf("entry allowed only at debt %0d, the pull-in limit", debt[0]));
    end

    // Enter, leave and pay the round
    @(negedge clk);
    rank_sr[0] <= 1'b1;
    sr_want[0] <= 1'b0;
    repeat (200) @(posedge clk);
    rank_sr[0] <= 1'b0;
    srx[0] <= 1'b1;
    srx_cycle = cycle;
    @(posedge clk);
    srx[0] <= 1'b0;
    sr_want[0] <= 1'b1;
    for (int i = 0; i < 20 && (round_owed[0] || !round_done[0]); i++) run_cycles(1000);
    if (round_owed[0] || !round_done[0]) fail("round after SRX not paid");
    @(negedge clk);
    sr_want[0] <= 1'b0;
    run_cycles(2000);
    report("lead between 16 and 32 units");
  endtask

  // A per-bank rank that cannot keep pace gains only by REFAB, so a switch
  // payment and the self-refresh entry hold end once the pull-in limit
  // leaves no room for one, and no payment is made by REFPB
  int  payment_refpb;

  task automatic phase_no_pace();
    logic [MAX_RANKS-1:0][NUM_BANKS-1:0] all;
    int waited;
    all = '1;
    $display("phase per-bank without pace: pbr2pbr %0d tCK, tRFCab %0d tCK, all-bank lead %0d and lead plus tXSR %0d sixteenths",
             timing.pbr2pbr, timing.rfcab, mode_lead(1'b1), lead_exit_sixteenths(shift[0]));
    if (pace_at(shift[0]) || in_miss(0)) fail("per-bank refresh keeps pace, or the rank is in refresh miss");

    // Pay for a switch from the limit lead with every bank busy. The blackout
    // is never covered within these limits, so only the room for a REFAB
    // ends the payment.
    set_queued(all);
    run_cycles(3000);
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (debt[0] < 2 && waited < 20000);
    $display("rank 0 at debt %0d before the switch request", debt[0]);
    payment_refpb = 0;
    pay_switch <= 1'b1;
    waited = 0;
    while (!switch_ready && waited < 20000) begin
      @(negedge clk);
      if (ack && req.cmd == CMD_REFPB && req.prio >= MPRI_DRAIN) payment_refpb++;
      waited++;
    end
    if (!switch_ready) fail("switch never ready");
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("switch ready after %0d cycles with rank %0d at debt %0d", waited, r, debt[r]);
    end
    if (payment_refpb != 0) fail($sformatf("%0d switch payments by REFPB", payment_refpb));
    pay_switch <= 1'b0;
    run_cycles(2000);

    // Ask for self-refresh entry from the limit lead, with nothing queued
    run_cycles(3000);
    set_queued('0);
    $display("rank 0 at debt %0d before the entry request", debt[0]);
    payment_refpb = 0;
    sr_want[0] <= 1'b1;
    waited = 0;
    while (!round_done[0] && waited < 20000) begin
      @(negedge clk);
      if (ack && req.cmd == CMD_REFPB && req.cs[0]) payment_refpb++;
      waited++;
    end
    if (!round_done[0]) fail("self-refresh entry still held after 20000 cycles");
    $display("entry allowed after %0d cycles at debt %0d", waited, debt[0]);
    if (payment_refpb != 0) fail($sformatf("%0d REFPB of rank 0 while its entry was held", payment_refpb));

    // Enter, leave and pay the round, by REFAB once the debt leaves room
    @(negedge clk);
    rank_sr[0] <= 1'b1;
    sr_want[0] <= 1'b0;
    repeat (200) @(posedge clk);
    rank_sr[0] <= 1'b0;
    srx[0] <= 1'b1;
    srx_cycle = cycle;
    @(posedge clk);
    srx[0] <= 1'b0;
    sr_want[0] <= 1'b1;
    for (int i = 0; i < 20 && (round_owed[0] || !round_done[0]); i++) run_cycles(1000);
    if (round_owed[0] || !round_done[0]) fail("round after SRX not paid");
    @(negedge clk);
    sr_want[0] <= 1'b0;
    run_cycles(2000);
    report("per-bank without pace");
  endtask

  // Refresh off: a self-refresh exit owes no round, and nothing is requested
  task automatic phase_refresh_off();
    refresh_cfg_t saved;
    $display("phase refresh off: self-refresh exit with refresh off");
    saved = cfg;
    cfg.enable <= 1'b0;
    set_queued('0);
    run_cycles(4);
    rank_sr[0] <= 1'b1;
    run_cycles(20);
    rank_sr[0] <= 1'b0;
    srx[0] <= 1'b1;
    @(posedge clk);
    srx[0] <= 1'b0;
    sr_want[0] <= 1'b1;
    for (int i = 0; i < 200; i++) begin
      @(negedge clk);
      if (!round_done[0]) begin
        fail("round owed after a self-refresh exit with refresh off");
        break;
      end
      if (is_refresh(req)) begin
        fail($sformatf("%s requested with refresh off", req.cmd.name()));
        break;
      end
    end
    if (!switch_ready) fail("switch not ready with refresh off");
    sr_want[0] <= 1'b0;
    cfg <= saved;
    run_cycles(4);
  endtask

  initial begin
    refresh_cfg_t value;
    string name;
    int point_value;
    int limits[];
    limits = '{8, 32, 127};
    cycle = 0;
    failures = 0;
    failures_shown = 30;
    void'($value$plusargs("failures_shown=%d", failures_shown));
    trace_from = -1;
    trace_to = -1;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    srx_cycle = 0;
    enabled_cycle = 0;
    model_on = 1'b0;
    hold_rfcab = 1'b0;
    real_ticks = 1'b0;
    slow_late = 1'b0;
    slow_limit = 1'b0;
    least_left_q = 1 << 30;
    miss_ranks = '0;
    share_on = 1'b0;
    hold_ack = 1'b0;
    over_limit = '0;
    over_cycle = 0;
    decided_pullin = 127;
    built_pullin = 127;
    poll_clock = 0;
    tick_max = 1;
    audio_per_mille = 20;
    void'($value$plusargs("audio_per_mille=%d", audio_per_mille));
    ack_delay_max = ACK_DELAY_MAX;
    rst_n = 1'b0;
    enable = 1'b0;
    pay_switch = 1'b0;
    pay_window = 1'b0;
    window_late = 1'b0;
    refab_switch_count = 0;
    held_limit_taken = 0;
    drain_after_hold = 0;
    for (int r = 0; r < MAX_RANKS; r++) clear_cycles[r] = 0;
    bank_queued = '0;
    rank_sr = '0;
    srx = '0;
    sr_want = '0;
    mrr = '0;
    ticks_total = 0;
    range_expected = 0;
    miss_expected = 0;
    range_seen = 0;
    miss_seen = 0;
    quiet_ticks = 0;
    stretch_ticks = 0;
    for (int r = 0; r < MAX_RANKS; r++) code[r] = 8'h03;
    temp_table = rate_table();
    if ($value$plusargs("tick_max=%d", tick_max)) $display("ticks per cycle up to %0d", tick_max);
    point_value = 3;
    void'($value$plusargs("point=%d", point_value));
    point = POINT_W'(point_value);
    timing = point_timing(point_value);

    // Make the lead longer than 16 units at 2x and 4x
    if ($test$plusargs("long_lead")) begin
      timing.ras = '1;
      timing.wr = '1;
      timing.rppb = '1;
      timing.faw = '1;
    end

    // Refresh miss at 4x in all-bank mode, with tRFCab held by the scheduler
    if ($test$plusargs("poll_no_pace")) begin
      limits.delete();
      value = REFRESH_CFG_DEFAULT;
      value.per_bank = 1'b0;
      value.postpone_limit = LIMIT_W'(32);
      value.pullin_limit = LIMIT_W'(32);
      value.refi_unit = 16'd192;
      value.temp_interval = 24'd2000;
      value.zq_interval = 28'd6000;
      value.escalate_wait = 16'd400;
      timing.rfcab = 9'd300;
      hold_rfcab = 1'b1;
      $display("refresh unit test: %0d ranks in refresh miss at 4x, tREFI/8 of %0d sixteenths",
               NUM_RANKS, value.refi_unit);
      reset_dut(value);
      phase_poll_no_pace(1'b0, 1'b0);
      phase_poll_no_pace(1'b1, 1'b0);
      phase_poll_no_pace(1'b1, 1'b1);
    end

    // ZQ calibration alone, per-bank at 1x, under unbroken audio
    if ($test$plusargs("zq_audio")) begin
      limits.delete();
      value = REFRESH_CFG_DEFAULT;
      value.postpone_limit = LIMIT_W'(32);
      value.pullin_limit = LIMIT_W'(32);
      value.refi_unit = 16'd192;
      value.temp_enable = 1'b0;
      value.zq_interval = 28'd6000;
      value.escalate_wait = 16'd400;
      $display("refresh unit test: %0d ranks, ZQ calibration under unbroken audio", NUM_RANKS);
      reset_dut(value);
      model_on = 1'b1;
      phase_zq_audio();
      model_on = 1'b0;
    end

    // Late polls and ZQ steps against the limit lead at the real tick rate,
    // at the multiplier that the readout code selects
    if ($test$plusargs("late_lead")) begin
      int code_value;
      limits.delete();
      code_value = 3;
      void'($value$plusargs("code=%d", code_value));
      real_ticks = 1'b1;
      value = REFRESH_CFG_DEFAULT;
      value.refi_unit = 16'd191;
      value.temp_interval = 24'd200;
      value.zq_interval = 28'd9000;
      value.escalate_wait = 16'd400;
      $display("refresh unit test: %0d ranks, late items against the limit lead at point %0d",
               NUM_RANKS, point_value);
      reset_dut(value);
      model_on = 1'b1;
      phase_late_lead(code_value);
      model_on = 1'b0;
      real_ticks = 1'b0;
    end

    // One rank in refresh miss beside one at the limit class, all-bank at
    // 40 MHz with tRFCab of eight units at 4x, at the real tick rate
    if ($test$plusargs("miss_lead")) begin
      limits.delete();
      real_ticks = 1'b1;
      hold_rfcab = 1'b1;
      value = REFRESH_CFG_DEFAULT;
      value.per_bank = 1'b0;
      value.refi_unit = 16'd191;
      value.temp_interval = 24'd200;
      value.zq_interval = 28'd9000;
      value.escalate_wait = 16'd400;
      timing.rfcab = 9'd160;
      $display("refresh unit test: rank 0 in refresh miss beside rank 1 at the limit class, point %0d",
               point_value);
      reset_dut(value);
      model_on = 1'b1;
      phase_miss_lead();
      model_on = 1'b0;
      miss_ranks = '0;
      real_ticks = 1'b0;
    end

    // Every rank in refresh miss at 1x, with the reset timing set at 40 MHz
    // and the smallest refi_unit, at the real tick rate
    if ($test$plusargs("miss_share")) begin
      limits.delete();
      real_ticks = 1'b1;
      hold_rfcab = 1'b1;
      value = REFRESH_CFG_DEFAULT;
      value.per_bank = $test$plusargs("per_bank");
      value.refi_unit = 16'd64;
      value.temp_interval = 24'd2000;
      value.zq_interval = 28'd9000;
      value.escalate_wait = 16'd400;
      timing = TIMING_DEFAULT;
      $display("refresh unit test: %0d ranks in refresh miss under queued work, %s, point %0d",
               NUM_RANKS, value.per_bank ? "per-bank" : "all-bank", point_value);
      reset_dut(value);
      model_on = 1'b1;
      phase_miss_share();
      model_on = 1'b0;
      miss_ranks = '0;
      real_ticks = 1'b0;
    end

    // Limits lowered under the debt and credit already taken
    if ($test$plusargs("limit_write")) begin
      limits.delete();
      value = REFRESH_CFG_DEFAULT;
      value.per_bank = !$test$plusargs("all_bank");
      value.postpone_limit = LIMIT_W'(8);
      value.pullin_limit = LIMIT_W'(3);
      value.refi_unit = 16'd192;
      value.temp_interval = 24'd2000;
      value.zq_interval = 28'd6000;
      value.escalate_wait = 16'd400;
      $display("refresh unit test: %0d ranks, limits written while refresh runs", NUM_RANKS);
      reset_dut(value);
      model_on = 1'b1;
      phase_limit_write($test$plusargs("held"));
      model_on = 1'b0;
    end

    // Leads of 16 to 32 units at the multiplier that the code selects
    if ($test$plusargs("mid_lead")) begin
      int code_value;
      limits.delete();
      code_value = 4;
      void'($value$plusargs("code=%d", code_value));
      value = REFRESH_CFG_DEFAULT;
      value.postpone_limit = LIMIT_W'(32);
      value.pullin_limit = LIMIT_W'(32);
      value.refi_unit = 16'd192;
      value.temp_interval = 24'd2000;
      value.zq_interval = 28'd6000;
      value.escalate_wait = 16'd400;
      timing.ras = '1;
      timing.wr = '1;
      timing.rppb = '1;
      timing.faw = '1;
      $display("refresh unit test: %0d ranks, lead between 16 and 32 units", NUM_RANKS);
      reset_dut(value);
      model_on = 1'b1;
      phase_mid_lead(code_value);
      model_on = 1'b0;
    end

    // Per-bank mode with pbr2pbr over one unit, and limits that leave a
    // REFAB little room
    if ($test$plusargs("no_pace")) begin
      limits.delete();
      value = REFRESH_CFG_DEFAULT;
      value.postpone_limit = LIMIT_W'(8);
      value.pullin_limit = LIMIT_W'(8);
      value.switch_threshold = LIMIT_W'(0);
      value.refi_unit = 16'd192;
      value.temp_interval = 24'd2000;
      value.zq_interval = 28'd6000;
      value.escalate_wait = 16'd400;
      timing.pbr2pbr = 7'd100;
      timing.rfcab = 9'd200;
      timing.xsr = 9'd511;
      $display("refresh unit test: %0d ranks, per-bank refresh without pace", NUM_RANKS);
      reset_dut(value);
      model_on = 1'b1;
      phase_no_pace();
      model_on = 1'b0;
    end

    // Polls of ranks that keep pace, per-bank at 1x, under unbroken audio
    if ($test$plusargs("poll_audio")) begin
      limits.delete();
      value = REFRESH_CFG_DEFAULT;
      value.postpone_limit = LIMIT_W'(32);
      value.pullin_limit = LIMIT_W'(32);
      value.refi_unit = 16'd192;
      value.temp_interval = 24'd4000;
      value.zq_interval = 28'd6000;
      value.escalate_wait = 16'd400;
      $display("refresh unit test: %0d ranks keeping pace under unbroken audio", NUM_RANKS);
      reset_dut(value);
      model_on = 1'b1;
      phase_poll_audio();
      model_on = 1'b0;
    end

    foreach (limits[i]) begin
      value = REFRESH_CFG_DEFAULT;
      value.postpone_limit = LIMIT_W'(limits[i]);
      value.pullin_limit = LIMIT_W'(limits[i]);
      value.refi_unit = 16'd192;
      value.temp_interval = 24'd2000;
      value.zq_interval = 28'd6000;
      value.escalate_wait = 16'd400;
      $display("refresh unit test: %0d ranks, limits %0d, tREFI/8 of %0d sixteenths", NUM_RANKS,
               limits[i], value.refi_unit);
      reset_dut(value);
      $display("point %0d, limit lead %0d sixteenths of a tick in per-bank mode", point_value,
               lead_sixteenths());
      model_on = 1'b1;
      phase_mixed();
      phase_postpone();
      phase_pullin();
      phase_rates();
      phase_self_refresh();
      phase_disabled();
      phase_switch();
      phase_stretch();
      // With a lead past 16 units every debt is at the limit class at 4x, and
      // the stand-in scheduler has no room left for the payment these need
      if (!$test$plusargs("long_lead")) begin
        phase_blackout();
        phase_sr_lead();
      end
      model_on = 1'b0;
      phase_refresh_off();

      // All-bank mode
      value.per_bank = 1'b0;
      reset_dut(value);
      $display("all-bank mode, limit lead %0d sixteenths of a tick", lead_sixteenths());
      model_on = 1'b1;
      phase_mixed();
      phase_postpone();
      phase_pullin();
      model_on = 1'b0;
    end

    $display("%0d reference ticks in all, %0d range and %0d miss events, %0d switch payments by REFAB in per-bank mode",
             ticks_total, range_seen, miss_seen, refab_switch_count);
    if (limits.size() != 0) begin
      if (refab_switch_count == 0) fail("no switch payment by REFAB in per-bank mode");
      $display("%0d cycles of a rank at the limit class behind the other rank's request",
               limit_waits);
      if (NUM_RANKS > 1 && limit_waits == 0) fail("no rank at the limit class behind the other rank");
    end
    if (range_seen != range_expected || miss_seen != miss_expected) begin
      fail($sformatf("%0d range and %0d miss events, table gives %0d and %0d", range_seen, miss_seen,
                     range_expected, miss_expected));
    end
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    if (!$value$plusargs("test=%s", name)) name = "refresh";
    $display("PASS %s", name);
    $finish;
  end

endmodule
