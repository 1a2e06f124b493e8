// Audio DMA model on the real-time port

class bsl_audio_dma;
  bsl_axi_master   axi;
  string           name;

  // Programmed rate and rings
  real             play_rate;
  real             capture_rate;
  int              burst_bytes = 64;
  real             fifo_us = 10.0;
  logic [AXI_ADDR_W-1:0] play_base;
  logic [AXI_ADDR_W-1:0] capture_base;
  int              ring_bytes = 4096;
  logic [AXI_ID_W-1:0] play_id = 1;
  logic [AXI_ID_W-1:0] capture_id = 2;

  // FIFO state in bytes
  real             play_capacity;
  real             play_level;
  real             play_requested;
  bit              play_started;
  bit              play_empty;
  real             capture_capacity;
  real             capture_level;
  int              play_offset;
  int              capture_offset;
  real             last_ns;
  bit              enabled;

  bsl_axi_txn      play_reads[$];
  bsl_axi_txn      capture_writes[$];

  // Lowest playback level once playing, in bytes
  real             lowest_level = -1.0;

  int              underruns;
  int              overflows;
  int              play_bursts;
  int              capture_bursts;
  longint unsigned worst_latency;

  function new(string name, bsl_axi_master axi);
    this.name = name;
    this.axi = axi;
  endfunction

  // Rates in bytes per microsecond, which is MB/s
  function void configure(real play_rate, real capture_rate, logic [AXI_ADDR_W-1:0] play_base,
                          logic [AXI_ADDR_W-1:0] capture_base);
    this.play_rate = play_rate;
    this.capture_rate = capture_rate;
    this.play_base = play_base;
    this.capture_base = capture_base;
    play_capacity = play_rate * fifo_us;
    if (play_capacity < 2 * burst_bytes) play_capacity = 2 * burst_bytes;
    capture_capacity = capture_rate * fifo_us;
    if (capture_capacity < 2 * burst_bytes) capture_capacity = 2 * burst_bytes;
  endfunction

  function int size_log2();
    return (burst_bytes >= 16) ? 4 : $clog2(burst_bytes);
  endfunction

  function int burst_len();
    return (burst_bytes >= 16) ? burst_bytes / 16 - 1 : 0;
  endfunction

  task start();
    enabled = 1;
    last_ns = axi.vif.now_ns;
    fork
      forever begin
        @(posedge axi.vif.clk);
        if (enabled) step();
      end
    join_none
  endtask

  function void stop();
    enabled = 0;
  endfunction

  function void step();
    real elapsed;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    bsl_axi_txn t;
    elapsed = (axi.vif.now_ns - last_ns) / 1000.0;
    last_ns = axi.vif.now_ns;

    // Retire finished bursts
    while (play_reads.size() > 0 && (play_reads[0].done || play_reads[0].abandoned)) begin
      t = play_reads.pop_front();
      if (t.done) begin
        play_level += burst_bytes;
        if (t.done_cycle - t.accept_cycle > worst_latency) worst_latency = t.done_cycle - t.accept_cycle;
      end
      play_requested -= burst_bytes;
    end
    while (capture_writes.size() > 0 && (capture_writes[0].done || capture_writes[0].abandoned))
      void'(capture_writes.pop_front());

    // Playback drains after the first fill
    if (play_rate > 0) begin
      if (!play_started && play_level >= play_capacity - burst_bytes) play_started = 1;
      if (play_started) begin
        play_level -= play_rate * elapsed;
        if (play_level < 0) begin
          if (!play_empty) begin
            underruns++;
            $error("%s: playback FIFO underrun at cycle %0d", name, axi.vif.cycle);
          end
          play_empty = 1;
          play_level = 0;
        end else begin
          play_empty = 0;
        end
        if (lowest_level < 0.0 || play_level < lowest_level) lowest_level = play_level;
      end
      if (play_level + play_requested + burst_bytes <= play_capacity) begin
        t = axi.read(play_base + play_offset, burst_len(), size_log2(), BURST_INCR, play_id);
        play_reads.push_back(t);
        play_requested += burst_bytes;
        play_offset = (play_offset + burst_bytes) % ring_bytes;
        play_bursts++;
      end
    end

    // Capture fills and is written out a burst at a time
    if (capture_rate > 0) begin
      capture_level += capture_rate * elapsed;
      if (capture_level > capture_capacity) begin
        overflows++;
        $error("%s: capture FIFO overflow at cycle %0d", name, axi.vif.cycle);
        capture_level = capture_capacity;
      end
      if (capture_level >= burst_bytes) begin
        data.delete();
        strb.delete();
        for (int i = 0; i <= burst_len(); i++) begin
          data.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
          strb.push_back('1);
        end
        t = axi.write(capture_base + capture_offset, burst_len(), size_log2(), BURST_INCR,
                      capture_id, data, strb);
        capture_writes.push_back(t);
        capture_level -= burst_bytes;
        capture_offset = (capture_offset + burst_bytes) % ring_bytes;
        capture_bursts++;
      end
    end
  endfunction

  // Playback time left in the FIFO at its lowest
  function real lowest_level_us();
    return (play_rate > 0.0 && lowest_level >= 0.0) ? lowest_level / play_rate : 0.0;
  endfunction

  function void report();
    $display("%s: %0d playback and %0d capture bursts, %0d underruns, %0d overflows, worst read latency %0d cycles",
             name, play_bursts, capture_bursts, underruns, overflows, worst_latency);
  endfunction
endclass
