// Top-level test environment

class bsl_top_env;
  virtual bsl_tb_if   tb;
  virtual bsl_apb_if  apb_vif;
  bsl_axi_master      masters[$];
  bsl_apb_driver      apb;
  bsl_audio_dma       audio;
  bsl_ref_model       model;
  bsl_spacing_monitor spacing;
  bsl_audio_guard     guard;

  string              test_name;
  int                 num_channels;
  int                 num_ranks;
  int                 num_ports;
  addr_map_t          amap;
  timing_t            timing;
  longint unsigned    capacity;
  int                 checks_failed;

  // Maintenance registers, typed from the register reference
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_REF_CTRL = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_REF_LIMITS = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_REF_TEMP_INTERVAL = 12'h208;
  localparam logic [APB_ADDR_W-1:0] REG_REF_ZQ_INTERVAL = 12'h20c;
  localparam logic [APB_ADDR_W-1:0] REG_REF_ESCALATE = 12'h210;
  localparam logic [APB_ADDR_W-1:0] REG_REF_STATUS = 12'h280;
  localparam logic [APB_ADDR_W-1:0] REG_POWER_CTRL = 12'h300;
  localparam logic [APB_ADDR_W-1:0] REG_PD_IDLE = 12'h304;
  localparam logic [APB_ADDR_W-1:0] REG_SR_IDLE = 12'h308;
  localparam logic [APB_ADDR_W-1:0] REG_POWER_STATUS = 12'h340;
  localparam logic [APB_ADDR_W-1:0] REG_SWITCH_CTRL = 12'h380;
  localparam logic [APB_ADDR_W-1:0] REG_SWITCH_STATUS = 12'h384;
  localparam logic [APB_ADDR_W-1:0] REG_POINT_CFG = 12'h390;
  localparam logic [APB_ADDR_W-1:0] REG_MRW_BASE = 12'h600;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING_COMMIT = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_CTRL = 12'h400;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_STATUS = 12'h404;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_TIMES0 = 12'h410;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_TIMES1 = 12'h414;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_STEPS = 12'h418;
  localparam logic [APB_ADDR_W-1:0] REG_PHY_UPDATE = 12'h420;
  localparam logic [APB_ADDR_W-1:0] REG_CTRLUPD_INTERVAL = 12'h424;
  localparam logic [APB_ADDR_W-1:0] REG_PHY_MASTER = 12'h428;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_BASE = 12'h500;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_MRW_BASE = 12'h700;
  localparam logic [APB_ADDR_W-1:0] REG_TEMP_BASE = 12'h800;

  // Interrupt status bits
  localparam int IRQ_SLVERR = 2;
  localparam int IRQ_INIT_TIMEOUT = 3;
  localparam int IRQ_TRAIN_FAIL = 4;
  localparam int IRQ_PHY = 5;
  localparam int IRQ_TEMP_RANGE = 7;
  localparam int IRQ_TEMP_MISS = 8;
  localparam int IRQ_WINDOW = 9;
  localparam int IRQ_SWITCH_DONE = 16;
  localparam int IRQ_INIT_DONE = 17;

  // Initialization status bits
  localparam int INIT_BUSY = 0;
  localparam int INIT_DONE = 1;
  localparam int INIT_FAILED = 2;

  // Period of the reference clock that the harness drives
  localparam real REF_TICK_NS = 40.69;

  typedef bsl_cfg_pkg::temp_entry_t [bsl_cfg_pkg::TEMP_ENTRIES-1:0] temp_table_t;

  // Maintenance settings that start() programs with +POWER_UP
  bit                              power_up_mode;
  bit                              refresh_check_mode;
  bsl_cfg_pkg::refresh_cfg_t       refresh_cfg;
  bsl_cfg_pkg::power_cfg_t         power_cfg;
  bsl_cfg_pkg::init_cfg_t          init_cfg;
  bsl_cfg_pkg::mrw_entry_t         init_mrw[$];
  temp_table_t                     temp_table;
  logic [7:0]                      temp_code[MAX_CHANNELS];
  real                             refresh_grace_ns;
  longint unsigned                 init_done_cycle;
  real                             init_done_ns;
  bit                              init_failed;
  logic [APB_DATA_W-1:0]           irq_enable = 32'h0003_03ff;

  // One APB transfer at a time when a background power-up shares the port
  semaphore                        apb_lock = new(1);

  // Measurement window
  longint unsigned    window_start;
  int                 window_refpb;
  int                 window_refab;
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
    guard = new(tb, axi_vifs[0], num_channels, num_ranks, amap, model);
    power_up_mode = $test$plusargs("POWER_UP");
    refresh_check_mode = power_up_mode || $test$plusargs("REFRESH_CHECK");
    refresh_cfg = bsl_cfg_pkg::REFRESH_CFG_DEFAULT;
    power_cfg = bsl_cfg_pkg::POWER_CFG_DEFAULT;
    init_cfg = short_init_cfg();
    temp_table = default_temp_table();
    temp_code = '{default: 8'h03};
    refresh_grace_ns = 2.0 * REF_TICK_NS;
  endfunction

  // Power-up waits shortened to a few reference ticks, training off
  function bsl_cfg_pkg::init_cfg_t short_init_cfg();
    bsl_cfg_pkg::init_cfg_t cfg;
    cfg = bsl_cfg_pkg::INIT_CFG_DEFAULT;
    cfg.reset_ticks = 16'd8;
    cfg.cke_ticks = 16'd20;
    cfg.first_cmd_ticks = 16'd4;
    cfg.timeout = 16'd2048;
    return cfg;
  endfunction

  // MR4 refresh-rate codes to rate shifts: 1 is 0.25x, 3 nominal, 5 and 6 are 4x,
  // 7 is out of range
  function temp_table_t default_temp_table();
    temp_table_t entries;
    int shifts[7] = '{-2, -1, 0, 1, 2, 2, 2};
    entries = '0;
    for (int i = 0; i < 7; i++) begin
      entries[i].valid = 1'b1;
      entries[i].mask = 8'h07;
      entries[i].match = 8'(i + 1);
      entries[i].shift = 3'(shifts[i]);
      entries[i].out_of_range = i == 6;
    end
    return entries;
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

  // Settings a test class chooses before start() programs them
  virtual function void configure_maintenance();
  endfunction

  // Bring the design and its models out of reset
  task start();
    configure_maintenance();
    tb.rst_n <= 1'b0;
    tb.ref_rst_n <= 1'b0;
    apb.idle();
    foreach (masters[p]) masters[p].run();
    spacing.run();
    guard.run();
    load_device_timing(timing);
    if (power_up_mode) device_power_off();
    repeat (16) @(posedge tb.clk);
    tb.ref_rst_n <= 1'b1;
    repeat (4) @(posedge tb.clk);
    tb.rst_n <= 1'b1;
    @(posedge tb.clk);
    note($sformatf("out of reset, %0d channel(s), %0d rank(s), %0d ports, capacity %0d MB",
                   num_channels, num_ranks, num_ports, capacity >> 20));
    if (power_up_mode) begin
      power_up();
    end else if (refresh_check_mode) begin
      device_refresh_start();
    end
  endtask

  // Program the maintenance settings and tables, start initialization and wait for it
  task power_up(bit expect_done = 1, real limit_ns = 0.0);
    program_maintenance();
    device_power_up_rules();
    init_done_cycle = 0;
    reg_write(REG_INIT_CTRL, 32'h1);
    note("initialization started");
    wait_init(expect_done, limit_ns);
  endtask

  // Poll INIT_STATUS until DONE or FAILED, then start the device models' refresh
  // accounting where the controller starts its own
  task wait_init(bit expect_done = 1, real limit_ns = 0.0);
    logic [APB_DATA_W-1:0] status;
    real stop_at;
    if (limit_ns == 0.0) limit_ns = init_time_ns() + 200000.0;
    stop_at = tb.now_ns + limit_ns;
    do begin
      reg_read(REG_INIT_STATUS, status);
    end while (!status[INIT_DONE] && !status[INIT_FAILED] && tb.now_ns < stop_at);
    init_done_cycle = tb.cycle;
    init_done_ns = tb.now_ns;
    init_failed = status[INIT_FAILED];
    if (status[INIT_DONE]) begin
      note($sformatf("initialization done at %0.1f ns, INIT_STATUS 0x%08h", tb.now_ns, status));
      guard.enabled = 1;
      if (refresh_check_mode) device_refresh_start();
    end else if (status[INIT_FAILED]) begin
      note($sformatf("initialization failed at %0.1f ns, INIT_STATUS 0x%08h", tb.now_ns, status));
    end else begin
      note($sformatf("initialization still running after %0.1f ns, INIT_STATUS 0x%08h",
                     limit_ns, status));
    end
    if (expect_done) begin
      check(status[INIT_DONE] && !status[INIT_FAILED], $sformatf(
            "initialization did not complete, INIT_STATUS 0x%08h", status));
    end
  endtask

  // Time that the programmed waits take, for the poll bound
  function real init_time_ns();
    return REF_TICK_NS * real'(int'(init_cfg.reset_ticks) + int'(init_cfg.cke_ticks) +
                               int'(init_cfg.first_cmd_ticks));
  endfunction

  // Every maintenance setting and table over APB
  task program_maintenance();
    program_refresh();
    program_temp_table();
    program_power();
    program_init();
    reg_write(REG_IRQ_ENABLE, irq_enable);
  endtask

  task program_refresh();
    reg_write(REG_REF_CTRL, {refresh_cfg.refi_unit, 12'h0, refresh_cfg.zq_enable,
                             refresh_cfg.temp_enable, refresh_cfg.per_bank, refresh_cfg.enable});
    reg_write(REG_REF_LIMITS, {1'b0, refresh_cfg.window_threshold, 1'b0,
                               refresh_cfg.switch_threshold, 1'b0, refresh_cfg.pullin_limit,
                               1'b0, refresh_cfg.postpone_limit});
    reg_write(REG_REF_TEMP_INTERVAL, {8'h0, refresh_cfg.temp_interval});
    reg_write(REG_REF_ZQ_INTERVAL, {4'h0, refresh_cfg.zq_interval});
    reg_write(REG_REF_ESCALATE, {16'h0, refresh_cfg.escalate_wait});
    guard.escalate_wait = int'(refresh_cfg.escalate_wait);
    guard.temp_interval = int'(refresh_cfg.temp_interval);
    guard.zq_interval = int'(refresh_cfg.zq_interval);
    guard.set_conditions(guard.timing, guard.point, refresh_cfg.per_bank);
  endtask

  task program_temp_table();
    for (int i = 0; i < bsl_cfg_pkg::TEMP_ENTRIES; i++) begin
      reg_write(REG_TEMP_BASE + APB_ADDR_W'(4 * i), {8'h0, temp_table[i].match,
                temp_table[i].mask, 1'b0, temp_table[i].shift, 2'b0,
                temp_table[i].out_of_range, temp_table[i].valid});
    end
  endtask

  task program_power();
    reg_write(REG_POWER_CTRL, {30'h0, power_cfg.sr_enable, power_cfg.pd_enable});
    reg_write(REG_PD_IDLE, {20'h0, power_cfg.pd_idle});
    reg_write(REG_SR_IDLE, {12'h0, power_cfg.sr_idle});
  endtask

  task program_init();
    reg_write(REG_INIT_TIMES0, {init_cfg.cke_ticks, init_cfg.reset_ticks});
    reg_write(REG_INIT_TIMES1, {init_cfg.timeout, init_cfg.first_cmd_ticks});
    reg_write(REG_INIT_STEPS, {16'h0, init_cfg.train_enable, 3'h0, 5'(init_mrw.size())});
    reg_write(REG_PHY_UPDATE, {23'h0, init_cfg.ctrlupd_enable, init_cfg.update_max});
    reg_write(REG_CTRLUPD_INTERVAL, {8'h0, init_cfg.ctrlupd_interval});
    reg_write(REG_PHY_MASTER, {init_cfg.master_defer, init_cfg.master_max});
    foreach (init_mrw[i]) begin
      reg_write(REG_INIT_MRW_BASE + APB_ADDR_W'(4 * i), {8'h0, init_mrw[i].wait_cycles,
                init_mrw[i].mr_data, 2'b0, init_mrw[i].mr_addr});
    end
  endtask

  // Device and PHY model controls

  // Uninitialized devices and PHYs, for a power-up from the start
  task device_power_off();
    tb.dev_power_off <= 1'b1;
    @(posedge tb.clk);
    tb.dev_power_off <= 1'b0;
  endtask

  // The power-up waits the controller was given, in reference time
  task device_power_up_rules();
    tb.dev_init_reset_ns <= REF_TICK_NS * real'(init_cfg.reset_ticks);
    tb.dev_init_cke_ns <= REF_TICK_NS * real'(init_cfg.cke_ticks);
    tb.dev_init_first_ns <= REF_TICK_NS * real'(init_cfg.first_cmd_ticks);
    tb.dev_init_mrw <= init_mrw.size();
    tb.dev_power_up_load <= 1'b1;
    @(posedge tb.clk);
    tb.dev_power_up_load <= 1'b0;
  endtask

  // tREFI as programmed, REFI_UNIT sixteenths of a tick per eighth
  function real programmed_trefi_ns();
    return 8.0 * REF_TICK_NS * real'(refresh_cfg.refi_unit) / 16.0;
  endfunction

  // Start the models' refresh accounting at zero debt with the programmed limits
  task device_refresh_start(bit on = 1);
    tb.dev_refresh_on <= on && refresh_cfg.enable;
    tb.dev_refresh_trefi_ns <= programmed_trefi_ns();
    tb.dev_refresh_postpone <= int'(refresh_cfg.postpone_limit);
    tb.dev_refresh_pullin <= int'(refresh_cfg.pullin_limit);
    tb.dev_refresh_grace_ns <= refresh_grace_ns;
    tb.dev_round_check <= refresh_cfg.enable;
    tb.dev_refresh_load <= 1'b1;
    @(posedge tb.clk);
    tb.dev_refresh_load <= 1'b0;
    if (on && refresh_cfg.enable) begin
      note($sformatf("device refresh accounting on, tREFI %0.1f ns, limits +%0d -%0d",
                     programmed_trefi_ns(), refresh_cfg.postpone_limit,
                     refresh_cfg.pullin_limit));
    end
  endtask

  // Rate shift of a readout by the loaded table, first match wins, none keeps the rate
  function bit temp_shift(logic [7:0] code, output int shift);
    foreach (temp_table[i]) begin
      if (temp_table[i].valid && (code & temp_table[i].mask) == (temp_table[i].match & temp_table[i].mask)) begin
        shift = int'($signed(temp_table[i].shift));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // New MR4 code for the models of the channels in the mask, whose rate they
  // take at their next MR4 read. A code that matches no entry keeps the rate.
  task device_temperature(logic [7:0] code, logic [MAX_CHANNELS-1:0] channels = '1);
    int shift[MAX_CHANNELS];
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      shift[c] = 0;
      if (!temp_shift(code, shift[c])) void'(temp_shift(temp_code[c], shift[c]));
      if (channels[c]) temp_code[c] = code;
    end
    tb.dev_temp_code <= code;
    tb.dev_temp_shift <= shift;
    tb.dev_temp_channels <= channels;
    tb.dev_temp_load <= 1'b1;
    @(posedge tb.clk);
    tb.dev_temp_load <= 1'b0;
    if (channels == '1) note($sformatf("MR4 code 0x%02h, rate shift %0d", code, shift[0]));
    else note($sformatf("MR4 code 0x%02h on channel mask %0b", code, channels));
  endtask

  // PHY knobs on the channels in the mask
  task phy_setup(logic [MAX_CHANNELS-1:0] channels, real train_ns = 1000.0,
                 logic [7:0] fail_mask = 8'h00, logic [7:0] hang_mask = 8'h00,
                 real relock_ns = 2000.0, bit error = 0, int ctrlupd_delay = 2,
                 bit ctrlupd_refuse = 0, real phyupd_interval_ns = 0.0,
                 real window_ns = 100.0);
    tb.phy_channels <= channels;
    tb.phy_train_ns <= train_ns;
    tb.phy_train_fail <= fail_mask;
    tb.phy_train_hang <= hang_mask;
    tb.phy_relock_ns <= relock_ns;
    tb.phy_error <= error;
    tb.phy_ctrlupd_delay <= ctrlupd_delay;
    tb.phy_ctrlupd_refuse <= ctrlupd_refuse;
    tb.phy_phyupd_interval_ns <= phyupd_interval_ns;
    tb.phy_window_ns <= window_ns;
    tb.phy_load <= 1'b1;
    @(posedge tb.clk);
    tb.phy_load <= 1'b0;
  endtask

  task phy_request_update(logic [MAX_CHANNELS-1:0] channels, real window_ns);
    tb.phy_channels <= channels;
    tb.phy_window_ns <= window_ns;
    tb.phy_phyupd_request <= 1'b1;
    @(posedge tb.clk);
    tb.phy_phyupd_request <= 1'b0;
  endtask

  task phy_request_master(logic [MAX_CHANNELS-1:0] channels, real window_ns);
    tb.phy_channels <= channels;
    tb.phy_window_ns <= window_ns;
    tb.phy_phymstr_request <= 1'b1;
    @(posedge tb.clk);
    tb.phy_phymstr_request <= 1'b0;
  endtask

  // Switch to a point with a timing set that the device models take at the
  // clock change, and wait for the switch to end
  task switch_to(int point, timing_t t, real limit_ns = 50000.0);
    logic [APB_DATA_W-1:0] status;
    real stop_at;
    tb.dev_timing_next <= t;
    tb.dev_timing_at_switch <= 1'b1;
    guard.in_switch = 1;
    reg_write(REG_SWITCH_CTRL, 32'h100 | APB_DATA_W'(point));
    stop_at = tb.now_ns + limit_ns;
    do begin
      reg_read(REG_SWITCH_STATUS, status);
    end while (status[0] && tb.now_ns < stop_at);
    tb.dev_timing_at_switch <= 1'b0;
    guard.in_switch = 0;
    check(!status[0] && status[5:4] == 2'(point), $sformatf(
          "switch to point %0d did not end, SWITCH_STATUS 0x%08h", point, status));
    timing = t;
    guard.set_conditions(t, point, refresh_cfg.per_bank);
    note($sformatf("switched to point %0d", point));
  endtask

  // MRW table of a point and the switch settings of the point
  task program_point(int point, bit self_refresh, bsl_cfg_pkg::mrw_entry_t entries[$]);
    foreach (entries[i]) begin
      reg_write(REG_MRW_BASE + APB_ADDR_W'(32 * point + 4 * i), {8'h0, entries[i].wait_cycles,
                entries[i].mr_data, 2'b0, entries[i].mr_addr});
    end
    reg_write(REG_POINT_CFG + APB_ADDR_W'(4 * point), {20'h0, 4'(entries.size()), 7'h0,
                                                      self_refresh});
  endtask

  task commit_timing(int point, timing_t t);
    program_timing(point, t);
    reg_write(REG_TIMING_COMMIT, APB_DATA_W'(1 << point));
  endtask

  // Register reads of maintenance state
  task read_irq_status(output logic [APB_DATA_W-1:0] value);
    reg_read(REG_IRQ_STATUS, value);
  endtask

  task clear_irq(logic [APB_DATA_W-1:0] bits);
    reg_write(REG_IRQ_STATUS, bits);
  endtask

  task read_debt(int channel, int rank, output int debt);
    logic [APB_DATA_W-1:0] value;
    reg_read(REG_REF_STATUS + APB_ADDR_W'(8 * channel + 4 * rank), value);
    debt = int'($signed(value[7:0]));
  endtask

  task read_error_info(int source, output logic [7:0] info, output logic [1:0] port);
    logic [APB_DATA_W-1:0] value;
    reg_read(REG_ERR_BASE + APB_ADDR_W'(8 * source + 4), value);
    info = value[23:16];
    port = value[9:8];
  endtask

  // Tell the device models the timing set in force
  task load_device_timing(timing_t t);
    tb.dev_timing <= t;
    tb.dev_timing_load <= 1'b1;
    @(posedge tb.clk);
    tb.dev_timing_load <= 1'b0;
  endtask

  // Controller-domain reset alone, masters drop what is outstanding. With
  // reinit set and +POWER_UP, firmware's initialization runs again in the
  // background, so an access can still be presented in the first cycle after
  // the reset. Otherwise the caller runs power_up itself.
  task controller_reset(int cycles, bit reinit = 0);
    note($sformatf("controller reset for %0d cycles", cycles));
    tb.rst_n <= 1'b0;
    guard.enabled = 0;
    guard.set_conditions(TIMING_DEFAULT, 0, refresh_cfg.per_bank);
    @(posedge tb.clk);
    foreach (masters[p]) masters[p].abandon();
    model.abandon_all(tb.cycle);
    repeat (cycles) begin
      @(posedge tb.clk);
      check(apb_vif.pready !== 1'b1, "PREADY high during a controller reset");
    end
    tb.rst_n <= 1'b1;
    if (power_up_mode && reinit) begin
      fork
        begin
          @(posedge tb.clk);
          power_up();
        end
      join_none
    end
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
    apb_lock.get(1);
    apb.read(addr, data, slverr);
    apb_lock.put(1);
    check(slverr == error_expected, $sformatf("read of 0x%03h: PSLVERR %0b, expected %0b", addr, slverr, error_expected));
  endtask

  task reg_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, input bit error_expected = 0);
    bit slverr;
    apb_lock.get(1);
    apb.write(addr, data, slverr);
    apb_lock.put(1);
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
    window_refpb = spacing.refpb_count;
    window_refab = spacing.refab_count;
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
    $display("MEASURE %s: %0.1f %s, target %s %0.1f %s, %s (power-up %s, device refresh accounting %s)",
             what, value, unit, relation, target, unit, met ? "met" : "MISSED",
             power_up_mode ? "run" : "skipped", refresh_check_mode ? "on" : "off");
    note($sformatf("%0d REFPB and %0d REFAB issued so far, %0d and %0d since cycle %0d",
                   spacing.refpb_count, spacing.refab_count, spacing.refpb_count - window_refpb,
                   spacing.refab_count - window_refab, window_start));
  endfunction

  // Wait until no traffic command has reached the PHY for a while, so that
  // queued writes have gone out and the device models have checked them.
  // Refresh, polls, calibration and power-state commands are left out,
  // because they never stop.
  task quiesce(int quiet_cycles = 64, int limit_cycles = 20000);
    int waited;
    waited = 0;
    while (tb.cycle < spacing.last_traffic_cycle + quiet_cycles && waited < limit_cycles) begin
      @(posedge tb.clk);
      waited++;
    end
    if (waited >= limit_cycles) begin
      $fatal(1, "%s: traffic still issuing after %0d cycles", test_name, limit_cycles);
    end
  endtask

  // Final checks and the PASS line
  task finish();
    int errors;
    string shown_name;
    quiesce();
    errors = model.errors + checks_failed + spacing.stretched_commands + guard.flagged;
    foreach (masters[p]) errors += masters[p].errors;
    for (int c = 0; c < num_channels; c++) begin
      if (tb.dev_violations[c] != 0) begin
        $error("%s: device model on channel %0d reports %0d violations", test_name, c, tb.dev_violations[c]);
        errors++;
      end
    end
    model.report();
    guard.report(test_name);
    note($sformatf("%0d stretched clock cycles, %0d commands in them", spacing.stretched_cycles,
                   spacing.stretched_commands));
    // Print the list line's own name where a kept seed gives one
    if (!$value$plusargs("NAME=%s", shown_name)) shown_name = test_name;
    if (errors == 0) $display("PASS %s", shown_name);
    else $fatal(1, "%s: %0d errors", test_name, errors);
  endtask
endclass
