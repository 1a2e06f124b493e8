// Top-level testbench harness

module tb_top
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_top_test_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RANKS = 1,
  parameter int NUM_PORTS = 2
);

  localparam int NUM_SPACING_RULES = 31;

  logic clk;
  logic ref_clk;
  logic rst_n;
  logic ref_rst_n;

  bsl_tb_if #(.NUM_SPACING_RULES(NUM_SPACING_RULES)) tb_if (.clk(clk));
  bsl_apb_if apb_if (.clk(clk));

  assign tb_if.ref_clk = ref_clk;
  assign rst_n = tb_if.rst_n;
  assign ref_rst_n = tb_if.ref_rst_n;

  // Clock generator and reference clock
  logic                clkgen_req;
  logic [POINT_W-1:0]  clkgen_point;
  logic                clkgen_ack;

  bsl_clkgen_model u_clkgen (
    .o_clk       (clk),
    .i_req       (clkgen_req),
    .i_point     (clkgen_point),
    .o_ack       (clkgen_ack),
    .o_busy      (tb_if.clkgen_busy),
    .o_stretching(tb_if.clkgen_stretching)
  );

  initial begin
    ref_clk = 1'b0;
    forever #20.345ns ref_clk = ~ref_clk;
  end

  // Cycle count and time, sampled by the agents
  longint unsigned cycle;
  real             now_ns;

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    now_ns <= $realtime / 1ns;
  end

  assign tb_if.cycle = cycle;
  assign tb_if.now_ns = now_ns;

  // AXI ports
  logic    [NUM_PORTS-1:0] axi_aw_valid;
  logic    [NUM_PORTS-1:0] axi_aw_ready;
  axi_ax_t [NUM_PORTS-1:0] axi_aw;
  logic    [NUM_PORTS-1:0] axi_w_valid;
  logic    [NUM_PORTS-1:0] axi_w_ready;
  axi_w_t  [NUM_PORTS-1:0] axi_w;
  logic    [NUM_PORTS-1:0] axi_b_valid;
  logic    [NUM_PORTS-1:0] axi_b_ready;
  axi_b_t  [NUM_PORTS-1:0] axi_b;
  logic    [NUM_PORTS-1:0] axi_ar_valid;
  logic    [NUM_PORTS-1:0] axi_ar_ready;
  axi_ax_t [NUM_PORTS-1:0] axi_ar;
  logic    [NUM_PORTS-1:0] axi_r_valid;
  logic    [NUM_PORTS-1:0] axi_r_ready;
  axi_r_t  [NUM_PORTS-1:0] axi_r;

  virtual bsl_axi_if axi_vifs[MAX_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port
    bsl_axi_if u_axi_if (.clk(clk));

    assign u_axi_if.rst_n = rst_n;
    assign u_axi_if.cycle = cycle;
    assign u_axi_if.now_ns = now_ns;
    assign axi_aw_valid[p] = u_axi_if.aw_valid;
    assign axi_aw[p] = u_axi_if.aw;
    assign u_axi_if.aw_ready = axi_aw_ready[p];
    assign axi_w_valid[p] = u_axi_if.w_valid;
    assign axi_w[p] = u_axi_if.w;
    assign u_axi_if.w_ready = axi_w_ready[p];
    assign u_axi_if.b_valid = axi_b_valid[p];
    assign u_axi_if.b = axi_b[p];
    assign axi_b_ready[p] = u_axi_if.b_ready;
    assign axi_ar_valid[p] = u_axi_if.ar_valid;
    assign axi_ar[p] = u_axi_if.ar;
    assign u_axi_if.ar_ready = axi_ar_ready[p];
    assign u_axi_if.r_valid = axi_r_valid[p];
    assign u_axi_if.r = axi_r[p];
    assign axi_r_ready[p] = u_axi_if.r_ready;

    initial axi_vifs[p] = u_axi_if;
  end

  // PHY side, per channel
  logic     [NUM_CHANNELS-1:0]                    dram_reset_n;
  logic     [NUM_CHANNELS-1:0]                    phy_init_start;
  logic     [NUM_CHANNELS-1:0][POINT_W-1:0]       phy_freq;
  logic     [NUM_CHANNELS-1:0]                    phy_init_complete;
  logic     [NUM_CHANNELS-1:0]                    phy_train_req;
  logic     [NUM_CHANNELS-1:0][2:0]               phy_train_step;
  logic     [NUM_CHANNELS-1:0]                    phy_train_done;
  logic     [NUM_CHANNELS-1:0]                    phy_train_fail;
  logic     [NUM_CHANNELS-1:0]                    phyupd_req;
  logic     [NUM_CHANNELS-1:0]                    phyupd_ack;
  logic     [NUM_CHANNELS-1:0]                    ctrlupd_req;
  logic     [NUM_CHANNELS-1:0]                    ctrlupd_ack;
  logic     [NUM_CHANNELS-1:0]                    phymstr_req;
  logic     [NUM_CHANNELS-1:0]                    phymstr_ack;
  logic     [NUM_CHANNELS-1:0]                    phy_error;
  dfi_cmd_t [NUM_CHANNELS-1:0][NUM_PHASES-1:0]    dfi_cmd;
  logic     [NUM_CHANNELS-1:0][NUM_PHASES-1:0]    dfi_wrdata_en;
  logic     [NUM_CHANNELS-1:0][DFI_DATA_W-1:0]    dfi_wrdata;
  logic     [NUM_CHANNELS-1:0][DFI_MASK_W-1:0]    dfi_wrdata_mask;
  logic     [NUM_CHANNELS-1:0][NUM_PHASES-1:0]    dfi_rddata_valid;
  logic     [NUM_CHANNELS-1:0][DFI_DATA_W-1:0]    dfi_rddata;
  logic                                           irq;

  assign tb_if.irq = irq;

  // Device under test
  bsl_top #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_RANKS   (NUM_RANKS),
    .NUM_PORTS   (NUM_PORTS)
  ) u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_ref_clk          (ref_clk),
    .i_ref_rst_n        (ref_rst_n),
    .i_axi_aw_valid     (axi_aw_valid),
    .o_axi_aw_ready     (axi_aw_ready),
    .i_axi_aw           (axi_aw),
    .i_axi_w_valid      (axi_w_valid),
    .o_axi_w_ready      (axi_w_ready),
    .i_axi_w            (axi_w),
    .o_axi_b_valid      (axi_b_valid),
    .i_axi_b_ready      (axi_b_ready),
    .o_axi_b            (axi_b),
    .i_axi_ar_valid     (axi_ar_valid),
    .o_axi_ar_ready     (axi_ar_ready),
    .i_axi_ar           (axi_ar),
    .o_axi_r_valid      (axi_r_valid),
    .i_axi_r_ready      (axi_r_ready),
    .o_axi_r            (axi_r),
    .i_apb_psel         (apb_if.psel),
    .i_apb_penable      (apb_if.penable),
    .i_apb_pwrite       (apb_if.pwrite),
    .i_apb_paddr        (apb_if.paddr),
    .i_apb_pwdata       (apb_if.pwdata),
    .i_apb_pstrb        (apb_if.pstrb),
    .i_apb_pprot        (apb_if.pprot),
    .o_apb_pready       (apb_if.pready),
    .o_apb_prdata       (apb_if.prdata),
    .o_apb_pslverr      (apb_if.pslverr),
    .o_clkgen_req       (clkgen_req),
    .o_clkgen_point     (clkgen_point),
    .i_clkgen_ack       (clkgen_ack),
    .o_dram_reset_n     (dram_reset_n),
    .o_phy_init_start   (phy_init_start),
    .o_phy_freq         (phy_freq),
    .i_phy_init_complete(phy_init_complete),
    .o_phy_train_req    (phy_train_req),
    .o_phy_train_step   (phy_train_step),
    .i_phy_train_done   (phy_train_done),
    .i_phy_train_fail   (phy_train_fail),
    .i_phyupd_req       (phyupd_req),
    .o_phyupd_ack       (phyupd_ack),
    .o_ctrlupd_req      (ctrlupd_req),
    .i_ctrlupd_ack      (ctrlupd_ack),
    .i_phymstr_req      (phymstr_req),
    .o_phymstr_ack      (phymstr_ack),
    .i_phy_error        (phy_error),
    .o_dfi_cmd          (dfi_cmd),
    .o_dfi_wrdata_en    (dfi_wrdata_en),
    .o_dfi_wrdata       (dfi_wrdata),
    .o_dfi_wrdata_mask  (dfi_wrdata_mask),
    .i_dfi_rddata_valid (dfi_rddata_valid),
    .i_dfi_rddata       (dfi_rddata),
    .o_irq              (irq)
  );

  // Probe the switch payment, the queue and the maintenance requests of each
  // channel. The RTL file lists define BSL_RTL_PROBES, and the synthesized
  // netlist, which has none of these signals, leaves the probes at zero.
  wire [MAX_CHANNELS-1:0] raw_queued;

  assign tb_if.raw_queued = raw_queued;

