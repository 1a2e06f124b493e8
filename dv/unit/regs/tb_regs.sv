// Register file testbench

`timescale 1ns / 1ps

module tb_regs #(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RANKS = 1,
  parameter int NUM_PORTS = 2
);
  import bsl_pkg::*;
  import bsl_axi_pkg::*;

  // Register header, compiled from the C side
  import "DPI-C" function int regs_field_count();
  import "DPI-C" function string regs_field_name(input int index);
  import "DPI-C" function int unsigned regs_field_offset(input int index);
  import "DPI-C" function int regs_field_shift(input int index);
  import "DPI-C" function int unsigned regs_field_mask(input int index);
  import "DPI-C" function int regs_field_access(input int index);
  import "DPI-C" function int regs_field_timing(input int index);
  import "DPI-C" function int unsigned regs_field_reset(input int index, input int build_large);
  import "DPI-C" function int unsigned regs_timing_set_offset(input int point);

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
  logic                                psel = 1'b0;
  logic                                penable = 1'b0;
  logic                                pwrite = 1'b0;
  logic         [APB_ADDR_W-1:0]       paddr = '0;
  logic         [APB_DATA_W-1:0]       pwdata = '0;
  logic         [APB_DATA_W/8-1:0]     pstrb = '0;
  logic                                pready;
  logic         [APB_DATA_W-1:0]       prdata;
  logic                                pslverr;
  addr_map_t                           amap;
  ctrl_cfg_t                           ctrl_cfg;
  timing_t      [NUM_POINTS-1:0]       timing_set;
  logic         [NUM_POINTS-1:0]       timing_commit;
  logic         [7:0]                  fallback_cycles;
  logic         [POINT_W-1:0]          point = '0;
  chan_status_t [NUM_CHANNELS-1:0]     chan_status = '0;
  logic                                ref_fault = 1'b0;
  logic                                irq;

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
    .o_timing_commit      (timing_commit),
    .o_ref_fallback_cycles(fallback_cycles),
    .i_point              (point),
    .i_chan_status        (chan_status),
    .i_ref_fault          (ref_fault),
    .o_irq                (irq)
  );

  string name;
  int    errors = 0;
  int    count;

  task automatic fail(string message);
    errors++;
    $error("%0t: %s", $realtime, message);
  endtask

  // Commit pulses, counted as they come
  int commit_pulses[NUM_POINTS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_POINTS; p++) begin
        if (timing_commit[p]) begin
          commit_pulses[p]++;
        end
      end
    end
  end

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

  // Mask of every field of the register at an offset
  function automatic logic [31:0] register_mask(int unsigned offset, bit timing);
    logic [31:0] mask;
    mask = '0;
    for (int i = 0; i < regs_field_count(); i++) begin
      if (regs_field_offset(i) == offset && regs_field_timing(i) == int'(timing)) begin
        mask |= regs_field_mask(i);
      end
    end
    return mask;
  endfunction

  // The output that a field drives, where it has one
  function automatic bit port_value(string field, int set, output logic [31:0] value);
    timing_t t;
    t = timing_set[set];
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
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic logic [31:0] field_address(int index, int set);
    return regs_field_timing(index) ? regs_timing_set_offset(set) + regs_field_offset(index) :
        regs_field_offset(index);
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
      int sets;
      if (regs_field_access(i) == ACCESS_LIVE) continue;
      sets = regs_field_timing(i) ? NUM_POINTS : 1;
      for (int s = 0; s < sets; s++) begin
        logic [31:0] expected;
        expected = field_value(i, regs_field_reset(i, int'(LARGE)));
        read_reg(12'(field_address(i, s)), word);
        if (field_value(i, word) !== expected) begin
          fail($sformatf("%s: %s set %0d reads 0x%0x, header reset 0x%0x", label,
                         regs_field_name(i), s, field_value(i, word), expected));
        end
        if (port_value(regs_field_name(i), s, value) && value !== expected) begin
          fail($sformatf("%s: %s set %0d output 0x%0x, header reset 0x%0x", label,
                         regs_field_name(i), s, value, expected));
        end
        count++;
      end
    end
    if (fallback_cycles !== 8'(field_value(find_field("REF_FALLBACK.POINT0"),
                                           regs_field_reset(find_field("REF_FALLBACK.POINT0"), 0)))) begin
      fail("fallback cycles output differs from the point 0 reset value");
    end
    $display("tb_regs: %s: %0d reset values checked", label, count);
  endtask

  // Write and read back every read-write field outside the timing sets
  task automatic check_fields();
    logic [31:0] word;
    logic [31:0] value;
    logic [31:0] field;
    count = 0;
    for (int i = 0; i < regs_field_count(); i++) begin
      logic [31:0] expected;
      if (regs_field_access(i) != ACCESS_RW || regs_field_timing(i) != 0) continue;
      read_reg(12'(regs_field_offset(i)), word);
      field = $urandom & (regs_field_mask(i) >> regs_field_shift(i));
      write_reg(12'(regs_field_offset(i)), (word & ~regs_field_mask(i)) | (field << regs_field_shift(i)));
      read_reg(12'(regs_field_offset(i)), value);
      expected = fixed_zero(regs_field_name(i)) ? '0 : field;
      if (field_value(i, value) !== expected) begin
        fail($sformatf("%s reads 0x%0x after writing 0x%0x", regs_field_name(i),
                       field_value(i, value), field));
      end
      if ((value & ~regs_field_mask(i)) !== (word & ~regs_field_mask(i))) begin
        fail($sformatf("writing %s changed other fields", regs_field_name(i)));
      end
      if (port_value(regs_field_name(i), 0, word) && word !== expected) begin
        fail($sformatf("%s output 0x%0x, written 0x%0x", regs_field_name(i), word, expected));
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
    $display("tb_regs: %0d read-write fields checked", count);
  endtask

  // Timing sets: shadow writes leave the outputs alone until the commit
  task automatic check_timing_sets();
    logic [31:0] shadow[NUM_POINTS][9];
    logic [31:0] word;
    logic [31:0] value;
    timing_t     saved_set[NUM_POINTS];
    int          pulses[NUM_POINTS];
    for (int round = 0; round < 3; round++) begin
      logic [NUM_POINTS-1:0] commit_mask;
      for (int p = 0; p < NUM_POINTS; p++) begin
        saved_set[p] = timing_set[p];
        for (int k = 0; k < 9; k++) begin
          logic [31:0] mask;
          mask = register_mask(4 * k, 1'b1);
          shadow[p][k] = $urandom;
          write_reg(12'(regs_timing_set_offset(p) + 4 * k), shadow[p][k]);
          shadow[p][k] &= mask;
          read_reg(12'(regs_timing_set_offset(p) + 4 * k), word);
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
        pulses[p] = commit_pulses[p];
      end

      // Commit one point, then the rest together
      commit_mask = (round == 0) ? NUM_POINTS'(1) << $urandom_range(NUM_POINTS - 1) : '1;
      write_reg(12'(regs_field_offset(find_field("TIMING_COMMIT.POINT"))), 32'(commit_mask));
      #0.5;
      if (timing_commit !== commit_mask) begin
        fail($sformatf("commit pulse %b, expected %b", timing_commit, commit_mask));
      end
      repeat (3) @(posedge clk);
      #0.5;
      read_reg(12'(regs_field_offset(find_field("TIMING_COMMIT.POINT"))), word);
      if (word !== '0) begin
        fail("commit register reads nonzero");
      end
      for (int p = 0; p < NUM_POINTS; p++) begin
        if (commit_pulses[p] != pulses[p] + (commit_mask[p] ? 1 : 0)) begin
          fail($sformatf("point %0d: %0d commit pulses", p, commit_pulses[p] - pulses[p]));
        end
        for (int i = 0; i < regs_field_count(); i++) begin
          logic [31:0] expected;
          if (!regs_field_timing(i)) continue;
          void'(port_value(regs_field_name(i), p, value));
          if (commit_mask[p]) begin
            expected = field_value(i, shadow[p][regs_field_offset(i)/4]);
          end else begin
            timing_t saved;
            saved = timing_set[p];
            void'(port_value(regs_field_name(i), p, expected));
            if (saved !== saved_set[p]) begin
              fail($sformatf("timing set %0d changed without its commit", p));
            end
          end
          if (value !== expected) begin
            fail($sformatf("set %0d %s output 0x%0x, committed 0x%0x", p, regs_field_name(i),
                           value, expected));
          end
        end
      end
      $display("tb_regs: timing round %0d committed %b", round, commit_mask);
    end
  endtask

  // Error responses
  task automatic check_errors();
    logic [31:0] word;
    logic [31:0] saved_word[int unsigned];
    logic [31:0] after;
    bit          mapped[int unsigned];

    // Every mapped word and its contents
    for (int i = 0; i < regs_field_count(); i++) begin
      int sets;
      sets = regs_field_timing(i) ? NUM_POINTS : 1;
      for (int s = 0; s < sets; s++) begin
        mapped[field_address(i, s)] = 1'b1;
      end
    end
    foreach (mapped[address]) begin
      if (address != regs_field_offset(find_field("STATUS.POINT"))) begin
        read_reg(12'(address), word);
        saved_word[address] = word;
      end
    end

    // Read-only registers
    for (int i = 0; i < regs_field_count(); i++) begin
      if (regs_field_access(i) == ACCESS_RO || regs_field_access(i) == ACCESS_LIVE) begin
        write_reg(12'(regs_field_offset(i)), $urandom, 4'hF, 1'b1);
      end
    end

    // Unmapped words, including the reserved ranges
    count = 0;
    for (int n = 0; n < 300; n++) begin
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
    $display("tb_regs: %0d unmapped addresses and the read-only registers answered PSLVERR", count);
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
      mask = register_mask(address, 1'b0);
      if (value !== (((word & ~bytes) | (data & bytes)) & mask)) begin
        fail($sformatf("strobes %b wrote 0x%08x over 0x%08x", strb, value, word));
      end
    end
    $display("tb_regs: byte strobes checked");
  endtask

  // Status and the interrupt
  task automatic check_status_and_irq();
    logic [31:0] word;
    int          status;
    int          irq_status;
    int          irq_enable;
    status = find_field("STATUS.POINT");
    irq_status = find_field("IRQ_STATUS.REF_FAULT");
    irq_enable = find_field("IRQ_ENABLE.REF_FAULT");

    for (int n = 0; n < 20; n++) begin
      point = POINT_W'($urandom);
      chan_status = $urandom;
      read_reg(12'(regs_field_offset(status)), word);
      if (field_value(status, word) !== 32'(point)) begin
        fail("status point differs");
      end
      for (int c = 0; c < 2; c++) begin
        chan_status_t expected;
        expected = (c < NUM_CHANNELS) ? chan_status[c] : '0;
        if (field_value(find_field($sformatf("STATUS.CH%0d_BANKS_CLOSED", c)), word) !== 32'(expected.banks_closed) ||
            field_value(find_field($sformatf("STATUS.CH%0d_WDB_EMPTY", c)), word) !== 32'(expected.wdb_empty) ||
            field_value(find_field($sformatf("STATUS.CH%0d_INFLIGHT_EMPTY", c)), word) !== 32'(expected.inflight_empty) ||
            field_value(find_field($sformatf("STATUS.CH%0d_AUDIO_QUEUED", c)), word) !== 32'(expected.audio_queued) ||
            field_value(find_field($sformatf("STATUS.CH%0d_QUEUE_EMPTY", c)), word) !== 32'(expected.queue_empty)) begin
          fail($sformatf("channel %0d status differs: 0x%08x", c, word));
        end
      end
    end
    point = '0;

    // Fault event with the interrupt masked, then enabled
    write_reg(12'(regs_field_offset(irq_enable)), 32'h0);
    ref_fault = 1'b1;
    read_reg(12'(regs_field_offset(find_field("STATUS.REF_FAULT"))), word);
    if (field_value(find_field("STATUS.REF_FAULT"), word) !== 1) fail("status misses the fault");
    read_reg(12'(regs_field_offset(irq_status)), word);
    if (field_value(irq_status, word) !== 1) fail("fault event not latched");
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
    $display("tb_regs: status and interrupt checked");
  endtask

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
    for (int p = 0; p < NUM_POINTS; p++) commit_pulses[p] = 0;
    $display("tb_regs: %0d channels, %0d ranks, %0d ports, %0d fields in the header", NUM_CHANNELS,
             NUM_RANKS, NUM_PORTS, regs_field_count());
    repeat (4) @(posedge clk);
    if (pready !== 1'b0) fail("PREADY high in reset");
    #0.5 rst_n = 1'b1;

    check_reset_values("power-up");
    check_fields();
    check_timing_sets();
    check_strobes();
    check_errors();
    check_status_and_irq();
    check_reset_mid_transfer();

    if (errors != 0) begin
      $fatal(1, "tb_regs: %0d errors", errors);
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
