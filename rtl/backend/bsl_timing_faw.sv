// Four-activate window of one rank

module bsl_timing_faw
  import bsl_pkg::*;
#(
  parameter int COUNT_W = T_FAW_W + RESCALE_BITS
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic        [1:0][COUNT_W-1:0] i_load_value,
  input  logic        [1:0]              i_load,
  input  logic                           i_freeze,
  input  logic                           i_swap,
  input  logic signed [2:0]              i_shift,
  output phase_mask_t                    o_legal_nxt
);

  localparam int NUM_ENTRIES = 4;
  localparam int WIDE_W = COUNT_W + RESCALE_BITS;

  // Entry 0 is the oldest of the last four activates
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] entry_r;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] entry_nxt;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] entry_down;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] base;
  logic [NUM_ENTRIES-1:0][WIDE_W-1:0]  scaled_wide;
  logic [NUM_ENTRIES-1:0]              round_up;

  function automatic phase_mask_t legal_mask(input logic [COUNT_W-1:0] value);
    for (int q = 0; q < NUM_PHASES; q++) begin
      legal_mask[q] = (value <= COUNT_W'(q));
    end
  endfunction

  // Count every entry down and precompute its rescale
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    assign entry_down[e] = (entry_r[e] >= COUNT_W'(NUM_PHASES)) ?
        entry_r[e] - COUNT_W'(NUM_PHASES) : '0;
    assign base[e] = i_freeze ? entry_r[e] : entry_down[e];

    always_comb begin
      scaled_wide[e] = WIDE_W'(base[e]);
      round_up[e] = 1'b0;
      case (i_shift)
        3'sd1: scaled_wide[e] = WIDE_W'(base[e]) << 1;
        3'sd2: scaled_wide[e] = WIDE_W'(base[e]) << 2;
        3'sd3: scaled_wide[e] = WIDE_W'(base[e]) << 3;
        -3'sd1: begin
          scaled_wide[e] = WIDE_W'(base[e] >> 1);
          round_up[e] = base[e][0];
        end
        -3'sd2: begin
          scaled_wide[e] = WIDE_W'(base[e] >> 2);
          round_up[e] = |base[e][1:0];
        end
        -3'sd3: begin
          scaled_wide[e] = WIDE_W'(base[e] >> 3);
          round_up[e] = |base[e][2:0];
        end
        default: scaled_wide[e] = WIDE_W'(base[e]);
      endcase
      scaled_wide[e] = scaled_wide[e] + WIDE_W'(round_up[e]);
    end
  end

  // Shift in an activate, or keep the window. Activates never come while
  // frozen, so a shift takes the counted-down entries.
  always_comb begin
    entry_nxt = base;
    o_legal_nxt = legal_mask(base[0]);
    if (i_swap) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        entry_nxt[e] = scaled_wide[e][COUNT_W-1:0];
      end
      o_legal_nxt = legal_mask(scaled_wide[0][COUNT_W-1:0]);
    end else if (i_load != '0) begin
      for (int e = 0; e < NUM_ENTRIES - 1; e++) begin
        entry_nxt[e] = entry_down[e+1];
      end
      entry_nxt[NUM_ENTRIES-1] = i_load[1] ? i_load_value[1] : i_load_value[0];
      o_legal_nxt = legal_mask(entry_down[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
    end else begin
      entry_r <= entry_nxt;
    end
  end

`ifndef SYNTHESIS
  a_legal_matches_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_legal_nxt == legal_mask(entry_nxt[0]))
  else $error("precomputed window legality disagrees with the oldest entry");

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_check
    a_rescale_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_swap |-> (scaled_wide[e] >> COUNT_W) == '0)
    else $error("rescale of window entry %0d overflows", e);
  end

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load[0] && i_load[1]))
  else $error("two activates in one window slot");

  a_no_load_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_freeze || i_swap) |-> i_load == '0)
  else $error("window loaded while frozen or swapping");
`endif

endmodule
