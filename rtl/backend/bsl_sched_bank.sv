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
  output logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]        o_fresh,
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

  // Decode every candidate's effect on the bank state before the pick
  logic [NUM_CAND-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] act_at;
  logic [NUM_CAND-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] pre_at;
  logic [NUM_CAND-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] column_at;
  logic [NUM_CAND-1:0][MAX_RANKS-1:0]                prea_at;
  logic [NUM_CAND-1:0][MAX_RANKS-1:0]                sleep_at;
  logic [NUM_CAND-1:0][MAX_RANKS-1:0]                wake_at;
  logic [NUM_CAND-1:0]                               reopen;
  logic [NUM_CAND-1:0]                               page_close;
  logic [NUM_CAND-1:0]                               queue_close;

  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      logic [NUM_BANKS-1:0] bank;
      cmd_e                 cmd;
      bank = NUM_BANKS'(1) << i_cand[k].cmd.bank;
      cmd = i_cand[k].cmd.cmd;
      for (int r = 0; r < MAX_RANKS; r++) begin
        logic on;
        on = i_cand[k].cmd.cs[r];
        act_at[k][r] = (on && (cmd == CMD_ACT)) ? bank : '0;
        pre_at[k][r] = (on && (cmd == CMD_PRE)) ? bank : '0;
        column_at[k][r] = (on && (cmd inside {CMD_RD, CMD_WR, CMD_MWR})) ? bank : '0;
        prea_at[k][r] = on && (cmd == CMD_PREA);
        sleep_at[k][r] = on && (cmd inside {CMD_SRE, CMD_PDE});
        wake_at[k][r] = on && (cmd inside {CMD_SRX, CMD_PDX});
      end
      reopen[k] = (k < QUEUE_DEPTH) && i_row_match[k];
      page_close[k] = (k >= PAGE_BASE);
      queue_close[k] = (k < QUEUE_DEPTH);
    end
  end

  // Apply this cycle's commands
  //
  // Commands that touch one bank, or one rank for PREA and the power
  // commands, are never decided together, so the decided candidates are
  // ORed per bank instead of applied in turn.
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]            act_hit;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]            reopen_hit;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]            pre_hit;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]            page_hit;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]            queue_pre_hit;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0]            column_hit;
  logic [MAX_RANKS-1:0]                           prea_hit;
  logic [MAX_RANKS-1:0]                           sleep_hit;
  logic [MAX_RANKS-1:0]                           wake_hit;
  logic [MAX_RANKS-1:0][ROW_W-1:0]                act_row;

  always_comb begin
    act_hit = '0;
    reopen_hit = '0;
    pre_hit = '0;
    page_hit = '0;
    queue_pre_hit = '0;
    column_hit = '0;
    prea_hit = '0;
    sleep_hit = '0;
    wake_hit = '0;
    act_row = '0;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (i_decided[k]) begin
        act_hit = act_hit | act_at[k];
        pre_hit = pre_hit | pre_at[k];
        column_hit = column_hit | column_at[k];
        prea_hit = prea_hit | prea_at[k];
        sleep_hit = sleep_hit | sleep_at[k];
        wake_hit = wake_hit | wake_at[k];
        if (reopen[k]) begin
          reopen_hit = reopen_hit | act_at[k];
        end
        if (page_close[k]) begin
          page_hit = page_hit | pre_at[k];
        end
        if (queue_close[k]) begin
          queue_pre_hit = queue_pre_hit | pre_at[k];
        end
        for (int r = 0; r < MAX_RANKS; r++) begin
          if (act_at[k][r] != '0) begin
            act_row[r] = act_row[r] | i_cand[k].cmd.row;
          end
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        open_nxt[r][b] = act_hit[r][b] || (open_r[r][b] && !pre_hit[r][b] && !prea_hit[r]);
        row_nxt[r][b] = act_hit[r][b] ? act_row[r] : row_r[r][b];
        used_nxt[r][b] = !act_hit[r][b] && (column_hit[r][b] || used_r[r][b]);
        if (act_hit[r][b] || prea_hit[r]) begin
          page_closed_nxt[r][b] = 1'b0;
        end else if (pre_hit[r][b]) begin
          page_closed_nxt[r][b] = page_hit[r][b];
        end else begin
          page_closed_nxt[r][b] = page_closed_r[r][b];
        end
        predict_up_nxt[r][b] = (reopen_hit[r][b] && page_closed_r[r][b])
            || (column_hit[r][b] && used_r[r][b]);
        predict_down_nxt[r][b] = queue_pre_hit[r][b];

        // Count idle cycles of every used open bank
        if (column_hit[r][b]) begin
          idle_nxt[r][b] = '0;
        end else begin
          idle_nxt[r][b] = (idle_r[r][b] == 8'hff) ? idle_r[r][b] : idle_r[r][b] + 8'd1;
        end
      end
      asleep_nxt[r] = sleep_hit[r] || (asleep_r[r] && !wake_hit[r]);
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

  // Mark open rows that no column operation has used yet
  assign o_fresh = open_r & ~used_r;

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

  // At most one decided command changes a bank or a rank's power state
  logic [MAX_RANKS-1:0][NUM_CAND-1:0] act_on_rank;
  logic [MAX_RANKS-1:0][NUM_CAND-1:0] rank_change;
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int k = 0; k < NUM_CAND; k++) begin
        act_on_rank[r][k] = i_decided[k] && (act_at[k][r] != '0);
        rank_change[r][k] = i_decided[k] && (prea_at[k][r] || sleep_at[k][r] || wake_at[k][r]);
      end
    end
  end
  for (genvar r = 0; r < MAX_RANKS; r++) begin : g_rank_checks
    a_one_act: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $onehot0(act_on_rank[r]));
    a_one_rank_change: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $onehot0(rank_change[r]));
  end
`endif

endmodule
