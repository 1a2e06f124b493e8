// Per-channel timing constraint counters

module bsl_timing
  import bsl_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // Commands issued this cycle
  input  issue_t      [1:0]             i_issue,
  input  issue_decode_t [1:0]           i_issue_decode,

  // Legality for the coming cycle, registered
  output rank_legal_t [MAX_RANKS-1:0]   o_legal,

  // Timing banks
  input  logic                          i_load_valid,
  input  timing_t                       i_load,
  input  logic                          i_freeze,
  input  logic                          i_swap,
  input  logic signed [2:0]             i_shift,
  output timing_t                       o_timing
);

  timing_t                              force_r;
  timing_t                              standby_r;
  rank_legal_t [NUM_RANKS-1:0]          rank_legal_nxt;
  phase_mask_t [NUM_RANKS-1:0]          read_legal_nxt;
  phase_mask_t [NUM_RANKS-1:0]          write_legal_nxt;
  rank_legal_t [MAX_RANKS-1:0]          legal_nxt;
  rank_legal_t [MAX_RANKS-1:0]          legal_r;

  // Timing banks, a load in the swap cycle going straight into force
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_r <= TIMING_DEFAULT;
      standby_r <= TIMING_DEFAULT;
    end else if (i_swap) begin
      force_r <= i_load_valid ? i_load : standby_r;
      standby_r <= force_r;
    end else if (i_load_valid) begin
      standby_r <= i_load;
    end
  end

  assign o_timing = force_r;

  // Bank and rank counters
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    bsl_timing_rank #(
      .RANK(r)
    ) u_rank (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_timing   (force_r),
      .i_issue_decode(i_issue_decode),
      .i_freeze   (i_freeze),
      .i_swap     (i_swap),
      .i_shift    (i_shift),
      .o_legal_nxt(rank_legal_nxt[r])
    );
  end

  // Column command spacing
  bsl_timing_channel #(
    .NUM_RANKS(NUM_RANKS)
  ) u_channel (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_timing         (force_r),
    .i_issue_decode   (i_issue_decode),
    .i_freeze         (i_freeze),
    .i_swap           (i_swap),
    .i_shift          (i_shift),
    .o_read_legal_nxt (read_legal_nxt),
    .o_write_legal_nxt(write_legal_nxt)
  );

  // Merge column spacing into the bank masks
  always_comb begin
    legal_nxt = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      legal_nxt[r] = rank_legal_nxt[r];
      for (int b = 0; b < NUM_BANKS; b++) begin
        legal_nxt[r].bank[b].rd16 &= read_legal_nxt[r];
        legal_nxt[r].bank[b].rd32 &= read_legal_nxt[r];
        legal_nxt[r].bank[b].wr16 &= write_legal_nxt[r];
        legal_nxt[r].bank[b].wr32 &= write_legal_nxt[r];
        legal_nxt[r].bank[b].mwr &= write_legal_nxt[r];
      end
      legal_nxt[r].mrr &= read_legal_nxt[r];
    end
  end

  // Register legality, everything legal out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      legal_r <= '0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        legal_r[r] <= '1;
      end
    end else begin
      legal_r <= legal_nxt;
    end
  end

  assign o_legal = legal_r;

`ifndef SYNTHESIS
  function automatic logic thermometer(input phase_mask_t mask);
    return ((mask << 1) & ~mask) == '0;
  endfunction

  function automatic logic rank_thermometer(input rank_legal_t legal);
    logic ok;
    ok = thermometer(legal.prea) && thermometer(legal.refab) && thermometer(legal.mrw) &&
        thermometer(legal.mrr) && thermometer(legal.sre) && thermometer(legal.srx) &&
        thermometer(legal.pde) && thermometer(legal.pdx) && thermometer(legal.zqstart) &&
        thermometer(legal.zqlatch);
    for (int b = 0; b < NUM_BANKS; b++) begin
      ok &= thermometer(legal.bank[b].act) && thermometer(legal.bank[b].rd16) &&
          thermometer(legal.bank[b].rd32) && thermometer(legal.bank[b].wr16) &&
          thermometer(legal.bank[b].wr32) && thermometer(legal.bank[b].mwr) &&
          thermometer(legal.bank[b].pre) && thermometer(legal.bank[b].refpb);
    end
    return ok;
  endfunction

  logic issue_any;
  assign issue_any = i_issue[0].valid || i_issue[1].valid;

  a_freeze_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_freeze |-> !issue_any)
  else $error("command issued while the timing counters are frozen");

  for (genvar s = 0; s < 2; s++) begin : g_decode_check
    a_decode_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_issue[s].valid ? (i_issue_decode[s] == decode_issue(i_issue[s]))
        : (i_issue_decode[s].cs == '0))
    else $error("issue slot %0d decoded apart from its command", s);
  end

  a_swap_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> (i_freeze || !issue_any))
  else $error("timing bank swapped while commands issue");

  for (genvar r = 0; r < MAX_RANKS; r++) begin : g_check
    a_thermometer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rank_thermometer(o_legal[r]))
    else $error("legal mask of rank %0d is not thermometer-shaped", r);
  end
`endif

endmodule
