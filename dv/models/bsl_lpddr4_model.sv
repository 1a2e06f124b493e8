// LPDDR4 device model

module bsl_lpddr4_model
  import bsl_pkg::*;
#(
  parameter int NUM_RANKS = 1,
  parameter int CHANNEL = 0,
  parameter bit START_INITIALIZED = 1'b1,
  parameter real REF_PERIOD_NS = 40.69,
  parameter real REF_FIRST_EDGE_NS = 20.345
) ();

  timeunit 1ns;
  timeprecision 1ps;

  // Rules, the spacing rules first and in table order
  typedef enum int {
    RULE_RCD,
    RULE_RAS,
    RULE_RC,
    RULE_RPPB,
    RULE_RPAB,
    RULE_RTP,
    RULE_WR,
    RULE_CCDMW,
    RULE_RRD,
    RULE_FAW,
    RULE_PPD,
    RULE_RFCPB,
    RULE_PBR2PBR,
    RULE_RFCAB,
    RULE_CCD_RD,
    RULE_CCD_WR,
    RULE_RTW,
    RULE_WTR,
    RULE_RD_RD_RANK,
    RULE_WR_WR_RANK,
    RULE_RD_WR_RANK,
    RULE_WR_RD_RANK,
    RULE_XP,
    RULE_CKE,
    RULE_SR,
    RULE_XSR,
    RULE_MRW,
    RULE_MRD,
    RULE_MRR,
    RULE_ZQCAL,
    RULE_ZQLAT,
    RULE_CA,
    RULE_BANK,
    RULE_POWER,
    RULE_CS,
    RULE_BURST,
    RULE_REFRESH,
    RULE_RESET,
    RULE_PHY,
    NUM_RULES
  } rule_e;

  localparam int LAST_SPACING_RULE = RULE_ZQLAT;

  typedef enum int {
    SCOPE_NONE,
    SCOPE_BANK,
    SCOPE_RANK,
    SCOPE_OTHER_BANK,
    SCOPE_OTHER_RANK
  } scope_e;

  typedef enum int {
    POWER_ACTIVE,
    POWER_DOWN,
    POWER_SELF_REFRESH
  } power_e;

  // Power-up sequence of the whole device
  typedef enum int {
    POWER_UP_OFF,
    POWER_UP_RESET,
    POWER_UP_CKE_LOW,
    POWER_UP_WAIT,
    POWER_UP_READY
  } power_up_e;

  // A command as the checker remembers it
  typedef struct packed {
    cmd_e                 cmd;
    logic [RANK_W-1:0]    rank;
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic                 bl32;
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;
    longint               tck;
  } cmd_rec_t;

  // Write whose data has not arrived yet
  typedef struct packed {
    logic              valid;
    logic [RANK_W-1:0] rank;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic              bl32;
  } write_target_t;

  localparam int NUM_CMD_KINDS = 32;
  localparam int MR_COUNT = 2 ** MR_ADDR_W;
  localparam int MR4 = 4;
  localparam real TIME_EPS = 0.002;
  localparam real REFRESH_LEFT_NONE = 8.64e13;

  // Controller cycles from the MRR readout to the multiplier load, and from a
  // reference edge to the cycle that counts its tick
  localparam int READOUT_DEPTH = 2;
  localparam int CROSSING_DEPTH = 4;

  // Knobs
  timing_t     timing = TIMING_DEFAULT;
  int          expected_violations = -1;
  bit          check_row = 1'b1;
  bit          verbose = 1'b0;
  logic [7:0]  fill_byte = 8'h00;
  logic [7:0]  mr4_code = 8'h03;
  int          pending_rate_shift = 0;

  // Rank of the first MR4 readout since the code was last set
  int          mr4_first_rank = -1;

  // Refresh accounting knobs
  bit          refresh_check = 1'b0;
  real         refresh_trefi_ns = 3904.0;
  int          refresh_postpone = 8;
  int          refresh_pullin = 8;
  real         refresh_grace_ns = 0.0;
  bit          round_check = 1'b1;
  real         ref_period_ns = REF_PERIOD_NS;
  real         ref_first_edge_ns = REF_FIRST_EDGE_NS;

  // Power-up knobs, the waits as the controller was programmed
  real         init_reset_ns = 0.0;
  real         init_cke_ns = 0.0;
  real         init_first_ns = 0.0;
  int          init_mrw_count = 0;

  // Device state
  bit          initialized = START_INITIALIZED;
  bit          in_reset = 1'b0;
  power_up_e   power_up = START_INITIALIZED ? POWER_UP_READY : POWER_UP_OFF;
  real         reset_low_ns;
  real         reset_high_ns;
  real         cke_high_ns;
  real         ready_ns;
  int          power_up_count = 0;
  int          init_mrw_seen [MAX_RANKS];
  bit          init_zq_done [MAX_RANKS];
  bit          bank_open [MAX_RANKS][NUM_BANKS];
  int unsigned bank_row [MAX_RANKS][NUM_BANKS];
  power_e      power [MAX_RANKS];
  bit          zq_started [MAX_RANKS];
  logic [7:0]  mode_reg [MAX_RANKS][MR_COUNT] = '{default: '0};
  logic [255:0] store [bit [31:0]];
  write_target_t write_queue [$];

  // Timebase
  int          epoch = 0;
  real         current_tck_ns = 0.0;
  longint      last_tck = 0;
  real         last_ns = 0.0;

  // Spacing deadlines per rule, rank and bank of the first command
  bit          deadline_valid [NUM_RULES][MAX_RANKS][NUM_BANKS];
  longint      deadline_tck [NUM_RULES][MAX_RANKS][NUM_BANKS];
  real         deadline_ns [NUM_RULES][MAX_RANKS][NUM_BANKS];
  int          deadline_epoch [NUM_RULES][MAX_RANKS][NUM_BANKS];
  int          deadline_need [NUM_RULES][MAX_RANKS][NUM_BANKS];
  cmd_rec_t    deadline_src [NUM_RULES][MAX_RANKS][NUM_BANKS];

  // Four-activate window, oldest entry first
  int          faw_count [MAX_RANKS];
  longint      faw_tck [MAX_RANKS][4];
  real         faw_ns [MAX_RANKS][4];
  int          faw_epoch [MAX_RANKS][4];
  int          faw_need [MAX_RANKS][4];
  cmd_rec_t    faw_src [MAX_RANKS][4];

  // CA bus
  bit          ca_valid;
  longint      ca_end_tck;
  real         ca_end_ns;
  int          ca_epoch;
  cmd_rec_t    ca_src;

  // Refresh accounting per rank, in per-bank refresh units
  real         owed_base [MAX_RANKS];
  real         owed_time [MAX_RANKS];
  int          rate_shift [MAX_RANKS];
  bit          owed_paused [MAX_RANKS];
  longint      refresh_paid [MAX_RANKS];
  bit          refresh_over [MAX_RANKS];
  int          readout_shift [MAX_RANKS];
  int          rate_epoch [MAX_RANKS];

  // Banks refreshed since the last SRX, which the next SRE needs in full
  bit          round_owed [MAX_RANKS];
  logic [NUM_BANKS-1:0] round_banks [MAX_RANKS];

  // Counters
  longint      cmd_count [NUM_CMD_KINDS];
  int          violation_count;
  int          rule_violations [NUM_RULES];
  int          rule_min_hits [NUM_RULES];
  longint      busy_tck;

  event        refresh_enabled;
  string       rec_text;
  string       path = $sformatf("%m");

  // Names and descriptions

  // Rule names, in the order of rule_e
  string rule_names [NUM_RULES] = '{
    "rcd",
    "ras",
    "rc",
    "rppb",
    "rpab",
    "rtp",
    "wr",
    "ccdmw",
    "rrd",
    "faw",
    "ppd",
    "rfcpb",
    "pbr2pbr",
    "rfcab",
    "ccd_rd",
    "ccd_wr",
    "rtw",
    "wtr",
    "rd_rd_rank",
    "wr_wr_rank",
    "rd_wr_rank",
    "wr_rd_rank",
    "xp",
    "cke",
    "sr",
    "xsr",
    "mrw",
    "mrd",
    "mrr",
    "zqcal",
    "zqlat",
    "ca",
    "bank",
    "power",
    "cs",
    "burst",
    "refresh",
    "reset",
    "phy"
  };

  function automatic string rule_name(rule_e rule);
    return rule_names[rule];
  endfunction

  function automatic int rule_index(string name);
    for (int r = 0; r < NUM_RULES; r++) begin
      if (rule_name(rule_e'(r)) == name) return r;
    end
    $fatal(1, "%s: no rule named %s", path, name);
    return 0;
  endfunction

  // Command names, in the order of cmd_e
  string cmd_names [CMD_ZQLATCH + 1] = '{
    "NOP",
    "ACT",
    "RD",
    "WR",
    "MWR",
    "PRE",
    "PREA",
    "REFAB",
    "REFPB",
    "MRW",
    "MRR",
    "SRE",
    "SRX",
    "PDE",
    "PDX",
    "ZQSTART",
    "ZQLATCH"
  };

  function automatic string cmd_name(cmd_e cmd);
    if (cmd > CMD_ZQLATCH) return "ILLEGAL";
    return cmd_names[cmd];
  endfunction

  function automatic string cmd_text(cmd_rec_t rec);
    string text;
    text = $sformatf("%s rank %0d", cmd_name(rec.cmd), rec.rank);
    case (rec.cmd)
      CMD_ACT:
        text = {text, $sformatf(" bank %0d row 0x%0h", rec.bank, rec.row)};
      CMD_RD, CMD_WR, CMD_MWR:
        text = {text, $sformatf(" bank %0d row 0x%0h col 0x%0h BL%0d", rec.bank, rec.row,
                                rec.col, rec.bl32 ? 32 : 16)};
      CMD_PRE, CMD_REFPB:
        text = {text, $sformatf(" bank %0d", rec.bank)};
      CMD_MRW:
        text = {text, $sformatf(" MR%0d=0x%02h", rec.mr_addr, rec.mr_data)};
      CMD_MRR:
        text = {text, $sformatf(" MR%0d", rec.mr_addr)};
      default: ;
    endcase
    return {text, $sformatf(" at tCK %0d", rec.tck)};
  endfunction

  // Rule table

  function automatic bit is_read(cmd_e cmd);
    return cmd == CMD_RD || cmd == CMD_MRR;
  endfunction

  function automatic bit is_write(cmd_e cmd);
    return cmd == CMD_WR || cmd == CMD_MWR;
  endfunction

  function automatic bit is_source(rule_e rule, cmd_e cmd);
    case (rule)
      RULE_RCD, RULE_RAS, RULE_RC:               return cmd == CMD_ACT;
      RULE_RPPB:                                 return cmd == CMD_PRE;
      RULE_RPAB:                                 return cmd == CMD_PREA;
      RULE_RTP:                                  return cmd == CMD_RD;
      RULE_WR, RULE_CCDMW, RULE_CCD_WR, RULE_WTR,
      RULE_WR_WR_RANK, RULE_WR_RD_RANK:          return is_write(cmd);
      RULE_CCD_RD, RULE_RTW, RULE_RD_RD_RANK,
      RULE_RD_WR_RANK:                           return is_read(cmd);
      RULE_RRD:                                  return cmd == CMD_ACT || cmd == CMD_REFPB;
      RULE_PPD:                                  return cmd == CMD_PRE || cmd == CMD_PREA;
      RULE_RFCPB, RULE_PBR2PBR:                  return cmd == CMD_REFPB;
      RULE_RFCAB:                                return cmd == CMD_REFAB;
      RULE_XP:                                   return cmd == CMD_PDX;
      RULE_CKE:                                  return cmd == CMD_PDE;
      RULE_SR:                                   return cmd == CMD_SRE;
      RULE_XSR:                                  return cmd == CMD_SRX;
      RULE_MRW, RULE_MRD:                        return cmd == CMD_MRW;
      RULE_MRR:                                  return cmd == CMD_MRR;
      RULE_ZQCAL:                                return cmd == CMD_ZQSTART;
      RULE_ZQLAT:                                return cmd == CMD_ZQLATCH;
      default:                                   return 1'b0;
    endcase
  endfunction

  function automatic scope_e dest_scope(rule_e rule, cmd_e cmd);
    case (rule)
      RULE_RCD:
        return (cmd == CMD_RD || is_write(cmd)) ? SCOPE_BANK : SCOPE_NONE;
      RULE_RAS, RULE_RTP, RULE_WR:
        return cmd == CMD_PRE ? SCOPE_BANK : cmd == CMD_PREA ? SCOPE_RANK : SCOPE_NONE;
      RULE_RC:
        return cmd == CMD_ACT ? SCOPE_BANK : SCOPE_NONE;
      RULE_RPPB:
        if (cmd == CMD_ACT || cmd == CMD_REFPB) return SCOPE_BANK;
        else if (cmd == CMD_REFAB || cmd == CMD_SRE || cmd == CMD_PDE) return SCOPE_RANK;
        else return SCOPE_NONE;
      RULE_RPAB:
        return (cmd inside {CMD_ACT, CMD_REFPB, CMD_REFAB, CMD_SRE, CMD_PDE}) ? SCOPE_RANK
                                                                            : SCOPE_NONE;
      RULE_CCDMW:
        return cmd == CMD_MWR ? SCOPE_BANK : SCOPE_NONE;
      RULE_RRD:
        return (cmd == CMD_ACT || cmd == CMD_REFPB) ? SCOPE_OTHER_BANK : SCOPE_NONE;
      RULE_PPD:
        return (cmd == CMD_PRE || cmd == CMD_PREA) ? SCOPE_RANK : SCOPE_NONE;
      RULE_RFCPB:
        return (cmd == CMD_ACT || cmd == CMD_REFPB) ? SCOPE_BANK : SCOPE_NONE;
      RULE_PBR2PBR:
        return cmd == CMD_REFPB ? SCOPE_RANK : SCOPE_NONE;
      RULE_RFCAB, RULE_XP, RULE_XSR, RULE_ZQLAT:
        return SCOPE_RANK;
      RULE_CCD_RD, RULE_WTR:
        return is_read(cmd) ? SCOPE_RANK : SCOPE_NONE;
      RULE_CCD_WR, RULE_RTW:
        return is_write(cmd) ? SCOPE_RANK : SCOPE_NONE;
      RULE_RD_RD_RANK, RULE_WR_RD_RANK:
        return is_read(cmd) ? SCOPE_OTHER_RANK : SCOPE_NONE;
      RULE_WR_WR_RANK, RULE_RD_WR_RANK:
        return is_write(cmd) ? SCOPE_OTHER_RANK : SCOPE_NONE;
      RULE_CKE:
        return cmd == CMD_PDX ? SCOPE_RANK : SCOPE_NONE;
      RULE_SR:
        return cmd == CMD_SRX ? SCOPE_RANK : SCOPE_NONE;
      RULE_MRW:
        return cmd == CMD_MRW ? SCOPE_RANK : SCOPE_NONE;
      RULE_MRD:
        return cmd != CMD_MRW ? SCOPE_RANK : SCOPE_NONE;
      RULE_MRR:
        return is_read(cmd) ? SCOPE_NONE : SCOPE_RANK;
      RULE_ZQCAL:
        return cmd == CMD_ZQLATCH ? SCOPE_RANK : SCOPE_NONE;
      default:
        return SCOPE_NONE;
    endcase
  endfunction

  function automatic bit adds_burst(rule_e rule);
    return rule inside {RULE_RTP, RULE_WR, RULE_CCDMW, RULE_CCD_RD, RULE_CCD_WR, RULE_RTW,
                        RULE_WTR, RULE_RD_RD_RANK, RULE_WR_WR_RANK, RULE_RD_WR_RANK,
                        RULE_WR_RD_RANK};
  endfunction

  function automatic int rule_value(rule_e rule);
    case (rule)
      RULE_RCD:        return int'(timing.rcd);
      RULE_RAS:        return int'(timing.ras);
      RULE_RC:         return int'(timing.rc);
      RULE_RPPB:       return int'(timing.rppb);
      RULE_RPAB:       return int'(timing.rpab);
      RULE_RTP:        return int'(timing.rtp);
      RULE_WR:         return int'(timing.wr);
      RULE_CCDMW:      return int'(timing.ccdmw);
      RULE_RRD:        return int'(timing.rrd);
      RULE_FAW:        return int'(timing.faw);
      RULE_PPD:        return int'(timing.ppd);
      RULE_RFCPB:      return int'(timing.rfcpb);
      RULE_PBR2PBR:    return int'(timing.pbr2pbr);
      RULE_RFCAB:      return int'(timing.rfcab);
      RULE_CCD_RD:     return int'(timing.ccd);
      RULE_CCD_WR:     return int'(timing.ccd);
      RULE_RTW:        return int'(timing.rtw);
      RULE_WTR:        return int'(timing.wtr);
      RULE_RD_RD_RANK: return int'(timing.rd_rd_rank);
      RULE_WR_WR_RANK: return int'(timing.wr_wr_rank);
      RULE_RD_WR_RANK: return int'(timing.rd_wr_rank);
      RULE_WR_RD_RANK: return int'(timing.wr_rd_rank);
      RULE_XP:         return int'(timing.xp);
      RULE_CKE:        return int'(timing.cke);
      RULE_SR:         return int'(timing.sr);
      RULE_XSR:        return int'(timing.xsr);
      RULE_MRW:        return int'(timing.mrw);
      RULE_MRD:        return int'(timing.mrd);
      RULE_MRR:        return int'(timing.mrr);
      RULE_ZQCAL:      return int'(timing.zqcal);
      RULE_ZQLAT:      return int'(timing.zqlat);
      default:         return 0;
    endcase
  endfunction

  // Reporting

  task automatic violation(rule_e rule, longint tck, string text);
    violation_count++;
    rule_violations[rule]++;
    if (expected_violations >= 0) begin
      $display("%0.3f ns: %s ch%0d: expected violation %0d at tCK %0d: %s: %s", $realtime,
               path, CHANNEL, violation_count, tck, rule_name(rule), text);
    end else begin
      $error("%0.3f ns: %s ch%0d: violation at tCK %0d: %s: %s", $realtime, path, CHANNEL, tck,
             rule_name(rule), text);
    end
  endtask

  // Counts a PHY-side protocol fault with the device's violations
  task automatic phy_violation(longint tck, string text);
    violation(RULE_PHY, tck, text);
  endtask

  // State reset

  task automatic clear_deadlines();
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      for (int rank = 0; rank < MAX_RANKS; rank++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          deadline_valid[rule][rank][bank] = 1'b0;
        end
      end
    end
    for (int rank = 0; rank < MAX_RANKS; rank++) faw_count[rank] = 0;
    ca_valid = 1'b0;
  endtask

  task automatic clear_banks();
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_open[rank][bank] = 1'b0;
        bank_row[rank][bank] = 0;
      end
      power[rank] = POWER_ACTIVE;
      zq_started[rank] = 1'b0;
      for (int mr = 0; mr < MR_COUNT; mr++) mode_reg[rank][mr] = 8'h00;
    end
    write_queue.delete();
  endtask

  // Bring the device back to its initialized idle state, clear the counters and stop
  // refresh accounting
  task automatic reset_state();
    refresh_check = 1'b0;
    clear_banks();
    clear_deadlines();
    clear_counters();
    in_reset = 1'b0;
    initialized = 1'b1;
    power_up = POWER_UP_READY;
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      refresh_over[rank] = 1'b0;
      owed_paused[rank] = 1'b0;
      round_owed[rank] = 1'b0;
      round_banks[rank] = '0;
    end
    restart_refresh($realtime);
  endtask

  // Back to a device that has never seen its reset, so the next command must follow
  // the whole power-up sequence
  task automatic power_off();
    refresh_check = 1'b0;
    clear_banks();
    clear_deadlines();
    in_reset = 1'b0;
    initialized = 1'b0;
    power_up = POWER_UP_OFF;
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      refresh_over[rank] = 1'b0;
      owed_paused[rank] = 1'b0;
      round_owed[rank] = 1'b0;
      round_banks[rank] = '0;
    end
  endtask

  // Close every bank and leave every power state, keeping the spacing history and the data
  task automatic force_idle();
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) bank_open[rank][bank] = 1'b0;
      if (power[rank] == POWER_SELF_REFRESH) owed_paused[rank] = 1'b0;
      power[rank] = POWER_ACTIVE;
    end
    write_queue.delete();
  endtask

  task automatic clear_counters();
    for (int kind = 0; kind < NUM_CMD_KINDS; kind++) cmd_count[kind] = 0;
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      rule_violations[rule] = 0;
      rule_min_hits[rule] = 0;
    end
    violation_count = 0;
    busy_tck = 0;
  endtask

  task automatic clear_store();
    store.delete();
  endtask

  // Knob tasks

  task automatic set_timing(timing_t value);
    timing = value;
  endtask

  task automatic expect_violations(int count);
    expected_violations = count;
  endtask

  task automatic set_check_row(bit enable);
    check_row = enable;
  endtask

  task automatic set_fill_byte(logic [7:0] value);
    fill_byte = value;
  endtask

  task automatic set_verbose(bit enable);
    verbose = enable;
  endtask

  // The new rate takes effect on each rank with its next MR4 readout
  task automatic set_temperature(logic [7:0] code, int shift);
    mr4_code = code;
    pending_rate_shift = shift;
    mr4_first_rank = -1;
  endtask

  // Start refresh accounting with zero debt on every rank
  task automatic set_refresh(bit enable, real trefi_ns, int postpone, int pullin,
                             real grace_ns = 0.0);
    refresh_check = enable;
    refresh_trefi_ns = trefi_ns;
    refresh_postpone = postpone;
    refresh_pullin = pullin;
    refresh_grace_ns = grace_ns;
    restart_refresh($realtime);
    if (enable) ->refresh_enabled;
  endtask

  // Limits changed while refresh runs, with the accounting kept
  task automatic set_refresh_limits(int postpone, int pullin);
    refresh_postpone = postpone;
    refresh_pullin = pullin;
  endtask

  // Waits of the power-up sequence that the controller was given, and the MRW
  // commands every rank must see before its first access
  task automatic set_power_up(real reset_ns, real cke_ns, real first_ns, int mrw_count);
    init_reset_ns = reset_ns;
    init_cke_ns = cke_ns;
    init_first_ns = first_ns;
    init_mrw_count = mrw_count;
  endtask

  // Period of the reference clock and the time of its first rising edge
  task automatic set_reference(real period_ns, real first_edge_ns);
    ref_period_ns = period_ns;
    ref_first_edge_ns = first_edge_ns;
  endtask

  // With refresh off in the controller no round is owed after an SRX
  task automatic set_round_check(bit enable);
    round_check = enable;
  endtask

  task automatic set_refresh_rate(int shift);
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      rebase_refresh(rank, $realtime);
      rate_shift[rank] = shift;
      readout_shift[rank] = shift;
      rate_epoch[rank]++;
    end
    pending_rate_shift = shift;
  endtask

  // The DRAM reset pin. Release starts the power-up sequence with CKE low on every
  // rank, so the ranks sit in power-down until the first PDX.
  task automatic dram_reset(bit asserted);
    real now_ns;
    now_ns = $realtime;
    if (asserted) begin
      if (!in_reset) begin
        in_reset = 1'b1;
        initialized = 1'b0;
        power_up = POWER_UP_RESET;
        reset_low_ns = now_ns;
        refresh_check = 1'b0;
        if (verbose) $display("%0.3f ns: %s ch%0d: DRAM reset low", now_ns, path, CHANNEL);
      end
    end else if (in_reset) begin
      in_reset = 1'b0;
      if (now_ns - reset_low_ns < init_reset_ns - TIME_EPS) begin
        violation(RULE_RESET, last_tck, $sformatf(
                  "DRAM reset low for %0.3f ns, needs %0.3f ns", now_ns - reset_low_ns,
                  init_reset_ns));
      end
      power_up = POWER_UP_CKE_LOW;
      reset_high_ns = now_ns;
      clear_banks();
      clear_deadlines();
      for (int rank = 0; rank < MAX_RANKS; rank++) begin
        power[rank] = POWER_DOWN;
        init_mrw_seen[rank] = 0;
        init_zq_done[rank] = 1'b0;
        round_owed[rank] = 1'b0;
        round_banks[rank] = '0;
      end
      if (verbose) $display("%0.3f ns: %s ch%0d: DRAM reset high", now_ns, path, CHANNEL);
    end
  endtask

  // Power-up rules, checked before the command is applied
  function automatic bit is_access(cmd_e cmd);
    return cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MWR, CMD_REFAB, CMD_REFPB, CMD_SRE,
                       CMD_PDE};
  endfunction

  task automatic check_power_up(dfi_cmd_t cmd, cmd_rec_t rec, real at_ns);
    logic [MAX_RANKS-1:0] every_rank;
    every_rank = MAX_RANKS'((1 << NUM_RANKS) - 1);
    case (power_up)
      POWER_UP_OFF:
        violation(RULE_RESET, rec.tck, $sformatf("%s before the first DRAM reset", rec_text));
      POWER_UP_RESET:
        violation(RULE_RESET, rec.tck, $sformatf("%s while the DRAM is in reset", rec_text));
      POWER_UP_CKE_LOW:
        if (cmd.cmd != CMD_PDX || cmd.cs != every_rank) begin
          violation(RULE_RESET, rec.tck, $sformatf(
                    "%s with chip select %b while CKE is low after reset", rec_text, cmd.cs));
        end else begin
          if (at_ns < reset_high_ns + init_cke_ns - TIME_EPS) begin
            violation(RULE_RESET, rec.tck, $sformatf(
                      "CKE high %0.3f ns after reset high, needs %0.3f ns",
                      at_ns - reset_high_ns, init_cke_ns));
          end
          power_up = POWER_UP_WAIT;
          cke_high_ns = at_ns;
        end
      POWER_UP_WAIT: begin
        if (at_ns < cke_high_ns + init_first_ns - TIME_EPS) begin
          violation(RULE_RESET, rec.tck, $sformatf(
                    "%s %0.3f ns after CKE high, needs %0.3f ns", rec_text,
                    at_ns - cke_high_ns, init_first_ns));
        end
        for (int rank = 0; rank < NUM_RANKS; rank++) begin
          if (!cmd.cs[rank]) continue;
          if (is_access(cmd.cmd)
              && (init_mrw_seen[rank] < init_mrw_count || !init_zq_done[rank])) begin
            violation(RULE_RESET, rec.tck, $sformatf(
                      "%s to rank %0d after %0d of %0d MRW and %s ZQ calibration", rec_text,
                      rank, init_mrw_seen[rank], init_mrw_count,
                      init_zq_done[rank] ? "after" : "before"));
          end
          if (cmd.cmd == CMD_MRW) init_mrw_seen[rank]++;
          if (cmd.cmd == CMD_ZQLATCH) init_zq_done[rank] = 1'b1;
        end
        begin
          bit done;
          done = 1'b1;
          for (int rank = 0; rank < NUM_RANKS; rank++) begin
            if (init_mrw_seen[rank] < init_mrw_count || !init_zq_done[rank]) done = 1'b0;
          end
          if (done) begin
            power_up = POWER_UP_READY;
            initialized = 1'b1;
            ready_ns = at_ns;
            power_up_count++;
            if (verbose) begin
              $display("%0.3f ns: %s ch%0d: power-up sequence complete", at_ns, path, CHANNEL);
            end
          end
        end
      end
      default: ;
    endcase
  endtask

  // Counter access

  function automatic longint get_cmd_count(cmd_e cmd);
    return cmd_count[int'(cmd)];
  endfunction

  function automatic int get_violations();
    return violation_count;
  endfunction

  function automatic int get_rule_violations(string name);
    return rule_violations[rule_index(name)];
  endfunction

  function automatic int get_rule_min_hits(string name);
    return rule_min_hits[rule_index(name)];
  endfunction

  function automatic longint get_busy_tck();
    return busy_tck;
  endfunction

  function automatic longint get_last_tck();
    return last_tck;
  endfunction

  function automatic bit banks_closed(int rank);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_open[rank][bank]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit all_banks_closed();
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      if (!banks_closed(rank)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [7:0] get_mode_reg(int rank, int mr);
    return mode_reg[rank][mr];
  endfunction

  // Data store, in 32-byte blocks of one row

  function automatic bit [31:0] block_key(int rank, int bank, int row, int block);
    return {5'd0, rank[0], bank[BANK_W-1:0], row[ROW_W-1:0], block[5:0]};
  endfunction

  function automatic logic [255:0] peek(int rank, int bank, int row, int col);
    bit [31:0] key;
    key = block_key(rank, bank, row, col >> 4);
    if (store.exists(key)) return store[key];
    return {32{fill_byte}};
  endfunction

  // Write bytes whose mask bit is clear
  task automatic poke(int rank, int bank, int row, int col, logic [255:0] data,
                      logic [31:0] mask = '0);
    logic [255:0] block;
    bit [31:0] key;
    key = block_key(rank, bank, row, col >> 4);
    block = peek(rank, bank, row, col);
    for (int i = 0; i < 32; i++) begin
      if (!mask[i]) block[8*i +: 8] = data[8*i +: 8];
    end
    store[key] = block;
  endtask

  // Refresh accounting

  function automatic real refresh_rate(int rank);
    real rate;
    rate = 8.0 / refresh_trefi_ns;
    if (rate_shift[rank] >= 0) rate = rate * real'(1 << rate_shift[rank]);
    else rate = rate / real'(1 << -rate_shift[rank]);
    return rate;
  endfunction

  function automatic real owed_at(int rank, real at_ns);
    if (owed_paused[rank] || at_ns <= owed_time[rank]) return owed_base[rank];
    return owed_base[rank] + (at_ns - owed_time[rank]) * refresh_rate(rank);
  endfunction

  function automatic longint refresh_debt(int rank, real at_ns);
    return longint'($floor(owed_at(rank, at_ns) + 1.0e-9)) - refresh_paid[rank];
  endfunction

  function automatic longint get_refresh_debt(int rank);
    return refresh_debt(rank, $realtime);
  endfunction

  // Time at which the debt first exceeds the postponement limit
  function automatic real refresh_cross_ns(int rank);
    real target;
    target = real'(refresh_paid[rank] + longint'(refresh_postpone) + 1);
    return owed_time[rank] + (target - owed_base[rank]) / refresh_rate(rank);
  endfunction

  // Time left until the debt passes the postponement limit, or a day when no
  // limit can be reached (accounting off or the rank in self-refresh)
  function automatic real get_refresh_left_ns(int rank);
    if (!refresh_check || owed_paused[rank]) return REFRESH_LEFT_NONE;
    return refresh_cross_ns(rank) - $realtime;
  endfunction

  // Time of one per-bank unit at the rate of the rank
  function automatic real get_refresh_unit_ns(int rank);
    return 1.0 / refresh_rate(rank);
  endfunction

  // First rising edge of the reference clock at or after a time
  function automatic real reference_edge_from(real at_ns);
    real count;
    if (at_ns <= ref_first_edge_ns) return ref_first_edge_ns;
    count = $ceil((at_ns - ref_first_edge_ns - TIME_EPS / 4.0) / ref_period_ns);
    return ref_first_edge_ns + count * ref_period_ns;
  endfunction

  // Reference edge from which the controller counts at the multiplier of an
  // MR4 readout. The fourth data phase of the MRR at the DFI falls in cycle d,
  // the controller loads the multiplier in cycle d + READOUT_DEPTH and counts
  // the ticks from the next cycle on at the new rate. A tick is counted
  // CROSSING_DEPTH cycles after the cycle holding its edge, so the first one
  // belongs to the first edge from the start of cycle d - 1.
  function automatic real readout_edge(longint tck, real at_ns, real tck_ns);
    longint mrr_cycle;
    longint data_cycle;
    real from_ns;
    mrr_cycle = tck / 4;
    data_cycle = (tck + longint'(timing.rddata) + 3) / 4;
    from_ns = at_ns - real'(tck % 4) * tck_ns
              + real'(data_cycle + READOUT_DEPTH + 1 - CROSSING_DEPTH - mrr_cycle) * 4.0 * tck_ns;
    return reference_edge_from(from_ns);
  endfunction

  // Take the new rate at the reference edge, or at once when it has passed.
  // A rate set directly in the meantime cancels the change.
  task automatic change_rate(int rank, int shift, real edge_ns);
    int started;
    started = rate_epoch[rank];
    if (edge_ns > $realtime) #(edge_ns - $realtime);
    if (started != rate_epoch[rank]) return;
    rebase_refresh(rank, edge_ns);
    rate_shift[rank] = shift;
  endtask

  task automatic rebase_refresh(int rank, real at_ns);
    owed_base[rank] = owed_at(rank, at_ns);
    if (at_ns > owed_time[rank]) owed_time[rank] = at_ns;
  endtask

  task automatic restart_refresh(real at_ns);
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      owed_base[rank] = 0.0;
      owed_time[rank] = at_ns;
      refresh_paid[rank] = 0;
      refresh_over[rank] = 1'b0;
    end
  endtask

  task automatic check_postpone(int rank, real at_ns, longint tck);
    longint debt;
    debt = refresh_debt(rank, at_ns);
    if (debt <= longint'(refresh_postpone)) begin
      refresh_over[rank] = 1'b0;
    end else if (!refresh_over[rank] && !owed_paused[rank]
                 && at_ns >= refresh_cross_ns(rank) + refresh_grace_ns - TIME_EPS) begin
      refresh_over[rank] = 1'b1;
      violation(RULE_REFRESH, tck, $sformatf(
                "rank %0d owes %0d per-bank refreshes, over the limit %0d since %0.3f ns",
                rank, debt, refresh_postpone, refresh_cross_ns(rank)));
    end
  endtask

  task automatic pay_refresh(int rank, int units, real at_ns, longint tck);
    longint debt;
    check_postpone(rank, at_ns, tck);
    refresh_paid[rank] += longint'(units);
    debt = refresh_debt(rank, at_ns);
    if (debt <= longint'(refresh_postpone)) refresh_over[rank] = 1'b0;

    // The controller counts reference time a little late, which the grace covers
    debt = refresh_debt(rank, at_ns + refresh_grace_ns);
    if (debt < -longint'(refresh_pullin)) begin
      violation(RULE_REFRESH, tck, $sformatf(
                "rank %0d is %0d per-bank refreshes ahead, over the pull-in limit %0d",
                rank, -debt, refresh_pullin));
    end
  endtask

  // Watch the debt between refresh commands
  initial begin
    forever begin
      if (!refresh_check) begin
        @(refresh_enabled);
      end else begin
        #(refresh_trefi_ns / 64.0);
        for (int rank = 0; rank < NUM_RANKS; rank++) begin
          check_postpone(rank, $realtime, last_tck);
        end
      end
    end
  end

  // Spacing checks

  function automatic bit later_than(longint tck_a, real ns_a, int epoch_a, longint tck_b,
                                    real ns_b, int epoch_b);
    if (epoch_a == epoch_b) return tck_a > tck_b;
    return ns_a > ns_b + TIME_EPS;
  endfunction

  // Report a command before its deadline and count one that lands exactly on it
  task automatic check_deadline(rule_e rule, cmd_rec_t rec, real at_ns, longint ready_tck,
                                real ready_ns, int ready_epoch, int need, cmd_rec_t src);
    if (ready_epoch == epoch) begin
      if (rec.tck < ready_tck) begin
        violation(rule, rec.tck, $sformatf("%s is %0d tCK after %s, needs %0d", rec_text,
                  rec.tck - src.tck, cmd_text(src), need));
      end else if (rec.tck == ready_tck) begin
        rule_min_hits[rule]++;
      end
    end else begin
      if (at_ns < ready_ns - TIME_EPS) begin
        violation(rule, rec.tck, $sformatf(
                  "%s at %0.3f ns comes before %s is %0d of its tCK old at %0.3f ns",
                  rec_text, at_ns, cmd_text(src), need, ready_ns));
      end else if (at_ns < ready_ns + TIME_EPS) begin
        rule_min_hits[rule]++;
      end
    end
  endtask

  task automatic check_spacing(cmd_rec_t rec, int rank, real at_ns);
    for (int r = 0; r <= LAST_SPACING_RULE; r++) begin
      rule_e rule;
      scope_e scope;
      int best_rank;
      int best_bank;
      rule = rule_e'(r);
      scope = dest_scope(rule, rec.cmd);
      if (rule == RULE_FAW || scope == SCOPE_NONE) continue;

      // Find the latest deadline in scope
      best_rank = -1;
      best_bank = -1;
      for (int other_rank = 0; other_rank < NUM_RANKS; other_rank++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          bit in_scope;
          case (scope)
            SCOPE_BANK:       in_scope = other_rank == rank && bank == int'(rec.bank);
            SCOPE_RANK:       in_scope = other_rank == rank;
            SCOPE_OTHER_BANK: in_scope = other_rank == rank && bank != int'(rec.bank);
            default:          in_scope = other_rank != rank;
          endcase
          if (!in_scope || !deadline_valid[r][other_rank][bank]) continue;
          if (best_rank < 0 || later_than(deadline_tck[r][other_rank][bank],
                                          deadline_ns[r][other_rank][bank],
                                          deadline_epoch[r][other_rank][bank],
                                          deadline_tck[r][best_rank][best_bank],
                                          deadline_ns[r][best_rank][best_bank],
                                          deadline_epoch[r][best_rank][best_bank])) begin
            best_rank = other_rank;
            best_bank = bank;
          end
        end
      end
      if (best_rank < 0) continue;
      check_deadline(rule, rec, at_ns, deadline_tck[r][best_rank][best_bank],
                     deadline_ns[r][best_rank][best_bank],
                     deadline_epoch[r][best_rank][best_bank],
                     deadline_need[r][best_rank][best_bank],
                     deadline_src[r][best_rank][best_bank]);
    end

    // Fifth activate against the fourth-last one
    if ((rec.cmd == CMD_ACT || rec.cmd == CMD_REFPB) && faw_count[rank] == 4) begin
      check_deadline(RULE_FAW, rec, at_ns, faw_tck[rank][0], faw_ns[rank][0],
                     faw_epoch[rank][0], faw_need[rank][0], faw_src[rank][0]);
    end
  endtask

  task automatic record_spacing(cmd_rec_t rec, int rank, real at_ns, real tck_ns);
    int need;
    for (int r = 0; r <= LAST_SPACING_RULE; r++) begin
      rule_e rule;
      longint ready_tck;
      real ready_ns;
      int bank;
      rule = rule_e'(r);
      if (rule == RULE_FAW || !is_source(rule, rec.cmd)) continue;
      need = rule_value(rule);
      if (adds_burst(rule) && rec.bl32 && rec.cmd != CMD_MRR && rec.cmd != CMD_MWR) need += 8;
      ready_tck = rec.tck + longint'(need);
      ready_ns = at_ns + real'(need) * tck_ns;
      bank = int'(rec.bank);
      if (!deadline_valid[r][rank][bank]
          || later_than(ready_tck, ready_ns, epoch, deadline_tck[r][rank][bank],
                        deadline_ns[r][rank][bank], deadline_epoch[r][rank][bank])) begin
        deadline_valid[r][rank][bank] = 1'b1;
        deadline_tck[r][rank][bank] = ready_tck;
        deadline_ns[r][rank][bank] = ready_ns;
        deadline_epoch[r][rank][bank] = epoch;
        deadline_need[r][rank][bank] = need;
        deadline_src[r][rank][bank] = rec;
      end
    end

    // Activate window
    if (rec.cmd == CMD_ACT || rec.cmd == CMD_REFPB) begin
      if (faw_count[rank] == 4) begin
        for (int i = 0; i < 3; i++) begin
          faw_tck[rank][i] = faw_tck[rank][i+1];
          faw_ns[rank][i] = faw_ns[rank][i+1];
          faw_epoch[rank][i] = faw_epoch[rank][i+1];
          faw_need[rank][i] = faw_need[rank][i+1];
          faw_src[rank][i] = faw_src[rank][i+1];
        end
        faw_count[rank] = 3;
      end
      need = int'(timing.faw);
      faw_need[rank][faw_count[rank]] = need;
      faw_tck[rank][faw_count[rank]] = rec.tck + longint'(need);
      faw_ns[rank][faw_count[rank]] = at_ns + real'(need) * tck_ns;
      faw_epoch[rank][faw_count[rank]] = epoch;
      faw_src[rank][faw_count[rank]] = rec;
      faw_count[rank]++;
    end
  endtask

  task automatic check_ca(cmd_rec_t rec, real at_ns, real tck_ns);
    int length;
    length = int'(ca_length(rec.cmd));
    if (ca_valid) begin
      check_deadline(RULE_CA, rec, at_ns, ca_end_tck, ca_end_ns, ca_epoch,
                     int'(ca_length(ca_src.cmd)), ca_src);
    end
    ca_valid = 1'b1;
    ca_end_tck = rec.tck + longint'(length);
    ca_end_ns = at_ns + real'(length) * tck_ns;
    ca_epoch = epoch;
    ca_src = rec;
  endtask

  // Bank and power state

  task automatic check_state(cmd_rec_t rec, int rank);
    int bank;
    bank = int'(rec.bank);
    if (power[rank] == POWER_DOWN && rec.cmd != CMD_PDX) begin
      violation(RULE_POWER, rec.tck, $sformatf("%s while the rank is in power-down",
                                               rec_text));
    end else if (power[rank] == POWER_SELF_REFRESH && rec.cmd != CMD_SRX) begin
      violation(RULE_POWER, rec.tck, $sformatf("%s while the rank is in self-refresh",
                                               rec_text));
    end else if (rec.cmd == CMD_PDX && power[rank] != POWER_DOWN) begin
      violation(RULE_POWER, rec.tck, $sformatf("%s while the rank is not in power-down",
                                               rec_text));
    end else if (rec.cmd == CMD_SRX && power[rank] != POWER_SELF_REFRESH) begin
      violation(RULE_POWER, rec.tck, $sformatf("%s while the rank is not in self-refresh",
                                               rec_text));
    end

    case (rec.cmd)
      CMD_ACT:
        if (bank_open[rank][bank]) begin
          violation(RULE_BANK, rec.tck, $sformatf("%s to a bank with row 0x%0h open",
                                                  rec_text, bank_row[rank][bank]));
        end
      CMD_RD, CMD_WR, CMD_MWR:
        if (!bank_open[rank][bank]) begin
          violation(RULE_BANK, rec.tck, $sformatf("%s to a closed bank", rec_text));
        end else if (check_row && int'(rec.row) != bank_row[rank][bank]) begin
          violation(RULE_BANK, rec.tck, $sformatf("%s but row 0x%0h is open", rec_text,
                                                  bank_row[rank][bank]));
        end
      CMD_REFPB:
        if (bank_open[rank][bank]) begin
          violation(RULE_BANK, rec.tck, $sformatf("%s to an open bank", rec_text));
        end
      CMD_REFAB, CMD_SRE:
        if (!banks_closed(rank)) begin
          violation(RULE_BANK, rec.tck, $sformatf("%s with banks open", rec_text));
        end
      CMD_ZQLATCH:
        if (!zq_started[rank]) begin
          violation(RULE_BANK, rec.tck, $sformatf("%s without ZQSTART", rec_text));
        end
      default: ;
    endcase
  endtask

  task automatic apply_state(cmd_rec_t rec, int rank, real at_ns, output logic [511:0] rdata);
    int bank;
    bank = int'(rec.bank);
    rdata = {64{fill_byte}};
    case (rec.cmd)
      CMD_ACT: begin
        bank_open[rank][bank] = 1'b1;
        bank_row[rank][bank] = int'(rec.row);
      end
      CMD_PRE:
        bank_open[rank][bank] = 1'b0;
      CMD_PREA:
        for (int b = 0; b < NUM_BANKS; b++) bank_open[rank][b] = 1'b0;
      CMD_RD:
        if (bank_open[rank][bank]) begin
          rdata[255:0] = peek(rank, bank, bank_row[rank][bank], int'(rec.col));
          if (rec.bl32) rdata[511:256] = peek(rank, bank, bank_row[rank][bank],
                                               int'(rec.col) + 16);
        end
      CMD_WR, CMD_MWR: begin
        write_target_t target;
        target.valid = bank_open[rank][bank];
        target.rank = RANK_W'(rank);
        target.bank = rec.bank;
        target.row = ROW_W'(bank_row[rank][bank]);
        target.col = rec.col;
        target.bl32 = rec.bl32 && rec.cmd == CMD_WR;
        write_queue.push_back(target);
      end
      CMD_MRW:
        mode_reg[rank][rec.mr_addr] = rec.mr_data;
      CMD_MRR: begin
        rdata = '0;
        if (int'(rec.mr_addr) == MR4) begin
          rdata[7:0] = mr4_code;
          if (mr4_first_rank < 0) mr4_first_rank = rank;
          if (readout_shift[rank] != pending_rate_shift) begin
            readout_shift[rank] = pending_rate_shift;
            fork
              automatic int shift_read = pending_rate_shift;
              automatic int rank_read = rank;
              automatic real edge_ns = readout_edge(rec.tck, at_ns, current_tck_ns);
              change_rate(rank_read, shift_read, edge_ns);
            join_none
          end
        end else begin
          rdata[7:0] = mode_reg[rank][rec.mr_addr];
        end
      end
      CMD_REFAB: begin
        if (refresh_check) pay_refresh(rank, NUM_BANKS, at_ns, rec.tck);
        round_banks[rank] = '1;
      end
      CMD_REFPB: begin
        if (refresh_check) pay_refresh(rank, 1, at_ns, rec.tck);
        round_banks[rank][bank] = 1'b1;
      end
      CMD_SRE: begin
        if (round_check && round_owed[rank] && round_banks[rank] != '1) begin
          violation(RULE_REFRESH, rec.tck, $sformatf(
                    "%s, but since its last SRX only banks %b were refreshed", rec_text,
                    round_banks[rank]));
        end
        rebase_refresh(rank, at_ns);
        if (refresh_check) check_postpone(rank, at_ns, rec.tck);
        owed_paused[rank] = 1'b1;
        power[rank] = POWER_SELF_REFRESH;
      end
      CMD_SRX: begin
        owed_paused[rank] = 1'b0;
        if (at_ns > owed_time[rank]) owed_time[rank] = at_ns;
        power[rank] = POWER_ACTIVE;
        round_owed[rank] = 1'b1;
        round_banks[rank] = '0;
      end
      CMD_PDE:
        power[rank] = POWER_DOWN;
      CMD_PDX:
        power[rank] = POWER_ACTIVE;
      CMD_ZQSTART:
        zq_started[rank] = 1'b1;
      CMD_ZQLATCH:
        zq_started[rank] = 1'b0;
      default: ;
    endcase
  endtask

  // Commands and data from the PHY

  // One decoded command at tCK index tck, starting at at_ns with a tCK of tck_ns. A RD
  // returns its burst at once, byte i of the burst in rdata[8i +: 8].
  task automatic command(dfi_cmd_t cmd, longint tck, real at_ns, real tck_ns,
                         output logic [511:0] rdata);
    cmd_rec_t rec;
    int selected;
    int first_rank;
    logic [511:0] rank_data;

    rdata = {64{fill_byte}};
    if (cmd.cmd == CMD_NOP) return;

    // Follow the clock
    if (current_tck_ns > 0.0 && (tck_ns > current_tck_ns + TIME_EPS / 4.0
                                 || tck_ns < current_tck_ns - TIME_EPS / 4.0)) begin
      epoch++;
    end
    current_tck_ns = tck_ns;
    if (tck < last_tck) begin
      $fatal(1, "%s: command at tCK %0d arrives after tCK %0d", path, tck, last_tck);
    end
    last_tck = tck;
    last_ns = at_ns;

    rec = '0;
    rec.cmd = cmd.cmd;
    rec.bank = cmd.bank;
    rec.row = cmd.row;
    rec.col = cmd.col;
    rec.bl32 = cmd.bl32;
    rec.mr_addr = cmd.mr_addr;
    rec.mr_data = cmd.mr_data;
    rec.tck = tck;
    rec_text = cmd_text(rec);
    cmd_count[int'(cmd.cmd)]++;
    if (verbose) begin
      $display("%0.3f ns: %s ch%0d: %s cs %b", at_ns, path, CHANNEL, rec_text, cmd.cs);
    end

    // Check the command as a whole
    if (cmd.cmd > CMD_ZQLATCH) begin
      violation(RULE_CS, tck, $sformatf("illegal command code %0d", cmd.cmd));
      return;
    end
    if (power_up != POWER_UP_READY) check_power_up(cmd, rec, at_ns);
    selected = 0;
    first_rank = -1;
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      if (cmd.cs[rank]) begin
        selected++;
        if (first_rank < 0) first_rank = rank;
      end
    end
    if (selected == 0 || (cmd.cs >> NUM_RANKS) != 0) begin
      violation(RULE_CS, tck, $sformatf("%s with chip select %b", rec_text, cmd.cs));
    end else if (selected > 1 && cmd.cmd != CMD_MRW && cmd.cmd != CMD_SRX
                 && !(cmd.cmd == CMD_PDX && power_up == POWER_UP_WAIT && cke_high_ns == at_ns)) begin
      violation(RULE_CS, tck, $sformatf("%s to %0d ranks at once", rec_text, selected));
    end
    if (cmd.cmd == CMD_MWR && cmd.bl32) begin
      violation(RULE_BURST, tck, $sformatf("%s, but a masked write is BL16 only",
                                           rec_text));
    end
    if ((cmd.cmd == CMD_RD || is_write(cmd.cmd))
        && (cmd.bl32 ? cmd.col[4:0] != 0 : cmd.col[3:0] != 0)) begin
      violation(RULE_BURST, tck, $sformatf("%s does not start on a burst boundary",
                                           rec_text));
    end
    if (cmd.cmd == CMD_RD || is_write(cmd.cmd)) begin
      busy_tck += (cmd.bl32 && cmd.cmd != CMD_MWR) ? 16 : 8;
    end
    check_ca(rec, at_ns, tck_ns);

    // Check and apply it on every selected rank
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      if (!cmd.cs[rank]) continue;
      rec.rank = RANK_W'(rank);
      rec_text = cmd_text(rec);
      check_state(rec, rank);
      check_spacing(rec, rank, at_ns);
      record_spacing(rec, rank, at_ns, tck_ns);
      apply_state(rec, rank, at_ns, rank_data);
      if (rank == first_rank) rdata = rank_data;
    end
  endtask

  // Write data of the oldest WR or MWR, byte i in data[8i +: 8], mask bit set means keep
  task automatic write_data(logic [511:0] data, logic [63:0] mask);
    write_target_t target;
    if (write_queue.size() == 0) begin
      $fatal(1, "%s: write data without a WR or MWR", path);
    end
    target = write_queue.pop_front();
    if (!target.valid) return;
    poke(int'(target.rank), int'(target.bank), int'(target.row), int'(target.col), data[255:0],
         mask[31:0]);
    if (target.bl32) begin
      poke(int'(target.rank), int'(target.bank), int'(target.row), int'(target.col) + 16,
           data[511:256], mask[63:32]);
    end
  endtask

  // Summary and end-of-test check

  task automatic report();
    string text;
    text = "";
    for (int kind = 1; kind <= int'(CMD_ZQLATCH); kind++) begin
      if (cmd_count[kind] != 0) begin
        text = {text, $sformatf(" %s=%0d", cmd_name(cmd_e'(kind)), cmd_count[kind])};
      end
    end
    $display("%s ch%0d: commands%s, data bus busy %0d tCK of %0d, %0d violations", path,
             CHANNEL, text, busy_tck, last_tck, violation_count);
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      if (rule_violations[rule] != 0) begin
        $display("%s ch%0d:   %s: %0d violations", path, CHANNEL, rule_name(rule_e'(rule)),
                 rule_violations[rule]);
      end
    end
  endtask

  // Fails the test when an expected violation count was not met
  task automatic check_violations();
    if (expected_violations >= 0 && violation_count != expected_violations) begin
      $error("%s ch%0d: %0d violations, expected %0d", path, CHANNEL, violation_count,
             expected_violations);
    end
  endtask

  // Every other piece of state starts at zero, so tasks may be called at time zero
  initial begin
    int count;
    if ($value$plusargs("expect_violations=%d", count)) expected_violations = count;
  end

endmodule
