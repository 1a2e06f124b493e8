// Pick rules for the formal harnesses

module bsl_pick_rules_formal
  import bsl_pkg::*;
  import bsl_sched_pkg::*;
(
  input  cand_t [NUM_CAND-1:0]               i_cand,
  input  logic  [NUM_CAND-1:0]               i_first,
  input  logic  [NUM_CAND-1:0]               i_second,
  input  logic  [NUM_CAND-1:0][NUM_CAND-1:0] i_link,
  output logic                               o_pick_ok
);

  // Check that at most one first and one second are decided, each of them
  // valid, and never a pair that cannot share a cycle
  always_comb begin
    o_pick_ok = ((i_first & (i_first - 1'b1)) == '0) && ((i_second & (i_second - 1'b1)) == '0);
    for (int k = 0; k < NUM_CAND; k++) begin
      if ((i_first[k] || i_second[k]) && !i_cand[k].valid) o_pick_ok = 1'b0;
      for (int j = 0; j < NUM_CAND; j++) begin
        if (i_first[k] && i_second[j] && i_link[k][j]) o_pick_ok = 1'b0;
      end
    end
  end

endmodule
