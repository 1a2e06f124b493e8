// Reference-time crossing

module bsl_reftime
  import bsl_pkg::*;
#(
    parameter int STRETCH_SIXTEENTHS = 99
) (
    input  logic       i_ref_clk,
    input  logic       i_ref_rst_n,
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic [7:0] i_fallback_cycles,
    input  logic       i_stretch_done,
    output logic [3:0] o_ticks,
    output logic       o_fault
);

  localparam int COUNT_W = 6;
  localparam int WORD_W = COUNT_W + 1;
  localparam int TICKS_W = 4;
  localparam int MAX_TICKS = 15;
  localparam int STARTUP_TICKS = 4;
  localparam int STARTUP_W = $clog2(STARTUP_TICKS);
  localparam int BOOT_TICKS = 16;
  localparam int BOOT_W = $clog2(BOOT_TICKS + 1);
  localparam int FALLBACK_W = 8;
  localparam int ACC_W = 13;
  localparam int ACC_MAX = 2 ** ACC_W - 1;
  localparam int SUM_W = ACC_W + 1;
  localparam int WIDE_W = ACC_W + 4;
  localparam int SHIFT_W = $clog2(FALLBACK_W);
  localparam int ONE_CYCLE = 16;

  typedef struct packed {
    logic               valid;
    logic [COUNT_W-1:0] gray;
  } ref_word_t;

  // Reference domain
  logic      [  COUNT_W-1:0] ref_count_r;
  logic      [STARTUP_W-1:0] ref_startup_r;
  ref_word_t                 ref_word_r;

  logic      [  COUNT_W-1:0] ref_count_nxt;
  logic      [STARTUP_W-1:0] ref_startup_nxt;
  ref_word_t                 ref_word_nxt;

  // Hold the count at zero until valid is up, so that every tick changes one bit of the word
  always_comb begin
    ref_count_nxt = ref_count_r;
    ref_startup_nxt = ref_startup_r;
    ref_word_nxt = ref_word_r;
    if (!ref_word_r.valid) begin
      ref_word_nxt.gray = '0;
      if (ref_startup_r == STARTUP_W'(STARTUP_TICKS - 1)) begin
        ref_word_nxt.valid = 1'b1;
      end else begin
        ref_startup_nxt = ref_startup_r + 1'b1;
      end
    end else begin
      ref_count_nxt = ref_count_r + 1'b1;
      ref_word_nxt.gray = ref_count_nxt ^ (ref_count_nxt >> 1);
    end
  end

  always_ff @(posedge i_ref_clk) begin
    if (!i_ref_rst_n) begin
      ref_count_r <= '0;
      ref_startup_r <= '0;
      // Clear the Gray count an edge after valid, or in the first edge after a one-edge reset.
      // Cleared together, the bits can reach the controller a cycle apart and show valid with
      // part of the count cleared, which would pass as elapsed time.
      ref_word_r.valid <= 1'b0;
      ref_word_r.gray <= ref_word_r.valid ? ref_word_r.gray : '0;
    end else begin
      ref_count_r <= ref_count_nxt;
      ref_startup_r <= ref_startup_nxt;
      ref_word_r <= ref_word_nxt;
    end
  end

  // Cross into the controller domain
  ref_word_t sync_word;

  bsl_sync #(
      .WIDTH (WORD_W),
      .STAGES(2)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (ref_word_r),
      .o_data (sync_word)
  );

  // Convert the sample back to binary
  logic               sample_valid_r;
  logic [COUNT_W-1:0] sample_count_r;
  logic [COUNT_W-1:0] sample_count_nxt;

  always_comb begin
    for (int i = 0; i < COUNT_W; i++) begin
      sample_count_nxt[i] = ^(sync_word.gray >> i);
    end
  end

  // Controller domain
  logic                  synced_r;
  logic [   COUNT_W-1:0] last_count_r;
  logic [     ACC_W-1:0] fallback_count_r;
  logic [FALLBACK_W-1:0] period_r;
  logic                  swap_r;
  logic                  scale_up_r;
  logic [   SHIFT_W-1:0] scale_by_r;
  logic [    WIDE_W-1:0] stretch_time_r;
  logic [       SUM_W:0] three_periods_r;
  logic [    BOOT_W-1:0] boot_ticks_r;
  logic                  fault_r;
  logic [   TICKS_W-1:0] ticks_r;

  logic                  synced_nxt;
  logic [   COUNT_W-1:0] last_count_nxt;
  logic [     ACC_W-1:0] fallback_count_nxt;
  logic [    BOOT_W-1:0] boot_ticks_nxt;
  logic                  fault_nxt;
  logic [   TICKS_W-1:0] ticks_nxt;

  logic [   COUNT_W-1:0] elapsed;
  logic                  elapsed_ok;
  logic [FALLBACK_W-1:0] fallback_period;
  logic [     SUM_W-1:0] fallback_sum;
  logic [     SUM_W-1:0] fallback_rest;
  logic                  fallback_tick;
  logic                  count_tick;
  logic                  stretch_mark;
  logic [   SHIFT_W-1:0] top_new;
  logic [   SHIFT_W-1:0] top_old;
  logic                  scale_up;
  logic [   SHIFT_W-1:0] scale_by;
  logic [    WIDE_W-1:0] scaled_count;
  logic [    WIDE_W-1:0] scaled_cycle;
  logic [    WIDE_W-1:0] stretch_time;
  logic [    WIDE_W-1:0] swap_total;
  logic [     ACC_W-1:0] swap_count;
  logic [       SUM_W:0] twice_sum;
  logic [       SUM_W:0] three_periods;
  logic                  recover_tick;
  logic                  recover_wait;

  function automatic logic [SHIFT_W-1:0] top_bit(input logic [FALLBACK_W-1:0] value);
    top_bit = '0;
    for (int i = 0; i < FALLBACK_W; i++) begin
      if (value[i]) begin
        top_bit = SHIFT_W'(i);
      end
    end
  endfunction

  assign elapsed = sample_count_r - last_count_r;
  assign elapsed_ok = sample_valid_r && (elapsed <= COUNT_W'(MAX_TICKS));

  // Add one cycle in sixteenths, and take a tick off when the sum reaches the period
  assign fallback_period = (i_fallback_cycles < FALLBACK_W'(ONE_CYCLE)) ?
      FALLBACK_W'(ONE_CYCLE) : i_fallback_cycles;
  assign fallback_sum = {1'b0, fallback_count_r} + SUM_W'(ONE_CYCLE);
  assign fallback_tick = (fallback_sum >= SUM_W'(fallback_period));
  assign fallback_rest = fallback_sum - SUM_W'(fallback_period);
  assign count_tick = fallback_tick && !stretch_mark && !swap_r;

  // Carry the part tick over a switch at the power of two nearest the ratio of the periods,
  // and put the stretched cycle back at its length, the stretch and a low half cycle at the
  // new point. The fallback count sees no time while the clock is held, and it counted the
  // stretched cycle as one cycle at the old point. The swap cycle holds the count and the
  // cycle after it loads the result, so that the sum starts from registers. A stretch in the
  // boot grace after a controller reset is left out, because nothing is owed against it.
  assign stretch_mark = i_stretch_done && (synced_r || fault_r);
  assign top_new = top_bit(fallback_period);
  assign top_old = top_bit(period_r);
  assign scale_up = (top_new >= top_old);
  assign scale_by = scale_up ? top_new - top_old : top_old - top_new;
  assign stretch_time = (WIDE_W'(STRETCH_SIXTEENTHS) * WIDE_W'(fallback_period)) >> 4;

  assign scaled_count = scale_up_r ? WIDE_W'(fallback_count_r) << scale_by_r :
      WIDE_W'(fallback_count_r) >> scale_by_r;
  assign scaled_cycle = scale_up_r ? WIDE_W'(ONE_CYCLE) << scale_by_r :
      WIDE_W'(ONE_CYCLE) >> scale_by_r;
  assign swap_total = scaled_count + stretch_time_r + WIDE_W'(2 * ONE_CYCLE + ONE_CYCLE / 2);
  assign swap_count = (swap_total <= scaled_cycle) ? '0 :
      (swap_total - scaled_cycle >= WIDE_W'(ACC_MAX)) ? ACC_W'(ACC_MAX) :
      ACC_W'(swap_total - scaled_cycle);

  // Round the fallback time at the recovery to the nearest whole tick. Where that would be
  // two ticks or more, or in the cycles of a switch, recover later, because a fallback cycle
  // counts one tick at most. The threshold of two ticks is registered, so also wait for a
  // cycle after the period changes.
  assign twice_sum = {fallback_sum, 1'b0};
  assign three_periods = (SUM_W + 1)'({fallback_period, 1'b0}) + (SUM_W + 1)'(fallback_period);
  assign recover_tick = (twice_sum >= (SUM_W + 1)'(fallback_period));
  assign recover_wait = (twice_sum >= three_periods_r) || (fallback_period != period_r) ||
      stretch_mark || swap_r;

  always_comb begin
    synced_nxt = synced_r;
    last_count_nxt = last_count_r;
    fallback_count_nxt = '0;
    boot_ticks_nxt = boot_ticks_r;
    fault_nxt = fault_r;
    ticks_nxt = '0;

    if (synced_r) begin
      if (elapsed_ok) begin
        ticks_nxt = TICKS_W'(elapsed);
        last_count_nxt = sample_count_r;
      end else begin
        // Count the tick whose edge cleared the word, which the reference count no longer gives
        synced_nxt = 1'b0;
        fault_nxt  = 1'b1;
        ticks_nxt  = TICKS_W'(1);
      end
    end else begin
      // Count on the controller clock, one tick a cycle at most
      if (stretch_mark) begin
        fallback_count_nxt = fallback_count_r;
      end else if (swap_r) begin
        fallback_count_nxt = swap_count;
      end else begin
        fallback_count_nxt = ACC_W'(fallback_tick ? fallback_rest : fallback_sum);
      end
      ticks_nxt = TICKS_W'(count_tick);

      if (sample_valid_r && !recover_wait) begin
        // Take the restarted counter as the new base. The fault was seen, and the sample is
        // taken, the same number of cycles after their reference edges, so the time counted
        // here is the reference time between them to within a cycle and rounds to it.
        synced_nxt = 1'b1;
        fault_nxt = 1'b0;
        last_count_nxt = sample_count_r;
        fallback_count_nxt = '0;
        ticks_nxt = TICKS_W'(recover_tick);
      end else if (count_tick && boot_ticks_r != BOOT_W'(BOOT_TICKS)) begin
        boot_ticks_nxt = boot_ticks_r + 1'b1;
      end else if (boot_ticks_r == BOOT_W'(BOOT_TICKS)) begin
        fault_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
      sample_count_r <= '0;
      synced_r <= 1'b0;
      last_count_r <= '0;
      fallback_count_r <= '0;
      period_r <= FALLBACK_W'(ONE_CYCLE);
      swap_r <= 1'b0;
      scale_up_r <= 1'b1;
      scale_by_r <= '0;
      stretch_time_r <= '0;
      three_periods_r <= (SUM_W + 1)'(3 * ONE_CYCLE);
      boot_ticks_r <= '0;
      fault_r <= 1'b0;
      ticks_r <= '0;
    end else begin
      sample_valid_r <= sync_word.valid;
      sample_count_r <= sample_count_nxt;
      synced_r <= synced_nxt;
      last_count_r <= last_count_nxt;
      fallback_count_r <= fallback_count_nxt;
      period_r <= fallback_period;
      swap_r <= stretch_mark;
      scale_up_r <= scale_up;
      scale_by_r <= scale_by;
      stretch_time_r <= stretch_time;
      three_periods_r <= three_periods;
      boot_ticks_r <= boot_ticks_nxt;
      fault_r <= fault_nxt;
      ticks_r <= ticks_nxt;
    end
  end

  assign o_ticks = ticks_r;
  assign o_fault = fault_r;

`ifndef SYNTHESIS
  // Stretch setting
  initial begin
    assert (STRETCH_SIXTEENTHS >= 0 && STRETCH_SIXTEENTHS < 2 ** FALLBACK_W)
    else $error("STRETCH_SIXTEENTHS out of range");
  end

  // Reference word, from the second cycle out of reset and while valid
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n)
    $past(i_ref_rst_n) && (ref_word_r.valid || $past(ref_word_r.valid)) |->
      $countones(ref_word_r ^ $past(ref_word_r)) <= 1)
  else $error("reference word changed more than one bit in a tick");

  // Gray count held in the edge that drops valid, reset edges included
  assert property (@(posedge i_ref_clk)
    $past(ref_word_r.valid) && !ref_word_r.valid |-> ref_word_r.gray == $past(ref_word_r.gray))
  else $error("reference count changed as valid dropped");

  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n)
    i_ref_rst_n && $past(i_ref_rst_n) && ref_word_r.valid |=> ref_word_r.valid)
  else $error("reference valid dropped without a reset");

  // Elapsed ticks
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !synced_r |=> o_ticks <= TICKS_W'(1))
  else $error("more than one fallback tick in a cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |-> !synced_r)
  else $error("fault raised while in step with the reference");
`endif

endmodule
