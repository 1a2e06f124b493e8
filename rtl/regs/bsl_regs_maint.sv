// Refresh, power, switch and initialization settings

module bsl_regs_maint
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  index_t     i_index,
    input  reg_write_t i_write,
    output logic       o_hit,
    output logic       o_read_only,
    output word_t      o_rdata,

    // Settings
    output refresh_cfg_t o_refresh_cfg,
    output power_cfg_t   o_power_cfg,
    output freq_cfg_t    o_freq_cfg,
    output init_cfg_t    o_init_cfg
);

  localparam int POINT_CFG_LSB = 2;

  // Registers
  refresh_cfg_t refresh_r;
  power_cfg_t   power_r;
  freq_cfg_t    freq_r;
  init_cfg_t    init_r;

  refresh_cfg_t refresh_nxt;
  power_cfg_t   power_nxt;
  freq_cfg_t    freq_nxt;
  init_cfg_t    init_nxt;

  // Point settings sit at 0x390 + 4 * point
  function automatic logic point_hit(index_t index);
    return (index >> POINT_CFG_LSB) == (word_index(POINT_CFG_BASE) >> POINT_CFG_LSB);
  endfunction

  function automatic logic [POINT_W-1:0] point_of(index_t index);
    return index[POINT_W-1:0];
  endfunction

  // Pack the word at an index, with hit telling whether it is one of ours
  function automatic word_t settings_word(index_t index, refresh_cfg_t refresh, power_cfg_t power,
                                          freq_cfg_t freq, init_cfg_t init, output logic hit);
    word_t word;
    word = '0;
    hit  = 1'b1;
    case (index)
      ADDR_REF_CTRL: begin
        word[0] = refresh.enable;
        word[1] = refresh.per_bank;
        word[2] = refresh.temp_enable;
        word[3] = refresh.zq_enable;
        word[31:16] = refresh.refi_unit;
      end
      ADDR_REF_LIMITS: begin
        word[6:0]   = refresh.postpone_limit;
        word[14:8]  = refresh.pullin_limit;
        word[22:16] = refresh.switch_threshold;
        word[30:24] = refresh.window_threshold;
      end
      ADDR_REF_TEMP_INTERVAL: word[23:0] = refresh.temp_interval;
      ADDR_REF_ZQ_INTERVAL: word[27:0] = refresh.zq_interval;
      ADDR_REF_ESCALATE: word[15:0] = refresh.escalate_wait;
      ADDR_POWER_CTRL: begin
        word[0] = power.pd_enable;
        word[1] = power.sr_enable;
      end
      ADDR_PD_IDLE: word[11:0] = power.pd_idle;
      ADDR_SR_IDLE: word[19:0] = power.sr_idle;
      ADDR_SWITCH_TIMEOUT: word[15:0] = freq.timeout;
      ADDR_INIT_TIMES0: begin
        word[15:0]  = init.reset_ticks;
        word[31:16] = init.cke_ticks;
      end
      ADDR_INIT_TIMES1: begin
        word[15:0]  = init.first_cmd_ticks;
        word[31:16] = init.timeout;
      end
      ADDR_INIT_STEPS: begin
        word[4:0]  = init.mrw_count;
        word[15:8] = init.train_enable;
      end
      ADDR_PHY_UPDATE: begin
        word[7:0] = init.update_max;
        word[8]   = init.ctrlupd_enable;
      end
      ADDR_CTRLUPD_INTERVAL: word[23:0] = init.ctrlupd_interval;
      ADDR_PHY_MASTER: begin
        word[15:0]  = init.master_max;
        word[31:16] = init.master_defer;
      end
      ADDR_WINDOW_RESPONSE: word[15:0] = init.response;
      default: begin
        if (point_hit(index)) begin
          word[0]    = freq.point[point_of(index)].self_refresh;
          word[11:8] = freq.point[point_of(index)].mrw_count;
        end else begin
          hit = 1'b0;
        end
      end
    endcase
    return word;
  endfunction

  // Select the read word
  always_comb begin
    o_read_only = 1'b0;
    o_rdata = settings_word(i_index, refresh_r, power_r, freq_r, init_r, o_hit);
  end

  // Merge writes under the byte strobes
  word_t current;
  word_t updated;
  logic  write_hit;

  always_comb begin
    current = settings_word(i_write.index, refresh_r, power_r, freq_r, init_r, write_hit);
    updated = merge(current, i_write.data, i_write.mask);
  end

  always_comb begin
    refresh_nxt = refresh_r;
    power_nxt = power_r;
    freq_nxt = freq_r;
    init_nxt = init_r;

    if (i_write.valid && write_hit) begin
      case (i_write.index)
        ADDR_REF_CTRL: begin
          refresh_nxt.enable = updated[0];
          refresh_nxt.per_bank = updated[1];
          refresh_nxt.temp_enable = updated[2];
          refresh_nxt.zq_enable = updated[3];
          refresh_nxt.refi_unit = updated[31:16];
        end
        ADDR_REF_LIMITS: begin
          refresh_nxt.postpone_limit = updated[6:0];
          refresh_nxt.pullin_limit = updated[14:8];
          refresh_nxt.switch_threshold = updated[22:16];
          refresh_nxt.window_threshold = updated[30:24];
        end
        ADDR_REF_TEMP_INTERVAL: refresh_nxt.temp_interval = updated[23:0];
        ADDR_REF_ZQ_INTERVAL: refresh_nxt.zq_interval = updated[27:0];
        ADDR_REF_ESCALATE: refresh_nxt.escalate_wait = updated[15:0];
        ADDR_POWER_CTRL: begin
          power_nxt.pd_enable = updated[0];
          power_nxt.sr_enable = updated[1];
        end
        ADDR_PD_IDLE: power_nxt.pd_idle = updated[11:0];
        ADDR_SR_IDLE: power_nxt.sr_idle = updated[19:0];
        ADDR_SWITCH_TIMEOUT: freq_nxt.timeout = updated[15:0];
        ADDR_INIT_TIMES0: begin
          init_nxt.reset_ticks = updated[15:0];
          init_nxt.cke_ticks   = updated[31:16];
        end
        ADDR_INIT_TIMES1: begin
          init_nxt.first_cmd_ticks = updated[15:0];
          init_nxt.timeout = updated[31:16];
        end
        ADDR_INIT_STEPS: begin
          init_nxt.mrw_count = updated[4:0];
          init_nxt.train_enable = updated[15:8];
        end
        ADDR_PHY_UPDATE: begin
          init_nxt.update_max = updated[7:0];
          init_nxt.ctrlupd_enable = updated[8];
        end
        ADDR_CTRLUPD_INTERVAL: init_nxt.ctrlupd_interval = updated[23:0];
        ADDR_PHY_MASTER: begin
          init_nxt.master_max   = updated[15:0];
          init_nxt.master_defer = updated[31:16];
        end
        ADDR_WINDOW_RESPONSE: init_nxt.response = updated[15:0];
        default: begin
          freq_nxt.point[point_of(i_write.index)].self_refresh = updated[0];
          freq_nxt.point[point_of(i_write.index)].mrw_count = updated[11:8];
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_r <= REFRESH_CFG_DEFAULT;
      power_r <= POWER_CFG_DEFAULT;
      freq_r <= FREQ_CFG_DEFAULT;
      init_r <= INIT_CFG_DEFAULT;
    end else begin
      refresh_r <= refresh_nxt;
      power_r <= power_nxt;
      freq_r <= freq_nxt;
      init_r <= init_nxt;
    end
  end

  // Outputs
  assign o_refresh_cfg = refresh_r;
  assign o_power_cfg = power_r;
  assign o_freq_cfg = freq_r;
  assign o_init_cfg = init_r;

`ifndef SYNTHESIS
  // Settings change only by a write
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_write.valid |=> $stable(
      {refresh_r, power_r, freq_r, init_r}
  ) || $past(
      !i_rst_n
  ))
  else $error("settings changed without a write");
`endif

endmodule
