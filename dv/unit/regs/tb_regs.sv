// Register file testbench

`timescale 1ns / 1ps

module tb_regs #(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RANKS = 1,
  parameter int NUM_PORTS = 2
);
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_cfg_pkg::*;

  // Register header, compiled from the C side
  import "DPI-C" function int regs_field_count();
  import "DPI-C" function string regs_field_name(input int index);
  import "DPI-C" function int unsigned regs_field_offset(input int index);
  import "DPI-C" function int regs_field_shift(input int index);
  import "DPI-C" function int unsigned regs_field_mask(input int index);
  import "DPI-C" function int regs_field_access(input int index);
  import "DPI-C" function int regs_field_timing(input int index);
  import "DPI-C" function int unsigned regs_field_reset(input int index, input int build_large);
  import "DPI-C" function int regs_field_copies(input int index);
  import "DPI-C" function int unsigned regs_field_address(input int index, input int copy);
  import "DPI-C" function int unsigned regs_constant(input string name);

  localparam int ACCESS_RO = 0;
  localparam int ACCESS_RW = 1;
  localparam int ACCESS_W1C = 2;
  localparam int ACCESS_WO = 3;
  localparam int ACCESS_LIVE = 4;
  localparam bit LARGE = (NUM_CHANNELS > 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = ~clk;

  // DUT
  logic                                                      psel = 1'b0;
  logic                                                      penable = 1'b0;
  logic                                                      pwrite = 1'b0;
  logic            [      APB_ADDR_W-1:0]                    paddr = '0;
  logic            [      APB_DATA_W-1:0]                    pwdata = '0;
  logic            [    APB_DATA_W/8-1:0]                    pstrb = '0;
  logic                                                      pready;
  logic            [      APB_DATA_W-1:0]                    prdata;
  logic                                                      pslverr;
  addr_map_t                                                 amap;
  ctrl_cfg_t                                                 ctrl_cfg;
  timing_t         [      NUM_POINTS-1:0]                    timing_set;
  logic            [                 7:0]                    fallback_cycles;
  refresh_cfg_t                                              refresh_cfg;
  temp_entry_t     [    TEMP_ENTRIES-1:0]                    temp_table;
  power_cfg_t                                                power_cfg;
  freq_cfg_t                                                 freq_cfg;
  mrw_entry_t      [      NUM_POINTS-1:0][MRW_ENTRIES-1:0]   mrw_table;
  init_cfg_t                                                 init_cfg;
  mrw_entry_t      [INIT_MRW_ENTRIES-1:0]                    init_mrw_table;
  logic                                                      init_start;
  logic                                                      switch_start;
  logic            [         POINT_W-1:0]                    switch_target;
  logic            [         POINT_W-1:0]                    point = '0;
  chan_status_t    [    NUM_CHANNELS-1:0]                    chan_status = '0;
  logic                                                      ref_fault = 1'b0;
  refresh_status_t [    NUM_CHANNELS-1:0]                    refresh_status = '0;
  power_status_t   [    NUM_CHANNELS-1:0]                    power_status = '0;
  freq_status_t                                              freq_status = '0;
  init_status_t                                              init_status = '0;
  err_event_t      [         NUM_ERR-1:0]                    err = '0;
  port_stat_t      [       NUM_PORTS-1:0]                    port_stat = '0;
  logic                                                      irq;

  bsl_regs #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_RANKS   (NUM_RANKS),
    .NUM_PORTS   (NUM_PORTS)
  ) u_dut (
    .i_clk                (clk),
    .i_rst_n              (rst_n),
    .i_apb_psel           (psel),
    .i_apb_penable        (penable),
    .i_apb_pwrite         (pwrite),
    .i_apb_paddr          (paddr),
    .i_apb_pwdata         (pwdata),
    .i_apb_pstrb          (pstrb),
    .i_apb_pprot          (3'b000),
    .o_apb_pready         (pready),
    .o_apb_prdata         (prdata),
    .o_apb_pslverr        (pslverr),
    .o_amap               (amap),
    .o_ctrl_cfg           (ctrl_cfg),
    .o_timing_set         (timing_set),
    .o_ref_fallback_cycles(fallback_cycles),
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
    .o_irq                (irq)
  );

  string name;
  int    errors = 0;
  int    count;

  task automatic fail(string message);
    errors++;
    $error("%0t: %s", $realtime, message);
  endtask

  // One APB4 transfer, waiting out PREADY
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                     input bit start_now = 1'b0);
    if (!start_now) begin
      @(posedge clk);
      #0.5;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'b0000;
    @(posedge clk);
    #0.5;
    penable = 1'b1;
    forever begin
      #2.5;
      if (pready) begin
        rdata = prdata;
        err = pslverr;
        break;
      end
      @(posedge clk);
      #0.5;
    end
    @(posedge clk);
    #0.5;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] rdata;
    logic        err;
    apb(1'b1, addr, data, strb, rdata, err);
    if (err !== expect_error) begin
      fail($sformatf("write 0x%03x: PSLVERR %b, expected %b", addr, err, expect_error));
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    if (err !== expect_error) begin
      fail($sformatf("read 0x%03x: PSLVERR %b, expected %b", addr, err, expect_error));
    end
  endtask

  function automatic int find_field(string field);
    for (int i = 0; i < regs_field_count(); i++) begin
      if (regs_field_name(i) == field) begin
        return i;
      end
    end
    $fatal(1, "field %s missing from the header", field);
    return -1;
  endfunction

  function automatic logic [31:0] field_value(int index, logic [31:0] word);
    return (word & regs_field_mask(index)) >> regs_field_shift(index);
  endfunction

  // Mask of every field of the register at an address
  function automatic logic [31:0] register_mask(int unsigned address);
    logic [31:0] mask;
    mask = '0;
    for (int i = 0; i < regs_field_count(); i++) begin
      for (int k = 0; k < regs_field_copies(i); k++) begin
        if (regs_field_address(i, k) == address) begin
          mask |= regs_field_mask(i);
        end
      end
    end
    return mask;
  endfunction

  // Read one field of one copy
  task automatic read_field(input string field, input int copy, output logic [31:0] value);
    int          index;
    logic [31:0] word;
    index = find_field(field);
    read_reg(12'(regs_field_address(index, copy)), word);
    value = field_value(index, word);
  endtask

  // The output that a field drives, where it has one
  function automatic bit port_value(string field, int copy, output logic [31:0] value);
    timing_t     t;
    mrw_entry_t  mrw;
    mrw_entry_t  init_mrw;
    temp_entry_t temp;
    point_cfg_t  point_cfg;
    t = timing_set[copy%NUM_POINTS];
    mrw = mrw_table[(copy/MRW_ENTRIES)%NUM_POINTS][copy%MRW_ENTRIES];
    init_mrw = init_mrw_table[copy%INIT_MRW_ENTRIES];
    temp = temp_table[copy%TEMP_ENTRIES];
    point_cfg = freq_cfg.point[copy%NUM_POINTS];
    value = '0;
    case (field)
      "AMAP0.DENSITY": value = 32'(amap.density);
      "AMAP0.TWO_CHANNELS": value = 32'(amap.two_channels);
      "AMAP0.TWO_RANKS": value = 32'(amap.two_ranks);
      "AMAP0.BANK_HASH": value = 32'(amap.bank_hash);
      "AMAP0.COL_LOW_BITS": value = 32'(amap.col_low_bits);
      "AMAP0.COL_HIGH_POS": value = 32'(amap.col_high_pos);
      "AMAP1.CHAN_POS": value = 32'(amap.chan_pos);
      "AMAP1.BANK_POS": value = 32'(amap.bank_pos);
      "AMAP1.RANK_POS": value = 32'(amap.rank_pos);
      "AMAP1.ROW_POS": value = 32'(amap.row_pos);
      "QUEUE.RT_RESERVED": value = 32'(ctrl_cfg.rt_reserved);
      "QUEUE.WR_HIGH_WM": value = 32'(ctrl_cfg.wr_high_wm);
      "QUEUE.WR_LOW_WM": value = 32'(ctrl_cfg.wr_low_wm);
      "SCHED.PAGE_IDLE": value = 32'(ctrl_cfg.page_idle);
      "SCHED.AGE_LIMIT": value = 32'(ctrl_cfg.age_limit);
      "QOS.WEIGHT0": value = 32'(ctrl_cfg.qos_weight[0]);
      "QOS.WEIGHT1": value = 32'(ctrl_cfg.qos_weight[1]);
      "QOS.WEIGHT2": value = 32'(ctrl_cfg.qos_weight[2]);
      "QOS.WEIGHT3": value = 32'(ctrl_cfg.qos_weight[3]);
      "QOS.STARVE_LIMIT": value = 32'(ctrl_cfg.starve_limit);
      "TIMING0.RCD": value = 32'(t.rcd);
      "TIMING0.RPPB": value = 32'(t.rppb);
      "TIMING0.RPAB": value = 32'(t.rpab);
      "TIMING0.RAS": value = 32'(t.ras);
      "TIMING1.RC": value = 32'(t.rc);
      "TIMING1.RRD": value = 32'(t.rrd);
      "TIMING1.FAW": value = 32'(t.faw);
      "TIMING1.CCD": value = 32'(t.ccd);
      "TIMING2.CCDMW": value = 32'(t.ccdmw);
      "TIMING2.RTP": value = 32'(t.rtp);
      "TIMING2.WR": value = 32'(t.wr);
      "TIMING2.WTR": value = 32'(t.wtr);
      "TIMING3.RTW": value = 32'(t.rtw);
      "TIMING3.RD_RD_RANK": value = 32'(t.rd_rd_rank);
      "TIMING3.WR_WR_RANK": value = 32'(t.wr_wr_rank);
      "TIMING3.WR_RD_RANK": value = 32'(t.wr_rd_rank);
      "TIMING4.RD_WR_RANK": value = 32'(t.rd_wr_rank);
      "TIMING4.RFCPB": value = 32'(t.rfcpb);
      "TIMING4.PBR2PBR": value = 32'(t.pbr2pbr);
      "TIMING4.PPD": value = 32'(t.ppd);
      "TIMING5.RFCAB": value = 32'(t.rfcab);
      "TIMING5.XSR": value = 32'(t.xsr);
      "TIMING6.XP": value = 32'(t.xp);
      "TIMING6.CKE": value = 32'(t.cke);
      "TIMING6.SR": value = 32'(t.sr);
      "TIMING6.MRW": value = 32'(t.mrw);
      "TIMING7.MRD": value = 32'(t.mrd);
      "TIMING7.MRR": value = 32'(t.mrr);
      "TIMING7.ZQLAT": value = 32'(t.zqlat);
      "TIMING8.ZQCAL": value = 32'(t.zqcal);
      "TIMING8.WRDATA": value = 32'(t.wrdata);
      "TIMING8.RDDATA": value = 32'(t.rddata);
      "REF_CTRL.ENABLE": value = 32'(refresh_cfg.enable);
      "REF_CTRL.PER_BANK": value = 32'(refresh_cfg.per_bank);
      "REF_CTRL.TEMP_ENABLE": value = 32'(refresh_cfg.temp_enable);
      "REF_CTRL.ZQ_ENABLE": value = 32'(refresh_cfg.zq_enable);
      "REF_CTRL.REFI_UNIT": value = 32'(refresh_cfg.refi_unit);
      "REF_LIMITS.POSTPONE_LIMIT": value = 32'(refresh_cfg.postpone_limit);
      "REF_LIMITS.PULLIN_LIMIT": value = 32'(refresh_cfg.pullin_limit);
      "REF_LIMITS.SWITCH_THRESHOLD": value = 32'(refresh_cfg.switch_threshold);
      "REF_LIMITS.WINDOW_THRESHOLD": value = 32'(refresh_cfg.window_threshold);
      "REF_TEMP_INTERVAL.TICKS": value = 32'(refresh_cfg.temp_interval);
      "REF_ZQ_INTERVAL.TICKS": value = 32'(refresh_cfg.zq_interval);
      "REF_ESCALATE.TICKS": value = 32'(refresh_cfg.escalate_wait);
      "POWER_CTRL.PD_ENABLE": value = 32'(power_cfg.pd_enable);
      "POWER_CTRL.SR_ENABLE": value = 32'(power_cfg.sr_enable);
      "PD_IDLE.CYCLES": value = 32'(power_cfg.pd_idle);
      "SR_IDLE.TICKS": value = 32'(power_cfg.sr_idle);
      "SWITCH_TIMEOUT.TICKS": value = 32'(freq_cfg.timeout);
      "POINT_CFG.SELF_REFRESH": value = 32'(point_cfg.self_refresh);
      "POINT_CFG.MRW_COUNT": value = 32'(point_cfg.mrw_count);
      "INIT_TIMES0.RESET_TICKS": value = 32'(init_cfg.reset_ticks);
      "INIT_TIMES0.CKE_TICKS": value = 32'(init_cfg.cke_ticks);
      "INIT_TIMES1.FIRST_CMD_TICKS": value = 32'(init_cfg.first_cmd_ticks);
      "INIT_TIMES1.TIMEOUT": value = 32'(init_cfg.timeout);
      "INIT_STEPS.MRW_COUNT": value = 32'(init_cfg.mrw_count);
      "INIT_STEPS.TRAIN_ENABLE": value = 32'(init_cfg.train_enable);
      "PHY_UPDATE.UPDATE_MAX": value = 32'(init_cfg.update_max);
      "PHY_UPDATE.CTRLUPD_ENABLE": value = 32'(init_cfg.ctrlupd_enable);
      "CTRLUPD_INTERVAL.TICKS": value = 32'(init_cfg.ctrlupd_interval);
      "PHY_MASTER.MAX": value = 32'(init_cfg.master_max);
      "PHY_MASTER.DEFER": value = 32'(init_cfg.master_defer);
      "WINDOW_RESPONSE.CYCLES": value = 32'(init_cfg.response);
      "MRW_ENTRY.MR_ADDR": value = 32'(mrw.mr_addr);
      "MRW_ENTRY.MR_DATA": value = 32'(mrw.mr_data);
      "MRW_ENTRY.WAIT_CYCLES": value = 32'(mrw.wait_cycles);
      "INIT_MRW_ENTRY.MR_ADDR": value = 32'(init_mrw.mr_addr);
      "INIT_MRW_ENTRY.MR_DATA": value = 32'(init_mrw.mr_data);
      "INIT_MRW_ENTRY.WAIT_CYCLES": value = 32'(init_mrw.wait_cycles);
      "TEMP_ENTRY.VALID": value = 32'(temp.valid);
      "TEMP_ENTRY.OUT_OF_RANGE": value = 32'(temp.out_of_range);
      "TEMP_ENTRY.SHIFT": value = 32'(unsigned'(temp.shift));
      "TEMP_ENTRY.MASK": value = 32'(temp.mask);
      "TEMP_ENTRY.MATCH": value = 32'(temp.match);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // The value that a live field shows for the status inputs
  function automatic logic [31:0] live_value(string field, int copy);
    int           channel;
    int           rank;
    chan_status_t chan;
    channel = copy / 2;
    rank = copy % 2;
    for (int c = 0; c < 2; c++) begin
      chan = (c < NUM_CHANNELS) ? chan_status[c] : '0;
      if (field == $sformatf("STATUS.CH%0d_BANKS_CLOSED", c)) return 32'(chan.banks_closed);
      if (field == $sformatf("STATUS.CH%0d_WDB_EMPTY", c)) return 32'(chan.wdb_empty);
      if (field == $sformatf("STATUS.CH%0d_INFLIGHT_EMPTY", c)) return 32'(chan.inflight_empty);
      if (field == $sformatf("STATUS.CH%0d_AUDIO_QUEUED", c)) return 32'(chan.audio_queued);
      if (field == $sformatf("STATUS.CH%0d_QUEUE_EMPTY", c)) return 32'(chan.queue_empty);
      if (field == $sformatf("STATUS.CH%0d_WDATA_EMPTY", c)) return 32'(chan.wdata_empty);
      if (field == $sformatf("POWER_STATUS.CH%0d_POWER_DOWN", c)) begin
        return (c < NUM_CHANNELS) ? 32'(power_status[c].power_down & ((1 << NUM_RANKS) - 1)) : '0;
      end
      if (field == $sformatf("POWER_STATUS.CH%0d_SELF_REFRESH", c)) begin
        return (c < NUM_CHANNELS) ? 32'(power_status[c].self_refresh & ((1 << NUM_RANKS) - 1)) : '0;
      end
    end
    if (field.substr(0, 10) == "REF_STATUS.") begin
      if (channel >= NUM_CHANNELS || rank >= NUM_RANKS) return '0;
      case (field)
        "REF_STATUS.DEBT": return 32'(refresh_status[channel].debt[rank]);
        "REF_STATUS.SHIFT": return 32'(unsigned'(refresh_status[channel].shift[rank]));
        "REF_STATUS.TEMPERATURE": return 32'(refresh_status[channel].temperature[rank]);
        default: ;
      endcase
    end
    case (field)
      "STATUS.POINT": return 32'(point);
      "STATUS.REF_FAULT": return 32'(ref_fault);
      "SWITCH_STATUS.BUSY": return 32'(freq_status.busy);
      "SWITCH_STATUS.POINT": return 32'(freq_status.point);
      "SWITCH_STATUS.TARGET": return 32'(freq_status.target);
      "SWITCH_STATUS.STEP": return 32'(freq_status.step);
      "INIT_STATUS.BUSY": return 32'(init_status.busy);
      "INIT_STATUS.DONE": return 32'(init_status.done);
      "INIT_STATUS.FAILED": return 32'(init_status.failed);
      "INIT_STATUS.STEP": return 32'(init_status.step);
      "INIT_STATUS.TRAIN_STEP": return 32'(init_status.train_step);
      default: $fatal(1, "no expected value for live field %s", field);
    endcase
    return '0;
  endfunction

  // A field that the build fixes at 0
  function automatic bit fixed_zero(string field);
    return (field == "AMAP0.TWO_CHANNELS" && NUM_CHANNELS == 1) ||
        (field == "AMAP0.TWO_RANKS" && NUM_RANKS == 1);
  endfunction

  // Reset values, through APB and at the outputs
  task automatic check_reset_values(string label);
    logic [31:0] word;
    logic [31:0] value;
    count = 0;
    for (int i = 0; i < regs_field_count(); i++) begin
      if (regs_field_access(i) == ACCESS_LIVE) continue;
      for (int k = 0; k < regs_field_copies(i); k++) begin
        logic [31:0] expected;
        expected = field_value(i, regs_field_reset(i, int'(LARGE)));
        read_reg(12'(regs_field_address(i, k)), word);
        if (field_value(i, word) !== expected) begin
          fail($sformatf("%s: %s copy %0d reads 0x%0x, header reset 0x%0x", label,
                         regs_field_name(i), k, field_value(i, word), expected));
        end
        if (port_value(regs_field_name(i), k, value) && value !== expected) begin
          fail($sformatf("%s: %s copy %0d output 0x%0x, header reset 0x%0x", label,
                         regs_field_name(i), k, value, expected));
        end
        count++;
      end
    end
    if (fallback_cycles !== 8'(field_value(find_field("REF_FALLBACK.POINT0"),
                                           regs_field_reset(find_field("REF_FALLBACK.POINT0"), 0)))) begin
      fail("fallback cycles output differs from the point 0 reset value");
    end
    if (init_start !== 1'b0 || switch_start !== 1'b0 || irq !== 1'b0) begin
      fail("a start pulse or the interrupt is high out of reset");
    end
    $display("tb_regs: %s: %0d reset values checked", label, count);
  endtask

  // Write and read back every copy of every read-write field outside the timing sets
  task automatic check_fields();
    logic [31:0] word;
    logic [31:0] value;
    logic [31:0] field;
    count = 0;
    for (int i = 0; i < regs_field_count(); i++) begin
      if (regs_field_access(i) != ACCESS_RW || regs_field_timing(i) != 0) continue;
      for (int k = 0; k < regs_field_copies(i); k++) begin
        logic [31:0] expected;
        logic [11:0] address;
        address = 12'(regs_field_address(i, k));
        read_reg(address, word);
        field = $urandom & (regs_field_mask(i) >> regs_field_shift(i));
        write_reg(address, (word & ~regs_field_mask(i)) | (field << regs_field_shift(i)));
        read_reg(address, value);
        expected = fixed_zero(regs_field_name(i)) ? '0 : field;
        if (field_value(i, value) !== expected) begin
          fail($sformatf("%s copy %0d reads 0x%0x after writing 0x%0x", regs_field_name(i), k,
                         field_value(i, value), field));
        end
        if ((value & ~regs_field_mask(i)) !== (word & ~regs_field_mask(i))) begin
          fail($sformatf("writing %s copy %0d changed other fields", regs_field_name(i), k));
        end
        if (port_value(regs_field_name(i), k, word) && word !== expected) begin
          fail($sformatf("%s copy %0d output 0x%0x, written 0x%0x", regs_field_name(i), k, word,
                         expected));
        end
        for (int p = 0; p < NUM_POINTS; p++) begin
          if (regs_field_name(i) == $sformatf("REF_FALLBACK.POINT%0d", p)) begin
            point = POINT_W'(p);
            #0.1;
            if (fallback_cycles !== 8'(expected)) begin
              fail($sformatf("fallback cycles %0d at point %0d, written %0d", fallback_cycles, p,
                             expected));
            end
            point = '0;
          end
        end
        count++;
      end
    end

    // Leave every interrupt disabled for the tests that follow
    write_reg(12'(regs_field_offset(find_field("IRQ_ENABLE.REF_FAULT"))), 32'h0);
    $display("tb_regs: %0d read-write fields checked", count);
  endtask

  // Bits that no field uses read 0 after a write of ones
  task automatic check_unused_bits();
    bit          writable[int unsigned];
    bit          other[int unsigned];
    logic [31:0] word;
    for (int i = 0; i < regs_field_count(); i++) begin
      for (int k = 0; k < regs_field_copies(i); k++) begin
        if (regs_field_access(i) == ACCESS_RW) writable[regs_field_address(i, k)] = 1'b1;
        else other[regs_field_address(i, k)] = 1'b1;
      end
    end
    count = 0;
    foreach (writable[address]) begin
      if (other.exists(address)) continue;
      write_reg(12'(address), 32'hFFFF_FFFF);
      read_reg(12'(address), word);
      if ((word & ~register_mask(address)) !== '0) begin
        fail($sformatf("0x%03x reads 0x%08x after a write of ones", address, word));
      end
      count++;
    end
    write_reg(12'(regs_field_offset(find_field("IRQ_ENABLE.REF_FAULT"))), 32'h0);
    $display("tb_regs: unused bits of %0d read-write registers checked", count);
  endtask

  // Timing sets: shadow writes leave the outputs alone until the commit
  task automatic check_timing_sets();
    logic [31:0] shadow[NUM_POINTS][9];
    logic [31:0] word;
    logic [31:0] value;
    timing_t     saved_set[NUM_POINTS];
    int          commit_field;
    commit_field = find_field("TIMING_COMMIT.POINT");
    for (int round = 0; round < 3; round++) begin
      logic [NUM_POINTS-1:0] commit_mask;
      for (int p = 0; p < NUM_POINTS; p++) begin
        saved_set[p] = timing_set[p];
        for (int k = 0; k < 9; k++) begin
          logic [31:0] mask;
          mask = register_mask(regs_timing_set_address(p, k));
          shadow[p][k] = $urandom;
          write_reg(12'(regs_timing_set_address(p, k)), shadow[p][k]);
          shadow[p][k] &= mask;
          read_reg(12'(regs_timing_set_address(p, k)), word);
          if (word !== shadow[p][k]) begin
            fail($sformatf("timing set %0d word %0d reads 0x%08x, expected 0x%08x", p, k, word,
                           shadow[p][k]));
          end
        end
      end
      for (int p = 0; p < NUM_POINTS; p++) begin
        if (timing_set[p] !== saved_set[p]) begin
          fail($sformatf("timing set %0d changed before its commit", p));
        end
      end

      // Commit one point, then the rest together
      commit_mask = (round == 0) ? NUM_POINTS'(1) << $urandom_range(NUM_POINTS - 1) : '1;
      write_reg(12'(regs_field_offset(commit_field)), 32'(commit_mask));
      read_reg(12'(regs_field_offset(commit_field)), word);
      if (word !== '0) begin
        fail("commit register reads nonzero");
      end
      for (int p = 0; p < NUM_POINTS; p++) begin
        if (!commit_mask[p] && timing_set[p] !== saved_set[p]) begin
          fail($sformatf("timing set %0d changed without its commit", p));
        end
        if (!commit_mask[p]) continue;
        for (int i = 0; i < regs_field_count(); i++) begin
          logic [31:0] expected;
          if (!regs_field_timing(i)) continue;
          void'(port_value(regs_field_name(i), p, value));
          expected = field_value(i, shadow[p][regs_field_offset(i)/4]);
          if (value !== expected) begin
            fail($sformatf("set %0d %s output 0x%0x, committed 0x%0x", p, regs_field_name(i),
                           value, expected));
          end
        end
      end
      $display("tb_regs: timing round %0d committed %b", round, commit_mask);
    end
  endtask

  function automatic int unsigned regs_timing_set_address(int point, int word);
    return regs_field_address(find_field("TIMING0.RCD"), point) + 4 * word;
  endfunction

  // Error responses
  task automatic check_errors();
    logic [31:0] word;
    logic [31:0] saved_word[int unsigned];
    logic [31:0] after;
    bit          mapped[int unsigned];

    // Every mapped word and its contents
    for (int i = 0; i < regs_field_count(); i++) begin
      for (int k = 0; k < regs_field_copies(i); k++) begin
        mapped[regs_field_address(i, k)] = 1'b1;
      end
    end
    foreach (mapped[address]) begin
      read_reg(12'(address), word);
      saved_word[address] = word;
    end

    // Read-only registers
    for (int i = 0; i < regs_field_count(); i++) begin
      if (regs_field_access(i) == ACCESS_RO || regs_field_access(i) == ACCESS_LIVE) begin
        for (int k = 0; k < regs_field_copies(i); k++) begin
          write_reg(12'(regs_field_address(i, k)), $urandom, 4'hF, 1'b1);
        end
      end
    end

    // Unmapped words, including the unused ranges
    count = 0;
    for (int n = 0; n < 400; n++) begin
      int unsigned address;
      address = $urandom_range(1023) * 4;
      if (mapped.exists(address)) continue;
      read_reg(12'(address), word, 1'b1);
      if (word !== '0) begin
        fail($sformatf("unmapped 0x%03x reads 0x%08x", address, word));
      end
      write_reg(12'(address), $urandom, 4'hF, 1'b1);
      count++;
    end

    foreach (saved_word[address]) begin
      read_reg(12'(address), after);
      if (after !== saved_word[address]) begin
        fail($sformatf("0x%03x changed from 0x%08x to 0x%08x by refused writes", address,
                       saved_word[address], after));
      end
    end
    $display("tb_regs: %0d unmapped addresses and %0d mapped words answered as documented", count,
             mapped.size());
  endtask

  // Byte strobes
  task automatic check_strobes();
    logic [31:0] address;
    logic [31:0] word;
    logic [31:0] value;
    logic [31:0] mask;
    address = regs_field_offset(find_field("REF_FALLBACK.POINT0"));
    for (int n = 0; n < 8; n++) begin
      logic [3:0]  strb;
      logic [31:0] data;
      logic [31:0] bytes;
      strb = 4'($urandom);
      data = $urandom;
      read_reg(12'(address), word);
      write_reg(12'(address), data, strb);
      read_reg(12'(address), value);
      for (int b = 0; b < 4; b++) begin
        bytes[8*b+:8] = {8{strb[b]}};
      end
      mask = register_mask(address);
      if (value !== (((word & ~bytes) | (data & bytes)) & mask)) begin
        fail($sformatf("strobes %b wrote 0x%08x over 0x%08x", strb, value, word));
      end
    end
    $display("tb_regs: byte strobes checked");
  endtask

  // Live status fields follow their inputs
  task automatic check_status();
    logic [31:0] word;
    count = 0;
    for (int n = 0; n < 12; n++) begin
      point = POINT_W'($urandom);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        chan_status[c] = $bits(chan_status_t)'($urandom);
        refresh_status[c] = $bits(refresh_status_t)'({$urandom, $urandom});
        power_status[c] = $bits(power_status_t)'($urandom);
      end
      freq_status = $bits(freq_status_t)'($urandom);
      freq_status.busy = 1'b0;
      init_status = $bits(init_status_t)'($urandom);
      for (int i = 0; i < regs_field_count(); i++) begin
        if (regs_field_access(i) != ACCESS_LIVE) continue;
        for (int k = 0; k < regs_field_copies(i); k++) begin
          logic [31:0] expected;
          read_reg(12'(regs_field_address(i, k)), word);
          expected = live_value(regs_field_name(i), k);
          if (field_value(i, word) !== expected) begin
            fail($sformatf("%s copy %0d reads 0x%0x, inputs give 0x%0x", regs_field_name(i), k,
                           field_value(i, word), expected));
          end
          count++;
        end
      end
    end
    point = '0;
    chan_status = '0;
    refresh_status = '0;
    power_status = '0;
    freq_status = '0;
    init_status = '0;
    repeat (2) @(posedge clk);
    $display("tb_regs: %0d live status reads checked", count);
  endtask

  // The reference-fault interrupt
  task automatic check_ref_fault_irq();
    logic [31:0] word;
    int          irq_status;
    int          irq_enable;
    irq_status = find_field("IRQ_STATUS.REF_FAULT");
    irq_enable = find_field("IRQ_ENABLE.REF_FAULT");

    // Start from a clean interrupt state
    write_reg(12'(regs_field_offset(irq_status)), 32'hFFFF_FFFF);
    write_reg(12'(regs_field_offset(irq_enable)), 32'h0);

    // Fault event with the interrupt masked, then enabled
    ref_fault = 1'b1;
    read_reg(12'(regs_field_offset(find_field("STATUS.REF_FAULT"))), word);
    if (field_value(find_field("STATUS.REF_FAULT"), word) !== 1) fail("status misses the fault");
    read_reg(12'(regs_field_offset(irq_status)), word);
    if (word !== regs_field_mask(irq_status)) fail($sformatf("fault event gives 0x%08x", word));
    if (irq !== 1'b0) fail("interrupt raised while disabled");
    write_reg(12'(regs_field_offset(irq_enable)), regs_field_mask(irq_enable));
    #0.5;
    if (irq !== 1'b1) fail("interrupt not raised once enabled");

    // A write of zero leaves it, a write of one clears it while the fault stays
    write_reg(12'(regs_field_offset(irq_status)), 32'h0);
    #0.5;
    if (irq !== 1'b1) fail("interrupt cleared by a write of zero");
    write_reg(12'(regs_field_offset(irq_status)), regs_field_mask(irq_status));
    #0.5;
    if (irq !== 1'b0) fail("interrupt not cleared");
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail("a held fault raised the interrupt again");

    // A second event
    #0.5 ref_fault = 1'b0;
    repeat (2) @(posedge clk);
    #0.5 ref_fault = 1'b1;
    repeat (2) @(posedge clk);
    #0.5;
    if (irq !== 1'b1) fail("second fault event missed");
    write_reg(12'(regs_field_offset(irq_enable)), 32'h0);
    #0.5;
    if (irq !== 1'b0) fail("interrupt stays with the enable cleared");
    write_reg(12'(regs_field_offset(irq_status)), regs_field_mask(irq_status));
    ref_fault = 1'b0;
    $display("tb_regs: reference-fault interrupt checked");
  endtask

  `include "tb_regs_groups.svh"

  // Reset in the middle of a write, then a read in the first cycle after it
  task automatic check_reset_mid_transfer();
    logic [31:0] word;
    int          qos;
    qos = find_field("QOS.STARVE_LIMIT");
    @(posedge clk);
    #0.5;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'(regs_field_offset(qos));
    pwdata = 32'hFFFF_FFFF;
    pstrb = 4'hF;
    @(posedge clk);
    #0.5;
    penable = 1'b1;
    rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      #2.5;
      if (pready !== 1'b0) fail("PREADY high in reset");
    end
    psel = 1'b0;
    penable = 1'b0;

    // Setup phase in the cycle that releases reset
    @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    begin
      logic err;
      apb(1'b0, 12'(regs_field_offset(qos)), '0, 4'h0, word, err, 1'b1);
      if (err !== 1'b0) fail("PSLVERR on the first read after reset");
    end
    if (word !== regs_field_reset(qos, 0)) begin
      fail($sformatf("QOS reads 0x%08x after reset", word));
    end
    check_reset_values("after reset");
  endtask

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "regs";
    $display("tb_regs: %0d channels, %0d ranks, %0d ports, %0d fields in the header", NUM_CHANNELS,
             NUM_RANKS, NUM_PORTS, regs_field_count());
    if (regs_constant("ERR_COUNT") != NUM_ERR) begin
      fail($sformatf("header has %0d error sources, the package %0d", regs_constant("ERR_COUNT"),
                     NUM_ERR));
    end
    repeat (4) @(posedge clk);
    if (pready !== 1'b0) fail("PREADY high in reset");
    #0.5 rst_n = 1'b1;

    check_reset_values("power-up");
    check_fields();
    check_unused_bits();
    check_timing_sets();
    check_strobes();
    check_errors();
    check_status();
    check_ref_fault_irq();
    check_error_capture();
    check_commands();
    check_counters();
    check_saturation();
    check_reset_mid_transfer();

    if (errors != 0) begin
      $fatal(1, "tb_regs: %0d errors", errors);
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
