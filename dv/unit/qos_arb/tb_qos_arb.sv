// Arbiter unit testbench

`timescale 1ns / 1ps

module tb_qos_arb #(
  parameter int NUM_PORTS = 4
);
  import bsl_pkg::*;
  import bsl_axi_pkg::*;

  localparam int NUM_BE = NUM_PORTS - 1;
  localparam int COUNT_W = QIDX_W + 1;
  localparam int STARVE_SLACK = 4 * NUM_BE + 1;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #2 i_clk = ~i_clk;

  // DUT
  ctrl_cfg_t                  cfg;
  logic                       hold_admit;
  logic       [NUM_PORTS-1:0] piece_valid;
  piece_t     [NUM_PORTS-1:0] piece;
  logic       [NUM_PORTS-1:0] piece_take;
  logic       [NUM_PORTS-1:0] wbeat_valid;
  wbeat_t     [NUM_PORTS-1:0] wbeat;
  logic                       audio_pending;
  logic       [COUNT_W-1:0]   rt_space;
  logic       [COUNT_W-1:0]   q_free_count;
  logic       [COUNT_W-1:0]   q_audio_count;
  logic                       admit_valid;
  admit_t                     admit;
  logic                       wdb_free_valid;
  logic       [WSLOT_W-1:0]   wdb_free_slot;
  logic                       wdb_alloc;
  wdb_write_t                 wdb_write;

  bsl_qos_arb #(
    .NUM_PORTS(NUM_PORTS)
  ) u_dut (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cfg           (cfg),
    .i_hold_admit    (hold_admit),
    .i_hold_best_effort(1'b0),
    .i_piece_valid   (piece_valid),
    .i_piece         (piece),
    .o_piece_take    (piece_take),
    .i_wbeat_valid   (wbeat_valid),
    .i_wbeat         (wbeat),
    .i_audio_pending (audio_pending),
    .o_rt_space      (rt_space),
    .i_q_free_count  (q_free_count),
    .i_q_audio_count (q_audio_count),
    .o_admit_valid   (admit_valid),
    .o_admit         (admit),
    .i_wdb_free_valid(wdb_free_valid),
    .i_wdb_free_slot (wdb_free_slot),
    .o_wdb_alloc     (wdb_alloc),
    .o_wdb_write     (wdb_write)
  );

  // Test settings
  string name;
  string mode;
  int    cycles;
  int    write_pct;
  int    retire_pct;
  int    audio_pct;
  int    hold_pct;
  int    reset_at;
  int    starve_min;
  int    starve_max;

  // Port models
  int     beats_left    [NUM_PORTS];
  int     beat_index    [NUM_PORTS];
  int     beat_slot     [NUM_PORTS];
  int     audio_count;
  int     wait_run      [NUM_PORTS];

  // Queue and write data buffer models
  int     occupancy;
  int     audio_entries;
  bit     slot_busy     [WDB_SLOTS];
  int     slot_beats    [WDB_SLOTS];
  int     slot_expected [WDB_SLOTS];
  int     slot_age      [WDB_SLOTS];

  // Previous cycle
  bit     take_seen;
  bit     admit_now;
  bit     admit_audio_now;
  int     winner_seen;
  piece_t take_piece_seen;
  int     take_slot_seen;
  int     space_seen;
  bit     beat_seen;
  int     beat_slot_seen;
  int     beat_index_seen;
  wbeat_t beat_data_seen;

  // Measurements
  longint grants        [NUM_PORTS];
  int     open_wait     [NUM_PORTS];
  int     max_open_wait [NUM_PORTS];
  int     run_port;
  int     run_length;
  int     max_run       [NUM_PORTS];
  longint takes;
  longint urgent_admits;
  int     errors;

  function automatic piece_t random_piece(int port);
    piece_t result;
    result = '0;
    result.write = ($urandom_range(99) < write_pct);
    result.len64 = 1'($urandom_range(1));
    result.audio = (port == RT_PORT);
    result.port = PORT_W'(port);
    result.addr = PIECE_ADDR_W'({$urandom, $urandom});
    if (result.len64) begin
      result.addr[0] = 1'b0;
    end
    result.rslot = RSLOT_W'($urandom);
    result.half_full = result.write ? 2'($urandom) : 2'b00;
    return result;
  endfunction

  function automatic int first_beat(piece_t head);
    return head.len64 ? 0 : (head.addr[0] ? 2 : 0);
  endfunction

  function automatic int piece_beats(piece_t head);
    return head.len64 ? 4 : 2;
  endfunction

  function automatic int weight_of(int port);
    return (cfg.qos_weight[port] == 0) ? 1 : int'(cfg.qos_weight[port]);
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", takes, message);
  endtask

  task automatic clear_models();
    for (int p = 0; p < NUM_PORTS; p++) begin
      beats_left[p] = 0;
      beat_index[p] = 0;
      beat_slot[p] = 0;
      wbeat_valid[p] = 1'b0;
      open_wait[p] = 0;
      wait_run[p] = 0;
    end
    for (int s = 0; s < WDB_SLOTS; s++) begin
      slot_busy[s] = 1'b0;
      slot_beats[s] = 0;
      slot_expected[s] = 0;
      slot_age[s] = 0;
    end
    audio_count = 0;
    occupancy = 0;
    audio_entries = 0;
    take_seen = 1'b0;
    admit_now = 1'b0;
    admit_audio_now = 1'b0;
    space_seen = QUEUE_DEPTH;
    beat_seen = 1'b0;
    run_length = 0;
  endtask

  // Drive the free slot and the queue counts for the coming cycle
  task automatic drive_buffers();
    int free_slots[$];
    for (int s = 0; s < WDB_SLOTS; s++) begin
      if (!slot_busy[s]) begin
        free_slots.push_back(s);
      end
    end
    wdb_free_valid = (free_slots.size() != 0) && ($urandom_range(99) >= 5);
    wdb_free_slot = (free_slots.size() != 0) ?
        WSLOT_W'(free_slots[$urandom_range(free_slots.size() - 1)]) : '0;
    q_free_count = COUNT_W'(QUEUE_DEPTH - occupancy);
    q_audio_count = COUNT_W'(audio_entries);
  endtask

  // Check one cycle's outputs against the models
  task automatic check_cycle();
    int  space;
    bit  stream_after;
    bit  write_ok;
    bit  audio_ok;
    bit  be_ok;
    bit  elig [NUM_PORTS];
    bit  be_any;
    int  winner;

    // Admission of the previous take
    admit_now = take_seen;
    admit_audio_now = take_seen && take_piece_seen.audio;
    if (admit_valid !== take_seen) begin
      fail($sformatf("admit_valid %0b after take %0b", admit_valid, take_seen));
    end else if (take_seen) begin
      if (admit.piece !== take_piece_seen) begin
        fail($sformatf("admitted piece differs from the taken head (urgent %0b, expected %0b)",
                       admit.piece.urgent, take_piece_seen.urgent));
      end
      if (admit.piece.urgent) begin
        urgent_admits++;
      end
      if (take_piece_seen.write && admit.wslot !== WSLOT_W'(take_slot_seen)) begin
        fail("admitted write carries the wrong slot");
      end
    end
    if (int'(rt_space) != space_seen) begin
      fail($sformatf("rt_space %0d, expected %0d", rt_space, space_seen));
    end

    // Write beat of the previous cycle
    if (wdb_write.valid !== beat_seen) begin
      fail($sformatf("wdb_write.valid %0b, a port beat %0b", wdb_write.valid, beat_seen));
    end else if (beat_seen) begin
      if (int'(wdb_write.wslot) != beat_slot_seen || int'(wdb_write.beat) != beat_index_seen ||
          wdb_write.data !== beat_data_seen.data || wdb_write.strb !== beat_data_seen.strb) begin
        fail($sformatf("beat to slot %0d beat %0d, expected slot %0d beat %0d", wdb_write.wslot,
                       wdb_write.beat, beat_slot_seen, beat_index_seen));
      end
      if (!slot_busy[beat_slot_seen] ||
          int'(wdb_write.beat) != slot_expected[beat_slot_seen]) begin
        fail("beat out of order for its slot");
      end
      slot_expected[beat_slot_seen]++;
      slot_beats[beat_slot_seen]--;
    end

    // Eligibility from the models
    space = QUEUE_DEPTH - occupancy - (take_seen ? 1 : 0);
    stream_after = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (beats_left[p] > (wbeat_valid[p] ? 1 : 0)) begin
        stream_after = 1'b1;
      end
    end
    write_ok = wdb_free_valid && !stream_after;
    for (int p = 0; p < NUM_PORTS; p++) begin
      elig[p] = piece_valid[p] && (!piece[p].write || write_ok);
    end
    audio_ok = !hold_admit && space >= 1 && elig[RT_PORT];
    be_ok = !hold_admit && !audio_pending && space > int'(cfg.rt_reserved) && !audio_ok;
    be_any = 1'b0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      be_any |= elig[p];
    end

    // Grant rules
    if (!$onehot0(piece_take)) begin
      fail($sformatf("takes %b in one cycle", piece_take));
    end
    if ((piece_take & ~piece_valid) != '0) begin
      fail("take of a port with no head");
    end
    if (hold_admit && piece_take != '0) begin
      fail("take while held");
    end
    if (audio_pending && piece_take[NUM_PORTS-1:1] != '0) begin
      fail("best-effort take while audio is pending");
    end
    if (audio_ok) begin
      if (piece_take != NUM_PORTS'(1)) begin
        fail("eligible audio head not taken");
      end
    end else if (be_ok && be_any) begin
      if (piece_take[0] || piece_take == '0) begin
        fail($sformatf("eligible best-effort head not taken (take %b)", piece_take));
      end
    end else if (piece_take != '0) begin
      fail($sformatf("take %b with no eligible head", piece_take));
    end

    winner = -1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (piece_take[p]) begin
        winner = p;
      end
    end
    if (winner > 0 && !elig[winner]) begin
      fail($sformatf("port %0d taken while not eligible", winner));
    end
    if (winner > 0 && space <= int'(cfg.rt_reserved)) begin
      fail("best-effort take into the reserve");
    end
    if (wdb_alloc !== (winner >= 0 && piece[winner >= 0 ? winner : 0].write)) begin
      fail("wdb_alloc does not match a write take");
    end

    // Starvation, counted in cycles where the head could have gone
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (piece_valid[p] && !piece_take[p]) begin
        if (be_ok && (!piece[p].write || wdb_free_valid)) begin
          open_wait[p]++;
          if (open_wait[p] > max_open_wait[p]) begin
            max_open_wait[p] = open_wait[p];
          end
          if (open_wait[p] > int'(cfg.starve_limit) + STARVE_SLACK) begin
            fail($sformatf("port %0d head waited %0d open cycles", p, open_wait[p]));
          end
        end
      end else begin
        open_wait[p] = 0;
      end
    end

    // Runs and shares
    if (winner >= 0) begin
      grants[winner]++;
      if (winner == run_port) begin
        run_length++;
      end else begin
        run_port = winner;
        run_length = 1;
      end
      if (run_length > max_run[winner]) begin
        max_run[winner] = run_length;
      end
    end

    // Remember for the next cycle
    winner_seen = winner;
    take_seen = (winner >= 0);
    take_piece_seen = (winner >= 0) ? piece[winner] : '0;

    // Mark a head urgent once it has waited the starvation limit
    if (winner > 0) begin
      take_piece_seen.urgent = (wait_run[winner] >= int'(cfg.starve_limit));
    end
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (piece_valid[p] && !piece_take[p]) begin
        wait_run[p] = (wait_run[p] < 1023) ? wait_run[p] + 1 : wait_run[p];
      end else begin
        wait_run[p] = 0;
      end
    end
    take_slot_seen = int'(wdb_free_slot);
    space_seen = space - (take_seen ? 1 : 0);
    beat_seen = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wbeat_valid[p]) begin
        if (beat_seen) begin
          fail("two ports drive write beats in one cycle");
        end
        beat_seen = 1'b1;
        beat_slot_seen = beat_slot[p];
        beat_index_seen = beat_index[p];
        beat_data_seen = wbeat[p];
      end
    end
  endtask

  // Advance the models to the next cycle
  task automatic advance();
    int  winner;
    bit  weights_mode;
    weights_mode = (mode == "weights");

    winner = winner_seen;

    // Port beats
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wbeat_valid[p]) begin
        beats_left[p]--;
        beat_index[p]++;
      end
    end

    // Queue
    if (admit_now) begin
      occupancy++;
      if (admit_audio_now) begin
        audio_entries++;
      end
      if (occupancy > QUEUE_DEPTH) begin
        fail("queue overflow");
      end
    end
    if (occupancy > 0 && $urandom_range(99) < retire_pct) begin
      if (audio_entries > 0 && $urandom_range(1) == 1) begin
        audio_entries--;
      end
      occupancy--;
      if (audio_entries > occupancy) begin
        audio_entries = occupancy;
      end
    end

    // Write data buffer slots drain some time after their last beat
    for (int s = 0; s < WDB_SLOTS; s++) begin
      if (slot_busy[s] && slot_beats[s] == 0) begin
        slot_age[s]++;
        if ($urandom_range(99) < 20) begin
          slot_busy[s] = 1'b0;
        end
      end
    end

    // Taken head
    if (winner >= 0) begin
      if (piece[winner].write) begin
        if (slot_busy[wdb_free_slot]) begin
          fail("write given a busy slot");
        end
        slot_busy[wdb_free_slot] = 1'b1;
        slot_beats[wdb_free_slot] = piece_beats(piece[winner]);
        slot_expected[wdb_free_slot] = first_beat(piece[winner]);
        slot_age[wdb_free_slot] = 0;
        beats_left[winner] = piece_beats(piece[winner]);
        beat_index[winner] = first_beat(piece[winner]);
        beat_slot[winner] = int'(wdb_free_slot);
      end
      piece_valid[winner] = 1'b0;
      if (winner == RT_PORT) begin
        audio_count--;
      end
    end

    // Beats for the coming cycle
    for (int p = 0; p < NUM_PORTS; p++) begin
      wbeat_valid[p] = (beats_left[p] > 0);
      wbeat[p].data = {$urandom, $urandom, $urandom, $urandom};
      wbeat[p].strb = AXI_STRB_W'($urandom);
    end

    // Audio arrivals
    if (!weights_mode && audio_count == 0 && $urandom_range(999) < audio_pct * 10) begin
      audio_count = $urandom_range(1, 2);
    end
    audio_pending = (audio_count > 0);

    // New heads; a write head waits for the port's previous stream to reach its last beat
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!piece_valid[p]) begin
        piece_t next;
        bit     present;
        next = random_piece(p);
        if (weights_mode) begin
          next.write = 1'b0;
          present = (p != RT_PORT);
        end else if (p == RT_PORT) begin
          present = (audio_count > 0) && $urandom_range(3) != 0;
        end else begin
          present = $urandom_range(99) < 70;
        end
        if (next.write && beats_left[p] > 1) begin
          present = 1'b0;
        end
        if (present) begin
          piece_valid[p] = 1'b1;
          piece[p] = next;
        end
      end
    end

    // Admission hold
    if (weights_mode) begin
      hold_admit = 1'b0;
    end else if (hold_admit) begin
      hold_admit = ($urandom_range(99) < 70);
    end else begin
      hold_admit = ($urandom_range(999) < hold_pct * 10);
    end

    drive_buffers();
  endtask

  initial begin
    int seed_cycles;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("name=%s", name)) name = {"qos_arb_", mode};
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    if (!$value$plusargs("write_pct=%d", write_pct)) write_pct = 40;
    if (!$value$plusargs("retire_pct=%d", retire_pct)) retire_pct = 45;
    if (!$value$plusargs("audio_pct=%d", audio_pct)) audio_pct = 3;
    if (!$value$plusargs("hold_pct=%d", hold_pct)) hold_pct = 1;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = cycles / 2;
    if (!$value$plusargs("starve_min=%d", starve_min)) starve_min = 16;
    if (!$value$plusargs("starve_max=%d", starve_max)) starve_max = 64;

    // Settings
    cfg = CTRL_CFG_DEFAULT;
    cfg.rt_reserved = 3'($urandom_range(4));
    for (int p = 0; p < MAX_PORTS; p++) begin
      cfg.qos_weight[p] = 4'($urandom_range(15));
    end
    cfg.starve_limit = 10'($urandom_range(starve_min, starve_max));
    if (mode == "weights") begin
      retire_pct = 100;
      cfg.rt_reserved = 3'd2;
    end
    $display("tb_qos_arb: %0d ports, mode %s, reserve %0d, starve limit %0d", NUM_PORTS, mode,
             cfg.rt_reserved, cfg.starve_limit);
    for (int p = 1; p < NUM_PORTS; p++) begin
      $display("  port %0d weight %0d", p, cfg.qos_weight[p]);
    end

    // Reset
    piece_valid = '0;
    piece = '0;
    wbeat = '0;
    hold_admit = 1'b0;
    audio_pending = 1'b0;
    errors = 0;
    takes = 0;
    urgent_admits = 0;
    run_port = -1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      grants[p] = 0;
      max_open_wait[p] = 0;
      max_run[p] = 0;
    end
    clear_models();
    drive_buffers();
    repeat (4) @(posedge i_clk);
    #0.5 i_rst_n = 1'b1;

    seed_cycles = 0;
    while (seed_cycles < cycles) begin
      takes++;
      seed_cycles++;

      // Reset in mid-traffic, with heads presented while it lasts
      if (mode != "weights" && seed_cycles == reset_at) begin
        $display("tb_qos_arb: reset at cycle %0d", seed_cycles);
        i_rst_n = 1'b0;
        for (int r = 0; r < 3; r++) begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            piece_valid[p] = 1'b1;
            piece[p] = random_piece(p);
          end
          #1.5;
          if (piece_take != '0) begin
            fail("take during reset");
          end
          @(posedge i_clk);
          #0.5;
        end
        clear_models();
        piece_valid[RT_PORT] = 1'b0;
        for (int p = 1; p < NUM_PORTS; p++) begin
          piece[p].write = 1'b0;
        end
        audio_pending = 1'b0;
        hold_admit = 1'b0;
        drive_buffers();
        i_rst_n = 1'b1;
        continue;
      end

      #1.5 check_cycle();
      @(posedge i_clk);
      #0.5 advance();
      if (seed_cycles % 10000 == 0) begin
        $display("tb_qos_arb: %0d cycles, %0d errors", seed_cycles, errors);
      end
    end

    // Shares against the weights, with every best-effort port saturated
    if (mode == "weights") begin
      longint total;
      int     weight_sum;
      total = 0;
      weight_sum = 0;
      for (int p = 1; p < NUM_PORTS; p++) begin
        total += grants[p];
        weight_sum += weight_of(p);
      end
      for (int p = 1; p < NUM_PORTS; p++) begin
        real share;
        real expected;
        share = real'(grants[p]) / real'(total);
        expected = real'(weight_of(p)) / real'(weight_sum);
        $display("  port %0d: %0d grants, share %0.4f, expected %0.4f, longest run %0d", p,
                 grants[p], share, expected, max_run[p]);
        if (share < expected - 0.01 || share > expected + 0.01) begin
          fail($sformatf("port %0d share %0.4f against %0.4f", p, share, expected));
        end
        if (NUM_BE > 1 && max_run[p] > weight_of(p)) begin
          fail($sformatf("port %0d ran %0d grants with weight %0d", p, max_run[p], weight_of(p)));
        end
      end
      if (total < longint'(cycles) * 9 / 10) begin
        fail($sformatf("only %0d grants in %0d cycles", total, cycles));
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        $display("  port %0d: %0d grants, longest open wait %0d (bound %0d)", p, grants[p],
                 max_open_wait[p], int'(cfg.starve_limit) + STARVE_SLACK);
      end
      $display("  %0d admissions marked urgent", urgent_admits);
    end

    if (errors != 0) begin
      $fatal(1, "tb_qos_arb: %0d errors", errors);
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
