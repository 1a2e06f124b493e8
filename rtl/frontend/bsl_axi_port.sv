// AXI4 slave port

module bsl_axi_port
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_axi_port_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RANKS = 1,
  parameter int PORT_ID = 0,
  parameter bit AUDIO = 1'b0
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  addr_map_t                            i_amap,
  input  logic                                 i_fail,
  input  logic                                 i_hold_accept,

  // AXI4 slave
  input  logic                                 i_aw_valid,
  output logic                                 o_aw_ready,
  input  axi_ax_t                              i_aw,
  input  logic                                 i_w_valid,
  output logic                                 o_w_ready,
  input  axi_w_t                               i_w,
  output logic                                 o_b_valid,
  input  logic                                 i_b_ready,
  output axi_b_t                               o_b,
  input  logic                                 i_ar_valid,
  output logic                                 o_ar_ready,
  input  axi_ax_t                              i_ar,
  output logic                                 o_r_valid,
  input  logic                                 i_r_ready,
  output axi_r_t                               o_r,

  // Pieces, one head per channel
  output logic     [NUM_CHANNELS-1:0]          o_piece_valid,
  output piece_t   [NUM_CHANNELS-1:0]          o_piece,
  input  logic     [NUM_CHANNELS-1:0]          i_piece_take,
  output logic                                 o_wbeat_valid,
  output wbeat_t                               o_wbeat,

  // Read data from each channel
  input  rret_t    [NUM_CHANNELS-1:0]          i_rret,

  // Real-time port only
  input  logic     [NUM_CHANNELS-1:0][QIDX_W:0] i_rt_space,
  output logic     [NUM_CHANNELS-1:0]          o_audio_pending,
  output logic     [NUM_CHANNELS-1:0]          o_audio_wake,
  output logic     [NUM_CHANNELS-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] o_audio_banks,

  // Counters and errors
  output port_stat_t                           o_stat,
  output err_event_t                           o_err_decerr,
  output err_event_t                           o_err_slverr
);

  localparam int RD_SLOTS = AUDIO ? RT_RBUF_SLOTS : BE_RBUF_SLOTS;
  localparam int RD_SLOT_W = $clog2(RD_SLOTS);
  localparam int PIECE_W = $bits(piece_t);
  localparam int OPEN_W = 10;

  logic                                         run_r;
  logic                                         failed_r;
  logic                                         fail_seen;

  // Completion statistics and error events
  logic                                         rd_stamps_full;
  logic                                         wr_stamps_full;
  logic                                         rd_err_stall;

  // Read side
  logic                                         ar_valid;
  logic                                         ar_take;
  logic                                         ar_ready;
  burst_t                                       ar_burst;
  logic                                         rd_gate;
  logic                                         rsplit_ready;
  logic                                         rsplit_busy;
  logic                                         rp_valid;
  logic                                         rp_ready;
  logic                                         rp_fire;
  split_t                                       rp;
  logic                                         rp_chan;
  logic      [NUM_CHANNELS-1:0][RD_SLOT_W-1:0]  slot_next;
  logic      [NUM_CHANNELS-1:0][RD_SLOT_W:0]    slot_used;
  logic                                         order_room;
  logic                                         error_room;
  logic      [NUM_CHANNELS-1:0]                 pfifo_push;
  logic      [NUM_CHANNELS-1:0]                 pfifo_pop;
  logic      [NUM_CHANNELS-1:0]                 pfifo_empty;
  logic      [NUM_CHANNELS-1:0]                 pfifo_full;
  logic      [NUM_CHANNELS-1:0][PIECE_W-1:0]    pfifo_data;
  piece_t    [NUM_CHANNELS-1:0]                 pfifo_in;
  logic      [NUM_CHANNELS-1:0][2:0]            pfifo_count;

  // Write side
  logic                                         aw_valid;
  logic                                         aw_take;
  burst_t                                       aw_burst;
  logic                                         resp_full;
  logic                                         wsplit_ready;
  logic                                         wsplit_busy;
  logic                                         wp_valid;
  logic                                         wp_ready;
  split_t                                       wp;
  logic                                         wq_valid;
  wpiece_t                                      wq;
  logic                                         wq_chan;
  logic                                         wr_open_burst;
  logic                                         wq_pop;
  logic                                         stream_start;
  logic                                         stream_ending;
  logic                                         wr_open;
  logic                                         wr_released;
  logic                                         drop_head;
  logic                                         wq_drop;
  logic                                         drop_valid;
  wpiece_t                                      drop_piece;

  // Heads
  logic      [NUM_CHANNELS-1:0]                 head_valid_r;
  logic      [NUM_CHANNELS-1:0]                 head_write_r;
  piece_t    [NUM_CHANNELS-1:0]                 head_r;
  wpiece_t                                      wr_head_r;
  logic      [NUM_CHANNELS-1:0]                 prefer_write_r;
  logic      [NUM_CHANNELS-1:0]                 head_take;
  logic      [NUM_CHANNELS-1:0]                 load_read;
  logic      [NUM_CHANNELS-1:0]                 load_write;
  piece_t                                       wq_piece;

  // Readies stay low through reset and the cycle after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // Hold a fatal error until reset, since the switch unit reports it as a pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r <= 1'b0;
    end else if (i_fail) begin
      failed_r <= 1'b1;
    end
  end

  assign fail_seen = i_fail || failed_r;

  // Check and split reads
  bsl_axi_addr #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .READ        (1'b1)
  ) u_ar (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_run     (run_r && !rd_stamps_full && !i_hold_accept),
    .i_amap    (i_amap),
    .i_fail    (fail_seen),
    .i_ax_valid(i_ar_valid),
    .o_ax_ready(o_ar_ready),
    .i_ax      (i_ar),
    .o_valid   (ar_valid),
    .i_ready   (ar_ready),
    .o_burst   (ar_burst)
  );

  // The real-time port loads its splitter only when idle, which keeps the
  // splitter's last-piece logic out of the acceptance path.
  assign ar_ready = rd_gate && !rd_err_stall && (AUDIO ? !rsplit_busy : rsplit_ready);
  assign ar_take = ar_valid && ar_ready;

  bsl_axi_split #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .READ        (1'b1)
  ) u_rsplit (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_amap (i_amap),
    .i_valid(ar_valid && ar_ready),
    .o_ready(rsplit_ready),
    .i_burst(ar_burst),
    .o_valid(rp_valid),
    .i_ready(rp_ready),
    .o_piece(rp),
    .o_busy (rsplit_busy)
  );

  // Give each read piece a slot and a FIFO entry
  assign rp_chan = (NUM_CHANNELS > 1) && rp.chan;

  always_comb begin
    if (rp.error) begin
      rp_ready = order_room && error_room;
    end else begin
      rp_ready = order_room;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (rp_chan == 1'(c) &&
            (slot_used[c] == (RD_SLOT_W + 1)'(RD_SLOTS) || pfifo_full[c])) begin
          rp_ready = 1'b0;
        end
      end
    end
  end

  assign rp_fire = rp_valid && rp_ready;

  bsl_axi_rdata #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .PORT_ID     (PORT_ID),
    .SLOTS       (RD_SLOTS)
  ) u_rdata (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_fail       (failed_r),
    .i_alloc_valid(rp_fire),
    .i_alloc      (rp),
    .o_slot_next  (slot_next),
    .o_slot_used  (slot_used),
    .o_order_room (order_room),
    .o_error_room (error_room),
    .i_rret       (i_rret),
    .o_r_valid    (o_r_valid),
    .i_r_ready    (i_r_ready),
    .o_r          (o_r)
  );

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_read_fifo
    assign pfifo_push[c] = rp_fire && !rp.error && !failed_r && (rp.chan == 1'(c));

    always_comb begin
      pfifo_in[c] = '0;
      pfifo_in[c].write = 1'b0;
      pfifo_in[c].len64 = rp.len64;
      pfifo_in[c].audio = AUDIO;
      pfifo_in[c].port = PORT_W'(PORT_ID);
      pfifo_in[c].addr = rp.addr;
      pfifo_in[c].rslot = RSLOT_W'(slot_next[c]);
    end

    bsl_axi_fifo #(
      .DEPTH(PIECE_FIFO_DEPTH),
      .WIDTH(PIECE_W)
    ) u_pieces (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pfifo_push[c]),
      .i_data (pfifo_in[c]),
      .i_pop  (pfifo_pop[c]),
      .o_data (pfifo_data[c]),
      .o_empty(pfifo_empty[c]),
      .o_full (pfifo_full[c]),
      .o_count(pfifo_count[c])
    );
  end

  // Check and split writes
  bsl_axi_addr #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_aw (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_run     (run_r && !wr_stamps_full && !i_hold_accept),
    .i_amap    (i_amap),
    .i_fail    (fail_seen),
    .i_ax_valid(i_aw_valid),
    .o_ax_ready(o_aw_ready),
    .i_ax      (i_aw),
    .o_valid   (aw_valid),
    .i_ready   (wsplit_ready && !resp_full),
    .o_burst   (aw_burst)
  );

  assign aw_take = aw_valid && !resp_full && wsplit_ready;

  bsl_axi_split #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_wsplit (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_amap (i_amap),
    .i_valid(aw_valid && !resp_full),
    .o_ready(wsplit_ready),
    .i_burst(aw_burst),
    .o_valid(wp_valid),
    .i_ready(wp_ready),
    .o_piece(wp),
    .o_busy (wsplit_busy)
  );

  bsl_axi_wdata u_wdata (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_run          (run_r),
    .i_fail         (failed_r),
    .i_resp_push    (aw_take),
    .i_resp_id      (aw_burst.id),
    .i_resp_code    (aw_burst.resp),
    .o_resp_full    (resp_full),
    .o_resp_open    (wr_open_burst),
    .o_b_valid      (o_b_valid),
    .i_b_ready      (i_b_ready),
    .o_b            (o_b),
    .i_plan_valid   (wp_valid),
    .o_plan_ready   (wp_ready),
    .i_plan         (wp),
    .i_w_valid      (i_w_valid),
    .o_w_ready      (o_w_ready),
    .i_w            (i_w),
    .o_piece_valid  (wq_valid),
    .o_piece        (wq),
    .i_piece_pop    (wq_pop),
    .i_stream_start (stream_start),
    .i_stream       (wr_head_r),
    .o_stream_ending(stream_ending),
    .i_drop_valid   (drop_valid),
    .i_drop         (drop_piece),
    .o_wbeat_valid  (o_wbeat_valid),
    .o_wbeat        (o_wbeat)
  );

  // One write head at a time, loaded in the last row read of the stream
  assign wq_chan = (NUM_CHANNELS > 1) && wq.chan;
  assign wr_open = wq_valid && wr_released && stream_ending && !(|(head_valid_r & head_write_r));

  always_comb begin
    wq_piece = '0;
    wq_piece.write = 1'b1;
    wq_piece.len64 = wq.len64;
    wq_piece.audio = AUDIO;
    wq_piece.port = PORT_W'(PORT_ID);
    wq_piece.addr = wq.addr;
    wq_piece.half_full = wq.half_full;
  end

  // Load the head of each channel
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_head
    logic head_free;
    logic read_ready;
    logic write_ready;

    assign head_take[c] = o_piece_valid[c] && i_piece_take[c];
    assign head_free = !head_valid_r[c] || i_piece_take[c];
    assign read_ready = !pfifo_empty[c] && !failed_r;
    assign write_ready = wr_open && (wq_chan == 1'(c)) && !failed_r;
    assign load_write[c] = head_free && write_ready && (!read_ready || prefer_write_r[c]);
    assign load_read[c] = head_free && read_ready && !load_write[c];
    assign pfifo_pop[c] = load_read[c] || (failed_r && !pfifo_empty[c]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_valid_r[c] <= 1'b0;
        head_write_r[c] <= 1'b0;
        prefer_write_r[c] <= 1'b0;
      end else if (failed_r) begin
        head_valid_r[c] <= 1'b0;
        head_write_r[c] <= 1'b0;
      end else if (head_free) begin
        head_valid_r[c] <= load_read[c] || load_write[c];
        head_write_r[c] <= load_write[c];
        if (load_read[c] || load_write[c]) begin
          prefer_write_r[c] <= load_read[c];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (load_write[c]) begin
        head_r[c] <= wq_piece;
      end else if (load_read[c]) begin
        head_r[c] <= piece_t'(pfifo_data[c]);
      end
    end
  end

  assign stream_start = |(head_take & head_write_r);

  always_ff @(posedge i_clk) begin
    if (|load_write) begin
      wr_head_r <= wq;
    end
  end

  // Drop complete write pieces once failed, the one in a head register first
  assign drop_head = failed_r && |(head_valid_r & head_write_r);
  assign wq_drop = failed_r && wq_valid && !drop_head;
  assign wq_pop = |load_write || wq_drop;
  assign drop_valid = drop_head || wq_drop;
  assign drop_piece = drop_head ? wr_head_r : wq;

  assign o_piece_valid = head_valid_r & ~{NUM_CHANNELS{failed_r}};

  // Levels and flags that flow control does not need
  logic unused_levels;
  assign unused_levels = ^{pfifo_count, wsplit_busy};
  assign o_piece = head_r;

  // Accept audio bursts
  if (AUDIO) begin : g_audio
    logic [NUM_CHANNELS-1:0][OPEN_W-1:0] open_r;
    logic [NUM_CHANNELS-1:0]             take_d1_r;
    logic [NUM_CHANNELS-1:0]             take_d2_r;
    logic [NUM_CHANNELS-1:0][OPEN_W-1:0] unseen;
    logic [NUM_CHANNELS-1:0]             open_nonzero;
    logic [NUM_CHANNELS-1:0]             touch_r;
    logic [NUM_CHANNELS-1:0]             pending_r;
    logic                                rd_wait;
    logic                                rd_settled;
    logic                                rd_slots_ok;
    logic                                rd_queue_ok;
    logic                                rd_accept;
    logic                                wr_wait;
    logic                                wr_settled;
    logic                                wr_queue_ok;
    logic                                wr_release;
    logic                                released_r;
    logic [PIECE_COUNT_W-1:0]            slot_need;

    // Queue reserve test for n pieces on channel c
    function automatic logic queue_fits(logic [OPEN_W-1:0] pending, logic [QIDX_W:0] space,
                                        logic [PIECE_COUNT_W-1:0] pieces);
      logic [OPEN_W:0] wanted;
      logic [PIECE_COUNT_W-1:0] floor_pieces;
      wanted = (OPEN_W + 1)'(pending) + (OPEN_W + 1)'(pieces);
      floor_pieces = (pieces < PIECE_COUNT_W'(RT_WAIT_PIECES)) ? pieces :
                     PIECE_COUNT_W'(RT_WAIT_PIECES);
      return (wanted <= (OPEN_W + 1)'(space)) ||
             (pending == '0 && PIECE_COUNT_W'(space) >= floor_pieces);
    endfunction

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_unseen
      assign unseen[c] = open_r[c] + OPEN_W'(take_d1_r[c]) + OPEN_W'(take_d2_r[c]);
      assign open_nonzero[c] = (open_r[c] != '0);
    end

    // Test read bursts
    assign slot_need = (ar_burst.pieces < PIECE_COUNT_W'(RD_SLOTS)) ? ar_burst.pieces :
                       PIECE_COUNT_W'(RD_SLOTS);

    always_comb begin
      rd_slots_ok = 1'b1;
      rd_queue_ok = 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (ar_burst.touch[c]) begin
          if (PIECE_COUNT_W'(slot_used[c]) + slot_need > PIECE_COUNT_W'(RD_SLOTS)) begin
            rd_slots_ok = 1'b0;
          end
          if (!queue_fits(unseen[c], i_rt_space[c], ar_burst.pieces)) begin
            rd_queue_ok = 1'b0;
          end
        end
      end
    end

    // Test the queue only after pending has stopped best-effort takes for a cycle
    assign rd_wait = ar_valid && (ar_burst.resp == RESP_OKAY) && rd_slots_ok;
    assign rd_settled = ((pending_r | ~ar_burst.touch[NUM_CHANNELS-1:0]) == '1);
    assign rd_gate = failed_r || (ar_burst.resp != RESP_OKAY) ||
                     (rd_settled && rd_slots_ok && rd_queue_ok && !rsplit_busy);
    assign rd_accept = ar_take && (ar_burst.resp == RESP_OKAY);

    // Write pieces, each released once its data is in
    assign wr_wait = wq_valid && !released_r;
    always_comb begin
      wr_queue_ok = 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (wq_chan == 1'(c) && !queue_fits(unseen[c], i_rt_space[c], PIECE_COUNT_W'(1))) begin
          wr_queue_ok = 1'b0;
        end
      end
    end
    assign wr_settled = |(pending_r & (NUM_CHANNELS'(1) << wq_chan));
    assign wr_release = wr_wait && wr_settled && wr_queue_ok && !rsplit_busy && !rd_accept &&
                        !failed_r;
    assign wr_released = released_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r <= '0;
        released_r <= 1'b0;
        touch_r <= '0;
        open_r <= '0;
        take_d1_r <= '0;
        take_d2_r <= '0;
      end else begin
        pending_r <= o_audio_pending;
        if (wr_release) begin
          released_r <= 1'b1;
        end else if (wq_pop) begin
          released_r <= 1'b0;
        end
        if (ar_take) begin
          touch_r <= ar_burst.touch[NUM_CHANNELS-1:0];
        end
        take_d1_r <= head_take;
        take_d2_r <= take_d1_r;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          open_r[c] <= open_r[c] + OPEN_W'(pfifo_push[c]) +
                       OPEN_W'(wr_release && wq_chan == 1'(c)) - OPEN_W'(head_take[c]);
        end
      end
    end

    // Hold pending from acceptance until the last piece is taken. A write
    // counts on every channel from its address handshake until its pieces
    // are formed, because its data may arrive long after the address.
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_pending
      assign o_audio_pending[c] = !failed_r &&
                                  (open_nonzero[c] || (rsplit_busy && touch_r[c]) ||
                                   (rd_wait && ar_burst.touch[c]) ||
                                   (wr_wait && wq_chan == 1'(c)) || wr_open_burst);
    end

    // Wake the channel of any audio address
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_wake
      logic ar_chan;
      logic aw_chan;
      assign ar_chan = (NUM_CHANNELS > 1) && i_amap.two_channels &&
                       addr_bit(i_ar.addr, i_amap.chan_pos);
      assign aw_chan = (NUM_CHANNELS > 1) && i_amap.two_channels &&
                       addr_bit(i_aw.addr, i_amap.chan_pos);
      assign o_audio_wake[c] = !failed_r && ((i_ar_valid && ar_chan == 1'(c)) ||
                                             (i_aw_valid && aw_chan == 1'(c)));
    end

    // Track the banks of accepted audio that the queue has not yet taken
    bsl_axi_audio_banks #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS   (NUM_RANKS)
    ) u_banks (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_amap        (i_amap),
      .i_clear       (failed_r),
      .i_ar_accept   (i_ar_valid && o_ar_ready),
      .i_ar          (i_ar),
      .i_aw_accept   (i_aw_valid && o_aw_ready),
      .i_aw          (i_aw),
      .i_ar_take     (ar_take),
      .i_ar_burst    (ar_burst),
      .i_rsplit_busy (rsplit_busy),
      .i_aw_take     (aw_take),
      .i_aw_burst    (aw_burst),
      .i_wsplit_busy (wsplit_busy),
      .i_rpiece_push (pfifo_push),
      .i_rpiece_addr (rp.addr),
      .i_wpiece_push (wp_valid && wp_ready && !wp.error),
      .i_wpiece_chan ((NUM_CHANNELS > 1) && wp.chan),
      .i_wpiece_addr (wp.addr),
      .i_head_take   (head_take),
      .i_head        (head_r),
      .o_banks       (o_audio_banks)
    );

`ifndef SYNTHESIS
    a_open_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (head_take & ~open_nonzero) == '0)
    else $error("audio piece taken that was never counted");
`endif
  end else begin : g_best_effort
    assign rd_gate = 1'b1;
    assign wr_released = 1'b1;
    assign o_audio_pending = '0;
    assign o_audio_wake = '0;
    assign o_audio_banks = '0;

    // Queue reserve and acceptance state belong to the real-time port
    logic unused_audio;
    assign unused_audio = ^{i_rt_space, ar_take, rsplit_busy, wr_open_burst};
  end

  // Count completed bursts and report refused ones
  bsl_axi_stat #(
    .PORT_ID(PORT_ID)
  ) u_stat (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_ar_valid    (i_ar_valid),
    .i_ar_ready    (o_ar_ready),
    .i_ar          (i_ar),
    .i_aw_valid    (i_aw_valid),
    .i_aw_ready    (o_aw_ready),
    .i_aw          (i_aw),
    .i_r_valid     (o_r_valid),
    .i_r_ready     (i_r_ready),
    .i_r_last      (o_r.last),
    .i_b_valid     (o_b_valid),
    .i_b_ready     (i_b_ready),
    .o_rd_full     (rd_stamps_full),
    .o_wr_full     (wr_stamps_full),
    .i_rd_take     (ar_take),
    .i_rd_burst    (ar_burst),
    .i_wr_take     (aw_take),
    .i_wr_burst    (aw_burst),
    .o_rd_err_stall(rd_err_stall),
    .o_stat        (o_stat),
    .o_err_decerr  (o_err_decerr),
    .o_err_slverr  (o_err_slverr)
  );

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_aw_ready && !o_w_ready && !o_ar_ready)
  else $error("ready high in reset");

  a_one_write_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(head_valid_r & head_write_r))
  else $error("write head on two channels");

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    a_head_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_piece_valid[c] && !i_piece_take[c]
                     |=> failed_r || (o_piece_valid[c] && $stable(o_piece[c])))
    else $error("head piece changed before it was taken");

    a_take_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_piece_take[c] |-> o_piece_valid[c])
    else $error("take of an empty head");
  end

  a_no_piece_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) failed_r |-> o_piece_valid == '0)
  else $error("piece shown after a fatal error");

  a_drop_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_valid |-> !stream_start)
  else $error("write piece dropped while one is taken");

  a_stream_after_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_start |-> stream_ending)
  else $error("write taken while a stream runs");
`endif

endmodule
