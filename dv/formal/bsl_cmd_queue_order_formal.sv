// Age order of the command queue

module bsl_cmd_queue_order_formal
  import bsl_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
  input logic              admit_valid,
  input admit_t            admit,
  input logic              retire_valid,
  input logic [QIDX_W-1:0] retire_idx
);

  localparam addr_map_t AMAP = default_addr_map(1, 1);

  logic     [QIDX_W:0]                         free_count;
  logic     [QIDX_W:0]                         audio_count;
  logic                                        new_valid;
  logic     [QIDX_W-1:0]                       new_idx;
  q_entry_t                                    new_entry;
  logic     [QUEUE_DEPTH-1:0]                  q_valid;
  q_entry_t [QUEUE_DEPTH-1:0]                  q_entry;
  logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_dep;
  logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older;

  logic                                        started = 1'b0;
  logic                                        order_ok;

  bsl_cmd_queue #(
    .NUM_RANKS(1)
  ) u_queue (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_amap        (AMAP),
    .i_admit_valid (admit_valid),
    .i_admit       (admit),
    .o_free_count  (free_count),
    .o_audio_count (audio_count),
    .o_new_valid   (new_valid),
    .o_new_idx     (new_idx),
    .o_new_entry   (new_entry),
    .o_valid       (q_valid),
    .o_entry       (q_entry),
    .o_dep         (q_dep),
    .o_older       (q_older),
    .i_retire_valid(retire_valid),
    .i_retire_idx  (retire_idx)
  );

  // Check the age order over the valid entries
  always_comb begin
    order_ok = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (q_valid[i] && q_older[i][i]) order_ok = 1'b0;
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if ((i != j) && q_valid[i] && q_valid[j] && (q_older[i][j] == q_older[j][i])) order_ok = 1'b0;
        for (int k = 0; k < QUEUE_DEPTH; k++) begin
          if (q_valid[i] && q_valid[j] && q_valid[k] && q_older[i][j] && q_older[j][k]
              && !q_older[i][k]) begin
            order_ok = 1'b0;
          end
        end
      end
    end
  end

  // Keep to the arbiter's rule. Retires are left free.
  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!started) assume (!rst_n);
    if (rst_n) assume (!admit_valid || !(&q_valid));
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) assert (order_ok);
  end
`else
  f_queue_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);
`endif

endmodule
