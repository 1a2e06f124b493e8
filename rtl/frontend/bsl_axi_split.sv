// Burst splitter

module bsl_axi_split
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_axi_port_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter bit READ = 1'b0
) (
  input  logic      i_clk,
  input  logic      i_rst_n,
  input  addr_map_t i_amap,

  // Checked bursts
  input  logic      i_valid,
  output logic      o_ready,
  input  burst_t    i_burst,

  // Pieces, one per cycle
  output logic      o_valid,
  input  logic      i_ready,
  output split_t    o_piece,
  output logic      o_busy
);

  logic                     busy_r;
  logic                     first_r;
  logic [AXI_ID_W-1:0]      id_r;
  axi_resp_e                resp_r;
  logic [AXI_ADDR_W-1:0]    addr_r;
  logic [2:0]               size_r;
  axi_burst_e               burst_r;
  logic [BURST_BYTES_W-1:0] remain_r;
  logic [7:0]               wrap_mask_r;
  logic [AXI_LEN_W-1:0]     len_r;
  logic [6:0]               beat_bytes_r;
  logic [BLOCK_W-1:0]       align_mask_r;

  logic [6:0]               beat_bytes;
  logic [BLOCK_W-1:0]       offset_aligned;
  logic                     full_block;
  logic                     read_incr;
  logic                     read_fixed;
  logic                     len64;
  logic [6:0]               span;
  logic [6:0]               piece_bytes;
  logic                     last_piece;
  logic [PAGE_W-1:0]        step_sum;
  logic [AXI_ADDR_W-1:0]    addr_nxt;
  logic                     error;
  logic                     fire;
  logic                     load;

  assign beat_bytes = beat_bytes_r;
  assign offset_aligned = addr_r[BLOCK_W-1:0] & align_mask_r;
  assign error = (resp_r != RESP_OKAY);

  // Size the piece in aligned bytes. A read takes the rest of its block in
  // one INCR piece, and a FIXED read is one piece whose beat is replayed, so
  // that no read burst needs more pieces than it touches blocks.
  assign read_incr = READ && (burst_r == BURST_INCR);
  assign read_fixed = READ && (burst_r == BURST_FIXED);
  assign full_block = (burst_r != BURST_FIXED) && (addr_r[BLOCK_W-1:0] == '0) &&
                      (remain_r >= BURST_BYTES_W'(64)) &&
                      (burst_r == BURST_INCR || wrap_mask_r >= 8'd63);

  always_comb begin
    if (burst_r == BURST_FIXED) begin
      span = beat_bytes;
    end else if (read_incr) begin
      span = 7'd64 - 7'(offset_aligned);
    end else if (full_block) begin
      span = 7'd64;
    end else if (burst_r == BURST_WRAP && wrap_mask_r < 8'd31) begin
      span = 7'(wrap_mask_r) + 7'd1 - 7'(offset_aligned & wrap_mask_r[BLOCK_W-1:0]);
    end else begin
      span = 7'd32 - 7'(offset_aligned[4:0]);
    end
  end

  assign piece_bytes = (remain_r < BURST_BYTES_W'(span)) ? 7'(remain_r) : span;
  assign last_piece = error || read_fixed || (remain_r == BURST_BYTES_W'(piece_bytes));

  // A read piece that reaches into both halves of its block is 64 bytes
  assign len64 = read_incr ? (!offset_aligned[5] && (7'(offset_aligned) + piece_bytes > 7'd32)) :
                 full_block;

  // Step to the next piece
  assign step_sum = {addr_r[PAGE_W-1:BLOCK_W], offset_aligned} + PAGE_W'(piece_bytes);

  always_comb begin
    addr_nxt = addr_r;
    if (burst_r == BURST_INCR) begin
      addr_nxt[PAGE_W-1:0] = step_sum;
    end else if (burst_r == BURST_WRAP) begin
      addr_nxt[PAGE_W-1:0] = (addr_r[PAGE_W-1:0] & ~{4'd0, wrap_mask_r}) |
                             (step_sum & {4'd0, wrap_mask_r});
    end
  end

  // Describe the piece
  always_comb begin
    o_piece = '0;
    o_piece.error = error;
    o_piece.resp = resp_r;
    o_piece.id = id_r;
    o_piece.len64 = len64;
    o_piece.addr = {addr_r[AXI_ADDR_W-1:BLOCK_W], len64 ? 1'b0 : addr_r[5]};
    o_piece.chan = (NUM_CHANNELS > 1) && i_amap.two_channels && addr_bit(addr_r, i_amap.chan_pos);
    o_piece.start = addr_r[BLOCK_W-1:0];
    o_piece.size = size_r;
    o_piece.fixed = (burst_r == BURST_FIXED);
    o_piece.beats_m1 = error ? len_r : AXI_LEN_W'((8'(piece_bytes) >> size_r) - 8'd1);
    if (read_fixed) begin
      o_piece.beats_m1 = len_r;
    end
    o_piece.first = first_r;
    o_piece.last = last_piece;
  end

  assign o_valid = busy_r;
  assign o_busy = busy_r;
  assign fire = busy_r && i_ready;
  assign o_ready = !busy_r || (i_ready && last_piece);
  assign load = i_valid && o_ready;

  // Load a burst or advance the walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      first_r <= 1'b0;
    end else if (load) begin
      busy_r <= 1'b1;
      first_r <= 1'b1;
    end else if (fire) begin
      busy_r <= !last_piece;
      first_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      id_r <= i_burst.id;
      resp_r <= i_burst.resp;
      addr_r <= i_burst.addr;
      size_r <= i_burst.size;
      burst_r <= i_burst.burst;
      remain_r <= i_burst.bytes;
      wrap_mask_r <= i_burst.wrap_mask;
      len_r <= i_burst.len;
      beat_bytes_r <= 7'd1 << i_burst.size;
      align_mask_r <= ~BLOCK_W'((7'd1 << i_burst.size) - 7'd1);
    end else if (fire) begin
      addr_r <= addr_nxt;
      remain_r <= remain_r - BURST_BYTES_W'(piece_bytes);
    end
  end

`ifndef SYNTHESIS
  a_piece_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(o_piece))
  else $error("piece changed while waiting");

  a_piece_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !error |-> 7'(offset_aligned) + piece_bytes <= 7'd64)
  else $error("piece crosses a 64-byte block");

  a_piece_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !error |-> piece_bytes != '0)
  else $error("empty piece");
`endif

endmodule
