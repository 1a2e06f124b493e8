// PHY windows of one channel

module bsl_init_window
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_init_pkg::*;
#(
    parameter int NUM_RANKS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and state
    input init_cfg_t               i_cfg,
    input logic      [        3:0] i_ref_ticks,
    input logic      [POINT_W-1:0] i_point,
    input logic                    i_enable,
    input logic                    i_switch_busy,
    input logic                    i_switch_quiet,

    // PHY
    input  logic i_phyupd_req,
    output logic o_phyupd_ack,
    output logic o_ctrlupd_req,
    input  logic i_ctrlupd_ack,
    input  logic i_phymstr_req,
    output logic o_phymstr_ack,

    // Channel
    input  chan_status_t                 i_chan_status,
    output logic                         o_hold_queue,
    output logic                         o_pay_refresh,
    input  logic                         i_refresh_ready,
    output logic                         o_pause,
    output logic         [MAX_RANKS-1:0] o_wake,
    output maint_req_t                   o_req,
    input  logic                         i_ack,

    // Window state and errors
    output logic         o_window_busy,
    output logic         o_window_late,
    output logic         o_overrun,
    output window_kind_e o_overrun_kind
);

  localparam int DRAIN_W = $clog2(EXIT_TAIL_CYCLES + 1);
  localparam int LENGTH_W = 16;
  localparam int DEFER_W = 17;
  localparam int INTERVAL_W = 25;
  localparam int TIMEOUT_W = 17;
  localparam int RESPONSE_W = $bits(i_cfg.response);
  localparam int GAP_CYCLES = 150;
  localparam int GAP_W = $clog2(GAP_CYCLES + 1);
  localparam logic [MAX_RANKS-1:0] RANK_MASK = MAX_RANKS'((1 << NUM_RANKS) - 1);

  window_state_e                  state_r;
  window_state_e                  state_nxt;
  window_kind_e                   kind_r;
  window_kind_e                   kind_nxt;
  logic                           in_switch_r;
  logic                           in_switch_nxt;
  logic          [   DRAIN_W-1:0] settle_r;
  logic          [   DRAIN_W-1:0] settle_nxt;
  logic          [  LENGTH_W-1:0] length_r;
  logic          [  LENGTH_W-1:0] length_nxt;
  logic                           phyupd_ignore_r;
  logic                           phyupd_ignore_nxt;
  logic                           master_ignore_r;
  logic                           master_ignore_nxt;
  logic          [ TIMEOUT_W-1:0] end_ticks_r;
  logic          [ TIMEOUT_W-1:0] end_ticks_nxt;
  logic          [   DEFER_W-1:0] defer_r;
  logic          [   DEFER_W-1:0] defer_nxt;
  logic          [INTERVAL_W-1:0] interval_r;
  logic          [INTERVAL_W-1:0] interval_nxt;
  logic                           ctrlupd_due_r;
  logic                           ctrlupd_due_nxt;
  maint_req_t                     req_r;
  maint_req_t                     req_nxt;
  logic                           overrun_r;
  logic                           overrun_nxt;
  logic          [RESPONSE_W-1:0] phyupd_wait_r;
  logic          [RESPONSE_W-1:0] phyupd_wait_nxt;
  logic          [RESPONSE_W-1:0] master_wait_r;
  logic          [RESPONSE_W-1:0] master_wait_nxt;
  logic          [RESPONSE_W-1:0] ctrlupd_wait_r;
  logic          [RESPONSE_W-1:0] ctrlupd_wait_nxt;
  logic                           late_r;
  logic                           late_nxt;
  logic          [     GAP_W-1:0] gap_r;
  logic          [     GAP_W-1:0] gap_nxt;

  logic                           defer_done;
  logic          [  LENGTH_W-1:0] length_step;
  logic          [    LENGTH_W:0] length_sum;
  logic          [  LENGTH_W-1:0] alone_max;
  logic          [  LENGTH_W-1:0] limit;
  logic                           phy_holds;
  logic                           phyupd_req;
  logic                           master_req;
  logic                           ctrlupd_forced;
  logic                           withdrawn;
  logic                           back_off;
  logic          [ MAX_RANKS-1:0] open_ranks;
  logic          [    RANK_W-1:0] close_rank;
  logic                           drained;
  logic                           serving;
  logic                           holding;
  logic                           gap_done;

  // Add a cycle to a wait count, holding at its largest value
  function automatic logic [RESPONSE_W-1:0] count_wait(logic [RESPONSE_W-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // Count a window inside a switch in 320 MHz cycles, adding the clock
  // divider of the point in force each cycle. It lies in the blackout, which
  // is bounded in real time.
  assign length_step = in_switch_r ? (LENGTH_W'(1) << i_point) : LENGTH_W'(1);
  assign length_sum = {1'b0, length_r} + {1'b0, length_step};

  // Window limits
  assign alone_max = (LENGTH_W'(i_cfg.update_max) < i_cfg.master_max) ?
      LENGTH_W'(i_cfg.update_max) : i_cfg.master_max;

  always_comb begin
    if (kind_r == WINDOW_MASTER) begin
      limit = in_switch_r ? i_cfg.master_max : alone_max;
    end else begin
      limit = LENGTH_W'(i_cfg.update_max);
    end
  end

  // Request state seen from the PHY
  always_comb begin
    case (kind_r)
      WINDOW_PHYUPD: phy_holds = i_phyupd_req;
      WINDOW_MASTER: phy_holds = i_phymstr_req;
      default:       phy_holds = i_ctrlupd_ack;
    endcase
  end

  assign withdrawn = ((kind_r == WINDOW_PHYUPD) && !i_phyupd_req)
      || ((kind_r == WINDOW_MASTER) && !i_phymstr_req);

  // Ignore a request whose window was taken back until the PHY drops it
  assign phyupd_req = i_phyupd_req && !phyupd_ignore_r;
  assign master_req = i_phymstr_req && !master_ignore_r;

  // A switch that starts before the grant takes the channel first. The
  // window gives up its hold while no precharge of its own is pending.
  assign back_off = (i_switch_busy || withdrawn) && !req_r.valid;

  // Ranks that still have an open bank
  always_comb begin
    open_ranks = RANK_MASK & ~i_chan_status.banks_closed;
    close_rank = '0;
    for (int r = MAX_RANKS - 1; r >= 0; r--) begin
      if (open_ranks[r]) begin
        close_rank = RANK_W'(r);
      end
    end
  end

  // End the drain once read and write data have left and a power-state exit
  // requested before the pause has reached the DFI
  assign drained = (settle_r == '0) && i_chan_status.inflight_empty
      && i_chan_status.wdata_empty;

  // Defer a PHY master request, waiting for a switch
  assign defer_done = (defer_r >= DEFER_W'(i_cfg.master_defer));

  always_comb begin
    defer_nxt = defer_r;
    if (!i_phymstr_req) begin
      defer_nxt = '0;
    end else if (!defer_done) begin
      defer_nxt = defer_r + DEFER_W'(i_ref_ticks);
    end
  end

  // A controller update still due a whole interval after it fell due is
  // forced. The interval count holds at its end meanwhile and marks it.
  assign ctrlupd_forced = ctrlupd_due_r && (interval_r >= INTERVAL_W'(i_cfg.ctrlupd_interval));

  // Count the cycles that each request has waited, saturating
  always_comb begin
    phyupd_wait_nxt = '0;
    master_wait_nxt = '0;
    ctrlupd_wait_nxt = '0;
    if (phyupd_req) begin
      phyupd_wait_nxt = count_wait(phyupd_wait_r);
    end
    if (master_req) begin
      master_wait_nxt = count_wait(master_wait_r);
    end
    if (ctrlupd_forced) begin
      ctrlupd_wait_nxt = count_wait(ctrlupd_wait_r);
    end
  end

  // Count the cycles since the last window held the queue. A controller
  // update starts only after the audio latency bound has passed, so an audio
  // read accepted before that window ended never waits for this one too.
  assign holding = (state_r inside {WSTATE_DRAIN, WSTATE_CLOSE, WSTATE_QUIET, WSTATE_GRANT,
                                    WSTATE_END});
  assign gap_done = (gap_r >= GAP_W'(GAP_CYCLES));

  always_comb begin
    gap_nxt = gap_r;
    if (holding) begin
      gap_nxt = '0;
    end else if (!gap_done) begin
      gap_nxt = gap_r + 1'b1;
    end
  end

  // Flag a request that has waited its response time before its grant
  assign serving = (state_nxt inside {WSTATE_PAY, WSTATE_DRAIN, WSTATE_CLOSE, WSTATE_QUIET});

  always_comb begin
    late_nxt = 1'b0;
    if (serving) begin
      if (kind_nxt == WINDOW_PHYUPD) begin
        late_nxt = phyupd_req && (phyupd_wait_nxt >= i_cfg.response);
      end else if (kind_nxt == WINDOW_MASTER) begin
        late_nxt = master_req && (master_wait_nxt >= i_cfg.response);
      end else begin
        late_nxt = ctrlupd_forced && (ctrlupd_wait_nxt >= i_cfg.response);
      end
    end
  end

  // Time the controller update interval
  always_comb begin
    interval_nxt = interval_r;
    ctrlupd_due_nxt = ctrlupd_due_r;
    if (!i_enable || !i_cfg.ctrlupd_enable) begin
      interval_nxt = '0;
      ctrlupd_due_nxt = 1'b0;
    end else if (!ctrlupd_forced) begin
      if (interval_r >= INTERVAL_W'(i_cfg.ctrlupd_interval)) begin
        interval_nxt = '0;
        ctrlupd_due_nxt = 1'b1;
      end else begin
        interval_nxt = interval_r + INTERVAL_W'(i_ref_ticks);
      end
    end

    // Restart the count at the first cycle of the request
    if (ctrlupd_due_r && (state_r == WSTATE_GRANT) && (kind_r == WINDOW_CTRLUPD)) begin
      interval_nxt = '0;
      ctrlupd_due_nxt = 1'b0;
    end
  end

  // Step the window
  always_comb begin
    state_nxt = state_r;
    kind_nxt = kind_r;
    in_switch_nxt = in_switch_r;
    settle_nxt = (settle_r != '0) ? settle_r - 1'b1 : '0;
    length_nxt = length_r;
    phyupd_ignore_nxt = phyupd_ignore_r && i_phyupd_req;
    master_ignore_nxt = master_ignore_r && i_phymstr_req;
    overrun_nxt = 1'b0;
    end_ticks_nxt = end_ticks_r;
    req_nxt = req_r;
    if (i_ack) begin
      req_nxt.valid = 1'b0;
    end

    case (state_r)
      WSTATE_IDLE: begin
        in_switch_nxt = 1'b0;
        length_nxt = '0;
        end_ticks_nxt = '0;
        if (!i_enable) begin
          state_nxt = WSTATE_IDLE;
        end else if (master_req && i_switch_busy) begin
          kind_nxt  = WINDOW_MASTER;
          state_nxt = WSTATE_SWITCH;
        end else if (!i_switch_busy) begin
          if (phyupd_req) begin
            kind_nxt  = WINDOW_PHYUPD;
            state_nxt = WSTATE_PAY;
          end else if (master_req && defer_done) begin
            kind_nxt  = WINDOW_MASTER;
            state_nxt = WSTATE_PAY;
          end else if (ctrlupd_due_r && gap_done
              && (ctrlupd_forced || !i_chan_status.audio_queued)) begin
            kind_nxt  = WINDOW_CTRLUPD;
            state_nxt = WSTATE_PAY;
          end
        end
      end

      // Pay the refresh debt while traffic still runs
      WSTATE_PAY: begin
        if (back_off) begin
          state_nxt = WSTATE_IDLE;
        end else if (i_refresh_ready) begin
          if ((kind_r == WINDOW_CTRLUPD) && !ctrlupd_forced && i_chan_status.audio_queued) begin
            state_nxt = WSTATE_IDLE;
          end else begin
            settle_nxt = DRAIN_W'(EXIT_TAIL_CYCLES - 1);
            state_nxt  = WSTATE_DRAIN;
          end
        end
      end

      // Hold the queue and let data in flight leave
      WSTATE_DRAIN: begin
        if (back_off) begin
          state_nxt = WSTATE_IDLE;
        end else if (drained) begin
          state_nxt = (kind_r == WINDOW_MASTER) ? WSTATE_CLOSE : WSTATE_GRANT;
        end
      end

      // Precharge every rank for the PHY master
      WSTATE_CLOSE: begin
        if (back_off) begin
          state_nxt = WSTATE_IDLE;
        end else if (!req_r.valid) begin
          if (open_ranks != '0) begin
            req_nxt = '0;
            req_nxt.valid = 1'b1;
            req_nxt.cmd = CMD_PREA;
            req_nxt.cs = MAX_RANKS'(1) << close_rank;
            req_nxt.prio = MPRI_WINDOW;
          end else begin
            settle_nxt = DRAIN_W'(QUIET_CYCLES);
            state_nxt  = WSTATE_QUIET;
          end
        end
      end

      WSTATE_QUIET: begin
        if (back_off) begin
          state_nxt = WSTATE_IDLE;
        end else if ((settle_r == '0) && i_chan_status.inflight_empty) begin
          state_nxt = WSTATE_GRANT;
        end
      end

      // Hand the channel over
      WSTATE_GRANT: begin
        length_nxt = length_sum[LENGTH_W] ? '1 : length_sum[LENGTH_W-1:0];
        if (kind_r == WINDOW_CTRLUPD) begin
          if (length_r + 1'b1 >= limit) begin
            state_nxt = WSTATE_END;
          end
        end else if (!phy_holds) begin
          state_nxt = WSTATE_END;
        end else if (length_r >= limit) begin
          // Take the channel back from a PHY that holds on past its limit
          overrun_nxt = 1'b1;
          state_nxt = WSTATE_END;
          if (kind_r == WINDOW_PHYUPD) begin
            phyupd_ignore_nxt = 1'b1;
          end else begin
            master_ignore_nxt = 1'b1;
          end
        end
      end

      // Wait for the PHY to release its side
      WSTATE_END: begin
        if (kind_r != WINDOW_CTRLUPD) begin
          state_nxt = WSTATE_IDLE;
        end else if (!i_ctrlupd_ack) begin
          state_nxt = WSTATE_IDLE;
        end else if ((i_cfg.timeout != '0) && (end_ticks_r >= TIMEOUT_W'(i_cfg.timeout))) begin
          overrun_nxt = 1'b1;
          state_nxt   = WSTATE_IDLE;
        end else begin
          end_ticks_nxt = end_ticks_r + TIMEOUT_W'(i_ref_ticks);
        end
      end

      // PHY master inside a switch, granted once the switch has quiesced
      WSTATE_SWITCH: begin
        if (!i_phymstr_req || !i_switch_busy) begin
          state_nxt = WSTATE_IDLE;
        end else if (i_switch_quiet) begin
          in_switch_nxt = 1'b1;
          state_nxt = WSTATE_GRANT;
        end
      end

      default: begin
        state_nxt = WSTATE_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WSTATE_IDLE;
      kind_r <= WINDOW_PHYUPD;
      in_switch_r <= 1'b0;
      settle_r <= '0;
      length_r <= '0;
      phyupd_ignore_r <= 1'b0;
      master_ignore_r <= 1'b0;
      overrun_r <= 1'b0;
      phyupd_wait_r <= '0;
      master_wait_r <= '0;
      ctrlupd_wait_r <= '0;
      late_r <= 1'b0;
      gap_r <= GAP_W'(GAP_CYCLES);
      end_ticks_r <= '0;
      defer_r <= '0;
      interval_r <= '0;
      ctrlupd_due_r <= 1'b0;
      req_r <= '0;
    end else begin
      state_r <= state_nxt;
      kind_r <= kind_nxt;
      in_switch_r <= in_switch_nxt;
      settle_r <= settle_nxt;
      length_r <= length_nxt;
      phyupd_ignore_r <= phyupd_ignore_nxt;
      master_ignore_r <= master_ignore_nxt;
      overrun_r <= overrun_nxt;
      phyupd_wait_r <= phyupd_wait_nxt;
      master_wait_r <= master_wait_nxt;
      ctrlupd_wait_r <= ctrlupd_wait_nxt;
      late_r <= late_nxt;
      gap_r <= gap_nxt;
      end_ticks_r <= end_ticks_nxt;
      defer_r <= defer_nxt;
      interval_r <= interval_nxt;
      ctrlupd_due_r <= ctrlupd_due_nxt;
      req_r <= req_nxt;
    end
  end

  // Outputs
  assign o_phyupd_ack = (state_r == WSTATE_GRANT) && (kind_r == WINDOW_PHYUPD);
  assign o_phymstr_ack = (state_r == WSTATE_GRANT) && (kind_r == WINDOW_MASTER);
  assign o_ctrlupd_req = (state_r == WSTATE_GRANT) && (kind_r == WINDOW_CTRLUPD);
  assign o_pay_refresh = (state_r == WSTATE_PAY);
  assign o_hold_queue = holding;
  assign o_pause = o_hold_queue;
  assign o_wake = (state_r == WSTATE_CLOSE) ? RANK_MASK : '0;
  assign o_req = req_r;
  // Inside a switch the window claims the channel as soon as the switch is
  // quiet, a cycle before its grant, so that the switch waits for it. Before
  // that the flag stays low, so the switch can still precharge and enter
  // self-refresh.
  assign o_window_busy = (state_r inside {WSTATE_GRANT, WSTATE_END})
      || ((state_r == WSTATE_SWITCH) && i_switch_quiet);
  assign o_overrun = overrun_r;
  assign o_overrun_kind = kind_r;
  assign o_window_late = late_r;

`ifndef SYNTHESIS
  logic grant_any;
  logic grant_d;

  assign grant_any = o_phyupd_ack || o_phymstr_ack || o_ctrlupd_req;

  always_ff @(posedge i_clk) begin
    grant_d <= grant_any;
  end

  // A maintenance request stays unchanged until it is acknowledged
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req.valid && !i_ack |=> o_req.valid && $stable(o_req))
  else $error("window precharge request dropped or changed before its acknowledge");

  // Data in flight has left before any grant outside a switch
  a_grant_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_any && !grant_d && !in_switch_r |-> o_hold_queue && i_chan_status.inflight_empty)
  else $error("PHY window granted with the queue running or reads in flight");

  // A drain ends only with no data in flight and its least length passed
  a_drain_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WSTATE_DRAIN) && (state_nxt != WSTATE_DRAIN) && !back_off
    |-> (settle_r == '0) && i_chan_status.wdata_empty && i_chan_status.inflight_empty)
  else $error("drain ended with data in flight or too early");

  // A window never outlasts its limit while the PHY holds on
  a_taken_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WSTATE_GRANT) && (kind_r != WINDOW_CTRLUPD) && (length_r >= limit)
    |=> (state_r != WSTATE_GRANT))
  else $error("PHY window kept past its limit");

  // A window inside a switch counts the divider of its point each cycle
  a_switch_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WSTATE_GRANT) && in_switch_r && (state_nxt == WSTATE_GRANT)
    |=> (length_r == ($past(length_r) + (LENGTH_W'(1) << $past(i_point))))
      || (length_r == '1))
  else $error("PHY master window inside a switch counted at the wrong rate");

  // An ignored request starts no window
  a_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WSTATE_IDLE) && (state_nxt != WSTATE_IDLE)
    |-> !((kind_nxt == WINDOW_PHYUPD) && phyupd_ignore_r) && !((kind_nxt == WINDOW_MASTER) && master_ignore_r))
  else $error("window started for an ignored request");

  // A PHY master outside a switch finds every bank closed
  a_master_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_phymstr_ack && !grant_d && !in_switch_r |-> open_ranks == '0)
  else $error("PHY master granted with a bank open");

  // One window at a time
  a_one_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({o_phyupd_ack, o_phymstr_ack, o_ctrlupd_req}))
  else $error("two PHY windows granted at once");

  // A granted window counts as busy for the switch
  a_grant_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_any |-> o_window_busy)
  else $error("PHY window granted without the busy flag");

  // A late window is one that still waits for its grant
  a_late_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_window_late |-> !grant_any && ((kind_r != WINDOW_CTRLUPD) || (ctrlupd_wait_r != '0))
      && (state_r inside {WSTATE_PAY, WSTATE_DRAIN, WSTATE_CLOSE, WSTATE_QUIET}))
  else $error("window flagged late outside its wait for the grant");

  // A PHY request that has waited its response time while paying is late
  a_late_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WSTATE_PAY) && (kind_r == WINDOW_PHYUPD) && phyupd_req
      && (phyupd_wait_r >= i_cfg.response) && $stable(i_cfg.response) |-> o_window_late)
  else $error("PHY update past its response time not flagged late");

  // A forced controller update starts once no other window or switch goes first
  a_forced_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctrlupd_forced && (state_r == WSTATE_IDLE) && i_enable && !i_switch_busy && !phyupd_req
      && !(master_req && defer_done) && gap_done
    |=> (state_r == WSTATE_PAY) && (kind_r == WINDOW_CTRLUPD))
  else $error("forced controller update not started");

  // A forced controller update never gives up for audio
  a_forced_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WSTATE_PAY) && (kind_r == WINDOW_CTRLUPD) && ctrlupd_forced && !back_off
    |=> (state_r != WSTATE_IDLE))
  else $error("forced controller update gave up");

  // A forced controller update that has waited its response time while paying is late
  a_forced_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WSTATE_PAY) && (kind_r == WINDOW_CTRLUPD) && (ctrlupd_wait_r != '0)
      && (ctrlupd_wait_r >= i_cfg.response) && $stable(i_cfg.response) |-> o_window_late)
  else $error("forced controller update past its response time not flagged late");

  // A controller update never starts within the gap after another window
  a_update_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WSTATE_PAY) && (kind_r == WINDOW_CTRLUPD) && !$past(state_r == WSTATE_PAY)
    |-> $past(gap_r) >= GAP_W'(GAP_CYCLES))
  else $error("controller update started within the gap after a window");

  // No window before initialization completes
  a_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> state_r == WSTATE_IDLE)
  else $error("PHY window started before initialization completed");
`endif

endmodule
