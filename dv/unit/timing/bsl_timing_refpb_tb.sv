// Per-bank refresh spacing testbench

module bsl_timing_refpb_tb;

  import bsl_pkg::*;

  localparam int NUM_RANKS = 2;
  localparam int FIRST_BANK = 2;
  localparam int OTHER_BANK = 5;
  localparam int WATCH_CYCLES = 80;
  localparam int NUM_CASES = 4;

  typedef struct {
    int pbr2pbr;
    int rfcpb;
    int rrd;
  } case_t;

  logic                        clk;
  logic                        rst_n;
  issue_t      [1:0]           issue;
  issue_decode_t [1:0]         issue_decode;
  rank_legal_t [MAX_RANKS-1:0] legal;
  logic                        load_valid;
  timing_t                     load;
  logic                        freeze;
  logic                        swap;
  logic signed [2:0]           shift;
  timing_t                     timing;

  // Decode the slots as the scheduler does
  assign issue_decode[0] = decode_issue(issue[0]);
  assign issue_decode[1] = decode_issue(issue[1]);

  bsl_timing #(
    .NUM_RANKS(NUM_RANKS)
  ) u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_issue     (issue),
    .i_issue_decode(issue_decode),
    .o_legal     (legal),
    .i_load_valid(load_valid),
    .i_load      (load),
    .i_freeze    (freeze),
    .i_swap      (swap),
    .i_shift     (shift),
    .o_timing    (timing)
  );

  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  string test_name;
  int    errors;
  int    checks;
  case_t cases[NUM_CASES];

  // Every field at its smallest value except the ones under test
  function automatic timing_t make_set(case_t c);
    timing_t t;
    t = '0;
    t.rcd = T_RCD_W'(T_MIN);
    t.rppb = T_RP_W'(T_MIN);
    t.rpab = T_RP_W'(T_MIN);
    t.ras = T_RAS_W'(T_MIN);
    t.rc = T_RC_W'(T_MIN);
    t.rrd = T_RRD_W'(c.rrd);
    t.faw = T_FAW_W'(T_MIN);
    t.ccd = T_CCD_W'(T_MIN);
    t.ccdmw = T_CCDMW_W'(T_MIN);
    t.rtp = T_RTP_W'(T_MIN);
    t.wr = T_WR_W'(T_MIN);
    t.wtr = T_WTR_W'(T_MIN);
    t.rtw = T_RTW_W'(T_MIN);
    t.rd_rd_rank = T_RANK_W'(T_MIN);
    t.wr_wr_rank = T_RANK_W'(T_MIN);
    t.wr_rd_rank = T_RANK_W'(T_MIN);
    t.rd_wr_rank = T_RANK_W'(T_MIN);
    t.rfcab = T_RFCAB_W'(T_MIN);
    t.rfcpb = T_RFCPB_W'(c.rfcpb);
    t.pbr2pbr = T_PBR2PBR_W'(c.pbr2pbr);
    t.xp = T_XP_W'(T_MIN);
    t.cke = T_CKE_W'(T_MIN);
    t.xsr = T_XSR_W'(T_MIN);
    t.sr = T_SR_W'(T_MIN);
    t.mrw = T_MRW_W'(T_MIN);
    t.mrd = T_MRD_W'(T_MIN);
    t.mrr = T_MRR_W'(T_MIN);
    t.zqcal = T_ZQCAL_W'(T_MIN);
    t.zqlat = T_ZQLAT_W'(T_MIN);
    t.ppd = T_PPD_W'(T_MIN);
    return t;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int first_phase(phase_mask_t mask);
    for (int q = 0; q < NUM_PHASES; q++) begin
      if (mask[q]) return q;
    end
    return -1;
  endfunction

  function automatic issue_t refpb_at(int rank, int bank, int phase);
    issue_t i;
    i = '0;
    i.valid = 1'b1;
    i.phase = PHASE_W'(phase);
    i.cmd.cmd = CMD_REFPB;
    i.cmd.cs = MAX_RANKS'(1) << rank;
    i.cmd.bank = BANK_W'(bank);
    return i;
  endfunction

  task automatic drive_idle();
    issue <= '0;
    load_valid <= 1'b0;
    load <= '0;
    freeze <= 1'b0;
    swap <= 1'b0;
    shift <= '0;
  endtask

  // Compare the first legal tCK of a command with the spacing it must keep
  task automatic expect_first(string what, int seen, int wanted);
    checks++;
    if (seen != wanted) begin
      errors++;
      $error("%s: first legal at tCK %0d, expected %0d", what, seen, wanted);
    end
  endtask

  // Issue one REFPB and watch when the dependent commands become legal
  task automatic run_case(case_t c, int phase);
    int    cycle;
    int    refpb_other;
    int    refpb_same;
    int    act_other;
    int    act_same;
    string label;
    label = $sformatf("pbr2pbr %0d rfcpb %0d rrd %0d phase %0d", c.pbr2pbr, c.rfcpb, c.rrd,
                      phase);
    $display("%s: %s", test_name, label);

    // Reset and bring the set into force
    rst_n <= 1'b0;
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    load_valid <= 1'b1;
    load <= make_set(c);
    swap <= 1'b1;
    @(negedge clk);
    drive_idle();
    repeat (2) @(negedge clk);

    // Issue REFPB to the first bank of rank 0
    issue[0] <= refpb_at(0, FIRST_BANK, phase);
    @(negedge clk);
    issue <= '0;

    // Watch the masks of the following cycles
    refpb_other = -1;
    refpb_same = -1;
    act_other = -1;
    act_same = -1;
    for (cycle = 1; cycle <= WATCH_CYCLES; cycle++) begin
      if (refpb_other < 0 && legal[0].bank[OTHER_BANK].refpb != '0) begin
        refpb_other = 4 * cycle + first_phase(legal[0].bank[OTHER_BANK].refpb);
      end
      if (refpb_same < 0 && legal[0].bank[FIRST_BANK].refpb != '0) begin
        refpb_same = 4 * cycle + first_phase(legal[0].bank[FIRST_BANK].refpb);
      end
      if (act_other < 0 && legal[0].bank[OTHER_BANK].act != '0) begin
        act_other = 4 * cycle + first_phase(legal[0].bank[OTHER_BANK].act);
      end
      if (act_same < 0 && legal[0].bank[FIRST_BANK].act != '0) begin
        act_same = 4 * cycle + first_phase(legal[0].bank[FIRST_BANK].act);
      end
      if (cycle == 1) begin
        checks++;
        if (legal[1].bank[FIRST_BANK].refpb != '1) begin
          errors++;
          $error("%s: REFPB on the other rank held", label);
        end
      end
      @(negedge clk);
    end

    // Different banks keep pbr2pbr and rrd, the same bank rfcpb as well
    expect_first({label, ": REFPB other bank"}, refpb_other, phase + max2(c.pbr2pbr, c.rrd));
    expect_first({label, ": REFPB same bank"}, refpb_same, phase + max2(c.rfcpb, c.pbr2pbr));
    expect_first({label, ": ACT other bank"}, act_other, phase + c.rrd);
    expect_first({label, ": ACT same bank"}, act_same, phase + c.rfcpb);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "timing_refpb";
    errors = 0;
    checks = 0;
    cases[0] = '{pbr2pbr: T_MIN, rfcpb: (1 << T_RFCPB_W) - 1, rrd: T_MIN};
    cases[1] = '{pbr2pbr: (1 << T_PBR2PBR_W) - 1, rfcpb: (1 << T_RFCPB_W) - 1, rrd: T_MIN};
    cases[2] = '{pbr2pbr: T_MIN, rfcpb: T_MIN, rrd: (1 << T_RRD_W) - 1};
    cases[3] = '{pbr2pbr: (1 << T_PBR2PBR_W) - 1, rfcpb: T_MIN, rrd: (1 << T_RRD_W) - 1};
    rst_n = 1'b0;
    drive_idle();

    // Run every case from every start phase
    for (int k = 0; k < NUM_CASES; k++) begin
      for (int phase = 0; phase < NUM_PHASES; phase++) begin
        run_case(cases[k], phase);
      end
    end

    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
    if (errors == 0) $display("PASS %s", test_name);
    $finish;
  end

endmodule
