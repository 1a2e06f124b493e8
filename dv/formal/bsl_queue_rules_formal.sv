// Queue rules for the formal harnesses

module bsl_queue_rules_formal
  import bsl_pkg::*;
(
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  input  logic                                    i_admit_valid,
  input  logic [QUEUE_DEPTH-1:0]                  i_q_valid,
  input  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_q_dep,
  input  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_q_older,
  output logic                                    o_order_ok,
  output logic                                    o_dep_ok
);

  logic started_r = 1'b0;

  // Check the age order as a strict total order over the valid entries
  always_comb begin
    o_order_ok = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (i_q_older[i][j] && !(i_q_valid[i] && i_q_valid[j] && (i != j))) o_order_ok = 1'b0;
        if ((i != j) && i_q_valid[i] && i_q_valid[j] && (i_q_older[i][j] == i_q_older[j][i])) begin
          o_order_ok = 1'b0;
        end
        for (int k = 0; k < QUEUE_DEPTH; k++) begin
          if (i_q_older[i][j] && i_q_older[j][k] && !i_q_older[i][k] && (i != k)) o_order_ok = 1'b0;
        end
      end
    end
  end

  // Check that every dependency points at an older valid entry
  always_comb begin
    o_dep_ok = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (i_q_dep[i][j] && !i_q_older[i][j]) o_dep_ok = 1'b0;
      end
    end
  end

  // Start in reset, and admit only into a free entry
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) assume (!i_admit_valid || !(&i_q_valid));
  end

endmodule
