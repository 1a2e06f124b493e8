// Clock generator model

module bsl_clkgen_model #(
  parameter int START_POINT = 0,
  parameter real STRETCH_NS = 250.0
) (
  output logic       o_clk,
  input  logic       i_req,
  input  logic [1:0] i_point,
  output logic       o_ack
);

  timeunit 1ns;
  timeprecision 1ps;

  real stretch_ns = STRETCH_NS;
  int  point = START_POINT;
  bit  pending = 1'b0;
  int  target_point;
  int  switch_count = 0;

  task automatic set_stretch_ns(real value);
    stretch_ns = value;
  endtask

  function automatic int get_point();
    return point;
  endfunction

  function automatic int get_switch_count();
    return switch_count;
  endfunction

  // 320 MHz has a period of 3.125 ns, so its high half is 1 ps longer than its low half
  function automatic real high_ns(int index);
    case (index)
      0:       return 1.563;
      1:       return 3.125;
      2:       return 6.25;
      default: return 12.5;
    endcase
  endfunction

  function automatic real low_ns(int index);
    return index == 0 ? 1.562 : high_ns(index);
  endfunction

  function automatic real period_ns(int index);
    return high_ns(index) + low_ns(index);
  endfunction

  initial begin
    o_clk = 1'b0;
    o_ack = 1'b0;
    forever begin
      #(low_ns(point));
      o_clk = 1'b1;

      // Hold the clock high across the divider change
      if (pending) begin
        #(stretch_ns);
        point = target_point;
        pending = 1'b0;
        switch_count++;
        o_clk = 1'b0;
        o_ack = 1'b1;
      end else begin
        #(high_ns(point));
        o_clk = 1'b0;
      end

      // Sample the request away from the rising edge
      if (o_ack) begin
        if (i_req !== 1'b1) o_ack = 1'b0;
      end else if (pending) begin
        if (i_req !== 1'b1) $error("%m: clock request withdrawn before its acknowledge");
      end else if (i_req === 1'b1) begin
        pending = 1'b1;
        target_point = int'(i_point);
      end
    end
  end

endmodule
