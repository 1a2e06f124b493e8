// Switch and initialization control, unit status

module bsl_regs_control
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_regs_pkg::*;
#(
    parameter int NUM_CHANNELS = 1,
    parameter int NUM_RANKS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  index_t     i_index,
    input  logic       i_pwrite,
    input  reg_write_t i_write,
    output logic       o_hit,
    output logic       o_read_only,
    output logic       o_refuse,
    output word_t      o_rdata,

    // Commands
    output logic               o_init_start,
    output logic               o_switch_start,
    output logic [POINT_W-1:0] o_switch_target,

    // Status
    input  refresh_status_t [NUM_CHANNELS-1:0] i_refresh_status,
    input  power_status_t   [NUM_CHANNELS-1:0] i_power_status,
    input  freq_status_t                       i_freq_status,
    input  init_status_t                       i_init_status,
    output logic                               o_switch_done,
    output logic                               o_init_done
);

  localparam int SWITCH_START_BIT = 8;
  localparam int INIT_START_BIT = 0;
  localparam int CHANNEL_W = $clog2(MAX_CHANNELS);
  localparam int REF_STATUS_LSB = CHANNEL_W + RANK_W;
  localparam int CHANNEL_STRIDE = 8;
  localparam int SELF_REFRESH_LSB = 4;

  // The switch unit raises its busy flag a cycle or two after the start, so
  // the start is held as busy for this many cycles to refuse a second start
  // in the gap.
  localparam int PENDING_CYCLES = 3;
  localparam int PENDING_W = $clog2(PENDING_CYCLES + 1);

  // Registers
  logic                 switch_start_r;
  logic [  POINT_W-1:0] switch_target_r;
  logic [PENDING_W-1:0] pending_r;
  logic                 switch_active_r;
  logic                 init_start_r;
  logic                 init_started_r;
  logic                 init_end_r;

  logic                 switch_start_nxt;
  logic [  POINT_W-1:0] switch_target_nxt;
  logic [PENDING_W-1:0] pending_nxt;
  logic                 switch_active_nxt;
  logic                 init_start_nxt;
  logic                 init_started_nxt;

  // Decode the refresh status of a channel and rank
  function automatic logic ref_status_hit(index_t index);
    return (index >> REF_STATUS_LSB) == (word_index(REF_STATUS_BASE) >> REF_STATUS_LSB);
  endfunction

  logic [CHANNEL_W-1:0] status_channel;
  logic [   RANK_W-1:0] status_rank;

  assign status_channel = i_index[RANK_W+:CHANNEL_W];
  assign status_rank = i_index[RANK_W-1:0];

  // Count a start as busy until the switch unit shows its own flag
  logic switch_busy;
  logic init_end;

  assign switch_busy = i_freq_status.busy || pending_r != '0;
  assign init_end = i_init_status.done || i_init_status.failed;

  // Gather the status words
  word_t switch_word;
  word_t init_word;
  word_t power_word;
  word_t refresh_word;

  always_comb begin
    switch_word = '0;
    switch_word[0] = switch_busy;
    switch_word[4+:POINT_W] = i_freq_status.point;
    switch_word[8+:POINT_W] = i_freq_status.target;
    switch_word[19:16] = i_freq_status.step;

    init_word = '0;
    init_word[0] = i_init_status.busy;
    init_word[1] = i_init_status.done;
    init_word[2] = i_init_status.failed;
    init_word[11:8] = i_init_status.step;
    init_word[16+:TRAIN_STEP_W] = i_init_status.train_step;

    power_word = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        power_word[CHANNEL_STRIDE*c+r] = i_power_status[c].power_down[r];
        power_word[CHANNEL_STRIDE*c+SELF_REFRESH_LSB+r] = i_power_status[c].self_refresh[r];
      end
    end

    refresh_word = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (status_channel == CHANNEL_W'(c) && status_rank == RANK_W'(r)) begin
          refresh_word[DEBT_W-1:0] = i_refresh_status[c].debt[r];
          refresh_word[10:8] = i_refresh_status[c].shift[r];
          refresh_word[16+:MR_DATA_W] = i_refresh_status[c].temperature[r];
        end
      end
    end
  end

  // Select the read word
  always_comb begin
    o_hit = 1'b1;
    o_read_only = 1'b1;
    o_rdata = '0;
    case (i_index)
      ADDR_SWITCH_CTRL: o_read_only = 1'b0;
      ADDR_INIT_CTRL: o_read_only = 1'b0;
      ADDR_SWITCH_STATUS: o_rdata = switch_word;
      ADDR_INIT_STATUS: o_rdata = init_word;
      ADDR_POWER_STATUS: o_rdata = power_word;
      default: begin
        if (ref_status_hit(i_index)) begin
          o_rdata = refresh_word;
        end else begin
          o_hit = 1'b0;
        end
      end
    endcase
  end

  // Refuse a start that the controller cannot take, judged in the setup phase
  word_t written;
  logic  switch_request;
  logic  init_request;

  assign written = i_write.data & i_write.mask;
  assign switch_request = i_pwrite && i_index == ADDR_SWITCH_CTRL && written[SWITCH_START_BIT];
  assign init_request = i_pwrite && i_index == ADDR_INIT_CTRL && written[INIT_START_BIT];
  assign o_refuse = (switch_request && (switch_busy || !i_init_status.done)) ||
      (init_request && init_started_r);

  // Issue the start pulses
  always_comb begin
    switch_start_nxt = 1'b0;
    switch_target_nxt = switch_target_r;
    switch_active_nxt = switch_active_r && switch_busy;
    pending_nxt = (pending_r != '0) ? pending_r - 1'b1 : '0;
    init_start_nxt = 1'b0;
    init_started_nxt = init_started_r;

    if (i_write.valid && i_write.index == ADDR_SWITCH_CTRL && written[SWITCH_START_BIT]) begin
      switch_start_nxt = 1'b1;
      switch_target_nxt = written[POINT_W-1:0];
      switch_active_nxt = 1'b1;
      pending_nxt = PENDING_W'(PENDING_CYCLES);
    end
    if (i_write.valid && i_write.index == ADDR_INIT_CTRL && written[INIT_START_BIT]) begin
      init_start_nxt   = 1'b1;
      init_started_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_start_r <= 1'b0;
      switch_target_r <= '0;
      pending_r <= '0;
      switch_active_r <= 1'b0;
      init_start_r <= 1'b0;
      init_started_r <= 1'b0;
      init_end_r <= 1'b0;
    end else begin
      switch_start_r <= switch_start_nxt;
      switch_target_r <= switch_target_nxt;
      pending_r <= pending_nxt;
      switch_active_r <= switch_active_nxt;
      init_start_r <= init_start_nxt;
      init_started_r <= init_started_nxt;
      init_end_r <= init_end;
    end
  end

  // Outputs
  assign o_switch_start = switch_start_r;
  assign o_switch_target = switch_target_r;
  assign o_init_start = init_start_r;
  assign o_switch_done = switch_active_r && !switch_busy;

  // Only a started initialization ends, so a unit status that is already set
  // when reset is released raises nothing
  assign o_init_done = init_end && !init_end_r && init_started_r;

`ifndef SYNTHESIS
  // Start pulses last one cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_switch_start |=> !o_switch_start)
  else $error("switch start held longer than one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_start |=> !o_init_start)
  else $error("initialization start held longer than one cycle");

  // A switch starts only after initialization and never on top of another
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_switch_start |-> i_init_status.done && !$past(
      switch_busy
  ))
  else $error("switch started while busy or before initialization");

  // Initialization starts once per reset
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_start |-> !$past(init_started_r))
  else $error("initialization started twice");
`endif

endmodule
