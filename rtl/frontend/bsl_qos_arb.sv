// Per-channel admission arbiter

module bsl_qos_arb
  import bsl_pkg::*;
#(
  parameter int NUM_PORTS = 2
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  ctrl_cfg_t                   i_cfg,
  input  logic                        i_hold_admit,

  // Port heads for this channel
  input  logic     [NUM_PORTS-1:0]    i_piece_valid,
  input  piece_t   [NUM_PORTS-1:0]    i_piece,
  output logic     [NUM_PORTS-1:0]    o_piece_take,
  input  logic     [NUM_PORTS-1:0]    i_wbeat_valid,
  input  wbeat_t   [NUM_PORTS-1:0]    i_wbeat,
  input  logic                        i_audio_pending,
  output logic     [QIDX_W:0]         o_rt_space,

  // Queue
  input  logic     [QIDX_W:0]         i_q_free_count,
  input  logic     [QIDX_W:0]         i_q_audio_count,
  output logic                        o_admit_valid,
  output admit_t                      o_admit,

  // Write data buffer
  input  logic                        i_wdb_free_valid,
  input  logic     [WSLOT_W-1:0]      i_wdb_free_slot,
  output logic                        o_wdb_alloc,
  output wdb_write_t                  o_wdb_write
);

endmodule
