// Channel corner-case cover points

module bsl_channel_cover
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input logic                                      i_clk,
  input logic                                      i_rst_n,
  input refresh_cfg_t                              i_refresh_cfg,
  input logic                                      i_pay_switch,
  input logic                                      i_audio_pending,
  input chan_status_t                              o_status,
  input refresh_status_t                           o_refresh_status,
  input logic     [QUEUE_DEPTH-1:0]                i_queue_valid,
  input q_entry_t [QUEUE_DEPTH-1:0]                i_queue_entry,
  input logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_queue_dep
);

  // Debt of a rank at the level where refresh outranks audio
  logic debt_at_limit;

  always_comb begin
    debt_at_limit = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (int'($signed(o_refresh_status.debt[r])) >= int'(i_refresh_cfg.postpone_limit) - 2) begin
        debt_at_limit = 1'b1;
      end
    end
  end

  // A queued read that waits for a queued write
  logic raw_queued;

  always_comb begin
    raw_queued = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (i_queue_valid[i] && i_queue_valid[j] && !i_queue_entry[i].write &&
            i_queue_entry[j].write && (i_queue_dep[i][j] || i_queue_dep[j][i])) begin
          raw_queued = 1'b1;
        end
      end
    end
  end

  corner_switch_debt_audio: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pay_switch && debt_at_limit && (i_audio_pending || o_status.audio_queued));

  corner_switch_raw_queued: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pay_switch && raw_queued);

endmodule

// The queue's own ports carry its entries and their dependencies
bind bsl_channel bsl_channel_cover #(
  .NUM_RANKS(NUM_RANKS)
) u_channel_cover (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_refresh_cfg   (i_refresh_cfg),
  .i_pay_switch    (i_pay_switch),
  .i_audio_pending (i_audio_pending),
  .o_status        (o_status),
  .o_refresh_status(o_refresh_status),
  .i_queue_valid   (u_queue.o_valid),
  .i_queue_entry   (u_queue.o_entry),
  .i_queue_dep     (u_queue.o_dep)
);
