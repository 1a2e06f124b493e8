// Interrupts and error capture

module bsl_regs_errors
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_cfg_pkg::*;
  import bsl_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  index_t     i_index,
    input  reg_write_t i_write,
    output logic       o_hit,
    output logic       o_read_only,
    output word_t      o_rdata,

    // Events
    input  err_event_t [NUM_ERR-1:0] i_err,
    input  logic                     i_ref_fault,
    input  logic                     i_switch_done,
    input  logic                     i_init_done,
    output logic                     o_irq
);

  localparam int SOURCE_W = $clog2(NUM_ERR);
  localparam int CAPTURE_LSB = SOURCE_W + 1;
  localparam int ADDR_LOW_W = WORD_W;
  localparam int ADDR_HIGH_W = AXI_ADDR_W - ADDR_LOW_W;
  localparam logic [IRQ_W-1:0] IRQ_FIELDS = (IRQ_W'(1) << IRQ_SWITCH_DONE) |
      (IRQ_W'(1) << IRQ_INIT_DONE) | ((IRQ_W'(1) << NUM_ERR) - 1'b1);

  // Sources below the reference fault have interrupt bit e + 1, the
  // reference fault has bit 0 and later sources keep their own number
  function automatic int irq_bit(int source);
    if (source == ERR_REF_FAULT) begin
      return 0;
    end
    return (source < ERR_REF_FAULT) ? source + 1 : source;
  endfunction

  // Captures sit at 0x500 + 8 * source, address word first
  function automatic logic capture_hit(index_t index);
    return (index >> CAPTURE_LSB) == (word_index(ERR_BASE) >> CAPTURE_LSB) &&
        index[CAPTURE_LSB-1:1] < SOURCE_W'(NUM_ERR);
  endfunction

  function automatic word_t info_word(err_event_t event_data);
    word_t word;
    word = '0;
    word[0+:ADDR_HIGH_W] = event_data.addr[ADDR_LOW_W+:ADDR_HIGH_W];
    word[8+:PORT_W] = event_data.port;
    word[23:16] = event_data.info;
    return word;
  endfunction

  // Registers
  logic       [   IRQ_W-1:0] status_r;
  logic       [   IRQ_W-1:0] enable_r;
  err_event_t [ NUM_ERR-1:0] capture_r;
  logic                      fault_last_r;

  logic       [   IRQ_W-1:0] status_nxt;
  logic       [   IRQ_W-1:0] enable_nxt;
  err_event_t [ NUM_ERR-1:0] capture_nxt;

  // Select the read word
  logic       [SOURCE_W-1:0] read_source;
  err_event_t                read_capture;

  assign read_source = i_index[CAPTURE_LSB-1:1];

  always_comb begin
    read_capture = '0;
    for (int e = 0; e < NUM_ERR; e++) begin
      if (read_source == SOURCE_W'(e)) begin
        read_capture = capture_r[e];
      end
    end
  end

  always_comb begin
    o_hit = 1'b1;
    o_read_only = 1'b0;
    o_rdata = '0;
    if (i_index == ADDR_IRQ_STATUS) begin
      o_rdata = WORD_W'(status_r);
    end else if (i_index == ADDR_IRQ_ENABLE) begin
      o_rdata = WORD_W'(enable_r);
    end else if (capture_hit(i_index)) begin
      o_read_only = 1'b1;
      o_rdata = i_index[0] ? info_word(read_capture) : read_capture.addr[ADDR_LOW_W-1:0];
    end else begin
      o_hit = 1'b0;
    end
  end

  // Collect the events of this cycle
  logic [IRQ_W-1:0] irq_event;

  always_comb begin
    irq_event = '0;
    for (int e = 0; e < NUM_ERR; e++) begin
      irq_event[irq_bit(e)] = i_err[e].valid;
    end
    irq_event[irq_bit(ERR_REF_FAULT)] = i_err[ERR_REF_FAULT].valid ||
        (i_ref_fault && !fault_last_r);
    irq_event[IRQ_SWITCH_DONE] = i_switch_done;
    irq_event[IRQ_INIT_DONE] = i_init_done;
  end

  // Clear, enable and capture events
  logic [IRQ_W-1:0] clear;

  assign clear = (i_write.valid && i_write.index == ADDR_IRQ_STATUS) ?
      IRQ_W'(i_write.data & i_write.mask) : '0;

  always_comb begin
    enable_nxt = enable_r;
    if (i_write.valid && i_write.index == ADDR_IRQ_ENABLE) begin
      enable_nxt = IRQ_W'(merge(WORD_W'(enable_r), i_write.data, i_write.mask)) & IRQ_FIELDS;
    end

    // A new event wins over a clear in the same cycle
    status_nxt  = (status_r & ~clear) | irq_event;

    // Keep the first event of each source until its bit is cleared
    capture_nxt = capture_r;
    for (int e = 0; e < NUM_ERR; e++) begin
      if (i_err[e].valid && (!status_r[irq_bit(e)] || clear[irq_bit(e)])) begin
        capture_nxt[e] = i_err[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
      enable_r <= '0;
      capture_r <= '0;
      fault_last_r <= 1'b0;
    end else begin
      status_r <= status_nxt;
      enable_r <= enable_nxt;
      capture_r <= capture_nxt;
      fault_last_r <= i_ref_fault;
    end
  end

  assign o_irq = |(status_r & enable_r);

`ifndef SYNTHESIS
  // A capture holds while its status bit is set
  for (genvar e = 0; e < NUM_ERR; e++) begin : g_capture_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) status_r[irq_bit(
        e
    )] && !clear[irq_bit(
        e
    )] |=> $stable(
        capture_r[e]
    ))
    else $error("capture of source %0d changed while held", e);
  end

  // Every event sets its bit
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (status_nxt & irq_event) == irq_event)
  else $error("interrupt event lost");
`endif

endmodule
