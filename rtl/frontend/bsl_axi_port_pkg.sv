// AXI port internal types

package bsl_axi_port_pkg;

  import bsl_pkg::*;
  import bsl_axi_pkg::*;

  // Address geometry
  localparam int BLOCK_W = 6;
  localparam int PAGE_W = 12;
  localparam int BURST_BYTES_W = PAGE_W + 1;
  localparam int PIECE_COUNT_W = AXI_LEN_W + 1;
  localparam int MAX_AXI_SIZE = 4;

  // Buffers
  localparam int ROWS_PER_SLOT = BEATS_PER_SLOT;
  localparam int WBUF_SLOTS = 16;
  localparam int WBUF_SLOT_W = $clog2(WBUF_SLOTS);
  localparam int WBUF_ROWS = WBUF_SLOTS * ROWS_PER_SLOT;
  localparam int MAX_WRITES = 16;
  localparam int WRITE_IDX_W = $clog2(MAX_WRITES);
  localparam int MAX_READ_ERRORS = 4;
  localparam int PIECE_FIFO_DEPTH = 4;
  localparam int PLAN_DEPTH = 4;
  localparam int R_OUT_DEPTH = 4;

  // Queue reserve threshold for a burst larger than the reserve
  localparam int RT_WAIT_PIECES = 4;

  // A burst after the address checks
  typedef struct packed {
    logic [AXI_ID_W-1:0]      id;
    logic [AXI_ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0]     len;
    logic [2:0]               size;
    axi_burst_e               burst;
    logic [BURST_BYTES_W-1:0] bytes;
    logic [7:0]               wrap_mask;
    axi_resp_e                resp;
    logic [PIECE_COUNT_W-1:0] pieces;
    logic [MAX_CHANNELS-1:0]  touch;
  } burst_t;

  // One piece of a burst, or one whole error burst
  typedef struct packed {
    logic                    error;
    axi_resp_e               resp;
    logic [AXI_ID_W-1:0]     id;
    logic [PIECE_ADDR_W-1:0] addr;
    logic                    len64;
    logic                    chan;
    logic [BLOCK_W-1:0]      start;
    logic [2:0]              size;
    logic                    fixed;
    logic [AXI_LEN_W-1:0]    beats_m1;
    logic                    first;
    logic                    last;
  } split_t;

  // A write piece whose data is complete
  typedef struct packed {
    logic [PIECE_ADDR_W-1:0] addr;
    logic                    len64;
    logic [1:0]              half_full;
    logic                    chan;
    logic [WBUF_SLOT_W-1:0]  slot;
    logic                    first;
    logic                    last;
    logic [WRITE_IDX_W-1:0]  write_idx;
  } wpiece_t;

  // Beat walk of one read piece, kept per read buffer slot
  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [BLOCK_W-1:0]   start;
    logic [2:0]           size;
    logic                 fixed;
    logic [AXI_LEN_W-1:0] beats_m1;
    logic                 len64;
    logic                 half;
    logic                 last;
  } rjob_t;

  // A read burst answered with an error
  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    axi_resp_e            resp;
    logic [AXI_LEN_W-1:0] beats_m1;
  } rerr_t;

  // Byte lanes of a beat at address addr of 2**size bytes
  function automatic logic [AXI_STRB_W-1:0] beat_lanes(logic [3:0] addr, logic [2:0] size);
    logic [4:0] first;
    logic [4:0] limit;
    logic [AXI_STRB_W-1:0] lanes;
    first = {1'b0, addr};
    limit = ({1'b0, addr} & ~((5'd1 << size) - 5'd1)) + (5'd1 << size);
    for (int i = 0; i < AXI_STRB_W; i++) begin
      lanes[i] = (5'(i) >= first) && (5'(i) < limit);
    end
    return lanes;
  endfunction

  // Address bit at a programmed position
  function automatic logic addr_bit(logic [AXI_ADDR_W-1:0] addr, logic [AMAP_POS_W-1:0] pos);
    return 1'(addr >> pos);
  endfunction

  // Pieces of the byte range lo..hi inside one 4 KB page
  function automatic logic [7:0] range_pieces(logic [PAGE_W-1:0] lo, logic [PAGE_W-1:0] hi);
    logic [7:0] count;
    if (lo[PAGE_W-1:BLOCK_W] == hi[PAGE_W-1:BLOCK_W]) begin
      if (lo[BLOCK_W-1:0] == '0 && hi[BLOCK_W-1:0] == '1) begin
        count = 8'd1;
      end else begin
        count = (lo[5] != hi[5]) ? 8'd2 : 8'd1;
      end
    end else begin
      count = 8'(hi[PAGE_W-1:BLOCK_W] - lo[PAGE_W-1:BLOCK_W]) - 8'd1;
      count = count + ((lo[BLOCK_W-1:0] == '0 || lo[5]) ? 8'd1 : 8'd2);
      count = count + ((hi[BLOCK_W-1:0] == '1 || !hi[5]) ? 8'd1 : 8'd2);
    end
    return count;
  endfunction

endpackage
