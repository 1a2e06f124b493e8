// Timing counters of one rank

module bsl_timing_rank
  import bsl_pkg::*;
#(
  parameter int RANK = 0
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  // The column-to-column spacings and PHY latencies are not counted here.
  input  timing_t                       i_timing,
  input  issue_decode_t [1:0]           i_issue_decode,
  input  logic                          i_freeze,
  input  logic                          i_swap,
  input  logic signed [2:0]             i_shift,

  // Next-cycle legality from the bank and rank counters alone
  output rank_legal_t                   o_legal_nxt
);

  logic [1:0]              slot_on_rank;
  logic [1:0][NUM_PHASES-1:0]   slot_select;

  logic [1:0] act_load;
  logic [1:0] pre_load;
  logic [1:0] prea_load;
  logic [1:0] precharge_load;
  logic [1:0] refpb_load;
  logic [1:0] activate_load;
  logic [1:0] refab_load;
  logic [1:0] pde_load;
  logic [1:0] pdx_load;
  logic [1:0] sre_load;
  logic [1:0] srx_load;
  logic [1:0] mrw_load;
  logic [1:0] mrr_load;
  logic [1:0] zqstart_load;
  logic [1:0] zqlatch_load;

  logic        [1:0][T_RP_W + RESCALE_BITS-1:0]      rppb_value;
  logic        [1:0][T_RP_W + RESCALE_BITS-1:0]      rpab_value;
  logic        [1:0][T_FAW_W + RESCALE_BITS-1:0]     faw_value;
  logic        [1:0][T_PPD_W + RESCALE_BITS-1:0]     ppd_value;
  logic        [1:0][T_PBR2PBR_W + RESCALE_BITS-1:0] pbr2pbr_value;
  logic        [1:0][T_RFCAB_W + RESCALE_BITS-1:0]   rfcab_value;
  logic        [1:0][T_XP_W + RESCALE_BITS-1:0]      xp_value;
  logic        [1:0][T_CKE_W + RESCALE_BITS-1:0]     cke_value;
  logic        [1:0][T_SR_W + RESCALE_BITS-1:0]      sr_value;
  logic        [1:0][T_XSR_W + RESCALE_BITS-1:0]     xsr_value;
  logic        [1:0][T_MRW_W + RESCALE_BITS-1:0]     mrw_value;
  logic        [1:0][T_MRD_W + RESCALE_BITS-1:0]     mrd_value;
  logic        [1:0][T_MRR_W + RESCALE_BITS-1:0]     mrr_value;
  logic        [1:0][T_ZQCAL_W + RESCALE_BITS-1:0]   zqcal_value;
  logic        [1:0][T_ZQLAT_W + RESCALE_BITS-1:0]   zqlat_value;
  phase_mask_t [1:0]                                 rppb_value_legal;
  phase_mask_t [1:0]                                 rpab_value_legal;
  phase_mask_t [1:0]                                 ppd_value_legal;
  phase_mask_t [1:0]                                 pbr2pbr_value_legal;
  phase_mask_t [1:0]                                 rfcab_value_legal;
  phase_mask_t [1:0]                                 xp_value_legal;
  phase_mask_t [1:0]                                 cke_value_legal;
  phase_mask_t [1:0]                                 sr_value_legal;
  phase_mask_t [1:0]                                 xsr_value_legal;
  phase_mask_t [1:0]                                 mrw_value_legal;
  phase_mask_t [1:0]                                 mrd_value_legal;
  phase_mask_t [1:0]                                 mrr_value_legal;
  phase_mask_t [1:0]                                 zqcal_value_legal;
  phase_mask_t [1:0]                                 zqlat_value_legal;
  // A new window entry is never the oldest, so its legality is not used.
  phase_mask_t [1:0]                                 faw_value_legal;

  phase_mask_t ppd_legal;
  phase_mask_t closed_legal;
  phase_mask_t rpab_legal;
  phase_mask_t pbr2pbr_legal;
  phase_mask_t rfcab_legal;
  phase_mask_t xp_legal;
  phase_mask_t cke_legal;
  phase_mask_t sr_legal;
  phase_mask_t xsr_legal;
  phase_mask_t mrw_legal;
  phase_mask_t mrd_legal;
  phase_mask_t mrr_legal;
  phase_mask_t zqcal_legal;
  phase_mask_t zqlat_legal;
  phase_mask_t faw_legal;

  phase_mask_t [NUM_BANKS-1:0] act_legal;
  phase_mask_t [NUM_BANKS-1:0] column_legal;
  phase_mask_t [NUM_BANKS-1:0] mwr_legal;
  phase_mask_t [NUM_BANKS-1:0] pre_legal;
  phase_mask_t [NUM_BANKS-1:0] refpb_legal;

  phase_mask_t any_legal;
  phase_mask_t common_legal;
  phase_mask_t row_legal;
  phase_mask_t prea_banks_legal;

  // Decode the issue slots for this rank
  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign slot_on_rank[s] = i_issue_decode[s].cs[RANK];
    assign slot_select[s] = i_issue_decode[s].phase;

    assign act_load[s] = slot_on_rank[s] && i_issue_decode[s].act;
    assign pre_load[s] = slot_on_rank[s] && i_issue_decode[s].pre;
    assign prea_load[s] = slot_on_rank[s] && i_issue_decode[s].prea;
    assign refpb_load[s] = slot_on_rank[s] && i_issue_decode[s].refpb;
    assign refab_load[s] = slot_on_rank[s] && i_issue_decode[s].refab;
    assign pde_load[s] = slot_on_rank[s] && i_issue_decode[s].pde;
    assign pdx_load[s] = slot_on_rank[s] && i_issue_decode[s].pdx;
    assign sre_load[s] = slot_on_rank[s] && i_issue_decode[s].sre;
    assign srx_load[s] = slot_on_rank[s] && i_issue_decode[s].srx;
    assign mrw_load[s] = slot_on_rank[s] && i_issue_decode[s].mrw;
    assign mrr_load[s] = slot_on_rank[s] && i_issue_decode[s].mrr;
    assign zqstart_load[s] = slot_on_rank[s] && i_issue_decode[s].zqstart;
    assign zqlatch_load[s] = slot_on_rank[s] && i_issue_decode[s].zqlatch;
    assign precharge_load[s] = pre_load[s] || prea_load[s];
    assign activate_load[s] = act_load[s] || refpb_load[s];
  end

  // Load values of each field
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
    .FIELD_W(T_RP_W),
    .BURST  (1'b0)
  ) u_rpab_load (
    .i_time (i_timing.rpab),
    .i_select(slot_select),
    .o_value(rpab_value),
    .o_legal(rpab_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_FAW_W),
    .BURST  (1'b0)
  ) u_faw_load (
    .i_time (i_timing.faw),
    .i_select(slot_select),
    .o_value(faw_value),
    .o_legal(faw_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_PPD_W),
    .BURST  (1'b0)
  ) u_ppd_load (
    .i_time (i_timing.ppd),
    .i_select(slot_select),
    .o_value(ppd_value),
    .o_legal(ppd_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_PBR2PBR_W),
    .BURST  (1'b0)
  ) u_pbr2pbr_load (
    .i_time (i_timing.pbr2pbr),
    .i_select(slot_select),
    .o_value(pbr2pbr_value),
    .o_legal(pbr2pbr_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_RFCAB_W),
    .BURST  (1'b0)
  ) u_rfcab_load (
    .i_time (i_timing.rfcab),
    .i_select(slot_select),
    .o_value(rfcab_value),
    .o_legal(rfcab_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_XP_W),
    .BURST  (1'b0)
  ) u_xp_load (
    .i_time (i_timing.xp),
    .i_select(slot_select),
    .o_value(xp_value),
    .o_legal(xp_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_CKE_W),
    .BURST  (1'b0)
  ) u_cke_load (
    .i_time (i_timing.cke),
    .i_select(slot_select),
    .o_value(cke_value),
    .o_legal(cke_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_SR_W),
    .BURST  (1'b0)
  ) u_sr_load (
    .i_time (i_timing.sr),
    .i_select(slot_select),
    .o_value(sr_value),
    .o_legal(sr_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_XSR_W),
    .BURST  (1'b0)
  ) u_xsr_load (
    .i_time (i_timing.xsr),
    .i_select(slot_select),
    .o_value(xsr_value),
    .o_legal(xsr_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_MRW_W),
    .BURST  (1'b0)
  ) u_mrw_load (
    .i_time (i_timing.mrw),
    .i_select(slot_select),
    .o_value(mrw_value),
    .o_legal(mrw_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_MRD_W),
    .BURST  (1'b0)
  ) u_mrd_load (
    .i_time (i_timing.mrd),
    .i_select(slot_select),
    .o_value(mrd_value),
    .o_legal(mrd_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_MRR_W),
    .BURST  (1'b0)
  ) u_mrr_load (
    .i_time (i_timing.mrr),
    .i_select(slot_select),
    .o_value(mrr_value),
    .o_legal(mrr_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_ZQCAL_W),
    .BURST  (1'b0)
  ) u_zqcal_load (
    .i_time (i_timing.zqcal),
    .i_select(slot_select),
    .o_value(zqcal_value),
    .o_legal(zqcal_value_legal)
  );

  bsl_timing_load #(
    .FIELD_W(T_ZQLAT_W),
    .BURST  (1'b0)
  ) u_zqlat_load (
    .i_time (i_timing.zqlat),
    .i_select(slot_select),
    .o_value(zqlat_value),
    .o_legal(zqlat_value_legal)
  );

  // Rank counters
  bsl_timing_counter #(
    .FIELD_W(T_PPD_W),
    .BURST  (1'b0)
  ) u_ppd (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.ppd),
    .i_load_value(ppd_value),
    .i_load_legal(ppd_value_legal),
    .i_load      (precharge_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (ppd_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_RP_W),
    .BURST  (1'b0)
  ) u_closed (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.rppb),
    .i_load_value(rppb_value),
    .i_load_legal(rppb_value_legal),
    .i_load      (pre_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (closed_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_RP_W),
    .BURST  (1'b0)
  ) u_rpab (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.rpab),
    .i_load_value(rpab_value),
    .i_load_legal(rpab_value_legal),
    .i_load      (prea_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (rpab_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_PBR2PBR_W),
    .BURST  (1'b0)
  ) u_pbr2pbr (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.pbr2pbr),
    .i_load_value(pbr2pbr_value),
    .i_load_legal(pbr2pbr_value_legal),
    .i_load      (refpb_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (pbr2pbr_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_RFCAB_W),
    .BURST  (1'b0)
  ) u_rfcab (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.rfcab),
    .i_load_value(rfcab_value),
    .i_load_legal(rfcab_value_legal),
    .i_load      (refab_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (rfcab_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_XP_W),
    .BURST  (1'b0)
  ) u_xp (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.xp),
    .i_load_value(xp_value),
    .i_load_legal(xp_value_legal),
    .i_load      (pdx_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (xp_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_CKE_W),
    .BURST  (1'b0)
  ) u_cke (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.cke),
    .i_load_value(cke_value),
    .i_load_legal(cke_value_legal),
    .i_load      (pde_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (cke_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_SR_W),
    .BURST  (1'b0)
  ) u_sr (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.sr),
    .i_load_value(sr_value),
    .i_load_legal(sr_value_legal),
    .i_load      (sre_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (sr_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_XSR_W),
    .BURST  (1'b0)
  ) u_xsr (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.xsr),
    .i_load_value(xsr_value),
    .i_load_legal(xsr_value_legal),
    .i_load      (srx_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (xsr_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_MRW_W),
    .BURST  (1'b0)
  ) u_mrw (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.mrw),
    .i_load_value(mrw_value),
    .i_load_legal(mrw_value_legal),
    .i_load      (mrw_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (mrw_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_MRD_W),
    .BURST  (1'b0)
  ) u_mrd (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.mrd),
    .i_load_value(mrd_value),
    .i_load_legal(mrd_value_legal),
    .i_load      (mrw_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (mrd_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_MRR_W),
    .BURST  (1'b0)
  ) u_mrr (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.mrr),
    .i_load_value(mrr_value),
    .i_load_legal(mrr_value_legal),
    .i_load      (mrr_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (mrr_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_ZQCAL_W),
    .BURST  (1'b0)
  ) u_zqcal (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.zqcal),
    .i_load_value(zqcal_value),
    .i_load_legal(zqcal_value_legal),
    .i_load      (zqstart_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (zqcal_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(T_ZQLAT_W),
    .BURST  (1'b0)
  ) u_zqlat (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_timing.zqlat),
    .i_load_value(zqlat_value),
    .i_load_legal(zqlat_value_legal),
    .i_load      (zqlatch_load),
    .i_select    (slot_select),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (zqlat_legal)
  );

  bsl_timing_faw u_faw (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_load_value(faw_value),
    .i_load      (activate_load),
    .i_freeze    (i_freeze),
    .i_swap      (i_swap),
    .i_shift     (i_shift),
    .o_legal_nxt (faw_legal)
  );

  // Bank counters
  bsl_timing_bank #(
    .RANK(RANK)
  ) u_bank (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_timing      (i_timing),
    .i_issue_decode(i_issue_decode),
    .i_freeze      (i_freeze),
    .i_swap        (i_swap),
    .i_shift       (i_shift),
    .o_act_legal   (act_legal),
    .o_column_legal(column_legal),
    .o_mwr_legal   (mwr_legal),
    .o_pre_legal   (pre_legal),
    .o_refpb_legal (refpb_legal)
  );

  // Combine the rank-wide gates
  always_comb begin
    any_legal = rfcab_legal & xp_legal & xsr_legal & zqlat_legal;
    common_legal = any_legal & mrd_legal & mrr_legal;
    row_legal = common_legal & rpab_legal & faw_legal;
    prea_banks_legal = '1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      prea_banks_legal &= pre_legal[b];
    end
  end

  // Gate the bank commands
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_legal_nxt.bank[b].act = row_legal & act_legal[b];
      o_legal_nxt.bank[b].rd16 = any_legal & mrd_legal & column_legal[b];
      o_legal_nxt.bank[b].rd32 = any_legal & mrd_legal & column_legal[b];
      o_legal_nxt.bank[b].wr16 = common_legal & column_legal[b];
      o_legal_nxt.bank[b].wr32 = common_legal & column_legal[b];
      o_legal_nxt.bank[b].mwr = common_legal & mwr_legal[b];
      o_legal_nxt.bank[b].pre = common_legal & ppd_legal & pre_legal[b];
      o_legal_nxt.bank[b].refpb = row_legal & refpb_legal[b] & pbr2pbr_legal;
    end
  end

  // Gate the rank commands
  always_comb begin
    o_legal_nxt.prea = common_legal & ppd_legal & prea_banks_legal;
    o_legal_nxt.refab = common_legal & closed_legal & rpab_legal;
    o_legal_nxt.mrw = any_legal & mrr_legal & mrw_legal;
    o_legal_nxt.mrr = any_legal & mrd_legal;
    o_legal_nxt.sre = common_legal & closed_legal & rpab_legal;
    o_legal_nxt.srx = common_legal & sr_legal;
    o_legal_nxt.pde = common_legal & closed_legal & rpab_legal;
    o_legal_nxt.pdx = common_legal & cke_legal;
    o_legal_nxt.zqstart = common_legal;
    o_legal_nxt.zqlatch = common_legal & zqcal_legal;
  end

endmodule
