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
  localparam int OFFSET_BITS = 5;
  localparam int POS_W = AMAP_POS_W + 1;

  typedef logic [PIECE_ADDR_W-1:0] select_t;

  select_t [PIECE_COL_W-1:0] col_select_nxt;
  select_t [PIECE_COL_W-1:0] col_select_r;
  select_t [     BANK_W-1:0] bank_select_nxt;
  select_t [     BANK_W-1:0] bank_select_r;
  select_t [     BANK_W-1:0] hash_select_nxt;
  select_t [     BANK_W-1:0] hash_select_r;
  select_t [      ROW_W-1:0] row_select_nxt;
  select_t [      ROW_W-1:0] row_select_r;
  select_t                   rank_select_nxt;
  select_t                   rank_select_r;
  logic                      unused_channel;

  // The port has already picked the channel
  assign unused_channel = ^{i_amap.two_channels, i_amap.chan_pos};

  // Piece address bits that land at byte address bit pos
  function automatic select_t select_at(logic [POS_W-1:0] pos, logic enable);
    select_t select;
    for (int j = 0; j < PIECE_ADDR_W; j++) begin
      select[j] = enable && (pos == POS_W'(j + OFFSET_BITS));
    end
    return select;
  endfunction

  // Turn the map into one bit select per field bit
  always_comb begin
    for (int i = 0; i < PIECE_COL_W; i++) begin
      if (i < int'(i_amap.col_low_bits)) begin
        col_select_nxt[i] = select_at(POS_W'(i + OFFSET_BITS), 1'b1);
      end else begin
        col_select_nxt[i] = select_at(POS_W'(i_amap.col_high_pos) + POS_W'(i)
                                      - POS_W'(i_amap.col_low_bits), 1'b1);
      end
    end
    for (int i = 0; i < ROW_W; i++) begin
      row_select_nxt[i] = select_at(POS_W'(i_amap.row_pos) + POS_W'(i),
                                    i < int'(row_bits(i_amap.density)));
    end
    for (int i = 0; i < BANK_W; i++) begin
      bank_select_nxt[i] = select_at(POS_W'(i_amap.bank_pos) + POS_W'(i), 1'b1);
      hash_select_nxt[i] = i_amap.bank_hash ? row_select_nxt[i] : '0;
    end
    rank_select_nxt = select_at(POS_W'(i_amap.rank_pos), i_amap.two_ranks && (NUM_RANKS > 1));
  end

  // Register the selects so that no shifter sits in the admission path.
  // They load in every cycle, reset included, so they follow a changed map
  // one cycle later and need no reset value of their own.
  always_ff @(posedge i_clk) begin
    col_select_r <= col_select_nxt;
    bank_select_r <= bank_select_nxt;
    hash_select_r <= hash_select_nxt;
    row_select_r <= row_select_nxt;
    rank_select_r <= rank_select_nxt;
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
    for (int i = 0; i < BANK_W; i++) begin
      o_bank[i] = (|(i_addr & bank_select_r[i])) ^ (|(i_addr & hash_select_r[i]));
    end
    o_rank = RANK_W'(|(i_addr & rank_select_r));
  end

endmodule
