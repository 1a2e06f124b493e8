// Per-channel command queue

module bsl_cmd_queue
  import bsl_pkg::*;
#(
    parameter int NUM_RANKS = 1
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input addr_map_t i_amap,

    // Admission
    input  logic              i_admit_valid,
    input  admit_t            i_admit,
    output logic   [QIDX_W:0] o_free_count,
    output logic   [QIDX_W:0] o_audio_count,

    // Entry being admitted this cycle, decoded
    output logic                  o_new_valid,
    output logic     [QIDX_W-1:0] o_new_idx,
    output q_entry_t              o_new_entry,

    // Entries
    output logic     [QUEUE_DEPTH-1:0]                  o_valid,
    output q_entry_t [QUEUE_DEPTH-1:0]                  o_entry,
    output logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] o_dep,
    output logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] o_older,

    // Last column command of an entry
    input logic              i_retire_valid,
    input logic [QIDX_W-1:0] i_retire_idx
);

  localparam int COUNT_W = QIDX_W + 1;
  localparam int NUM_HALVES = 2;

  typedef logic [QUEUE_DEPTH-1:0] qmask_t;

  logic     [QUEUE_DEPTH-1:0]                  valid_r;
  logic     [QUEUE_DEPTH-1:0]                  valid_nxt;
  q_entry_t [QUEUE_DEPTH-1:0]                  entry_r;
  q_entry_t [QUEUE_DEPTH-1:0]                  entry_nxt;
  logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] dep_r;
  logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] dep_nxt;
  logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older_r;
  logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older_nxt;
  logic     [    COUNT_W-1:0]                  free_count_r;
  logic     [    COUNT_W-1:0]                  free_count_nxt;
  logic     [    COUNT_W-1:0]                  audio_count_r;
  logic     [    COUNT_W-1:0]                  audio_count_nxt;

  piece_t                                      piece;
  qmask_t                                      retire_mask;
  qmask_t                                      admit_mask;
  qmask_t                                      live;
  logic     [     QIDX_W-1:0]                  new_idx;
  logic     [ NUM_HALVES-1:0]                  new_halves;
  logic     [QUEUE_DEPTH-1:0][ NUM_HALVES-1:0] entry_halves;
  qmask_t                                      block_match;
  qmask_t   [ NUM_HALVES-1:0]                  half_overlap;
  qmask_t   [ NUM_HALVES-1:0]                  half_newest;
  qmask_t   [ NUM_HALVES-1:0]                  half_source;
  qmask_t                                      overlap;
  qmask_t                                      conflict;
  qmask_t                                      fwd_source;
  logic                                        fwd;
  logic     [    WSLOT_W-1:0]                  fwd_wslot;
  qmask_t                                      new_dep;
  q_entry_t                                    new_entry;
  logic     [     RANK_W-1:0]                  new_rank;
  logic     [     BANK_W-1:0]                  new_bank;
  logic     [      ROW_W-1:0]                  new_row;
  logic     [      COL_W-1:0]                  new_col;

  assign piece = i_admit.piece;
  assign retire_mask = i_retire_valid ? qmask_t'(1) << i_retire_idx : '0;

  // Lowest free entry
  always_comb begin
    new_idx = '0;
    for (int i = QUEUE_DEPTH - 1; i >= 0; i--) begin
      if (!valid_r[i]) begin
        new_idx = QIDX_W'(i);
      end
    end
  end
  assign admit_mask = i_admit_valid ? qmask_t'(1) << new_idx : '0;

  // Decode in parallel with the compare
  bsl_queue_decode #(
      .NUM_RANKS(NUM_RANKS)
  ) u_decode (
      .i_clk (i_clk),
      .i_amap(i_amap),
      .i_addr(piece.addr),
      .o_rank(new_rank),
      .o_bank(new_bank),
      .o_row (new_row),
      .o_col (new_col)
  );

  // Halves of the 64-byte block that a piece covers
  function automatic logic [NUM_HALVES-1:0] halves(logic len64, logic odd);
    if (len64) begin
      return 2'b11;
    end
    return odd ? 2'b10 : 2'b01;
  endfunction

  // Compare raw piece addresses with the entries that stay valid
  assign live = valid_r & ~retire_mask;
  assign new_halves = halves(piece.len64, piece.addr[0]);

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      entry_halves[j] = halves(entry_r[j].len64, entry_r[j].addr[0]);
      block_match[j] = live[j] && (entry_r[j].addr[PIECE_ADDR_W-1:1] == piece.addr[PIECE_ADDR_W-1:1]);
      for (int h = 0; h < NUM_HALVES; h++) begin
        half_overlap[h][j] = block_match[j] && entry_halves[j][h] && new_halves[h];
      end
    end
  end

  // Newest overlapping entry of each half, and whether it can forward
  always_comb begin
    for (int h = 0; h < NUM_HALVES; h++) begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        logic younger_overlap;
        younger_overlap = 1'b0;
        for (int k = 0; k < QUEUE_DEPTH; k++) begin
          younger_overlap |= half_overlap[h][k] && older_r[k][j];
        end
        half_newest[h][j] = half_overlap[h][j] && !younger_overlap;
        half_source[h][j] = half_newest[h][j] && entry_r[j].write && entry_r[j].half_full[h];
      end
    end
  end

  // A read forwards when one full write is newest on every half it covers
  always_comb begin
    logic halves_ok;
    halves_ok = 1'b1;
    for (int h = 0; h < NUM_HALVES; h++) begin
      if (new_halves[h] && half_source[h] == '0) begin
        halves_ok = 1'b0;
      end
    end
    if (new_halves == 2'b11 && half_source[0] != half_source[1]) begin
      halves_ok = 1'b0;
    end
    fwd = !piece.write && halves_ok;
    fwd_source = half_source[0] | half_source[1];
  end

  always_comb begin
    fwd_wslot = '0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (fwd_source[j]) begin
        fwd_wslot = entry_r[j].wslot;
      end
    end
  end

  // Every overlap is a dependency except read on read
  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      overlap[j]  = half_overlap[0][j] || half_overlap[1][j];
      conflict[j] = piece.write || entry_r[j].write;
    end
  end
  assign new_dep = fwd ? '0 : overlap & conflict;

  // Decoded entry
  always_comb begin
    new_entry = '0;
    new_entry.write = piece.write;
    new_entry.len64 = piece.len64;
    new_entry.audio = piece.audio;
    new_entry.port = piece.port;
    new_entry.addr = piece.addr;
    new_entry.rank = new_rank;
    new_entry.bank = new_bank;
    new_entry.row = new_row;
    new_entry.col = new_col;
    new_entry.rslot = piece.rslot;
    new_entry.half_full = piece.write ? piece.half_full & new_halves : '0;
    new_entry.fwd = fwd;
    new_entry.urgent = piece.urgent;
    new_entry.wslot = fwd ? fwd_wslot : i_admit.wslot;
  end

  assign o_new_valid = i_admit_valid;
  assign o_new_idx   = new_idx;
  assign o_new_entry = new_entry;

  // Next state of the tables
  always_comb begin
    valid_nxt = (valid_r & ~retire_mask) | admit_mask;
    entry_nxt = entry_r;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        dep_nxt[i][j]   = dep_r[i][j] && !retire_mask[j] && !retire_mask[i];
        older_nxt[i][j] = older_r[i][j] && !retire_mask[j] && !retire_mask[i];
      end
    end
    if (i_admit_valid) begin
      entry_nxt[new_idx] = new_entry;
      dep_nxt[new_idx]   = new_dep;
      older_nxt[new_idx] = live;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        older_nxt[i][new_idx] = 1'b0;
      end
    end
  end

  // Counts
  always_comb begin
    free_count_nxt  = free_count_r;
    audio_count_nxt = audio_count_r;
    if (i_admit_valid) begin
      free_count_nxt = free_count_nxt - COUNT_W'(1);
      if (piece.audio) begin
        audio_count_nxt = audio_count_nxt + COUNT_W'(1);
      end
    end
    if (i_retire_valid) begin
      free_count_nxt = free_count_nxt + COUNT_W'(1);
      if (entry_r[i_retire_idx].audio) begin
        audio_count_nxt = audio_count_nxt - COUNT_W'(1);
      end
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      dep_r <= '0;
      older_r <= '0;
      free_count_r <= COUNT_W'(QUEUE_DEPTH);
      audio_count_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      dep_r <= dep_nxt;
      older_r <= older_nxt;
      free_count_r <= free_count_nxt;
      audio_count_r <= audio_count_nxt;
    end
  end

  // Entry payload, qualified by valid_r
  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  assign o_valid = valid_r;
  assign o_entry = entry_r;
  assign o_dep = dep_r;
  assign o_older = older_r;
  assign o_free_count = free_count_r;
  assign o_audio_count = audio_count_r;

`ifndef SYNTHESIS
  // Admission and retire handshakes
  a_admit_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit_valid |-> !(&valid_r));

  a_retire_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> valid_r[i_retire_idx]);

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_count_r == COUNT_W'(QUEUE_DEPTH - $countones(
      valid_r
  )));

  a_audio_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) audio_count_r <= COUNT_W'(QUEUE_DEPTH) - free_count_r);

  // Table invariants
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry_checks
    a_fwd_no_dep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[i] && entry_r[i].fwd |-> dep_r[i] == '0);

    a_fwd_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[i] && entry_r[i].fwd |-> !entry_r[i].write);

    for (genvar j = 0; j < QUEUE_DEPTH; j++) begin : g_pair_checks
      a_dep_older :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          dep_r[i][j] |-> valid_r[i] && valid_r[j] && older_r[i][j]);

      if (i != j) begin : g_distinct
        a_age_antisymmetric :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            valid_r[i] && valid_r[j] |-> older_r[i][j] != older_r[j][i]);
      end else begin : g_self
        a_not_older_than_self :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) !older_r[i][i]);
      end
    end
  end
`endif

endmodule
