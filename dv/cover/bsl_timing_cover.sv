// Timing unit cover points

module bsl_timing_cover
  import bsl_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input issue_t     [1:0] i_issue,
  input logic             i_freeze,
  input logic             i_swap,
  input timing_t          o_timing
);

  // Open four-activate window of each rank, in tCK, and whether a swap fell in it
  int                   open_r     [MAX_RANKS];
  logic [MAX_RANKS-1:0] straddle_r;
  logic                 hit_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < MAX_RANKS; r++) open_r[r] <= 0;
      straddle_r <= '0;
      hit_r <= 1'b0;
    end else begin
      hit_r <= 1'b0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        logic act;
        act = 1'b0;
        for (int k = 0; k < 2; k++) begin
          if (i_issue[k].valid && i_issue[k].cmd.cmd == CMD_ACT && i_issue[k].cmd.cs[r]) act = 1'b1;
        end

        // Count an activate after a swap that fell inside an open window
        if (act) begin
          if (straddle_r[r]) hit_r <= 1'b1;
          straddle_r[r] <= 1'b0;
          open_r[r] <= int'(o_timing.faw);
        end else if (!i_freeze) begin
          open_r[r] <= (open_r[r] > NUM_PHASES) ? open_r[r] - NUM_PHASES : 0;
        end
        if (i_swap && open_r[r] > 0 && !act) straddle_r[r] <= 1'b1;
      end
    end
  end

  corner_faw_across_swap: cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_r);

endmodule

bind bsl_timing bsl_timing_cover #(
  .NUM_RANKS(NUM_RANKS)
) u_timing_cover (
  .i_clk   (i_clk),
  .i_rst_n (i_rst_n),
  .i_issue (i_issue),
  .i_freeze(i_freeze),
  .i_swap  (i_swap),
  .o_timing(o_timing)
);
