// PHY and clock generator model self-test

module bsl_models_phy_tb
  import bsl_pkg::*;
();

  timeunit 1ns;
  timeprecision 1ps;

  localparam int RDDATA = 10;
  localparam int WRDATA = 6;

  // Planned write data of one phase
  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  mask;
  } wbeat_plan_t;

  logic               clk;
  logic               clkgen_req = 1'b0;
  logic [1:0]         clkgen_point = 2'd0;
  logic               clkgen_ack;
  dfi_cmd_t [3:0]     dfi_cmd = '0;
  logic [3:0]         wrdata_en = '0;
  logic [127:0]       wrdata = '0;
  logic [15:0]        wrdata_mask = '0;
  logic [3:0]         rddata_valid;
  logic [127:0]       rddata;
  logic               dram_reset_n = 1'b1;
  logic               init_start = 1'b0;
  logic [1:0]         phy_freq = 2'd0;
  logic               init_complete;
  logic               train_req = 1'b0;
  logic [2:0]         train_step = 3'd0;
  logic               train_done;
  logic               train_fail;
  logic               phyupd_req;
  logic               phyupd_ack = 1'b0;
  logic               ctrlupd_req = 1'b0;
  logic               ctrlupd_ack;
  logic               phymstr_req;
  logic               phymstr_ack = 1'b0;
  logic               phy_error;

  dfi_cmd_t           cmd_plan [longint];
  wbeat_plan_t        wbeat_plan [longint];
  logic [31:0]        got [longint];
  bit                 started = 1'b0;
  longint             cycle = 0;
  int                 failures = 0;

  bsl_clkgen_model u_clkgen (
    .o_clk  (clk),
    .i_req  (clkgen_req),
    .i_point(clkgen_point),
    .o_ack  (clkgen_ack)
  );

  bsl_phy_model #(
    .NUM_RANKS(1),
    .CHANNEL  (0),
    .RDDATA   (RDDATA),
    .WRDATA   (WRDATA)
  ) u_phy (
    .i_clk              (clk),
    .i_dfi_cmd          (dfi_cmd),
    .i_dfi_wrdata_en    (wrdata_en),
    .i_dfi_wrdata       (wrdata),
    .i_dfi_wrdata_mask  (wrdata_mask),
    .o_dfi_rddata_valid (rddata_valid),
    .o_dfi_rddata       (rddata),
    .i_dram_reset_n     (dram_reset_n),
    .i_phy_init_start   (init_start),
    .i_phy_freq         (phy_freq),
    .o_phy_init_complete(init_complete),
    .i_phy_train_req    (train_req),
    .i_phy_train_step   (train_step),
    .o_phy_train_done   (train_done),
    .o_phy_train_fail   (train_fail),
    .o_phyupd_req       (phyupd_req),
    .i_phyupd_ack       (phyupd_ack),
    .i_ctrlupd_req      (ctrlupd_req),
    .o_ctrlupd_ack      (ctrlupd_ack),
    .o_phymstr_req      (phymstr_req),
    .i_phymstr_ack      (phymstr_ack),
    .o_phy_error        (phy_error)
  );

  // Capture read data of the cycle that ends, then drive the planned cycle that starts
  always @(posedge clk) begin
    if (started) begin
      for (int phase = 0; phase < 4; phase++) begin
        if (rddata_valid[phase]) got[4 * cycle + longint'(phase)] = rddata[32*phase +: 32];
      end
      cycle++;
    end
    started = 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      longint tck;
      tck = 4 * cycle + longint'(phase);
      dfi_cmd[phase] <= cmd_plan.exists(tck) ? cmd_plan[tck] : '0;
      wrdata_en[phase] <= wbeat_plan.exists(tck);
      wrdata[32*phase +: 32] <= wbeat_plan.exists(tck) ? wbeat_plan[tck].data : '0;
      wrdata_mask[4*phase +: 4] <= wbeat_plan.exists(tck) ? wbeat_plan[tck].mask : '0;
    end
  end

  function automatic dfi_cmd_t make(cmd_e cmd, int bank = 0, int row = 0, int col = 0,
                                    bit bl32 = 1'b0, int mr_addr = 0, int mr_data = 0);
    dfi_cmd_t dfi;
    dfi = '0;
    dfi.cmd = cmd;
    dfi.cs = 2'b01;
    dfi.bank = BANK_W'(bank);
    dfi.row = ROW_W'(row);
    dfi.col = COL_W'(col);
    dfi.bl32 = bl32;
    dfi.mr_addr = MR_ADDR_W'(mr_addr);
    dfi.mr_data = MR_DATA_W'(mr_data);
    return dfi;
  endfunction

  // First tCK of a cycle far enough ahead to plan
  function automatic longint ahead(int cycles);
    return 4 * (cycle + longint'(cycles));
  endfunction

  task automatic fail(string text);
    failures++;
    $error("%s", text);
  endtask

  // Resume just after an edge, once the cycle count has moved on
  task automatic sync();
    @(posedge clk);
    #0.01;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) sync();
  endtask

  // Write, masked write and read back, then a mode register
  task automatic data_path();
    longint start;
    longint write_tck;
    longint mask_tck;
    longint read_tck;
    longint mrr_tck;
    logic [31:0] expected [16];
    timing_t t;
    t = TIMING_DEFAULT;
    $display("%0t: data path, write latency %0d and read latency %0d", $realtime, WRDATA, RDDATA);
    start = ahead(4);
    write_tck = start + longint'(t.rcd);
    mask_tck = write_tck + longint'(t.ccdmw) + 8;
    read_tck = mask_tck + longint'(t.wtr);
    mrr_tck = read_tck + 40;
    cmd_plan[start] = make(CMD_ACT, 1, 7);
    cmd_plan[write_tck] = make(CMD_WR, 1, 7, 'h40, 1'b1);
    for (int i = 0; i < 16; i++) begin
      wbeat_plan[write_tck + WRDATA + i] = '{data: 32'ha000_0000 + 32'(i), mask: 4'h0};
      expected[i] = 32'ha000_0000 + 32'(i);
    end
    cmd_plan[mask_tck] = make(CMD_MWR, 1, 7, 'h50);
    for (int i = 0; i < 8; i++) begin
      wbeat_plan[mask_tck + WRDATA + i] = '{data: 32'hb000_0000 + 32'(i),
                                           mask: i == 1 ? 4'b0101 : 4'h0};
      expected[8 + i] = 32'hb000_0000 + 32'(i);
    end
    expected[9] = {8'hb0, 8'h00, 8'h00, 8'h09};
    cmd_plan[read_tck] = make(CMD_RD, 1, 7, 'h40, 1'b1);
    cmd_plan[mrr_tck - 40 + 20] = make(CMD_MRW, 0, 0, 0, 1'b0, 13, 8'h5a);
    cmd_plan[mrr_tck] = make(CMD_MRR, 0, 0, 0, 1'b0, 13);
    cmd_plan[mrr_tck + 30] = make(CMD_PREA);
    while (ahead(0) < mrr_tck + 40) sync();

    // Read data at exactly rddata tCK after each command
    for (int i = 0; i < 16; i++) begin
      if (!got.exists(read_tck + RDDATA + i)) begin
        fail($sformatf("read beat %0d missing at tCK %0d", i, read_tck + RDDATA + i));
      end else if (got[read_tck + RDDATA + i] !== expected[i]) begin
        fail($sformatf("read beat %0d is %h, expected %h", i, got[read_tck + RDDATA + i],
                       expected[i]));
      end
    end
    if (!got.exists(mrr_tck + RDDATA) || got[mrr_tck + RDDATA][7:0] !== 8'h5a) begin
      fail("MRR of MR13 did not return 0x5a in byte 0");
    end
    if (got.size() != 24) fail($sformatf("%0d read beats, expected 24", got.size()));
    got.delete();
  endtask

  task automatic training();
    $display("%0t: training steps 2 and 3, step 3 set to fail", $realtime);
    u_phy.set_train(200.0, 8'b0000_1000);
    for (int step = 2; step <= 3; step++) begin
      sync();
      train_req <= 1'b1;
      train_step <= 3'(step);
      wait (train_done);
      if (train_fail !== (step == 3)) fail($sformatf("step %0d fail flag %b", step, train_fail));
      sync();
      train_req <= 1'b0;
      wait (!train_done);
    end
  endtask

  task automatic update_windows();
    $display("%0t: controller update, PHY update and PHY master windows", $realtime);
    sync();
    ctrlupd_req <= 1'b1;
    wait (ctrlupd_ack);
    sync();
    ctrlupd_req <= 1'b0;
    wait (!ctrlupd_ack);

    u_phy.request_phyupd(100.0);
    wait (phyupd_req);
    sync();
    phyupd_ack <= 1'b1;

    // A command in the granted window is refused
    cmd_plan[ahead(2)] = make(CMD_PRE, 3);
    wait (!phyupd_req);
    sync();
    phyupd_ack <= 1'b0;

    u_phy.request_phymstr(200.0);
    wait (phymstr_req);
    sync();
    phymstr_ack <= 1'b1;
    wait (!phymstr_req);
    sync();
    phymstr_ack <= 1'b0;
    wait_cycles(4);
    if (u_phy.get_ctrlupd_count() != 1 || u_phy.get_phyupd_count() != 1
        || u_phy.get_phymstr_count() != 1) begin
      fail("window counts");
    end
  endtask

  // Switch to 80 MHz with a relock, with an activate on each side of it
  task automatic switch_point();
    realtime rise_ns;
    realtime length_ns;
    realtime relock_ns;
    longint act_tck;
    $display("%0t: switch to 80 MHz with the clock held high, then relock", $realtime);
    sync();
    act_tck = ahead(1);
    cmd_plan[act_tck] = make(CMD_ACT, 2, 3);
    sync();

    // The activate goes out in this cycle, the next one is stretched
    clkgen_req <= 1'b1;
    clkgen_point <= 2'd2;
    cmd_plan[act_tck + 12] = make(CMD_RD, 2, 3);
    @(posedge clk);
    rise_ns = $realtime;
    sync();
    length_ns = $realtime - rise_ns;
    if (length_ns < 250.0) fail($sformatf("stretched cycle lasted %0.3f ns", length_ns));
    wait (clkgen_ack);
    sync();
    clkgen_req <= 1'b0;
    wait (!clkgen_ack);
    sync();
    rise_ns = $realtime;
    sync();
    if ($realtime - rise_ns < 12.499 || $realtime - rise_ns > 12.501) begin
      fail($sformatf("period %0.3f ns", $realtime - rise_ns));
    end

    // Fewer tCK than rcd, but far more real time, separate the read from its activate
    if (u_phy.u_dev.get_cmd_count(CMD_RD) != 2) fail("read after the switch missing");
    $display("%0t: read 12 tCK after its activate passed on real time", $realtime);

    // Relock at the new point
    init_start <= 1'b1;
    phy_freq <= 2'd2;
    wait (!init_complete);
    rise_ns = $realtime;
    wait (init_complete);
    relock_ns = $realtime - rise_ns;
    if (relock_ns < 2000.0 || relock_ns > 2000.0 + 12.5) begin
      fail($sformatf("relock %0.3f ns", relock_ns));
    end
    sync();
    init_start <= 1'b0;
  endtask

  // Faults that the PHY reports, each counted once
  task automatic phy_faults();
    $display("%0t: command in a stretched cycle, stray write data, command in DRAM reset",
             $realtime);

    // The clock generator samples the request mid-cycle and stretches the next cycle
    sync();
    clkgen_req <= 1'b1;
    clkgen_point <= 2'd0;
    cmd_plan[ahead(1)] = make(CMD_PRE, 4);
    wait (clkgen_ack);
    sync();
    clkgen_req <= 1'b0;
    wait (!clkgen_ack);
    wait_cycles(4);

    wbeat_plan[ahead(2) + 1] = '{data: 32'h1234_5678, mask: 4'h0};
    wait_cycles(4);

    dram_reset_n <= 1'b0;
    wait_cycles(2);
    cmd_plan[ahead(2)] = make(CMD_PRE, 5);
    wait_cycles(4);
    dram_reset_n <= 1'b1;
    wait_cycles(4);
  endtask

  // Power-up after the DRAM reset: CKE, one MRW, then ZQ
  task automatic power_up();
    longint cke_tck;
    longint mrw_tck;
    longint zq_tck;
    dfi_cmd_t pdx;
    $display("%0t: power-up sequence after the DRAM reset", $realtime);
    cke_tck = ahead(2);
    mrw_tck = cke_tck + 64;
    zq_tck = mrw_tck + 64;
    pdx = make(CMD_PDX);
    cmd_plan[cke_tck] = pdx;
    cmd_plan[mrw_tck] = make(CMD_MRW, 0, 0, 0, 1'b0, 2, 8'h12);
    cmd_plan[zq_tck] = make(CMD_ZQSTART);
    cmd_plan[zq_tck + longint'(TIMING_DEFAULT.zqcal)] = make(CMD_ZQLATCH);
    while (ahead(0) <= zq_tck + longint'(TIMING_DEFAULT.zqcal) + 64) sync();
    if (u_phy.u_dev.power_up_count != 1) fail("power-up sequence not complete");
  endtask

  // A training step that never completes, and an update window cut by the controller
  task automatic hang_and_cut();
    int waited;
    $display("%0t: training step 5 hangs, the update window is cut after 8 cycles", $realtime);
    u_phy.set_train_hang(8'b0010_0000);
    sync();
    train_req <= 1'b1;
    train_step <= 3'd5;
    waited = 0;
    while (!train_done && waited < 200) begin
      sync();
      waited++;
    end
    if (train_done) fail("hung training step completed");
    train_req <= 1'b0;
    wait_cycles(2);
    u_phy.set_train_hang(8'h00);
    if (u_phy.train_log.size() == 0 || u_phy.train_log[$] != 5) fail("training log");

    u_phy.request_phyupd(1000.0);
    wait (phyupd_req);
    sync();
    phyupd_ack <= 1'b1;
    wait_cycles(8);
    phyupd_ack <= 1'b0;
    wait_cycles(4);
    if (phyupd_req !== 1'b0 || u_phy.get_phyupd_cut_count() != 1
        || u_phy.get_phyupd_ack_cycles() != 8) begin
      fail($sformatf("cut window: request %b, %0d cut, %0d cycles", phyupd_req,
                     u_phy.get_phyupd_cut_count(), u_phy.get_phyupd_ack_cycles()));
    end
  endtask

  // What a harness does at a controller reset in mid-traffic
  task automatic reset_hooks();
    longint act_tck;
    longint write_tck;
    $display("%0t: write dropped by a flush, bank closed by force_idle", $realtime);
    act_tck = ahead(2);
    write_tck = act_tck + longint'(TIMING_DEFAULT.rcd);
    cmd_plan[act_tck] = make(CMD_ACT, 6, 11);
    cmd_plan[write_tck] = make(CMD_WR, 6, 11, 0, 1'b1);
    while (ahead(0) <= write_tck) sync();
    u_phy.flush();
    u_phy.u_dev.force_idle();
    cmd_plan[ahead(30)] = make(CMD_ACT, 6, 12);
    wait_cycles(40);
  endtask

  initial begin
    $display("PHY self-test: latencies, handshakes, relock and clock switch");
    u_phy.u_dev.expect_violations(4);
    wait_cycles(4);
    data_path();
    training();
    update_windows();
    switch_point();
    hang_and_cut();
    u_phy.u_dev.set_power_up(15.0, 10.0, 5.0, 1);
    phy_faults();
    power_up();
    reset_hooks();
    if (u_phy.u_dev.get_rule_violations("phy") != 3 || u_phy.u_dev.get_rule_violations("reset") != 1
        || u_phy.u_dev.get_violations() != 4) begin
      fail($sformatf("%0d PHY faults and %0d in reset, expected 3 and 1",
                     u_phy.u_dev.get_rule_violations("phy"),
                     u_phy.u_dev.get_rule_violations("reset")));
    end
    u_phy.u_dev.check_violations();
    u_phy.u_dev.report();
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("PASS models_phy");
    $finish;
  end

endmodule
