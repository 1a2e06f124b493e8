// Minimum spacing cover points

module bsl_spacing_cover
  import bsl_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RULES = 31
) (
  input logic                                              i_clk,
  input logic [MAX_CHANNELS-1:0][NUM_RULES-1:0][31:0]      i_min_hits
);

  // Spacing rules of the device model that landed exactly on their minimum
  covergroup cg_min_spacing with function sample (int rule);
    cp_rule: coverpoint rule {
      bins rcd = {0};
      bins ras = {1};
      bins rc = {2};
      bins rppb = {3};
      bins rpab = {4};
      bins rtp = {5};
      bins wr = {6};
      bins ccdmw = {7};
      bins rrd = {8};
      bins faw = {9};
      bins ppd = {10};
      bins rfcpb = {11};
      bins pbr2pbr = {12};
      bins rfcab = {13};
      bins ccd_rd = {14};
      bins ccd_wr = {15};
      bins rtw = {16};
      bins wtr = {17};
      bins rd_rd_rank = {18};
      bins wr_wr_rank = {19};
      bins rd_wr_rank = {20};
      bins wr_rd_rank = {21};
      bins xp = {22};
      bins cke = {23};
      bins sr = {24};
      bins xsr = {25};
      bins mrw = {26};
      bins mrd = {27};
      bins mrr = {28};
      bins zqcal = {29};
      bins zqlat = {30};
    }
  endgroup

  cg_min_spacing min_spacing = new();

  logic [MAX_CHANNELS-1:0][NUM_RULES-1:0][31:0] seen_r;

  initial seen_r = '0;

  // Sample each rule whose count moved since the last cycle
  always @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int k = 0; k < NUM_RULES; k++) begin
        if (i_min_hits[c][k] > seen_r[c][k]) min_spacing.sample(k);
      end
    end
    seen_r <= i_min_hits;
  end

endmodule

bind tb_top bsl_spacing_cover #(
  .NUM_CHANNELS(NUM_CHANNELS),
  .NUM_RULES   (NUM_SPACING_RULES)
) u_spacing_cover (
  .i_clk     (clk),
  .i_min_hits(tb_if.dev_min_hits)
);
