// Timing constraint counter

module bsl_timing_counter
  import bsl_pkg::*;
#(
  parameter int FIELD_W = 6,
  parameter bit BURST = 1'b0,
  parameter int COUNT_W = FIELD_W + RESCALE_BITS + (BURST ? 1 : 0),
  parameter int NUM_VARIANTS = BURST ? 2 * NUM_PHASES : NUM_PHASES
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,

  // Constraint in force and the load value of each issue slot
  input  logic        [FIELD_W-1:0]      i_time,
  input  logic        [1:0][COUNT_W-1:0] i_load_value,
  input  phase_mask_t [1:0]              i_load_legal,

  // Loads from the two issue slots, each with its phase and, for a
  // burst-dependent counter, burst length as a one-hot select
  input  logic        [1:0]              i_load,
  input  logic        [1:0][NUM_VARIANTS-1:0] i_select,

  // Freeze and rescale
  input  logic                           i_freeze,
  input  logic                           i_swap,
  input  logic signed [2:0]              i_shift,

  // Legality of the next cycle, before the output register
  output phase_mask_t                    o_legal_nxt
);

  localparam int WIDE_W = COUNT_W + RESCALE_BITS;
  localparam int BURST_EXTRA = 8;

  logic        [COUNT_W-1:0]        count_r;
  logic        [COUNT_W-1:0]        count_nxt;
  logic        [COUNT_W-1:0]        count_down;
  logic        [COUNT_W-1:0]        base;
  phase_mask_t                      down_legal;
  phase_mask_t                      frozen_legal;
  phase_mask_t                      scaled_legal;
  logic        [NUM_VARIANTS-1:0]   keep;
  logic        [1:0]                keep_slot;
  logic        [WIDE_W-1:0]         scaled_wide;
  logic        [COUNT_W-1:0]        scaled;
  logic                             round_up;

  function automatic phase_mask_t legal_mask(input logic [COUNT_W-1:0] value);
    for (int q = 0; q < NUM_PHASES; q++) begin
      legal_mask[q] = (value <= COUNT_W'(q));
    end
  endfunction

  // Count down one cycle unless frozen
  assign count_down = (count_r >= COUNT_W'(NUM_PHASES)) ? count_r - COUNT_W'(NUM_PHASES) : '0;
  assign base = i_freeze ? count_r : count_down;

  // Take every legality bit from a compare of the register with a constant,
  // so that no subtraction or shift lies before it. The counted-down count
  // is at most q exactly when the count is at most q + 4.
  always_comb begin
    for (int q = 0; q < NUM_PHASES; q++) begin
      frozen_legal[q] = (count_r <= COUNT_W'(q));
      down_legal[q] = (count_r <= COUNT_W'(q + NUM_PHASES));
    end
  end

  // A rescaled count is at most q exactly when the count before it is at
  // most q >> shift (faster clock) or q << -shift (slower clock, rounding up)
  always_comb begin
    for (int q = 0; q < NUM_PHASES; q++) begin
      int limit;
      case (i_shift)
        3'sd1: limit = q >> 1;
        3'sd2: limit = q >> 2;
        3'sd3: limit = q >> 3;
        -3'sd1: limit = q << 1;
        -3'sd2: limit = q << 2;
        -3'sd3: limit = q << 3;
        default: limit = q;
      endcase
      scaled_legal[q] = i_freeze ? (count_r <= COUNT_W'(limit))
          : (count_r <= COUNT_W'(limit + NUM_PHASES));
    end
  end

  // Decide for every variant whether the count already covers the load of
  // i_time + OFFSET - 4. The counted-down count covers it when the count is
  // at least i_time + OFFSET. Below 4 the two can differ, but then the load
  // is at least the counted-down count of 0, so taking the load is as good.
  // Loads never come while frozen, so the freeze input stays off this path.
  for (genvar v = 0; v < NUM_VARIANTS; v++) begin : g_variant
    localparam int OFFSET = (v % NUM_PHASES) + (v / NUM_PHASES) * BURST_EXTRA;
    assign keep[v] = ({1'b0, count_r} >= (COUNT_W + 1)'(i_time) + (COUNT_W + 1)'(OFFSET));
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign keep_slot[s] = |(keep & i_select[s]);
  end

  // Rescale to the new tCK, rounding up when the clock slows
  always_comb begin
    scaled_wide = WIDE_W'(base);
    round_up = 1'b0;
    case (i_shift)
      3'sd1: scaled_wide = WIDE_W'(base) << 1;
      3'sd2: scaled_wide = WIDE_W'(base) << 2;
      3'sd3: scaled_wide = WIDE_W'(base) << 3;
      -3'sd1: begin
        scaled_wide = WIDE_W'(base >> 1);
        round_up = base[0];
      end
      -3'sd2: begin
        scaled_wide = WIDE_W'(base >> 2);
        round_up = |base[1:0];
      end
      -3'sd3: begin
        scaled_wide = WIDE_W'(base >> 3);
        round_up = |base[2:0];
      end
      default: scaled_wide = WIDE_W'(base);
    endcase
    scaled_wide = scaled_wide + WIDE_W'(round_up);
  end

  assign scaled = scaled_wide[COUNT_W-1:0];

  // Select the next count and legality
  always_comb begin
    count_nxt = base;
    o_legal_nxt = i_freeze ? frozen_legal : down_legal;
    if (i_swap) begin
      count_nxt = scaled;
      o_legal_nxt = scaled_legal;
    end else if (i_load[1]) begin
      count_nxt = keep_slot[1] ? count_down : i_load_value[1];
      o_legal_nxt = down_legal & i_load_legal[1];
    end else if (i_load[0]) begin
      count_nxt = keep_slot[0] ? count_down : i_load_value[0];
      o_legal_nxt = down_legal & i_load_legal[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

`ifndef SYNTHESIS
  a_legal_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_legal_nxt == legal_mask(count_nxt))
  else $error("precomputed legality %b disagrees with count %0d", o_legal_nxt, count_nxt);

  a_rescale_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_swap |-> (scaled_wide >> COUNT_W) == '0)
  else $error("rescale of %0d by %0d overflows a %0d-bit counter", base, i_shift, COUNT_W);

  a_load_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load != '0 |-> (COUNT_W + 1)'(i_time) + (COUNT_W + 1)'(BURST ? 11 : 3) < (1 << COUNT_W) + 4)
  else $error("a load of %0d does not fit a %0d-bit counter", i_time, COUNT_W);

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load[0] && i_load[1]))
  else $error("both issue slots load one counter");

  a_no_load_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_freeze || i_swap) |-> i_load == '0)
  else $error("counter loaded while frozen or swapping");

  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_load[0] || $onehot(i_select[0])) && (!i_load[1] || $onehot(i_select[1])))
  else $error("phase select is not one-hot");

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> i_shift != -3'sd4)
  else $error("rescale shift out of range");
`endif

endmodule
