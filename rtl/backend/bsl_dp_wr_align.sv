// DFI write data alignment

module bsl_dp_wr_align
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic [T_WRDATA_W-1:0] i_wrdata,

  // Write decided this cycle
  input logic               i_push,
  input logic [PHASE_W-1:0] i_phase,
  input logic               i_bl32,
  input logic               i_half,
  input logic [WSLOT_W-1:0] i_wslot,
  input logic               i_masked,
  input logic               i_last,

  // Buffer read port, always granted
  output logic                      o_read_en,
  output logic [WSLOT_W+BEAT_W-1:0] o_read_row,
  input  logic [    AXI_DATA_W-1:0] i_read_data,
  input  logic [    AXI_STRB_W-1:0] i_read_strb,

  // Last data of a slot read
  output logic               o_done,
  output logic [WSLOT_W-1:0] o_done_slot,

  // DFI write data
  output logic [NUM_PHASES-1:0] o_dfi_wrdata_en,
  output logic [DFI_DATA_W-1:0] o_dfi_wrdata,
  output logic [DFI_MASK_W-1:0] o_dfi_wrdata_mask
);

  localparam int WRDATA_MIN = 4;
  localparam int QUEUE_SLOTS = 16;
  localparam int QPTR_W = $clog2(QUEUE_SLOTS);
  localparam int STAMP_W = 6;
  localparam int LEAD_W = T_WRDATA_W - PHASE_W + 1;
  localparam int MAX_LEAD = (2 ** T_WRDATA_W - 1 + NUM_PHASES - 1) / NUM_PHASES;
  localparam int WORD_STRB_W = PHASE_DATA_W / 8;

  // Waiting writes, in decision order
  logic [QUEUE_SLOTS-1:0]              q_valid_r;
  logic [QUEUE_SLOTS-1:0]              q_due_r;
  logic [QUEUE_SLOTS-1:0][STAMP_W-1:0] q_start_r;
  logic [QUEUE_SLOTS-1:0][WSLOT_W-1:0] q_slot_r;
  logic [QUEUE_SLOTS-1:0][ BEAT_W-1:0] q_beat_r;
  logic [QUEUE_SLOTS-1:0]              q_bl32_r;
  logic [QUEUE_SLOTS-1:0][PHASE_W-1:0] q_shift_r;
  logic [QUEUE_SLOTS-1:0]              q_masked_r;
  logic [QUEUE_SLOTS-1:0]              q_last_r;
  logic [     QPTR_W-1:0]              wptr_r;
  logic [     QPTR_W-1:0]              rptr_r;
  logic [QUEUE_SLOTS-1:0]              q_valid_nxt;
  logic [QUEUE_SLOTS-1:0]              q_due_nxt;
  logic [    STAMP_W-1:0]              now_r;

  // Burst being read
  logic                                active_r;
  logic [    WSLOT_W-1:0]              cur_slot_r;
  logic [     BEAT_W-1:0]              cur_beat_r;
  logic [     BEAT_W-1:0]              cur_left_r;
  logic [    PHASE_W-1:0]              cur_shift_r;
  logic                                cur_masked_r;
  logic                                cur_last_r;

  // Row in the RAM output register, and the row before it
  logic                                data_valid_r;
  logic [    PHASE_W-1:0]              data_shift_r;
  logic                                data_masked_r;
  logic                                held_valid_r;
  logic [    PHASE_W-1:0]              held_shift_r;
  logic                                held_masked_r;
  logic [ AXI_DATA_W-1:0]              held_data_r;
  logic [ AXI_STRB_W-1:0]              held_strb_r;

  logic [NUM_PHASES-1:0][PHASE_W:0]   phase_sum;
  logic [NUM_PHASES-1:0][LEAD_W-1:0]  lead;
  logic [NUM_PHASES-1:0][STAMP_W-1:0] push_start;
  logic                                start_now;
  logic                                read_last;
  logic [    PHASE_W-1:0]              read_shift;
  logic                                read_masked;
  logic [ NUM_PHASES-1:0]              wrdata_en_nxt;
  logic [ DFI_DATA_W-1:0]              wrdata_nxt;
  logic [ DFI_MASK_W-1:0]              wrdata_mask_nxt;

  // Place the burst in time for every phase, ahead of the decision
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      phase_sum[p] = (PHASE_W + 1)'(p) + {1'b0, i_wrdata[PHASE_W-1:0]};
      lead[p] = LEAD_W'(i_wrdata[T_WRDATA_W-1:PHASE_W]) + LEAD_W'(phase_sum[p][PHASE_W]);
      push_start[p] = now_r + STAMP_W'(lead[p]);
    end
  end

  // Start the head when its cycle comes
  assign start_now = |(q_valid_r & q_due_r);

  // Flag each entry in the cycle before its start, so that starting needs
  // no compare after the queue
  always_comb begin
    q_valid_nxt = q_valid_r;
    if (start_now) begin
      q_valid_nxt[rptr_r] = 1'b0;
    end
    if (i_push) begin
      q_valid_nxt[wptr_r] = 1'b1;
    end
    for (int i = 0; i < QUEUE_SLOTS; i++) begin
      q_due_nxt[i] = q_valid_nxt[i] && (q_start_r[i] == now_r + 1'b1);
    end
    if (i_push) begin
      q_due_nxt[wptr_r] = (lead[i_phase] == LEAD_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r <= '0;
      q_due_r <= '0;
      wptr_r <= '0;
      rptr_r <= '0;
      now_r <= '0;
    end else begin
      q_valid_r <= q_valid_nxt;
      q_due_r <= q_due_nxt;
      now_r <= now_r + 1'b1;
      if (i_push) begin
        wptr_r <= wptr_r + 1'b1;
      end
      if (start_now) begin
        rptr_r <= rptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      q_start_r[wptr_r]  <= push_start[i_phase];
      q_slot_r[wptr_r]   <= i_wslot;
      q_beat_r[wptr_r]   <= i_bl32 ? '0 : {i_half, 1'b0};
      q_bl32_r[wptr_r]   <= i_bl32;
      q_shift_r[wptr_r]  <= phase_sum[i_phase][PHASE_W-1:0];
      q_masked_r[wptr_r] <= i_masked;
      q_last_r[wptr_r]   <= i_last;
    end
  end

  // Read one row per cycle
  always_comb begin
    if (start_now) begin
      o_read_row  = {q_slot_r[rptr_r], q_beat_r[rptr_r]};
      read_shift  = q_shift_r[rptr_r];
      read_masked = q_masked_r[rptr_r];
    end else begin
      o_read_row  = {cur_slot_r, cur_beat_r};
      read_shift  = cur_shift_r;
      read_masked = cur_masked_r;
    end
    o_read_en = start_now || active_r;
    read_last = !start_now && active_r && (cur_left_r == BEAT_W'(1));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      cur_left_r <= '0;
    end else if (start_now) begin
      active_r   <= 1'b1;
      cur_left_r <= q_bl32_r[rptr_r] ? BEAT_W'(3) : BEAT_W'(1);
    end else if (active_r) begin
      active_r   <= !read_last;
      cur_left_r <= cur_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_now) begin
      cur_slot_r   <= q_slot_r[rptr_r];
      cur_beat_r   <= q_beat_r[rptr_r] + 1'b1;
      cur_shift_r  <= q_shift_r[rptr_r];
      cur_masked_r <= q_masked_r[rptr_r];
      cur_last_r   <= q_last_r[rptr_r];
    end else if (active_r) begin
      cur_beat_r <= cur_beat_r + 1'b1;
    end
  end

  // Finish the slot a cycle after its last row is read, once every phase of
  // its burst has reached the DFI outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
    end else begin
      o_done <= read_last && cur_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_done_slot <= cur_slot_r;
  end

  // Track rows through the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
      held_valid_r <= 1'b0;
    end else begin
      data_valid_r <= o_read_en;
      held_valid_r <= data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    data_shift_r  <= read_shift;
    data_masked_r <= read_masked;
    held_shift_r  <= data_shift_r;
    held_masked_r <= data_masked_r;
    held_data_r   <= i_read_data;
    held_strb_r   <= i_read_strb;
  end

  // Rotate rows onto phases
  always_comb begin
    wrdata_en_nxt = '0;
    wrdata_nxt = '0;
    wrdata_mask_nxt = '0;
    for (int q = 0; q < NUM_PHASES; q++) begin
      logic [PHASE_W-1:0] data_word;
      logic [PHASE_W-1:0] held_word;
      data_word = PHASE_W'(q) - data_shift_r;
      held_word = PHASE_W'(q) - held_shift_r;
      if (data_valid_r && (PHASE_W'(q) >= data_shift_r)) begin
        wrdata_en_nxt[q] = 1'b1;
        wrdata_nxt[q*PHASE_DATA_W+:PHASE_DATA_W] = i_read_data[data_word*PHASE_DATA_W+:PHASE_DATA_W];
        if (data_masked_r) begin
          wrdata_mask_nxt[q*WORD_STRB_W+:WORD_STRB_W] = ~i_read_strb[data_word*WORD_STRB_W+:WORD_STRB_W];
        end
      end else if (held_valid_r && (PHASE_W'(q) < held_shift_r)) begin
        wrdata_en_nxt[q] = 1'b1;
        wrdata_nxt[q*PHASE_DATA_W+:PHASE_DATA_W] = held_data_r[held_word*PHASE_DATA_W+:PHASE_DATA_W];
        if (held_masked_r) begin
          wrdata_mask_nxt[q*WORD_STRB_W+:WORD_STRB_W] = ~held_strb_r[held_word*WORD_STRB_W+:WORD_STRB_W];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dfi_wrdata_en <= '0;
    end else begin
      o_dfi_wrdata_en <= wrdata_en_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_dfi_wrdata <= wrdata_nxt;
    o_dfi_wrdata_mask <= wrdata_mask_nxt;
  end

`ifndef SYNTHESIS
  logic [STAMP_W-1:0] head_wait;
  assign head_wait = q_start_r[rptr_r] - now_r;

  a_wrdata_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_wrdata >= T_WRDATA_W'(WRDATA_MIN))
  else $error("write latency %0d below the supported %0d tCK", i_wrdata, WRDATA_MIN);

  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !q_valid_r[wptr_r] || start_now && wptr_r == rptr_r)
  else $error("write queue overflow");

  a_head_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    q_valid_r[rptr_r] |-> head_wait <= STAMP_W'(MAX_LEAD))
  else $error("write data read missed its cycle");

  a_due_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_now |-> q_due_r[rptr_r] && q_valid_r[rptr_r])
  else $error("write due out of order");

  a_burst_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(start_now && active_r))
  else $error("write bursts overlap on the buffer read port");

  a_phase_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_valid_r && held_valid_r && held_shift_r != '0 |-> data_shift_r >= held_shift_r)
  else $error("write bursts overlap on the DFI");

  a_wr_unmasked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_valid_r && !data_masked_r |-> &i_read_strb)
  else $error("WR data has strobes cleared");
`endif

endmodule
