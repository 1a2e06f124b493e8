// Refresh, temperature polling and ZQ calibration

module bsl_refresh
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Settings and reference time
  input  refresh_cfg_t                           i_cfg,
  input  temp_entry_t [TEMP_ENTRIES-1:0]         i_temp_table,
  input  logic        [3:0]                      i_ref_ticks,
  input  logic                                   i_enable,

  // Timing set and operating point in force
  input  timing_t                                i_timing,
  input  logic        [POINT_W-1:0]              i_point,

  // Debt payment before a switch or a PHY window
  input  logic                                   i_pay_switch,
  input  logic                                   i_pay_self_refresh,
  input  logic                                   i_pay_window,
  input  logic                                   i_window_late,
  output logic                                   o_switch_ready,
  output logic                                   o_switch_sr,
  output logic                                   o_window_ready,

  // Channel and power state
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] i_bank_queued,
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] i_bank_ready,
  input  logic                                   i_audio_pending,
  input  logic                                   i_audio_wake,
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] i_audio_banks,
  input  logic        [MAX_RANKS-1:0]            i_rank_sr,
  input  logic        [MAX_RANKS-1:0]            i_srx,
  input  logic        [MAX_RANKS-1:0]            i_sr_want,
  output logic        [MAX_RANKS-1:0]            o_round_done,
  output logic        [MAX_RANKS-1:0]            o_wake,

  // Scheduler
  output maint_req_t                             o_req,
  input  logic                                   i_ack,
  output logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] o_limit_banks,
  input  mrr_data_t                              i_mrr,

  // Status and errors
  output refresh_status_t                        o_status,
  output err_event_t                             o_err_range,
  output err_event_t                             o_err_miss,
  output err_event_t                             o_err_refresh_miss
);

  localparam logic [MAX_RANKS-1:0] RANK_MASK = MAX_RANKS'((1 << NUM_RANKS) - 1);
  localparam int NUM_SOURCES = 2 * MAX_RANKS + 1;
  localparam int ZQ_SOURCE = 2 * MAX_RANKS;
  localparam int NUM_ITEMS = MAX_RANKS + 1;
  localparam int ZQ_ITEM = MAX_RANKS;
  localparam int ITEM_W = $clog2(NUM_ITEMS);
  localparam int WAIT_W = 16;
  localparam int ZQ_COUNT_W = 28;
  localparam int REFI_UNIT_MIN = 64;
  localparam int PULLIN_LEAD = 1;
  localparam int ROOM_W = DEBT_W + 2;
  localparam int POLL_LATE_TICKS = 2048;
  localparam int LATE_WINDOW_TICKS = 1024;
  localparam logic [WAIT_W-1:0] LATE_WINDOW_TOP = WAIT_W'((1 << WAIT_W) - 1 - LATE_WINDOW_TICKS);
  localparam logic [MR_ADDR_W-1:0] MR_TEMPERATURE = MR_ADDR_W'(4);
  localparam int SPAN_W = 10;
  localparam int PATH_W = 12;
  localparam int SCALED_W = 16;
  localparam int LATE_W = LEAD_W + 2;
  localparam int LATE_SCALED_W = SCALED_W + 2;
  localparam int READ_SLOT_TCK = 68;
  localparam int RANK_CYCLES_TCK = 16;
  localparam int CHANNEL_CYCLES_TCK = 32;
  localparam int TICK_SIXTEENTHS = 16;
  localparam int BLACKOUT_SIXTEENTHS = 1573;
  localparam int BLACKOUT_STEPS = 16;
  localparam int BLACKOUT_REFI_MIN = (BLACKOUT_SIXTEENTHS + BLACKOUT_STEPS) / (BLACKOUT_STEPS + 1);
  localparam logic [BLACKOUT_W-1:0] BLACKOUT_UNKNOWN = '1;

  // Start and request state
  logic                                started_r;
  logic                                started_nxt;
  maint_req_t                          req_r;
  maint_req_t                          req_nxt;
  logic        [WAIT_W-1:0]            wait_r;
  logic        [WAIT_W-1:0]            wait_nxt;
  logic        [RANK_W-1:0]            last_rank_r;
  logic        [RANK_W-1:0]            last_rank_nxt;

  // ZQ calibration, one rank after another
  logic        [ZQ_COUNT_W-1:0]        zq_count_r;
  logic        [ZQ_COUNT_W-1:0]        zq_count_nxt;
  logic                                zq_busy_r;
  logic                                zq_busy_nxt;
  logic        [RANK_W-1:0]            zq_rank_r;
  logic        [RANK_W-1:0]            zq_rank_nxt;
  logic                                zq_latch_r;
  logic                                zq_latch_nxt;
  logic        [WAIT_W-1:0]            zq_age_r;
  logic        [WAIT_W-1:0]            zq_age_nxt;
  logic        [WAIT_W-1:0]            zq_step_age_r;
  logic        [WAIT_W-1:0]            zq_step_age_nxt;
  logic        [WAIT_W-1:0]            zq_late_age_r;
  logic        [WAIT_W-1:0]            zq_late_age_nxt;

  // Late window, held by one late item at a time
  logic        [NUM_ITEMS-1:0]         late_token_r;
  logic        [NUM_ITEMS-1:0]         late_token_nxt;
  logic        [ITEM_W-1:0]            late_last_r;
  logic        [ITEM_W-1:0]            late_last_nxt;
  logic        [LATE_W-1:0]            lead_late_r;
  logic        [LATE_W-1:0]            lead_late_nxt;
  logic        [LATE_W-1:0]            lead_late_all_r;
  logic        [LATE_W-1:0]            lead_late_all_nxt;
  logic        [LATE_W-1:0]            lead_limit_r;
  logic        [LATE_W-1:0]            lead_limit_nxt;
  logic        [LATE_W-1:0]            lead_limit_all_r;
  logic        [LATE_W-1:0]            lead_limit_all_nxt;

  // Temperature readout
  logic        [MAX_RANKS-1:0]         mrr_wait_r;
  logic        [MAX_RANKS-1:0]         mrr_wait_nxt;
  logic        [MAX_RANKS-1:0][WAIT_W-1:0] mrr_age_r;
  logic        [MAX_RANKS-1:0][WAIT_W-1:0] mrr_age_nxt;
  logic        [MAX_RANKS-1:0][WAIT_W-1:0] late_age_r;
  logic        [MAX_RANKS-1:0][WAIT_W-1:0] late_age_nxt;
  logic                                readout;
  logic        [MAX_RANKS-1:0][MR_DATA_W-1:0] temperature_r;
  logic        [MAX_RANKS-1:0][MR_DATA_W-1:0] temperature_nxt;
  err_event_t                          err_range_r;
  err_event_t                          err_range_nxt;
  err_event_t                          err_miss_r;
  err_event_t                          err_miss_nxt;
  logic                                switch_ready_r;
  logic                                switch_sr_r;
  logic                                rank_4x;
  logic                                switch_sr;
  logic                                window_ready_r;
  logic        [1:0]                   audio_seen_r;
  logic        [SPAN_W-1:0]            span_r;
  logic        [SPAN_W-1:0]            span_nxt;
  logic        [LEAD_W-1:0]            lead_r;
  logic        [LEAD_W-1:0]            lead_nxt;
  logic        [LEAD_W-1:0]            lead_exit_r;
  logic        [LEAD_W-1:0]            lead_exit_nxt;
  logic        [SPAN_W-1:0]            span_all_r;
  logic        [SPAN_W-1:0]            span_all_nxt;
  logic        [LEAD_W-1:0]            lead_all_r;
  logic        [LEAD_W-1:0]            lead_all_nxt;
  logic        [LEAD_W-1:0]            lead_exit_all_r;
  logic        [LEAD_W-1:0]            lead_exit_all_nxt;
  logic        [LEAD_W-1:0]            pbr2pbr_r;
  logic        [LEAD_W-1:0]            pbr2pbr_nxt;
  logic        [LEAD_W-1:0]            rfcpb_r;
  logic        [LEAD_W-1:0]            rfcpb_nxt;
  logic        [LEAD_W-1:0]            rfcab_r;
  logic        [LEAD_W-1:0]            rfcab_nxt;
  logic        [LEAD_W-1:0]            turn_r;
  logic        [LEAD_W-1:0]            turn_nxt;
  logic        [REST_W-1:0]            rest_r;
  logic        [REST_W-1:0]            rest_nxt;
  logic                                req_yield_r;
  logic                                req_yield_nxt;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] limit_banks_r;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] limit_banks_nxt;
  logic        [MAX_RANKS-1:0]         no_pace_r;
  err_event_t                          err_refresh_miss_r;
  err_event_t                          err_refresh_miss_nxt;
  logic        [LEAD_STEPS:0][MULTIPLE_W-1:0] multiple_r;
  logic        [LEAD_STEPS:0][MULTIPLE_W-1:0] multiple_nxt;
  logic        [BLACKOUT_W-1:0]        blackout_r;
  logic        [BLACKOUT_W-1:0]        blackout_nxt;

  // Per-rank views
  maint_req_t  [MAX_RANKS-1:0]         rank_cand;
  maint_req_t  [MAX_RANKS-1:0]         rank_cand_paid;
  logic        [MAX_RANKS-1:0][DEBT_W-1:0] rank_debt;
  refresh_shift_t [MAX_RANKS-1:0]      rank_shift;
  logic        [MAX_RANKS-1:0]         rank_round_done;
  logic        [MAX_RANKS-1:0]         rank_wake;
  logic        [MAX_RANKS-1:0]         rank_switch_ok;
  logic        [MAX_RANKS-1:0]         rank_window_ok;
  logic        [MAX_RANKS-1:0]         rank_yield;
  logic        [MAX_RANKS-1:0]         rank_yield_paid;
  logic        [MAX_RANKS-1:0]         rank_no_pace;
  logic        [MAX_RANKS-1:0]         temp_due;
  maint_req_t  [MAX_RANKS-1:0]         poll;
  logic        [MAX_RANKS-1:0]         poll_first;
  logic        [MAX_RANKS-1:0]         poll_late;
  logic        [MAX_RANKS-1:0]         poll_open;
  logic        [MAX_RANKS-1:0]         poll_near;
  logic        [MAX_RANKS-1:0]         miss_taken;
  logic        [MAX_RANKS-1:0]         miss_behind;
  logic        [MAX_RANKS-1:0]         miss_behind_next;
  logic        [MAX_RANKS-1:0]         temp_taken;
  logic        [MAX_RANKS-1:0]         paid;
  logic        [MAX_RANKS-1:0]         shift_load;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] bank_busy;

  // Decisions of this cycle
  maint_req_t  [NUM_SOURCES-1:0]       source;
  maint_req_t  [NUM_SOURCES-1:0]       source_next;
  logic        [NUM_SOURCES-1:0]       source_yield;
  logic        [NUM_SOURCES-1:0]       source_next_yield;
  maint_req_t                          best;
  maint_req_t                          best_other;
  logic                                best_yield;
  logic                                best_other_yield;
  logic                                held;
  logic                                room;
  logic                                drop;
  logic                                repick;
  logic                                escalate;
  logic                                audio_hold;
  logic        [RANK_W-1:0]            first_rank;
  logic        [RANK_W-1:0]            next_first_rank;
  logic                                ack_refresh;
  logic                                ack_mrr;
  logic                                ack_zq;
  logic                                zq_skip;
  logic                                zq_pending;
  logic                                zq_open;
  logic                                zq_near;
  logic                                zq_late;
  logic                                zq_first;
  maint_req_t                          zq_req;
  logic        [WAIT_W-1:0]            late_near_level;
  logic        [WAIT_W:0]              late_level;
  logic        [NUM_ITEMS-1:0]         item_open;
  logic        [NUM_ITEMS-1:0]         item_near;
  logic                                table_hit;
  logic                                table_range;
  refresh_shift_t                      table_shift;

  function automatic logic is_refresh(cmd_e cmd);
    return (cmd == CMD_REFPB) || (cmd == CMD_REFAB);
  endfunction

  function automatic logic is_zq(cmd_e cmd);
    return (cmd == CMD_ZQSTART) || (cmd == CMD_ZQLATCH);
  endfunction

  function automatic logic [SPAN_W-1:0] larger(logic [SPAN_W-1:0] a, logic [SPAN_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Add the ticks of this cycle to a wait, saturating
  function automatic logic [WAIT_W-1:0] age_add(logic [WAIT_W-1:0] age, logic [3:0] ticks);
    logic [WAIT_W:0] sum;
    sum = {1'b0, age} + (WAIT_W + 1)'(ticks);
    return sum[WAIT_W] ? '1 : sum[WAIT_W-1:0];
  endfunction

  // Step the tick count of a late item. It restarts when the item ends,
  // starts at the window where asked, falls back to the start of the window
  // on a close, holds while the item asks for the window without it, and
  // otherwise adds the ticks of this cycle.
  function automatic logic [WAIT_W-1:0] late_age_step(logic [WAIT_W-1:0] age,
                                                      logic              restart,
                                                      logic              to_window,
                                                      logic              open,
                                                      logic              near,
                                                      logic              holder,
                                                      logic [WAIT_W-1:0] window_start,
                                                      logic [3:0]        ticks);
    if (restart) return '0;
    if (to_window && !near) return window_start;
    if (!open) return near ? window_start : age;
    if (near && !holder) return age;
    return age_add(age, ticks);
  endfunction

  // Tell whether a late count has reached its threshold or saturated
  function automatic logic late_reached(logic [WAIT_W-1:0] age, logic [WAIT_W:0] threshold);
    return ({1'b0, age} >= threshold) || (&age);
  endfunction

  // Start counting when initialization completes
  assign started_nxt = started_r || i_enable;

  // Derive the limit lead in sixteenths of a tick from the timing set in
  // force, over two cycles, for per-bank and for all-bank refresh. The set
  // and the point only change in a switch, while refresh is paused. A tCK at
  // point p is 0.3072 * 2 ** p sixteenths, taken up to 5/16 * 2 ** p so that
  // the scaling is two shifts and an add. Every sum is formed before the
  // largest is taken, so that the adds run side by side.
  always_comb begin
    logic [SPAN_W-1:0] faw;
    logic [SPAN_W-1:0] wr;
    logic [SPAN_W-1:0] rtp;
    logic [SPAN_W-1:0] ras;
    logic [SPAN_W-1:0] rppb;
    logic [SPAN_W-1:0] rpab;
    logic [SPAN_W-1:0] power_exit;
    logic [SPAN_W-1:0] close;
    logic [SPAN_W-1:0] other;
    logic [SPAN_W-1:0] close_all;
    logic [SPAN_W-1:0] other_all;
    faw = SPAN_W'(i_timing.faw);
    wr = SPAN_W'(i_timing.wr) + SPAN_W'(8);
    rtp = SPAN_W'(i_timing.rtp) + SPAN_W'(8);
    ras = SPAN_W'(i_timing.ras);
    rppb = SPAN_W'(i_timing.rppb);
    rpab = SPAN_W'(i_timing.rpab);
    power_exit = SPAN_W'(i_timing.cke) + SPAN_W'(i_timing.xp);

    // Take the per-bank wait
    close = larger(larger(ras + rppb + faw, wr + rppb + faw), rtp + rppb + faw);
    other = larger(larger(power_exit + faw, SPAN_W'(i_timing.zqlat) + faw),
        larger(SPAN_W'(i_timing.mrd) + faw, SPAN_W'(i_timing.mrr) + faw));
    span_nxt = larger(larger(close, other), larger(SPAN_W'(i_timing.rfcpb) + faw,
        SPAN_W'(i_timing.pbr2pbr) + faw));

    // Take the all-bank wait
    close_all = larger(larger(larger(ras + rppb, ras + rpab), larger(wr + rppb, wr + rpab)),
        larger(rtp + rppb, rtp + rpab));
    other_all = larger(larger(power_exit, SPAN_W'(i_timing.zqlat)),
        larger(SPAN_W'(i_timing.mrd), SPAN_W'(i_timing.mrr)));
    span_all_nxt = larger(larger(close_all, other_all), SPAN_W'(i_timing.rfcab));
  end

  // Take tCK of the point in force to sixteenths of a tick, rounded up
  function automatic logic [SCALED_W-1:0] sixteenths(logic [PATH_W-1:0] tck,
                                                     logic [POINT_W-1:0] point);
    logic [SCALED_W-1:0] scaled;
    scaled = (SCALED_W'({tck, 2'b00}) + SCALED_W'(tck)) << point;
    return (scaled + SCALED_W'(15)) >> 4;
  endfunction

  // Add the cycles and scale to the point in force
  always_comb begin
    logic [PATH_W-1:0] path;
    logic [PATH_W-1:0] path_all;
    path = PATH_W'(NUM_RANKS) * (PATH_W'(span_r) + PATH_W'(RANK_CYCLES_TCK))
        + PATH_W'(CHANNEL_CYCLES_TCK);
    path_all = PATH_W'(NUM_RANKS) * (PATH_W'(span_all_r) + PATH_W'(RANK_CYCLES_TCK))
        + PATH_W'(CHANNEL_CYCLES_TCK);
    lead_nxt = LEAD_W'(sixteenths(path, i_point)) + LEAD_W'(TICK_SIXTEENTHS);
    lead_all_nxt = LEAD_W'(sixteenths(path_all, i_point)) + LEAD_W'(TICK_SIXTEENTHS);
    pbr2pbr_nxt = LEAD_W'(sixteenths(PATH_W'(i_timing.pbr2pbr), i_point));
    rfcpb_nxt = LEAD_W'(sixteenths(PATH_W'(i_timing.rfcpb), i_point));
    rfcab_nxt = LEAD_W'(sixteenths(PATH_W'(i_timing.rfcab), i_point));
  end

  // Take tCK to sixteenths of a tick like sixteenths(), for the longer
  // path of the late lead
  function automatic logic [LATE_W-1:0] late_sixteenths(logic [PATH_W-1:0] tck,
                                                        logic [POINT_W-1:0] point);
    logic [LATE_SCALED_W-1:0] scaled;
    scaled = (LATE_SCALED_W'({tck, 2'b00}) + LATE_SCALED_W'(tck)) << point;
    return LATE_W'((scaled + LATE_SCALED_W'(15)) >> 4);
  endfunction

  // Add one late term to the path of each mode: one more limit-class
  // request and the longest wait of an MRR for an in-flight read slot
  always_comb begin
    logic [PATH_W-1:0] slot;
    logic [PATH_W-1:0] path_late;
    logic [PATH_W-1:0] path_late_all;
    slot = PATH_W'(READ_SLOT_TCK) + ((PATH_W'(i_timing.rddata) + PATH_W'(NUM_PHASES - 1))
        & ~PATH_W'(NUM_PHASES - 1));
    path_late = PATH_W'(NUM_RANKS + 1) * (PATH_W'(span_r) + PATH_W'(RANK_CYCLES_TCK))
        + PATH_W'(CHANNEL_CYCLES_TCK) + slot;
    path_late_all = PATH_W'(NUM_RANKS + 1) * (PATH_W'(span_all_r) + PATH_W'(RANK_CYCLES_TCK))
        + PATH_W'(CHANNEL_CYCLES_TCK) + slot;
    lead_late_nxt = late_sixteenths(path_late, i_point) + LATE_W'(TICK_SIXTEENTHS);
    lead_late_all_nxt = late_sixteenths(path_late_all, i_point) + LATE_W'(TICK_SIXTEENTHS);
  end

  // Give the limit compare the late lead while a late item holds the window.
  // Beside a rank in refresh miss, take the all-bank late lead, because the
  // poll of that rank waits out the rfcab of its last REFAB.
  always_comb begin
    if (late_token_r != '0) begin
      lead_limit_nxt = (no_pace_r != '0) ? lead_late_all_r : lead_late_r;
      lead_limit_all_nxt = lead_late_all_r;
    end else begin
      lead_limit_nxt = LATE_W'(lead_r);
      lead_limit_all_nxt = LATE_W'(lead_all_r);
    end
  end

  // Take a turn of late per-bank payment refreshes, one per rank, each its
  // wait plus the request path rounded up to whole cycles, saturating
  always_comb begin
    logic [PATH_W-1:0]   step;
    logic [SCALED_W-1:0] turn;
    step = (PATH_W'(span_r) + PATH_W'(RANK_CYCLES_TCK) + PATH_W'(NUM_PHASES - 1))
        & ~PATH_W'(NUM_PHASES - 1);
    turn = sixteenths(PATH_W'(NUM_RANKS) * step, i_point);
    turn_nxt = (turn > SCALED_W'({LEAD_W{1'b1}})) ? '1 : LEAD_W'(turn);
  end

  // Take twice tRFCab, rounded up to whole cycles, for the rest of a rank
  // in refresh miss. The rank counts one less, because its view after
  // payment already rests in the decision cycle.
  always_comb begin
    logic [REST_W:0] cycles;
    cycles = ((REST_W + 1)'(i_timing.rfcab) + (REST_W + 1)'(NUM_PHASES - 1)) >> PHASE_W;
    rest_nxt = (cycles == '0) ? '0 : REST_W'({cycles - 1'b1, 1'b1});
  end

  // Add tXSR for a rank that enters self-refresh, saturating
  always_comb begin
    logic [LEAD_W:0] xsr;
    logic [LEAD_W:0] sum;
    logic [LEAD_W:0] sum_all;
    xsr = (LEAD_W + 1)'(sixteenths(PATH_W'(i_timing.xsr), i_point));
    sum = (LEAD_W + 1)'(lead_r) + xsr;
    sum_all = (LEAD_W + 1)'(lead_all_r) + xsr;
    lead_exit_nxt = sum[LEAD_W] ? '1 : sum[LEAD_W-1:0];
    lead_exit_all_nxt = sum_all[LEAD_W] ? '1 : sum_all[LEAD_W-1:0];
  end

  // List the first multiples of refi_unit for the limit compare
  always_comb begin
    for (int k = 0; k <= LEAD_STEPS; k++) begin
      multiple_nxt[k] = MULTIPLE_W'(i_cfg.refi_unit) * MULTIPLE_W'(k + 1);
    end
  end

  // Count the units of a 4 us blackout at 1x, rounded up. A refi_unit too
  // small for the multiples gives the largest count, which no payment can
  // cover.
  always_comb begin
    blackout_nxt = BLACKOUT_W'(1);
    for (int k = 0; k <= BLACKOUT_STEPS; k++) begin
      if (multiple_r[k] < MULTIPLE_W'(BLACKOUT_SIXTEENTHS)) begin
        blackout_nxt = blackout_nxt + BLACKOUT_W'(1);
      end
    end
    if (multiple_r[0] < MULTIPLE_W'(BLACKOUT_REFI_MIN)) begin
      blackout_nxt = BLACKOUT_UNKNOWN;
    end
  end

  // Send a switch through self-refresh while a rank is at 4x. Without it
  // the blackout alone costs 37 units, and the payment for it would take
  // the switch past the audio FIFO from or to the slow points.
  always_comb begin
    rank_4x = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (rank_shift[r] == 3'sd2) begin
        rank_4x = 1'b1;
      end
    end
    switch_sr = i_pay_self_refresh || rank_4x;
  end

  // Count the banks of audio still in the port as busy, so that a refresh
  // picks another bank and a held one on such a bank is built again
  assign bank_busy = i_bank_queued | i_audio_banks;

  // Debt, round and temperature timer of each rank
  for (genvar r = 0; r < MAX_RANKS; r++) begin : g_rank
    if (r < NUM_RANKS) begin : g_used
      bsl_refresh_rank #(
        .RANK(r)
      ) u_rank (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_cfg        (i_cfg),
        .i_started    (started_r),
        .i_enable     (i_enable),
        .i_ref_ticks  (i_ref_ticks),
        .i_point      (i_point),
        .i_in_sr      (i_rank_sr[r]),
        .i_bank_queued(bank_busy[r]),
        .i_bank_ready (i_bank_ready[r]),
        .i_srx        (i_srx[r]),
        .i_sr_want    (i_sr_want[r]),
        .i_pay_switch (i_pay_switch),
        .i_switch_sr  (switch_sr),
        .i_pay_window (i_pay_window),
        .i_shift_load (shift_load[r]),
        .i_shift      (table_shift),
        .i_lead       (lead_r),
        .i_lead_exit  (lead_exit_r),
        .i_lead_all   (lead_all_r),
        .i_lead_exit_all(lead_exit_all_r),
        .i_lead_limit (lead_limit_r),
        .i_lead_limit_all(lead_limit_all_r),
        .i_unit_multiple(multiple_r),
        .i_pbr2pbr    (pbr2pbr_r),
        .i_rfcpb      (rfcpb_r),
        .i_rfcab      (rfcab_r),
        .i_turn       (turn_r),
        .i_rest       (rest_r),
        .i_blackout   (blackout_r),
        .i_window_late(i_window_late),
        .i_paid       (paid[r]),
        .i_paid_all   (req_r.cmd == CMD_REFAB),
        .i_paid_bank  (req_r.bank),
        .i_temp_taken (temp_taken[r]),
        .o_temp_due   (temp_due[r]),
        .o_cand       (rank_cand[r]),
        .o_cand_paid  (rank_cand_paid[r]),
        .o_cand_yield (rank_yield[r]),
        .o_cand_paid_yield(rank_yield_paid[r]),
        .o_debt       (rank_debt[r]),
        .o_shift      (rank_shift[r]),
        .o_round_done (rank_round_done[r]),
        .o_wake       (rank_wake[r]),
        .o_switch_ok  (rank_switch_ok[r]),
        .o_window_ok  (rank_window_ok[r]),
        .o_no_pace    (rank_no_pace[r])
      );
    end else begin : g_unused
      assign temp_due[r] = 1'b0;
      assign rank_cand[r] = '0;
      assign rank_cand_paid[r] = '0;
      assign rank_yield[r] = 1'b0;
      assign rank_yield_paid[r] = 1'b0;
      assign rank_no_pace[r] = 1'b0;
      assign rank_debt[r] = '0;
      assign rank_shift[r] = '0;
      assign rank_round_done[r] = 1'b1;
      assign rank_wake[r] = 1'b0;
      assign rank_switch_ok[r] = 1'b1;
      assign rank_window_ok[r] = 1'b1;
    end
  end

  // Decode the acknowledge
  always_comb begin
    ack_refresh = i_ack && is_refresh(req_r.cmd);
    ack_mrr = i_ack && (req_r.cmd == CMD_MRR);
    ack_zq = i_ack && is_zq(req_r.cmd);
    for (int r = 0; r < MAX_RANKS; r++) begin
      paid[r] = ack_refresh && req_r.cs[r];
      temp_taken[r] = ack_mrr && req_r.cs[r];
    end
  end

  // Hold back postponable refresh, MRR and ZQ from the audio port's address
  // valid until two cycles after the arbiter takes the request, when its
  // entry is in the queue. The scheduler keeps such requests off the audio
  // bank or rank from then on, but cannot see the request before. The port
  // raises pending only a cycle after the handshake, so the address valid
  // itself withdraws a held request before a decision in that cycle. Drain
  // refresh is not held back, because a busy audio port would hold off the
  // payment before a switch for good.
  assign audio_hold = i_audio_pending || i_audio_wake || (audio_seen_r != '0);

  // Start the late window 1,024 ticks before an item is late, and no later
  // than 1,024 ticks before the count saturates
  always_comb begin
    logic [WAIT_W:0] level;
    level = (WAIT_W + 1)'(i_cfg.escalate_wait) + (WAIT_W + 1)'(POLL_LATE_TICKS - LATE_WINDOW_TICKS);
    late_near_level = (level > (WAIT_W + 1)'(LATE_WINDOW_TOP)) ? LATE_WINDOW_TOP
                                                                 : level[WAIT_W-1:0];
    late_level = (WAIT_W + 1)'(i_cfg.escalate_wait) + (WAIT_W + 1)'(POLL_LATE_TICKS);
  end

  // Build the MR4 poll of each rank. A poll goes at the limit class, and
  // audio does not hold it back, once it could have been requested for
  // escalate_wait and 2,048 more ticks, because audio with no three-cycle gap
  // would keep it back for good. Ticks in self-refresh, a switch or a pause
  // do not count, or every poll would pass audio at the wake that ends them.
  // The last 1,024 of them count only while the poll holds the late window,
  // and a close takes the count back to the start of the window, so that
  // the limit lead has taken the late term for 1,024 ticks when it is late.
  // A rank that no mode keeps pace with starts the count of its poll at the
  // window. Its limit REFABs would keep the poll out for good, and only a
  // readout that lowers the multiplier ends the miss.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      poll[r] = '0;

      // Count the ticks in which the poll could be requested
      poll_open[r] = i_enable && i_cfg.temp_enable && temp_due[r] && !mrr_wait_r[r]
          && !i_rank_sr[r] && RANK_MASK[r] && !i_pay_switch;
      poll_near[r] = late_age_r[r] >= late_near_level;
      late_age_nxt[r] = late_age_step(late_age_r[r], !temp_due[r] || temp_taken[r],
          rank_no_pace[r], poll_open[r], poll_near[r], late_token_r[r], late_near_level,
          i_ref_ticks);
      poll_late[r] = late_token_r[r] && late_reached(late_age_r[r], late_level);

      // Poll no rank from a switch request to the release
      poll[r].valid = poll_open[r] && (!audio_hold || poll_late[r]);
      poll[r].cmd = CMD_MRR;
      poll[r].cs = MAX_RANKS'(1) << r;
      poll[r].mr_addr = MR_TEMPERATURE;
      if (poll_late[r]) begin
        poll[r].prio = MPRI_LIMIT;
      end else if (mrr_age_r[r] >= i_cfg.escalate_wait) begin
        poll[r].prio = MPRI_DRAIN;
      end else begin
        poll[r].prio = MPRI_BACKGROUND;
      end
      poll_first[r] = poll[r].valid && poll_late[r];
    end
  end

  // Note a ZQ step that its rank can take. A switch payment closes the step
  // for its late count but does not stop its request.
  assign zq_pending = i_enable && i_cfg.zq_enable && zq_busy_r && !i_rank_sr[zq_rank_r];
  assign zq_open = zq_pending && !i_pay_switch;

  // Build the ZQ step. A late step is requested at the limit class, is not
  // held back by audio and takes the place of its rank's refresh. A late
  // poll never holds that place at the same time, because both need the
  // late window.
  always_comb begin
    zq_req = '0;
    zq_req.valid = zq_pending && (!audio_hold || zq_late);
    zq_req.cmd = zq_latch_r ? CMD_ZQLATCH : CMD_ZQSTART;
    zq_req.cs = MAX_RANKS'(1) << zq_rank_r;
    if (zq_late) begin
      zq_req.prio = MPRI_LIMIT;
    end else if (zq_latch_r) begin
      zq_req.prio = (zq_step_age_r >= i_cfg.escalate_wait) ? MPRI_DRAIN : MPRI_BACKGROUND;
    end else begin
      zq_req.prio = (zq_age_r >= i_cfg.escalate_wait) ? MPRI_DRAIN : MPRI_BACKGROUND;
    end
    zq_first = zq_req.valid && zq_late;
  end

  // List the requests of every source. The refresh of the rank served
  // last comes second, so that two ranks at their limit take turns. The
  // second list is what the sources will ask for once the held request is
  // acknowledged. After a drain or limit refresh its order starts after the
  // rank being paid, or that rank would follow its own refresh and wait out
  // pbr2pbr while the other rank falls behind. At 40 MHz and 4x a unit is
  // barely longer than pbr2pbr, so a payment that served one rank at a time
  // lost ground on the other. Below the drain class the paid rank may go
  // again, so that back-to-back refreshes of one rank can meet their
  // smallest spacing. A limit-class poll or ZQ step stands in the place of
  // its rank's refresh, so that it goes ahead of that refresh and the ranks
  // still take turns. Only the poll of a rank in refresh miss passes the
  // turn on. After a late item the rank keeps its turn for its own refresh,
  // which the late term of the lead counts as one request.
  always_comb begin
    first_rank = (NUM_RANKS > 1) ? last_rank_r + 1'b1 : '0;
    next_first_rank = first_rank;
    if ((NUM_RANKS > 1) && ((ack_refresh && (req_r.prio >= MPRI_DRAIN))
        || (miss_taken != '0))) begin
      next_first_rank = last_rank_nxt + 1'b1;
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic [RANK_W-1:0] rank;
      logic [RANK_W-1:0] rank_next;
      logic              zq_here;
      logic              zq_here_next;
      rank = RANK_W'(first_rank + RANK_W'(r));
      rank_next = RANK_W'(next_first_rank + RANK_W'(r));
      zq_here = zq_first && (zq_rank_r == rank);
      zq_here_next = zq_first && (zq_rank_r == rank_next) && !ack_zq;
      if (poll_first[rank]) begin
        source[r] = poll[rank];
      end else if (zq_here) begin
        source[r] = zq_req;
      end else begin
        source[r] = rank_cand[rank];
      end
      source_yield[r] = !poll_first[rank] && !zq_here && rank_yield[rank];
      if (poll_first[rank_next] && !temp_taken[rank_next]) begin
        source_next[r] = poll[rank_next];
        source_next_yield[r] = 1'b0;
      end else if (zq_here_next) begin
        source_next[r] = zq_req;
        source_next_yield[r] = 1'b0;
      end else if (is_refresh(req_r.cmd) && req_r.cs[rank_next]) begin
        source_next[r] = rank_cand_paid[rank_next];
        source_next_yield[r] = rank_yield_paid[rank_next];
      end else begin
        source_next[r] = rank_cand[rank_next];
        source_next_yield[r] = rank_yield[rank_next];
      end
      if (!poll_first[rank] && !zq_here && miss_behind[rank]) begin
        source[r].valid = 1'b0;
      end
      if (!(poll_first[rank_next] && !temp_taken[rank_next]) && !zq_here_next
          && miss_behind_next[rank_next]) begin
        source_next[r].valid = 1'b0;
      end
      if (audio_hold && ((source[r].prio < MPRI_DRAIN) || source_yield[r])) begin
        source[r].valid = 1'b0;
      end
      if (audio_hold && ((source_next[r].prio < MPRI_DRAIN) || source_next_yield[r])) begin
        source_next[r].valid = 1'b0;
      end
      source[MAX_RANKS+r] = poll_first[r] ? '0 : poll[r];
      source_yield[MAX_RANKS+r] = 1'b0;
    end
    source[ZQ_SOURCE] = zq_first ? '0 : zq_req;
    source_yield[ZQ_SOURCE] = 1'b0;
    for (int s = MAX_RANKS; s < NUM_SOURCES; s++) begin
      source_next[s] = source[s];
      source_next_yield[s] = 1'b0;
    end
  end

  // Put the refreshes of a rank in refresh miss behind a limit-class refresh
  // of a rank that keeps pace. A REFAB of the rank in miss would otherwise
  // hold the request through its own rfcab, and the other rank would get one
  // refresh per REFAB, far below its pace. The rank in miss has passed its
  // limit already, so it gives way. The second set is for the list after an
  // acknowledge, in which the paid rank shows its next candidate.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      miss_behind[r] = 1'b0;
      miss_behind_next[r] = 1'b0;
      for (int other = 0; other < MAX_RANKS; other++) begin
        maint_req_t cand_next;
        cand_next = (is_refresh(req_r.cmd) && req_r.cs[other]) ? rank_cand_paid[other]
            : rank_cand[other];
        if ((other != r) && no_pace_r[r] && !no_pace_r[other]) begin
          if (rank_cand[other].valid && (rank_cand[other].prio == MPRI_LIMIT)) begin
            miss_behind[r] = 1'b1;
          end
          if (cand_next.valid && (cand_next.prio == MPRI_LIMIT)) begin
            miss_behind_next[r] = 1'b1;
          end
        end
      end
    end
  end

  // Take the highest class, the first source on a tie. The second choice is
  // made from the sources as they will be after an acknowledge, so that the
  // next request can follow an acknowledge at once. It leaves out an MRR or
  // ZQ step like the one held, which the acknowledge ends.
  always_comb begin
    best = '0;
    best_other = '0;
    best_yield = 1'b0;
    best_other_yield = 1'b0;
    for (int s = NUM_SOURCES - 1; s >= 0; s--) begin
      logic same;
      same = req_r.valid && (source_next[s].cs == req_r.cs)
          && (((source_next[s].cmd == CMD_MRR) && (req_r.cmd == CMD_MRR))
          || (is_zq(source_next[s].cmd) && is_zq(req_r.cmd)));
      if (source[s].valid && (!best.valid || (source[s].prio >= best.prio))) begin
        best = source[s];
        best_yield = source_yield[s];
      end
      if (source_next[s].valid && !same
          && (!best_other.valid || (source_next[s].prio >= best_other.prio))) begin
        best_other = source_next[s];
        best_other_yield = source_next_yield[s];
      end
    end
  end

  // Count how long temperature polls and the ZQ sequence have been due. A ZQ
  // start counts from the start of the sequence, so that the second rank
  // keeps its interval. A latch counts from its own start, so that it does
  // not close the rank to best-effort work while the calibration still runs.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      mrr_age_nxt[r] = (temp_due[r] && !temp_taken[r]) ? age_add(mrr_age_r[r], i_ref_ticks) : '0;
    end
    zq_age_nxt = zq_busy_r ? age_add(zq_age_r, i_ref_ticks) : '0;
    zq_step_age_nxt = (zq_busy_r && !ack_zq) ? age_add(zq_step_age_r, i_ref_ticks) : '0;
  end

  // Count the ticks in which the ZQ step could be requested, like those of
  // a poll. A step is late after escalate_wait and 2,048 more of them, the
  // last 1,024 in the late window.
  always_comb begin
    zq_near = zq_late_age_r >= late_near_level;
    zq_late_age_nxt = late_age_step(zq_late_age_r, !zq_busy_r || ack_zq || zq_skip, 1'b0, zq_open,
        zq_near, late_token_r[ZQ_ITEM], late_near_level, i_ref_ticks);
    zq_late = zq_open && late_token_r[ZQ_ITEM] && late_reached(zq_late_age_r, late_level);
  end

  // Hand the late window to one item at a time, in turn after the last
  // holder. The holder keeps it until it closes or, once acknowledged, its
  // count restarts. The acknowledge is left out, so that the decision stays
  // off this path.
  always_comb begin
    logic [ITEM_W-1:0] item;
    logic [(1 << ITEM_W)-1:0] want;
    item_open = {zq_open, poll_open};
    item_near = {zq_near, poll_near};
    want = (1 << ITEM_W)'(item_open & item_near);
    late_token_nxt = '0;
    late_last_nxt = late_last_r;
    item = late_last_r;
    if ((late_token_r & want[NUM_ITEMS-1:0]) != '0) begin
      late_token_nxt = late_token_r;
    end else begin
      for (int i = 0; i < NUM_ITEMS; i++) begin
        item = (item == ITEM_W'(NUM_ITEMS - 1)) ? '0 : item + 1'b1;
        if ((late_token_nxt == '0) && want[item]) begin
          late_token_nxt[item] = 1'b1;
          late_last_nxt = item;
        end
      end
    end
  end

  // Note the rank of each refresh and of each poll in refresh miss
  always_comb begin
    last_rank_nxt = last_rank_r;
    for (int r = MAX_RANKS - 1; r >= 0; r--) begin
      miss_taken[r] = temp_taken[r] && (req_r.prio == MPRI_LIMIT) && rank_no_pace[r];
      if (paid[r] || miss_taken[r]) begin
        last_rank_nxt = RANK_W'(r);
      end
    end
  end

  // Hold, replace, escalate or drop the request. A held drain REFPB whose
  // bank has taken queued work or waiting audio is built again, so that it
  // can move to an idle bank instead of waiting behind audio on its own.
  always_comb begin
    held = req_r.valid && !i_ack;

    // Keep one unit inside the pull-in limit in force, which a REF_LIMITS
    // write can lower under a refresh already presented
    room = 1'b1;
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic signed [ROOM_W-1:0] pullin;
      logic signed [ROOM_W-1:0] cost;
      pullin = (i_cfg.pullin_limit > LIMIT_W'(PULLIN_LEAD))
          ? ROOM_W'({1'b0, i_cfg.pullin_limit}) - ROOM_W'(PULLIN_LEAD) : '0;
      cost = (req_r.cmd == CMD_REFAB) ? ROOM_W'(NUM_BANKS) : ROOM_W'(1);
      if (req_r.cs[r]) begin
        room = (ROOM_W'($signed(rank_debt[r])) + pullin) >= cost;
      end
    end

    repick = 1'b0;
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (req_r.cs[r] && bank_busy[r][req_r.bank]) begin
        repick = held && (req_r.cmd == CMD_REFPB) && (req_r.prio == MPRI_DRAIN);
      end
    end
    drop = held && (!i_enable || ((req_r.cs & i_rank_sr) != '0)
        || (is_refresh(req_r.cmd) && !i_cfg.enable)
        || ((req_r.cmd == CMD_MRR) && !i_cfg.temp_enable)
        || (is_zq(req_r.cmd) && !i_cfg.zq_enable)
        || (audio_hold && (is_refresh(req_r.cmd) ? ((req_r.prio < MPRI_DRAIN) || req_yield_r)
                                                 : (req_r.prio < MPRI_LIMIT)))
        || ((req_r.cmd == CMD_MRR) && i_pay_switch)
        || (is_refresh(req_r.cmd) && ((req_r.cs & miss_behind) != '0))
        || (is_refresh(req_r.cmd) && !room)
        || repick);
    escalate = held && is_refresh(req_r.cmd) && (wait_r >= i_cfg.escalate_wait)
        && (req_r.prio == MPRI_BACKGROUND);
    req_nxt = req_r;
    req_yield_nxt = req_yield_r;
    wait_nxt = wait_r;
    if (!i_enable) begin
      req_nxt = '0;
      req_yield_nxt = 1'b0;
      wait_nxt = '0;
    end else if (i_ack) begin
      req_nxt = best_other;
      req_yield_nxt = best_other_yield;
      wait_nxt = '0;
    end else if (!req_r.valid || drop || (best.valid && (best.prio > req_r.prio))) begin
      req_nxt = best;
      req_yield_nxt = best_yield;
      wait_nxt = '0;
    end else begin
      if (escalate) begin
        req_nxt.prio = MPRI_DRAIN;
      end
      wait_nxt = age_add(wait_r, i_ref_ticks);
    end
  end

  // Step the ZQ sequence
  always_comb begin
    logic [ZQ_COUNT_W:0] next_count;
    logic                rank_done;
    next_count = {1'b0, zq_count_r} + (ZQ_COUNT_W + 1)'(i_ref_ticks);
    zq_count_nxt = zq_count_r;
    zq_busy_nxt = zq_busy_r;
    zq_rank_nxt = zq_rank_r;
    zq_latch_nxt = zq_latch_r;
    zq_skip = zq_busy_r && i_rank_sr[zq_rank_r] && !ack_zq;
    rank_done = (ack_zq && (req_r.cmd == CMD_ZQLATCH)) || zq_skip;
    if (ack_zq && (req_r.cmd == CMD_ZQSTART)) begin
      zq_latch_nxt = 1'b1;
    end
    if (rank_done) begin
      zq_latch_nxt = 1'b0;
      if (zq_rank_r == RANK_W'(NUM_RANKS - 1)) begin
        zq_busy_nxt = 1'b0;
        zq_rank_nxt = '0;
      end else begin
        zq_rank_nxt = zq_rank_r + 1'b1;
      end
    end
    if (started_r && !zq_busy_r) begin
      if (next_count >= (ZQ_COUNT_W + 1)'(i_cfg.zq_interval)) begin
        zq_count_nxt = '0;
        zq_busy_nxt = 1'b1;
        zq_rank_nxt = '0;
        zq_latch_nxt = 1'b0;
      end else begin
        zq_count_nxt = next_count[ZQ_COUNT_W-1:0];
      end
    end else if (started_r && !next_count[ZQ_COUNT_W]) begin
      zq_count_nxt = next_count[ZQ_COUNT_W-1:0];
    end
    if (!i_cfg.zq_enable) begin
      zq_count_nxt = '0;
      zq_busy_nxt = 1'b0;
      zq_rank_nxt = '0;
      zq_latch_nxt = 1'b0;
    end
  end

  // Take the first readout of a rank after its MRR. It is looked up in the
  // cycle it arrives, so that the new multiplier applies from the next tick.
  assign readout = i_mrr.valid && mrr_wait_r[i_mrr.rank];

  // Look the readout up in the temperature table, first match wins
  always_comb begin
    table_hit = 1'b0;
    table_range = 1'b0;
    table_shift = '0;
    for (int e = TEMP_ENTRIES - 1; e >= 0; e--) begin
      if (i_temp_table[e].valid
          && (((i_mrr.data ^ i_temp_table[e].match) & i_temp_table[e].mask) == '0)) begin
        table_hit = 1'b1;
        table_range = i_temp_table[e].out_of_range;
        table_shift = i_temp_table[e].shift;
      end
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      shift_load[r] = readout && table_hit && (i_mrr.rank == RANK_W'(r));
    end
  end

  // Keep the readout and report what the table made of it
  always_comb begin
    mrr_wait_nxt = mrr_wait_r;
    temperature_nxt = temperature_r;
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (temp_taken[r]) begin
        mrr_wait_nxt[r] = 1'b1;
      end
    end
    if (readout) begin
      mrr_wait_nxt[i_mrr.rank] = 1'b0;
      temperature_nxt[i_mrr.rank] = i_mrr.data;
    end
    err_range_nxt = '0;
    err_range_nxt.valid = readout && table_hit && table_range;
    err_range_nxt.port = PORT_W'(i_mrr.rank);
    err_range_nxt.info = i_mrr.data;
    err_miss_nxt = '0;
    err_miss_nxt.valid = readout && !table_hit;
    err_miss_nxt.port = PORT_W'(i_mrr.rank);
    err_miss_nxt.info = i_mrr.data;
    if (!i_cfg.temp_enable) begin
      mrr_wait_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      req_r <= '0;
      wait_r <= '0;
      last_rank_r <= '0;
      zq_age_r <= '0;
      zq_step_age_r <= '0;
      zq_late_age_r <= '0;
      late_token_r <= '0;
      late_last_r <= '0;
      lead_late_r <= '0;
      lead_late_all_r <= '0;
      lead_limit_r <= '0;
      lead_limit_all_r <= '0;
      mrr_age_r <= '0;
      late_age_r <= '0;
      zq_count_r <= '0;
      zq_busy_r <= 1'b0;
      zq_rank_r <= '0;
      zq_latch_r <= 1'b0;
      mrr_wait_r <= '0;
      temperature_r <= '0;
      err_range_r <= '0;
      err_miss_r <= '0;
      switch_ready_r <= 1'b0;
      switch_sr_r <= 1'b0;
      window_ready_r <= 1'b0;
      audio_seen_r <= '0;
      span_r <= '0;
      lead_r <= '0;
      lead_exit_r <= '0;
      span_all_r <= '0;
      lead_all_r <= '0;
      lead_exit_all_r <= '0;
      pbr2pbr_r <= '0;
      rfcpb_r <= '0;
      rfcab_r <= '0;
      turn_r <= '0;
      rest_r <= '0;
      req_yield_r <= 1'b0;
      limit_banks_r <= '0;
      no_pace_r <= '0;
      err_refresh_miss_r <= '0;
      multiple_r <= '0;
      blackout_r <= '0;
    end else begin
      started_r <= started_nxt;
      req_r <= req_nxt;
      wait_r <= wait_nxt;
      last_rank_r <= last_rank_nxt;
      zq_age_r <= zq_age_nxt;
      zq_step_age_r <= zq_step_age_nxt;
      zq_late_age_r <= zq_late_age_nxt;
      late_token_r <= late_token_nxt;
      late_last_r <= late_last_nxt;
      lead_late_r <= lead_late_nxt;
      lead_late_all_r <= lead_late_all_nxt;
      lead_limit_r <= lead_limit_nxt;
      lead_limit_all_r <= lead_limit_all_nxt;
      mrr_age_r <= mrr_age_nxt;
      late_age_r <= late_age_nxt;
      zq_count_r <= zq_count_nxt;
      zq_busy_r <= zq_busy_nxt;
      zq_rank_r <= zq_rank_nxt;
      zq_latch_r <= zq_latch_nxt;
      mrr_wait_r <= mrr_wait_nxt;
      temperature_r <= temperature_nxt;
      err_range_r <= err_range_nxt;
      err_miss_r <= err_miss_nxt;
      switch_ready_r <= (&rank_switch_ok) && (mrr_wait_nxt == '0) && (mrr_wait_r == '0);
      switch_sr_r <= rank_4x;
      window_ready_r <= &rank_window_ok;
      audio_seen_r <= {audio_seen_r[0], i_audio_pending || i_audio_wake};
      span_r <= span_nxt;
      lead_r <= lead_nxt;
      lead_exit_r <= lead_exit_nxt;
      span_all_r <= span_all_nxt;
      lead_all_r <= lead_all_nxt;
      lead_exit_all_r <= lead_exit_all_nxt;
      pbr2pbr_r <= pbr2pbr_nxt;
      rfcpb_r <= rfcpb_nxt;
      rfcab_r <= rfcab_nxt;
      turn_r <= turn_nxt;
      rest_r <= rest_nxt;
      req_yield_r <= req_yield_nxt;
      limit_banks_r <= limit_banks_nxt;
      no_pace_r <= rank_no_pace;
      err_refresh_miss_r <= err_refresh_miss_nxt;
      multiple_r <= multiple_nxt;
      blackout_r <= blackout_nxt;
    end
  end

  // Keep best-effort work off the target of every rank at the limit class
  // that waits behind the held request. Its request is presented only after
  // the held one is decided, and a write to its target meanwhile would add
  // a close to the wait, so that the closes of two ranks ran one after the
  // other instead of side by side.
  always_comb begin
    limit_banks_nxt = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (rank_cand[r].valid && (rank_cand[r].prio == MPRI_LIMIT)) begin
        if (rank_cand[r].cmd == CMD_REFPB) begin
          limit_banks_nxt[r] = NUM_BANKS'(1) << rank_cand[r].bank;
        end else begin
          limit_banks_nxt[r] = '1;
        end
      end
    end
  end

  // Report a rank that no refresh mode keeps pace with, once as it starts
  always_comb begin
    logic [MAX_RANKS-1:0] rise;
    rise = rank_no_pace & ~no_pace_r;
    err_refresh_miss_nxt = '0;
    err_refresh_miss_nxt.valid = (rise != '0);
    err_refresh_miss_nxt.port = PORT_W'(rise[MAX_RANKS-1] && !rise[0]);
    err_refresh_miss_nxt.info = 8'(rank_shift[rise[MAX_RANKS-1] && !rise[0]]);
  end

  // Wake a rank for a request that must not wait for its idle timer. A
  // paused unit wakes nothing, so that no exit lands in a switch or a PHY
  // window.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_wake[r] = i_enable && !i_rank_sr[r] && (rank_wake[r] || (req_r.valid && req_r.cs[r]
          && (!is_refresh(req_r.cmd) || (req_r.prio >= MPRI_DRAIN))));
    end
  end

  // Outputs
  // Withdraw a held poll when a switch starts or the unit pauses, before the
  // scheduler can decide it. A poll held as a PHY window pauses the unit
  // would otherwise still be decided in the first cycle of the hold.
  always_comb begin
    o_req = req_r;
    if ((req_r.cmd == CMD_MRR) && (i_pay_switch || !i_enable)) begin
      o_req.valid = 1'b0;
    end
  end

  // Leave out the rank whose request is presented. It is taken from req_r
  // after the register, so that the choice of that request stays off the
  // path of the targets.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_limit_banks[r] = req_r.cs[r] ? '0 : limit_banks_r[r];
    end
  end

  assign o_err_refresh_miss = err_refresh_miss_r;
  assign o_switch_ready = switch_ready_r;
  assign o_switch_sr = switch_sr_r;
  assign o_window_ready = window_ready_r;
  assign o_round_done = rank_round_done;
  assign o_err_range = err_range_r;
  assign o_err_miss = err_miss_r;

  always_comb begin
    o_status = '0;
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_status.debt[r] = rank_debt[r];
      o_status.shift[r] = rank_shift[r];
      o_status.temperature[r] = temperature_r[r];
    end
  end

`ifndef SYNTHESIS
  // Count the requests decided ahead of a waiting limit-class poll or ZQ step
  logic [MAX_RANKS-1:0][1:0] poll_passed_r;
  logic [1:0]                zq_passed_r;
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (!i_rst_n || !poll_first[r] || temp_taken[r]) begin
        poll_passed_r[r] <= '0;
      end else if (i_ack && (poll_passed_r[r] != '1)) begin
        poll_passed_r[r] <= poll_passed_r[r] + 1'b1;
      end
    end
    if (!i_rst_n || !zq_first || ack_zq) begin
      zq_passed_r <= '0;
    end else if (i_ack && (zq_passed_r != '1)) begin
      zq_passed_r <= zq_passed_r + 1'b1;
    end
  end

  // Assertions
  a_ack_needs_request: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ack |-> o_req.valid);
  a_no_poll_in_switch: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pay_switch || !i_enable) |-> !(o_req.valid && (o_req.cmd == CMD_MRR)));
  a_request_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (req_r.valid && !i_ack && !drop && $stable(i_cfg))
      |=> (req_r.valid && (req_r.prio >= $past(req_r.prio))));
  a_one_rank: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r.valid |-> ($onehot(req_r.cs) && ((req_r.cs & ~RANK_MASK) == '0)));
  a_quiet_disabled: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enable |=> !req_r.valid);
  a_refi_unit_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg.enable |-> (i_cfg.refi_unit >= 16'(REFI_UNIT_MIN)));
  for (genvar r = 0; r < MAX_RANKS; r++) begin : g_poll_turn
    a_poll_in_turn: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        poll_passed_r[r] <= 2'(NUM_RANKS));
    a_poll_late_first: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (poll_late[r] && poll_open[r]) |-> poll_first[r]);
  end
  a_zq_late_first: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zq_late |-> (zq_first && (poll_first == '0)));
  a_zq_in_turn: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zq_passed_r <= 2'(NUM_RANKS));
  a_late_one_window: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(late_token_r) && ((late_token_nxt & ~item_open) == '0));
`endif

endmodule
