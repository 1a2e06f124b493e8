// Reference-time crossing testbench

`timescale 1ns / 1ps

module tb_reftime;

  localparam realtime REF_PERIOD = 1000.0 / 24.576;
  localparam realtime WINDOW = 5_000.0;
  localparam realtime STRETCH = 250.0;
  localparam realtime REF_RESET_LENGTH = 5_000.0;
  localparam realtime LONG_RESET_LENGTH = 200_000.0;
  localparam real FAST_LIMIT = 0.002;
  localparam int NUM_POINTS = 4;
  localparam int POINT_PS[NUM_POINTS] = '{3125, 6250, 12500, 25000};
  localparam int POINT_FALLBACK[NUM_POINTS] = '{208, 104, 52, 26};
  localparam int WORD_W = 7;
  localparam logic [WORD_W-1:0] FAST_BITS = 7'b000_1000;
  localparam logic [5:0] TORN_COUNT = 6'd48;
  localparam int NUM_TORN_RESETS = 3;
  localparam int TORN_RESET_TICKS[NUM_TORN_RESETS] = '{1, 2, 123};

  string   name;
  realtime clk_period;
  int      fallback;
  bit      late_reference;
  bit      fallback_points;
  int      many_faults;
  bit      fault_switches;
  bit      torn_reset;

  logic ref_clk = 1'b0;
  logic ref_rst_n = 1'b0;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [7:0] fallback_cycles;
  logic stretch_done = 1'b0;
  logic [3:0] ticks;
  logic fault;

  bsl_reftime u_dut (
    .i_ref_clk        (ref_clk),
    .i_ref_rst_n      (ref_rst_n),
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_fallback_cycles(fallback_cycles),
    .i_stretch_done   (stretch_done),
    .o_ticks          (ticks),
    .o_fault          (fault)
  );

  // Reference clock, free-running
  always #(REF_PERIOD / 2.0) ref_clk = ~ref_clk;

  // Controller clock, held high on request, and its period changed at the end of a stretch
  // when a switch is asked for
  bit      stretch_request = 1'b0;
  bit      stretch_ended = 1'b0;
  realtime last_stretch_end = -1.0e9;
  realtime next_period = 0.0;
  int      next_fallback = 0;

  initial begin
    #1.7;
    forever begin
      #(clk_period / 2.0) clk = 1'b1;
      if (stretch_request) begin
        #(STRETCH);
        last_stretch_end = $realtime;
        stretch_request = 1'b0;
        stretch_ended = 1'b1;
        if (next_period != 0.0) begin
          clk_period = next_period;
          next_period = 0.0;
        end
      end else begin
        #(clk_period / 2.0);
      end
      clk = 1'b0;
    end
  end

  // Mark the cycle after a stretched one, with the new point's fallback value, as the
  // switch unit and the register file do
  always @(posedge clk) begin
    stretch_done <= stretch_ended;
    if (stretch_ended && next_fallback != 0) begin
      fallback = next_fallback;
      fallback_cycles <= 8'(next_fallback);
      next_fallback = 0;
    end
    stretch_ended = 1'b0;
  end

  // Real reference edges
  longint ref_edges = 0;

  always @(posedge ref_clk) begin
    ref_edges++;
  end

  // Tear the crossing word when asked. Where Gray bit 3 and other bits change in one edge,
  // bit 3 reaches the synchronizer at once and the others just after the next controller
  // edge, so that edge samples a mix of the two words, as the spread of the crossing and
  // metastable settling allow. A change of one bit crosses unskewed.
  bit [WORD_W-1:0] skewed_word;
  bit              skew_crossing = 1'b0;
  int              torn_words = 0;

  initial begin
    wait (skew_crossing);
    skewed_word = u_dut.ref_word_r;
    force u_dut.u_sync.i_data = skewed_word;
    forever begin
      bit [WORD_W-1:0] changed;
      @(u_dut.ref_word_r);
      changed = skewed_word ^ u_dut.ref_word_r;
      if ((changed & FAST_BITS) != '0 && (changed & ~FAST_BITS) != '0) begin
        torn_words++;
        skewed_word = (skewed_word & ~FAST_BITS) | (u_dut.ref_word_r & FAST_BITS);
        @(posedge clk);
        #0.01;
      end
      skewed_word = u_dut.ref_word_r;
    end
  end

  // Counted reference time
  longint  counted = 0;
  longint  cycles = 0;
  int      errors = 0;
  bit      in_ref_fault_window = 1'b0;
  bit      fault_seen = 1'b0;
  longint  fault_cycles = 0;
  longint  fault_ticks = 0;
  int      windows_checked = 0;
  int      max_ticks = 0;
  real     excess = 0.0;
  realtime last_edge = 0.0;

  task automatic fail(string message);
    errors++;
    $error("%0t: %s", $realtime, message);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      int limit;
      cycles++;
      counted += ticks;
      if (ticks > max_ticks) begin
        max_ticks = ticks;
      end

      // One tick a cycle at most, but after a stretch
      limit = ($realtime - last_stretch_end < 10 * clk_period) ?
          int'(STRETCH / REF_PERIOD) + 2 : 1;
      if (ticks > limit) begin
        fail($sformatf("%0d ticks in one cycle", ticks));
      end

      if (fault) begin
        fault_seen = 1'b1;
        fault_cycles++;
        fault_ticks += ticks;
        // Add what the fallback rate gains in a plain cycle
        if (last_stretch_end < last_edge) begin
          excess += 16.0 / real'(fallback) - clk_period / REF_PERIOD;
        end
        if (!in_ref_fault_window) begin
          fail("fault with a healthy reference");
        end
      end
      last_edge = $realtime;
    end
  end

  // Ticks that fallback counting gains on real time over a number of cycles
  function automatic longint fallback_excess(longint cycles_in_fault);
    realtime tick_period;
    tick_period = real'(fallback) * clk_period / 16.0;
    return longint'($ceil(real'(cycles_in_fault) * (REF_PERIOD - tick_period) /
                          (tick_period * REF_PERIOD) * clk_period));
  endfunction

  // Window checks
  task automatic check_window(longint counted_start, longint edges_start, string label,
                              longint low_slack, longint high_slack);
    longint counted_delta;
    longint real_delta;
    counted_delta = counted - counted_start;
    real_delta = ref_edges - edges_start;
    windows_checked++;
    if (counted_delta < real_delta - low_slack || counted_delta > real_delta + high_slack) begin
      fail($sformatf("%s: counted %0d ticks, real %0d", label, counted_delta, real_delta));
    end
  endtask

  initial begin
    longint counted_start;
    longint cycles_start;
    longint edges_start;
    realtime stretch_at;
    int stretches;

    if (!$value$plusargs("name=%s", name)) name = "reftime";
    late_reference = $test$plusargs("late_reference");
    fallback_points = $test$plusargs("fallback_points");
    if (!$value$plusargs("many_faults=%d", many_faults)) many_faults = 0;
    fault_switches = $test$plusargs("fault_switches");
    torn_reset = $test$plusargs("torn_reset");
    if (!$value$plusargs("clk_ps=%d", fallback)) fallback = 3125;
    clk_period = real'(fallback) / 1000.0;
    fallback = int'($floor(16.0 * REF_PERIOD / clk_period));
    fallback_cycles = 8'(fallback);
    $display("tb_reftime: controller period %0.3f ns, %0d sixteenths of a cycle a tick in fallback",
             clk_period, fallback);

    if (!late_reference) begin
      // Power-up, reference first
      #300.0 @(posedge ref_clk) ref_rst_n <= 1'b1;
      #200.0 @(posedge clk) rst_n <= 1'b1;
    end else begin
      // Power-up with the reference held in reset for 3 us after the controller
      in_ref_fault_window = 1'b1;
      #500.0 @(posedge clk) rst_n <= 1'b1;
      @(posedge clk);
      counted_start = counted;
      edges_start = ref_edges;
      cycles_start = cycles;
      #3000.0 @(posedge ref_clk) ref_rst_n <= 1'b1;
      #2000.0;
      if (!fault_seen) begin
        fail("no fault while the reference stays in reset");
      end
      if (fault) begin
        fail("fault still raised after the reference started");
      end
      in_ref_fault_window = 1'b0;
      @(posedge clk);
      $display("tb_reftime: late reference: %0d fault cycles, %0d counted, %0d real", fault_cycles,
               counted - counted_start, ref_edges - edges_start);
      check_window(counted_start, edges_start, "late reference", 1,
                   fallback_excess(cycles - cycles_start) + 3);
      fault_seen = 1'b0;
      fault_cycles = 0;
      fault_ticks = 0;
    end

    // Long reference reset at the reset value of every operating point
    if (fallback_points) begin
      for (int p = 0; p < NUM_POINTS; p++) begin
        longint real_delta;
        longint fault_real;
        longint high_slack;
        @(posedge clk);
        clk_period = real'(POINT_PS[p]) / 1000.0;
        fallback = POINT_FALLBACK[p];
        fallback_cycles = 8'(fallback);
        #2000.0;
        @(posedge clk);
        counted_start = counted;
        edges_start = ref_edges;
        fault_cycles = 0;
        fault_seen = 1'b0;
        in_ref_fault_window = 1'b1;
        @(posedge ref_clk) ref_rst_n <= 1'b0;
        #(LONG_RESET_LENGTH) @(posedge ref_clk) ref_rst_n <= 1'b1;
        #3000.0;
        if (!fault_seen || fault) begin
          fail($sformatf("point %0d: fault seen %0b, still raised %0b", p, fault_seen, fault));
        end
        in_ref_fault_window = 1'b0;
        @(posedge clk);
        real_delta = ref_edges - edges_start;
        fault_real = longint'($floor(real'(fault_cycles) * clk_period / REF_PERIOD));
        high_slack = longint'($ceil(FAST_LIMIT * real'(fault_real))) + 2;
        $display("tb_reftime: point %0d, %0d sixteenths at %0.3f ns: %0d fault cycles, %0d counted, %0d real, %0d allowed ahead",
                 p, fallback, clk_period, fault_cycles, counted - counted_start, real_delta,
                 high_slack);
        check_window(counted_start, edges_start, $sformatf("long fallback at point %0d", p), 1,
                     high_slack);
      end
      $display("tb_reftime: %0d cycles, %0d windows, largest step %0d, %0d errors", cycles,
               windows_checked, max_ticks, errors);
      if (errors != 0) begin
        $fatal(1, "tb_reftime: %0d errors", errors);
      end
      $display("PASS %s", name);
      $finish;
    end

    // Reference resets of several lengths, each from the count 48 and with its word torn
    if (torn_reset) begin
      skew_crossing = 1'b1;
      #3000.0;
      for (int r = 0; r < NUM_TORN_RESETS; r++) begin
        int torn_start;
        @(posedge clk);
        counted_start = counted;
        edges_start = ref_edges;
        fault_cycles = 0;
        fault_seen = 1'b0;
        torn_start = torn_words;
        in_ref_fault_window = 1'b1;

        // Start the reset at the edge after the count reaches 48
        wait (u_dut.ref_count_r == TORN_COUNT);
        @(negedge ref_clk) ref_rst_n = 1'b0;
        repeat (TORN_RESET_TICKS[r]) @(posedge ref_clk);
        ref_rst_n <= 1'b1;
        #3000.0;

        // Check the fault, the torn sample and the counted time
        if (!fault_seen || fault) begin
          fail($sformatf("reset %0d: fault seen %0b, still raised %0b", r, fault_seen, fault));
        end
        if (torn_words == torn_start) begin
          fail($sformatf("reset %0d: no torn word crossed", r));
        end
        in_ref_fault_window = 1'b0;
        @(posedge clk);
        $display("tb_reftime: reset of %0d ticks from count %0d: %0d torn words, %0d fault cycles, %0d counted, %0d real",
                 TORN_RESET_TICKS[r], TORN_COUNT, torn_words - torn_start, fault_cycles,
                 counted - counted_start, ref_edges - edges_start);
        check_window(counted_start, edges_start, $sformatf("torn reset %0d", r), 1,
                     fallback_excess(fault_cycles) + 3);
      end
      $display("tb_reftime: %0d cycles, %0d windows, largest step %0d, %0d errors", cycles,
               windows_checked, max_ticks, errors);
      if (errors != 0) begin
        $fatal(1, "tb_reftime: %0d errors", errors);
      end
      $display("PASS %s", name);
      $finish;
    end

    // Many short reference resets, each of its own length and phase
    if (many_faults != 0) begin
      longint drift_start;
      longint drift;
      longint worst_low = 0;
      longint worst_high = 0;
      longint high_bound;
      realtime base_period;
      int     base_fallback;
      base_period = clk_period;
      base_fallback = fallback;
      #3000.0;
      @(posedge clk);
      #(clk_period / 4.0);
      drift_start = counted - ref_edges;
      for (int f = 0; f < many_faults; f++) begin
        realtime hold;
        fault_cycles = 0;
        fault_seen = 1'b0;
        in_ref_fault_window = 1'b1;
        #(real'($urandom_range(40_000)) / 1000.0);
        @(posedge ref_clk) ref_rst_n <= 1'b0;
        hold = 100.0 + real'($urandom_range(8_000_000)) / 1000.0;
        if (fault_switches) begin
          // Switch to another operating point and back inside the reset
          realtime first;
          realtime second;
          int other;
          hold = hold + 1500.0;
          first = 300.0 + real'($urandom_range(int'((hold - 1200.0) * 1000.0))) / 1000.0;
          second = first + 450.0 + real'($urandom_range(int'((hold - first - 450.0) * 1000.0))) /
              1000.0;
          fork
            begin
              #(first);
              do other = $urandom_range(NUM_POINTS - 1);
              while (POINT_FALLBACK[other] == base_fallback);
              next_period = real'(POINT_PS[other]) / 1000.0;
              next_fallback = POINT_FALLBACK[other];
              stretch_request = 1'b1;
              #(second - first);
              next_period = base_period;
              next_fallback = base_fallback;
              stretch_request = 1'b1;
            end
            #(hold);
          join
          @(posedge ref_clk) ref_rst_n <= 1'b1;
        end else begin
          #(hold) @(posedge ref_clk) ref_rst_n <= 1'b1;
        end
        #(1500.0 + real'($urandom_range(1_500_000)) / 1000.0);
        if (!fault_seen || fault) begin
          fail($sformatf("fault %0d: fault seen %0b, still raised %0b", f, fault_seen, fault));
        end
        in_ref_fault_window = 1'b0;
        @(posedge clk);
        #(clk_period / 4.0);
        drift = counted - ref_edges - drift_start;
        if (drift < worst_low) worst_low = drift;
        if (drift > worst_high) worst_high = drift;
        if (f % 10 == 9) begin
          $display("tb_reftime: after %0d faults the count is %0d ticks off real time, %0.2f from the fallback rate",
                   f + 1, drift, excess);
        end
      end
      high_bound = longint'($ceil(excess)) + 2;
      $display("tb_reftime: %0d faults, count %0d to %0d ticks off real time, allowed -2 to %0d",
               many_faults, worst_low, worst_high, high_bound);
      if (worst_low < -2 || worst_high > high_bound) begin
        fail($sformatf("count drifted %0d to %0d ticks from real time over %0d faults", worst_low,
                       worst_high, many_faults));
      end
      $display("tb_reftime: %0d cycles, %0d windows, largest step %0d, %0d errors", cycles,
               windows_checked, max_ticks, errors);
      if (errors != 0) begin
        $fatal(1, "tb_reftime: %0d errors", errors);
      end
      $display("PASS %s", name);
      $finish;
    end

    // Clean windows, with a stretch inside each
    stretches = 0;
    #1000.0;
    for (int w = 0; w < 5; w++) begin
      realtime window_start;
      @(posedge clk);
      window_start = $realtime;
      counted_start = counted;
      edges_start = ref_edges;
      stretch_at = $realtime + 1500.0 + $urandom_range(2000);
      #(stretch_at - $realtime) stretch_request = 1'b1;
      stretches++;
      #(window_start + WINDOW - $realtime);
      @(posedge clk);
      check_window(counted_start, edges_start, $sformatf("window %0d", w), 1, 1);
    end
    $display("tb_reftime: %0d windows with %0d stretches checked, %0d errors", windows_checked,
             stretches, errors);

    // Reset of the reference domain alone
    #2000.0;
    @(posedge clk);
    counted_start = counted;
    edges_start = ref_edges;
    in_ref_fault_window = 1'b1;
    #2000.0;
    @(posedge ref_clk) ref_rst_n <= 1'b0;
    #(REF_RESET_LENGTH) @(posedge ref_clk) ref_rst_n <= 1'b1;
    #3000.0;
    if (!fault_seen) begin
      fail("no fault during the reference reset");
    end
    if (fault) begin
      fail("fault still raised after the reference restarted");
    end
    in_ref_fault_window = 1'b0;
    @(posedge clk);
    begin
      longint real_delta;
      longint extra;
      real_delta = ref_edges - edges_start;
      extra = fallback_excess(fault_cycles);
      $display("tb_reftime: reference reset: %0d fault cycles, %0d fallback ticks, %0d counted, %0d real",
               fault_cycles, fault_ticks, counted - counted_start, real_delta);
      check_window(counted_start, edges_start, "reference reset", 1, extra + 3);
    end

    // Clean windows after the restart
    for (int w = 0; w < 2; w++) begin
      @(posedge clk);
      counted_start = counted;
      edges_start = ref_edges;
      #(WINDOW);
      @(posedge clk);
      check_window(counted_start, edges_start, $sformatf("after reference reset %0d", w), 1, 1);
    end

    // Reset of the controller domain alone
    #2000.0;
    @(posedge clk) rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    if (ticks > 1) begin
      fail("jump after the controller reset");
    end
    for (int w = 0; w < 3; w++) begin
      @(posedge clk);
      counted_start = counted;
      edges_start = ref_edges;
      #(WINDOW);
      @(posedge clk);
      check_window(counted_start, edges_start, $sformatf("after controller reset %0d", w), 1, 1);
    end

    $display("tb_reftime: %0d cycles, %0d windows, largest step %0d, %0d errors", cycles,
             windows_checked, max_ticks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_reftime: %0d errors", errors);
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
