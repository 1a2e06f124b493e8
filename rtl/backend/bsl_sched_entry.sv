// Scheduler per-entry flags

module bsl_sched_entry
  import bsl_pkg::*;
  import bsl_sched_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                                           i_clk,
  input  logic                                           i_rst_n,
  input  logic        [7:0]                              i_age_limit,

  // Queue
  input  logic        [QUEUE_DEPTH-1:0]                  i_q_valid,
  input  q_entry_t    [QUEUE_DEPTH-1:0]                  i_q_entry,
  input  logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_q_dep,
  input  logic                                           i_new_valid,
  input  logic        [QIDX_W-1:0]                       i_new_idx,
  input  q_entry_t                                       i_new_entry,

  // Bank state at the start of the cycle
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]     i_open,
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0] i_row,

  // Decisions of this cycle
  input  cand_t       [NUM_CAND-1:0]                     i_cand,
  input  logic        [NUM_CAND-1:0]                     i_decided,

  output logic        [QUEUE_DEPTH-1:0]                  o_row_match,
  output logic        [QUEUE_DEPTH-1:0]                  o_hit,
  output logic        [QUEUE_DEPTH-1:0]                  o_half_done,
  output logic        [QUEUE_DEPTH-1:0]                  o_aged,
  output logic        [QUEUE_DEPTH-1:0]                  o_audio_class,
  output logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] o_reach,
  output logic        [QUEUE_DEPTH-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] o_bank_code,
  output logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] o_same_bank
);

  function automatic logic [RANK_W-1:0] rank_of(logic [RANK_W-1:0] rank);
    return (NUM_RANKS > 1) ? rank : '0;
  endfunction

  logic [QUEUE_DEPTH-1:0]       row_match_r;
  logic [QUEUE_DEPTH-1:0]       row_match_nxt;
  logic [QUEUE_DEPTH-1:0]       hit_r;
  logic [QUEUE_DEPTH-1:0]       hit_nxt;
  logic [QUEUE_DEPTH-1:0]       half_done_r;
  logic [QUEUE_DEPTH-1:0]       half_done_nxt;
  logic [QUEUE_DEPTH-1:0][7:0]  age_r;
  logic [QUEUE_DEPTH-1:0][7:0]  age_nxt;
  logic [QUEUE_DEPTH-1:0]       aged_r;
  logic [QUEUE_DEPTH-1:0]       aged_nxt;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] reach_r;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] reach_nxt;
  logic [QUEUE_DEPTH-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] bank_code_r;
  logic [QUEUE_DEPTH-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] bank_code_nxt;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] same_bank_r;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] same_bank_nxt;
  logic [QUEUE_DEPTH-1:0]                  new_shares;

  // Compare every entry and the new entry with every candidate
  logic [QUEUE_DEPTH:0][NUM_CAND-1:0] same_rank;
  logic [QUEUE_DEPTH:0][NUM_CAND-1:0] same_bank;
  logic [QUEUE_DEPTH:0][NUM_CAND-1:0] same_row;
  logic                               new_row_match;

  always_comb begin
    for (int e = 0; e <= QUEUE_DEPTH; e++) begin
      // Only the rank, bank and row of the copy are compared
      q_entry_t entry;
      entry = (e == QUEUE_DEPTH) ? i_new_entry : i_q_entry[e];
      for (int k = 0; k < NUM_CAND; k++) begin
        same_rank[e][k] = i_cand[k].cmd.cs[rank_of(entry.rank)];
        same_bank[e][k] = same_rank[e][k] && (i_cand[k].cmd.bank == entry.bank);
        same_row[e][k] = (i_cand[k].cmd.row == entry.row);
      end
    end
    new_row_match = (i_new_entry.row == i_row[rank_of(i_new_entry.rank)][i_new_entry.bank]);
  end

  // Apply this cycle's ACT and PRE to every entry
  always_comb begin
    logic new_open;
    logic new_match;
    row_match_nxt = row_match_r;
    hit_nxt = hit_r;
    half_done_nxt = half_done_r;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int k = 0; k < NUM_CAND; k++) begin
        if (i_decided[k]) begin
          if ((i_cand[k].kind == KIND_ACT) && same_bank[e][k]) begin
            row_match_nxt[e] = same_row[e][k];
            hit_nxt[e] = same_row[e][k];
          end
          if ((i_cand[k].kind == KIND_PRE)
              && (same_bank[e][k] || (same_rank[e][k] && (i_cand[k].cmd.cmd == CMD_PREA)))) begin
            hit_nxt[e] = 1'b0;
          end
          if ((k == e) && (i_cand[k].kind == KIND_COL) && !i_cand[k].last) begin
            half_done_nxt[e] = 1'b1;
          end
        end
      end
    end

    // Bypass the winner to an entry admitted in the same cycle
    new_open = i_open[rank_of(i_new_entry.rank)][i_new_entry.bank];
    new_match = new_row_match;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (i_decided[k]) begin
        if ((i_cand[k].kind == KIND_ACT) && same_bank[QUEUE_DEPTH][k]) begin
          new_open = 1'b1;
          new_match = same_row[QUEUE_DEPTH][k];
        end
        if ((i_cand[k].kind == KIND_PRE) && (same_bank[QUEUE_DEPTH][k]
            || (same_rank[QUEUE_DEPTH][k] && (i_cand[k].cmd.cmd == CMD_PREA)))) begin
          new_open = 1'b0;
        end
      end
    end
    if (i_new_valid) begin
      row_match_nxt[i_new_idx] = new_match;
      hit_nxt[i_new_idx] = new_match && new_open;
      half_done_nxt[i_new_idx] = 1'b0;
    end
  end

  // Age entries, and promote those of ports that the arbiter found urgent
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      age_nxt[e] = (age_r[e] == 8'hff) ? age_r[e] : age_r[e] + 8'd1;
      aged_nxt[e] = i_q_valid[e] && (i_q_entry[e].urgent || (age_r[e] >= i_age_limit));
    end
    if (i_new_valid) begin
      age_nxt[i_new_idx] = '0;
      aged_nxt[i_new_idx] = i_new_entry.urgent;
    end
  end

  // Follow dependency chains one step per cycle. Chains grow by at most one
  // entry per admission, so the lag only delays a dependee's promotion.
  always_comb begin
    for (int a = 0; a < QUEUE_DEPTH; a++) begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        logic through;
        through = 1'b0;
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          through = through || (i_q_dep[a][j] && reach_r[j][e]);
        end
        reach_nxt[a][e] = i_q_valid[a] && i_q_valid[e] && (i_q_dep[a][e] || through);
      end
    end
    if (i_new_valid) begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        reach_nxt[i_new_idx][e] = 1'b0;
        reach_nxt[e][i_new_idx] = 1'b0;
      end
    end
  end

  // Keep each entry's rank and bank one-hot, and which entries share its
  // bank, from the admission on. The candidates then select legality and
  // bank state without a decoder and compare no banks.
  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      new_shares[j] = (rank_of(i_q_entry[j].rank) == rank_of(i_new_entry.rank))
          && (i_q_entry[j].bank == i_new_entry.bank);
    end
  end

  always_comb begin
    bank_code_nxt = bank_code_r;
    same_bank_nxt = same_bank_r;
    if (i_new_valid) begin
      bank_code_nxt[i_new_idx] = '0;
      bank_code_nxt[i_new_idx][rank_of(i_new_entry.rank)][i_new_entry.bank] = 1'b1;
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        same_bank_nxt[i_new_idx][j] = new_shares[j];
        same_bank_nxt[j][i_new_idx] = new_shares[j];
      end
      same_bank_nxt[i_new_idx][i_new_idx] = 1'b1;
    end
  end

  // Promote every entry that a queued audio entry waits for
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      o_audio_class[e] = 1'b0;
      for (int a = 0; a < QUEUE_DEPTH; a++) begin
        o_audio_class[e] = o_audio_class[e] || (i_q_valid[a] && i_q_entry[a].audio && reach_r[a][e]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_match_r <= '0;
      hit_r <= '0;
      half_done_r <= '0;
      age_r <= '0;
      aged_r <= '0;
      reach_r <= '0;
      bank_code_r <= '0;
      same_bank_r <= '0;
    end else begin
      row_match_r <= row_match_nxt;
      hit_r <= hit_nxt;
      half_done_r <= half_done_nxt;
      age_r <= age_nxt;
      aged_r <= aged_nxt;
      reach_r <= reach_nxt;
      bank_code_r <= bank_code_nxt;
      same_bank_r <= same_bank_nxt;
    end
  end

  assign o_row_match = row_match_r;
  assign o_hit = hit_r;
  assign o_half_done = half_done_r;
  assign o_aged = aged_r;
  assign o_reach = reach_r;
  assign o_bank_code = bank_code_r;
  assign o_same_bank = same_bank_r;

`ifndef SYNTHESIS
  // The kept bank code and pairs match the entries
  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_code_checks
    a_bank_code: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_q_valid[e] |-> bank_code_r[e][rank_of(i_q_entry[e].rank)][i_q_entry[e].bank]
        && $onehot(bank_code_r[e]));
    for (genvar j = 0; j < QUEUE_DEPTH; j++) begin : g_pair
      a_same_bank: assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_q_valid[e] && i_q_valid[j]) |-> same_bank_r[e][j]
          == ((rank_of(i_q_entry[e].rank) == rank_of(i_q_entry[j].rank))
          && (i_q_entry[e].bank == i_q_entry[j].bank)));
    end
  end
`endif

endmodule
