// Reset from unknown state

module tb_reset_x
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RANKS = 1,
  parameter int NUM_PORTS = 2
);

  localparam int RESET_CYCLES = 64;
  localparam int CHECK_CYCLES = 256;

  logic clk;
  logic ref_clk;
  logic rst_n;
  logic ref_rst_n;

  logic     [NUM_PORTS-1:0]                     axi_aw_ready;
  logic     [NUM_PORTS-1:0]                     axi_w_ready;
  logic     [NUM_PORTS-1:0]                     axi_b_valid;
  axi_b_t   [NUM_PORTS-1:0]                     axi_b;
  logic     [NUM_PORTS-1:0]                     axi_ar_ready;
  logic     [NUM_PORTS-1:0]                     axi_r_valid;
  axi_r_t   [NUM_PORTS-1:0]                     axi_r;
  logic                                         apb_pready;
  logic     [APB_DATA_W-1:0]                    apb_prdata;
  logic                                         apb_pslverr;
  logic                                         clkgen_req;
  logic     [POINT_W-1:0]                       clkgen_point;
  logic     [NUM_CHANNELS-1:0]                  dram_reset_n;
  logic     [NUM_CHANNELS-1:0]                  phy_init_start;
  logic     [NUM_CHANNELS-1:0][POINT_W-1:0]     phy_freq;
  logic     [NUM_CHANNELS-1:0]                  phy_train_req;
  logic     [NUM_CHANNELS-1:0][2:0]             phy_train_step;
  logic     [NUM_CHANNELS-1:0]                  phyupd_ack;
  logic     [NUM_CHANNELS-1:0]                  ctrlupd_req;
  logic     [NUM_CHANNELS-1:0]                  phymstr_ack;
  dfi_cmd_t [NUM_CHANNELS-1:0][NUM_PHASES-1:0]  dfi_cmd;
  logic     [NUM_CHANNELS-1:0][NUM_PHASES-1:0]  dfi_wrdata_en;
  logic     [NUM_CHANNELS-1:0][DFI_DATA_W-1:0]  dfi_wrdata;
  logic     [NUM_CHANNELS-1:0][DFI_MASK_W-1:0]  dfi_wrdata_mask;
  logic                                         irq;

  // Clocks at the top operating point and the reference rate
  initial begin
    clk = 1'b0;
    forever #1.5625ns clk = ~clk;
  end

  initial begin
    ref_clk = 1'b0;
    forever #20.345ns ref_clk = ~ref_clk;
  end

  // Idle inputs, every one known
  bsl_top #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_RANKS   (NUM_RANKS),
    .NUM_PORTS   (NUM_PORTS)
  ) u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_ref_clk          (ref_clk),
    .i_ref_rst_n        (ref_rst_n),
    .i_axi_aw_valid     ('0),
    .o_axi_aw_ready     (axi_aw_ready),
    .i_axi_aw           ('0),
    .i_axi_w_valid      ('0),
    .o_axi_w_ready      (axi_w_ready),
    .i_axi_w            ('0),
    .o_axi_b_valid      (axi_b_valid),
    .i_axi_b_ready      ('1),
    .o_axi_b            (axi_b),
    .i_axi_ar_valid     ('0),
    .o_axi_ar_ready     (axi_ar_ready),
    .i_axi_ar           ('0),
    .o_axi_r_valid      (axi_r_valid),
    .i_axi_r_ready      ('1),
    .o_axi_r            (axi_r),
    .i_apb_psel         (1'b0),
    .i_apb_penable      (1'b0),
    .i_apb_pwrite       (1'b0),
    .i_apb_paddr        ('0),
    .i_apb_pwdata       ('0),
    .i_apb_pstrb        ('0),
    .i_apb_pprot        ('0),
    .o_apb_pready       (apb_pready),
    .o_apb_prdata       (apb_prdata),
    .o_apb_pslverr      (apb_pslverr),
    .o_clkgen_req       (clkgen_req),
    .o_clkgen_point     (clkgen_point),
    .i_clkgen_ack       (1'b0),
    .o_dram_reset_n     (dram_reset_n),
    .o_phy_init_start   (phy_init_start),
    .o_phy_freq         (phy_freq),
    .i_phy_init_complete('0),
    .o_phy_train_req    (phy_train_req),
    .o_phy_train_step   (phy_train_step),
    .i_phy_train_done   ('0),
    .i_phy_train_fail   ('0),
    .i_phyupd_req       ('0),
    .o_phyupd_ack       (phyupd_ack),
    .o_ctrlupd_req      (ctrlupd_req),
    .i_ctrlupd_ack      ('0),
    .i_phymstr_req      ('0),
    .o_phymstr_ack      (phymstr_ack),
    .i_phy_error        ('0),
    .o_dfi_cmd          (dfi_cmd),
    .o_dfi_wrdata_en    (dfi_wrdata_en),
    .o_dfi_wrdata       (dfi_wrdata),
    .o_dfi_wrdata_mask  (dfi_wrdata_mask),
    .i_dfi_rddata_valid ('0),
    .i_dfi_rddata       ('0),
    .o_irq              (irq)
  );

  // Collect the control outputs. The DRAM has no CKE pin here: CKE moves
  // only with the power-down and self-refresh commands of the command field.
  function automatic bit control_known(output string name);
    if ($isunknown(axi_aw_ready)) begin name = "o_axi_aw_ready"; return 0; end
    if ($isunknown(axi_w_ready)) begin name = "o_axi_w_ready"; return 0; end
    if ($isunknown(axi_b_valid)) begin name = "o_axi_b_valid"; return 0; end
    if ($isunknown(axi_ar_ready)) begin name = "o_axi_ar_ready"; return 0; end
    if ($isunknown(axi_r_valid)) begin name = "o_axi_r_valid"; return 0; end
    if ($isunknown(apb_pready)) begin name = "o_apb_pready"; return 0; end
    if ($isunknown(irq)) begin name = "o_irq"; return 0; end
    if ($isunknown(clkgen_req)) begin name = "o_clkgen_req"; return 0; end
    if ($isunknown(dram_reset_n)) begin name = "o_dram_reset_n"; return 0; end
    if ($isunknown(phy_init_start)) begin name = "o_phy_init_start"; return 0; end
    if ($isunknown(phy_train_req)) begin name = "o_phy_train_req"; return 0; end
    if ($isunknown(phyupd_ack)) begin name = "o_phyupd_ack"; return 0; end
    if ($isunknown(ctrlupd_req)) begin name = "o_ctrlupd_req"; return 0; end
    if ($isunknown(phymstr_ack)) begin name = "o_phymstr_ack"; return 0; end
    if ($isunknown(dfi_wrdata_en)) begin name = "o_dfi_wrdata_en"; return 0; end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if ($isunknown(dfi_cmd[c][p].cmd)) begin
          name = $sformatf("o_dfi_cmd[%0d][%0d].cmd", c, p);
          return 0;
        end
        if ($isunknown(dfi_cmd[c][p].cs)) begin
          name = $sformatf("o_dfi_cmd[%0d][%0d].cs", c, p);
          return 0;
        end
      end
    end
    name = "";
    return 1;
  endfunction

  // Hold both resets, release them, then check every cycle
  initial begin
    string name;
    int errors;
    errors = 0;
    rst_n = 1'b0;
    ref_rst_n = 1'b0;

    // Confirm that the registers start unknown, or the check proves nothing
    #1ns;
    if (control_known(name)) begin
      $error("tb_reset_x: every control output known before the first clock edge");
      errors++;
    end else begin
      $display("tb_reset_x: %s unknown before the first clock edge", name);
    end

    $display("tb_reset_x: resets held for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5ns;
    rst_n = 1'b1;
    ref_rst_n = 1'b1;
    $display("tb_reset_x: resets released at %0t", $time);
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if (!control_known(name)) begin
        errors++;
        if (errors <= 10) begin
          $error("tb_reset_x: %s unknown %0d cycles after reset", name, cycle);
        end
      end
    end
    if (errors == 0) begin
      $display("tb_reset_x: every control output known for %0d cycles after reset", CHECK_CYCLES);
      $display("PASS reset_x");
    end else begin
      $display("FAIL reset_x: %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
