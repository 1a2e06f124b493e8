// Scheduler bank state and page policy

module bsl_sched_bank
  import bsl_pkg::*;
  import bsl_sched_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                                              i_clk,
  input  logic                                              i_rst_n,
  input  logic        [7:0]                                 i_page_idle,
  input  logic        [MAX_RANKS-1:0]                       i_rank_awake,

  // Decisions of this cycle
  input  cand_t       [NUM_CAND-1:0]                        i_cand,
  input  logic        [NUM_CAND-1:0]                        i_decided,
  input  logic        [QUEUE_DEPTH-1:0]                     i_row_match,
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]        i_bank_busy,

  output logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]        o_open,
  output logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]        o_open_nxt,
  output logic        [MAX_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0] o_row,
  output logic        [MAX_RANKS-1:0]                       o_awake,
  output logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]        o_page_want
);

  localparam logic [1:0] PREDICT_RESET = 2'b10;

  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]             open_r;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]             open_nxt;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0]  row_r;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0]  row_nxt;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]             used_r;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]             used_nxt;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]             page_closed_r;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]             page_closed_nxt;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0][1:0]        predict_r;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0][1:0]        predict_nxt;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]             predict_up_r;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]             predict_up_nxt;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]             predict_down_r;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]             predict_down_nxt;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0][7:0]        idle_r;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0][7:0]        idle_nxt;
  logic [MAX_RANKS-1:0]                            asleep_r;
  logic [MAX_RANKS-1:0]                            asleep_nxt;

  // Apply this cycle's commands
  always_comb begin
    open_nxt = open_r;
    row_nxt = row_r;
    used_nxt = used_r;
    page_closed_nxt = page_closed_r;
    predict_up_nxt = '0;
    predict_down_nxt = '0;
    asleep_nxt = asleep_r;

    // Count idle cycles of every used open bank
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        idle_nxt[r][b] = (idle_r[r][b] == 8'hff) ? idle_r[r][b] : idle_r[r][b] + 8'd1;
      end
    end

    for (int k = 0; k < NUM_CAND; k++) begin
      if (i_decided[k]) begin
        for (int r = 0; r < MAX_RANKS; r++) begin
          if (i_cand[k].cmd.cs[r]) begin
            case (i_cand[k].cmd.cmd)
              CMD_ACT: begin
                open_nxt[r][i_cand[k].cmd.bank] = 1'b1;
                row_nxt[r][i_cand[k].cmd.bank] = i_cand[k].cmd.row;
                used_nxt[r][i_cand[k].cmd.bank] = 1'b0;
                page_closed_nxt[r][i_cand[k].cmd.bank] = 1'b0;
                if ((k < QUEUE_DEPTH) && i_row_match[k] && page_closed_r[r][i_cand[k].cmd.bank]) begin
                  predict_up_nxt[r][i_cand[k].cmd.bank] = 1'b1;
                end
              end
              CMD_PRE: begin
                open_nxt[r][i_cand[k].cmd.bank] = 1'b0;
                page_closed_nxt[r][i_cand[k].cmd.bank] = (k >= PAGE_BASE);
                if (k < QUEUE_DEPTH) begin
                  predict_down_nxt[r][i_cand[k].cmd.bank] = 1'b1;
                end
              end
              CMD_PREA: begin
                open_nxt[r] = '0;
                page_closed_nxt[r] = '0;
              end
              CMD_RD, CMD_WR, CMD_MWR: begin
                used_nxt[r][i_cand[k].cmd.bank] = 1'b1;
                idle_nxt[r][i_cand[k].cmd.bank] = '0;
                if (used_r[r][i_cand[k].cmd.bank]) begin
                  predict_up_nxt[r][i_cand[k].cmd.bank] = 1'b1;
                end
              end
              CMD_SRE, CMD_PDE: asleep_nxt[r] = 1'b1;
              CMD_SRX, CMD_PDX: asleep_nxt[r] = 1'b0;
              default: begin
              end
            endcase
          end
        end
      end
    end
  end

  // Move the predictors a cycle after their events
  //
  // The events are registered first because the predictor update was the end
  // of the decision loop's longest path. The page policy sees each step one
  // cycle late.
  always_comb begin
    predict_nxt = predict_r;
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (predict_up_r[r][b] && (predict_r[r][b] != 2'b11)) begin
          predict_nxt[r][b] = predict_r[r][b] + 2'd1;
        end
        if (predict_down_r[r][b] && (predict_r[r][b] != 2'b00)) begin
          predict_nxt[r][b] = predict_r[r][b] - 2'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      row_r <= '0;
      used_r <= '0;
      page_closed_r <= '0;
      predict_r <= {(MAX_RANKS * NUM_BANKS) {PREDICT_RESET}};
      predict_up_r <= '0;
      predict_down_r <= '0;
      idle_r <= '0;
      asleep_r <= '0;
    end else begin
      open_r <= open_nxt;
      row_r <= row_nxt;
      used_r <= used_nxt;
      page_closed_r <= page_closed_nxt;
      predict_r <= predict_nxt;
      predict_up_r <= predict_up_nxt;
      predict_down_r <= predict_down_nxt;
      idle_r <= idle_nxt;
      asleep_r <= asleep_nxt;
    end
  end

  // Close a used bank with no queued work
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        o_page_want[r][b] = open_r[r][b] && used_r[r][b] && !i_bank_busy[r][b]
            && (!predict_r[r][b][1] || (idle_r[r][b] >= i_page_idle));
      end
      o_awake[r] = (r < NUM_RANKS) && i_rank_awake[r] && !asleep_r[r];
    end
  end

  assign o_open = open_r;
  assign o_open_nxt = open_nxt;
  assign o_row = row_r;

`ifndef SYNTHESIS
  // Assertions
  a_predict_one_event: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (predict_up_r & predict_down_r) == '0);
`endif

endmodule
