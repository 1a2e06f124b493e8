// Bank state against the issued command stream

module bsl_sched_bank_formal
  import bsl_pkg::*;
  import bsl_sched_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,

  // Settings
  input ctrl_cfg_t                             cfg,
  input logic        [T_WRDATA_W-1:0]          wrdata,

  // Admission, reduced to two banks, two rows and two columns
  input logic                                  admit_valid,
  input logic                                  admit_write,
  input logic                                  admit_len64,
  input logic                                  admit_audio,
  input logic                                  admit_urgent,
  input logic        [PORT_W-1:0]              admit_port,
  input logic        [1:0]                     admit_half_full,
  input logic                                  admit_half,
  input logic                                  admit_col,
  input logic                                  admit_bank,
  input logic                                  admit_row,
  input logic                                  admit_wslot,

  // Timing, datapath and maintenance
  input rank_legal_t [MAX_RANKS-1:0]           legal,
  input logic        [WDB_SLOTS-1:0]           wslot_ready,
  input logic                                  inflight_full,
  input logic                                  fwd_ready,
  input logic                                  hold_queue,
  input logic        [MAX_RANKS-1:0]           rank_awake,
  input maint_req_t  [NUM_MAINT-1:0]           maint_req
);

  localparam int NUM_RANKS = 1;
  localparam int NUM_SLOTS = 2;

  // Any address map gives every entry some rank, bank and row, so the proof
  // cuts the decoder's outputs and the map matters only in the simulator.
  // Under the default map a piece address holds the column from bit 0, the
  // bank from bit 6 and the row from bit 9.
  localparam addr_map_t AMAP = default_addr_map(1, NUM_RANKS);
  localparam int BANK_BIT = 6;
  localparam int ROW_BIT = 9;

  typedef logic [MAX_RANKS-1:0][NUM_BANKS-1:0] open_map_t;
  typedef logic [MAX_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0] row_map_t;

  logic         [QIDX_W:0]                              free_count;
  logic         [QIDX_W:0]                              audio_count;
  logic                                                 new_valid;
  logic         [QIDX_W-1:0]                            new_idx;
  q_entry_t                                             new_entry;
  logic         [QUEUE_DEPTH-1:0]                       q_valid;
  q_entry_t     [QUEUE_DEPTH-1:0]                       q_entry;
  logic         [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0]      q_dep;
  logic         [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0]      q_older;
  logic                                                 retire_valid;
  logic         [QIDX_W-1:0]                            retire_idx;
  issue_t       [NUM_SLOTS-1:0]                         issue;
  dp_cmd_t                                              dp_cmd;
  logic         [NUM_MAINT-1:0]                         maint_ack;
  chan_status_t                                         status;
  logic         [MAX_RANKS-1:0][NUM_BANKS-1:0]          bank_queued;
  dfi_cmd_t     [NUM_PHASES-1:0]                        dfi_cmd;

  admit_t                                               admit;
  open_map_t                                            open_r;
  row_map_t                                             row_r;
  open_map_t                                            mid_open;
  row_map_t                                             mid_row;
  open_map_t                                            open_nxt;
  row_map_t                                             row_nxt;
  logic                                                 early;
  logic         [NUM_SLOTS-1:0]                         slot_ok;
  logic         [QUEUE_DEPTH-1:0]                       entry_ok;
  logic                                                 range_ok;
  logic                                                 pick_ok;

  // Build the admitted piece
  always_comb begin
    admit = '0;
    admit.piece.write = admit_write;
    admit.piece.len64 = admit_len64;
    admit.piece.audio = admit_audio;
    admit.piece.urgent = admit_urgent;
    admit.piece.port = admit_port;
    admit.piece.half_full = admit_half_full;
    admit.piece.addr[0] = admit_half;
    admit.piece.addr[1] = admit_col;
    admit.piece.addr[BANK_BIT] = admit_bank;
    admit.piece.addr[ROW_BIT] = admit_row;
    admit.wslot = WSLOT_W'(admit_wslot);
  end

  bsl_cmd_queue #(
    .NUM_RANKS(NUM_RANKS)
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

  // Apply one command to the device's bank state
  function automatic open_map_t opened(input dfi_cmd_t cmd, input open_map_t open);
    opened = open;
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (cmd.cs[r]) begin
        case (cmd.cmd)
          CMD_ACT: opened[r][cmd.bank] = 1'b1;
          CMD_PRE: opened[r][cmd.bank] = 1'b0;
          CMD_PREA: opened[r] = '0;
          default: begin
          end
        endcase
      end
    end
  endfunction

  function automatic row_map_t activated(input dfi_cmd_t cmd, input row_map_t row);
    activated = row;
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (cmd.cs[r] && (cmd.cmd == CMD_ACT)) begin
        activated[r][cmd.bank] = cmd.row;
      end
    end
  endfunction

  // Check one command against the device's bank state
  function automatic logic legal_for(input dfi_cmd_t cmd,
                                     input open_map_t open,
                                     input row_map_t row);
    logic ok;
    ok = 1'b1;
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (cmd.cs[r]) begin
        if (cmd.cmd inside {CMD_ACT, CMD_REFPB}) begin
          ok = ok && !open[r][cmd.bank];
        end
        if (cmd.cmd inside {CMD_RD, CMD_WR, CMD_MWR}) begin
          ok = ok && open[r][cmd.bank] && (row[r][cmd.bank] == cmd.row);
        end
        if (cmd.cmd inside {CMD_REFAB, CMD_SRE, CMD_PDE, CMD_MRW, CMD_MRR}) begin
          ok = ok && (open[r] == '0);
        end
      end
    end
    return ok;
  endfunction

  // Follow the issued commands in phase order
  always_comb begin
    early = issue[1].valid && (!issue[0].valid || (issue[1].phase < issue[0].phase));
    mid_open = open_r;
    mid_row = row_r;
    if (early) begin
      mid_open = opened(issue[1].cmd, open_r);
      mid_row = activated(issue[1].cmd, row_r);
    end else if (issue[0].valid) begin
      mid_open = opened(issue[0].cmd, open_r);
      mid_row = activated(issue[0].cmd, row_r);
    end
    open_nxt = mid_open;
    row_nxt = mid_row;
    if (early && issue[0].valid) begin
      open_nxt = opened(issue[0].cmd, mid_open);
      row_nxt = activated(issue[0].cmd, mid_row);
    end else if (!early && issue[1].valid) begin
      open_nxt = opened(issue[1].cmd, mid_open);
      row_nxt = activated(issue[1].cmd, mid_row);
    end
    slot_ok[0] = !issue[0].valid || (early ? legal_for(issue[0].cmd, mid_open, mid_row)
        : legal_for(issue[0].cmd, open_r, row_r));
    slot_ok[1] = !issue[1].valid || (early ? legal_for(issue[1].cmd, open_r, row_r)
        : legal_for(issue[1].cmd, mid_open, mid_row));
  end

  // Compare every queued entry's flags with the bank it addresses.
  // The scheduler keeps per-entry row match and hit flags of its own, and
  // they must follow the bank state for the column check to hold. Its
  // one-hot bank codes and bank pairs must follow the entries' banks.
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      logic [BANK_W-1:0] bank;
      logic              match;
      bank = q_entry[e].bank;
      match = (row_r[0][bank] == q_entry[e].row);
      entry_ok[e] = !q_valid[e] || ((u_sched.u_entry.row_match_r[e] == match)
          && (u_sched.u_entry.hit_r[e] == (match && open_r[0][bank]))
          && (u_sched.u_entry.bank_code_r[e] == (MAX_RANKS * NUM_BANKS)'(NUM_BANKS'(1) << bank)));
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (q_valid[e] && q_valid[j]) begin
          entry_ok[e] &= (u_sched.u_entry.same_bank_r[e][j] == (q_entry[j].bank == bank));
        end
      end
    end
  end

  // Check that queued entries and open rows stay within the admitted range.
  // The property does not need this, but stating it saves the prover from
  // finding it bit by bit for every entry and bank.
  always_comb begin
    range_ok = 1'b1;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (q_valid[e] && !((q_entry[e].rank == '0) && (q_entry[e].bank < BANK_W'(2))
          && (q_entry[e].row < ROW_W'(2)))) begin
        range_ok = 1'b0;
      end
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (row_r[r][b] >= ROW_W'(2)) range_ok = 1'b0;
      end
    end
  end

  // Keep to the arbiter's rule
  bsl_queue_rules_formal u_rules (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_admit_valid(admit_valid),
    .i_q_valid    (q_valid),
    .i_q_dep      (q_dep),
    .i_q_older    (q_older),
    .o_order_ok   (),
    .o_dep_ok     ()
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_r <= '0;
      row_r <= '0;
    end else begin
      open_r <= open_nxt;
      row_r <= row_nxt;
    end
  end

  // Keep the decoded admission to rank 0, two banks and two rows. The proof
  // cuts the decoder's outputs, and these are the values that the default
  // map gives the admitted address bits.
  always_comb begin
    if (rst_n) begin
      assume (u_queue.new_rank == '0);
      assume (u_queue.new_bank < BANK_W'(2));
      assume (u_queue.new_row < ROW_W'(2));
    end
  end

  // Take the pick facts that the pick proof shows. The proof cuts the
  // pick's decisions, so any decision that keeps to them is checked.
  bsl_pick_rules_formal u_pick_rules (
    .i_cand   (u_sched.cand),
    .i_first  (u_sched.first),
    .i_second (u_sched.second),
    .i_link   (u_sched.u_pick.link),
    .o_pick_ok(pick_ok)
  );

  always_comb begin
    if (rst_n) assume (pick_ok);
  end

  // Check every issued command and the reported closed ranks
`ifdef FORMAL
  // Give the prover one property, so that every part of it holds in each
  // of its frames
  always_comb begin
    if (rst_n) begin
      assert (slot_ok[0] && slot_ok[1] && (status.banks_closed[0] == (open_r[0] == '0))
          && (u_sched.u_bank.open_r == open_r) && (u_sched.u_bank.row_r == row_r)
          && (entry_ok == '1) && range_ok);
    end
  end
`else
  f_bank_state :
  assert property (@(posedge clk) disable iff (!rst_n) slot_ok == '1);

  f_banks_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      status.banks_closed[0] == (open_r[0] == '0));

  f_bank_registers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_sched.u_bank.open_r == open_r) && (u_sched.u_bank.row_r == row_r));

  f_entry_flags :
  assert property (@(posedge clk) disable iff (!rst_n) entry_ok == '1);

  f_admitted_range :
  assert property (@(posedge clk) disable iff (!rst_n) range_ok);
`endif

endmodule
