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

  // Rank state
  input  logic                        i_in_sr,
  input  logic        [NUM_BANKS-1:0] i_bank_queued,
  input  logic        [NUM_BANKS-1:0] i_bank_ready,
  input  logic                        i_srx,
  input  logic                        i_sr_want,
  input  logic                        i_pay_switch,
  input  logic                        i_pay_window,

  // Multiplier from the temperature table
  input  logic                        i_readout,
  input  logic                        i_shift_load,
  input  refresh_shift_t              i_shift,

  // Limit lead and the first multiples of refi_unit
  input  logic        [LEAD_W-1:0]    i_lead,
  input  logic        [LEAD_W-1:0]    i_lead_exit,
  input  logic        [LEAD_W-1:0]    i_lead_poll,
  input  logic        [LEAD_STEPS:0][MULTIPLE_W-1:0] i_unit_multiple,

  // Units that accrue over the longest switch blackout at 1x
  input  logic        [BLACKOUT_W-1:0] i_blackout,

  // Refresh acknowledged on this rank
  input  logic                        i_paid,
  input  logic                        i_paid_all,
  input  logic        [BANK_W-1:0]    i_paid_bank,

  // Temperature poll
  input  logic                        i_temp_taken,
  output logic                        o_temp_due,

  output maint_req_t                  o_cand,
  output maint_req_t                  o_cand_paid,
  output logic signed [DEBT_W-1:0]    o_debt,
  output refresh_shift_t              o_shift,
  output logic                        o_round_done,
  output logic                        o_wake,
  output logic                        o_switch_ok,
  output logic                        o_window_ok,
  output logic                        o_poll_ok
);

  // A tick adds 16 sixteenths scaled by the multiplier, which is a whole
  // number from 4 (0.25x) to 64 (4x), and a unit costs refi_unit of them.
  localparam int ACC_W = 18;
  localparam int INC_W = 10;
  localparam int WIDE_W = DEBT_W + 2;
  localparam int NEAR_W = MULTIPLE_W + 3;
  localparam int PULLIN_LEAD = 1;
  localparam int ROUND_RESERVE = NUM_BANKS - PULLIN_LEAD;
  localparam int IDLE_W = 4;
  localparam int WINDOW_W = 7;
  localparam int BOOST_W = WINDOW_W + 6;
  localparam int AGE_W = 4;
  localparam logic [AGE_W-1:0] RISE_START = AGE_W'(5);
  localparam logic [AGE_W-1:0] FALL_START = AGE_W'(8);
  localparam logic [IDLE_W-1:0] PULLIN_IDLE_TICKS = IDLE_W'(8);
  localparam logic [IDLE_W-1:0] WARM_TICKS = IDLE_W'(8);
  localparam logic [ACC_W-1:0] ACC_MAX = '1;
  localparam logic signed [DEBT_W-1:0] DEBT_MAX = {1'b0, {(DEBT_W - 1) {1'b1}}};
  localparam logic signed [DEBT_W-1:0] DEBT_MIN = {1'b1, {(DEBT_W - 1) {1'b0}}};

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
  logic        [LEAD_STEPS-1:0] near_poll_r;
  logic        [LEAD_STEPS-1:0] near_poll_nxt;
  logic signed [WIDE_W-1:0]    limit_r;
  logic signed [WIDE_W-1:0]    limit_nxt;
  logic                        window_open_r;
  logic                        window_open_nxt;
  logic        [WINDOW_W-1:0]  window_r;
  logic        [WINDOW_W-1:0]  window_nxt;
  logic        [BOOST_W-1:0]   boost_r;
  logic        [BOOST_W-1:0]   boost_nxt;
  logic        [AGE_W-1:0]     age_r;
  logic        [AGE_W-1:0]     age_nxt;
  logic        [WINDOW_W-1:0]  rise_window_r;
  logic        [WINDOW_W-1:0]  rise_window_nxt;
  logic        [WINDOW_W-1:0]  fall_window_r;
  logic        [WINDOW_W-1:0]  fall_window_nxt;
  logic        [BOOST_W-1:0]   drop_r;
  logic        [BOOST_W-1:0]   drop_nxt;
  logic                        readout_r;

  logic                        counting;
  logic        [INC_W-1:0]     increment;
  logic        [WINDOW_W-1:0]  window_ticks;
  logic        [WINDOW_W-1:0]  rise_ticks;
  logic        [WINDOW_W-1:0]  fall_ticks;
  logic                        window_live;
  logic        [BOOST_W-1:0]   boost_fastest;
  logic        [ACC_W:0]       acc_sum;
  logic                        unit_due;
  logic                        take_back;
  logic                        unit_back;
  logic signed [WIDE_W-1:0]    debt_wide;
  logic signed [WIDE_W-1:0]    pay;
  logic signed [WIDE_W-1:0]    pullin;
  logic signed [WIDE_W-1:0]    pullin_floor;
  logic signed [WIDE_W-1:0]    switch_level;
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
  logic        [1:0]                view_switch_short;
  logic        [1:0]                view_drain;
  logic        [1:0]                view_round_want;
  logic        [1:0]                view_round_due;
  maint_req_t  [1:0]                view_cand;

  // Add a cycle's ticks to a window count, saturating
  function automatic logic [WINDOW_W-1:0] add_ticks(logic [WINDOW_W-1:0] count,
                                                    logic [3:0]          ticks);
    logic [WINDOW_W:0] sum;
    sum = (WINDOW_W + 1)'(count) + (WINDOW_W + 1)'(ticks);
    return sum[WINDOW_W] ? '1 : sum[WINDOW_W-1:0];
  endfunction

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

  // Scale the elapsed ticks by the multiplier in force
  always_comb begin
    case (shift_r)
      -3'sd2:  increment = INC_W'({i_ref_ticks, 2'b00});
      -3'sd1:  increment = INC_W'({i_ref_ticks, 3'b000});
      3'sd0:   increment = INC_W'({i_ref_ticks, 4'b0000});
      3'sd1:   increment = INC_W'({i_ref_ticks, 5'b00000});
      3'sd2:   increment = INC_W'({i_ref_ticks, 6'b000000});
      default: increment = (shift_r < 0) ? INC_W'({i_ref_ticks, 2'b00})
                                          : INC_W'({i_ref_ticks, 6'b000000});
    endcase
  end

  // Add reference time and take out at most one unit per cycle. The remainder
  // stays in the accumulator, so no time is lost, and a unit that is owed
  // after a long stretched cycle comes out in the cycles that follow.
  assign counting = i_started && i_cfg.enable && !i_in_sr;

  // Count the ticks from the acknowledge of an MR4 poll to its readout. The
  // window stays open for the cycle after the readout, in which the
  // registered make-up below is added.
  always_comb begin
    window_ticks = add_ticks(window_r, counting ? i_ref_ticks : 4'd0);
    window_live = window_open_r && !readout_r;
    window_open_nxt = (i_temp_taken || window_live) && i_cfg.temp_enable;
    window_nxt = (window_open_nxt && !i_readout) ? window_ticks : '0;
  end

  // Count the ticks of the window again for the make-up at the readout, from
  // the cycle after the acknowledge given by RISE_START for a rise and by
  // FALL_START for a fall. The MRR reaches the device two or three cycles
  // after the acknowledge, and a tick reaches the unit more than three and at
  // most five cycles after its reference edge. A rise therefore counts every
  // tick whose edge can follow the MRR, and a fall only ticks whose edges do.
  always_comb begin
    logic rise_late;
    logic fall_late;
    rise_late = window_live && counting && (age_r >= RISE_START);
    fall_late = window_live && counting && (age_r >= FALL_START);
    rise_ticks = add_ticks(rise_window_r, rise_late ? i_ref_ticks : 4'd0);
    fall_ticks = add_ticks(fall_window_r, fall_late ? i_ref_ticks : 4'd0);
    rise_window_nxt = (window_open_nxt && !i_readout && !i_temp_taken) ? rise_ticks : '0;
    fall_window_nxt = (window_open_nxt && !i_readout && !i_temp_taken) ? fall_ticks : '0;
    if (i_temp_taken) begin
      age_nxt = AGE_W'(1);
    end else if (window_live && (age_r != '1)) begin
      age_nxt = age_r + 1'b1;
    end else begin
      age_nxt = age_r;
    end
  end

  // Make up for a rise of the multiplier in the cycle after the readout. The
  // device counts at the new rate from the MRR on, so the ticks since then
  // are counted again at the difference between the two rates.
  always_comb begin
    logic [2:0]          new_step;
    logic [2:0]          old_step;
    logic [WINDOW_W-1:0] fall_whole;
    new_step = 3'(i_shift + 3'sd2);
    old_step = 3'(shift_r + 3'sd2);
    boost_nxt = '0;
    if (i_shift_load && window_live && (i_shift > shift_r)) begin
      boost_nxt = (BOOST_W'({rise_ticks, 2'b00}) << new_step)
          - (BOOST_W'({rise_ticks, 2'b00}) << old_step);
    end

    // Take a fall back, less one tick, because the first tick counted can
    // still cover time before the MRR. What is left errs toward more refresh.
    fall_whole = (fall_ticks != '0) ? fall_ticks - 1'b1 : '0;
    drop_nxt = drop_r;
    if (!i_cfg.enable) begin
      drop_nxt = '0;
    end else if (i_shift_load && window_live && (i_shift < shift_r)) begin
      drop_nxt = (BOOST_W'({fall_whole, 2'b00}) << old_step)
          - (BOOST_W'({fall_whole, 2'b00}) << new_step);
    end else if (take_back) begin
      if (!unit_back || ((ACC_W + 1)'(drop_r) <= (ACC_W + 1)'(i_cfg.refi_unit))) begin
        drop_nxt = '0;
      end else begin
        drop_nxt = drop_r - BOOST_W'(i_cfg.refi_unit);
      end
    end
    boost_fastest = (BOOST_W'({window_ticks, 2'b00}) << 4)
        - (BOOST_W'({window_ticks, 2'b00}) << old_step);
  end

  // A take-back comes out of the accumulator when it holds enough, and
  // otherwise out of the debt, one unit a cycle. No unit falls due meanwhile.
  always_comb begin
    acc_sum = {1'b0, acc_r} + (ACC_W + 1)'(increment) + (ACC_W + 1)'(boost_r);
    take_back = counting && (drop_r != '0);
    unit_back = take_back && (acc_sum < (ACC_W + 1)'(drop_r));
    unit_due = counting && !take_back && (acc_sum >= (ACC_W + 1)'(i_cfg.refi_unit));
    if (!counting) begin
      acc_nxt = acc_r;
    end else if (take_back && !unit_back) begin
      acc_nxt = ACC_W'(acc_sum - (ACC_W + 1)'(drop_r));
    end else if (unit_back && ((ACC_W + 1)'(drop_r) <= (ACC_W + 1)'(i_cfg.refi_unit))) begin
      acc_nxt = ACC_W'(acc_sum + (ACC_W + 1)'(i_cfg.refi_unit) - (ACC_W + 1)'(drop_r));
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
    if (unit_back && (debt_r != DEBT_MIN)) begin
      sum = sum - WIDE_W'(1);
    end
    if (i_paid) begin
      sum = sum - (i_paid_all ? WIDE_W'(NUM_BANKS) : WIDE_W'(1));
    end
    debt_nxt = DEBT_W'(sum);
    if (!i_cfg.enable) begin
      debt_nxt = '0;
    end
  end

  // Take a new multiplier from the table
  assign shift_nxt = i_shift_load ? i_shift : shift_r;

  // Compare the time left k units before the limit with the lead, and with
  // the lead plus tXSR for self-refresh entry, for the next cycle. Bit k-1 is set when k * refi_unit - acc is below the lead
  // at the multiplier then in force. Both sides are taken four times over,
  // so that the lead scales by whole shifts at 0.25x and 0.5x too. The sum
  // is compared before the unit is taken out of it, against one more
  // multiple, so that the unit compare runs alongside. While an MR4 poll
  // waits for its readout, the device may already count at 4x, so the limit
  // compare takes the window at 4x.
  always_comb begin
    logic [NEAR_W-1:0]     lead_scaled;
    logic [NEAR_W-1:0]     exit_scaled;
    logic [NEAR_W-1:0]     acc_now;
    logic [LEAD_STEPS+1:0] below;
    logic [LEAD_STEPS+1:0] below_exit;
    logic [LEAD_STEPS+1:0] below_poll;
    case (shift_nxt)
      -3'sd2:  begin
        lead_scaled = NEAR_W'(i_lead);
        exit_scaled = NEAR_W'(i_lead_exit);
      end
      -3'sd1:  begin
        lead_scaled = NEAR_W'({i_lead, 1'b0});
        exit_scaled = NEAR_W'({i_lead_exit, 1'b0});
      end
      3'sd0:   begin
        lead_scaled = NEAR_W'({i_lead, 2'b00});
        exit_scaled = NEAR_W'({i_lead_exit, 2'b00});
      end
      3'sd1:   begin
        lead_scaled = NEAR_W'({i_lead, 3'b000});
        exit_scaled = NEAR_W'({i_lead_exit, 3'b000});
      end
      default: begin
        lead_scaled = NEAR_W'({i_lead, 4'b0000});
        exit_scaled = NEAR_W'({i_lead_exit, 4'b0000});
      end
    endcase

    // Add the window at 4x to the lead side, alongside the accumulator sum
    if (window_live) begin
      lead_scaled = NEAR_W'({i_lead, 4'b0000}) + NEAR_W'({boost_fastest, 2'b00});
    end
    acc_now = NEAR_W'({(counting ? acc_sum : {1'b0, acc_r}), 2'b00});
    below[0] = 1'b1;
    below_exit[0] = 1'b1;
    below_poll[0] = 1'b1;
    for (int k = 1; k <= LEAD_STEPS + 1; k++) begin
      below[k] = NEAR_W'({i_unit_multiple[k-1], 2'b00}) < acc_now + lead_scaled;
      below_exit[k] = NEAR_W'({i_unit_multiple[k-1], 2'b00}) < acc_now + exit_scaled;
      below_poll[k] = NEAR_W'({i_unit_multiple[k-1], 2'b00}) < acc_now + NEAR_W'({i_lead_poll, 4'b0000});
    end

    // Compare against one multiple less in a cycle that takes a unit back,
    // which leaves out the take-back and so errs toward an earlier class
    for (int k = 0; k < LEAD_STEPS; k++) begin
      if (unit_due) begin
        near_nxt[k] = below[k+2];
        near_exit_nxt[k] = below_exit[k+2];
        near_poll_nxt[k] = below_poll[k+2];
      end else if (unit_back) begin
        near_nxt[k] = below[k];
        near_exit_nxt[k] = below_exit[k];
        near_poll_nxt[k] = below_poll[k];
      end else begin
        near_nxt[k] = below[k+1];
        near_exit_nxt[k] = below_exit[k+1];
        near_poll_nxt[k] = below_poll[k+1];
      end
    end
  end

  // Derive the levels from the settings
  always_comb begin
    debt_wide = WIDE_W'(debt_r);
    pay = i_cfg.per_bank ? WIDE_W'(1) : WIDE_W'(NUM_BANKS);
    paid_units = i_paid_all ? WIDE_W'(NUM_BANKS) : WIDE_W'(1);
    pullin_floor = -$signed(WIDE_W'({1'b0, i_cfg.pullin_limit}));
    if (i_cfg.pullin_limit > LIMIT_W'(PULLIN_LEAD)) begin
      pullin = WIDE_W'({1'b0, i_cfg.pullin_limit}) - WIDE_W'(PULLIN_LEAD);
    end else begin
      pullin = '0;
    end
    switch_level = WIDE_W'({1'b0, i_cfg.switch_threshold});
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

  // Scale the blackout units to the multiplier in force, rounding up. One
  // unit more covers the cycles between the last payment and the pause.
  always_comb begin
    case (shift_r)
      -3'sd2:  blackout_units = (WIDE_W'(i_blackout) + WIDE_W'(3)) >>> 2;
      -3'sd1:  blackout_units = (WIDE_W'(i_blackout) + WIDE_W'(1)) >>> 1;
      3'sd0:   blackout_units = WIDE_W'(i_blackout);
      3'sd1:   blackout_units = WIDE_W'({i_blackout, 1'b0});
      default: blackout_units = WIDE_W'({i_blackout, 2'b00});
    endcase
    blackout_units = blackout_units + WIDE_W'(1);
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
  end

  // Hold self-refresh entry while the rank would leave it inside its lead
  assign exit_short = !i_in_sr && can_pay && short_of_lead(view_debt[0], limit_r, near_exit_r);
  assign exit_short_paid = !i_in_sr && ((view_debt[1] + pullin) >= pay)
      && short_of_lead(view_debt[1], limit_r, near_exit_r);

  // Build the refresh request of each view. The next bank of the round is a
  // bank with no recent work, then one with no queued work that needs no
  // close, then one with no queued work, then any. A bank that has just
  // taken a write is no longer queued but would hold the refresh for tWR.
  always_comb begin
    for (int v = 0; v < 2; v++) begin
      logic                 allowed;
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
      view_at_limit[v] = at_limit(view_debt[v], limit_r, near_r);
      view_switch_short[v] = short_of_lead(view_debt[v] + blackout_units, limit_r, near_r);
      view_drain[v] = (i_pay_switch && ((view_debt[v] > switch_level) || view_round_due[v]
          || view_switch_short[v]))
          || (i_pay_window && (view_debt[v] > window_level));

      // Stop plain pull-in a round of units, the spare one included, inside the limit
      if (owed || view_round_want[v] || view_drain[v]) begin
        allowed = (view_debt[v] + pullin) >= pay;
      end else begin
        allowed = (view_debt[v] + pullin) >= (pay + WIDE_W'(ROUND_RESERVE));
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
          && (view_at_limit[v] || view_drain[v] || (owed && (cold_target || warm_ok)) || pull_in
          || view_round_want[v]);
      view_cand[v].cmd = i_cfg.per_bank ? CMD_REFPB : CMD_REFAB;
      view_cand[v].cs = MAX_RANKS'(1) << RANK;
      view_cand[v].bank = i_cfg.per_bank ? pick : '0;
      if (view_at_limit[v]) begin
        view_cand[v].prio = MPRI_LIMIT;
      end else if (view_drain[v]) begin
        view_cand[v].prio = MPRI_DRAIN;
      end else if (owed) begin
        view_cand[v].prio = MPRI_POSTPONED;
      end else begin
        view_cand[v].prio = MPRI_BACKGROUND;
      end
    end
  end

  assign o_cand = view_cand[0];
  assign o_cand_paid = view_cand[1];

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
      near_poll_r <= '0;
      limit_r <= '0;
      window_open_r <= 1'b0;
      window_r <= '0;
      boost_r <= '0;
      age_r <= '0;
      rise_window_r <= '0;
      fall_window_r <= '0;
      drop_r <= '0;
      readout_r <= 1'b0;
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
      near_poll_r <= near_poll_nxt;
      limit_r <= limit_nxt;
      window_open_r <= window_open_nxt;
      window_r <= window_nxt;
      boost_r <= boost_nxt;
      age_r <= age_nxt;
      rise_window_r <= rise_window_nxt;
      fall_window_r <= fall_window_nxt;
      drop_r <= drop_nxt;
      readout_r <= i_readout;
    end
  end

  // Outputs
  assign o_debt = debt_r;
  assign o_shift = shift_r;
  assign o_round_done = (round_done_r && !exit_short) || !i_cfg.enable;
  assign o_temp_due = temp_due_r;
  assign o_wake = i_cfg.enable && !i_in_sr && (wake_r || view_drain[0] || view_round_want[0]);
  assign o_switch_ok = !i_cfg.enable || i_in_sr
      || ((debt_wide <= switch_level) && round_done_r && (!view_switch_short[0] || !can_pay));
  assign o_window_ok = !i_cfg.enable || i_in_sr || (debt_wide <= window_level);

  // Hold an MR4 poll while the rank is short of the poll lead at 4x. The
  // limit compare takes an open window at 4x, so a poll there would raise a
  // refresh to the limit class with up to four leads left and let it past
  // waiting audio. At 4x the window changes nothing.
  assign o_poll_ok = !i_cfg.enable || (shift_r == 3'sd2)
      || !short_of_lead(debt_wide, limit_r, near_poll_r);

`ifndef SYNTHESIS
  // Assertions
  a_round_never_full: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      round_r != '1);
  a_pullin_limit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg.enable |-> (debt_wide >= pullin_floor));
  a_no_round_off: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_cfg.enable |=> round_done_r);
  a_shift_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_shift_load |-> ((i_shift >= -3'sd2) && (i_shift <= 3'sd2)));
`endif

endmodule
