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
  localparam int MRR_DELAY = 6;

  logic                                  clk;
  logic                                  rst_n;
  refresh_cfg_t                          cfg;
  temp_entry_t [TEMP_ENTRIES-1:0]        temp_table;
  logic        [3:0]                     ref_ticks;
  logic                                  enable;
  logic                                  pay_switch;
  logic                                  pay_window;
  logic                                  switch_ready;
  logic                                  window_ready;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] bank_queued;
  logic        [MAX_RANKS-1:0]           rank_sr;
  logic        [MAX_RANKS-1:0]           srx;
  logic        [MAX_RANKS-1:0]           sr_want;
  logic        [MAX_RANKS-1:0]           round_done;
  logic        [MAX_RANKS-1:0]           wake;
  maint_req_t                            req;
  logic                                  ack;
  mrr_data_t                             mrr;
  refresh_status_t                       status;
  err_event_t                            err_range;
  err_event_t                            err_miss;

  bsl_refresh #(
    .NUM_RANKS(NUM_RANKS)
  ) u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_cfg         (cfg),
    .i_temp_table  (temp_table),
    .i_ref_ticks   (ref_ticks),
    .i_enable      (enable),
    .i_pay_switch  (pay_switch),
    .i_pay_window  (pay_window),
    .o_switch_ready(switch_ready),
    .o_window_ready(window_ready),
    .i_bank_queued (bank_queued),
    .i_rank_sr     (rank_sr),
    .i_srx         (srx),
    .i_sr_want     (sr_want),
    .o_round_done  (round_done),
    .o_wake        (wake),
    .o_req         (req),
    .i_ack         (ack),
    .i_mrr         (mrr),
    .o_status      (status),
    .o_err_range   (err_range),
    .o_err_miss    (err_miss)
  );

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  // Stimulus knobs
  // The reference ticks per cycle of a 40 MHz point average 0.6
  int          tick_max;

  // Units below the limit at which limit priority is accepted
  int          limit_margin;
  int          ack_delay_max;
  bit          model_on;
  logic [7:0]  code [MAX_RANKS];

  // Independent model
  longint      frac [MAX_RANKS];
  int          debt [MAX_RANKS];
  int          shift [MAX_RANKS];
  bit          counting;
  bit          enable_seen;
  logic [NUM_BANKS-1:0] round_banks [MAX_RANKS];
  bit          round_owed [MAX_RANKS];
  int          debt_low [MAX_RANKS];
  int          debt_high [MAX_RANKS];
  int          refab_count [MAX_RANKS];
  int          refpb_count [MAX_RANKS];
  int          mrr_count [MAX_RANKS];
  int          zq_count [MAX_RANKS];
  longint      last_mrr [MAX_RANKS];
  longint      longest_mrr_gap [MAX_RANKS];
  longint      ticks_total;
  int          zq_open;
  int          range_events;
  int          limit_count;
  int          miss_events;
  int          failures;
  longint      cycle;
  longint      queued_changed;
  longint      srx_cycle;
  longint      disabled_cycle;
  longint      shift_changed [MAX_RANKS];
  longint      enabled_cycle;
  longint      sr_cycle;

  // Scheduler model
  maint_req_t  prev_req;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0] seen_queued;
  longint      req_since;
  bit          mrr_pending [$];
  int          mrr_rank [$];
  longint      mrr_due [$];

  task automatic fail(string text);
    failures++;
    if (failures <= 30) $error("cycle %0d: %s", cycle, text);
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

  function automatic longint unit_q(int rank);
    return longint'(cfg.refi_unit) << (2 - shift[rank]);
  endfunction

  function automatic bit rank_busy(int rank);
    return bank_queued[rank] != '0;
  endfunction

  // Reference time
  always @(posedge clk) begin
    if (!rst_n) ref_ticks <= '0;
    else ref_ticks <= 4'($urandom_range(tick_max, 0));
  end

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
        if (rank_sr[rank] && cycle > sr_cycle + 2) begin
          fail($sformatf("%s to rank %0d in self-refresh", cmd.cmd.name(), rank));
        end
        if (cfg.per_bank != (cmd.cmd == CMD_REFPB)) begin
          fail($sformatf("%s in %s mode", cmd.cmd.name(), cfg.per_bank ? "per-bank" : "all-bank"));
        end

        // Pull-in only on an idle rank, postponable class only with debt
        if (cmd.prio == MPRI_BACKGROUND && seen_queued[rank] != '0 && debt[rank] <= 0
            && !sr_want[rank] && req_since > queued_changed + 2) begin
          fail($sformatf("pull-in %s on rank %0d with queued work, debt %0d", cmd.cmd.name(), rank,
                         debt[rank]));
        end
        // The model may trail the unit by one unit, which the margin allows
        if (cmd.prio == MPRI_LIMIT) begin
          limit_count++;
          if (limit_count <= 3) begin
            $display("cycle %0d: %s rank %0d at limit priority, model debt %0d, unit shows %0d",
                     cycle, cmd.cmd.name(), rank, debt[rank], int'($signed(status.debt[rank])));
          end
        end
        if (cmd.prio == MPRI_LIMIT
            && int'($signed(status.debt[rank])) < int'(cfg.postpone_limit) - limit_margin) begin
          fail($sformatf("%s at limit priority with debt %0d of %0d (model %0d)", cmd.cmd.name(),
                         int'($signed(status.debt[rank])), cfg.postpone_limit, debt[rank]));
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
          debt[rank] -= 1;
          refpb_count[rank]++;
        end else begin
          round_banks[rank] = '0;
          round_owed[rank] = 1'b0;
          debt[rank] -= NUM_BANKS;
          refab_count[rank]++;
        end
        if (debt[rank] < -int'(cfg.pullin_limit) - 1) begin
          fail($sformatf("rank %0d pulled in to %0d, limit %0d", rank, debt[rank], cfg.pullin_limit));
        end
      end
      CMD_MRR: begin
        if (cmd.mr_addr != 6'd4) fail($sformatf("MRR of MR%0d", cmd.mr_addr));
        mrr_rank.push_back(rank);
        mrr_due.push_back(cycle + MRR_DELAY);
        if (last_mrr[rank] >= 0 && cycle - last_mrr[rank] > longest_mrr_gap[rank]) begin
          longest_mrr_gap[rank] = cycle - last_mrr[rank];
        end
        last_mrr[rank] = cycle;
        mrr_count[rank]++;
      end
      CMD_ZQSTART: begin
        if (zq_open >= 0) fail($sformatf("ZQSTART rank %0d while rank %0d calibrates", rank, zq_open));
        zq_open = rank;
      end
      CMD_ZQLATCH: begin
        if (zq_open != rank) fail($sformatf("ZQLATCH rank %0d without its ZQSTART", rank));
        zq_open = -1;
        zq_count[rank]++;
      end
      default: fail($sformatf("unexpected command %s", cmd.cmd.name()));
    endcase
  endtask

  // The scheduler ranks postponable and background requests below queued
  // work on their target, so those go out only now and then while it waits
  function automatic bit target_busy(maint_req_t r);
    int rank;
    rank = lowest_rank(r.cs);
    if (r.prio >= MPRI_DRAIN || rank < 0) return 1'b0;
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

  assign ack = req.valid && (ack_ready || req.prio >= MPRI_LIMIT) && (!target_busy(req) || ack_lucky);

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_ready <= 1'b0;
      ack_lucky <= 1'b0;
      ack_wait = 0;
    end else begin
      if (ack) take_command(req);
      if (ack || !req.valid) ack_wait = $urandom_range(ack_delay_max, 0);
      else if (ack_wait > 0) ack_wait--;
      ack_ready <= ack_wait == 0 && !ack;
      ack_lucky <= $urandom_range(399, 0) == 0;
    end
  end

  // MRR readout of the rank's code, and the shift it selects
  always @(posedge clk) begin
    mrr <= '0;
    if (rst_n && mrr_due.size() != 0 && mrr_due[0] <= cycle) begin
      int rank;
      int new_shift;
      bit out_of_range;
      rank = mrr_rank.pop_front();
      void'(mrr_due.pop_front());
      mrr.valid <= 1'b1;
      mrr.rank <= RANK_W'(rank);
      mrr.data <= code[rank];
      new_shift = table_shift(code[rank], out_of_range);
      $display("cycle %0d: MR4 readout 0x%02h on rank %0d, table shift %0d, debt %0d", cycle,
               code[rank], rank, new_shift, debt[rank]);
      if (new_shift == -99) begin
        miss_events++;
      end else begin
        if (out_of_range) range_events++;

        // Keep the owed fraction of a unit, not the elapsed time, across a rate change
        if (new_shift != shift[rank]) shift_changed[rank] = cycle;
        if (new_shift > shift[rank]) frac[rank] = frac[rank] >>> (new_shift - shift[rank]);
        else frac[rank] = frac[rank] <<< (shift[rank] - new_shift);
        shift[rank] = new_shift;
      end
    end
  end

  // Model debt, fed by the same ticks
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      counting = 1'b0;
      enable_seen = 1'b0;
    end else begin
      if (enable && !enable_seen) begin
        enable_seen = 1'b1;
        counting = 1'b1;
        for (int r = 0; r < MAX_RANKS; r++) begin
          frac[r] = 0;
          debt[r] = 0;
        end
      end
      if (counting) begin
        ticks_total += longint'(ref_ticks);
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (rank_sr[r]) continue;
          frac[r] += longint'(ref_ticks) * TICK_Q;
          while (frac[r] >= unit_q(r)) begin
            frac[r] -= unit_q(r);
            debt[r]++;
          end
          if (debt[r] < debt_low[r]) debt_low[r] = debt[r];
          if (debt[r] > debt_high[r]) debt_high[r] = debt[r];
        end
      end
    end
  end

  // Checks every cycle
  always @(negedge clk) begin
    if (rst_n && model_on) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        int shown;
        shown = int'($signed(status.debt[r]));
        // The unit may take a few cycles to apply a new rate, which at 4x with
        // fast ticks is worth a unit or two, so the compare waits for it
        if ((shown > debt[r] + 1 || shown < debt[r] - 1) && cycle > shift_changed[r] + 16) begin
          fail($sformatf("rank %0d debt shows %0d, model %0d", r, shown, debt[r]));
        end
        if (debt[r] > int'(cfg.postpone_limit) + 1 && enable && cycle > enabled_cycle + 400) begin
          fail($sformatf("rank %0d debt %0d over the postponement limit %0d", r, debt[r],
                         cfg.postpone_limit));
        end
        if (round_owed[r] && round_done[r] && cycle > srx_cycle + 3) begin
          fail($sformatf("rank %0d reports its round done after SRX, banks %b", r, round_banks[r]));
        end
      end
      if (!enable && req.valid && cycle > disabled_cycle + 3) fail("request while disabled");
      if (switch_ready && pay_switch) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (debt[r] > int'(cfg.switch_threshold) + 1) begin
            fail($sformatf("switch ready with rank %0d debt %0d over %0d", r, debt[r],
                           cfg.switch_threshold));
          end
        end
      end
      if (err_miss.valid && miss_events == 0) fail("temperature miss with no miss expected");
      if (err_range.valid && range_events == 0) fail("temperature range error with none expected");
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
    for (int r = 0; r < MAX_RANKS; r++) begin
      debt_low[r] = debt[r];
      debt_high[r] = debt[r];
      refab_count[r] = 0;
      refpb_count[r] = 0;
      mrr_count[r] = 0;
      zq_count[r] = 0;
      longest_mrr_gap[r] = 0;
      last_mrr[r] = -1;
    end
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
    end
    zq_open = -1;
    mrr_rank.delete();
    mrr_due.delete();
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
    all = '1;
    $display("phase postpone: every bank queued");
    clear_stats();
    set_queued(all);
    run_cycles(40000);
    report("postpone");
    check_poll_gaps("postpone");
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (debt_high[r] < int'(cfg.postpone_limit) - limit_margin) begin
        fail($sformatf("rank %0d debt reached only %0d of limit %0d", r, debt_high[r],
                       cfg.postpone_limit));
      end
    end
  endtask

  // Nothing queued: refresh is pulled in to the limit
  task automatic phase_pullin();
    $display("phase pull-in: nothing queued");
    clear_stats();
    set_queued('0);
    run_cycles(40000);
    report("pull-in");
    check_poll_gaps("pull-in");
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (debt_low[r] > -int'(cfg.pullin_limit) + 1) begin
        fail($sformatf("rank %0d pulled in only to %0d of limit %0d", r, debt_low[r],
                       cfg.pullin_limit));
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
    if (range_events == 0 || miss_events == 0) fail("range or miss case not reached");
  endtask

  // Self-refresh holds the debt, and SRX owes a full round
  task automatic phase_self_refresh();
    int held;
    $display("phase self-refresh: rank 0 in self-refresh, then SRX");
    clear_stats();
    set_queued('0);
    rank_sr[0] <= 1'b1;
    sr_cycle = cycle;
    repeat (20) @(posedge clk);
    held = debt[0];
    run_cycles(6000);
    if (debt[0] != held) fail($sformatf("debt moved in self-refresh from %0d to %0d", held, debt[0]));
    rank_sr[0] <= 1'b0;
    srx[0] <= 1'b1;
    srx_cycle = cycle;
    round_owed[0] = 1'b1;
    round_banks[0] = '0;
    @(posedge clk);
    srx[0] <= 1'b0;
    sr_want[0] <= 1'b1;
    run_cycles(8000);
    sr_want[0] <= 1'b0;
    if (round_owed[0]) fail("no full round after SRX");
    if (!round_done[0]) fail("round done still low after a full round");
    report("self-refresh");
  endtask

  // Disabled: no request, debt grows
  task automatic phase_disabled();
    int start;
    $display("phase disabled");
    start = debt[0];
    enable <= 1'b0;
    disabled_cycle = cycle;
    run_cycles(1500);
    if (debt[0] <= start) fail("debt did not grow while disabled");
    enable <= 1'b1;
    enabled_cycle = cycle;
    run_cycles(20000);
    report("disabled");
  endtask

  // Payment before a switch
  task automatic phase_switch();
    int waited;
    logic [MAX_RANKS-1:0][NUM_BANKS-1:0] all;
    all = '1;
    $display("phase switch: debt built up, then paid below the switch threshold");
    set_queued(all);
    run_cycles(15000);
    pay_switch <= 1'b1;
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

  initial begin
    refresh_cfg_t value;
    string name;
    int limits[2];
    limits = '{8, 127};
    cycle = 0;
    failures = 0;
    srx_cycle = 0;
    disabled_cycle = 0;
    for (int r = 0; r < MAX_RANKS; r++) shift_changed[r] = 0;
    enabled_cycle = 0;
    sr_cycle = 0;
    model_on = 1'b0;
    tick_max = 1;
    limit_margin = 1;
    void'($value$plusargs("limit_margin=%d", limit_margin));
    ack_delay_max = ACK_DELAY_MAX;
    rst_n = 1'b0;
    enable = 1'b0;
    pay_switch = 1'b0;
    pay_window = 1'b0;
    bank_queued = '0;
    rank_sr = '0;
    srx = '0;
    sr_want = '0;
    mrr = '0;
    ticks_total = 0;
    range_events = 0;
    miss_events = 0;
    for (int r = 0; r < MAX_RANKS; r++) code[r] = 8'h03;
    temp_table = rate_table();
    if ($value$plusargs("tick_max=%d", tick_max)) $display("ticks per cycle up to %0d", tick_max);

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
      model_on = 1'b1;
      phase_mixed();
      phase_postpone();
      phase_pullin();
      phase_rates();
      phase_self_refresh();
      phase_disabled();
      phase_switch();

      // All-bank mode
      $display("all-bank mode");
      value.per_bank = 1'b0;
      model_on = 1'b0;
      reset_dut(value);
      model_on = 1'b1;
      phase_mixed();
      phase_postpone();
      phase_pullin();
      model_on = 1'b0;
    end

    $display("%0d reference ticks in all", ticks_total);
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    if (!$value$plusargs("test=%s", name)) name = "refresh";
    $display("PASS %s", name);
    $finish;
  end

endmodule
