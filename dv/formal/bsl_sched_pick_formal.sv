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

  logic                                   retire_valid;
  logic         [QIDX_W-1:0]              retire_idx;
  issue_t       [1:0]                     issue;
  dp_cmd_t                                dp_cmd;
  logic         [NUM_MAINT-1:0]           maint_ack;
  chan_status_t                           status;
  logic         [MAX_RANKS-1:0][NUM_BANKS-1:0] bank_queued;
  dfi_cmd_t     [NUM_PHASES-1:0]          dfi_cmd;

  logic                                   order_ok;
  logic                                   dep_ok;
  logic                                   cand_ok;
  logic                                   pick_ok;

  bsl_sched #(
    .NUM_RANKS(NUM_RANKS)
  ) u_sched (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_cfg          (cfg),
    .i_wrdata       (wrdata),
    .i_q_valid      (q_valid),
    .i_q_entry      (q_entry),
    .i_q_dep        (q_dep),
    .i_q_older      (q_older),
    .i_new_valid    (new_valid),
    .i_new_idx      (new_idx),
    .i_new_entry    (new_entry),
    .o_retire_valid (retire_valid),
    .o_retire_idx   (retire_idx),
    .i_legal        (legal),
    .o_issue        (issue),
    .i_wslot_ready  (wslot_ready),
    .i_inflight_full(inflight_full),
    .i_fwd_ready    (fwd_ready),
    .o_dp_cmd       (dp_cmd),
    .i_hold_queue   (hold_queue),
    .i_audio_banks  ('0),
    .i_rank_awake   (rank_awake),
    .i_maint_req    (maint_req),
    .o_maint_ack    (maint_ack),
    .o_status       (status),
    .o_bank_queued  (bank_queued),
    .o_dfi_cmd      (dfi_cmd)
  );

  // Keep to the queue's rules
  bsl_queue_rules_formal u_rules (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_admit_valid(new_valid),
    .i_q_valid    (q_valid),
    .i_q_dep      (q_dep),
    .i_q_older    (q_older),
    .o_order_ok   (order_ok),
    .o_dep_ok     (dep_ok)
  );

  // Check the two facts of the candidate builder that the pick relies on.
  // A queue candidate belongs to a valid entry, and only a FWD needs no CA
  // slot.
  always_comb begin
    cand_ok = 1'b1;
    for (int k = 0; k < NUM_CAND; k++) begin
      if ((k < QUEUE_DEPTH) && u_sched.cand[k].valid && !q_valid[k]) cand_ok = 1'b0;
      if (u_sched.cand[k].no_ca && !((u_sched.cand[k].kind == KIND_COL)
          && (u_sched.cand[k].dp_op == DP_FWD))) begin
        cand_ok = 1'b0;
      end
    end
  end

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
  bsl_pick_rules_formal u_pick_rules (
    .i_cand   (u_sched.cand),
    .i_first  (u_sched.first),
    .i_second (u_sched.second),
    .i_link   (u_sched.u_pick.link),
    .o_pick_ok(pick_ok)
  );

  always_comb begin
    if (rst_n) assert (pick_ok);
  end
`else
  always_comb begin
    if (rst_n) assert (cand_ok);
  end
`endif

endmodule
