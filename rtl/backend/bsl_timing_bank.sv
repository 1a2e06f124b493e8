// Bank timing counters of one rank

module bsl_timing_bank
  import bsl_pkg::*;
#(
  parameter int RANK = 0
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  // Only the bank constraints are counted here.
  input  timing_t                             i_timing,
  input  issue_decode_t [1:0]                 i_issue_decode,
  input  logic                                i_freeze,
  input  logic                                i_swap,
  input  logic signed [2:0]                   i_shift,

  // Next-cycle legality from each bank's own counters
  output phase_mask_t [NUM_BANKS-1:0]         o_act_legal,
  output phase_mask_t [NUM_BANKS-1:0]         o_column_legal,
  output phase_mask_t [NUM_BANKS-1:0]         o_mwr_legal,
  output phase_mask_t [NUM_BANKS-1:0]         o_pre_legal,
  output phase_mask_t [NUM_BANKS-1:0]         o_refpb_legal
);

  logic [1:0]                slot_on_rank;
  logic [1:0][NUM_BANKS-1:0] slot_bank;
  logic [1:0][NUM_PHASES-1:0]   slot_select;
  logic [1:0][2*NUM_PHASES-1:0] slot_burst;

  logic [1:0] act_load;
  logic [1:0] pre_load;
  logic [1:0] refpb_load;
  logic [1:0] activate_load;
  logic [1:0] rd_load;
  logic [1:0] wr_load;

  logic        [1:0][T_RCD_W + RESCALE_BITS-1:0]   rcd_value;
  logic        [1:0][T_RC_W + RESCALE_BITS-1:0]    rc_value;
  logic        [1:0][T_RAS_W + RESCALE_BITS-1:0]   ras_value;
  logic        [1:0][T_RP_W + RESCALE_BITS-1:0]    rppb_value;
  logic        [1:0][T_RFCPB_W + RESCALE_BITS-1:0] rfcpb_value;
  logic        [1:0][T_RTP_W + RESCALE_BITS:0]     rtp_value;
  logic        [1:0][T_WR_W + RESCALE_BITS:0]      wr_value;
  logic        [1:0][T_CCDMW_W + RESCALE_BITS:0]   ccdmw_value;
  logic        [1:0][T_RRD_W + RESCALE_BITS-1:0]   rrd_value;
  phase_mask_t [1:0]                               rcd_value_legal;
  phase_mask_t [1:0]                               rc_value_legal;
  phase_mask_t [1:0]                               ras_value_legal;
  phase_mask_t [1:0]                               rppb_value_legal;
  phase_mask_t [1:0]                               rfcpb_value_legal;
  phase_mask_t [1:0]                               rtp_value_legal;
  phase_mask_t [1:0]                               wr_value_legal;
  phase_mask_t [1:0]                               ccdmw_value_legal;
  phase_mask_t [1:0]                               rrd_value_legal;

  // Decode the issue slots for this rank
  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign slot_on_rank[s] = i_issue_decode[s].cs[RANK];
    assign slot_select[s] = i_issue_decode[s].phase;
    assign slot_burst[s] = i_issue_decode[s].burst;
    assign slot_bank[s] = i_issue_decode[s].bank;

    assign act_load[s] = slot_on_rank[s] && i_issue_decode[s].act;
    assign pre_load[s] = slot_on_rank[s] && i_issue_decode[s].pre;
    assign refpb_load[s] = slot_on_rank[s] && i_issue_decode[s].refpb;
    assign rd_load[s] = slot_on_rank[s] && i_issue_decode[s].rd;
    assign wr_load[s] = slot_on_rank[s] && i_issue_decode[s].wr;
    assign activate_load[s] = act_load[s] || refpb_load[s];
  end

  // Load values of each field
  bsl_timing_load #(
    .FIELD_W(T_RCD_W),
    .BURST  (1'b0)
  ) u_rcd_load (
    .i_time (i_timing.rcd),
    .i_select(slot_select),
    .o_value(rcd_value),
    .o_legal(rcd_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_RC_W),
    .BURST  (1'b0)
  ) u_rc_load (
    .i_time (i_timing.rc),
    .i_select(slot_select),
    .o_value(rc_value),
    .o_legal(rc_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_RAS_W),
    .BURST  (1'b0)
  ) u_ras_load (
    .i_time (i_timing.ras),
    .i_select(slot_select),
    .o_value(ras_value),
    .o_legal(ras_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_RP_W),
    .BURST  (1'b0)
  ) u_rppb_load (
    .i_time (i_timing.rppb),
    .i_select(slot_select),
    .o_value(rppb_value),
    .o_legal(rppb_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_RFCPB_W),
    .BURST  (1'b0)
  ) u_rfcpb_load (
    .i_time (i_timing.rfcpb),
    .i_select(slot_select),
    .o_value(rfcpb_value),
    .o_legal(rfcpb_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_RTP_W),
    .BURST  (1'b1)
  ) u_rtp_load (
    .i_time (i_timing.rtp),
    .i_select(slot_burst),
    .o_value(rtp_value),
    .o_legal(rtp_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_WR_W),
    .BURST  (1'b1)
  ) u_wr_load (
    .i_time (i_timing.wr),
    .i_select(slot_burst),
    .o_value(wr_value),
    .o_legal(wr_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_CCDMW_W),
    .BURST  (1'b1)
  ) u_ccdmw_load (
    .i_time (i_timing.ccdmw),
    .i_select(slot_burst),
    .o_value(ccdmw_value),
    .o_legal(ccdmw_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_RRD_W),
    .BURST  (1'b0)
  ) u_rrd_load (
    .i_time (i_timing.rrd),
    .i_select(slot_select),
    .o_value(rrd_value),
    .o_legal(rrd_value_legal)
  );

  // Counters of each bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic        [1:0] act_here;
    logic        [1:0] pre_here;
    logic        [1:0] refpb_here;
    logic        [1:0] rd_here;
    logic        [1:0] wr_here;
    logic        [1:0] activate_other;
    phase_mask_t       rcd_legal;
    phase_mask_t       rc_legal;
    phase_mask_t       ras_legal;
    phase_mask_t       rppb_legal;
    phase_mask_t       rfcpb_legal;
    phase_mask_t       rtp_legal;
    phase_mask_t       wr_legal;
    phase_mask_t       ccdmw_legal;
    phase_mask_t       rrd_legal;

    for (genvar s = 0; s < 2; s++) begin : g_slot
      assign act_here[s] = act_load[s] && slot_bank[s][b];
      assign pre_here[s] = pre_load[s] && slot_bank[s][b];
      assign refpb_here[s] = refpb_load[s] && slot_bank[s][b];
      assign rd_here[s] = rd_load[s] && slot_bank[s][b];
      assign wr_here[s] = wr_load[s] && slot_bank[s][b];
      assign activate_other[s] = activate_load[s] && !slot_bank[s][b];
    end

    bsl_timing_counter #(
      .FIELD_W(T_RCD_W),
      .BURST  (1'b0)
    ) u_rcd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (i_timing.rcd),
      .i_load_value(rcd_value),
      .i_load_legal(rcd_value_legal),
      .i_load      (act_here),
      .i_select    (slot_select),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (rcd_legal)
    );

    bsl_timing_counter #(
      .FIELD_W(T_RC_W),
      .BURST  (1'b0)
    ) u_rc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (i_timing.rc),
      .i_load_value(rc_value),
      .i_load_legal(rc_value_legal),
      .i_load      (act_here),
      .i_select    (slot_select),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (rc_legal)
    );

    bsl_timing_counter #(
      .FIELD_W(T_RAS_W),
      .BURST  (1'b0)
    ) u_ras (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (i_timing.ras),
      .i_load_value(ras_value),
      .i_load_legal(ras_value_legal),
      .i_load      (act_here),
      .i_select    (slot_select),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (ras_legal)
    );

    bsl_timing_counter #(
      .FIELD_W(T_RP_W),
      .BURST  (1'b0)
    ) u_rppb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (i_timing.rppb),
      .i_load_value(rppb_value),
      .i_load_legal(rppb_value_legal),
      .i_load      (pre_here),
      .i_select    (slot_select),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (rppb_legal)
    );

    bsl_timing_counter #(
      .FIELD_W(T_RFCPB_W),
      .BURST  (1'b0)
    ) u_rfcpb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (i_timing.rfcpb),
      .i_load_value(rfcpb_value),
      .i_load_legal(rfcpb_value_legal),
      .i_load      (refpb_here),
      .i_select    (slot_select),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (rfcpb_legal)
    );

    bsl_timing_counter #(
      .FIELD_W(T_RTP_W),
      .BURST  (1'b1)
    ) u_rtp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (i_timing.rtp),
      .i_load_value(rtp_value),
      .i_load_legal(rtp_value_legal),
      .i_load      (rd_here),
      .i_select    (slot_burst),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (rtp_legal)
    );

    bsl_timing_counter #(
      .FIELD_W(T_WR_W),
      .BURST  (1'b1)
    ) u_wr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (i_timing.wr),
      .i_load_value(wr_value),
      .i_load_legal(wr_value_legal),
      .i_load      (wr_here),
      .i_select    (slot_burst),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (wr_legal)
    );

    bsl_timing_counter #(
      .FIELD_W(T_CCDMW_W),
      .BURST  (1'b1)
    ) u_ccdmw (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (i_timing.ccdmw),
      .i_load_value(ccdmw_value),
      .i_load_legal(ccdmw_value_legal),
      .i_load      (wr_here),
      .i_select    (slot_burst),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (ccdmw_legal)
    );

    bsl_timing_counter #(
      .FIELD_W(T_RRD_W),
      .BURST  (1'b0)
    ) u_rrd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (i_timing.rrd),
      .i_load_value(rrd_value),
      .i_load_legal(rrd_value_legal),
      .i_load      (activate_other),
      .i_select    (slot_select),
      .i_freeze    (i_freeze),
      .i_swap      (i_swap),
      .i_shift     (i_shift),
      .o_legal_nxt (rrd_legal)
    );

    // Group the counters by the commands they gate
    assign o_act_legal[b] = rc_legal & rppb_legal & rfcpb_legal & rrd_legal;
    assign o_column_legal[b] = rcd_legal;
    assign o_mwr_legal[b] = rcd_legal & ccdmw_legal;
    assign o_pre_legal[b] = ras_legal & rtp_legal & wr_legal;
    assign o_refpb_legal[b] = rppb_legal & rfcpb_legal & rrd_legal;
  end

endmodule
