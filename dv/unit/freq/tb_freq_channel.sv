// Channel stand-in for the switch testbench

module tb_freq_channel
  import bsl_pkg::*;
#(
    parameter int NUM_RANKS = 1,
    parameter int CHANNEL   = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Testbench knobs
    input logic i_traffic,
    input int   i_refresh_period,
    input int   i_threshold,
    input int   i_max_ack_delay,
    input int   i_power_down_pct,
    input int   i_wake_pct,
    input logic i_audio_block,
    input logic i_port_audio,
    input logic i_audio_stream,

    // Switch unit
    input  logic         i_hold_admit,
    input  logic         i_hold_accept,
    input  logic         i_hold_queue,
    input  logic         i_pause,
    input  logic         i_pay_refresh,
    input  logic         i_sr_enter,
    input  logic         i_sr_exit,
    input  maint_req_t   i_req,
    output logic         o_ack,
    output chan_status_t o_status,
    output logic         o_refresh_ready,
    output logic         o_pay_blocked,
    output logic         o_audio_held,
    output logic         o_all_sr,

    // Decisions of the previous cycle, for the checkers
    output logic                 o_cmd_valid,
    output cmd_e                 o_cmd,
    output logic [MAX_RANKS-1:0] o_cmd_cs,
    output logic [MR_ADDR_W-1:0] o_cmd_mr_addr,
    output logic [MR_DATA_W-1:0] o_cmd_mr_data,

    // True state after the last edge, for the checkers
    output logic o_drained,
    output logic o_closed,
    output logic o_any_sr,
    output logic o_any_pd,
    output int   o_debt,
    output int   o_errors
);

  timeunit 1ns; timeprecision 1ps;

  localparam logic [MAX_RANKS-1:0] ALL_RANKS = MAX_RANKS'((1 << NUM_RANKS) - 1);

  // Internal state, updated once per edge
  bit                                  take;
  bit                                  admit;
  int                                  queue_count;
  int                                  inflight    [        $];
  int                                  wdb_busy;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0] open;
  logic [MAX_RANKS-1:0]                rank_sr;
  logic [MAX_RANKS-1:0]                rank_pd;
  logic [MAX_RANKS-1:0]                exit_want;
  int                                  exit_wait   [MAX_RANKS];
  int                                  debt;
  int                                  debt_clock;
  bit                                  port_held;
  bit                                  pause_d;
  int                                  req_wait;
  int                                  req_delay;
  int                                  sr_delay;
  int                                  errors;
  logic                                ack_ready_r;
  logic [MAX_RANKS-1:0]                rank_pd_r;

  function automatic logic [MAX_RANKS-1:0] lowest(logic [MAX_RANKS-1:0] ranks);
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (ranks[r]) return MAX_RANKS'(1) << r;
    end
    return '0;
  endfunction

  function automatic int rank_of(logic [MAX_RANKS-1:0] onehot);
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (onehot[r]) return r;
    end
    return 0;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("%0t: channel %0d: %s", $realtime, CHANNEL, message);
  endtask

  // Acknowledge the switch request after a random wait, in its decision cycle, once its
  // ranks have left power-down
  assign o_ack = i_rst_n && i_req.valid && ack_ready_r && ((i_req.cs & rank_pd_r) == '0);

  always @(posedge i_clk) begin : decide
    bit                   decided;
    cmd_e                 cmd;
    logic [MAX_RANKS-1:0] cs;
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;

    decided = 1'b0;
    cmd = CMD_NOP;
    cs = '0;
    mr_addr = '0;
    mr_data = '0;

    if (!i_rst_n) begin
      take = 1'b0;
      admit = 1'b0;
      queue_count = 0;
      inflight.delete();
      wdb_busy = 0;
      open = '0;
      rank_sr = '0;
      rank_pd = '0;
      exit_want = '0;
      foreach (exit_wait[r]) exit_wait[r] = 0;
      debt = 0;
      debt_clock = 0;
      port_held = 1'b0;
      pause_d = 1'b0;
      req_wait = 0;
      req_delay = 0;
      sr_delay = 0;
    end else begin
      // Switch requests
      if (o_ack) begin
        decided = 1'b1;
        cmd = i_req.cmd;
        cs = i_req.cs;
        mr_addr = i_req.mr_addr;
        mr_data = i_req.mr_data;
        if ((i_req.cs & rank_sr) != '0) begin
          fail($sformatf("%s to a rank in self-refresh", i_req.cmd.name()));
        end
        if ((i_req.cs & rank_pd) != '0) begin
          fail($sformatf("%s to a rank in power-down", i_req.cmd.name()));
        end
        if (i_req.cmd == CMD_PREA) begin
          open[rank_of(lowest(i_req.cs))] = '0;
        end
        req_wait  = 0;
        req_delay = $urandom_range(i_max_ack_delay);
      end else if (i_req.valid) begin
        req_wait++;
      end

      // Power: a wake is held until its exit, which tCKE can delay by up to eight cycles.
      // A switch request or self-refresh entry wakes a rank also while paused.
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (exit_wait[r] > 0) exit_wait[r]--;
        if (rank_pd[r] && (i_sr_enter || i_req.valid && i_req.cs[r])) exit_want[r] = 1'b1;
        if (!decided && rank_pd[r] && exit_want[r] && exit_wait[r] == 0) begin
          decided = 1'b1;
          cmd = CMD_PDX;
          cs = MAX_RANKS'(1) << r;
          rank_pd[r] = 1'b0;
          exit_want[r] = 1'b0;
        end
      end

      // Power: self-refresh entry one rank at a time, from power-down through an exit
      if (!decided && i_sr_enter && (rank_sr & ALL_RANKS) != ALL_RANKS) begin
        if (sr_delay == 0) begin
          logic [MAX_RANKS-1:0] rank;
          rank = lowest(ALL_RANKS & ~rank_sr);
          if ((rank & rank_pd) == '0) begin
            if (open[rank_of(rank)] != '0) begin
              fail("self-refresh entry with a bank open");
            end
            decided = 1'b1;
            cs = rank;
            cmd = CMD_SRE;
            rank_sr = rank_sr | rank;
          end
          sr_delay = $urandom_range(4);
        end else begin
          sr_delay--;
        end
      end else if (!decided && i_sr_exit && rank_sr != '0) begin
        if (sr_delay == 0) begin
          decided = 1'b1;
          cmd = CMD_SRX;
          cs = rank_sr;
          rank_sr = '0;
          sr_delay = $urandom_range(4);
        end else begin
          sr_delay--;
        end
      end

      // Refresh: paid on request, and quiet from one cycle after the pause
      if (rank_sr == '0) begin
        debt_clock++;
        if (debt_clock >= i_refresh_period) begin
          debt_clock = 0;
          debt++;
        end
      end
      // Audio accepted at the real-time port while admission is held keeps
      // the payment off its rank until the port is admitted again. A steady
      // stream puts audio there in every cycle in which the port accepts.
      if (i_port_audio && i_traffic && i_pay_refresh && i_hold_admit && !i_hold_accept && !port_held
          && (i_audio_stream || $urandom_range(3) == 0)) begin
        port_held = 1'b1;
      end

      // With audio blocking, every bank holds a queued audio entry until the
      // audio stops coming and the queue is empty
      if (!decided && i_traffic && !pause_d && rank_sr == '0 && debt > 0 && !port_held
          && (!i_audio_block || ((i_hold_admit || i_hold_accept) && queue_count == 0))
          && (i_pay_refresh && debt > i_threshold || $urandom_range(
              99
          ) < 3)) begin
        int rank;
        rank = $urandom_range(NUM_RANKS - 1);
        if (rank_pd[rank]) begin
          exit_want[rank] = 1'b1;
        end else begin
          decided = 1'b1;
          cs = MAX_RANKS'(1) << rank;
          cmd = CMD_REFPB;
          debt--;
        end
      end

      // Power: a wake for a rank in power-down, from a source that stops one cycle after the pause
      if (!pause_d && $urandom_range(999) < i_wake_pct) begin
        int rank;
        rank = $urandom_range(NUM_RANKS - 1);
        if (rank_pd[rank]) exit_want[rank] = 1'b1;
      end

      // Power: idle power-down entry of a rank with its banks closed, while not paused
      if (!decided && !pause_d && !i_sr_enter && !i_pause && $urandom_range(
              999
          ) < i_power_down_pct) begin
        int rank;
        rank = $urandom_range(NUM_RANKS - 1);
        if (!rank_pd[rank] && !rank_sr[rank] && open[rank] == '0
            && !(i_req.valid && i_req.cs[rank])) begin
          decided = 1'b1;
          cmd = CMD_PDE;
          cs = MAX_RANKS'(1) << rank;
          rank_pd[rank] = 1'b1;
          exit_want[rank] = 1'b0;
          exit_wait[rank] = $urandom_range(8);
        end
      end
      pause_d = i_pause;

      // Queue traffic, which first wakes a rank in power-down
      if (!decided && !i_hold_queue && queue_count > 0 && $urandom_range(1) == 1) begin
        int rank;
        rank = $urandom_range(NUM_RANKS - 1);
        if (rank_pd[rank]) begin
          exit_want[rank] = 1'b1;
        end else begin
          decided = 1'b1;
          cs = MAX_RANKS'(1) << rank;
          case ($urandom_range(
              3
          ))
            0: begin
              cmd = CMD_ACT;
              open[rank][$urandom_range(NUM_BANKS-1)] = 1'b1;
            end
            1: begin
              cmd = CMD_PRE;
              open[rank] = '0;
            end
            2: begin
              cmd = CMD_RD;
              inflight.push_back($urandom_range(12, 6));
              queue_count--;
            end
            default: begin
              cmd = CMD_WR;
              wdb_busy = $urandom_range(6, 3);
              queue_count--;
            end
          endcase
        end
      end

      // Retire read data and write data
      foreach (inflight[i]) inflight[i]--;
      while (inflight.size() != 0 && inflight[0] <= 0) void'(inflight.pop_front());
      if (wdb_busy > 0) wdb_busy--;

      // Admission, with the status a cycle behind the queue as in the real channel
      // The audio held at the port goes first, and nothing else is taken
      // while the port is held
      if (admit) queue_count++;
      admit = take;
      if (port_held && !i_hold_admit) begin
        take = 1'b1;
        port_held = 1'b0;
      end else begin
        take = i_traffic && !i_hold_admit && !((i_audio_block || i_port_audio) && i_hold_accept)
            && queue_count < QUEUE_DEPTH - 2
            && (i_audio_block || $urandom_range(2) == 0);
      end
    end

    // Outputs
    ack_ready_r <= (req_wait >= req_delay);
    rank_pd_r <= rank_pd;
    o_status.queue_empty <= (queue_count == 0) && !admit;
    o_status.audio_queued <= 1'b0;
    o_status.inflight_empty <= (inflight.size() == 0);
    o_status.wdb_empty <= (wdb_busy == 0);
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_status.banks_closed[r] <= (open[r] == '0);
    end
    o_refresh_ready <= (debt <= i_threshold);
    o_pay_blocked <= i_traffic && i_pay_refresh && (debt > i_threshold)
        && ((i_audio_block && (queue_count != 0)) || port_held);
    o_audio_held <= (i_audio_block && (queue_count != 0)) || port_held;
    o_all_sr <= ((rank_sr & ALL_RANKS) == ALL_RANKS);
    o_cmd_valid <= decided;
    o_cmd <= cmd;
    o_cmd_cs <= cs;
    o_cmd_mr_addr <= mr_addr;
    o_cmd_mr_data <= mr_data;
    o_drained <= queue_count == 0 && !take && !admit && inflight.size() == 0 && wdb_busy == 0;
    o_closed <= (open == '0);
    o_any_sr <= (rank_sr != '0);
    o_any_pd <= (rank_pd != '0);
    o_debt <= debt;
    o_errors <= errors;
  end

  initial errors = 0;

endmodule
