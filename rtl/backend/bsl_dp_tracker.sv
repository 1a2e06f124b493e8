// In-flight read tracker

module bsl_dp_tracker
  import bsl_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // RD or MRR decided this cycle
  input  logic               i_push,
  input  logic [ PORT_W-1:0] i_port,
  input  logic [RSLOT_W-1:0] i_rslot,
  input  logic               i_bl32,
  input  logic               i_half,
  input  logic               i_mrr,
  input  logic [ RANK_W-1:0] i_rank,
  output logic               o_full,
  output logic               o_empty,
  output logic [MAX_RANKS-1:0] o_rank_busy,

  // Oldest read
  output logic               o_head_valid,
  output logic [ PORT_W-1:0] o_head_port,
  output logic [RSLOT_W-1:0] o_head_rslot,
  output logic               o_head_bl32,
  output logic               o_head_half,
  output logic               o_head_mrr,
  output logic [ RANK_W-1:0] o_head_rank,
  input  logic               i_pop
);

  localparam int PTR_W = $clog2(INFLIGHT_SLOTS);
  localparam int COUNT_W = PTR_W + 1;

  logic [INFLIGHT_SLOTS-1:0][ PORT_W-1:0] port_r;
  logic [INFLIGHT_SLOTS-1:0][RSLOT_W-1:0] rslot_r;
  logic [INFLIGHT_SLOTS-1:0]              bl32_r;
  logic [INFLIGHT_SLOTS-1:0]              half_r;
  logic [INFLIGHT_SLOTS-1:0]              mrr_r;
  logic [INFLIGHT_SLOTS-1:0][ RANK_W-1:0] rank_r;
  logic [         PTR_W-1:0]              wptr_r;
  logic [         PTR_W-1:0]              rptr_r;
  logic [       COUNT_W-1:0]              count_r;
  logic [       COUNT_W-1:0]              count_nxt;
  logic                                   full_r;
  logic                                   full_after_pop;
  logic                                   full_after_push;
  logic                                   empty_r;
  logic [     MAX_RANKS-1:0][COUNT_W-1:0] rank_count_r;
  logic [     MAX_RANKS-1:0][COUNT_W-1:0] rank_count_nxt;
  logic [     MAX_RANKS-1:0]              rank_busy_r;

  // Write the entry in the decision cycle
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      port_r[wptr_r]  <= i_port;
      rslot_r[wptr_r] <= i_rslot;
      bl32_r[wptr_r]  <= i_bl32;
      half_r[wptr_r]  <= i_half;
      mrr_r[wptr_r]   <= i_mrr;
      rank_r[wptr_r]  <= i_rank;
    end
  end

  // Count the decision of this cycle in the full flag. The flag is found
  // for both outcomes ahead of the decision, which only selects.
  assign count_nxt = count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
  assign full_after_pop = (count_r - COUNT_W'(i_pop) == COUNT_W'(INFLIGHT_SLOTS));
  assign full_after_push = (count_r - COUNT_W'(i_pop) == COUNT_W'(INFLIGHT_SLOTS - 1));

  // Report full while in reset, so that no read is decided before the
  // tracker runs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r  <= '0;
      rptr_r  <= '0;
      count_r <= '0;
      full_r  <= 1'b1;
      empty_r <= 1'b1;
    end else begin
      if (i_push) begin
        wptr_r <= wptr_r + 1'b1;
      end
      if (i_pop) begin
        rptr_r <= rptr_r + 1'b1;
      end
      count_r <= count_nxt;
      full_r  <= i_push ? full_after_push : full_after_pop;
      empty_r <= (count_nxt == '0);
    end
  end

  // Count entries per rank, with the same timing as the empty flag
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_count_nxt[r] = rank_count_r[r]
          + COUNT_W'(i_push && (i_rank == RANK_W'(r)))
          - COUNT_W'(i_pop && (rank_r[rptr_r] == RANK_W'(r)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_count_r <= '0;
      rank_busy_r  <= '0;
    end else begin
      rank_count_r <= rank_count_nxt;
      for (int r = 0; r < MAX_RANKS; r++) begin
        rank_busy_r[r] <= (rank_count_nxt[r] != '0);
      end
    end
  end

  assign o_full = full_r;
  assign o_empty = empty_r;
  assign o_head_valid = (count_r != '0);
  assign o_head_port = port_r[rptr_r];
  assign o_head_rslot = rslot_r[rptr_r];
  assign o_head_bl32 = bl32_r[rptr_r];
  assign o_head_half = half_r[rptr_r];
  assign o_head_mrr = mrr_r[rptr_r];
  assign o_head_rank = rank_r[rptr_r];
  assign o_rank_busy = rank_busy_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r < COUNT_W'(INFLIGHT_SLOTS))
  else $error("in-flight tracker overflow");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0)
  else $error("in-flight tracker popped while empty");

  logic [COUNT_W:0] rank_total;
  always_comb begin
    rank_total = '0;
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_total = rank_total + (COUNT_W + 1)'(rank_count_r[r]);
    end
  end

  a_rank_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rank_total == (COUNT_W + 1)'(count_r))
  else $error("per-rank read counts differ from the tracker count");

  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !full_r)
  else $error("read decided while the tracker is full");
`endif

endmodule
