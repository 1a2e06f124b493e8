// Register file words and addresses

package bsl_regs_pkg;

  import bsl_axi_pkg::*;

  localparam int WORD_W = APB_DATA_W;
  localparam int INDEX_W = APB_ADDR_W - 2;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Word index of a byte offset
  function automatic index_t word_index(int unsigned offset);
    return INDEX_W'(offset >> 2);
  endfunction

  // General registers
  localparam index_t ADDR_ID = word_index('h000);
  localparam index_t ADDR_BUILD = word_index('h004);
  localparam index_t ADDR_STATUS = word_index('h008);
  localparam index_t ADDR_IRQ_STATUS = word_index('h010);
  localparam index_t ADDR_IRQ_ENABLE = word_index('h014);
  localparam index_t ADDR_AMAP0 = word_index('h020);
  localparam index_t ADDR_AMAP1 = word_index('h024);
  localparam index_t ADDR_QUEUE = word_index('h030);
  localparam index_t ADDR_SCHED = word_index('h034);
  localparam index_t ADDR_QOS = word_index('h038);
  localparam index_t ADDR_REF_FALLBACK = word_index('h040);
  localparam index_t ADDR_CNT_CTRL = word_index('h050);
  localparam index_t ADDR_CNT_STATUS = word_index('h054);
  localparam index_t ADDR_TIMING_COMMIT = word_index('h080);

  // Refresh
  localparam index_t ADDR_REF_CTRL = word_index('h200);
  localparam index_t ADDR_REF_LIMITS = word_index('h204);
  localparam index_t ADDR_REF_TEMP_INTERVAL = word_index('h208);
  localparam index_t ADDR_REF_ZQ_INTERVAL = word_index('h20C);
  localparam index_t ADDR_REF_ESCALATE = word_index('h210);
  localparam int REF_STATUS_BASE = 'h280;

  // Power states
  localparam index_t ADDR_POWER_CTRL = word_index('h300);
  localparam index_t ADDR_PD_IDLE = word_index('h304);
  localparam index_t ADDR_SR_IDLE = word_index('h308);
  localparam index_t ADDR_POWER_STATUS = word_index('h340);

  // Operating-point switch
  localparam index_t ADDR_SWITCH_CTRL = word_index('h380);
  localparam index_t ADDR_SWITCH_STATUS = word_index('h384);
  localparam index_t ADDR_SWITCH_TIMEOUT = word_index('h388);
  localparam int POINT_CFG_BASE = 'h390;

  // Initialization and PHY windows
  localparam index_t ADDR_INIT_CTRL = word_index('h400);
  localparam index_t ADDR_INIT_STATUS = word_index('h404);
  localparam index_t ADDR_INIT_TIMES0 = word_index('h410);
  localparam index_t ADDR_INIT_TIMES1 = word_index('h414);
  localparam index_t ADDR_INIT_STEPS = word_index('h418);
  localparam index_t ADDR_PHY_UPDATE = word_index('h420);
  localparam index_t ADDR_CTRLUPD_INTERVAL = word_index('h424);
  localparam index_t ADDR_PHY_MASTER = word_index('h428);
  localparam index_t ADDR_WINDOW_RESPONSE = word_index('h42C);

  // Tables and blocks
  localparam int TIMING_SET_BASE = 'h100;
  localparam int ERR_BASE = 'h500;
  localparam int MRW_TABLE_BASE = 'h600;
  localparam int INIT_MRW_TABLE_BASE = 'h700;
  localparam int TEMP_TABLE_BASE = 'h800;
  localparam int CNT_BASE = 'h900;

  // Interrupt bits beside the error sources
  localparam int IRQ_W = 18;
  localparam int IRQ_SWITCH_DONE = 16;
  localparam int IRQ_INIT_DONE = 17;

  // Per-port counters of one direction
  localparam int CNT_BURSTS_W = 32;
  localparam int CNT_BYTES_W = 48;
  localparam int CNT_LAT_SUM_W = 48;
  localparam int CNT_LAT_MAX_W = 16;

  typedef struct packed {
    logic                     saturated;
    logic [CNT_BURSTS_W-1:0]  bursts;
    logic [CNT_BYTES_W-1:0]   bytes;
    logic [CNT_LAT_SUM_W-1:0] latency_sum;
    logic [CNT_LAT_MAX_W-1:0] latency_max;
  } port_count_t;

  // Write control shared by every group
  typedef struct packed {
    logic   valid;
    index_t index;
    word_t  data;
    word_t  mask;
  } reg_write_t;

  function automatic word_t merge(word_t old, word_t data, word_t mask);
    return (old & ~mask) | (data & mask);
  endfunction

endpackage
