// Clock generator model

module bsl_clkgen_model #(
  parameter int START_POINT = 0,
  parameter real STRETCH_NS = 250.0
) (
  output logic       o_clk,
  input  logic       i_req,
  input  logic [1:0] i_point,
  output logic       o_ack,
  output logic       o_busy,
  output logic       o_stretching
);

  timeunit 1ns;
  timeprecision 1ps;

  real stretch_ns = STRETCH_NS;
  int  point = START_POINT;
  bit  pending = 1'b0;
  int  target_point;
  int  switch_count = 0;

  // Handshake state for the harness: busy from the sampled request until the
  // acknowledge falls, stretching while the clock is held high, requests
  // ignored while ack_hold is set
  bit  busy = 1'b0;
  bit  stretching = 1'b0;
  bit  ack_hold = 1'b0;
  real stretch_start_ns = 0.0;
  real stretch_end_ns = 0.0;

  task automatic set_stretch_ns(real value);
    stretch_ns = value;
  endtask

  // Ignore requests and keep the clock running, for handshake timeout tests
  task automatic set_ack_hold(bit value);
    ack_hold = value;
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

  assign o_busy = busy;
  assign o_stretching = stretching;

  initial begin
    o_clk = 1'b0;
    o_ack = 1'b0;
    forever begin
      #(low_ns(point));
      o_clk = 1'b1;

      // Hold the clock high across the divider change
      if (pending) begin
        stretching = 1'b1;
        stretch_start_ns = $realtime;
        #(stretch_ns);
        stretch_end_ns = $realtime;
        stretching = 1'b0;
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
        if (i_req !== 1'b1) begin
          o_ack = 1'b0;
          busy = 1'b0;
        end
      end else if (pending) begin
        if (i_req !== 1'b1) $error("%m: clock request withdrawn before its acknowledge");
      end else if (i_req === 1'b1 && !ack_hold) begin
        pending = 1'b1;
        busy = 1'b1;
        target_point = int'(i_point);
      end
    end
  end

endmodule
