// Behavioral timing unit for the scheduler testbench

module tb_sched_timing_stub
  import bsl_pkg::*;
  import tb_sched_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  timing_t                     i_timing,
  input  issue_t      [1:0]           i_issue,
  output rank_legal_t [MAX_RANKS-1:0] o_legal
);

  history past;
  longint cycle;

  function automatic phase_mask_t mask(cmd_e cmd, int r, int b);
    dfi_cmd_t    c;
    longint      e;
    phase_mask_t m;
    c = '0;
    c.cmd = cmd;
    c.cs = MAX_RANKS'(1) << r;
    c.bank = BANK_W'(b);
    // CA occupancy is the scheduler's, so leave it out
    e = NEVER;
    for (int rr = 0; rr < NUM_RANKS; rr++) begin
      if (c.cs[rr]) begin
        longint er;
        er = past.scan(cmd, rr, b, 0, 1'b0);
        if (er > e) e = er;
      end
    end
    for (int q = 0; q < NUM_PHASES; q++) begin
      m[q] = (4 * cycle + q) >= e;
    end
    return m;
  endfunction

  // Record decisions and recompute legality for the coming cycle
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      past = new(i_timing, NUM_RANKS);
      cycle = 0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (i_issue[s].valid) begin
          for (int r = 0; r < NUM_RANKS; r++) begin
            if (i_issue[s].cmd.cs[r]) begin
              past.record(i_issue[s].cmd.cmd, r, int'(i_issue[s].cmd.bank), i_issue[s].cmd.bl32,
                          4 * cycle + longint'(i_issue[s].phase));
            end
          end
        end
      end
      cycle = cycle + 1;
    end
    o_legal <= '0;
    if (past != null) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          o_legal[r].bank[b].act <= mask(CMD_ACT, r, b);
          o_legal[r].bank[b].rd16 <= mask(CMD_RD, r, b);
          o_legal[r].bank[b].rd32 <= mask(CMD_RD, r, b);
          o_legal[r].bank[b].wr16 <= mask(CMD_WR, r, b);
          o_legal[r].bank[b].wr32 <= mask(CMD_WR, r, b);
          o_legal[r].bank[b].mwr <= mask(CMD_MWR, r, b);
          o_legal[r].bank[b].pre <= mask(CMD_PRE, r, b);
          o_legal[r].bank[b].refpb <= mask(CMD_REFPB, r, b);
        end
        o_legal[r].prea <= mask(CMD_PREA, r, 0);
        o_legal[r].refab <= mask(CMD_REFAB, r, 0);
        o_legal[r].mrw <= mask(CMD_MRW, r, 0);
        o_legal[r].mrr <= mask(CMD_MRR, r, 0);
        o_legal[r].sre <= mask(CMD_SRE, r, 0);
        o_legal[r].srx <= mask(CMD_SRX, r, 0);
        o_legal[r].pde <= mask(CMD_PDE, r, 0);
        o_legal[r].pdx <= mask(CMD_PDX, r, 0);
        o_legal[r].zqstart <= mask(CMD_ZQSTART, r, 0);
        o_legal[r].zqlatch <= mask(CMD_ZQLATCH, r, 0);
      end
    end
  end

endmodule
