// Multi-flop synchronizer

module bsl_sync #(
  parameter int WIDTH = 1,
  parameter int STAGES = 2
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [WIDTH-1:0] i_data,
  output logic [WIDTH-1:0] o_data
);

  logic [STAGES-1:0][WIDTH-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_data};
    end
  end

  assign o_data = stage_r[STAGES-1];

  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "bsl_sync needs at least two stages");
  end

endmodule
