// Per-channel command queue

module bsl_cmd_queue
  import bsl_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,
  input  addr_map_t                                    i_amap,

  // Admission
  input  logic                                         i_admit_valid,
  input  admit_t                                       i_admit,
  output logic     [QIDX_W:0]                          o_free_count,
  output logic     [QIDX_W:0]                          o_audio_count,

  // Entry being admitted this cycle, decoded
  output logic                                         o_new_valid,
  output logic     [QIDX_W-1:0]                        o_new_idx,
  output q_entry_t                                     o_new_entry,

  // Entries
  output logic     [QUEUE_DEPTH-1:0]                   o_valid,
  output q_entry_t [QUEUE_DEPTH-1:0]                   o_entry,
  output logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0]  o_dep,
  output logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0]  o_older,

  // Last column command of an entry
  input  logic                                         i_retire_valid,
  input  logic     [QIDX_W-1:0]                        i_retire_idx
);

endmodule
