// Timing unit testbench

module bsl_timing_tb #(
  parameter int NUM_RANKS = 2
);

  import bsl_pkg::*;
  import bsl_timing_ref_pkg::*;

  localparam int MAX_ERRORS = 5;
  localparam int NUM_LEVELS = 4;

  typedef enum int {
    SET_MIN,
    SET_MAX,
    SET_RANDOM,
    SET_MIXED,
    SET_WINDOW
  } set_kind_e;

  typedef struct {
    bit                   valid;
    cmd_e                 cmd;
    logic [MAX_RANKS-1:0] cs;
    int                   bank;
    bit                   bl32;
    int                   waited;
  } cand_t;

  logic                        clk;
  logic                        rst_n;
  issue_t      [1:0]           issue;
  issue_decode_t [1:0]         issue_decode;
  rank_legal_t [MAX_RANKS-1:0] legal;
  logic                        load_valid;
  timing_t                     load;
  logic                        freeze;
  logic                        swap;
  logic signed [2:0]           shift;
  timing_t                     timing;

  // Decode the slots as the scheduler does
  assign issue_decode[0] = decode_issue(issue[0]);
  assign issue_decode[1] = decode_issue(issue[1]);

  bsl_timing #(
    .NUM_RANKS(NUM_RANKS)
  ) u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_issue     (issue),
    .i_issue_decode(issue_decode),
    .o_legal     (legal),
    .i_load_valid(load_valid),
    .i_load      (load),
    .i_freeze    (freeze),
    .i_swap      (swap),
    .i_shift     (shift),
    .o_timing    (timing)
  );

  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  bsl_timing_ref model;

  string     test_name;
  int        cycles;
  set_kind_e set_kind;
  int        swap_every;
  int        reset_cycle;
  bit        window_mode;
  int        errors;
  int        cycle;

  // Coverage of what the run reached
  int        issued[NUM_CMDS];
  int        exact[NUM_RULES];
  int        burst_pair[2][2];
  int        shift_seen[7];
  int        window_across_swap;
  int        swaps;
  int        pairs;

  // Switch sequencing
  int        freeze_before;
  int        freeze_after;
  int        until_swap;
  bit        swap_frozen;
  bit        swap_pending;
  int        next_level;
  int        script_step;
  int        spill;
  cand_t     pending;

  // Random field value: the smallest, the largest or anything between
  function automatic int unsigned pick_field(int width, set_kind_e kind);
    int unsigned largest;
    int unsigned roll;
    largest = (1 << width) - 1;
    roll = $urandom_range(99);
    case (kind)
      SET_MIN: return T_MIN;
      SET_MAX: return largest;
      default: begin
        if (roll < 15) return T_MIN;
        if (roll < 30) return largest;
        if (roll < 60) return $urandom_range((largest < T_MIN + 12) ? largest : T_MIN + 12, T_MIN);
        return $urandom_range(largest, T_MIN);
      end
    endcase
  endfunction

  function automatic timing_t make_set(set_kind_e kind);
    timing_t t;
    set_kind_e k;
    k = kind;
    if (kind == SET_MIXED || kind == SET_WINDOW) begin
      case ($urandom_range(2))
        0: k = SET_MIN;
        1: k = SET_MAX;
        default: k = SET_RANDOM;
      endcase
    end
    t.rcd = T_RCD_W'(pick_field(T_RCD_W, k));
    t.rppb = T_RP_W'(pick_field(T_RP_W, k));
    t.rpab = T_RP_W'(pick_field(T_RP_W, k));
    t.ras = T_RAS_W'(pick_field(T_RAS_W, k));
    t.rc = T_RC_W'(pick_field(T_RC_W, k));
    t.rrd = T_RRD_W'(pick_field(T_RRD_W, k));
    t.faw = T_FAW_W'(pick_field(T_FAW_W, k));
    t.ccd = T_CCD_W'(pick_field(T_CCD_W, k));
    t.ccdmw = T_CCDMW_W'(pick_field(T_CCDMW_W, k));
    t.rtp = T_RTP_W'(pick_field(T_RTP_W, k));
    t.wr = T_WR_W'(pick_field(T_WR_W, k));
    t.wtr = T_WTR_W'(pick_field(T_WTR_W, k));
    t.rtw = T_RTW_W'(pick_field(T_RTW_W, k));
    t.rd_rd_rank = T_RANK_W'(pick_field(T_RANK_W, k));
    t.wr_wr_rank = T_RANK_W'(pick_field(T_RANK_W, k));
    t.wr_rd_rank = T_RANK_W'(pick_field(T_RANK_W, k));
    t.rd_wr_rank = T_RANK_W'(pick_field(T_RANK_W, k));
    t.rfcab = T_RFCAB_W'(pick_field(T_RFCAB_W, k));
    t.rfcpb = T_RFCPB_W'(pick_field(T_RFCPB_W, k));
    t.pbr2pbr = T_PBR2PBR_W'(pick_field(T_PBR2PBR_W, k));
    t.xp = T_XP_W'(pick_field(T_XP_W, k));
    t.cke = T_CKE_W'(pick_field(T_CKE_W, k));
    t.xsr = T_XSR_W'(pick_field(T_XSR_W, k));
    t.sr = T_SR_W'(pick_field(T_SR_W, k));
    t.mrw = T_MRW_W'(pick_field(T_MRW_W, k));
    t.mrd = T_MRD_W'(pick_field(T_MRD_W, k));
    t.mrr = T_MRR_W'(pick_field(T_MRR_W, k));
    t.zqcal = T_ZQCAL_W'(pick_field(T_ZQCAL_W, k));
    t.zqlat = T_ZQLAT_W'(pick_field(T_ZQLAT_W, k));
    t.ppd = T_PPD_W'(pick_field(T_PPD_W, k));
    t.wrdata = T_WRDATA_W'($urandom());
    t.rddata = T_RDDATA_W'($urandom());
    // Keep the window long and the activate spacing short, so the window binds
    if (kind == SET_WINDOW) begin
      t.faw = T_FAW_W'($urandom_range((1 << T_FAW_W) - 1, 24));
      t.rrd = T_RRD_W'($urandom_range(6, T_MIN));
      t.rc = T_RC_W'($urandom_range(12, T_MIN));
      t.ras = T_RAS_W'($urandom_range(8, T_MIN));
      t.rppb = T_RP_W'($urandom_range(8, T_MIN));
      t.rpab = T_RP_W'($urandom_range(8, T_MIN));
      t.rfcpb = T_RFCPB_W'($urandom_range(12, T_MIN));
      t.pbr2pbr = T_PBR2PBR_W'($urandom_range(12, T_MIN));
      t.ppd = T_PPD_W'(T_MIN);
    end
    return t;
  endfunction

  // Random command with its target
  function automatic cand_t random_cand();
    cand_t   c;
    int      roll;
    int      rank;
    roll = $urandom_range(999);
    if (window_mode) begin
      if (roll < 550) c.cmd = CMD_ACT;
      else if (roll < 680) c.cmd = CMD_REFPB;
      else if (roll < 900) c.cmd = CMD_PRE;
      else if (roll < 940) c.cmd = CMD_PREA;
      else if (roll < 970) c.cmd = CMD_RD;
      else c.cmd = CMD_WR;
    end else begin
      if (roll < 180) c.cmd = CMD_ACT;
      else if (roll < 340) c.cmd = CMD_RD;
      else if (roll < 480) c.cmd = CMD_WR;
      else if (roll < 560) c.cmd = CMD_MWR;
      else if (roll < 720) c.cmd = CMD_PRE;
      else if (roll < 760) c.cmd = CMD_PREA;
      else if (roll < 820) c.cmd = CMD_REFPB;
      else if (roll < 835) c.cmd = CMD_REFAB;
      else if (roll < 860) c.cmd = CMD_MRW;
      else if (roll < 890) c.cmd = CMD_MRR;
      else if (roll < 910) c.cmd = CMD_SRE;
      else if (roll < 925) c.cmd = CMD_SRX;
      else if (roll < 945) c.cmd = CMD_PDE;
      else if (roll < 965) c.cmd = CMD_PDX;
      else if (roll < 985) c.cmd = CMD_ZQSTART;
      else c.cmd = CMD_ZQLATCH;
    end
    rank = $urandom_range(NUM_RANKS - 1);
    c.cs = '0;
    c.cs[rank] = 1'b1;
    if (NUM_RANKS > 1 && (c.cmd == CMD_MRW || c.cmd == CMD_SRX) && $urandom_range(2) == 0) begin
      c.cs = '1;
    end
    c.bank = $urandom_range(NUM_BANKS - 1);
    c.bl32 = (c.cmd != CMD_MWR) && ($urandom_range(1) != 0);
    c.valid = 1'b1;
    c.waited = 0;
    return c;
  endfunction

  function automatic int first_phase(phase_mask_t mask, int from);
    for (int q = from; q < NUM_PHASES; q++) begin
      if (mask[q]) return q;
    end
    return -1;
  endfunction

  function automatic int random_phase(phase_mask_t mask, int from);
    int choices[$];
    for (int q = from; q < NUM_PHASES; q++) begin
      if (mask[q]) choices.push_back(q);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  // Count a command that lands exactly on the constraint that held it
  function automatic void note_exact(cand_t c, int phase);
    for (int r = 0; r < NUM_RANKS; r++) begin
      longint e;
      int     binding;
      bit     bl;
      if (!c.cs[r]) continue;
      e = model.earliest(c.cmd, r, c.bank, binding, bl);
      if (binding >= 0 && e == model.now + longint'(phase) * model.tck()) begin
        exact[binding]++;
        if (binding == R_CCD_RD || binding == R_CCD_WR) burst_pair[bl][c.bl32]++;
        if (binding == R_FAW && model.window_swapped[r][0]) window_across_swap++;
      end
    end
  endfunction

  function automatic issue_t to_issue(cand_t c, int phase);
    issue_t i;
    i = '0;
    i.valid = 1'b1;
    i.phase = PHASE_W'(phase);
    i.cmd.cmd = c.cmd;
    i.cmd.cs = c.cs;
    i.cmd.bank = BANK_W'(c.bank);
    i.cmd.row = ROW_W'($urandom());
    i.cmd.col = COL_W'($urandom());
    i.cmd.bl32 = c.bl32;
    i.cmd.mr_addr = MR_ADDR_W'($urandom());
    i.cmd.mr_data = MR_DATA_W'($urandom());
    return i;
  endfunction

  // Two power entries of one kind to one rank in a cycle are left out,
  // because the power state never allows them and they share a counter.
  function automatic bit same_power_entry(cand_t a, cand_t b);
    return (a.cmd == b.cmd) && (a.cmd == CMD_PDE || a.cmd == CMD_SRE) && ((a.cs & b.cs) != '0);
  endfunction

  // Choose up to two commands for this cycle and record them in the model
  task automatic choose(output issue_t [1:0] slots);
    cand_t first;
    cand_t second;
    int    phase0;
    int    phase1;
    slots = '0;
    first.valid = 1'b0;
    phase0 = -1;

    // Issue the waiting command at its first legal phase
    if (pending.valid) begin
      phase0 = first_phase(model.cs_mask(pending.cmd, pending.cs, pending.bank), spill);
      if (phase0 >= 0) begin
        first = pending;
        pending.valid = 1'b0;
      end else if (++pending.waited > 2000) begin
        pending.valid = 1'b0;
      end
    end

    // Otherwise try a few random commands at a random legal phase
    if (!first.valid && $urandom_range(9) < 8) begin
      for (int attempt = 0; attempt < 6; attempt++) begin
        cand_t c;
        c = random_cand();
        phase0 = random_phase(model.cs_mask(c.cmd, c.cs, c.bank), spill);
        if (phase0 >= 0) begin
          first = c;
          break;
        end
      end
    end

    if (first.valid) begin
      note_exact(first, phase0);
      model.issue(first.cmd, first.cs, first.bank, first.bl32, phase0);
      issued[first.cmd]++;
      slots[0] = to_issue(first, phase0);
      spill = (ca_length(first.cmd) == 4) ? phase0 : ((phase0 == 3) ? 1 : 0);

      // Add a second command after a short first one
      if (ca_length(first.cmd) == 2 && phase0 <= 1 && $urandom_range(1) != 0) begin
        for (int attempt = 0; attempt < 6; attempt++) begin
          second = random_cand();
          if (same_power_entry(first, second)) continue;
          phase1 = random_phase(model.cs_mask(second.cmd, second.cs, second.bank), phase0 + 2);
          if (phase1 >= 0) begin
            note_exact(second, phase1);
            model.issue(second.cmd, second.cs, second.bank, second.bl32, phase1);
            issued[second.cmd]++;
            slots[1] = to_issue(second, phase1);
            spill = (ca_length(second.cmd) == 4) ? phase1 : ((phase1 == 3) ? 1 : 0);
            pairs++;
            break;
          end
        end
      end
      if ($urandom_range(1) != 0) begin
        issue_t swap_slot;
        swap_slot = slots[0];
        slots[0] = slots[1];
        slots[1] = swap_slot;
      end
    end else begin
      spill = 0;
    end

    // Pick the next command to wait for
    if (!pending.valid && $urandom_range(2) == 0) begin
      pending = random_cand();
    end
  endtask

  // Compare the registered legality and the bank in force with the model
  task automatic check();
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_legal_t expected;
      expected = model.legal(r);
      if (legal[r] !== expected) begin
        errors++;
        $display("cycle %0d rank %0d: legality differs from the model (tCK %0d)", cycle, r,
                 model.now / model.tck());
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (legal[r].bank[b] !== expected.bank[b]) begin
            $display("  bank %0d act %b/%b rd %b/%b wr %b/%b mwr %b/%b pre %b/%b refpb %b/%b", b,
                     legal[r].bank[b].act, expected.bank[b].act, legal[r].bank[b].rd16,
                     expected.bank[b].rd16, legal[r].bank[b].wr16, expected.bank[b].wr16,
                     legal[r].bank[b].mwr, expected.bank[b].mwr, legal[r].bank[b].pre,
                     expected.bank[b].pre, legal[r].bank[b].refpb, expected.bank[b].refpb);
          end
        end
        $display("  prea %b/%b refab %b/%b mrw %b/%b mrr %b/%b sre %b/%b srx %b/%b", legal[r].prea,
                 expected.prea, legal[r].refab, expected.refab, legal[r].mrw, expected.mrw,
                 legal[r].mrr, expected.mrr, legal[r].sre, expected.sre, legal[r].srx,
                 expected.srx);
        $display("  pde %b/%b pdx %b/%b zqstart %b/%b zqlatch %b/%b", legal[r].pde, expected.pde,
                 legal[r].pdx, expected.pdx, legal[r].zqstart, expected.zqstart, legal[r].zqlatch,
                 expected.zqlatch);
        $error("legality mismatch on rank %0d in cycle %0d", r, cycle);
      end
    end
    if (timing !== model.in_force) begin
      errors++;
      $error("timing bank in force differs from the model in cycle %0d", cycle);
    end
    if (errors >= MAX_ERRORS) $fatal(1, "too many mismatches");
  endtask

  // Level of the next operating point, scripted at first to reach every shift
  function automatic int choose_level();
    int script[8] = '{3, 0, 2, 0, 1, 0, 0, 3};
    if (set_kind == SET_MIXED && script_step < 8) return script[script_step++];
    return $urandom_range(NUM_LEVELS - 1);
  endfunction

  // Plan the freeze around the next swap
  task automatic plan_switch();
    freeze_before = $urandom_range(3);
    freeze_after = $urandom_range(3);
    swap_frozen = ($urandom_range(4) != 0);
    if (!swap_frozen) begin
      freeze_before = 0;
      freeze_after = 0;
    end
    next_level = choose_level();
    swap_pending = 1'b1;
  endtask

  task automatic drive_idle();
    issue <= '0;
    load_valid <= 1'b0;
    load <= '0;
    freeze <= 1'b0;
    swap <= 1'b0;
    shift <= '0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "timing";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("swap_every=%d", swap_every)) swap_every = 0;
    if (!$value$plusargs("reset_at=%d", reset_cycle)) reset_cycle = -1;
    window_mode = $test$plusargs("window");
    set_kind = SET_RANDOM;
    if ($test$plusargs("sets_min")) set_kind = SET_MIN;
    if ($test$plusargs("sets_max")) set_kind = SET_MAX;
    if ($test$plusargs("sets_mixed")) set_kind = SET_MIXED;
    if (window_mode) set_kind = SET_WINDOW;
    $display("%s: %0d ranks, %0d cycles, sets %s, swap every %0d", test_name, NUM_RANKS, cycles,
             set_kind.name(), swap_every);

    model = new(NUM_RANKS);
    errors = 0;
    pending.valid = 1'b0;
    spill = 0;
    swap_pending = 1'b0;
    script_step = 0;
    until_swap = swap_every;
    drive_idle();

    // Reset with the first set loaded right after
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Bring the first set into force
    begin
      timing_t first_set;
      first_set = make_set(set_kind);
      check();
      load_valid <= 1'b1;
      load <= first_set;
      swap <= 1'b1;
      model.step(1'b0, 1'b1, 0, 1'b1, first_set);
      @(negedge clk);
      drive_idle();
    end

    for (cycle = 0; cycle < cycles; cycle++) begin
      issue_t [1:0] slots;
      bit           frozen;
      bit           swapping;
      bit           loading;
      timing_t      new_set;
      int           level_now;

      // Reset in mid-traffic, then issue in the first cycle after it
      if (cycle == reset_cycle) begin
        $display("%s: reset in cycle %0d", test_name, cycle);
        rst_n <= 1'b0;
        for (int c = 0; c < 3; c++) begin
          issue <= ($bits(issue))'({$urandom(), $urandom(), $urandom(), $urandom()});
          freeze <= 1'($urandom());
          swap <= 1'($urandom());
          load_valid <= 1'($urandom());
          @(negedge clk);
        end
        drive_idle();
        rst_n <= 1'b1;
        model = new(NUM_RANKS);
        pending.valid = 1'b0;
        spill = 0;
        swap_pending = 1'b0;
        freeze_after = 0;
        until_swap = swap_every;
      end

      check();
      slots = '0;
      frozen = 1'b0;
      swapping = 1'b0;
      loading = 1'b0;
      new_set = '0;
      level_now = model.level;

      // Step the switch sequence
      if (swap_every > 0 && !swap_pending && --until_swap <= 0) plan_switch();
      if (swap_pending) begin
        if (freeze_before > 0) begin
          frozen = 1'b1;
          freeze_before--;
        end else begin
          frozen = swap_frozen;
          swapping = 1'b1;
          swap_pending = 1'b0;
          until_swap = $urandom_range(swap_every, 1);
        end
      end else if (freeze_after > 0) begin
        frozen = 1'b1;
        freeze_after--;
      end

      // Load the next set now and then, sometimes in the swap cycle itself
      if ((swapping && $urandom_range(3) == 0) || $urandom_range(199) == 0) begin
        loading = 1'b1;
        new_set = make_set(set_kind);
      end

      if (!frozen && !swapping) begin
        choose(slots);
      end else begin
        spill = 0;
      end

      issue <= slots;
      freeze <= frozen;
      swap <= swapping;
      shift <= swapping ? 3'(level_now - next_level) : 3'(0);
      load_valid <= loading;
      load <= new_set;

      if (swapping) begin
        swaps++;
        shift_seen[level_now-next_level+3]++;
        model.step(frozen, 1'b1, next_level, loading, new_set);
      end else begin
        model.step(frozen, 1'b0, level_now, loading, new_set);
      end

      if (cycle % 5000 == 0) begin
        $display("%s: cycle %0d, tCK %0d units, %0d swaps, %0d errors", test_name, cycle,
                 model.tck(), swaps, errors);
      end
      @(negedge clk);
    end
    check();

    // Report what was reached
    $display("%s: commands issued", test_name);
    for (int c = 1; c < NUM_CMDS; c++) begin
      cmd_e command;
      command = cmd_e'(c);
      $display("  %s %0d", command.name(), issued[c]);
    end
    $display("%s: commands issued exactly at the binding constraint", test_name);
    for (int r = 0; r < NUM_RULES; r++) begin
      $display("  %s %0d", rule_name(r), exact[r]);
    end
    $display("%s: exact tCCD hits by burst pair 16-16 %0d, 16-32 %0d, 32-16 %0d, 32-32 %0d",
             test_name, burst_pair[0][0], burst_pair[0][1], burst_pair[1][0], burst_pair[1][1]);
    $display("%s: %0d swaps, shifts -3..+3: %0d %0d %0d %0d %0d %0d %0d, %0d pairs", test_name,
             swaps, shift_seen[0], shift_seen[1], shift_seen[2], shift_seen[3], shift_seen[4],
             shift_seen[5], shift_seen[6], pairs);
    $display("%s: %0d activates held exactly by a window that crossed a swap", test_name,
             window_across_swap);

    // Check that the run reached what it is for
    if (set_kind == SET_MIXED) begin
      for (int s = 0; s < 7; s++) begin
        if (shift_seen[s] == 0) $error("shift %0d never exercised", s - 3);
      end
    end
    if (window_mode && window_across_swap == 0) $error("no window crossed a swap");
    if (set_kind == SET_RANDOM || set_kind == SET_MIN) begin
      for (int a = 0; a < 2; a++) begin
        for (int b = 0; b < 2; b++) begin
          if (burst_pair[a][b] == 0 && set_kind == SET_RANDOM)
            $error("no exact tCCD hit for burst pair %0d-%0d", a, b);
        end
      end
    end
    if (errors == 0) $display("PASS %s", test_name);
    $finish;
  end

endmodule
