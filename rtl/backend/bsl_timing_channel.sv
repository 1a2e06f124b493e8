// Column command spacing of one channel

module bsl_timing_channel
  import bsl_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  // Only the column-to-column spacings are counted here.
  input  timing_t                       i_timing,
  // Bank, row, column and mode-register fields do not affect these counters.
  input  issue_decode_t [1:0]           i_issue_decode,
  input  logic                          i_freeze,
  input  logic                          i_swap,
  input  logic signed [2:0]             i_shift,

  // Next-cycle legality of reads (RD, MRR) and writes (WR, MWR) per rank
  output phase_mask_t [NUM_RANKS-1:0]   o_read_legal_nxt,
  output phase_mask_t [NUM_RANKS-1:0]   o_write_legal_nxt
);

  logic [1:0]                slot_read;
  logic [1:0]                slot_write;
  logic [1:0][2*NUM_PHASES-1:0] slot_burst;
  logic [NUM_RANKS-1:0][1:0] read_here;
  logic [NUM_RANKS-1:0][1:0] write_here;

  logic        [1:0][T_CCD_W + RESCALE_BITS:0] ccd_value;
  logic        [1:0][T_RTW_W + RESCALE_BITS:0] rtw_value;
  logic        [1:0][T_WTR_W + RESCALE_BITS:0] wtr_value;
  phase_mask_t [1:0]                           ccd_value_legal;
  phase_mask_t [1:0]                           rtw_value_legal;
  phase_mask_t [1:0]                           wtr_value_legal;

  phase_mask_t [NUM_RANKS-1:0] ccd_rd_legal;
  phase_mask_t [NUM_RANKS-1:0] ccd_wr_legal;
  phase_mask_t [NUM_RANKS-1:0] rtw_legal;
  phase_mask_t [NUM_RANKS-1:0] wtr_legal;
  phase_mask_t [NUM_RANKS-1:0] rd_rd_rank_legal;
  phase_mask_t [NUM_RANKS-1:0] wr_wr_rank_legal;
  phase_mask_t [NUM_RANKS-1:0] rd_wr_rank_legal;
  phase_mask_t [NUM_RANKS-1:0] wr_rd_rank_legal;

  // Keep same-direction bursts a whole burst apart on the data bus
  localparam int BL16_TCK = 8;

  logic [T_CCD_W-1:0] ccd_time;

  assign ccd_time = (i_timing.ccd < T_CCD_W'(BL16_TCK)) ? T_CCD_W'(BL16_TCK) : i_timing.ccd;

  // Decode column commands, a MRR counting as BL16
  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign slot_read[s] = i_issue_decode[s].rd || i_issue_decode[s].mrr;
    assign slot_write[s] = i_issue_decode[s].wr;
    assign slot_burst[s] = i_issue_decode[s].burst;

    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      assign read_here[r][s] = slot_read[s] && i_issue_decode[s].cs[r];
      assign write_here[r][s] = slot_write[s] && i_issue_decode[s].cs[r];
    end
  end

  // Load values of each field
  bsl_timing_load #(
    .FIELD_W(T_CCD_W),
    .BURST  (1'b1)
  ) u_ccd_load (
    .i_time (ccd_time),
    .i_select(slot_burst),
    .o_value(ccd_value),
    .o_legal(ccd_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_RTW_W),
    .BURST  (1'b1)
  ) u_rtw_load (
    .i_time (i_timing.rtw),
    .i_select(slot_burst),
    .o_value(rtw_value),
    .o_legal(rtw_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_WTR_W),
    .BURST  (1'b1)
  ) u_wtr_load (
    .i_time (i_timing.wtr),
    .i_select(slot_burst),
    .o_value(wtr_value),
    .o_legal(wtr_value_legal)
  );

  // Same-rank counters, indexed by the rank of the earlier command
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    bsl_timing_counter #(
      .FIELD_W(T_CCD_W),
      .BURST  (1'b1)
    ) u_ccd_rd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (ccd_time),
      .i_load_value(ccd_value),
      .i_load_legal(ccd_value_legal),
      .i_load      (read_here[r]),
      .i_select    (slot_burst),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (ccd_rd_legal[r])
    );

    bsl_timing_counter #(
      .FIELD_W(T_CCD_W),
      .BURST  (1'b1)
    ) u_ccd_wr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (ccd_time),
      .i_load_value(ccd_value),
      .i_load_legal(ccd_value_legal),
      .i_load      (write_here[r]),
      .i_select    (slot_burst),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (ccd_wr_legal[r])
    );

    bsl_timing_counter #(
      .FIELD_W(T_RTW_W),
      .BURST  (1'b1)
    ) u_rtw (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (i_timing.rtw),
      .i_load_value(rtw_value),
      .i_load_legal(rtw_value_legal),
      .i_load      (read_here[r]),
      .i_select    (slot_burst),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (rtw_legal[r])
    );

    bsl_timing_counter #(
      .FIELD_W(T_WTR_W),
      .BURST  (1'b1)
    ) u_wtr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (i_timing.wtr),
      .i_load_value(wtr_value),
      .i_load_legal(wtr_value_legal),
      .i_load      (write_here[r]),
      .i_select    (slot_burst),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (wtr_legal[r])
    );
  end

  // Rank switch counters, indexed by the rank of the earlier command
  if (NUM_RANKS > 1) begin : g_switch
    logic        [1:0][T_RANK_W + RESCALE_BITS:0] rd_rd_rank_value;
    logic        [1:0][T_RANK_W + RESCALE_BITS:0] wr_wr_rank_value;
    logic        [T_RANK_W-1:0]                   rd_rd_rank_time;
    logic        [T_RANK_W-1:0]                   wr_wr_rank_time;
    logic        [1:0][T_RANK_W + RESCALE_BITS:0] rd_wr_rank_value;
    logic        [1:0][T_RANK_W + RESCALE_BITS:0] wr_rd_rank_value;
    phase_mask_t [1:0]                            rd_rd_rank_value_legal;
    phase_mask_t [1:0]                            wr_wr_rank_value_legal;
    phase_mask_t [1:0]                            rd_wr_rank_value_legal;
    phase_mask_t [1:0]                            wr_rd_rank_value_legal;

    assign rd_rd_rank_time = (i_timing.rd_rd_rank < T_RANK_W'(BL16_TCK)) ?
        T_RANK_W'(BL16_TCK) : i_timing.rd_rd_rank;
    assign wr_wr_rank_time = (i_timing.wr_wr_rank < T_RANK_W'(BL16_TCK)) ?
        T_RANK_W'(BL16_TCK) : i_timing.wr_wr_rank;

    bsl_timing_load #(
      .FIELD_W(T_RANK_W),
      .BURST  (1'b1)
    ) u_rd_rd_rank_load (
      .i_time (rd_rd_rank_time),
      .i_select(slot_burst),
      .o_value(rd_rd_rank_value),
      .o_legal(rd_rd_rank_value_legal)
    );

    bsl_timing_load #(
      .FIELD_W(T_RANK_W),
      .BURST  (1'b1)
    ) u_wr_wr_rank_load (
      .i_time (wr_wr_rank_time),
      .i_select(slot_burst),
      .o_value(wr_wr_rank_value),
      .o_legal(wr_wr_rank_value_legal)
    );

    bsl_timing_load #(
      .FIELD_W(T_RANK_W),
      .BURST  (1'b1)
    ) u_rd_wr_rank_load (
      .i_time (i_timing.rd_wr_rank),
      .i_select(slot_burst),
      .o_value(rd_wr_rank_value),
      .o_legal(rd_wr_rank_value_legal)
    );

    bsl_timing_load #(
      .FIELD_W(T_RANK_W),
      .BURST  (1'b1)
    ) u_wr_rd_rank_load (
      .i_time (i_timing.wr_rd_rank),
      .i_select(slot_burst),
      .o_value(wr_rd_rank_value),
      .o_legal(wr_rd_rank_value_legal)
    );

    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      bsl_timing_counter #(
        .FIELD_W(T_RANK_W),
        .BURST  (1'b1)
      ) u_rd_rd_rank (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_time      (rd_rd_rank_time),
        .i_load_value(rd_rd_rank_value),
        .i_load_legal(rd_rd_rank_value_legal),
        .i_load      (read_here[r]),
        .i_select    (slot_burst),
        .i_freeze    (i_freeze),
        .i_swap      (i_swap),
        .i_shift     (i_shift),
        .o_legal_nxt (rd_rd_rank_legal[r])
      );

      bsl_timing_counter #(
        .FIELD_W(T_RANK_W),
        .BURST  (1'b1)
      ) u_wr_wr_rank (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_time      (wr_wr_rank_time),
        .i_load_value(wr_wr_rank_value),
        .i_load_legal(wr_wr_rank_value_legal),
        .i_load      (write_here[r]),
        .i_select    (slot_burst),
        .i_freeze    (i_freeze),
        .i_swap      (i_swap),
        .i_shift     (i_shift),
        .o_legal_nxt (wr_wr_rank_legal[r])
      );

      bsl_timing_counter #(
        .FIELD_W(T_RANK_W),
        .BURST  (1'b1)
      ) u_rd_wr_rank (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_time      (i_timing.rd_wr_rank),
        .i_load_value(rd_wr_rank_value),
        .i_load_legal(rd_wr_rank_value_legal),
        .i_load      (read_here[r]),
        .i_select    (slot_burst),
        .i_freeze    (i_freeze),
        .i_swap      (i_swap),
        .i_shift     (i_shift),
        .o_legal_nxt (rd_wr_rank_legal[r])
      );

      bsl_timing_counter #(
        .FIELD_W(T_RANK_W),
        .BURST  (1'b1)
      ) u_wr_rd_rank (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_time      (i_timing.wr_rd_rank),
        .i_load_value(wr_rd_rank_value),
        .i_load_legal(wr_rd_rank_value_legal),
        .i_load      (write_here[r]),
        .i_select    (slot_burst),
        .i_freeze    (i_freeze),
        .i_swap      (i_swap),
        .i_shift     (i_shift),
        .o_legal_nxt (wr_rd_rank_legal[r])
      );
    end
  end else begin : g_single
    assign rd_rd_rank_legal = '1;
    assign wr_wr_rank_legal = '1;
    assign rd_wr_rank_legal = '1;
    assign wr_rd_rank_legal = '1;
  end

  // Gate each rank by its own and the other ranks' column commands
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      o_read_legal_nxt[r] = ccd_rd_legal[r] & wtr_legal[r];
      o_write_legal_nxt[r] = ccd_wr_legal[r] & rtw_legal[r];
      for (int o = 0; o < NUM_RANKS; o++) begin
        if (o != r) begin
          o_read_legal_nxt[r] &= rd_rd_rank_legal[o] & wr_rd_rank_legal[o];
          o_write_legal_nxt[r] &= wr_wr_rank_legal[o] & rd_wr_rank_legal[o];
        end
      end
    end
  end

endmodule
