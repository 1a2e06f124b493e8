// Refresh count across self-refresh testbench

module tb_refresh_carry
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int NUM_RANKS = 2
);

  timeunit 1ns;
  timeprecision 1ps;

  // The reference clock runs at exactly 24.576 MHz and the controller
  // clock at 320 MHz / 2 ** point, in whole picoseconds
  localparam real REF_PERIOD_NS = 1000.0 / 24.576;
  localparam real REF_OFFSET_NS = 7.3;
  localparam int FAST_PERIOD_PS = 3125;
  localparam int CROSSING_DEPTH = 4;
  // A unit of 1,000 ticks keeps the debt far from saturation over the run
  localparam int REFI_UNIT = 16000;
  localparam int STRETCH_PS = 250000;

  logic                           clk;
  logic                           rst_n;
  refresh_cfg_t                   cfg;
  logic        [3:0]              ref_ticks;
  logic                           enable;
  logic        [POINT_W-1:0]      point;
  logic        [MAX_RANKS-1:0]    rank_sr;
  logic        [MAX_RANKS-1:0]    srx;
  maint_req_t                     req;
  refresh_status_t                status;

  bsl_refresh #(
    .NUM_RANKS(NUM_RANKS)
  ) u_dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_cfg             (cfg),
    .i_temp_table      ('0),
    .i_ref_ticks       (ref_ticks),
    .i_enable          (enable),
    .i_timing          (TIMING_DEFAULT),
    .i_point           (point),
    .i_pay_switch      (1'b0),
    .i_pay_self_refresh(1'b0),
    .i_pay_window      (1'b0),
    .i_window_late     (1'b0),
    .o_switch_ready    (),
    .o_switch_sr       (),
    .o_window_ready    (),
    .i_bank_queued     ('0),
    .i_bank_ready      ('1),
    .i_audio_pending   (1'b0),
    .i_audio_wake      (1'b0),
    .i_audio_banks     ('0),
    .i_rank_sr         (rank_sr),
    .i_srx             (srx),
    .i_sr_want         ('0),
    .o_round_done      (),
    .o_wake            (),
    .o_req             (req),
    .i_ack             (1'b0),
    .o_limit_banks     (),
    .i_mrr             ('0),
    .o_status          (status),
    .o_err_range       (),
    .o_err_miss        (),
    .o_err_refresh_miss()
  );

  // Clock knobs: the period of the point in force, and one stretched cycle
  int          period_ps = FAST_PERIOD_PS;
  int          stretch_ps = 0;

  // Crossing of the reference edges, four cycles deep
  real         cycle_start_ns;
  int          crossing [$];

  // Independent device accounting of normal-mode time, in ns
  bit          started;
  real         normal_ns [NUM_RANKS];
  real         resumed_ns [NUM_RANKS];
  bit          accruing [NUM_RANKS];
  logic [MAX_RANKS-1:0] prior_sr;

  // Run knobs and results
  string       name;
  bit          drift_up;
  int          rounds;
  int          srs [NUM_RANKS];
  int          slowest_ps;
  real         least_err [NUM_RANKS];
  real         most_err [NUM_RANKS];
  int          failures;
  longint      cycle;

  // Take a new period or a stretch set in the low phase from the next cycle
  initial begin
    clk = 1'b0;
    forever begin
      int low;
      int high;
      low = period_ps - period_ps / 2;
      #(low * 1ps) clk = 1'b1;
      high = period_ps / 2 + stretch_ps;
      stretch_ps = 0;
      #(high * 1ps) clk = 1'b0;
    end
  end

  // Count the reference edges before a time
  function automatic longint edges_before(real at_ns);
    if (at_ns <= REF_OFFSET_NS) return 0;
    return longint'($ceil((at_ns - REF_OFFSET_NS) / REF_PERIOD_NS));
  endfunction

  function automatic real next_edge_ns(real at_ns);
    return REF_OFFSET_NS + real'(edges_before(at_ns)) * REF_PERIOD_NS;
  endfunction

  // Device time of a rank, in ticks
  function automatic real device_ticks(int r, real at_ns);
    real sum;
    sum = normal_ns[r];
    if (accruing[r]) sum += at_ns - resumed_ns[r];
    return sum / REF_PERIOD_NS;
  endfunction

  // Time that the unit has counted for a rank, in ticks at 1x
  function automatic real unit_ticks(int r);
    real sixteenths;
    if (r == 0) begin
      sixteenths = real'(u_dut.g_rank[0].g_used.u_rank.debt_r) * REFI_UNIT
          + real'(u_dut.g_rank[0].g_used.u_rank.acc_r);
    end else begin
      sixteenths = real'(u_dut.g_rank[1].g_used.u_rank.debt_r) * REFI_UNIT
          + real'(u_dut.g_rank[1].g_used.u_rank.acc_r);
    end
    return sixteenths / 16.0;
  endfunction

  // Allowed difference. The unit runs at most a tick ahead, and behind by
  // at most the tick in progress, its crossing and the register read here,
  // and one cycle of carry. Each self-refresh adds a sampling error of less
  // than a cycle with zero mean, allowed at five standard deviations.
  function automatic real sampling_ticks(int r);
    return 2.0 * $sqrt(real'(srs[r]) + 1.0) * real'(slowest_ps) / 1000.0 / REF_PERIOD_NS;
  endfunction

  function automatic real cycle_ticks();
    return real'(slowest_ps) / 1000.0 / REF_PERIOD_NS;
  endfunction

  always @(posedge clk) begin
    real now;
    int  edges;
    now = $realtime;
    cycle++;

    // Cross the edges of the cycle that ends here
    edges = int'(edges_before(now) - edges_before(cycle_start_ns));
    cycle_start_ns = now;
    crossing.push_back(edges);
    ref_ticks <= 4'(crossing.pop_front());

    // Start and pause the device accounting at the DFI cycle of the SRE and
    // SRX, one cycle after the rank state changes
    if (rst_n && enable && !started) begin
      started = 1'b1;
      for (int r = 0; r < NUM_RANKS; r++) begin
        accruing[r] = !rank_sr[r];
        resumed_ns[r] = now;
      end
    end else if (started) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (rank_sr[r] && !prior_sr[r] && accruing[r]) begin
          normal_ns[r] += now - resumed_ns[r];
          accruing[r] = 1'b0;
        end else if (!rank_sr[r] && prior_sr[r]) begin
          resumed_ns[r] = now;
          accruing[r] = 1'b1;
        end
      end
    end
    prior_sr = rank_sr;

    // Compare the count with the device time
    if (started && cycle > 10) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        real err;
        real behind;
        real ahead;
        err = device_ticks(r, now) - unit_ticks(r);
        if (err < least_err[r]) least_err[r] = err;
        if (err > most_err[r]) most_err[r] = err;
        ahead = 1.0 + sampling_ticks(r);
        behind = 1.0 + real'(CROSSING_DEPTH + 3) * cycle_ticks() + sampling_ticks(r);
        if (err < -ahead || err > behind) begin
          failures++;
          if (failures <= 10) begin
            $error("cycle %0d: rank %0d after %0d self-refreshes, device %.3f ticks, unit %.3f, difference %.3f outside -%.3f to %.3f",
                   cycle, r, srs[r], device_ticks(r, now), unit_ticks(r), err, ahead, behind);
          end
        end
      end
    end
  end

  // Wait for the cycle that holds a reference edge (0) or the cycle before
  // it (1). The edge is the first after a random time, so that its phase in
  // the controller cycle is as likely to be any.
  task automatic wait_edge_in(int which);
    real period_ns;
    real edge_ns;
    period_ns = real'(period_ps) / 1000.0;
    edge_ns = next_edge_ns($realtime + 2.0 * period_ns
        + REF_PERIOD_NS * real'($urandom_range(999999, 0)) / 1.0e6);
    forever begin
      @(posedge clk);
      if (edge_ns < $realtime + real'(which + 1) * period_ns) break;
    end
  endtask

  // Place an SRE whose DFI cycle starts just before an edge (up) or just
  // after one (down). The device pauses at the start of the cycle after the
  // rank state rises.
  task automatic enter(int r);
    wait_edge_in(drift_up ? 1 : 0);
    rank_sr[r] <= 1'b1;
  endtask

  // Place an SRX whose DFI cycle starts just after an edge (up) or just
  // before one (down)
  task automatic leave(int r);
    wait_edge_in(drift_up ? 0 : 1);
    rank_sr[r] <= 1'b0;
    srx[r] <= 1'b1;
    @(posedge clk);
    srx[r] <= 1'b0;
    srs[r]++;
  endtask

  function automatic int tick_cycles(int ticks);
    return int'(real'(ticks) * REF_PERIOD_NS * 1000.0 / real'(period_ps)) + 1;
  endfunction

  // Self-refresh of one rank at the point in force, of random lengths
  task automatic rank_rounds(int r, int count);
    for (int i = 0; i < count; i++) begin
      repeat ($urandom_range(tick_cycles(30), 2)) @(posedge clk);
      enter(r);
      if ($urandom_range(7, 0) == 0) repeat ($urandom_range(8, 2)) @(posedge clk);
      else repeat ($urandom_range(tick_cycles(40), 2)) @(posedge clk);
      leave(r);
    end
  endtask

  // Switch through self-refresh: both ranks enter, the clock stops for a
  // stretched cycle and comes back at another point, and both leave
  task automatic switch_round();
    int target;
    for (int r = 0; r < NUM_RANKS; r++) begin
      repeat ($urandom_range(tick_cycles(20), 2)) @(posedge clk);
      enter(r);
    end
    repeat ($urandom_range(20, 4)) @(posedge clk);
    target = (int'(point) + $urandom_range(NUM_POINTS - 1, 1)) % NUM_POINTS;
    @(negedge clk);
    stretch_ps = $urandom_range(STRETCH_PS, 0);
    period_ps = FAST_PERIOD_PS << target;
    point = POINT_W'(target);
    @(posedge clk);
    if (period_ps > slowest_ps) slowest_ps = period_ps;
    repeat ($urandom_range(tick_cycles(30), 8)) @(posedge clk);
    for (int r = 0; r < NUM_RANKS; r++) begin
      leave(r);
      repeat ($urandom_range(tick_cycles(4), 1)) @(posedge clk);
    end
  endtask

  initial begin
    int start_point;
    failures = 0;
    cycle = 0;
    started = 1'b0;
    cycle_start_ns = 0.0;
    for (int i = 0; i < CROSSING_DEPTH - 1; i++) crossing.push_back(0);
    for (int r = 0; r < NUM_RANKS; r++) begin
      normal_ns[r] = 0.0;
      accruing[r] = 1'b0;
      srs[r] = 0;
      least_err[r] = 0.0;
      most_err[r] = 0.0;
    end
    prior_sr = '0;
    if (!$value$plusargs("test=%s", name)) name = "refresh_carry";
    start_point = 0;
    void'($value$plusargs("point=%d", start_point));
    rounds = 120;
    void'($value$plusargs("rounds=%d", rounds));
    drift_up = !$test$plusargs("drift_down");
    point = POINT_W'(start_point);
    period_ps = FAST_PERIOD_PS << start_point;
    slowest_ps = period_ps;
    cfg = REFRESH_CFG_DEFAULT;
    cfg.refi_unit = 16'(REFI_UNIT);
    cfg.temp_enable = 1'b0;
    cfg.zq_enable = 1'b0;
    rst_n = 1'b0;
    enable = 1'b0;
    rank_sr = '0;
    srx = '0;
    $display("%s: %0d rounds from %0d MHz, SRE and SRX placed so that whole-tick counting drifts %s",
             name, rounds, 320 >> start_point, drift_up ? "behind" : "ahead");

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat ($urandom_range(20, 3)) @(posedge clk);
    enable <= 1'b1;
    repeat (tick_cycles(4)) @(posedge clk);

    if ($test$plusargs("switch")) begin
      for (int i = 0; i < rounds; i++) begin
        switch_round();
        if (NUM_RANKS > 1) begin
          fork
            rank_rounds(0, 1);
            rank_rounds(1, 1);
          join
        end else begin
          rank_rounds(0, 1);
        end
        if (i % 20 == 19) $display("%0d switches, now at %0d MHz", i + 1, 320 >> point);
      end
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        fork
          automatic int rank = r;
          rank_rounds(rank, rounds);
        join_none
      end
      wait fork;
    end
    repeat (tick_cycles(4)) @(posedge clk);

    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("rank %0d: %0d self-refreshes, device %.2f ticks, unit %.2f, difference from %.3f to %.3f ticks, last %.3f, allowed -%.3f to %.3f",
               r, srs[r], device_ticks(r, $realtime), unit_ticks(r), least_err[r], most_err[r],
               device_ticks(r, $realtime) - unit_ticks(r), 1.0 + sampling_ticks(r),
               1.0 + real'(CROSSING_DEPTH + 3) * cycle_ticks() + sampling_ticks(r));
    end
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("PASS %s", name);
    $finish;
  end

endmodule