`ifdef BSL_RTL_PROBES
  assign tb_if.pay_switch = u_dut.freq_pay_refresh;
  assign tb_if.switch_step = u_dut.freq_status.step;
  assign tb_if.refresh_cand = u_dut.g_chan[0].u_channel.u_refresh.rank_cand;

  for (genvar r = 0; r < MAX_RANKS; r++) begin : g_round_probe
    if (r < NUM_RANKS) begin : g_on
      assign tb_if.refresh_round[r] = u_dut.g_chan[0].u_channel.u_refresh.g_rank[r].g_used.u_rank.round_r;
    end else begin : g_off
      assign tb_if.refresh_round[r] = '0;
    end
  end

  for (genvar c = 0; c < MAX_CHANNELS; c++) begin : g_raw_probe
    if (c < NUM_CHANNELS) begin : g_on
      logic raw;

      always_comb begin
        raw = 1'b0;
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          for (int j = 0; j < QUEUE_DEPTH; j++) begin
            if (u_dut.g_chan[c].u_channel.u_queue.o_valid[i] && u_dut.g_chan[c].u_channel.u_queue.o_valid[j]
                && !u_dut.g_chan[c].u_channel.u_queue.o_entry[i].write
                && u_dut.g_chan[c].u_channel.u_queue.o_entry[j].write
                && (u_dut.g_chan[c].u_channel.u_queue.o_dep[i][j]
                    || u_dut.g_chan[c].u_channel.u_queue.o_dep[j][i])) begin
              raw = 1'b1;
            end
          end
        end
      end

      assign raw_queued[c] = raw;
      assign tb_if.pay_blocked[c] = u_dut.g_chan[c].u_channel.o_pay_blocked;
      assign tb_if.refresh_req[c] = u_dut.g_chan[c].u_channel.maint_req[MAINT_REFRESH];
      assign tb_if.refresh_ack[c] = u_dut.g_chan[c].u_channel.maint_ack[MAINT_REFRESH];
      assign tb_if.power_req[c] = u_dut.g_chan[c].u_channel.maint_req[MAINT_POWER];
      assign tb_if.power_ack[c] = u_dut.g_chan[c].u_channel.maint_ack[MAINT_POWER];
      assign tb_if.sr_want[c] = u_dut.g_chan[c].u_channel.sr_want[0];
      assign tb_if.round_done[c] = u_dut.g_chan[c].u_channel.round_done[0];
      assign tb_if.round_banks[c] = u_dut.g_chan[c].u_channel.u_refresh.g_rank[0].g_used.u_rank.round_r;
    end else begin : g_off
      assign raw_queued[c] = 1'b0;
      assign tb_if.pay_blocked[c] = 1'b0;
      assign tb_if.refresh_req[c] = '0;
      assign tb_if.refresh_ack[c] = 1'b0;
      assign tb_if.power_req[c] = '0;
      assign tb_if.power_ack[c] = 1'b0;
      assign tb_if.sr_want[c] = 1'b0;
      assign tb_if.round_done[c] = 1'b0;
      assign tb_if.round_banks[c] = '0;
    end
  end

  // Time the real-time port's acceptance holds of the switch payment
  int      accept_holds = 0;
  int      accept_cycles = 0;
  int      accept_longest = 0;
  realtime accept_start = 0.0;
  realtime accept_longest_ns = 0.0;

  always @(posedge clk) begin
    if (u_dut.freq_hold_accept) begin
      if (accept_cycles == 0) begin
        accept_holds++;
        accept_start = $realtime;
      end
      accept_cycles++;
      if (accept_cycles > accept_longest) accept_longest = accept_cycles;
      if ($realtime - accept_start > accept_longest_ns) accept_longest_ns = $realtime - accept_start;
    end else begin
      accept_cycles = 0;
    end
  end

  final begin
    if (accept_holds != 0) begin
      $display("tb_top: %0d real-time port holds in switch payments, longest %0d cycles, %0.1f ns",
               accept_holds, accept_longest, accept_longest_ns);
    end
  end
`else
  assign tb_if.pay_switch = 1'b0;
  assign tb_if.switch_step = '0;
  assign raw_queued = '0;
  assign tb_if.pay_blocked = '0;
  assign tb_if.refresh_req = '0;
  assign tb_if.refresh_ack = '0;
  assign tb_if.power_req = '0;
  assign tb_if.power_ack = '0;
  assign tb_if.sr_want = '0;
  assign tb_if.round_done = '0;
  assign tb_if.round_banks = '0;
  assign tb_if.refresh_cand = '0;
  assign tb_if.refresh_round = '0;
