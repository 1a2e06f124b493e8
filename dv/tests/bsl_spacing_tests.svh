// Timing-set spacing tests

class bsl_spacing_tests extends bsl_top_tests;

  // Spacing rules of the device model, in its rule order
  string           rule_names[$] = '{"rcd", "ras", "rc", "rppb", "rpab", "rtp", "wr", "ccdmw", "rrd", "faw",
                                     "ppd", "rfcpb", "pbr2pbr", "rfcab", "ccd_rd", "ccd_wr", "rtw", "wtr",
                                     "rd_rd_rank", "wr_wr_rank", "rd_wr_rank", "wr_rd_rank"};

  // Exact-minimum counts at the start of a phase, and over the whole test
  int              hits_start[string];
  int              hits_total[string];
  int              row_next;
  string           no_rules[$];

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
    row_next = 200;
  endfunction

  // Tests that switch operating points need initialization, so they run
  // the power-up sequence, and refresh accounting with it
  virtual function void configure_maintenance();
    string base;
    base = base_name(test_name);
    super.configure_maintenance();
    if (base == "timing_commit" || base == "min_spacing_4tck" || base == "max_spacing" ||
        base == "burst_gap_4tck" || (base.len() > 14 && base.substr(0, 13) == "mixed_spacing_")) begin
      power_up_mode = 1;
      refresh_check_mode = 1;
    end
  endfunction

  // Select a test of this class by its base name
  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    if (base == "min_spacing_4tck") test_min_spacing_4tck();
    else if (base == "timing_commit") test_timing_commit();
    else if (base == "max_spacing") test_max_spacing();
    else if (base == "burst_gap_4tck") test_burst_gap_4tck();
    else if (base.len() > 14 && base.substr(0, 13) == "mixed_spacing_") test_mixed_spacing(4);
    else found = 0;
  endtask

  // Timing sets

  // Every field at 4 tCK and the PHY latencies at their reset values, except
  // ccd and the same-direction rank gaps. These stay at the 8 tCK of a BL16
  // burst, because two bursts closer than that overlap on the data bus.
  function timing_t timing_all_4();
    timing_t t;
    t = '0;
    t.rcd = 4;
    t.rppb = 4;
    t.rpab = 4;
    t.ras = 4;
    t.rc = 4;
    t.rrd = 4;
    t.faw = 4;
    t.ccd = 8;
    t.ccdmw = 4;
    t.rtp = 4;
    t.wr = 4;
    t.wtr = 4;
    t.rtw = 4;
    t.rd_rd_rank = 8;
    t.wr_wr_rank = 8;
    t.wr_rd_rank = 4;
    t.rd_wr_rank = 4;
    t.rfcab = 4;
    t.rfcpb = 4;
    t.pbr2pbr = 4;
    t.xp = 4;
    t.cke = 4;
    t.xsr = 4;
    t.sr = 4;
    t.mrw = 4;
    t.mrd = 4;
    t.mrr = 4;
    t.zqcal = 4;
    t.zqlat = 4;
    t.ppd = 4;
    t.wrdata = TIMING_DEFAULT.wrdata;
    t.rddata = TIMING_DEFAULT.rddata;
    return t;
  endfunction

  // Every field at its largest encodable value, the PHY latencies at their reset values
  function timing_t timing_all_max();
    timing_t t;
    t = '1;
    t.wrdata = TIMING_DEFAULT.wrdata;
    t.rddata = TIMING_DEFAULT.rddata;
    return t;
  endfunction

  // Commit a set to point 0 while idle, then switch away and back so that it
  // takes effect. The switch monitor hands the set to the device models at
  // the clock change into point 0.
  task apply_timing(timing_t t, string label);
    logic [APB_DATA_W-1:0] words[9];
    logic [APB_DATA_W-1:0] data;
    drain();
    quiesce();
    init_if_needed();
    note($sformatf("commit %s to point 0", label));
    program_timing(0, t);
    timing_words(t, words);
    for (int i = 0; i < 9; i++) begin
      reg_read(timing_address(0, i), data);
      check(data == words[i], $sformatf("shadow TIMING%0d of point 0 reads 0x%08h, wrote 0x%08h", i, data, words[i]));
    end
    reg_write(REG_TIMING_COMMIT, 32'h1);
    live_set[0] = t;
    note("switch away and back, so that the committed set takes effect");
    if (point_now == 0) run_switch(1);
    run_switch(0);
    note($sformatf("rcd %0d rppb %0d ras %0d rc %0d rrd %0d faw %0d ccd %0d ccdmw %0d rtp %0d wr %0d wtr %0d rtw %0d",
                   t.rcd, t.rppb, t.ras, t.rc, t.rrd, t.faw, t.ccd, t.ccdmw, t.rtp, t.wr, t.wtr, t.rtw));
    note($sformatf("rank gaps rd-rd %0d wr-wr %0d rd-wr %0d wr-rd %0d, wrdata %0d rddata %0d",
                   t.rd_rd_rank, t.wr_wr_rank, t.rd_wr_rank, t.wr_rd_rank, t.wrdata, t.rddata));
    spacing.clear();
    foreach (rule_names[i]) hits_start[rule_names[i]] = rule_hits(rule_names[i]);
  endtask

  // Exact-minimum commands of one device-model rule, summed over channels
  function int rule_hits(string name);
    int total;
    total = 0;
    foreach (rule_names[i]) begin
      if (rule_names[i] == name)
        for (int c = 0; c < num_channels; c++) total += int'(tb.dev_min_hits[c][i]);
    end
    return total;
  endfunction

  // Print the counts of this phase and require a hit for every rule named
  task require_hits(string required[$]);
    drain();
    quiesce();
    foreach (spacing.commands[name]) note($sformatf("%0d %s commands", spacing.commands[name], name));
    foreach (rule_names[i]) begin
      string name;
      string monitor;
      string detail;
      int hits;
      int seen;
      bit needed;
      name = rule_names[i];
      hits = rule_hits(name) - hits_start[name];
      hits_total[name] = (hits_total.exists(name) ? hits_total[name] : 0) + hits;
      needed = 0;
      foreach (required[k]) if (required[k] == name) needed = 1;
      monitor = monitor_name(name);
      seen = (monitor == "") ? -1 : spacing.seen(monitor);
      detail = "";
      if (seen >= 0) detail = $sformatf(", smallest seen %0d tCK of %0d", seen, field(monitor));
      if (needed && hits > 0) detail = {detail, ", required, hit"};
      else if (needed) detail = {detail, ", required, NOT HIT"};
      if (needed || hits > 0) note($sformatf("%s exact-minimum commands %0d%s", name, hits, detail));
      if (needed) check(hits > 0, $sformatf("%s never met at exactly its programmed minimum", name));
      check(seen < 0 || seen >= field(monitor), $sformatf("%s spacing below its programmed minimum", name));
    end
  endtask

  // The spacing monitor's name for a device-model rule, if it keeps one
  function string monitor_name(string name);
    case (name)
      "rcd", "ras", "rc", "rppb", "rtp", "wr", "ccdmw", "rrd", "faw", "rtw", "wtr": return name;
      "ccd_rd", "ccd_wr": return "ccd";
      default: return "";
    endcase
  endfunction

  // A fresh row for each scenario, so that every bank starts closed or conflicting
  function int fresh_row();
    row_next += 2;
    return row_next;
  endfunction

  // Scenarios, each on one channel and rank, from closed banks

  // Reads to five closed banks at once: rcd, rrd, faw, ccd for reads
  task scenario_five_banks(int c, int r, int bytes);
    int row;
    int q;
    q = be_port(0);
    row = fresh_row();
    for (int b = 0; b < 5; b++) void'(read_block(q, dram_addr(c, r, b, row, 0), bytes, 1));
    drain();
  endtask

  // Two rows of one bank queued together: rcd, ras, rtp, rppb, rc
  task scenario_conflict(int c, int r, int bank, int bytes);
    int row;
    int q;
    q = be_port(0);
    row = fresh_row();
    void'(read_block(q, dram_addr(c, r, bank, row, 0), bytes, 1));
    void'(read_block(q, dram_addr(c, r, bank, row + 1, 0), bytes, 1));
    drain();
  endtask

  // Row hits, then a conflict: ccd for reads, rtp, rppb
  task scenario_read_hits(int c, int r, int bank, int bytes);
    int row;
    int q;
    q = be_port(0);
    row = fresh_row();
    for (int k = 0; k < 3; k++) void'(read_block(q, dram_addr(c, r, bank, row, 64 * k), bytes, 1));
    void'(read_block(q, dram_addr(c, r, bank, row + 1, 0), bytes, 1));
    drain();
  endtask

  // Writes to one row, then a conflicting read: ccd for writes, wr, rppb
  task scenario_write_hits(int c, int r, int bank, int bytes);
    int row;
    int q;
    q = be_port(0);
    row = fresh_row();
    for (int k = 0; k < 3; k++) void'(write_block(q, dram_addr(c, r, bank, row, 64 * k), bytes, 1));
    port_idle(q);
    void'(read_block(q, dram_addr(c, r, bank, row + 1, 0), bytes, 1));
    drain();
  endtask

  // Writes to two rows of one bank queued together: wr
  task scenario_write_conflict(int c, int r, int bank, int bytes);
    int row;
    int q;
    q = be_port(0);
    row = fresh_row();
    void'(write_block(q, dram_addr(c, r, bank, row, 0), bytes, 1));
    void'(write_block(q, dram_addr(c, r, bank, row, 64), bytes, 1));
    void'(write_block(q, dram_addr(c, r, bank, row + 1, 0), bytes, 1));
    drain();
  endtask

  // A write, then a read of the same row some cycles later, on the same or the
  // other rank: wtr, rtw and the rank turnarounds, whichever command goes first
  task scenario_write_read(int c, int write_rank, int read_rank, int bank, int bytes, int offset);
    int row;
    int q;
    q = be_port(0);
    row = fresh_row();
    void'(write_block(q, dram_addr(c, write_rank, bank, row, 0), bytes, 1));
    repeat (offset) @(posedge tb.clk);
    void'(read_block(q, dram_addr(c, read_rank, bank, row, 128), bytes, 2));
    drain();
  endtask

  // A read and a write to one closed row queued together: rtw
  task scenario_read_write(int c, int r, int bank, int bytes);
    int row;
    int q;
    q = be_port(0);
    row = fresh_row();
    void'(read_block(q, dram_addr(c, r, bank, row, 0), bytes, 2));
    void'(write_block(q, dram_addr(c, r, bank, row, 128), bytes, 1));
    drain();
  endtask

  // Two masked writes to one bank: ccdmw
  task scenario_masked(int c, int r, int bank, int first_bytes);
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    int row;
    int q;
    q = be_port(0);
    row = fresh_row();
    fill(first_bytes / 16, data, strb, first_bytes == 32);
    void'(masters[q].write(dram_addr(c, r, bank, row, 0), first_bytes / 16 - 1, 4, BURST_INCR, 1, data, strb));
    fill(2, data, strb, 0);
    void'(masters[q].write(dram_addr(c, r, bank, row, 64), 1, 4, BURST_INCR, 1, data, strb));
    drain();
  endtask

  // A write to one bank and a read to another some cycles later: rrd
  task scenario_write_then_act(int c, int r, int offset);
    int row;
    int q;
    q = be_port(0);
    row = fresh_row();
    void'(write_block(q, dram_addr(c, r, 2, row, 0), 64, 1));
    repeat (offset) @(posedge tb.clk);
    void'(read_block(q, dram_addr(c, r, 3, row, 0), 64, 2));
    drain();
  endtask

  // Column commands alternating between the two ranks: the rank-switch gaps
  task scenario_rank_switch(int c, int bytes);
    int row;
    int q;
    q = be_port(0);
    row = fresh_row();
    for (int k = 0; k < 4; k++) void'(read_block(q, dram_addr(c, k % 2, 5, row, 64 * k), bytes, 1));
    drain();
    for (int k = 0; k < 4; k++) void'(write_block(q, dram_addr(c, k % 2, 6, row, 64 * k), bytes, 1));
    drain();
    void'(read_block(q, dram_addr(c, 0, 5, row, 512), bytes, 1));
    void'(write_block(q, dram_addr(c, 1, 6, row, 512), bytes, 2));
    drain();
    void'(write_block(q, dram_addr(c, 0, 6, row, 576), bytes, 2));
    void'(read_block(q, dram_addr(c, 1, 5, row, 576), bytes, 1));
    drain();
  endtask

  // Every scenario on every channel and rank
  task all_scenarios();
    for (int c = 0; c < num_channels; c++) begin
      for (int r = 0; r < num_ranks; r++) begin
        note($sformatf("channel %0d rank %0d: five banks, conflicts, hits, turnarounds, masked writes", c, r));
        for (int i = 0; i < 2; i++) begin
          int bytes;
          bytes = (i != 0) ? 64 : 32;
          scenario_five_banks(c, r, bytes);
          scenario_conflict(c, r, 5, bytes);
          scenario_read_hits(c, r, 6, bytes);
          scenario_write_hits(c, r, 7, bytes);
          scenario_write_conflict(c, r, 2, bytes);
          scenario_read_write(c, r, 1, bytes);
          scenario_masked(c, r, 3, bytes);
        end
        note($sformatf("channel %0d rank %0d: a read some cycles after a write, and after its activate", c, r));
        for (int k = 0; k < 16; k++) begin
          scenario_write_read(c, r, r, 0, (k % 2 != 0) ? 64 : 32, k);
          if (num_ranks > 1) scenario_write_read(c, r, 1 - r, 0, (k % 2 != 0) ? 64 : 32, k);
          if (k < 8) scenario_write_then_act(c, r, k);
        end
      end
      if (num_ranks > 1) begin
        note($sformatf("channel %0d: rank switches", c));
        scenario_rank_switch(c, 32);
        scenario_rank_switch(c, 64);
      end
    end
  endtask

  // Rules required under every set, and those that this set lets bind
  function void required_rules(output string rules[$], input string extra[$]);
    rules = '{"rcd", "rppb", "rtp", "rrd", "ccd_rd", "ccd_wr", "rtw", "wtr", "wr"};
    if (num_ranks > 1) begin
      rules.push_back("rd_rd_rank");
      rules.push_back("wr_wr_rank");
      rules.push_back("rd_wr_rank");
      rules.push_back("wr_rd_rank");
    end
    foreach (extra[i]) rules.push_back(extra[i]);
  endfunction

  // Smallest values, then the four rules that cannot bind at 4 tCK
  task test_min_spacing_4tck();
    string rules[$];
    timing_t t;
    apply_timing(timing_all_4(), "every field at 4 tCK");
    all_scenarios();
    required_rules(rules, no_rules);
    require_hits(rules);
    t = timing_all_4();
    t.ras = 24;
    t.rc = 40;
    t.faw = 40;
    t.ccdmw = 16;
    apply_timing(t, "4 tCK with ras, rc, faw and ccdmw raised above the fields that bound them");
    all_scenarios();
    require_hits('{"ras", "rc", "faw", "ccdmw"});
    report_totals();
  endtask

  // Largest values, then rc and faw with the fields in their way lowered
  task test_max_spacing();
    string rules[$];
    timing_t t;
    apply_timing(timing_all_max(), "every field at its largest value");
    all_scenarios();
    required_rules(rules, '{"ras", "ccdmw"});
    require_hits(rules);
    t = timing_all_max();
    t.rcd = 20;
    t.rppb = 40;
    t.ras = 40;
    t.rtp = 10;
    t.rrd = 20;
    apply_timing(t, "largest values with rcd, rppb, ras, rtp and rrd lowered below rc and faw");
    all_scenarios();
    require_hits('{"rc", "faw"});
    report_totals();
  endtask

  // ccd and the same-direction rank gaps at 4 tCK, less than a BL16 burst.
  // The specification holds such bursts 8 tCK apart, so the device model
  // checks the programmed set with those three fields at 8.
  task test_burst_gap_4tck();
    string rules[$];
    timing_t t;
    timing_t held;
    t = timing_all_4();
    t.ccd = 4;
    t.rd_rd_rank = 4;
    t.wr_wr_rank = 4;
    apply_timing(t, "every field at 4 tCK, ccd and the rank gaps included");
    held = t;
    held.ccd = 8;
    held.rd_rd_rank = 8;
    held.wr_wr_rank = 8;
    note("check bursts a whole BL16 burst apart, as the specification holds them");
    load_device_timing(held);
    timing = held;
    spacing.clear();
    for (int c = 0; c < num_channels; c++) begin
      note($sformatf("channel %0d: row hits of both burst lengths, reads and writes", c));
      for (int i = 0; i < 2; i++) begin
        scenario_read_hits(c, 0, 6, (i != 0) ? 64 : 32);
        scenario_write_conflict(c, 0, 2, (i != 0) ? 64 : 32);
      end
      if (num_ranks > 1) begin
        note($sformatf("channel %0d: rank switches", c));
        scenario_rank_switch(c, 32);
        scenario_rank_switch(c, 64);
      end
    end
    rules = '{"ccd_rd", "ccd_wr"};
    if (num_ranks > 1) begin
      rules.push_back("rd_rd_rank");
      rules.push_back("wr_wr_rank");
    end
    require_hits(rules);
  endtask

  // Print the exact-minimum counts over every set of the test
  task report_totals();
    foreach (rule_names[i])
      if (hits_total.exists(rule_names[i]) && hits_total[rule_names[i]] > 0)
        note($sformatf("total %s exact-minimum commands %0d", rule_names[i], hits_total[rule_names[i]]));
  endtask

  // One field drawn between its smallest and largest encodable value
  function int draw(int width, int smallest = T_MIN);
    return $urandom_range((1 << width) - 1, smallest);
  endfunction

  // Every field random within its range. ccd and the same-direction rank
  // gaps start at the 8 tCK of a BL16 burst, because below that two bursts
  // overlap on the data bus.
  function timing_t timing_random();
    timing_t t;
    t.rcd = draw(T_RCD_W);
    t.rppb = draw(T_RP_W);
    t.rpab = draw(T_RP_W);
    t.ras = draw(T_RAS_W);
    t.rc = draw(T_RC_W);
    t.rrd = draw(T_RRD_W);
    t.faw = draw(T_FAW_W);
    t.ccd = draw(T_CCD_W, 8);
    t.ccdmw = draw(T_CCDMW_W);
    t.rtp = draw(T_RTP_W);
    t.wr = draw(T_WR_W);
    t.wtr = draw(T_WTR_W);
    t.rtw = draw(T_RTW_W);
    t.rd_rd_rank = draw(T_RANK_W, 8);
    t.wr_wr_rank = draw(T_RANK_W, 8);
    t.wr_rd_rank = draw(T_RANK_W);
    t.rd_wr_rank = draw(T_RANK_W);
    t.rfcab = draw(T_RFCAB_W);
    t.rfcpb = draw(T_RFCPB_W);
    t.pbr2pbr = draw(T_PBR2PBR_W);
    t.xp = draw(T_XP_W);
    t.cke = draw(T_CKE_W);
    t.xsr = draw(T_XSR_W);
    t.sr = draw(T_SR_W);
    t.mrw = draw(T_MRW_W);
    t.mrd = draw(T_MRD_W);
    t.mrr = draw(T_MRR_W);
    t.zqcal = draw(T_ZQCAL_W);
    t.zqlat = draw(T_ZQLAT_W);
    t.ppd = draw(T_PPD_W);
    t.wrdata = draw(T_WRDATA_W);
    t.rddata = draw(T_RDDATA_W);
    return t;
  endfunction

  // Random bursts from every port over a few rows of every bank
  task test_mixed_spacing(int rounds);
    logic [AXI_ADDR_W-1:0] base;
    apply_timing(timing_random(), "a random set");
    base = 33'h0_0060_0000;
    foreach (masters[p]) begin
      masters[p].max_reads = 6;
      masters[p].max_writes = 6;
    end
    for (int round = 0; round < rounds; round++) begin
      note($sformatf("round %0d of random bursts", round));
      for (int i = 0; i < 40; i++)
        for (int p = 0; p < num_ports; p++) void'(random_burst(p, 1'($urandom_range(1, 0)), base, 65536, 16));
      drain(100000);
    end
    note("directed scenarios under the same set");
    all_scenarios();
    require_hits(no_rules);
    report_totals();
  endtask

  // A commit waits for the next switch into its point, and a commit of the
  // set in force leaves the commands in flight alone
  task test_timing_commit();
    logic [APB_DATA_W-1:0] data;
    string rules[$];
    timing_t raised;
    init_if_needed();
    foreach (masters[p]) begin
      masters[p].max_reads = 6;
      masters[p].max_writes = 6;
    end

    note("commit the 4 tCK set to point 0, the point in force, under traffic");
    for (int i = 0; i < 30; i++)
      for (int p = 0; p < num_ports; p++) void'(random_burst(p, $urandom_range(1, 0), 33'h0_0050_0000, 16384, 8));
    repeat (40) @(posedge tb.clk);
    program_timing(0, timing_all_4());
    reg_read(REG_TIMING_SET, data);
    check(data == 32'h0404_0404, $sformatf("shadow TIMING0 of point 0 reads 0x%08h", data));
    reg_write(REG_TIMING_COMMIT, 32'h1);
    live_set[0] = timing_all_4();
    note("commit a raised set to point 1 under the same traffic");
    raised = timing_all_4();
    raised.ras = 24;
    raised.rc = 40;
    raised.faw = 40;
    raised.ccdmw = 16;
    commit_set(1, raised);
    for (int i = 0; i < 30; i++)
      for (int p = 0; p < num_ports; p++) void'(random_burst(p, $urandom_range(1, 0), 33'h0_0050_0000, 16384, 8));
    drain(40000);

    note("the reset-default set is still in force, and every command met it");
    test_min_spacing();

    note("switch to point 1, whose committed set now takes effect");
    run_switch(1);
    spacing.clear();
    foreach (rule_names[i]) hits_start[rule_names[i]] = rule_hits(rule_names[i]);
    all_scenarios();
    require_hits('{"ras", "rc", "faw", "ccdmw"});

    note("back to point 0, where the 4 tCK set now takes effect");
    run_switch(0);
    spacing.clear();
    foreach (rule_names[i]) hits_start[rule_names[i]] = rule_hits(rule_names[i]);
    all_scenarios();
    required_rules(rules, no_rules);
    require_hits(rules);
    report_totals();
  endtask

endclass
