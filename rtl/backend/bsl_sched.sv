// Per-channel command scheduler

module bsl_sched
  import bsl_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,
  input  ctrl_cfg_t                                    i_cfg,

  // Queue
  input  logic        [QUEUE_DEPTH-1:0]                i_q_valid,
  input  q_entry_t    [QUEUE_DEPTH-1:0]                i_q_entry,
  input  logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_q_dep,
  input  logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_q_older,
  input  logic                                         i_new_valid,
  input  logic        [QIDX_W-1:0]                     i_new_idx,
  input  q_entry_t                                     i_new_entry,
  output logic                                         o_retire_valid,
  output logic        [QIDX_W-1:0]                     o_retire_idx,

  // Timing
  input  rank_legal_t [MAX_RANKS-1:0]                  i_legal,
  output issue_t      [1:0]                            o_issue,

  // Datapath
  input  logic        [WDB_SLOTS-1:0]                  i_wslot_ready,
  input  logic                                         i_inflight_full,
  input  logic                                         i_fwd_ready,
  output dp_cmd_t                                      o_dp_cmd,

  // Maintenance
  input  logic                                         i_hold_queue,
  input  logic        [MAX_RANKS-1:0]                  i_rank_awake,
  input  maint_req_t  [NUM_MAINT-1:0]                  i_maint_req,
  output logic        [NUM_MAINT-1:0]                  o_maint_ack,
  output chan_status_t                                 o_status,

  // DFI commands, DECISION_TO_DFI cycles after the decision
  output dfi_cmd_t    [NUM_PHASES-1:0]                 o_dfi_cmd
);

endmodule
