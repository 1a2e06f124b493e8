// Scheduler testbench types and constraint rules

package tb_sched_pkg;

  import bsl_pkg::*;

  localparam longint NEVER = -64'sd1000000;

  // Constraints of the timing table, one name per row and scope
  typedef enum int {
    C_RCD, C_RAS, C_RC, C_RPPB, C_RPAB, C_RTP, C_WR, C_CCDMW, C_RRD, C_FAW,
    C_PPD, C_RFCPB, C_PBR2PBR, C_RFCAB, C_CCD, C_RTW, C_WTR, C_RD_RD_RANK,
    C_WR_WR_RANK, C_RD_WR_RANK, C_WR_RD_RANK, C_XP, C_CKE, C_SR, C_XSR,
    C_MRW, C_MRD, C_MRR, C_ZQCAL, C_ZQLAT, C_CA, C_COUNT
  } constraint_e;

  function automatic string constraint_name(int c);
    constraint_e value;
    value = constraint_e'(c);
    return value.name();
  endfunction

  function automatic bit is_read(cmd_e cmd);
    return cmd inside {CMD_RD, CMD_MRR};
  endfunction

  function automatic bit is_write(cmd_e cmd);
    return cmd inside {CMD_WR, CMD_MWR};
  endfunction

  // Smallest and largest encodable timing sets
  function automatic timing_t timing_min();
    timing_t t;
    t = TIMING_DEFAULT;
    t.rcd = 4; t.rppb = 4; t.rpab = 4; t.ras = 4; t.rc = 4; t.rrd = 4; t.faw = 4;
    t.ccd = 4; t.ccdmw = 4; t.rtp = 4; t.wr = 4; t.wtr = 4; t.rtw = 4;
    t.rd_rd_rank = 4; t.wr_wr_rank = 4; t.wr_rd_rank = 4; t.rd_wr_rank = 4;
    t.rfcab = 4; t.rfcpb = 4; t.pbr2pbr = 4; t.xp = 4; t.cke = 4; t.xsr = 4; t.sr = 4;
    t.mrw = 4; t.mrd = 4; t.mrr = 4; t.zqcal = 4; t.zqlat = 4; t.ppd = 4;
    return t;
  endfunction

  function automatic timing_t timing_max();
    timing_t t;
    t = '1;
    t.wrdata = TIMING_DEFAULT.wrdata;
    t.rddata = TIMING_DEFAULT.rddata;
    return t;
  endfunction

  function automatic timing_t timing_random();
    timing_t t;
    t = timing_min();
    t.rcd = 6'($urandom_range(4, 63));
    t.rppb = 6'($urandom_range(4, 63));
    t.rpab = 6'($urandom_range(4, 63));
    t.ras = 7'($urandom_range(4, 127));
    t.rc = 7'($urandom_range(4, 127));
    t.rrd = 5'($urandom_range(4, 31));
    t.faw = 7'($urandom_range(4, 127));
    t.ccd = 4'($urandom_range(4, 15));
    t.ccdmw = 6'($urandom_range(4, 63));
    t.rtp = 5'($urandom_range(4, 31));
    t.wr = 7'($urandom_range(4, 127));
    t.wtr = 6'($urandom_range(4, 63));
    t.rtw = 6'($urandom_range(4, 63));
    t.rd_rd_rank = 6'($urandom_range(4, 63));
    t.wr_wr_rank = 6'($urandom_range(4, 63));
    t.wr_rd_rank = 6'($urandom_range(4, 63));
    t.rd_wr_rank = 6'($urandom_range(4, 63));
    t.rfcab = 9'($urandom_range(4, 200));
    t.rfcpb = 8'($urandom_range(4, 120));
    t.pbr2pbr = 7'($urandom_range(4, 127));
    t.xp = 5'($urandom_range(4, 31));
    t.cke = 5'($urandom_range(4, 31));
    t.xsr = 9'($urandom_range(4, 200));
    t.sr = 5'($urandom_range(4, 31));
    t.mrw = 5'($urandom_range(4, 31));
    t.mrd = 5'($urandom_range(4, 31));
    t.mrr = 4'($urandom_range(4, 15));
    t.zqcal = 11'($urandom_range(4, 300));
    t.zqlat = 6'($urandom_range(4, 63));
    t.ppd = 3'($urandom_range(4, 7));
    return t;
  endfunction

  // Command history of one channel, with the rules of the timing table.
  // scan() returns the earliest tCK at which a command may start, and when
  // asked it reports every rule broken at tCK and counts rules met exactly.
  class history;
    timing_t t;
    int      num_ranks;
    longint  act[MAX_RANKS][NUM_BANKS];
    longint  pre[MAX_RANKS][NUM_BANKS];
    longint  rd[MAX_RANKS][NUM_BANKS];
    bit      rd_bl32[MAX_RANKS][NUM_BANKS];
    longint  wr[MAX_RANKS][NUM_BANKS];
    bit      wr_bl32[MAX_RANKS][NUM_BANKS];
    longint  refpb[MAX_RANKS][NUM_BANKS];
    longint  act_like[MAX_RANKS][NUM_BANKS];
    longint  faw_ring[MAX_RANKS][4];
    longint  prea[MAX_RANKS];
    longint  pre_any[MAX_RANKS];
    longint  refpb_any[MAX_RANKS];
    longint  refab[MAX_RANKS];
    longint  rd_rank[MAX_RANKS];
    bit      rd_rank_bl32[MAX_RANKS];
    longint  wr_rank[MAX_RANKS];
    bit      wr_rank_bl32[MAX_RANKS];
    longint  pdx[MAX_RANKS];
    longint  pde[MAX_RANKS];
    longint  sre[MAX_RANKS];
    longint  srx[MAX_RANKS];
    longint  mrw[MAX_RANKS];
    longint  mrr[MAX_RANKS];
    longint  zqstart[MAX_RANKS];
    longint  zqlatch[MAX_RANKS];
    longint  ca_end;
    int      exact[C_COUNT];
    int      ccd_exact[2][2];
    int      errors;
    string   last_error;

    function new(timing_t timing, int ranks);
      t = timing;
      num_ranks = ranks;
      ca_end = NEVER;
      for (int r = 0; r < MAX_RANKS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          act[r][b] = NEVER; pre[r][b] = NEVER; rd[r][b] = NEVER; wr[r][b] = NEVER;
          refpb[r][b] = NEVER; act_like[r][b] = NEVER; rd_bl32[r][b] = 0; wr_bl32[r][b] = 0;
        end
        for (int i = 0; i < 4; i++) faw_ring[r][i] = NEVER;
        prea[r] = NEVER; pre_any[r] = NEVER; refpb_any[r] = NEVER; refab[r] = NEVER;
        rd_rank[r] = NEVER; wr_rank[r] = NEVER; rd_rank_bl32[r] = 0; wr_rank_bl32[r] = 0;
        pdx[r] = NEVER; pde[r] = NEVER; sre[r] = NEVER; srx[r] = NEVER;
        mrw[r] = NEVER; mrr[r] = NEVER; zqstart[r] = NEVER; zqlatch[r] = NEVER;
      end
      for (int c = 0; c < C_COUNT; c++) exact[c] = 0;
      ccd_exact = '{default: 0};
      errors = 0;
    endfunction

    // One rule: the command may start at last + gap
    function automatic longint rule(constraint_e name, longint last, int gap, longint tck,
                                    bit apply, longint earliest);
      longint bound;
      if (last == NEVER) return earliest;
      bound = last + gap;
      if (apply) begin
        if (bound > tck) begin
          errors++;
          $sformat(last_error, "%s broken: due at tCK %0d, issued at %0d", name.name(), bound, tck);
        end else if (bound == tck) begin
          exact[name]++;
        end
      end
      return (bound > earliest) ? bound : earliest;
    endfunction

    function automatic int bl(bit bl32);
      return bl32 ? 8 : 0;
    endfunction

    // Same-direction column commands stay a whole burst apart on the data bus
    function automatic int burst_gap(int value);
      return (value < 8) ? 8 : value;
    endfunction

    function automatic longint scan(cmd_e cmd, int r, int b, longint tck, bit apply);
      longint e;
      e = NEVER;

      // Rank-wide gaps after refresh, exits, mode registers and ZQ
      e = rule(C_RFCAB, refab[r], t.rfcab, tck, apply, e);
      e = rule(C_XP, pdx[r], t.xp, tck, apply, e);
      e = rule(C_XSR, srx[r], t.xsr, tck, apply, e);
      e = rule(C_ZQLAT, zqlatch[r], t.zqlat, tck, apply, e);
      if (cmd != CMD_MRW) e = rule(C_MRD, mrw[r], t.mrd, tck, apply, e);
      if (!(cmd inside {CMD_RD, CMD_MRR})) e = rule(C_MRR, mrr[r], t.mrr, tck, apply, e);

      case (cmd)
        CMD_ACT: begin
          e = rule(C_RC, act[r][b], t.rc, tck, apply, e);
          e = rule(C_RPPB, pre[r][b], t.rppb, tck, apply, e);
          e = rule(C_RPAB, prea[r], t.rpab, tck, apply, e);
          e = rule(C_RFCPB, refpb[r][b], t.rfcpb, tck, apply, e);
          for (int o = 0; o < NUM_BANKS; o++) begin
            if (o != b) e = rule(C_RRD, act_like[r][o], t.rrd, tck, apply, e);
          end
          e = rule(C_FAW, faw_ring[r][3], t.faw, tck, apply, e);
        end
        CMD_REFPB: begin
          e = rule(C_RPPB, pre[r][b], t.rppb, tck, apply, e);
          e = rule(C_RPAB, prea[r], t.rpab, tck, apply, e);
          e = rule(C_RFCPB, refpb[r][b], t.rfcpb, tck, apply, e);
          e = rule(C_PBR2PBR, refpb_any[r], t.pbr2pbr, tck, apply, e);
          for (int o = 0; o < NUM_BANKS; o++) begin
            if (o != b) e = rule(C_RRD, act_like[r][o], t.rrd, tck, apply, e);
          end
          e = rule(C_FAW, faw_ring[r][3], t.faw, tck, apply, e);
        end
        CMD_PRE, CMD_PREA: begin
          for (int o = 0; o < NUM_BANKS; o++) begin
            if (cmd == CMD_PREA || o == b) begin
              e = rule(C_RAS, act[r][o], t.ras, tck, apply, e);
              e = rule(C_RTP, rd[r][o], t.rtp + bl(rd_bl32[r][o]), tck, apply, e);
              e = rule(C_WR, wr[r][o], t.wr + bl(wr_bl32[r][o]), tck, apply, e);
            end
          end
          e = rule(C_PPD, pre_any[r], t.ppd, tck, apply, e);
        end
        CMD_RD, CMD_MRR: begin
          if (cmd == CMD_RD) e = rule(C_RCD, act[r][b], t.rcd, tck, apply, e);
          e = rule(C_CCD, rd_rank[r], burst_gap(t.ccd) + bl(rd_rank_bl32[r]), tck, apply, e);
          e = rule(C_WTR, wr_rank[r], t.wtr + bl(wr_rank_bl32[r]), tck, apply, e);
          for (int o = 0; o < num_ranks; o++) begin
            if (o != r) begin
              e = rule(C_RD_RD_RANK, rd_rank[o], burst_gap(t.rd_rd_rank) + bl(rd_rank_bl32[o]), tck, apply, e);
              e = rule(C_WR_RD_RANK, wr_rank[o], t.wr_rd_rank + bl(wr_rank_bl32[o]), tck, apply, e);
            end
          end
        end
        CMD_WR, CMD_MWR: begin
          e = rule(C_RCD, act[r][b], t.rcd, tck, apply, e);
          if (cmd == CMD_MWR) e = rule(C_CCDMW, wr[r][b], t.ccdmw + bl(wr_bl32[r][b]), tck, apply, e);
          e = rule(C_CCD, wr_rank[r], burst_gap(t.ccd) + bl(wr_rank_bl32[r]), tck, apply, e);
          e = rule(C_RTW, rd_rank[r], t.rtw + bl(rd_rank_bl32[r]), tck, apply, e);
          for (int o = 0; o < num_ranks; o++) begin
            if (o != r) begin
              e = rule(C_WR_WR_RANK, wr_rank[o], burst_gap(t.wr_wr_rank) + bl(wr_rank_bl32[o]), tck, apply, e);
              e = rule(C_RD_WR_RANK, rd_rank[o], t.rd_wr_rank + bl(rd_rank_bl32[o]), tck, apply, e);
            end
          end
        end
        CMD_REFAB, CMD_SRE, CMD_PDE: begin
          for (int o = 0; o < NUM_BANKS; o++) begin
            e = rule(C_RPPB, pre[r][o], t.rppb, tck, apply, e);
          end
          e = rule(C_RPAB, prea[r], t.rpab, tck, apply, e);
        end
        CMD_PDX: e = rule(C_CKE, pde[r], t.cke, tck, apply, e);
        CMD_SRX: e = rule(C_SR, sre[r], t.sr, tck, apply, e);
        CMD_MRW: e = rule(C_MRW, mrw[r], t.mrw, tck, apply, e);
        CMD_ZQLATCH: e = rule(C_ZQCAL, zqstart[r], t.zqcal, tck, apply, e);
        default: begin
        end
      endcase
      return e;
    endfunction

    // Count burst-length pairs met at exactly the column spacing
    function automatic void count_ccd(cmd_e cmd, int r, bit bl32, longint tck);
      if (is_read(cmd) && rd_rank[r] != NEVER && rd_rank[r] + burst_gap(t.ccd) + bl(rd_rank_bl32[r]) == tck) begin
        ccd_exact[rd_rank_bl32[r]][bl32]++;
      end
      if (is_write(cmd) && wr_rank[r] != NEVER && wr_rank[r] + burst_gap(t.ccd) + bl(wr_rank_bl32[r]) == tck) begin
        ccd_exact[wr_rank_bl32[r]][bl32]++;
      end
    endfunction

    function automatic void record(cmd_e cmd, int r, int b, bit bl32, longint tck);
      case (cmd)
        CMD_ACT: begin
          act[r][b] = tck;
          act_like[r][b] = tck;
          faw_ring[r][3] = faw_ring[r][2]; faw_ring[r][2] = faw_ring[r][1];
          faw_ring[r][1] = faw_ring[r][0]; faw_ring[r][0] = tck;
        end
        CMD_REFPB: begin
          refpb[r][b] = tck;
          refpb_any[r] = tck;
          act_like[r][b] = tck;
          faw_ring[r][3] = faw_ring[r][2]; faw_ring[r][2] = faw_ring[r][1];
          faw_ring[r][1] = faw_ring[r][0]; faw_ring[r][0] = tck;
        end
        CMD_PRE: begin
          pre[r][b] = tck;
          pre_any[r] = tck;
        end
        CMD_PREA: begin
          prea[r] = tck;
          pre_any[r] = tck;
        end
        CMD_RD: begin
          rd[r][b] = tck; rd_bl32[r][b] = bl32;
          rd_rank[r] = tck; rd_rank_bl32[r] = bl32;
        end
        CMD_MRR: begin
          mrr[r] = tck;
          rd_rank[r] = tck; rd_rank_bl32[r] = 0;
        end
        CMD_WR, CMD_MWR: begin
          wr[r][b] = tck; wr_bl32[r][b] = bl32;
          wr_rank[r] = tck; wr_rank_bl32[r] = bl32;
        end
        CMD_REFAB: refab[r] = tck;
        CMD_PDE: pde[r] = tck;
        CMD_PDX: pdx[r] = tck;
        CMD_SRE: sre[r] = tck;
        CMD_SRX: srx[r] = tck;
        CMD_MRW: mrw[r] = tck;
        CMD_ZQSTART: zqstart[r] = tck;
        CMD_ZQLATCH: zqlatch[r] = tck;
        default: begin
        end
      endcase
    endfunction

    // Earliest start over every selected rank, with the CA bus
    function automatic longint earliest(dfi_cmd_t c);
      longint e;
      e = ca_end;
      for (int r = 0; r < num_ranks; r++) begin
        if (c.cs[r]) begin
          longint er;
          er = scan(c.cmd, r, int'(c.bank), 0, 1'b0);
          if (er > e) e = er;
        end
      end
      return e;
    endfunction

    // Check and record one command seen at tCK
    function automatic void issue(dfi_cmd_t c, longint tck);
      if (ca_end != NEVER) begin
        if (tck < ca_end) begin
          errors++;
          $sformat(last_error, "CA bus overlap at tCK %0d, busy until %0d", tck, ca_end);
        end else if (tck == ca_end) begin
          exact[C_CA]++;
        end
      end
      ca_end = tck + ca_length(c.cmd);
      for (int r = 0; r < num_ranks; r++) begin
        if (c.cs[r]) begin
          void'(scan(c.cmd, r, int'(c.bank), tck, 1'b1));
          count_ccd(c.cmd, r, c.bl32, tck);
        end
      end
      for (int r = 0; r < num_ranks; r++) begin
        if (c.cs[r]) record(c.cmd, r, int'(c.bank), c.bl32, tck);
      end
    endfunction
  endclass

endpackage
