// Harness controls and observations

interface bsl_tb_if #(
  parameter int NUM_SPACING_RULES = 31
) (
  input logic clk
);

  import bsl_pkg::*;

  int                                                num_channels;
  int                                                num_ranks;
  int                                                num_ports;

  logic                                              ref_clk;
  logic                                              rst_n;
  logic                                              ref_rst_n;
  longint unsigned                                   cycle;
  logic                                              irq;
  real                                               now_ns;

  // Clock generator handshake state
  logic                                              clkgen_busy;
  logic                                              clkgen_stretching;

  // Data bus activity, cumulative phase counts per channel
  logic            [MAX_CHANNELS-1:0][63:0]          rd_phases;
  logic            [MAX_CHANNELS-1:0][63:0]          wr_phases;

  // Commands as the PHY sees them
  dfi_cmd_t        [MAX_CHANNELS-1:0][NUM_PHASES-1:0] cmd;

  // Timing set that the device models check against
  timing_t                                           dev_timing;
  logic                                              dev_timing_load;

  // Device model violation counts, and per rule the commands that landed
  // exactly on their minimum spacing, in the model's rule order from rcd to zqlat

  logic            [MAX_CHANNELS-1:0][31:0]          dev_violations;
  logic            [MAX_CHANNELS-1:0][NUM_SPACING_RULES-1:0][31:0] dev_min_hits;

  // Timing set that the device models take when the clock generator
  // acknowledges the next switch, while dev_timing_at_switch is set
  timing_t                                           dev_timing_next;
  bit                                                dev_timing_at_switch;

  // Refresh accounting of the device models, loaded on a rising dev_refresh_load
  logic                                              dev_refresh_load;
  bit                                                dev_refresh_on;
  real                                               dev_refresh_trefi_ns;
  int                                                dev_refresh_postpone;
  int                                                dev_refresh_pullin;
  real                                               dev_refresh_grace_ns;
  bit                                                dev_round_check;

  // New limits alone, taken on a rising dev_limits_load without a restart
  logic                                              dev_limits_load;

  // MR4 code and the rate shift it brings in at the next MR4 read, loaded on a
  // rising dev_temp_load for the channels in dev_temp_channels
  logic                                              dev_temp_load;
  logic            [MAX_CHANNELS-1:0]                dev_temp_channels;
  logic            [7:0]                             dev_temp_code;
  int                                                dev_temp_shift [MAX_CHANNELS];

  // Power-up: uninitialized models and the waits the controller was given
  logic                                              dev_power_off;
  logic                                              dev_power_up_load;
  real                                               dev_init_reset_ns;
  real                                               dev_init_cke_ns;
  real                                               dev_init_first_ns;
  int                                                dev_init_mrw;

  // Device model state, sampled every cycle
  int                                                dev_refresh_debt [MAX_CHANNELS][MAX_RANKS];
  real                                               dev_refresh_left_ns [MAX_CHANNELS][MAX_RANKS];
  real                                               dev_refresh_unit_ns [MAX_CHANNELS][MAX_RANKS];
  int                                                dev_power_up_count [MAX_CHANNELS];
  int                                                dev_mr4_first_rank [MAX_CHANNELS];
  int                                                dev_refresh_violations [MAX_CHANNELS];
  int                                                dev_reset_violations [MAX_CHANNELS];
  int                                                dev_power_violations [MAX_CHANNELS];
  int                                                dev_phy_violations [MAX_CHANNELS];

  // PHY model controls, loaded on a rising phy_load for the channels in phy_channels
  logic                                              phy_load;
  logic            [MAX_CHANNELS-1:0]                phy_channels;
  real                                               phy_train_ns;
  logic            [7:0]                             phy_train_fail;
  logic            [7:0]                             phy_train_hang;
  real                                               phy_relock_ns;
  bit                                                phy_error;
  int                                                phy_ctrlupd_delay;
  bit                                                phy_ctrlupd_refuse;
  real                                               phy_phyupd_interval_ns;
  bit                                                phy_stuck_request;

  // One PHY update or master request of window_ns on the channels in phy_channels
  logic                                              phy_phyupd_request;
  logic                                              phy_phymstr_request;
  real                                               phy_window_ns;

  // PHY model counters
  int                                                phy_train_count [MAX_CHANNELS];
  int                                                phy_relock_count [MAX_CHANNELS];
  int                                                phy_phyupd_count [MAX_CHANNELS];
  int                                                phy_phymstr_count [MAX_CHANNELS];
  int                                                phy_ctrlupd_count [MAX_CHANNELS];
  longint                                            phy_phyupd_longest [MAX_CHANNELS];
  int                                                phy_phyupd_cut [MAX_CHANNELS];
  longint                                            phy_phymstr_cycles [MAX_CHANNELS];
  int                                                phy_phymstr_cut [MAX_CHANNELS];
  int                                                phy_phyupd_regrants [MAX_CHANNELS];
  int                                                phy_phymstr_regrants [MAX_CHANNELS];
  logic            [MAX_CHANNELS-1:0]                phy_init_complete;

  // PHY window handshakes as the PHY sees them
  logic            [MAX_CHANNELS-1:0]                phyupd_req;
  logic            [MAX_CHANNELS-1:0]                phyupd_ack;
  logic            [MAX_CHANNELS-1:0]                phymstr_req;
  logic            [MAX_CHANNELS-1:0]                phymstr_ack;
  logic            [MAX_CHANNELS-1:0]                ctrlupd_req;
  logic            [MAX_CHANNELS-1:0]                dram_reset_n;

  // Switch payment and step, and a queued write with a read that waits for it
  logic                                              pay_switch;
  logic            [3:0]                             switch_step;
  logic            [MAX_CHANNELS-1:0]                raw_queued;

  // Payment report of each channel to the switch unit
  logic            [MAX_CHANNELS-1:0]                pay_blocked;

  // Maintenance requests of the refresh and power units, and their acknowledges
  maint_req_t      [MAX_CHANNELS-1:0]                refresh_req;
  logic            [MAX_CHANNELS-1:0]                refresh_ack;
  maint_req_t      [MAX_CHANNELS-1:0]                power_req;
  logic            [MAX_CHANNELS-1:0]                power_ack;

  // Self-refresh round of rank 0: wanted, done, and the banks paid so far
  logic            [MAX_CHANNELS-1:0]                sr_want;
  logic            [MAX_CHANNELS-1:0]                round_done;
  logic            [MAX_CHANNELS-1:0][NUM_BANKS-1:0] round_banks;

  // Refresh candidate and round of each rank of channel 0
  maint_req_t      [MAX_RANKS-1:0]                   refresh_cand;
  logic            [MAX_RANKS-1:0][NUM_BANKS-1:0]    refresh_round;

endinterface
