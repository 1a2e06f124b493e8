// Power-up, training and PHY windows

module bsl_init
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_init_pkg::*;
#(
    parameter int NUM_CHANNELS = 1,
    parameter int NUM_RANKS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and requests
    input  init_cfg_t                           i_cfg,
    input  mrw_entry_t   [INIT_MRW_ENTRIES-1:0] i_mrw_table,
    input  logic                                i_start,
    input  logic         [                 3:0] i_ref_ticks,
    output init_status_t                        o_status,
    output err_event_t                          o_err_timeout,
    output err_event_t                          o_err_train,
    output err_event_t                          o_err_phy,
    output err_event_t                          o_err_window,
    output logic                                o_ready,
    output logic         [ NUM_CHANNELS-1:0]    o_pause,
    output logic                                o_fail,

    // Boot point through the switch unit, CKE through the power units
    output logic                    o_boot_req,
    input  logic                    i_boot_done,
    output logic                    o_cke_req,
    input  logic [NUM_CHANNELS-1:0] i_cke_done,

    // PHY
    output logic [NUM_CHANNELS-1:0]                   o_dram_reset_n,
    output logic [NUM_CHANNELS-1:0]                   o_phy_init_start,
    input  logic [NUM_CHANNELS-1:0]                   i_phy_init_complete,
    output logic [NUM_CHANNELS-1:0]                   o_phy_train_req,
    output logic [NUM_CHANNELS-1:0][TRAIN_STEP_W-1:0] o_phy_train_step,
    input  logic [NUM_CHANNELS-1:0]                   i_phy_train_done,
    input  logic [NUM_CHANNELS-1:0]                   i_phy_train_fail,
    input  logic [NUM_CHANNELS-1:0]                   i_phyupd_req,
    output logic [NUM_CHANNELS-1:0]                   o_phyupd_ack,
    output logic [NUM_CHANNELS-1:0]                   o_ctrlupd_req,
    input  logic [NUM_CHANNELS-1:0]                   i_ctrlupd_ack,
    input  logic [NUM_CHANNELS-1:0]                   i_phymstr_req,
    output logic [NUM_CHANNELS-1:0]                   o_phymstr_ack,
    input  logic [NUM_CHANNELS-1:0]                   i_phy_error,

    // Channels
    input  chan_status_t [NUM_CHANNELS-1:0]                i_chan_status,
    output logic         [NUM_CHANNELS-1:0]                o_hold_queue,
    output logic         [NUM_CHANNELS-1:0]                o_pay_refresh,
    output logic         [NUM_CHANNELS-1:0]                o_window_late,
    input  logic         [NUM_CHANNELS-1:0]                i_refresh_ready,
    output logic         [NUM_CHANNELS-1:0][MAX_RANKS-1:0] o_wake,
    output maint_req_t   [NUM_CHANNELS-1:0]                o_req,
    input  logic         [NUM_CHANNELS-1:0]                i_ack,

    // Switch coordination
    input  logic [POINT_W-1:0] i_point,
    input  logic               i_switch_busy,
    input  logic               i_switch_quiet,
    output logic               o_window_busy
);

  localparam int WAIT_W = 17;
  localparam int MRW_COUNT_W = INIT_MRW_IDX_W + 1;
  localparam int TRAIN_COUNT_W = TRAIN_STEP_W + 1;
  localparam logic [MAX_RANKS-1:0] RANK_MASK = MAX_RANKS'((1 << NUM_RANKS) - 1);
  localparam logic [NUM_CHANNELS-1:0] ALL_CHANNELS = '1;

  // Sequence state
  init_step_e                                      step_r;
  init_step_e                                      step_nxt;
  logic                                            start_seen_r;
  logic                                            start_seen_nxt;
  logic                                            done_r;
  logic                                            done_nxt;
  logic                                            fail_r;
  logic                                            fail_nxt;
  logic         [       WAIT_W-1:0]                wait_r;
  logic         [       WAIT_W-1:0]                wait_nxt;
  logic         [       WAIT_W-1:0]                timeout_r;
  logic         [       WAIT_W-1:0]                timeout_nxt;

  // Handshakes
  logic                                            boot_req_r;
  logic                                            boot_req_nxt;
  logic                                            cke_req_r;
  logic                                            cke_req_nxt;
  logic         [ NUM_CHANNELS-1:0]                dram_reset_n_r;
  logic         [ NUM_CHANNELS-1:0]                dram_reset_n_nxt;
  logic         [ NUM_CHANNELS-1:0]                phy_start_r;
  logic         [ NUM_CHANNELS-1:0]                phy_start_nxt;
  logic         [ NUM_CHANNELS-1:0]                phy_low_seen_r;
  logic         [ NUM_CHANNELS-1:0]                phy_low_seen_nxt;

  // Mode-register table and ZQ calibration
  logic         [  MRW_COUNT_W-1:0]                mrw_index_r;
  logic         [  MRW_COUNT_W-1:0]                mrw_index_nxt;
  logic                                            mrw_waiting_r;
  logic                                            mrw_waiting_nxt;
  logic         [              7:0]                settle_r;
  logic         [              7:0]                settle_nxt;
  logic                                            cmd_sent_r;
  logic                                            cmd_sent_nxt;
  logic         [       RANK_W-1:0]                zq_rank_r;
  logic         [       RANK_W-1:0]                zq_rank_nxt;
  logic                                            zq_latch_r;
  logic                                            zq_latch_nxt;
  maint_req_t   [ NUM_CHANNELS-1:0]                seq_req_r;
  maint_req_t   [ NUM_CHANNELS-1:0]                seq_req_nxt;

  // Training
  logic         [TRAIN_COUNT_W-1:0]                train_index_r;
  logic         [TRAIN_COUNT_W-1:0]                train_index_nxt;
  logic                                            train_active_r;
  logic                                            train_active_nxt;
  logic         [ NUM_CHANNELS-1:0]                train_req_r;
  logic         [ NUM_CHANNELS-1:0]                train_req_nxt;
  logic         [ TRAIN_STEP_W-1:0]                train_last_r;
  logic         [ TRAIN_STEP_W-1:0]                train_last_nxt;

  // Errors
  logic                                            running_r;
  logic         [ NUM_CHANNELS-1:0]                phy_error_r;
  err_event_t                                      err_timeout_r;
  err_event_t                                      err_timeout_nxt;
  err_event_t                                      err_train_r;
  err_event_t                                      err_train_nxt;
  err_event_t                                      err_phy_r;
  err_event_t                                      err_phy_nxt;
  err_event_t                                      err_window_r;
  err_event_t                                      err_window_nxt;

  // Windows
  logic         [ NUM_CHANNELS-1:0]                win_pause;
  logic         [ NUM_CHANNELS-1:0]                win_busy;
  logic         [ NUM_CHANNELS-1:0][MAX_RANKS-1:0] win_wake;
  maint_req_t   [ NUM_CHANNELS-1:0]                win_req;
  logic         [ NUM_CHANNELS-1:0]                win_overrun;
  window_kind_e [ NUM_CHANNELS-1:0]                win_overrun_kind;

  logic                                            mrw_last;
  logic                                            seq_pending;
  logic         [  MRW_COUNT_W-1:0]                mrw_count;
  mrw_entry_t                                      mrw_entry;
  logic                                            timed_out;
  logic                                            waits_handshake;
  logic         [ NUM_CHANNELS-1:0]                phy_error_rise;
  logic         [ NUM_CHANNELS-1:0]                train_failed;
  logic         [ TRAIN_STEP_W-1:0]                train_step;

  // Table bounds
  assign mrw_count = (i_cfg.mrw_count > 5'(INIT_MRW_ENTRIES)) ?
      MRW_COUNT_W'(INIT_MRW_ENTRIES) : MRW_COUNT_W'(i_cfg.mrw_count);
  assign mrw_entry = i_mrw_table[mrw_index_r[INIT_MRW_IDX_W-1:0]];
  assign mrw_last = (mrw_index_r + 1'b1 >= mrw_count);
  assign train_step = train_index_r[TRAIN_STEP_W-1:0];

  // Timeouts run only while a handshake is awaited
  assign waits_handshake = (step_r inside {STEP_BOOT, STEP_CKE, STEP_PHY_INIT, STEP_TRAIN})
      || ((step_r inside {STEP_MRW, STEP_ZQ}) && cmd_sent_r);
  assign timed_out = waits_handshake && (i_cfg.timeout != '0)
      && (timeout_r >= WAIT_W'(i_cfg.timeout));

  // Failure inputs
  // Count a PHY error held through reset as a rise in the first cycle after
  // it. The release edge loads the next state of the last reset cycle, so a
  // rise seen there would fail the ports a cycle early.
  assign phy_error_rise = i_phy_error & ~phy_error_r & {NUM_CHANNELS{running_r}};
  assign train_failed = train_req_r & i_phy_train_done & i_phy_train_fail;

  // Step the power-up sequence
  always_comb begin
    step_nxt = step_r;
    start_seen_nxt = start_seen_r || i_start;
    done_nxt = done_r;
    fail_nxt = fail_r;
    wait_nxt = wait_r[WAIT_W-1] ? wait_r : wait_r + WAIT_W'(i_ref_ticks);
    timeout_nxt = timeout_r[WAIT_W-1] ? timeout_r : timeout_r + WAIT_W'(i_ref_ticks);
    if (!waits_handshake) begin
      timeout_nxt = '0;
    end
    boot_req_nxt = boot_req_r;
    cke_req_nxt = cke_req_r;
    dram_reset_n_nxt = dram_reset_n_r;
    phy_start_nxt = phy_start_r;
    phy_low_seen_nxt = phy_low_seen_r | (phy_start_r & ~i_phy_init_complete);
    mrw_index_nxt = mrw_index_r;
    mrw_waiting_nxt = mrw_waiting_r;
    settle_nxt = (settle_r != '0) ? settle_r - 1'b1 : '0;
    cmd_sent_nxt = cmd_sent_r;
    zq_rank_nxt = zq_rank_r;
    zq_latch_nxt = zq_latch_r;
    seq_req_nxt = seq_req_r;
    train_index_nxt = train_index_r;
    train_active_nxt = train_active_r;
    train_req_nxt = train_req_r;
    train_last_nxt = train_last_r;
    seq_pending = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (i_ack[c]) begin
        seq_req_nxt[c].valid = 1'b0;
      end
      seq_pending = seq_pending || seq_req_nxt[c].valid;
    end

    case (step_r)
      // Take the clock generator and PHY to the boot point
      STEP_BOOT: begin
        boot_req_nxt = 1'b1;
        if (boot_req_r && i_boot_done) begin
          boot_req_nxt = 1'b0;
          step_nxt = STEP_WAIT_START;
        end
      end

      STEP_WAIT_START: begin
        if (start_seen_r) begin
          wait_nxt = '0;
          step_nxt = STEP_RESET;
        end
      end

      // Hold the DRAM in reset, then wait for CKE
      STEP_RESET: begin
        if (wait_r >= WAIT_W'(i_cfg.reset_ticks)) begin
          dram_reset_n_nxt = '1;
          wait_nxt = '0;
          step_nxt = STEP_CKE_WAIT;
        end
      end

      STEP_CKE_WAIT: begin
        if (wait_r >= WAIT_W'(i_cfg.cke_ticks)) begin
          cke_req_nxt = 1'b1;
          step_nxt = STEP_CKE;
        end
      end

      STEP_CKE: begin
        if (cke_req_r && (i_cke_done == ALL_CHANNELS)) begin
          cke_req_nxt = 1'b0;
          wait_nxt = '0;
          step_nxt = STEP_FIRST_CMD;
        end
      end

      STEP_FIRST_CMD: begin
        if (wait_r >= WAIT_W'(i_cfg.first_cmd_ticks)) begin
          phy_start_nxt = '1;
          phy_low_seen_nxt = '0;
          step_nxt = STEP_PHY_INIT;
        end
      end

      // Start the PHY and wait for its complete to fall and rise again
      STEP_PHY_INIT: begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (phy_start_r[c] && phy_low_seen_r[c] && i_phy_init_complete[c]) begin
            phy_start_nxt[c] = 1'b0;
          end
        end
        if (phy_start_nxt == '0) begin
          mrw_index_nxt = '0;
          mrw_waiting_nxt = 1'b0;
          cmd_sent_nxt = 1'b0;
          step_nxt = (mrw_count == '0) ? STEP_ZQ : STEP_MRW;
          zq_rank_nxt = '0;
          zq_latch_nxt = 1'b0;
        end
      end

      // Play the firmware's mode-register table on every rank at once
      STEP_MRW: begin
        if (!cmd_sent_r) begin
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            seq_req_nxt[c] = '0;
            seq_req_nxt[c].valid = 1'b1;
            seq_req_nxt[c].cmd = CMD_MRW;
            seq_req_nxt[c].cs = RANK_MASK;
            seq_req_nxt[c].mr_addr = mrw_entry.mr_addr;
            seq_req_nxt[c].mr_data = mrw_entry.mr_data;
            seq_req_nxt[c].prio = MPRI_HOLD;
          end
          cmd_sent_nxt = 1'b1;
        end else if (!mrw_waiting_r) begin
          if (!seq_pending) begin
            mrw_waiting_nxt = 1'b1;
            settle_nxt = mrw_entry.wait_cycles;
          end
        end else if (settle_r == '0) begin
          mrw_waiting_nxt = 1'b0;
          cmd_sent_nxt = 1'b0;
          mrw_index_nxt = mrw_index_r + 1'b1;
          if (mrw_last) begin
            step_nxt = STEP_ZQ;
          end
        end
      end

      // Calibrate one rank after another, start then latch
      STEP_ZQ: begin
        if (!cmd_sent_r) begin
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            seq_req_nxt[c] = '0;
            seq_req_nxt[c].valid = 1'b1;
            seq_req_nxt[c].cmd = zq_latch_r ? CMD_ZQLATCH : CMD_ZQSTART;
            seq_req_nxt[c].cs = MAX_RANKS'(1) << zq_rank_r;
            seq_req_nxt[c].prio = MPRI_HOLD;
          end
          cmd_sent_nxt = 1'b1;
        end else if (!seq_pending) begin
          cmd_sent_nxt = 1'b0;
          zq_latch_nxt = !zq_latch_r;
          if (zq_latch_r) begin
            zq_rank_nxt = zq_rank_r + 1'b1;
            if (32'(zq_rank_r) == NUM_RANKS - 1) begin
              train_index_nxt = '0;
              train_active_nxt = 1'b0;
              // Let the last ZQ command leave the DFI pipeline first
              settle_nxt = 8'(QUIET_CYCLES);
              step_nxt = STEP_TRAIN;
            end
          end
        end
      end

      // Run each enabled training step on every channel
      STEP_TRAIN: begin
        if (train_index_r == TRAIN_COUNT_W'(TRAIN_STEPS)) begin
          done_nxt = 1'b1;
          step_nxt = STEP_DONE;
        end else if (!train_active_r && (settle_r == '0)) begin
          if (i_cfg.train_enable[train_step]) begin
            train_req_nxt = '1;
            train_active_nxt = 1'b1;
            train_last_nxt = train_step;
          end else begin
            train_index_nxt = train_index_r + 1'b1;
          end
        end else if (train_active_r) begin
          train_req_nxt = train_req_r & ~i_phy_train_done;
          if ((train_req_r == '0) && (i_phy_train_done == '0)) begin
            train_active_nxt = 1'b0;
            train_index_nxt  = train_index_r + 1'b1;
          end
        end
      end

      default: begin
        step_nxt = step_r;
      end
    endcase

    // Restart the timeout at every handshake
    if ((step_nxt != step_r) || (cmd_sent_nxt != cmd_sent_r)
        || (train_active_nxt != train_active_r)) begin
      timeout_nxt = '0;
    end

    // Stop on a failure, keeping the DRAM reset where it is
    if ((step_r != STEP_DONE) && (step_r != STEP_FAILED)
        && (timed_out || (train_failed != '0) || (phy_error_rise != '0))) begin
      step_nxt = STEP_FAILED;
      boot_req_nxt = 1'b0;
      cke_req_nxt = 1'b0;
      phy_start_nxt = '0;
      seq_req_nxt = '0;
      train_req_nxt = '0;
      train_active_nxt = 1'b0;
    end
    if (timed_out || (train_failed != '0) || (phy_error_rise != '0)) begin
      fail_nxt = 1'b1;
    end
  end

  // Report failures, the lowest channel first
  always_comb begin
    err_timeout_nxt = '0;
    err_train_nxt = '0;
    err_phy_nxt = '0;
    err_window_nxt = '0;
    if (timed_out && (step_r != STEP_FAILED)) begin
      err_timeout_nxt.valid = 1'b1;
      err_timeout_nxt.info  = 8'(step_r);
    end
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (train_failed[c] && (step_r == STEP_TRAIN)) begin
        err_train_nxt.valid = 1'b1;
        err_train_nxt.port  = PORT_W'(c);
        err_train_nxt.info  = 8'(train_step);
      end
      if (phy_error_rise[c]) begin
        err_phy_nxt.valid = 1'b1;
        err_phy_nxt.port  = PORT_W'(c);
        err_phy_nxt.info  = 8'(step_r);
      end
      if (win_overrun[c]) begin
        err_window_nxt.valid = 1'b1;
        err_window_nxt.port  = PORT_W'(c);
        err_window_nxt.info  = 8'(win_overrun_kind[c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_BOOT;
      start_seen_r <= 1'b0;
      done_r <= 1'b0;
      fail_r <= 1'b0;
      wait_r <= '0;
      timeout_r <= '0;
      boot_req_r <= 1'b0;
      cke_req_r <= 1'b0;
      dram_reset_n_r <= '0;
      phy_start_r <= '0;
      phy_low_seen_r <= '0;
      mrw_index_r <= '0;
      mrw_waiting_r <= 1'b0;
      settle_r <= '0;
      cmd_sent_r <= 1'b0;
      zq_rank_r <= '0;
      zq_latch_r <= 1'b0;
      seq_req_r <= '0;
      train_index_r <= '0;
      train_active_r <= 1'b0;
      train_req_r <= '0;
      train_last_r <= '0;
      running_r <= 1'b0;
      phy_error_r <= '0;
      err_timeout_r <= '0;
      err_train_r <= '0;
      err_phy_r <= '0;
      err_window_r <= '0;
    end else begin
      step_r <= step_nxt;
      start_seen_r <= start_seen_nxt;
      done_r <= done_nxt;
      fail_r <= fail_nxt;
      wait_r <= wait_nxt;
      timeout_r <= timeout_nxt;
      boot_req_r <= boot_req_nxt;
      cke_req_r <= cke_req_nxt;
      dram_reset_n_r <= dram_reset_n_nxt;
      phy_start_r <= phy_start_nxt;
      phy_low_seen_r <= phy_low_seen_nxt;
      mrw_index_r <= mrw_index_nxt;
      mrw_waiting_r <= mrw_waiting_nxt;
      settle_r <= settle_nxt;
      cmd_sent_r <= cmd_sent_nxt;
      zq_rank_r <= zq_rank_nxt;
      zq_latch_r <= zq_latch_nxt;
      seq_req_r <= seq_req_nxt;
      train_index_r <= train_index_nxt;
      train_active_r <= train_active_nxt;
      train_req_r <= train_req_nxt;
      train_last_r <= train_last_nxt;
      running_r <= 1'b1;
      phy_error_r <= i_phy_error & {NUM_CHANNELS{running_r}};
      err_timeout_r <= err_timeout_nxt;
      err_train_r <= err_train_nxt;
      err_phy_r <= err_phy_nxt;
      err_window_r <= err_window_nxt;
    end
  end

  // PHY windows, one per channel
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_window
    bsl_init_window #(
        .NUM_RANKS(NUM_RANKS)
    ) u_window (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cfg          (i_cfg),
        .i_ref_ticks    (i_ref_ticks),
        .i_point        (i_point),
        .i_enable       (done_r),
        .i_switch_busy  (i_switch_busy),
        .i_switch_quiet (i_switch_quiet),
        .i_phyupd_req   (i_phyupd_req[c]),
        .o_phyupd_ack   (o_phyupd_ack[c]),
        .o_ctrlupd_req  (o_ctrlupd_req[c]),
        .i_ctrlupd_ack  (i_ctrlupd_ack[c]),
        .i_phymstr_req  (i_phymstr_req[c]),
        .o_phymstr_ack  (o_phymstr_ack[c]),
        .i_chan_status  (i_chan_status[c]),
        .o_hold_queue   (o_hold_queue[c]),
        .o_pay_refresh  (o_pay_refresh[c]),
        .i_refresh_ready(i_refresh_ready[c]),
        .o_pause        (win_pause[c]),
        .o_wake         (win_wake[c]),
        .o_req          (win_req[c]),
        .i_ack          (i_ack[c]),
        .o_window_busy  (win_busy[c]),
        .o_window_late  (o_window_late[c]),
        .o_overrun      (win_overrun[c]),
        .o_overrun_kind (win_overrun_kind[c])
    );
  end

  // Requests and wake-ups into the channels
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      o_req[c]  = done_r ? win_req[c] : seq_req_r[c];
      o_wake[c] = win_wake[c];
      if (step_r inside {STEP_MRW, STEP_ZQ}) begin
        o_wake[c] = o_wake[c] | RANK_MASK;
      end
    end
  end

  // Traffic runs once the DRAM is initialized and no PHY window holds it.
  // A window also pauses refresh and power requests through this flag.
  assign o_ready = done_r;
  assign o_pause = win_pause;
  assign o_fail = fail_r;
  assign o_window_busy = (win_busy != '0);

  // Handshake outputs
  assign o_boot_req = boot_req_r;
  assign o_cke_req = cke_req_r;
  assign o_dram_reset_n = dram_reset_n_r;
  assign o_phy_init_start = phy_start_r;
  assign o_phy_train_req = train_req_r;
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      o_phy_train_step[c] = train_step;
    end
  end

  // Status and errors
  always_comb begin
    o_status = '0;
    o_status.busy = !(step_r inside {STEP_WAIT_START, STEP_DONE, STEP_FAILED});
    o_status.done = done_r;
    o_status.failed = fail_r;
    o_status.step = step_r;
    o_status.train_step = train_last_r;
  end

  assign o_err_timeout = err_timeout_r;
  assign o_err_train = err_train_r;
  assign o_err_phy = err_phy_r;
  assign o_err_window = err_window_r;

`ifndef SYNTHESIS
  logic stopping;

  assign stopping = (step_nxt == STEP_FAILED) || (step_r == STEP_FAILED);

  // Sequence requests stay unchanged until acknowledged, unless initialization fails
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_assert
    a_seq_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || stopping)
      seq_req_r[c].valid && !i_ack[c] |=> seq_req_r[c].valid && $stable(seq_req_r[c]))
    else $error("initialization request dropped or changed before its acknowledge");

    // A training request is held, with its step, until the PHY answers
    a_train_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || stopping)
      o_phy_train_req[c] && !i_phy_train_done[c]
      |=> o_phy_train_req[c] && $stable(o_phy_train_step[c]))
    else $error("training request withdrawn before the PHY answered");

    // No DRAM command is requested while the DRAM is held in reset
    a_reset_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_dram_reset_n[c] |-> !o_req[c].valid)
    else $error("DRAM command requested during DRAM reset");
  end

  // Traffic waits for initialization
  a_ready_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> o_status.done)
  else $error("traffic released before initialization completed");

  // The boot request is held until the switch unit answers
  a_boot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || stopping)
    o_boot_req && !i_boot_done |=> o_boot_req)
  else $error("boot request dropped before its answer");

  // DRAM reset is released only after firmware has started initialization
  a_reset_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dram_reset_n != '0 |-> start_seen_r)
  else $error("DRAM reset released before initialization started");
`endif

endmodule
