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

  logic                                        order_ok;
  logic                                        dep_ok;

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

  // Keep to the arbiter's rule and leave retires free
  bsl_queue_rules_formal u_rules (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_admit_valid(admit_valid),
    .i_q_valid    (q_valid),
    .i_q_dep      (q_dep),
    .i_q_older    (q_older),
    .o_order_ok   (order_ok),
    .o_dep_ok     (dep_ok)
  );

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (order_ok);
      assert (dep_ok);
    end
  end
`else
  f_queue_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  f_queue_dependencies :
  assert property (@(posedge clk) disable iff (!rst_n) dep_ok);
`endif

endmodule
