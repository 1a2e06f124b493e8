// Error and interrupt cover points

module bsl_errors_cover
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
(
  input logic                     i_clk,
  input logic                     i_rst_n,
  input err_event_t [NUM_ERR-1:0] i_err,
  input logic                     i_ref_fault,
  input logic                     o_irq
);

  // Sources whose event raised the interrupt line
  covergroup cg_error_irq with function sample (int source);
    cp_source: coverpoint source {
      bins decerr = {ERR_DECERR};
      bins slverr = {ERR_SLVERR};
      bins init_timeout = {ERR_INIT_TIMEOUT};
      bins train_fail = {ERR_TRAIN_FAIL};
      bins phy = {ERR_PHY};
      bins handshake = {ERR_HANDSHAKE};
      bins temp_range = {ERR_TEMP_RANGE};
      bins temp_miss = {ERR_TEMP_MISS};
      bins window = {ERR_WINDOW};
      bins ref_fault = {ERR_REF_FAULT};
    }
  endgroup

  cg_error_irq error_irq = new();

  logic [NUM_ERR-1:0] event_now;
  logic [NUM_ERR-1:0] event_r;
  logic [NUM_ERR-1:0] event_rr;
  logic               fault_r;
  logic               irq_r;

  always_comb begin
    for (int e = 0; e < NUM_ERR; e++) event_now[e] = i_err[e].valid;
    event_now[ERR_REF_FAULT] = i_err[ERR_REF_FAULT].valid || (i_ref_fault && !fault_r);
  end

  // Credit a rising interrupt to each event of the two cycles before it
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
      event_rr <= '0;
      fault_r <= 1'b0;
      irq_r <= 1'b0;
    end else begin
      for (int e = 0; e < NUM_ERR; e++) begin
        if ((event_r[e] || event_rr[e]) && o_irq && !irq_r) error_irq.sample(e);
      end
      event_r <= event_now;
      event_rr <= event_r;
      fault_r <= i_ref_fault;
      irq_r <= o_irq;
    end
  end

endmodule

bind bsl_regs_errors bsl_errors_cover u_errors_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_err      (i_err),
  .i_ref_fault(i_ref_fault),
  .o_irq      (o_irq)
);
