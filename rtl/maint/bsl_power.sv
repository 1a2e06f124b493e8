// Rank power states

module bsl_power
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_power_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Settings and reference time
  input  power_cfg_t                             i_cfg,
  input  logic        [3:0]                      i_ref_ticks,
  input  logic                                   i_enable,

  // Power-up: raise CKE of every rank
  input  logic                                   i_cke_req,
  output logic                                   o_cke_done,

  // Activity and wake requests
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] i_bank_queued,
  input  logic        [MAX_RANKS-1:0]            i_rank_busy,
  input  logic                                   i_audio_wake,
  input  logic        [MAX_RANKS-1:0]            i_wake,

  // Self-refresh for a switch
  input  logic                                   i_sr_enter,
  input  logic                                   i_sr_exit,
  output logic                                   o_all_sr,

  // Refresh coordination
  input  logic        [MAX_RANKS-1:0]            i_round_done,
  output logic        [MAX_RANKS-1:0]            o_sr_want,
  output logic        [MAX_RANKS-1:0]            o_rank_sr,
  output logic        [MAX_RANKS-1:0]            o_srx,

  // Scheduler
  output logic        [MAX_RANKS-1:0]            o_rank_awake,
  output maint_req_t                             o_req,
  input  logic                                   i_ack,

  output power_status_t                          o_status
);

  localparam logic [MAX_RANKS-1:0] RANK_MASK = MAX_RANKS'((1 << NUM_RANKS) - 1);
  localparam int PD_IDLE_W = $bits(POWER_CFG_DEFAULT.pd_idle);
  localparam int SR_IDLE_W = $bits(POWER_CFG_DEFAULT.sr_idle);

  rank_state_e [MAX_RANKS-1:0]                 state_r;
  rank_state_e [MAX_RANKS-1:0]                 state_nxt;
  logic        [MAX_RANKS-1:0][PD_IDLE_W-1:0]  pd_count_r;
  logic        [MAX_RANKS-1:0][PD_IDLE_W-1:0]  pd_count_nxt;
  logic        [MAX_RANKS-1:0][SR_IDLE_W-1:0]  sr_count_r;
  logic        [MAX_RANKS-1:0][SR_IDLE_W-1:0]  sr_count_nxt;
  maint_req_t                                  req_r;
  maint_req_t                                  req_nxt;
  logic                                        req_sr_r;
  logic                                        req_exit_r;
  logic                                        switch_hold_r;
  logic                                        switch_hold_nxt;
  logic                                        cke_done_r;
  logic                                        cke_done_nxt;

  logic        [MAX_RANKS-1:0]                 traffic;
  logic        [MAX_RANKS-1:0]                 wake_any;
  logic        [MAX_RANKS-1:0]                 quiet;
  logic        [MAX_RANKS-1:0]                 pd_due;
  logic        [MAX_RANKS-1:0]                 sr_due;
  logic        [MAX_RANKS-1:0]                 in_sr;
  logic        [MAX_RANKS-1:0]                 in_off;
  logic                                        switch_entry;
  logic                                        idle_ok;
  logic                                        sre_ok;
  logic        [MAX_RANKS-1:0]                 offer_valid;
  cmd_e        [MAX_RANKS-1:0]                 offer_cmd;
  maint_prio_e [MAX_RANKS-1:0]                 offer_prio;
  maint_req_t                                  pick;
  logic                                        entry_acked;
  logic                                        late_wake;

  // Decode rank activity
  //
  // While the unit is disabled only a maintenance request wakes a rank. The
  // queue is held then, and a switch may stretch the clock at any time, so
  // an exit for traffic could land inside the stretch.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      traffic[r] = (|i_bank_queued[r]) || i_rank_busy[r] || i_audio_wake;
      wake_any[r] = i_wake[r] || (i_enable && ((|i_bank_queued[r]) || i_audio_wake));
      quiet[r] = !traffic[r] && !i_wake[r];
      pd_due[r] = i_cfg.pd_enable && (pd_count_r[r] >= i_cfg.pd_idle);
      sr_due[r] = i_cfg.sr_enable && (sr_count_r[r] >= i_cfg.sr_idle);
      in_sr[r] = (r < NUM_RANKS) && (state_r[r] == RANK_SR);
      in_off[r] = (r < NUM_RANKS) && (state_r[r] == RANK_OFF);
    end
    switch_entry = switch_hold_r || i_sr_enter;
    idle_ok = i_enable && !switch_entry;
  end

  // Count idle time per rank
  //
  // The power-down timer restarts on any wake, so a rank that was woken for
  // a refresh waits the full idle time again. The self-refresh timer
  // restarts only on traffic, so a rank that leaves power-down for its own
  // refresh round can enter self-refresh as soon as the round is done.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic [SR_IDLE_W:0] sr_sum;
      sr_sum = '0;
      pd_count_nxt[r] = pd_count_r[r];
      sr_count_nxt[r] = sr_count_r[r];

      if ((state_r[r] != RANK_AWAKE) || !quiet[r] || !idle_ok) begin
        pd_count_nxt[r] = '0;
      end else if (pd_count_r[r] != '1) begin
        pd_count_nxt[r] = pd_count_r[r] + PD_IDLE_W'(1);
      end

      if (!(state_r[r] inside {RANK_AWAKE, RANK_PD}) || traffic[r] || !idle_ok) begin
        sr_count_nxt[r] = '0;
      end else begin
        sr_sum = {1'b0, sr_count_r[r]} + (SR_IDLE_W + 1)'(i_ref_ticks);
        sr_count_nxt[r] = sr_sum[SR_IDLE_W] ? '1 : sr_sum[SR_IDLE_W-1:0];
      end
    end
  end

  // Ask for a refresh round before self-refresh
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_sr_want[r] = (r < NUM_RANKS) && (state_r[r] inside {RANK_AWAKE, RANK_PD})
          && !i_round_done[r] && (switch_entry || (idle_ok && sr_due[r]));
    end
  end

  // Offer one command per rank
  //
  // An SRE is offered only in a cycle without a reference tick. The refresh
  // unit can drop i_round_done in the cycle after a tick, and the request
  // formed now is decided in that cycle.
  always_comb begin
    sre_ok = (i_ref_ticks == '0);
    for (int r = 0; r < MAX_RANKS; r++) begin
      offer_valid[r] = 1'b0;
      offer_cmd[r] = CMD_NOP;
      offer_prio[r] = MPRI_ENTRY;
      if (r < NUM_RANKS) begin
        case (state_r[r])
          RANK_PD: begin
            offer_valid[r] = 1'b1;
            offer_cmd[r] = CMD_PDX;
            if (switch_entry) begin
              offer_prio[r] = MPRI_HOLD;
            end else if (wake_any[r]) begin
              offer_prio[r] = MPRI_EXIT;
            end else begin
              offer_valid[r] = idle_ok && quiet[r] && sr_due[r];
            end
          end
          RANK_SR: begin
            offer_valid[r] = wake_any[r] && !switch_entry;
            offer_cmd[r] = CMD_SRX;
            offer_prio[r] = MPRI_EXIT;
          end
          RANK_AWAKE: begin
            if (switch_entry) begin
              offer_valid[r] = i_round_done[r] && sre_ok;
              offer_cmd[r] = CMD_SRE;
              offer_prio[r] = MPRI_HOLD;
            end else if (idle_ok && quiet[r] && sr_due[r]) begin
              offer_valid[r] = i_round_done[r] && sre_ok;
              offer_cmd[r] = CMD_SRE;
            end else if (idle_ok && quiet[r] && pd_due[r]) begin
              offer_valid[r] = 1'b1;
              offer_cmd[r] = CMD_PDE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Pick the highest offer, lowest rank first
  always_comb begin
    pick = '0;
    for (int r = MAX_RANKS - 1; r >= 0; r--) begin
      if (offer_valid[r] && (!pick.valid || (offer_prio[r] >= pick.prio))) begin
        pick.valid = 1'b1;
        pick.cmd = offer_cmd[r];
        pick.cs = MAX_RANKS'(1) << r;
        pick.prio = offer_prio[r];
      end
    end

    // Leave the switch's self-refresh with every rank at once
    if (switch_hold_r && i_sr_exit && (in_sr != '0)) begin
      pick = '0;
      pick.valid = 1'b1;
      pick.cmd = CMD_SRX;
      pick.cs = in_sr;
      pick.prio = MPRI_HOLD;
    end

    // Raise CKE of every rank at power-up
    if (i_cke_req && (in_off != '0)) begin
      pick = '0;
      pick.valid = 1'b1;
      pick.cmd = CMD_PDX;
      pick.cs = in_off;
      pick.prio = MPRI_EXIT;
    end
  end

  // Hold the request register
  //
  // Exits and the switch's PDX wait for their acknowledge. An entry, the
  // switch's SRE included, is offered again every cycle, so it is withdrawn
  // as soon as the rank has work or its round is no longer done. A
  // wake in the cycle in which an entry is decided is too late to withdraw
  // it, so the exit of that rank is requested straight away. A switch
  // withdraws a wake exit from self-refresh, because the rank must stay in
  // self-refresh for the switch.
  always_comb begin
    entry_acked = i_ack && (req_r.cmd inside {CMD_SRE, CMD_PDE}) && (req_r.prio == MPRI_ENTRY);
    late_wake = (|(req_r.cs & wake_any)) && !switch_entry;
    if (i_ack) begin
      req_nxt = '0;
      if (entry_acked && late_wake) begin
        req_nxt.valid = 1'b1;
        req_nxt.cmd = (req_r.cmd == CMD_SRE) ? CMD_SRX : CMD_PDX;
        req_nxt.cs = req_r.cs;
        req_nxt.prio = MPRI_EXIT;
      end
    end else if (req_r.valid && (req_r.prio >= MPRI_EXIT) && (req_r.cmd != CMD_SRE)
        && !(switch_entry && (req_r.cmd == CMD_SRX) && (req_r.prio == MPRI_EXIT))) begin
      req_nxt = req_r;
    end else begin
      req_nxt = pick;
    end
  end

  // Apply decided commands
  always_comb begin
    state_nxt = state_r;
    o_srx = '0;
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (i_ack && req_r.cs[r]) begin
        case (req_r.cmd)
          CMD_PDE: state_nxt[r] = RANK_PD;
          CMD_SRE: state_nxt[r] = RANK_SR;
          CMD_PDX: state_nxt[r] = RANK_AWAKE;
          CMD_SRX: begin
            state_nxt[r] = RANK_AWAKE;
            o_srx[r] = 1'b1;
          end
          default: begin
          end
        endcase
      end
    end

    cke_done_nxt = cke_done_r || (i_ack && (req_r.cmd == CMD_PDX) && ((in_off & ~req_r.cs) == '0)
        && (in_off != '0));

    // Keep the switch's self-refresh until its exit
    switch_hold_nxt = switch_hold_r;
    if (i_sr_enter) begin
      switch_hold_nxt = 1'b1;
    end else if (i_ack && (req_r.cmd == CMD_SRX) && (req_r.prio == MPRI_HOLD)) begin
      switch_hold_nxt = 1'b0;
    end else if (switch_hold_r && i_sr_exit && (in_sr == '0)) begin
      switch_hold_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {MAX_RANKS{RANK_OFF}};
      pd_count_r <= '0;
      sr_count_r <= '0;
      req_r <= '0;
      req_sr_r <= 1'b0;
      req_exit_r <= 1'b0;
      switch_hold_r <= 1'b0;
      cke_done_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      pd_count_r <= pd_count_nxt;
      sr_count_r <= sr_count_nxt;
      req_r <= req_nxt;
      req_sr_r <= req_nxt.cmd inside {CMD_SRE, CMD_SRX};
      req_exit_r <= req_nxt.cmd inside {CMD_SRX, CMD_PDX};
      switch_hold_r <= switch_hold_nxt;
      cke_done_r <= cke_done_nxt;
    end
  end

  // Drive the outputs
  always_comb begin
    o_rank_sr = in_sr;
    o_all_sr = ((in_sr & RANK_MASK) == RANK_MASK) && !(req_r.valid && (req_r.cmd == CMD_SRX));
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_rank_awake[r] = (r < NUM_RANKS) && (state_r[r] == RANK_AWAKE);
      o_status.power_down[r] = (r < NUM_RANKS) && (state_r[r] inside {RANK_OFF, RANK_PD});
    end
    o_status.self_refresh = in_sr;
  end

  assign o_cke_done = cke_done_r;

  // Rebuild the command from two flags
  //
  // The scheduler decodes the command of every request into its candidate
  // and bank blocks ahead of the pick. Driving it from two flags, which can
  // only name the four power commands, keeps the decodes of the other
  // commands off that path. The command means nothing while no request is up.
  always_comb begin
    o_req = req_r;
    case ({req_sr_r, req_exit_r})
      2'b00: o_req.cmd = CMD_PDE;
      2'b01: o_req.cmd = CMD_PDX;
      2'b10: o_req.cmd = CMD_SRE;
      default: o_req.cmd = CMD_SRX;
    endcase
  end

`ifndef SYNTHESIS
  // Assertions
  function automatic logic ranks_in(logic [MAX_RANKS-1:0] cs, rank_state_e [MAX_RANKS-1:0] states,
                                    rank_state_e want);
    logic ok;
    ok = 1'b1;
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (cs[r] && (states[r] != want)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  a_request_flags: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r.valid |-> (o_req.cmd == req_r.cmd));
  a_ack_has_request: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ack |-> o_req.valid);
  a_exit_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_req.valid && !i_ack && (o_req.prio >= MPRI_EXIT) && (o_req.cmd != CMD_SRE)
      && !(switch_entry && (o_req.cmd == CMD_SRX) && (o_req.prio == MPRI_EXIT)))
      |=> (o_req == $past(o_req)));
  a_request_ranks: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req.valid |-> ((o_req.cs != '0) && ((o_req.cs & ~RANK_MASK) == '0)));
  a_entry_one_rank: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_req.valid && (o_req.cmd inside {CMD_SRE, CMD_PDE})) |-> $onehot(o_req.cs));
  a_entry_awake: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_req.valid && (o_req.cmd inside {CMD_SRE, CMD_PDE})) |-> ranks_in(o_req.cs, state_r, RANK_AWAKE));
  a_srx_in_sr: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_req.valid && (o_req.cmd == CMD_SRX)) |-> ranks_in(o_req.cs, state_r, RANK_SR));
  a_pdx_asleep: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_req.valid && (o_req.cmd == CMD_PDX))
      |-> (ranks_in(o_req.cs, state_r, RANK_PD) || ranks_in(o_req.cs, state_r, RANK_OFF)));
  a_sre_round_done: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_req.valid && (o_req.cmd == CMD_SRE)) |-> ((o_req.cs & ~i_round_done) == '0));
  a_power_up_first: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_req.valid && !o_cke_done) |-> ((o_req.cmd == CMD_PDX) && (o_req.cs == RANK_MASK)));
  a_awake_after_power_up: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rank_awake != '0) |-> o_cke_done);
  a_switch_stays_asleep: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (switch_hold_r && o_req.valid && (o_req.cmd == CMD_SRX)) |-> (o_req.prio == MPRI_HOLD));
  a_all_sr: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_all_sr |-> ((o_rank_sr & RANK_MASK) == RANK_MASK));
`endif

endmodule
