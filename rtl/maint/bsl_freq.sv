// Operating-point switch

module bsl_freq
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_freq_pkg::*;
#(
    parameter int NUM_CHANNELS = 1,
    parameter int NUM_RANKS = 1,
    parameter int AUDIO_WAIT_TICKS = 2048
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and requests
    input  freq_cfg_t                                      i_cfg,
    input  mrw_entry_t   [NUM_POINTS-1:0][MRW_ENTRIES-1:0] i_mrw_table,
    input  timing_t      [NUM_POINTS-1:0]                  i_timing_set,
    input  logic         [           3:0]                  i_ref_ticks,
    input  logic                                           i_start,
    input  logic         [   POINT_W-1:0]                  i_target,
    input  logic                                           i_boot_req,
    output logic                                           o_boot_done,
    output logic         [   POINT_W-1:0]                  o_point,
    output freq_status_t                                   o_status,
    output err_event_t                                     o_err,

    // Clock generator
    output logic               o_clkgen_req,
    output logic [POINT_W-1:0] o_clkgen_point,
    input  logic               i_clkgen_ack,

    // PHY frequency change
    output logic [NUM_CHANNELS-1:0]              o_phy_init_start,
    output logic [NUM_CHANNELS-1:0][POINT_W-1:0] o_phy_freq,
    input  logic [NUM_CHANNELS-1:0]              i_phy_init_complete,

    // Timing banks of every channel
    output logic              o_timing_load,
    output timing_t           o_timing_next,
    output logic              o_timing_freeze,
    output logic              o_timing_swap,
    output logic signed [2:0] o_timing_shift,

    // Channels
    output logic                            o_hold_admit,
    output logic                            o_hold_best_effort,
    output logic                            o_hold_accept,
    output logic                            o_hold_queue,
    output logic                            o_pause,
    input  chan_status_t [NUM_CHANNELS-1:0] i_chan_status,
    output logic                            o_pay_refresh,
    input  logic         [NUM_CHANNELS-1:0] i_refresh_ready,
    input  logic         [NUM_CHANNELS-1:0] i_refresh_sr,
    output logic                            o_pay_self_refresh,
    input  logic         [            15:0] i_pay_wait,
    input  logic         [NUM_CHANNELS-1:0] i_pay_blocked,
    input  logic         [NUM_CHANNELS-1:0] i_audio_held,
    output logic                            o_sr_enter,
    output logic                            o_sr_exit,
    input  logic         [NUM_CHANNELS-1:0] i_all_sr,
    output maint_req_t   [NUM_CHANNELS-1:0] o_req,
    input  logic         [NUM_CHANNELS-1:0] i_ack,

    // PHY master window inside a switch
    output logic o_quiet,
    input  logic i_window_busy
);

  localparam int TIMEOUT_W = 17;
  localparam int COUNT_W = $bits(i_cfg.point[0].mrw_count);
  localparam int WAIT_W = $bits(i_mrw_table[0][0].wait_cycles);
  localparam logic [MAX_RANKS-1:0] ALL_RANKS = MAX_RANKS'((1 << NUM_RANKS) - 1);

  // Step and sequence state
  freq_step_e                                    step_r;
  logic                                          boot_r;
  logic                                          boot_done_r;
  logic        [     POINT_W-1:0]                point_r;
  logic        [     POINT_W-1:0]                target_r;
  logic                                          sr_used_r;
  logic        [     COUNT_W-1:0]                mrw_count_r;
  logic        [     MRW_IDX_W:0]                mrw_index_r;
  logic        [      WAIT_W-1:0]                mrw_wait_r;
  logic        [NUM_CHANNELS-1:0]                mrw_pending_r;
  logic        [NUM_CHANNELS-1:0][MAX_RANKS-1:0] prea_done_r;
  logic        [     DWELL_W-1:0]                dwell_r;
  logic        [   TIMEOUT_W-1:0]                timeout_r;
  logic        [NUM_CHANNELS-1:0]                phy_low_r;
  logic        [NUM_CHANNELS-1:0]                phy_done_r;

  freq_step_e                                    step_nxt;
  logic                                          boot_nxt;
  logic                                          boot_done_nxt;
  logic        [     POINT_W-1:0]                point_nxt;
  logic        [     POINT_W-1:0]                target_nxt;
  logic                                          sr_used_nxt;
  logic        [     COUNT_W-1:0]                mrw_count_nxt;
  logic        [     MRW_IDX_W:0]                mrw_index_nxt;
  logic        [      WAIT_W-1:0]                mrw_wait_nxt;
  logic        [NUM_CHANNELS-1:0]                mrw_pending_nxt;
  logic        [NUM_CHANNELS-1:0][MAX_RANKS-1:0] prea_done_nxt;
  logic        [     DWELL_W-1:0]                dwell_nxt;
  logic        [   TIMEOUT_W-1:0]                timeout_nxt;
  logic        [NUM_CHANNELS-1:0]                phy_low_nxt;
  logic        [NUM_CHANNELS-1:0]                phy_done_nxt;

  // Registered outputs
  logic                                          clkgen_req_r;
  logic        [     POINT_W-1:0]                clkgen_point_r;
  logic        [NUM_CHANNELS-1:0]                phy_init_start_r;
  logic        [     POINT_W-1:0]                phy_freq_r;
  logic                                          timing_load_r;
  timing_t                                       timing_next_r;
  logic                                          timing_freeze_r;
  logic                                          timing_swap_r;
  logic signed [             2:0]                timing_shift_r;
  logic                                          hold_admit_r;
  logic                                          hold_best_effort_r;
  logic                                          hold_accept_r;
  logic                                          hold_queue_r;
  logic                                          pause_r;
  logic                                          pay_refresh_r;
  logic                                          sr_enter_r;
  logic                                          sr_exit_r;
  logic                                          quiet_r;
  maint_req_t  [NUM_CHANNELS-1:0]                req_r;
  err_event_t                                    err_r;

  logic                                          clkgen_req_nxt;
  logic        [     POINT_W-1:0]                clkgen_point_nxt;
  logic        [NUM_CHANNELS-1:0]                phy_init_start_nxt;
  logic        [     POINT_W-1:0]                phy_freq_nxt;
  logic                                          timing_load_nxt;
  timing_t                                       timing_next_nxt;
  logic                                          timing_freeze_nxt;
  logic                                          timing_swap_nxt;
  logic signed [             2:0]                timing_shift_nxt;
  logic                                          hold_admit_nxt;
  logic                                          hold_best_effort_nxt;
  logic                                          hold_accept_nxt;
  logic                                          hold_queue_nxt;
  logic                                          pause_nxt;
  logic                                          pay_refresh_nxt;
  logic                                          sr_enter_nxt;
  logic                                          sr_exit_nxt;
  logic                                          quiet_nxt;
  maint_req_t  [NUM_CHANNELS-1:0]                req_nxt;
  err_event_t                                    err_nxt;

  // Channel status, over the channels of the build
  logic                                          refresh_ready;
  logic                                          drained;
  logic                                          closed;
  logic                                          all_sr;
  logic                                          any_sr;
  logic        [NUM_CHANNELS-1:0][MAX_RANKS-1:0] rank_open;

  always_comb begin
    refresh_ready = &i_refresh_ready;
    all_sr = &i_all_sr;
    any_sr = |i_all_sr;
    drained = 1'b1;
    closed = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      drained &= i_chan_status[c].queue_empty && i_chan_status[c].inflight_empty &&
          i_chan_status[c].wdb_empty;
      rank_open[c] = ~i_chan_status[c].banks_closed & ALL_RANKS;
      closed &= (rank_open[c] == '0);
    end
  end

  // Handshake timeout in reference ticks, off when the setting is 0
  logic timeout_hit;
  assign timeout_hit = (i_cfg.timeout != '0) && (timeout_r >= TIMEOUT_W'(i_cfg.timeout));

  // Payment waits spent, counted over every payment step of the switch.
  // Audio is held only AUDIO_WAIT_TICKS after the best-effort ports, as a
  // late poll goes ahead of audio, so that a short wait set for pull-in
  // does not stop audio in every switch.
  logic pay_escalated;
  logic audio_escalated;
  assign pay_escalated = timeout_r >= TIMEOUT_W'(i_pay_wait);
  assign audio_escalated = timeout_r >= TIMEOUT_W'(i_pay_wait) + TIMEOUT_W'(AUDIO_WAIT_TICKS);

  // Entry of the MRW table in play
  mrw_entry_t mrw_entry;
  assign mrw_entry = i_mrw_table[target_r][mrw_index_r[MRW_IDX_W-1:0]];

  function automatic logic dwelt(logic [DWELL_W-1:0] dwell, int cycles);
    return dwell >= DWELL_W'(cycles - 1);
  endfunction

  function automatic maint_req_t prea_request(logic [MAX_RANKS-1:0] rank_onehot);
    maint_req_t request;
    request = '0;
    request.valid = 1'b1;
    request.cmd = CMD_PREA;
    request.cs = rank_onehot;
    request.prio = MPRI_HOLD;
    return request;
  endfunction

  function automatic maint_req_t mrw_request(mrw_entry_t entry);
    maint_req_t request;
    request = '0;
    request.valid = 1'b1;
    request.cmd = CMD_MRW;
    request.cs = ALL_RANKS;
    request.mr_addr = entry.mr_addr;
    request.mr_data = entry.mr_data;
    request.prio = MPRI_HOLD;
    return request;
  endfunction

  // Lowest rank that still needs its PREA
  function automatic logic [MAX_RANKS-1:0] lowest_rank(logic [MAX_RANKS-1:0] ranks);
    logic [MAX_RANKS-1:0] onehot;
    onehot = '0;
    for (int r = MAX_RANKS - 1; r >= 0; r--) begin
      if (ranks[r]) begin
        onehot = '0;
        onehot[r] = 1'b1;
      end
    end
    return onehot;
  endfunction

  // Lowest channel whose PHY has not completed, for the error report
  function automatic logic [PORT_W-1:0] first_missing(logic [NUM_CHANNELS-1:0] done);
    logic [PORT_W-1:0] index;
    index = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (!done[c]) begin
        index = PORT_W'(c);
      end
    end
    return index;
  endfunction

  // Step sequence
  always_comb begin
    logic [     COUNT_W-1:0]                count;
    logic                                   next_entry;
    logic                                   raise;
    logic                                   resume;
    logic [NUM_CHANNELS-1:0][MAX_RANKS-1:0] needed;

    step_nxt = step_r;
    boot_nxt = boot_r;
    boot_done_nxt = boot_done_r;
    point_nxt = point_r;
    target_nxt = target_r;
    sr_used_nxt = sr_used_r;
    mrw_count_nxt = mrw_count_r;
    mrw_index_nxt = mrw_index_r;
    mrw_wait_nxt = mrw_wait_r;
    mrw_pending_nxt = mrw_pending_r;
    prea_done_nxt = prea_done_r;
    dwell_nxt = (dwell_r == '1) ? dwell_r : dwell_r + 1'b1;
    timeout_nxt = timeout_r;
    phy_low_nxt = phy_low_r;
    phy_done_nxt = phy_done_r;

    clkgen_req_nxt = clkgen_req_r;
    clkgen_point_nxt = clkgen_point_r;
    phy_init_start_nxt = phy_init_start_r;
    phy_freq_nxt = phy_freq_r;
    timing_load_nxt = 1'b0;
    timing_next_nxt = timing_next_r;
    timing_freeze_nxt = timing_freeze_r;
    timing_swap_nxt = 1'b0;
    timing_shift_nxt = timing_shift_r;
    hold_admit_nxt = hold_admit_r;
    hold_best_effort_nxt = hold_best_effort_r;
    hold_queue_nxt = hold_queue_r;
    pause_nxt = pause_r;
    pay_refresh_nxt = pay_refresh_r;
    sr_enter_nxt = sr_enter_r;
    sr_exit_nxt = sr_exit_r;
    quiet_nxt = quiet_r;
    req_nxt = req_r;
    err_nxt = '0;

    count = '0;
    next_entry = 1'b0;
    raise = 1'b0;
    resume = 1'b0;
    needed = '0;

    // Drop each request as it is acknowledged
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (i_ack[c]) begin
        req_nxt[c] = '0;
        dwell_nxt  = '0;
      end
    end

    unique case (step_r)
      STEP_IDLE: begin
        if (i_boot_req && !boot_done_r) begin
          // Take the clock generator and the PHY to point 0
          boot_nxt = 1'b1;
          target_nxt = '0;
          step_nxt = STEP_FREEZE;
          dwell_nxt = '0;
          timing_freeze_nxt = 1'b1;
          timing_load_nxt = 1'b1;
          timing_next_nxt = i_timing_set[0];
        end else if (i_start) begin
          target_nxt = i_target;

          // A request for the point in force is done at once
          if (i_target != point_r) begin
            count = i_cfg.point[i_target].mrw_count;
            sr_used_nxt = i_cfg.point[i_target].self_refresh;
            mrw_count_nxt = (count > COUNT_W'(MRW_ENTRIES)) ? COUNT_W'(MRW_ENTRIES) : count;
            step_nxt = STEP_PAY;
            dwell_nxt = '0;
            timeout_nxt = '0;
            pay_refresh_nxt = 1'b1;
          end
        end
      end

      // Pay refresh down while traffic runs. Once the payment, drain and
      // precharge steps of the switch have lasted i_pay_wait ticks in sum,
      // the best-effort ports are held until the payment ends, so that
      // saturating best-effort work cannot keep it off its banks. The
      // real-time port is held apart from this, by o_hold_accept.
      STEP_PAY: begin
        if (!audio_escalated) begin
          timeout_nxt = timeout_r + TIMEOUT_W'(i_ref_ticks);
        end
        if (pay_escalated) begin
          hold_best_effort_nxt = 1'b1;
        end
        if (dwelt(dwell_r, SETTLE_CYCLES) && refresh_ready) begin
          step_nxt = STEP_DRAIN;
          dwell_nxt = '0;
          hold_admit_nxt = 1'b1;
          hold_best_effort_nxt = 1'b1;
        end
      end

      // Drain queues, read data and write data
      //
      // Audio held at the real-time port keeps a payment refresh for the debt
      // that grows meanwhile off its rank. While a channel reports one, admit
      // that port alone and stop it accepting, and do not end the drain, so
      // that the refresh is decided here. Trust the queue status again only
      // three cycles after admission is held once more. The port then takes
      // no new address until the drain ends, because audio taken after each
      // hold would block the next unit of debt and the drain would not end.
      STEP_DRAIN: begin
        if (!audio_escalated) begin
          timeout_nxt = timeout_r + TIMEOUT_W'(i_ref_ticks);
        end
        if (i_pay_blocked != '0) begin
          hold_admit_nxt = 1'b0;
        end else if (!hold_admit_r) begin
          hold_admit_nxt = 1'b1;
          dwell_nxt = '0;
        end
        if (dwelt(dwell_r, SETTLE_CYCLES) && hold_admit_r && (i_pay_blocked == '0) && drained) begin
          step_nxt = STEP_PRECHARGE;
          dwell_nxt = '0;
          hold_queue_nxt = 1'b1;
          prea_done_nxt = '0;
        end
      end

      // Close every rank that has an open bank, one PREA per rank
      //
      // A PHY update window granted just before the switch started may still
      // be open here. Neither a PREA nor the self-refresh entry is asked for
      // while a window is busy, so that no command lands inside it.
      STEP_PRECHARGE: begin
        if (!audio_escalated) begin
          timeout_nxt = timeout_r + TIMEOUT_W'(i_ref_ticks);
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (i_ack[c]) begin
            prea_done_nxt[c] = prea_done_r[c] | req_r[c].cs;
          end
          needed[c] = rank_open[c] & ~prea_done_nxt[c];
          if ((!req_r[c].valid || i_ack[c]) && needed[c] != '0 && !i_window_busy) begin
            req_nxt[c] = prea_request(lowest_rank(needed[c]));
          end
        end
        // Check the debt again before the clock handshake. A readout or the
        // drain itself can leave it above the threshold, and audio held at
        // its port would keep the payment off its rank, so go back to the
        // payment with traffic running instead of waiting here.
        if (dwelt(dwell_r, SETTLE_CYCLES) && closed && req_r == '0) begin
          if (!refresh_ready) begin
            step_nxt = STEP_PAY;
            dwell_nxt = '0;
            hold_admit_nxt = 1'b0;
            hold_best_effort_nxt = pay_escalated;
            hold_queue_nxt = 1'b0;
          end else if (!sr_used_r && (i_refresh_sr == '0)) begin
            step_nxt = STEP_QUIET;
            dwell_nxt = '0;
            pay_refresh_nxt = 1'b0;
            pause_nxt = 1'b1;
          end else if (!i_window_busy) begin
            // Enter self-refresh also where a rank is at 4x
            step_nxt = STEP_SELF_REFRESH;
            dwell_nxt = '0;
            sr_enter_nxt = 1'b1;
            sr_used_nxt = 1'b1;
          end
        end
      end

      // Every rank enters self-refresh and stays there until the exit step
      STEP_SELF_REFRESH: begin
        if (dwelt(dwell_r, SETTLE_CYCLES) && all_sr) begin
          step_nxt = STEP_QUIET;
          dwell_nxt = '0;
          pay_refresh_nxt = 1'b0;
          pause_nxt = 1'b1;
        end
      end

      // Pause, then offer the channel to a PHY master
      //
      // o_quiet waits until the last refresh or power command has left the
      // DFI registers. Without self-refresh that includes a power-down or
      // self-refresh exit that power requested before the pause.
      STEP_QUIET: begin
        if (!quiet_r) begin
          if (dwelt(dwell_r, sr_used_r ? PAUSE_CYCLES : EXIT_PAUSE_CYCLES)) begin
            dwell_nxt = '0;
            quiet_nxt = 1'b1;
          end
        end else if (dwelt(dwell_r, QUIET_CYCLES) && !i_window_busy) begin
          step_nxt = STEP_FREEZE;
          dwell_nxt = '0;
          quiet_nxt = 1'b0;
          timing_freeze_nxt = 1'b1;
          timing_load_nxt = 1'b1;
          timing_next_nxt = i_timing_set[target_r];
        end
      end

      // Frozen lead, so that no command is in the DFI registers at the stretch
      STEP_FREEZE: begin
        if (dwelt(dwell_r, FREEZE_LEAD) && !i_window_busy) begin
          step_nxt = STEP_CLOCK;
          timeout_nxt = '0;
          clkgen_req_nxt = 1'b1;
          clkgen_point_nxt = target_r;
        end
      end

      // Clock generator request, with the clock held high until the acknowledge
      STEP_CLOCK: begin
        timeout_nxt = timeout_r + TIMEOUT_W'(i_ref_ticks);
        if (i_clkgen_ack) begin
          // Swap the timing bank and start the PHY relock at the new clock
          step_nxt = STEP_RELOCK;
          timeout_nxt = '0;
          clkgen_req_nxt = 1'b0;
          timing_swap_nxt = 1'b1;
          timing_shift_nxt = 3'(signed'({1'b0, point_r}) - signed'({1'b0, target_r}));
          point_nxt = target_r;
          phy_freq_nxt = target_r;
          phy_init_start_nxt = '1;
          phy_low_nxt = '0;
          phy_done_nxt = '0;
        end else if (timeout_hit) begin
          step_nxt = STEP_FAILED;
          err_nxt.valid = 1'b1;
          err_nxt.info = {1'b0, boot_r, target_r, STEP_CLOCK};
        end
      end

      // Clock acknowledge low and the PHY relocked on every channel
      STEP_RELOCK: begin
        timeout_nxt = timeout_r + TIMEOUT_W'(i_ref_ticks);
        timing_freeze_nxt = 1'b0;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (!i_phy_init_complete[c]) begin
            phy_low_nxt[c] = 1'b1;
          end
          if (phy_low_r[c] && i_phy_init_complete[c]) begin
            phy_done_nxt[c] = 1'b1;
            phy_init_start_nxt[c] = 1'b0;
          end
        end
        if (phy_done_nxt == '1 && !i_clkgen_ack) begin
          dwell_nxt = '0;
          mrw_index_nxt = '0;
          if (boot_r) begin
            step_nxt = STEP_IDLE;
            boot_nxt = 1'b0;
            boot_done_nxt = 1'b1;
          end else if (sr_used_r) begin
            step_nxt = STEP_EXIT;
            sr_enter_nxt = 1'b0;
            sr_exit_nxt = 1'b1;
          end else if (mrw_count_r != '0) begin
            step_nxt = STEP_MRW;
            mrw_pending_nxt = '1;
            raise = 1'b1;
            req_nxt = {NUM_CHANNELS{mrw_request(i_mrw_table[target_r][0])}};
          end else begin
            resume = 1'b1;
          end
        end else if (timeout_hit) begin
          step_nxt = STEP_FAILED;
          err_nxt.valid = 1'b1;
          err_nxt.port = i_clkgen_ack ? '0 : first_missing(phy_done_r);
          err_nxt.info = {1'b0, boot_r, target_r, STEP_RELOCK};
        end
      end

      // One self-refresh exit to every rank
      STEP_EXIT: begin
        if (!any_sr) begin
          sr_exit_nxt = 1'b0;
          dwell_nxt   = '0;
          if (mrw_count_r != '0) begin
            step_nxt = STEP_MRW;
            mrw_pending_nxt = '1;
            raise = 1'b1;
            req_nxt = {NUM_CHANNELS{mrw_request(i_mrw_table[target_r][0])}};
          end else begin
            resume = 1'b1;
          end
        end
      end

      // Play the MRW table, each entry to every rank of every channel at once
      STEP_MRW: begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (mrw_pending_r[c] && !req_r[c].valid) begin
            req_nxt[c] = mrw_request(mrw_entry);
          end
        end
        mrw_pending_nxt = mrw_pending_r & ~i_ack;
        if (mrw_pending_nxt == '0) begin
          if (mrw_entry.wait_cycles != '0) begin
            step_nxt = STEP_MRW_WAIT;
            mrw_wait_nxt = mrw_entry.wait_cycles;
          end else begin
            next_entry = 1'b1;
          end
        end
      end

      STEP_MRW_WAIT: begin
        if (mrw_wait_r <= WAIT_W'(1)) begin
          next_entry = 1'b1;
        end else begin
          mrw_wait_nxt = mrw_wait_r - 1'b1;
        end
      end

      // Hold every output until a controller reset
      STEP_FAILED: begin
      end

      default: begin
        step_nxt = STEP_FAILED;
      end
    endcase

    // Move to the next table entry
    if (next_entry) begin
      mrw_index_nxt = mrw_index_r + 1'b1;
      if ((MRW_IDX_W + 1)'(mrw_count_r) > mrw_index_nxt) begin
        step_nxt = STEP_MRW;
        mrw_pending_nxt = '1;
        raise = 1'b1;
        req_nxt = {NUM_CHANNELS{mrw_request(i_mrw_table[target_r][mrw_index_nxt[MRW_IDX_W-1:0]])}};
      end else begin
        resume = 1'b1;
      end
    end

    // Open admission ahead of the last MRW
    //
    // A piece needs two cycles to become a queue entry, and the first command
    // after the table may follow the last MRW by tMRD alone. Admission opens
    // with the request of the second-to-last entry. A table of one entry
    // holds its request back for the one cycle that admission needs.
    if (raise && hold_admit_r && ((MRW_IDX_W + 1)'(mrw_count_r) <= mrw_index_nxt + (MRW_IDX_W + 1)'(2))) begin
      hold_admit_nxt = 1'b0;
      hold_best_effort_nxt = 1'b0;
      if ((MRW_IDX_W + 1)'(mrw_count_r) == mrw_index_nxt + 1'b1) begin
        req_nxt = '0;
      end
    end

    // Release traffic
    if (resume) begin
      step_nxt = STEP_IDLE;
      hold_admit_nxt = 1'b0;
      hold_best_effort_nxt = 1'b0;
      hold_queue_nxt = 1'b0;
      pause_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
      boot_r <= 1'b0;
      boot_done_r <= 1'b0;
      point_r <= '0;
      target_r <= '0;
      sr_used_r <= 1'b0;
      mrw_count_r <= '0;
      mrw_index_r <= '0;
      mrw_wait_r <= '0;
      mrw_pending_r <= '0;
      prea_done_r <= '0;
      dwell_r <= '0;
      timeout_r <= '0;
      phy_low_r <= '0;
      phy_done_r <= '0;
      clkgen_req_r <= 1'b0;
      clkgen_point_r <= '0;
      phy_init_start_r <= '0;
      phy_freq_r <= '0;
      timing_load_r <= 1'b0;
      timing_next_r <= TIMING_DEFAULT;
      timing_freeze_r <= 1'b0;
      timing_swap_r <= 1'b0;
      timing_shift_r <= '0;
      hold_admit_r <= 1'b0;
      hold_best_effort_r <= 1'b0;
      hold_accept_r <= 1'b0;
      hold_queue_r <= 1'b0;
      pause_r <= 1'b0;
      pay_refresh_r <= 1'b0;
      sr_enter_r <= 1'b0;
      sr_exit_r <= 1'b0;
      quiet_r <= 1'b0;
      req_r <= '0;
      err_r <= '0;
    end else begin
      step_r <= step_nxt;
      boot_r <= boot_nxt;
      boot_done_r <= boot_done_nxt;
      point_r <= point_nxt;
      target_r <= target_nxt;
      sr_used_r <= sr_used_nxt;
      mrw_count_r <= mrw_count_nxt;
      mrw_index_r <= mrw_index_nxt;
      mrw_wait_r <= mrw_wait_nxt;
      mrw_pending_r <= mrw_pending_nxt;
      prea_done_r <= prea_done_nxt;
      dwell_r <= dwell_nxt;
      timeout_r <= timeout_nxt;
      phy_low_r <= phy_low_nxt;
      phy_done_r <= phy_done_nxt;
      clkgen_req_r <= clkgen_req_nxt;
      clkgen_point_r <= clkgen_point_nxt;
      phy_init_start_r <= phy_init_start_nxt;
      phy_freq_r <= phy_freq_nxt;
      timing_load_r <= timing_load_nxt;
      timing_next_r <= timing_next_nxt;
      timing_freeze_r <= timing_freeze_nxt;
      timing_swap_r <= timing_swap_nxt;
      timing_shift_r <= timing_shift_nxt;
      hold_admit_r <= hold_admit_nxt;
      hold_best_effort_r <= hold_best_effort_nxt;
      hold_accept_r <= hold_accept_nxt;
      hold_queue_r <= hold_queue_nxt;
      pause_r <= pause_nxt;
      pay_refresh_r <= pay_refresh_nxt;
      sr_enter_r <= sr_enter_nxt;
      sr_exit_r <= sr_exit_nxt;
      quiet_r <= quiet_nxt;
      req_r <= req_nxt;
      err_r <= err_nxt;
    end
  end

  // Stop the real-time port accepting while a payment refresh waits on its
  // audio. A channel reports the wait until that refresh is decided, so the
  // hold lasts as long as the audio already accepted needs to issue, and
  // audio that keeps a bank busy for good cannot stall the payment. In the
  // drain, start the hold only while that port alone is admitted, and keep
  // it until the drain ends.
  //
  // Audio taken after each pulse can take as long to issue as the pulse's
  // refresh pays, so that the debt never falls. Once the payment has lasted
  // AUDIO_WAIT_TICKS past the best-effort hold, hold the port until the
  // precharge ends, since audio taken in the drain or the precharge would
  // have to issue again after a return to the payment.
  logic drain_accept_kept;
  logic escalated_accept_held;
  assign drain_accept_kept = hold_accept_r && (step_r == STEP_DRAIN) && (step_nxt == STEP_DRAIN);
  assign escalated_accept_held = audio_escalated
      && (step_r inside {STEP_PAY, STEP_DRAIN, STEP_PRECHARGE})
      && (step_nxt inside {STEP_PAY, STEP_DRAIN, STEP_PRECHARGE});
  assign hold_accept_nxt = ((i_pay_blocked != '0) && (step_nxt == STEP_PAY))
      || ((i_pay_blocked != '0) && (step_nxt == STEP_DRAIN) && !hold_admit_nxt)
      || drain_accept_kept || escalated_accept_held;

  // Outputs
  assign o_boot_done = boot_done_r;
  assign o_point = point_r;
  assign o_status.busy = (step_r != STEP_IDLE);
  assign o_status.point = point_r;
  assign o_status.target = target_r;
  assign o_status.step = step_r;
  assign o_err = err_r;
  assign o_clkgen_req = clkgen_req_r;
  assign o_clkgen_point = clkgen_point_r;
  assign o_phy_init_start = phy_init_start_r;
  assign o_phy_freq = {NUM_CHANNELS{phy_freq_r}};
  assign o_timing_load = timing_load_r;
  assign o_timing_next = timing_next_r;
  assign o_timing_freeze = timing_freeze_r;
  assign o_timing_swap = timing_swap_r;
  assign o_timing_shift = timing_shift_r;
  assign o_hold_admit = hold_admit_r;
  assign o_hold_best_effort = hold_best_effort_r;
  assign o_hold_accept = hold_accept_r;
  assign o_hold_queue = hold_queue_r;
  assign o_pause = pause_r;
  assign o_pay_refresh = pay_refresh_r;
  assign o_pay_self_refresh = sr_used_r;
  assign o_sr_enter = sr_enter_r;
  assign o_sr_exit = sr_exit_r;
  assign o_req = req_r;
  assign o_quiet = quiet_r;

`ifndef SYNTHESIS
  logic                          any_req;
  logic                          window_busy_d;
  logic                          sr_enter_d;
  logic [NUM_CHANNELS-1:0]       req_held_d;
  logic [NUM_CHANNELS-1:0]       pay_blocked_d;
  logic [NUM_CHANNELS-1:0][15:0] held_after_audio;
  logic [            15:0]       accept_limit;
  logic [            15:0]       close_tck;
  logic [            15:0]       refresh_tck;

  assign any_req = (req_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_busy_d <= 1'b0;
      sr_enter_d <= 1'b0;
      req_held_d <= '0;
      pay_blocked_d <= '0;
      held_after_audio <= '0;
    end else begin
      pay_blocked_d <= i_pay_blocked;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        held_after_audio[c] <= (o_hold_accept && !o_hold_admit && pay_blocked_d[c]
            && !i_audio_held[c]) ? held_after_audio[c] + 1'b1 : '0;
      end
      window_busy_d <= i_window_busy;
      sr_enter_d <= o_sr_enter;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        req_held_d[c] <= o_req[c].valid && !i_ack[c];
      end
    end
  end

  // No command while the clock is stretched. The timing unit refuses every
  // decision while frozen, and the freeze covers the DFI registers ahead of
  // the request as well as the whole stretch.
  a_stretch_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clkgen_req || i_clkgen_ack |-> o_timing_freeze || step_r == STEP_RELOCK)
  else $error("clock stretch without the timing freeze");

  a_freeze_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_clkgen_req
  ) |-> $past(
      o_timing_freeze, 1
  ) && $past(
      o_timing_freeze, 2
  ))
  else $error("clock requested without a frozen lead");

  a_stretch_no_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_timing_freeze || o_clkgen_req || i_clkgen_ack |-> !any_req)
  else $error("maintenance request while the clock may be stretched");

  a_stretch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clkgen_req && !boot_r |-> o_hold_admit && o_hold_queue && o_pause)
  else $error("clock requested while traffic may run");

  // A PHY master is offered the channel only once refresh and power have
  // been paused long enough for their last command to leave the DFI
  a_quiet_paused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_quiet |-> o_pause && o_hold_queue && !o_timing_freeze && !any_req && $past(
      o_pause, PAUSE_CYCLES
  ))
  else $error("quiet before refresh and power were paused");

  a_quiet_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_quiet |-> step_r == STEP_QUIET)
  else $error("quiet outside the quiet step");

  a_stretch_no_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clkgen_req || i_clkgen_ack |-> !i_window_busy)
  else $error("PHY master window open across the clock change");

  // Clock-generator handshake
  a_clkgen_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clkgen_req && !i_clkgen_ack |=> o_clkgen_req && $stable(
      o_clkgen_point
  ))
  else $error("clock request withdrawn or changed before its acknowledge");

  a_clkgen_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_clkgen_ack) |-> o_clkgen_req)
  else $error("clock acknowledge without a request");

  // PHY handshake
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    a_phy_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_phy_init_start[c] && step_r == STEP_RELOCK && !(phy_low_r[c] && i_phy_init_complete[c])
      |=> o_phy_init_start[c])
    else $error("PHY init start of channel %0d dropped before completion", c);

    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req[c].valid && !i_ack[c] |=> $stable(
        o_req[c]
    ))
    else $error("request of channel %0d changed before its acknowledge", c);

    a_ack_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack[c] |-> o_req[c].valid)
    else $error("acknowledge of channel %0d without a request", c);

    // No switch command starts while a PHY window owns the channel
    a_req_no_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req[c].valid && !req_held_d[c] |-> !window_busy_d)
    else $error("request of channel %0d raised while a PHY window was busy", c);

    a_mrw_all_ranks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req[c].valid && o_req[c].cmd == CMD_MRW |-> o_req[c].cs == ALL_RANKS)
    else $error("MRW of channel %0d not sent to every rank", c);
  end

  // Timing banks change only inside a switch or the boot sequence
  a_load_in_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_timing_load |-> step_r == STEP_FREEZE)
  else $error("timing set loaded outside a switch");

  a_swap_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_timing_swap |-> o_timing_freeze && step_r == STEP_RELOCK)
  else $error("timing bank swapped outside the frozen swap cycle");

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_timing_swap |-> o_timing_shift >= -3 && o_timing_shift <= 3)
  else $error("timing shift out of range");

  // Holds nest, except that admission runs ahead of the queue for the last
  // MRW entry
  a_hold_nested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hold_queue && !o_hold_admit |-> step_r inside {STEP_MRW, STEP_MRW_WAIT})
  else $error("queue held while admission runs outside the MRW table");

  a_hold_classes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold_admit |-> o_hold_best_effort)
  else $error("every port held but the best-effort ports released");

  a_clock_after_recheck :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_r == STEP_PRECHARGE) && (step_nxt inside {STEP_QUIET, STEP_SELF_REFRESH}) |-> refresh_ready)
  else $error("switch left the precharge with refresh not ready");

  a_accept_in_payment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hold_accept |-> ((step_r inside {STEP_PAY, STEP_DRAIN}) && ($past(i_pay_blocked != '0)
      || ((step_r == STEP_DRAIN) && $past(o_hold_accept))))
      || ((step_r inside {STEP_PAY, STEP_DRAIN, STEP_PRECHARGE}) && $past(audio_escalated)))
  else $error("real-time port held outside a blocked or escalated payment");

  a_accept_escalated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_r inside {STEP_PAY, STEP_DRAIN, STEP_PRECHARGE}) && $past(step_r != STEP_IDLE)
      && $past(audio_escalated) |-> o_hold_accept)
  else $error("real-time port accepting after the payment escalated for audio");

  a_escalation_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_r == STEP_PAY) && pay_escalated && (step_nxt == STEP_PAY) |=> o_hold_best_effort)
  else $error("payment escalated but the ports not held");

  a_accept_drain_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hold_accept && (step_r == STEP_DRAIN) && (step_nxt == STEP_DRAIN) |=> o_hold_accept)
  else $error("real-time port accepting again before the drain ended");

  a_admit_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $fell(o_hold_admit) |-> (step_r == STEP_IDLE) || (step_r == STEP_PAY)
      || ((step_r == STEP_DRAIN) && o_hold_accept) || ((step_r == STEP_MRW)
      && ((MRW_IDX_W + 1)'(mrw_count_r) <= mrw_index_r + (MRW_IDX_W + 1)'(2))))
  else $error("admission opened outside the release, the last MRW's lead or a blocked drain");

  // In the drain only the real-time port is admitted, and only while it
  // accepts nothing new
  a_drain_admit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_r == STEP_DRAIN) && !o_hold_admit |-> o_hold_best_effort && o_hold_accept)
  else $error("drain admitted best-effort work or new audio");

  a_sr_enter_no_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sr_enter && !sr_enter_d |-> !window_busy_d)
  else $error("self-refresh entry asked for while a PHY window was busy");

  a_sr_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_sr_enter && o_sr_exit))
  else $error("self-refresh entry and exit requested together");

  // Bound each pulse, in which the real-time port is held and admitted, from
  // the cycle in which the blocked channel has no accepted audio left. The
  // bank still closes, one refresh of the rank may go first at the limit
  // class, and then come the decision and the report and hold registers.
  always_comb begin
    close_tck = 16'(timing_next_r.ras);
    if (16'(timing_next_r.rcd) + 16'(timing_next_r.wr) + 16'd8 > close_tck) begin
      close_tck = 16'(timing_next_r.rcd) + 16'(timing_next_r.wr) + 16'd8;
    end
    if (16'(timing_next_r.rcd) + 16'(timing_next_r.rtp) + 16'd8 > close_tck) begin
      close_tck = 16'(timing_next_r.rcd) + 16'(timing_next_r.rtp) + 16'd8;
    end
    close_tck = close_tck + ((timing_next_r.rpab > timing_next_r.rppb) ? 16'(timing_next_r.rpab)
                                                                       : 16'(timing_next_r.rppb));
    refresh_tck = 16'(timing_next_r.rfcab);
    if (16'(timing_next_r.rfcpb) > refresh_tck) begin
      refresh_tck = 16'(timing_next_r.rfcpb);
    end
    if (16'(timing_next_r.pbr2pbr) > refresh_tck) begin
      refresh_tck = 16'(timing_next_r.pbr2pbr);
    end
    accept_limit = (close_tck + refresh_tck + 16'(NUM_PHASES - 1)) / 16'(NUM_PHASES) + 16'd1
        + 16'(ACCEPT_HOLD_REGS);
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_hold
    a_accept_hold_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hold_accept && !o_hold_admit && pay_blocked_d[c] && !i_audio_held[c]
      |-> held_after_audio[c] < accept_limit)
    else
      $error(
          "real-time port held %0d cycles for channel %0d after its audio, over %0d",
          held_after_audio[c] + 1,
          c,
          accept_limit
      );
  end
`endif

endmodule
