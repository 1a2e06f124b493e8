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

  // Decision, with the retiring entry as a mask of at most one bit
  input  logic     [QUEUE_DEPTH-1:0]                  i_retire,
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
  localparam int NUM_VARIANTS = 2 * NUM_PHASES;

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
  logic     [QUEUE_DEPTH-1:0]                       wait_r;
  logic     [QUEUE_DEPTH-1:0]                       wait_nxt;
  logic                                             landed_r;
  logic     [LAND_W-1:0]                            landed_cycles_r;
  logic     [PIECE_ADDR_W-1:0]                      landed_addr_r;
  logic                                             landed_len64_r;
  logic     [NUM_VARIANTS-1:0][LAND_W-1:0]          land_by_variant;
  logic     [LAND_W-1:0]                            land_cycles;
  logic     [LAND_W-1:0]                            landed_left;
  logic     [QUEUE_DEPTH-1:0]                       write_entry;
  logic     [QUEUE_DEPTH-1:0]                       fwd_entry;
  logic                                             retire_write;
  logic     [PIECE_ADDR_W-1:0]                      retire_addr;
  logic                                             retire_len64;
  logic     [QUEUE_DEPTH-1:0]                       new_overlap;
  logic     [LAND_W-1:0]                            record_hold;
  logic     [QUEUE_DEPTH-1:0][LAND_W-1:0]           hold_down;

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
  // the burst.
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      land_by_variant[p] = LAND_W'((SUM_W'(p) + SUM_W'(i_wrdata) + SUM_W'(BL16_TCK - 1)) >> 2);
      land_by_variant[NUM_PHASES+p] =
          LAND_W'((SUM_W'(p) + SUM_W'(i_wrdata) + SUM_W'(BL32_TCK - 1)) >> 2);
    end
  end

  // Select the retiring write
  always_comb begin
    retire_addr = '0;
    retire_len64 = 1'b0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      write_entry[j] = i_q_entry[j].write;
      fwd_entry[j] = i_q_entry[j].fwd;
      if (i_retire[j]) begin
        retire_addr = retire_addr | i_q_entry[j].addr;
        retire_len64 = retire_len64 | i_q_entry[j].len64;
      end
    end
    retire_write = |(i_retire & write_entry);
  end

  // Mark the reads that wait for the retiring write: those that depended on
  // it, and a read admitted now that overlaps it. The count starts in the
  // next cycle, so that only this mark follows the decision, and the mark
  // holds the read meanwhile. Every count is at least one cycle.
  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      new_overlap[j] = overlap(i_q_entry[j].addr, i_q_entry[j].len64, i_new_entry.addr, i_new_entry.len64);
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      wait_nxt[e] = i_q_valid[e] && !i_q_entry[e].write && (|(i_retire & write_entry & i_q_dep[e]));
    end
    if (i_new_valid) begin
      wait_nxt[i_new_idx] = !i_new_entry.write && (|(i_retire & write_entry & new_overlap));
    end
  end

  // Count of the write that retired in the last cycle
  assign land_cycles = land_by_variant[{i_dp_cmd.bl32, i_dp_cmd.phase}];
  assign landed_left = landed_cycles_r - 1'b1;

  // Compare an admission with the landing records, the last cycle's write
  // among them, and take the largest count left in a tree
  localparam int NUM_LEFT = LAND_SLOTS + 1;
  localparam int TREE_W = 1 << $clog2(NUM_LEFT);

  logic [TREE_W-1:0][LAND_W-1:0] left_tree;

  always_comb begin
    left_tree = '0;
    for (int s = 0; s < LAND_SLOTS; s++) begin
      if ((land_r[s].left > LAND_W'(1))
          && overlap(land_r[s].addr, land_r[s].len64, i_new_entry.addr, i_new_entry.len64)) begin
        left_tree[s] = land_r[s].left - 1'b1;
      end
    end
    if (landed_r && overlap(landed_addr_r, landed_len64_r, i_new_entry.addr, i_new_entry.len64)) begin
      left_tree[LAND_SLOTS] = landed_left;
    end
    for (int width = TREE_W / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        left_tree[i] = larger(left_tree[2*i], left_tree[2*i+1]);
      end
    end
    record_hold = left_tree[0];
  end

  // Record writes in turn, one cycle after their retire
  always_comb begin
    for (int s = 0; s < LAND_SLOTS; s++) begin
      land_nxt[s] = land_r[s];
      land_nxt[s].left = (land_r[s].left != '0) ? land_r[s].left - 1'b1 : '0;
    end
    next_nxt = next_r;
    if (landed_r) begin
      land_nxt[next_r].left = landed_left;
      land_nxt[next_r].addr = landed_addr_r;
      land_nxt[next_r].len64 = landed_len64_r;
      next_nxt = (next_r == LSLOT_W'(LAND_SLOTS - 1)) ? '0 : next_r + 1'b1;
    end
  end

  // Count down each read's hold, and start the count of a read marked in
  // the last cycle. A forwarded read takes the count as well, which it
  // never reads, so that the forward check of the queue stays off this path.
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      hold_down[e] = (hold_r[e] != '0) ? hold_r[e] - 1'b1 : '0;
      hold_nxt[e] = wait_r[e] ? larger(hold_down[e], landed_left) : hold_down[e];
    end
    if (i_new_valid) begin
      hold_nxt[i_new_idx] = i_new_entry.write ? '0 : record_hold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_r <= '0;
      next_r <= '0;
      hold_r <= '0;
      wait_r <= '0;
      landed_r <= 1'b0;
      landed_cycles_r <= '0;
      landed_addr_r <= '0;
      landed_len64_r <= 1'b0;
    end else begin
      land_r <= land_nxt;
      next_r <= next_nxt;
      hold_r <= hold_nxt;
      wait_r <= wait_nxt;
      landed_r <= retire_write;
      landed_cycles_r <= land_cycles;
      landed_addr_r <= retire_addr;
      landed_len64_r <= retire_len64;
    end
  end

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      o_hold[e] = (hold_r[e] != '0) || wait_r[e];
    end
  end

`ifndef SYNTHESIS
  // A record is reused only after its write has landed
  a_record_landed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      landed_r |-> (land_r[next_r].left <= LAND_W'(1)));
  a_hold_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      land_cycles <= LAND_W'(20));
  a_one_retire: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(i_retire));
  a_held_read_waits: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_retire & o_hold & ~write_entry & ~fwd_entry) == '0);
`endif

endmodule
