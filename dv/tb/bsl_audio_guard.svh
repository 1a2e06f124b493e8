// Audio maintenance monitor

// Beats of one audio write as the port took them
class bsl_audio_guard_write;
  axi_ax_t         ax;
  int              burst;
  int              beats;
  bit              strobed[$];
endclass

// A flagged command and the audio pieces that it passed
class bsl_audio_guard_flag;
  string           text;
  int              burst[$];
  int              block[$];
endclass

// Flags a refresh, MRR, ZQ step or self-refresh entry that is decided on the
// bank or rank of a waiting audio request while the device model still has
// more than the lead left before the postponement limit. An audio request
// waits on each 64-byte block that it addresses from the cycle in which the
// port accepted its address until a column command of that block reaches the
// DFI. A write block counts once a beat with a strobe set has come for it,
// and one with no strobe set stops waiting at the last beat. A read that
// completes without a column command (forwarded from a queued write) and a
// write answered with an error stop waiting at their response. A burst that
// the port refuses (its expected response is an error) takes no column
// command and never waits. A command that passes waiting pieces is flagged
// once one of them gets its column command, and dropped if all of them end
// without one, because the request then stopped waiting at its last column
// command before. A refresh decided while a PHY update or PHY master request of its channel has waited its response time without a
// grant is the window's late payment, which may pass audio. So is a refresh
// decided once a controller update can have been forced and has waited its
// response time since, that is two intervals less a tick after the last
// controller update request.
//
// While a switch pays, a rank whose refresh has reached the limit class
// keeps it there until its debt is at or below the payment level, and such a
// refresh may pass audio wherever the time left is. While the switch holds
// the queues, from the precharge step until the MRW table, audio can only
// wait at the real-time port, and no maintenance command is judged.
//
// The guard also follows each channel's payment report to the switch unit.
// The report should end within two cycles once a refresh at the limit class
// is presented, because such a refresh passes audio, and should not be set
// while the switch holds the queues, where audio can only wait at the port.
// It counts and prints each report that does not, without failing the test,
// because the switch unit asserts the bound of each pulse itself.
//
// Late MR4 polls and ZQ steps are followed as the refresh unit counts them.
// Each item ages by the reference ticks in which it is open, the poll timers
// and the ZQ sequence timer start at the end of initialization and take the
// interval registers as the test programs them, and the items of a channel
// hold the late window one at a time from 1,024 ticks before their late
// threshold until the cycle after their acknowledge. A late item may pass
// audio, and a limit-class refresh raised while the window is held may pass
// audio up to the late lead.
class bsl_audio_guard;
  localparam int     WINDOW_RESPONSE_RESET = 4096;
  localparam real    REF_TICK_NS = 40.69;
  localparam int     POLL_LATE_TICKS = 2048;
  localparam int     LATE_COUNT_MAX = 65535;
  localparam int     LATE_WINDOW_TICKS = 1024;
  localparam int     LATE_ITEMS = MAX_RANKS + 1;
  localparam int     CROSSING_CYCLES = 4;
  localparam int     LEAD_SWAP_CYCLES = 3;
  localparam int     SWAP_SLACK_CYCLES = 2;
  localparam int     INIT_POLL_CYCLES = 8;
  localparam int     LEAD_UNITS = 32;
  localparam int     STEP_PRECHARGE = 3;
  localparam int     STEP_MRW = 10;
  localparam int     REPORT_END_CYCLES = 2;

  virtual bsl_tb_if  tb;
  virtual bsl_axi_if audio;
  int                num_channels;
  int                num_ranks;
  addr_map_t         amap;
  bsl_ref_model      model;

  // Judged only after initialization, and the SRE of a switch is left out
  bit                enabled;
  bit                in_switch;

  // Lead before the limit, from the timing set and point in force
  timing_t           timing;
  int                point;
  bit                per_bank;
  real               lead;
  real               exit_margin;

  // Leads of all-bank refresh, which a per-bank rank that cannot keep pace takes
  real               lead_all_bank;
  real               late_lead_all_bank;

  // First cycle of each channel's PHY window request and its last grant
  int                window_response;
  longint unsigned   window_asked[MAX_CHANNELS];
  longint unsigned   window_granted[MAX_CHANNELS];
  bit                window_request_seen[MAX_CHANNELS];
  bit                window_ack_seen[MAX_CHANNELS];
  int                late_passed;

  // Controller update interval in ticks, 0 where updates are off, and the
  // last request of each channel, or the start of judging
  int                ctrlupd_ticks;
  real               ctrlupd_last_ns[MAX_CHANNELS];
  bit                ctrlupd_seen[MAX_CHANNELS];

  // Maintenance settings as programmed
  bit                temp_enable = 1;
  bit                zq_enable = 1;
  int                escalate_wait = 2048;
  int                temp_interval = 98304;
  int                zq_interval = 2457600;

  // Reference edges not yet counted, as the cycle of each, and the first
  // cycle whose edges count
  longint unsigned   edges[$];
  bit                counting;
  longint unsigned   counting_from;

  // Late items per channel: the MR4 poll of each rank, then the ZQ step.
  // A poll that falls due again while it waits is owed once more, and the
  // ZQ sequence timer counts from the start of the last sequence.
  int                poll_timer[MAX_CHANNELS][MAX_RANKS];
  bit                poll_owed[MAX_CHANNELS][MAX_RANKS];
  int                zq_timer[MAX_CHANNELS];
  int                zq_rank[MAX_CHANNELS];
  bit                item_due[MAX_CHANNELS][LATE_ITEMS];
  int                item_age[MAX_CHANNELS][LATE_ITEMS];
  bit                rank_asleep[MAX_CHANNELS][MAX_RANKS];

  // Holder of the late window, or -1, the last one acknowledged while it
  // held it, the cycle it was handed out, the last cycle in which it was
  // held, and a release due next cycle. An item that closes does not move
  // the turn on, so it gets the window back first when it reopens.
  int                holder[MAX_CHANNELS];
  int                last_holder[MAX_CHANNELS];
  longint unsigned   handed_cycle[MAX_CHANNELS];
  longint unsigned   held_last[MAX_CHANNELS];
  bit                held_ever[MAX_CHANNELS];
  bit                release_next[MAX_CHANNELS];

  // Whether each channel's refresh request is at the limit class, and
  // whether the late lead was in force when it was raised to it
  bit                limit_on[MAX_CHANNELS];
  bit                limit_late_lead[MAX_CHANNELS];

  real               late_lead;
  int                late_polls;
  int                late_window_passed;
  int                late_zq;
  int                miss_polls;

  int                flagged;
  int                judged;
  int                shown;
  int                unserved_passed;
  bsl_audio_guard_flag flags_open[$];

  // Most time left beyond the lead of a refresh judged at the limit lead,
  // and its cycle
  real               most_over_ns = -1.0e9;
  longint unsigned   most_over_cycle;
  real               most_late_over_ns = -1.0e9;
  longint unsigned   most_late_over_cycle;
  int                shown_max = 20;
  bit                verbose;

  typedef struct {
    int              burst;
    bit              write;
    bit              strobed;
    int              channel;
    int              rank;
    int              bank;
    int              block;
    longint unsigned arrival;
  } piece_t;

  piece_t            waiting[$];

  // Cycle in which the last piece of each burst stopped waiting
  longint unsigned   gone_cycle[int];
  int                read_bursts[$];
  int                write_bursts[$];
  bsl_audio_guard_write writes_open[$];
  bsl_audio_guard_write w_done[$];
  bsl_audio_guard_write w_current;
  int                next_burst;

  // Time left and unit period per channel and rank over the last cycles
  real               left_ns[4][MAX_CHANNELS][MAX_RANKS];
  real               unit_ns[4][MAX_CHANNELS][MAX_RANKS];

  // Units that the refresh unit has counted beyond the device model over
  // the rate changes since the model started counting, and the model's
  // unit period of the cycle before
  real               rate_units[MAX_CHANNELS][MAX_RANKS];
  real               unit_before[MAX_CHANNELS][MAX_RANKS];

  // Class of the refresh unit's request acknowledged in each of the last
  // cycles, whether the late lead was in force when a limit-class refresh
  // was raised, and whether an MRR or ZQ step was late
  bit                refresh_taken[4][MAX_CHANNELS];
  maint_req_t        refresh_taken_req[4][MAX_CHANNELS];
  bit                refresh_late_lead[4][MAX_CHANNELS];
  bit                refresh_item_late[4][MAX_CHANNELS];

  // Ranks that reached the limit class in the switch payment under way,
  // whether the refresh presented in each of the last cycles is one of
  // theirs, and whether the switch held the queues
  bit                switch_limit[MAX_CHANNELS][MAX_RANKS];
  bit                refresh_switch_held[4][MAX_CHANNELS];
  bit                queue_held[4];
  int                switch_held_passed;
  int                queue_held_skipped;

  // Cycles for which each channel has presented a limit-class refresh and
  // the switch has held the queues, and the faults of the payment report
  int                limit_presented[MAX_CHANNELS];
  int                held_cycles;
  int                report_faults;
  int                report_limit_seen;

  function new(virtual bsl_tb_if tb, virtual bsl_axi_if audio, int num_channels, int num_ranks,
               addr_map_t amap, bsl_ref_model model);
    this.tb = tb;
    this.audio = audio;
    this.num_channels = num_channels;
    this.num_ranks = num_ranks;
    this.amap = amap;
    this.model = model;
    verbose = $test$plusargs("GUARD_VERBOSE");
    void'($value$plusargs("GUARD_SHOWN=%d", shown_max));
    timing = TIMING_DEFAULT;
    point = 0;
    per_bank = 1;
    window_response = WINDOW_RESPONSE_RESET;
    update_lead();
    clear();
  endfunction

  function int most(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // The refresh unit's leads, in sixteenths of a reference tick of 2.5431 ns
  function void update_lead();
    compute_lead(per_bank, lead, late_lead);
    compute_lead(1'b0, lead_all_bank, late_lead_all_bank);

    // Allow the cycles from decision to DFI at the point in force, because the
    // unit resumes counting at the SRX decision and the device at the SRX. A
    // switch to a slower point leaves the unit up to that much ahead.
    exit_margin = real'(DECISION_TO_DFI) * 3.125 * real'(1 << point);
  endfunction

  function void compute_lead(bit bank_mode, output real limit_lead, output real limit_late_lead);
    int close;
    int wait_tck;
    int path;
    int lead16;
    close = most(int'(timing.ras), int'(timing.rcd) + most(int'(timing.wr) + 8, int'(timing.rtp) + 8));
    close += bank_mode ? int'(timing.rppb) : most(int'(timing.rppb), int'(timing.rpab));
    wait_tck = most(close, most(int'(timing.cke) + int'(timing.xp),
                    most(int'(timing.zqlat), most(int'(timing.mrd), int'(timing.mrr)))));
    if (bank_mode) wait_tck = most(wait_tck, most(int'(timing.rfcpb), int'(timing.pbr2pbr))) + int'(timing.faw);
    else wait_tck = most(wait_tck, int'(timing.rfcab));
    path = num_ranks * (wait_tck + 16) + 32;
    lead16 = (5 * path * (1 << point) + 15) / 16 + 16;
    limit_lead = real'(lead16) * 2.5431;

    // One more request and an MRR's wait for an in-flight read slot
    path += wait_tck + 16 + 4 * (17 + (int'(timing.rddata) + 3) / 4);
    lead16 = (5 * path * (1 << point) + 15) / 16 + 16;
    limit_late_lead = real'(lead16) * 2.5431;
  endfunction

  // A per-bank rank keeps pace while pbr2pbr is below one unit and rfcpb
  // below eight. Otherwise its limit class pays by REFAB with the all-bank lead.
  function bit per_bank_paces(int slot, int channel, int rank);
    real tck_ns;
    tck_ns = 0.78125 * real'(1 << point);
    return real'(timing.pbr2pbr) * tck_ns < unit_ns[slot][channel][rank] &&
        real'(timing.rfcpb) * tck_ns < 8.0 * unit_ns[slot][channel][rank];
  endfunction

  function void set_conditions(timing_t t, int point, bit per_bank);
    this.timing = t;
    this.point = point;
    this.per_bank = per_bank;
    update_lead();
  endfunction

  function void clear();
    foreach (flags_open[f]) raise_flag(flags_open[f], "and a reset came before its block issued");
    flags_open.delete();
    waiting.delete();
    read_bursts.delete();
    write_bursts.delete();
    writes_open.delete();
    w_done.delete();
    w_current = new();
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      window_asked[c] = 0;
      window_granted[c] = 0;
      window_request_seen[c] = 0;
      window_ack_seen[c] = 0;
      clear_items(c);
    end
    edges.delete();
    counting = 0;
  endfunction

  function void clear_items(int channel);
    for (int r = 0; r < MAX_RANKS; r++) begin
      rate_units[channel][r] = 0.0;
      unit_before[channel][r] = 0.0;
      poll_timer[channel][r] = 0;
      poll_owed[channel][r] = 0;
      rank_asleep[channel][r] = 0;
    end
    for (int i = 0; i < LATE_ITEMS; i++) begin
      item_due[channel][i] = 0;
      item_age[channel][i] = 0;
    end
    zq_timer[channel] = 0;
    zq_rank[channel] = 0;
    holder[channel] = -1;
    last_holder[channel] = LATE_ITEMS - 1;
    handed_cycle[channel] = 0;
    held_last[channel] = 0;
    held_ever[channel] = 0;
    release_next[channel] = 0;
    limit_on[channel] = 0;
    limit_late_lead[channel] = 0;
    limit_presented[channel] = 0;
    for (int r = 0; r < MAX_RANKS; r++) switch_limit[channel][r] = 0;
  endfunction

  // Follow both clocks from one process. A second process would take a seed
  // from the caller's random generator and change every later random draw
  // of the test.
  task run();
    fork
      begin
        bit clk_was;
        bit ref_was;
        clk_was = tb.clk;
        ref_was = tb.ref_clk;
        forever begin
          @(tb.clk or tb.ref_clk);
          if (tb.ref_clk && !ref_was && tb.rst_n) edges.push_back(tb.cycle);
          if (tb.clk && !clk_was) sample();
          clk_was = tb.clk;
          ref_was = tb.ref_clk;
        end
      end
    join_none
  endtask

  // The unit compares at most LEAD_UNITS units ahead
  function real lead_ns(int slot, int channel, int rank);
    real cap;
    real base;
    cap = real'(LEAD_UNITS) * unit_ns[slot][channel][rank];
    base = (per_bank && !per_bank_paces(slot, channel, rank)) ? lead_all_bank : lead;
    return ((base < cap) ? base : cap) + exit_margin + rate_margin(slot, channel, rank);
  endfunction

  function real late_lead_ns(int slot, int channel, int rank);
    real cap;
    real base;
    cap = real'(LEAD_UNITS) * unit_ns[slot][channel][rank];
    base = (per_bank && !per_bank_paces(slot, channel, rank)) ? late_lead_all_bank : late_lead;
    return ((base < cap) ? base : cap) + exit_margin + rate_margin(slot, channel, rank);
  endfunction

  // The refresh unit counts the tick of a rate change's reference edge at
  // the new rate, and the device model changes its rate at that edge, so a
  // rise leaves the unit ahead of the model by that tick's difference
  // between the rates, and a fall behind it
  function real rate_margin(int slot, int channel, int rank);
    return (rate_units[channel][rank] > 0.0) ? rate_units[channel][rank] * unit_ns[slot][channel][rank] : 0.0;
  endfunction

  function void follow_rates(int channel, int rank);
    real now_unit;
    real steps;
    now_unit = tb.dev_refresh_unit_ns[channel][rank];
    if (now_unit <= 0.0 || unit_before[channel][rank] <= 0.0) begin
      rate_units[channel][rank] = 0.0;
    end else if (now_unit != unit_before[channel][rank]) begin

      // Take a change by a power of two as a rate change, and any other as
      // a new start of the model's accounting
      steps = $ln(unit_before[channel][rank] / now_unit) / $ln(2.0);
      if ($floor(steps + 0.5) != 0.0 && steps - $floor(steps + 0.5) < 0.001 && $floor(steps + 0.5) - steps < 0.001) begin
        rate_units[channel][rank] += REF_TICK_NS * (1.0 / now_unit - 1.0 / unit_before[channel][rank]);
      end else begin
        rate_units[channel][rank] = 0.0;
      end
    end
    unit_before[channel][rank] = now_unit;
  endfunction

  // Late threshold and the start of the late window, in open ticks
  function int late_ticks();
    return (escalate_wait + POLL_LATE_TICKS > LATE_COUNT_MAX) ? LATE_COUNT_MAX : escalate_wait + POLL_LATE_TICKS;
  endfunction

  function int window_ticks();
    return late_ticks() - LATE_WINDOW_TICKS;
  endfunction

  // Rank of a late item, the ZQ step's being the rank it calibrates
  function int item_rank(int channel, int item);
    return (item < MAX_RANKS) ? item : zq_rank[channel];
  endfunction

  // Whether an item is open. A PHY window holds the unit from its grant, and
  // a controller update from its request.
  function bit item_open(int channel, int item);
    if (!item_due[channel][item] || in_switch || tb.pay_switch) return 0;
    if (tb.phyupd_ack[channel] || tb.phymstr_ack[channel] || tb.ctrlupd_req[channel]) return 0;
    return !rank_asleep[channel][item_rank(channel, item)];
  endfunction

  function bit item_late(int channel, int item);
    return holder[channel] == item && item_age[channel][item] >= late_ticks();
  endfunction

  // Cycles of one reference tick at the point in force, rounded up
  function int tick_cycles();
    return int'($ceil(REF_TICK_NS / (3.125 * real'(1 << point))));
  endfunction

  // Whether the limit compare takes the late lead in this cycle. It follows
  // the window three cycles late. A tick of slack before the hand-out covers
  // the reference edges around the end of initialization, which the guard
  // counts from the earliest cycle in which it can have come.
  function bit late_lead_in_force(int channel);
    longint unsigned now;
    now = tb.cycle;
    if (holder[channel] >= 0 &&
        now + longint'(tick_cycles() + SWAP_SLACK_CYCLES) >= handed_cycle[channel] + LEAD_SWAP_CYCLES) begin
      return 1;
    end
    return held_ever[channel] && now <= held_last[channel] + LEAD_SWAP_CYCLES + SWAP_SLACK_CYCLES;
  endfunction

  // Count the reference ticks of this cycle for every late item. The unit
  // counts an edge four cycles after the cycle it came in.
  function void count_ticks();
    int ticks;
    ticks = 0;
    while (edges.size() > 0 && edges[0] + CROSSING_CYCLES <= tb.cycle) begin
      if (edges[0] > counting_from) ticks++;
      void'(edges.pop_front());
    end
    for (int c = 0; c < num_channels; c++) begin
      if (release_next[c]) begin
        release_next[c] = 0;
        holder[c] = -1;
      end
      repeat (ticks) tick(c);
      update_window(c);
    end
  endfunction

  // One reference tick of a channel
  function void tick(int channel);
    for (int r = 0; r < num_ranks; r++) begin
      if (!temp_enable) continue;
      poll_timer[channel][r]++;
      if (poll_timer[channel][r] < temp_interval) continue;
      poll_timer[channel][r] = 0;
      if (item_due[channel][r]) begin
        poll_owed[channel][r] = 1;
      end else begin
        item_due[channel][r] = 1;
        item_age[channel][r] = 0;
      end
    end
    // Start a ZQ sequence an interval after the start of the last one, once
    // that one has ended
    if (zq_enable) begin
      zq_timer[channel]++;
      if (zq_timer[channel] >= zq_interval && !item_due[channel][MAX_RANKS]) begin
        zq_timer[channel] = 0;
        zq_rank[channel] = 0;
        item_due[channel][MAX_RANKS] = 1;
        item_age[channel][MAX_RANKS] = 0;
      end
    end

    // Age every open item, counting the last ticks only with the window
    for (int i = 0; i < LATE_ITEMS; i++) begin
      if (i < MAX_RANKS && i >= num_ranks) continue;
      if (!item_open(channel, i)) continue;
      if (item_age[channel][i] < window_ticks() || holder[channel] == i) begin
        if (item_age[channel][i] < LATE_COUNT_MAX) item_age[channel][i]++;
      end
    end
  endfunction

  // Release the window from an item that closed, set back every item that
  // closed after it asked, and hand the window to the next item that asks
  function void update_window(int channel);

    // Skip the ZQ steps of a rank in self-refresh, a latch included
    while (item_due[channel][MAX_RANKS] && rank_asleep[channel][zq_rank[channel]]) begin
      if (holder[channel] == MAX_RANKS) holder[channel] = -1;
      item_age[channel][MAX_RANKS] = 0;
      if (zq_rank[channel] + 1 < num_ranks) zq_rank[channel]++;
      else item_due[channel][MAX_RANKS] = 0;
    end
    for (int i = 0; i < LATE_ITEMS; i++) begin
      if (i < MAX_RANKS && i >= num_ranks) continue;
      if (!item_due[channel][i] || item_open(channel, i)) continue;
      if (item_age[channel][i] > window_ticks()) item_age[channel][i] = window_ticks();
      if (holder[channel] == i) holder[channel] = -1;
    end
    if (holder[channel] < 0) begin
      for (int k = 1; k <= LATE_ITEMS; k++) begin
        int i;
        i = (last_holder[channel] + k) % LATE_ITEMS;
        if (i < MAX_RANKS && i >= num_ranks) continue;
        if (!item_open(channel, i) || item_age[channel][i] < window_ticks()) continue;
        holder[channel] = i;
        handed_cycle[channel] = tb.cycle;
        if (verbose) $display("guard: cycle %0d: late window of channel %0d to item %0d at %0d open ticks",
                              tb.cycle, channel, i, item_age[channel][i]);
        break;
      end
    end
    if (holder[channel] >= 0) begin
      held_last[channel] = tb.cycle;
      held_ever[channel] = 1;
    end
  endfunction

  // Follow the refresh unit's request: the raise of a limit-class refresh,
  // and the acknowledge of an MRR or ZQ step, which ends its item and
  // releases the window in the next cycle
  function void follow_request(int channel, int slot);
    maint_req_t req;
    bit limit;
    int rank;
    req = tb.refresh_req[channel];
    limit = req.valid && req.prio == MPRI_LIMIT && req.cmd inside {CMD_REFPB, CMD_REFAB};
    if (limit && !limit_on[channel]) limit_late_lead[channel] = late_lead_in_force(channel);
    limit_on[channel] = limit;
    refresh_late_lead[slot][channel] = limit && limit_late_lead[channel];
    refresh_item_late[slot][channel] = 0;
    rank = 0;
    for (int r = num_ranks - 1; r >= 0; r--) if (req.cs[r]) rank = r;

    // Note a rank whose refresh reaches the limit class by its lead while a
    // switch pays, and keep it until the payment ends
    if (!tb.pay_switch) begin
      for (int r = 0; r < MAX_RANKS; r++) switch_limit[channel][r] = 0;
    end else if (limit && (left_ns[slot][channel][rank] <= lead_ns(slot, channel, rank) ||
                           (limit_late_lead[channel] &&
                            left_ns[slot][channel][rank] <= late_lead_ns(slot, channel, rank)))) begin
      switch_limit[channel][rank] = 1;
    end
    // The limit class is not held in a switch, so nothing passes for it
    refresh_switch_held[slot][channel] = 1'b0;
    if (!tb.refresh_ack[channel] || !req.valid) return;
    limit_on[channel] = 0;
    if (req.cmd == CMD_MRR) begin
      refresh_item_late[slot][channel] = item_late(channel, rank);
      if (holder[channel] == rank) begin
        release_next[channel] = 1;
        last_holder[channel] = rank;
      end
      item_due[channel][rank] = poll_owed[channel][rank];
      item_age[channel][rank] = 0;
      poll_owed[channel][rank] = 0;
    end else if (req.cmd inside {CMD_ZQSTART, CMD_ZQLATCH}) begin
      refresh_item_late[slot][channel] = item_late(channel, MAX_RANKS);
      if (holder[channel] == MAX_RANKS) begin
        release_next[channel] = 1;
        last_holder[channel] = MAX_RANKS;
      end
      item_age[channel][MAX_RANKS] = 0;
      if (req.cmd == CMD_ZQSTART) zq_rank[channel] = rank;
      else if (rank + 1 < num_ranks) zq_rank[channel] = rank + 1;
      else item_due[channel][MAX_RANKS] = 0;
    end
  endfunction

  // Follow self-refresh from the DFI
  function void note_power(int channel, dfi_cmd_t cmd);
    if (!(cmd.cmd inside {CMD_SRE, CMD_SRX})) return;
    for (int r = 0; r < num_ranks; r++) if (cmd.cs[r]) rank_asleep[channel][r] = (cmd.cmd == CMD_SRE);
  endfunction

  // A rank that no refresh mode keeps pace with polls at the limit class
  function bit in_refresh_miss(int slot, int channel, int rank);
    return real'(timing.rfcab) * 0.78125 * real'(1 << point) >= 8.0 * unit_ns[slot][channel][rank];
  endfunction

  function piece_t make_piece(int burst, bit write, longint unsigned block, longint unsigned cycle);
    piece_t p;
    logic [AXI_ADDR_W-1:0] a;
    a = AXI_ADDR_W'(block << 6);
    p.burst = burst;
    p.write = write;
    p.strobed = !write;
    p.channel = amap.two_channels ? int'(a[amap.chan_pos]) : 0;
    p.rank = amap.two_ranks ? int'(a[amap.rank_pos]) : 0;
    p.bank = int'((a >> amap.bank_pos) & 7);
    if (amap.bank_hash) p.bank ^= int'((a >> amap.row_pos) & 7);
    p.block = 0;

    // Gather col[9:5] from the low and high column fields of the map
    for (int i = 1; i < 6; i++) begin
      if (i < int'(amap.col_low_bits)) p.block |= int'(a[5 + i]) << (i - 1);
      else p.block |= int'(a[int'(amap.col_high_pos) + i - int'(amap.col_low_bits)]) << (i - 1);
    end
    p.arrival = cycle;
    if (verbose) $display("guard: audio %s burst %0d waits on channel %0d rank %0d bank %0d block %0d from cycle %0d",
                          write ? "write" : "read", burst, p.channel, p.rank, p.bank, p.block, cycle);
    return p;
  endfunction

  // Byte address of one beat of a burst
  function longint unsigned beat_address(axi_ax_t ax, int beat);
    longint unsigned total;
    longint unsigned aligned;
    longint unsigned base;
    total = longint'(ax.len + 1) << ax.size;
    aligned = (longint'(ax.addr) >> ax.size) << ax.size;
    case (ax.burst)
      BURST_FIXED: return longint'(ax.addr);
      BURST_WRAP: begin
        base = longint'(ax.addr) - longint'(ax.addr) % total;
        return base + (aligned - base + (longint'(beat) << ax.size)) % total;
      end
      default: return (beat == 0) ? longint'(ax.addr) : aligned + (longint'(beat) << ax.size);
    endcase
  endfunction

  // Tell whether the port answers a burst with an error and no DRAM access
  function bit refused(axi_ax_t ax, bit write);
    bsl_axi_txn            t;
    logic [AXI_ADDR_W-1:0] addr;
    axi_burst_e            burst;
    if (ax.size > 4) return 1;

    // Copy the fields before the constructor call. The coverage simulator
    // passes a wrong address and burst type when they are taken from the
    // struct in the argument list, and then takes a refused burst as legal.
    addr = ax.addr;
    burst = ax.burst;
    t = new(write, 0, ax.id, addr, int'(ax.len), int'(ax.size), burst);
    return model.predict(t) != RESP_OKAY;
  endfunction

  // Every block that the beats of a burst address
  function void add_burst(axi_ax_t ax, bit write, int burst, longint unsigned cycle);
    bit seen[longint unsigned];
    if (refused(ax, write)) begin
      if (verbose) $display("guard: audio %s burst %0d refused, nothing waits", write ? "write" : "read", burst);
      return;
    end
    for (int beat = 0; beat <= int'(ax.len); beat++) begin
      longint unsigned block;
      block = beat_address(ax, beat) >> 6;
      if (seen.exists(block)) continue;
      seen[block] = 1;
      waiting.push_back(make_piece(burst, write, block, cycle));
    end
  endfunction

  // One data beat of a write whose address is in
  function void write_beat(bsl_audio_guard_write w, bit strobed);
    int block;
    block = int'((beat_address(w.ax, w.beats) >> 6) & 31);
    w.beats++;
    if (!strobed) return;
    foreach (waiting[i]) begin
      if (waiting[i].burst == w.burst && waiting[i].block == block) waiting[i].strobed = 1;
    end
  endfunction

  // Blocks that no beat with a strobe addressed take no column command
  function void write_complete(bsl_audio_guard_write w);
    for (int i = waiting.size() - 1; i >= 0; i--) begin
      if (waiting[i].burst == w.burst && !waiting[i].strobed) remove_piece(i, 0);
    end
  endfunction

  function void write_address(axi_ax_t ax, longint unsigned cycle);
    bsl_audio_guard_write w;
    w = new();
    w.ax = ax;
    w.burst = next_burst++;
    write_bursts.push_back(w.burst);
    add_burst(ax, 1, w.burst, cycle);

    // Take the beats that came before the address
    if (w_done.size() > 0) begin
      bsl_audio_guard_write early;
      early = w_done.pop_front();
      foreach (early.strobed[i]) write_beat(w, early.strobed[i]);
      write_complete(w);
    end else begin
      foreach (w_current.strobed[i]) write_beat(w, w_current.strobed[i]);
      w_current = new();
      writes_open.push_back(w);
    end
  endfunction

  function void write_data(bit strobed, bit last);
    if (writes_open.size() > 0) begin
      write_beat(writes_open[0], strobed);
      if (last) write_complete(writes_open.pop_front());
      return;
    end
    w_current.strobed.push_back(strobed);
    if (last) begin
      w_done.push_back(w_current);
      w_current = new();
    end
  endfunction

  function void drop_burst(int burst);
    for (int i = waiting.size() - 1; i >= 0; i--) if (waiting[i].burst == burst) remove_piece(i, 0);
  endfunction

  function void remove_piece(int index, bit by_command);
    settle_flags(waiting[index].burst, waiting[index].block, by_command);
    gone_cycle[waiting[index].burst] = tb.cycle;
    waiting.delete(index);
  endfunction

  function void raise_flag(bsl_audio_guard_flag flag, string why);
    shown++;
    if (shown <= shown_max) $error("%s, %s", flag.text, why);
  endfunction

  // Raise the flags of a piece that gets its column command, and take the
  // piece off the others
  function void settle_flags(int burst, int block, bit by_command);
    for (int f = flags_open.size() - 1; f >= 0; f--) begin
      bsl_audio_guard_flag flag;
      bit raised;
      flag = flags_open[f];
      raised = 0;
      for (int k = flag.burst.size() - 1; k >= 0; k--) begin
        if (flag.burst[k] != burst || flag.block[k] != block) continue;
        if (by_command) begin
          raise_flag(flag, $sformatf("and its block issued in cycle %0d", tb.cycle));
          raised = 1;
          break;
        end
        flag.burst.delete(k);
        flag.block.delete(k);
      end
      if (raised) begin
        flags_open.delete(f);
      end else if (flag.burst.size() == 0) begin
        flagged--;
        unserved_passed++;
        if (verbose) $display("guard: cycle %0d: no passed piece took a column command, dropped: %s", tb.cycle,
                              flag.text);
        flags_open.delete(f);
      end
    end
  endfunction

  function bit burst_waiting(int burst);
    foreach (waiting[i]) if (waiting[i].burst == burst) return 1;
    return 0;
  endfunction

  // Follow the PHY update and PHY master handshakes of every channel. A
  // request counts from its rise, so one that the controller ignores after
  // taking its window back never becomes late again.
  function void sample_windows();
    for (int c = 0; c < num_channels; c++) begin
      bit request;
      bit ack;
      request = tb.phyupd_req[c] || tb.phymstr_req[c];
      ack = tb.phyupd_ack[c] || tb.phymstr_ack[c];
      if (request && !window_request_seen[c]) window_asked[c] = tb.cycle;
      if (ack && !window_ack_seen[c]) window_granted[c] = tb.cycle;
      window_request_seen[c] = request;
      window_ack_seen[c] = ack;
      if (!enabled || (tb.ctrlupd_req[c] && !ctrlupd_seen[c])) ctrlupd_last_ns[c] = tb.now_ns;
      ctrlupd_seen[c] = tb.ctrlupd_req[c];
    end
  endfunction

  // A refresh decided while a forced controller update of the channel is late
  function bit ctrlupd_late(int channel, cmd_e cmd, real decided_ns);
    real late_ns;
    if (!(cmd inside {CMD_REFPB, CMD_REFAB}) || ctrlupd_ticks == 0 || in_switch) return 0;
    late_ns = ctrlupd_last_ns[channel] + 40.69 * real'(2 * ctrlupd_ticks - 1) +
              3.125 * real'(1 << point) * real'(window_response);
    return decided_ns >= late_ns;
  endfunction

  // A refresh decided while a window of the channel is late and not yet
  // granted. A switch takes the channel from a waiting window, so its
  // payment is judged as usual.
  function bit window_late(int channel, cmd_e cmd, longint unsigned decided);
    if (!(cmd inside {CMD_REFPB, CMD_REFAB}) || window_asked[channel] == 0 || in_switch) return 0;
    if (decided < window_asked[channel] + longint'(window_response)) return 0;
    return window_granted[channel] < window_asked[channel] || window_granted[channel] > decided;
  endfunction

  function void sample_port();
    longint unsigned now;
    now = tb.cycle;
    if (audio.aw_valid && audio.aw_ready) write_address(audio.aw, now);
    if (audio.ar_valid && audio.ar_ready) begin
      read_bursts.push_back(next_burst);
      add_burst(audio.ar, 0, next_burst++, now);
    end
    if (audio.w_valid && audio.w_ready) write_data(audio.w.strb != '0, audio.w.last);
    if (audio.r_valid && audio.r_ready && audio.r.last && read_bursts.size() > 0) begin
      drop_burst(read_bursts.pop_front());
    end
    if (audio.b_valid && audio.b_ready && write_bursts.size() > 0) begin
      int burst;
      burst = write_bursts.pop_front();
      if (audio.b.resp != RESP_OKAY) drop_burst(burst);
    end
  endfunction

  function bit judged_kind(cmd_e cmd);
    return cmd inside {CMD_REFPB, CMD_REFAB, CMD_MRR, CMD_ZQSTART, CMD_ZQLATCH} ||
           (cmd == CMD_SRE && !in_switch);
  endfunction

  // A column command of a waiting block, decided after the block arrived.
  // It ends the wait of every audio request of that direction on the block,
  // because the queue may combine two of them into one command.
  function void retire(int channel, dfi_cmd_t cmd, longint unsigned decided);
    bit write;
    write = cmd.cmd inside {CMD_WR, CMD_MWR};
    for (int i = waiting.size() - 1; i >= 0; i--) begin
      if (waiting[i].channel == channel && waiting[i].write == write &&
          waiting[i].arrival < decided && cmd.cs[waiting[i].rank] && int'(cmd.bank) == waiting[i].bank &&
          int'(cmd.col[9:5]) == waiting[i].block) begin
        if (verbose) $display("guard: cycle %0d: %s retires burst %0d block %0d", tb.cycle, cmd.cmd.name(),
                              waiting[i].burst, waiting[i].block);
        remove_piece(i, 1);
      end
    end
  endfunction

  // Whether the refresh unit's request was acknowledged for a command
  function bit from_refresh(int channel, dfi_cmd_t cmd, int slot);
    return refresh_taken[slot][channel] && refresh_taken_req[slot][channel].cmd == cmd.cmd;
  endfunction

  // Name the refresh unit's class of a judged command, where it came from there
  function string source_of(int channel, dfi_cmd_t cmd, int slot);
    if (!from_refresh(channel, cmd, slot)) return "not from the refresh unit";
    return $sformatf("refresh unit class %s", refresh_taken_req[slot][channel].prio.name());
  endfunction

  // Keep the most time left beyond the lead, or the late lead, of a refresh
  // judged at it, late window payments left out
  function void note_margins(int channel, dfi_cmd_t cmd, longint unsigned decided, int slot, int rank);
    real over;
    if (!(cmd.cmd inside {CMD_REFPB, CMD_REFAB}) || window_late(channel, cmd.cmd, decided) ||
        ctrlupd_late(channel, cmd.cmd, tb.now_ns - 3.125 * real'((1 << point) * DECISION_TO_DFI))) begin
      return;
    end
    if (refresh_late_lead[slot][channel]) begin
      over = left_ns[slot][channel][rank] - late_lead_ns(slot, channel, rank);
      if (over > most_late_over_ns) begin
        most_late_over_ns = over;
        most_late_over_cycle = decided;
      end
    end else begin
      over = left_ns[slot][channel][rank] - lead_ns(slot, channel, rank);
      if (over > most_over_ns) begin
        most_over_ns = over;
        most_over_cycle = decided;
      end
    end
  endfunction

  function void judge(int channel, dfi_cmd_t cmd, longint unsigned decided, int slot);
    bit counted;
    bsl_audio_guard_flag flag;
    counted = 0;
    foreach (waiting[i]) begin
      piece_t p;
      p = waiting[i];
      if (p.channel != channel || !p.strobed || p.arrival >= decided || !cmd.cs[p.rank]) continue;
      if (cmd.cmd == CMD_REFPB && int'(cmd.bank) != p.bank) continue;
      if (!counted) judged++;
      counted = 1;
      note_margins(channel, cmd, decided, slot, p.rank);
      if (left_ns[slot][channel][p.rank] > lead_ns(slot, channel, p.rank)) begin
        if (flag != null) begin
          flag.burst.push_back(p.burst);
          flag.block.push_back(p.block);
          continue;
        end
        if (window_late(channel, cmd.cmd, decided) ||
            ctrlupd_late(channel, cmd.cmd, tb.now_ns - 3.125 * real'((1 << point) * DECISION_TO_DFI))) begin
          late_passed++;
          if (verbose) $display("guard: cycle %0d: %s decided in cycle %0d passes audio as a late window payment",
                                tb.cycle, cmd.cmd.name(), decided);
          return;
        end
        if (queue_held[slot]) begin
          queue_held_skipped++;
          if (verbose) $display("guard: cycle %0d: %s decided in cycle %0d passes audio held at the port while the switch holds the queues",
                                tb.cycle, cmd.cmd.name(), decided);
          return;
        end
        if (cmd.cmd == CMD_MRR && from_refresh(channel, cmd, slot) && refresh_item_late[slot][channel]) begin
          late_polls++;
          if (verbose) $display("guard: cycle %0d: MRR decided in cycle %0d passes audio as a late poll",
                                tb.cycle, decided);
          return;
        end
        if (cmd.cmd == CMD_MRR && from_refresh(channel, cmd, slot) &&
            refresh_taken_req[slot][channel].prio == MPRI_LIMIT && in_refresh_miss(slot, channel, p.rank)) begin
          miss_polls++;
          if (verbose) $display("guard: cycle %0d: MRR decided in cycle %0d passes audio as the poll of a rank in refresh miss",
                                tb.cycle, decided);
          return;
        end
        if ((cmd.cmd inside {CMD_ZQSTART, CMD_ZQLATCH}) && from_refresh(channel, cmd, slot) &&
            refresh_item_late[slot][channel]) begin
          late_zq++;
          if (verbose) $display("guard: cycle %0d: %s decided in cycle %0d passes audio as a late ZQ step",
                                tb.cycle, cmd.cmd.name(), decided);
          return;
        end
        if ((cmd.cmd inside {CMD_REFPB, CMD_REFAB}) && from_refresh(channel, cmd, slot) &&
            refresh_switch_held[slot][channel]) begin
          switch_held_passed++;
          if (verbose) $display("guard: cycle %0d: %s decided in cycle %0d passes audio at the limit class held for a switch",
                                tb.cycle, cmd.cmd.name(), decided);
          return;
        end
        if ((cmd.cmd inside {CMD_REFPB, CMD_REFAB}) && from_refresh(channel, cmd, slot) &&
            refresh_late_lead[slot][channel] &&
            left_ns[slot][channel][p.rank] <= late_lead_ns(slot, channel, p.rank)) begin
          late_window_passed++;
          if (verbose) $display("guard: cycle %0d: %s decided in cycle %0d passes audio at the late lead",
                                tb.cycle, cmd.cmd.name(), decided);
          return;
        end
        flagged++;
        flag = new();
        flag.text = $sformatf("cycle %0d: %s to channel %0d rank %0d bank %0d decided in cycle %0d (%s), while the audio %s accepted in cycle %0d waits on bank %0d, %0.1f ns before the limit, lead time %0.1f ns",
                              tb.cycle, cmd.cmd.name(), channel, p.rank, cmd.bank, decided,
                              source_of(channel, cmd, slot), p.write ? "write" : "read", p.arrival, p.bank,
                              left_ns[slot][channel][p.rank], lead_ns(slot, channel, p.rank));
        flag.burst.push_back(p.burst);
        flag.block.push_back(p.block);
      end
    end
    if (flag != null) flags_open.push_back(flag);
  endfunction

  function void sample();
    int slot;
    int decided_slot;
    longint unsigned decided;
    if (!tb.rst_n) begin
      clear();
      return;
    end
    slot = int'(tb.cycle % 4);
    decided_slot = int'((tb.cycle + 4 - DECISION_TO_DFI) % 4);
    queue_held[slot] = int'(tb.switch_step) >= STEP_PRECHARGE && int'(tb.switch_step) < STEP_MRW;
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        left_ns[slot][c][r] = tb.dev_refresh_left_ns[c][r];
        unit_ns[slot][c][r] = tb.dev_refresh_unit_ns[c][r];
        follow_rates(c, r);
      end
      refresh_taken[slot][c] = tb.refresh_ack[c];
      refresh_taken_req[slot][c] = tb.refresh_req[c];
    end
    sample_port();
    sample_windows();
    sample_report();

    // Count the late items from the end of initialization
    if (enabled && !counting) begin
      counting = 1;
      counting_from = (tb.cycle > INIT_POLL_CYCLES) ? tb.cycle - INIT_POLL_CYCLES : 0;
    end
    if (counting) count_ticks();
    else while (edges.size() > 0 && edges[0] + INIT_POLL_CYCLES + CROSSING_CYCLES < tb.cycle) void'(edges.pop_front());
    for (int c = 0; c < num_channels; c++) follow_request(c, slot);
    if (tb.cycle < DECISION_TO_DFI) return;
    decided = tb.cycle - DECISION_TO_DFI;
    for (int c = 0; c < num_channels; c++) begin
      for (int phase = 0; phase < NUM_PHASES; phase++) begin
        dfi_cmd_t cmd;
        cmd = tb.cmd[c][phase];
        if (cmd.cmd inside {CMD_RD, CMD_WR, CMD_MWR}) retire(c, cmd, decided);
        else if (enabled && judged_kind(cmd.cmd)) judge(c, cmd, decided, decided_slot);
        note_power(c, cmd);
      end
    end
  endfunction

  // Judge each channel's payment report against the refresh presented and
  // the queue hold of the switch
  function void sample_report();
    bit held;
    held = int'(tb.switch_step) >= STEP_PRECHARGE && int'(tb.switch_step) < STEP_MRW;
    held_cycles = held ? held_cycles + 1 : 0;
    for (int c = 0; c < num_channels; c++) begin
      maint_req_t req;
      req = tb.refresh_req[c];
      if (req.valid && req.prio >= MPRI_LIMIT && req.cmd inside {CMD_REFPB, CMD_REFAB}) begin
        limit_presented[c]++;
      end else begin
        limit_presented[c] = 0;
      end
      if (verbose && tb.pay_blocked[c] && limit_presented[c] > 0)
        $display("guard: cycle %0d: payment report of channel %0d set, %s cs %b at %s presented for %0d cycles%s",
                 tb.cycle, c, req.cmd.name(), req.cs, req.prio.name(), limit_presented[c],
                 tb.refresh_ack[c] ? ", decided" : "");
      if (!enabled || !tb.pay_blocked[c]) continue;
      if (limit_presented[c] == 1) report_limit_seen++;
      if (limit_presented[c] == REPORT_END_CYCLES + 1) begin
        report_faults++;
        if (report_faults <= shown_max) $display("guard: cycle %0d: payment report of channel %0d still set %0d cycles after a %s of rank mask %b at %s was presented",
                                                 tb.cycle, c, REPORT_END_CYCLES, req.cmd.name(), req.cs, req.prio.name());
      end
      if (held_cycles == REPORT_END_CYCLES + 1) begin
        report_faults++;
        if (report_faults <= shown_max) $display("guard: cycle %0d: payment report of channel %0d set while the switch holds the queues (step %0d)",
                                                 tb.cycle, c, tb.switch_step);
      end
    end
  endfunction

  function void report(string test_name);
    foreach (flags_open[f]) raise_flag(flags_open[f], "and its block had not issued at the end");
    flags_open.delete();
    if (unserved_passed > 0)
      $display("[%0d] %s: audio guard: %0d commands passed only audio pieces that then ended without a column command",
               tb.cycle, test_name, unserved_passed);
    $display("[%0d] %s: audio guard judged %0d maintenance commands beside waiting audio, %0d flagged, %0d late window payments, %0d late polls, %0d polls in refresh miss, %0d late ZQ steps, %0d refreshes at the late lead, %0d held at the limit class in a switch payment, %0d beside audio held at the port while a switch held the queues",
             tb.cycle, test_name, judged, flagged, late_passed, late_polls, miss_polls, late_zq,
             late_window_passed, switch_held_passed, queue_held_skipped);
    $display("[%0d] %s: audio guard: %0d payment reports met by a limit-class refresh, %0d reports past the end the rules give",
             tb.cycle, test_name, report_limit_seen, report_faults);
    if (most_over_ns > -1.0e8) begin
      $display("[%0d] %s: audio guard: most time left beyond the lead at a refresh judged at the limit lead %0.1f ns, decided in cycle %0d",
               tb.cycle, test_name, most_over_ns, most_over_cycle);
    end
    if (most_late_over_ns > -1.0e8) begin
      $display("[%0d] %s: audio guard: most time left beyond the late lead at a refresh judged at the late lead %0.1f ns, decided in cycle %0d",
               tb.cycle, test_name, most_late_over_ns, most_late_over_cycle);
    end
  endfunction
endclass
