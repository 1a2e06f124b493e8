// PHY stand-in for the switch testbench

module tb_freq_phy #(
    parameter int CHANNEL = 0
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_init_start,
    input  logic [1:0] i_freq,
    output logic       o_init_complete
);

  timeunit 1ns; timeprecision 1ps;

  real relock_ns = 2000.0;
  bit stuck = 1'b0;
  bit relocking = 1'b0;
  real relock_end_ns;
  logic prev_start = 1'b0;
  logic [1:0] prev_freq = 2'd0;
  int relock_count = 0;
  int errors = 0;

  task automatic set_relock_ns(real value);
    relock_ns = value;
  endtask

  // A stuck PHY never completes a relock
  task automatic set_stuck(bit value);
    stuck = value;
  endtask

  initial o_init_complete = 1'b1;

  // Relock on a rising init start, which must come with any change of frequency
  always @(posedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      // The stand-in forgets a relock that a controller reset cut short
      relocking = 1'b0;
      o_init_complete <= 1'b1;
    end else if (i_init_start === 1'b1 && prev_start !== 1'b1) begin
      relocking = 1'b1;
      relock_end_ns = $realtime + relock_ns;
      relock_count++;
      o_init_complete <= 1'b0;
    end else if (relocking && !stuck && $realtime >= relock_end_ns - 0.001) begin
      relocking = 1'b0;
      o_init_complete <= 1'b1;
    end
    if (i_rst_n === 1'b1 && i_freq !== prev_freq && !(i_init_start === 1'b1 && prev_start !== 1'b1)) begin
      errors++;
      $error("%0t: PHY %0d: frequency changed without an init start", $realtime, CHANNEL);
    end
    if (i_rst_n === 1'b1 && prev_start === 1'b1 && i_init_start !== 1'b1 && relocking) begin
      errors++;
      $error("%0t: PHY %0d: init start dropped before complete", $realtime, CHANNEL);
    end
    prev_start = i_init_start;
    prev_freq  = i_freq;
  end

endmodule
