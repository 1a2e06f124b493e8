// Scheduler cover points

module bsl_sched_cover
  import bsl_pkg::*;
(
  input logic                                i_clk,
  input logic                                i_rst_n,
  input logic       [QUEUE_DEPTH-1:0]        i_q_valid,
  input q_entry_t   [QUEUE_DEPTH-1:0]        i_q_entry,
  input maint_req_t [NUM_MAINT-1:0]          i_maint_req,
  input dfi_cmd_t   [NUM_PHASES-1:0]         i_dfi_cmd
);

  // Command kinds by DFI phase
  covergroup cg_dfi_phase with function sample (cmd_e cmd, int phase);
    cp_cmd: coverpoint cmd {
      bins act = {CMD_ACT};
      bins rd = {CMD_RD};
      bins wr = {CMD_WR};
      bins mwr = {CMD_MWR};
      bins pre = {CMD_PRE};
      bins prea = {CMD_PREA};
      bins refab = {CMD_REFAB};
      bins refpb = {CMD_REFPB};
      bins mrw = {CMD_MRW};
      bins mrr = {CMD_MRR};
      bins sre = {CMD_SRE};
      bins srx = {CMD_SRX};
      bins pde = {CMD_PDE};
      bins pdx = {CMD_PDX};
      bins zqstart = {CMD_ZQSTART};
      bins zqlatch = {CMD_ZQLATCH};
    }
    cp_phase: coverpoint phase {
      bins phase[] = {[0:NUM_PHASES-1]};
    }
    cmd_x_phase: cross cp_cmd, cp_phase;
  endgroup

  cg_dfi_phase dfi_phase = new();

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (i_dfi_cmd[p].cmd != CMD_NOP) dfi_phase.sample(i_dfi_cmd[p].cmd, p);
      end
    end
  end

  // Per-bank refresh asked for on a bank with a queued audio entry
  maint_req_t refresh_req;
  logic       refpb_audio;

  assign refresh_req = i_maint_req[MAINT_REFRESH];

  always_comb begin
    refpb_audio = 1'b0;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      if (i_q_valid[q] && i_q_entry[q].audio && refresh_req.valid &&
          refresh_req.cmd == CMD_REFPB && refresh_req.bank == i_q_entry[q].bank &&
          refresh_req.cs[i_q_entry[q].rank]) begin
        refpb_audio = 1'b1;
      end
    end
  end

  corner_refpb_audio_bank: cover property (@(posedge i_clk) disable iff (!i_rst_n) refpb_audio);

endmodule

bind bsl_sched bsl_sched_cover u_sched_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_q_valid  (i_q_valid),
  .i_q_entry  (i_q_entry),
  .i_maint_req(i_maint_req),
  .i_dfi_cmd  (o_dfi_cmd)
);
