// Queue address decode

module bsl_queue_decode
  import bsl_pkg::*;
#(
    parameter int NUM_RANKS = 1
) (
    input  logic                         i_clk,
    input  addr_map_t                    i_amap,
    input  logic      [PIECE_ADDR_W-1:0] i_addr,
    output logic      [      RANK_W-1:0] o_rank,
    output logic      [      BANK_W-1:0] o_bank,
    output logic      [       ROW_W-1:0] o_row,
    output logic      [       COL_W-1:0] o_col
);

  localparam int PIECE_COL_W = COL_W - 4;

  piece_select_t [PIECE_COL_W-1:0] col_select_nxt;
  piece_select_t [PIECE_COL_W-1:0] col_select_r;
  piece_select_t [      ROW_W-1:0] row_select_nxt;
  piece_select_t [      ROW_W-1:0] row_select_r;
  bank_select_t                    bank_select_nxt;
  bank_select_t                    bank_select_r;
  logic                            unused_channel;

  // The port has already picked the channel
  assign unused_channel = ^{i_amap.two_channels, i_amap.chan_pos};

  // Turn the map into one bit select per field bit
  always_comb begin
    for (int i = 0; i < PIECE_COL_W; i++) begin
      if (i < int'(i_amap.col_low_bits)) begin
        col_select_nxt[i] = select_at(SELECT_POS_W'(i + PIECE_OFFSET_BITS), 1'b1);
      end else begin
        col_select_nxt[i] = select_at(SELECT_POS_W'(i_amap.col_high_pos) + SELECT_POS_W'(i)
                                      - SELECT_POS_W'(i_amap.col_low_bits), 1'b1);
      end
    end
    for (int i = 0; i < ROW_W; i++) begin
      row_select_nxt[i] = select_at(SELECT_POS_W'(i_amap.row_pos) + SELECT_POS_W'(i),
                                    i < int'(row_bits(i_amap.density)));
    end
    bank_select_nxt = bank_selects(i_amap, i_amap.two_ranks && (NUM_RANKS > 1));
  end

  // Register the selects so that no shifter sits in the admission path.
  // They load in every cycle, reset included, so they follow a changed map
  // one cycle later and need no reset value of their own.
  always_ff @(posedge i_clk) begin
    col_select_r <= col_select_nxt;
    row_select_r <= row_select_nxt;
    bank_select_r <= bank_select_nxt;
  end

  // Gather each field bit from the piece address
  always_comb begin
    for (int i = 0; i < PIECE_COL_W; i++) begin
      o_col[i+4] = |(i_addr & col_select_r[i]);
    end
    o_col[3:0] = '0;
    for (int i = 0; i < ROW_W; i++) begin
      o_row[i] = |(i_addr & row_select_r[i]);
    end
    o_bank = select_bank(bank_select_r, i_addr);
    o_rank = select_rank(bank_select_r, i_addr);
  end

endmodule
