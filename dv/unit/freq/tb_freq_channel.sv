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

    // Switch unit
    input  logic         i_hold_admit,
    input  logic         i_hold_queue,
    input  logic         i_pause,
    input  logic         i_pay_refresh,
    input  logic         i_sr_enter,
    input  logic         i_sr_exit,
    input  maint_req_t   i_req,
    output logic         o_ack,
    output chan_status_t o_status,
    output logic         o_refresh_ready,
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
    output int   o_debt,
    output int   o_errors
);

  timeunit 1ns; timeprecision 1ps;

  localparam logic [MAX_RANKS-1:0] ALL_RANKS = MAX_RANKS'((1 << NUM_RANKS) - 1);

  // Internal state, updated once per edge
  bit                                  take;
  bit                                  admit;
  int                                  queue_count;
  int                                  inflight    [$];
  int                                  wdb_busy;
  logic [MAX_RANKS-1:0][NUM_BANKS-1:0] open;
  logic [MAX_RANKS-1:0]                rank_sr;
  int                                  debt;
  int                                  debt_clock;
  bit                                  pause_d;
  int                                  req_wait;
  int                                  req_delay;
  int                                  sr_delay;
  int                                  errors;
  logic                                ack_ready_r;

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

  // Acknowledge the switch request after a random wait, in its decision cycle
  assign o_ack = i_rst_n && i_req.valid && ack_ready_r;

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
      debt = 0;
      debt_clock = 0;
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
        if (i_req.cmd == CMD_PREA) begin
          open[rank_of(lowest(i_req.cs))] = '0;
        end
        req_wait  = 0;
        req_delay = $urandom_range(i_max_ack_delay);
      end else if (i_req.valid) begin
        req_wait++;
      end

      // Power: self-refresh entry one rank at a time, one exit to every rank
      if (!decided && i_sr_enter && (rank_sr & ALL_RANKS) != ALL_RANKS) begin
        if (sr_delay == 0) begin
          logic [MAX_RANKS-1:0] rank;
          rank = lowest(ALL_RANKS & ~rank_sr);
          if (open[rank_of(rank)] != '0) begin
            fail("self-refresh entry with a bank open");
          end
          decided = 1'b1;
          cmd = CMD_SRE;
          cs = rank;
          rank_sr = rank_sr | rank;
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
      if (!decided && i_traffic && !pause_d && rank_sr == '0 && debt > 0
          && (i_pay_refresh && debt > i_threshold || $urandom_range(
              99
          ) < 3)) begin
        decided = 1'b1;
        cmd = CMD_REFPB;
        cs = MAX_RANKS'(1) << $urandom_range(NUM_RANKS - 1);
        debt--;
      end
      pause_d = i_pause;

      // Queue traffic
      if (!decided && !i_hold_queue && queue_count > 0 && $urandom_range(1) == 1) begin
        int rank;
        rank = $urandom_range(NUM_RANKS - 1);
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

      // Retire read data and write data
      foreach (inflight[i]) inflight[i]--;
      while (inflight.size() != 0 && inflight[0] <= 0) void'(inflight.pop_front());
      if (wdb_busy > 0) wdb_busy--;

      // Admission, with the status a cycle behind the queue as in the real channel
      if (admit) queue_count++;
      admit = take;
      take  = i_traffic && !i_hold_admit && queue_count < QUEUE_DEPTH - 2 && $urandom_range(2) == 0;
    end

    // Outputs
    ack_ready_r <= (req_wait >= req_delay);
    o_status.queue_empty <= (queue_count == 0) && !admit;
    o_status.audio_queued <= 1'b0;
    o_status.inflight_empty <= (inflight.size() == 0);
    o_status.wdb_empty <= (wdb_busy == 0);
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_status.banks_closed[r] <= (open[r] == '0);
    end
    o_refresh_ready <= (debt <= i_threshold);
    o_all_sr <= ((rank_sr & ALL_RANKS) == ALL_RANKS);
    o_cmd_valid <= decided;
    o_cmd <= cmd;
    o_cmd_cs <= cs;
    o_cmd_mr_addr <= mr_addr;
    o_cmd_mr_data <= mr_data;
    o_drained <= queue_count == 0 && !take && !admit && inflight.size() == 0 && wdb_busy == 0;
    o_closed <= (open == '0);
    o_any_sr <= (rank_sr != '0);
    o_debt <= debt;
    o_errors <= errors;
  end

  initial errors = 0;

endmodule
