// Queue and scheduler of the formal harnesses

module bsl_sched_harness_formal
  import bsl_pkg::*;
  import bsl_sched_pkg::*;
#(
  parameter int NUM_RANKS   = 1,
  parameter bit FREE_QUEUE  = 1'b0,
  parameter bit FREE_RETIRE = 1'b0
) (
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,

  // Settings
  input  ctrl_cfg_t                                       i_cfg,
  input  logic         [T_WRDATA_W-1:0]                   i_wrdata,

  // Admission, and retirement with FREE_RETIRE
  input  logic                                            i_admit_valid,
  input  admit_t                                          i_admit,
  input  logic                                            i_retire_valid,
  input  logic         [QIDX_W-1:0]                       i_retire_idx,

  // Queue view with FREE_QUEUE
  input  logic         [QUEUE_DEPTH-1:0]                  i_q_valid,
  input  q_entry_t     [QUEUE_DEPTH-1:0]                  i_q_entry,
  input  logic         [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_q_dep,
  input  logic         [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_q_older,
  input  logic                                            i_new_valid,
  input  logic         [QIDX_W-1:0]                       i_new_idx,
  input  q_entry_t                                        i_new_entry,

  // Timing, datapath and maintenance
  input  rank_legal_t  [MAX_RANKS-1:0]                    i_legal,
  input  logic         [WDB_SLOTS-1:0]                    i_wslot_ready,
  input  logic                                            i_inflight_full,
  input  logic                                            i_fwd_ready,
  input  logic                                            i_hold_queue,
  input  logic         [MAX_RANKS-1:0]                    i_rank_awake,
  input  maint_req_t   [NUM_MAINT-1:0]                    i_maint_req,

  // Queue view and decisions
  output logic         [QUEUE_DEPTH-1:0]                  o_q_valid,
  output q_entry_t     [QUEUE_DEPTH-1:0]                  o_q_entry,
  output logic         [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] o_q_dep,
  output logic         [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] o_q_older,
  output logic                                            o_retire_valid,
  output logic         [QIDX_W-1:0]                       o_retire_idx,
  output issue_t       [1:0]                              o_issue,
  output logic         [NUM_MAINT-1:0]                    o_maint_ack,
  output chan_status_t                                    o_status,

  // Rule checks
  output logic                                            o_order_ok,
  output logic                                            o_dep_ok,
  output logic                                            o_cand_ok,
  output logic                                            o_pick_ok
);

  localparam addr_map_t AMAP = default_addr_map(1, NUM_RANKS);

  logic         [QIDX_W:0]                              free_count;
  logic         [QIDX_W:0]                              audio_count;
  logic                                                 queue_new_valid;
  logic         [QIDX_W-1:0]                            queue_new_idx;
  q_entry_t                                             queue_new_entry;
  logic         [QUEUE_DEPTH-1:0]                       queue_valid;
  q_entry_t     [QUEUE_DEPTH-1:0]                       queue_entry;
  logic         [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0]      queue_dep;
  logic         [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0]      queue_older;
  logic                                                 queue_retire_valid;
  logic         [QIDX_W-1:0]                            queue_retire_idx;

  logic                                                 new_valid;
  logic         [QIDX_W-1:0]                            new_idx;
  q_entry_t                                             new_entry;
  dp_cmd_t                                              dp_cmd;
  logic         [MAX_RANKS-1:0][NUM_BANKS-1:0]          bank_queued;
  dfi_cmd_t     [NUM_PHASES-1:0]                        dfi_cmd;

  // Take retires from the scheduler unless the harness drives them
  assign queue_retire_valid = FREE_RETIRE ? i_retire_valid : o_retire_valid;
  assign queue_retire_idx = FREE_RETIRE ? i_retire_idx : o_retire_idx;

  bsl_cmd_queue #(
    .NUM_RANKS(NUM_RANKS)
  ) u_queue (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_amap        (AMAP),
    .i_admit_valid (i_admit_valid),
    .i_admit       (i_admit),
    .o_free_count  (free_count),
    .o_audio_count (audio_count),
    .o_new_valid   (queue_new_valid),
    .o_new_idx     (queue_new_idx),
    .o_new_entry   (queue_new_entry),
    .o_valid       (queue_valid),
    .o_entry       (queue_entry),
    .o_dep         (queue_dep),
    .o_older       (queue_older),
    .i_retire_valid(queue_retire_valid),
    .i_retire_idx  (queue_retire_idx)
  );

  // Show the queue's view, or the harness's own with FREE_QUEUE
  assign o_q_valid = FREE_QUEUE ? i_q_valid : queue_valid;
  assign o_q_entry = FREE_QUEUE ? i_q_entry : queue_entry;
  assign o_q_dep = FREE_QUEUE ? i_q_dep : queue_dep;
  assign o_q_older = FREE_QUEUE ? i_q_older : queue_older;
  assign new_valid = FREE_QUEUE ? i_new_valid : queue_new_valid;
  assign new_idx = FREE_QUEUE ? i_new_idx : queue_new_idx;
  assign new_entry = FREE_QUEUE ? i_new_entry : queue_new_entry;

  // Keep to the arbiter's rule and check the queue's order
  bsl_queue_rules_formal u_rules (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_admit_valid(FREE_QUEUE ? i_new_valid : i_admit_valid),
    .i_q_valid    (o_q_valid),
    .i_q_dep      (o_q_dep),
    .i_q_older    (o_q_older),
    .o_order_ok   (o_order_ok),
    .o_dep_ok     (o_dep_ok)
  );

  // The real-time port's audio banks are held at zero, so no proof covers
  // how they keep maintenance off waiting audio. The audio guard of the
  // top-level tests checks that instead.
  bsl_sched #(
    .NUM_RANKS(NUM_RANKS)
  ) u_sched (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_cfg),
    .i_wrdata       (i_wrdata),
    .i_q_valid      (o_q_valid),
    .i_q_entry      (o_q_entry),
    .i_q_dep        (o_q_dep),
    .i_q_older      (o_q_older),
    .i_new_valid    (new_valid),
    .i_new_idx      (new_idx),
    .i_new_entry    (new_entry),
    .o_retire_valid (o_retire_valid),
    .o_retire_idx   (o_retire_idx),
    .i_legal        (i_legal),
    .o_issue        (o_issue),
    .i_wslot_ready  (i_wslot_ready),
    .i_inflight_full(i_inflight_full),
    .i_fwd_ready    (i_fwd_ready),
    .o_dp_cmd       (dp_cmd),
    .i_hold_queue   (i_hold_queue),
    .i_audio_banks  ('0),
    .i_limit_banks  ('0),
    .i_rank_awake   (i_rank_awake),
    .i_maint_req    (i_maint_req),
    .o_maint_ack    (o_maint_ack),
    .o_status       (o_status),
    .o_bank_queued  (bank_queued),
    .o_dfi_cmd      (dfi_cmd)
  );

  // Check the two facts of the candidate builder that the pick relies on.
  // A queue candidate belongs to a valid entry, and only a FWD needs no CA
  // slot.
  always_comb begin
    o_cand_ok = 1'b1;
    for (int k = 0; k < NUM_CAND; k++) begin
      if ((k < QUEUE_DEPTH) && u_sched.cand[k].valid && !o_q_valid[k]) o_cand_ok = 1'b0;
      if (u_sched.cand[k].no_ca && !((u_sched.cand[k].kind == KIND_COL)
          && (u_sched.cand[k].dp_op == DP_FWD))) begin
        o_cand_ok = 1'b0;
      end
    end
  end

  // Check the pick facts that the bank-state proof relies on
  bsl_pick_rules_formal u_pick_rules (
    .i_cand   (u_sched.cand),
    .i_first  (u_sched.first),
    .i_second (u_sched.second),
    .i_link   (u_sched.u_pick.link),
    .o_pick_ok(o_pick_ok)
  );

endmodule
