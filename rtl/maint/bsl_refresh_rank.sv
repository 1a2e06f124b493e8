// Refresh debt of one rank

module bsl_refresh_rank
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int RANK = 0
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // Settings and reference time
  input  refresh_cfg_t                i_cfg,
  input  logic                        i_started,
  input  logic                        i_enable,
  input  logic        [3:0]           i_ref_ticks,
  input  logic        [POINT_W-1:0]   i_point,

  // Rank state
  input  logic                        i_in_sr,
  input  logic        [NUM_BANKS-1:0] i_bank_queued,
  input  logic        [NUM_BANKS-1:0] i_bank_ready,
  input  logic                        i_srx,
  input  logic                        i_sr_want,
  input  logic                        i_pay_switch,
  input  logic                        i_switch_sr,
  input  logic                        i_pay_window,

  // Multiplier from the temperature table
  input  logic                        i_shift_load,
  input  refresh_shift_t              i_shift,

  // Limit lead of each mode and the first multiples of refi_unit
  input  logic        [LEAD_W-1:0]    i_lead,
  input  logic        [LEAD_W-1:0]    i_lead_exit,
  input  logic        [LEAD_W-1:0]    i_lead_all,
  input  logic        [LEAD_W-1:0]    i_lead_exit_all,
  input  logic        [LEAD_W+1:0]    i_lead_limit,
  input  logic        [LEAD_W+1:0]    i_lead_limit_all,
  input  logic        [LEAD_STEPS:0][MULTIPLE_W-1:0] i_unit_multiple,

  // Refresh spacings in sixteenths of a tick
  input  logic        [LEAD_W-1:0]    i_pbr2pbr,
  input  logic        [LEAD_W-1:0]    i_rfcpb,
  input  logic        [LEAD_W-1:0]    i_rfcab,
  input  logic        [LEAD_W-1:0]    i_turn,

  // Cycles after a REFAB in refresh miss in which the rank's refresh stays low
  input  logic        [REST_W-1:0]    i_rest,

  // Units that accrue over the longest switch blackout at 1x
  input  logic        [BLACKOUT_W-1:0] i_blackout,

  // PHY window past its response time
  input  logic                        i_window_late,

  // Refresh acknowledged on this rank
  input  logic                        i_paid,
  input  logic                        i_paid_all,
  input  logic        [BANK_W-1:0]    i_paid_bank,

  // Temperature poll
  input  logic                        i_temp_taken,
  output logic                        o_temp_due,

  output maint_req_t                  o_cand,
  output maint_req_t                  o_cand_paid,
  output logic                        o_cand_yield,
  output logic                        o_cand_paid_yield,
  output logic signed [DEBT_W-1:0]    o_debt,
  output refresh_shift_t              o_shift,
  output logic                        o_round_done,
  output logic                        o_wake,
  output logic                        o_switch_ok,
  output logic                        o_window_ok,
  output logic                        o_no_pace
);

  // A tick adds 16 sixteenths scaled by the multiplier, which is a whole
  // number from 4 (0.25x) to 64 (4x), and a unit costs refi_unit of them.
  localparam int ACC_W = 18;
  localparam int INC_W = 10;
  localparam int WIDE_W = DEBT_W + 2;
  localparam int NEAR_W = MULTIPLE_W + 3;
  localparam int PULLIN_LEAD = 1;
  localparam int SWITCH_SPAN_4X = 19;
  localparam int ROUND_RESERVE = NUM_BANKS - PULLIN_LEAD;
  localparam int IDLE_W = 4;
  localparam int CROSSING_DEPTH = 4;
  localparam int DFI_DEPTH = 2;
  localparam int SR_DELAY = CROSSING_DEPTH + DFI_DEPTH - 1;
  localparam int START_DELAY = CROSSING_DEPTH;
  localparam logic [IDLE_W-1:0] PULLIN_IDLE_TICKS = IDLE_W'(8);
  localparam logic [IDLE_W-1:0] WARM_TICKS = IDLE_W'(8);
  localparam logic [ACC_W-1:0] ACC_MAX = '1;
  localparam logic signed [DEBT_W-1:0] DEBT_MAX = {1'b0, {(DEBT_W - 1) {1'b1}}};
  localparam int NUM_SHIFTS = 5;
  localparam int SHIFT_LOW = -2;
  localparam int SHIFT_HIGH = 2;
  localparam int PLACE_W = $clog2(NUM_SHIFTS);

  // Parts of a reference period are timed in 1/48 of a 320 MHz cycle, in
  // which a tick of 24.576 MHz is exactly 625 and a cycle at point p is
  // 48 * 2 ** p.
  localparam int PART_W = 11;
  localparam int CARRY_W = 13;
  localparam int TICK_TIME = 625;
  localparam int CYCLE_TIME = 48;
  localparam logic [PART_W-1:0] PART_MAX = '1;
  localparam logic signed [CARRY_W-1:0] CARRY_MAX = {1'b0, {(CARRY_W - 1) {1'b1}}};

  logic        [ACC_W-1:0]     acc_r;
  logic        [ACC_W-1:0]     acc_nxt;
  logic signed [DEBT_W-1:0]    debt_r;
  logic signed [DEBT_W-1:0]    debt_nxt;
  refresh_shift_t              shift_r;
  refresh_shift_t              shift_nxt;
  logic        [NUM_BANKS-1:0] round_r;
  logic        [NUM_BANKS-1:0] round_nxt;
  logic                        round_done_r;
  logic                        round_done_nxt;
  logic                        wake_r;
  logic                        wake_nxt;
  logic        [23:0]          temp_count_r;
  logic        [23:0]          temp_count_nxt;
  logic                        temp_due_r;
  logic                        temp_due_nxt;
  logic        [IDLE_W-1:0]    idle_r;
  logic        [IDLE_W-1:0]    idle_nxt;
  logic        [IDLE_W-1:0]    warm_count_r;
  logic        [IDLE_W-1:0]    warm_count_nxt;
  logic        [NUM_BANKS-1:0] warm_now_r;
  logic        [NUM_BANKS-1:0] warm_now_nxt;
  logic        [NUM_BANKS-1:0] warm_old_r;
  logic        [NUM_BANKS-1:0] warm_old_nxt;
  logic        [LEAD_STEPS-1:0] near_r;
  logic        [LEAD_STEPS-1:0] near_nxt;
  logic        [LEAD_STEPS-1:0] near_exit_r;
  logic        [LEAD_STEPS-1:0] near_exit_nxt;
  logic        [LEAD_STEPS-1:0] near_limit_r;
  logic        [LEAD_STEPS-1:0] near_limit_nxt;
  logic signed [WIDE_W-1:0]    limit_r;
  logic signed [WIDE_W-1:0]    limit_nxt;
  logic signed [WIDE_W-1:0]    switch_limit_r;
  logic signed [WIDE_W-1:0]    switch_limit_nxt;
  logic                        pace_r;
  logic                        pace_nxt;
  logic                        no_pace_r;
  logic                        no_pace_nxt;
  logic                        late_pace_r;
  logic                        late_pace_nxt;
  logic        [NUM_SHIFTS-1:0] pace_at_r;
  logic        [NUM_SHIFTS-1:0] pace_at_nxt;
  logic        [NUM_SHIFTS-1:0] no_pace_at_r;
  logic        [NUM_SHIFTS-1:0] no_pace_at_nxt;
  logic        [NUM_SHIFTS-1:0] late_pace_at_r;
  logic        [NUM_SHIFTS-1:0] late_pace_at_nxt;
  logic        [SR_DELAY-1:0]  sr_delay_r;
  logic        [SR_DELAY-1:0]  sr_delay_nxt;
  logic        [START_DELAY-1:0] start_delay_r;
  logic        [START_DELAY-1:0] start_delay_nxt;
  logic        [PART_W-1:0]    part_r;
  logic        [PART_W-1:0]    part_nxt;
  logic signed [CARRY_W-1:0]   carry_r;
  logic signed [CARRY_W-1:0]   carry_nxt;
  logic                        resumed_r;
  logic                        resumed_nxt;
  logic                        whole_r;
  logic                        whole_nxt;
  logic        [REST_W-1:0]    rest_r;
  logic        [REST_W-1:0]    rest_nxt;
  logic                        resting_r;
  logic                        resting_nxt;
  logic                        rest_long_r;
  logic                        rest_long_nxt;
  logic                        limit_hold_r;
  logic                        limit_hold_nxt;
  logic signed [WIDE_W-1:0]    hold_level_r;
  logic signed [WIDE_W-1:0]    hold_level_nxt;

  logic        [PLACE_W-1:0]   shift_place_nxt;
  logic        [NUM_SHIFTS-1:0] shift_hot_nxt;
  logic                        active;
  logic                        active_next;
  logic                        paused;
  logic                        paused_next;
  logic                        accrue;
  logic                        accrue_next;
  logic                        arrival;
  logic                        single;
  logic                        counting;
  logic signed [CARRY_W+1:0]   worth;
  logic        [INC_W-1:0]     increment;
  logic        [ACC_W:0]       acc_sum;
  logic                        unit_due;
  logic signed [WIDE_W-1:0]    debt_wide;
  logic signed [WIDE_W-1:0]    pay;
  logic signed [WIDE_W-1:0]    pullin;
  logic signed [WIDE_W-1:0]    pullin_floor;
  logic signed [WIDE_W-1:0]    switch_level;
  logic signed [WIDE_W-1:0]    switch_floor;
  logic signed [WIDE_W-1:0]    blackout_units;
  logic                        can_pay;
  logic                        exit_short;
  logic                        exit_short_paid;
  logic signed [WIDE_W-1:0]    window_level;
  logic signed [WIDE_W-1:0]    paid_units;
  logic signed [WIDE_W-1:0]    warm_level;
  logic                        rank_idle;
  logic                        idle_long;
  logic        [NUM_BANKS-1:0] warm;
  logic        [NUM_BANKS-1:0] round_paid;

  // The rank now, and as it will be once the held refresh is paid
  logic signed [WIDE_W-1:0]         view_debt       [2];
  logic        [1:0][NUM_BANKS-1:0] view_round;
  logic        [1:0]                view_round_done;
  logic        [1:0]                view_at_limit;
  logic        [1:0]                view_held;
  logic        [1:0]                view_limit;
  logic        [1:0]                view_switch_short;
  logic        [1:0]                view_switch_pay;
  logic        [1:0]                view_window_pay;
  logic        [1:0]                view_drain;
  logic        [1:0]                view_round_want;
  logic        [1:0]                view_round_due;
  logic        [1:0]                view_yield;
  logic        [1:0]                view_resting;
  maint_req_t  [1:0]                view_cand;

  // Tell whether the time left before a debt passes the limit is below the
  // lead. Past the last step the compare of the last step stands in, so a
  // lead longer than the steps raises the class early rather than late.
  function automatic logic short_of_lead(logic signed [WIDE_W-1:0] debt,
                                         logic signed [WIDE_W-1:0] limit,
                                         logic        [LEAD_STEPS-1:0] near);
    logic signed [WIDE_W-1:0] left;
    logic        [WIDE_W-1:0] index;
    left = limit - debt;
    index = WIDE_W'(left - WIDE_W'(1));
    if (left <= 0) begin
      return 1'b1;
    end else if (left <= WIDE_W'(LEAD_STEPS)) begin
      return near[index[$clog2(LEAD_STEPS)-1:0]];
    end
    return near[LEAD_STEPS-1];
  endfunction

  // Raise a refresh to the limit class once its time left is below the lead
  function automatic logic at_limit(logic signed [WIDE_W-1:0] debt,
                                    logic signed [WIDE_W-1:0] limit,
                                    logic        [LEAD_STEPS-1:0] near);
    return (debt >= WIDE_W'(1)) && short_of_lead(debt, limit, near);
  endfunction

  // Place a shift among the five multipliers, the nearest end outside them.
  // The place is also the shift of four times the multiplier.
  function automatic logic [PLACE_W-1:0] shift_place(refresh_shift_t shift);
    if (int'(shift) < SHIFT_LOW) begin
      return '0;
    end else if (int'(shift) > SHIFT_HIGH) begin
      return PLACE_W'(NUM_SHIFTS - 1);
    end
    return PLACE_W'(int'(shift) - SHIFT_LOW);
  endfunction

  // Scale a time by four times the multiplier, so that 0.25x stays whole
  function automatic logic [NEAR_W-1:0] scale4(logic [NEAR_W-1:0] value, refresh_shift_t shift);
    return value << shift_place(shift);
  endfunction

  // Scale the elapsed ticks by the multiplier in force
  assign increment = INC_W'({i_ref_ticks, 2'b00}) << shift_place(shift_r);

  // Delay the self-refresh state and the start to the ticks they cover.
  // A tick is counted four cycles after its edge, and the device pauses at
  // the SRE and resumes at the SRX on the DFI, two cycles after the decision
  // and one after the rank state changes.
  assign sr_delay_nxt = {sr_delay_r[SR_DELAY-2:0], i_in_sr};
  assign start_delay_nxt = {start_delay_r[START_DELAY-2:0], i_started};

  // Tell which ticks the device accrues, now and in the next cycle
  assign active = start_delay_r[START_DELAY-1] && i_cfg.enable;
  assign active_next = start_delay_r[START_DELAY-2] && i_cfg.enable;
  assign paused = sr_delay_r[SR_DELAY-1];
  assign paused_next = sr_delay_r[SR_DELAY-2];
  assign accrue = active && !paused;
  assign accrue_next = active_next && !paused_next;
  assign arrival = i_ref_ticks != '0;
  assign single = i_ref_ticks == 4'd1;

  // Time the normal-mode part of the period since the last tick. An edge is
  // seen up to a cycle late, so take half a cycle off where accrual stops and
  // add it where accrual starts, which leaves the sampling unbiased.
  always_comb begin
    logic [PART_W:0] sum;
    logic [PART_W:0] cycle_time;
    cycle_time = (PART_W + 1)'(CYCLE_TIME) << i_point;
    sum = arrival ? '0 : {1'b0, part_r};
    if (accrue) begin
      sum = sum + cycle_time;
    end
    if (accrue_next && !accrue) begin
      sum = sum + (cycle_time >> 1);
    end else if (accrue && !accrue_next) begin
      sum = sum - (cycle_time >> 1);
    end
    part_nxt = sum[PART_W] ? PART_MAX : sum[PART_W-1:0];
    if (!i_cfg.enable) begin
      part_nxt = '0;
    end
  end

  // Carry the normal-mode time that the count has not taken. A period split
  // by the start, an SRE or an SRX is worth its timed part, any other period
  // of normal mode a whole tick, and a period in self-refresh nothing. A
  // single tick counts only where the carry plus its worth is above zero, so
  // the count only ever skips ticks, and a carry above zero is taken by a
  // tick in self-refresh. Several ticks in one cycle come only from a
  // stretched cycle. They always count in normal mode and never in
  // self-refresh.
  always_comb begin
    logic signed [CARRY_W+1:0] sum;
    logic signed [CARRY_W+1:0] worth_next;
    logic signed [CARRY_W+1:0] ahead;
    worth = (resumed_r || paused) ? (CARRY_W + 2)'(part_r) : (CARRY_W + 2)'(TICK_TIME);
    sum = (CARRY_W + 2)'(carry_r);
    if (active && arrival) begin
      sum = sum + worth - (counting ? (CARRY_W + 2)'(TICK_TIME) : '0);
    end
    if (sum > (CARRY_W + 2)'(CARRY_MAX)) begin
      carry_nxt = CARRY_MAX;
    end else if (sum < -(CARRY_W + 2)'(CARRY_MAX)) begin
      carry_nxt = -CARRY_MAX;
    end else begin
      carry_nxt = CARRY_W'(sum);
    end
    if (!i_cfg.enable) begin
      carry_nxt = '0;
    end

    // Decide the next single tick a cycle ahead, off the count's own path
    resumed_nxt = resumed_r && !arrival;
    if (accrue_next && !accrue) begin
      resumed_nxt = 1'b1;
    end
    if (!i_cfg.enable) begin
      resumed_nxt = 1'b0;
    end
    worth_next = (resumed_nxt || paused_next) ? (CARRY_W + 2)'(part_nxt)
        : (CARRY_W + 2)'(TICK_TIME);
    ahead = (CARRY_W + 2)'(carry_nxt) + worth_next;
    whole_nxt = ahead > 0;
  end

  // Add reference time and take out at most one unit per cycle. The remainder
  // stays in the accumulator, so no time is lost, and a unit that is owed
  // after a long stretched cycle comes out in the cycles that follow.
  always_comb begin
    if (paused) begin
      counting = active && single && whole_r;
    end else begin
      counting = active && !(single && !whole_r);
    end
  end

  always_comb begin
    acc_sum = {1'b0, acc_r} + (ACC_W + 1)'(increment);
    unit_due = counting && (acc_sum >= (ACC_W + 1)'(i_cfg.refi_unit));
    if (!counting) begin
      acc_nxt = acc_r;
    end else if (unit_due) begin
      acc_nxt = ACC_W'(acc_sum - (ACC_W + 1)'(i_cfg.refi_unit));
    end else if (acc_sum > (ACC_W + 1)'(ACC_MAX)) begin
      acc_nxt = ACC_MAX;
    end else begin
      acc_nxt = ACC_W'(acc_sum);
    end
    if (!i_cfg.enable) begin
      acc_nxt = '0;
    end
  end

  // Settle the debt
  always_comb begin
    logic signed [WIDE_W-1:0] sum;
    sum = WIDE_W'(debt_r);
    if (unit_due && (debt_r != DEBT_MAX)) begin
      sum = sum + WIDE_W'(1);
    end
    if (i_paid) begin
      sum = sum - (i_paid_all ? WIDE_W'(NUM_BANKS) : WIDE_W'(1));
    end
    debt_nxt = DEBT_W'(sum);
    if (!i_cfg.enable) begin
      debt_nxt = '0;
    end
  end

  // Take a new multiplier from the table. It counts from the next cycle's
  // ticks on, and nothing is made up for the time since the MRR.
  assign shift_nxt = i_shift_load ? i_shift : shift_r;
  assign shift_place_nxt = shift_place(shift_nxt);
  assign shift_hot_nxt = NUM_SHIFTS'(1) << shift_place_nxt;

  // Tell whether per-bank refresh keeps pace at each multiplier. REFPBs of
  // one rank come no closer than pbr2pbr, and a round of eight needs rfcpb
  // on each bank, so the spacing must stay below a unit and rfcpb below
  // eight. An all-bank refresh pays eight units per rfcab. Every multiplier
  // is judged from the settings into a register, a cycle behind them like
  // the multiples of refi_unit, so that the table lookup of a readout only
  // selects among the results.
  always_comb begin
    logic [NEAR_W-1:0] unit;
    logic [NEAR_W-1:0] round;
    unit = NEAR_W'({i_cfg.refi_unit, 2'b00});
    round = NEAR_W'({i_cfg.refi_unit, 5'b00000});
    for (int i = 0; i < NUM_SHIFTS; i++) begin
      refresh_shift_t shift;
      shift = refresh_shift_t'(i + SHIFT_LOW);
      pace_at_nxt[i] = (scale4(NEAR_W'(i_pbr2pbr), shift) < unit)
          && (scale4(NEAR_W'(i_rfcpb), shift) < round);
      no_pace_at_nxt[i] = scale4(NEAR_W'(i_rfcab), shift) >= round;
      late_pace_at_nxt[i] = pace_at_nxt[i] && (scale4(NEAR_W'(i_turn), shift) < unit);
    end
  end

  // Select the pace at the next multiplier
  assign pace_nxt = (pace_at_r & shift_hot_nxt) != '0;
  assign no_pace_nxt = i_cfg.enable && ((no_pace_at_r & shift_hot_nxt) != '0);
  assign late_pace_nxt = (late_pace_at_r & shift_hot_nxt) != '0;

  // Compare the time left k units before the limit with the lead, with the
  // lead that the limit class takes while a late item is near, and with the
  // lead plus tXSR for self-refresh entry, for the next cycle. Bit k-1
  // is set when k * refi_unit - acc is below the lead at the multiplier then
  // in force. Both sides are taken four times over, so that the lead scales
  // by whole shifts at 0.25x and 0.5x too. The time left is taken before
  // the unit is taken out of the sum, against one more multiple, so that the
  // unit compare runs alongside. A rank that refreshes all banks at the
  // limit class takes the all-bank lead. The next multiplier only selects
  // the lead, so that the table lookup of a readout meets no adder.
  always_comb begin
    logic        [NEAR_W-1:0]                 acc_now;
    logic        [NUM_SHIFTS-1:0][NEAR_W-1:0] lead_at;
    logic        [NUM_SHIFTS-1:0][NEAR_W-1:0] exit_at;
    logic        [NUM_SHIFTS-1:0][NEAR_W-1:0] limit_at;
    logic signed [NEAR_W:0]                   lead_scaled;
    logic signed [NEAR_W:0]                   exit_scaled;
    logic signed [NEAR_W:0]                   limit_scaled;
    logic signed [NEAR_W:0]                   left;
    logic        [LEAD_STEPS+1:0]             below;
    logic        [LEAD_STEPS+1:0]             below_exit;
    logic        [LEAD_STEPS+1:0]             below_limit;
    acc_now = NEAR_W'({(counting ? acc_sum : {1'b0, acc_r}), 2'b00});
    for (int i = 0; i < NUM_SHIFTS; i++) begin
      refresh_shift_t shift;
      logic           per_bank;
      shift = refresh_shift_t'(i + SHIFT_LOW);
      per_bank = i_cfg.per_bank && pace_at_r[i];
      lead_at[i] = scale4(NEAR_W'(per_bank ? i_lead : i_lead_all), shift);
      exit_at[i] = scale4(NEAR_W'(per_bank ? i_lead_exit : i_lead_exit_all), shift);
      limit_at[i] = scale4(NEAR_W'(per_bank ? i_lead_limit : i_lead_limit_all), shift);
    end
    lead_scaled = '0;
    exit_scaled = '0;
    limit_scaled = '0;
    for (int i = 0; i < NUM_SHIFTS; i++) begin
      if (shift_hot_nxt[i]) begin
        lead_scaled = $signed({1'b0, lead_at[i]});
        exit_scaled = $signed({1'b0, exit_at[i]});
        limit_scaled = $signed({1'b0, limit_at[i]});
      end
    end
    below[0] = 1'b1;
    below_exit[0] = 1'b1;
    below_limit[0] = 1'b1;
    for (int k = 1; k <= LEAD_STEPS + 1; k++) begin
      left = $signed({1'b0, NEAR_W'({i_unit_multiple[k-1], 2'b00})}) - $signed({1'b0, acc_now});
      below[k] = left < lead_scaled;
      below_exit[k] = left < exit_scaled;
      below_limit[k] = left < limit_scaled;
    end
    for (int k = 0; k < LEAD_STEPS; k++) begin
      near_nxt[k] = unit_due ? below[k+2] : below[k+1];
      near_exit_nxt[k] = unit_due ? below_exit[k+2] : below_exit[k+1];
      near_limit_nxt[k] = unit_due ? below_limit[k+2] : below_limit[k+1];
    end
  end

  // Derive the levels from the settings
  always_comb begin
    debt_wide = WIDE_W'(debt_r);
    pay = (i_cfg.per_bank && pace_r) ? WIDE_W'(1) : WIDE_W'(NUM_BANKS);
    paid_units = i_paid_all ? WIDE_W'(NUM_BANKS) : WIDE_W'(1);
    pullin_floor = -$signed(WIDE_W'({1'b0, i_cfg.pullin_limit}));
    if (i_cfg.pullin_limit > LIMIT_W'(PULLIN_LEAD)) begin
      pullin = WIDE_W'({1'b0, i_cfg.pullin_limit}) - WIDE_W'(PULLIN_LEAD);
    end else begin
      pullin = '0;
    end
    switch_level = WIDE_W'({1'b0, i_cfg.switch_threshold});

    // Stop a switch payment at 4x within 19 units of the limit. More would
    // take the payment past the audio FIFO into 40 MHz.
    switch_floor = WIDE_W'({1'b0, i_cfg.postpone_limit}) - WIDE_W'(SWITCH_SPAN_4X);
    if ((shift_r == 3'sd2) && (switch_level < switch_floor)) begin
      switch_level = switch_floor;
    end
    // Count a rank that only REFAB gains for as paid once no REFAB fits in
    // the pull-in limit. REFPBs that fall behind would never reach a lower
    // floor.
    can_pay = (debt_wide + pullin) >= pay;
    window_level = WIDE_W'({1'b0, i_cfg.window_threshold});
    limit_nxt = WIDE_W'({1'b0, i_cfg.postpone_limit}) + WIDE_W'(1);
    if (i_cfg.postpone_limit > LIMIT_W'(1)) begin
      warm_level = WIDE_W'({1'b0, i_cfg.postpone_limit >> 1});
    end else begin
      warm_level = WIDE_W'(1);
    end
    rank_idle = (i_bank_queued == '0);
    idle_long = rank_idle && (idle_r >= PULLIN_IDLE_TICKS);
  end

  // Time how long the rank has had no queued work since counting started.
  // Pull-in waits for a few ticks of it, so that a short gap between bursts
  // does not give a bank to a refresh just before the next burst needs it.
  always_comb begin
    logic [IDLE_W:0] next_idle;
    next_idle = {1'b0, idle_r} + (IDLE_W + 1)'(i_ref_ticks);
    if (!rank_idle || !i_started) begin
      idle_nxt = '0;
    end else if (next_idle[IDLE_W]) begin
      idle_nxt = '1;
    end else begin
      idle_nxt = next_idle[IDLE_W-1:0];
    end
  end

  // Remember which banks had queued work in the last 8 to 16 ticks
  always_comb begin
    logic [IDLE_W:0] next_count;
    next_count = {1'b0, warm_count_r} + (IDLE_W + 1)'(i_ref_ticks);
    warm_now_nxt = warm_now_r | i_bank_queued;
    warm_old_nxt = warm_old_r;
    warm_count_nxt = next_count[IDLE_W-1:0];
    if (next_count >= (IDLE_W + 1)'(WARM_TICKS)) begin
      warm_old_nxt = warm_now_r | i_bank_queued;
      warm_now_nxt = i_bank_queued;
      warm_count_nxt = '0;
    end
    warm = warm_now_r | warm_old_r | i_bank_queued;
  end

  // Scale the blackout units to the next multiplier, rounding up. One unit
  // more covers the cycles between the last payment and the pause. The
  // limit less these units is registered, so that the switch compare takes
  // the debt alone.
  always_comb begin
    case (shift_nxt)
      -3'sd2:  blackout_units = (WIDE_W'(i_blackout) + WIDE_W'(3)) >>> 2;
      -3'sd1:  blackout_units = (WIDE_W'(i_blackout) + WIDE_W'(1)) >>> 1;
      3'sd0:   blackout_units = WIDE_W'(i_blackout);
      3'sd1:   blackout_units = WIDE_W'({i_blackout, 1'b0});
      default: blackout_units = WIDE_W'({i_blackout, 2'b00});
    endcase
    blackout_units = blackout_units + WIDE_W'(1);
    switch_limit_nxt = limit_nxt - blackout_units;
  end

  // Rest a rank in refresh miss for twice tRFCab after each of its REFABs.
  // Its limit-class REFABs would otherwise follow one another and keep every
  // queue command off the rank for good. The rank has passed its limit
  // already, so its refresh gives way to the queue for the second tRFCab.
  always_comb begin
    if (i_paid && i_paid_all && no_pace_r) begin
      rest_nxt = i_rest;
    end else if (rest_r != '0) begin
      rest_nxt = rest_r - 1'b1;
    end else begin
      rest_nxt = '0;
    end
    resting_nxt = rest_nxt != '0;
    rest_long_nxt = rest_nxt > REST_W'(1);
  end

  // Set up the view after payment. The scheduler acknowledges the held
  // request in its decision cycle, and the next refresh of this rank is
  // chosen from this view in that cycle, so that back-to-back refreshes can
  // meet their smallest spacing.
  always_comb begin
    round_paid = round_r | (NUM_BANKS'(1) << i_paid_bank);
    view_debt[0] = debt_wide;
    view_round[0] = round_r;
    view_round_done[0] = round_done_r;
    view_debt[1] = debt_wide - paid_units;
    view_round[1] = (i_paid_all || (round_paid == '1)) ? '0 : round_paid;
    view_round_done[1] = round_done_r || i_paid_all || (round_paid == '1);
    view_resting[0] = no_pace_r && resting_r;
    view_resting[1] = no_pace_r && (i_paid_all || rest_long_r);
  end

  // Hold self-refresh entry while the rank would leave it inside its lead
  assign exit_short = !i_in_sr && !no_pace_r && can_pay && short_of_lead(view_debt[0], limit_r, near_exit_r);
  assign exit_short_paid = !i_in_sr && ((view_debt[1] + pullin) >= pay)
      && !no_pace_r && short_of_lead(view_debt[1], limit_r, near_exit_r);

  // Build the refresh request of each view. The next bank of the round is a
  // bank with no recent work, then one with no queued work that needs no
  // close, then one with no queued work, then any. A bank that has just
  // taken a write is no longer queued but would hold the refresh for tWR.
  always_comb begin
    for (int v = 0; v < 2; v++) begin
      logic                 allowed;
      logic                 all_bank;
      logic signed [WIDE_W-1:0] units;
      logic                 owed;
      logic                 warm_ok;
      logic                 cold_target;
      logic                 pull_in;
      logic [NUM_BANKS-1:0] avail;
      logic [NUM_BANKS-1:0] avail_cold;
      logic [NUM_BANKS-1:0] avail_idle;
      logic [NUM_BANKS-1:0] avail_ready;
      logic [NUM_BANKS-1:0] choose_from;
      logic [BANK_W-1:0]    pick;
      owed = view_debt[v] > 0;
      warm_ok = view_debt[v] >= warm_level;
      view_round_want[v] = ((i_sr_want || i_pay_switch) && !view_round_done[v])
          || (i_sr_want && ((v == 0) ? exit_short : exit_short_paid));
      view_round_due[v] = i_pay_switch && !view_round_done[v];
      view_at_limit[v] = at_limit(view_debt[v], limit_r, near_limit_r);
      view_held[v] = limit_hold_r && i_pay_switch && (view_debt[v] > hold_level_r)
          && (view_debt[v] > switch_level);
      view_limit[v] = view_at_limit[v] || view_held[v];
      view_switch_short[v] = !i_switch_sr
          && short_of_lead(view_debt[v], switch_limit_r, near_r);
      view_switch_pay[v] = i_pay_switch && ((view_debt[v] > switch_level) || view_round_due[v]
          || view_switch_short[v]);
      view_window_pay[v] = i_pay_window && (view_debt[v] > window_level);
      view_drain[v] = view_switch_pay[v] || view_window_pay[v];

      // Pay a switch and the round before its self-refresh entry with
      // all-bank refresh, and the limit class, every payment and every round
      // of a rank whose per-bank refresh cannot keep pace, where the pull-in
      // limit leaves room for eight units. A switch payment at the limit
      // class stays per-bank, because it passes waiting audio. A late
      // window's payment goes all-bank where the ranks taking turns per-bank
      // would not gain a unit per turn.
      all_bank = !i_cfg.per_bank
          || ((((view_switch_pay[v] || (i_pay_switch && view_round_want[v])) && !view_limit[v])
          || (!pace_r && (view_limit[v] || view_drain[v] || view_round_want[v]))
          || (!late_pace_r && view_window_pay[v] && i_window_late))
          && ((view_debt[v] + pullin) >= WIDE_W'(NUM_BANKS)));
      units = all_bank ? WIDE_W'(NUM_BANKS) : WIDE_W'(1);

      // Stop plain pull-in a round of units, the spare one included, inside the limit
      if (owed || view_round_want[v] || view_drain[v]) begin
        allowed = (view_debt[v] + pullin) >= units;
      end else begin
        allowed = (view_debt[v] + pullin) >= (units + WIDE_W'(ROUND_RESERVE));
      end

      avail = ~view_round[v];
      avail_cold = avail & ~warm;
      avail_idle = avail & ~i_bank_queued;
      avail_ready = avail_idle & i_bank_ready;
      if (avail_cold != '0) begin
        choose_from = avail_cold;
      end else if (avail_ready != '0) begin
        choose_from = avail_ready;
      end else if (avail_idle != '0) begin
        choose_from = avail_idle;
      end else begin
        choose_from = avail;
      end
      cold_target = i_cfg.per_bank ? (avail_cold != '0) : (warm == '0);
      pick = '0;
      for (int b = NUM_BANKS - 1; b >= 0; b--) begin
        if (choose_from[b]) begin
          pick = BANK_W'(b);
        end
      end
      pull_in = idle_long && cold_target;

      view_cand[v] = '0;
      view_cand[v].valid = i_enable && i_cfg.enable && !i_in_sr && allowed
          && (view_limit[v] || view_drain[v] || (owed && (cold_target || warm_ok)) || pull_in
          || view_round_want[v]);
      view_cand[v].cmd = all_bank ? CMD_REFAB : CMD_REFPB;
      view_cand[v].cs = MAX_RANKS'(1) << RANK;
      view_cand[v].bank = all_bank ? '0 : pick;
      if (!view_resting[v] && (view_limit[v] || (view_window_pay[v] && i_window_late))) begin
        view_cand[v].prio = MPRI_LIMIT;
      end else if (!view_resting[v] && view_drain[v]) begin
        view_cand[v].prio = MPRI_DRAIN;
      end else if (owed) begin
        view_cand[v].prio = MPRI_POSTPONED;
      end else begin
        view_cand[v].prio = MPRI_BACKGROUND;
      end
    end
  end

  // Let a PHY window's payment yield to audio like a postponable refresh
  // until the window has waited its response time
  always_comb begin
    for (int v = 0; v < 2; v++) begin
      view_yield[v] = (view_cand[v].prio == MPRI_DRAIN) && view_window_pay[v] && !view_switch_pay[v];
    end
  end

  assign o_cand = view_cand[0];
  assign o_cand_paid = view_cand[1];
  assign o_cand_yield = view_yield[0];
  assign o_cand_paid_yield = view_yield[1];

  // Keep the limit class in a switch until the debt is one refresh below
  // where it was raised, or down to the payment level. Where the debt comes
  // back into the lead within each tRFCab, a refresh that fell back to drain
  // class after each REFAB would let the queue open rows that the next raise
  // closes unused, and neither the queued bursts nor the payment would end.
  always_comb begin
    limit_hold_nxt = i_pay_switch && i_cfg.enable && (view_at_limit[0] || view_held[0]);
    hold_level_nxt = hold_level_r;
    if (!limit_hold_r) begin
      hold_level_nxt = debt_wide - ((o_cand.cmd == CMD_REFAB) ? WIDE_W'(NUM_BANKS) : WIDE_W'(1));
    end
  end

  // Track the round and the round owed after a self-refresh exit
  always_comb begin
    round_nxt = round_r;
    round_done_nxt = round_done_r;
    if (i_srx) begin
      round_nxt = '0;
      round_done_nxt = 1'b0;
    end else if (i_paid && i_paid_all) begin
      round_nxt = '0;
      round_done_nxt = 1'b1;
    end else if (i_paid) begin
      round_nxt = (round_paid == '1) ? '0 : round_paid;
      round_done_nxt = round_done_r || (round_paid == '1);
    end

    // Owe no round while refresh is off, since none could pay it
    if (!i_cfg.enable) begin
      round_nxt = '0;
      round_done_nxt = 1'b1;
    end
  end

  // Keep a sleeping rank awake from its limit until its debt is paid
  always_comb begin
    wake_nxt = wake_r;
    if (!i_cfg.enable || (debt_wide <= 0)) begin
      wake_nxt = 1'b0;
    end else if (view_at_limit[0]) begin
      wake_nxt = 1'b1;
    end
  end

  // Count the temperature poll interval
  always_comb begin
    logic [24:0] next_count;
    next_count = {1'b0, temp_count_r} + 25'(i_ref_ticks);
    temp_count_nxt = temp_count_r;
    temp_due_nxt = temp_due_r && !i_temp_taken;
    if (!i_cfg.temp_enable) begin
      temp_count_nxt = '0;
      temp_due_nxt = 1'b0;
    end else if (i_started) begin
      if (!temp_due_r && (next_count >= 25'(i_cfg.temp_interval))) begin
        temp_count_nxt = '0;
        temp_due_nxt = 1'b1;
      end else if (next_count[24] == 1'b0) begin
        temp_count_nxt = next_count[23:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
      debt_r <= '0;
      shift_r <= '0;
      round_r <= '0;
      round_done_r <= 1'b1;
      wake_r <= 1'b0;
      temp_count_r <= '0;
      temp_due_r <= 1'b0;
      idle_r <= '0;
      warm_count_r <= '0;
      warm_now_r <= '0;
      warm_old_r <= '0;
      near_r <= '0;
      near_exit_r <= '0;
      near_limit_r <= '0;
      limit_r <= '0;
      switch_limit_r <= '0;
      pace_r <= 1'b1;
      no_pace_r <= 1'b0;
      late_pace_r <= 1'b1;
      pace_at_r <= '1;
      no_pace_at_r <= '0;
      late_pace_at_r <= '1;
      sr_delay_r <= '0;
      start_delay_r <= '0;
      part_r <= '0;
      carry_r <= '0;
      resumed_r <= 1'b0;
      whole_r <= 1'b1;
      rest_r <= '0;
      resting_r <= 1'b0;
      rest_long_r <= 1'b0;
      limit_hold_r <= 1'b0;
      hold_level_r <= '0;
    end else begin
      acc_r <= acc_nxt;
      debt_r <= debt_nxt;
      shift_r <= shift_nxt;
      round_r <= round_nxt;
      round_done_r <= round_done_nxt;
      wake_r <= wake_nxt;
      temp_count_r <= temp_count_nxt;
      temp_due_r <= temp_due_nxt;
      idle_r <= idle_nxt;
      warm_count_r <= warm_count_nxt;
      warm_now_r <= warm_now_nxt;
      warm_old_r <= warm_old_nxt;
      near_r <= near_nxt;
      near_exit_r <= near_exit_nxt;
      near_limit_r <= near_limit_nxt;
      limit_r <= limit_nxt;
      switch_limit_r <= switch_limit_nxt;
      pace_r <= pace_nxt;
      no_pace_r <= no_pace_nxt;
      late_pace_r <= late_pace_nxt;
      pace_at_r <= pace_at_nxt;
      no_pace_at_r <= no_pace_at_nxt;
      late_pace_at_r <= late_pace_at_nxt;
      sr_delay_r <= sr_delay_nxt;
      start_delay_r <= start_delay_nxt;
      part_r <= part_nxt;
      carry_r <= carry_nxt;
      resumed_r <= resumed_nxt;
      whole_r <= whole_nxt;
      rest_r <= rest_nxt;
      resting_r <= resting_nxt;
      rest_long_r <= rest_long_nxt;
      limit_hold_r <= limit_hold_nxt;
      hold_level_r <= hold_level_nxt;
    end
  end

  // Outputs
  assign o_debt = debt_r;
  assign o_shift = shift_r;
  assign o_round_done = (round_done_r && !exit_short) || !i_cfg.enable;
  assign o_temp_due = temp_due_r;
  assign o_wake = i_cfg.enable && !i_in_sr && (wake_r || view_drain[0] || view_round_want[0]);
  assign o_no_pace = no_pace_r && i_started && !i_in_sr;

  // Count a rank that no mode keeps pace with as ready, so that a switch or
  // a window never waits for a payment that cannot end
  assign o_switch_ok = !i_cfg.enable || i_in_sr || no_pace_r
      || ((debt_wide <= switch_level) && round_done_r && (!view_switch_short[0] || !can_pay));
  assign o_window_ok = !i_cfg.enable || i_in_sr || no_pace_r || (debt_wide <= window_level);

`ifndef SYNTHESIS
  // Assertions
  a_round_never_full: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      round_r != '1);
  // A write can lower a limit under the debt or credit already taken, so
  // these check each decision and each fall of the debt. A refresh
  // presented in the first cycle after a write was built under the old
  // pull-in limit and may still be decided under it.
  logic signed [WIDE_W-1:0] pullin_floor_r;
  logic signed [WIDE_W-1:0] decided_floor;
  always_ff @(posedge i_clk) begin
    pullin_floor_r <= pullin_floor;
  end
  assign decided_floor = (pullin_floor < pullin_floor_r) ? pullin_floor : pullin_floor_r;

  a_pullin_limit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cfg.enable && i_paid) |-> (view_debt[1] >= decided_floor));
  a_pullin_floor: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cfg.enable && (debt_nxt < debt_r)) |-> (WIDE_W'(debt_nxt) >= decided_floor));
  a_postpone_limit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_enable && i_cfg.enable && !i_in_sr && !view_resting[0] && (debt_wide >= WIDE_W'(1))
       && (debt_wide >= limit_r) && (i_cfg.per_bank || ((debt_wide + pullin) >= WIDE_W'(NUM_BANKS))))
      |-> (o_cand.valid && (o_cand.prio == MPRI_LIMIT)));
  a_no_round_off: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_cfg.enable |=> round_done_r);
  a_switch_pays_all: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cand.valid && (o_cand.cmd == CMD_REFPB) && view_switch_pay[0] && !view_limit[0])
      |-> ((debt_wide + pullin) < WIDE_W'(NUM_BANKS)));
  a_shift_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_shift_load |-> ((i_shift >= -3'sd2) && (i_shift <= 3'sd2)));
  a_carry_floor: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (active && single && (carry_r > -CARRY_W'(TICK_TIME))) |=> (carry_r > -CARRY_W'(TICK_TIME)));
  a_whole_in_time: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      whole_r == (((CARRY_W + 2)'(carry_r) + worth) > 0));
  a_limit_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cand.valid && i_pay_switch && view_held[0] && !view_resting[0])
      |-> (o_cand.prio == MPRI_LIMIT));
  a_miss_rest: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (view_resting[0] && o_cand.valid) |-> (o_cand.prio <= MPRI_POSTPONED));
`endif

endmodule
