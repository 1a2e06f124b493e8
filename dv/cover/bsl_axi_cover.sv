// AXI burst cover points

module bsl_axi_cover
  import bsl_axi_pkg::*;
(
  input logic    i_clk,
  input logic    i_rst_n,
  input logic    i_aw_valid,
  input logic    o_aw_ready,
  input axi_ax_t i_aw,
  input logic    i_ar_valid,
  input logic    o_ar_ready,
  input axi_ax_t i_ar
);

  localparam int FULL = 0;
  localparam int NARROW = 1;
  localparam int UNALIGNED = 2;

  // Burst type by transfer shape and direction. An unaligned WRAP is not a
  // legal AXI burst, so it has no bin.
  covergroup cg_axi_burst with function sample (int kind, bit write);
    cp_kind: coverpoint kind {
      bins fixed_full = {BURST_FIXED * 4 + FULL};
      bins fixed_narrow = {BURST_FIXED * 4 + NARROW};
      bins fixed_unaligned = {BURST_FIXED * 4 + UNALIGNED};
      bins incr_full = {BURST_INCR * 4 + FULL};
      bins incr_narrow = {BURST_INCR * 4 + NARROW};
      bins incr_unaligned = {BURST_INCR * 4 + UNALIGNED};
      bins wrap_full = {BURST_WRAP * 4 + FULL};
      bins wrap_narrow = {BURST_WRAP * 4 + NARROW};
    }
    cp_direction: coverpoint write {
      bins read = {1'b0};
      bins write = {1'b1};
    }
    kind_x_direction: cross cp_kind, cp_direction;
  endgroup

  cg_axi_burst axi_burst = new();

  // Classify a request by its size and start address
  function automatic int kind_of(axi_ax_t ax);
    int shape;
    logic [AXI_ADDR_W-1:0] mask;
    mask = (AXI_ADDR_W'(1) << ax.size) - 1'b1;
    if ((ax.addr & mask) != '0) shape = UNALIGNED;
    else if (int'(ax.size) < $clog2(AXI_DATA_W / 8)) shape = NARROW;
    else shape = FULL;
    return int'(ax.burst) * 4 + shape;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_ar_valid && o_ar_ready) axi_burst.sample(kind_of(i_ar), 1'b0);
      if (i_aw_valid && o_aw_ready) axi_burst.sample(kind_of(i_aw), 1'b1);
    end
  end

endmodule

bind bsl_axi_port bsl_axi_cover u_axi_cover (
  .i_clk     (i_clk),
  .i_rst_n   (i_rst_n),
  .i_aw_valid(i_aw_valid),
  .o_aw_ready(o_aw_ready),
  .i_aw      (i_aw),
  .i_ar_valid(i_ar_valid),
  .o_ar_ready(o_ar_ready),
  .i_ar      (i_ar)
);
