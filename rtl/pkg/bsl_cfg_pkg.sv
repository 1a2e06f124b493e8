// Settings, tables, status and events of the maintenance units

package bsl_cfg_pkg;

  import bsl_pkg::*;
  import bsl_axi_pkg::*;

  // Table sizes
  localparam int TEMP_ENTRIES = 8;
  localparam int MRW_ENTRIES = 8;
  localparam int MRW_IDX_W = $clog2(MRW_ENTRIES);
  localparam int INIT_MRW_ENTRIES = 16;
  localparam int INIT_MRW_IDX_W = $clog2(INIT_MRW_ENTRIES);
  localparam int TRAIN_STEPS = 8;
  localparam int TRAIN_STEP_W = $clog2(TRAIN_STEPS);

  // Refresh debt in per-bank units, signed
  localparam int DEBT_W = 8;
  localparam int LIMIT_W = 7;

  // Limit lead in sixteenths of a reference tick, compared over this many
  // units before the postponement limit
  localparam int LEAD_W = 12;
  localparam int LEAD_STEPS = 32;
  localparam int MULTIPLE_W = 22;

  // Units that accrue over the longest switch blackout (4 us) at 1x
  localparam int BLACKOUT_W = 5;

  // Rest of a rank in refresh miss after its REFAB, twice tRFCab in cycles
  localparam int REST_W = T_RFCAB_W;

  // Refresh rate as a shift of the debt rate, from -2 (0.25x) to +2 (4x)
  typedef logic signed [2:0] refresh_shift_t;

  // Refresh, temperature polling and ZQ calibration
  typedef struct packed {
    logic               enable;
    logic               per_bank;
    logic [15:0]        refi_unit;
    logic [LIMIT_W-1:0] postpone_limit;
    logic [LIMIT_W-1:0] pullin_limit;
    logic               temp_enable;
    logic [23:0]        temp_interval;
    logic               zq_enable;
    logic [27:0]        zq_interval;
    logic [15:0]        escalate_wait;
    logic [LIMIT_W-1:0] switch_threshold;
    logic [LIMIT_W-1:0] window_threshold;
  } refresh_cfg_t;

  // tREFI 3.904 us over eight units is 11.99 reference ticks, taken down to
  // 191 sixteenths of a tick so that rounding gives more refresh
  localparam refresh_cfg_t REFRESH_CFG_DEFAULT = '{
    enable:           1'b1,
    per_bank:         1'b1,
    refi_unit:        16'd191,
    postpone_limit:   7'd32,
    pullin_limit:     7'd32,
    temp_enable:      1'b1,
    temp_interval:    24'd98304,
    zq_enable:        1'b1,
    zq_interval:      28'd2457600,
    escalate_wait:    16'd2048,
    switch_threshold: 7'd8,
    window_threshold: 7'd12
  };

  // One mask-and-compare entry of the temperature table
  typedef struct packed {
    logic                 valid;
    logic [MR_DATA_W-1:0] mask;
    logic [MR_DATA_W-1:0] match;
    refresh_shift_t       shift;
    logic                 out_of_range;
  } temp_entry_t;

  // Power-down and self-refresh idle timers
  typedef struct packed {
    logic        pd_enable;
    logic [11:0] pd_idle;
    logic        sr_enable;
    logic [19:0] sr_idle;
  } power_cfg_t;

  localparam power_cfg_t POWER_CFG_DEFAULT = '{
    pd_enable: 1'b0,
    pd_idle:   12'd64,
    sr_enable: 1'b0,
    sr_idle:   20'd2458
  };

  // One entry of an MRW table, with the controller cycles to wait after it
  typedef struct packed {
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;
    logic [7:0]           wait_cycles;
  } mrw_entry_t;

  // How a switch into each operating point runs
  typedef struct packed {
    logic       self_refresh;
    logic [3:0] mrw_count;
  } point_cfg_t;

  typedef struct packed {
    point_cfg_t [NUM_POINTS-1:0] point;
    logic [15:0]                 timeout;
  } freq_cfg_t;

  localparam freq_cfg_t FREQ_CFG_DEFAULT = '{
    point:   '0,
    timeout: 16'd1024
  };

  // Power-up, training and PHY windows. Waits are in reference ticks and
  // window lengths in controller cycles.
  typedef struct packed {
    logic [15:0]                     reset_ticks;
    logic [15:0]                     cke_ticks;
    logic [15:0]                     first_cmd_ticks;
    logic [4:0]                      mrw_count;
    logic [TRAIN_STEPS-1:0]          train_enable;
    logic [15:0]                     timeout;
    logic [7:0]                      update_max;
    logic                            ctrlupd_enable;
    logic [23:0]                     ctrlupd_interval;
    logic [15:0]                     master_max;
    logic [15:0]                     master_defer;
    logic [15:0]                     response;
  } init_cfg_t;

  // tINIT1 200 us, tINIT3 2 ms, tINIT5 2 us at 24.576 MHz, rounded up
  localparam init_cfg_t INIT_CFG_DEFAULT = '{
    reset_ticks:      16'd4916,
    cke_ticks:        16'd49153,
    first_cmd_ticks:  16'd50,
    mrw_count:        5'd0,
    train_enable:     8'h00,
    timeout:          16'd24576,
    update_max:       8'd20,
    ctrlupd_enable:   1'b0,
    ctrlupd_interval: 24'd245760,
    master_max:       16'd96,
    master_defer:     16'd2458,
    response:         16'd4096
  };

  // Unit status for the register file
  typedef struct packed {
    logic [MAX_RANKS-1:0][DEBT_W-1:0]    debt;
    refresh_shift_t [MAX_RANKS-1:0]      shift;
    logic [MAX_RANKS-1:0][MR_DATA_W-1:0] temperature;
  } refresh_status_t;

  typedef struct packed {
    logic [MAX_RANKS-1:0] power_down;
    logic [MAX_RANKS-1:0] self_refresh;
  } power_status_t;

  typedef struct packed {
    logic               busy;
    logic [POINT_W-1:0] point;
    logic [POINT_W-1:0] target;
    logic [3:0]         step;
  } freq_status_t;

  typedef struct packed {
    logic                    busy;
    logic                    done;
    logic                    failed;
    logic [3:0]              step;
    logic [TRAIN_STEP_W-1:0] train_step;
  } init_status_t;

  // Error sources, each captured once with its details and each an interrupt
  typedef enum int {
    ERR_DECERR       = 0,
    ERR_SLVERR       = 1,
    ERR_INIT_TIMEOUT = 2,
    ERR_TRAIN_FAIL   = 3,
    ERR_PHY          = 4,
    ERR_HANDSHAKE    = 5,
    ERR_TEMP_RANGE   = 6,
    ERR_TEMP_MISS    = 7,
    ERR_WINDOW       = 8,
    ERR_REF_FAULT    = 9,
    ERR_REF_MISS     = 10
  } err_source_e;
  localparam int NUM_ERR = 11;

  // The meaning of port, addr and info depends on the source
  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            info;
  } err_event_t;

  // Per-port completion of a burst, for the latency and bandwidth counters
  localparam int STAT_LAT_W = 16;
  localparam int STAT_BYTES_W = 13;

  typedef struct packed {
    logic                    rd_done;
    logic [STAT_LAT_W-1:0]   rd_latency;
    logic [STAT_BYTES_W-1:0] rd_bytes;
    logic                    wr_done;
    logic [STAT_LAT_W-1:0]   wr_latency;
    logic [STAT_BYTES_W-1:0] wr_bytes;
  } port_stat_t;

endpackage
