// Scheduler candidates

module bsl_sched_cand
  import bsl_pkg::*;
  import bsl_sched_pkg::*;
#(
  parameter int NUM_RANKS = 1
) (
  // Queue
  input  logic        [QUEUE_DEPTH-1:0]                  i_q_valid,
  input  q_entry_t    [QUEUE_DEPTH-1:0]                  i_q_entry,
  input  logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_q_dep,
  input  logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_q_older,
  input  logic                                           i_new_valid,
  input  logic        [RANK_W-1:0]                       i_new_rank,
  input  logic        [BANK_W-1:0]                       i_new_bank,
  input  logic                                           i_new_audio,

  // Scheduler state
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]     i_open,
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]     i_fresh,
  input  logic        [QUEUE_DEPTH-1:0]                  i_hit,
  input  logic        [QUEUE_DEPTH-1:0]                  i_half_done,
  input  logic        [QUEUE_DEPTH-1:0]                  i_aged,
  input  logic        [QUEUE_DEPTH-1:0]                  i_audio_class,
  input  logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_reach,
  input  logic        [QUEUE_DEPTH-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] i_bank_code,
  input  logic        [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_same_bank,
  input  logic        [MAX_RANKS-1:0]                    i_awake,
  input  logic                                           i_write_group,
  input  logic                                           i_group_yield,
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]     i_page_want,

  // Timing, datapath and maintenance
  input  rank_legal_t [MAX_RANKS-1:0]                    i_legal,
  input  logic        [WDB_SLOTS-1:0]                    i_wslot_ready,
  input  logic                                           i_inflight_full,
  input  logic                                           i_fwd_ready,
  input  logic                                           i_read_hold,
  input  logic        [QUEUE_DEPTH-1:0]                  i_land_hold,
  input  logic                                           i_fwd_block,
  input  logic                                           i_hold_queue,
  input  logic                                           i_mrr_wait,
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]     i_audio_banks,
  input  logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]     i_limit_banks,
  input  maint_req_t  [NUM_MAINT-1:0]                    i_maint_req,

  output cand_t       [NUM_CAND-1:0]                     o_cand,
  output logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]     o_bank_busy,
  output logic        [MAX_RANKS-1:0][NUM_BANKS-1:0]     o_bank_ready,
  output logic        [NUM_MAINT-1:0]                    o_mrr_limit,
  output logic                                           o_read_can_issue,
  output logic                                           o_write_can_issue,
  output logic                                           o_audio_read_can_issue,
  output logic                                           o_read_waiting,
  output logic                                           o_aged_read_can_issue,
  output logic                                           o_aged_write_can_issue,
  output logic        [QIDX_W:0]                         o_write_count
);

  localparam logic [MAX_RANKS-1:0] RANK_MASK = MAX_RANKS'((1 << NUM_RANKS) - 1);

  function automatic logic [RANK_W-1:0] rank_of(logic [RANK_W-1:0] rank);
    return (NUM_RANKS > 1) ? rank : '0;
  endfunction

  function automatic logic [MAX_RANKS-1:0] rank_onehot(logic [RANK_W-1:0] rank);
    return MAX_RANKS'(1) << rank;
  endfunction

  function automatic logic [RANK_W-1:0] lowest_rank(logic [MAX_RANKS-1:0] ranks);
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (ranks[r]) begin
        return RANK_W'(r);
      end
    end
    return '0;
  endfunction

  // Tell whether a request below the limit class lands on a marked bank or rank
  function automatic logic meets_audio(maint_req_t                          req,
                                       logic [MAX_RANKS-1:0][NUM_BANKS-1:0] banks);
    logic [MAX_RANKS-1:0] ranks;
    logic [MAX_RANKS-1:0] marked_ranks;
    logic [RANK_W-1:0]    rank;
    logic                 rank_level;
    ranks = req.cs & RANK_MASK;
    rank = lowest_rank(ranks);
    for (int r = 0; r < MAX_RANKS; r++) begin
      marked_ranks[r] = |banks[r];
    end
    rank_level = (req.cmd == CMD_REFAB) || (req.cmd == CMD_MRR) || (req.cmd == CMD_ZQSTART)
        || (req.cmd == CMD_ZQLATCH);
    return (req.prio < MPRI_LIMIT)
        && ((rank_level && (|(ranks & marked_ranks)))
        || ((req.cmd == CMD_REFPB) && banks[rank][req.bank]));
  endfunction

  // Entry and maintenance views
  logic     [QUEUE_DEPTH-1:0]                  audio_valid;
  logic     [QUEUE_DEPTH-1:0]                  pending_hit;
  logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] same_bank;
  logic     [QUEUE_DEPTH-1:0]                  can_issue;
  logic     [QUEUE_DEPTH-1:0]                  bank_owner;
  logic     [QUEUE_DEPTH-1:0]                  aged_miss;
  logic     [QUEUE_DEPTH-1:0]                  aged_close;
  logic     [MAX_RANKS-1:0]                    rank_busy;
  logic     [MAX_RANKS-1:0]                    audio_rank;
  logic     [MAX_RANKS-1:0][NUM_BANKS-1:0]     block_high;
  logic     [MAX_RANKS-1:0][NUM_BANKS-1:0]     block_top;
  logic     [MAX_RANKS-1:0][NUM_BANKS-1:0]     block_low;
  logic     [MAX_RANKS-1:0][NUM_BANKS-1:0]     audio_bank;
  logic     [MAX_RANKS-1:0][NUM_BANKS-1:0]     audio_wait;
  logic     [NUM_MAINT-1:0]                    maint_audio_block;
  logic     [NUM_MAINT-1:0]                    maint_port_block;
  logic     [NUM_MAINT-1:0]                    mrr_ready;
  cls_e                                        mrr_wait_cls;
  cand_t    [QUEUE_DEPTH-1:0]                  entry_cand;
  cand_t    [NUM_MAINT-1:0]                    maint_cand;
  cand_t    [MAX_RANKS-1:0]                    page_cand;

  // Mark banks with queued and audio work
  always_comb begin
    o_bank_busy = '0;
    audio_bank = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      audio_valid[e] = i_q_valid[e] && i_q_entry[e].audio;

      // Drop FWD hits, because a FWD takes its data from the write buffer
      pending_hit[e] = i_hit[e] && !i_q_entry[e].fwd;
      if (i_q_valid[e]) begin
        o_bank_busy = o_bank_busy | i_bank_code[e];
      end
      if (audio_valid[e]) begin
        audio_bank = audio_bank | i_bank_code[e];
      end
    end
    if (i_new_valid) begin
      o_bank_busy[rank_of(i_new_rank)][i_new_bank] = 1'b1;
    end
    if (i_new_valid && i_new_audio) begin
      audio_bank[rank_of(i_new_rank)][i_new_bank] = 1'b1;
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_busy[r] = |o_bank_busy[r];
      audio_rank[r] = |audio_bank[r];
    end
  end

  // Mark banks that a refresh could take without waiting for a close
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        o_bank_ready[r][b] = !i_open[r][b] || (i_legal[r].bank[b].pre != '0);
      end
    end
  end

  // Add the audio that the port has accepted and the queue not yet taken
  assign audio_wait = audio_bank | i_audio_banks;

  // Keep refresh, MRR and ZQ below the limit class off waiting audio. The
  // audio held in the port is also kept apart, from registers only, because
  // it gates the bank blocks of every queue entry.
  always_comb begin
    for (int m = 0; m < NUM_MAINT; m++) begin
      maint_audio_block[m] = meets_audio(i_maint_req[m], audio_wait);
      maint_port_block[m] = meets_audio(i_maint_req[m], i_audio_banks);
    end
  end

  // Find the highest class of an MRR that waits only for the forward hold
  always_comb begin
    mrr_wait_cls = CLS_ENTRY;
    for (int m = 0; m < NUM_MAINT; m++) begin
      if (mrr_ready[m] && (maint_class(i_maint_req[m].prio) > mrr_wait_cls)) begin
        mrr_wait_cls = maint_class(i_maint_req[m].prio);
      end
    end
  end

  // Pair entries on one bank
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      same_bank[e] = i_q_valid & i_same_bank[e];
    end
  end

  // Give each bank to its oldest audio entry. Only the owner and the entries
  // it waits for may use the bank, so two audio entries with different rows
  // on one bank cannot hold each other up.
  always_comb begin
    for (int a = 0; a < QUEUE_DEPTH; a++) begin
      bank_owner[a] = audio_valid[a] && !(|(audio_valid & same_bank[a] & i_q_older[a]));
    end
  end

  // Hold younger best-effort hits off a bank that an aged miss must close.
  // Each of their column commands pushes tRTP or tWR out again, so the aged
  // PRE would otherwise never become legal while the hits keep coming.
  always_comb begin
    for (int a = 0; a < QUEUE_DEPTH; a++) begin
      aged_miss[a] = i_q_valid[a] && i_aged[a] && !i_q_entry[a].audio && !i_audio_class[a]
          && !i_q_entry[a].fwd && !i_hit[a] && (|(i_bank_code[a] & i_open));
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      aged_close[e] = |(aged_miss & same_bank[e] & i_q_older[e]);
    end
  end

  // Mark banks that a higher maintenance request must close. A request held
  // off by audio in the port closes nothing, so that queued work on its bank
  // can still drain while a switch holds admission.
  always_comb begin
    block_top = '0;
    block_high = '0;
    block_low = '0;
    for (int m = 0; m < NUM_MAINT; m++) begin
      logic [NUM_BANKS-1:0] banks;
      cls_e                 cls;
      cls = maint_class(i_maint_req[m].prio);
      banks = '0;
      case (i_maint_req[m].cmd)
        CMD_REFPB, CMD_PRE: banks = NUM_BANKS'(1) << i_maint_req[m].bank;
        CMD_PREA, CMD_REFAB, CMD_SRE, CMD_PDE, CMD_MRW, CMD_MRR, CMD_ZQSTART, CMD_ZQLATCH: banks = '1;
        default: banks = '0;
      endcase
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (i_maint_req[m].valid && i_maint_req[m].cs[r] && !maint_port_block[m]) begin
          if (cls > CLS_LIMIT) begin
            block_top[r] = block_top[r] | banks;
          end
          if (cls > CLS_AUDIO) begin
            block_high[r] = block_high[r] | banks;
          end
          if (cls > CLS_AGED) begin
            block_low[r] = block_low[r] | banks;
          end
        end
      end
    end
  end

  // Build one candidate per queue entry
  always_comb begin
    o_write_count = '0;
    o_read_can_issue = 1'b0;
    o_write_can_issue = 1'b0;
    o_audio_read_can_issue = 1'b0;
    o_read_waiting = 1'b0;
    o_aged_read_can_issue = 1'b0;
    o_aged_write_can_issue = 1'b0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      // Port and read slot of the copy are not needed here
      q_entry_t             entry;
      logic [RANK_W-1:0]    rank;
      phase_mask_t          legal_act;
      phase_mask_t          legal_pre;
      phase_mask_t          legal_rd16;
      phase_mask_t          legal_rd32;
      phase_mask_t          legal_wr16;
      phase_mask_t          legal_wr32;
      phase_mask_t          legal_mwr;
      logic                 open;
      logic                 deps_clear;
      logic                 audio_class;
      logic                 younger;
      logic                 older_hit;
      logic                 foreign_bank;
      logic                 fresh_hit;
      logic [MAX_RANKS-1:0][NUM_BANKS-1:0] blocked;
      logic                 base_ok;
      logic                 in_group;
      logic                 col_ready;
      logic                 held;
      logic                 half;
      logic                 full64;
      cand_t                cand;
      entry = i_q_entry[e];
      rank = rank_of(entry.rank);
      legal_act = '0;
      legal_pre = '0;
      legal_rd16 = '0;
      legal_rd32 = '0;
      legal_wr16 = '0;
      legal_wr32 = '0;
      legal_mwr = '0;
      for (int r = 0; r < MAX_RANKS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (i_bank_code[e][r][b]) begin
            legal_act = legal_act | i_legal[r].bank[b].act;
            legal_pre = legal_pre | i_legal[r].bank[b].pre;
            legal_rd16 = legal_rd16 | i_legal[r].bank[b].rd16;
            legal_rd32 = legal_rd32 | i_legal[r].bank[b].rd32;
            legal_wr16 = legal_wr16 | i_legal[r].bank[b].wr16;
            legal_wr32 = legal_wr32 | i_legal[r].bank[b].wr32;
            legal_mwr = legal_mwr | i_legal[r].bank[b].mwr;
          end
        end
      end
      open = |(i_bank_code[e] & i_open);
      deps_clear = ~|i_q_dep[e];
      audio_class = entry.audio || i_audio_class[e];
      younger = |(audio_valid & i_q_older[e]);
      foreign_bank = 1'b0;
      for (int a = 0; a < QUEUE_DEPTH; a++) begin
        foreign_bank = foreign_bank || (bank_owner[a] && same_bank[e][a] && (a != e) && !i_reach[a][e]);
      end
      older_hit = |(pending_hit & same_bank[e] & i_q_older[e]);
      in_group = ((entry.write == i_write_group) && !i_group_yield) || i_aged[e];

      // Let a hit use a row opened for the queue and not yet used while a
      // refresh, MRR or ZQ request waits to close the bank. The request may
      // have been raised just after the ACT, and where the debt crosses a
      // threshold within each tRFCab it would otherwise close the same rows
      // unused each time, so that the queued work never issued. The limit
      // lead counts tRCD before the close for this.
      fresh_hit = pending_hit[e] && (|(i_bank_code[e] & i_fresh));
      if (fresh_hit) begin
        blocked = block_top;
      end else if (audio_class) begin
        blocked = block_high;
      end else begin
        blocked = block_low;
      end
      if (!audio_class) begin
        blocked = blocked | i_limit_banks;
      end
      base_ok = i_q_valid[e] && !i_hold_queue && i_awake[rank]
          && !(|(i_bank_code[e] & blocked))
          && !foreign_bank;
      if (i_q_valid[e] && entry.write && deps_clear) begin
        o_write_count = o_write_count + 1'b1;
      end

      // Column command of the entry
      cand = '0;
      cand.cmd.cs = rank_onehot(rank);
      cand.cmd.bank = entry.bank;
      cand.cmd.row = entry.row;
      cand.cmd.col = entry.col;
      cand.last = 1'b1;
      full64 = entry.len64 && (entry.half_full == 2'b11);
      half = entry.len64 ? i_half_done[e] : entry.addr[0];
      col_ready = 1'b0;
      held = 1'b0;
      if (entry.fwd) begin
        cand.dp_op = DP_FWD;
        cand.no_ca = 1'b1;
        cand.cmd.cs = '0;
        cand.cmd.bl32 = entry.len64;
        cand.half = entry.len64 ? 1'b0 : half;
        cand.legal = '1;
        col_ready = i_fwd_ready && i_wslot_ready[entry.wslot];
      end else if (!entry.write) begin
        cand.dp_op = DP_RD;
        cand.cmd.cmd = CMD_RD;
        cand.cmd.bl32 = entry.len64;
        cand.half = entry.len64 ? 1'b0 : half;
        cand.legal = entry.len64 ? legal_rd32 : legal_rd16;
        col_ready = !i_inflight_full && !i_land_hold[e];
        held = i_read_hold;
      end else if (full64) begin
        cand.dp_op = DP_WR;
        cand.cmd.cmd = CMD_WR;
        cand.cmd.bl32 = 1'b1;
        cand.legal = legal_wr32;
        col_ready = i_wslot_ready[entry.wslot];
      end else begin
        cand.dp_op = entry.half_full[half] ? DP_WR : DP_MWR;
        cand.cmd.cmd = entry.half_full[half] ? CMD_WR : CMD_MWR;
        cand.legal = entry.half_full[half] ? legal_wr16 : legal_mwr;
        cand.half = half;
        cand.last = !entry.len64 || half;
        if (entry.len64) begin
          cand.cmd.col[4] = half;
        end
        col_ready = i_wslot_ready[entry.wslot];
      end
      cand.kind = KIND_COL;
      cand.long_ca = 1'b1;

      // Open, close or access the bank. A best-effort FWD waits while the
      // block is set, so that a read held for forward return cycles gets out.
      // A FWD below the class of an MRR held for return cycles waits too,
      // because a stream of FWDs would keep renewing the hold.
      if (entry.fwd) begin
        cand.cls = audio_class ? CLS_AUDIO : (i_aged[e] ? CLS_AGED : CLS_HIT);
        cand.valid = base_ok && (entry.audio || !younger) && col_ready
            && (audio_class || !i_fwd_block) && (cand.cls >= mrr_wait_cls);
        can_issue[e] = 1'b0;
      end else if (!open) begin
        cand = '0;
        cand.kind = KIND_ACT;
        cand.act_like = 1'b1;
        cand.long_ca = 1'b1;
        cand.cmd.cmd = CMD_ACT;
        cand.cmd.cs = rank_onehot(rank);
        cand.cmd.bank = entry.bank;
        cand.cmd.row = entry.row;
        cand.legal = legal_act;
        cand.valid = base_ok;
        cand.cls = audio_class ? CLS_AUDIO : (i_aged[e] ? CLS_AGED : CLS_OTHER);
        can_issue[e] = base_ok;
      end else if (i_hit[e]) begin
        // A read held for a forward still counts as ready for grouping
        cand.valid = base_ok && deps_clear && col_ready && !held && (entry.audio || !younger)
            && (audio_class || (in_group && !aged_close[e]));
        cand.cls = audio_class ? CLS_AUDIO : (i_aged[e] ? CLS_AGED : CLS_HIT);
        can_issue[e] = base_ok && deps_clear && col_ready && (entry.audio || !younger)
            && (audio_class || !aged_close[e]);
        if (!entry.write && (audio_class || in_group) && can_issue[e]) begin
          o_read_waiting = 1'b1;
        end
      end else begin
        cand = '0;
        cand.kind = KIND_PRE;
        cand.pre_like = 1'b1;
        cand.cmd.cmd = CMD_PRE;
        cand.cmd.cs = rank_onehot(rank);
        cand.cmd.bank = entry.bank;
        cand.legal = legal_pre;
        cand.valid = base_ok && (audio_class || (!older_hit && in_group));
        cand.cls = audio_class ? CLS_AUDIO : (i_aged[e] ? CLS_AGED : CLS_OTHER);
        can_issue[e] = base_ok && (audio_class || !older_hit);
      end

      // Hold column commands while a limit-class MRR waits. Back-to-back reads
      // on the other rank would otherwise renew the rank switch spacing, and
      // reads would keep taking the read slot that frees.
      if ((cand.kind == KIND_COL) && i_mrr_wait) begin
        cand.valid = 1'b0;
      end
      entry_cand[e] = cand;

      // Collect issue readiness for grouping
      if (can_issue[e] && !entry.fwd) begin
        if (i_aged[e] && !audio_class) begin
          o_aged_write_can_issue = o_aged_write_can_issue || entry.write;
          o_aged_read_can_issue = o_aged_read_can_issue || !entry.write;
        end
        if (entry.write) begin
          o_write_can_issue = 1'b1;
        end else begin
          o_read_can_issue = 1'b1;
          if (entry.audio) begin
            o_audio_read_can_issue = 1'b1;
          end
        end
      end
    end
  end

  // Build one candidate per maintenance source
  always_comb begin
    for (int m = 0; m < NUM_MAINT; m++) begin
      maint_req_t           req;
      logic [MAX_RANKS-1:0] ranks;
      logic [MAX_RANKS-1:0] open_ranks;
      logic [RANK_W-1:0]    rank;
      logic [RANK_W-1:0]    close_rank;
      logic                 awake_ok;
      logic                 low;
      logic                 below_audio;
      phase_mask_t          all_legal;
      cand_t                cand;
      req = i_maint_req[m];
      ranks = req.cs & RANK_MASK;
      rank = lowest_rank(ranks);
      for (int r = 0; r < MAX_RANKS; r++) begin
        open_ranks[r] = ranks[r] && (|i_open[r]);
      end
      close_rank = lowest_rank(open_ranks);
      awake_ok = ((ranks & ~i_awake) == '0);
      // Queued work keeps lower requests from closing its banks, except while
      // the queue is held and that work cannot drain
      low = (maint_class(req.prio) < CLS_OTHER) && !i_hold_queue;
      below_audio = (maint_class(req.prio) < CLS_AUDIO) && !i_hold_queue;

      // Combine the legal phases of every selected rank
      all_legal = '1;
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (ranks[r]) begin
          case (req.cmd)
            CMD_REFAB:   all_legal = all_legal & i_legal[r].refab;
            CMD_MRW:     all_legal = all_legal & i_legal[r].mrw;
            CMD_MRR:     all_legal = all_legal & i_legal[r].mrr;
            CMD_SRE:     all_legal = all_legal & i_legal[r].sre;
            CMD_SRX:     all_legal = all_legal & i_legal[r].srx;
            CMD_PDE:     all_legal = all_legal & i_legal[r].pde;
            CMD_PDX:     all_legal = all_legal & i_legal[r].pdx;
            CMD_ZQSTART: all_legal = all_legal & i_legal[r].zqstart;
            CMD_ZQLATCH: all_legal = all_legal & i_legal[r].zqlatch;
            CMD_PREA:    all_legal = all_legal & i_legal[r].prea;
            default:     all_legal = all_legal;
          endcase
        end
      end

      mrr_ready[m] = 1'b0;
      o_mrr_limit[m] = 1'b0;
      cand = '0;
      cand.cls = maint_class(req.prio);
      cand.last = 1'b1;
      cand.cmd.cmd = req.cmd;
      cand.cmd.cs = ranks;
      cand.cmd.bank = req.bank;
      cand.cmd.mr_addr = req.mr_addr;
      cand.cmd.mr_data = req.mr_data;
      cand.kind = KIND_MISC;
      cand.rank_level = 1'b1;
      cand.long_ca = (ca_length(req.cmd) == 4);
      cand.legal = all_legal;
      cand.valid = req.valid && (ranks != '0) && !maint_audio_block[m];
      case (req.cmd)
        CMD_REFPB, CMD_PRE: begin
          cand.cmd.cs = rank_onehot(rank);
          cand.rank_level = 1'b0;
          cand.valid = cand.valid && awake_ok;
          if (req.cmd == CMD_PRE) begin
            cand.kind = KIND_PRE;
            cand.pre_like = 1'b1;
            cand.legal = i_legal[rank].bank[req.bank].pre;
          end else if (i_open[rank][req.bank]) begin
            cand.closing = 1'b1;
            cand.kind = KIND_PRE;
            cand.pre_like = 1'b1;
            cand.cmd.cmd = CMD_PRE;
            cand.long_ca = 1'b0;
            cand.legal = i_legal[rank].bank[req.bank].pre;
            cand.valid = cand.valid && !(low && o_bank_busy[rank][req.bank])
                && !(below_audio && audio_bank[rank][req.bank]);
          end else begin
            cand.act_like = 1'b1;
            cand.legal = i_legal[rank].bank[req.bank].refpb;
          end
        end
        CMD_PREA: begin
          cand.cmd.cs = rank_onehot(rank);
          cand.kind = KIND_PRE;
          cand.pre_like = 1'b1;
          cand.valid = cand.valid && awake_ok;
          cand.legal = i_legal[rank].prea;
        end
        CMD_REFAB, CMD_SRE, CMD_PDE, CMD_MRW, CMD_MRR, CMD_ZQSTART, CMD_ZQLATCH: begin
          cand.valid = cand.valid && awake_ok;
          if (open_ranks != '0) begin
            cand.closing = 1'b1;
            cand.kind = KIND_PRE;
            cand.pre_like = 1'b1;
            cand.cmd.cmd = CMD_PREA;
            cand.cmd.cs = rank_onehot(close_rank);
            cand.long_ca = 1'b0;
            cand.legal = i_legal[close_rank].prea;
            cand.valid = cand.valid && !(low && rank_busy[close_rank])
                && !(below_audio && audio_rank[close_rank]);
          end else if (req.cmd == CMD_MRR) begin
            cand.kind = KIND_COL;
            cand.dp_op = DP_MRR;
            o_mrr_limit[m] = cand.valid && (cand.cls >= CLS_LIMIT);
            mrr_ready[m] = cand.valid && !i_inflight_full;
            cand.valid = mrr_ready[m] && !i_read_hold;
          end
        end
        CMD_SRX, CMD_PDX: begin
          cand.valid = cand.valid;
        end
        default: begin
          cand.valid = 1'b0;
        end
      endcase
      maint_cand[m] = cand;
    end
  end

  // Build one page-close candidate per rank
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic [NUM_BANKS-1:0] want;
      logic [BANK_W-1:0]    bank;
      cand_t                cand;
      bank = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        want[b] = i_page_want[r][b] && !audio_bank[r][b] && !block_low[r][b]
            && (i_legal[r].bank[b].pre != '0);
      end
      for (int b = NUM_BANKS - 1; b >= 0; b--) begin
        if (want[b]) begin
          bank = BANK_W'(b);
        end
      end
      cand = '0;
      cand.valid = (r < NUM_RANKS) && (|want) && !i_hold_queue && i_awake[r];
      cand.cls = CLS_OTHER;
      cand.kind = KIND_PRE;
      cand.pre_like = 1'b1;
      cand.last = 1'b1;
      cand.legal = i_legal[r].bank[bank].pre;
      cand.cmd.cmd = CMD_PRE;
      cand.cmd.cs = rank_onehot(RANK_W'(r));
      cand.cmd.bank = bank;
      page_cand[r] = cand;
    end
  end

  assign o_cand = {page_cand, maint_cand, entry_cand};

endmodule
