// PHY model

module bsl_phy_model
  import bsl_pkg::*;
#(
  parameter int NUM_RANKS = 1,
  parameter int CHANNEL = 0,
  parameter int RDDATA = int'(TIMING_DEFAULT.rddata),
  parameter int WRDATA = int'(TIMING_DEFAULT.wrdata),
  parameter real RELOCK_NS = 2000.0,
  parameter real TRAIN_NS = 1000.0,
  parameter bit START_INITIALIZED = 1'b1
) (
  input  logic                   i_clk,
  input  bsl_pkg::dfi_cmd_t [3:0] i_dfi_cmd,
  input  logic [3:0]             i_dfi_wrdata_en,
  input  logic [127:0]           i_dfi_wrdata,
  input  logic [15:0]            i_dfi_wrdata_mask,
  output logic [3:0]             o_dfi_rddata_valid,
  output logic [127:0]           o_dfi_rddata,
  input  logic                   i_dram_reset_n,
  input  logic                   i_phy_init_start,
  input  logic [1:0]             i_phy_freq,
  output logic                   o_phy_init_complete,
  input  logic                   i_phy_train_req,
  input  logic [2:0]             i_phy_train_step,
  output logic                   o_phy_train_done,
  output logic                   o_phy_train_fail,
  output logic                   o_phyupd_req,
  input  logic                   i_phyupd_ack,
  input  logic                   i_ctrlupd_req,
  output logic                   o_ctrlupd_ack,
  output logic                   o_phymstr_req,
  input  logic                   i_phymstr_ack,
  output logic                   o_phy_error
);

  timeunit 1ns;
  timeprecision 1ps;

  typedef enum int {
    WINDOW_IDLE,
    WINDOW_WAIT,
    WINDOW_OPEN,
    WINDOW_CLOSE,
    WINDOW_HELD
  } window_e;

  typedef enum int {
    TRAIN_IDLE,
    TRAIN_RUN,
    TRAIN_DONE
  } train_e;

  // Write burst waiting for its data
  typedef struct packed {
    longint       start;
    int           beats;
    int           received;
    logic [511:0] data;
    logic [63:0]  mask;
  } write_burst_t;

  localparam real TIME_EPS = 0.001;
  localparam longint UNKNOWN_CYCLES = 16;

  bsl_lpddr4_model #(
    .NUM_RANKS        (NUM_RANKS),
    .CHANNEL          (CHANNEL),
    .START_INITIALIZED(START_INITIALIZED)
  ) u_dev ();

  // Knobs
  int          rddata = RDDATA;
  int          wrdata = WRDATA;
  real         relock_ns = RELOCK_NS;
  real         train_ns = TRAIN_NS;
  logic [7:0]  train_fail_mask = 8'h00;
  logic [7:0]  train_hang_mask = 8'h00;
  bit          check_stretch = 1'b1;
  real         phyupd_window_ns = 100.0;
  real         phyupd_interval_ns = 0.0;
  real         phyupd_max_wait_ns = 0.0;
  real         phymstr_window_ns = 500.0;
  real         phymstr_max_wait_ns = 0.0;
  bit          stuck_request = 1'b0;
  int          ctrlupd_delay = 2;
  bit          ctrlupd_refuse = 1'b0;
  bit          phy_error = 1'b0;

  // Clock tracking
  bit          have_edge = 1'b0;
  longint      cycle = 0;
  real         edge_ns = 0.0;
  real         last_length_ns = 0.0;

  // Data in flight
  logic [31:0]  read_beat [longint];
  write_burst_t write_bursts [$];

  // Handshake state
  bit          prev_init_start = 1'b0;
  logic [1:0]  prev_freq = 2'd0;
  bit          prev_dram_reset = 1'b0;
  bit          freq_seen = 1'b0;
  bit          relocking = 1'b0;
  real         relock_end_ns;
  train_e      train_state = TRAIN_IDLE;
  logic [2:0]  train_step;
  real         train_end_ns;
  window_e     phyupd_state = WINDOW_IDLE;
  bit          phyupd_pending = 1'b0;
  real         phyupd_request_ns;
  real         phyupd_end_ns;
  real         phyupd_next_ns = 0.0;
  bit          phyupd_late = 1'b0;
  window_e     phymstr_state = WINDOW_IDLE;
  bit          phymstr_pending = 1'b0;
  real         phymstr_request_ns;
  real         phymstr_end_ns;
  bit          phymstr_late = 1'b0;
  bit          ctrlupd_active = 1'b0;
  int          ctrlupd_count_down;

  // Counters
  int          relock_count = 0;
  int          train_count = 0;
  int          phyupd_count = 0;
  int          phymstr_count = 0;
  int          ctrlupd_count = 0;
  real         phyupd_wait_ns = 0.0;
  real         phymstr_wait_ns = 0.0;
  int          train_log [$];
  longint      phyupd_ack_start;
  longint      phyupd_ack_cycles = 0;
  longint      phyupd_ack_longest = 0;
  int          phyupd_cut_count = 0;
  int          phyupd_regrant_count = 0;
  int          phymstr_regrant_count = 0;
  longint      phymstr_ack_start;
  longint      phymstr_ack_cycles = 0;
  int          phymstr_cut_count = 0;

  // Knob tasks

  task automatic set_rddata(int value);
    rddata = value;
  endtask

  task automatic set_wrdata(int value);
    wrdata = value;
  endtask

  task automatic set_relock_ns(real value);
    relock_ns = value;
  endtask

  // Bit s of fail_mask fails training step s
  task automatic set_train(real time_ns, logic [7:0] fail_mask);
    train_ns = time_ns;
    train_fail_mask = fail_mask;
  endtask

  // Bit s of hang_mask makes training step s run forever, for the controller's timeout
  task automatic set_train_hang(logic [7:0] hang_mask);
    train_hang_mask = hang_mask;
  endtask

  // An uninitialized PHY and device: no command is legal before the power-up sequence
  task automatic power_off();
    o_phy_init_complete <= 1'b0;
    relocking = 1'b0;
    train_state = TRAIN_IDLE;
    train_log.delete();
    u_dev.power_off();

    // A reset pin already low counts from now
    if (prev_dram_reset) u_dev.dram_reset(1'b1);
  endtask

  task automatic set_check_stretch(bit enable);
    check_stretch = enable;
  endtask

  task automatic request_phyupd(real window_ns);
    phyupd_window_ns = window_ns;
    phyupd_pending = 1'b1;
  endtask

  // Request an update window every interval_ns, zero turns it off
  task automatic set_phyupd_interval(real interval_ns, real window_ns);
    phyupd_interval_ns = interval_ns;
    phyupd_window_ns = window_ns;
    phyupd_next_ns = $realtime + interval_ns;
  endtask

  task automatic set_max_wait(real phyupd_ns, real phymstr_ns);
    phyupd_max_wait_ns = phyupd_ns;
    phymstr_max_wait_ns = phymstr_ns;
  endtask

  // A stuck PHY keeps its update or master request high once granted, also after
  // the controller drops the acknowledge, until this is cleared
  task automatic set_stuck_request(bit enable);
    stuck_request = enable;
  endtask

  task automatic request_phymstr(real window_ns);
    phymstr_window_ns = window_ns;
    phymstr_pending = 1'b1;
  endtask

  task automatic set_ctrlupd(int delay_cycles, bit refuse);
    ctrlupd_delay = delay_cycles;
    ctrlupd_refuse = refuse;
  endtask

  task automatic set_phy_error(bit value);
    phy_error = value;
  endtask

  // Drop the data in flight without a report, for a controller reset in mid-traffic
  task automatic flush();
    read_beat.delete();
    write_bursts.delete();
    u_dev.write_queue.delete();
  endtask

  // Counter access

  function automatic longint get_cycle();
    return cycle;
  endfunction

  function automatic int get_relock_count();
    return relock_count;
  endfunction

  function automatic int get_train_count();
    return train_count;
  endfunction

  function automatic int get_phyupd_count();
    return phyupd_count;
  endfunction

  function automatic int get_phymstr_count();
    return phymstr_count;
  endfunction

  function automatic int get_ctrlupd_count();
    return ctrlupd_count;
  endfunction

  function automatic real get_phyupd_wait_ns();
    return phyupd_wait_ns;
  endfunction

  function automatic real get_phymstr_wait_ns();
    return phymstr_wait_ns;
  endfunction

  // Acknowledge length of the last update and master windows, in controller cycles, and
  // the windows whose acknowledge dropped while the request was still high
  function automatic longint get_phyupd_ack_cycles();
    return phyupd_ack_cycles;
  endfunction

  function automatic longint get_phyupd_ack_longest();
    return phyupd_ack_longest;
  endfunction

  function automatic int get_phyupd_cut_count();
    return phyupd_cut_count;
  endfunction

  function automatic longint get_phymstr_ack_cycles();
    return phymstr_ack_cycles;
  endfunction

  function automatic int get_phymstr_cut_count();
    return phymstr_cut_count;
  endfunction

  function automatic bit get_init_complete();
    return o_phy_init_complete;
  endfunction

  function automatic bit data_in_flight();
    return read_beat.size() != 0 || write_bursts.size() != 0;
  endfunction

  // Cycle processing

  task automatic check_window(longint tck, dfi_cmd_t cmd, bit irregular);
    string name;
    name = u_dev.cmd_name(cmd.cmd);
    if (!o_phy_init_complete) begin
      u_dev.phy_violation(tck, $sformatf("%s while the PHY is initializing", name));
    end
    if (i_phy_train_req) begin
      u_dev.phy_violation(tck, $sformatf("%s during training", name));
    end
    if (o_phyupd_req && i_phyupd_ack) begin
      u_dev.phy_violation(tck, $sformatf("%s in a PHY update window", name));
    end
    if (i_ctrlupd_req && o_ctrlupd_ack) begin
      u_dev.phy_violation(tck, $sformatf("%s in a controller update window", name));
    end
    if (i_phymstr_ack) begin
      u_dev.phy_violation(tck, $sformatf("%s in a PHY master window", name));
    end
    if (irregular && check_stretch) begin
      u_dev.phy_violation(tck, $sformatf("%s in a stretched or changed clock cycle", name));
    end
  endtask

  task automatic take_commands(longint this_cycle, real start_ns, real tck_ns, bit irregular);
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      dfi_cmd_t cmd;
      longint tck;
      logic [511:0] rdata;
      int beats;
      cmd = i_dfi_cmd[phase];
      tck = 4 * this_cycle + longint'(phase);

      // Unknown commands are expected only before the controller's first reset edge
      if ($isunknown(cmd.cmd) || $isunknown(cmd.cs)) begin
        if (this_cycle >= UNKNOWN_CYCLES) begin
          u_dev.phy_violation(tck, "unknown command or chip select");
        end
        continue;
      end
      if (cmd.cmd == CMD_NOP) continue;
      check_window(tck, cmd, irregular);
      u_dev.command(cmd, tck, start_ns + real'(phase) * tck_ns, tck_ns, rdata);
      beats = (cmd.bl32 && cmd.cmd != CMD_MWR && cmd.cmd != CMD_MRR) ? 16 : 8;

      // Schedule read data
      if (cmd.cmd == CMD_RD || cmd.cmd == CMD_MRR) begin
        for (int beat = 0; beat < beats; beat++) begin
          longint at;
          at = tck + longint'(rddata) + longint'(beat);
          if (at < 4 * (this_cycle + 1)) begin
            $fatal(1, "%m: rddata %0d is too small to return data", rddata);
          end
          if (read_beat.exists(at)) begin
            u_dev.phy_violation(tck, $sformatf("read data of %s collides at tCK %0d",
                                               u_dev.cmd_name(cmd.cmd), at));
          end
          read_beat[at] = rdata[32*beat +: 32];
        end
      end

      // Expect write data
      if (cmd.cmd == CMD_WR || cmd.cmd == CMD_MWR) begin
        write_burst_t burst;
        burst.start = tck + longint'(wrdata);
        burst.beats = beats;
        burst.received = 0;
        burst.data = '0;
        burst.mask = '1;
        write_bursts.push_back(burst);
      end
    end
  endtask

  task automatic take_write_data(longint this_cycle);
    longint next_tck;
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      longint tck;
      if (i_dfi_wrdata_en[phase] !== 1'b1) continue;
      tck = 4 * this_cycle + longint'(phase);
      if (write_bursts.size() != 0
          && write_bursts[0].start + longint'(write_bursts[0].received) == tck) begin
        int beat;
        beat = write_bursts[0].received;
        write_bursts[0].data[32*beat +: 32] = i_dfi_wrdata[32*phase +: 32];
        write_bursts[0].mask[4*beat +: 4] = i_dfi_wrdata_mask[4*phase +: 4];
        write_bursts[0].received++;
        if (write_bursts[0].received == write_bursts[0].beats) begin
          u_dev.write_data(write_bursts[0].data, write_bursts[0].mask);
          void'(write_bursts.pop_front());
        end
      end else begin
        u_dev.phy_violation(tck, "write data enable with no write beat due");
      end
    end

    // Bursts that missed a beat are written with what arrived
    next_tck = 4 * (this_cycle + 1);
    while (write_bursts.size() != 0
           && write_bursts[0].start + longint'(write_bursts[0].received) < next_tck) begin
      u_dev.phy_violation(write_bursts[0].start + longint'(write_bursts[0].received), $sformatf(
                          "write data beat %0d of %0d missing", write_bursts[0].received,
                          write_bursts[0].beats));
      u_dev.write_data(write_bursts[0].data, write_bursts[0].mask);
      void'(write_bursts.pop_front());
    end
  endtask

  task automatic drive_read_data(longint this_cycle);
    logic [3:0] valid;
    logic [127:0] data;
    valid = '0;
    data = '0;
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      longint tck;
      tck = 4 * this_cycle + longint'(phase);
      if (read_beat.exists(tck)) begin
        valid[phase] = 1'b1;
        data[32*phase +: 32] = read_beat[tck];
        read_beat.delete(tck);
      end
    end
    o_dfi_rddata_valid <= valid;
    o_dfi_rddata <= data;
  endtask

  // Initialization and frequency change
  task automatic run_init(real now_ns);
    if (i_phy_init_start === 1'b1 && !prev_init_start
        || freq_seen && !$isunknown(i_phy_freq) && i_phy_freq != prev_freq) begin
      relocking = 1'b1;
      relock_end_ns = now_ns + relock_ns;
      relock_count++;
      o_phy_init_complete <= 1'b0;
    end else if (relocking && now_ns >= relock_end_ns - TIME_EPS) begin
      relocking = 1'b0;
      o_phy_init_complete <= 1'b1;
    end
    prev_init_start = i_phy_init_start === 1'b1;
    if (!$isunknown(i_phy_freq)) begin
      prev_freq = i_phy_freq;
      freq_seen = 1'b1;
    end
  endtask

  task automatic run_training(real now_ns, longint tck);
    case (train_state)
      TRAIN_IDLE:
        if (i_phy_train_req === 1'b1) begin
          train_state = TRAIN_RUN;
          train_step = i_phy_train_step;
          train_end_ns = now_ns + train_ns;
          train_log.push_back(int'(i_phy_train_step));
        end
      TRAIN_RUN:
        if (i_phy_train_req !== 1'b1) begin
          // Withdrawing a step that never completes is the controller's timeout
          if (!train_hang_mask[train_step]) begin
            u_dev.phy_violation(tck, $sformatf("training step %0d withdrawn before done",
                                               train_step));
          end
          train_state = TRAIN_IDLE;
        end else if (now_ns >= train_end_ns - TIME_EPS && !train_hang_mask[train_step]) begin
          o_phy_train_done <= 1'b1;
          o_phy_train_fail <= train_fail_mask[train_step];
          train_count++;
          train_state = TRAIN_DONE;
        end
      default:
        if (i_phy_train_req !== 1'b1) begin
          o_phy_train_done <= 1'b0;
          o_phy_train_fail <= 1'b0;
          train_state = TRAIN_IDLE;
        end
    endcase
    if (train_state != TRAIN_IDLE && i_phy_train_step != train_step) begin
      u_dev.phy_violation(tck, "training step changed during its request");
    end
  endtask

  task automatic run_phyupd(real now_ns, longint tck);
    if (phyupd_interval_ns > 0.0 && now_ns >= phyupd_next_ns) begin
      phyupd_pending = 1'b1;
      phyupd_next_ns = now_ns + phyupd_interval_ns;
    end
    case (phyupd_state)
      WINDOW_IDLE: begin
        if (i_phyupd_ack === 1'b1) u_dev.phy_violation(tck, "PHY update ack without request");
        if (phyupd_pending) begin
          phyupd_pending = 1'b0;
          phyupd_late = 1'b0;
          phyupd_request_ns = now_ns;
          o_phyupd_req <= 1'b1;
          phyupd_state = WINDOW_WAIT;
        end
      end
      WINDOW_WAIT:
        if (i_phyupd_ack === 1'b1) begin
          if (data_in_flight()) begin
            u_dev.phy_violation(tck, "PHY update granted with data in flight");
          end
          phyupd_ack_start = cycle;
          phyupd_wait_ns = now_ns - phyupd_request_ns;
          phyupd_end_ns = now_ns + phyupd_window_ns;
          phyupd_state = WINDOW_OPEN;
        end else if (phyupd_max_wait_ns > 0.0 && !phyupd_late
                     && now_ns - phyupd_request_ns > phyupd_max_wait_ns) begin
          phyupd_late = 1'b1;
          u_dev.phy_violation(tck, $sformatf("PHY update not granted within %0.1f ns",
                                             phyupd_max_wait_ns));
        end
      WINDOW_OPEN:
        if (i_phyupd_ack !== 1'b1) begin
          // The controller ended the window at its maximum length
          phyupd_cut_count++;
          phyupd_ack_cycles = cycle - phyupd_ack_start;
          if (phyupd_ack_cycles > phyupd_ack_longest) phyupd_ack_longest = phyupd_ack_cycles;
          phyupd_count++;
          if (stuck_request) begin
            phyupd_state = WINDOW_HELD;
          end else begin
            o_phyupd_req <= 1'b0;
            phyupd_state = WINDOW_IDLE;
          end
        end else if (now_ns >= phyupd_end_ns - TIME_EPS && !stuck_request) begin
          o_phyupd_req <= 1'b0;
          phyupd_state = WINDOW_CLOSE;
        end
      WINDOW_HELD:
        if (i_phyupd_ack === 1'b1) begin
          phyupd_regrant_count++;
          phyupd_ack_start = cycle;
          phyupd_end_ns = now_ns + phyupd_window_ns;
          phyupd_state = WINDOW_OPEN;
        end else if (!stuck_request) begin
          o_phyupd_req <= 1'b0;
          phyupd_state = WINDOW_IDLE;
        end
      default:
        if (i_phyupd_ack !== 1'b1) begin
          phyupd_ack_cycles = cycle - phyupd_ack_start;
          if (phyupd_ack_cycles > phyupd_ack_longest) phyupd_ack_longest = phyupd_ack_cycles;
          phyupd_count++;
          phyupd_state = WINDOW_IDLE;
        end
    endcase
  endtask

  task automatic run_phymstr(real now_ns, longint tck);
    case (phymstr_state)
      WINDOW_IDLE: begin
        if (i_phymstr_ack === 1'b1) u_dev.phy_violation(tck, "PHY master ack without request");
        if (phymstr_pending) begin
          phymstr_pending = 1'b0;
          phymstr_late = 1'b0;
          phymstr_request_ns = now_ns;
          o_phymstr_req <= 1'b1;
          phymstr_state = WINDOW_WAIT;
        end
      end
      WINDOW_WAIT:
        if (i_phymstr_ack === 1'b1) begin
          if (data_in_flight()) begin
            u_dev.phy_violation(tck, "PHY master granted with data in flight");
          end
          if (!u_dev.all_banks_closed()) begin
            u_dev.phy_violation(tck, "PHY master granted with banks open");
          end
          phymstr_ack_start = cycle;
          phymstr_wait_ns = now_ns - phymstr_request_ns;
          phymstr_end_ns = now_ns + phymstr_window_ns;
          phymstr_state = WINDOW_OPEN;
        end else if (phymstr_max_wait_ns > 0.0 && !phymstr_late
                     && now_ns - phymstr_request_ns > phymstr_max_wait_ns) begin
          phymstr_late = 1'b1;
          u_dev.phy_violation(tck, $sformatf("PHY master not granted within %0.1f ns",
                                             phymstr_max_wait_ns));
        end
      WINDOW_OPEN:
        if (i_phymstr_ack !== 1'b1) begin
          phymstr_cut_count++;
          phymstr_ack_cycles = cycle - phymstr_ack_start;
          phymstr_count++;
          if (stuck_request) begin
            phymstr_state = WINDOW_HELD;
          end else begin
            o_phymstr_req <= 1'b0;
            phymstr_state = WINDOW_IDLE;
          end
        end else if (now_ns >= phymstr_end_ns - TIME_EPS && !stuck_request) begin
          o_phymstr_req <= 1'b0;
          phymstr_state = WINDOW_CLOSE;
        end
      WINDOW_HELD:
        if (i_phymstr_ack === 1'b1) begin
          phymstr_regrant_count++;
          phymstr_ack_start = cycle;
          phymstr_end_ns = now_ns + phymstr_window_ns;
          phymstr_state = WINDOW_OPEN;
        end else if (!stuck_request) begin
          o_phymstr_req <= 1'b0;
          phymstr_state = WINDOW_IDLE;
        end
      default:
        if (i_phymstr_ack !== 1'b1) begin
          phymstr_ack_cycles = cycle - phymstr_ack_start;
          phymstr_count++;
          phymstr_state = WINDOW_IDLE;
        end
    endcase
  endtask

  task automatic run_ctrlupd(longint tck);
    if (i_ctrlupd_req === 1'b1 && !ctrlupd_active) begin
      ctrlupd_active = 1'b1;
      ctrlupd_count_down = ctrlupd_delay;
    end
    if (ctrlupd_active) begin
      if (i_ctrlupd_req !== 1'b1) begin
        ctrlupd_active = 1'b0;
        ctrlupd_count++;
        o_ctrlupd_ack <= 1'b0;
      end else if (ctrlupd_count_down > 0) begin
        ctrlupd_count_down--;
      end else if (!ctrlupd_refuse && !o_ctrlupd_ack) begin
        if (data_in_flight()) begin
          u_dev.phy_violation(tck, "controller update acknowledged with data in flight");
        end
        o_ctrlupd_ack <= 1'b1;
      end
    end
  endtask

  initial begin
    o_dfi_rddata_valid = '0;
    o_dfi_rddata = '0;
    o_phy_init_complete = START_INITIALIZED;
    o_phy_train_done = 1'b0;
    o_phy_train_fail = 1'b0;
    o_phyupd_req = 1'b0;
    o_ctrlupd_ack = 1'b0;
    o_phymstr_req = 1'b0;
    o_phy_error = 1'b0;
  end

  // The cycle that ended at this edge is processed now, when its length is known, and the
  // read data of the cycle that starts is driven.
  always @(posedge i_clk) begin : edge_process
    real now_ns;
    real length_ns;
    bit irregular;
    bit dram_reset;
    now_ns = $realtime;

    // Follow the DRAM reset
    dram_reset = i_dram_reset_n === 1'b0;
    if (dram_reset != prev_dram_reset) u_dev.dram_reset(dram_reset);
    prev_dram_reset = dram_reset;

    if (have_edge) begin
      length_ns = now_ns - edge_ns;
      irregular = last_length_ns > 0.0 && (length_ns > last_length_ns + TIME_EPS
                                           || length_ns < last_length_ns - TIME_EPS);
      take_commands(cycle, edge_ns, length_ns / 4.0, irregular);
      take_write_data(cycle);
      last_length_ns = length_ns;
      cycle++;
    end
    have_edge = 1'b1;
    edge_ns = now_ns;
    drive_read_data(cycle);

    run_init(now_ns);
    run_training(now_ns, 4 * cycle);
    run_phyupd(now_ns, 4 * cycle);
    run_phymstr(now_ns, 4 * cycle);
    run_ctrlupd(4 * cycle);
    o_phy_error <= phy_error;
  end

endmodule
