// One DRAM channel

module bsl_channel
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
#(
  parameter int NUM_RANKS = 1,
  parameter int NUM_PORTS = 2
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,

  // Settings
  input  addr_map_t                             i_amap,
  input  ctrl_cfg_t                             i_ctrl_cfg,
  input  logic                                  i_timing_load,
  input  timing_t                               i_timing_next,
  input  logic                                  i_timing_freeze,
  input  logic                                  i_timing_swap,
  input  logic signed [2:0]                     i_timing_shift,

  // Ports
  input  logic     [NUM_PORTS-1:0]              i_piece_valid,
  input  piece_t   [NUM_PORTS-1:0]              i_piece,
  output logic     [NUM_PORTS-1:0]              o_piece_take,
  input  logic     [NUM_PORTS-1:0]              i_wbeat_valid,
  input  wbeat_t   [NUM_PORTS-1:0]              i_wbeat,
  input  logic                                  i_audio_pending,
  output logic     [QIDX_W:0]                   o_rt_space,
  output rret_t                                 o_rret,

  // Maintenance
  input  logic                                  i_hold_admit,
  input  logic                                  i_hold_queue,
  input  logic     [MAX_RANKS-1:0]              i_rank_awake,
  input  maint_req_t [NUM_MAINT-1:0]            i_maint_req,
  output logic     [NUM_MAINT-1:0]              o_maint_ack,
  output chan_status_t                          o_status,
  output mrr_data_t                             o_mrr,

  // DFI
  output dfi_cmd_t [NUM_PHASES-1:0]             o_dfi_cmd,
  output logic     [NUM_PHASES-1:0]             o_dfi_wrdata_en,
  output logic     [DFI_DATA_W-1:0]             o_dfi_wrdata,
  output logic     [DFI_MASK_W-1:0]             o_dfi_wrdata_mask,
  input  logic     [NUM_PHASES-1:0]             i_dfi_rddata_valid,
  input  logic     [DFI_DATA_W-1:0]             i_dfi_rddata
);

  // Arbiter to queue and datapath
  logic                              admit_valid;
  admit_t                            admit;
  logic       [QIDX_W:0]             q_free_count;
  logic       [QIDX_W:0]             q_audio_count;
  logic                              wdb_free_valid;
  logic       [WSLOT_W-1:0]          wdb_free_slot;
  logic                              wdb_alloc;
  wdb_write_t                        wdb_write;

  // Queue to scheduler
  logic                              new_valid;
  logic       [QIDX_W-1:0]           new_idx;
  q_entry_t                          new_entry;
  logic       [QUEUE_DEPTH-1:0]      q_valid;
  q_entry_t   [QUEUE_DEPTH-1:0]      q_entry;
  logic       [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_dep;
  logic       [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older;
  logic                              retire_valid;
  logic       [QIDX_W-1:0]           retire_idx;

  // Scheduler, timing and datapath
  rank_legal_t [MAX_RANKS-1:0]       legal;
  issue_t      [1:0]                 issue;
  timing_t                           timing;
  dp_cmd_t                           dp_cmd;
  logic        [WDB_SLOTS-1:0]       wslot_ready;
  logic                              inflight_full;
  logic                              fwd_ready;
  logic                              inflight_empty;
  logic                              wdb_empty;
  chan_status_t                      sched_status;

  bsl_qos_arb #(
    .NUM_PORTS(NUM_PORTS)
  ) u_arb (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_ctrl_cfg),
    .i_hold_admit   (i_hold_admit),
    .i_piece_valid  (i_piece_valid),
    .i_piece        (i_piece),
    .o_piece_take   (o_piece_take),
    .i_wbeat_valid  (i_wbeat_valid),
    .i_wbeat        (i_wbeat),
    .i_audio_pending(i_audio_pending),
    .o_rt_space     (o_rt_space),
    .i_q_free_count (q_free_count),
    .i_q_audio_count(q_audio_count),
    .o_admit_valid  (admit_valid),
    .o_admit        (admit),
    .i_wdb_free_valid(wdb_free_valid),
    .i_wdb_free_slot(wdb_free_slot),
    .o_wdb_alloc    (wdb_alloc),
    .o_wdb_write    (wdb_write)
  );

  bsl_cmd_queue #(
    .NUM_RANKS(NUM_RANKS)
  ) u_queue (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_amap        (i_amap),
    .i_admit_valid (admit_valid),
    .i_admit       (admit),
    .o_free_count  (q_free_count),
    .o_audio_count (q_audio_count),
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

  bsl_sched #(
    .NUM_RANKS(NUM_RANKS)
  ) u_sched (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_ctrl_cfg),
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
    .i_hold_queue   (i_hold_queue),
    .i_rank_awake   (i_rank_awake),
    .i_maint_req    (i_maint_req),
    .o_maint_ack    (o_maint_ack),
    .o_status       (sched_status),
    .o_dfi_cmd      (o_dfi_cmd)
  );

  bsl_timing #(
    .NUM_RANKS(NUM_RANKS)
  ) u_timing (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_issue      (issue),
    .o_legal      (legal),
    .i_load_valid (i_timing_load),
    .i_load       (i_timing_next),
    .i_freeze     (i_timing_freeze),
    .i_swap       (i_timing_swap),
    .i_shift      (i_timing_shift),
    .o_timing     (timing)
  );

  bsl_datapath #(
    .NUM_RANKS(NUM_RANKS)
  ) u_datapath (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_timing          (timing),
    .o_wdb_free_valid  (wdb_free_valid),
    .o_wdb_free_slot   (wdb_free_slot),
    .i_wdb_alloc       (wdb_alloc),
    .i_wdb_write       (wdb_write),
    .o_wslot_ready     (wslot_ready),
    .i_new_valid       (new_valid),
    .i_new_entry       (new_entry),
    .i_dp_cmd          (dp_cmd),
    .o_inflight_full   (inflight_full),
    .o_fwd_ready       (fwd_ready),
    .o_inflight_empty  (inflight_empty),
    .o_wdb_empty       (wdb_empty),
    .o_dfi_wrdata_en   (o_dfi_wrdata_en),
    .o_dfi_wrdata      (o_dfi_wrdata),
    .o_dfi_wrdata_mask (o_dfi_wrdata_mask),
    .i_dfi_rddata_valid(i_dfi_rddata_valid),
    .i_dfi_rddata      (i_dfi_rddata),
    .o_rret            (o_rret),
    .o_mrr             (o_mrr)
  );

  // Channel status
  always_comb begin
    o_status = sched_status;
    o_status.inflight_empty = inflight_empty;
    o_status.wdb_empty = wdb_empty;
  end

endmodule
