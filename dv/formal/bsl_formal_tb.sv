// Concurrent forms of the formal properties

module bsl_formal_tb;
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_sched_pkg::*;

  localparam int CYCLES = 20000;
  localparam int RESET_CYCLES = 4;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle;

  always #5 clk = ~clk;

  // Timing counter against the load formula
  logic                    c_rst_n;
  logic [2:0]              c_time;
  logic [1:0]              c_load;
  logic [1:0][PHASE_W-1:0] c_phase;
  logic [1:0]              c_bl32;
  logic                    c_freeze;
  logic                    c_swap;
  logic signed [2:0]       c_shift;

  bsl_timing_counter_formal #(
    .BURST(1'b1)
  ) u_counter (
    .clk       (clk),
    .rst_n     (c_rst_n),
    .time_value(c_time),
    .load      (c_load),
    .phase     (c_phase),
    .bl32      (c_bl32),
    .freeze    (c_freeze),
    .swap      (c_swap),
    .shift     (c_shift)
  );

  // Drive the counter within its input rules
  task automatic drive_counter();
    int limit;
    c_rst_n = rst_n && ($urandom_range(0, 999) != 0);
    c_time = 3'($urandom_range(T_MIN, 7));
    c_phase = {PHASE_W'($urandom), PHASE_W'($urandom)};
    c_bl32 = 2'($urandom);
    c_freeze = ($urandom_range(0, 9) == 0);
    c_swap = ($urandom_range(0, 19) == 0);
    c_load = '0;
    if (!c_freeze && !c_swap && ($urandom_range(0, 2) == 0)) begin
      c_load[$urandom_range(0, 1)] = 1'b1;
    end

    // Rescale upward only as far as the count fits
    limit = 0;
    while ((limit < 3) && ((int'(u_counter.expected_r) << (limit + 1)) < (1 << u_counter.COUNT_W))) begin
      limit++;
    end
    c_shift = 3'($urandom_range(0, 3 + limit) - 3);
  endtask

  // Switch unit with a model of the channel
  freq_cfg_t                                      f_cfg;
  mrw_entry_t [NUM_POINTS-1:0][MRW_ENTRIES-1:0]   f_mrw_table;
  timing_t    [NUM_POINTS-1:0]                    f_timing_set;
  logic       [3:0]                               f_ref_ticks;
  logic                                           f_start;
  logic       [POINT_W-1:0]                       f_target;
  logic                                           f_clkgen_ack;
  logic                                           f_phy_init_complete;
  chan_status_t                                   f_chan_status;
  logic                                           f_refresh_ready;
  logic                                           f_all_sr;
  logic                                           f_ack;
  logic       [2:0]                               f_pay_wait;
  logic                                           f_pay_blocked;
  init_cfg_t                                      f_init_cfg;
  mrw_entry_t [INIT_MRW_ENTRIES-1:0]              f_init_mrw_table;
  logic                                           f_init_start;
  logic                                           f_cke_done;
  logic                                           f_phy_train_done;
  logic                                           f_phyupd_req;
  logic                                           f_ctrlupd_ack;
  logic                                           f_phymstr_req;
  logic                                           f_window_ready;
  logic                                           f_queue_decide;
  logic                                           f_maint_decide;
  logic                                           f_init_ack;
  logic                                           f_ack_prev;
  logic                                           f_init_ack_prev;

  bsl_freq_stretch_formal u_freq (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (f_cfg),
    .mrw_table        (f_mrw_table),
    .timing_set       (f_timing_set),
    .ref_ticks        (f_ref_ticks),
    .start            (f_start),
    .target           (f_target),
    .clkgen_ack       (f_clkgen_ack),
    .phy_init_complete(f_phy_init_complete),
    .chan_status      (f_chan_status),
    .refresh_ready    (f_refresh_ready),
    .all_sr           (f_all_sr),
    .ack              (f_ack),
    .pay_wait         (f_pay_wait),
    .pay_blocked      (f_pay_blocked),
    .init_cfg         (f_init_cfg),
    .init_mrw_table   (f_init_mrw_table),
    .init_start       (f_init_start),
    .cke_done         (f_cke_done),
    .phy_train_done   (f_phy_train_done),
    .phy_train_fail   (1'b0),
    .phyupd_req       (f_phyupd_req),
    .ctrlupd_ack      (f_ctrlupd_ack),
    .phymstr_req      (f_phymstr_req),
    .phy_error        (1'b0),
    .window_ready     (f_window_ready),
    .queue_decide     (f_queue_decide),
    .maint_decide     (f_maint_decide),
    .init_ack         (f_init_ack)
  );

  // Answer the switch and initialization as the neighbours do, at random times
  task automatic drive_freq();
    logic phy_start;
    logic held;
    f_ack_prev = f_ack;
    f_init_ack_prev = f_init_ack;
    f_ref_ticks = 4'($urandom_range(0, 1));
    f_start = u_freq.init_ready && ($urandom_range(0, 199) == 0);
    f_target = POINT_W'($urandom);
    f_init_start = ($urandom_range(0, 49) == 0);

    // Four-phase clock handshake, and the PHY start of both units
    if (u_freq.clkgen_req && ($urandom_range(0, 3) == 0)) begin
      f_clkgen_ack = 1'b1;
    end else if (!u_freq.clkgen_req && ($urandom_range(0, 3) == 0)) begin
      f_clkgen_ack = 1'b0;
    end
    phy_start = u_freq.phy_init_start || u_freq.init_phy_start;
    if (phy_start && ($urandom_range(0, 3) == 0)) begin
      f_phy_init_complete = !f_phy_init_complete;
    end else if (!phy_start) begin
      f_phy_init_complete = 1'b1;
    end

    // Power-up handshakes and training
    f_cke_done = u_freq.cke_req && ($urandom_range(0, 3) == 0);
    if (u_freq.phy_train_req && ($urandom_range(0, 3) == 0)) begin
      f_phy_train_done = 1'b1;
    end else if (!u_freq.phy_train_req) begin
      f_phy_train_done = 1'b0;
    end

    // PHY windows: requests held until answered, then dropped
    if (u_freq.phyupd_ack) begin
      f_phyupd_req = ($urandom_range(0, 9) != 0);
    end else if (!f_phyupd_req) begin
      f_phyupd_req = ($urandom_range(0, 999) == 0);
    end
    if (u_freq.phymstr_ack) begin
      f_phymstr_req = ($urandom_range(0, 9) != 0);
    end else if (!f_phymstr_req) begin
      f_phymstr_req = ($urandom_range(0, 599) == 0);
    end
    f_ctrlupd_ack = u_freq.ctrlupd_req && ($urandom_range(0, 3) != 0);
    f_window_ready = ($urandom_range(0, 2) != 0);

    // Channel status and replies. Data in flight drains and banks stay
    // closed while a hold stops the queue, as in the channel.
    held = u_freq.hold_queue || u_freq.init_hold_queue;
    f_chan_status.queue_empty = ($urandom_range(0, 3) != 0);
    f_chan_status.audio_queued = ($urandom_range(0, 3) == 0);
    if (!held || ($urandom_range(0, 3) == 0)) begin
      f_chan_status.inflight_empty = ($urandom_range(0, 3) != 0) || (held && f_chan_status.inflight_empty);
      f_chan_status.wdb_empty = ($urandom_range(0, 3) != 0) || (held && f_chan_status.wdb_empty);
    end
    if (!held) begin
      f_chan_status.banks_closed = {1'b1, ($urandom_range(0, 2) != 0)};
    end else if (f_ack_prev || f_init_ack_prev) begin
      f_chan_status.banks_closed = '1;
    end
    f_refresh_ready = ($urandom_range(0, 2) != 0);
    if (u_freq.sr_enter && ($urandom_range(0, 3) == 0)) begin
      f_all_sr = 1'b1;
    end else if (u_freq.sr_exit && ($urandom_range(0, 3) == 0)) begin
      f_all_sr = 1'b0;
    end
    f_ack = u_freq.request.valid && ($urandom_range(0, 2) == 0);

    // Write a short escalation wait between switches, so that payments escalate
    if (!u_freq.status.busy) f_pay_wait = 3'($urandom_range(0, 6));
    f_pay_blocked = ($urandom_range(0, 3) == 0);

    // Decide commands only where the channel could
    f_queue_decide = !u_freq.hold_queue && u_freq.boot_done && ($urandom_range(0, 1) == 0);
    f_maint_decide = u_freq.boot_done && ($urandom_range(0, 3) == 0)
        && (!u_freq.pause_r || u_freq.sr_exit || u_freq.request.valid
        || (!u_freq.sr_enter && (u_freq.paused_r <= u_freq.EXIT_LIMIT)));
    f_init_ack = u_freq.init_req.valid && ($urandom_range(0, 2) == 0)
        && (!u_freq.carried_r || !u_freq.pause_r || u_freq.sr_exit
        || (!u_freq.sr_enter && (u_freq.paused_r <= u_freq.EXIT_LIMIT)));
  endtask

  // Scheduler bank state against the issued commands
  ctrl_cfg_t                          s_cfg;
  logic [T_WRDATA_W-1:0]              s_wrdata;
  logic                               s_admit_valid;
  logic                               s_admit_write;
  logic                               s_admit_len64;
  logic                               s_admit_audio;
  logic                               s_admit_urgent;
  logic [PORT_W-1:0]                  s_admit_port;
  logic [1:0]                         s_admit_half_full;
  logic                               s_admit_half;
  logic                               s_admit_col;
  logic                               s_admit_bank;
  logic                               s_admit_row;
  logic                               s_admit_wslot;
  rank_legal_t [MAX_RANKS-1:0]        s_legal;
  logic [WDB_SLOTS-1:0]               s_wslot_ready;
  logic                               s_inflight_full;
  logic                               s_fwd_ready;
  logic                               s_hold_queue;
  logic [MAX_RANKS-1:0]               s_rank_awake;
  maint_req_t [NUM_MAINT-1:0]         s_maint_req;

  bsl_sched_bank_formal u_sched (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (s_cfg),
    .wrdata         (s_wrdata),
    .admit_valid    (s_admit_valid),
    .admit_write    (s_admit_write),
    .admit_len64    (s_admit_len64),
    .admit_audio    (s_admit_audio),
    .admit_urgent   (s_admit_urgent),
    .admit_port     (s_admit_port),
    .admit_half_full(s_admit_half_full),
    .admit_half     (s_admit_half),
    .admit_col      (s_admit_col),
    .admit_bank     (s_admit_bank),
    .admit_row      (s_admit_row),
    .admit_wslot    (s_admit_wslot),
    .legal          (s_legal),
    .wslot_ready    (s_wslot_ready),
    .inflight_full  (s_inflight_full),
    .fwd_ready      (s_fwd_ready),
    .hold_queue     (s_hold_queue),
    .rank_awake     (s_rank_awake),
    .maint_req      (s_maint_req)
  );

  // Offer random traffic, legality and maintenance
  task automatic drive_sched();
    cmd_e maint_cmds[8] = '{CMD_REFAB, CMD_REFPB, CMD_SRE, CMD_SRX, CMD_PDE, CMD_PDX, CMD_MRW,
                            CMD_PREA};
    s_admit_valid = !(&u_sched.q_valid) && ($urandom_range(0, 1) == 0);
    {s_admit_write, s_admit_len64, s_admit_audio, s_admit_urgent} = 4'($urandom);
    s_admit_port = PORT_W'($urandom);
    s_admit_half_full = 2'($urandom);
    {s_admit_half, s_admit_col, s_admit_bank, s_admit_row, s_admit_wslot} = 5'($urandom);
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int w = 0; w < $bits(rank_legal_t); w += 32) begin
        s_legal[r][w+:32] = $urandom | $urandom;
      end
    end
    s_wrdata = T_WRDATA_W'($urandom);
    s_wslot_ready = WDB_SLOTS'($urandom | $urandom);
    s_inflight_full = ($urandom_range(0, 9) == 0);
    s_fwd_ready = ($urandom_range(0, 3) != 0);
    s_hold_queue = ($urandom_range(0, 19) == 0);
    s_rank_awake = '1;
    // Wake a sleeping rank, and let a request that waits too long go, as
    // the formal wrapper's requests may
    for (int m = 0; m < NUM_MAINT; m++) begin
      if (!s_maint_req[m].valid || u_sched.maint_ack[m] || ($urandom_range(0, 31) == 0)) begin
        s_maint_req[m] = '0;
        if ($urandom_range(0, 15) == 0) begin
          s_maint_req[m].valid = 1'b1;
          if (u_sched.u_harness.u_sched.u_bank.asleep_r[0]) begin
            s_maint_req[m].cmd = ($urandom_range(0, 1) == 0) ? CMD_SRX : CMD_PDX;
          end else begin
            s_maint_req[m].cmd = maint_cmds[$urandom_range(0, 7)];
          end
          s_maint_req[m].cs = 2'b01;
          s_maint_req[m].bank = BANK_W'($urandom_range(0, 1));
          s_maint_req[m].prio = maint_prio_e'($urandom);
        end
      end
    end
  endtask

  // Queue age order under random admission and retirement
  logic              o_admit_valid;
  admit_t            o_admit;
  logic              o_retire_valid;
  logic [QIDX_W-1:0] o_retire_idx;

  bsl_cmd_queue_order_formal u_order (
    .clk         (clk),
    .rst_n       (rst_n),
    .admit_valid (o_admit_valid),
    .admit       (o_admit),
    .retire_valid(o_retire_valid),
    .retire_idx  (o_retire_idx)
  );

  // Admit into a free entry and retire a valid one, at random
  task automatic drive_order();
    o_admit_valid = !(&u_order.q_valid) && ($urandom_range(0, 2) != 0);
    o_admit = '0;
    o_admit.piece.write = 1'($urandom);
    o_admit.piece.addr = PIECE_ADDR_W'($urandom);
    o_retire_valid = 1'b0;
    o_retire_idx = QIDX_W'($urandom);
    if (u_order.q_valid[o_retire_idx] && ($urandom_range(0, 2) != 0)) o_retire_valid = 1'b1;
  endtask

  // Count what the run reached
  int issued[cmd_e];
  int retired;
  int switches;
  int counter_swaps;
  int init_requests;
  int switch_windows;
  int order_retired;
  int escalated_pays;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 2; s++) begin
        if (u_sched.issue[s].valid) begin
          issued[u_sched.issue[s].cmd.cmd]++;
        end
      end
      retired += int'(u_sched.retire_valid);
      switches += int'(u_freq.timing_swap);
      counter_swaps += int'(c_swap && c_rst_n);
      init_requests += int'(f_init_ack);
      switch_windows += int'(u_freq.phymstr_ack && u_freq.busy_r);
      order_retired += int'(o_retire_valid);
      escalated_pays += int'(u_freq.escalated_r && (u_freq.status.step == bsl_freq_pkg::STEP_PAY));
    end
  end

  // Run every wrapper from reset
  initial begin
    rst_n = 1'b0;
    s_cfg = CTRL_CFG_DEFAULT;
    s_maint_req = '0;
    f_cfg = '0;
    f_cfg.timeout = '0;
    for (int p = 0; p < NUM_POINTS; p++) begin
      f_cfg.point[p].self_refresh = 1'($urandom);
      f_cfg.point[p].mrw_count = 4'($urandom_range(0, 9));
      f_timing_set[p] = TIMING_DEFAULT;
      for (int e = 0; e < MRW_ENTRIES; e++) begin
        f_mrw_table[p][e] = mrw_entry_t'($urandom);
        f_mrw_table[p][e].wait_cycles = '0;
      end
    end
    f_clkgen_ack = 1'b0;
    f_phy_init_complete = 1'b1;
    f_all_sr = 1'b0;
    f_ack = 1'b0;
    f_pay_wait = '0;
    f_pay_blocked = 1'b0;
    f_init_ack = 1'b0;
    f_chan_status = '0;
    f_chan_status.queue_empty = 1'b1;
    f_chan_status.banks_closed = '1;
    f_phyupd_req = 1'b0;
    f_phymstr_req = 1'b0;
    f_phy_train_done = 1'b0;

    // Short power-up waits, and windows often enough to meet switches
    f_init_cfg = INIT_CFG_DEFAULT;
    f_init_cfg.reset_ticks = 16'd2;
    f_init_cfg.cke_ticks = 16'd2;
    f_init_cfg.first_cmd_ticks = 16'd2;
    f_init_cfg.mrw_count = 5'd3;
    f_init_cfg.train_enable = 8'h05;
    f_init_cfg.timeout = '0;
    f_init_cfg.ctrlupd_enable = 1'b1;
    f_init_cfg.ctrlupd_interval = 24'd400;
    f_init_cfg.master_defer = 16'd20;
    for (int e = 0; e < INIT_MRW_ENTRIES; e++) begin
      f_init_mrw_table[e] = mrw_entry_t'($urandom);
      f_init_mrw_table[e].wait_cycles = '0;
    end
    drive_counter();
    drive_freq();
    drive_sched();
    drive_order();
    $display("formal_sva: %0d cycles of the four wrappers", CYCLES);
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = (cycle >= RESET_CYCLES);
      drive_counter();
      drive_freq();
      drive_sched();
      drive_order();
      if ((cycle % 5000) == 0) begin
        $display("formal_sva: cycle %0d, switch step %0d, queue %b", cycle, u_freq.status.step,
                 u_sched.q_valid);
      end
    end
    $display("formal_sva: %0d switches, %0d counter swaps, %0d entries retired", switches,
             counter_swaps, retired);
    $display("formal_sva: %0d initialization requests decided, %0d cycles of PHY master windows in a switch",
             init_requests, switch_windows);
    $display("formal_sva: %0d entries retired from the age-order queue", order_retired);
    $display("formal_sva: %0d cycles of escalated switch payments", escalated_pays);
    foreach (issued[cmd]) begin
      $display("formal_sva: %0d %s issued", issued[cmd], cmd.name());
    end
    if ((switches == 0) || (retired == 0) || !issued.exists(CMD_ACT) || !issued.exists(CMD_PRE)
        || (init_requests == 0) || !u_freq.init_ready || (order_retired == 0)
        || (escalated_pays == 0)) begin
      $error("the run reached too little to check the properties");
    end
    $display("PASS bsl_formal_tb");
    $finish;
  end

endmodule
