// Read buffer cover points

module bsl_rdata_cover
  import bsl_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int PORT_ID = 0,
  parameter int SLOTS = BE_RBUF_SLOTS
) (
  input logic                                     i_clk,
  input logic                                     i_rst_n,
  input logic [NUM_CHANNELS-1:0][$clog2(SLOTS):0] o_slot_used
);

  // Only the audio port's buffer counts
  if (PORT_ID == RT_PORT) begin : gen_audio
    logic full;

    always_comb begin
      full = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (o_slot_used[c] == ($clog2(SLOTS) + 1)'(SLOTS)) full = 1'b1;
      end
    end

    full_audio_read_buffer: cover property (@(posedge i_clk) disable iff (!i_rst_n) full);
  end

endmodule

bind bsl_axi_rdata bsl_rdata_cover #(
  .NUM_CHANNELS(NUM_CHANNELS),
  .PORT_ID     (PORT_ID),
  .SLOTS       (SLOTS)
) u_rdata_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .o_slot_used(o_slot_used)
);
