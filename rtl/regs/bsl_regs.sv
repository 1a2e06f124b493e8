// APB4 register file

module bsl_regs
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_regs_pkg::*;
#(
    parameter int NUM_CHANNELS = 1,
    parameter int NUM_RANKS = 1,
    parameter int NUM_PORTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,

    // Settings
    output addr_map_t                                            o_amap,
    output ctrl_cfg_t                                            o_ctrl_cfg,
    output timing_t      [      NUM_POINTS-1:0]                  o_timing_set,
    output logic         [                 7:0]                  o_ref_fallback_cycles,
    output refresh_cfg_t                                         o_refresh_cfg,
    output temp_entry_t  [    TEMP_ENTRIES-1:0]                  o_temp_table,
    output power_cfg_t                                           o_power_cfg,
    output freq_cfg_t                                            o_freq_cfg,
    output mrw_entry_t   [      NUM_POINTS-1:0][MRW_ENTRIES-1:0] o_mrw_table,
    output init_cfg_t                                            o_init_cfg,
    output mrw_entry_t   [INIT_MRW_ENTRIES-1:0]                  o_init_mrw_table,

    // Commands
    output logic o_init_start,
    output logic o_switch_start,
    output logic [POINT_W-1:0] o_switch_target,

    // Status
    input  logic            [     POINT_W-1:0] i_point,
    input  chan_status_t    [NUM_CHANNELS-1:0] i_chan_status,
    input  logic                               i_ref_fault,
    input  refresh_status_t [NUM_CHANNELS-1:0] i_refresh_status,
    input  power_status_t   [NUM_CHANNELS-1:0] i_power_status,
    input  freq_status_t                       i_freq_status,
    input  init_status_t                       i_init_status,
    input  err_event_t      [     NUM_ERR-1:0] i_err,
    input  port_stat_t      [   NUM_PORTS-1:0] i_port_stat,
    output logic                               o_irq
);

  // Register groups
  localparam int NUM_GROUPS = 7;
  localparam int GROUP_GENERAL = 0;
  localparam int GROUP_TIMING = 1;
  localparam int GROUP_MAINT = 2;
  localparam int GROUP_TABLES = 3;
  localparam int GROUP_CONTROL = 4;
  localparam int GROUP_ERRORS = 5;
  localparam int GROUP_COUNTERS = 6;

  // Registers
  logic pready_r;
  word_t prdata_r;
  logic pslverr_r;

  word_t prdata_nxt;
  logic pslverr_nxt;

  // Decode the access
  index_t index;
  word_t write_mask;
  reg_write_t write;

  assign index = i_apb_paddr[APB_ADDR_W-1:2];

  always_comb begin
    for (int b = 0; b < WORD_W / 8; b++) begin
      write_mask[8*b+:8] = {8{i_apb_pstrb[b]}};
    end
  end

  // Write in the access phase unless the setup phase refused the transfer
  assign write.valid = i_apb_psel && i_apb_penable && pready_r && i_apb_pwrite && !pslverr_r;
  assign write.index = index;
  assign write.data  = i_apb_pwdata;
  assign write.mask  = write_mask;

  logic [NUM_GROUPS-1:0] hit;
  logic [NUM_GROUPS-1:0] read_only;
  word_t [NUM_GROUPS-1:0] group_rdata;
  logic refuse;
  logic switch_done;
  logic init_done;

  // General registers
  bsl_regs_general #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_PORTS(NUM_PORTS)
  ) u_general (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_index(index),
      .i_write(write),
      .o_hit(hit[GROUP_GENERAL]),
      .o_read_only(read_only[GROUP_GENERAL]),
      .o_rdata(group_rdata[GROUP_GENERAL]),
      .o_amap(o_amap),
      .o_ctrl_cfg(o_ctrl_cfg),
      .o_ref_fallback_cycles(o_ref_fallback_cycles),
      .i_point(i_point),
      .i_chan_status(i_chan_status),
      .i_ref_fault(i_ref_fault)
  );

  // Timing sets
  bsl_regs_timing u_timing (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_index(index),
      .i_write(write),
      .o_hit(hit[GROUP_TIMING]),
      .o_read_only(read_only[GROUP_TIMING]),
      .o_rdata(group_rdata[GROUP_TIMING]),
      .o_timing_set(o_timing_set)
  );

  // Maintenance settings
  bsl_regs_maint u_maint (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_index(index),
      .i_write(write),
      .o_hit(hit[GROUP_MAINT]),
      .o_read_only(read_only[GROUP_MAINT]),
      .o_rdata(group_rdata[GROUP_MAINT]),
      .o_refresh_cfg(o_refresh_cfg),
      .o_power_cfg(o_power_cfg),
      .o_freq_cfg(o_freq_cfg),
      .o_init_cfg(o_init_cfg)
  );

  // Tables
  bsl_regs_tables u_tables (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_index(index),
      .i_write(write),
      .o_hit(hit[GROUP_TABLES]),
      .o_read_only(read_only[GROUP_TABLES]),
      .o_rdata(group_rdata[GROUP_TABLES]),
      .o_temp_table(o_temp_table),
      .o_mrw_table(o_mrw_table),
      .o_init_mrw_table(o_init_mrw_table)
  );

  // Switch and initialization control
  bsl_regs_control #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS)
  ) u_control (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_index(index),
      .i_pwrite(i_apb_pwrite),
      .i_write(write),
      .o_hit(hit[GROUP_CONTROL]),
      .o_read_only(read_only[GROUP_CONTROL]),
      .o_refuse(refuse),
      .o_rdata(group_rdata[GROUP_CONTROL]),
      .o_init_start(o_init_start),
      .o_switch_start(o_switch_start),
      .o_switch_target(o_switch_target),
      .i_refresh_status(i_refresh_status),
      .i_power_status(i_power_status),
      .i_freq_status(i_freq_status),
      .i_init_status(i_init_status),
      .o_switch_done(switch_done),
      .o_init_done(init_done)
  );

  // Interrupts and error capture
  bsl_regs_errors u_errors (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_index(index),
      .i_write(write),
      .o_hit(hit[GROUP_ERRORS]),
      .o_read_only(read_only[GROUP_ERRORS]),
      .o_rdata(group_rdata[GROUP_ERRORS]),
      .i_err(i_err),
      .i_ref_fault(i_ref_fault),
      .i_switch_done(switch_done),
      .i_init_done(init_done),
      .o_irq(o_irq)
  );

  // Per-port counters
  bsl_regs_counters #(
      .NUM_PORTS(NUM_PORTS)
  ) u_counters (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_index(index),
      .i_write(write),
      .o_hit(hit[GROUP_COUNTERS]),
      .o_read_only(read_only[GROUP_COUNTERS]),
      .o_rdata(group_rdata[GROUP_COUNTERS]),
      .i_port_stat(i_port_stat)
  );

  // Combine the groups
  logic  mapped;
  logic  writable;
  word_t read_word;

  always_comb begin
    mapped = |hit;
    writable = mapped && !(|(hit & read_only));
    read_word = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      read_word |= group_rdata[g];
    end
  end

  // Read data and errors, taken in the setup phase and any wait state
  logic capture;

  assign capture = i_apb_psel && !(i_apb_penable && pready_r);

  always_comb begin
    prdata_nxt  = prdata_r;
    pslverr_nxt = pslverr_r;
    if (capture) begin
      pslverr_nxt = !mapped || (i_apb_pwrite && (!writable || refuse));
      prdata_nxt  = (mapped && !i_apb_pwrite) ? read_word : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r  <= 1'b1;
      prdata_r  <= prdata_nxt;
      pslverr_r <= pslverr_nxt;
    end
  end

  // Outputs
  assign o_apb_pready  = pready_r;
  assign o_apb_prdata  = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  // Protection attributes are accepted and ignored
  logic unused_pprot;
  assign unused_pprot = ^i_apb_pprot;

`ifndef SYNTHESIS
  // APB4
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel)
  else $error("PENABLE without PSEL");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable)
  else $error("setup phase not followed by an access phase");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && i_apb_penable && !o_apb_pready |=> $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ))
  else $error("APB address changed during a wait state");

  // Every address belongs to at most one group
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit))
  else $error("register groups overlap at 0x%03x", i_apb_paddr);
`endif

endmodule
