// AXI port write buffer and responses

module bsl_axi_wdata
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_axi_port_pkg::*;
(
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  logic                                          i_run,
  input  logic                                          i_fail,

  // Write responses, one entry per burst in AW order
  input  logic                                          i_resp_push,
  input  logic    [AXI_ID_W-1:0]                        i_resp_id,
  input  axi_resp_e                                     i_resp_code,
  output logic                                          o_resp_full,
  output logic                                          o_resp_open,
  output logic                                          o_b_valid,
  input  logic                                          i_b_ready,
  output axi_b_t                                        o_b,

  // Pieces from the splitter
  input  logic                                          i_plan_valid,
  output logic                                          o_plan_ready,
  input  split_t                                        i_plan,

  // Write data
  input  logic                                          i_w_valid,
  output logic                                          o_w_ready,
  input  axi_w_t                                        i_w,

  // Pieces whose data is complete, in order
  output logic                                          o_piece_valid,
  output wpiece_t                                       o_piece,
  input  logic                                          i_piece_pop,

  // Stream of a taken piece
  input  logic                                          i_stream_start,
  input  wpiece_t                                       i_stream,
  output logic                                          o_stream_ending,

  // Complete pieces dropped after a fatal error
  input  logic                                          i_drop_valid,
  input  wpiece_t                                       i_drop,
  output logic                                          o_wbeat_valid,
  output wbeat_t                                        o_wbeat
);

  typedef struct packed {
    split_t                 piece;
    logic [WBUF_SLOT_W-1:0] slot;
    logic [WRITE_IDX_W-1:0] write_idx;
  } plan_t;

  localparam int PLAN_W = $bits(plan_t);
  localparam int WPIECE_W = $bits(wpiece_t);
  localparam int ROW_DATA_W = AXI_DATA_W + AXI_STRB_W;

  // Responses
  logic [AXI_ID_W-1:0]    resp_id_r   [MAX_WRITES];
  axi_resp_e              resp_code_r [MAX_WRITES];
  logic [MAX_WRITES-1:0]  resp_done_r;
  logic [MAX_WRITES-1:0]  resp_valid_r;
  logic [WRITE_IDX_W-1:0] resp_wr_r;
  logic [WRITE_IDX_W-1:0] resp_rd_r;
  logic [WRITE_IDX_W:0]   resp_count_r;
  logic                   b_fire;
  logic                   b_forced;
  logic                   b_plain_r;

  // Plan
  logic                   plan_push;
  logic                   plan_pop;
  logic                   plan_empty;
  logic                   plan_full;
  logic [PLAN_W-1:0]      plan_data;
  plan_t                  plan_in;
  plan_t                  head;
  logic                   head_valid_r;
  logic                   head_done;
  logic [WRITE_IDX_W-1:0] plan_idx_r;
  logic [WBUF_SLOTS-1:0]  slot_free_r;
  logic                   slot_any;
  logic [WBUF_SLOT_W-1:0] slot_pick;

  // Beat assembly
  logic                   w_fire;
  logic [AXI_LEN_W-1:0]   beat_r;
  logic [BLOCK_W-1:0]     cur_r;
  logic [BLOCK_W-1:0]     cur;
  logic [BLOCK_W-1:0]     cur_nxt;
  logic [BLOCK_W-1:0]     beat_bytes;
  logic [1:0]             row;
  logic                   beat_last;
  logic [AXI_STRB_W-1:0]  strb;
  logic [AXI_DATA_W-1:0]  asm_data_r;
  logic [AXI_STRB_W-1:0]  asm_strb_r;
  logic [AXI_DATA_W-1:0]  merged_data;
  logic [AXI_STRB_W-1:0]  merged_strb;
  logic                   flush;
  logic                   complete;
  logic                   error_done;
  logic [3:0]             row_full_r;
  logic [3:0]             row_full;
  wpiece_t                done_piece;
  logic [WBUF_ROWS-1:0]   row_valid_r;
  logic                   done_empty;
  logic [WPIECE_W-1:0]    done_data;
  logic                   done_full;
  logic [WBUF_SLOT_W:0]   done_count;
  logic [2:0]             plan_count;

  // Stream
  logic [1:0]             stream_rows_r;
  logic [1:0]             stream_row_r;
  logic [WBUF_SLOT_W-1:0] stream_slot_r;
  logic                   stream_last_r;
  logic [WRITE_IDX_W-1:0] stream_idx_r;
  logic                   reading;
  logic                   final_read;
  logic [WBUF_SLOT_W-1:0] read_slot;
  logic [1:0]             read_row;
  logic                   out_valid_r;
  logic                   out_row_valid_r;
  logic                   out_final_r;
  logic [WRITE_IDX_W-1:0] out_idx_r;
  logic [ROW_DATA_W-1:0]  ram_rdata;

  // Queue responses with done flags
  assign o_resp_full = (resp_count_r == (WRITE_IDX_W + 1)'(MAX_WRITES));
  assign o_b_valid = (resp_count_r != '0) && resp_done_r[resp_rd_r];

  // Flag a burst whose pieces have not all left for the port's queue stage
  assign o_resp_open = |(resp_valid_r & ~resp_done_r);
  assign o_b.id = resp_id_r[resp_rd_r];
  assign o_b.resp = b_forced ? RESP_SLVERR : resp_code_r[resp_rd_r];
  assign b_fire = o_b_valid && i_b_ready;

  // Answer SLVERR once failed, except for a B already shown and still waiting
  assign b_forced = i_fail && !b_plain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_plain_r <= 1'b0;
    end else begin
      b_plain_r <= o_b_valid && !i_b_ready && !b_forced;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_resp_push) begin
      resp_id_r[resp_wr_r] <= i_resp_id;
      resp_code_r[resp_wr_r] <= i_resp_code;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_wr_r <= '0;
      resp_rd_r <= '0;
      resp_count_r <= '0;
      resp_done_r <= '0;
      resp_valid_r <= '0;
    end else begin
      if (i_resp_push) begin
        resp_wr_r <= resp_wr_r + 1'b1;
        resp_valid_r[resp_wr_r] <= 1'b1;
      end
      if (b_fire) begin
        resp_rd_r <= resp_rd_r + 1'b1;
        resp_done_r[resp_rd_r] <= 1'b0;
        resp_valid_r[resp_rd_r] <= 1'b0;
      end
      resp_count_r <= resp_count_r + (WRITE_IDX_W + 1)'(i_resp_push) -
                      (WRITE_IDX_W + 1)'(b_fire);
      if (error_done) begin
        resp_done_r[head.write_idx] <= 1'b1;
      end
      if (out_valid_r && out_final_r) begin
        resp_done_r[out_idx_r] <= 1'b1;
      end
      if (i_drop_valid && i_drop.last) begin
        resp_done_r[i_drop.write_idx] <= 1'b1;
      end
    end
  end

  // Allocate write buffer slots
  always_comb begin
    slot_pick = '0;
    for (int i = WBUF_SLOTS - 1; i >= 0; i--) begin
      if (slot_free_r[i]) begin
        slot_pick = WBUF_SLOT_W'(i);
      end
    end
  end

  assign slot_any = |slot_free_r;
  assign o_plan_ready = !plan_full && (i_plan.error || slot_any);
  assign plan_push = i_plan_valid && o_plan_ready;

  always_comb begin
    plan_in.piece = i_plan;
    plan_in.slot = slot_pick;
    plan_in.write_idx = plan_idx_r;
  end

  bsl_axi_fifo #(
    .DEPTH(PLAN_DEPTH),
    .WIDTH(PLAN_W)
  ) u_plan (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (plan_push),
    .i_data (plan_in),
    .i_pop  (plan_pop),
    .o_data (plan_data),
    .o_empty(plan_empty),
    .o_full (plan_full),
    .o_count(plan_count)
  );

  // Hold the current piece in a register, off the FIFO read mux
  assign plan_pop = !plan_empty && (!head_valid_r || head_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (!head_valid_r || head_done) begin
      head_valid_r <= !plan_empty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (plan_pop) begin
      head <= plan_t'(plan_data);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_idx_r <= '0;
      slot_free_r <= '1;
    end else begin
      if (plan_push && i_plan.last) begin
        plan_idx_r <= plan_idx_r + 1'b1;
      end
      if (plan_push && !i_plan.error) begin
        slot_free_r[slot_pick] <= 1'b0;
      end
      if (final_read) begin
        slot_free_r[read_slot] <= 1'b1;
      end
      if (i_drop_valid) begin
        slot_free_r[i_drop.slot] <= 1'b1;
      end
    end
  end

  // Accept one beat
  assign o_w_ready = i_run && i_rst_n && head_valid_r;
  assign w_fire = i_w_valid && o_w_ready;
  assign cur = (beat_r == '0) ? head.piece.start : cur_r;
  assign row = cur[5:4];
  assign beat_bytes = BLOCK_W'(7'd1 << head.piece.size);
  assign cur_nxt = (cur & ~(beat_bytes - 1'b1)) + beat_bytes;
  assign beat_last = (beat_r == head.piece.beats_m1);
  assign strb = i_w.strb & beat_lanes(cur[3:0], head.piece.size);

  // Merge narrow beats into one row
  always_comb begin
    for (int i = 0; i < AXI_STRB_W; i++) begin
      merged_data[8*i+:8] = strb[i] ? i_w.data[8*i+:8] : asm_data_r[8*i+:8];
    end
    merged_strb = asm_strb_r | strb;
  end

  assign flush = w_fire && !head.piece.error && (beat_last || (cur_nxt[5:4] != row));
  assign complete = w_fire && !head.piece.error && beat_last;
  assign error_done = w_fire && head.piece.error && beat_last;
  assign head_done = w_fire && beat_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      cur_r <= '0;
      asm_strb_r <= '0;
      row_full_r <= '0;
    end else if (w_fire) begin
      beat_r <= beat_last ? '0 : beat_r + 1'b1;
      cur_r <= cur_nxt;
      if (!head.piece.error) begin
        asm_strb_r <= flush ? '0 : merged_strb;
      end
      row_full_r <= complete ? '0 : row_full;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_fire) begin
      asm_data_r <= merged_data;
    end
  end

  // Report the complete piece
  always_comb begin
    row_full = row_full_r;
    if (flush && (&merged_strb)) begin
      row_full[row] = 1'b1;
    end
    done_piece.addr = head.piece.addr;
    done_piece.len64 = head.piece.len64;
    done_piece.chan = head.piece.chan;
    done_piece.slot = head.slot;
    done_piece.first = head.piece.first;
    done_piece.last = head.piece.last;
    done_piece.write_idx = head.write_idx;
    if (head.piece.len64) begin
      done_piece.half_full = {row_full[3] & row_full[2], row_full[1] & row_full[0]};
    end else if (head.piece.addr[0]) begin
      done_piece.half_full = {row_full[3] & row_full[2], 1'b0};
    end else begin
      done_piece.half_full = {1'b0, row_full[1] & row_full[0]};
    end
  end

  bsl_axi_fifo #(
    .DEPTH(WBUF_SLOTS),
    .WIDTH(WPIECE_W)
  ) u_done (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (complete),
    .i_data (done_piece),
    .i_pop  (i_piece_pop),
    .o_data (done_data),
    .o_empty(done_empty),
    .o_full (done_full),
    .o_count(done_count)
  );

  assign o_piece_valid = !done_empty;

  // Levels that flow control does not need, and WLAST, since beats are counted from AWLEN
  logic unused_levels;
  assign unused_levels = ^{done_count, plan_count, i_w.last};
  assign o_piece = wpiece_t'(done_data);

  // Stream rows of a taken piece
  assign reading = i_stream_start || (stream_rows_r != '0);
  assign read_slot = i_stream_start ? i_stream.slot : stream_slot_r;
  assign read_row = i_stream_start ? (i_stream.len64 ? 2'd0 : {i_stream.addr[0], 1'b0}) :
                    stream_row_r;
  assign final_read = !i_stream_start && (stream_rows_r == 2'd1);
  assign o_stream_ending = (stream_rows_r <= 2'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_rows_r <= '0;
      stream_row_r <= '0;
      stream_slot_r <= '0;
      stream_last_r <= 1'b0;
      stream_idx_r <= '0;
    end else if (i_stream_start) begin
      stream_rows_r <= i_stream.len64 ? 2'd3 : 2'd1;
      stream_row_r <= read_row + 1'b1;
      stream_slot_r <= i_stream.slot;
      stream_last_r <= i_stream.last;
      stream_idx_r <= i_stream.write_idx;
    end else if (stream_rows_r != '0) begin
      stream_rows_r <= stream_rows_r - 1'b1;
      stream_row_r <= stream_row_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_row_valid_r <= 1'b0;
      out_final_r <= 1'b0;
      out_idx_r <= '0;
    end else begin
      out_valid_r <= reading;
      out_row_valid_r <= row_valid_r[{read_slot, read_row}];
      out_final_r <= final_read && stream_last_r;
      out_idx_r <= stream_idx_r;
    end
  end

  // Mark rows written since the slot was allocated
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= '0;
    end else begin
      if (final_read) begin
        row_valid_r[{read_slot, 2'd0}+:ROWS_PER_SLOT] <= '0;
      end
      if (i_drop_valid) begin
        row_valid_r[{i_drop.slot, 2'd0}+:ROWS_PER_SLOT] <= '0;
      end
      if (flush) begin
        row_valid_r[{head.slot, row}] <= 1'b1;
      end
    end
  end

  bsl_ram_1r1w #(
    .DEPTH(WBUF_ROWS),
    .WIDTH(ROW_DATA_W)
  ) u_buffer (
    .i_clk  (i_clk),
    .i_we   (flush),
    .i_waddr({head.slot, row}),
    .i_wdata({merged_strb, merged_data}),
    .i_re   (reading),
    .i_raddr({read_slot, read_row}),
    .o_rdata(ram_rdata)
  );

  assign o_wbeat_valid = out_valid_r;
  assign o_wbeat.data = ram_rdata[AXI_DATA_W-1:0];
  assign o_wbeat.strb = ram_rdata[ROW_DATA_W-1:AXI_DATA_W] & {AXI_STRB_W{out_row_valid_r}};

`ifndef SYNTHESIS
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_w_valid && !o_w_ready |=> i_w_valid && $stable(i_w))
  else $error("W changed while waiting");

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_b_valid && !i_b_ready |=> o_b_valid && $stable(o_b))
  else $error("B changed while waiting");

  a_resp_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resp_push |-> !o_resp_full)
  else $error("response FIFO overflow");

  a_one_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_stream_start |-> stream_rows_r == '0)
  else $error("write stream started while another runs");

  a_stream_slot_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_stream_start |-> !slot_free_r[i_stream.slot])
  else $error("stream of a free slot");

  a_drop_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_valid |-> i_fail)
  else $error("write piece dropped without a fatal error");

  a_drop_slot_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_drop_valid |-> !slot_free_r[i_drop.slot])
  else $error("drop of a free slot");

  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete |-> !done_full)
  else $error("complete piece FIFO overflow");
`endif

endmodule
