// Bislig-LPDDR controller top

module bsl_top
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RANKS = 1,
  parameter int NUM_PORTS = 2
) (
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  logic                                          i_ref_clk,
  input  logic                                          i_ref_rst_n,

  // AXI4 slave ports, port 0 is the real-time port
  input  logic     [NUM_PORTS-1:0]                      i_axi_aw_valid,
  output logic     [NUM_PORTS-1:0]                      o_axi_aw_ready,
  input  axi_ax_t  [NUM_PORTS-1:0]                      i_axi_aw,
  input  logic     [NUM_PORTS-1:0]                      i_axi_w_valid,
  output logic     [NUM_PORTS-1:0]                      o_axi_w_ready,
  input  axi_w_t   [NUM_PORTS-1:0]                      i_axi_w,
  output logic     [NUM_PORTS-1:0]                      o_axi_b_valid,
  input  logic     [NUM_PORTS-1:0]                      i_axi_b_ready,
  output axi_b_t   [NUM_PORTS-1:0]                      o_axi_b,
  input  logic     [NUM_PORTS-1:0]                      i_axi_ar_valid,
  output logic     [NUM_PORTS-1:0]                      o_axi_ar_ready,
  input  axi_ax_t  [NUM_PORTS-1:0]                      i_axi_ar,
  output logic     [NUM_PORTS-1:0]                      o_axi_r_valid,
  input  logic     [NUM_PORTS-1:0]                      i_axi_r_ready,
  output axi_r_t   [NUM_PORTS-1:0]                      o_axi_r,

  // APB4 register port
  input  logic                                          i_apb_psel,
  input  logic                                          i_apb_penable,
  input  logic                                          i_apb_pwrite,
  input  logic     [APB_ADDR_W-1:0]                     i_apb_paddr,
  input  logic     [APB_DATA_W-1:0]                     i_apb_pwdata,
  input  logic     [APB_DATA_W/8-1:0]                   i_apb_pstrb,
  input  logic     [2:0]                                i_apb_pprot,
  output logic                                          o_apb_pready,
  output logic     [APB_DATA_W-1:0]                     o_apb_prdata,
  output logic                                          o_apb_pslverr,

  // Clock generator handshake
  output logic                                          o_clkgen_req,
  output logic     [POINT_W-1:0]                        o_clkgen_point,
  input  logic                                          i_clkgen_ack,

  // PHY control, per channel
  output logic     [NUM_CHANNELS-1:0]                   o_dram_reset_n,
  output logic     [NUM_CHANNELS-1:0]                   o_phy_init_start,
  output logic     [NUM_CHANNELS-1:0][POINT_W-1:0]      o_phy_freq,
  input  logic     [NUM_CHANNELS-1:0]                   i_phy_init_complete,
  output logic     [NUM_CHANNELS-1:0]                   o_phy_train_req,
  output logic     [NUM_CHANNELS-1:0][2:0]              o_phy_train_step,
  input  logic     [NUM_CHANNELS-1:0]                   i_phy_train_done,
  input  logic     [NUM_CHANNELS-1:0]                   i_phy_train_fail,
  input  logic     [NUM_CHANNELS-1:0]                   i_phyupd_req,
  output logic     [NUM_CHANNELS-1:0]                   o_phyupd_ack,
  output logic     [NUM_CHANNELS-1:0]                   o_ctrlupd_req,
  input  logic     [NUM_CHANNELS-1:0]                   i_ctrlupd_ack,
  input  logic     [NUM_CHANNELS-1:0]                   i_phymstr_req,
  output logic     [NUM_CHANNELS-1:0]                   o_phymstr_ack,
  input  logic     [NUM_CHANNELS-1:0]                   i_phy_error,

  // DFI-style command and data, per channel
  output dfi_cmd_t [NUM_CHANNELS-1:0][NUM_PHASES-1:0]   o_dfi_cmd,
  output logic     [NUM_CHANNELS-1:0][NUM_PHASES-1:0]   o_dfi_wrdata_en,
  output logic     [NUM_CHANNELS-1:0][DFI_DATA_W-1:0]   o_dfi_wrdata,
  output logic     [NUM_CHANNELS-1:0][DFI_MASK_W-1:0]   o_dfi_wrdata_mask,
  input  logic     [NUM_CHANNELS-1:0][NUM_PHASES-1:0]   i_dfi_rddata_valid,
  input  logic     [NUM_CHANNELS-1:0][DFI_DATA_W-1:0]   i_dfi_rddata,

  output logic                                          o_irq
);

  // Settings
  addr_map_t                     amap;
  ctrl_cfg_t                     ctrl_cfg;
  timing_t   [NUM_POINTS-1:0]    timing_set;
  logic      [NUM_POINTS-1:0]    timing_commit;
  logic      [POINT_W-1:0]       point;
  logic      [7:0]               ref_fallback_cycles;
  logic                          ref_fault;
  logic      [3:0]               ref_ticks;

  // Port to channel wiring
  logic      [NUM_PORTS-1:0][NUM_CHANNELS-1:0] piece_valid;
  piece_t    [NUM_PORTS-1:0][NUM_CHANNELS-1:0] piece;
  logic      [NUM_PORTS-1:0][NUM_CHANNELS-1:0] piece_take;
  logic      [NUM_CHANNELS-1:0][NUM_PORTS-1:0] chan_piece_valid;
  piece_t    [NUM_CHANNELS-1:0][NUM_PORTS-1:0] chan_piece;
  logic      [NUM_CHANNELS-1:0][NUM_PORTS-1:0] chan_piece_take;
  logic      [NUM_PORTS-1:0]                   wbeat_valid;
  wbeat_t    [NUM_PORTS-1:0]                   wbeat;
  rret_t     [NUM_CHANNELS-1:0]                rret;
  logic      [NUM_CHANNELS-1:0][QIDX_W:0]      rt_space;
  logic      [NUM_PORTS-1:0][NUM_CHANNELS-1:0] port_audio_pending;
  logic      [NUM_PORTS-1:0][NUM_CHANNELS-1:0] port_audio_wake;
  logic      [NUM_CHANNELS-1:0]                audio_pending;
  logic      [NUM_CHANNELS-1:0]                audio_wake;

  // Maintenance wiring, tied off until those units exist
  maint_req_t   [NUM_CHANNELS-1:0][NUM_MAINT-1:0] maint_req;
  logic         [NUM_CHANNELS-1:0][NUM_MAINT-1:0] maint_ack;
  chan_status_t [NUM_CHANNELS-1:0]                chan_status;
  mrr_data_t    [NUM_CHANNELS-1:0]                mrr_data;

  // Timing bank load into every channel
  logic    timing_load;
  logic    timing_swap;
  timing_t timing_next;

  // Registers
  bsl_regs #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_RANKS   (NUM_RANKS),
    .NUM_PORTS   (NUM_PORTS)
  ) u_regs (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_apb_psel           (i_apb_psel),
    .i_apb_penable        (i_apb_penable),
    .i_apb_pwrite         (i_apb_pwrite),
    .i_apb_paddr          (i_apb_paddr),
    .i_apb_pwdata         (i_apb_pwdata),
    .i_apb_pstrb          (i_apb_pstrb),
    .i_apb_pprot          (i_apb_pprot),
    .o_apb_pready         (o_apb_pready),
    .o_apb_prdata         (o_apb_prdata),
    .o_apb_pslverr        (o_apb_pslverr),
    .o_amap               (amap),
    .o_ctrl_cfg           (ctrl_cfg),
    .o_timing_set         (timing_set),
    .o_timing_commit      (timing_commit),
    .o_ref_fallback_cycles(ref_fallback_cycles),
    .i_point              (point),
    .i_chan_status        (chan_status),
    .i_ref_fault          (ref_fault),
    .o_irq                (o_irq)
  );

  // Reference time
  bsl_reftime u_reftime (
    .i_ref_clk            (i_ref_clk),
    .i_ref_rst_n          (i_ref_rst_n),
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_fallback_cycles    (ref_fallback_cycles),
    .o_ticks              (ref_ticks),
    .o_fault              (ref_fault)
  );

  // The switch unit does not exist yet, so the boot point stays in force
  // and a commit of its set is loaded at once. Queue commands are held for
  // two cycles so that the swap falls in a cycle with no command.
  logic [1:0] commit_hold_r;

  assign point = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timing_load <= 1'b0;
      timing_swap <= 1'b0;
      timing_next <= TIMING_DEFAULT;
      commit_hold_r <= '0;
    end else begin
      timing_load <= timing_commit[point];
      timing_swap <= commit_hold_r[0] && !commit_hold_r[1];
      commit_hold_r <= {commit_hold_r[0], timing_commit[point]};
      if (timing_commit[point]) begin
        timing_next <= timing_set[point];
      end
    end
  end

  // Ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    bsl_axi_port #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .PORT_ID     (p),
      .AUDIO       (p == RT_PORT)
    ) u_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_amap         (amap),
      .i_fail         (1'b0),
      .i_aw_valid     (i_axi_aw_valid[p]),
      .o_aw_ready     (o_axi_aw_ready[p]),
      .i_aw           (i_axi_aw[p]),
      .i_w_valid      (i_axi_w_valid[p]),
      .o_w_ready      (o_axi_w_ready[p]),
      .i_w            (i_axi_w[p]),
      .o_b_valid      (o_axi_b_valid[p]),
      .i_b_ready      (i_axi_b_ready[p]),
      .o_b            (o_axi_b[p]),
      .i_ar_valid     (i_axi_ar_valid[p]),
      .o_ar_ready     (o_axi_ar_ready[p]),
      .i_ar           (i_axi_ar[p]),
      .o_r_valid      (o_axi_r_valid[p]),
      .i_r_ready      (i_axi_r_ready[p]),
      .o_r            (o_axi_r[p]),
      .o_piece_valid  (piece_valid[p]),
      .o_piece        (piece[p]),
      .i_piece_take   (piece_take[p]),
      .o_wbeat_valid  (wbeat_valid[p]),
      .o_wbeat        (wbeat[p]),
      .i_rret         (rret),
      .i_rt_space     (rt_space),
      .o_audio_pending(port_audio_pending[p]),
      .o_audio_wake   (port_audio_wake[p])
    );
  end

  // Only the real-time port reports pending audio
  assign audio_pending = port_audio_pending[RT_PORT];
  assign audio_wake = port_audio_wake[RT_PORT];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan_wire
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_wire
      assign chan_piece_valid[c][p] = piece_valid[p][c];
      assign chan_piece[c][p] = piece[p][c];
      assign piece_take[p][c] = chan_piece_take[c][p];
    end
  end

  // Channels
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    assign maint_req[c] = '0;

    bsl_channel #(
      .NUM_RANKS(NUM_RANKS),
      .NUM_PORTS(NUM_PORTS)
    ) u_channel (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_amap              (amap),
      .i_ctrl_cfg          (ctrl_cfg),
      .i_timing_load       (timing_load),
      .i_timing_next       (timing_next),
      .i_timing_freeze     (1'b0),
      .i_timing_swap       (timing_swap),
      .i_timing_shift      ('0),
      .i_piece_valid       (chan_piece_valid[c]),
      .i_piece             (chan_piece[c]),
      .o_piece_take        (chan_piece_take[c]),
      .i_wbeat_valid       (wbeat_valid),
      .i_wbeat             (wbeat),
      .i_audio_pending     (audio_pending[c]),
      .o_rt_space          (rt_space[c]),
      .o_rret              (rret[c]),
      .i_hold_admit        (1'b0),
      .i_hold_queue        (|commit_hold_r),
      .i_rank_awake        ('1),
      .i_maint_req         (maint_req[c]),
      .o_maint_ack         (maint_ack[c]),
      .o_status            (chan_status[c]),
      .o_mrr               (mrr_data[c]),
      .o_dfi_cmd           (o_dfi_cmd[c]),
      .o_dfi_wrdata_en     (o_dfi_wrdata_en[c]),
      .o_dfi_wrdata        (o_dfi_wrdata[c]),
      .o_dfi_wrdata_mask   (o_dfi_wrdata_mask[c]),
      .i_dfi_rddata_valid  (i_dfi_rddata_valid[c]),
      .i_dfi_rddata        (i_dfi_rddata[c])
    );
  end

  // PHY and clock-generator handshakes idle until initialization and the
  // switch unit exist
  assign o_clkgen_req = 1'b0;
  assign o_clkgen_point = '0;
  assign o_dram_reset_n = '1;
  assign o_phy_init_start = '0;
  assign o_phy_freq = '0;
  assign o_phy_train_req = '0;
  assign o_phy_train_step = '0;
  assign o_phyupd_ack = '0;
  assign o_ctrlupd_req = '0;
  assign o_phymstr_ack = '0;

  // Inputs and results that the units still to be built will take
  logic unused_pending_units;
  assign unused_pending_units = ^{
    i_clkgen_ack,
    i_phy_init_complete,
    i_phy_train_done,
    i_phy_train_fail,
    i_phyupd_req,
    i_ctrlupd_ack,
    i_phymstr_req,
    i_phy_error,
    ref_ticks,
    audio_wake,
    maint_ack,
    mrr_data
  };

endmodule
