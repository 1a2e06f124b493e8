// First legal cycle at the scheduler's pick

module bsl_sched_pick_formal
  import bsl_pkg::*;
  import bsl_sched_pkg::*;
#(
  parameter int NUM_RANKS = 2
) (
  input logic                                  clk,
  input logic                                  rst_n,

  // Settings
  input ctrl_cfg_t                             cfg,
  input logic        [T_WRDATA_W-1:0]          wrdata,

  // Queue
  input logic        [QUEUE_DEPTH-1:0]                  q_valid,
  input q_entry_t    [QUEUE_DEPTH-1:0]                  q_entry,
  input logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_dep,
  input logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older,
  input logic                                           new_valid,
  input logic        [QIDX_W-1:0]                       new_idx,
  input q_entry_t                                       new_entry,

  // Timing, datapath and maintenance
  input rank_legal_t [MAX_RANKS-1:0]           legal,
  input logic        [WDB_SLOTS-1:0]           wslot_ready,
  input logic                                  inflight_full,
  input logic                                  fwd_ready,
  input logic                                  hold_queue,
  input logic        [MAX_RANKS-1:0]           rank_awake,
  input maint_req_t  [NUM_MAINT-1:0]           maint_req
);

  logic                                   order_ok;
  logic                                   dep_ok;
  logic                                   cand_ok;
  logic                                   pick_ok;

  // Run the scheduler from the free queue view
  bsl_sched_harness_formal #(
    .NUM_RANKS (NUM_RANKS),
    .FREE_QUEUE(1'b1)
  ) u_harness (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_cfg          (cfg),
    .i_wrdata       (wrdata),
    .i_admit_valid  (1'b0),
    .i_admit        ('0),
    .i_retire_valid (1'b0),
    .i_retire_idx   ('0),
    .i_q_valid      (q_valid),
    .i_q_entry      (q_entry),
    .i_q_dep        (q_dep),
    .i_q_older      (q_older),
    .i_new_valid    (new_valid),
    .i_new_idx      (new_idx),
    .i_new_entry    (new_entry),
    .i_legal        (legal),
    .i_wslot_ready  (wslot_ready),
    .i_inflight_full(inflight_full),
    .i_fwd_ready    (fwd_ready),
    .i_hold_queue   (hold_queue),
    .i_rank_awake   (rank_awake),
    .i_maint_req    (maint_req),
    .o_q_valid      (),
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
    .o_cand_ok      (cand_ok),
    .o_pick_ok      (pick_ok)
  );

  // Take the queue's age order and dependencies as the queue-order proof
  // shows them. Every other input is left free, so the rule holds for any
  // timing, datapath and maintenance.
  always_comb begin
    if (rst_n) assume (order_ok && dep_ok);
  end

  // Free the candidates for the pick, or check the builder's facts. The
  // pick tasks cut the candidate vector, so that the pick is proved for
  // every candidate set that keeps to these facts, and the candidate task
  // proves them.
`ifdef FREE_CANDIDATES
  always_comb begin
    if (rst_n) assume (cand_ok);
  end

  // Check the pick facts that the bank-state proof assumes
  always_comb begin
    if (rst_n) assert (pick_ok);
  end
`else
  always_comb begin
    if (rst_n) assert (cand_ok);
  end
`endif

endmodule
