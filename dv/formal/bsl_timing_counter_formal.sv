// Counter legality against the load formula

module bsl_timing_counter_formal
  import bsl_pkg::*;
#(
  parameter bit BURST = 1'b1
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic [2:0]              time_value,
  input logic [1:0]              load,
  input logic [1:0][PHASE_W-1:0] phase,
  input logic [1:0]              bl32,
  input logic                    freeze,
  input logic                    swap,
  input logic signed [2:0]       shift
);

  localparam int FIELD_W = 3;
  localparam int COUNT_W = FIELD_W + RESCALE_BITS + (BURST ? 1 : 0);
  localparam int REF_W = 16;
  localparam int NUM_VARIANTS = BURST ? 2 * NUM_PHASES : NUM_PHASES;

  logic        [1:0][COUNT_W-1:0] value;
  phase_mask_t [1:0]              value_legal;
  phase_mask_t                    legal_nxt;
  logic        [REF_W-1:0]        expected_r;
  logic        [REF_W-1:0]        expected_base;
  logic        [REF_W-1:0]        expected_scaled;
  logic        [REF_W-1:0]        expected_nxt;
  logic        [REF_W-1:0]        load_end;
  logic                           started = 1'b0;
  phase_mask_t                    expected_legal;
  logic        [1:0][NUM_VARIANTS-1:0] select;

  // Select each slot's phase and burst length one-hot, as the scheduler does
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      select[s] = NUM_VARIANTS'(1) << (BURST ? {bl32[s], phase[s]} : {1'b0, phase[s]});
    end
  end

  bsl_timing_load #(
    .FIELD_W(FIELD_W),
    .BURST  (BURST)
  ) u_load (
    .i_time (time_value),
    .i_select(select),
    .o_value(value),
    .o_legal(value_legal)
  );

  bsl_timing_counter #(
    .FIELD_W(FIELD_W),
    .BURST  (BURST)
  ) u_counter (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_time      (time_value),
    .i_load_value(value),
    .i_load_legal(value_legal),
    .i_load      (load),
    .i_select    (select),
    .i_freeze    (freeze),
    .i_swap      (swap),
    .i_shift     (shift),
    .o_legal_nxt (legal_nxt)
  );

  // Count as the specification states it
  always_comb begin
    expected_base = freeze ? expected_r : (expected_r >= 4 ? expected_r - 4 : '0);
    case (shift)
      3'sd1: expected_scaled = expected_base << 1;
      3'sd2: expected_scaled = expected_base << 2;
      3'sd3: expected_scaled = expected_base << 3;
      -3'sd1: expected_scaled = (expected_base + 1) >> 1;
      -3'sd2: expected_scaled = (expected_base + 3) >> 2;
      -3'sd3: expected_scaled = (expected_base + 7) >> 3;
      default: expected_scaled = expected_base;
    endcase
    expected_nxt = swap ? expected_scaled : expected_base;
    for (int s = 0; s < 2; s++) begin
      load_end = REF_W'(time_value) + REF_W'(phase[s]) + ((BURST && bl32[s]) ? REF_W'(8) : '0) - REF_W'(4);
      if (!swap && load[s] && load_end > expected_nxt) expected_nxt = load_end;
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      expected_r <= '0;
    end else begin
      expected_r <= expected_nxt;
    end
  end

  // Keep to the unit's input rules
  always_ff @(posedge clk) begin
    if (!started) assume (!rst_n);
    if (rst_n) begin
      assume (time_value >= 3'(T_MIN));
      assume (!((freeze || swap) && load != '0));
      assume (!(load[0] && load[1]));
      assume (shift != -3'sd4);
      assume (!swap || expected_scaled < (1 << COUNT_W));
    end
  end

  // Compare every phase
  always_comb begin
    for (int q = 0; q < NUM_PHASES; q++) begin
      expected_legal[q] = (expected_nxt <= REF_W'(q));
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (legal_nxt == expected_legal);
    end
  end
`else
  f_counter_legal :
  assert property (@(posedge clk) disable iff (!rst_n) legal_nxt == expected_legal);
`endif

endmodule
