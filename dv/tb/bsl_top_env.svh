// Top-level test environment

class bsl_top_env;
  virtual bsl_tb_if   tb;
  virtual bsl_apb_if  apb_vif;
  bsl_axi_master      masters[$];
  bsl_apb_driver      apb;
  bsl_audio_dma       audio;
  bsl_ref_model       model;
  bsl_spacing_monitor spacing;

  string              test_name;
  int                 num_channels;
  int                 num_ranks;
  int                 num_ports;
  addr_map_t          amap;
  timing_t            timing;
  longint unsigned    capacity;
  int                 checks_failed;

  // Measurement window
  longint unsigned    window_start;
  longint unsigned    window_rd[MAX_CHANNELS];
  longint unsigned    window_wr[MAX_CHANNELS];

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    num_channels = tb.num_channels;
    num_ranks = tb.num_ranks;
    num_ports = tb.num_ports;
    this.tb = tb;
    this.apb_vif = apb_vif;
    amap = default_addr_map(num_channels, num_ranks);
    timing = TIMING_DEFAULT;
    capacity = longint'(1) << (5 + 6 + 3 + row_bits(amap.density) + (amap.two_ranks ? 1 : 0) +
                               (amap.two_channels ? 1 : 0));
    model = new(capacity);
    apb = new(apb_vif);
    for (int p = 0; p < num_ports; p++) begin
      bsl_axi_master m;
      m = new($sformatf("port%0d", p), p, axi_vifs[p], model);
      masters.push_back(m);
    end
    audio = new("audio", masters[0]);
    if ($test$plusargs("VERBOSE")) foreach (masters[p]) masters[p].verbose = 1;
    spacing = new(tb, num_channels, num_ranks);
  endfunction

  function void note(string msg);
    $display("[%0d] %s: %s", tb.cycle, test_name, msg);
  endfunction

  function void check(bit ok, string msg);
    if (!ok) begin
      checks_failed++;
      $error("%s: %s", test_name, msg);
    end
  endfunction

  // Bring the design and its models out of reset
  task start();
    tb.rst_n <= 1'b0;
    tb.ref_rst_n <= 1'b0;
    apb.idle();
    foreach (masters[p]) masters[p].run();
    spacing.run();
    load_device_timing(timing);
    repeat (16) @(posedge tb.clk);
    tb.ref_rst_n <= 1'b1;
    repeat (4) @(posedge tb.clk);
    tb.rst_n <= 1'b1;
    @(posedge tb.clk);
    note($sformatf("out of reset, %0d channel(s), %0d rank(s), %0d ports, capacity %0d MB",
                   num_channels, num_ranks, num_ports, capacity >> 20));
  endtask

  // Tell the device models the timing set in force
  task load_device_timing(timing_t t);
    tb.dev_timing <= t;
    tb.dev_timing_load <= 1'b1;
    @(posedge tb.clk);
    tb.dev_timing_load <= 1'b0;
  endtask

  // Controller-domain reset alone, masters drop what is outstanding
  task controller_reset(int cycles);
    note($sformatf("controller reset for %0d cycles", cycles));
    tb.rst_n <= 1'b0;
    @(posedge tb.clk);
    foreach (masters[p]) masters[p].abandon();
    model.abandon_all(tb.cycle);
    repeat (cycles) begin
      @(posedge tb.clk);
      check(apb_vif.pready !== 1'b1, "PREADY high during a controller reset");
    end
    tb.rst_n <= 1'b1;
  endtask

  // Reference-domain reset alone, synchronous to the reference clock
  task reference_reset(bit assert_reset);
    @(posedge tb.ref_clk);
    tb.ref_rst_n <= !assert_reset;
    note(assert_reset ? "reference reset asserted" : "reference reset released");
  endtask

  task wait_ns(real ns);
    real stop_at;
    stop_at = tb.now_ns + ns;
    while (tb.now_ns < stop_at) @(posedge tb.clk);
  endtask

  // The nine words of a timing set, in the layout of the register reference
  function void timing_words(timing_t t, output logic [APB_DATA_W-1:0] words[9]);
    words[0] = {1'b0, t.ras, 2'b0, t.rpab, 2'b0, t.rppb, 2'b0, t.rcd};
    words[1] = {4'b0, t.ccd, 1'b0, t.faw, 3'b0, t.rrd, 1'b0, t.rc};
    words[2] = {2'b0, t.wtr, 1'b0, t.wr, 3'b0, t.rtp, 2'b0, t.ccdmw};
    words[3] = {2'b0, t.wr_rd_rank, 2'b0, t.wr_wr_rank, 2'b0, t.rd_rd_rank, 2'b0, t.rtw};
    words[4] = {5'b0, t.ppd, 1'b0, t.pbr2pbr, t.rfcpb, 2'b0, t.rd_wr_rank};
    words[5] = {7'b0, t.xsr, 7'b0, t.rfcab};
    words[6] = {3'b0, t.mrw, 3'b0, t.sr, 3'b0, t.cke, 3'b0, t.xp};
    words[7] = {10'b0, t.zqlat, 4'b0, t.mrr, 3'b0, t.mrd};
    words[8] = {1'b0, t.rddata, 2'b0, t.wrdata, 5'b0, t.zqcal};
  endfunction

  // Write a timing set into the shadow copy of one point
  task program_timing(int point, timing_t t);
    logic [APB_DATA_W-1:0] words[9];
    timing_words(t, words);
    for (int i = 0; i < 9; i++) reg_write(timing_address(point, i), words[i]);
  endtask

  function logic [APB_ADDR_W-1:0] timing_address(int point, int word);
    return APB_ADDR_W'(256 + 64 * point + 4 * word);
  endfunction

  // Every field at its smallest encodable value
  function timing_t timing_minimum();
    timing_t t;
    t = TIMING_DEFAULT;
    t.rcd = 4;
    t.rppb = 4;
    t.rpab = 4;
    t.ras = 4;
    t.rc = 4;
    t.rrd = 4;
    t.faw = 4;
    t.ccd = 4;
    t.ccdmw = 4;
    t.rtp = 4;
    t.wr = 4;
    t.wtr = 4;
    t.rtw = 4;
    t.rd_rd_rank = 4;
    t.wr_wr_rank = 4;
    t.wr_rd_rank = 4;
    t.rd_wr_rank = 4;
    return t;
  endfunction

  // Register access with a check of PSLVERR
  task reg_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data, input bit error_expected = 0);
    bit slverr;
    apb.read(addr, data, slverr);
    check(slverr == error_expected, $sformatf("read of 0x%03h: PSLVERR %0b, expected %0b", addr, slverr, error_expected));
  endtask

  task reg_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, input bit error_expected = 0);
    bit slverr;
    apb.write(addr, data, slverr);
    check(slverr == error_expected, $sformatf("write of 0x%03h: PSLVERR %0b, expected %0b", addr, slverr, error_expected));
  endtask

  // Address of a 32-byte column group in the default map, bank hashing off
  function logic [AXI_ADDR_W-1:0] dram_addr(int channel, int rank, int bank, int row, int column_byte);
    logic [AXI_ADDR_W-1:0] a;
    a = AXI_ADDR_W'(column_byte & 11'h7ff);
    if (amap.two_channels) a |= AXI_ADDR_W'(channel) << amap.chan_pos;
    a |= AXI_ADDR_W'(bank) << amap.bank_pos;
    if (amap.two_ranks) a |= AXI_ADDR_W'(rank) << amap.rank_pos;
    a |= AXI_ADDR_W'(row) << amap.row_pos;
    return a;
  endfunction

  function int channel_of(logic [AXI_ADDR_W-1:0] a);
    return amap.two_channels ? int'(a[amap.chan_pos]) : 0;
  endfunction

  // Random data and strobes for a burst
  function void fill(int beats, output logic [AXI_DATA_W-1:0] data[$],
                     output logic [AXI_STRB_W-1:0] strb[$], input bit full_strobes = 1);
    data.delete();
    strb.delete();
    for (int i = 0; i < beats; i++) begin
      data.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
      strb.push_back(full_strobes ? '1 : AXI_STRB_W'({$urandom(), $urandom()}));
    end
  endfunction

  // Full-strobe INCR write of 16-byte beats
  function bsl_axi_txn write_block(int port, logic [AXI_ADDR_W-1:0] addr, int bytes, int id = 0);
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    fill(bytes / 16, data, strb);
    return masters[port].write(addr, bytes / 16 - 1, 4, BURST_INCR, AXI_ID_W'(id), data, strb);
  endfunction

  function bsl_axi_txn read_block(int port, logic [AXI_ADDR_W-1:0] addr, int bytes, int id = 0);
    return masters[port].read(addr, bytes / 16 - 1, 4, BURST_INCR, AXI_ID_W'(id));
  endfunction

  // Legal random burst inside [base, base + span)
  function bsl_axi_txn random_burst(int port, bit write, logic [AXI_ADDR_W-1:0] base, int span,
                                    int max_len = 16, bit random_strobes = 1);
    int size;
    int len;
    axi_burst_e burst;
    logic [AXI_ADDR_W-1:0] addr;
    longint unsigned total;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    bsl_axi_txn t;
    int choice;
    size = $urandom_range(4, 0);
    choice = $urandom_range(9, 0);
    if (choice < 6) burst = BURST_INCR;
    else if (choice < 8) burst = BURST_WRAP;
    else burst = BURST_FIXED;
    if (burst == BURST_WRAP) len = (2 << $urandom_range(3, 0)) - 1;
    else len = $urandom_range(max_len - 1, 0);
    total = longint'(len + 1) << size;
    addr = base + AXI_ADDR_W'($urandom_range(span - 1, 0));
    if (burst == BURST_WRAP) addr = (addr >> size) << size;
    // Keep INCR inside its 4 KB page and the span
    if (burst == BURST_INCR) begin
      while (((addr >> size) << size) + total - 1 >= base + span ||
             (addr >> 12) != ((((addr >> size) << size) + total - 1) >> 12)) begin
        if (len > 0) len = len / 2;
        else addr = base + ((addr - base) & ~AXI_ADDR_W'(15));
        total = longint'(len + 1) << size;
      end
    end
    if (burst == BURST_WRAP) begin
      if (addr - (addr % total) + total > base + span) addr = base;
    end
    t = new(write, port, AXI_ID_W'($urandom_range(3, 0)), addr, len, size, burst);
    if (write) begin
      fill(len + 1, data, strb, 1);
      for (int i = 0; i <= len; i++) begin
        strb[i] = t.lanes(i);
        if (random_strobes && $urandom_range(3, 0) == 0) strb[i] &= AXI_STRB_W'({$urandom(), $urandom()});
      end
      return masters[port].write(addr, len, size, burst, t.id, data, strb);
    end
    return masters[port].read(addr, len, size, burst, t.id);
  endfunction

  // Wait until every master is idle, or fail after a bound
  task drain(int limit_cycles = 20000);
    int waited;
    bit busy;
    waited = 0;
    do begin
      busy = 0;
      foreach (masters[p]) if (!masters[p].idle()) busy = 1;
      if (busy) begin
        @(posedge tb.clk);
        waited++;
      end
    end while (busy && waited < limit_cycles);
    if (busy) begin
      foreach (masters[p])
        $display("  %s: %0d AW, %0d W, %0d AR queued, %0d B, %0d R outstanding", masters[p].name,
                 masters[p].aw_q.size(), masters[p].w_q.size(), masters[p].ar_q.size(),
                 masters[p].b_pend.size(), masters[p].r_pend.size());
      $fatal(1, "%s: traffic did not complete within %0d cycles", test_name, limit_cycles);
    end
  endtask

  // Wait until one master is idle, or fail after a bound
  task port_idle(int port, int limit_cycles = 20000);
    int waited;
    waited = 0;
    while (!masters[port].idle() && waited < limit_cycles) begin
      @(posedge tb.clk);
      waited++;
    end
    if (!masters[port].idle()) $fatal(1, "%s: port %0d still busy after %0d cycles", test_name, port, limit_cycles);
  endtask

  task wait_done(bsl_axi_txn t, int limit_cycles = 5000);
    int waited;
    waited = 0;
    while (!t.done && waited < limit_cycles) begin
      @(posedge tb.clk);
      waited++;
    end
    if (!t.done) $fatal(1, "%s: %s not complete after %0d cycles", test_name, t.describe(), limit_cycles);
  endtask

  // Data bus utilization over a window
  function void window_open();
    window_start = tb.cycle;
    for (int c = 0; c < num_channels; c++) begin
      window_rd[c] = tb.rd_phases[c];
      window_wr[c] = tb.wr_phases[c];
    end
  endfunction

  function real window_utilization(int channel);
    longint unsigned cycles;
    longint unsigned busy;
    cycles = tb.cycle - window_start;
    busy = (tb.rd_phases[channel] - window_rd[channel]) + (tb.wr_phases[channel] - window_wr[channel]);
    return (cycles == 0) ? 0.0 : 100.0 * real'(busy) / real'(4 * cycles);
  endfunction

  // Measurement line with its target
  function void measure(string what, real value, string unit, string relation, real target);
    bit met;
    met = (relation == ">=") ? value >= target : value <= target;
    $display("MEASURE %s: %0.1f %s, target %s %0.1f %s, %s (refresh and power-up sequencing not built, refresh accounting off)",
             what, value, unit, relation, target, unit, met ? "met" : "MISSED");
  endfunction

  // Wait until no command has reached the PHY for a while, so that queued
  // writes have gone out and the device models have checked them
  task quiesce(int quiet_cycles = 64, int limit_cycles = 20000);
    int waited;
    waited = 0;
    while (tb.cycle < spacing.last_command_cycle + quiet_cycles && waited < limit_cycles) begin
      @(posedge tb.clk);
      waited++;
    end
    if (waited >= limit_cycles) $fatal(1, "%s: commands still issuing after %0d cycles", test_name, limit_cycles);
  endtask

  // Final checks and the PASS line
  task finish();
    int errors;
    quiesce();
    errors = model.errors + checks_failed;
    foreach (masters[p]) errors += masters[p].errors;
    for (int c = 0; c < num_channels; c++) begin
      if (tb.dev_violations[c] != 0) begin
        $error("%s: device model on channel %0d reports %0d violations", test_name, c, tb.dev_violations[c]);
        errors++;
      end
    end
    model.report();
    if (errors == 0) $display("PASS %s", test_name);
    else $fatal(1, "%s: %0d errors", test_name, errors);
  endtask
endclass
