// Address map and scheduler feature tests

class bsl_feature_tests extends bsl_refresh_rule_tests;

  localparam logic [APB_ADDR_W-1:0] REG_AMAP0 = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_AMAP1 = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_SCHED = 12'h034;
  localparam int ERR_SOURCE_TEMP_MISS = 7;

  typedef struct {
    longint unsigned cycle;
    int              channel;
    int              phase;
    dfi_cmd_t        cmd;
  } dfi_record_t;

  // The command log is filled by a forked sampler, so it is a member
  dfi_record_t dfi_log[$];
  bit          dfi_logging;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    if (!starts_with(base, "feat_")) return;
    power_up_mode = 1;
    refresh_check_mode = 1;
    case (base)
      // Refresh, polls and calibration close pages, which would hide the page close
      "feat_page_policy": begin
        refresh_cfg.enable = 1'b0;
        refresh_cfg.temp_enable = 1'b0;
        refresh_cfg.zq_enable = 1'b0;
      end
      "feat_rpab_exact": refresh_cfg.per_bank = 1'b0;
      "feat_err_channel": refresh_cfg.temp_interval = 24'd100;
      default: ;
    endcase
  endfunction

  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      "feat_addr_map":    test_feat_addr_map();
      "feat_page_policy": test_feat_page_policy();
      "feat_dual_issue":  test_feat_dual_issue(cycles > 0 ? cycles : 4000);
      "feat_urgency":     test_feat_urgency();
      "feat_rpab_exact":  test_feat_rpab_exact(cycles > 0 ? cycles : 40000);
      "feat_err_channel": test_feat_err_channel();
      default: super.run_more(base, cycles, found);
    endcase
  endtask

  // DFI command log

  task dfi_log_start();
    dfi_log.delete();
    if (dfi_logging) return;
    dfi_logging = 1;
    fork
      while (dfi_logging) begin
        @(posedge tb.clk);
        if (tb.rst_n) begin
          for (int c = 0; c < num_channels; c++) begin
            for (int p = 0; p < NUM_PHASES; p++) begin
              if (tb.cmd[c][p].cmd != CMD_NOP) begin
                dfi_record_t rec;
                rec.cycle = tb.cycle;
                rec.channel = c;
                rec.phase = p;
                rec.cmd = tb.cmd[c][p];
                dfi_log.push_back(rec);
              end
            end
          end
        end
      end
    join_none
  endtask

  function int rank_of(dfi_cmd_t cmd);
    for (int r = 0; r < MAX_RANKS; r++) if (cmd.cs[r]) return r;
    return -1;
  endfunction

  function bit is_column(cmd_e cmd);
    return cmd inside {CMD_RD, CMD_WR, CMD_MWR, CMD_MRR};
  endfunction

  function bit is_rank_wide(cmd_e cmd);
    return cmd inside {CMD_PREA, CMD_REFAB, CMD_SRE, CMD_SRX, CMD_PDE, CMD_PDX, CMD_MRW, CMD_MRR,
                       CMD_ZQSTART, CMD_ZQLATCH};
  endfunction

  function int ca_length(cmd_e cmd);
    return (cmd inside {CMD_PRE, CMD_PREA, CMD_REFAB, CMD_REFPB, CMD_SRE, CMD_SRX, CMD_PDE, CMD_PDX}) ? 2 : 4;
  endfunction

  // Two commands that may not be decided in one cycle
  function bit linked(dfi_cmd_t a, dfi_cmd_t b);
    if (is_column(a.cmd) && is_column(b.cmd)) return 1;
    if ((a.cs & b.cs) == '0) return 0;
    if (is_rank_wide(a.cmd) || is_rank_wide(b.cmd)) return 1;
    if (a.bank == b.bank) return 1;
    if (a.cmd inside {CMD_ACT, CMD_REFPB} && b.cmd inside {CMD_ACT, CMD_REFPB}) return 1;
    if (a.cmd inside {CMD_PRE, CMD_PREA} && b.cmd inside {CMD_PRE, CMD_PREA}) return 1;
    return 0;
  endfunction

  // Address map

  // Fields of a byte address by the decode rules of the specification
  function void decode_address(addr_map_t m, logic [AXI_ADDR_W-1:0] a, output int channel, output int rank,
                               output int bank, output int row, output int col);
    int low;
    int group;
    low = int'(m.col_low_bits);
    group = 0;
    for (int i = 0; i < 6; i++) begin
      if (i < low) group |= int'(a[5 + i]) << i;
      else group |= int'(a[int'(m.col_high_pos) + i - low]) << i;
    end
    col = group << 4;
    row = int'((a >> m.row_pos) & ((AXI_ADDR_W'(1) << row_bits(m.density)) - 1));
    bank = int'((a >> m.bank_pos) & 7);
    if (m.bank_hash) bank ^= row & 7;
    rank = m.two_ranks ? int'(a[m.rank_pos]) : 0;
    channel = m.two_channels ? int'(a[m.chan_pos]) : 0;
  endfunction

  function string place_text(int channel, int rank, int bank, int row, int col);
    return $sformatf("channel %0d rank %0d bank %0d row 0x%05h col 0x%03h", channel, rank, bank, row, col);
  endfunction

  // Compare the column commands of one kind in the log with the places expected
  function int match_places(string kind, int expected[string]);
    int open_row[MAX_CHANNELS][MAX_RANKS][NUM_BANKS];
    int left[string];
    int mismatches;
    left = expected;
    mismatches = 0;
    foreach (open_row[c, r, b]) open_row[c][r][b] = -1;
    foreach (dfi_log[i]) begin
      dfi_record_t rec;
      int r;
      string place;
      bit wanted;
      rec = dfi_log[i];
      r = rank_of(rec.cmd);
      if (rec.cmd.cmd == CMD_ACT) open_row[rec.channel][r][rec.cmd.bank] = int'(rec.cmd.row);
      if (kind == "write") wanted = rec.cmd.cmd inside {CMD_WR, CMD_MWR};
      else wanted = rec.cmd.cmd == CMD_RD;
      if (!wanted) continue;
      place = place_text(rec.channel, r, rec.cmd.bank, open_row[rec.channel][r][rec.cmd.bank], rec.cmd.col);
      if (left.exists(place) && left[place] > 0) begin
        left[place]--;
      end else begin
        mismatches++;
        if (mismatches <= 8) $error("%s: %s %s at cycle %0d matches no address", test_name, rec.cmd.cmd.name(),
                                    place, rec.cycle);
      end
    end
    foreach (left[place]) begin
      if (left[place] > 0) begin
        mismatches++;
        if (mismatches <= 8) $error("%s: no %s command reached %s", test_name, kind, place);
      end
    end
    return mismatches;
  endfunction

  // A map with every field moved, 4 Gb and bank hashing on
  function addr_map_t feature_map();
    addr_map_t m;
    int pos;
    m = amap;
    m.density = DENSITY_4GB;
    m.bank_hash = 1'b1;
    m.col_low_bits = 3'd2;
    m.bank_pos = AMAP_POS_W'(7);
    pos = 10;
    if (m.two_channels) begin
      m.chan_pos = AMAP_POS_W'(pos);
      pos++;
    end
    if (m.two_ranks) begin
      m.rank_pos = AMAP_POS_W'(pos);
      pos++;
    end
    m.col_high_pos = AMAP_POS_W'(pos);
    m.row_pos = AMAP_POS_W'(pos + 4);
    return m;
  endfunction

  task program_map(addr_map_t m);
    logic [APB_DATA_W-1:0] words[2];
    logic [APB_DATA_W-1:0] data;
    words[0] = {2'b0, m.col_high_pos, 5'b0, m.col_low_bits, 7'b0, m.bank_hash, 2'b0, m.two_ranks,
                m.two_channels, 2'b0, m.density};
    words[1] = {2'b0, m.row_pos, 2'b0, m.rank_pos, 2'b0, m.bank_pos, 2'b0, m.chan_pos};
    reg_write(REG_AMAP0, words[0]);
    reg_write(REG_AMAP1, words[1]);
    reg_read(REG_AMAP0, data);
    check(data == words[0], $sformatf("AMAP0 reads 0x%08h, wrote 0x%08h", data, words[0]));
    reg_read(REG_AMAP1, data);
    check(data == words[1], $sformatf("AMAP1 reads 0x%08h, wrote 0x%08h", data, words[1]));
    amap = m;
    guard.amap = m;
    capacity = longint'(1) << (5 + 6 + 3 + row_bits(m.density) + (m.two_ranks ? 1 : 0) +
                               (m.two_channels ? 1 : 0));
    model.capacity = capacity;
    note($sformatf("address map AMAP0 0x%08h AMAP1 0x%08h, capacity %0d MB", words[0], words[1], capacity >> 20));
  endtask

  task test_feat_addr_map();
    addr_map_t m;
    int address_bits;
    logic [AXI_ADDR_W-1:0] addrs[$];
    bit used[logic [AXI_ADDR_W-1:0]];
    bsl_axi_txn writes[$];
    bsl_axi_txn reads[$];
    bsl_axi_txn outside;
    int expected[string];
    int mismatches;

    // Program the map before any traffic
    m = feature_map();
    program_map(m);
    repeat (4) @(posedge tb.clk);

    // Walk a one through every address bit, then random places
    address_bits = 5 + 6 + 3 + row_bits(m.density) + (m.two_ranks ? 1 : 0) + (m.two_channels ? 1 : 0);
    addrs.push_back('0);
    for (int b = 5; b < address_bits; b++) addrs.push_back(AXI_ADDR_W'(1) << b);
    while (addrs.size() < address_bits + 24) begin
      logic [AXI_ADDR_W-1:0] a;
      a = AXI_ADDR_W'({$urandom(), $urandom()}) & (AXI_ADDR_W'(capacity) - 1) & ~AXI_ADDR_W'(31);
      if (!used.exists(a)) addrs.push_back(a);
      used[a] = 1;
    end
    foreach (addrs[i]) begin
      int channel;
      int rank;
      int bank;
      int row;
      int col;
      string place;
      decode_address(m, addrs[i], channel, rank, bank, row, col);
      place = place_text(channel, rank, bank, row, col);
      expected[place] = expected.exists(place) ? expected[place] + 1 : 1;
    end

    // Write every address
    note($sformatf("write 32 bytes at each of %0d addresses", addrs.size()));
    dfi_log_start();
    foreach (addrs[i]) writes.push_back(write_block(be_port(i), addrs[i], 32, 1));
    drain(40000);
    quiesce();
    mismatches = match_places("write", expected);
    note($sformatf("%0d writes, %0d placed against the map", addrs.size(), addrs.size() - mismatches));
    check(mismatches == 0, $sformatf("%0d write commands placed against the map", mismatches));

    // Read every address back
    note("read each address back");
    dfi_log_start();
    foreach (addrs[i]) reads.push_back(read_block(be_port(i + 1), addrs[i], 32, 2));
    drain(40000);
    quiesce();
    mismatches = match_places("read", expected);
    note($sformatf("%0d reads, %0d placed against the map", addrs.size(), addrs.size() - mismatches));
    check(mismatches == 0, $sformatf("%0d read commands placed against the map", mismatches));
    foreach (reads[i]) compare(writes[i], reads[i]);

    // Check the capacity of the smaller density
    outside = read_block(1, AXI_ADDR_W'(capacity), 32, 3);
    wait_done(outside, 5000);
    check(outside.rresp.size() > 0 && outside.rresp[0] == RESP_DECERR,
          $sformatf("read at the capacity 0x%09h did not return DECERR", capacity));
  endtask

  // Page policy

  // Read rows of one bank of channel 0 rank 0 together, then wait for the
  // bank to close. The gap runs from the last column command to the PRE.
  task page_round(int bank, int rows[$], output int gap);
    bsl_axi_txn reads[$];
    longint last_col;
    int waited;
    dfi_log_start();
    foreach (rows[i]) reads.push_back(read_block(1, dram_addr(0, 0, bank, rows[i], 0), 64, 1));
    foreach (reads[i]) wait_done(reads[i], 5000);
    last_col = -1;
    foreach (dfi_log[i])
      if (dfi_log[i].channel == 0 && dfi_log[i].cmd.cs[0] && dfi_log[i].cmd.bank == bank &&
          dfi_log[i].cmd.cmd == CMD_RD) last_col = longint'(dfi_log[i].cycle);
    check(last_col >= 0, $sformatf("no RD to bank %0d", bank));
    gap = -1;
    waited = 0;
    while (gap < 0 && waited < 1000) begin
      @(posedge tb.clk);
      waited++;
      foreach (dfi_log[i]) begin
        if (dfi_log[i].channel == 0 && dfi_log[i].cmd.cs[0] && longint'(dfi_log[i].cycle) > last_col &&
            ((dfi_log[i].cmd.cmd == CMD_PRE && dfi_log[i].cmd.bank == bank) || dfi_log[i].cmd.cmd == CMD_PREA)) begin
          gap = int'(longint'(dfi_log[i].cycle) - last_col);
          break;
        end
      end
    end
    check(gap >= 0, $sformatf("bank %0d still open 1000 cycles after its last read", bank));
  endtask

  task set_sched(int page_idle, int age_limit);
    reg_write(REG_SCHED, {16'h0, 8'(age_limit), 8'(page_idle)});
    note($sformatf("page idle %0d cycles, age limit %0d cycles", page_idle, age_limit));
  endtask

  // Two-bit predictor per bank: reset weakly open, a conflict PRE moves it
  // toward closed, reopening the row that a page close shut moves it toward open
  task test_feat_page_policy();
    int idle_values[2] = '{48, 120};
    int gap;
    int row;
    int close_bound;
    row = 300;

    // Check the idle close of an open-predicted bank
    foreach (idle_values[k]) begin
      set_sched(idle_values[k], 255);
      page_round(2 + k, {row}, gap);
      note($sformatf("bank %0d, predictor open: closed %0d cycles after the read, page idle %0d", 2 + k, gap,
                     idle_values[k]));
      check(gap >= idle_values[k] && gap <= idle_values[k] + 4, $sformatf(
            "open page closed %0d cycles after its read, expected %0d to %0d", gap, idle_values[k],
            idle_values[k] + 4));
      row++;
    end

    // Drive bank 2 to closed with two conflicts
    close_bound = idle_values[1] / 3;
    for (int k = 0; k < 2; k++) begin
      page_round(2, {row, row + 1}, gap);
      note($sformatf("conflict %0d on bank 2: closed %0d cycles after the second read", k + 1, gap));
      check(gap < close_bound, $sformatf("bank 2 left open %0d cycles after conflict %0d", gap, k + 1));
      row += 2;
    end

    // Check that a closed-predicted bank closes at once
    page_round(2, {row}, gap);
    note($sformatf("bank 2, predictor closed: closed %0d cycles after the read", gap));
    check(gap < close_bound, $sformatf("closed-predicted page stayed open %0d cycles", gap));

    // Reopen the row the page close shut, so that the predictor turns back to open
    page_round(2, {row}, gap);
    note($sformatf("first reopen of row %0d: closed %0d cycles after the read", row, gap));
    check(gap < close_bound, $sformatf("predictor turned open after one reopen, page held %0d cycles", gap));
    page_round(2, {row}, gap);
    note($sformatf("second reopen of row %0d: closed %0d cycles after the read", row, gap));
    check(gap >= idle_values[1] && gap <= idle_values[1] + 4, $sformatf(
          "predictor did not turn open after two reopens, page held %0d cycles", gap));
  endtask

  // Two commands in one cycle

  task test_feat_dual_issue(int cycles);
    longint unsigned stop_at;
    int pairs;
    int pair_kinds[string];
    int bad;
    int rows[3] = '{400, 401, 402};
    foreach (masters[p]) begin
      masters[p].max_reads = 6;
      masters[p].max_writes = 6;
    end

    // Random traffic over every bank, rank and channel, with row conflicts
    note($sformatf("random reads and writes over three rows of every bank for %0d cycles", cycles));
    dfi_log_start();
    stop_at = tb.cycle + cycles;
    while (tb.cycle < stop_at) begin
      for (int p = 1; p < num_ports; p++) begin
        if (masters[p].ar_q.size() + masters[p].aw_q.size() < 4) begin
          logic [AXI_ADDR_W-1:0] a;
          a = dram_addr($urandom_range(num_channels - 1, 0), $urandom_range(num_ranks - 1, 0),
                        $urandom_range(7, 0), rows[$urandom_range(2, 0)], 64 * $urandom_range(15, 0));
          if ($urandom_range(2, 0) == 0) void'(write_block(p, a, 64, 1));
          else void'(read_block(p, a, 64, 1));
        end
      end
      @(posedge tb.clk);
    end
    drain(40000);
    quiesce();
    dfi_logging = 0;

    // Check the pairs of each cycle and the CA bus over the whole log
    pairs = 0;
    bad = 0;
    for (int c = 0; c < num_channels; c++) begin
      dfi_record_t same[$];
      longint ca_free;
      longint unsigned cycle;
      ca_free = -1;
      cycle = 0;
      foreach (dfi_log[i]) begin
        dfi_record_t rec;
        longint start;
        rec = dfi_log[i];
        if (rec.channel != c) continue;
        start = 4 * longint'(rec.cycle) + rec.phase;
        if (start < ca_free) begin
          bad++;
          $error("%s: channel %0d %s at cycle %0d phase %0d starts inside the CA slot of the previous command",
                 test_name, c, rec.cmd.cmd.name(), rec.cycle, rec.phase);
        end
        ca_free = start + ca_length(rec.cmd.cmd);
        if (same.size() > 0 && same[0].cycle != rec.cycle) same.delete();
        same.push_back(rec);
        if (same.size() > 2) begin
          bad++;
          $error("%s: channel %0d has %0d commands in cycle %0d", test_name, c, same.size(), rec.cycle);
        end else if (same.size() == 2) begin
          string kind;
          pairs++;
          kind = $sformatf("%s+%s%s", same[0].cmd.cmd.name(), same[1].cmd.cmd.name(),
                           ((same[0].cmd.cs & same[1].cmd.cs) != '0) ? " same rank" : " other rank");
          pair_kinds[kind] = pair_kinds.exists(kind) ? pair_kinds[kind] + 1 : 1;
          if (linked(same[0].cmd, same[1].cmd)) begin
            bad++;
            $error("%s: channel %0d cycle %0d decides linked commands %s", test_name, c, rec.cycle, kind);
          end
        end
      end
    end
    foreach (pair_kinds[kind]) note($sformatf("%0d cycles decided %s", pair_kinds[kind], kind));
    note($sformatf("%0d commands in %0d cycles, %0d cycles with two commands", dfi_log.size(), cycles, pairs));
    check(pairs > 0, "no cycle decided two commands");
    check(bad == 0, $sformatf("%0d cycles broke the placement rules", bad));
  endtask

  // Starvation and urgency

  // Ports 2 and 3 keep row hits to bank 4 of channel 0 rank 0 queued, and
  // port 1 reads another row of that bank. Without urgency its PRE loses to
  // the hits until the entry is aged.
  localparam int STARVED_CYCLES = 4000;

  task urgency_phase(int starve_limit, int age_limit, int victims, output longint unsigned worst);
    int column;
    worst = 0;
    column = 0;
    reg_write(REG_QOS, {6'h0, 10'(starve_limit), 4'd15, 4'd15, 4'd1, 4'd1});
    note($sformatf("weights 1, 15, 15, starvation limit %0d cycles, age limit %0d cycles", starve_limit, age_limit));
    for (int v = 0; v < victims; v++) begin
      bsl_axi_txn victim;
      bit late;
      victim = null;
      late = 0;
      dfi_log_start();
      while (victim == null || (!victim.done && !late)) begin
        for (int p = 2; p < num_ports; p++) begin
          if (masters[p].ar_q.size() < 4) begin
            void'(read_block(p, dram_addr(0, 0, 4, 500, 64 * (column % 32)), 64, 1));
            column++;
          end
        end
        if (victim == null && tb.cycle % 64 == 0) victim = read_block(1, dram_addr(0, 0, 4, 501 + v, 0), 64, 2);
        late = victim != null && victim.accepted && tb.cycle - victim.accept_cycle > STARVED_CYCLES;
        @(posedge tb.clk);
      end

      // Stop the hits once a read has starved, so that it can finish
      if (late) begin
        int hits;
        int precharges;
        hits = 0;
        precharges = 0;
        foreach (dfi_log[i]) begin
          if (dfi_log[i].channel != 0 || !dfi_log[i].cmd.cs[0] || dfi_log[i].cmd.bank != 4 ||
              dfi_log[i].cycle <= victim.accept_cycle) continue;
          if (dfi_log[i].cmd.cmd == CMD_RD) hits++;
          if (dfi_log[i].cmd.cmd inside {CMD_PRE, CMD_PREA}) precharges++;
        end
        note($sformatf("port 1 read of row %0d still waits after %0d cycles, in which bank 4 took %0d RDs and %0d precharges",
                       501 + v, STARVED_CYCLES, hits, precharges));
        wait_done(victim, 20000);
        worst = tb.cycle - victim.accept_cycle;
        break;
      end
      note($sformatf("port 1 read of row %0d took %0d cycles", 501 + v, victim.done_cycle - victim.accept_cycle));
      if (victim.done_cycle - victim.accept_cycle > worst) worst = victim.done_cycle - victim.accept_cycle;
    end
    drain(40000);
    note($sformatf("worst port 1 read latency %0d cycles over %0d reads", worst, victims));
  endtask

  task test_feat_urgency();
    int age_limit;
    int starve_limit;
    longint unsigned worst_without;
    longint unsigned worst_with;
    age_limit = 255;
    starve_limit = 16;
    foreach (masters[p]) begin
      masters[p].max_reads = 16;
      masters[p].max_writes = 16;
    end
    set_sched(255, age_limit);

    // Show the starvation with the timers out of reach
    urgency_phase(1023, age_limit, 8, worst_without);
    check(worst_without >= age_limit, $sformatf(
          "port 1 was served within %0d cycles without urgency, so the traffic does not starve it", worst_without));

    // Let the timers escalate
    urgency_phase(starve_limit, age_limit, 8, worst_with);
    note($sformatf("arbiter bound %0d open cycles for a head", starve_limit + 4 * (num_ports - 1) + 1));
    check(worst_with < age_limit, $sformatf(
          "port 1 read took %0d cycles with a starvation limit of %0d, not before the age limit of %0d",
          worst_with, starve_limit, age_limit));
  endtask

  // tRPab at exactly its minimum

  task test_feat_rpab_exact(int cycles);
    longint unsigned stop_at;
    int start_hits;
    int hits;
    int preas;
    int rows[2] = '{600, 601};
    set_sched(255, 128);
    start_hits = rule_hits("rpab");
    preas = spacing.commands.exists("CMD_PREA") ? spacing.commands["CMD_PREA"] : 0;

    // Keep several banks of every rank open while all-bank refresh runs
    note($sformatf("row hits over six banks of every rank for %0d cycles, all-bank refresh", cycles));
    foreach (masters[p]) begin
      masters[p].max_reads = 4;
      masters[p].max_writes = 4;
    end
    stop_at = tb.cycle + cycles;
    while (tb.cycle < stop_at) begin
      for (int p = 1; p < num_ports; p++) begin
        if (masters[p].ar_q.size() + masters[p].aw_q.size() < 2) begin
          logic [AXI_ADDR_W-1:0] a;
          a = dram_addr($urandom_range(num_channels - 1, 0), $urandom_range(num_ranks - 1, 0),
                        $urandom_range(5, 0), rows[$urandom_range(1, 0)], 64 * $urandom_range(15, 0));
          if ($urandom_range(3, 0) == 0) void'(write_block(p, a, 64, 1));
          else void'(read_block(p, a, 64, 1));
        end
      end
      repeat ($urandom_range(40, 1)) @(posedge tb.clk);
    end
    drain(40000);
    quiesce();
    hits = rule_hits("rpab") - start_hits;
    preas = (spacing.commands.exists("CMD_PREA") ? spacing.commands["CMD_PREA"] : 0) - preas;
    note($sformatf("%0d PREA and %0d REFAB, %0d commands at exactly tRPab (%0d tCK), smallest spacing seen %0d tCK",
                   preas, spacing.refab_count, hits, timing.rpab, spacing.seen("rpab")));
    check(preas > 0, "no PREA was sent");
    check(hits > 0, "no command came at exactly tRPab after a PREA");
  endtask

  // Channel of the temperature error capture

  task test_feat_err_channel();
    check(num_channels == 2, "the test needs both channels");
    err_channel_case(1);
    err_channel_case(0);
  endtask

  // A readout that misses the table on one channel only, then the capture
  task err_channel_case(int channel);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] addr_word;
    logic [APB_DATA_W-1:0] info_word;
    logic [APB_ADDR_W-1:0] block;
    real limit_ns;
    real stop_ns;
    bit seen;
    int rank;
    block = REG_ERR_BASE + APB_ADDR_W'(8 * ERR_SOURCE_TEMP_MISS);
    limit_ns = 4.0 * REF_TICK_NS * real'(refresh_cfg.temp_interval) + 20000.0;

    // Start from a clear source
    read_irq_status(status);
    check(!status[IRQ_TEMP_MISS], $sformatf("TEMP_MISS already set before channel %0d misses", channel));

    // Miss the table on this channel
    device_temperature(8'h00, MAX_CHANNELS'(1) << channel);
    wait_irq_bit(IRQ_TEMP_MISS, limit_ns, seen, status);
    check(seen, $sformatf("no TEMP_MISS within %0.0f ns of the miss on channel %0d", limit_ns, channel));
    rank = tb.dev_mr4_first_rank[channel];
    note($sformatf("TEMP_MISS raised, first MR4 readout of the missing code on channel %0d rank %0d",
                   channel, rank));

    // Read the capture block
    reg_read(block, addr_word);
    reg_read(block + APB_ADDR_W'(4), info_word);
    note($sformatf("capture ADDR 0x%08h INFO word 0x%08h", addr_word, info_word));
    check(addr_word == APB_DATA_W'(channel), $sformatf("ADDR reads %0d, expected channel %0d",
                                                        addr_word, channel));
    check(info_word[0] == 1'b0, "ADDR_HIGH set for a temperature capture");
    check(rank >= 0 && int'(info_word[9:8]) == rank, $sformatf("PORT reads %0d, expected rank %0d",
                                                              info_word[9:8], rank));
    check(info_word[23:16] == 8'h00, $sformatf("INFO reads 0x%02h, expected the readout 0x00",
                                               info_word[23:16]));

    // Restore the code and let the missing readouts still in flight land first
    device_temperature(8'h03, MAX_CHANNELS'(1) << channel);
    stop_ns = tb.now_ns + limit_ns;
    while (tb.dev_mr4_first_rank[channel] < 0 && tb.now_ns < stop_ns) @(posedge tb.clk);
    check(tb.dev_mr4_first_rank[channel] >= 0, $sformatf("no MR4 readout on channel %0d after the restore",
                                                         channel));
    wait_ns(2000.0);

    // Clear the source and see that it stays clear over two polls
    clear_irq(APB_DATA_W'(1) << IRQ_TEMP_MISS);
    wait_ns(2.0 * REF_TICK_NS * real'(refresh_cfg.temp_interval));
    read_irq_status(status);
    check(!status[IRQ_TEMP_MISS], $sformatf("TEMP_MISS raised again after channel %0d was restored", channel));
  endtask

endclass
