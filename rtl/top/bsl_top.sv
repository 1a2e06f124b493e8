// Bislig-LPDDR controller top

module bsl_top
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_cfg_pkg::*;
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
  addr_map_t                                     amap;
  ctrl_cfg_t                                     ctrl_cfg;
  timing_t         [NUM_POINTS-1:0]              timing_set;
  logic            [7:0]                         ref_fallback_cycles;
  refresh_cfg_t                                  refresh_cfg;
  temp_entry_t     [TEMP_ENTRIES-1:0]            temp_table;
  power_cfg_t                                    power_cfg;
  freq_cfg_t                                     freq_cfg;
  mrw_entry_t      [NUM_POINTS-1:0][MRW_ENTRIES-1:0] mrw_table;
  init_cfg_t                                     init_cfg;
  mrw_entry_t      [INIT_MRW_ENTRIES-1:0]        init_mrw_table;
  logic                                          init_start;
  logic                                          switch_start;
  logic            [POINT_W-1:0]                 switch_target;

  // Reference time and operating point
  logic            [POINT_W-1:0]                 point;
  logic                                          ref_fault;
  logic            [3:0]                         ref_ticks;

  // Port to channel wiring
  logic      [NUM_PORTS-1:0][NUM_CHANNELS-1:0]   piece_valid;
  piece_t    [NUM_PORTS-1:0][NUM_CHANNELS-1:0]   piece;
  logic      [NUM_PORTS-1:0][NUM_CHANNELS-1:0]   piece_take;
  logic      [NUM_CHANNELS-1:0][NUM_PORTS-1:0]   chan_piece_valid;
  piece_t    [NUM_CHANNELS-1:0][NUM_PORTS-1:0]   chan_piece;
  logic      [NUM_CHANNELS-1:0][NUM_PORTS-1:0]   chan_piece_take;
  logic      [NUM_PORTS-1:0]                     wbeat_valid;
  wbeat_t    [NUM_PORTS-1:0]                     wbeat;
  rret_t     [NUM_CHANNELS-1:0]                  rret;
  logic      [NUM_CHANNELS-1:0][QIDX_W:0]        rt_space;
  logic      [NUM_PORTS-1:0][NUM_CHANNELS-1:0]   port_audio_pending;
  logic      [NUM_PORTS-1:0][NUM_CHANNELS-1:0]   port_audio_wake;
  logic      [NUM_CHANNELS-1:0]                  audio_pending;
  logic      [NUM_CHANNELS-1:0]                  audio_wake;
  logic      [NUM_PORTS-1:0][NUM_CHANNELS-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] port_audio_banks;
  logic      [NUM_CHANNELS-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] audio_banks;
  port_stat_t [NUM_PORTS-1:0]                    port_stat;
  err_event_t [NUM_PORTS-1:0]                    port_err_decerr;
  err_event_t [NUM_PORTS-1:0]                    port_err_slverr;
  logic                                          port_fail;

  // Channel status
  chan_status_t    [NUM_CHANNELS-1:0]            chan_status;
  refresh_status_t [NUM_CHANNELS-1:0]            refresh_status;
  power_status_t   [NUM_CHANNELS-1:0]            power_status;
  err_event_t      [NUM_CHANNELS-1:0]            chan_err_temp_range;
  err_event_t      [NUM_CHANNELS-1:0]            chan_err_temp_miss;
  err_event_t      [NUM_CHANNELS-1:0]            chan_err_refresh_miss;

  // Switch unit
  logic                                          timing_load;
  timing_t                                       timing_next;
  logic                                          timing_freeze;
  logic                                          timing_swap;
  logic signed [2:0]                             timing_shift;
  logic                                          freq_hold_admit;
  logic                                          freq_hold_best_effort;
  logic                                          freq_hold_accept;
  logic                                          freq_hold_queue;
  logic                                          freq_pause;
  logic                                          freq_pay_refresh;
  logic                                          freq_pay_self_refresh;
  logic                                          freq_sr_enter;
  logic                                          freq_sr_exit;
  logic                                          freq_quiet;
  maint_req_t      [NUM_CHANNELS-1:0]            freq_req;
  logic            [NUM_CHANNELS-1:0]            pay_blocked;
  logic            [NUM_CHANNELS-1:0]            audio_held;
  logic            [NUM_CHANNELS-1:0]            freq_ack;
  logic            [NUM_CHANNELS-1:0]            freq_phy_init_start;
  logic                                          boot_done;
  freq_status_t                                  freq_status;
  err_event_t                                    freq_err;

  // Initialization unit
  logic                                          init_ready;
  logic            [NUM_CHANNELS-1:0]            init_pause;
  logic                                          init_fail;
  logic                                          boot_req;
  logic                                          cke_req;
  logic            [NUM_CHANNELS-1:0]            cke_done;
  logic            [NUM_CHANNELS-1:0]            init_phy_init_start;
  logic            [NUM_CHANNELS-1:0]            init_hold_queue;
  logic            [NUM_CHANNELS-1:0]            init_pay_refresh;
  logic            [NUM_CHANNELS-1:0]            window_late;
  logic            [NUM_CHANNELS-1:0][MAX_RANKS-1:0] init_wake;
  maint_req_t      [NUM_CHANNELS-1:0]            init_req;
  logic            [NUM_CHANNELS-1:0]            init_ack;
  logic                                          window_busy;
  init_status_t                                  init_status;
  err_event_t                                    init_err_timeout;
  err_event_t                                    init_err_train;
  err_event_t                                    init_err_phy;
  err_event_t                                    init_err_window;

  // Refresh and power handshakes per channel
  logic            [NUM_CHANNELS-1:0]            switch_ready;
  logic            [NUM_CHANNELS-1:0]            switch_sr;
  logic            [NUM_CHANNELS-1:0]            window_ready;
  logic            [NUM_CHANNELS-1:0]            all_sr;
  logic            [NUM_CHANNELS-1:0]            maint_enable;
  err_event_t      [NUM_ERR-1:0]                 err;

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
    .o_ref_fallback_cycles(ref_fallback_cycles),
    .o_refresh_cfg        (refresh_cfg),
    .o_temp_table         (temp_table),
    .o_power_cfg          (power_cfg),
    .o_freq_cfg           (freq_cfg),
    .o_mrw_table          (mrw_table),
    .o_init_cfg           (init_cfg),
    .o_init_mrw_table     (init_mrw_table),
    .o_init_start         (init_start),
    .o_switch_start       (switch_start),
    .o_switch_target      (switch_target),
    .i_point              (point),
    .i_chan_status        (chan_status),
    .i_ref_fault          (ref_fault),
    .i_refresh_status     (refresh_status),
    .i_power_status       (power_status),
    .i_freq_status        (freq_status),
    .i_init_status        (init_status),
    .i_err                (err),
    .i_port_stat          (port_stat),
    .o_irq                (o_irq)
  );

  // Reference time
  bsl_reftime u_reftime (
    .i_ref_clk        (i_ref_clk),
    .i_ref_rst_n      (i_ref_rst_n),
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_fallback_cycles(ref_fallback_cycles),
    .i_stretch_done   (timing_swap),
    .o_ticks          (ref_ticks),
    .o_fault          (ref_fault)
  );

  // Operating-point switch
  bsl_freq #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_RANKS   (NUM_RANKS)
  ) u_freq (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_cfg              (freq_cfg),
    .i_mrw_table        (mrw_table),
    .i_timing_set       (timing_set),
    .i_ref_ticks        (ref_ticks),
    .i_start            (switch_start),
    .i_target           (switch_target),
    .i_boot_req         (boot_req),
    .o_boot_done        (boot_done),
    .o_point            (point),
    .o_status           (freq_status),
    .o_err              (freq_err),
    .o_clkgen_req       (o_clkgen_req),
    .o_clkgen_point     (o_clkgen_point),
    .i_clkgen_ack       (i_clkgen_ack),
    .o_phy_init_start   (freq_phy_init_start),
    .o_phy_freq         (o_phy_freq),
    .i_phy_init_complete(i_phy_init_complete),
    .o_timing_load      (timing_load),
    .o_timing_next      (timing_next),
    .o_timing_freeze    (timing_freeze),
    .o_timing_swap      (timing_swap),
    .o_timing_shift     (timing_shift),
    .o_hold_admit       (freq_hold_admit),
    .o_hold_best_effort (freq_hold_best_effort),
    .o_hold_accept      (freq_hold_accept),
    .o_hold_queue       (freq_hold_queue),
    .o_pause            (freq_pause),
    .i_chan_status      (chan_status),
    .o_pay_refresh      (freq_pay_refresh),
    .i_refresh_ready    (switch_ready),
    .i_refresh_sr       (switch_sr),
    .o_pay_self_refresh (freq_pay_self_refresh),
    .i_pay_wait         (refresh_cfg.escalate_wait),
    .i_pay_blocked      (pay_blocked),
    .i_audio_held       (audio_held),
    .o_sr_enter         (freq_sr_enter),
    .o_sr_exit          (freq_sr_exit),
    .i_all_sr           (all_sr),
    .o_req              (freq_req),
    .i_ack              (freq_ack),
    .o_quiet            (freq_quiet),
    .i_window_busy      (window_busy)
  );

  // Power-up, training and PHY windows
  bsl_init #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_RANKS   (NUM_RANKS)
  ) u_init (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_cfg              (init_cfg),
    .i_mrw_table        (init_mrw_table),
    .i_start            (init_start),
    .i_ref_ticks        (ref_ticks),
    .o_status           (init_status),
    .o_err_timeout      (init_err_timeout),
    .o_err_train        (init_err_train),
    .o_err_phy          (init_err_phy),
    .o_err_window       (init_err_window),
    .o_ready            (init_ready),
    .o_pause            (init_pause),
    .o_fail             (init_fail),
    .o_boot_req         (boot_req),
    .i_boot_done        (boot_done),
    .o_cke_req          (cke_req),
    .i_cke_done         (cke_done),
    .o_dram_reset_n     (o_dram_reset_n),
    .o_phy_init_start   (init_phy_init_start),
    .i_phy_init_complete(i_phy_init_complete),
    .o_phy_train_req    (o_phy_train_req),
    .o_phy_train_step   (o_phy_train_step),
    .i_phy_train_done   (i_phy_train_done),
    .i_phy_train_fail   (i_phy_train_fail),
    .i_phyupd_req       (i_phyupd_req),
    .o_phyupd_ack       (o_phyupd_ack),
    .o_ctrlupd_req      (o_ctrlupd_req),
    .i_ctrlupd_ack      (i_ctrlupd_ack),
    .i_phymstr_req      (i_phymstr_req),
    .o_phymstr_ack      (o_phymstr_ack),
    .i_phy_error        (i_phy_error),
    .i_chan_status      (chan_status),
    .o_hold_queue       (init_hold_queue),
    .o_pay_refresh      (init_pay_refresh),
    .o_window_late      (window_late),
    .i_refresh_ready    (window_ready),
    .o_wake             (init_wake),
    .o_req              (init_req),
    .i_ack              (init_ack),
    .i_point            (point),
    .i_switch_busy      (freq_status.busy),
    .i_switch_quiet     (freq_quiet),
    .o_window_busy      (window_busy)
  );

  // Both units start the PHY's initialization handshake
  assign o_phy_init_start = freq_phy_init_start | init_phy_init_start;

  // Refresh and power run once the DRAM is initialized, outside a blackout
  // and outside a PHY window of their channel
  assign maint_enable = {NUM_CHANNELS{init_ready && !freq_pause}} & ~init_pause;

  // Fail every port on a fatal error
  assign port_fail = init_fail || freq_err.valid;

  // Ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    bsl_axi_port #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS   (NUM_RANKS),
      .PORT_ID     (p),
      .AUDIO       (p == RT_PORT)
    ) u_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_amap         (amap),
      .i_fail         (port_fail),
      .i_hold_accept  (freq_hold_accept && (p == RT_PORT)),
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
      .o_audio_wake   (port_audio_wake[p]),
      .o_audio_banks  (port_audio_banks[p]),
      .o_stat         (port_stat[p]),
      .o_err_decerr   (port_err_decerr[p]),
      .o_err_slverr   (port_err_slverr[p])
    );
  end

  // Only the real-time port reports pending audio
  assign audio_pending = port_audio_pending[RT_PORT];
  assign audio_wake = port_audio_wake[RT_PORT];
  assign audio_banks = port_audio_banks[RT_PORT];

  // Mark channels with accepted audio not yet issued, for the switch unit's checks
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_audio_held
    assign audio_held[c] = (audio_banks[c] != '0) || chan_status[c].audio_queued;
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan_wire
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_wire
      assign chan_piece_valid[c][p] = piece_valid[p][c];
      assign chan_piece[c][p] = piece[p][c];
      assign piece_take[p][c] = chan_piece_take[c][p];
    end
  end

  // Channels
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    bsl_channel #(
      .NUM_RANKS(NUM_RANKS),
      .NUM_PORTS(NUM_PORTS)
    ) u_channel (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_amap            (amap),
      .i_ctrl_cfg        (ctrl_cfg),
      .i_timing_load     (timing_load),
      .i_timing_next     (timing_next),
      .i_timing_freeze   (timing_freeze),
      .i_timing_swap     (timing_swap),
      .i_timing_shift    (timing_shift),
      .i_piece_valid     (chan_piece_valid[c]),
      .i_piece           (chan_piece[c]),
      .o_piece_take      (chan_piece_take[c]),
      .i_wbeat_valid     (wbeat_valid),
      .i_wbeat           (wbeat),
      .i_audio_pending   (audio_pending[c]),
      .o_rt_space        (rt_space[c]),
      .o_rret            (rret[c]),
      .i_refresh_cfg     (refresh_cfg),
      .i_temp_table      (temp_table),
      .i_power_cfg       (power_cfg),
      .i_ref_ticks       (ref_ticks),
      .i_point           (point),
      .i_maint_enable    (maint_enable[c]),
      .i_hold_admit      (freq_hold_admit || !init_ready || init_pause[c]),
      .i_hold_best_effort(freq_hold_best_effort),
      .i_hold_queue      (freq_hold_queue || init_hold_queue[c]),
      .i_switch_hold_queue(freq_hold_queue),
      .i_audio_wake      (audio_wake[c]),
      .i_audio_banks     (audio_banks[c]),
      .i_pay_switch      (freq_pay_refresh),
      .i_pay_self_refresh(freq_pay_self_refresh),
      .i_pay_window      (init_pay_refresh[c]),
      .i_window_late     (window_late[c]),
      .o_switch_ready    (switch_ready[c]),
      .o_switch_sr       (switch_sr[c]),
      .o_window_ready    (window_ready[c]),
      .o_pay_blocked     (pay_blocked[c]),
      .i_cke_req         (cke_req),
      .o_cke_done        (cke_done[c]),
      .i_wake            (init_wake[c]),
      .i_sr_enter        (freq_sr_enter),
      .i_sr_exit         (freq_sr_exit),
      .o_all_sr          (all_sr[c]),
      .i_freq_req        (freq_req[c]),
      .o_freq_ack        (freq_ack[c]),
      .i_init_req        (init_req[c]),
      .o_init_ack        (init_ack[c]),
      .o_status          (chan_status[c]),
      .o_refresh_status  (refresh_status[c]),
      .o_power_status    (power_status[c]),
      .o_err_temp_range  (chan_err_temp_range[c]),
      .o_err_temp_miss   (chan_err_temp_miss[c]),
      .o_err_refresh_miss(chan_err_refresh_miss[c]),
      .o_dfi_cmd         (o_dfi_cmd[c]),
      .o_dfi_wrdata_en   (o_dfi_wrdata_en[c]),
      .o_dfi_wrdata      (o_dfi_wrdata[c]),
      .o_dfi_wrdata_mask (o_dfi_wrdata_mask[c]),
      .i_dfi_rddata_valid(i_dfi_rddata_valid[c]),
      .i_dfi_rddata      (i_dfi_rddata[c])
    );
  end

  // Collect error events, the lowest port or channel first
  function automatic err_event_t first_event(err_event_t [MAX_PORTS-1:0] events, int count);
    err_event_t found;
    found = '0;
    for (int i = count - 1; i >= 0; i--) begin
      if (events[i].valid) begin
        found = events[i];
      end
    end
    return found;
  endfunction

  always_comb begin
    err_event_t [MAX_PORTS-1:0] decerr;
    err_event_t [MAX_PORTS-1:0] slverr;
    err_event_t [MAX_PORTS-1:0] temp_range;
    err_event_t [MAX_PORTS-1:0] temp_miss;
    err_event_t [MAX_PORTS-1:0] refresh_miss;
    decerr = '0;
    slverr = '0;
    temp_range = '0;
    temp_miss = '0;
    refresh_miss = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      decerr[p] = port_err_decerr[p];
      slverr[p] = port_err_slverr[p];
    end

    // Tag channel events with their channel in the unused address field
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      temp_range[c] = chan_err_temp_range[c];
      temp_range[c].addr = AXI_ADDR_W'(c);
      temp_miss[c] = chan_err_temp_miss[c];
      temp_miss[c].addr = AXI_ADDR_W'(c);
      refresh_miss[c] = chan_err_refresh_miss[c];
      refresh_miss[c].addr = AXI_ADDR_W'(c);
    end
    err = '0;
    err[ERR_DECERR] = first_event(decerr, NUM_PORTS);
    err[ERR_SLVERR] = first_event(slverr, NUM_PORTS);
    err[ERR_INIT_TIMEOUT] = init_err_timeout;
    err[ERR_TRAIN_FAIL] = init_err_train;
    err[ERR_PHY] = init_err_phy;
    err[ERR_HANDSHAKE] = freq_err;
    err[ERR_TEMP_RANGE] = first_event(temp_range, NUM_CHANNELS);
    err[ERR_TEMP_MISS] = first_event(temp_miss, NUM_CHANNELS);
    err[ERR_WINDOW] = init_err_window;
    err[ERR_REF_MISS] = first_event(refresh_miss, NUM_CHANNELS);
  end

`ifndef SYNTHESIS
  // Assertions
  function automatic logic dfi_idle(dfi_cmd_t [NUM_CHANNELS-1:0][NUM_PHASES-1:0] cmds);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (cmds[c][p].cmd != CMD_NOP) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // The cycle after a clock request or acknowledge may be stretched
  a_no_command_stretched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(o_clkgen_req || i_clkgen_ack) |-> dfi_idle(o_dfi_cmd))
  else $error("command on the DFI while the clock is stretched");
`endif

endmodule
