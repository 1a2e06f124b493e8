// Scheduler and timing unit testbench

module tb_sched
  import bsl_pkg::*;
  import tb_sched_pkg::*;
#(
  parameter int NUM_RANKS = 2
) ();

  localparam int NUM_BLOCKS = 64;
  localparam int PIPE = DECISION_TO_DFI;
  localparam int FWD_READY_BEATS = 4;

  // Cycles past age_limit after which an entry is surely aged. The check
  // across cycles leaves out entries closer to the limit than this.
  localparam int AGE_MARGIN = 2;

  // A piece as the queue model admits it
  typedef struct {
    bit       write;
    bit       len64;
    bit       audio;
    int       block;
    bit       half;
    bit [1:0] half_full;
    int       gap;
    bit       action;
    int       hold;
    bit       maint;
    int       source;
    cmd_e     maint_cmd;
    int       maint_rank;
    int       maint_bank;
    maint_prio_e maint_prio;
    bit       pair;
    bit       ppd;
    bit       urgent;
    bit       watch;
  } piece_s;

  // Two commands that must share one cycle
  typedef struct {
    longint at;
    cmd_e   cmd[2];
    int     rank[2];
    int     bank[2];
  } pair_s;

  // Two precharges of one rank in priority order
  typedef struct {
    int     rank;
    int     first_bank;
    int     second_bank;
    longint first_tck;
    bit     done;
  } ppd_s;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = ~i_clk;

  // DUT ports
  ctrl_cfg_t                                    cfg;
  logic        [QUEUE_DEPTH-1:0]                q_valid;
  q_entry_t    [QUEUE_DEPTH-1:0]                q_entry;
  logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_dep;
  logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older;
  logic                                         new_valid;
  logic        [QIDX_W-1:0]                     new_idx;
  q_entry_t                                     new_entry;
  logic                                         retire_valid;
  logic        [QIDX_W-1:0]                     retire_idx;
  rank_legal_t [MAX_RANKS-1:0]                  legal;
  issue_t      [1:0]                            issue;
  issue_decode_t [1:0]                          issue_decode;
  logic        [WDB_SLOTS-1:0]                  wslot_ready;
  logic                                         inflight_full;
  logic                                         fwd_ready;
  dp_cmd_t                                      dp_cmd;
  logic                                         hold_queue;
  logic        [MAX_RANKS-1:0]                  rank_awake;
  maint_req_t  [NUM_MAINT-1:0]                  maint_req;
  logic        [NUM_MAINT-1:0]                  maint_ack;
  chan_status_t                                 status;
  dfi_cmd_t    [NUM_PHASES-1:0]                 dfi_cmd;
  timing_t                                      timing;
  timing_t                                      timing_out;
  logic                                         timing_load;

  bsl_sched #(
    .NUM_RANKS(NUM_RANKS)
  ) u_sched (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (cfg),
    .i_wrdata       (timing_out.wrdata),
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
    .o_issue_decode (issue_decode),
    .i_wslot_ready  (wslot_ready),
    .i_inflight_full(inflight_full),
    .i_fwd_ready    (fwd_ready),
    .o_dp_cmd       (dp_cmd),
    .i_hold_queue   (hold_queue),
    .i_audio_banks  ('0),
    .i_limit_banks  ('0),
    .i_rank_awake   (rank_awake),
    .i_maint_req    (maint_req),
    .o_maint_ack    (maint_ack),
    .o_status       (status),
    .o_dfi_cmd      (dfi_cmd)
  );

`ifdef SCHED_TIMING_STUB
  tb_sched_timing_stub #(
    .NUM_RANKS(NUM_RANKS)
  ) u_timing (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_timing(timing),
    .i_issue (issue),
    .o_legal (legal)
  );
  assign timing_out = timing;
`else
  bsl_timing #(
    .NUM_RANKS(NUM_RANKS)
  ) u_timing (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_issue     (issue),
    .i_issue_decode(issue_decode),
    .o_legal     (legal),
    .i_load_valid(timing_load),
    .i_load      (timing),
    .i_freeze    (1'b0),
    .i_swap      (timing_load),
    .i_shift     (3'sd0),
    .o_timing    (timing_out)
  );
`endif

  // Settings and knobs
  string  test_name;
  string  scenario;
  string  timing_name;
  int     cycles;
  int     watchdog;
  int     urgent_bound;
  int     read_bound;
  int     maint_bound;
  bit     fwd_throttle;
  int     urgent_pct;
  int     admit_pct;
  int     write_pct;
  int     audio_pct;
  int     len64_pct;
  int     masked_pct;
  int     inflight_pct;
  int     fwd_pct;
  int     num_banks_used;
  int     num_rows_used;
  int     num_blocks_used;
  bit     maint_on;
  bit     traffic_on;
  string  require;
  int     reset_at;
  bit     force_admit;

  // Queue model
  bit        qm_valid[QUEUE_DEPTH];
  q_entry_t  qm_entry[QUEUE_DEPTH];
  bit [QUEUE_DEPTH-1:0] qm_dep[QUEUE_DEPTH];
  bit [QUEUE_DEPTH-1:0] qm_older[QUEUE_DEPTH];
  int        qm_block[QUEUE_DEPTH];
  bit [1:0]  qm_halves[QUEUE_DEPTH];
  longint    qm_since[QUEUE_DEPTH];
  bit        qm_half_sent[QUEUE_DEPTH];

  // Address blocks
  int        blk_rank[NUM_BLOCKS];
  int        blk_bank[NUM_BLOCKS];
  int        blk_row[NUM_BLOCKS];
  int        blk_col[NUM_BLOCKS];

  // Last decision cycle of a RD held behind the data of a write to a block half
  longint    land_until[NUM_BLOCKS][2];

  // Write data slots
  bit        slot_used[WDB_SLOTS];
  longint    slot_ready_at[WDB_SLOTS];

  // Bank and rank model
  bit        bm_open[MAX_RANKS][NUM_BANKS];
  int        bm_row[MAX_RANKS][NUM_BANKS];
  bit        awake_model[MAX_RANKS];

  // Maintenance model
  maint_req_t mm_req[NUM_MAINT];
  longint     mm_since[NUM_MAINT];
  int         power_rank;
  int         power_state;
  longint     power_wake_at;
  int         freq_state;
  int         init_state;
  bit         awake_sre[MAX_RANKS];
  logic [MAX_RANKS-1:0] mm_zq_cs;
  bit         hold_next;

  // Scripted pieces
  piece_s    script[$];
  int        script_wait;
  bit        script_mode;

  // Checkers
  history    dec_hist;
  history    dfi_hist;
  longint    cycle;
  int        errors;
  int        issued;
  int        retired;
  int        admitted;
  int        pre_with_hit;
  int        same_cycle_admissions;
  bit        writes_seen;
  int        missed_checked;
  int        rank_pairs;
  bit        page_watch;
  int        page_rank;
  int        page_bank;
  longint    page_col_at;
  int        page_closes;
  int        refresh_closes;
  int        page_rounds;
  pair_s     pair_expect[$];
  pair_s     pair_script[$];
  ppd_s      ppd_expect[$];
  ppd_s      ppd_script[$];
  logic [PHASE_W-1:0] spill_model;
  logic [PHASE_W-1:0] spill_prev;
  bit        idle_prev;
  issue_t    issue_pipe[PIPE][2];
  bit        prev_valid[QUEUE_DEPTH];
  bit        prev_hold;
  bit        prev_queue_empty;
  bit        prev_audio_queued;
  bit        prev_maint_rank[MAX_RANKS];
  maint_req_t prev_maint_req[NUM_MAINT];
  bit        prev_write_group;
  bit        prev_group_yield;
  int        prev_checked[cmd_e];
  bit        prev_awake[MAX_RANKS];
  bit        prev_audio_bank[MAX_RANKS][NUM_BANKS];
  bit        prev_inflight_full;
  bit        prev_wslot_ready[WDB_SLOTS];
  bit [QUEUE_DEPTH-1:0] prev_dep[QUEUE_DEPTH];

  // Return path model
  int        rm_busy;
  int        rm_hold;
  int        rm_hold_prev;
  bit        rm_read[longint];
  longint    rm_beat_ready[$];
  longint    rm_beat_start[$];
  bit        rm_beat_last[$];
  int        fwd_bound;
  int        fwd_done;
  longint    fwd_longest;
  longint    urgent_longest;
  longint    read_longest;
  longint    maint_longest;
  bit        chosen_watch;
  bit        new_watch;
  bit        qm_watch[QUEUE_DEPTH];
  int        urgent_done;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Address blocks with a few banks and rows so hits and conflicts meet
  function automatic void make_blocks();
    for (int i = 0; i < NUM_BLOCKS; i++) begin
      blk_rank[i] = $urandom_range(0, NUM_RANKS - 1);
      blk_bank[i] = $urandom_range(0, num_banks_used - 1);
      blk_row[i] = $urandom_range(0, num_rows_used - 1) * 977;
      blk_col[i] = $urandom_range(0, 31) << 5;
    end
  endfunction

  function automatic void set_block(int i, int rank, int bank, int row, int col);
    blk_rank[i] = rank;
    blk_bank[i] = bank;
    blk_row[i] = row;
    blk_col[i] = col;
  endfunction

  function automatic bit overlap(int a_block, bit [1:0] a_halves, int b_block, bit [1:0] b_halves);
    return (a_block == b_block) && ((a_halves & b_halves) != 0);
  endfunction

  // Entries that entry a waits for, directly or through a chain
  function automatic bit [QUEUE_DEPTH-1:0] closure(int a);
    bit [QUEUE_DEPTH-1:0] reach;
    bit [QUEUE_DEPTH-1:0] grown;
    reach = qm_dep[a];
    for (int step = 0; step < QUEUE_DEPTH; step++) begin
      grown = reach;
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (reach[j]) grown |= qm_dep[j];
      end
      reach = grown;
    end
    return reach;
  endfunction

  // A RD decided in the cycle is still held behind the data of a write
  function automatic bit landing(int e, longint at);
    for (int h = 0; h < 2; h++) begin
      if (qm_halves[e][h] && at <= land_until[qm_block[e]][h]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit entry_on(int e, int rank, int bank);
    return qm_valid[e] && (int'(qm_entry[e].rank) == rank || NUM_RANKS == 1)
        && int'(qm_entry[e].bank) == bank;
  endfunction

  // The oldest queued audio entry on a bank owns it, or -1
  function automatic int bank_owner(int rank, int bank);
    int owner;
    owner = -1;
    for (int a = 0; a < QUEUE_DEPTH; a++) begin
      if (qm_valid[a] && qm_entry[a].audio && entry_on(a, rank, bank)) begin
        if (owner < 0 || qm_older[owner][a]) owner = a;
      end
    end
    return owner;
  endfunction

  function automatic int rank_index(logic [MAX_RANKS-1:0] cs);
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (cs[r]) return r;
    end
    return 0;
  endfunction

  // Build the entry for a piece, with forwarding decided as the queue does
  function automatic q_entry_t make_entry(piece_s p);
    q_entry_t e;
    bit [1:0] halves;
    int       newest[2];
    e = '0;
    e.write = p.write;
    e.len64 = p.len64;
    e.audio = p.audio;
    e.port = p.audio ? '0 : PORT_W'($urandom_range(1, 3));
    e.addr = PIECE_ADDR_W'({p.block, p.len64 ? 1'b0 : p.half});
    e.rank = (NUM_RANKS > 1) ? RANK_W'(blk_rank[p.block]) : '0;
    e.bank = BANK_W'(blk_bank[p.block]);
    e.row = ROW_W'(blk_row[p.block]);
    e.col = COL_W'(blk_col[p.block] + ((!p.len64 && p.half) ? 16 : 0));
    e.rslot = RSLOT_W'($urandom);
    e.half_full = p.write ? p.half_full : 2'b00;
    e.urgent = !p.audio && p.urgent;
    halves = p.len64 ? 2'b11 : (p.half ? 2'b10 : 2'b01);
    if (!p.write) begin
      bit fwd;
      int source;
      fwd = 1'b1;
      source = -1;
      for (int h = 0; h < 2; h++) begin
        newest[h] = -1;
        if (halves[h]) begin
          for (int j = 0; j < QUEUE_DEPTH; j++) begin
            if (qm_valid[j] && overlap(qm_block[j], qm_halves[j], p.block, 2'b01 << h)) begin
              if (newest[h] < 0 || qm_older[newest[h]][j] == 1'b0 && qm_older[j][newest[h]]) begin
                newest[h] = j;
              end
            end
          end
          if (newest[h] < 0) begin
            fwd = 1'b0;
          end else if (source < 0) begin
            source = newest[h];
          end else if (source != newest[h]) begin
            fwd = 1'b0;
          end
        end
      end
      if (fwd && source >= 0 && qm_entry[source].write && !qm_entry[source].fwd
          && ((qm_halves[source] & halves) == halves)
          && ((qm_entry[source].half_full & halves) == halves)) begin
        e.fwd = 1'b1;
        e.wslot = qm_entry[source].wslot;
      end
    end
    return e;
  endfunction

  function automatic piece_s random_piece();
    piece_s p;
    p.write = ($urandom_range(0, 99) < write_pct);
    p.audio = ($urandom_range(0, 99) < audio_pct);
    p.len64 = ($urandom_range(0, 99) < len64_pct);
    p.block = $urandom_range(0, num_blocks_used - 1);
    p.half = $urandom_range(0, 1);
    if (p.len64) begin
      p.half_full = ($urandom_range(0, 99) < masked_pct) ? 2'($urandom_range(0, 2)) : 2'b11;
    end else begin
      p.half_full = ($urandom_range(0, 99) < masked_pct) ? 2'b00 : (p.half ? 2'b10 : 2'b01);
    end
    p.gap = 0;
    p.action = 1'b0;
    p.maint = 1'b0;
    p.pair = 1'b0;
    p.ppd = 1'b0;
    p.urgent = ($urandom_range(0, 99) < urgent_pct);
    p.watch = 1'b0;
    return p;
  endfunction

  function automatic bit queue_empty();
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (qm_valid[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int free_entry();
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (!qm_valid[i]) return i;
    end
    return -1;
  endfunction

  function automatic int free_slot();
    int start;
    start = $urandom_range(0, WDB_SLOTS - 1);
    for (int i = 0; i < WDB_SLOTS; i++) begin
      int s;
      s = (start + i) % WDB_SLOTS;
      if (!slot_used[s]) return s;
    end
    return -1;
  endfunction

  function automatic void refresh_slots();
    for (int s = 0; s < WDB_SLOTS; s++) begin
      slot_used[s] = 1'b0;
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (qm_valid[e] && (qm_entry[e].write || qm_entry[e].fwd)) slot_used[qm_entry[e].wslot] = 1'b1;
    end
    if (new_valid && (new_entry.write || new_entry.fwd)) slot_used[new_entry.wslot] = 1'b1;
  endfunction

  // Expected next column operation of an entry
  function automatic void expect_col(int e, output dp_op_e op, output cmd_e cmd, output bit bl32,
                                     output bit half, output bit last, output int col);
    q_entry_t x;
    bit       h;
    x = qm_entry[e];
    bl32 = 1'b0;
    half = 1'b0;
    last = 1'b1;
    col = int'(x.col);
    if (x.fwd) begin
      op = DP_FWD;
      cmd = CMD_NOP;
      bl32 = x.len64;
      half = x.len64 ? 1'b0 : x.addr[0];
    end else if (!x.write) begin
      op = DP_RD;
      cmd = CMD_RD;
      bl32 = x.len64;
      half = x.len64 ? 1'b0 : x.addr[0];
    end else if (x.len64 && x.half_full == 2'b11) begin
      op = DP_WR;
      cmd = CMD_WR;
      bl32 = 1'b1;
    end else begin
      h = x.len64 ? qm_half_sent[e] : x.addr[0];
      op = x.half_full[h] ? DP_WR : DP_MWR;
      cmd = x.half_full[h] ? CMD_WR : CMD_MWR;
      half = h;
      last = !x.len64 || h;
      if (x.len64) col = col + (h ? 16 : 0);
    end
  endfunction

  // Earliest start of a command from the decision-time history, CA aside
  function automatic longint earliest_no_ca(dfi_cmd_t c);
    longint e;
    e = NEVER;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (c.cs[r]) begin
        longint er;
        er = dec_hist.scan(c.cmd, r, int'(c.bank), 0, 1'b0);
        if (er > e) e = er;
      end
    end
    return e;
  endfunction

  function automatic bit ca_overlaps(int start_a, int len_a, int start_b, int len_b);
    return (start_a < start_b + len_b) && (start_b < start_a + len_a);
  endfunction

  // Checks made in the decision cycle
  task automatic check_decision();
    int     col_entry;
    bit     any_issue;
    int     col_ops;
    col_entry = -1;
    col_ops = 0;
    any_issue = issue[0].valid || issue[1].valid || (dp_cmd.op != DP_NONE);

    // Both commands placed legally on the CA bus
    for (int s = 0; s < 2; s++) begin
      if (issue[s].valid) begin
        if (issue[s].phase < spill_model) fail("command starts inside the previous CA occupancy");
        if ((issue[s].cmd.cs & ~((1 << NUM_RANKS) - 1)) != 0 || issue[s].cmd.cs == 0) begin
          fail("command without a valid chip select");
        end
        if (issue[s].cmd.cmd inside {CMD_RD, CMD_WR, CMD_MWR, CMD_MRR}) col_ops++;
      end
    end
    if (issue[0].valid && issue[1].valid
        && ca_overlaps(issue[0].phase, ca_length(issue[0].cmd.cmd), issue[1].phase,
                       ca_length(issue[1].cmd.cmd))) begin
      fail("two commands overlap on the CA bus");
    end
    if (col_ops > 1) fail("two column commands in one cycle");

    // First legal phase within the cycle
    for (int s = 0; s < 2; s++) begin
      if (issue[s].valid) begin
        longint e;
        int     len;
        e = earliest_no_ca(issue[s].cmd);
        len = ca_length(issue[s].cmd.cmd);
        if (4 * cycle + longint'(issue[s].phase) < e) begin
          fail($sformatf("%s issued at phase %0d before it is legal (tCK %0d < %0d)",
                         issue[s].cmd.cmd.name(), issue[s].phase, 4 * cycle + longint'(issue[s].phase), e));
        end
        for (int q = 0; q < int'(issue[s].phase); q++) begin
          bit free;
          free = (q >= int'(spill_model));
          if (issue[1-s].valid && ca_overlaps(q, len, issue[1-s].phase, ca_length(issue[1-s].cmd.cmd))) begin
            free = 1'b0;
          end
          if (free && (4 * cycle + q >= e)) begin
            fail($sformatf("%s placed at phase %0d though legal with a free CA bus at phase %0d",
                           issue[s].cmd.cmd.name(), issue[s].phase, q));
          end
        end
      end
    end

    // Identify the entry of the column operation
    if (dp_cmd.op != DP_NONE && dp_cmd.op != DP_MRR) begin
      if (retire_valid) begin
        col_entry = int'(retire_idx);
      end else begin
        for (int e = 0; e < QUEUE_DEPTH; e++) begin
          if (qm_valid[e] && qm_entry[e].write && qm_entry[e].wslot == dp_cmd.wslot) col_entry = e;
        end
      end
      if (col_entry < 0 || !qm_valid[col_entry]) begin
        fail("column operation for no valid entry");
        col_entry = -1;
      end
    end else if (retire_valid) begin
      fail("retire without a column operation");
    end

    // Column operation matches its entry and the bank state
    if (col_entry >= 0) begin
      dp_op_e   op;
      cmd_e     cmd;
      bit       bl32;
      bit       half;
      bit       last;
      int       col;
      int       slot;
      int       r;
      int       b;
      q_entry_t x;
      bit [QUEUE_DEPTH-1:0] reach;
      x = qm_entry[col_entry];
      expect_col(col_entry, op, cmd, bl32, half, last, col);
      r = (NUM_RANKS > 1) ? int'(x.rank) : 0;
      b = int'(x.bank);
      if (qm_dep[col_entry] != 0) fail($sformatf("entry %0d issued with a dependency set", col_entry));
      if (dp_cmd.op != op) fail($sformatf("entry %0d: operation %s, expected %s", col_entry,
                                          dp_cmd.op.name(), op.name()));
      if (dp_cmd.last != last || retire_valid != last) fail($sformatf("entry %0d: wrong last flag", col_entry));
      if (dp_cmd.half != half) fail($sformatf("entry %0d: wrong half", col_entry));
      if (dp_cmd.bl32 != bl32) fail($sformatf("entry %0d: wrong burst length", col_entry));
      if (op != DP_FWD && int'(dp_cmd.rank) != r) fail($sformatf("entry %0d: wrong rank", col_entry));
      if (op inside {DP_WR, DP_MWR, DP_FWD} && dp_cmd.wslot != x.wslot) fail("wrong write slot");
      if (dp_cmd.port != x.port || dp_cmd.rslot != x.rslot) fail("wrong port or read slot");
      if (op == DP_RD && inflight_full) fail("read issued while the in-flight tracker is full");
      if (op == DP_RD && landing(col_entry, cycle)) begin
        fail($sformatf("entry %0d: RD decided before the data of an overlapping write reached the DRAM", col_entry));
      end
      // Count the landing from the last column command over every half of the write.
      // A read of the first half of a split write also waits for the second half's data.
      if (op inside {DP_WR, DP_MWR} && last) begin
        longint land_end;
        land_end = cycle + (longint'(dp_cmd.phase) + longint'(timing_out.wrdata) + (bl32 ? 15 : 7)) / 4;
        for (int h = 0; h < 2; h++) begin
          if (qm_halves[col_entry][h] && land_end > land_until[qm_block[col_entry]][h]) begin
            land_until[qm_block[col_entry]][h] = land_end;
          end
        end
      end
      if (op inside {DP_WR, DP_MWR, DP_FWD} && !wslot_ready[x.wslot]) fail("write slot not ready");
      if (op == DP_FWD && !fwd_ready) fail("forward issued while not ready");
      if (op == DP_RD && rm_hold != 0) fail("read decided in a cycle held for a forward");
      if (op != DP_FWD) begin
        slot = -1;
        for (int s = 0; s < 2; s++) begin
          if (issue[s].valid && issue[s].cmd.cmd == cmd) slot = s;
        end
        if (slot < 0) begin
          fail($sformatf("entry %0d: no %s on the command slots", col_entry, cmd.name()));
        end else begin
          if (issue[slot].phase != dp_cmd.phase) fail("datapath phase differs from the command phase");
          if (issue[slot].cmd.cs != (MAX_RANKS'(1) << r) || int'(issue[slot].cmd.bank) != b
              || int'(issue[slot].cmd.col) != col || issue[slot].cmd.bl32 != bl32) begin
            fail($sformatf("entry %0d: column command address differs", col_entry));
          end
          if (!bm_open[r][b] || bm_row[r][b] != int'(x.row)) begin
            fail($sformatf("entry %0d: column command to a closed bank or another row", col_entry));
          end
        end
      end

      // Audio rule for column operations
      if (!x.audio) begin
        int owner;
        for (int a = 0; a < QUEUE_DEPTH; a++) begin
          if (qm_valid[a] && qm_entry[a].audio && a != col_entry && qm_older[col_entry][a]) begin
            fail($sformatf("best-effort entry %0d passed older audio entry %0d", col_entry, a));
          end
        end
        owner = bank_owner(r, b);
        if (owner >= 0 && op != DP_FWD) begin
          reach = closure(owner);
          if (!reach[col_entry]) begin
            fail($sformatf("best-effort entry %0d used the bank of audio entry %0d", col_entry, owner));
          end
        end
      end
    end

    // Bank state, awake ranks and the audio rule for every command
    for (int s = 0; s < 2; s++) begin
      if (issue[s].valid) begin
        dfi_cmd_t c;
        c = issue[s].cmd;
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (c.cs[r]) begin
            int  b;
            bit  any_open;
            b = int'(c.bank);
            any_open = 1'b0;
            for (int o = 0; o < NUM_BANKS; o++) any_open |= bm_open[r][o];
            if (!awake_model[r] && !(c.cmd inside {CMD_PDX, CMD_SRX})) begin
              fail($sformatf("%s to rank %0d, which is not awake", c.cmd.name(), r));
            end
            if (c.cmd == CMD_ACT && bm_open[r][b]) fail($sformatf("ACT to open bank %0d.%0d", r, b));
            if (c.cmd == CMD_REFPB && bm_open[r][b]) fail($sformatf("REFPB to open bank %0d.%0d", r, b));
            if (c.cmd inside {CMD_REFAB, CMD_SRE, CMD_PDE, CMD_MRW, CMD_MRR, CMD_ZQSTART, CMD_ZQLATCH}
                && any_open) begin
              fail($sformatf("%s to rank %0d with an open bank", c.cmd.name(), r));
            end
            if (c.cmd == CMD_ACT && bank_owner(r, b) >= 0
                && int'(qm_entry[bank_owner(r, b)].row) != int'(c.row)) begin
              fail($sformatf("ACT of another row to the bank of audio entry %0d", bank_owner(r, b)));
            end
            if (c.cmd == CMD_PRE && bm_open[r][b]) begin
              for (int e = 0; e < QUEUE_DEPTH; e++) begin
                if (entry_on(e, r, b) && int'(qm_entry[e].row) == bm_row[r][b] && !qm_entry[e].fwd) begin
                  pre_with_hit++;
                  break;
                end
              end
            end
            if (c.cmd inside {CMD_PRE, CMD_PREA}) begin
              for (int o = 0; o < NUM_BANKS; o++) begin
                int owner;
                owner = bank_owner(r, o);
                if ((c.cmd == CMD_PREA || o == b) && bm_open[r][o] && owner >= 0
                    && int'(qm_entry[owner].row) == bm_row[r][o]) begin
                  bit forced;
                  forced = hold_queue;
                  for (int m = 0; m < NUM_MAINT; m++) begin
                    if (mm_req[m].valid && mm_req[m].cs[r] && mm_req[m].prio >= MPRI_LIMIT) forced = 1'b1;
                  end
                  if (!forced) begin
                    fail($sformatf("PRE closed the row of audio entry %0d", owner));
                    if ($test$plusargs("debug")) dump_state();
                  end
                end
              end
            end
          end
        end
      end
    end

    // Maintenance acknowledgements match the commands
    for (int m = 0; m < NUM_MAINT; m++) begin
      if (maint_ack[m]) begin
        bit found;
        found = 1'b0;
        if (!mm_req[m].valid) fail($sformatf("acknowledge of idle source %0d", m));
        for (int s = 0; s < 2; s++) begin
          if (issue[s].valid && issue[s].cmd.cmd == mm_req[m].cmd
              && (issue[s].cmd.cs & mm_req[m].cs) != 0
              && (!(mm_req[m].cmd inside {CMD_REFPB, CMD_PRE}) || issue[s].cmd.bank == mm_req[m].bank)) begin
            found = 1'b1;
          end
        end
        if (mm_req[m].cmd == CMD_MRR && dp_cmd.op != DP_MRR) fail("MRR without its datapath operation");
        if (mm_req[m].cmd == CMD_MRR && rm_hold != 0) fail("MRR decided in a cycle held for a forward");
        if (!found) fail($sformatf("acknowledge of source %0d without its command", m));
        if (mm_req[m].prio == MPRI_POSTPONED && mm_req[m].cmd inside {CMD_REFAB, CMD_REFPB}) begin
          int r;
          r = rank_index(mm_req[m].cs);
          for (int a = 0; a < QUEUE_DEPTH; a++) begin
            if (qm_valid[a] && qm_entry[a].audio
                && (mm_req[m].cmd == CMD_REFAB ? (int'(qm_entry[a].rank) == r || NUM_RANKS == 1)
                                               : entry_on(a, r, int'(mm_req[m].bank)))) begin
              fail($sformatf("postponable %s started before audio entry %0d", mm_req[m].cmd.name(), a));
            end
          end
        end
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (issue[s].valid && issue[s].cmd.cmd inside {CMD_REFAB, CMD_REFPB, CMD_MRW, CMD_MRR, CMD_SRE,
                                                      CMD_SRX, CMD_PDE, CMD_PDX, CMD_ZQSTART, CMD_ZQLATCH}) begin
        bit acked;
        acked = 1'b0;
        for (int m = 0; m < NUM_MAINT; m++) begin
          if (maint_ack[m] && mm_req[m].cmd == issue[s].cmd.cmd) acked = 1'b1;
        end
        if (!acked) fail($sformatf("%s issued without a request", issue[s].cmd.cmd.name()));
      end
    end

    // Status reflects the previous cycle
    for (int r = 0; r < NUM_RANKS; r++) begin
      bit any_open;
      any_open = 1'b0;
      for (int o = 0; o < NUM_BANKS; o++) any_open |= bm_open[r][o];
      if (cycle > 0 && status.banks_closed[r] == any_open) fail($sformatf("banks_closed of rank %0d is wrong", r));
    end
    if (cycle > 0 && (status.queue_empty != prev_queue_empty || status.audio_queued != prev_audio_queued)) begin
      fail("queue status is wrong");
    end

    // Nothing was issuable in an idle previous cycle
    if (idle_prev && any_issue) check_previous_cycle(col_entry);

    // Nothing that could join this cycle's decision was left out
    check_missed_second();
    check_pairs();
    check_ppd_order();
  endtask

  // A command issued now must not have been issuable in the idle cycle before
  task automatic check_previous_cycle(int col_entry);
    for (int s = 0; s < 2; s++) begin
      if (issue[s].valid) begin
        int  r;
        int  b;
        int  source;
        bit  candidate;
        r = rank_index(issue[s].cmd.cs);
        b = int'(issue[s].cmd.bank);
        source = -1;
        for (int m = 0; m < NUM_MAINT; m++) begin
          if (maint_ack[m] && maint_req[m].cmd == issue[s].cmd.cmd && (maint_req[m].cs & issue[s].cmd.cs) != 0
              && (!(maint_req[m].cmd inside {CMD_PRE, CMD_REFPB}) || maint_req[m].bank == issue[s].cmd.bank)) begin
            source = m;
          end
        end
        if (source >= 0) begin
          candidate = prev_maint_offered(source);
        end else if (prev_hold || prev_maint_rank[r] || !prev_awake[r]) begin
          candidate = 1'b0;
        end else if (issue[s].cmd.cmd == CMD_ACT) begin
          candidate = 1'b0;
          for (int e = 0; e < QUEUE_DEPTH; e++) begin
            if (prev_valid[e] && entry_on(e, r, b) && int'(qm_entry[e].row) == int'(issue[s].cmd.row)
                && (qm_entry[e].audio || !prev_audio_bank[r][b])) begin
              candidate = 1'b1;
            end
          end
        end else if (issue[s].cmd.cmd == CMD_PRE) begin
          candidate = 1'b0;
          for (int e = 0; e < QUEUE_DEPTH; e++) begin
            if (prev_valid[e] && entry_on(e, r, b) && prev_pre_offered(e, r, b)) candidate = 1'b1;
          end
        end else if (col_entry >= 0 && issue[s].cmd.cmd inside {CMD_RD, CMD_WR, CMD_MWR}) begin
          candidate = prev_column_offered(col_entry, r, b);
        end else begin
          candidate = 1'b0;
        end
        if (candidate) begin
          longint e;
          prev_checked[issue[s].cmd.cmd]++;
          e = earliest_no_ca(issue[s].cmd);
          for (int q = int'(spill_prev); q < NUM_PHASES; q++) begin
            if (4 * (cycle - 1) + q >= e) begin
              fail($sformatf("%s to bank %0d.%0d issued a cycle after it was legal at phase %0d",
                             issue[s].cmd.cmd.name(), r, b, q));
              if ($test$plusargs("debug")) dump_state();
              break;
            end
          end
        end
      end
    end
  endtask

  // A best-effort entry in the group of the previous cycle, or aged there
  function automatic bit prev_in_group(int e);
    q_entry_t x;
    longint   age;
    x = qm_entry[e];
    age = cycle - 1 - qm_since[e];
    return ((x.write == prev_write_group) && !prev_group_yield) || x.urgent
        || (age > longint'(cfg.age_limit) + AGE_MARGIN);
  endfunction

  // An entry surely offered its PRE in the previous cycle
  function automatic bit prev_pre_offered(int e, int r, int b);
    q_entry_t x;
    x = qm_entry[e];
    if (x.fwd || !bm_open[r][b] || bm_row[r][b] == int'(x.row)) return 1'b0;
    if (x.audio) return bank_owner(r, b) == e;
    if (prev_audio_bank[r][b] || !prev_in_group(e)) return 1'b0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (prev_valid[j] && qm_older[e][j] && entry_on(j, r, b) && !qm_entry[j].fwd
          && int'(qm_entry[j].row) == bm_row[r][b]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Tell whether a limit-class MRR is requested, which may hold column commands
  function automatic bit limit_mrr(bit previous);
    for (int m = 0; m < NUM_MAINT; m++) begin
      maint_req_t req;
      req = previous ? prev_maint_req[m] : maint_req[m];
      if (req.valid && req.cmd == CMD_MRR && req.prio >= MPRI_LIMIT) return 1'b1;
    end
    return 1'b0;
  endfunction

  // An entry surely offered its column command in the previous cycle
  function automatic bit prev_column_offered(int e, int r, int b);
    q_entry_t x;
    bit       younger;
    x = qm_entry[e];
    if (!prev_valid[e] || prev_dep[e] != 0) return 1'b0;
    if (!x.audio) begin
      younger = 1'b0;
      for (int a = 0; a < QUEUE_DEPTH; a++) begin
        if (prev_valid[a] && qm_entry[a].audio && qm_older[e][a]) younger = 1'b1;
      end
      if (younger || prev_audio_bank[r][b] || !prev_in_group(e)) return 1'b0;

      // Skip hits behind an older entry that may be aged and must close the bank
      for (int a = 0; a < QUEUE_DEPTH; a++) begin
        if (prev_valid[a] && qm_older[e][a] && entry_on(a, r, b) && !qm_entry[a].audio
            && !qm_entry[a].fwd && int'(qm_entry[a].row) != bm_row[r][b]
            && (qm_entry[a].urgent || cycle - 1 - qm_since[a] + AGE_MARGIN >= longint'(cfg.age_limit))) begin
          return 1'b0;
        end
      end
    end

    // Skip column commands while a limit-class MRR may hold them
    if (limit_mrr(1'b1)) return 1'b0;
    if (x.write) return prev_wslot_ready[x.wslot];
    return !prev_inflight_full && rm_hold_prev == 0 && !landing(e, cycle - 1);
  endfunction

  // A maintenance request surely offered its own command in the previous cycle
  function automatic bit prev_maint_offered(int m);
    maint_req_t req;
    req = prev_maint_req[m];
    if (!req.valid || req != maint_req[m]) return 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (req.cs[r]) begin
        bit any_open;
        any_open = 1'b0;
        for (int o = 0; o < NUM_BANKS; o++) any_open |= bm_open[r][o];
        if (!prev_awake[r] && !(req.cmd inside {CMD_PDX, CMD_SRX})) return 1'b0;
        if (req.cmd == CMD_REFPB && bm_open[r][req.bank]) return 1'b0;
        if (rank_wide(req.cmd) && !(req.cmd inside {CMD_PREA, CMD_PDX, CMD_SRX}) && any_open) return 1'b0;
        if (req.prio == MPRI_POSTPONED && req.cmd inside {CMD_REFAB, CMD_REFPB}) begin
          for (int a = 0; a < QUEUE_DEPTH; a++) begin
            if (prev_valid[a] && qm_entry[a].audio
                && (req.cmd == CMD_REFAB ? (int'(qm_entry[a].rank) == r || NUM_RANKS == 1)
                                         : entry_on(a, r, int'(req.bank)))) begin
              return 1'b0;
            end
          end
        end
      end
    end
    if (req.cmd == CMD_MRR && (prev_inflight_full || rm_hold_prev != 0)) return 1'b0;
    return 1'b1;
  endfunction

  // Update the models with this cycle's decisions
  task automatic apply_decision();
    int retiring;
    retiring = retire_valid ? int'(retire_idx) : -1;
    if ($test$plusargs("trace")) begin
      for (int s = 0; s < 2; s++) begin
        if (issue[s].valid) begin
          $display("  %0d.%0d %s cs %b bank %0d row %0d", cycle, issue[s].phase, issue[s].cmd.cmd.name(),
                   issue[s].cmd.cs, issue[s].cmd.bank, issue[s].cmd.row);
        end
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (issue[s].valid) begin
        dfi_cmd_t c;
        c = issue[s].cmd;
        issued++;
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (c.cs[r]) begin
            dec_hist.record(c.cmd, r, int'(c.bank), c.bl32, 4 * cycle + longint'(issue[s].phase));
            case (c.cmd)
              CMD_ACT: begin
                bm_open[r][c.bank] = 1'b1;
                bm_row[r][c.bank] = int'(c.row);
              end
              CMD_PRE: begin
                bm_open[r][c.bank] = 1'b0;
                if (page_watch && r == page_rank && int'(c.bank) == page_bank) check_page_close();
              end
              CMD_RD, CMD_WR, CMD_MWR: begin
                if (page_watch && r == page_rank && int'(c.bank) == page_bank) page_col_at = cycle;
              end
              CMD_PREA: for (int o = 0; o < NUM_BANKS; o++) bm_open[r][o] = 1'b0;
              default: begin
              end
            endcase
          end
        end
      end
    end

    // Spill of CA occupancy into the next cycle
    spill_prev = spill_model;
    spill_model = '0;
    for (int s = 0; s < 2; s++) begin
      if (issue[s].valid) begin
        int finish;
        finish = int'(issue[s].phase) + ca_length(issue[s].cmd.cmd);
        if (finish > NUM_PHASES && PHASE_W'(finish - NUM_PHASES) > spill_model) begin
          spill_model = PHASE_W'(finish - NUM_PHASES);
        end
      end
    end

    // Return cycles of reads and forwards
    step_return_model();

    // Half-sent writes and retirement
    if (dp_cmd.op inside {DP_WR, DP_MWR} && !retire_valid) begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (qm_valid[e] && qm_entry[e].write && qm_entry[e].wslot == dp_cmd.wslot) qm_half_sent[e] = 1'b1;
      end
    end
    if (retiring >= 0) begin
      longint waited;
      waited = cycle - qm_since[retiring];
      if (qm_entry[retiring].urgent) begin
        urgent_done++;
        if (waited > urgent_longest) urgent_longest = waited;
      end
      if (qm_watch[retiring] && waited > read_longest) begin
        read_longest = waited;
      end
      qm_valid[retiring] = 1'b0;
      retired++;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        qm_dep[e][retiring] = 1'b0;
        qm_older[e][retiring] = 1'b0;
      end
    end

    // Admission of this cycle
    if (new_valid) begin
      int  n;
      bit [1:0] halves;
      n = int'(new_idx);
      for (int s = 0; s < 2; s++) begin
        if (issue[s].valid && issue[s].cmd.cmd inside {CMD_ACT, CMD_PRE}
            && issue[s].cmd.cs[(NUM_RANKS > 1) ? new_entry.rank : 0] && issue[s].cmd.bank == new_entry.bank) begin
          same_cycle_admissions++;
        end
      end
      if (qm_valid[n]) fail("admission into a valid entry");
      halves = new_entry.len64 ? 2'b11 : (new_entry.addr[0] ? 2'b10 : 2'b01);
      qm_dep[n] = '0;
      qm_older[n] = '0;
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (qm_valid[j] && j != n) begin
          qm_older[n][j] = 1'b1;
          if (!new_entry.fwd && overlap(qm_block[j], qm_halves[j], int'(new_entry.addr >> 1), halves)
              && (new_entry.write || qm_entry[j].write)) begin
            qm_dep[n][j] = 1'b1;
          end
        end
        qm_older[j][n] = 1'b0;
      end
      qm_valid[n] = 1'b1;
      qm_entry[n] = new_entry;
      qm_block[n] = int'(new_entry.addr >> 1);
      qm_halves[n] = halves;
      qm_since[n] = cycle;
      qm_watch[n] = new_watch;
      qm_half_sent[n] = 1'b0;
      admitted++;
      if (new_entry.write) begin
        writes_seen = 1'b1;
        slot_ready_at[new_entry.wslot] = cycle + $urandom_range(1, 6);
      end
    end
  endtask

  // Classify a precharge of the watched bank
  //
  // Only reads of one row reach the watched bank, so no precharge is made for
  // a queue entry and the predictor never leaves the open half. A precharge
  // while the refresh request is up belongs to that request, and any other is
  // a page close that must wait out the idle time.
  task automatic check_page_close();
    if (mm_req[MAINT_REFRESH].valid && mm_req[MAINT_REFRESH].cmd == CMD_REFPB
        && mm_req[MAINT_REFRESH].cs[page_rank] && int'(mm_req[MAINT_REFRESH].bank) == page_bank) begin
      refresh_closes++;
      return;
    end
    page_closes++;
    if (cycle - page_col_at < longint'(cfg.page_idle)) begin
      fail($sformatf("bank %0d of rank %0d closed %0d cycles after its column command, page idle %0d",
                     page_bank, page_rank, cycle - page_col_at, cfg.page_idle));
    end
  endtask

  // Maintenance sources
  task automatic step_maintenance();
    for (int m = 0; m < NUM_MAINT; m++) begin
      if (maint_ack[m]) begin
        if (cycle - mm_since[m] > maint_longest) maint_longest = cycle - mm_since[m];
        case (mm_req[m].cmd)
          CMD_PDE, CMD_SRE: begin
            awake_model[rank_index(mm_req[m].cs)] = 1'b0;
            awake_sre[rank_index(mm_req[m].cs)] = (mm_req[m].cmd == CMD_SRE);
          end
          CMD_PDX, CMD_SRX: awake_model[rank_index(mm_req[m].cs)] = 1'b1;
          default: begin
          end
        endcase
        mm_req[m] = '0;
        if (m == MAINT_FREQ) begin
          freq_state++;
        end
        if (m == MAINT_POWER) power_state++;
        if (m == MAINT_INIT && init_state == 1) init_state = 2;
        else if (m == MAINT_INIT) init_state = 0;
      end
    end
    if (!maint_on) return;

    // Refresh, escalated when it waits too long
    if (!mm_req[MAINT_REFRESH].valid && $urandom_range(0, 99) < 2) begin
      mm_req[MAINT_REFRESH].valid = 1'b1;
      mm_req[MAINT_REFRESH].cmd = ($urandom_range(0, 7) == 0) ? CMD_REFAB : CMD_REFPB;
      mm_req[MAINT_REFRESH].cs = MAX_RANKS'(1) << $urandom_range(0, NUM_RANKS - 1);
      mm_req[MAINT_REFRESH].bank = BANK_W'($urandom_range(0, NUM_BANKS - 1));
      mm_req[MAINT_REFRESH].prio = MPRI_POSTPONED;
      mm_since[MAINT_REFRESH] = cycle;
    end else if (mm_req[MAINT_REFRESH].valid && cycle - mm_since[MAINT_REFRESH] > 300) begin
      mm_req[MAINT_REFRESH].prio = MPRI_LIMIT;
    end

    // Power-down and self-refresh, entry then exit on one rank
    case (power_state)
      0: if ($urandom_range(0, 99) < 10 && queue_empty()) begin
        power_rank = $urandom_range(0, NUM_RANKS - 1);
        mm_req[MAINT_POWER].valid = 1'b1;
        mm_req[MAINT_POWER].cmd = ($urandom_range(0, 3) == 0) ? CMD_SRE : CMD_PDE;
        mm_req[MAINT_POWER].cs = MAX_RANKS'(1) << power_rank;
        mm_req[MAINT_POWER].prio = MPRI_ENTRY;
        mm_since[MAINT_POWER] = cycle;
        power_state = 10;
      end
      11: begin
        power_wake_at = cycle + $urandom_range(2, 40);
        power_state = 12;
      end
      12: if (cycle >= power_wake_at) begin
        mm_req[MAINT_POWER].valid = 1'b1;
        mm_req[MAINT_POWER].cmd = awake_sre[power_rank] ? CMD_SRX : CMD_PDX;
        mm_req[MAINT_POWER].cs = MAX_RANKS'(1) << power_rank;
        mm_req[MAINT_POWER].prio = MPRI_EXIT;
        mm_since[MAINT_POWER] = cycle;
        power_state = 13;
      end
      14: power_state = 0;
      default: begin
      end
    endcase

    // Mode register writes and precharges with the queue held
    case (freq_state)
      0: if ($urandom_range(0, 999) < 3 && power_state == 0) begin
        int pick;
        pick = $urandom_range(0, 2);
        hold_next = 1'b1;
        mm_req[MAINT_FREQ].valid = 1'b1;
        mm_req[MAINT_FREQ].cmd = (pick == 0) ? CMD_MRW : ((pick == 1) ? CMD_PREA : CMD_PRE);
        mm_req[MAINT_FREQ].cs = (pick == 0) ? MAX_RANKS'((1 << NUM_RANKS) - 1)
                                            : MAX_RANKS'(1) << $urandom_range(0, NUM_RANKS - 1);
        mm_req[MAINT_FREQ].bank = BANK_W'($urandom_range(0, NUM_BANKS - 1));
        mm_req[MAINT_FREQ].mr_addr = MR_ADDR_W'($urandom);
        mm_req[MAINT_FREQ].mr_data = MR_DATA_W'($urandom);
        mm_req[MAINT_FREQ].prio = MPRI_HOLD;
        mm_since[MAINT_FREQ] = cycle;
        freq_state = 100;
      end
      101: begin
        hold_next = 1'b0;
        freq_state = 0;
      end
      default: begin
      end
    endcase

    // Temperature reads and ZQ calibration in the background, raised when late
    if (mm_req[MAINT_INIT].valid && cycle - mm_since[MAINT_INIT] > 500) begin
      mm_req[MAINT_INIT].prio = MPRI_DRAIN;
    end
    case (init_state)
      0: if ($urandom_range(0, 999) < 5) begin
        mm_req[MAINT_INIT].valid = 1'b1;
        mm_req[MAINT_INIT].cmd = ($urandom_range(0, 1) == 0) ? CMD_MRR : CMD_ZQSTART;
        mm_req[MAINT_INIT].cs = MAX_RANKS'(1) << $urandom_range(0, NUM_RANKS - 1);
        mm_req[MAINT_INIT].mr_addr = MR_ADDR_W'(4);
        mm_req[MAINT_INIT].prio = MPRI_BACKGROUND;
        mm_since[MAINT_INIT] = cycle;
        init_state = (mm_req[MAINT_INIT].cmd == CMD_ZQSTART) ? 1 : 3;
      end
      2: begin
        mm_req[MAINT_INIT].valid = 1'b1;
        mm_req[MAINT_INIT].cmd = CMD_ZQLATCH;
        mm_req[MAINT_INIT].cs = mm_zq_cs;
        mm_req[MAINT_INIT].prio = MPRI_BACKGROUND;
        mm_since[MAINT_INIT] = cycle;
        init_state = 3;
      end
      default: begin
      end
    endcase
    if (mm_req[MAINT_INIT].valid && mm_req[MAINT_INIT].cmd == CMD_ZQSTART) begin
      mm_zq_cs = mm_req[MAINT_INIT].cs;
    end
  endtask

  // Choose the next admission
  task automatic choose_admission(output bit valid, output int idx, output q_entry_t entry);
    piece_s p;
    int     n;
    bit     have;
    valid = 1'b0;
    idx = 0;
    entry = '0;
    have = 1'b0;
    chosen_watch = 1'b0;
    n = free_entry();
    if (n < 0 || !traffic_on) return;
    if (script_mode) begin
      if (script.size() == 0) return;
      if (script_wait > 0) begin
        script_wait--;
        return;
      end
      p = script.pop_front();
      if (script.size() > 0) script_wait = script[0].gap;
      if (p.action) begin
        do_action(p);
        expect_after_action(p);
        return;
      end
      have = 1'b1;
    end else if (force_admit || ((cycle % 2000) < 1600 && $urandom_range(0, 99) < admit_pct)) begin
      p = random_piece();
      have = 1'b1;
    end
    if (!have) return;
    entry = make_entry(p);
    if (p.write) begin
      int s;
      s = free_slot();
      if (s < 0) begin
        if (script_mode) script.push_front(p);
        return;
      end
      entry.wslot = WSLOT_W'(s);
    end
    valid = 1'b1;
    idx = n;
    chosen_watch = p.watch;
  endtask

  // Hold reads behind a forward and track return cycles
  task automatic step_return_model();
    int busy_left;
    int hold_left;
    int beats;
    busy_left = (rm_busy > 0) ? rm_busy - 1 : 0;
    hold_left = (rm_hold > 0) ? rm_hold - 1 : 0;
    rm_hold_prev = rm_hold;
    rm_busy = busy_left;
    rm_hold = hold_left;
    beats = dp_cmd.bl32 ? 4 : 2;

    // Mark the return cycles of a read
    if (dp_cmd.op inside {DP_RD, DP_MRR}) begin
      int     finish;
      longint first_tck;
      finish = int'(dp_cmd.phase) + 4 * beats;
      rm_busy = (finish - NUM_PHASES + NUM_PHASES - 1) / NUM_PHASES;
      first_tck = 4 * (cycle + PIPE) + longint'(dp_cmd.phase) + longint'(timing.rddata);
      if (dp_cmd.op == DP_RD) begin
        for (int j = 0; j < beats; j++) rm_read[(first_tck + 4 * j + 3) / 4 + 2] = 1'b1;
      end
    end

    // Queue the beats of a forward
    if (dp_cmd.op == DP_FWD) begin
      rm_hold = ((busy_left > hold_left) ? busy_left : hold_left) + beats;
      for (int j = 0; j < beats; j++) begin
        rm_beat_ready.push_back(cycle + 4 + j);
        rm_beat_start.push_back(cycle);
        rm_beat_last.push_back(j == beats - 1);
      end
    end

    // Send one beat on the return path
    if (!rm_read.exists(cycle) && rm_beat_ready.size() > 0 && rm_beat_ready[0] <= cycle) begin
      longint took;
      took = cycle - rm_beat_start[0];
      if (rm_beat_last[0]) begin
        fwd_done++;
        if (took > fwd_longest) fwd_longest = took;
        if (fwd_bound > 0 && took > fwd_bound) begin
          fail($sformatf("forward decided in cycle %0d returned its last beat after %0d cycles",
                         rm_beat_start[0], took));
        end
      end
      void'(rm_beat_ready.pop_front());
      void'(rm_beat_start.pop_front());
      void'(rm_beat_last.pop_front());
    end
    if (rm_read.exists(cycle)) rm_read.delete(cycle);

    // Fail a forward that is still waiting past its bound
    if (fwd_bound > 0 && rm_beat_start.size() > 0 && cycle - rm_beat_start[0] > fwd_bound) begin
      fail($sformatf("forward decided in cycle %0d still waits for the return path", rm_beat_start[0]));
      while (rm_beat_start.size() > 0 && cycle - rm_beat_start[0] > fwd_bound) begin
        void'(rm_beat_ready.pop_front());
        void'(rm_beat_start.pop_front());
        void'(rm_beat_last.pop_front());
      end
    end
  endtask

  // Start the return path model empty
  task automatic clear_return_model();
    rm_busy = 0;
    rm_hold = 0;
    rm_hold_prev = 0;
    rm_read.delete();
    rm_beat_ready.delete();
    rm_beat_start.delete();
    rm_beat_last.delete();
  endtask

  // Print the models and the candidates when something hangs
  task automatic dump_state();
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (qm_valid[e]) begin
        $display("  entry %0d: wr %0d len64 %0d audio %0d fwd %0d rank %0d bank %0d row %0d dep %b hf %b",
                 e, qm_entry[e].write, qm_entry[e].len64, qm_entry[e].audio, qm_entry[e].fwd,
                 qm_entry[e].rank, qm_entry[e].bank, qm_entry[e].row, qm_dep[e], qm_entry[e].half_full);
      end
    end
    for (int m = 0; m < NUM_MAINT; m++) begin
      $display("  maint %0d: valid %0d cmd %s cs %b bank %0d prio %s", m, mm_req[m].valid,
               mm_req[m].cmd.name(), mm_req[m].cs, mm_req[m].bank, mm_req[m].prio.name());
    end
    for (int k = 0; k < bsl_sched_pkg::NUM_CAND; k++) begin
      $display("  cand %0d: valid %0d cls %0d cmd %s legal %b", k, u_sched.cand[k].valid,
               u_sched.cand[k].cls, u_sched.cand[k].cmd.cmd.name(), u_sched.cand[k].legal);
    end
    $display("  awake %b model %0d %0d hold %0d group %0d open %b", rank_awake, awake_model[0],
             awake_model[1], hold_queue, u_sched.write_group_r, u_sched.open);
  endtask

  // Progress, watchdog and the end of the run
  task automatic check_watchdog();
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (qm_valid[e] && urgent_bound > 0 && qm_entry[e].urgent
          && cycle - qm_since[e] == urgent_bound + 1) begin
        fail($sformatf("urgent entry %0d waited more than %0d cycles", e, urgent_bound));
        if ($test$plusargs("debug")) dump_state();
      end
      if (qm_valid[e] && read_bound > 0 && qm_watch[e] && cycle - qm_since[e] == read_bound + 1) begin
        fail($sformatf("watched entry %0d waited more than %0d cycles", e, read_bound));
        if ($test$plusargs("debug")) dump_state();
      end
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (qm_valid[e] && cycle - qm_since[e] > watchdog) begin
        fail($sformatf("entry %0d waited more than %0d cycles", e, watchdog));
        if ($test$plusargs("debug")) dump_state();
        qm_since[e] = cycle;
      end
    end
    for (int m = 0; m < NUM_MAINT; m++) begin
      if (mm_req[m].valid && maint_bound > 0 && cycle - mm_since[m] == maint_bound + 1) begin
        fail($sformatf("%s of maintenance source %0d waited more than %0d cycles",
                       mm_req[m].cmd.name(), m, maint_bound));
        if ($test$plusargs("debug")) dump_state();
      end
    end
    for (int m = 0; m < NUM_MAINT; m++) begin
      if (mm_req[m].valid && cycle - mm_since[m] > watchdog) begin
        fail($sformatf("maintenance source %0d waited more than %0d cycles", m, watchdog));
        if ($test$plusargs("debug")) dump_state();
        mm_since[m] = cycle;
      end
    end
  endtask

  // Compare the DFI outputs with the decisions and check every constraint
  task automatic check_dfi();
    for (int p = 0; p < NUM_PHASES; p++) begin
      dfi_cmd_t want;
      want = '0;
      want.cmd = CMD_NOP;
      for (int s = 0; s < 2; s++) begin
        if (issue_pipe[PIPE-1][s].valid && int'(issue_pipe[PIPE-1][s].phase) == p) begin
          want = issue_pipe[PIPE-1][s].cmd;
        end
      end
      if (dfi_cmd[p] != want) fail($sformatf("DFI phase %0d does not carry the decided command", p));
      if (dfi_cmd[p].cmd != CMD_NOP) begin
        int errors_before;
        errors_before = dfi_hist.errors;
        dfi_hist.issue(dfi_cmd[p], 4 * cycle + p);
        if (dfi_hist.errors != errors_before) fail($sformatf("%s: %s", dfi_cmd[p].cmd.name(), dfi_hist.last_error));
      end
    end
    for (int i = PIPE - 1; i > 0; i--) issue_pipe[i] = issue_pipe[i-1];
    issue_pipe[0][0] = issue[0];
    issue_pipe[0][1] = issue[1];
  endtask

  // Remember what the next cycle's late-issue check needs
  task automatic snapshot();
    idle_prev = !(issue[0].valid || issue[1].valid || dp_cmd.op != DP_NONE);
    prev_hold = hold_queue;
    for (int r = 0; r < MAX_RANKS; r++) prev_maint_rank[r] = 1'b0;
    for (int m = 0; m < NUM_MAINT; m++) begin
      prev_maint_req[m] = maint_req[m];
      for (int r = 0; r < MAX_RANKS; r++) prev_maint_rank[r] |= maint_req[m].valid && maint_req[m].cs[r];
    end
    prev_write_group = u_sched.write_group_r;
    prev_group_yield = u_sched.group_yield_r;
    prev_inflight_full = inflight_full;
    for (int s = 0; s < WDB_SLOTS; s++) prev_wslot_ready[s] = wslot_ready[s];
    for (int r = 0; r < MAX_RANKS; r++) begin
      prev_awake[r] = rank_awake[r] && awake_model[r];
      for (int b = 0; b < NUM_BANKS; b++) begin
        prev_audio_bank[r][b] = 1'b0;
        for (int a = 0; a < QUEUE_DEPTH; a++) begin
          if (q_valid[a] && q_entry[a].audio && entry_on(a, r, b)) prev_audio_bank[r][b] = 1'b1;
        end
      end
    end
    prev_queue_empty = (q_valid == '0) && !new_valid;
    prev_audio_queued = new_valid && new_entry.audio;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      prev_valid[e] = q_valid[e];
      prev_dep[e] = q_dep[e];
      if (q_valid[e] && q_entry[e].audio) prev_audio_queued = 1'b1;
    end
  endtask

  // Reset the controller domain in mid-traffic and start the models afresh
  task automatic reset_in_traffic();
    bit       valid;
    int       idx;
    q_entry_t entry;
    $display("%s: cycle %0d, reset with %0d entries queued", test_name, cycle, QUEUE_DEPTH - free_count());
    i_rst_n <= 1'b0;
    q_valid <= '0;
    new_valid <= 1'b0;
    maint_req <= '0;
    hold_queue <= 1'b0;
    wslot_ready <= '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      qm_valid[e] = 1'b0;
      qm_dep[e] = '0;
      qm_older[e] = '0;
      qm_half_sent[e] = 1'b0;
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) bm_open[r][b] = 1'b0;
      awake_model[r] = (r < NUM_RANKS);
    end
    for (int m = 0; m < NUM_MAINT; m++) mm_req[m] = '0;
    for (int i = 0; i < PIPE; i++) begin
      issue_pipe[i][0] = '0;
      issue_pipe[i][1] = '0;
    end
    power_state = 0;
    freq_state = 0;
    init_state = 0;
    hold_next = 1'b0;
    spill_model = '0;
    spill_prev = '0;
    idle_prev = 1'b0;
    prev_queue_empty = 1'b1;
    prev_audio_queued = 1'b0;
    dec_hist = new(timing, NUM_RANKS);
    dfi_hist = new(timing, NUM_RANKS);
    clear_return_model();
    repeat (2) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);

    // Admit a piece in the first cycle out of reset
    force_admit = 1'b1;
    choose_admission(valid, idx, entry);
    force_admit = 1'b0;
    new_valid <= valid;
    new_idx <= QIDX_W'(idx);
    new_entry <= entry;
    new_watch <= chosen_watch;
    if (valid) $display("%s: admission in the first cycle after reset", test_name);
  endtask

  function automatic int free_count();
    int n;
    n = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) n += !qm_valid[i];
    return n;
  endfunction

  // Scenarios of the directed tests
  task automatic add(bit write, bit len64, bit audio, int block, bit half, bit [1:0] half_full, int gap);
    piece_s p;
    p.write = write;
    p.len64 = len64;
    p.audio = audio;
    p.block = block;
    p.half = half;
    p.half_full = half_full;
    p.gap = gap;
    p.action = 1'b0;
    p.maint = 1'b0;
    p.pair = 1'b0;
    p.ppd = 1'b0;
    p.urgent = 1'b0;
    p.watch = 1'b0;
    script.push_back(p);
  endtask

  // Change the queue hold or raise a maintenance request in place of an admission
  task automatic add_action(int hold, bit maint, int source, cmd_e cmd, int rank, int bank,
                            maint_prio_e prio, int gap);
    piece_s p;
    p.write = 1'b0;
    p.len64 = 1'b0;
    p.audio = 1'b0;
    p.block = 0;
    p.half = 1'b0;
    p.half_full = 2'b00;
    p.pair = 1'b0;
    p.ppd = 1'b0;
    p.urgent = 1'b0;
    p.watch = 1'b0;
    p.gap = gap;
    p.action = 1'b1;
    p.hold = hold;
    p.maint = maint;
    p.source = source;
    p.maint_cmd = cmd;
    p.maint_rank = rank;
    p.maint_bank = bank;
    p.maint_prio = prio;
    script.push_back(p);
  endtask

  // Carry out a scripted action for the next cycle
  task automatic do_action(piece_s p);
    if (p.hold >= 0) hold_next = (p.hold != 0);
    if (p.maint) begin
      mm_req[p.source] = '0;
      mm_req[p.source].valid = 1'b1;
      mm_req[p.source].cmd = p.maint_cmd;
      mm_req[p.source].cs = MAX_RANKS'(1) << p.maint_rank;
      mm_req[p.source].bank = BANK_W'(p.maint_bank);
      mm_req[p.source].prio = p.maint_prio;
      mm_since[p.source] = cycle;
    end
  endtask

  // Arm the expectation that a scripted action releases
  task automatic expect_after_action(piece_s p);
    if (p.pair && pair_script.size() > 0) begin
      pair_s x;
      x = pair_script.pop_front();
      x.at = cycle + 1;
      pair_expect.push_back(x);
    end
    if (p.ppd && ppd_script.size() > 0) begin
      ppd_s x;
      x = ppd_script.pop_front();
      x.first_tck = NEVER;
      x.done = 1'b0;
      ppd_expect.push_back(x);
    end
  endtask

  // Expect two commands in the cycle of the next scripted release
  task automatic expect_pair(cmd_e cmd_a, int rank_a, int bank_a, cmd_e cmd_b, int rank_b, int bank_b);
    pair_s x;
    x.at = 0;
    x.cmd[0] = cmd_a;
    x.rank[0] = rank_a;
    x.bank[0] = bank_a;
    x.cmd[1] = cmd_b;
    x.rank[1] = rank_b;
    x.bank[1] = bank_b;
    pair_script.push_back(x);
  endtask

  // Expect two precharges of one rank in this order
  task automatic expect_ppd(int rank, int first_bank, int second_bank);
    ppd_s x;
    x.rank = rank;
    x.first_bank = first_bank;
    x.second_bank = second_bank;
    x.first_tck = NEVER;
    x.done = 1'b0;
    ppd_script.push_back(x);
  endtask

  // Both commands of an expected pair are decided in their cycle
  task automatic check_pairs();
    while (pair_expect.size() > 0 && pair_expect[0].at <= cycle) begin
      pair_s x;
      x = pair_expect.pop_front();
      for (int i = 0; i < 2; i++) begin
        bit found;
        found = 1'b0;
        for (int s = 0; s < 2; s++) begin
          if (issue[s].valid && issue[s].cmd.cmd == x.cmd[i] && issue[s].cmd.cs[x.rank[i]]
              && int'(issue[s].cmd.bank) == x.bank[i]) begin
            found = 1'b1;
          end
        end
        if (!found) begin
          fail($sformatf("%s to bank %0d.%0d was not decided with %s to bank %0d.%0d", x.cmd[i].name(),
                         x.rank[i], x.bank[i], x.cmd[1-i].name(), x.rank[1-i], x.bank[1-i]));
        end
      end
      if (issue[0].valid && issue[1].valid) rank_pairs++;
    end
  endtask

  // Precharges of one rank come in priority order, exactly ppd apart
  task automatic check_ppd_order();
    for (int s = 0; s < 2; s++) begin
      if (issue[s].valid && issue[s].cmd.cmd == CMD_PRE) begin
        longint tck;
        tck = 4 * cycle + longint'(issue[s].phase);
        foreach (ppd_expect[i]) begin
          if (!ppd_expect[i].done && issue[s].cmd.cs[ppd_expect[i].rank]) begin
            if (int'(issue[s].cmd.bank) == ppd_expect[i].first_bank && ppd_expect[i].first_tck == NEVER) begin
              ppd_expect[i].first_tck = tck;
            end else if (int'(issue[s].cmd.bank) == ppd_expect[i].second_bank) begin
              if (ppd_expect[i].first_tck == NEVER) begin
                fail($sformatf("PRE of bank %0d.%0d went ahead of the PRE of bank %0d.%0d", ppd_expect[i].rank,
                               ppd_expect[i].second_bank, ppd_expect[i].rank, ppd_expect[i].first_bank));
              end else if (tck != ppd_expect[i].first_tck + longint'(timing.ppd)) begin
                fail($sformatf("PRE of bank %0d.%0d at tCK %0d, %0d after the PRE of bank %0d, not ppd %0d",
                               ppd_expect[i].rank, ppd_expect[i].second_bank, tck, tck - ppd_expect[i].first_tck,
                               ppd_expect[i].first_bank, timing.ppd));
              end
              ppd_expect[i].done = 1'b1;
            end
          end
        end
      end
    end
  endtask

  // Commands that act on the whole rank
  function automatic bit rank_wide(cmd_e cmd);
    return cmd inside {CMD_PREA, CMD_REFAB, CMD_SRE, CMD_SRX, CMD_PDE, CMD_PDX, CMD_MRW, CMD_MRR,
                       CMD_ZQSTART, CMD_ZQLATCH};
  endfunction

  // Two commands that may not share a cycle
  function automatic bit linked(cmd_e cmd_a, logic [MAX_RANKS-1:0] cs_a, int bank_a, bit col_a,
                                cmd_e cmd_b, logic [MAX_RANKS-1:0] cs_b, int bank_b, bit col_b);
    if (col_a && col_b) return 1'b1;
    if ((cs_a & cs_b) == 0) return 1'b0;
    return (bank_a == bank_b) || rank_wide(cmd_a) || rank_wide(cmd_b)
        || (cmd_a inside {CMD_ACT, CMD_REFPB} && cmd_b inside {CMD_ACT, CMD_REFPB})
        || (cmd_a inside {CMD_PRE, CMD_PREA} && cmd_b inside {CMD_PRE, CMD_PREA});
  endfunction

  // The one command a queue entry surely offers now, if the rules leave no doubt
  function automatic bit sure_candidate(int e, output dfi_cmd_t c, output bit col);
    q_entry_t x;
    int       r;
    int       b;
    int       owner;
    c = '0;
    col = 1'b0;
    if (!qm_valid[e] || qm_entry[e].fwd) return 1'b0;
    x = qm_entry[e];
    r = (NUM_RANKS > 1) ? int'(x.rank) : 0;
    b = int'(x.bank);
    if (!(rank_awake[r] && awake_model[r])) return 1'b0;
    for (int m = 0; m < NUM_MAINT; m++) begin
      if (maint_req[m].valid && maint_req[m].cs[r]) return 1'b0;
    end
    owner = bank_owner(r, b);
    if (owner >= 0 && owner != e) return 1'b0;
    c.cs = MAX_RANKS'(1) << r;
    c.bank = BANK_W'(b);
    c.row = x.row;
    if (!bm_open[r][b]) begin
      c.cmd = CMD_ACT;
      return 1'b1;
    end
    if (bm_row[r][b] != int'(x.row)) begin
      if (!x.audio) begin
        if (writes_seen || x.write) return 1'b0;
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          if (qm_older[e][j] && entry_on(j, r, b) && !qm_entry[j].fwd && int'(qm_entry[j].row) == bm_row[r][b]) begin
            return 1'b0;
          end
        end
      end
      c.cmd = CMD_PRE;
      return 1'b1;
    end
    begin
      dp_op_e op;
      cmd_e   cmd;
      bit     bl32;
      bit     half;
      bit     last;
      int     column;
      if (qm_dep[e] != 0) return 1'b0;
      if (limit_mrr(1'b0) || limit_mrr(1'b1)) return 1'b0;
      if (!x.audio) begin
        if (writes_seen || x.write) return 1'b0;
        for (int a = 0; a < QUEUE_DEPTH; a++) begin
          if (qm_valid[a] && qm_entry[a].audio && qm_older[e][a]) return 1'b0;
        end
      end
      if (x.write ? !wslot_ready[x.wslot] : (inflight_full || rm_hold != 0 || landing(e, cycle))) return 1'b0;
      expect_col(e, op, cmd, bl32, half, last, column);
      c.cmd = cmd;
      c.bl32 = bl32;
      col = 1'b1;
      return 1'b1;
    end
  endfunction

  // A candidate that is legal in a free phase and not linked to the decided
  // command must be decided in this cycle as well.
  task automatic check_missed_second();
    int       decided;
    int       first;
    bit       first_col;
    cmd_e     first_cmd;
    decided = 0;
    first = -1;
    for (int s = 0; s < 2; s++) begin
      if (issue[s].valid) begin
        decided++;
        first = s;
      end
    end
    if (dp_cmd.op == DP_FWD) decided++;
    if (decided >= 2 || hold_queue) return;
    first_cmd = (first >= 0) ? issue[first].cmd.cmd : CMD_NOP;
    first_col = (dp_cmd.op != DP_NONE);
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      dfi_cmd_t c;
      bit       col;
      longint   earliest;
      int       len;
      if (!sure_candidate(e, c, col)) continue;
      if (decided == 1 && linked(first_cmd, (first >= 0) ? issue[first].cmd.cs : '0,
                                 (first >= 0) ? int'(issue[first].cmd.bank) : -1, first_col,
                                 c.cmd, c.cs, int'(c.bank), col)) begin
        continue;
      end
      missed_checked++;
      earliest = earliest_no_ca(c);
      len = ca_length(c.cmd);
      for (int q = int'(spill_model); q < NUM_PHASES; q++) begin
        if (first >= 0 && ca_overlaps(q, len, issue[first].phase, ca_length(first_cmd))) continue;
        if (4 * cycle + q >= earliest) begin
          fail($sformatf("%s of entry %0d to bank %0d.%0d legal at phase %0d with a free CA bus, not decided%s",
                         c.cmd.name(), e, rank_index(c.cs), c.bank, q,
                         (decided == 1) ? $sformatf(" beside %s", (first >= 0) ? first_cmd.name() : "FWD") : ""));
          if ($test$plusargs("debug")) dump_state();
          break;
        end
      end
    end
  endtask

  task automatic build_scenario();
    script_mode = 1'b1;
    case (scenario)
      // Masked write and a dependent read in a read group, one write below the mark
      "r2_read": begin
        cfg.wr_high_wm = 4'd2;
        cfg.wr_low_wm = 4'd0;
        set_block(0, 0, 2, 100, 64);
        add(1, 1, 0, 0, 0, 2'b01, 0);
        add(0, 1, 0, 0, 0, 2'b00, 0);
      end
      // Two writes behind older reads while the group is writes
      "r2_write": begin
        cfg.wr_high_wm = 4'd3;
        cfg.wr_low_wm = 4'd1;
        set_block(0, 0, 1, 10, 0);
        set_block(1, 0, 2, 20, 0);
        set_block(2, 0, 3, 30, 0);
        set_block(3, 0, 4, 40, 0);
        set_block(4, 0, 5, 50, 0);
        add(1, 1, 0, 0, 0, 2'b11, 0);
        add(1, 1, 0, 1, 0, 2'b11, 0);
        add(1, 1, 0, 2, 0, 2'b11, 0);
        add(0, 1, 0, 3, 0, 2'b00, 0);
        add(0, 1, 0, 4, 0, 2'b00, 0);
        add(1, 1, 0, 3, 0, 2'b01, 0);
        add(1, 1, 0, 4, 0, 2'b10, 0);
      end
      // An audio read closes a bank while an older hit waits for its column slot
      "r4_pre": begin
        set_block(0, 0, 3, 1, 0);
        set_block(1, 0, 3, 1, 64);
        set_block(2, 0, 3, 2, 0);
        set_block(3, 0, 4, 5, 0);
        for (int i = 0; i < 12; i++) begin
          add(0, 1, 0, 0, 0, 2'b00, 0);
          add(0, 1, 0, 1, 0, 2'b00, 0);
          add(0, i % 2, 1, 2, 0, 2'b00, i % 3);
          add(0, 1, 0, 3, 0, 2'b00, 0);
        end
      end
      // Reads of both burst lengths back to back on one row, then writes
      "r10": begin
        set_block(0, 0, 0, 7, 0);
        set_block(1, 0, 0, 7, 64);
        for (int i = 0; i < 40; i++) begin
          add(0, (i % 4) < 2, 0, i % 2, 0, 2'b00, 0);
        end
        for (int i = 0; i < 40; i++) begin
          add(1, (i % 4) < 2, 0, i % 2, 0, ((i % 4) < 2) ? 2'b11 : 2'b01, 0);
        end
        for (int i = 0; i < 40; i++) begin
          add(0, ((i / 2) % 2) == 0, 0, i % 2, 0, 2'b00, 0);
        end
        for (int i = 0; i < 40; i++) begin
          add(1, ((i / 2) % 2) == 0, 0, i % 2, 0, (((i / 2) % 2) == 0) ? 2'b11 : 2'b01, 0);
        end
      end
      // Forwarded reads among BL32 reads that fill the return path
      "fwd_starve": begin
        cfg.wr_high_wm = 4'd15;
        set_block(0, 0, 0, 7, 0);
        set_block(1, 0, 0, 7, 64);
        set_block(2, 0, 1, 3, 0);
        for (int i = 0; i < 160; i++) begin
          add(0, 1, 0, i % 2, 0, 2'b00, 0);
          if (i % 40 == 3) add(1, 1, 0, 2, 0, 2'b11, 0);
          if (i % 5 == 2 && i % 40 > 3) add(0, (i % 10) < 5, 0, 2, (i % 20) < 10, 2'b00, 0);
        end
      end
      // Writes of a port that the arbiter found urgent, among unbroken audio
      // and best-effort reads that keep the channel in a read group
      "urgent": begin
        cfg.wr_high_wm = 4'd15;
        set_block(0, 0, 0, 7, 0);
        set_block(1, 0, 0, 7, 64);
        set_block(2, 0, 1, 3, 0);
        set_block(3, 0, 2, 5, 0);
        for (int i = 0; i < 400; i++) begin
          add(0, 1, (i % 4) == 1, i % 2, 0, 2'b00, 0);
          if (i % 50 == 10) begin
            add(1, 1, 0, 2, 0, 2'b11, 0);
            script[script.size() - 1].urgent = 1'b1;
          end
          if (i % 50 == 30) begin
            add(1, 1, 0, 3, 0, 2'b01, 0);
            script[script.size() - 1].urgent = 1'b1;
          end
        end
      end
      // A best-effort DRAM read among an unbroken stream of forwarded reads.
      // Its bank holds the row of the previous round open, so the stream
      // starts before the read is ready. The waiting read keeps the channel in a read group, so the
      // write that the stream forwards from stays queued until it ages.
      "fwd_stream": begin
        cfg.wr_high_wm = 4'd15;
        cfg.page_idle = 8'd255;
        set_block(0, 0, 0, 7, 0);
        set_block(1, 0, 0, 7, 64);
        for (int k = 0; k < 8; k++) begin
          set_block(3 + k, 0, 2, 5 + k, 0);
          add(0, 1, 0, 3 + k, 0, 2'b00, 80);
          script[script.size() - 1].watch = 1'b1;
          add(1, 1, 0, 0, 0, 2'b11, 0);
          add(1, 1, 0, 1, 0, 2'b11, 0);
          for (int i = 0; i < 96; i++) begin
            add(0, 0, 0, (i / 2) % 2, i % 2, 2'b00, 1);
          end
        end
      end
      // A DRAM read, then a limit-class MRR, each among an unbroken stream of
      // forwarded reads of rank 0. With no read to keep a read group, the
      // writes issue, so every read of the MRR round follows a new write to
      // one of four blocks. The MRR goes to each rank in turn.
      "fwd_hold": begin
        cfg.wr_high_wm = 4'd15;
        cfg.page_idle = 8'd255;
        set_block(0, 0, 0, 7, 0);
        set_block(1, 0, 0, 7, 64);
        set_block(2, 0, 0, 7, 128);
        set_block(3, 0, 0, 7, 192);
        for (int k = 0; k < 6; k++) begin
          // Read of another row among forwards
          set_block(4 + k, 0, 2, 5 + k, 0);
          add(0, 1, 0, 4 + k, 0, 2'b00, 80);
          script[script.size() - 1].watch = 1'b1;
          add(1, 1, 0, 0, 0, 2'b11, 0);
          add(1, 1, 0, 1, 0, 2'b11, 0);
          for (int i = 0; i < 96; i++) begin
            add(0, 0, 0, (i / 2) % 2, i % 2, 2'b00, 0);
          end

          // Temperature read at the limit class, raised once the forwards run
          for (int i = 0; i < 64; i++) begin
            if (i == 12) add_action(-1, 1'b1, MAINT_INIT, CMD_MRR, k % NUM_RANKS, 0, MPRI_LIMIT, 0);
            add(1, 1, 0, i % 4, 0, 2'b11, (i == 0) ? 80 : 0);
            add(0, 1, 0, i % 4, 0, 2'b00, 0);
          end
        end
      end
      // A limit-class MRR of rank 1 among back-to-back audio reads of rank 0.
      // A best-effort read leaves a row of rank 1 open, so the MRR closes the
      // rank first.
      "mrr_audio": begin
        cfg.page_idle = 8'd255;
        for (int b = 0; b < NUM_BANKS; b++) begin
          set_block(b, 0, b, 3, 0);
        end
        set_block(NUM_BANKS, NUM_RANKS - 1, 2, 9, 0);
        for (int k = 0; k < 6; k++) begin
          add(0, 1, 0, NUM_BANKS, 0, 2'b00, 40);
          for (int i = 0; i < 96; i++) begin
            if (i == 24) begin
              add_action(-1, 1'b1, MAINT_REFRESH, CMD_MRR, NUM_RANKS - 1, 0, MPRI_LIMIT, 0);
            end
            add(0, 1, 1, i % NUM_BANKS, 0, 2'b00, 0);
          end
        end
      end
      // A maintenance PRE and a queue PRE of another bank of one rank, both
      // legal in one cycle, in either priority order
      "ppd_pair": begin
        cfg.page_idle = 8'd255;
        for (int k = 0; k < 8; k++) begin
          int          rank;
          int          bank_a;
          int          bank_b;
          maint_prio_e prio;
          rank = (NUM_RANKS > 1) ? k / 4 : 0;
          bank_a = 2 * (k % 4);
          bank_b = bank_a + 1;
          prio = (k % 2 == 0) ? MPRI_DRAIN : MPRI_POSTPONED;
          set_block(3 * k, rank, bank_a, 10, 0);
          set_block(3 * k + 1, rank, bank_b, 20, 0);
          set_block(3 * k + 2, rank, bank_b, 30, 0);
          add(0, 1, 0, 3 * k, 0, 2'b00, 40);
          add(0, 1, 0, 3 * k + 1, 0, 2'b00, 0);
          add(0, 1, 0, 3 * k + 2, 0, 2'b00, 40);
          add_action(-1, 1'b1, MAINT_FREQ, CMD_PRE, rank, bank_a, prio, 0);
          script[script.size() - 1].ppd = 1'b1;
          if (prio == MPRI_DRAIN) expect_ppd(rank, bank_a, bank_b);
          else expect_ppd(rank, bank_b, bank_a);
        end
      end
      // Commands to the two ranks that share no constraint, released together
      // from a queue hold
      "rank_pair": begin
        cfg.page_idle = 8'd255;

        // Precharge both ranks, same bank
        for (int k = 0; k < 4; k++) begin
          int older;
          older = k % 2;
          set_block(8 * k, 0, k, 1, 0);
          set_block(8 * k + 1, 1, k, 1, 0);
          set_block(8 * k + 2, 0, k, 2, 0);
          set_block(8 * k + 3, 1, k, 2, 0);
          add(0, 1, 0, 8 * k, 0, 2'b00, 30);
          add(0, 1, 0, 8 * k + 1, 0, 2'b00, 0);
          add_action(1, 1'b0, 0, CMD_NOP, 0, 0, MPRI_ENTRY, 30);
          add(0, 1, 0, 8 * k + 2 + older, 0, 2'b00, 0);
          add(0, 1, 0, 8 * k + 3 - older, 0, 2'b00, 0);
          add_action(0, 1'b0, 0, CMD_NOP, 0, 0, MPRI_ENTRY, 0);
          script[script.size() - 1].pair = 1'b1;
          expect_pair(CMD_PRE, older, k, CMD_PRE, 1 - older, k);
        end

        // Precharge one rank and activate the same bank of the other
        for (int k = 4; k < 6; k++) begin
          int pre_rank;
          pre_rank = k % 2;
          set_block(8 * k, pre_rank, k, 1, 0);
          set_block(8 * k + 1, pre_rank, k, 2, 0);
          set_block(8 * k + 2, 1 - pre_rank, k, 7, 0);
          add(0, 1, 0, 8 * k, 0, 2'b00, 30);
          add_action(1, 1'b0, 0, CMD_NOP, 0, 0, MPRI_ENTRY, 30);
          add(0, 1, 0, 8 * k + 1, 0, 2'b00, 0);
          add(0, 1, 0, 8 * k + 2, 0, 2'b00, 0);
          add_action(0, 1'b0, 0, CMD_NOP, 0, 0, MPRI_ENTRY, 0);
          script[script.size() - 1].pair = 1'b1;
          expect_pair(CMD_PRE, pre_rank, k, CMD_ACT, 1 - pre_rank, k);
        end

        // Refresh one bank of one rank while the other rank activates it
        for (int k = 6; k < 8; k++) begin
          int ref_rank;
          ref_rank = k % 2;
          set_block(8 * k, 1 - ref_rank, k, 3, 0);
          add_action(1, 1'b0, 0, CMD_NOP, 0, 0, MPRI_ENTRY, 30);
          add(0, 1, 0, 8 * k, 0, 2'b00, 0);
          add_action(0, 1'b1, MAINT_REFRESH, CMD_REFPB, ref_rank, k, MPRI_LIMIT, 0);
          script[script.size() - 1].pair = 1'b1;
          expect_pair(CMD_REFPB, ref_rank, k, CMD_ACT, 1 - ref_rank, k);
        end
        add(0, 1, 0, 0, 0, 2'b00, 30);
      end
      // A refresh closes an open bank, then the same row is read again with
      // nothing else queued for the bank
      "refresh_close": begin
        cfg.page_idle = 8'd40;
        page_watch = 1'b1;
        page_rank = NUM_RANKS - 1;
        page_bank = 5;
        page_rounds = 4;
        set_block(0, page_rank, page_bank, 10, 0);
        for (int k = 0; k < page_rounds; k++) begin
          add(0, 1, 0, 0, 0, 2'b00, 0);
          add_action(-1, 1'b1, MAINT_REFRESH, CMD_REFPB, page_rank, page_bank, MPRI_LIMIT, 15);
          add(0, 1, 0, 0, 0, 2'b00, 40);
          add_action(-1, 1'b0, 0, CMD_NOP, 0, 0, MPRI_ENTRY, 100);
        end
      end
      default: script_mode = 1'b0;
    endcase
    if (script_mode && script.size() > 0) script_wait = script[0].gap;
  endtask

  // Read the run settings
  task automatic configure();
    int value;
    if (!$value$plusargs("name=%s", test_name)) test_name = "sched";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("timing=%s", timing_name)) timing_name = "nominal";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 3000;
    if (!$value$plusargs("admit=%d", admit_pct)) admit_pct = 50;
    if (!$value$plusargs("writes=%d", write_pct)) write_pct = 35;
    if (!$value$plusargs("audio=%d", audio_pct)) audio_pct = 10;
    if (!$value$plusargs("len64=%d", len64_pct)) len64_pct = 60;
    if (!$value$plusargs("masked=%d", masked_pct)) masked_pct = 25;
    if (!$value$plusargs("inflight=%d", inflight_pct)) inflight_pct = 5;
    if (!$value$plusargs("fwd=%d", fwd_pct)) fwd_pct = 80;
    if (!$value$plusargs("banks=%d", num_banks_used)) num_banks_used = 4;
    if (!$value$plusargs("rows=%d", num_rows_used)) num_rows_used = 3;
    if (!$value$plusargs("blocks=%d", num_blocks_used)) num_blocks_used = 16;
    if (!$value$plusargs("require=%s", require)) require = "";
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("fwd_bound=%d", fwd_bound)) fwd_bound = 0;
    if (!$value$plusargs("urgent_bound=%d", urgent_bound)) urgent_bound = 0;
    if (!$value$plusargs("read_bound=%d", read_bound)) read_bound = 0;
    if (!$value$plusargs("request_bound=%d", maint_bound)) maint_bound = 0;
    if (!$value$plusargs("urgent=%d", urgent_pct)) urgent_pct = 0;
    fwd_throttle = $test$plusargs("fwd_throttle");
    maint_on = $test$plusargs("maint");
    cfg = CTRL_CFG_DEFAULT;
    if ($value$plusargs("high=%d", value)) cfg.wr_high_wm = 4'(value);
    if ($value$plusargs("low=%d", value)) cfg.wr_low_wm = 4'(value);
    if ($value$plusargs("idle=%d", value)) cfg.page_idle = 8'(value);
    if ($value$plusargs("age=%d", value)) cfg.age_limit = 8'(value);
    case (timing_name)
      "min": timing = timing_min();
      "max": timing = timing_max();
      "random": timing = timing_random();
      "r4": begin
        timing = TIMING_DEFAULT;
        timing.rcd = 4;
        timing.rppb = 4;
        timing.rpab = 4;
        timing.rrd = 4;
        timing.ras = 8;
        timing.rc = 12;
        timing.faw = 16;
        timing.rtp = 4;
        timing.ccd = 8;
      end
      "r10": begin
        timing = TIMING_DEFAULT;
        timing.ccd = 8;
      end
      default: timing = TIMING_DEFAULT;
    endcase
    if ($value$plusargs("ppd=%d", value)) timing.ppd = T_PPD_W'(value);
    make_blocks();
    build_scenario();
    $display("%s: scenario %s, timing %s, %0d ranks, %0d cycles", test_name, scenario, timing_name,
             NUM_RANKS, cycles);
  endtask

  // Required constraints met at exactly their minimum
  task automatic check_required();
    string names[$];
    string word;
    word = "";
    for (int i = 0; i <= require.len(); i++) begin
      if (i == require.len() || require[i] == ",") begin
        if (word != "") names.push_back(word);
        word = "";
      end else begin
        word = {word, require.substr(i, i)};
      end
    end
    foreach (names[n]) begin
      bit found;
      found = 1'b0;
      if (names[n] == "pre_hit") begin
        found = 1'b1;
        $display("%s: %0d PRE commands closed a row with a queued hit", test_name, pre_with_hit);
        if (pre_with_hit == 0) fail("no PRE while a hit was queued");
      end
      if (names[n] == "bypass") begin
        found = 1'b1;
        $display("%s: %0d admissions met an ACT or PRE to their bank in the same cycle", test_name,
                 same_cycle_admissions);
        if (same_cycle_admissions == 0) fail("no admission met a command to its bank");
      end
      if (names[n] == "rank_pairs") begin
        found = 1'b1;
        $display("%s: %0d expected pairs decided in one cycle", test_name, rank_pairs);
        if (rank_pairs == 0) fail("no pair of commands was decided in one cycle");
      end
      if (names[n] == "ppd_order") begin
        found = 1'b1;
        $display("%s: %0d precharge pairs placed in priority order", test_name, ppd_expect.size());
        if (ppd_expect.size() == 0) fail("no precharge pair was placed");
      end
      if (names[n] == "bl_pairs") begin
        found = 1'b1;
        for (int a = 0; a < 2; a++) begin
          for (int b = 0; b < 2; b++) begin
            $display("%s: ccd from BL%0d to BL%0d met exactly %0d times", test_name, a ? 32 : 16,
                     b ? 32 : 16, dfi_hist.ccd_exact[a][b]);
            if (dfi_hist.ccd_exact[a][b] == 0) fail($sformatf("ccd BL%0d to BL%0d never at its minimum",
                                                              a ? 32 : 16, b ? 32 : 16));
          end
        end
      end
      for (int c = 0; c < C_COUNT; c++) begin
        if (names[n].toupper() == constraint_name(c).substr(2, constraint_name(c).len() - 1)) begin
          found = 1'b1;
          $display("%s: %s met exactly %0d times", test_name, names[n], dfi_hist.exact[c]);
          if (dfi_hist.exact[c] == 0) fail($sformatf("%s never met at its minimum", names[n]));
        end
      end
      if (!found) fail($sformatf("unknown constraint %s", names[n]));
    end
  endtask

  // Main loop
  initial begin
    bit       next_valid;
    int       next_idx;
    q_entry_t next_entry;
    bit       draining;
    longint   drain_start;

    configure();
    errors = 0;
    issued = 0;
    retired = 0;
    admitted = 0;
    pre_with_hit = 0;
    same_cycle_admissions = 0;
    missed_checked = 0;
    rank_pairs = 0;
    cycle = 0;
    writes_seen = 1'b0;
    spill_model = '0;
    spill_prev = '0;
    idle_prev = 1'b0;
    prev_queue_empty = 1'b1;
    prev_audio_queued = 1'b0;
    power_state = 0;
    freq_state = 0;
    init_state = 0;
    hold_next = 1'b0;
    mm_zq_cs = '0;
    for (int i = 0; i < PIPE; i++) begin
      issue_pipe[i][0] = '0;
      issue_pipe[i][1] = '0;
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      qm_valid[e] = 1'b0;
      qm_dep[e] = '0;
      qm_older[e] = '0;
      qm_half_sent[e] = 1'b0;
    end
    for (int s = 0; s < WDB_SLOTS; s++) begin
      slot_used[s] = 1'b0;
      slot_ready_at[s] = 0;
    end
    for (int i = 0; i < NUM_BLOCKS; i++) begin
      land_until[i] = '{-1, -1};
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      awake_model[r] = (r < NUM_RANKS);
      awake_sre[r] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bm_open[r][b] = 1'b0;
        bm_row[r][b] = 0;
      end
    end
    for (int m = 0; m < NUM_MAINT; m++) begin
      mm_req[m] = '0;
      mm_since[m] = 0;
    end
    dec_hist = new(timing, NUM_RANKS);
    dfi_hist = new(timing, NUM_RANKS);
    clear_return_model();
    fwd_done = 0;
    fwd_longest = 0;
    urgent_done = 0;
    urgent_longest = 0;
    read_longest = 0;
    maint_longest = 0;
    traffic_on = 1'b0;
    draining = 1'b0;
    drain_start = 0;
    force_admit = 1'b0;

    q_valid = '0;
    q_entry = '0;
    q_dep = '0;
    q_older = '0;
    new_valid = 1'b0;
    new_idx = '0;
    new_entry = '0;
    wslot_ready = '0;
    inflight_full = 1'b0;
    fwd_ready = 1'b1;
    hold_queue = 1'b0;
    rank_awake = '0;
    maint_req = '0;
    timing_load = 1'b0;

    // Reset, then load the timing set
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    timing_load <= 1'b1;
    @(posedge i_clk);
    timing_load <= 1'b0;
    for (int r = 0; r < MAX_RANKS; r++) rank_awake[r] <= (r < NUM_RANKS);
    @(posedge i_clk);
    if (timing_out != timing) fail("the timing unit did not take the timing set");
    traffic_on = 1'b1;

    forever begin
      @(posedge i_clk);
      if (reset_at > 0 && cycle == reset_at) begin
        reset_in_traffic();
        cycle++;
        continue;
      end

      // Check and apply the decisions of the cycle that ends here
      check_decision();
      check_dfi();
      snapshot();
      apply_decision();
      step_maintenance();
      check_watchdog();

      // Stop traffic at the end and wait for the queue to drain
      if (!draining && (cycle >= cycles || (script_mode && script.size() == 0))) begin
        draining = 1'b1;
        traffic_on = 1'b0;
        drain_start = cycle;
        $display("%s: cycle %0d, draining the queue", test_name, cycle);
      end
      if (draining) begin
        bit empty;
        empty = 1'b1;
        for (int e = 0; e < QUEUE_DEPTH; e++) empty &= !qm_valid[e];
        if (empty && cycle - drain_start > 4 * PIPE) break;
        if (cycle - drain_start > watchdog) begin
          fail("queue did not drain");
          break;
        end
      end

      choose_admission(next_valid, next_idx, next_entry);

      // Drive the queue and datapath for the next cycle
      new_valid <= next_valid;
      new_idx <= QIDX_W'(next_idx);
      new_entry <= next_entry;
      new_watch <= chosen_watch;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        q_valid[e] <= qm_valid[e];
        q_entry[e] <= qm_entry[e];
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          q_dep[e][j] <= qm_dep[e][j];
          q_older[e][j] <= qm_older[e][j];
        end
      end
      refresh_slots();
      if (next_valid && next_entry.write) slot_used[next_entry.wslot] = 1'b1;
      for (int s = 0; s < WDB_SLOTS; s++) begin
        wslot_ready[s] <= slot_used[s] && (cycle + 1 >= slot_ready_at[s])
            && !(next_valid && next_entry.write && next_entry.wslot == WSLOT_W'(s));
      end
      if ($urandom_range(0, 99) < inflight_pct) inflight_full <= !inflight_full;
      else if (inflight_full && $urandom_range(0, 3) == 0) inflight_full <= 1'b0;
      // Throttle forwards as the datapath does, by the beats still to return
      fwd_ready <= ($urandom_range(0, 99) < fwd_pct)
          && (!fwd_throttle || rm_beat_ready.size() <= FWD_READY_BEATS);
      hold_queue <= hold_next;
      for (int m = 0; m < NUM_MAINT; m++) maint_req[m] <= mm_req[m];
      for (int r = 0; r < MAX_RANKS; r++) rank_awake[r] <= awake_model[r];

      cycle++;
      if (cycle % 5000 == 0) begin
        $display("%s: cycle %0d, %0d admitted, %0d retired, %0d commands", test_name, cycle, admitted,
                 retired, issued);
      end
    end

    check_required();
    foreach (ppd_expect[i]) begin
      if (!ppd_expect[i].done) fail($sformatf("precharge pair %0d of rank %0d did not complete", i, ppd_expect[i].rank));
    end
    if (pair_expect.size() > 0) fail("expected pairs left unchecked");
    if (page_watch) begin
      $display("%s: %0d refresh closes and %0d page closes of the watched bank", test_name,
               refresh_closes, page_closes);
      if (refresh_closes != page_rounds) fail("a refresh did not close the watched bank");
      if (page_closes != page_rounds) fail("the watched bank was not closed after its idle time");
    end
    $display("%s: %0d candidates checked beside the cycle's decision", test_name, missed_checked);
    foreach (prev_checked[kind]) begin
      $display("%s: %0d %s checked against the idle cycle before", test_name, prev_checked[kind], kind.name());
    end
    $display("%s: %0d forwards returned, longest %0d cycles from decision to last beat", test_name,
             fwd_done, fwd_longest);
    $display("%s: %0d urgent entries done, longest wait %0d cycles", test_name, urgent_done,
             urgent_longest);
    $display("%s: longest wait of a watched entry %0d cycles", test_name, read_longest);
    $display("%s: longest wait of a maintenance request %0d cycles", test_name, maint_longest);
    if (fwd_bound > 0 && rm_beat_start.size() > 0) fail("forward beats left on the return path");
    $display("%s: %0d admitted, %0d retired, %0d commands, %0d errors", test_name, admitted, retired,
             issued, errors);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $error("%s failed with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
