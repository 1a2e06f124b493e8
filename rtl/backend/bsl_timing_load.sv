// Load values of one timing field

module bsl_timing_load
  import bsl_pkg::*;
#(
  parameter int FIELD_W = 6,
  parameter bit BURST = 1'b0,
  parameter int COUNT_W = FIELD_W + RESCALE_BITS + (BURST ? 1 : 0),
  parameter int NUM_VARIANTS = BURST ? 2 * NUM_PHASES : NUM_PHASES
) (
  input  logic        [FIELD_W-1:0]      i_time,
  // Phase and, for a burst-dependent field, burst length of each slot, one-hot
  input  logic        [1:0][NUM_VARIANTS-1:0] i_select,

  // Counter value and its legality after a load from each issue slot
  output logic        [1:0][COUNT_W-1:0] o_value,
  output phase_mask_t [1:0]              o_legal
);

  localparam int BURST_EXTRA = 8;

  logic        [NUM_VARIANTS-1:0][COUNT_W:0] value_wide;
  phase_mask_t [NUM_VARIANTS-1:0]            value_legal;

  // Precompute a load in every phase and burst length
  for (genvar v = 0; v < NUM_VARIANTS; v++) begin : g_variant
    localparam int OFFSET = (v % NUM_PHASES) + (v / NUM_PHASES) * BURST_EXTRA;

    always_comb begin
      value_wide[v] = (COUNT_W + 1)'(i_time) + (COUNT_W + 1)'(OFFSET);
      value_wide[v] = (value_wide[v] >= (COUNT_W + 1)'(NUM_PHASES)) ?
          value_wide[v] - (COUNT_W + 1)'(NUM_PHASES) : '0;
      for (int q = 0; q < NUM_PHASES; q++) begin
        value_legal[v][q] = (value_wide[v] <= (COUNT_W + 1)'(q));
      end
    end
  end

  // Select each slot's variant
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      o_value[s] = '0;
      o_legal[s] = '0;
      for (int v = 0; v < NUM_VARIANTS; v++) begin
        if (i_select[s][v]) begin
          o_value[s] = o_value[s] | value_wide[v][COUNT_W-1:0];
          o_legal[s] = o_legal[s] | value_legal[v];
        end
      end
    end
  end

endmodule
