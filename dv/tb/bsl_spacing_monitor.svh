// Command spacing monitor

// Records, per constraint, the smallest distance in tCK seen between two
// commands that it links, less the 8 tCK that a BL32 first command adds.
class bsl_spacing_monitor;
  virtual bsl_tb_if tb;
  int               num_channels;
  int               num_ranks;
  int               min_seen[string];
  int               commands[string];
  longint unsigned  last_traffic_cycle;
  int               refpb_count;
  int               refab_count;
  int               stretched_cycles;
  int               stretched_commands;

  longint           last_act[MAX_CHANNELS][MAX_RANKS][NUM_BANKS];
  longint           last_pre[MAX_CHANNELS][MAX_RANKS][NUM_BANKS];
  bit               last_pre_all[MAX_CHANNELS][MAX_RANKS][NUM_BANKS];
  longint           last_rd_bank[MAX_CHANNELS][MAX_RANKS][NUM_BANKS];
  bit               last_rd_bank32[MAX_CHANNELS][MAX_RANKS][NUM_BANKS];
  longint           last_wr_bank[MAX_CHANNELS][MAX_RANKS][NUM_BANKS];
  bit               last_wr_bank32[MAX_CHANNELS][MAX_RANKS][NUM_BANKS];
  longint           last_rd[MAX_CHANNELS][MAX_RANKS];
  bit               last_rd32[MAX_CHANNELS][MAX_RANKS];
  longint           last_wr[MAX_CHANNELS][MAX_RANKS];
  bit               last_wr32[MAX_CHANNELS][MAX_RANKS];
  longint           acts[MAX_CHANNELS][MAX_RANKS][$];
  int               act_bank[MAX_CHANNELS][MAX_RANKS][$];

  function new(virtual bsl_tb_if tb, int num_channels, int num_ranks);
    this.tb = tb;
    this.num_channels = num_channels;
    this.num_ranks = num_ranks;
    clear();
  endfunction

  function void clear();
    min_seen.delete();
    commands.delete();
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        last_rd[c][r] = -1;
        last_wr[c][r] = -1;
        acts[c][r].delete();
        act_bank[c][r].delete();
        for (int b = 0; b < NUM_BANKS; b++) begin
          last_act[c][r][b] = -1;
          last_pre[c][r][b] = -1;
          last_rd_bank[c][r][b] = -1;
          last_wr_bank[c][r][b] = -1;
        end
      end
    end
  endfunction

  function void note(string name, longint from, longint to, int extra);
    int distance;
    if (from < 0) return;
    distance = int'(to - from) - extra;
    if (!min_seen.exists(name) || distance < min_seen[name]) min_seen[name] = distance;
  endfunction

  // Raw distance of a column pair by burst length, such as "rd32-rd16"
  function string pair(string first, bit first32, string second, bit second32);
    return $sformatf("%s%0d-%s%0d", first, first32 ? 32 : 16, second, second32 ? 32 : 16);
  endfunction

  function int seen(string name);
    return min_seen.exists(name) ? min_seen[name] : -1;
  endfunction

  task run();
    fork
      forever begin
        @(posedge tb.clk);
        sample();
      end
      forever begin
        @(posedge tb.clk);
        #1ps;
        if (tb.clkgen_stretching) check_stretched();
      end
    join_none
  endtask

  // Refresh, calibration and power-state commands keep coming once traffic ends
  function bit is_maintenance(cmd_e cmd);
    return cmd inside {CMD_REFAB, CMD_REFPB, CMD_MRR, CMD_ZQSTART, CMD_ZQLATCH, CMD_SRE, CMD_SRX,
                       CMD_PDE, CMD_PDX};
  endfunction

  // Sample the commands of a cycle in which the clock is held high
  function void check_stretched();
    if (!tb.rst_n) return;
    stretched_cycles++;
    for (int ch = 0; ch < num_channels; ch++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (tb.cmd[ch][p].cmd != CMD_NOP) begin
          stretched_commands++;
          $error("cycle %0d: %s on channel %0d phase %0d in a stretched clock cycle", tb.cycle,
                 tb.cmd[ch][p].cmd.name(), ch, p);
        end
      end
    end
  endfunction

  function void sample();
    dfi_cmd_t c;
    longint n;
    int r;
    int b;
    if (!tb.rst_n) return;
    for (int ch = 0; ch < num_channels; ch++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        c = tb.cmd[ch][p];
        if (c.cmd == CMD_NOP) continue;
        if (!is_maintenance(c.cmd)) last_traffic_cycle = tb.cycle;
        if (c.cmd == CMD_REFPB) refpb_count++;
        if (c.cmd == CMD_REFAB) refab_count++;
        n = 4 * longint'(tb.cycle) + p;
        b = int'(c.bank);
        r = 0;
        for (int k = MAX_RANKS - 1; k >= 0; k--) if (c.cs[k]) r = k;
        commands[c.cmd.name()] = commands.exists(c.cmd.name()) ? commands[c.cmd.name()] + 1 : 1;
        case (c.cmd)
          CMD_ACT: begin
            note("rc", last_act[ch][r][b], n, 0);
            if (last_pre_all[ch][r][b]) note("rpab", last_pre[ch][r][b], n, 0);
            else note("rppb", last_pre[ch][r][b], n, 0);
            if (acts[ch][r].size() > 0 && act_bank[ch][r][$] != b) note("rrd", acts[ch][r][$], n, 0);
            if (acts[ch][r].size() >= 4) note("faw", acts[ch][r][$-3], n, 0);
            acts[ch][r].push_back(n);
            act_bank[ch][r].push_back(b);
            if (acts[ch][r].size() > 4) begin
              void'(acts[ch][r].pop_front());
              void'(act_bank[ch][r].pop_front());
            end
            last_act[ch][r][b] = n;
          end
          CMD_RD: begin
            note("rcd", last_act[ch][r][b], n, 0);
            note("ccd", last_rd[ch][r], n, last_rd32[ch][r] ? 8 : 0);
            note("wtr", last_wr[ch][r], n, last_wr32[ch][r] ? 8 : 0);
            if (last_rd[ch][r] >= 0) note(pair("rd", last_rd32[ch][r], "rd", c.bl32), last_rd[ch][r], n, 0);
            if (last_wr[ch][r] >= 0) note(pair("wr", last_wr32[ch][r], "rd", c.bl32), last_wr[ch][r], n, 0);
            last_rd[ch][r] = n;
            last_rd32[ch][r] = c.bl32;
            last_rd_bank[ch][r][b] = n;
            last_rd_bank32[ch][r][b] = c.bl32;
          end
          CMD_WR, CMD_MWR: begin
            note("rcd", last_act[ch][r][b], n, 0);
            note("ccd", last_wr[ch][r], n, last_wr32[ch][r] ? 8 : 0);
            note("rtw", last_rd[ch][r], n, last_rd32[ch][r] ? 8 : 0);
            if (last_wr[ch][r] >= 0) note(pair("wr", last_wr32[ch][r], "wr", c.bl32), last_wr[ch][r], n, 0);
            if (last_rd[ch][r] >= 0) note(pair("rd", last_rd32[ch][r], "wr", c.bl32), last_rd[ch][r], n, 0);
            if (c.cmd == CMD_MWR) note("ccdmw", last_wr_bank[ch][r][b], n, last_wr_bank32[ch][r][b] ? 8 : 0);
            last_wr[ch][r] = n;
            last_wr32[ch][r] = c.bl32;
            last_wr_bank[ch][r][b] = n;
            last_wr_bank32[ch][r][b] = c.bl32;
          end
          CMD_PRE: begin
            note("ras", last_act[ch][r][b], n, 0);
            note("rtp", last_rd_bank[ch][r][b], n, last_rd_bank32[ch][r][b] ? 8 : 0);
            note("wr", last_wr_bank[ch][r][b], n, last_wr_bank32[ch][r][b] ? 8 : 0);
            last_pre[ch][r][b] = n;
            last_pre_all[ch][r][b] = 0;
          end
          CMD_PREA: begin
            for (int k = 0; k < NUM_BANKS; k++) begin
              note("ras", last_act[ch][r][k], n, 0);
              note("rtp", last_rd_bank[ch][r][k], n, last_rd_bank32[ch][r][k] ? 8 : 0);
              note("wr", last_wr_bank[ch][r][k], n, last_wr_bank32[ch][r][k] ? 8 : 0);
              last_pre[ch][r][k] = n;
              last_pre_all[ch][r][k] = 1;
            end
          end
          default: ;
        endcase
      end
    end
  endfunction
endclass
