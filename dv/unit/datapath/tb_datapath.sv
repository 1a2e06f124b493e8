// Datapath unit testbench

module tb_datapath;

  import bsl_pkg::*;
  import bsl_axi_pkg::*;

  localparam int NUM_RANKS = 2;
  localparam int FWD_BEATS = 8;
  localparam int WRDATA_MIN = 4;
  localparam int RDDATA_MIN = 4;
  localparam int MAX_ERRORS = 20;
  localparam int DRAIN_LIMIT = 5000;
  localparam int OPEN_WRITES = 14;
  localparam int FWD_PENDING = 8;

  typedef struct {
    dp_op_e op;
    bit     bl32;
    bit     half;
    bit     last;
  } wcmd_t;

  typedef struct {
    logic [PHASE_DATA_W-1:0] data;
    logic [3:0]              mask;
  } wphase_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    bit                    fwd;
  } rbeat_t;

  typedef struct {
    logic [RANK_W-1:0]    rank;
    logic [MR_DATA_W-1:0] data;
  } mrr_t;

  typedef struct {
    int                 slot;
    bit                 bl32;
    bit                 half;
    logic [PORT_W-1:0]  port;
    logic [RSLOT_W-1:0] rslot;
    int                 admit_cyc;
  } fwd_job_t;

  typedef struct {
    int cyc;
    int slot;
    int beat;
  } beat_write_t;

  typedef enum int {
    RUN,
    DRAIN,
    SETTLE,
    FINISHED
  } stage_e;

  // Clock and DUT
  logic                      clk = 1'b0;
  logic                      rst_n;
  timing_t                   timing;
  logic                      wdb_free_valid;
  logic      [WSLOT_W-1:0]   wdb_free_slot;
  logic                      wdb_alloc;
  wdb_write_t                wdb_write;
  logic      [WDB_SLOTS-1:0] wslot_ready;
  logic                      new_valid;
  q_entry_t                  new_entry;
  dp_cmd_t                   dp_cmd;
  logic                      inflight_full;
  logic                      fwd_ready;
  logic                      inflight_empty;
  logic                      wdb_empty;
  logic                      wdata_empty;
  logic      [MAX_RANKS-1:0] rank_busy;
  logic      [NUM_PHASES-1:0] wrdata_en;
  logic      [DFI_DATA_W-1:0] wrdata;
  logic      [DFI_MASK_W-1:0] wrdata_mask;
  logic      [NUM_PHASES-1:0] rddata_valid;
  logic      [DFI_DATA_W-1:0] rddata;
  rret_t                     rret;
  mrr_data_t                 mrr;

  always #5 clk = ~clk;

  bsl_datapath #(
    .NUM_RANKS(NUM_RANKS)
  ) u_dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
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
    .o_dfi_wrdata_en   (wrdata_en),
    .o_dfi_wrdata      (wrdata),
    .o_dfi_wrdata_mask (wrdata_mask),
    .i_dfi_rddata_valid(rddata_valid),
    .i_dfi_rddata      (rddata),
    .o_rret            (rret),
    .o_mrr             (mrr)
  );

  // Settings
  string                 test_name;
  string                 mode;
  int                    wrdata_tck;
  int                    rddata_tck;
  int                    run_cycles;
  int                    pct_alloc;
  int                    pct_len64;
  int                    pct_partial;
  int                    pct_write;
  int                    pct_read;
  int                    pct_mrr;
  int                    pct_fwd_admit;
  int                    pct_fwd;
  int                    pct_noise;
  int                    pct_gap;
  int                    pct_earliest;
  int                    beat_delay;
  int                    prefill;
  bit                    fwd_reserve;
  int                    reset_cycles[$];

  // Progress
  stage_e                stage;
  int                    cyc;
  int                    stage_cyc;
  int                    errors;
  int                    reset_left;
  bit                    rst_prev;

  // Write data buffer as written by the arbiter
  logic [AXI_DATA_W-1:0] slot_data   [WDB_SLOTS][BEATS_PER_SLOT];
  logic [AXI_STRB_W-1:0] slot_strb   [WDB_SLOTS][BEATS_PER_SLOT];
  bit                    slot_alloc  [WDB_SLOTS];
  int                    slot_admit  [WDB_SLOTS];
  int                    slot_beats  [WDB_SLOTS];
  int                    slot_written[WDB_SLOTS];
  int                    slot_wr_cyc [WDB_SLOTS];
  bit                    slot_len64  [WDB_SLOTS];
  bit                    slot_half   [WDB_SLOTS];
  wcmd_t                 slot_cmd    [WDB_SLOTS][2];
  int                    slot_ncmd   [WDB_SLOTS];
  int                    slot_next   [WDB_SLOTS];
  int                    slot_fwd    [WDB_SLOTS];
  int                    slot_last   [WDB_SLOTS];
  int                    alloc_order [$];

  // Arbiter
  beat_write_t           beat_queue  [$];
  int                    next_alloc_cyc;
  int                    admit_cyc;
  int                    admit_slot;

  // Scheduler
  fwd_job_t              fwd_jobs    [$];
  int                    wr_next_tck;
  int                    rd_next_tck;
  bit                    rslot_busy  [MAX_PORTS][2**RSLOT_W];
  int                    beats_left  [int];

  // PHY and expected results
  wphase_t               exp_wr      [int];
  logic [PHASE_DATA_W-1:0] rd_words  [int];
  rbeat_t                exp_rret    [int];
  mrr_t                  exp_mrr     [$];
  int                    inflight;
  int                    fwd_reserved;
  int                    mrr_retire;

  // Data in flight per rank: reads waiting for data, and the cycle of the
  // last write data phase
  int                    rank_reads  [MAX_RANKS];
  int                    mrr_retire_rank[MAX_RANKS];
  int                    write_end   [MAX_RANKS];
  int                    read_rank   [int];

  // Statistics
  int                    n_wr;
  int                    n_mwr;
  int                    n_rd;
  int                    n_mrr;
  int                    n_fwd;
  int                    n_wr_phases;
  int                    n_rret;
  int                    n_full;
  int                    n_fwd_wait;
  int                    n_fwd_blocked;
  int                    n_wdata_rise;
  int                    n_rank_alone;
  int                    wr_window_first;
  int                    wr_window_last;
  int                    wr_window_count;
  int                    rd_window_first;
  int                    rd_window_last;
  int                    rd_window_count;
  bit                    measure_wr;
  bit                    measure_rd;

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_beat();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic int rret_key(int port, int rslot, int beat);
    return (port * (2 ** RSLOT_W) + rslot) * BEATS_PER_SLOT + beat;
  endfunction

  function automatic int read_key(int port, int rslot);
    return port * (2 ** RSLOT_W) + rslot;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Configure the test
  task automatic configure();
    if (!$value$plusargs("name=%s", test_name)) test_name = "datapath";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    wrdata_tck = urange(WRDATA_MIN, 2 ** T_WRDATA_W - 1);
    rddata_tck = urange(RDDATA_MIN, 2 ** T_RDDATA_W - 1);
    run_cycles = 6000;
    pct_alloc = 60;
    pct_len64 = 60;
    pct_partial = 35;
    pct_write = 50;
    pct_read = 40;
    pct_mrr = 3;
    pct_fwd_admit = 15;
    pct_fwd = 50;
    pct_noise = 20;
    pct_gap = 25;
    pct_earliest = 50;
    prefill = 0;
    fwd_reserve = 1'b1;
    beat_delay = urange(0, 1);
    case (mode)
      "random": ;
      "min_latency": begin
        wrdata_tck = WRDATA_MIN;
        rddata_tck = RDDATA_MIN;
      end
      "max_latency": begin
        wrdata_tck = 2 ** T_WRDATA_W - 1;
        rddata_tck = 2 ** T_RDDATA_W - 1;
      end
      "masked": begin
        pct_partial = 100;
        pct_len64 = 50;
      end
      "full_rate": begin
        run_cycles = 4500;
        rddata_tck = urange(RDDATA_MIN, 60);
        pct_gap = 0;
        pct_earliest = 100;
        pct_alloc = 100;
        pct_mrr = 0;
        prefill = 8;
      end
      "fwd", "fwd_starve": begin
        fwd_reserve = (mode == "fwd");
        pct_fwd_admit = 60;
        pct_fwd = 90;
        pct_read = 90;
        pct_gap = 0;
        pct_earliest = 100;
        pct_mrr = 0;
      end
      "tracker_full": begin
        rddata_tck = 2 ** T_RDDATA_W - 1;
        pct_len64 = 0;
        pct_read = 100;
        pct_mrr = 10;
        pct_gap = 0;
        pct_earliest = 100;
        pct_alloc = 20;
      end
      "status": begin
        pct_alloc = 30;
        pct_write = 30;
        pct_read = 20;
        pct_gap = 80;
        pct_earliest = 30;
      end
      "reset": begin
        reset_cycles.push_back(urange(900, 1300));
        reset_cycles.push_back(urange(2500, 3000));
        reset_cycles.push_back(urange(4200, 4600));
      end
      default: $fatal(1, "unknown mode %s", mode);
    endcase
    void'($value$plusargs("wrdata=%d", wrdata_tck));
    void'($value$plusargs("rddata=%d", rddata_tck));
    void'($value$plusargs("cycles=%d", run_cycles));
    timing = TIMING_DEFAULT;
    timing.wrdata = T_WRDATA_W'(wrdata_tck);
    timing.rddata = T_RDDATA_W'(rddata_tck);
    $display("%s: mode %s, wrdata %0d tCK, rddata %0d tCK, beat delay %0d, %0d cycles", test_name,
             mode, wrdata_tck, rddata_tck, beat_delay, run_cycles);
  endtask

  // Forget everything in flight, as the DUT does in reset
  task automatic clear_models();
    for (int s = 0; s < WDB_SLOTS; s++) begin
      slot_alloc[s] = 1'b0;
      slot_admit[s] = -1;
      slot_beats[s] = 0;
      slot_written[s] = 0;
      slot_wr_cyc[s] = 0;
      slot_ncmd[s] = 0;
      slot_next[s] = 0;
      slot_fwd[s] = 0;
      slot_last[s] = 0;
    end
    alloc_order.delete();
    beat_queue.delete();
    fwd_jobs.delete();
    beats_left.delete();
    exp_wr.delete();
    rd_words.delete();
    exp_rret.delete();
    exp_mrr.delete();
    for (int p = 0; p < MAX_PORTS; p++) begin
      for (int r = 0; r < 2 ** RSLOT_W; r++) begin
        rslot_busy[p][r] = 1'b0;
      end
    end
    next_alloc_cyc = 0;
    admit_cyc = -1;
    admit_slot = 0;
    wr_next_tck = 0;
    rd_next_tck = 0;
    inflight = 0;
    fwd_reserved = 0;
    mrr_retire = 0;
    read_rank.delete();
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_reads[r] = 0;
      mrr_retire_rank[r] = 0;
      write_end[r] = -1;
    end
  endtask

  // Check the outputs held in reset
  task automatic check_reset_outputs();
    if (wrdata_en != '0 || rret.valid || mrr.valid) fail("data output while in reset");
    if (wdb_free_valid || !inflight_full || fwd_ready) fail("a flag offers work while in reset");
    if (!inflight_empty || !wdb_empty || wslot_ready != '0) fail("state left over in reset");
    if (!wdata_empty || rank_busy != '0) fail("data in flight shown in reset");
  endtask

  // Check write data phase by phase
  task automatic check_write_data();
    for (int q = 0; q < NUM_PHASES; q++) begin
      int tck = NUM_PHASES * cyc + q;
      logic [PHASE_DATA_W-1:0] data = wrdata[q*PHASE_DATA_W+:PHASE_DATA_W];
      logic [3:0] mask = wrdata_mask[q*4+:4];
      if (wrdata_en[q]) begin
        if (!exp_wr.exists(tck)) begin
          fail($sformatf("write data at tCK %0d that no command placed there", tck));
        end else begin
          if (data !== exp_wr[tck].data || mask !== exp_wr[tck].mask) begin
            fail($sformatf("write data at tCK %0d is %h mask %b, expected %h mask %b", tck, data,
                           mask, exp_wr[tck].data, exp_wr[tck].mask));
          end
          exp_wr.delete(tck);
        end
        n_wr_phases++;
        if (measure_wr) begin
          if (wr_window_count == 0) wr_window_first = tck;
          wr_window_last = tck;
          wr_window_count++;
        end
      end else if (exp_wr.exists(tck)) begin
        fail($sformatf("write data missing at tCK %0d", tck));
        exp_wr.delete(tck);
      end
    end
  endtask

  // Check returned beats and MRR readouts
  task automatic check_returns();
    inflight -= mrr_retire;
    mrr_retire = 0;
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_reads[r] -= mrr_retire_rank[r];
      mrr_retire_rank[r] = 0;
    end
    if (rret.valid) begin
      int key = rret_key(int'(rret.port), int'(rret.rslot), int'(rret.beat));
      int rkey = read_key(int'(rret.port), int'(rret.rslot));
      n_rret++;
      if (measure_rd) begin
        if (rd_window_count == 0) rd_window_first = cyc;
        rd_window_last = cyc;
        rd_window_count++;
      end
      if (!exp_rret.exists(key)) begin
        fail($sformatf("unexpected beat port %0d slot %0d beat %0d", rret.port, rret.rslot,
                       rret.beat));
      end else begin
        if (rret.data !== exp_rret[key].data) begin
          fail($sformatf("beat port %0d slot %0d beat %0d is %h, expected %h", rret.port,
                         rret.rslot, rret.beat, rret.data, exp_rret[key].data));
        end
        if (exp_rret[key].fwd) begin
          fwd_reserved--;
        end
        beats_left[rkey]--;
        if (beats_left[rkey] == 0) begin
          beats_left.delete(rkey);
          rslot_busy[rret.port][rret.rslot] = 1'b0;
          if (!exp_rret[key].fwd) begin
            inflight--;
            rank_reads[read_rank[rkey]]--;
            read_rank.delete(rkey);
          end
        end
        exp_rret.delete(key);
      end
    end
    if (mrr.valid) begin
      if (exp_mrr.size() == 0) begin
        fail("MRR readout with none expected");
      end else begin
        mrr_t expected = exp_mrr.pop_front();
        if (mrr.rank !== expected.rank || mrr.data !== expected.data) begin
          fail($sformatf("MRR readout rank %0d data %h, expected rank %0d data %h", mrr.rank,
                         mrr.data, expected.rank, expected.data));
        end
        mrr_retire++;
        mrr_retire_rank[expected.rank]++;
      end
    end
  endtask

  // Check the free slot offer and the ready flags
  task automatic check_slots();
    if (wdb_free_valid) begin
      int s = int'(wdb_free_slot);
      if (slot_alloc[s]) begin
        if (slot_admit[s] < 0 || slot_next[s] < slot_ncmd[s] || slot_fwd[s] != 0) begin
          fail($sformatf("slot %0d offered with commands or forwards still to come", s));
        end else if (cyc < slot_last[s]) begin
          fail($sformatf("slot %0d offered before its last data reached the DFI", s));
        end else begin
          slot_alloc[s] = 1'b0;
        end
      end
    end
    for (int s = 0; s < WDB_SLOTS; s++) begin
      bit complete = slot_alloc[s] && slot_admit[s] >= 0 && slot_admit[s] < cyc &&
          slot_written[s] == slot_beats[s] && slot_wr_cyc[s] < cyc;
      if (wslot_ready[s] && !(slot_alloc[s] && slot_written[s] == slot_beats[s])) begin
        fail($sformatf("slot %0d ready before its data is in", s));
      end
      if (complete && slot_next[s] < slot_ncmd[s] && !wslot_ready[s]) begin
        fail($sformatf("slot %0d not ready with all its data in", s));
      end
    end
  endtask

  // Check the flags against the model
  task automatic check_flags();
    if ($isunknown({wrdata_en, rret.valid, rret.port, rret.rslot, rret.beat, mrr, wdb_free_valid,
                    wdb_free_slot, wslot_ready, inflight_full, fwd_ready, inflight_empty, wdb_empty,
                    wdata_empty, rank_busy})) begin
      fail("a control output is unknown");
    end
    if (inflight_full !== (inflight == INFLIGHT_SLOTS)) begin
      fail($sformatf("in-flight full is %b with %0d reads in flight", inflight_full, inflight));
    end
    if (fwd_ready !== (fwd_reserved <= FWD_BEATS - BEATS_PER_SLOT)) begin
      fail($sformatf("FWD ready is %b with %0d beats reserved", fwd_ready, fwd_reserved));
    end
    if (inflight_empty !== (inflight == 0 && fwd_reserved == 0)) begin
      fail($sformatf("in-flight empty is %b with %0d reads and %0d forwarded beats", inflight_empty,
                     inflight, fwd_reserved));
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      bit expect_busy;
      expect_busy = (rank_reads[r] != 0) || (write_end[r] > cyc);
      if (rank_busy[r] !== expect_busy) begin
        fail($sformatf("rank %0d busy is %b with %0d reads and write data up to cycle %0d", r,
                       rank_busy[r], rank_reads[r], write_end[r]));
      end
    end
    if (wdata_empty !== (write_end[0] <= cyc && write_end[MAX_RANKS-1] <= cyc)) begin
      fail($sformatf("write data empty is %b with write data up to cycles %0d and %0d",
                     wdata_empty, write_end[0], write_end[MAX_RANKS-1]));
    end
    if (wdata_empty && (write_end[0] == cyc || write_end[MAX_RANKS-1] == cyc)) n_wdata_rise++;
    if (rank_busy[0] != rank_busy[MAX_RANKS-1]) n_rank_alone++;
    if (inflight_full) n_full++;
    if (!fwd_ready) n_fwd_blocked++;
  endtask

  // Return read data at its tCK
  task automatic drive_phy();
    for (int q = 0; q < NUM_PHASES; q++) begin
      int tck = NUM_PHASES * cyc + q;
      if (rd_words.exists(tck)) begin
        rddata_valid[q] = 1'b1;
        rddata[q*PHASE_DATA_W+:PHASE_DATA_W] = rd_words[tck];
        rd_words.delete(tck);
      end else begin
        rddata[q*PHASE_DATA_W+:PHASE_DATA_W] = $urandom;
      end
    end
  endtask

  // Build the column commands of a write piece
  task automatic make_commands(int s);
    bit full[2];
    for (int h = 0; h < 2; h++) begin
      full[h] = 1'b1;
      for (int b = 2 * h; b < 2 * h + 2; b++) begin
        if (slot_strb[s][b] != '1) full[h] = 1'b0;
      end
    end
    slot_ncmd[s] = 0;
    slot_next[s] = 0;
    if (slot_len64[s] && full[0] && full[1]) begin
      slot_cmd[s][0] = '{op: DP_WR, bl32: 1'b1, half: 1'b0, last: 1'b1};
      slot_ncmd[s] = 1;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (slot_len64[s] || slot_half[s] == h[0]) begin
          slot_cmd[s][slot_ncmd[s]] = '{
              op: full[h] ? DP_WR : DP_MWR,
              bl32: 1'b0,
              half: h[0],
              last: 1'b0
          };
          slot_ncmd[s]++;
        end
      end
      slot_cmd[s][slot_ncmd[s]-1].last = 1'b1;
    end
  endtask

  // Act as the arbiter
  task automatic drive_arbiter();
    if (beat_queue.size() != 0 && beat_queue[0].cyc == cyc) begin
      beat_write_t w = beat_queue.pop_front();
      wdb_write.valid = 1'b1;
      wdb_write.wslot = WSLOT_W'(w.slot);
      wdb_write.beat = BEAT_W'(w.beat);
      wdb_write.data = slot_data[w.slot][w.beat];
      wdb_write.strb = slot_strb[w.slot][w.beat];
      slot_written[w.slot]++;
      slot_wr_cyc[w.slot] = cyc;
    end

    if (admit_cyc == cyc) begin
      new_valid = 1'b1;
      new_entry.write = 1'b1;
      new_entry.len64 = slot_len64[admit_slot];
      new_entry.addr[0] = slot_half[admit_slot];
      new_entry.wslot = WSLOT_W'(admit_slot);
      new_entry.fwd = 1'b0;
      slot_admit[admit_slot] = cyc;
    end else if (stage == RUN && fwd_jobs.size() < FWD_PENDING && chance(pct_fwd_admit)) begin
      int candidates[$];
      foreach (alloc_order[i]) begin
        int s = alloc_order[i];
        if (slot_admit[s] >= 0 && slot_next[s] < slot_ncmd[s]) candidates.push_back(s);
      end
      if (candidates.size() != 0) begin
        int s = candidates[urange(0, candidates.size() - 1)];
        int port = urange(0, MAX_PORTS - 1);
        int rslot = urange(0, 2 ** RSLOT_W - 1);
        if (!rslot_busy[port][rslot]) begin
          fwd_job_t job;
          job.slot = s;
          job.bl32 = slot_len64[s] && chance(50);
          job.half = slot_len64[s] ? chance(50) : slot_half[s];
          job.port = PORT_W'(port);
          job.rslot = RSLOT_W'(rslot);
          job.admit_cyc = cyc;
          rslot_busy[port][rslot] = 1'b1;
          fwd_jobs.push_back(job);
          slot_fwd[s]++;
          new_valid = 1'b1;
          new_entry.write = 1'b0;
          new_entry.len64 = job.bl32;
          new_entry.addr[0] = job.half;
          new_entry.wslot = WSLOT_W'(s);
          new_entry.fwd = 1'b1;
        end
      end
    end else if (chance(pct_noise)) begin
      new_valid = 1'b1;
      new_entry.write = 1'b0;
      new_entry.fwd = 1'b0;
    end

    if (stage == RUN && cyc >= next_alloc_cyc && wdb_free_valid && !slot_alloc[wdb_free_slot] &&
        alloc_order.size() < OPEN_WRITES && chance(pct_alloc)) begin
      int s = int'(wdb_free_slot);
      int first;
      wdb_alloc = 1'b1;
      slot_alloc[s] = 1'b1;
      slot_admit[s] = -1;
      slot_len64[s] = chance(pct_len64);
      slot_half[s] = chance(50);
      slot_fwd[s] = 0;
      slot_last[s] = 0;
      for (int b = 0; b < BEATS_PER_SLOT; b++) begin
        slot_data[s][b] = random_beat();
        slot_strb[s][b] = '1;
      end
      for (int h = 0; h < 2; h++) begin
        if (chance(pct_partial)) begin
          int b = 2 * h + urange(0, 1);
          slot_strb[s][b] = AXI_STRB_W'($urandom);
          slot_strb[s][b][urange(0, AXI_STRB_W - 1)] = 1'b0;
        end
      end
      make_commands(s);
      slot_beats[s] = slot_len64[s] ? 4 : 2;
      slot_written[s] = 0;
      first = slot_len64[s] ? 0 : 2 * slot_half[s];
      for (int k = 0; k < slot_beats[s]; k++) begin
        beat_queue.push_back('{cyc: cyc + 1 + beat_delay + k, slot: s, beat: first + k});
      end
      next_alloc_cyc = cyc + slot_beats[s];
      admit_cyc = cyc + 1;
      admit_slot = s;
      alloc_order.push_back(s);
    end
  endtask

  // First legal phase at or after a tCK, or -1
  function automatic int first_phase(int next_tck);
    int p = next_tck - NUM_PHASES * cyc;
    if (p < 0) p = 0;
    if (p >= NUM_PHASES) return -1;
    if (!chance(pct_earliest)) p = urange(p, NUM_PHASES - 1);
    return p;
  endfunction

  function automatic int spacing(bit bl32);
    int gap = 0;
    if (chance(pct_gap)) gap = urange(1, 12);
    return (bl32 ? 16 : 8) + gap;
  endfunction

  task automatic decide_write(int s, int p);
    wcmd_t cmd = slot_cmd[s][slot_next[s]];
    int start = NUM_PHASES * (cyc + DECISION_TO_DFI) + p + wrdata_tck;
    int len = cmd.bl32 ? 16 : 8;
    int rank = urange(0, NUM_RANKS - 1);
    slot_next[s]++;
    dp_cmd.rank = RANK_W'(rank);
    if ((start + len - 1) / NUM_PHASES > write_end[rank]) write_end[rank] = (start + len - 1) / NUM_PHASES;
    dp_cmd.op = cmd.op;
    dp_cmd.phase = PHASE_W'(p);
    dp_cmd.bl32 = cmd.bl32;
    dp_cmd.half = cmd.half;
    dp_cmd.wslot = WSLOT_W'(s);
    dp_cmd.last = cmd.last;
    for (int j = 0; j < len; j++) begin
      int beat = (cmd.bl32 ? 0 : 2 * cmd.half) + j / NUM_PHASES;
      int word = j % NUM_PHASES;
      wphase_t ph;
      ph.data = slot_data[s][beat][word*PHASE_DATA_W+:PHASE_DATA_W];
      ph.mask = (cmd.op == DP_MWR) ? ~slot_strb[s][beat][word*4+:4] : 4'b0;
      if (exp_wr.exists(start + j)) fail("testbench placed two bursts on one tCK");
      exp_wr[start+j] = ph;
    end
    wr_next_tck = NUM_PHASES * cyc + p + spacing(cmd.bl32);
    prefill = 0;
    if (cmd.last) begin
      slot_last[s] = (start + len - 1) / NUM_PHASES;
      foreach (alloc_order[i]) begin
        if (alloc_order[i] == s) begin
          alloc_order.delete(i);
          break;
        end
      end
    end
    if (cmd.op == DP_MWR) n_mwr++;
    else n_wr++;
  endtask

  task automatic decide_read(int p, bit is_mrr);
    int start = NUM_PHASES * (cyc + DECISION_TO_DFI) + p + rddata_tck;
    int port = urange(0, MAX_PORTS - 1);
    int rslot = urange(0, 2 ** RSLOT_W - 1);
    bit bl32 = !is_mrr && chance(pct_len64);
    bit half = chance(50);
    int rank = urange(0, NUM_RANKS - 1);
    int len = bl32 ? 16 : 8;
    logic [AXI_DATA_W-1:0] beats[BEATS_PER_SLOT];
    if (!is_mrr) begin
      for (int k = 0; k < 2 ** RSLOT_W && rslot_busy[port][rslot]; k++) begin
        rslot = (rslot + 1) % (2 ** RSLOT_W);
      end
      if (rslot_busy[port][rslot]) $fatal(1, "testbench ran out of read slots");
      rslot_busy[port][rslot] = 1'b1;
    end
    dp_cmd.op = is_mrr ? DP_MRR : DP_RD;
    dp_cmd.phase = PHASE_W'(p);
    dp_cmd.bl32 = bl32;
    dp_cmd.half = half;
    dp_cmd.port = PORT_W'(port);
    dp_cmd.rslot = RSLOT_W'(rslot);
    dp_cmd.rank = RANK_W'(rank);
    for (int b = 0; b < BEATS_PER_SLOT; b++) beats[b] = random_beat();
    for (int j = 0; j < len; j++) begin
      int beat = (bl32 ? 0 : 2 * half) + j / NUM_PHASES;
      if (rd_words.exists(start + j)) fail("testbench placed two read bursts on one tCK");
      rd_words[start+j] = beats[beat][(j%NUM_PHASES)*PHASE_DATA_W+:PHASE_DATA_W];
    end
    if (is_mrr) begin
      exp_mrr.push_back('{rank: RANK_W'(rank), data: beats[2*half][MR_DATA_W-1:0]});
      n_mrr++;
    end else begin
      for (int k = 0; k < len / NUM_PHASES; k++) begin
        int beat = (bl32 ? 0 : 2 * half) + k;
        exp_rret[rret_key(port, rslot, beat)] = '{data: beats[beat], fwd: 1'b0};
      end
      beats_left[read_key(port, rslot)] = len / NUM_PHASES;
      read_rank[read_key(port, rslot)] = rank;
      n_rd++;
    end
    inflight++;
    rank_reads[rank]++;
    rd_next_tck = NUM_PHASES * cyc + p + spacing(bl32);
  endtask

  // A forward takes return-path time as a read of its length would
  task automatic decide_fwd(int index, int p);
    fwd_job_t job = fwd_jobs[index];
    int nbeats = job.bl32 ? 4 : 2;
    int first = job.bl32 ? 0 : 2 * job.half;
    fwd_jobs.delete(index);
    dp_cmd.op = DP_FWD;
    dp_cmd.phase = PHASE_W'(p);
    dp_cmd.bl32 = job.bl32;
    dp_cmd.half = job.half;
    dp_cmd.wslot = WSLOT_W'(job.slot);
    dp_cmd.port = job.port;
    dp_cmd.rslot = job.rslot;
    for (int b = first; b < first + nbeats; b++) begin
      exp_rret[rret_key(int'(job.port), int'(job.rslot), b)] = '{data: slot_data[job.slot][b], fwd: 1'b1};
    end
    beats_left[read_key(int'(job.port), int'(job.rslot))] = nbeats;
    fwd_reserved += nbeats;
    slot_fwd[job.slot]--;
    if (fwd_reserve) rd_next_tck = NUM_PHASES * cyc + p + spacing(job.bl32);
    n_fwd++;
  endtask

  // Act as the scheduler, one column operation per cycle
  task automatic drive_scheduler();
    int write_slot = -1;
    int fwd_index = -1;
    int wr_phase = first_phase(wr_next_tck);
    int rd_phase = first_phase(rd_next_tck);
    int ready_slots = 0;
    bit want_write;
    bit want_read;
    bit want_mrr;
    bit want_fwd;
    int fwd_phase;

    foreach (alloc_order[i]) begin
      int s = alloc_order[i];
      if (slot_admit[s] >= 0 && slot_admit[s] < cyc && slot_next[s] < slot_ncmd[s] &&
          wslot_ready[s]) begin
        ready_slots++;
        if (write_slot < 0 || chance(20)) write_slot = s;
      end
    end
    if (stage == RUN && ready_slots < prefill && alloc_order.size() < OPEN_WRITES) write_slot = -1;
    foreach (fwd_jobs[i]) begin
      if (fwd_jobs[i].admit_cyc < cyc && wslot_ready[fwd_jobs[i].slot] && fwd_index < 0) begin
        fwd_index = i;
      end
    end
    if (fwd_index >= 0 && !fwd_ready) n_fwd_wait++;

    want_write = write_slot >= 0 && wr_phase >= 0 && (stage != RUN || chance(pct_write));
    want_read = stage == RUN && rd_phase >= 0 && !inflight_full && chance(pct_read);
    want_mrr = want_read && chance(pct_mrr);
    want_fwd = fwd_index >= 0 && fwd_ready && (!fwd_reserve || rd_phase >= 0) &&
        (stage != RUN || chance(pct_fwd));
    fwd_phase = fwd_reserve ? rd_phase : urange(0, NUM_PHASES - 1);

    case (urange(0, 2))
      0: begin
        if (want_write) decide_write(write_slot, wr_phase);
        else if (want_read) decide_read(rd_phase, want_mrr);
        else if (want_fwd) decide_fwd(fwd_index, fwd_phase);
      end
      1: begin
        if (want_read) decide_read(rd_phase, want_mrr);
        else if (want_fwd) decide_fwd(fwd_index, fwd_phase);
        else if (want_write) decide_write(write_slot, wr_phase);
      end
      default: begin
        if (want_fwd) decide_fwd(fwd_index, fwd_phase);
        else if (want_write) decide_write(write_slot, wr_phase);
        else if (want_read) decide_read(rd_phase, want_mrr);
      end
    endcase
  endtask

  task automatic drive_idle();
    logic [95:0] noise;
    wdb_alloc = 1'b0;
    wdb_write = '0;
    wdb_write.data = random_beat();
    new_valid = 1'b0;
    noise = {$urandom, $urandom, $urandom};
    new_entry = noise[$bits(q_entry_t)-1:0];
    dp_cmd = noise[$bits(dp_cmd_t)-1:0];
    dp_cmd.op = DP_NONE;
    rddata_valid = '0;
    rddata = random_beat();
  endtask

  // Switch the full-rate test between its windows
  task automatic full_rate_windows();
    if (mode != "full_rate" || stage != RUN) return;
    if (cyc == 0) begin
      pct_read = 0;
      pct_write = 100;
      pct_fwd_admit = 0;
      measure_wr = 1'b1;
      $display("%0d: writes alone at full rate", cyc);
    end else if (cyc == 1500) begin
      pct_alloc = 0;
    end else if (cyc == 1600) begin
      measure_wr = 1'b0;
      pct_read = 100;
      measure_rd = 1'b1;
      $display("%0d: reads alone at full rate", cyc);
    end else if (cyc == 3000) begin
      pct_read = 0;
    end else if (cyc == 3100) begin
      measure_rd = 1'b0;
      pct_read = 100;
      pct_alloc = 100;
      pct_fwd_admit = 30;
      pct_fwd = 100;
      prefill = 0;
      $display("%0d: reads, writes and forwards together", cyc);
    end
  endtask

  // One controller cycle, at the falling edge
  task automatic step();
    if (reset_cycles.size() != 0 && cyc == reset_cycles[0]) begin
      void'(reset_cycles.pop_front());
      reset_left = urange(2, 6);
      $display("%0d: reset for %0d cycles in mid-traffic", cyc, reset_left);
    end
    if (reset_left > 0) begin
      rst_n = 1'b0;
      reset_left--;
    end else begin
      rst_n = 1'b1;
    end

    if (rst_prev) begin
      check_write_data();
      check_returns();
      check_slots();
      check_flags();
    end else if (cyc > 0) begin
      check_reset_outputs();
    end

    if (!rst_n) clear_models();
    full_rate_windows();
    drive_idle();
    if (rst_n) begin
      drive_phy();
      drive_arbiter();
      drive_scheduler();
    end

    rst_prev = rst_n;
    cyc++;
    stage_cyc++;
    if (cyc % 1000 == 0) begin
      $display("%0d: WR %0d MWR %0d RD %0d MRR %0d FWD %0d, %0d beats returned", cyc, n_wr, n_mwr,
               n_rd, n_mrr, n_fwd, n_rret);
    end
  endtask

  function automatic bit all_done();
    bit done = beat_queue.size() == 0 && fwd_jobs.size() == 0 && exp_wr.size() == 0 &&
        rd_words.size() == 0 && exp_rret.size() == 0 && exp_mrr.size() == 0 && inflight == 0 &&
        fwd_reserved == 0 && admit_cyc < cyc;
    for (int s = 0; s < WDB_SLOTS; s++) begin
      if (slot_alloc[s] && slot_next[s] < slot_ncmd[s]) done = 1'b0;
    end
    return done;
  endfunction

  always @(negedge clk) begin
    if (stage != FINISHED) begin
      step();
      case (stage)
        RUN:
        if (stage_cyc >= run_cycles) begin
          stage = DRAIN;
          stage_cyc = 0;
          $display("%0d: draining", cyc);
        end
        DRAIN: begin
          if (all_done()) begin
            stage = SETTLE;
            stage_cyc = 0;
          end else if (stage_cyc > DRAIN_LIMIT) begin
            $fatal(1, "%s: no progress while draining: %0d writes, %0d forwards, %0d beats open",
                   test_name, alloc_order.size(), fwd_jobs.size(), exp_rret.size());
          end
        end
        SETTLE:
        if (stage_cyc == 8) begin
          if (!wdb_empty) fail("write data buffer not empty after the drain");
          if (!inflight_empty) fail("reads still in flight after the drain");
          if (!wdb_free_valid || wdb_free_slot != '0) fail("slot 0 not offered after the drain");
          stage = FINISHED;
        end
        default: ;
      endcase
    end
  end

  initial begin
    errors = 0;
    cyc = 0;
    stage_cyc = 0;
    stage = RUN;
    rst_prev = 1'b0;
    reset_left = 4;
    measure_wr = 1'b0;
    measure_rd = 1'b0;
    wr_window_count = 0;
    rd_window_count = 0;
    n_wdata_rise = 0;
    n_rank_alone = 0;
    configure();
    clear_models();
    drive_idle();
    rst_n = 1'b0;
    wait (stage == FINISHED);

    $display("%s: WR %0d, MWR %0d, RD %0d, MRR %0d, FWD %0d", test_name, n_wr, n_mwr, n_rd, n_mrr,
             n_fwd);
    $display("%s: %0d write phases, %0d beats returned, tracker full %0d cycles, FWD not ready %0d cycles, FWD held %0d cycles",
             test_name, n_wr_phases, n_rret, n_full, n_fwd_blocked, n_fwd_wait);
    if (mode == "full_rate") begin
      $display("%s: write window %0d phases over %0d tCK, read window %0d beats over %0d cycles",
               test_name, wr_window_count, wr_window_last - wr_window_first + 1, rd_window_count,
               rd_window_last - rd_window_first + 1);
      if (wr_window_count < 1000 || wr_window_count != wr_window_last - wr_window_first + 1) begin
        fail("write data bus not fully used while writes ran alone");
      end
      if (rd_window_count < 1000 || rd_window_count != rd_window_last - rd_window_first + 1) begin
        fail("return path not fully used while reads ran alone");
      end
    end
    $display("%s: write data status rose %0d times, one rank busy alone %0d cycles", test_name,
             n_wdata_rise, n_rank_alone);
    if (mode == "status" && (n_wdata_rise < 20 || n_rank_alone < 100)) begin
      fail("too few status edges");
    end
    if (mode == "tracker_full" && n_full == 0) fail("the tracker never filled");
    if ((mode == "fwd" || mode == "fwd_starve") && n_fwd_blocked == 0) begin
      fail("FWD ready never dropped");
    end
    if (n_wr + n_mwr == 0 || n_rd == 0) fail("no traffic");
    if (n_fwd == 0 || (pct_mrr != 0 && n_mrr == 0)) begin
      fail("no forward or no MRR");
    end
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $error("%s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
