// Identification, status, address map and queue settings

module bsl_regs_general
  import bsl_pkg::*;
  import bsl_regs_pkg::*;
#(
    parameter int NUM_CHANNELS = 1,
    parameter int NUM_RANKS = 1,
    parameter int NUM_PORTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  index_t     i_index,
    input  reg_write_t i_write,
    output logic       o_hit,
    output logic       o_read_only,
    output word_t      o_rdata,

    // Settings
    output addr_map_t       o_amap,
    output ctrl_cfg_t       o_ctrl_cfg,
    output logic      [7:0] o_ref_fallback_cycles,

    // Status
    input logic         [     POINT_W-1:0] i_point,
    input chan_status_t [NUM_CHANNELS-1:0] i_chan_status,
    input logic                            i_ref_fault
);

  localparam int STATUS_W = $bits(chan_status_t);
  localparam int FALLBACK_W = 8;
  localparam int CHANNEL_STRIDE = 8;

  localparam word_t ID_VALUE = 32'hB51C_0100;
  localparam word_t BUILD_VALUE = {
    8'd0, 8'(QUEUE_DEPTH), 4'(NUM_POINTS), 4'(NUM_PORTS), 4'(NUM_RANKS), 4'(NUM_CHANNELS)
  };

  // Register words. Each helper reads part of a struct and each word holds
  // reserved bits, so unused bits are expected here.
  function automatic word_t amap0_word(addr_map_t amap);
    word_t word;
    word = '0;
    word[1:0] = amap.density;
    word[4] = amap.two_channels;
    word[5] = amap.two_ranks;
    word[8] = amap.bank_hash;
    word[18:16] = amap.col_low_bits;
    word[29:24] = amap.col_high_pos;
    return word;
  endfunction

  function automatic word_t amap1_word(addr_map_t amap);
    word_t word;
    word = '0;
    word[5:0] = amap.chan_pos;
    word[13:8] = amap.bank_pos;
    word[21:16] = amap.rank_pos;
    word[29:24] = amap.row_pos;
    return word;
  endfunction

  function automatic word_t queue_word(ctrl_cfg_t cfg);
    word_t word;
    word = '0;
    word[2:0] = cfg.rt_reserved;
    word[11:8] = cfg.wr_high_wm;
    word[19:16] = cfg.wr_low_wm;
    return word;
  endfunction

  function automatic word_t sched_word(ctrl_cfg_t cfg);
    word_t word;
    word = '0;
    word[7:0] = cfg.page_idle;
    word[15:8] = cfg.age_limit;
    return word;
  endfunction

  function automatic word_t qos_word(ctrl_cfg_t cfg);
    word_t word;
    word = '0;
    word[15:0] = cfg.qos_weight;
    word[25:16] = cfg.starve_limit;
    return word;
  endfunction

  // Registers
  addr_map_t                                  amap_r;
  ctrl_cfg_t                                  cfg_r;
  logic      [NUM_POINTS-1:0][FALLBACK_W-1:0] fallback_r;

  addr_map_t                                  amap_nxt;
  ctrl_cfg_t                                  cfg_nxt;
  logic      [NUM_POINTS-1:0][FALLBACK_W-1:0] fallback_nxt;

  // Gather the status word
  word_t                                      status_word;

  always_comb begin
    status_word = '0;
    status_word[POINT_W-1:0] = i_point;
    status_word[4] = i_ref_fault;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      status_word[CHANNEL_STRIDE*(c+1)+:STATUS_W] = i_chan_status[c];
    end
  end

  // Select the read word
  always_comb begin
    o_hit = 1'b1;
    o_read_only = 1'b0;
    o_rdata = '0;
    case (i_index)
      ADDR_ID: begin
        o_rdata = ID_VALUE;
        o_read_only = 1'b1;
      end
      ADDR_BUILD: begin
        o_rdata = BUILD_VALUE;
        o_read_only = 1'b1;
      end
      ADDR_STATUS: begin
        o_rdata = status_word;
        o_read_only = 1'b1;
      end
      ADDR_AMAP0: o_rdata = amap0_word(amap_r);
      ADDR_AMAP1: o_rdata = amap1_word(amap_r);
      ADDR_QUEUE: o_rdata = queue_word(cfg_r);
      ADDR_SCHED: o_rdata = sched_word(cfg_r);
      ADDR_QOS: o_rdata = qos_word(cfg_r);
      ADDR_REF_FALLBACK: o_rdata = fallback_r;
      default: o_hit = 1'b0;
    endcase
  end

  // Merge writes under the byte strobes
  word_t amap0_new;
  word_t amap1_new;
  word_t queue_new;
  word_t sched_new;
  word_t qos_new;

  assign amap0_new = merge(amap0_word(amap_r), i_write.data, i_write.mask);
  assign amap1_new = merge(amap1_word(amap_r), i_write.data, i_write.mask);
  assign queue_new = merge(queue_word(cfg_r), i_write.data, i_write.mask);
  assign sched_new = merge(sched_word(cfg_r), i_write.data, i_write.mask);
  assign qos_new   = merge(qos_word(cfg_r), i_write.data, i_write.mask);

  always_comb begin
    amap_nxt = amap_r;
    cfg_nxt = cfg_r;
    fallback_nxt = fallback_r;

    if (i_write.valid) begin
      case (i_write.index)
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
        ADDR_REF_FALLBACK: fallback_nxt = merge(fallback_r, i_write.data, i_write.mask);
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      amap_r <= default_addr_map(NUM_CHANNELS, NUM_RANKS);
      cfg_r <= CTRL_CFG_DEFAULT;
      // Sixteenths of a cycle per 24.576 MHz tick at 320, 160, 80 and 40 MHz, rounded down
      fallback_r <= {8'd26, 8'd52, 8'd104, 8'd208};
    end else begin
      amap_r <= amap_nxt;
      cfg_r <= cfg_nxt;
      fallback_r <= fallback_nxt;
    end
  end

  // Outputs
  assign o_amap = amap_r;
  assign o_ctrl_cfg = cfg_r;
  assign o_ref_fallback_cycles = fallback_r[i_point];

`ifndef SYNTHESIS
  // Build limits of the address map
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (NUM_CHANNELS > 1 || !amap_r.two_channels) && (NUM_RANKS > 1 || !amap_r.two_ranks))
  else $error("address map uses a channel or rank bit that the build lacks");
`endif

endmodule