`endif

  // PHY and device models, one per channel
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_channel
    bsl_phy_model #(
      .NUM_RANKS(NUM_RANKS),
      .CHANNEL  (c)
    ) u_phy (
      .i_clk              (clk),
      .i_dfi_cmd          (dfi_cmd[c]),
      .i_dfi_wrdata_en    (dfi_wrdata_en[c]),
      .i_dfi_wrdata       (dfi_wrdata[c]),
      .i_dfi_wrdata_mask  (dfi_wrdata_mask[c]),
      .o_dfi_rddata_valid (dfi_rddata_valid[c]),
      .o_dfi_rddata       (dfi_rddata[c]),
      .i_dram_reset_n     (dram_reset_n[c]),
      .i_phy_init_start   (phy_init_start[c]),
      .i_phy_freq         (phy_freq[c]),
      .o_phy_init_complete(phy_init_complete[c]),
      .i_phy_train_req    (phy_train_req[c]),
      .i_phy_train_step   (phy_train_step[c]),
      .o_phy_train_done   (phy_train_done[c]),
      .o_phy_train_fail   (phy_train_fail[c]),
      .o_phyupd_req       (phyupd_req[c]),
      .i_phyupd_ack       (phyupd_ack[c]),
      .i_ctrlupd_req      (ctrlupd_req[c]),
      .o_ctrlupd_ack      (ctrlupd_ack[c]),
      .o_phymstr_req      (phymstr_req[c]),
      .i_phymstr_ack      (phymstr_ack[c]),
      .o_phy_error        (phy_error[c])
    );

    // Refresh accounting starts when the test says the controller's starts
    initial begin
      u_phy.u_dev.set_refresh(1'b0, 3904.0, 8, 8);
      if ($test$plusargs("DEVICE_VERBOSE")) u_phy.u_dev.set_verbose(1'b1);
    end

    always @(posedge tb_if.dev_refresh_load) begin
      u_phy.u_dev.set_refresh(tb_if.dev_refresh_on, tb_if.dev_refresh_trefi_ns,
                              tb_if.dev_refresh_postpone, tb_if.dev_refresh_pullin,
                              tb_if.dev_refresh_grace_ns);
      u_phy.u_dev.set_round_check(tb_if.dev_round_check);
    end

    always @(posedge tb_if.dev_limits_load) begin
      u_phy.u_dev.set_refresh_limits(tb_if.dev_refresh_postpone, tb_if.dev_refresh_pullin);
    end

    always @(posedge tb_if.dev_temp_load) begin
      if (tb_if.dev_temp_channels[c]) begin
        u_phy.u_dev.set_temperature(tb_if.dev_temp_code, tb_if.dev_temp_shift[c]);
      end
    end

    always @(posedge tb_if.dev_power_off) begin
      u_phy.power_off();
    end

    always @(posedge tb_if.dev_power_up_load) begin
      u_phy.u_dev.set_power_up(tb_if.dev_init_reset_ns, tb_if.dev_init_cke_ns,
                               tb_if.dev_init_first_ns, tb_if.dev_init_mrw);
    end

    // PHY knobs and requests
    always @(posedge tb_if.phy_load) begin
      if (tb_if.phy_channels[c]) begin
        u_phy.set_train(tb_if.phy_train_ns, tb_if.phy_train_fail);
        u_phy.set_train_hang(tb_if.phy_train_hang);
        u_phy.set_relock_ns(tb_if.phy_relock_ns);
        u_phy.set_phy_error(tb_if.phy_error);
        u_phy.set_ctrlupd(tb_if.phy_ctrlupd_delay, tb_if.phy_ctrlupd_refuse);
        u_phy.set_phyupd_interval(tb_if.phy_phyupd_interval_ns, tb_if.phy_window_ns);
        u_phy.set_stuck_request(tb_if.phy_stuck_request);
      end
    end

    always @(posedge tb_if.phy_phyupd_request) begin
      if (tb_if.phy_channels[c]) u_phy.request_phyupd(tb_if.phy_window_ns);
    end

    always @(posedge tb_if.phy_phymstr_request) begin
      if (tb_if.phy_channels[c]) u_phy.request_phymstr(tb_if.phy_window_ns);
    end

    // Drop the data in flight at a controller reset, in the first cycle whose
    // outputs are in reset, after the PHY has taken the last normal cycle.
    // Without +POWER_UP the testbench also closes every bank, standing in for
    // the power-up sequence that a real controller reset runs again.
    always @(negedge rst_n) begin
      if ($time > 0) begin
        @(posedge clk);
        @(negedge clk);
        u_phy.flush();
        if (!$test$plusargs("POWER_UP")) u_phy.u_dev.force_idle();
      end
    end

    // Sample the model state for the tests
    int sampled_violations = 0;

    always @(posedge clk) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        tb_if.dev_refresh_debt[c][r] <= int'(u_phy.u_dev.get_refresh_debt(r));
        tb_if.dev_refresh_left_ns[c][r] <= u_phy.u_dev.get_refresh_left_ns(r);
        tb_if.dev_refresh_unit_ns[c][r] <= u_phy.u_dev.get_refresh_unit_ns(r);
      end
      tb_if.dev_power_up_count[c] <= u_phy.u_dev.power_up_count;
      tb_if.dev_mr4_first_rank[c] <= u_phy.u_dev.mr4_first_rank;
      if (u_phy.u_dev.violation_count != sampled_violations) begin
        sampled_violations = u_phy.u_dev.violation_count;
        tb_if.dev_refresh_violations[c] <= u_phy.u_dev.get_rule_violations("refresh");
        tb_if.dev_reset_violations[c] <= u_phy.u_dev.get_rule_violations("reset");
        tb_if.dev_power_violations[c] <= u_phy.u_dev.get_rule_violations("power");
        tb_if.dev_phy_violations[c] <= u_phy.u_dev.get_rule_violations("phy");
      end
      tb_if.phy_train_count[c] <= u_phy.train_count;
      tb_if.phy_relock_count[c] <= u_phy.relock_count;
      tb_if.phy_phyupd_count[c] <= u_phy.phyupd_count;
      tb_if.phy_phymstr_count[c] <= u_phy.phymstr_count;
      tb_if.phy_ctrlupd_count[c] <= u_phy.ctrlupd_count;
      tb_if.phy_phyupd_longest[c] <= u_phy.phyupd_ack_longest;
      tb_if.phy_phyupd_cut[c] <= u_phy.phyupd_cut_count;
      tb_if.phy_phymstr_cycles[c] <= u_phy.phymstr_ack_cycles;
      tb_if.phy_phymstr_cut[c] <= u_phy.phymstr_cut_count;
      tb_if.phy_phyupd_regrants[c] <= u_phy.phyupd_regrant_count;
      tb_if.phy_phymstr_regrants[c] <= u_phy.phymstr_regrant_count;
    end

    assign tb_if.phy_init_complete[c] = phy_init_complete[c];
    assign tb_if.dram_reset_n[c] = dram_reset_n[c];
    assign tb_if.phyupd_req[c] = phyupd_req[c];
    assign tb_if.phyupd_ack[c] = phyupd_ack[c];
    assign tb_if.phymstr_req[c] = phymstr_req[c];
    assign tb_if.phymstr_ack[c] = phymstr_ack[c];
    assign tb_if.ctrlupd_req[c] = ctrlupd_req[c];

    always @(posedge tb_if.dev_timing_load) begin
      u_phy.u_dev.set_timing(tb_if.dev_timing);
      u_phy.set_rddata(int'(tb_if.dev_timing.rddata));
      u_phy.set_wrdata(int'(tb_if.dev_timing.wrdata));
    end

    // A switch loads its new set after the clock change and before any command
    always @(posedge clkgen_ack) begin
      if (tb_if.dev_timing_at_switch) begin
        u_phy.u_dev.set_timing(tb_if.dev_timing_next);
        u_phy.set_rddata(int'(tb_if.dev_timing_next.rddata));
        u_phy.set_wrdata(int'(tb_if.dev_timing_next.wrdata));
      end
    end

    assign tb_if.dev_violations[c] = u_phy.u_dev.violation_count;

    for (genvar k = 0; k < NUM_SPACING_RULES; k++) begin : gen_hits
      assign tb_if.dev_min_hits[c][k] = u_phy.u_dev.rule_min_hits[k];
    end
    assign tb_if.cmd[c] = dfi_cmd[c];

    // Count data-bus phases
    logic [63:0] rd_phases;
    logic [63:0] wr_phases;

    initial begin
      rd_phases = '0;
      wr_phases = '0;
    end

    always @(posedge clk) begin
      rd_phases <= rd_phases + 64'($countones(dfi_rddata_valid[c]));
      wr_phases <= wr_phases + 64'($countones(dfi_wrdata_en[c]));
    end

    assign tb_if.rd_phases[c] = rd_phases;
    assign tb_if.wr_phases[c] = wr_phases;
  end

  for (genvar c = NUM_CHANNELS; c < MAX_CHANNELS; c++) begin : gen_unused_channel
    assign tb_if.dev_violations[c] = '0;
    assign tb_if.dev_min_hits[c] = '0;
    assign tb_if.cmd[c] = '0;
    assign tb_if.rd_phases[c] = '0;
    assign tb_if.wr_phases[c] = '0;
    assign tb_if.phy_init_complete[c] = 1'b0;
    assign tb_if.dram_reset_n[c] = 1'b0;
    assign tb_if.phyupd_req[c] = 1'b0;
    assign tb_if.phyupd_ack[c] = 1'b0;
    assign tb_if.phymstr_req[c] = 1'b0;
    assign tb_if.phymstr_ack[c] = 1'b0;
    assign tb_if.ctrlupd_req[c] = 1'b0;
  end

  // Select and run the test
  initial begin
    bsl_lead_tests tests;
    string name;
    longint unsigned limit;
    tb_if.num_channels = NUM_CHANNELS;
    tb_if.num_ranks = NUM_RANKS;
    tb_if.num_ports = NUM_PORTS;
    tb_if.rst_n = 1'b0;
    tb_if.ref_rst_n = 1'b0;
    tb_if.dev_timing_load = 1'b0;
    tb_if.dev_refresh_load = 1'b0;
    tb_if.dev_limits_load = 1'b0;
    tb_if.dev_temp_load = 1'b0;
    tb_if.dev_temp_channels = '1;
    tb_if.dev_power_off = 1'b0;
    tb_if.dev_power_up_load = 1'b0;
    tb_if.phy_load = 1'b0;
    tb_if.phy_phyupd_request = 1'b0;
    tb_if.phy_phymstr_request = 1'b0;
    tb_if.phy_channels = '0;
    tb_if.dev_timing_at_switch = 1'b0;
    tb_if.dev_round_check = 1'b1;
    tb_if.phy_stuck_request = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 400000;
    $display("tb_top: test %s, %0d channel(s), %0d rank(s), %0d ports", name, NUM_CHANNELS, NUM_RANKS, NUM_PORTS);
    #1ps;
    tests = new(tb_if, apb_if, axi_vifs);
    fork
      begin
        tests.run(name);
        $finish;
      end
      begin
        wait (cycle >= limit);
        $fatal(1, "%s: watchdog, no end after %0d cycles", name, limit);
      end
    join_any
  end

endmodule
