// Read data capture and realignment

module bsl_dp_rd_capture
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // DFI read data
  input logic [NUM_PHASES-1:0] i_dfi_rddata_valid,
  input logic [DFI_DATA_W-1:0] i_dfi_rddata,

  // Oldest read in flight
  input  logic               i_head_valid,
  input  logic [ PORT_W-1:0] i_head_port,
  input  logic [RSLOT_W-1:0] i_head_rslot,
  input  logic               i_head_bl32,
  input  logic               i_head_half,
  input  logic               i_head_mrr,
  input  logic [ RANK_W-1:0] i_head_rank,
  output logic               o_pop,

  // Realigned beat and MRR readout
  output rret_t     o_beat,
  output mrr_data_t o_mrr
);

  localparam int HELD_WORDS = NUM_PHASES - 1;
  localparam int STREAM_WORDS = HELD_WORDS + NUM_PHASES;
  localparam int FILL_W = $clog2(NUM_PHASES);
  localparam int TOTAL_W = FILL_W + 1;

  logic      [  NUM_PHASES-1:0]                   in_valid_r;
  logic      [  NUM_PHASES-1:0][PHASE_DATA_W-1:0] in_data_r;
  logic      [  HELD_WORDS-1:0][PHASE_DATA_W-1:0] held_r;
  logic      [      FILL_W-1:0]                   fill_r;
  logic      [      BEAT_W-1:0]                   beat_count_r;

  logic      [  NUM_PHASES-1:0][PHASE_DATA_W-1:0] packed_words;
  logic      [     TOTAL_W-1:0]                   word_count;
  logic      [STREAM_WORDS-1:0][PHASE_DATA_W-1:0] stream;
  logic      [     TOTAL_W-1:0]                   total;
  logic                                           emit;
  logic      [  HELD_WORDS-1:0][PHASE_DATA_W-1:0] held_nxt;
  logic      [      FILL_W-1:0]                   fill_nxt;
  logic                                           head_last;
  mrr_data_t                                      mrr_nxt;

  // Register the PHY outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
    end else begin
      in_valid_r <= i_dfi_rddata_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_data_r <= i_dfi_rddata;
  end

  // Pack the valid phases in order
  always_comb begin
    packed_words = '0;
    word_count   = '0;
    for (int q = 0; q < NUM_PHASES; q++) begin
      if (in_valid_r[q]) begin
        packed_words[word_count[FILL_W-1:0]] = in_data_r[q];
        word_count = word_count + 1'b1;
      end
    end
  end

  // Append them to the words held from earlier cycles
  always_comb begin
    stream = '0;
    for (int k = 0; k < HELD_WORDS; k++) begin
      if (FILL_W'(k) < fill_r) begin
        stream[k] = held_r[k];
      end
    end
    for (int j = 0; j < NUM_PHASES; j++) begin
      stream[TOTAL_W'(fill_r)+TOTAL_W'(j)] = packed_words[j];
    end
    total = TOTAL_W'(fill_r) + word_count;
    emit  = (total >= TOTAL_W'(NUM_PHASES));
    for (int k = 0; k < HELD_WORDS; k++) begin
      held_nxt[k] = emit ? stream[k+NUM_PHASES] : stream[k];
    end
    fill_nxt = total[FILL_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else begin
      fill_r <= fill_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    held_r <= held_nxt;
  end

  // Name the beat from the oldest read
  assign head_last = i_head_bl32 ? (beat_count_r == BEAT_W'(3)) : (beat_count_r == BEAT_W'(1));
  assign o_pop = emit && head_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r <= '0;
    end else if (emit) begin
      beat_count_r <= head_last ? '0 : beat_count_r + 1'b1;
    end
  end

  always_comb begin
    o_beat.valid = emit && !i_head_mrr;
    o_beat.port  = i_head_port;
    o_beat.rslot = i_head_rslot;
    o_beat.beat  = i_head_bl32 ? beat_count_r : {i_head_half, beat_count_r[0]};
    o_beat.data  = stream[NUM_PHASES-1:0];
  end

  // Keep the first byte of an MRR burst
  always_comb begin
    mrr_nxt = '0;
    if (emit && i_head_mrr && (beat_count_r == '0)) begin
      mrr_nxt.valid = 1'b1;
      mrr_nxt.rank  = i_head_rank;
      mrr_nxt.data  = stream[0][MR_DATA_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mrr <= '0;
    end else begin
      o_mrr <= mrr_nxt;
    end
  end

`ifndef SYNTHESIS
  logic              gap_in_beat;
  logic [FILL_W-1:0] running;

  // A gap is legal only between beats
  always_comb begin
    gap_in_beat = 1'b0;
    running = fill_r;
    for (int q = 0; q < NUM_PHASES; q++) begin
      if (in_valid_r[q]) begin
        running = running + 1'b1;
      end else if (running != '0) begin
        gap_in_beat = 1'b1;
      end
    end
  end

  a_data_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|in_valid_r) || fill_r != '0 |-> i_head_valid)
  else $error("read data arrived with no read in flight");

  a_no_gap_in_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !gap_in_beat)
  else $error("read burst has a gap inside a beat");
`endif

endmodule
