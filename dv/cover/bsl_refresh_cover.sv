// Refresh cover points

module bsl_refresh_cover
  import bsl_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input maint_req_t o_req,
  input logic       i_ack
);

  // Refresh commands by the class they issued at
  covergroup cg_refresh_class with function sample (cmd_e cmd, maint_prio_e prio);
    cp_cmd: coverpoint cmd {
      bins refab = {CMD_REFAB};
      bins refpb = {CMD_REFPB};
    }
    cp_class: coverpoint prio {
      bins background = {MPRI_BACKGROUND};
      bins postponed = {MPRI_POSTPONED};
      bins drain = {MPRI_DRAIN};
      bins limit = {MPRI_LIMIT};
    }
    cmd_x_class: cross cp_cmd, cp_class;
  endgroup

  cg_refresh_class refresh_class = new();

  always @(posedge i_clk) begin
    if (i_rst_n && o_req.valid && i_ack && o_req.cmd inside {CMD_REFAB, CMD_REFPB}) begin
      refresh_class.sample(o_req.cmd, o_req.prio);
    end
  end

endmodule

bind bsl_refresh bsl_refresh_cover u_refresh_cover (
  .i_clk  (i_clk),
  .i_rst_n(i_rst_n),
  .o_req  (o_req),
  .i_ack  (i_ack)
);
