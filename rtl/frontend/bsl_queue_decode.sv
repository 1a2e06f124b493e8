// Queue address decode

module bsl_queue_decode
  import bsl_pkg::*;
#(
    parameter int NUM_RANKS = 1
) (
    input  addr_map_t                    i_amap,
    input  logic      [PIECE_ADDR_W-1:0] i_addr,
    output logic      [      RANK_W-1:0] o_rank,
    output logic      [      BANK_W-1:0] o_bank,
    output logic      [       ROW_W-1:0] o_row,
    output logic      [       COL_W-1:0] o_col
);

  localparam int SHIFT_W = 64;
  localparam int PIECE_COL_W = COL_W - 4;
  localparam int LOW_ROW_BITS = 15;

  logic [SHIFT_W-1:0] byte_addr;
  logic [PIECE_COL_W-1:0] col_high_field;
  logic [BANK_W-1:0] bank_field;
  logic [ROW_W-1:0] row_field;
  logic [PIECE_COL_W-1:0] col_low_mask;
  logic [PIECE_COL_W-1:0] col_piece;
  logic [ROW_W-1:0] row_mask;
  logic [ROW_W-1:0] row;
  logic unused_channel;

  // The port has already picked the channel
  assign unused_channel = ^{i_amap.two_channels, i_amap.chan_pos};

  assign byte_addr = SHIFT_W'({i_addr, 5'b0});

  // Extract each field from its programmed position
  assign col_high_field = PIECE_COL_W'(byte_addr >> i_amap.col_high_pos);
  assign bank_field = BANK_W'(byte_addr >> i_amap.bank_pos);
  assign row_field = ROW_W'(byte_addr >> i_amap.row_pos);

  // Join the two column groups
  assign col_low_mask = ~(PIECE_COL_W'({PIECE_COL_W{1'b1}}) << i_amap.col_low_bits);
  assign col_piece = (byte_addr[5+:PIECE_COL_W] & col_low_mask)
      | PIECE_COL_W'(col_high_field << i_amap.col_low_bits);
  assign o_col = {col_piece, 4'b0};

  // Cut the row to the density
  always_comb begin
    case (i_amap.density)
      DENSITY_4GB: row_mask = ROW_W'({LOW_ROW_BITS{1'b1}});
      DENSITY_8GB: row_mask = ROW_W'({(LOW_ROW_BITS + 1) {1'b1}});
      default: row_mask = {ROW_W{1'b1}};
    endcase
  end
  assign row = row_field & row_mask;
  assign o_row = row;

  // Hash the bank with the low row bits
  assign o_bank = bank_field ^ (i_amap.bank_hash ? row[BANK_W-1:0] : '0);

  // Rank bit only on a two-rank build with both ranks enabled
  if (NUM_RANKS > 1) begin : g_rank
    logic rank_bit;
    assign rank_bit = byte_addr[i_amap.rank_pos];
    assign o_rank   = i_amap.two_ranks ? RANK_W'(rank_bit) : '0;
  end else begin : g_one_rank
    logic unused_rank;
    assign unused_rank = ^{i_amap.two_ranks, i_amap.rank_pos};
    assign o_rank = '0;
  end

endmodule
