// Operating-point switch cover points

module bsl_freq_cover
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
(
  input logic               i_clk,
  input logic               i_rst_n,
  input logic [POINT_W-1:0] o_point,
  input freq_status_t       o_status,
  input logic               o_sr_enter
);

  // Ordered pairs of points, by the way the DRAM waited
  covergroup cg_switch_pair with function sample (int pair, bit self_refresh);
    cp_pair: coverpoint pair {
      bins p0_p1 = {1};
      bins p0_p2 = {2};
      bins p0_p3 = {3};
      bins p1_p0 = {4};
      bins p1_p2 = {6};
      bins p1_p3 = {7};
      bins p2_p0 = {8};
      bins p2_p1 = {9};
      bins p2_p3 = {11};
      bins p3_p0 = {12};
      bins p3_p1 = {13};
      bins p3_p2 = {14};
    }
    cp_wait: coverpoint self_refresh {
      bins precharged_idle = {1'b0};
      bins self_refresh = {1'b1};
    }
    pair_x_wait: cross cp_pair, cp_wait;
  endgroup

  cg_switch_pair switch_pair = new();

  logic               busy_r;
  logic [POINT_W-1:0] from_r;
  logic               sr_r;

  // Take the pair when the switch ends
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      sr_r <= 1'b0;
    end else begin
      busy_r <= o_status.busy;
      if (o_status.busy && !busy_r) begin
        from_r <= o_point;
        sr_r <= 1'b0;
      end
      if (o_sr_enter) sr_r <= 1'b1;
      if (!o_status.busy && busy_r) begin
        switch_pair.sample(int'(from_r) * NUM_POINTS + int'(o_point), sr_r);
      end
    end
  end

endmodule

bind bsl_freq bsl_freq_cover u_freq_cover (
  .i_clk     (i_clk),
  .i_rst_n   (i_rst_n),
  .o_point   (o_point),
  .o_status  (o_status),
  .o_sr_enter(o_sr_enter)
);
