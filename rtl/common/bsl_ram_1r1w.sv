// One-read one-write RAM

module bsl_ram_1r1w #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 128
) (
  input  logic                     i_clk,
  input  logic                     i_we,
  input  logic [$clog2(DEPTH)-1:0] i_waddr,
  input  logic [WIDTH-1:0]         i_wdata,
  input  logic                     i_re,
  input  logic [$clog2(DEPTH)-1:0] i_raddr,
  output logic [WIDTH-1:0]         o_rdata
);

  // Storage holds no control state, so it has no reset. A read of the
  // address written in the same cycle returns the old data.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      o_rdata <= mem[i_raddr];
    end
  end

endmodule
