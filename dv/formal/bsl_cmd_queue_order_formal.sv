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

  logic [QUEUE_DEPTH-1:0] q_valid;
  logic                   order_ok;
  logic                   dep_ok;

  // Keep to the arbiter's rule and leave retires free. The scheduler's queue
  // is held and it sees no legal phase and no request, so it decides nothing.
  bsl_sched_harness_formal #(
    .NUM_RANKS  (1),
    .FREE_RETIRE(1'b1)
  ) u_harness (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_cfg          ('0),
    .i_wrdata       ('0),
    .i_admit_valid  (admit_valid),
    .i_admit        (admit),
    .i_retire_valid (retire_valid),
    .i_retire_idx   (retire_idx),
    .i_q_valid      ('0),
    .i_q_entry      ('0),
    .i_q_dep        ('0),
    .i_q_older      ('0),
    .i_new_valid    (1'b0),
    .i_new_idx      ('0),
    .i_new_entry    ('0),
    .i_legal        ('0),
    .i_wslot_ready  ('0),
    .i_inflight_full(1'b0),
    .i_fwd_ready    (1'b0),
    .i_hold_queue   (1'b1),
    .i_rank_awake   ('0),
    .i_maint_req    ('0),
    .o_q_valid      (q_valid),
    .o_q_entry      (),
    .o_q_dep        (),
    .o_q_older      (),
    .o_retire_valid (),
    .o_retire_idx   (),
    .o_issue        (),
    .o_maint_ack    (),
    .o_status       (),
    .o_order_ok     (order_ok),
    .o_dep_ok       (dep_ok),
    .o_cand_ok      (),
    .o_pick_ok      ()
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
