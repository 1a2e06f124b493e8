// Per-channel admission arbiter

module bsl_qos_arb
  import bsl_pkg::*;
#(
    parameter int NUM_PORTS = 2
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input ctrl_cfg_t i_cfg,
    input logic      i_hold_admit,
    input logic      i_hold_best_effort,

    // Port heads for this channel
    input  logic   [NUM_PORTS-1:0] i_piece_valid,
    input  piece_t [NUM_PORTS-1:0] i_piece,
    output logic   [NUM_PORTS-1:0] o_piece_take,
    input  logic   [NUM_PORTS-1:0] i_wbeat_valid,
    input  wbeat_t [NUM_PORTS-1:0] i_wbeat,
    input  logic                   i_audio_pending,
    output logic   [     QIDX_W:0] o_rt_space,

    // Queue
    input  logic   [QIDX_W:0] i_q_free_count,
    input  logic   [QIDX_W:0] i_q_audio_count,
    output logic              o_admit_valid,
    output admit_t            o_admit,

    // Write data buffer
    input  logic                     i_wdb_free_valid,
    input  logic       [WSLOT_W-1:0] i_wdb_free_slot,
    output logic                     o_wdb_alloc,
    output wdb_write_t               o_wdb_write
);

  localparam int COUNT_W = QIDX_W + 1;
  localparam int WEIGHT_W = 4;
  localparam int STARVE_W = 10;
  localparam int FIRST_BE_PORT = RT_PORT + 1;
  localparam int LAST_BE_PORT = NUM_PORTS - 1;
  localparam logic [NUM_PORTS-1:0] BE_PORTS = ~(NUM_PORTS'(1) << RT_PORT);

  // Lowest set bit of a request vector
  function automatic logic [NUM_PORTS-1:0] lowest_one(logic [NUM_PORTS-1:0] vec);
    logic [NUM_PORTS-1:0] onehot;
    logic                 found;
    onehot = '0;
    found  = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (vec[p] && !found) begin
        onehot[p] = 1'b1;
        found     = 1'b1;
      end
    end
    return onehot;
  endfunction

  function automatic logic [PORT_W-1:0] port_index(logic [NUM_PORTS-1:0] onehot);
    logic [PORT_W-1:0] index;
    index = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (onehot[p]) begin
        index = index | PORT_W'(p);
      end
    end
    return index;
  endfunction

  // Ports at or above the given one, in rotation order
  function automatic logic [NUM_PORTS-1:0] rotation_mask(logic [PORT_W-1:0] port);
    logic [NUM_PORTS-1:0] mask;
    for (int p = 0; p < NUM_PORTS; p++) begin
      mask[p] = (PORT_W'(p) >= port);
    end
    return mask & BE_PORTS;
  endfunction

  function automatic logic [PORT_W-1:0] next_port(logic [PORT_W-1:0] port);
    return (port >= PORT_W'(LAST_BE_PORT)) ? PORT_W'(FIRST_BE_PORT) : port + 1'b1;
  endfunction

  // A weight of 0 acts as 1
  function automatic logic [WEIGHT_W-1:0] port_weight(logic [MAX_PORTS-1:0][WEIGHT_W-1:0] weights,
                                                      logic [PORT_W-1:0] port);
    logic [WEIGHT_W-1:0] weight;
    weight = weights[port];
    return (weight == '0) ? WEIGHT_W'(1) : weight;
  endfunction

  // Registers
  logic                                     admit_valid_r;
  admit_t                                   admit_r;
  logic       [  COUNT_W-1:0]               rt_space_r;
  logic       [   PORT_W-1:0]               turn_r;
  logic       [NUM_PORTS-1:0]               turn_mask_r;
  logic       [ WEIGHT_W-1:0]               credit_r;
  logic       [NUM_PORTS-1:0]               urgent_r;
  logic       [NUM_PORTS-1:0][STARVE_W-1:0] wait_r;
  logic                                     stream_active_r;
  logic                                     stream_busy_r;
  logic       [NUM_PORTS-1:0]               stream_sel_r;
  logic       [  WSLOT_W-1:0]               stream_slot_r;
  logic       [   BEAT_W-1:0]               stream_beat_r;
  logic       [   BEAT_W-1:0]               stream_last_r;
  wdb_write_t                               wdb_write_r;

  logic                                     admit_valid_nxt;
  admit_t                                   admit_nxt;
  logic       [  COUNT_W-1:0]               rt_space_nxt;
  logic       [   PORT_W-1:0]               turn_nxt;
  logic       [NUM_PORTS-1:0]               turn_mask_nxt;
  logic       [ WEIGHT_W-1:0]               credit_nxt;
  logic       [NUM_PORTS-1:0]               urgent_nxt;
  logic       [NUM_PORTS-1:0][STARVE_W-1:0] wait_nxt;
  logic                                     stream_active_nxt;
  logic                                     stream_busy_nxt;
  logic       [NUM_PORTS-1:0]               stream_sel_nxt;
  logic       [  WSLOT_W-1:0]               stream_slot_nxt;
  logic       [   BEAT_W-1:0]               stream_beat_nxt;
  logic       [   BEAT_W-1:0]               stream_last_nxt;
  wdb_write_t                               wdb_write_nxt;

  // Count queue space
  logic       [  COUNT_W-1:0]               space;
  logic                                     audio_space_ok;
  logic                                     be_space_ok;

  assign space = i_q_free_count - COUNT_W'(admit_valid_r);
  assign audio_space_ok = (space != '0);
  assign be_space_ok = (space > COUNT_W'(i_cfg.rt_reserved));

  // Find the heads that can go
  logic                 write_open;
  logic [NUM_PORTS-1:0] head_ok;
  logic                 audio_take;
  logic                 be_open;

  assign write_open = i_wdb_free_valid && !stream_busy_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      head_ok[p] = i_piece_valid[p] && (!i_piece[p].write || write_open);
    end
  end

  // Take nothing in reset, even from a head that a port still drives
  assign audio_take = i_rst_n && !i_hold_admit && audio_space_ok && head_ok[RT_PORT];
  assign be_open = i_rst_n && !i_hold_admit && !i_hold_best_effort && !i_audio_pending && be_space_ok && !audio_take;

  // Pick urgent heads first, then rotate from the turn port
  logic [NUM_PORTS-1:0] be_req;
  logic [NUM_PORTS-1:0] urgent_req;
  logic [NUM_PORTS-1:0] class_req;
  logic [NUM_PORTS-1:0] turn_req;
  logic [NUM_PORTS-1:0] be_grant;
  logic [NUM_PORTS-1:0] take;

  assign be_req = head_ok & BE_PORTS;
  assign urgent_req = be_req & urgent_r;
  assign class_req = (urgent_req != '0) ? urgent_req : be_req;
  assign turn_req = class_req & turn_mask_r;
  assign be_grant = lowest_one((turn_req != '0) ? turn_req : class_req);

  always_comb begin
    take = '0;
    if (audio_take) begin
      take[RT_PORT] = 1'b1;
    end else if (be_open) begin
      take = be_grant;
    end
  end

  // Select the taken piece
  logic   any_take;
  piece_t take_piece;

  assign any_take = (take != '0);

  always_comb begin
    take_piece = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (take[p]) begin
        take_piece = take_piece | i_piece[p];
      end
    end
  end

  // Register the admission and the space left
  always_comb begin
    admit_valid_nxt = any_take;
    admit_nxt = admit_r;
    if (any_take) begin
      admit_nxt.piece = take_piece;
      admit_nxt.piece.urgent = |(take & urgent_r);
      admit_nxt.wslot = i_wdb_free_slot;
    end
    rt_space_nxt = space - COUNT_W'(any_take);
  end

  // Advance the weighted round-robin turn
  logic [  PORT_W-1:0] be_port;
  logic [WEIGHT_W-1:0] be_remaining;
  logic [  PORT_W-1:0] be_next;

  assign be_port = port_index(be_grant);
  assign be_remaining = (be_port == turn_r) ? credit_r : port_weight(i_cfg.qos_weight, be_port);
  assign be_next = next_port(be_port);

  always_comb begin
    turn_nxt = turn_r;
    turn_mask_nxt = turn_mask_r;
    credit_nxt = credit_r;
    if (be_open && be_grant != '0) begin
      if (be_remaining <= WEIGHT_W'(1)) begin
        turn_nxt = be_next;
        turn_mask_nxt = rotation_mask(be_next);
        credit_nxt = port_weight(i_cfg.qos_weight, be_next);
      end else begin
        turn_nxt = be_port;
        turn_mask_nxt = rotation_mask(be_port);
        credit_nxt = be_remaining - 1'b1;
      end
    end
  end

  // Count the cycles each head waits
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      wait_nxt[p]   = '0;
      urgent_nxt[p] = 1'b0;
      if (BE_PORTS[p] && i_piece_valid[p] && !take[p]) begin
        wait_nxt[p]   = (wait_r[p] == '1) ? wait_r[p] : wait_r[p] + 1'b1;
        urgent_nxt[p] = urgent_r[p] || ({1'b0, wait_r[p]} + 1'b1 >= {1'b0, i_cfg.starve_limit});
      end
    end
  end

  // Track the write stream
  always_comb begin
    stream_active_nxt = stream_active_r;
    stream_sel_nxt = stream_sel_r;
    stream_slot_nxt = stream_slot_r;
    stream_beat_nxt = stream_beat_r;
    stream_last_nxt = stream_last_r;
    if (stream_active_r) begin
      if (stream_beat_r == stream_last_r) begin
        stream_active_nxt = 1'b0;
      end else begin
        stream_beat_nxt = stream_beat_r + 1'b1;
      end
    end
    if (any_take && take_piece.write) begin
      stream_active_nxt = 1'b1;
      stream_sel_nxt = take;
      stream_slot_nxt = i_wdb_free_slot;
      if (take_piece.len64) begin
        stream_beat_nxt = '0;
        stream_last_nxt = BEAT_W'(BEATS_PER_SLOT - 1);
      end else begin
        stream_beat_nxt = {take_piece.addr[0], 1'b0};
        stream_last_nxt = {take_piece.addr[0], 1'b1};
      end
    end
    stream_busy_nxt = stream_active_nxt && stream_beat_nxt != stream_last_nxt;
  end

  // Forward write beats
  logic   stream_beat_valid;
  wbeat_t stream_beat;

  always_comb begin
    stream_beat_valid = 1'b0;
    stream_beat = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (stream_sel_r[p]) begin
        stream_beat_valid = stream_beat_valid | i_wbeat_valid[p];
        stream_beat = stream_beat | i_wbeat[p];
      end
    end
  end

  // Copy data in every cycle, so the stream flag does not fan out to every data bit
  always_comb begin
    wdb_write_nxt.valid = stream_active_r && stream_beat_valid;
    wdb_write_nxt.wslot = stream_slot_r;
    wdb_write_nxt.beat  = stream_beat_r;
    wdb_write_nxt.data  = stream_beat.data;
    wdb_write_nxt.strb  = stream_beat.strb;
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_valid_r <= 1'b0;
      admit_r <= '0;
      rt_space_r <= COUNT_W'(QUEUE_DEPTH);
      turn_r <= PORT_W'(FIRST_BE_PORT);
      turn_mask_r <= rotation_mask(PORT_W'(FIRST_BE_PORT));
      credit_r <= WEIGHT_W'(1);
      urgent_r <= '0;
      wait_r <= '0;
      stream_active_r <= 1'b0;
      stream_busy_r <= 1'b0;
      stream_sel_r <= '0;
      stream_slot_r <= '0;
      stream_beat_r <= '0;
      stream_last_r <= '0;
      wdb_write_r.valid <= 1'b0;
      wdb_write_r.wslot <= '0;
      wdb_write_r.beat <= '0;
    end else begin
      admit_valid_r <= admit_valid_nxt;
      admit_r <= admit_nxt;
      rt_space_r <= rt_space_nxt;
      turn_r <= turn_nxt;
      turn_mask_r <= turn_mask_nxt;
      credit_r <= credit_nxt;
      urgent_r <= urgent_nxt;
      wait_r <= wait_nxt;
      stream_active_r <= stream_active_nxt;
      stream_busy_r <= stream_busy_nxt;
      stream_sel_r <= stream_sel_nxt;
      stream_slot_r <= stream_slot_nxt;
      stream_beat_r <= stream_beat_nxt;
      stream_last_r <= stream_last_nxt;
      wdb_write_r.valid <= wdb_write_nxt.valid;
      wdb_write_r.wslot <= wdb_write_nxt.wslot;
      wdb_write_r.beat <= wdb_write_nxt.beat;
    end
  end

  // Write data has no reset
  always_ff @(posedge i_clk) begin
    wdb_write_r.data <= wdb_write_nxt.data;
    wdb_write_r.strb <= wdb_write_nxt.strb;
  end

  // Outputs
  assign o_piece_take = take;
  assign o_admit_valid = admit_valid_r;
  assign o_admit = admit_r;
  assign o_rt_space = rt_space_r;
  assign o_wdb_alloc = any_take && take_piece.write;
  assign o_wdb_write = wdb_write_r;

  // The reserve is kept from the free count alone
  logic unused_inputs;
  assign unused_inputs = ^{
    i_q_audio_count, i_cfg.wr_high_wm, i_cfg.wr_low_wm, i_cfg.page_idle, i_cfg.age_limit
  };

`ifndef SYNTHESIS
  // Grants
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_piece_take))
  else $error("more than one take in a cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_piece_take & ~i_piece_valid) == '0)
  else $error("take of a port with no head");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_admit |-> o_piece_take == '0)
  else $error("take while admission is held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hold_best_effort |-> (o_piece_take & BE_PORTS) == '0)
  else $error("best-effort take while best-effort admission is held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_audio_pending |-> (o_piece_take & BE_PORTS) == '0)
  else $error("best-effort take while audio is pending");

  // Queue space
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_q_free_count >= COUNT_W'(admit_valid_r))
  else $error("admission without a free entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_piece_take & BE_PORTS) != '0 |-> space > COUNT_W'(i_cfg.rt_reserved))
  else $error("best-effort take into the audio reserve");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rt_space <= COUNT_W'(QUEUE_DEPTH))
  else $error("real-time space above the queue depth");

  // Write data buffer
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wdb_alloc |-> i_wdb_free_valid)
  else $error("write slot taken with none free");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wdb_alloc |-> !stream_active_r || stream_beat_r == stream_last_r)
  else $error("write taken while a stream is in progress");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stream_busy_r == (stream_active_r && stream_beat_r != stream_last_r))
  else $error("stream busy flag out of step with the beat count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_active_r |-> stream_beat_valid)
  else $error("write beat missing from the streaming port");
`endif

endmodule
