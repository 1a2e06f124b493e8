// Harness controls and observations

interface bsl_tb_if #(
  parameter int NUM_SPACING_RULES = 22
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

  // Data bus activity, cumulative phase counts per channel
  logic            [MAX_CHANNELS-1:0][63:0]          rd_phases;
  logic            [MAX_CHANNELS-1:0][63:0]          wr_phases;

  // Commands as the PHY sees them
  dfi_cmd_t        [MAX_CHANNELS-1:0][NUM_PHASES-1:0] cmd;

  // Timing set that the device models check against
  timing_t                                           dev_timing;
  logic                                              dev_timing_load;

  // Device model violation counts, and per rule the commands that landed
  // exactly on their minimum spacing, in the model's rule order from rcd to wr_rd_rank

  logic            [MAX_CHANNELS-1:0][31:0]          dev_violations;
  logic            [MAX_CHANNELS-1:0][NUM_SPACING_RULES-1:0][31:0] dev_min_hits;

endinterface
