// Per-channel write and read datapath

module bsl_datapath
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  timing_t                          i_timing,

  // Write data buffer
  output logic                             o_wdb_free_valid,
  output logic     [WSLOT_W-1:0]           o_wdb_free_slot,
  input  logic                             i_wdb_alloc,
  input  wdb_write_t                       i_wdb_write,
  output logic     [WDB_SLOTS-1:0]         o_wslot_ready,

  // Entry being admitted to the queue
  input  logic                             i_new_valid,
  input  q_entry_t                         i_new_entry,

  // Scheduler decision
  input  dp_cmd_t                          i_dp_cmd,
  output logic                             o_inflight_full,
  output logic                             o_fwd_ready,
  output logic                             o_inflight_empty,
  output logic                             o_wdb_empty,

  // DFI data
  output logic     [NUM_PHASES-1:0]        o_dfi_wrdata_en,
  output logic     [DFI_DATA_W-1:0]        o_dfi_wrdata,
  output logic     [DFI_MASK_W-1:0]        o_dfi_wrdata_mask,
  input  logic     [NUM_PHASES-1:0]        i_dfi_rddata_valid,
  input  logic     [DFI_DATA_W-1:0]        i_dfi_rddata,

  // Returns
  output rret_t                            o_rret,
  output mrr_data_t                        o_mrr
);

endmodule
