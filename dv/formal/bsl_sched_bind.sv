// First-legal-cycle rule at the scheduler's pick

module bsl_sched_first_legal
  import bsl_pkg::*;
  import bsl_sched_pkg::*;
(
  input logic                       i_clk,
  input logic                       i_rst_n,
  input logic    [QUEUE_DEPTH-1:0]  i_q_valid,
  input cand_t   [NUM_CAND-1:0]     i_cand,
  input logic    [PHASE_W-1:0]      i_spill,
  input issue_t  [1:0]              i_issue,
  input dp_cmd_t                    i_dp_cmd
);

  phase_mask_t [NUM_CAND-1:0] avail;
  logic        [NUM_CAND-1:0] ready;
  cls_e                       top;
  logic                       top_ready;
  logic                       issued;
  logic                       placed;
  logic                       cand_ok;

  function automatic logic [PHASE_W-1:0] lowest(phase_mask_t mask);
    logic [PHASE_W-1:0] phase;
    phase = '0;
    for (int q = NUM_PHASES - 1; q >= 0; q--) begin
      if (mask[q]) phase = PHASE_W'(q);
    end
    return phase;
  endfunction

  // Find the phases in which each candidate can start
  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      for (int q = 0; q < NUM_PHASES; q++) begin
        avail[k][q] = i_cand[k].legal[q] && (i_cand[k].no_ca || (q >= int'(i_spill)));
      end
      ready[k] = i_cand[k].valid && (avail[k] != '0);
    end
  end

  // Find the highest class present and whether one of its candidates is legal
  always_comb begin
    top = CLS_ENTRY;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (i_cand[k].valid && (i_cand[k].cls > top)) top = i_cand[k].cls;
    end
    top_ready = 1'b0;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (ready[k] && (i_cand[k].cls == top)) top_ready = 1'b1;
    end
  end

  // Match the first decision with a legal candidate of that class
  always_comb begin
    issued = i_issue[0].valid || (i_dp_cmd.op != DP_NONE);
    placed = 1'b0;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (ready[k] && (i_cand[k].cls == top)) begin
        if (i_cand[k].no_ca) begin
          placed |= !i_issue[0].valid && (i_dp_cmd.op == i_cand[k].dp_op);
        end else begin
          placed |= i_issue[0].valid && (i_issue[0].cmd == i_cand[k].cmd)
              && (i_issue[0].phase == lowest(avail[k]));
        end
      end
    end
  end

  // Check the two facts of the candidate builder that the pick proof assumes
  always_comb begin
    cand_ok = 1'b1;
    for (int k = 0; k < NUM_CAND; k++) begin
      if ((k < QUEUE_DEPTH) && i_cand[k].valid && !i_q_valid[k]) cand_ok = 1'b0;
      if (i_cand[k].no_ca && !((i_cand[k].kind == KIND_COL) && (i_cand[k].dp_op == DP_FWD))) cand_ok = 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      assert (!top_ready || issued);
      assert (!top_ready || placed);
    end
  end
`else
  f_first_legal_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !top_ready || issued)
  else $error("a legal candidate of the highest class waited with nothing decided");

  f_first_legal_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !top_ready || placed)
  else $error("the first decision is not a legal candidate of the highest class in its first free phase");

  // The candidate proof checks these facts in the formal wrapper
  f_candidate_facts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_ok)
  else $error("a queue candidate of an empty entry, or a command without a CA slot other than FWD");
`endif

endmodule

bind bsl_sched bsl_sched_first_legal u_first_legal (
  .i_clk    (i_clk),
  .i_rst_n  (i_rst_n),
  .i_q_valid(i_q_valid),
  .i_cand   (cand),
  .i_spill  (spill_r),
  .i_issue  (o_issue),
  .i_dp_cmd (o_dp_cmd)
);
