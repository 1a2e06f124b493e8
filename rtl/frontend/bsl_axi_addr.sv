// AXI address stage

module bsl_axi_addr
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_axi_port_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter bit READ = 1'b0
) (
  input  logic      i_clk,
  input  logic      i_rst_n,
  input  logic      i_run,
  input  addr_map_t i_amap,
  input  logic      i_fail,

  // AXI address channel
  input  logic      i_ax_valid,
  output logic      o_ax_ready,
  input  axi_ax_t   i_ax,

  // Checked burst
  output logic      o_valid,
  input  logic      i_ready,
  output burst_t    o_burst
);

  localparam int AX_W = $bits(axi_ax_t) + 1;
  localparam int INPUT_DEPTH = 2;

  logic                     in_empty;
  logic                     in_full;
  logic                     in_pop;
  logic [1:0]               in_count;
  logic [AX_W-1:0]          in_data;
  axi_ax_t                  ax;
  logic                     ax_fail;
  logic                     burst_valid_r;
  burst_t                   burst_r;
  burst_t                   burst_nxt;

  logic                     two_channels;
  logic [5:0]               capacity_pos;
  logic                     out_of_range;
  logic                     bad_wrap_len;
  logic                     crosses_page;
  logic [BURST_BYTES_W-1:0] bytes;
  logic [AXI_ADDR_W-1:0]    addr_aligned;
  logic [BURST_BYTES_W-1:0] end_offset;
  logic [PAGE_W-1:0]        last_byte;
  logic [PAGE_W-1:0]        wrap_base;
  logic [PAGE_W-1:0]        wrap_top;
  logic [PAGE_W-1:0]        span_lo;
  logic [PAGE_W-1:0]        span_hi;
  logic [PAGE_W-1:0]        span_diff;
  logic                     both_channels;
  logic                     first_channel;

  // Hold two bursts at the input
  bsl_axi_fifo #(
    .DEPTH(INPUT_DEPTH),
    .WIDTH(AX_W)
  ) u_input (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_ax_valid && o_ax_ready),
    .i_data ({i_fail, i_ax}),
    .i_pop  (in_pop),
    .o_data (in_data),
    .o_empty(in_empty),
    .o_full (in_full),
    .o_count(in_count)
  );

  assign o_ax_ready = i_run && i_rst_n && !in_full;
  // Take the failure flag with the address, so that every burst accepted
  // from the failure on is refused and none accepted before it is
  assign {ax_fail, ax} = in_data;

  // The level is seen through the full flag
  logic unused_level;
  assign unused_level = ^in_count;
  assign in_pop = !in_empty && (!burst_valid_r || i_ready);

  // Size the burst and align its start
  assign two_channels = (NUM_CHANNELS > 1) && i_amap.two_channels;
  assign bytes = BURST_BYTES_W'({1'b0, ax.len} + 9'd1) << ax.size;
  assign addr_aligned = ax.addr & ~(AXI_ADDR_W'((1 << ax.size) - 1));
  assign end_offset = {1'b0, addr_aligned[PAGE_W-1:0]} + bytes;
  assign last_byte = end_offset[PAGE_W-1:0] - 1'b1;

  // Check for errors
  always_comb begin
    capacity_pos = 6'(5 + 6 + 3 + row_bits(i_amap.density));
    capacity_pos = capacity_pos + 6'(i_amap.two_ranks) + 6'(two_channels);
  end

  assign out_of_range = (capacity_pos < 6'(AXI_ADDR_W)) && ((ax.addr >> capacity_pos) != '0);
  assign bad_wrap_len = (ax.burst == BURST_WRAP) && !(ax.len inside {8'd1, 8'd3, 8'd7, 8'd15});
  assign crosses_page = (ax.burst == BURST_INCR) && (end_offset > BURST_BYTES_W'(1 << PAGE_W));

  // Find the wrap container
  assign wrap_base = addr_aligned[PAGE_W-1:0] & ~{4'd0, bytes[7:0] - 8'd1};
  assign wrap_top = wrap_base | {4'd0, bytes[7:0] - 8'd1};

  // Find the channels touched
  always_comb begin
    span_lo = ax.addr[PAGE_W-1:0];
    span_hi = last_byte;
    if (ax.burst == BURST_WRAP) begin
      span_lo = wrap_base;
      span_hi = wrap_top;
    end else if (ax.burst == BURST_FIXED) begin
      span_hi = ax.addr[PAGE_W-1:0];
    end
  end

  assign span_diff = span_lo ^ span_hi;
  assign both_channels = two_channels && (i_amap.chan_pos < 6'(PAGE_W)) &&
                         ((span_diff >> i_amap.chan_pos) != '0);
  assign first_channel = two_channels && addr_bit(ax.addr, i_amap.chan_pos);

  // Build the checked burst
  always_comb begin
    burst_nxt = '0;
    burst_nxt.id = ax.id;
    burst_nxt.addr = (ax.burst == BURST_WRAP) ? addr_aligned : ax.addr;
    burst_nxt.len = ax.len;
    burst_nxt.size = ax.size;
    burst_nxt.burst = ax.burst;
    burst_nxt.bytes = bytes;
    burst_nxt.wrap_mask = bytes[7:0] - 8'd1;

    if (ax_fail) begin
      burst_nxt.resp = RESP_SLVERR;
    end else if (out_of_range) begin
      burst_nxt.resp = RESP_DECERR;
    end else if (ax.size > 3'(MAX_AXI_SIZE) || ax.burst == BURST_RSVD || bad_wrap_len ||
                 crosses_page) begin
      burst_nxt.resp = RESP_SLVERR;
    end else begin
      burst_nxt.resp = RESP_OKAY;
    end

    // A read piece covers what the burst touches of one block
    case (ax.burst)
      BURST_FIXED: burst_nxt.pieces = READ ? PIECE_COUNT_W'(1) : PIECE_COUNT_W'(ax.len) + 1'b1;
      BURST_WRAP: begin
        burst_nxt.pieces = PIECE_COUNT_W'(range_pieces(addr_aligned[PAGE_W-1:0], wrap_top));
        if (addr_aligned[PAGE_W-1:0] != wrap_base) begin
          burst_nxt.pieces = burst_nxt.pieces +
              PIECE_COUNT_W'(range_pieces(wrap_base, addr_aligned[PAGE_W-1:0] - 1'b1));
        end
      end
      default: begin
        if (READ) begin
          burst_nxt.pieces = PIECE_COUNT_W'(last_byte[PAGE_W-1:BLOCK_W]) -
                             PIECE_COUNT_W'(ax.addr[PAGE_W-1:BLOCK_W]) + 1'b1;
        end else begin
          burst_nxt.pieces = PIECE_COUNT_W'(range_pieces(ax.addr[PAGE_W-1:0], last_byte));
        end
      end
    endcase

    if (both_channels) begin
      burst_nxt.touch = '1;
    end else begin
      burst_nxt.touch = MAX_CHANNELS'(1) << first_channel;
    end

    if (burst_nxt.resp != RESP_OKAY) begin
      burst_nxt.pieces = '0;
      burst_nxt.touch = '0;
    end
  end

  // Register the checked burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_valid_r <= 1'b0;
    end else if (!burst_valid_r || i_ready) begin
      burst_valid_r <= !in_empty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_pop) begin
      burst_r <= burst_nxt;
    end
  end

  assign o_valid = burst_valid_r;
  assign o_burst = burst_r;

`ifndef SYNTHESIS
  a_ax_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ax_valid && !o_ax_ready |=> i_ax_valid && $stable(i_ax))
  else $error("address channel changed while waiting");

  a_burst_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(o_burst))
  else $error("checked burst changed while waiting");

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ax_ready)
  else $error("address ready in reset");
`endif

endmodule
