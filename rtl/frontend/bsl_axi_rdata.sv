// AXI port read buffers and R channel

module bsl_axi_rdata
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_axi_port_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int PORT_ID = 0,
  parameter int SLOTS = BE_RBUF_SLOTS
) (
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,
  input  logic                                      i_fail,

  // Allocation in request order
  input  logic                                      i_alloc_valid,
  input  split_t                                    i_alloc,
  output logic  [NUM_CHANNELS-1:0][$clog2(SLOTS)-1:0] o_slot_next,
  output logic  [NUM_CHANNELS-1:0][$clog2(SLOTS):0] o_slot_used,
  output logic                                      o_order_room,
  output logic                                      o_error_room,

  // Read data from each channel
  input  rret_t [NUM_CHANNELS-1:0]                  i_rret,

  // R channel
  output logic                                      o_r_valid,
  input  logic                                      i_r_ready,
  output axi_r_t                                    o_r
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int ROWS = SLOTS * ROWS_PER_SLOT;
  localparam int CHAN_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int ORDER_DEPTH = 2 ** $clog2(NUM_CHANNELS * SLOTS + MAX_READ_ERRORS);
  localparam int ORDER_W = 1 + CHAN_W;
  localparam int RERR_W = $bits(rerr_t);
  localparam int R_W = $bits(axi_r_t);
  localparam int OUT_COUNT_W = $clog2(R_OUT_DEPTH + 1);

  typedef struct packed {
    logic              error;
    logic [CHAN_W-1:0] chan;
  } order_t;

  // Slot rings
  logic  [NUM_CHANNELS-1:0][SLOT_W-1:0] alloc_ptr_r;
  logic  [NUM_CHANNELS-1:0][SLOT_W-1:0] walk_ptr_r;
  logic  [NUM_CHANNELS-1:0][SLOT_W:0]   used_r;
  rjob_t                                info_r     [NUM_CHANNELS][SLOTS];
  logic  [NUM_CHANNELS-1:0][ROWS-1:0]   row_valid_r;
  logic  [NUM_CHANNELS-1:0]             slot_free;
  logic  [NUM_CHANNELS-1:0]             ret_mine;

  // Order and error FIFOs
  order_t                               order_in;
  order_t                               order_head;
  logic  [CHAN_W-1:0]                   head_chan;
  logic  [SLOT_W-1:0]                   head_slot;
  rjob_t                                head_job;
  logic  [ORDER_W-1:0]                  order_data;
  logic                                 order_empty;
  logic                                 order_full;
  logic                                 order_pop;
  logic                                 order_ready_r;
  rerr_t                                error_in;
  rerr_t                                error_head;
  logic  [RERR_W-1:0]                   error_data;
  logic                                 error_empty;
  logic                                 error_full;
  logic                                 error_pop;

  // Beat walk
  logic                                 job_valid_r;
  logic                                 job_error_r;
  logic  [CHAN_W-1:0]                   job_chan_r;
  logic  [SLOT_W-1:0]                   job_slot_r;
  rjob_t                                job_r;
  rerr_t                                job_fault_r;
  logic  [AXI_LEN_W-1:0]                beat_r;
  logic  [BLOCK_W-1:0]                  cur_r;
  logic  [BLOCK_W-1:0]                  cur;
  logic  [BLOCK_W-1:0]                  cur_nxt;
  logic  [BLOCK_W-1:0]                  beat_bytes;
  logic  [ROWS_PER_SLOT-1:0]            slot_rows_r;
  logic  [ROWS_PER_SLOT-1:0]            rows_stay;
  logic  [ROWS_PER_SLOT-1:0]            rows_next;
  logic  [ROWS_PER_SLOT-1:0]            slot_rows;
  logic                                 row_ok;
  logic                                 piece_ok;
  logic                                 job_end;
  logic                                 job_last_r;
  logic  [AXI_LEN_W-1:0]                job_beats_m1;
  logic  [AXI_LEN_W-1:0]                head_beats_m1;
  logic                                 issue;
  logic                                 load;
  logic  [NUM_CHANNELS-1:0][SLOT_W+1:0] raddr_r;

  // Output pipeline
  logic                                 mem_valid_r;
  logic  [CHAN_W-1:0]                   mem_chan_r;
  logic                                 mem_error_r;
  axi_r_t                               mem_beat_r;
  logic  [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] ram_rdata;
  axi_r_t                               out_in;
  logic  [AXI_DATA_W-1:0]               mem_rdata;
  logic  [R_W-1:0]                      out_data;
  logic                                 out_empty;
  logic  [OUT_COUNT_W-1:0]              out_count;
  logic                                 credit;
  logic                                 out_full;
  logic                                 r_forced;
  logic                                 r_plain_r;
  logic  [$clog2(ORDER_DEPTH+1)-1:0]    order_count;
  logic  [$clog2(MAX_READ_ERRORS+1)-1:0] error_count;

  // Record each allocation
  always_comb begin
    order_in.error = i_alloc.error;
    order_in.chan = CHAN_W'(i_alloc.chan);
    error_in.id = i_alloc.id;
    error_in.resp = i_alloc.resp;
    error_in.beats_m1 = i_alloc.beats_m1;
  end

  bsl_axi_fifo #(
    .DEPTH(ORDER_DEPTH),
    .WIDTH(ORDER_W)
  ) u_order (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_alloc_valid),
    .i_data (order_in),
    .i_pop  (order_pop),
    .o_data (order_data),
    .o_empty(order_empty),
    .o_full (order_full),
    .o_count(order_count)
  );

  bsl_axi_fifo #(
    .DEPTH(MAX_READ_ERRORS),
    .WIDTH(RERR_W)
  ) u_error (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_alloc_valid && i_alloc.error),
    .i_data (error_in),
    .i_pop  (error_pop),
    .o_data (error_data),
    .o_empty(error_empty),
    .o_full (error_full),
    .o_count(error_count)
  );

  // Take only this port's returns, and none once failed, because the channel
  // may still return rows of slots that have been freed and given out again
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_mine
    assign ret_mine[c] = i_rret[c].valid && i_rret[c].port == PORT_W'(PORT_ID) && !i_fail;
  end

  // Hold the next job's channel in a register, off the FIFO read mux
  assign order_pop = !order_empty && (!order_ready_r || load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_ready_r <= 1'b0;
      order_head <= '0;
    end else if (!order_ready_r || load) begin
      order_ready_r <= !order_empty;
      order_head <= order_t'(order_data);
    end
  end
  assign head_chan = (NUM_CHANNELS > 1) ? order_head.chan : '0;

  // Find the next job of the head channel
  always_comb begin
    head_slot = '0;
    head_job = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (head_chan == CHAN_W'(c)) begin
        head_slot = walk_ptr_r[c];
        head_job = info_r[c][walk_ptr_r[c]];
      end
    end
  end
  assign error_head = rerr_t'(error_data);
  assign o_order_room = !order_full;
  assign o_error_room = !error_full;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_ring
    logic alloc;
    logic free;
    logic walk;

    assign alloc = i_alloc_valid && !i_alloc.error && (CHAN_W'(i_alloc.chan) == CHAN_W'(c));
    assign walk = load && !order_head.error && (head_chan == CHAN_W'(c));
    assign o_slot_next[c] = alloc_ptr_r[c];
    assign o_slot_used[c] = used_r[c];
    assign free = slot_free[c];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        alloc_ptr_r[c] <= '0;
        walk_ptr_r[c] <= '0;
        used_r[c] <= '0;
      end else begin
        if (alloc) begin
          alloc_ptr_r[c] <= alloc_ptr_r[c] + 1'b1;
        end
        if (walk) begin
          walk_ptr_r[c] <= walk_ptr_r[c] + 1'b1;
        end
        used_r[c] <= used_r[c] + (SLOT_W + 1)'(alloc) - (SLOT_W + 1)'(free);
      end
    end

    always_ff @(posedge i_clk) begin
      if (alloc) begin
        info_r[c][alloc_ptr_r[c]] <= '{
          id: i_alloc.id,
          start: i_alloc.start,
          size: i_alloc.size,
          fixed: i_alloc.fixed,
          beats_m1: i_alloc.beats_m1,
          len64: i_alloc.len64,
          half: i_alloc.addr[0],
          last: i_alloc.last
        };
      end
    end

    // Mark returned rows, and clear them when the slot is freed
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        row_valid_r[c] <= '0;
      end else begin
        if (free) begin
          row_valid_r[c][{job_slot_r, 2'd0}+:ROWS_PER_SLOT] <= '0;
        end
        if (ret_mine[c]) begin
          row_valid_r[c][{i_rret[c].rslot[SLOT_W-1:0], i_rret[c].beat}] <= 1'b1;
        end
      end
    end

    // Keep the buffer's read address in a register of its own, which follows
    // the walk only for jobs of this channel. The macro address pins are then
    // driven by a flop that the walk logic does not load.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        raddr_r[c] <= '0;
      end else if (load && !order_head.error && head_chan == CHAN_W'(c)) begin
        raddr_r[c] <= {head_slot, head_job.start[5:4]};
      end else if (issue && !job_r.fixed && !job_error_r && job_chan_r == CHAN_W'(c)) begin
        raddr_r[c] <= {job_slot_r, cur_nxt[5:4]};
      end
    end

    bsl_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(AXI_DATA_W)
    ) u_buffer (
      .i_clk  (i_clk),
      .i_we   (ret_mine[c]),
      .i_waddr({i_rret[c].rslot[SLOT_W-1:0], i_rret[c].beat}),
      .i_wdata(i_rret[c].data),
      .i_re   (issue && !job_error_r && job_chan_r == CHAN_W'(c)),
      .i_raddr(raddr_r[c]),
      .o_rdata(ram_rdata[c])
    );
  end

  // Walk the beats of the head job
  assign cur = cur_r;
  assign cur_nxt = (cur & ~(beat_bytes - 1'b1)) + beat_bytes;
  assign beat_bytes = BLOCK_W'(7'd1 << job_r.size);
  assign slot_rows = slot_rows_r;
  assign row_ok = slot_rows[cur[5:4]];
  assign piece_ok = job_r.len64 ? (&slot_rows) :
                    job_r.half ? (&slot_rows[3:2]) : (&slot_rows[1:0]);
  assign job_end = job_last_r;
  assign job_beats_m1 = job_error_r ? job_fault_r.beats_m1 : job_r.beats_m1;
  assign head_beats_m1 = order_head.error ? error_head.beats_m1 : head_job.beats_m1;
  assign credit = (32'(out_count) + 32'(mem_valid_r)) < R_OUT_DEPTH;
  assign issue = job_valid_r && credit &&
                 (job_error_r || i_fail || (row_ok && (!job_end || piece_ok)));
  assign load = order_ready_r && (!job_valid_r || (issue && job_end));
  assign error_pop = load && order_head.error;

  // Keep the returned rows of the job's slot in a register, so the walk does
  // not wait on a read of the whole return map. Rows returned in this cycle
  // are merged in.
  always_comb begin
    rows_stay = '0;
    rows_next = '0;
    mem_rdata = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (job_chan_r == CHAN_W'(c)) begin
        rows_stay = row_valid_r[c][{job_slot_r, 2'd0}+:ROWS_PER_SLOT];
      end
      if (head_chan == CHAN_W'(c)) begin
        rows_next = row_valid_r[c][{head_slot, 2'd0}+:ROWS_PER_SLOT];
      end
      if (mem_chan_r == CHAN_W'(c)) begin
        mem_rdata = ram_rdata[c];
      end
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (ret_mine[c]) begin
        if (job_chan_r == CHAN_W'(c) && i_rret[c].rslot[SLOT_W-1:0] == job_slot_r) begin
          rows_stay[i_rret[c].beat] = 1'b1;
        end
        if (head_chan == CHAN_W'(c) && i_rret[c].rslot[SLOT_W-1:0] == head_slot) begin
          rows_next[i_rret[c].beat] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_rows_r <= '0;
    end else begin
      slot_rows_r <= load ? rows_next : rows_stay;
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_free
    assign slot_free[c] = issue && job_end && !job_error_r && (job_chan_r == CHAN_W'(c));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      job_error_r <= 1'b0;
      job_chan_r <= '0;
      job_slot_r <= '0;
      beat_r <= '0;
      job_last_r <= 1'b0;
      cur_r <= '0;
    end else begin
      if (load) begin
        job_valid_r <= 1'b1;
        job_error_r <= order_head.error;
        job_chan_r <= head_chan;
        job_slot_r <= head_slot;
      end else if (issue && job_end) begin
        job_valid_r <= 1'b0;
      end
      // Flag the last beat a cycle ahead, so the walk compares nothing
      if (load) begin
        job_last_r <= (head_beats_m1 == '0);
      end else if (issue) begin
        job_last_r <= (beat_r + 1'b1 == job_beats_m1);
      end
      if (issue) begin
        beat_r <= job_end ? '0 : beat_r + 1'b1;
      end
      if (load) begin
        cur_r <= head_job.start;
      end else if (issue && !job_r.fixed) begin
        cur_r <= cur_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      job_r <= head_job;
      job_fault_r <= error_head;
    end
  end

  // Read the buffer, then queue the R beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_valid_r <= 1'b0;
      mem_chan_r <= '0;
      mem_error_r <= 1'b0;
      mem_beat_r <= '0;
    end else begin
      mem_valid_r <= issue;
      mem_chan_r <= job_chan_r;
      mem_error_r <= job_error_r || i_fail;
      mem_beat_r.id <= job_error_r ? job_fault_r.id : job_r.id;
      if (i_fail) begin
        mem_beat_r.resp <= RESP_SLVERR;
      end else begin
        mem_beat_r.resp <= job_error_r ? job_fault_r.resp : RESP_OKAY;
      end
      mem_beat_r.last <= job_end && (job_error_r || job_r.last);
      mem_beat_r.data <= '0;
    end
  end

  always_comb begin
    out_in = mem_beat_r;
    out_in.data = mem_error_r ? '0 : mem_rdata;
  end

  bsl_axi_fifo #(
    .DEPTH(R_OUT_DEPTH),
    .WIDTH(R_W)
  ) u_out (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (mem_valid_r),
    .i_data (out_in),
    .i_pop  (o_r_valid && i_r_ready),
    .o_data (out_data),
    .o_empty(out_empty),
    .o_full (out_full),
    .o_count(out_count)
  );

  // Turn a queued beat into SLVERR once failed, unless it was shown before and
  // still waits, which AXI requires to stay as it is
  assign r_forced = i_fail && !r_plain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_plain_r <= 1'b0;
    end else begin
      r_plain_r <= o_r_valid && !i_r_ready && !r_forced;
    end
  end

  assign o_r_valid = !out_empty;

  always_comb begin
    o_r = axi_r_t'(out_data);
    if (r_forced) begin
      o_r.resp = RESP_SLVERR;
    end
  end

  // FIFO levels that flow control does not need
  logic unused_levels;
  assign unused_levels = ^{order_count, error_count};

`ifndef SYNTHESIS
  a_error_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_pop |-> !error_empty)
  else $error("error job without its burst");

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_r_valid && !i_r_ready |=> o_r_valid && $stable(o_r))
  else $error("R changed while waiting");

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !order_full)
  else $error("read order FIFO overflow");

  a_error_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_alloc_valid && i_alloc.error |-> !error_full)
  else $error("read error FIFO overflow");

  a_failed_slverr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mem_valid_r && $past(i_fail) |-> mem_beat_r.resp == RESP_SLVERR)
  else $error("beat issued after a fatal error without SLVERR");

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mem_valid_r |-> !out_full)
  else $error("R output FIFO overflow");

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    a_slot_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_alloc_valid && !i_alloc.error && CHAN_W'(i_alloc.chan) == CHAN_W'(c)
                     |-> used_r[c] < (SLOT_W + 1)'(SLOTS))
    else $error("read slot allocated while the buffer is full");

    a_read_address :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     issue && !job_error_r && job_chan_r == CHAN_W'(c)
                     |-> raddr_r[c] == {job_slot_r, cur[5:4]})
    else $error("buffer read address differs from the walk");

    a_return_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ret_mine[c]
                     |-> !row_valid_r[c][{i_rret[c].rslot[SLOT_W-1:0], i_rret[c].beat}])
    else $error("read data returned twice to one row");
  end
`endif

endmodule
