// Write data landing holds

module bsl_sched_land
  import bsl_pkg::*;
(
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  logic     [T_WRDATA_W-1:0]                   i_wrdata,

  // Queue
  input  logic     [QUEUE_DEPTH-1:0]                  i_q_valid,
  input  q_entry_t [QUEUE_DEPTH-1:0]                  i_q_entry,
  input  logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_q_dep,
  input  logic                                        i_new_valid,
  input  logic     [QIDX_W-1:0]                       i_new_idx,
  input  q_entry_t                                    i_new_entry,

  // Decision
  input  logic                                        i_retire_valid,
  input  logic     [QIDX_W-1:0]                       i_retire_idx,
  input  dp_cmd_t                                     i_dp_cmd,

  output logic     [QUEUE_DEPTH-1:0]                  o_hold
);

  // Phase 3, wrdata 63 and a BL32 burst give the longest hold, 20 cycles.
  // Write column commands are at least 8 tCK apart, so ten records cover it.
  localparam int LAND_W = 5;
  localparam int LAND_SLOTS = 10;
  localparam int LSLOT_W = $clog2(LAND_SLOTS);
  localparam int SUM_W = T_WRDATA_W + 2;
  localparam int BL16_TCK = 8;
  localparam int BL32_TCK = 16;

  typedef struct packed {
    logic [LAND_W-1:0]       left;
    logic [PIECE_ADDR_W-1:0] addr;
    logic                    len64;
  } land_t;

  land_t    [LAND_SLOTS-1:0]                        land_r;
  land_t    [LAND_SLOTS-1:0]                        land_nxt;
  logic     [LSLOT_W-1:0]                           next_r;
  logic     [LSLOT_W-1:0]                           next_nxt;
  logic     [QUEUE_DEPTH-1:0][LAND_W-1:0]           hold_r;
  logic     [QUEUE_DEPTH-1:0][LAND_W-1:0]           hold_nxt;
  logic     [1:0][NUM_PHASES-1:0][LAND_W-1:0]       land_by_phase;
  logic     [LAND_W-1:0]                            land_cycles;
  logic                                             retire_write;
  q_entry_t                                         retire_entry;
  logic     [QUEUE_DEPTH-1:0]                       new_overlap;
  logic     [LAND_W-1:0]                            record_hold;
  logic     [LAND_W-1:0]                            admit_hold;

  function automatic logic overlap(logic [PIECE_ADDR_W-1:0] a_addr, logic a_len64,
                                   logic [PIECE_ADDR_W-1:0] b_addr, logic b_len64);
    return (a_addr[PIECE_ADDR_W-1:1] == b_addr[PIECE_ADDR_W-1:1])
        && (a_len64 || b_len64 || (a_addr[0] == b_addr[0]));
  endfunction

  function automatic logic [LAND_W-1:0] larger(logic [LAND_W-1:0] a, logic [LAND_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Count the cycles until the retiring write's last data phase is on the DFI
  //
  // A RD decided after them reaches the DRAM in a later cycle than that phase.
  // wtr alone does not order them, because it may be shorter than wrdata plus
  // the burst. Every count and compare that does not need the pick is made
  // beside it, so only selects follow the decision.
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      land_by_phase[0][p] = LAND_W'((SUM_W'(p) + SUM_W'(i_wrdata) + SUM_W'(BL16_TCK - 1)) >> 2);
      land_by_phase[1][p] = LAND_W'((SUM_W'(p) + SUM_W'(i_wrdata) + SUM_W'(BL32_TCK - 1)) >> 2);
    end
  end

  assign retire_entry = i_q_entry[i_retire_idx];
  assign retire_write = i_retire_valid && retire_entry.write;
  assign land_cycles = land_by_phase[i_dp_cmd.bl32][i_dp_cmd.phase];

  // Compare the admission with queued entries and landing records
  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      new_overlap[j] = overlap(i_q_entry[j].addr, i_q_entry[j].len64, i_new_entry.addr, i_new_entry.len64);
    end
    record_hold = '0;
    for (int s = 0; s < LAND_SLOTS; s++) begin
      if ((land_r[s].left > LAND_W'(1))
          && overlap(land_r[s].addr, land_r[s].len64, i_new_entry.addr, i_new_entry.len64)) begin
        record_hold = larger(record_hold, land_r[s].left - 1'b1);
      end
    end
  end

  // Hold a new read behind writes that have left the queue or leave it now
  always_comb begin
    admit_hold = record_hold;
    if (retire_write && new_overlap[i_retire_idx]) begin
      admit_hold = larger(admit_hold, land_cycles);
    end
  end

  // Record retiring writes in turn
  always_comb begin
    for (int s = 0; s < LAND_SLOTS; s++) begin
      land_nxt[s] = land_r[s];
      land_nxt[s].left = (land_r[s].left != '0) ? land_r[s].left - 1'b1 : '0;
    end
    next_nxt = next_r;
    if (retire_write) begin
      land_nxt[next_r].left = land_cycles;
      land_nxt[next_r].addr = retire_entry.addr;
      land_nxt[next_r].len64 = retire_entry.len64;
      next_nxt = (next_r == LSLOT_W'(LAND_SLOTS - 1)) ? '0 : next_r + 1'b1;
    end
  end

  // Pass the hold to reads that waited for the retiring write
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      hold_nxt[e] = (hold_r[e] != '0) ? hold_r[e] - 1'b1 : '0;
      if (retire_write && i_q_valid[e] && !i_q_entry[e].write && i_q_dep[e][i_retire_idx]) begin
        hold_nxt[e] = larger(hold_nxt[e], land_cycles);
      end
    end
    if (i_new_valid) begin
      hold_nxt[i_new_idx] = (i_new_entry.write || i_new_entry.fwd) ? '0 : admit_hold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_r <= '0;
      next_r <= '0;
      hold_r <= '0;
    end else begin
      land_r <= land_nxt;
      next_r <= next_nxt;
      hold_r <= hold_nxt;
    end
  end

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      o_hold[e] = (hold_r[e] != '0);
    end
  end

`ifndef SYNTHESIS
  // A record is reused only after its write has landed
  a_record_landed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_write |-> (land_r[next_r].left <= LAND_W'(1)));
  a_hold_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      land_cycles <= LAND_W'(20));
  a_held_read_waits: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_retire_valid && o_hold[i_retire_idx]) |-> retire_entry.write);
`endif

endmodule
