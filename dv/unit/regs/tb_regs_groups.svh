// Error capture, start commands and counter tests of the register testbench

  // Error sources in the order of their index
  localparam string ERR_NAMES[NUM_ERR] = '{
    "DECERR",
    "SLVERR",
    "INIT_TIMEOUT",
    "TRAIN_FAIL",
    "PHY",
    "HANDSHAKE",
    "TEMP_RANGE",
    "TEMP_MISS",
    "WINDOW",
    "REF_FAULT",
    "REF_MISS"
  };

  function automatic err_event_t random_event();
    err_event_t event_data;
    event_data.valid = 1'b1;
    event_data.port = PORT_W'($urandom);
    event_data.addr = {1'($urandom), $urandom};
    event_data.info = 8'($urandom);
    return event_data;
  endfunction

  // Raise one event for one cycle
  task automatic pulse_event(int source, err_event_t event_data);
    @(posedge clk);
    #0.5;
    err[source] = event_data;
    @(posedge clk);
    #0.5;
    err[source] = '0;
  endtask

  task automatic read_irq_status(output logic [31:0] word);
    read_reg(12'(regs_field_offset(find_field("IRQ_STATUS.REF_FAULT"))), word);
  endtask

  function automatic logic [31:0] irq_mask(string source);
    return regs_field_mask(find_field({"IRQ_STATUS.", source}));
  endfunction

  // Compare the capture of a source with an event
  task automatic check_capture(int source, err_event_t expected, string label);
    logic [31:0] address;
    logic [31:0] high;
    logic [31:0] port;
    logic [31:0] info;
    read_field("ERR_ADDR.ADDR", source, address);
    read_field("ERR_INFO.ADDR_HIGH", source, high);
    read_field("ERR_INFO.PORT", source, port);
    read_field("ERR_INFO.INFO", source, info);
    if (address !== expected.addr[31:0] || high !== 32'(expected.addr[32]) ||
        port !== 32'(expected.port) || info !== 32'(expected.info)) begin
      fail($sformatf("%s: %s capture 0x%0x%08x port %0d info 0x%0x, expected 0x%0x%08x %0d 0x%0x",
                     label, ERR_NAMES[source], high, address, port, info, expected.addr[32],
                     expected.addr[31:0], expected.port, expected.info));
    end
  endtask

  // Capture, write-one-to-clear, enable and the level interrupt of every source
  task automatic check_error_capture();
    logic [31:0] word;
    logic [31:0] status_address;
    logic [31:0] enable_address;
    status_address = regs_field_offset(find_field("IRQ_STATUS.REF_FAULT"));
    enable_address = regs_field_offset(find_field("IRQ_ENABLE.REF_FAULT"));
    write_reg(12'(status_address), 32'hFFFF_FFFF);
    write_reg(12'(enable_address), 32'h0);

    for (int e = 0; e < NUM_ERR; e++) begin
      err_event_t first;
      err_event_t second;
      err_event_t third;
      logic [31:0] mask;
      if (e == int'(regs_constant("ERR_REF_FAULT"))) continue;
      mask = irq_mask(ERR_NAMES[e]);
      first = random_event();
      second = random_event();
      third = random_event();

      // The first event sets the bit and is captured, with the interrupt masked
      pulse_event(e, first);
      read_irq_status(word);
      if (word !== mask) fail($sformatf("%s event gives status 0x%08x", ERR_NAMES[e], word));
      check_capture(e, first, "first event");
      if (irq !== 1'b0) fail($sformatf("%s raised the interrupt while disabled", ERR_NAMES[e]));

      // A later event is counted in the bit but not captured
      pulse_event(e, second);
      check_capture(e, first, "second event");

      // Enable, then clear with a write of 1
      write_reg(12'(enable_address), mask);
      #0.5;
      if (irq !== 1'b1) fail($sformatf("%s interrupt not raised once enabled", ERR_NAMES[e]));
      write_reg(12'(status_address), ~mask);
      #0.5;
      if (irq !== 1'b1) fail($sformatf("%s cleared by a write to other bits", ERR_NAMES[e]));
      write_reg(12'(status_address), mask);
      #0.5;
      if (irq !== 1'b0) fail($sformatf("%s interrupt not cleared", ERR_NAMES[e]));
      read_irq_status(word);
      if (word !== '0) fail($sformatf("%s clear leaves status 0x%08x", ERR_NAMES[e], word));

      // After the clear the next event is captured
      pulse_event(e, third);
      check_capture(e, third, "event after a clear");
      if (irq !== 1'b1) fail($sformatf("%s event after a clear missed", ERR_NAMES[e]));

      // An event in the cycle of the clear wins and is captured
      first = random_event();
      fork
        write_reg(12'(status_address), mask);
        begin
          wait (penable === 1'b1);
          err[e] = first;
          @(posedge clk);
          #0.5;
          err[e] = '0;
        end
      join
      read_irq_status(word);
      if (word !== mask) fail($sformatf("%s event lost to a clear in its cycle", ERR_NAMES[e]));
      check_capture(e, first, "event in the cycle of the clear");

      write_reg(12'(enable_address), 32'h0);
      write_reg(12'(status_address), mask);
    end

    // Two sources in one cycle are both kept
    begin
      err_event_t first;
      err_event_t second;
      first = random_event();
      second = random_event();
      @(posedge clk);
      #0.5;
      err[0] = first;
      err[ERR_WINDOW] = second;
      @(posedge clk);
      #0.5;
      err = '0;
      read_irq_status(word);
      if (word !== (irq_mask(ERR_NAMES[0]) | irq_mask(ERR_NAMES[ERR_WINDOW]))) begin
        fail($sformatf("two sources in one cycle give status 0x%08x", word));
      end
      check_capture(0, first, "two sources");
      check_capture(ERR_WINDOW, second, "two sources");
      write_reg(12'(status_address), 32'hFFFF_FFFF);
    end

    // The reference fault captures nothing
    ref_fault = 1'b1;
    repeat (2) @(posedge clk);
    check_capture(int'(regs_constant("ERR_REF_FAULT")), '0, "reference fault");
    ref_fault = 1'b0;
    write_reg(12'(status_address), 32'hFFFF_FFFF);
    $display("tb_regs: capture, clear, enable and interrupt of %0d error sources checked",
             NUM_ERR);
  endtask

  // A stand-in for the switch unit: busy from two cycles after the start
  int switch_busy_cycles = 20;
  int switch_pulses = 0;
  int init_pulses = 0;
  logic [POINT_W-1:0] pulse_target;

  always @(posedge clk) begin
    if (rst_n && switch_start) begin
      switch_pulses++;
      pulse_target = switch_target;
      if (switch_busy_cycles > 0) begin
        fork
          begin
            @(posedge clk);
            #0.5;
            freq_status.busy = 1'b1;
            freq_status.target = pulse_target;
            repeat (switch_busy_cycles) @(posedge clk);
            #0.5;
            freq_status.busy = 1'b0;
          end
        join_none
      end
    end
    if (rst_n && init_start) begin
      init_pulses++;
    end
  end

  // Switch and initialization starts, and the refusals
  task automatic check_commands();
    logic [31:0] word;
    logic [31:0] switch_ctrl;
    logic [31:0] init_ctrl;
    logic [31:0] start_switch;
    logic [31:0] start_init;
    int          target_field;
    switch_ctrl = regs_field_offset(find_field("SWITCH_CTRL.START"));
    init_ctrl = regs_field_offset(find_field("INIT_CTRL.START"));
    start_switch = regs_field_mask(find_field("SWITCH_CTRL.START"));
    start_init = regs_field_mask(find_field("INIT_CTRL.START"));
    target_field = find_field("SWITCH_CTRL.TARGET");
    write_reg(12'(regs_field_offset(find_field("IRQ_STATUS.REF_FAULT"))), 32'hFFFF_FFFF);

    // The boot handshake of the switch unit raises no interrupt
    #0.5 freq_status.busy = 1'b1;
    repeat (5) @(posedge clk);
    #0.5 freq_status.busy = 1'b0;
    repeat (2) @(posedge clk);
    read_irq_status(word);
    if (word !== '0) fail($sformatf("switch unit busy without a start gives 0x%08x", word));

    // A switch before initialization is refused
    write_reg(12'(switch_ctrl), start_switch | (32'd1 << regs_field_shift(target_field)), 4'hF,
              1'b1);
    repeat (3) @(posedge clk);
    if (switch_pulses != 0) fail("refused switch started");

    // Initialization starts once, and a write without START starts nothing
    write_reg(12'(init_ctrl), 32'h0);
    write_reg(12'(init_ctrl), start_init);
    write_reg(12'(init_ctrl), start_init, 4'hF, 1'b1);
    repeat (3) @(posedge clk);
    if (init_pulses != 1) fail($sformatf("%0d initialization starts, expected 1", init_pulses));
    read_reg(12'(init_ctrl), word);
    if (word !== '0) fail("INIT_CTRL reads nonzero");

    // Initialization ends
    #0.5 init_status.done = 1'b1;
    repeat (2) @(posedge clk);
    read_irq_status(word);
    if (word !== irq_mask("INIT_DONE")) fail($sformatf("initialization end gives 0x%08x", word));

    // A switch starts, a second start while it runs is refused
    for (int round = 0; round < 3; round++) begin
      logic [POINT_W-1:0] target;
      target = POINT_W'($urandom);
      write_reg(12'(regs_field_offset(find_field("IRQ_STATUS.REF_FAULT"))), 32'hFFFF_FFFF);
      write_reg(12'(switch_ctrl), start_switch | (32'(target) << regs_field_shift(target_field)));
      write_reg(12'(switch_ctrl), start_switch, 4'hF, 1'b1);
      read_field("SWITCH_STATUS.BUSY", 0, word);
      if (word !== 1) fail("switch not busy after its start");
      repeat (8) @(posedge clk);
      write_reg(12'(switch_ctrl), start_switch, 4'hF, 1'b1);
      wait (freq_status.busy === 1'b0);
      repeat (2) @(posedge clk);
      if (switch_pulses != round + 1) fail($sformatf("%0d switch starts", switch_pulses));
      if (pulse_target !== target) fail($sformatf("switch target %0d, wrote %0d", pulse_target,
                                                 target));
      read_irq_status(word);
      if (word !== irq_mask("SWITCH_DONE")) fail($sformatf("switch end gives 0x%08x", word));
    end

    // A switch that the switch unit finishes without raising busy still ends
    switch_busy_cycles = 0;
    write_reg(12'(regs_field_offset(find_field("IRQ_STATUS.REF_FAULT"))), 32'hFFFF_FFFF);
    write_reg(12'(switch_ctrl), start_switch);
    repeat (6) @(posedge clk);
    read_irq_status(word);
    if (word !== irq_mask("SWITCH_DONE")) fail("switch without busy did not end");
    write_reg(12'(switch_ctrl), start_switch);
    repeat (6) @(posedge clk);
    if (switch_pulses != 5) fail($sformatf("%0d switch starts, expected 5", switch_pulses));
    switch_busy_cycles = 20;

    // Leave the units idle, as a controller reset would
    init_status = '0;
    freq_status = '0;
    repeat (2) @(posedge clk);
    write_reg(12'(regs_field_offset(find_field("IRQ_STATUS.REF_FAULT"))), 32'hFFFF_FFFF);
    $display("tb_regs: switch and initialization starts and refusals checked");
  endtask

  // Port statistics and the model of the counters
  typedef struct {
    longint bursts;
    longint bytes;
    longint latency_sum;
    longint latency_max;
    bit     saturated;
  } count_model_t;

  localparam longint BURSTS_MAX = (64'd1 << 32) - 1;
  localparam longint SUM_MAX = (64'd1 << 48) - 1;
  localparam int LATENCY_MAX = 65535;
  localparam int BURST_BYTES_MAX = 8191;

  count_model_t model_live[NUM_PORTS][2];
  count_model_t model_snapshot[NUM_PORTS][2];
  bit           model_running = 1'b0;
  bit           events_on = 1'b0;

  // Add one burst. Every counter stops at its largest value, and reaching it
  // sets the saturation flag, as does a burst size that the port clamped.
  function automatic void model_add(ref count_model_t count, input int latency, input int bytes);
    count.bursts = (count.bursts < BURSTS_MAX) ? count.bursts + 1 : BURSTS_MAX;
    count.bytes = (count.bytes + bytes < SUM_MAX) ? count.bytes + bytes : SUM_MAX;
    count.latency_sum = (count.latency_sum + latency < SUM_MAX) ? count.latency_sum + latency :
        SUM_MAX;
    if (latency > count.latency_max) count.latency_max = latency;
    if (count.bursts == BURSTS_MAX || count.bytes == SUM_MAX || count.latency_sum == SUM_MAX ||
        count.latency_max == LATENCY_MAX || bytes == BURST_BYTES_MAX) begin
      count.saturated = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && model_running) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_stat[p].rd_done) model_add(model_live[p][0], port_stat[p].rd_latency,
                                            port_stat[p].rd_bytes);
        if (port_stat[p].wr_done) model_add(model_live[p][1], port_stat[p].wr_latency,
                                            port_stat[p].wr_bytes);
      end
    end
    #0.5;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_stat[p] = '0;
      if (events_on) begin
        port_stat[p].rd_done = ($urandom_range(99) < 60);
        port_stat[p].rd_latency = ($urandom_range(9) == 0) ? 16'($urandom) :
            16'($urandom_range(20, 200));
        port_stat[p].rd_bytes = 13'($urandom_range(1, 4096));
        port_stat[p].wr_done = ($urandom_range(99) < 40);
        port_stat[p].wr_latency = 16'($urandom_range(10, 400));
        port_stat[p].wr_bytes = 13'($urandom_range(1, 4096));
      end
    end
  end

  // Run traffic for some cycles, then leave the inputs quiet
  task automatic run_events(int cycles);
    events_on = 1'b1;
    repeat (cycles) @(posedge clk);
    events_on = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic counter_command(string command);
    write_reg(12'(regs_field_offset(find_field("CNT_CTRL.START"))),
              regs_field_mask(find_field({"CNT_CTRL.", command})));
  endtask

  // Read every counter of the snapshot and compare it with the model
  task automatic check_snapshot(string label);
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] value;
    logic [ 7:0] saturated;
    longint      expected;
    saturated = '0;
    for (int p = 0; p < 4; p++) begin
      for (int d = 0; d < 2; d++) begin
        count_model_t model;
        int           copy;
        copy  = 2 * p + d;
        model = (p < NUM_PORTS) ? model_snapshot[p%NUM_PORTS][d] : '{0, 0, 0, 0, 0};
        saturated[copy] = model.saturated;
        read_field("CNT_BURSTS.COUNT", copy, value);
        if (value !== 32'(model.bursts)) begin
          fail($sformatf("%s: port %0d direction %0d bursts %0d, expected %0d", label, p, d,
                         value, model.bursts));
        end
        read_field("CNT_BYTES_LO.COUNT", copy, low);
        read_field("CNT_BYTES_HI.COUNT", copy, high);
        expected = model.bytes;
        if ({high[15:0], low} !== 48'(expected)) begin
          fail($sformatf("%s: port %0d direction %0d bytes %0d, expected %0d", label, p, d,
                         {high[15:0], low}, expected));
        end
        read_field("CNT_LAT_SUM_LO.CYCLES", copy, low);
        read_field("CNT_LAT_SUM_HI.CYCLES", copy, high);
        expected = model.latency_sum;
        if ({high[15:0], low} !== 48'(expected)) begin
          fail($sformatf("%s: port %0d direction %0d latency sum %0d, expected %0d", label, p, d,
                         {high[15:0], low}, expected));
        end
        read_field("CNT_LAT_MAX.CYCLES", copy, value);
        if (value !== 32'(model.latency_max)) begin
          fail($sformatf("%s: port %0d direction %0d worst latency %0d, expected %0d", label, p,
                         d, value, model.latency_max));
        end
      end
    end
    read_field("CNT_STATUS.SATURATED", 0, value);
    if (value !== 32'(saturated)) begin
      fail($sformatf("%s: saturation bits 0x%02x, expected 0x%02x", label, value, saturated));
    end
  endtask

  task automatic model_clear();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int d = 0; d < 2; d++) begin
        model_live[p][d] = '{0, 0, 0, 0, 0};
      end
    end
  endtask

  // Counter window and snapshot driven by completed bursts
  task automatic check_counters();
    logic [31:0] value;

    // Nothing counts before a window opens
    run_events(50);
    counter_command("SNAPSHOT");
    model_snapshot = model_live;
    check_snapshot("before the window");
    read_field("CNT_STATUS.RUNNING", 0, value);
    if (value !== 0) fail("counters run before a start");

    // Open a window and take a snapshot while it runs
    counter_command("START");
    model_clear();
    model_running = 1'b1;
    run_events(300);
    counter_command("SNAPSHOT");
    model_snapshot = model_live;
    read_field("CNT_STATUS.RUNNING", 0, value);
    if (value !== 1) fail("counters not running after a start");

    // The snapshot holds while traffic goes on
    events_on = 1'b1;
    check_snapshot("open window");
    events_on = 1'b0;
    repeat (2) @(posedge clk);

    // Close the window, then traffic is not counted
    counter_command("STOP");
    model_running = 1'b0;
    run_events(200);
    counter_command("SNAPSHOT");
    model_snapshot = model_live;
    check_snapshot("closed window");
    read_field("CNT_STATUS.RUNNING", 0, value);
    if (value !== 0) fail("counters running after a stop");

    // START with SNAPSHOT copies the old window and opens a cleared one
    model_running = 1'b1;
    write_reg(12'(regs_field_offset(find_field("CNT_CTRL.START"))),
              regs_field_mask(find_field("CNT_CTRL.START")) |
              regs_field_mask(find_field("CNT_CTRL.SNAPSHOT")));
    model_snapshot = model_live;
    model_clear();
    check_snapshot("restart");
    run_events(250);
    counter_command("SNAPSHOT");
    model_snapshot = model_live;
    check_snapshot("second window");
    counter_command("STOP");
    model_running = 1'b0;
    $display("tb_regs: counter windows and snapshots of %0d ports checked", NUM_PORTS);
  endtask

  // Complete one burst on one port and direction in the next cycle
  task automatic complete_burst(int port, int direction, int latency, int bytes);
    @(posedge clk);
    #1;
    if (direction == 0) begin
      port_stat[port].rd_done = 1'b1;
      port_stat[port].rd_latency = 16'(latency);
      port_stat[port].rd_bytes = 13'(bytes);
    end else begin
      port_stat[port].wr_done = 1'b1;
      port_stat[port].wr_latency = 16'(latency);
      port_stat[port].wr_bytes = 13'(bytes);
    end
    @(posedge clk);
  endtask

  // Saturation bits of single bursts at and below the largest values
  task automatic check_saturation();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int d = 0; d < 2; d++) begin
        counter_command("START");
        model_clear();
        model_running = 1'b1;
        complete_burst(p, d, LATENCY_MAX - 1, 4096);
        counter_command("SNAPSHOT");
        model_snapshot = model_live;
        check_snapshot($sformatf("latency %0d on port %0d direction %0d", LATENCY_MAX - 1, p,
                                 d));

        complete_burst(p, d, LATENCY_MAX, 64);
        counter_command("SNAPSHOT");
        model_snapshot = model_live;
        check_snapshot($sformatf("latency %0d on port %0d direction %0d", LATENCY_MAX, p, d));

        counter_command("START");
        model_clear();
        complete_burst(p, d, 20, BURST_BYTES_MAX);
        counter_command("SNAPSHOT");
        model_snapshot = model_live;
        check_snapshot($sformatf("clamped burst size on port %0d direction %0d", p, d));
        $display("tb_regs: saturation of port %0d direction %0d checked", p, d);
      end
    end
    counter_command("STOP");
    model_running = 1'b0;
  endtask
