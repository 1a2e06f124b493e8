// Reference model of the timing constraints

package bsl_timing_ref_pkg;

  import bsl_pkg::*;

  localparam int NUM_CMDS = 17;
  typedef logic [NUM_CMDS-1:0] cmd_set_t;

  typedef enum int {
    SCOPE_BANK,
    SCOPE_OTHER_BANK,
    SCOPE_RANK,
    SCOPE_OTHER_RANK
  } scope_e;

  // One row of the constraint table per rule, split where the scope differs
  typedef enum int {
    R_RCD,
    R_RAS,
    R_RC,
    R_RPPB_BANK,
    R_RPPB_RANK,
    R_RPAB,
    R_RTP,
    R_WR,
    R_CCDMW,
    R_RRD,
    R_PPD,
    R_RFCPB,
    R_PBR2PBR,
    R_RFCAB,
    R_CCD_RD,
    R_CCD_WR,
    R_RTW,
    R_WTR,
    R_RD_RD_RANK,
    R_WR_WR_RANK,
    R_RD_WR_RANK,
    R_WR_RD_RANK,
    R_XP,
    R_CKE,
    R_SR,
    R_XSR,
    R_MRW,
    R_MRD,
    R_MRR,
    R_ZQCAL,
    R_ZQLAT,
    R_FAW,
    NUM_RULES
  } rule_e;

  localparam longint NEVER = -64'sd1;

  function automatic cmd_set_t bit_of(cmd_e cmd);
    return cmd_set_t'(1) << int'(cmd);
  endfunction

  function automatic cmd_set_t all_cmds();
    return ~bit_of(CMD_NOP);
  endfunction

  function automatic cmd_set_t reads();
    return bit_of(CMD_RD) | bit_of(CMD_MRR);
  endfunction

  function automatic cmd_set_t writes();
    return bit_of(CMD_WR) | bit_of(CMD_MWR);
  endfunction

  function automatic cmd_set_t precharges();
    return bit_of(CMD_PRE) | bit_of(CMD_PREA);
  endfunction

  function automatic cmd_set_t activates();
    return bit_of(CMD_ACT) | bit_of(CMD_REFPB);
  endfunction

  function automatic cmd_set_t closers();
    return bit_of(CMD_REFAB) | bit_of(CMD_SRE) | bit_of(CMD_PDE);
  endfunction

  function automatic string rule_name(int rule);
    rule_e r;
    r = rule_e'(rule);
    return r.name();
  endfunction

  // Constraint table: earlier commands, later commands, scope, burst flag
  function automatic void rule_row(input int rule, output cmd_set_t from, output cmd_set_t to,
                                   output scope_e scope, output bit burst);
    burst = 1'b0;
    scope = SCOPE_RANK;
    from = '0;
    to = '0;
    case (rule_e'(rule))
      R_RCD: begin
        from = bit_of(CMD_ACT);
        to = bit_of(CMD_RD) | writes();
        scope = SCOPE_BANK;
      end
      R_RAS: begin
        from = bit_of(CMD_ACT);
        to = precharges();
        scope = SCOPE_BANK;
      end
      R_RC: begin
        from = bit_of(CMD_ACT);
        to = bit_of(CMD_ACT);
        scope = SCOPE_BANK;
      end
      R_RPPB_BANK: begin
        from = bit_of(CMD_PRE);
        to = activates();
        scope = SCOPE_BANK;
      end
      R_RPPB_RANK: begin
        from = bit_of(CMD_PRE);
        to = closers();
      end
      R_RPAB: begin
        from = bit_of(CMD_PREA);
        to = activates() | closers();
      end
      R_RTP: begin
        from = bit_of(CMD_RD);
        to = precharges();
        scope = SCOPE_BANK;
        burst = 1'b1;
      end
      R_WR: begin
        from = writes();
        to = precharges();
        scope = SCOPE_BANK;
        burst = 1'b1;
      end
      R_CCDMW: begin
        from = writes();
        to = bit_of(CMD_MWR);
        scope = SCOPE_BANK;
        burst = 1'b1;
      end
      R_RRD: begin
        from = activates();
        to = activates();
        scope = SCOPE_OTHER_BANK;
      end
      R_PPD: begin
        from = precharges();
        to = precharges();
      end
      R_RFCPB: begin
        from = bit_of(CMD_REFPB);
        to = activates();
        scope = SCOPE_BANK;
      end
      R_PBR2PBR: begin
        from = bit_of(CMD_REFPB);
        to = bit_of(CMD_REFPB);
      end
      R_RFCAB: begin
        from = bit_of(CMD_REFAB);
        to = all_cmds();
      end
      R_CCD_RD: begin
        from = reads();
        to = reads();
        burst = 1'b1;
      end
      R_CCD_WR: begin
        from = writes();
        to = writes();
        burst = 1'b1;
      end
      R_RTW: begin
        from = reads();
        to = writes();
        burst = 1'b1;
      end
      R_WTR: begin
        from = writes();
        to = reads();
        burst = 1'b1;
      end
      R_RD_RD_RANK: begin
        from = reads();
        to = reads();
        scope = SCOPE_OTHER_RANK;
        burst = 1'b1;
      end
      R_WR_WR_RANK: begin
        from = writes();
        to = writes();
        scope = SCOPE_OTHER_RANK;
        burst = 1'b1;
      end
      R_RD_WR_RANK: begin
        from = reads();
        to = writes();
        scope = SCOPE_OTHER_RANK;
        burst = 1'b1;
      end
      R_WR_RD_RANK: begin
        from = writes();
        to = reads();
        scope = SCOPE_OTHER_RANK;
        burst = 1'b1;
      end
      R_XP: begin
        from = bit_of(CMD_PDX);
        to = all_cmds();
      end
      R_CKE: begin
        from = bit_of(CMD_PDE);
        to = bit_of(CMD_PDX);
      end
      R_SR: begin
        from = bit_of(CMD_SRE);
        to = bit_of(CMD_SRX);
      end
      R_XSR: begin
        from = bit_of(CMD_SRX);
        to = all_cmds();
      end
      R_MRW: begin
        from = bit_of(CMD_MRW);
        to = bit_of(CMD_MRW);
      end
      R_MRD: begin
        from = bit_of(CMD_MRW);
        to = all_cmds() & ~bit_of(CMD_MRW);
      end
      R_MRR: begin
        from = bit_of(CMD_MRR);
        to = all_cmds() & ~reads();
      end
      R_ZQCAL: begin
        from = bit_of(CMD_ZQSTART);
        to = bit_of(CMD_ZQLATCH);
      end
      R_ZQLAT: begin
        from = bit_of(CMD_ZQLATCH);
        to = all_cmds();
      end
      R_FAW: begin
        from = activates();
        to = activates();
      end
      default: begin
      end
    endcase
  endfunction

  function automatic int rule_time(int rule, timing_t t);
    case (rule_e'(rule))
      R_RCD: return int'(t.rcd);
      R_RAS: return int'(t.ras);
      R_RC: return int'(t.rc);
      R_RPPB_BANK, R_RPPB_RANK: return int'(t.rppb);
      R_RPAB: return int'(t.rpab);
      R_RTP: return int'(t.rtp);
      R_WR: return int'(t.wr);
      R_CCDMW: return int'(t.ccdmw);
      R_RRD: return int'(t.rrd);
      R_PPD: return int'(t.ppd);
      R_RFCPB: return int'(t.rfcpb);
      R_PBR2PBR: return int'(t.pbr2pbr);
      R_RFCAB: return int'(t.rfcab);
      // Same-direction bursts stay a whole BL16 burst apart on the data bus
      R_CCD_RD, R_CCD_WR: return (t.ccd < 8) ? 8 : int'(t.ccd);
      R_RTW: return int'(t.rtw);
      R_WTR: return int'(t.wtr);
      R_RD_RD_RANK: return (t.rd_rd_rank < 8) ? 8 : int'(t.rd_rd_rank);
      R_WR_WR_RANK: return (t.wr_wr_rank < 8) ? 8 : int'(t.wr_wr_rank);
      R_RD_WR_RANK: return int'(t.rd_wr_rank);
      R_WR_RD_RANK: return int'(t.wr_rd_rank);
      R_XP: return int'(t.xp);
      R_CKE: return int'(t.cke);
      R_SR: return int'(t.sr);
      R_XSR: return int'(t.xsr);
      R_MRW: return int'(t.mrw);
      R_MRD: return int'(t.mrd);
      R_MRR: return int'(t.mrr);
      R_ZQCAL: return int'(t.zqcal);
      R_ZQLAT: return int'(t.zqlat);
      R_FAW: return int'(t.faw);
      default: return 0;
    endcase
  endfunction

  // Time is kept in units of the fastest tCK. The tCK of level 0 to 3 is
  // 2 ** level units, so every operating point's tCK is a whole number.
  class bsl_timing_ref;

    int       num_ranks;
    timing_t  in_force;
    timing_t  standby;
    int       level;
    longint   now;

    cmd_set_t rule_from[NUM_RULES];
    cmd_set_t rule_to[NUM_RULES];
    scope_e   rule_scope[NUM_RULES];
    bit       rule_burst[NUM_RULES];

    // Latest expiry per rule and source rank and bank, with its burst length
    longint   expiry[NUM_RULES][MAX_RANKS][NUM_BANKS];
    bit       expiry_bl32[NUM_RULES][MAX_RANKS][NUM_BANKS];
    longint   rank_expiry[NUM_RULES][MAX_RANKS];
    bit       rank_bl32[NUM_RULES][MAX_RANKS];

    // Window end of each of the last four activates per rank, oldest first
    longint   window[MAX_RANKS][4];
    bit       window_swapped[MAX_RANKS][4];

    function new(int ranks);
      num_ranks = ranks;
      in_force = TIMING_DEFAULT;
      standby = TIMING_DEFAULT;
      level = 0;
      now = 0;
      for (int rule = 0; rule < NUM_RULES; rule++) begin
        rule_row(rule, rule_from[rule], rule_to[rule], rule_scope[rule], rule_burst[rule]);
        for (int r = 0; r < MAX_RANKS; r++) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            expiry[rule][r][b] = NEVER;
            expiry_bl32[rule][r][b] = 1'b0;
          end
        end
      end
      for (int r = 0; r < MAX_RANKS; r++) begin
        for (int e = 0; e < 4; e++) begin
          window[r][e] = NEVER;
          window_swapped[r][e] = 1'b0;
        end
      end
      prepare();
    endfunction

    function longint tck();
      return longint'(1) << level;
    endfunction

    // Record a command issued now at a phase
    function void issue(cmd_e cmd, logic [MAX_RANKS-1:0] cs, int bank, bit bl32, int phase);
      longint start;
      start = now + longint'(phase) * tck();
      for (int r = 0; r < num_ranks; r++) begin
        if (!cs[r]) continue;
        for (int rule = 0; rule < R_FAW; rule++) begin
          int     t;
          bit     long_burst;
          longint end_time;
          if (!rule_from[rule][cmd]) continue;
          long_burst = rule_burst[rule] && bl32 && (cmd != CMD_MRR);
          t = rule_time(rule, in_force) + (long_burst ? 8 : 0);
          end_time = start + longint'(t) * tck();
          if (end_time > expiry[rule][r][bank]) begin
            expiry[rule][r][bank] = end_time;
            expiry_bl32[rule][r][bank] = long_burst;
          end
        end
        if (activates()[cmd]) begin
          for (int e = 0; e < 3; e++) begin
            window[r][e] = window[r][e+1];
            window_swapped[r][e] = window_swapped[r][e+1];
          end
          window[r][3] = start + longint'(rule_time(R_FAW, in_force)) * tck();
          window_swapped[r][3] = 1'b0;
        end
      end
      prepare();
    endfunction

    // Refresh the per-rank maxima after a change
    function void prepare();
      for (int rule = 0; rule < NUM_RULES; rule++) begin
        for (int r = 0; r < MAX_RANKS; r++) begin
          rank_expiry[rule][r] = NEVER;
          rank_bl32[rule][r] = 1'b0;
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (expiry[rule][r][b] > rank_expiry[rule][r]) begin
              rank_expiry[rule][r] = expiry[rule][r][b];
              rank_bl32[rule][r] = expiry_bl32[rule][r][b];
            end
          end
        end
      end
    endfunction

    // Earliest start of a command on one rank, and the rule that sets it
    function longint earliest(cmd_e cmd, int rank, int bank, output int binding,
                              output bit binding_bl32);
      longint result;
      result = NEVER;
      binding = -1;
      binding_bl32 = 1'b0;
      for (int rule = 0; rule < R_FAW; rule++) begin
        longint e;
        bit     bl;
        if (!rule_to[rule][cmd]) continue;
        e = NEVER;
        bl = 1'b0;
        case (rule_scope[rule])
          SCOPE_BANK: begin
            if (cmd == CMD_PREA) begin
              e = rank_expiry[rule][rank];
              bl = rank_bl32[rule][rank];
            end else begin
              e = expiry[rule][rank][bank];
              bl = expiry_bl32[rule][rank][bank];
            end
          end
          SCOPE_OTHER_BANK: begin
            for (int b = 0; b < NUM_BANKS; b++) begin
              if (b != bank && expiry[rule][rank][b] > e) begin
                e = expiry[rule][rank][b];
                bl = expiry_bl32[rule][rank][b];
              end
            end
          end
          SCOPE_RANK: begin
            e = rank_expiry[rule][rank];
            bl = rank_bl32[rule][rank];
          end
          default: begin
            for (int r = 0; r < num_ranks; r++) begin
              if (r != rank && rank_expiry[rule][r] > e) begin
                e = rank_expiry[rule][r];
                bl = rank_bl32[rule][r];
              end
            end
          end
        endcase
        if (e > result) begin
          result = e;
          binding = rule;
          binding_bl32 = bl;
        end
      end
      if (activates()[cmd] && window[rank][0] > result) begin
        result = window[rank][0];
        binding = R_FAW;
        binding_bl32 = 1'b0;
      end
      return result;
    endfunction

    function phase_mask_t mask(cmd_e cmd, int rank, int bank);
      longint e;
      int     binding;
      bit     bl;
      e = earliest(cmd, rank, bank, binding, bl);
      for (int q = 0; q < NUM_PHASES; q++) begin
        mask[q] = (e <= now + longint'(q) * tck());
      end
    endfunction

    // Legality of a command on every rank of its chip-select mask
    function phase_mask_t cs_mask(cmd_e cmd, logic [MAX_RANKS-1:0] cs, int bank);
      cs_mask = '1;
      for (int r = 0; r < num_ranks; r++) begin
        if (cs[r]) cs_mask &= mask(cmd, r, bank);
      end
    endfunction

    function rank_legal_t legal(int rank);
      legal = '0;
      if (rank >= num_ranks) return legal;
      for (int b = 0; b < NUM_BANKS; b++) begin
        legal.bank[b].act = mask(CMD_ACT, rank, b);
        legal.bank[b].rd16 = mask(CMD_RD, rank, b);
        legal.bank[b].rd32 = legal.bank[b].rd16;
        legal.bank[b].wr16 = mask(CMD_WR, rank, b);
        legal.bank[b].wr32 = legal.bank[b].wr16;
        legal.bank[b].mwr = mask(CMD_MWR, rank, b);
        legal.bank[b].pre = mask(CMD_PRE, rank, b);
        legal.bank[b].refpb = mask(CMD_REFPB, rank, b);
      end
      legal.prea = mask(CMD_PREA, rank, 0);
      legal.refab = mask(CMD_REFAB, rank, 0);
      legal.mrw = mask(CMD_MRW, rank, 0);
      legal.mrr = mask(CMD_MRR, rank, 0);
      legal.sre = mask(CMD_SRE, rank, 0);
      legal.srx = mask(CMD_SRX, rank, 0);
      legal.pde = mask(CMD_PDE, rank, 0);
      legal.pdx = mask(CMD_PDX, rank, 0);
      legal.zqstart = mask(CMD_ZQSTART, rank, 0);
      legal.zqlatch = mask(CMD_ZQLATCH, rank, 0);
    endfunction

    // Move a pending time onto the new tCK grid, rounding toward later
    function longint regrid(longint e);
      if (e <= now) return e;
      return now + ((e - now + tck() - 1) / tck()) * tck();
    endfunction

    // Advance to the next cycle: time passes unless frozen, then the swap
    function void step(bit freeze, bit swap, int new_level, bit load_valid, timing_t load);
      if (!freeze) now += 4 * tck();
      if (swap) begin
        timing_t old_force;
        old_force = in_force;
        in_force = load_valid ? load : standby;
        standby = old_force;
        level = new_level;
        for (int rule = 0; rule < NUM_RULES; rule++) begin
          for (int r = 0; r < MAX_RANKS; r++) begin
            for (int b = 0; b < NUM_BANKS; b++) begin
              expiry[rule][r][b] = regrid(expiry[rule][r][b]);
            end
          end
        end
        for (int r = 0; r < MAX_RANKS; r++) begin
          for (int e = 0; e < 4; e++) begin
            if (window[r][e] > now) window_swapped[r][e] = 1'b1;
            window[r][e] = regrid(window[r][e]);
          end
        end
      end else if (load_valid) begin
        standby = load;
      end
      prepare();
    endfunction

  endclass

endpackage
