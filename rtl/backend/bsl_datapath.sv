// Per-channel write and read datapath

module bsl_datapath
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  timing_t                          i_timing,

  // Write data buffer
  output logic                             o_wdb_free_valid,
  output logic     [WSLOT_W-1:0]           o_wdb_free_slot,
  input  logic                             i_wdb_alloc,
  input  wdb_write_t                       i_wdb_write,
  output logic     [WDB_SLOTS-1:0]         o_wslot_ready,

  // Entry being admitted to the queue
  input  logic                             i_new_valid,
  input  q_entry_t                         i_new_entry,

  // Scheduler decision
  input  dp_cmd_t                          i_dp_cmd,
  output logic                             o_inflight_full,
  output logic                             o_fwd_ready,
  output logic                             o_inflight_empty,
  output logic                             o_wdb_empty,
  output logic                             o_wdata_empty,
  output logic     [MAX_RANKS-1:0]         o_rank_busy,

  // DFI data
  output logic     [NUM_PHASES-1:0]        o_dfi_wrdata_en,
  output logic     [DFI_DATA_W-1:0]        o_dfi_wrdata,
  output logic     [DFI_MASK_W-1:0]        o_dfi_wrdata_mask,
  input  logic     [NUM_PHASES-1:0]        i_dfi_rddata_valid,
  input  logic     [DFI_DATA_W-1:0]        i_dfi_rddata,

  // Returns
  output rret_t                            o_rret,
  output mrr_data_t                        o_mrr
);

  localparam int WDB_ROW_W = WSLOT_W + BEAT_W;
  localparam int TAIL_SUM_W = T_WRDATA_W + 2;
  localparam int TAIL_MAX = DECISION_TO_DFI - 1
      + (NUM_PHASES - 1 + (1 << T_WRDATA_W) - 1 + 16 - 1) / NUM_PHASES;
  localparam int TAIL_W = $clog2(TAIL_MAX + 1);

  // Command decode
  logic                       wr_push;
  logic                       rd_push;
  logic                       fwd_push;
  logic                       piece_valid;
  logic  [BEATS_PER_SLOT-1:0] piece_beats;
  logic                       ref_valid;

  // Write data buffer read port
  logic                       wr_read_en;
  logic  [     WDB_ROW_W-1:0] wr_read_row;
  logic                       fwd_read_en;
  logic  [     WDB_ROW_W-1:0] fwd_read_row;
  logic                       read_en;
  logic  [     WDB_ROW_W-1:0] read_row;
  logic  [    AXI_DATA_W-1:0] read_data;
  logic  [    AXI_STRB_W-1:0] read_strb;
  logic                       wr_done;
  logic  [       WSLOT_W-1:0] wr_done_slot;
  logic                       fwd_done;
  logic  [       WSLOT_W-1:0] fwd_done_slot;

  // Tracker head and returns
  logic                       tracker_empty;
  logic                       head_valid;
  logic  [        PORT_W-1:0] head_port;
  logic  [       RSLOT_W-1:0] head_rslot;
  logic                       head_bl32;
  logic                       head_half;
  logic                       head_mrr;
  logic  [        RANK_W-1:0] head_rank;
  logic                       head_pop;
  rret_t                      phy_beat;
  rret_t                      fwd_beat;
  logic                       fwd_take;
  logic                       fwd_idle;
  rret_t                      rret_nxt;

  // Data in flight per rank
  logic  [     MAX_RANKS-1:0] read_busy;
  logic  [               1:0][NUM_PHASES-1:0][TAIL_W-1:0] tail_for;
  logic  [     MAX_RANKS-1:0][1:0][NUM_PHASES-1:0] tail_raise;
  logic  [     MAX_RANKS-1:0][TAIL_W-1:0] write_tail_down;
  logic  [     MAX_RANKS-1:0][TAIL_W-1:0] write_tail_r;
  logic  [     MAX_RANKS-1:0][TAIL_W-1:0] write_tail_nxt;

  // Split the decision by operation
  always_comb begin
    wr_push  = (i_dp_cmd.op == DP_WR) || (i_dp_cmd.op == DP_MWR);
    rd_push  = (i_dp_cmd.op == DP_RD) || (i_dp_cmd.op == DP_MRR);
    fwd_push = (i_dp_cmd.op == DP_FWD);
  end

  // Pick out writes and forwards being admitted
  always_comb begin
    piece_valid = i_new_valid && i_new_entry.write;
    if (i_new_entry.len64) begin
      piece_beats = '1;
    end else if (i_new_entry.addr[0]) begin
      piece_beats = 4'b1100;
    end else begin
      piece_beats = 4'b0011;
    end
    ref_valid = i_new_valid && !i_new_entry.write && i_new_entry.fwd;
  end

  bsl_dp_wdb u_wdb (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .o_free_valid     (o_wdb_free_valid),
    .o_free_slot      (o_wdb_free_slot),
    .i_alloc          (i_wdb_alloc),
    .i_write          (i_wdb_write),
    .o_slot_ready     (o_wslot_ready),
    .o_empty          (o_wdb_empty),
    .i_piece_valid    (piece_valid),
    .i_piece_slot     (i_new_entry.wslot),
    .i_piece_beats    (piece_beats),
    .i_ref_valid      (ref_valid),
    .i_ref_slot       (i_new_entry.wslot),
    .i_write_done     (wr_done),
    .i_write_done_slot(wr_done_slot),
    .i_fwd_done       (fwd_done),
    .i_fwd_done_slot  (fwd_done_slot),
    .i_read_en        (read_en),
    .i_read_row       (read_row),
    .o_read_data      (read_data),
    .o_read_strb      (read_strb)
  );

  bsl_dp_wr_align u_wr_align (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_wrdata         (i_timing.wrdata),
    .i_push           (wr_push),
    .i_phase          (i_dp_cmd.phase),
    .i_bl32           (i_dp_cmd.bl32),
    .i_half           (i_dp_cmd.half),
    .i_wslot          (i_dp_cmd.wslot),
    .i_masked         (i_dp_cmd.op == DP_MWR),
    .i_last           (i_dp_cmd.last),
    .o_read_en        (wr_read_en),
    .o_read_row       (wr_read_row),
    .i_read_data      (read_data),
    .i_read_strb      (read_strb),
    .o_done           (wr_done),
    .o_done_slot      (wr_done_slot),
    .o_dfi_wrdata_en  (o_dfi_wrdata_en),
    .o_dfi_wrdata     (o_dfi_wrdata),
    .o_dfi_wrdata_mask(o_dfi_wrdata_mask)
  );

  bsl_dp_fwd u_fwd (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_push     (fwd_push),
    .i_bl32     (i_dp_cmd.bl32),
    .i_half     (i_dp_cmd.half),
    .i_wslot    (i_dp_cmd.wslot),
    .i_port     (i_dp_cmd.port),
    .i_rslot    (i_dp_cmd.rslot),
    .o_ready    (o_fwd_ready),
    .o_idle     (fwd_idle),
    .i_port_free(!wr_read_en),
    .o_read_en  (fwd_read_en),
    .o_read_row (fwd_read_row),
    .i_read_data(read_data),
    .o_done     (fwd_done),
    .o_done_slot(fwd_done_slot),
    .o_beat     (fwd_beat),
    .i_beat_take(fwd_take)
  );

  // Share the buffer read port, the DFI write path first
  assign read_en  = wr_read_en || fwd_read_en;
  assign read_row = wr_read_en ? wr_read_row : fwd_read_row;

  bsl_dp_tracker u_tracker (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push      (rd_push),
    .i_port      (i_dp_cmd.port),
    .i_rslot     (i_dp_cmd.rslot),
    .i_bl32      (i_dp_cmd.bl32 && (i_dp_cmd.op == DP_RD)),
    .i_half      (i_dp_cmd.half),
    .i_mrr       (i_dp_cmd.op == DP_MRR),
    .i_rank      (i_dp_cmd.rank),
    .o_full      (o_inflight_full),
    .o_empty     (tracker_empty),
    .o_rank_busy (read_busy),
    .o_head_valid(head_valid),
    .o_head_port (head_port),
    .o_head_rslot(head_rslot),
    .o_head_bl32 (head_bl32),
    .o_head_half (head_half),
    .o_head_mrr  (head_mrr),
    .o_head_rank (head_rank),
    .i_pop       (head_pop)
  );

  bsl_dp_rd_capture u_rd_capture (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_dfi_rddata_valid(i_dfi_rddata_valid),
    .i_dfi_rddata      (i_dfi_rddata),
    .i_head_valid      (head_valid),
    .i_head_port       (head_port),
    .i_head_rslot      (head_rslot),
    .i_head_bl32       (head_bl32),
    .i_head_half       (head_half),
    .i_head_mrr        (head_mrr),
    .i_head_rank       (head_rank),
    .o_pop             (head_pop),
    .o_beat            (phy_beat),
    .o_mrr             (o_mrr)
  );

  // Return read data first, forwarded beats in free cycles
  always_comb begin
    fwd_take = !phy_beat.valid && fwd_beat.valid;
    if (phy_beat.valid) begin
      rret_nxt = phy_beat;
    end else if (fwd_beat.valid) begin
      rret_nxt = fwd_beat;
    end else begin
      rret_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rret <= '0;
    end else begin
      o_rret <= rret_nxt;
    end
  end

  assign o_inflight_empty = tracker_empty && fwd_idle;

  // Count each rank's write data down to the cycle of its last DFI phase
  //
  // Writes leave in decision order at one latency, so a later write never
  // ends before an earlier one and one counter per rank is enough. The
  // counter is zero from the cycle that carries the last phase. The load and
  // its compare are made for every phase and burst length ahead of the
  // decision, which then only selects.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        logic [TAIL_SUM_W-1:0] tail_sum;
        tail_sum = TAIL_SUM_W'(p) + TAIL_SUM_W'(i_timing.wrdata)
            + ((b != 0) ? TAIL_SUM_W'(15) : TAIL_SUM_W'(7));
        tail_for[b][p] = TAIL_W'(DECISION_TO_DFI - 1) + TAIL_W'(tail_sum >> PHASE_W);
      end
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      write_tail_down[r] = (write_tail_r[r] != '0) ? write_tail_r[r] - 1'b1 : '0;
      for (int b = 0; b < 2; b++) begin
        for (int p = 0; p < NUM_PHASES; p++) begin
          tail_raise[r][b][p] = (tail_for[b][p] > write_tail_down[r]);
        end
      end
    end
  end

  // Select by the decision
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      write_tail_nxt[r] = write_tail_down[r];
      if (wr_push && (i_dp_cmd.rank == RANK_W'(r))
          && tail_raise[r][i_dp_cmd.bl32][i_dp_cmd.phase]) begin
        write_tail_nxt[r] = tail_for[i_dp_cmd.bl32][i_dp_cmd.phase];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_tail_r <= '0;
    end else begin
      write_tail_r <= write_tail_nxt;
    end
  end

  always_comb begin
    o_wdata_empty = 1'b1;
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_rank_busy[r] = read_busy[r] || (write_tail_r[r] != '0);
      o_wdata_empty = o_wdata_empty && (write_tail_r[r] == '0);
    end
  end

`ifndef SYNTHESIS
  a_one_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(phy_beat.valid && fwd_take))
  else $error("two beats for the return path in one cycle");

  a_read_port_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_read_en && fwd_read_en))
  else $error("write and forward reads collide on the buffer");

  a_rd_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_push |-> !o_inflight_full)
  else $error("RD or MRR decided while the tracker is full");

  a_fwd_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_push |-> o_fwd_ready)
  else $error("FWD decided while the datapath is not ready for it");

  a_slot_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_push || fwd_push |-> o_wslot_ready[i_dp_cmd.wslot])
  else $error("column command on slot %0d before its data is in", i_dp_cmd.wslot);

  a_wdata_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wdata_empty |=> o_dfi_wrdata_en == '0)
  else $error("write data on the DFI after the status showed none in flight");

  a_rank_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dp_cmd.op == DP_MRR |-> int'(i_dp_cmd.rank) < NUM_RANKS)
  else $error("MRR to rank %0d of a %0d-rank build", i_dp_cmd.rank, NUM_RANKS);
`endif

endmodule
