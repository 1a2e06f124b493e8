// AXI port statistics and error events

module bsl_axi_stat
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_axi_port_pkg::*;
  import bsl_cfg_pkg::*;
#(
  parameter int PORT_ID = 0
) (
  input  logic       i_clk,
  input  logic       i_rst_n,

  // AXI handshakes
  input  logic       i_ar_valid,
  input  logic       i_ar_ready,
  input  axi_ax_t    i_ar,
  input  logic       i_aw_valid,
  input  logic       i_aw_ready,
  input  axi_ax_t    i_aw,
  input  logic       i_r_valid,
  input  logic       i_r_ready,
  input  logic       i_r_last,
  input  logic       i_b_valid,
  input  logic       i_b_ready,
  output logic       o_rd_full,
  output logic       o_wr_full,

  // Checked bursts leaving the address stages
  input  logic       i_rd_take,
  input  burst_t     i_rd_burst,
  input  logic       i_wr_take,
  input  burst_t     i_wr_burst,
  output logic       o_rd_err_stall,

  // Counters and errors
  output port_stat_t o_stat,
  output err_event_t o_err_decerr,
  output err_event_t o_err_slverr
);

  localparam int STAT_DEPTH = 32;
  localparam int STAT_IDX_W = $clog2(STAT_DEPTH);
  localparam int NUM_DIRS = 2;
  localparam int DIR_READ = 0;
  localparam int DIR_WRITE = 1;

  logic      [STAT_LAT_W-1:0]                   stamp_r;
  logic      [NUM_DIRS-1:0]                     stat_push;
  logic      [NUM_DIRS-1:0]                     stat_pop;
  logic      [NUM_DIRS-1:0]                     stat_full;
  logic      [NUM_DIRS-1:0]                     stat_empty;
  logic      [NUM_DIRS-1:0][STAT_BYTES_W-1:0]   stat_bytes_in;
  logic      [NUM_DIRS-1:0][STAT_LAT_W-1:0]     stat_latency;
  logic      [NUM_DIRS-1:0][STAT_BYTES_W-1:0]   stat_bytes;
  logic                                         rd_err_take;
  logic                                         wr_err_take;
  logic                                         err_valid_r;
  axi_resp_e                                    err_resp_r;
  logic      [AXI_ADDR_W-1:0]                   err_addr_r;
  logic      [AXI_ID_W-1:0]                     err_id_r;

  // Count cycles for the latency stamps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_r <= '0;
    end else begin
      stamp_r <= stamp_r + 1'b1;
    end
  end

  // Size each burst at its address handshake
  function automatic logic [STAT_BYTES_W-1:0] burst_bytes(axi_ax_t ax);
    logic [AXI_LEN_W+7:0] bytes;
    bytes = (AXI_LEN_W + 8)'({1'b0, ax.len} + 9'd1) << ax.size;
    return (bytes >= (AXI_LEN_W + 8)'(1 << STAT_BYTES_W)) ? '1 : STAT_BYTES_W'(bytes);
  endfunction

  assign stat_push[DIR_READ] = i_ar_valid && i_ar_ready;
  assign stat_push[DIR_WRITE] = i_aw_valid && i_aw_ready;
  assign stat_pop[DIR_READ] = i_r_valid && i_r_ready && i_r_last;
  assign stat_pop[DIR_WRITE] = i_b_valid && i_b_ready;
  assign stat_bytes_in[DIR_READ] = burst_bytes(i_ar);
  assign stat_bytes_in[DIR_WRITE] = burst_bytes(i_aw);

  assign o_rd_full = stat_full[DIR_READ];
  assign o_wr_full = stat_full[DIR_WRITE];

  // Stamp every burst in flight, in request order. The stamp counter wraps,
  // so each entry also counts the wraps it has seen, up to two, and a
  // latency of a whole wrap or more saturates. Every entry ages in place on
  // a wrap, which is why the stamps sit here and not in bsl_axi_fifo.
  for (genvar d = 0; d < NUM_DIRS; d++) begin : g_stat
    logic [STAT_LAT_W-1:0]   stamps_r [STAT_DEPTH];
    logic [1:0]              wraps_r [STAT_DEPTH];
    logic [STAT_BYTES_W-1:0] bytes_r [STAT_DEPTH];
    logic [STAT_IDX_W-1:0]   wr_ptr_r;
    logic [STAT_IDX_W-1:0]   rd_ptr_r;
    logic [STAT_IDX_W:0]     count_r;
    logic                    wrap_now;
    logic                    write_r;
    logic [STAT_IDX_W-1:0]   write_idx_r;
    logic [STAT_LAT_W-1:0]   write_stamp_r;
    logic [STAT_BYTES_W-1:0] write_bytes_r;
    logic                    write_wrap_r;
    logic [STAT_LAT_W-1:0]   head_stamp;
    logic [1:0]              head_wraps;

    assign wrap_now = (stamp_r == '1);
    assign stat_full[d] = (count_r == (STAT_IDX_W + 1)'(STAT_DEPTH));
    assign stat_empty[d] = (count_r == '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
        count_r <= '0;
      end else begin
        if (stat_push[d]) begin
          wr_ptr_r <= wr_ptr_r + 1'b1;
        end
        if (stat_pop[d]) begin
          rd_ptr_r <= rd_ptr_r + 1'b1;
        end
        count_r <= count_r + (STAT_IDX_W + 1)'(stat_push[d]) - (STAT_IDX_W + 1)'(stat_pop[d]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int i = 0; i < STAT_DEPTH; i++) begin
          wraps_r[i] <= '0;
        end
      end else begin
        if (wrap_now) begin
          for (int i = 0; i < STAT_DEPTH; i++) begin
            wraps_r[i] <= (wraps_r[i] == 2'd2) ? 2'd2 : wraps_r[i] + 2'd1;
          end
        end
        if (write_r) begin
          wraps_r[write_idx_r] <= 2'(write_wrap_r) + 2'(wrap_now);
        end
      end
    end

    // Write each entry a cycle after its handshake. The ready behind the
    // handshake depends on the reset, whose late arrival after the clock
    // tree would otherwise reach every entry's enable. No burst completes
    // in the cycle after its address handshake, so the head is never read
    // before it is written.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_r <= 1'b0;
      end else begin
        write_r <= stat_push[d];
      end
    end

    always_ff @(posedge i_clk) begin
      write_idx_r <= wr_ptr_r;
      write_stamp_r <= stamp_r;
      write_bytes_r <= stat_bytes_in[d];
      write_wrap_r <= wrap_now;
    end

    always_ff @(posedge i_clk) begin
      if (write_r) begin
        stamps_r[write_idx_r] <= write_stamp_r;
        bytes_r[write_idx_r] <= write_bytes_r;
      end
    end

    // Latency of the oldest burst
    assign head_stamp = stamps_r[rd_ptr_r];
    assign head_wraps = wraps_r[rd_ptr_r];
    assign stat_latency[d] = (head_wraps == 2'd0 || (head_wraps == 2'd1 && stamp_r < head_stamp))
                             ? stamp_r - head_stamp : '1;
    assign stat_bytes[d] = bytes_r[rd_ptr_r];
  end

  always_comb begin
    o_stat = '0;
    o_stat.rd_done = stat_pop[DIR_READ];
    o_stat.rd_latency = stat_latency[DIR_READ];
    o_stat.rd_bytes = stat_bytes[DIR_READ];
    o_stat.wr_done = stat_pop[DIR_WRITE];
    o_stat.wr_latency = stat_latency[DIR_WRITE];
    o_stat.wr_bytes = stat_bytes[DIR_WRITE];
  end

  // Report refused bursts. A read error waits a cycle when a write error is
  // taken, so that one event register serves both.
  assign rd_err_take = i_rd_take && (i_rd_burst.resp != RESP_OKAY);
  assign wr_err_take = i_wr_take && (i_wr_burst.resp != RESP_OKAY);
  assign o_rd_err_stall = (i_rd_burst.resp != RESP_OKAY) && wr_err_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= rd_err_take || wr_err_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_err_take) begin
      err_resp_r <= i_rd_burst.resp;
      err_addr_r <= i_rd_burst.addr;
      err_id_r <= i_rd_burst.id;
    end else if (wr_err_take) begin
      err_resp_r <= i_wr_burst.resp;
      err_addr_r <= i_wr_burst.addr;
      err_id_r <= i_wr_burst.id;
    end
  end

  always_comb begin
    o_err_decerr = '0;
    o_err_decerr.valid = err_valid_r && (err_resp_r == RESP_DECERR);
    o_err_decerr.port = PORT_W'(PORT_ID);
    o_err_decerr.addr = err_addr_r;
    o_err_decerr.info = 8'(err_id_r);
    o_err_slverr = o_err_decerr;
    o_err_slverr.valid = err_valid_r && (err_resp_r == RESP_SLVERR);
  end

`ifndef SYNTHESIS
  for (genvar d = 0; d < NUM_DIRS; d++) begin : g_check
    a_stat_pop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stat_pop[d] |-> !stat_empty[d])
    else $error("burst completed with none in flight");

    a_stat_push :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stat_push[d] |-> !stat_full[d])
    else $error("burst accepted with the stamp FIFO full");

    a_stat_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (g_stat[d].write_r && (g_stat[d].write_idx_r == g_stat[d].rd_ptr_r))
                     |-> !stat_pop[d])
    else $error("burst completed before its stamp was written");
  end

  a_one_error_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_err_take && wr_err_take))
  else $error("read and write error taken in one cycle");
`endif

endmodule
