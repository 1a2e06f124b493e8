// Forwarding from the write data buffer

module bsl_dp_fwd
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // FWD decided this cycle
  input  logic               i_push,
  input  logic               i_bl32,
  input  logic               i_half,
  input  logic [WSLOT_W-1:0] i_wslot,
  input  logic [ PORT_W-1:0] i_port,
  input  logic [RSLOT_W-1:0] i_rslot,
  output logic               o_ready,
  output logic               o_idle,

  // Buffer read port, used in cycles the write path leaves free
  input  logic                      i_port_free,
  output logic                      o_read_en,
  output logic [WSLOT_W+BEAT_W-1:0] o_read_row,
  input  logic [    AXI_DATA_W-1:0] i_read_data,
  output logic                      o_done,
  output logic [       WSLOT_W-1:0] o_done_slot,

  // Beats waiting for the return path
  output rret_t o_beat,
  input  logic  i_beat_take
);

  localparam int FWD_BEATS = 8;
  localparam int FWD_CMDS = FWD_BEATS / 2;
  localparam int CPTR_W = $clog2(FWD_CMDS);
  localparam int BPTR_W = $clog2(FWD_BEATS);
  localparam int RES_W = BPTR_W + 1;
  localparam logic [RES_W-1:0] READY_LIMIT = RES_W'(FWD_BEATS - BEATS_PER_SLOT);

  // Commands waiting for the read port
  logic [ FWD_CMDS-1:0][   WSLOT_W-1:0] c_slot_r;
  logic [ FWD_CMDS-1:0][    BEAT_W-1:0] c_beat_r;
  logic [ FWD_CMDS-1:0]                 c_bl32_r;
  logic [ FWD_CMDS-1:0][    PORT_W-1:0] c_port_r;
  logic [ FWD_CMDS-1:0][   RSLOT_W-1:0] c_rslot_r;
  logic [   CPTR_W-1:0]                 c_wptr_r;
  logic [   CPTR_W-1:0]                 c_rptr_r;
  logic [     CPTR_W:0]                 c_count_r;
  logic [   BEAT_W-1:0]                 c_offset_r;

  // Row in flight through the RAM
  logic                                 rd_valid_r;
  logic [   PORT_W-1:0]                 rd_port_r;
  logic [  RSLOT_W-1:0]                 rd_rslot_r;
  logic [   BEAT_W-1:0]                 rd_beat_r;

  // Beat buffer
  logic [FWD_BEATS-1:0][AXI_DATA_W-1:0] b_data_r;
  logic [FWD_BEATS-1:0][    PORT_W-1:0] b_port_r;
  logic [FWD_BEATS-1:0][   RSLOT_W-1:0] b_rslot_r;
  logic [FWD_BEATS-1:0][    BEAT_W-1:0] b_beat_r;
  logic [   BPTR_W-1:0]                 b_wptr_r;
  logic [   BPTR_W-1:0]                 b_rptr_r;
  logic [     BPTR_W:0]                 b_count_r;

  logic [    RES_W-1:0]                 reserved_r;
  logic [    RES_W-1:0]                 reserved_nxt;
  logic                                 ready_r;
  logic [   BEAT_W-1:0]                 read_beat;
  logic                                 read_last;
  logic                                 beat_take;

  // Reserve beats at the decision
  always_comb begin
    reserved_nxt = reserved_r;
    if (i_push) begin
      reserved_nxt = reserved_nxt + (i_bl32 ? RES_W'(4) : RES_W'(2));
    end
    if (beat_take) begin
      reserved_nxt = reserved_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      ready_r <= 1'b0;
    end else begin
      reserved_r <= reserved_nxt;
      ready_r <= (reserved_nxt <= READY_LIMIT);
    end
  end

  assign o_ready = ready_r;
  assign o_idle  = (reserved_r == '0);

  // Queue the command
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      c_slot_r[c_wptr_r]  <= i_wslot;
      c_beat_r[c_wptr_r]  <= i_bl32 ? '0 : {i_half, 1'b0};
      c_bl32_r[c_wptr_r]  <= i_bl32;
      c_port_r[c_wptr_r]  <= i_port;
      c_rslot_r[c_wptr_r] <= i_rslot;
    end
  end

  // Read a row whenever the port is free
  always_comb begin
    o_read_en = (c_count_r != '0) && i_port_free;
    read_beat = c_beat_r[c_rptr_r] + c_offset_r;
    read_last = c_bl32_r[c_rptr_r] ? (c_offset_r == BEAT_W'(3)) : (c_offset_r == BEAT_W'(1));
    o_read_row = {c_slot_r[c_rptr_r], read_beat};
    o_done = o_read_en && read_last;
    o_done_slot = c_slot_r[c_rptr_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_wptr_r   <= '0;
      c_rptr_r   <= '0;
      c_count_r  <= '0;
      c_offset_r <= '0;
    end else begin
      if (i_push) begin
        c_wptr_r <= c_wptr_r + 1'b1;
      end
      if (o_done) begin
        c_rptr_r   <= c_rptr_r + 1'b1;
        c_offset_r <= '0;
      end else if (o_read_en) begin
        c_offset_r <= c_offset_r + 1'b1;
      end
      c_count_r <= c_count_r + (CPTR_W + 1)'(i_push) - (CPTR_W + 1)'(o_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= o_read_en;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_port_r  <= c_port_r[c_rptr_r];
    rd_rslot_r <= c_rslot_r[c_rptr_r];
    rd_beat_r  <= read_beat;
  end

  // Buffer the beat until the return path is free
  assign beat_take = i_beat_take && (b_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      b_data_r[b_wptr_r]  <= i_read_data;
      b_port_r[b_wptr_r]  <= rd_port_r;
      b_rslot_r[b_wptr_r] <= rd_rslot_r;
      b_beat_r[b_wptr_r]  <= rd_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_wptr_r  <= '0;
      b_rptr_r  <= '0;
      b_count_r <= '0;
    end else begin
      if (rd_valid_r) begin
        b_wptr_r <= b_wptr_r + 1'b1;
      end
      if (beat_take) begin
        b_rptr_r <= b_rptr_r + 1'b1;
      end
      b_count_r <= b_count_r + (BPTR_W + 1)'(rd_valid_r) - (BPTR_W + 1)'(beat_take);
    end
  end

  always_comb begin
    o_beat.valid = (b_count_r != '0);
    o_beat.port  = b_port_r[b_rptr_r];
    o_beat.rslot = b_rslot_r[b_rptr_r];
    o_beat.beat  = b_beat_r[b_rptr_r];
    o_beat.data  = b_data_r[b_rptr_r];
  end

`ifndef SYNTHESIS
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> ready_r)
  else $error("FWD decided while not ready");

  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= RES_W'(FWD_BEATS))
  else $error("FWD reservation %0d above the buffer size", reserved_r);

  a_cmd_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> c_count_r < (CPTR_W + 1)'(FWD_CMDS) || o_done)
  else $error("FWD command queue overflow");

  a_beat_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r |-> b_count_r < (BPTR_W + 1)'(FWD_BEATS) || beat_take)
  else $error("FWD beat buffer overflow");

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_take |-> b_count_r != '0)
  else $error("FWD beat taken from an empty buffer");

  a_beats_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) RES_W'(b_count_r) <= reserved_r)
  else $error("FWD beats not covered by the reservation");
`endif

endmodule
