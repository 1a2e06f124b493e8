// Per-port latency and bandwidth counters

module bsl_regs_counters
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_regs_pkg::*;
#(
    parameter int NUM_PORTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  index_t     i_index,
    input  reg_write_t i_write,
    output logic       o_hit,
    output logic       o_read_only,
    output word_t      o_rdata,

    // Completed bursts
    input port_stat_t [NUM_PORTS-1:0] i_port_stat
);

  localparam int NUM_DIRECTIONS = 2;
  localparam int DIRECTION_W = 1;
  localparam int BLOCK_WORD_W = 3;
  localparam int BLOCK_WORDS = 6;
  localparam int PAGE_LSB = BLOCK_WORD_W + DIRECTION_W + PORT_W;
  localparam int SATURATED_LSB = 8;
  localparam int START_BIT = 0;
  localparam int STOP_BIT = 1;
  localparam int SNAPSHOT_BIT = 2;

  // Add one completed burst, saturating every sum. A counter that reaches its
  // largest value sets the flag, and so does a burst whose own byte count the
  // port clamped, because either value can hide lost counts.
  function automatic port_count_t count_burst(port_count_t count, logic [STAT_LAT_W-1:0] latency,
                                              logic [STAT_BYTES_W-1:0] bytes);
    port_count_t result;
    logic [CNT_BURSTS_W:0] bursts;
    logic [CNT_BYTES_W:0] byte_sum;
    logic [CNT_LAT_SUM_W:0] latency_sum;
    bursts = {1'b0, count.bursts} + 1'b1;
    byte_sum = {1'b0, count.bytes} + (CNT_BYTES_W + 1)'(bytes);
    latency_sum = {1'b0, count.latency_sum} + (CNT_LAT_SUM_W + 1)'(latency);
    result.bursts = bursts[CNT_BURSTS_W] ? '1 : bursts[CNT_BURSTS_W-1:0];
    result.bytes = byte_sum[CNT_BYTES_W] ? '1 : byte_sum[CNT_BYTES_W-1:0];
    result.latency_sum = latency_sum[CNT_LAT_SUM_W] ? '1 : latency_sum[CNT_LAT_SUM_W-1:0];
    result.latency_max = (CNT_LAT_MAX_W'(latency) > count.latency_max) ?
        CNT_LAT_MAX_W'(latency) : count.latency_max;
    result.saturated = count.saturated || (&result.bursts) || (&result.bytes) ||
        (&result.latency_sum) || (&result.latency_max) || (&bytes);
    return result;
  endfunction

  function automatic word_t count_word(port_count_t count, logic [BLOCK_WORD_W-1:0] word);
    case (word)
      3'd0: return count.bursts;
      3'd1: return count.bytes[WORD_W-1:0];
      3'd2: return WORD_W'(count.bytes[CNT_BYTES_W-1:WORD_W]);
      3'd3: return count.latency_sum[WORD_W-1:0];
      3'd4: return WORD_W'(count.latency_sum[CNT_LAT_SUM_W-1:WORD_W]);
      3'd5: return WORD_W'(count.latency_max);
      default: return '0;
    endcase
  endfunction

  // Registers
  port_count_t [NUM_PORTS-1:0][NUM_DIRECTIONS-1:0] live_r;
  port_count_t [NUM_PORTS-1:0][NUM_DIRECTIONS-1:0] snapshot_r;
  logic                                            running_r;

  port_count_t [NUM_PORTS-1:0][NUM_DIRECTIONS-1:0] live_nxt;
  port_count_t [NUM_PORTS-1:0][NUM_DIRECTIONS-1:0] snapshot_nxt;
  logic                                            running_nxt;

  // Decode the commands
  word_t                                           written;
  logic                                            start;
  logic                                            stop;
  logic                                            snapshot;

  assign written = i_write.data & i_write.mask;
  assign start = i_write.valid && i_write.index == ADDR_CNT_CTRL && written[START_BIT];
  assign stop = i_write.valid && i_write.index == ADDR_CNT_CTRL && written[STOP_BIT];
  assign snapshot = i_write.valid && i_write.index == ADDR_CNT_CTRL && written[SNAPSHOT_BIT];

  // Count bursts inside the window
  always_comb begin
    running_nxt = running_r;
    if (start) begin
      running_nxt = 1'b1;
    end
    if (stop) begin
      running_nxt = 1'b0;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      port_count_t [NUM_DIRECTIONS-1:0] base;
      base = start ? '0 : live_r[p];
      live_nxt[p] = base;
      if (running_nxt) begin
        if (i_port_stat[p].rd_done) begin
          live_nxt[p][0] = count_burst(base[0], i_port_stat[p].rd_latency, i_port_stat[p].rd_bytes);
        end
        if (i_port_stat[p].wr_done) begin
          live_nxt[p][1] = count_burst(base[1], i_port_stat[p].wr_latency, i_port_stat[p].wr_bytes);
        end
      end
    end

    snapshot_nxt = snapshot ? live_r : snapshot_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      snapshot_r <= '0;
      running_r <= 1'b0;
    end else begin
      live_r <= live_nxt;
      snapshot_r <= snapshot_nxt;
      running_r <= running_nxt;
    end
  end

  // Select the read word
  logic  [      PORT_W-1:0] read_port;
  logic  [ DIRECTION_W-1:0] read_direction;
  logic  [BLOCK_WORD_W-1:0] read_word;
  logic                     block_hit;
  word_t                    status_word;

  assign read_port = i_index[BLOCK_WORD_W+DIRECTION_W+:PORT_W];
  assign read_direction = i_index[BLOCK_WORD_W+:DIRECTION_W];
  assign read_word = i_index[BLOCK_WORD_W-1:0];
  assign block_hit = (i_index >> PAGE_LSB) == (word_index(
      CNT_BASE
  ) >> PAGE_LSB) && read_word < BLOCK_WORD_W'(BLOCK_WORDS);

  always_comb begin
    status_word = '0;
    status_word[0] = running_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int d = 0; d < NUM_DIRECTIONS; d++) begin
        status_word[SATURATED_LSB+NUM_DIRECTIONS*p+d] = snapshot_r[p][d].saturated;
      end
    end
  end

  always_comb begin
    o_hit = 1'b1;
    o_read_only = 1'b0;
    o_rdata = '0;
    if (i_index == ADDR_CNT_CTRL) begin
      o_rdata = '0;
    end else if (i_index == ADDR_CNT_STATUS) begin
      o_read_only = 1'b1;
      o_rdata = status_word;
    end else if (block_hit) begin
      o_read_only = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (read_port == PORT_W'(p)) begin
          o_rdata = count_word(snapshot_r[p][read_direction], read_word);
        end
      end
    end else begin
      o_hit = 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Counters move only inside a window
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !running_r && !start |=> $stable(live_r))
  else $error("counters moved outside a window");

  // The snapshot changes only on its command
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !snapshot |=> $stable(snapshot_r))
  else $error("snapshot changed without a command");
`endif

endmodule
