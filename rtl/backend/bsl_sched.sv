// Per-channel command scheduler

module bsl_sched
  import bsl_pkg::*;
  import bsl_sched_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,
  input  ctrl_cfg_t                                    i_cfg,
  input  logic        [T_WRDATA_W-1:0]                 i_wrdata,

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
  output issue_decode_t [1:0]                          o_issue_decode,

  // Datapath
  input  logic        [WDB_SLOTS-1:0]                  i_wslot_ready,
  input  logic                                         i_inflight_full,
  input  logic                                         i_fwd_ready,
  output dp_cmd_t                                      o_dp_cmd,

  // Maintenance
  input  logic                                         i_hold_queue,
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]   i_audio_banks,
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]   i_limit_banks,
  input  logic        [MAX_RANKS-1:0]                  i_rank_awake,
  input  maint_req_t  [NUM_MAINT-1:0]                  i_maint_req,
  output logic        [NUM_MAINT-1:0]                  o_maint_ack,
  output chan_status_t                                 o_status,
  output logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]   o_bank_queued,
  output logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]   o_bank_ready,

  // DFI commands, DECISION_TO_DFI cycles after the decision
  output dfi_cmd_t    [NUM_PHASES-1:0]                 o_dfi_cmd
);

  localparam logic [MAX_RANKS-1:0] RANK_MASK = MAX_RANKS'((1 << NUM_RANKS) - 1);
  localparam int BUSY_W = 3;
  localparam int HOLD_W = 5;

  // Queue and arbiter settings that the scheduler does not use
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.rt_reserved, i_cfg.qos_weight, i_cfg.starve_limit};

  // Candidates
  cand_t       [NUM_CAND-1:0]                            cand;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]            open;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]            open_nxt;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]            fresh;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0] row;
  logic        [MAX_RANKS-1:0]                           awake;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]            page_want;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]            bank_busy;
  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]            bank_queued_r;
  logic        [QUEUE_DEPTH-1:0]                         row_match;
  logic        [QUEUE_DEPTH-1:0]                         hit;
  logic        [QUEUE_DEPTH-1:0]                         half_done;
  logic        [QUEUE_DEPTH-1:0]                         aged;
  logic        [QUEUE_DEPTH-1:0]                         audio_class;
  logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0]        reach;
  logic        [QUEUE_DEPTH-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] bank_code;
  logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0]        same_bank;
  logic                                                  read_can_issue;
  logic                                                  write_can_issue;
  logic                                                  audio_read_can_issue;
  logic                                                  read_waiting;
  logic                                                  aged_read_can_issue;
  logic                                                  aged_write_can_issue;
  logic        [QIDX_W:0]                                write_count;
  logic        [QUEUE_DEPTH-1:0]                         land_hold;

  // Decisions
  logic        [NUM_CAND-1:0]                            first;
  logic        [NUM_CAND-1:0]                            second;
  logic        [NUM_CAND-1:0]                            decided;
  logic        [QUEUE_DEPTH-1:0]                         retire;
  logic        [PHASE_W-1:0]                             first_phase;
  logic        [PHASE_W-1:0]                             second_phase;
  cand_t                                                 first_cand;
  cand_t                                                 second_cand;
  logic        [NUM_CAND-1:0][PHASE_W-1:0]               first_phase_for;
  logic        [NUM_CAND-1:0][NUM_CAND-1:0]              second_for;
  logic        [NUM_CAND-1:0][NUM_CAND-1:0][PHASE_W-1:0] second_phase_for;
  issue_decode_t [NUM_CAND-1:0]                          cand_decode;
  issue_decode_t [NUM_CAND-1:0]                          second_decode_for;

  // Registers
  logic                                                  write_group_r;
  logic                                                  write_group_nxt;
  logic                                                  group_yield_r;
  logic                                                  group_yield_nxt;
  logic        [PHASE_W-1:0]                             spill_r;
  logic        [PHASE_W-1:0]                             spill_nxt;
  dfi_cmd_t    [DECISION_TO_DFI-1:0][NUM_PHASES-1:0]     dfi_r;
  dfi_cmd_t    [NUM_PHASES-1:0]                          dfi_nxt;
  chan_status_t                                          status_r;
  chan_status_t                                          status_nxt;
  logic        [BUSY_W-1:0]                              read_busy_r;
  logic        [BUSY_W-1:0]                              read_busy_nxt;
  logic        [HOLD_W-1:0]                              fwd_hold_r;
  logic        [HOLD_W-1:0]                              fwd_hold_nxt;
  logic                                                  fwd_block_r;
  logic                                                  fwd_block_nxt;
  logic        [NUM_MAINT-1:0]                           mrr_limit;
  logic                                                  mrr_wait_r;
  logic                                                  mrr_wait_nxt;

  bsl_sched_cand #(
    .NUM_RANKS(NUM_RANKS)
  ) u_cand (
    .i_q_valid             (i_q_valid),
    .i_q_entry             (i_q_entry),
    .i_q_dep               (i_q_dep),
    .i_q_older             (i_q_older),
    .i_new_valid           (i_new_valid),
    .i_new_rank            (i_new_entry.rank),
    .i_new_bank            (i_new_entry.bank),
    .i_new_audio           (i_new_entry.audio),
    .i_open                (open),
    .i_fresh               (fresh),
    .i_hit                 (hit),
    .i_half_done           (half_done),
    .i_aged                (aged),
    .i_audio_class         (audio_class),
    .i_reach               (reach),
    .i_bank_code           (bank_code),
    .i_same_bank           (same_bank),
    .i_awake               (awake),
    .i_write_group         (write_group_r),
    .i_group_yield         (group_yield_r),
    .i_page_want           (page_want),
    .i_legal               (i_legal),
    .i_wslot_ready         (i_wslot_ready),
    .i_inflight_full       (i_inflight_full),
    .i_fwd_ready           (i_fwd_ready),
    .i_read_hold           (fwd_hold_r != '0),
    .i_land_hold           (land_hold),
    .i_fwd_block           (fwd_block_r),
    .i_hold_queue          (i_hold_queue),
    .i_mrr_wait            (mrr_wait_r),
    .i_audio_banks         (i_audio_banks),
    .i_limit_banks         (i_limit_banks),
    .i_maint_req           (i_maint_req),
    .o_cand                (cand),
    .o_bank_busy           (bank_busy),
    .o_bank_ready          (o_bank_ready),
    .o_mrr_limit           (mrr_limit),
    .o_read_can_issue      (read_can_issue),
    .o_write_can_issue     (write_can_issue),
    .o_audio_read_can_issue(audio_read_can_issue),
    .o_read_waiting        (read_waiting),
    .o_aged_read_can_issue (aged_read_can_issue),
    .o_aged_write_can_issue(aged_write_can_issue),
    .o_write_count         (write_count)
  );

  bsl_sched_pick u_pick (
    .i_cand        (cand),
    .i_q_older     (i_q_older),
    .i_spill       (spill_r),
    .o_first       (first),
    .o_first_phase (first_phase),
    .o_second      (second),
    .o_second_phase(second_phase),
    .o_first_phase_for(first_phase_for),
    .o_second_for  (second_for),
    .o_second_phase_for(second_phase_for),
    .o_spill       (spill_nxt)
  );

  assign decided = first | second;

  bsl_sched_entry #(
    .NUM_RANKS(NUM_RANKS)
  ) u_entry (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_age_limit  (i_cfg.age_limit),
    .i_q_valid    (i_q_valid),
    .i_q_entry    (i_q_entry),
    .i_q_dep      (i_q_dep),
    .i_new_valid  (i_new_valid),
    .i_new_idx    (i_new_idx),
    .i_new_entry  (i_new_entry),
    .i_open       (open),
    .i_row        (row),
    .i_cand       (cand),
    .i_decided    (decided),
    .o_row_match  (row_match),
    .o_hit        (hit),
    .o_half_done  (half_done),
    .o_aged       (aged),
    .o_audio_class(audio_class),
    .o_reach      (reach),
    .o_bank_code  (bank_code),
    .o_same_bank  (same_bank)
  );

  bsl_sched_land u_land (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_wrdata      (i_wrdata),
    .i_q_valid     (i_q_valid),
    .i_q_entry     (i_q_entry),
    .i_q_dep       (i_q_dep),
    .i_new_valid   (i_new_valid),
    .i_new_idx     (i_new_idx),
    .i_new_entry   (i_new_entry),
    .i_retire      (retire),
    .i_dp_cmd      (o_dp_cmd),
    .o_hold        (land_hold)
  );

  bsl_sched_bank #(
    .NUM_RANKS(NUM_RANKS)
  ) u_bank (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_page_idle (i_cfg.page_idle),
    .i_rank_awake(i_rank_awake),
    .i_cand      (cand),
    .i_decided   (decided),
    .i_row_match (row_match),
    .i_bank_busy (bank_busy),
    .o_open      (open),
    .o_open_nxt  (open_nxt),
    .o_fresh     (fresh),
    .o_row       (row),
    .o_awake     (awake),
    .o_page_want (page_want)
  );

  // Select the decided candidates
  always_comb begin
    first_cand = '0;
    second_cand = '0;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (first[k]) begin
        first_cand = first_cand | cand[k];
      end
      if (second[k]) begin
        second_cand = second_cand | cand[k];
      end
    end
  end

  // Decode every candidate for the timing unit, as first and as second for
  // every possible first, so that the decoded slots are a select by the
  // first pick alone
  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      issue_t one;
      one.valid = !cand[k].no_ca;
      one.phase = first_phase_for[k];
      one.cmd = cand[k].cmd;
      cand_decode[k] = decode_issue(one);
    end
    for (int f = 0; f < NUM_CAND; f++) begin
      second_decode_for[f] = '0;
      for (int k = 0; k < NUM_CAND; k++) begin
        issue_t two;
        two.valid = !cand[k].no_ca;
        two.phase = second_phase_for[f][k];
        two.cmd = cand[k].cmd;
        if (second_for[f][k]) begin
          second_decode_for[f] = second_decode_for[f] | decode_issue(two);
        end
      end
    end
  end

  // Hand commands to the timing unit and the DFI pipeline
  always_comb begin
    o_issue = '0;
    o_issue_decode = '0;
    o_issue[0].valid = (|first) && !first_cand.no_ca;
    o_issue[0].phase = first_phase;
    o_issue[0].cmd = first_cand.cmd;
    o_issue[1].valid = (|second) && !second_cand.no_ca;
    o_issue[1].phase = second_phase;
    o_issue[1].cmd = second_cand.cmd;
    for (int f = 0; f < NUM_CAND; f++) begin
      if (first[f]) begin
        o_issue_decode[0] = o_issue_decode[0] | cand_decode[f];
        o_issue_decode[1] = o_issue_decode[1] | second_decode_for[f];
      end
    end
  end

  // Mark the entry whose last column operation is decided
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      retire[e] = decided[e] && (cand[e].kind == KIND_COL) && cand[e].last;
    end
  end

  // Hand the column operation to the datapath
  always_comb begin
    o_dp_cmd = '0;
    o_retire_valid = 1'b0;
    o_retire_idx = '0;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (decided[k] && (cand[k].kind == KIND_COL)) begin
        o_dp_cmd.op = cand[k].dp_op;
        o_dp_cmd.phase = first[k] ? first_phase : second_phase;
        o_dp_cmd.bl32 = cand[k].cmd.bl32;
        o_dp_cmd.half = cand[k].half;
        o_dp_cmd.last = cand[k].last;
        o_dp_cmd.rank = cand[k].cmd.cs[1] && (NUM_RANKS > 1);
        if (k < QUEUE_DEPTH) begin
          o_dp_cmd.wslot = i_q_entry[k].wslot;
          o_dp_cmd.port = i_q_entry[k].port;
          o_dp_cmd.rslot = i_q_entry[k].rslot;
          o_retire_valid = cand[k].last;
          o_retire_idx = QIDX_W'(k);
        end
      end
    end
  end

  // Acknowledge maintenance requests
  always_comb begin
    for (int m = 0; m < NUM_MAINT; m++) begin
      o_maint_ack[m] = decided[MAINT_BASE+m] && !cand[MAINT_BASE+m].closing;
    end
  end

  // Switch between read and write groups. An aged or urgent entry of the
  // other direction ends the group when none of this direction waits, and
  // the group's other best-effort entries stand aside while it waits. A
  // stream of in-group commands, or an audio read that ends each write
  // group, would otherwise keep its turnaround from expiring.
  always_comb begin
    logic aged_write_only;
    logic aged_read_only;
    aged_write_only = aged_write_can_issue && !aged_read_can_issue;
    aged_read_only = aged_read_can_issue && !aged_write_can_issue;
    if (!write_group_r) begin
      write_group_nxt = write_can_issue
          && ((write_count >= i_cfg.wr_high_wm) || !read_can_issue || aged_write_only);
    end else begin
      write_group_nxt = !(audio_read_can_issue || (read_can_issue
          && ((write_count <= i_cfg.wr_low_wm) || !write_can_issue || aged_read_only)));
    end
    group_yield_nxt = write_group_nxt ? aged_read_only : aged_write_only;
  end

  // Reserve return cycles for a forward
  //
  // Hold RD and MRR for N cycles past the last read data and any earlier hold.
  // Read beats win the return path, and a FWD would otherwise never get out.
  always_comb begin
    logic [BUSY_W-1:0] busy_left;
    logic [HOLD_W-1:0] hold_left;
    logic [HOLD_W-1:0] hold_base;
    busy_left = (read_busy_r != '0) ? read_busy_r - 1'b1 : '0;
    hold_left = (fwd_hold_r != '0) ? fwd_hold_r - 1'b1 : '0;
    hold_base = (HOLD_W'(busy_left) > hold_left) ? HOLD_W'(busy_left) : hold_left;
    read_busy_nxt = busy_left;
    fwd_hold_nxt = hold_left;
    if (o_dp_cmd.op inside {DP_RD, DP_MRR}) begin
      read_busy_nxt = burst_cycles(o_dp_cmd.phase, o_dp_cmd.bl32);
    end
    if (o_dp_cmd.op == DP_FWD) begin
      fwd_hold_nxt = hold_base + (o_dp_cmd.bl32 ? HOLD_W'(4) : HOLD_W'(2));
    end
  end

  // Block best-effort FWDs from a FWD decided while a read waits until a RD
  // is decided or no read waits. A stream of FWDs would otherwise renew the
  // hold before it runs out.
  assign fwd_block_nxt = read_waiting && (o_dp_cmd.op != DP_RD)
      && (fwd_block_r || (o_dp_cmd.op == DP_FWD));

  // Hold column commands from the cycle after a limit-class MRR was ready
  // and not decided. The hold is registered to keep it off the pick path.
  assign mrr_wait_nxt = |(mrr_limit & ~decided[MAINT_BASE+:NUM_MAINT]);

  // Place decided commands on their phases
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      dfi_nxt[p] = '0;
      dfi_nxt[p].cmd = CMD_NOP;
      if (o_issue[0].valid && (o_issue[0].phase == PHASE_W'(p))) begin
        dfi_nxt[p] = o_issue[0].cmd;
      end
      if (o_issue[1].valid && (o_issue[1].phase == PHASE_W'(p))) begin
        dfi_nxt[p] = o_issue[1].cmd;
      end
    end
  end

  // Report channel status
  always_comb begin
    status_nxt = '0;
    status_nxt.queue_empty = !(|i_q_valid) && !i_new_valid;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (i_q_valid[e] && i_q_entry[e].audio) begin
        status_nxt.audio_queued = 1'b1;
      end
    end
    if (i_new_valid && i_new_entry.audio) begin
      status_nxt.audio_queued = 1'b1;
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      status_nxt.banks_closed[r] = !(|open_nxt[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_group_r <= 1'b0;
      group_yield_r <= 1'b0;
      spill_r <= '0;
      status_r <= '0;
      status_r.queue_empty <= 1'b1;
      bank_queued_r <= '0;
      status_r.banks_closed <= '1;
      read_busy_r <= '0;
      fwd_hold_r <= '0;
      fwd_block_r <= 1'b0;
      mrr_wait_r <= 1'b0;
      for (int s = 0; s < DECISION_TO_DFI; s++) begin
        for (int p = 0; p < NUM_PHASES; p++) begin
          dfi_r[s][p] <= '0;
          dfi_r[s][p].cmd <= CMD_NOP;
        end
      end
    end else begin
      write_group_r <= write_group_nxt;
      group_yield_r <= group_yield_nxt;
      spill_r <= spill_nxt;
      status_r <= status_nxt;
      bank_queued_r <= bank_busy;
      read_busy_r <= read_busy_nxt;
      fwd_hold_r <= fwd_hold_nxt;
      fwd_block_r <= fwd_block_nxt;
      mrr_wait_r <= mrr_wait_nxt;
      dfi_r[0] <= dfi_nxt;
      for (int s = 1; s < DECISION_TO_DFI; s++) begin
        dfi_r[s] <= dfi_r[s-1];
      end
    end
  end

  assign o_dfi_cmd = dfi_r[DECISION_TO_DFI-1];
  assign o_status = status_r;
  assign o_bank_queued = bank_queued_r;

`ifndef SYNTHESIS
  // Assertions
  logic [PHASE_W:0] first_end;
  logic [PHASE_W:0] second_end;
  logic [PHASE_W:0] second_start;
  logic [PHASE_W:0] first_start;

  always_comb begin
    first_start = {1'b0, first_phase};
    second_start = {1'b0, second_phase};
    first_end = first_start + (first_cand.long_ca ? 3'd4 : 3'd2);
    second_end = second_start + (second_cand.long_ca ? 3'd4 : 3'd2);
  end

  function automatic logic awake_for(cmd_e cmd, logic [MAX_RANKS-1:0] cs,
                                     logic [MAX_RANKS-1:0] awake_ranks);
    return (cmd inside {CMD_SRX, CMD_PDX}) || ((cs & ~awake_ranks) == '0);
  endfunction

  function automatic logic bank_ok(cmd_e cmd, logic [MAX_RANKS-1:0] cs, logic [BANK_W-1:0] bank,
                                   logic [MAX_RANKS-1:0][NUM_BANKS-1:0] open_banks);
    logic ok;
    ok = 1'b1;
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (cs[r]) begin
        if (cmd inside {CMD_ACT, CMD_REFPB}) begin
          ok = ok && !open_banks[r][bank];
        end
        if (cmd inside {CMD_RD, CMD_WR, CMD_MWR}) begin
          ok = ok && open_banks[r][bank];
        end
        if (cmd inside {CMD_REFAB, CMD_SRE, CMD_PDE, CMD_MRW, CMD_MRR}) begin
          ok = ok && (open_banks[r] == '0);
        end
      end
    end
    return ok;
  endfunction

  a_one_hot_first: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(first));
  a_one_hot_second: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(second) && !(|(first & second)));
  a_second_needs_first: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|second) |-> (|first));
  a_awake: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_issue[0].valid || awake_for(o_issue[0].cmd.cmd, o_issue[0].cmd.cs, awake))
      && (!o_issue[1].valid || awake_for(o_issue[1].cmd.cmd, o_issue[1].cmd.cs, awake)));
  a_bank_state: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_issue[0].valid || bank_ok(o_issue[0].cmd.cmd, o_issue[0].cmd.cs, o_issue[0].cmd.bank, open))
      && (!o_issue[1].valid || bank_ok(o_issue[1].cmd.cmd, o_issue[1].cmd.cs, o_issue[1].cmd.bank, open)));
  a_ca_after_spill: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_issue[0].valid || (o_issue[0].phase >= spill_r))
      && (!o_issue[1].valid || (o_issue[1].phase >= spill_r)));
  a_ca_no_overlap: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_issue[0].valid && o_issue[1].valid)
      |-> ((first_end <= second_start) || (second_end <= first_start)));
  a_one_column: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((|first) && (|second) && (first_cand.kind == KIND_COL) && (second_cand.kind == KIND_COL)));
  a_retire_ok: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> (i_q_valid[o_retire_idx] && (i_q_dep[o_retire_idx] == '0)));
  a_fwd_return: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dp_cmd.op inside {DP_RD, DP_MRR}) |-> (fwd_hold_r == '0));
  a_fwd_hold_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_hold_r <= HOLD_W'(27));
  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_fwd_block
    a_fwd_block: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (decided[e] && (cand[e].dp_op == DP_FWD) && fwd_block_r) |-> (cand[e].cls == CLS_AUDIO));
  end
  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_mrr_wait
    a_mrr_wait: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (decided[e] && (cand[e].kind == KIND_COL)) |-> !mrr_wait_r);
  end
  a_no_ghost_rank: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((o_issue[0].cmd.cs & ~RANK_MASK) == '0 || !o_issue[0].valid)
      && ((o_issue[1].cmd.cs & ~RANK_MASK) == '0 || !o_issue[1].valid));

  // Audio rule: no best-effort entry passes a queued audio entry, and only the
  // entries the oldest audio entry of a bank waits for use that bank
  logic [QUEUE_DEPTH-1:0] audio_owner;

  always_comb begin
    for (int a = 0; a < QUEUE_DEPTH; a++) begin
      audio_owner[a] = i_q_valid[a] && i_q_entry[a].audio;
      for (int o = 0; o < QUEUE_DEPTH; o++) begin
        if (i_q_valid[o] && i_q_entry[o].audio && i_q_older[a][o]
            && (i_q_entry[o].rank == i_q_entry[a].rank) && (i_q_entry[o].bank == i_q_entry[a].bank)) begin
          audio_owner[a] = 1'b0;
        end
      end
    end
  end

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_audio_rule
    logic younger_than_audio;
    logic foreign_bank;
    always_comb begin
      younger_than_audio = 1'b0;
      foreign_bank = 1'b0;
      for (int a = 0; a < QUEUE_DEPTH; a++) begin
        if (i_q_valid[a] && i_q_entry[a].audio && (a != e)) begin
          if (i_q_older[e][a]) begin
            younger_than_audio = 1'b1;
          end
          if ((i_q_entry[a].rank == i_q_entry[e].rank) && (i_q_entry[a].bank == i_q_entry[e].bank)
              && !reach[a][e] && audio_owner[a]) begin
            foreign_bank = 1'b1;
          end
        end
      end
    end
    a_audio_younger: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (decided[e] && (cand[e].kind == KIND_COL) && !i_q_entry[e].audio) |-> !younger_than_audio);
    a_audio_bank: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (decided[e] && !cand[e].no_ca) |-> !foreign_bank);
  end
`endif

endmodule
