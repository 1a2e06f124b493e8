// Scheduler pick and placement

module bsl_sched_pick
  import bsl_pkg::*;
  import bsl_sched_pkg::*;
(
  input  cand_t       [NUM_CAND-1:0]                     i_cand,
  input  logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_q_older,
  input  logic        [PHASE_W-1:0]                      i_spill,

  output logic        [NUM_CAND-1:0]                     o_first,
  output logic        [PHASE_W-1:0]                      o_first_phase,
  output logic        [NUM_CAND-1:0]                     o_second,
  output logic        [PHASE_W-1:0]                      o_second_phase,
  output logic        [NUM_CAND-1:0][PHASE_W-1:0]        o_first_phase_for,
  output logic        [NUM_CAND-1:0][NUM_CAND-1:0]       o_second_for,
  output logic        [NUM_CAND-1:0][NUM_CAND-1:0][PHASE_W-1:0] o_second_phase_for,
  output logic        [PHASE_W-1:0]                      o_spill
);

  function automatic logic [PHASE_W-1:0] first_phase(phase_mask_t mask);
    logic [PHASE_W-1:0] phase;
    phase = '0;
    for (int q = NUM_PHASES - 1; q >= 0; q--) begin
      if (mask[q]) begin
        phase = PHASE_W'(q);
      end
    end
    return phase;
  endfunction

  // Start phases that leave room for a command of the given length
  function automatic phase_mask_t free_starts(logic [PHASE_W-1:0] spill,
                                              logic [PHASE_W-1:0] taken_phase,
                                              logic taken_long, logic taken_none,
                                              logic long_ca);
    phase_mask_t mask;
    int          length;
    int          taken_length;
    length = long_ca ? 4 : 2;
    taken_length = taken_long ? 4 : 2;
    for (int q = 0; q < NUM_PHASES; q++) begin
      mask[q] = (q >= int'(spill)) && (taken_none || (q + length <= int'(taken_phase))
          || (q >= int'(taken_phase) + taken_length));
    end
    return mask;
  endfunction

  logic        [NUM_CAND-1:0][NUM_CAND-1:0] beats;
  logic        [NUM_CAND-1:0][NUM_CAND-1:0] link;
  phase_mask_t [NUM_CAND-1:0]               avail;
  logic        [NUM_CAND-1:0]               ready;
  logic        [NUM_CAND-1:0][PHASE_W-1:0]  phase;
  phase_mask_t                              starts;

  // Order candidates by class, then age, then position
  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      for (int j = 0; j < NUM_CAND; j++) begin
        logic precedes;
        if (k < QUEUE_DEPTH && j < QUEUE_DEPTH) begin
          precedes = i_q_older[k][j];
        end else begin
          precedes = (j < k);
        end
        beats[k][j] = (j != k) && ((i_cand[j].cls > i_cand[k].cls)
            || ((i_cand[j].cls == i_cand[k].cls) && precedes));
      end
    end
  end

  // Mark pairs that cannot share a cycle. Every other pair has no constraint
  // between its commands in either order, so the masks of the start of the
  // cycle hold for both.
  always_comb begin
    for (int f = 0; f < NUM_CAND; f++) begin
      for (int k = 0; k < NUM_CAND; k++) begin
        logic same_rank;
        same_rank = |(i_cand[f].cmd.cs & i_cand[k].cmd.cs);
        link[f][k] = (f == k)
            || ((i_cand[f].kind == KIND_COL) && (i_cand[k].kind == KIND_COL))
            || (same_rank && ((i_cand[f].cmd.bank == i_cand[k].cmd.bank)
            || i_cand[f].rank_level || i_cand[k].rank_level
            || (i_cand[f].act_like && i_cand[k].act_like)
            || (i_cand[f].pre_like && i_cand[k].pre_like)));
      end
    end
  end

  // Place every candidate as if it were first
  always_comb begin
    for (int q = 0; q < NUM_PHASES; q++) begin
      starts[q] = (q >= int'(i_spill));
    end
    for (int k = 0; k < NUM_CAND; k++) begin
      avail[k] = i_cand[k].no_ca ? i_cand[k].legal : (i_cand[k].legal & starts);
      ready[k] = i_cand[k].valid && (avail[k] != '0);
      phase[k] = first_phase(avail[k]);
    end
  end

  // Pick the first command
  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      o_first[k] = ready[k] && !(|(ready & beats[k]));
    end
  end

  // Pick a second command for every possible first, in parallel
  logic [NUM_CAND-1:0][NUM_CAND-1:0]              second_for;
  logic [NUM_CAND-1:0][NUM_CAND-1:0][PHASE_W-1:0] second_phase_for;

  always_comb begin
    for (int f = 0; f < NUM_CAND; f++) begin
      logic        [NUM_CAND-1:0] ready2;
      phase_mask_t                free_short;
      phase_mask_t                free_long;
      free_short = free_starts(i_spill, phase[f], i_cand[f].long_ca, i_cand[f].no_ca, 1'b0);
      free_long = free_starts(i_spill, phase[f], i_cand[f].long_ca, i_cand[f].no_ca, 1'b1);
      for (int k = 0; k < NUM_CAND; k++) begin
        phase_mask_t avail2;
        avail2 = i_cand[k].no_ca ? i_cand[k].legal
            : (i_cand[k].legal & (i_cand[k].long_ca ? free_long : free_short));
        ready2[k] = i_cand[k].valid && (avail2 != '0) && !link[f][k];
        second_phase_for[f][k] = first_phase(avail2);
      end
      for (int k = 0; k < NUM_CAND; k++) begin
        second_for[f][k] = ready2[k] && !(|(ready2 & beats[k]));
      end
    end
  end

  assign o_first_phase_for = phase;
  assign o_second_for = second_for;
  assign o_second_phase_for = second_phase_for;

  // Select by the first pick
  always_comb begin
    o_second = '0;
    o_first_phase = '0;
    o_second_phase = '0;
    for (int f = 0; f < NUM_CAND; f++) begin
      if (o_first[f]) begin
        o_second = o_second | second_for[f];
        o_first_phase = o_first_phase | phase[f];
        for (int k = 0; k < NUM_CAND; k++) begin
          if (second_for[f][k]) begin
            o_second_phase = o_second_phase | second_phase_for[f][k];
          end
        end
      end
    end
  end

  // Carry CA occupancy into the next cycle
  always_comb begin
    logic [PHASE_W-1:0] spill_first;
    logic [PHASE_W-1:0] spill_second;
    spill_first = '0;
    spill_second = '0;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (o_first[k] && !i_cand[k].no_ca) begin
        spill_first = ca_spill(o_first_phase, i_cand[k].long_ca);
      end
      if (o_second[k] && !i_cand[k].no_ca) begin
        spill_second = ca_spill(o_second_phase, i_cand[k].long_ca);
      end
    end
    o_spill = (spill_first > spill_second) ? spill_first : spill_second;
  end

endmodule
