// APB4 register file

module bsl_regs
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_cfg_pkg::*;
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
    output addr_map_t                  o_amap,
    output ctrl_cfg_t                  o_ctrl_cfg,
    output timing_t   [NUM_POINTS-1:0] o_timing_set,
    output logic      [           7:0] o_ref_fallback_cycles,
    output refresh_cfg_t o_refresh_cfg,
    output temp_entry_t [TEMP_ENTRIES-1:0] o_temp_table,
    output power_cfg_t o_power_cfg,
    output freq_cfg_t o_freq_cfg,
    output mrw_entry_t [NUM_POINTS-1:0][MRW_ENTRIES-1:0] o_mrw_table,
    output init_cfg_t o_init_cfg,
    output mrw_entry_t [INIT_MRW_ENTRIES-1:0] o_init_mrw_table,

    // Commands
    output logic o_init_start,
    output logic o_switch_start,
    output logic [POINT_W-1:0] o_switch_target,

    // Status
    input  logic         [     POINT_W-1:0] i_point,
    input  chan_status_t [NUM_CHANNELS-1:0] i_chan_status,
    input  logic                            i_ref_fault,
    input refresh_status_t [NUM_CHANNELS-1:0] i_refresh_status,
    input power_status_t [NUM_CHANNELS-1:0] i_power_status,
    input freq_status_t i_freq_status,
    input init_status_t i_init_status,
    input err_event_t [NUM_ERR-1:0] i_err,
    input port_stat_t [NUM_PORTS-1:0] i_port_stat,
    output logic                            o_irq
);

  localparam int WORD_W = APB_DATA_W;
  localparam int INDEX_W = APB_ADDR_W - 2;
  localparam int STATUS_W = $bits(chan_status_t);
  localparam int FALLBACK_W = 8;
  localparam int NUM_IRQ = 1;

  // Word addresses
  localparam logic [INDEX_W-1:0] ADDR_ID = INDEX_W'('h000 >> 2);
  localparam logic [INDEX_W-1:0] ADDR_BUILD = INDEX_W'('h004 >> 2);
  localparam logic [INDEX_W-1:0] ADDR_STATUS = INDEX_W'('h008 >> 2);
  localparam logic [INDEX_W-1:0] ADDR_IRQ_STATUS = INDEX_W'('h010 >> 2);
  localparam logic [INDEX_W-1:0] ADDR_IRQ_ENABLE = INDEX_W'('h014 >> 2);
  localparam logic [INDEX_W-1:0] ADDR_AMAP0 = INDEX_W'('h020 >> 2);
  localparam logic [INDEX_W-1:0] ADDR_AMAP1 = INDEX_W'('h024 >> 2);
  localparam logic [INDEX_W-1:0] ADDR_QUEUE = INDEX_W'('h030 >> 2);
  localparam logic [INDEX_W-1:0] ADDR_SCHED = INDEX_W'('h034 >> 2);
  localparam logic [INDEX_W-1:0] ADDR_QOS = INDEX_W'('h038 >> 2);
  localparam logic [INDEX_W-1:0] ADDR_REF_FALLBACK = INDEX_W'('h040 >> 2);
  localparam logic [INDEX_W-1:0] ADDR_TIMING_COMMIT = INDEX_W'('h080 >> 2);

  // Timing sets sit at 0x100 + 0x40 * point, nine words each
  localparam logic [1:0] TIMING_PAGE = 2'b01;
  localparam int TIMING_WORDS = 9;
  localparam int TIMING_WORD_W = 4;

  localparam logic [WORD_W-1:0] ID_VALUE = 32'hB51C_0100;
  localparam logic [WORD_W-1:0] BUILD_VALUE = {
    8'd0, 8'(QUEUE_DEPTH), 4'(NUM_POINTS), 4'(NUM_PORTS), 4'(NUM_RANKS), 4'(NUM_CHANNELS)
  };

  // Register words. Each helper reads part of a struct and each word holds
  // reserved bits, so unused bits are expected here.
  function automatic logic [WORD_W-1:0] amap0_word(addr_map_t amap);
    logic [WORD_W-1:0] word;
    word = '0;
    word[1:0] = amap.density;
    word[4] = amap.two_channels;
    word[5] = amap.two_ranks;
    word[8] = amap.bank_hash;
    word[18:16] = amap.col_low_bits;
    word[29:24] = amap.col_high_pos;
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] amap1_word(addr_map_t amap);
    logic [WORD_W-1:0] word;
    word = '0;
    word[5:0] = amap.chan_pos;
    word[13:8] = amap.bank_pos;
    word[21:16] = amap.rank_pos;
    word[29:24] = amap.row_pos;
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] queue_word(ctrl_cfg_t cfg);
    logic [WORD_W-1:0] word;
    word = '0;
    word[2:0] = cfg.rt_reserved;
    word[11:8] = cfg.wr_high_wm;
    word[19:16] = cfg.wr_low_wm;
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] sched_word(ctrl_cfg_t cfg);
    logic [WORD_W-1:0] word;
    word = '0;
    word[7:0] = cfg.page_idle;
    word[15:8] = cfg.age_limit;
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] qos_word(ctrl_cfg_t cfg);
    logic [WORD_W-1:0] word;
    word = '0;
    word[15:0] = cfg.qos_weight;
    word[25:16] = cfg.starve_limit;
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] timing_word(timing_t t, logic [TIMING_WORD_W-1:0] index);
    logic [WORD_W-1:0] word;
    word = '0;
    case (index)
      4'd0: begin
        word[5:0]   = t.rcd;
        word[13:8]  = t.rppb;
        word[21:16] = t.rpab;
        word[30:24] = t.ras;
      end
      4'd1: begin
        word[6:0]   = t.rc;
        word[12:8]  = t.rrd;
        word[22:16] = t.faw;
        word[27:24] = t.ccd;
      end
      4'd2: begin
        word[5:0]   = t.ccdmw;
        word[12:8]  = t.rtp;
        word[22:16] = t.wr;
        word[29:24] = t.wtr;
      end
      4'd3: begin
        word[5:0]   = t.rtw;
        word[13:8]  = t.rd_rd_rank;
        word[21:16] = t.wr_wr_rank;
        word[29:24] = t.wr_rd_rank;
      end
      4'd4: begin
        word[5:0]   = t.rd_wr_rank;
        word[15:8]  = t.rfcpb;
        word[22:16] = t.pbr2pbr;
        word[26:24] = t.ppd;
      end
      4'd5: begin
        word[8:0]   = t.rfcab;
        word[24:16] = t.xsr;
      end
      4'd6: begin
        word[4:0]   = t.xp;
        word[12:8]  = t.cke;
        word[20:16] = t.sr;
        word[28:24] = t.mrw;
      end
      4'd7: begin
        word[4:0]   = t.mrd;
        word[11:8]  = t.mrr;
        word[21:16] = t.zqlat;
      end
      4'd8: begin
        word[10:0]  = t.zqcal;
        word[21:16] = t.wrdata;
        word[30:24] = t.rddata;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic timing_t timing_update(timing_t t, logic [TIMING_WORD_W-1:0] index,
                                            logic [WORD_W-1:0] word);
    timing_t result;
    result = t;
    case (index)
      4'd0: begin
        result.rcd  = word[5:0];
        result.rppb = word[13:8];
        result.rpab = word[21:16];
        result.ras  = word[30:24];
      end
      4'd1: begin
        result.rc  = word[6:0];
        result.rrd = word[12:8];
        result.faw = word[22:16];
        result.ccd = word[27:24];
      end
      4'd2: begin
        result.ccdmw = word[5:0];
        result.rtp = word[12:8];
        result.wr = word[22:16];
        result.wtr = word[29:24];
      end
      4'd3: begin
        result.rtw = word[5:0];
        result.rd_rd_rank = word[13:8];
        result.wr_wr_rank = word[21:16];
        result.wr_rd_rank = word[29:24];
      end
      4'd4: begin
        result.rd_wr_rank = word[5:0];
        result.rfcpb = word[15:8];
        result.pbr2pbr = word[22:16];
        result.ppd = word[26:24];
      end
      4'd5: begin
        result.rfcab = word[8:0];
        result.xsr   = word[24:16];
      end
      4'd6: begin
        result.xp  = word[4:0];
        result.cke = word[12:8];
        result.sr  = word[20:16];
        result.mrw = word[28:24];
      end
      4'd7: begin
        result.mrd   = word[4:0];
        result.mrr   = word[11:8];
        result.zqlat = word[21:16];
      end
      4'd8: begin
        result.zqcal  = word[10:0];
        result.wrdata = word[21:16];
        result.rddata = word[30:24];
      end
      default: result = t;
    endcase
    return result;
  endfunction


  function automatic logic [WORD_W-1:0] merge(logic [WORD_W-1:0] old, logic [WORD_W-1:0] data,
                                              logic [WORD_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Registers
  addr_map_t                                     amap_r;
  ctrl_cfg_t                                     cfg_r;
  timing_t   [   NUM_POINTS-1:0]                 shadow_r;
  timing_t   [   NUM_POINTS-1:0]                 live_r;
  logic      [   NUM_POINTS-1:0]                 commit_r;
  logic      [   NUM_POINTS-1:0][FALLBACK_W-1:0] fallback_r;
  logic      [      NUM_IRQ-1:0]                 irq_status_r;
  logic      [      NUM_IRQ-1:0]                 irq_enable_r;
  logic                                          fault_last_r;
  logic                                          pready_r;
  logic      [       WORD_W-1:0]                 prdata_r;
  logic                                          pslverr_r;

  addr_map_t                                     amap_nxt;
  ctrl_cfg_t                                     cfg_nxt;
  timing_t   [   NUM_POINTS-1:0]                 shadow_nxt;
  timing_t   [   NUM_POINTS-1:0]                 live_nxt;
  logic      [   NUM_POINTS-1:0]                 commit_nxt;
  logic      [   NUM_POINTS-1:0][FALLBACK_W-1:0] fallback_nxt;
  logic      [      NUM_IRQ-1:0]                 irq_status_nxt;
  logic      [      NUM_IRQ-1:0]                 irq_enable_nxt;
  logic      [       WORD_W-1:0]                 prdata_nxt;
  logic                                          pslverr_nxt;

  // Decode the address
  logic      [      INDEX_W-1:0]                 index;
  logic                                          timing_hit;
  logic      [      POINT_W-1:0]                 timing_point;
  logic      [TIMING_WORD_W-1:0]                 timing_index;

  assign index = i_apb_paddr[APB_ADDR_W-1:2];
  assign timing_point = i_apb_paddr[7:6];
  assign timing_index = i_apb_paddr[5:2];
  assign timing_hit = (i_apb_paddr[11:8] == {2'b00, TIMING_PAGE}) &&
      (timing_index < TIMING_WORD_W'(TIMING_WORDS));

  // Gather the status word
  logic [WORD_W-1:0] status_word;

  always_comb begin
    status_word = '0;
    status_word[POINT_W-1:0] = i_point;
    status_word[4] = i_ref_fault;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      status_word[8*(c+1)+:STATUS_W] = i_chan_status[c];
    end
  end

  // Read data and errors, taken in the setup phase and any wait state
  logic              mapped;
  logic              writable;
  logic [WORD_W-1:0] read_word;

  always_comb begin
    mapped = 1'b1;
    writable = 1'b1;
    read_word = '0;
    case (index)
      ADDR_ID: begin
        read_word = ID_VALUE;
        writable  = 1'b0;
      end
      ADDR_BUILD: begin
        read_word = BUILD_VALUE;
        writable  = 1'b0;
      end
      ADDR_STATUS: begin
        read_word = status_word;
        writable  = 1'b0;
      end
      ADDR_IRQ_STATUS: read_word = WORD_W'(irq_status_r);
      ADDR_IRQ_ENABLE: read_word = WORD_W'(irq_enable_r);
      ADDR_AMAP0: read_word = amap0_word(amap_r);
      ADDR_AMAP1: read_word = amap1_word(amap_r);
      ADDR_QUEUE: read_word = queue_word(cfg_r);
      ADDR_SCHED: read_word = sched_word(cfg_r);
      ADDR_QOS: read_word = qos_word(cfg_r);
      ADDR_REF_FALLBACK: read_word = fallback_r;
      ADDR_TIMING_COMMIT: read_word = '0;
      default: begin
        if (timing_hit) begin
          read_word = timing_word(shadow_r[timing_point], timing_index);
        end else begin
          mapped   = 1'b0;
          writable = 1'b0;
        end
      end
    endcase
  end

  logic capture;

  assign capture = i_apb_psel && !(i_apb_penable && pready_r);

  always_comb begin
    prdata_nxt  = prdata_r;
    pslverr_nxt = pslverr_r;
    if (capture) begin
      pslverr_nxt = !mapped || (i_apb_pwrite && !writable);
      prdata_nxt  = (mapped && !i_apb_pwrite) ? read_word : '0;
    end
  end

  // Merge writes under the byte strobes
  logic              write_en;
  logic [WORD_W-1:0] write_mask;
  logic [WORD_W-1:0] amap0_new;
  logic [WORD_W-1:0] amap1_new;
  logic [WORD_W-1:0] queue_new;
  logic [WORD_W-1:0] sched_new;
  logic [WORD_W-1:0] qos_new;
  logic [WORD_W-1:0] fallback_new;
  logic [WORD_W-1:0] timing_new;

  assign write_en = i_apb_psel && i_apb_penable && pready_r && i_apb_pwrite && !pslverr_r;

  always_comb begin
    for (int b = 0; b < WORD_W / 8; b++) begin
      write_mask[8*b+:8] = {8{i_apb_pstrb[b]}};
    end
  end

  assign amap0_new = merge(amap0_word(amap_r), i_apb_pwdata, write_mask);
  assign amap1_new = merge(amap1_word(amap_r), i_apb_pwdata, write_mask);
  assign queue_new = merge(queue_word(cfg_r), i_apb_pwdata, write_mask);
  assign sched_new = merge(sched_word(cfg_r), i_apb_pwdata, write_mask);
  assign qos_new = merge(qos_word(cfg_r), i_apb_pwdata, write_mask);
  assign fallback_new = merge(fallback_r, i_apb_pwdata, write_mask);
  assign timing_new = merge(
      timing_word(shadow_r[timing_point], timing_index), i_apb_pwdata, write_mask
  );

  // Detect interrupt events
  logic [NUM_IRQ-1:0] irq_event;

  assign irq_event[0] = i_ref_fault && !fault_last_r;

  always_comb begin
    amap_nxt = amap_r;
    cfg_nxt = cfg_r;
    shadow_nxt = shadow_r;
    live_nxt = live_r;
    commit_nxt = '0;
    fallback_nxt = fallback_r;
    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;

    if (write_en) begin
      case (index)
        ADDR_IRQ_STATUS: begin
          irq_status_nxt = irq_status_r & ~NUM_IRQ'(i_apb_pwdata & write_mask);
        end
        ADDR_IRQ_ENABLE: begin
          irq_enable_nxt = NUM_IRQ'(merge(WORD_W'(irq_enable_r), i_apb_pwdata, write_mask));
        end
        ADDR_AMAP0: begin
          amap_nxt.density = density_e'(amap0_new[1:0]);
          amap_nxt.two_channels = (NUM_CHANNELS > 1) && amap0_new[4];
          amap_nxt.two_ranks = (NUM_RANKS > 1) && amap0_new[5];
          amap_nxt.bank_hash = amap0_new[8];
          amap_nxt.col_low_bits = amap0_new[18:16];
          amap_nxt.col_high_pos = amap0_new[29:24];
        end
        ADDR_AMAP1: begin
          amap_nxt.chan_pos = amap1_new[5:0];
          amap_nxt.bank_pos = amap1_new[13:8];
          amap_nxt.rank_pos = amap1_new[21:16];
          amap_nxt.row_pos  = amap1_new[29:24];
        end
        ADDR_QUEUE: begin
          cfg_nxt.rt_reserved = queue_new[2:0];
          cfg_nxt.wr_high_wm  = queue_new[11:8];
          cfg_nxt.wr_low_wm   = queue_new[19:16];
        end
        ADDR_SCHED: begin
          cfg_nxt.page_idle = sched_new[7:0];
          cfg_nxt.age_limit = sched_new[15:8];
        end
        ADDR_QOS: begin
          cfg_nxt.qos_weight   = qos_new[15:0];
          cfg_nxt.starve_limit = qos_new[25:16];
        end
        ADDR_REF_FALLBACK: fallback_nxt = fallback_new;
        ADDR_TIMING_COMMIT: begin
          commit_nxt = NUM_POINTS'(i_apb_pwdata & write_mask);
        end
        default: begin
          if (timing_hit) begin
            shadow_nxt[timing_point] =
                timing_update(shadow_r[timing_point], timing_index, timing_new);
          end
        end
      endcase
    end

    // Commit a shadow set
    for (int p = 0; p < NUM_POINTS; p++) begin
      if (commit_nxt[p]) begin
        live_nxt[p] = shadow_r[p];
      end
    end

    // A new event wins over a clear in the same cycle
    irq_status_nxt = irq_status_nxt | irq_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      amap_r <= default_addr_map(NUM_CHANNELS, NUM_RANKS);
      cfg_r <= CTRL_CFG_DEFAULT;
      shadow_r <= {NUM_POINTS{TIMING_DEFAULT}};
      live_r <= {NUM_POINTS{TIMING_DEFAULT}};
      commit_r <= '0;
      // Cycles per 24.576 MHz tick at 320, 160, 80 and 40 MHz, rounded down
      fallback_r <= {8'd1, 8'd3, 8'd6, 8'd13};
      irq_status_r <= '0;
      irq_enable_r <= '0;
      fault_last_r <= 1'b0;
      pready_r <= 1'b0;
      prdata_r <= '0;
      pslverr_r <= 1'b0;
    end else begin
      amap_r <= amap_nxt;
      cfg_r <= cfg_nxt;
      shadow_r <= shadow_nxt;
      live_r <= live_nxt;
      commit_r <= commit_nxt;
      fallback_r <= fallback_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      fault_last_r <= i_ref_fault;
      pready_r <= 1'b1;
      prdata_r <= prdata_nxt;
      pslverr_r <= pslverr_nxt;
    end
  end

  // Outputs
  assign o_apb_pready = pready_r;
  assign o_apb_prdata = prdata_r;
  assign o_apb_pslverr = pslverr_r;
  assign o_amap = amap_r;
  assign o_ctrl_cfg = cfg_r;
  assign o_timing_set = live_r;
  assign o_ref_fallback_cycles = fallback_r[i_point];
  assign o_irq = |(irq_status_r & irq_enable_r);

  // Interim settings until their registers exist
  assign o_refresh_cfg = REFRESH_CFG_DEFAULT;
  assign o_temp_table = '0;
  assign o_power_cfg = POWER_CFG_DEFAULT;
  assign o_freq_cfg = FREQ_CFG_DEFAULT;
  assign o_mrw_table = '0;
  assign o_init_cfg = INIT_CFG_DEFAULT;
  assign o_init_mrw_table = '0;
  assign o_init_start = 1'b0;
  assign o_switch_start = 1'b0;
  assign o_switch_target = '0;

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

  // Commits
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_r != '0 |=> commit_r == '0)
  else $error("commit held longer than one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_r == '0 |-> $stable(
      o_timing_set
  ) || $past(
      !i_rst_n
  ))
  else $error("live timing set changed without a commit");
`endif

endmodule
