// One DRAM channel

module bsl_channel
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_cfg_pkg::*;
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

  // Maintenance settings and reference time
  input  refresh_cfg_t                          i_refresh_cfg,
  input  temp_entry_t [TEMP_ENTRIES-1:0]        i_temp_table,
  input  power_cfg_t                            i_power_cfg,
  input  logic     [3:0]                        i_ref_ticks,
  input  logic     [POINT_W-1:0]                i_point,
  input  logic                                  i_maint_enable,

  // Holds and requests of the switch and initialization units
  input  logic                                  i_hold_admit,
  input  logic                                  i_hold_best_effort,
  input  logic                                  i_hold_queue,
  input  logic                                  i_switch_hold_queue,
  input  logic                                  i_audio_wake,
  input  logic     [MAX_RANKS-1:0][NUM_BANKS-1:0] i_audio_banks,
  input  logic                                  i_pay_switch,
  input  logic                                  i_pay_self_refresh,
  input  logic                                  i_pay_window,
  input  logic                                  i_window_late,
  output logic                                  o_switch_ready,
  output logic                                  o_switch_sr,
  output logic                                  o_window_ready,
  output logic                                  o_pay_blocked,
  input  logic                                  i_cke_req,
  output logic                                  o_cke_done,
  input  logic     [MAX_RANKS-1:0]              i_wake,
  input  logic                                  i_sr_enter,
  input  logic                                  i_sr_exit,
  output logic                                  o_all_sr,
  input  maint_req_t                            i_freq_req,
  output logic                                  o_freq_ack,
  input  maint_req_t                            i_init_req,
  output logic                                  o_init_ack,

  // Status and errors
  output chan_status_t                          o_status,
  output refresh_status_t                       o_refresh_status,
  output power_status_t                         o_power_status,
  output err_event_t                            o_err_temp_range,
  output err_event_t                            o_err_temp_miss,
  output err_event_t                            o_err_refresh_miss,

  // DFI
  output dfi_cmd_t [NUM_PHASES-1:0]             o_dfi_cmd,
  output logic     [NUM_PHASES-1:0]             o_dfi_wrdata_en,
  output logic     [DFI_DATA_W-1:0]             o_dfi_wrdata,
  output logic     [DFI_MASK_W-1:0]             o_dfi_wrdata_mask,
  input  logic     [NUM_PHASES-1:0]             i_dfi_rddata_valid,
  input  logic     [DFI_DATA_W-1:0]             i_dfi_rddata
);

  // Audio of the real-time port as maintenance sees it
  logic                                maint_audio_pending;
  logic                                maint_audio_wake;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0] maint_audio_banks;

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
  issue_decode_t [1:0]               issue_decode;
  timing_t                           timing;
  dp_cmd_t                           dp_cmd;
  logic        [WDB_SLOTS-1:0]       wslot_ready;
  logic                              inflight_full;
  logic                              fwd_ready;
  logic                              inflight_empty;
  logic                              wdb_empty;
  logic                              wdata_empty;
  logic        [MAX_RANKS-1:0]       rank_busy;
  chan_status_t                      sched_status;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] bank_queued;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] bank_ready;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0] limit_banks;
  mrr_data_t                         mrr;

  // Maintenance units
  maint_req_t  [NUM_MAINT-1:0]       maint_req;
  logic        [NUM_MAINT-1:0]       maint_ack;
  logic        [MAX_RANKS-1:0]       rank_awake;
  logic        [MAX_RANKS-1:0]       rank_sr;
  logic        [MAX_RANKS-1:0]       srx;
  logic        [MAX_RANKS-1:0]       sr_want;
  logic        [MAX_RANKS-1:0]       round_done;
  logic        [MAX_RANKS-1:0]       refresh_wake;
  logic        [MAX_RANKS-1:0]       power_wake;

  bsl_qos_arb #(
    .NUM_PORTS(NUM_PORTS)
  ) u_arb (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_ctrl_cfg),
    .i_hold_admit   (i_hold_admit),
    .i_hold_best_effort(i_hold_best_effort),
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

  // Decode the taken piece a cycle ahead of its admission
  //
  // The scheduler marks the banks of an entry in its admission cycle, ahead
  // of its pick. It takes rank, bank and row from this copy of the decode,
  // registered at the take, so that the decode is not in the pick's path.
  // It matches the queue's decode while the map holds still.
  logic [PIECE_ADDR_W-1:0] take_addr;
  logic [RANK_W-1:0]       take_rank;
  logic [BANK_W-1:0]       take_bank;
  logic [ROW_W-1:0]        take_row;
  logic [COL_W-1:0]        take_col;
  logic [RANK_W-1:0]       take_rank_r;
  logic [BANK_W-1:0]       take_bank_r;
  logic [ROW_W-1:0]        take_row_r;
  q_entry_t                sched_new_entry;
  logic                    unused_take_col;

  always_comb begin
    take_addr = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (o_piece_take[p]) begin
        take_addr = take_addr | i_piece[p].addr;
      end
    end
  end

  bsl_queue_decode #(
    .NUM_RANKS(NUM_RANKS)
  ) u_take_decode (
    .i_clk (i_clk),
    .i_amap(i_amap),
    .i_addr(take_addr),
    .o_rank(take_rank),
    .o_bank(take_bank),
    .o_row (take_row),
    .o_col (take_col)
  );

  assign unused_take_col = ^take_col;

  // Entry payload, qualified by the admission
  always_ff @(posedge i_clk) begin
    take_rank_r <= take_rank;
    take_bank_r <= take_bank;
    take_row_r <= take_row;
  end

  always_comb begin
    sched_new_entry = new_entry;
    sched_new_entry.rank = take_rank_r;
    sched_new_entry.bank = take_bank_r;
    sched_new_entry.row = take_row_r;
  end

  bsl_sched #(
    .NUM_RANKS(NUM_RANKS)
  ) u_sched (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_ctrl_cfg),
    .i_wrdata       (timing.wrdata),
    .i_q_valid      (q_valid),
    .i_q_entry      (q_entry),
    .i_q_dep        (q_dep),
    .i_q_older      (q_older),
    .i_new_valid    (new_valid),
    .i_new_idx      (new_idx),
    .i_new_entry    (sched_new_entry),
    .o_retire_valid (retire_valid),
    .o_retire_idx   (retire_idx),
    .i_legal        (legal),
    .o_issue        (issue),
    .o_issue_decode (issue_decode),
    .i_wslot_ready  (wslot_ready),
    .i_inflight_full(inflight_full),
    .i_fwd_ready    (fwd_ready),
    .o_dp_cmd       (dp_cmd),
    .i_hold_queue   (i_hold_queue),
    .i_audio_banks  (maint_audio_banks),
    .i_limit_banks  (limit_banks),
    .i_rank_awake   (rank_awake),
    .i_maint_req    (maint_req),
    .o_maint_ack    (maint_ack),
    .o_status       (sched_status),
    .o_bank_queued  (bank_queued),
    .o_bank_ready   (bank_ready),
    .o_dfi_cmd      (o_dfi_cmd)
  );

  bsl_timing #(
    .NUM_RANKS(NUM_RANKS)
  ) u_timing (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_issue      (issue),
    .i_issue_decode(issue_decode),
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
    .o_wdata_empty     (wdata_empty),
    .o_rank_busy       (rank_busy),
    .o_dfi_wrdata_en   (o_dfi_wrdata_en),
    .o_dfi_wrdata      (o_dfi_wrdata),
    .o_dfi_wrdata_mask (o_dfi_wrdata_mask),
    .i_dfi_rddata_valid(i_dfi_rddata_valid),
    .i_dfi_rddata      (i_dfi_rddata),
    .o_rret            (o_rret),
    .o_mrr             (mrr)
  );

  // Give the refresh unit its own copy of the timing set in force. Its spans
  // and leads are long sums of these values, and the set changes only at a
  // switch, while refresh is paused, so the copy may follow a cycle later.
  timing_t refresh_timing_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_timing_r <= TIMING_DEFAULT;
    end else begin
      refresh_timing_r <= timing;
    end
  end

  bsl_refresh #(
    .NUM_RANKS(NUM_RANKS)
  ) u_refresh (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (i_refresh_cfg),
    .i_temp_table  (i_temp_table),
    .i_ref_ticks   (i_ref_ticks),
    .i_enable      (i_maint_enable),
    .i_timing      (refresh_timing_r),
    .i_point       (i_point),
    .i_pay_switch  (i_pay_switch),
    .i_pay_self_refresh(i_pay_self_refresh),
    .i_pay_window  (i_pay_window),
    .i_window_late (i_window_late),
    .o_switch_ready(o_switch_ready),
    .o_switch_sr   (o_switch_sr),
    .o_window_ready(o_window_ready),
    .i_bank_queued (bank_queued),
    .i_bank_ready  (bank_ready),
    .i_audio_pending(maint_audio_pending),
    .i_audio_wake  (maint_audio_wake),
    .i_audio_banks (maint_audio_banks),
    .i_rank_sr     (rank_sr),
    .i_srx         (srx),
    .i_sr_want     (sr_want),
    .o_round_done  (round_done),
    .o_wake        (refresh_wake),
    .o_req         (maint_req[MAINT_REFRESH]),
    .i_ack         (maint_ack[MAINT_REFRESH]),
    .o_limit_banks (limit_banks),
    .i_mrr         (mrr),
    .o_status      (o_refresh_status),
    .o_err_range   (o_err_temp_range),
    .o_err_miss    (o_err_temp_miss),
    .o_err_refresh_miss(o_err_refresh_miss)
  );

  // Wake a rank for every request that names it
  always_comb begin
    power_wake = refresh_wake | i_wake;
    if (i_freq_req.valid) begin
      power_wake = power_wake | i_freq_req.cs;
    end
    if (i_init_req.valid) begin
      power_wake = power_wake | i_init_req.cs;
    end
  end

  bsl_power #(
    .NUM_RANKS(NUM_RANKS)
  ) u_power (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (i_power_cfg),
    .i_ref_ticks  (i_ref_ticks),
    .i_enable     (i_maint_enable),
    .i_cke_req    (i_cke_req),
    .o_cke_done   (o_cke_done),
    .i_bank_queued(bank_queued),
    .i_rank_busy  (rank_busy),
    .i_audio_wake (i_audio_wake),
    .i_wake       (power_wake),
    .i_sr_enter   (i_sr_enter),
    .i_sr_exit    (i_sr_exit),
    .o_all_sr     (o_all_sr),
    .i_round_done (round_done),
    .o_sr_want    (sr_want),
    .o_rank_sr    (rank_sr),
    .o_srx        (srx),
    .o_rank_awake (rank_awake),
    .o_req        (maint_req[MAINT_POWER]),
    .i_ack        (maint_ack[MAINT_POWER]),
    .o_status     (o_power_status)
  );

  // Switch and initialization requests
  assign maint_req[MAINT_FREQ] = i_freq_req;
  assign maint_req[MAINT_INIT] = i_init_req;
  assign o_freq_ack = maint_ack[MAINT_FREQ];
  assign o_init_ack = maint_ack[MAINT_INIT];

  // Hide the real-time port's audio from maintenance while a switch holds
  // the queues. That audio reaches the queue only after the release, so a
  // refresh or a self-refresh entry that gave way to it would wait for the
  // switch, which waits for them.
  assign maint_audio_banks = i_switch_hold_queue ? '0 : i_audio_banks;
  assign maint_audio_pending = i_audio_pending && !i_switch_hold_queue;
  assign maint_audio_wake = i_audio_wake && !i_switch_hold_queue;

  // Report a switch payment refresh that waits on audio in the port
  //
  // A match must last two cycles, because the refresh unit moves a drain
  // REFPB off a bank that has just turned busy when another bank of its
  // round is free. The report then holds until that refresh is decided, so
  // that audio arriving behind the freed bank cannot take it again first.
  maint_req_t pay_req;
  logic       pay_ack;
  logic       pay_audio;
  logic       pay_audio_r;
  logic       pay_audio_nxt;
  logic       pay_blocked_r;
  logic       pay_blocked_nxt;
  logic       [MAX_RANKS-1:0] pay_ranks_r;
  logic       [MAX_RANKS-1:0] pay_ranks_nxt;
  logic       pay_rank_refab;

  assign pay_req = maint_req[MAINT_REFRESH];
  assign pay_ack = maint_ack[MAINT_REFRESH];

  // Match the refresh target against the port's audio banks
  always_comb begin
    pay_audio = 1'b0;
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (pay_req.cs[r]) begin
        if (pay_req.cmd == CMD_REFPB) begin
          pay_audio = pay_audio || maint_audio_banks[r][pay_req.bank];
        end else if (pay_req.cmd == CMD_REFAB) begin
          pay_audio = pay_audio || (maint_audio_banks[r] != '0);
        end
      end
    end
    pay_audio = pay_audio && i_pay_switch && pay_req.valid && (pay_req.prio == MPRI_DRAIN)
        && !pay_ack;
  end

  // Set the report on a two-cycle match and clear it on the decision, at
  // the drain class or as a REFAB of the reported rank at the limit class.
  //
  // A limit-class REFPB that overtakes the blocked refresh keeps the report,
  // because the blocked refresh is built again after it. Near the limit at
  // 40 MHz the next unit falls due before the held audio has drained, so a
  // report that ended there would never let the payment through. A REFAB
  // raised to the limit class pays what the blocked one would, and the
  // refresh unit keeps the rank at that class for the next eight units.
  assign pay_rank_refab = (pay_req.cmd == CMD_REFAB) && ((pay_req.cs & pay_ranks_r) != '0);

  always_comb begin
    pay_audio_nxt = pay_audio;
    pay_blocked_nxt = pay_blocked_r;
    pay_ranks_nxt = pay_ranks_r;
    if (!i_pay_switch || !pay_req.valid || (pay_req.prio < MPRI_DRAIN)
        || (pay_ack && ((pay_req.prio == MPRI_DRAIN) || pay_rank_refab))) begin
      pay_blocked_nxt = 1'b0;
    end else if (!pay_blocked_r && pay_audio && pay_audio_r) begin
      pay_blocked_nxt = 1'b1;
      pay_ranks_nxt = pay_req.cs;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pay_audio_r <= 1'b0;
      pay_blocked_r <= 1'b0;
      pay_ranks_r <= '0;
    end else begin
      pay_audio_r <= pay_audio_nxt;
      pay_blocked_r <= pay_blocked_nxt;
      pay_ranks_r <= pay_ranks_nxt;
    end
  end

  assign o_pay_blocked = pay_blocked_r;

  // Channel status
  always_comb begin
    o_status = sched_status;
    o_status.inflight_empty = inflight_empty;
    o_status.wdb_empty = wdb_empty;
    o_status.wdata_empty = wdata_empty;
  end

`ifndef SYNTHESIS
  a_take_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      new_valid |-> (take_rank_r == new_entry.rank) && (take_bank_r == new_entry.bank)
      && (take_row_r == new_entry.row))
  else $error("early decode of an admitted piece differs from the queue's");

  a_pay_blocked_in_payment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pay_blocked |-> i_pay_switch || $fell(
      i_pay_switch
  ))
  else $error("payment reported blocked outside a switch payment");

  a_pay_blocked_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pay_ack && o_pay_blocked && pay_rank_refab |=> !o_pay_blocked)
  else $error("payment still reported blocked after a REFAB of its rank was decided");

  a_pay_blocked_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pay_ack && (pay_req.prio == MPRI_DRAIN) |=> !o_pay_blocked)
  else $error("payment still reported blocked after its refresh was decided");
`endif

endmodule
