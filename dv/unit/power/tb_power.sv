// Power unit testbench

`timescale 1ns / 1ps

module tb_power
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int NUM_RANKS = 2
);

  localparam realtime CLK_PERIOD = 3.125;
  localparam logic [MAX_RANKS-1:0] ALL_RANKS = MAX_RANKS'((1 << NUM_RANKS) - 1);

  // Reference ticks at 24.576 MHz against a 320 MHz clock
  localparam int REF_STEP = 24576;
  localparam int CLK_STEP = 320000;

  typedef enum int {
    MODEL_OFF,
    MODEL_AWAKE,
    MODEL_PD,
    MODEL_SR
  } model_state_e;

  string name;
  string test;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  power_cfg_t                             cfg;
  logic        [3:0]                      ref_ticks;
  logic                                   enable;
  logic                                   cke_req;
  logic                                   cke_done;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] bank_queued;
  logic        [MAX_RANKS-1:0]            busy;
  logic                                   audio_wake;
  logic        [MAX_RANKS-1:0]            wake;
  logic        [MAX_RANKS-1:0]            refresh_wake;
  logic        [MAX_RANKS-1:0]            round_wake;
  logic                                   sr_enter;
  logic                                   sr_exit;
  logic                                   all_sr;
  logic        [MAX_RANKS-1:0]            round_done;
  logic        [MAX_RANKS-1:0]            sr_want;
  logic        [MAX_RANKS-1:0]            rank_sr;
  logic        [MAX_RANKS-1:0]            srx;
  logic        [MAX_RANKS-1:0]            rank_awake;
  maint_req_t                             req;
  logic                                   ack;
  power_status_t                          status;

  bsl_power #(
    .NUM_RANKS(NUM_RANKS)
  ) u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_cfg        (cfg),
    .i_ref_ticks  (ref_ticks),
    .i_enable     (enable),
    .i_cke_req    (cke_req),
    .o_cke_done   (cke_done),
    .i_bank_queued(bank_queued),
    .i_rank_busy  (busy),
    .i_audio_wake (audio_wake),
    .i_wake       (wake | refresh_wake | round_wake),
    .i_sr_enter   (sr_enter),
    .i_sr_exit    (sr_exit),
    .o_all_sr     (all_sr),
    .i_round_done (round_done),
    .o_sr_want    (sr_want),
    .o_rank_sr    (rank_sr),
    .o_srx        (srx),
    .o_rank_awake (rank_awake),
    .o_req        (req),
    .i_ack        (ack),
    .o_status     (status)
  );

  always #(CLK_PERIOD / 2.0) clk = ~clk;

  // Reference ticks
  int ref_phase = 0;

  always @(posedge clk) begin
    int sum;
    sum = ref_phase + REF_STEP;
    if (sum >= CLK_STEP) begin
      ref_ticks <= 4'd1;
      ref_phase <= sum - CLK_STEP;
    end else begin
      ref_ticks <= 4'd0;
      ref_phase <= sum;
    end
  end

  // Device timing of the stand-in scheduler, in tCK
  int t_xp = 12;
  int t_cke = 12;
  int t_sr = 60;
  int t_xsr = 96;

  longint       cycle = 0;
  model_state_e model [MAX_RANKS];
  longint       any_at [MAX_RANKS];
  longint       pdx_at [MAX_RANKS];
  longint       srx_at [MAX_RANKS];
  int           errors = 0;
  int           stall_pct = 0;
  logic         stall = 1'b0;
  longint       last_ack_cycle = -1;
  bit           switch_active = 1'b0;
  longint       switches = 0;
  longint       sleepy [MAX_RANKS];
  longint       cfg_cycle = 0;
  bit           cke_seen = 1'b0;

  task automatic fail(string message);
    errors++;
    $error("%0t: %s: %s", $realtime, test, message);
  endtask

  function automatic longint cycles_of(int tck);
    return longint'((tck + 3) / 4);
  endfunction

  // Check legality for the coming rising edge, which ends cycle + 1
  function automatic logic legal_now(maint_req_t r);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < MAX_RANKS; k++) begin
      if (r.cs[k]) begin
        if (cycle + 1 < any_at[k]) ok = 1'b0;
        if ((r.cmd == CMD_PDX) && (cycle + 1 < pdx_at[k])) ok = 1'b0;
        if ((r.cmd == CMD_SRX) && (cycle + 1 < srx_at[k])) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Acknowledge in the first legal cycle, unless a stall stands in for a
  // higher-priority command. The decision is made on the falling edge, so
  // that the unit samples a settled acknowledge.
  always @(negedge clk) begin
    stall = ($urandom_range(99) < stall_pct);
    ack <= rst_n && req.valid && legal_now(req) && !stall;
  end

  // Stand-in refresh: a round ends some cycles after it is asked for, while
  // the rank is awake, and the rank is woken for it meanwhile
  int           round_cycles = 24;
  int           round_left [MAX_RANKS];
  bit           auto_round = 1'b1;
  bit           drop_armed = 1'b0;
  bit           wake_at_once = 1'b0;

  // Wake for the round in the same cycle, as the refresh unit does for a
  // rank that is short of its exit lead
  assign round_wake = wake_at_once ? (sr_want & ~round_done) : '0;

  always @(posedge clk) begin
    for (int k = 0; k < MAX_RANKS; k++) begin
      if (!rst_n) begin
        round_done[k] <= 1'b1;
        round_left[k] = round_cycles;
        refresh_wake[k] <= 1'b0;
      end else if (srx[k]) begin
        round_done[k] <= 1'b0;
        round_left[k] = round_cycles;
        refresh_wake[k] <= 1'b0;
      end else if (round_done[k] && drop_armed && (k == 0) && (ref_ticks != '0)) begin
        round_done[k] <= 1'b0;
        round_left[k] = round_cycles;
        drop_armed = 1'b0;
      end else if (round_done[k]) begin
        round_left[k] = round_cycles;
      end else if (sr_want[k] && auto_round) begin
        refresh_wake[k] <= 1'b1;
        if (rank_awake[k]) begin
          round_left[k]--;
          if (round_left[k] == 0) begin
            round_done[k] <= 1'b1;
            refresh_wake[k] <= 1'b0;
          end
        end
      end
    end
  end

  // Quiet time per rank as the specification defines it
  longint quiet_cycles [MAX_RANKS];
  longint calm_ticks [MAX_RANKS];
  longint entries [MAX_RANKS];
  longint exits [MAX_RANKS];
  longint srx_count = 0;
  longint last_srx_cycle = 0;
  longint last_sre_ack = 0;
  maint_req_t last_ack;


  function automatic logic rank_traffic(int k);
    return (|bank_queued[k]) || busy[k] || audio_wake;
  endfunction

  // Checkers
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      for (int k = 0; k < MAX_RANKS; k++) begin
        logic want_awake;
        want_awake = (k < NUM_RANKS) && (model[k] == MODEL_AWAKE);
        if (rank_awake[k] !== want_awake) begin
          fail($sformatf("rank %0d awake %b, expected %b", k, rank_awake[k], want_awake));
        end
        if (rank_sr[k] !== ((k < NUM_RANKS) && (model[k] == MODEL_SR))) begin
          fail($sformatf("rank %0d self-refresh flag %b", k, rank_sr[k]));
        end
        if (srx[k] !== (ack && (req.cmd == CMD_SRX) && req.cs[k])) begin
          fail($sformatf("rank %0d exit pulse %b does not match the acknowledge", k, srx[k]));
        end
      end
      if (all_sr && ((rank_sr & ALL_RANKS) != ALL_RANKS)) fail("all ranks reported with one awake");
      if (all_sr && req.valid && (req.cmd == CMD_SRX)) fail("all ranks reported with an exit pending");
      if (switch_active && all_sr && !sr_exit && req.valid) begin
        fail($sformatf("%s requested in the switch's self-refresh", req.cmd.name()));
      end

      if (req.valid && (req.cmd == CMD_SRE) && ((req.cs & ~round_done) != '0)) begin
        fail($sformatf("SRE requested for chip select %b with round done %b", req.cs, round_done));
      end

      if (req.valid) begin
        if (!cke_seen) fail($sformatf("%s requested before power-up", req.cmd.name()));
        if (!cke_done && !((req.cmd == CMD_PDX) && (req.cs == ALL_RANKS))) begin
          fail($sformatf("%s with chip select %b before CKE is up", req.cmd.name(), req.cs));
        end
        if ((req.cs == '0) || ((req.cs & ~ALL_RANKS) != '0)) begin
          fail($sformatf("chip select %b", req.cs));
        end
      end

      if (ack) begin
        last_ack = req;
        last_ack_cycle = cycle;
        for (int k = 0; k < MAX_RANKS; k++) begin
          if (req.cs[k]) begin
            case (req.cmd)
              CMD_PDE, CMD_SRE: begin
                if (model[k] != MODEL_AWAKE) begin
                  fail($sformatf("%s to rank %0d in %s", req.cmd.name(), k, model[k].name()));
                end
                if ((req.prio == MPRI_ENTRY) && (quiet_cycles[k] < 1)) begin
                  fail($sformatf("%s to rank %0d with work or disabled", req.cmd.name(), k));
                end
                if ((req.cmd == CMD_PDE) && (quiet_cycles[k] < longint'(cfg.pd_idle) + 1)
                    && (cycle > cfg_cycle + 2)) begin
                  fail($sformatf("PDE to rank %0d after %0d quiet cycles", k, quiet_cycles[k]));
                end
                if ((req.cmd == CMD_SRE) && (req.prio == MPRI_ENTRY) && (cycle > cfg_cycle + 2)
                    && (calm_ticks[k] < longint'(cfg.sr_idle))) begin
                  fail($sformatf("SRE to rank %0d after %0d idle ticks", k, calm_ticks[k]));
                end
                if ((req.cmd == CMD_SRE) && !round_done[k]) begin
                  fail($sformatf("SRE to rank %0d before its refresh round", k));
                end
                if ((req.cmd == CMD_PDE) && !cfg.pd_enable && (cycle > cfg_cycle + 2)) begin
                  fail("PDE with power-down off");
                end
                if ((req.cmd == CMD_SRE) && !cfg.sr_enable && (req.prio == MPRI_ENTRY)
                    && (cycle > cfg_cycle + 2)) begin
                  fail("SRE with self-refresh off");
                end
                model[k] = (req.cmd == CMD_PDE) ? MODEL_PD : MODEL_SR;
                any_at[k] = cycle + 1;
                if (req.cmd == CMD_PDE) pdx_at[k] = cycle + cycles_of(t_cke);
                if (req.cmd == CMD_SRE) srx_at[k] = cycle + cycles_of(t_sr);
                if (req.cmd == CMD_SRE) last_sre_ack = cycle;
                entries[k]++;
              end
              CMD_PDX: begin
                if (!(model[k] inside {MODEL_PD, MODEL_OFF})) begin
                  fail($sformatf("PDX to rank %0d in %s", k, model[k].name()));
                end
                if ((model[k] == MODEL_OFF) && (req.cs != ALL_RANKS)) fail("power-up PDX not to every rank");
                model[k] = MODEL_AWAKE;
                any_at[k] = cycle + cycles_of(t_xp);
                exits[k]++;
              end
              CMD_SRX: begin
                if (model[k] != MODEL_SR) fail($sformatf("SRX to rank %0d in %s", k, model[k].name()));
                model[k] = MODEL_AWAKE;
                any_at[k] = cycle + cycles_of(t_xsr);
                exits[k]++;
              end
              default: fail($sformatf("unexpected %s", req.cmd.name()));
            endcase
          end
        end
        if (req.cmd == CMD_SRX) begin
          srx_count++;
          last_srx_cycle = cycle;
        end
      end

      // A woken rank must be out within its exit time and a margin for stalls
      if (sr_enter) switch_active = 1'b1;
      if (ack && (req.cmd == CMD_SRX) && (req.prio == MPRI_HOLD)) switch_active = 1'b0;
      for (int k = 0; k < NUM_RANKS; k++) begin
        if ((model[k] inside {MODEL_PD, MODEL_SR}) && !switch_active
            && ((enable && ((|bank_queued[k]) || audio_wake)) || wake[k])) begin
          sleepy[k]++;
          if (sleepy[k] == cycles_of(t_sr) + cycles_of(t_cke) + 40) begin
            fail($sformatf("rank %0d still asleep %0d cycles after its wake", k, sleepy[k]));
          end
        end else begin
          sleepy[k] = 0;
        end
      end

      // Quiet and traffic-free time for the next cycle's checks
      for (int k = 0; k < MAX_RANKS; k++) begin
        if (rank_traffic(k) || wake[k] || refresh_wake[k] || !enable || model[k] != MODEL_AWAKE
            || sr_enter) begin
          quiet_cycles[k] = 0;
        end else begin
          quiet_cycles[k]++;
        end
        if (rank_traffic(k) || !enable || !(model[k] inside {MODEL_AWAKE, MODEL_PD}) || sr_enter) begin
          calm_ticks[k] = 0;
        end else begin
          calm_ticks[k] += ref_ticks;
        end
      end
    end
  end

  // Drive helpers, on the falling edge
  task automatic idle_inputs();
    bank_queued <= '0;
    busy <= '0;
    audio_wake <= 1'b0;
    wake <= '0;
    sr_enter <= 1'b0;
    sr_exit <= 1'b0;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Wait for a condition with a cycle limit
  task automatic wait_for_ack(cmd_e cmd, logic [MAX_RANKS-1:0] cs, int limit, string what,
                              output longint at);
    at = -1;
    for (int n = 0; n < limit; n++) begin
      @(negedge clk);
      if ((last_ack_cycle == cycle) && (last_ack.cmd == cmd) && (last_ack.cs == cs)) begin
        at = cycle;
        break;
      end
    end
    if (at < 0) begin
      fail($sformatf("no %s within %0d cycles (%s): rank 0 %s, last %s at %0d, request %s", cmd.name(),
                     limit, what, model[0].name(), last_ack.cmd.name(), last_ack_cycle,
                     req.valid ? req.cmd.name() : "none"));
    end
  endtask

  task automatic expect_no_command(int n, string what);
    for (int k = 0; k < n; k++) begin
      @(negedge clk);
      if (req.valid) fail($sformatf("%s requested during %s", req.cmd.name(), what));
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n <= 1'b0;
    cke_req <= 1'b0;
    enable <= 1'b0;
    idle_inputs();
    for (int k = 0; k < MAX_RANKS; k++) begin
      model[k] = MODEL_OFF;
      any_at[k] = 0;
      pdx_at[k] = 0;
      srx_at[k] = 0;
      quiet_cycles[k] = 0;
      calm_ticks[k] = 0;
      sleepy[k] = 0;
    end
    switch_active = 1'b0;
    cke_seen = 1'b0;
    cycle = 0;
    wait_cycles(5);
    rst_n <= 1'b1;
    @(negedge clk);
  endtask

  // Bring CKE up and check that nothing reaches a rank before
  task automatic power_up();
    longint at;
    expect_no_command(40, "power-up wait");
    if (rank_awake != '0) fail("a rank is awake before CKE");
    if (cke_done) fail("CKE done before it was asked for");
    cke_req <= 1'b1;
    cke_seen = 1'b1;
    wait_for_ack(CMD_PDX, ALL_RANKS, 8, "power-up", at);
    wait_cycles(1);
    if (!cke_done) fail("CKE done not raised after the power-up PDX");
    if ((rank_awake & ALL_RANKS) != ALL_RANKS) fail("ranks not awake after the power-up PDX");
    cke_req <= 1'b0;
    expect_no_command(20, "power-up with defaults");
    $display("tb_power: %s: power-up PDX to every rank at cycle %0d", test, at);
  endtask

  // Idle power-down with its exact entry time, then exits for each wake source
  task automatic test_power_down();
    longint start;
    longint at;
    cfg.pd_enable <= 1'b1;
    cfg.pd_idle <= 12'd20;
    enable <= 1'b1;
    bank_queued[0] <= '1;
    bank_queued[1] <= '1;
    wait_cycles(4);
    bank_queued <= '0;
    start = cycle + 1;
    wait_for_ack(CMD_PDE, MAX_RANKS'(1), 40, "idle rank 0", at);
    if (at != start + 21) fail($sformatf("PDE at %0d cycles of quiet, expected 21", at - start));
    $display("tb_power: %s: rank 0 power-down after %0d quiet cycles", test, at - start);
    if (NUM_RANKS > 1) begin
      wait_for_ack(CMD_PDE, MAX_RANKS'(2), 4, "idle rank 1", at);
    end

    // Queued work wakes only its own rank
    if (NUM_RANKS > 1) begin
      bank_queued[1][3] <= 1'b1;
      wait_for_ack(CMD_PDX, MAX_RANKS'(2), cycles_of(t_cke) + 3, "work for rank 1", at);
      if (model[0] != MODEL_PD) fail("rank 0 woken by work for rank 1");
      bank_queued <= '0;
    end

    // A due refresh wakes the rank
    wake[0] <= 1'b1;
    wait_for_ack(CMD_PDX, MAX_RANKS'(1), cycles_of(t_cke) + 3, "refresh wake", at);
    wake <= '0;
    $display("tb_power: %s: queued work and refresh wake their ranks", test);

    // Busy data holds every rank awake
    busy <= ALL_RANKS;
    expect_no_command(60, "busy data");
    busy <= '0;

    // While disabled, queued work and audio leave a rank in power-down and
    // only a maintenance wake takes it out
    wait_for_ack(CMD_PDE, MAX_RANKS'(1), 40, "idle again", at);
    enable <= 1'b0;
    bank_queued[0] <= '1;
    audio_wake <= 1'b1;
    expect_no_command(cycles_of(t_cke) + 20, "disabled unit with work");
    bank_queued <= '0;
    audio_wake <= 1'b0;
    wake[0] <= 1'b1;
    wait_for_ack(CMD_PDX, MAX_RANKS'(1), 3, "maintenance wake while disabled", at);
    wake <= '0;
    expect_no_command(60, "disabled unit");
    enable <= 1'b1;
    cfg.pd_enable <= 1'b0;
    wait_cycles(2);
    for (int k = 0; k < NUM_RANKS; k++) begin
      if (model[k] == MODEL_PD) begin
        bank_queued[k] <= '1;
        wait_for_ack(CMD_PDX, MAX_RANKS'(1) << k, cycles_of(t_cke) + 3, "final wake", at);
        bank_queued <= '0;
      end
    end
    expect_no_command(60, "power-down off");
    $display("tb_power: %s: busy holds the ranks awake, disable holds them asleep", test);
  endtask

  // Wake every rank with queued work and leave it awake
  task automatic wake_all();
    bank_queued <= '0;
    for (int k = 0; k < NUM_RANKS; k++) bank_queued[k] <= '1;
    for (int n = 0; n < 4 * (cycles_of(t_sr) + cycles_of(t_cke) + cycles_of(t_xsr)) + 40; n++) begin
      @(negedge clk);
      if ((model[0] == MODEL_AWAKE) && (model[NUM_RANKS-1] == MODEL_AWAKE)) break;
    end
    for (int k = 0; k < NUM_RANKS; k++) begin
      if (model[k] != MODEL_AWAKE) fail($sformatf("rank %0d not woken by queued work", k));
    end

    // Let tXP and tXSR pass, so that an entry is legal when it falls due
    wait_cycles(cycles_of(t_xp) + cycles_of(t_xsr) + 2);
  endtask

  // Data in flight on one rank keeps that rank awake only
  task automatic idle_beside_busy(int idle_rank);
    longint start;
    longint at;
    int     busy_rank;
    busy_rank = 1 - idle_rank;
    wake_all();
    busy <= '0;
    busy[busy_rank] <= 1'b1;
    bank_queued <= '0;
    start = cycle + 1;
    wait_for_ack(CMD_PDE, MAX_RANKS'(1) << idle_rank, int'(cfg.pd_idle) + 10,
                 "idle rank beside a busy one", at);
    if (at != start + longint'(cfg.pd_idle) + 1) begin
      fail($sformatf("PDE to rank %0d after %0d quiet cycles, expected %0d", idle_rank, at - start,
                     cfg.pd_idle + 1));
    end
    expect_no_command(int'(cfg.pd_idle) + 40, "a busy rank beside one in power-down");
    if (model[busy_rank] != MODEL_AWAKE) fail($sformatf("busy rank %0d left awake state", busy_rank));
    $display("tb_power: %s: rank %0d power-down after %0d cycles while rank %0d has data in flight",
             test, idle_rank, at - start, busy_rank);
  endtask

  task automatic test_rank_busy();
    longint at;
    if (NUM_RANKS < 2) return;
    stall_pct = 0;
    cfg.pd_enable <= 1'b1;
    cfg.pd_idle <= 12'd16;
    cfg.sr_enable <= 1'b0;
    enable <= 1'b1;
    idle_beside_busy(1);
    idle_beside_busy(0);

    // Self-refresh of the idle rank while the other one stays busy
    wake_all();
    busy <= 2'b01;
    bank_queued <= '0;
    cfg.sr_enable <= 1'b1;
    cfg.sr_idle <= 20'd30;
    wait_for_ack(CMD_SRE, 2'b10, 2000, "self-refresh beside a busy rank", at);
    if (model[0] != MODEL_AWAKE) fail("busy rank 0 left awake state");
    $display("tb_power: %s: rank 1 self-refresh at cycle %0d while rank 0 is busy", test, at);

    // Data in flight on both ranks keeps both awake
    cfg.sr_enable <= 1'b0;
    wake_all();
    busy <= 2'b11;
    bank_queued <= '0;
    expect_no_command(int'(cfg.pd_idle) + 40, "data in flight on both ranks");
    busy <= '0;
    cfg.pd_enable <= 1'b0;
    wake_all();
    bank_queued <= '0;
  endtask

  // Idle self-refresh through power-down, then the round after the exit
  task automatic test_self_refresh();
    longint start;
    longint at;
    longint first_want;
    cfg.pd_enable <= 1'b1;
    cfg.pd_idle <= 12'd8;
    cfg.sr_enable <= 1'b1;
    cfg.sr_idle <= 20'd40;
    enable <= 1'b1;
    bank_queued[0] <= '1;
    wait_cycles(2);
    bank_queued <= '0;
    start = cycle;
    wait_for_ack(CMD_PDE, MAX_RANKS'(1), 40, "power-down first", at);
    wait_for_ack(CMD_PDX, MAX_RANKS'(1), 800, "power-down exit on the way to self-refresh", at);
    wait_for_ack(CMD_SRE, MAX_RANKS'(1), cycles_of(t_xp) + 4, "self-refresh entry", at);
    $display("tb_power: %s: rank 0 self-refresh %0d cycles after its last work", test, at - start);
    for (int n = 0; (n < 800) && (model[NUM_RANKS-1] != MODEL_SR); n++) begin
      @(negedge clk);
    end
    if (model[NUM_RANKS-1] != MODEL_SR) fail("last rank not in self-refresh");

    // Audio wakes every rank, and the next entry waits for a refresh round
    audio_wake <= 1'b1;
    wait_for_ack(CMD_SRX, MAX_RANKS'(1), cycles_of(t_sr) + 4, "audio wake of rank 0", at);
    if (NUM_RANKS > 1) begin
      wait_for_ack(CMD_SRX, MAX_RANKS'(2), 4, "audio wake of rank 1", at);
    end
    audio_wake <= 1'b0;
    auto_round = 1'b0;
    first_want = -1;
    for (int n = 0; n < 1200; n++) begin
      @(negedge clk);
      if (sr_want[0] && (first_want < 0)) first_want = cycle;
      if ((last_ack_cycle == cycle) && (last_ack.cmd == CMD_SRE)) begin
        fail("SRE without a refresh round after the exit");
      end
    end
    if (first_want < 0) fail("no refresh round asked for before self-refresh");
    auto_round = 1'b1;
    wait_for_ack(CMD_SRE, MAX_RANKS'(1), round_cycles + cycles_of(t_xp) + 20, "entry after the round", at);
    $display("tb_power: %s: second entry waited for the refresh round", test);
    cfg.sr_enable <= 1'b0;
    cfg.pd_enable <= 1'b0;
    bank_queued[0] <= '1;
    if (NUM_RANKS > 1) bank_queued[1] <= '1;
    wait_cycles(cycles_of(t_sr) + cycles_of(t_cke) + 10);
    bank_queued <= '0;
    for (int k = 0; k < NUM_RANKS; k++) begin
      if (model[k] != MODEL_AWAKE) fail($sformatf("rank %0d still asleep", k));
    end
  endtask

  // An audio request in the cycle of self-refresh entry
  task automatic test_audio_at_entry();
    longint sre_at;
    longint at;
    longint earliest;
    cfg.pd_enable <= 1'b0;
    cfg.sr_enable <= 1'b1;
    cfg.sr_idle <= 20'd4;
    enable <= 1'b1;
    for (int k = 1; k < MAX_RANKS; k++) bank_queued[k] <= '1;

    // Raise the audio wake in exactly the cycle in which SRE is decided
    sre_at = -1;
    for (int n = 0; n < 2000; n++) begin
      @(negedge clk);
      #(CLK_PERIOD / 8.0);
      if (ack && (req.cmd == CMD_SRE)) begin
        audio_wake <= 1'b1;
        sre_at = cycle + 1;
        break;
      end
    end
    if (sre_at < 0) fail("no SRE to race with");
    @(negedge clk);
    audio_wake <= 1'b0;
    earliest = sre_at + cycles_of(t_sr);
    wait_for_ack(CMD_SRX, MAX_RANKS'(1), cycles_of(t_sr) + 4, "audio in the entry cycle", at);
    if (model[0] != MODEL_AWAKE) fail("rank 0 not awake after the audio wake");
    if (at != earliest) fail($sformatf("SRX %0d cycles after SRE, tSR allows %0d", at - sre_at,
                                        earliest - sre_at));
    $display("tb_power: %s: SRE at %0d, audio in the same cycle, SRX at %0d (tSR %0d tCK), rank open at %0d",
             test, sre_at, at, t_sr, at + cycles_of(t_xsr));

    // An audio request one cycle before the decision withdraws the entry
    wait_cycles(cycles_of(t_xsr) + 2);
    stall_pct = 100;
    for (int n = 0; n < 2000; n++) begin
      @(negedge clk);
      if (req.valid && (req.cmd == CMD_SRE)) break;
    end
    audio_wake <= 1'b1;
    @(negedge clk);
    stall_pct = 0;
    audio_wake <= 1'b0;
    if (req.valid && (req.cmd == CMD_SRE)) fail("SRE still requested after the audio wake");
    @(negedge clk);
    cfg.sr_enable <= 1'b0;
    bank_queued <= '1;
    wait_cycles(cycles_of(t_sr) + cycles_of(t_xsr) + 10);
    bank_queued <= '0;
    if (model[0] != MODEL_AWAKE) fail("rank 0 asleep at the end of the audio test");
  endtask

  // Self-refresh for a switch, one rank waiting for its round
  task automatic test_switch();
    longint at;
    enable <= 1'b1;
    cfg.pd_enable <= 1'b1;
    cfg.pd_idle <= 12'd4;
    wait_for_ack(CMD_PDE, MAX_RANKS'(1), 40, "power-down before the switch", at);

    // The switch takes a rank out of power-down, then into self-refresh
    auto_round = 1'b0;
    round_done[0] <= 1'b1;
    if (NUM_RANKS > 1) round_done[1] <= 1'b0;
    wait_cycles(1);
    sr_enter <= 1'b1;
    wait_for_ack(CMD_PDX, MAX_RANKS'(1), cycles_of(t_cke) + 4, "switch from power-down", at);
    if (last_ack.prio != MPRI_HOLD) fail("switch PDX not at switch priority");
    wait_for_ack(CMD_SRE, MAX_RANKS'(1), cycles_of(t_xp) + 4, "switch entry", at);
    if (NUM_RANKS > 1) begin
      wait_cycles(30);
      if (!sr_want[1]) fail("no refresh round asked for by the switch");
      if (all_sr) fail("all ranks reported with one awake");
      auto_round = 1'b1;
      wait_for_ack(CMD_SRE, MAX_RANKS'(2), round_cycles + 10, "switch entry after the round", at);
    end
    auto_round = 1'b1;
    wait_cycles(1);
    if (!all_sr) fail("all ranks in self-refresh not reported");
    sr_enter <= 1'b0;
    $display("tb_power: %s: every rank in self-refresh for the switch", test);

    // Nothing wakes a rank until the switch says so
    audio_wake <= 1'b1;
    wake <= ALL_RANKS;
    bank_queued[0] <= '1;
    enable <= 1'b0;
    expect_no_command(100, "the switch");
    audio_wake <= 1'b0;
    wake <= '0;
    bank_queued <= '0;
    sr_exit <= 1'b1;
    @(negedge clk);
    sr_exit <= 1'b0;
    wait_for_ack(CMD_SRX, ALL_RANKS, cycles_of(t_sr) + 4, "switch exit", at);
    if (last_ack.prio != MPRI_HOLD) fail("switch SRX not at switch priority");
    wait_cycles(1);
    if (all_sr || (rank_sr != '0)) fail("self-refresh still reported after the switch");
    expect_no_command(40, "resume");
    enable <= 1'b1;
    cfg.pd_enable <= 1'b0;
    wait_cycles(5);
    $display("tb_power: %s: one SRX to every rank ends the switch", test);
  endtask

  // A round that is no longer done one cycle after a reference tick, while
  // an SRE waits for its decision
  task automatic test_round_race();
    longint drop_at;
    longint at;
    cfg.pd_enable <= 1'b0;
    cfg.sr_enable <= 1'b1;
    cfg.sr_idle <= 20'd2;
    enable <= 1'b1;
    wake_all();
    stall_pct = 100;
    bank_queued <= '0;
    wake_at_once = 1'b1;

    // Hold the SRE back until a tick falls in a cycle in which it is up,
    // then drop the round at the end of that cycle and let the next
    // request be decided
    drop_at = -1;
    for (int n = 0; n < 4000; n++) begin
      @(negedge clk);
      #(CLK_PERIOD / 8.0);
      if (req.valid && (req.cmd == CMD_SRE) && req.cs[0] && (ref_ticks != '0)) begin
        drop_armed = 1'b1;
        stall_pct = 0;
        drop_at = cycle + 1;
        break;
      end
    end
    if (drop_at < 0) fail("no SRE up in a cycle with a reference tick");
    @(negedge clk);
    if (round_done[0]) fail("round not dropped after the tick");
    $display("tb_power: %s: round of rank 0 dropped at cycle %0d with an SRE up", test, drop_at);

    // The entry follows the round, and nothing takes the rank out again
    wait_for_ack(CMD_SRE, MAX_RANKS'(1), round_cycles + 40, "entry after the dropped round", at);
    if (at <= drop_at + 1) fail($sformatf("SRE at cycle %0d, in the cycle of the drop", at));
    for (int n = 0; n < 200; n++) begin
      @(negedge clk);
      if ((last_ack_cycle == cycle) && (last_ack.cmd == CMD_SRX)) begin
        fail($sformatf("SRX at cycle %0d with no wake, %0d cycles after the SRE", cycle, cycle - at));
      end
    end
    if (model[0] != MODEL_SR) fail("rank 0 not in self-refresh after the race");
    $display("tb_power: %s: SRE at cycle %0d, %0d cycles after the drop, and no SRX after it", test, at,
             at - drop_at);

    // Wake every rank and leave self-refresh off
    wake_at_once = 1'b0;
    cfg.sr_enable <= 1'b0;
    wake_all();
    bank_queued <= '0;
  endtask

  // Random wakes, traffic, settings and switches, checked by the rules alone
  task automatic test_random(int cycles_total);
    longint at;
    int phase_left;
    stall_pct = 30;
    enable <= 1'b1;
    for (int n = 0; n < cycles_total; n++) begin
      @(negedge clk);
      if ($urandom_range(999) == 0) begin
        cfg_cycle = cycle + 1;
        cfg.pd_enable <= 1'($urandom_range(1));
        cfg.pd_idle <= 12'($urandom_range(30));
        cfg.sr_enable <= 1'($urandom_range(1));
        cfg.sr_idle <= 20'($urandom_range(12));
      end
      for (int k = 0; k < NUM_RANKS; k++) begin
        if ($urandom_range(99) < 3) bank_queued[k] <= NUM_BANKS'($urandom_range(1) << $urandom_range(7));
        if ($urandom_range(99) < 2) wake[k] <= 1'($urandom_range(99) < 30);
      end
      for (int k = 0; k < NUM_RANKS; k++) busy[k] <= ($urandom_range(99) < 3);
      audio_wake <= ($urandom_range(999) < 5);
      if ($urandom_range(999) < 2) enable <= !enable;
      if (!enable && ($urandom_range(99) < 10)) enable <= 1'b1;

      // Now and then a switch, entry to exit
      if ($urandom_range(2999) == 0) begin
        enable <= 1'b1;
        sr_enter <= 1'b1;
        @(negedge clk);
        phase_left = 3000;
        while (!all_sr && phase_left > 0) begin
          @(negedge clk);
          phase_left--;
        end
        if (!all_sr) begin
          fail($sformatf("switch entry did not finish: rank 0 %s, round done %b, want %b, request %s",
                         model[0].name(), round_done, sr_want, req.valid ? req.cmd.name() : "none"));
        end
        sr_enter <= 1'b0;
        wait_cycles($urandom_range(40));
        sr_exit <= 1'b1;
        @(negedge clk);
        sr_exit <= 1'b0;
        wait_for_ack(CMD_SRX, ALL_RANKS, cycles_of(t_sr) + 40, "random switch exit", at);
        switches++;
      end
    end
    stall_pct = 0;
    idle_inputs();
    cfg <= POWER_CFG_DEFAULT;
    enable <= 1'b1;
    wait_cycles(2);
    audio_wake <= 1'b1;
    wait_cycles(2 * (cycles_of(t_sr) + cycles_of(t_cke) + cycles_of(t_xsr)) + 20);
    audio_wake <= 1'b0;
    wait_cycles(20);
    for (int k = 0; k < NUM_RANKS; k++) begin
      if (model[k] != MODEL_AWAKE) fail($sformatf("rank %0d asleep after the random phase", k));
    end
    $display("tb_power: %s: %0d random cycles, rank 0 entries %0d and exits %0d, %0d SRX, %0d switches",
             test, cycles_total, entries[0], exits[0], srx_count, switches);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("name=%s", name)) name = "power";
    if (!$value$plusargs("test=%s", test)) test = "all";
    if ($test$plusargs("min_timing")) begin
      t_xp = 4;
      t_cke = 4;
      t_sr = 4;
      t_xsr = 4;
    end
    if ($test$plusargs("max_timing")) begin
      t_xp = 124;
      t_cke = 124;
      t_sr = 124;
      t_xsr = 2044;
    end
    $display("tb_power: %s: %0d ranks, tXP %0d, tCKE %0d, tSR %0d, tXSR %0d tCK", name, NUM_RANKS,
             t_xp, t_cke, t_sr, t_xsr);
    cfg = POWER_CFG_DEFAULT;
    for (int k = 0; k < MAX_RANKS; k++) begin
      entries[k] = 0;
      exits[k] = 0;
      round_left[k] = round_cycles;
    end

    do_reset();
    power_up();

    if (test inside {"all", "power_down"}) begin
      test_power_down();
    end
    if (test inside {"all", "self_refresh"}) begin
      test_self_refresh();
    end
    if (test inside {"all", "audio"}) begin
      test_audio_at_entry();
    end
    if (test inside {"all", "switch"}) begin
      test_switch();
    end
    if (test inside {"all", "rank_busy"}) begin
      test_rank_busy();
    end
    if (test inside {"all", "round_race"}) begin
      test_round_race();
    end
    if (test inside {"all", "random"}) begin
      test_random(60000);

      // Reset under traffic, then power-up again
      cfg.pd_enable <= 1'b1;
      cfg.pd_idle <= 12'd2;
      wait_cycles(40);
      bank_queued[0] <= '1;
      do_reset();
      power_up();
      test_random(20000);
    end

    $display("tb_power: %s: %0d errors", name, errors);
    if (errors != 0) begin
      $fatal(1, "tb_power: %0d errors", errors);
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
