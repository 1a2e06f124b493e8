// Device model checker self-test

module bsl_models_checker_tb
  import bsl_pkg::*;
();

  timeunit 1ns;
  timeprecision 1ps;

  localparam real TCK_NS = 0.78125;
  localparam longint TCK_FS = 781250;
  localparam longint GAP = 2500;
  localparam longint CASE_GAP = 10000;

  bsl_lpddr4_model #(
    .NUM_RANKS(2),
    .CHANNEL  (0)
  ) u_dev ();

  timing_t      timing;
  dfi_cmd_t     request;
  longint       request_tck;
  real          request_ns;
  real          request_tck_ns;
  bit           request_valid = 1'b0;
  longint       base = 1000;
  longint       last_sent = 0;
  logic [511:0] rdata;
  int           failures = 0;
  int           cases_run = 0;

  // Isolating timing set: every critical pair breaks exactly one rule at one tCK less
  function automatic timing_t isolating_set();
    timing_t t;
    t = TIMING_DEFAULT;
    t.rcd = 10;
    t.rppb = 12;
    t.rpab = 14;
    t.ras = 30;
    t.rc = 60;
    t.rrd = 8;
    t.faw = 40;
    t.ccd = 8;
    t.ccdmw = 20;
    t.rtp = 9;
    t.wr = 24;
    t.wtr = 18;
    t.rtw = 16;
    t.rd_rd_rank = 11;
    t.wr_wr_rank = 13;
    t.wr_rd_rank = 15;
    t.rd_wr_rank = 17;
    t.rfcab = 100;
    t.rfcpb = 50;
    t.pbr2pbr = 30;
    t.xp = 7;
    t.cke = 6;
    t.xsr = 110;
    t.sr = 9;
    t.mrw = 10;
    t.mrd = 12;
    t.mrr = 8;
    t.zqcal = 200;
    t.zqlat = 20;
    t.ppd = 6;
    t.wrdata = 6;
    t.rddata = 12;
    return t;
  endfunction

  // One command of a script, with its start and tCK in femtoseconds when they are given
  typedef struct packed {
    longint offset;
    cmd_e   cmd;
    int     rank;
    int     bank;
    int     row;
    int     col;
    bit     bl32;
    int     mr_addr;
    int     mr_data;
    int     cs;
    longint at_fs;
    longint tck_fs;
  } step_t;


  // Builds the command script of each case
  class script_builder;
    timing_t timing;
    step_t   steps [$];
    longint  base;

    function int value(string rule);
      case (rule)
        "rcd":        return int'(timing.rcd);
        "ras":        return int'(timing.ras);
        "rc":         return int'(timing.rc);
        "rppb":       return int'(timing.rppb);
        "rpab":       return int'(timing.rpab);
        "rtp":        return int'(timing.rtp);
        "wr":         return int'(timing.wr);
        "ccdmw":      return int'(timing.ccdmw);
        "rrd":        return int'(timing.rrd);
        "faw":        return int'(timing.faw);
        "ppd":        return int'(timing.ppd);
        "rfcpb":      return int'(timing.rfcpb);
        "pbr2pbr":    return int'(timing.pbr2pbr);
        "rfcab":      return int'(timing.rfcab);
        "ccd":        return int'(timing.ccd);
        "rtw":        return int'(timing.rtw);
        "wtr":        return int'(timing.wtr);
        "rd_rd_rank": return int'(timing.rd_rd_rank);
        "wr_wr_rank": return int'(timing.wr_wr_rank);
        "rd_wr_rank": return int'(timing.rd_wr_rank);
        "wr_rd_rank": return int'(timing.wr_rd_rank);
        "xp":         return int'(timing.xp);
        "cke":        return int'(timing.cke);
        "sr":         return int'(timing.sr);
        "xsr":        return int'(timing.xsr);
        "mrw":        return int'(timing.mrw);
        "mrd":        return int'(timing.mrd);
        "mrr":        return int'(timing.mrr);
        "zqcal":      return int'(timing.zqcal);
        "zqlat":      return int'(timing.zqlat);
        default:      return 4;
      endcase
    endfunction

    function void add(longint offset, cmd_e cmd, int rank, int bank = 0, int row = 0,
                                int col = 0, bit bl32 = 1'b0, int mr_addr = 0, int mr_data = 0,
                                int cs = -1, longint at_fs = -1, longint tck_fs = TCK_FS);
      step_t step;
      step.offset = offset;
      step.cmd = cmd;
      step.rank = rank;
      step.bank = bank;
      step.row = row;
      step.col = col;
      step.bl32 = bl32;
      step.mr_addr = mr_addr;
      step.mr_data = mr_data;
      step.cs = cs;
      step.at_fs = at_fs;
      step.tck_fs = tck_fs;
      steps.push_back(step);
    endfunction

    // Play one case with its critical command d tCK off the minimum
    function void play(string name, int d);
      longint x;
      case (name)
        // Activate to column command
        "rcd_rd": begin
          add(0, CMD_ACT, 0, 1, 5);
          add(value("rcd") + d, CMD_RD, 0, 1, 5);
        end
        "rcd_wr": begin
          add(0, CMD_ACT, 0, 1, 5);
          add(value("rcd") + d, CMD_WR, 0, 1, 5, 0, 1'b1);
        end
        "rcd_mwr": begin
          add(0, CMD_ACT, 0, 1, 5);
          add(value("rcd") + d, CMD_MWR, 0, 1, 5);
        end

        // Activate to precharge and activate
        "ras_pre": begin
          add(0, CMD_ACT, 0, 2, 7);
          add(value("ras") + d, CMD_PRE, 0, 2);
        end
        "ras_prea": begin
          add(0, CMD_ACT, 0, 2, 7);
          add(value("ras") + d, CMD_PREA, 0);
        end
        "rc": begin
          add(0, CMD_ACT, 0, 3, 7);
          add(value("ras"), CMD_PRE, 0, 3);
          add(value("rc") + d, CMD_ACT, 0, 3, 8);
        end

        // Precharge to activate and refresh
        "rppb_act", "rppb_refpb", "rppb_refab", "rppb_sre", "rppb_pde",
        "rpab_act", "rpab_refpb", "rpab_refab", "rpab_sre", "rpab_pde": begin
          bit all;
          cmd_e next;
          all = name.substr(0, 3) == "rpab";
          case (name.substr(5, name.len() - 1))
            "act":   next = CMD_ACT;
            "refpb": next = CMD_REFPB;
            "refab": next = CMD_REFAB;
            "sre":   next = CMD_SRE;
            default: next = CMD_PDE;
          endcase
          add(0, CMD_ACT, 0, 1, 9);
          if (all) add(GAP, CMD_PREA, 0);
          else add(GAP, CMD_PRE, 0, 1);
          add(GAP + value(all ? "rpab" : "rppb") + d, next, 0, 1, 10);
        end

        // Column command to precharge
        "rtp_pre", "rtp_bl32", "rtp_prea": begin
          bit bl32;
          bl32 = name == "rtp_bl32";
          add(0, CMD_ACT, 0, 1, 9);
          add(GAP, CMD_RD, 0, 1, 9, 0, bl32);
          x = GAP + value("rtp") + (bl32 ? 8 : 0) + d;
          if (name == "rtp_prea") add(x, CMD_PREA, 0);
          else add(x, CMD_PRE, 0, 1);
        end
        "wr_pre", "wr_bl32", "wr_mwr", "wr_prea": begin
          bit bl32;
          bl32 = name == "wr_bl32";
          add(0, CMD_ACT, 0, 1, 9);
          add(GAP, name == "wr_mwr" ? CMD_MWR : CMD_WR, 0, 1, 9, 0, bl32);
          x = GAP + value("wr") + (bl32 ? 8 : 0) + d;
          if (name == "wr_prea") add(x, CMD_PREA, 0);
          else add(x, CMD_PRE, 0, 1);
        end
        "ccdmw_wr", "ccdmw_bl32", "ccdmw_mwr": begin
          bit bl32;
          bl32 = name == "ccdmw_bl32";
          add(0, CMD_ACT, 0, 1, 9);
          add(GAP, name == "ccdmw_mwr" ? CMD_MWR : CMD_WR, 0, 1, 9, 0, bl32);
          add(GAP + value("ccdmw") + (bl32 ? 8 : 0) + d, CMD_MWR, 0, 1, 9, 32);
        end

        // Activate spacing in a rank
        "rrd_act": begin
          add(0, CMD_ACT, 0, 1, 9);
          add(value("rrd") + d, CMD_ACT, 0, 2, 9);
        end
        "rrd_refpb_act": begin
          add(0, CMD_REFPB, 0, 1);
          add(value("rrd") + d, CMD_ACT, 0, 2, 9);
        end
        "rrd_act_refpb": begin
          add(0, CMD_ACT, 0, 1, 9);
          add(value("rrd") + d, CMD_REFPB, 0, 2);
        end
        "faw_act", "faw_refpb_dest", "faw_refpb_src": begin
          if (name == "faw_refpb_src") add(0, CMD_REFPB, 0, 0);
          else add(0, CMD_ACT, 0, 0, 9);
          for (int i = 1; i < 4; i++) add(i * value("rrd"), CMD_ACT, 0, i, 9);
          if (name == "faw_refpb_dest") add(value("faw") + d, CMD_REFPB, 0, 4);
          else add(value("faw") + d, CMD_ACT, 0, 4, 9);
        end
        "ppd_pre": begin
          add(0, CMD_PRE, 0, 1);
          add(value("ppd") + d, CMD_PRE, 0, 2);
        end
        "ppd_prea": begin
          add(0, CMD_PREA, 0);
          add(value("ppd") + d, CMD_PRE, 0, 2);
        end

        // Refresh
        "rfcpb_act": begin
          add(0, CMD_REFPB, 0, 1);
          add(value("rfcpb") + d, CMD_ACT, 0, 1, 3);
        end
        "rfcpb_refpb": begin
          add(0, CMD_REFPB, 0, 1);
          add(value("rfcpb") + d, CMD_REFPB, 0, 1);
        end
        "pbr2pbr": begin
          add(0, CMD_REFPB, 0, 1);
          add(value("pbr2pbr") + d, CMD_REFPB, 0, 2);
        end
        "rfcab": begin
          add(0, CMD_REFAB, 0);
          add(value("rfcab") + d, CMD_ACT, 0, 1, 3);
        end

        // Column to column in a rank
        "ccd_rd", "ccd_rd_bl32", "ccd_mrr_rd", "ccd_rd_mrr": begin
          bit bl32;
          bl32 = name == "ccd_rd_bl32";
          add(0, CMD_ACT, 0, 1, 9);
          if (name == "ccd_mrr_rd") add(GAP, CMD_MRR, 0, 0, 0, 0, 1'b0, 5);
          else add(GAP, CMD_RD, 0, 1, 9, 0, bl32);
          x = GAP + value("ccd") + (bl32 ? 8 : 0) + d;
          if (name == "ccd_rd_mrr") add(x, CMD_MRR, 0, 0, 0, 0, 1'b0, 5);
          else add(x, CMD_RD, 0, 1, 9, 64);
        end
        "ccd_wr", "ccd_wr_bl32", "ccd_wr_mwr": begin
          bit bl32;
          bl32 = name == "ccd_wr_bl32";
          add(0, CMD_ACT, 0, 1, 9);
          add(value("rrd"), CMD_ACT, 0, 2, 9);
          add(GAP, CMD_WR, 0, 1, 9, 0, bl32);
          x = GAP + value("ccd") + (bl32 ? 8 : 0) + d;
          if (name == "ccd_wr_mwr") add(x, CMD_MWR, 0, 2, 9, 16);
          else add(x, CMD_WR, 0, 1, 9, 64);
        end
        "rtw", "rtw_bl32", "rtw_mrr": begin
          bit bl32;
          bl32 = name == "rtw_bl32";
          add(0, CMD_ACT, 0, 1, 9);
          if (name == "rtw_mrr") add(GAP, CMD_MRR, 0, 0, 0, 0, 1'b0, 5);
          else add(GAP, CMD_RD, 0, 1, 9, 0, bl32);
          add(GAP + value("rtw") + (bl32 ? 8 : 0) + d, CMD_WR, 0, 1, 9, 64);
        end
        "wtr", "wtr_bl32", "wtr_mwr_mrr": begin
          bit bl32;
          bl32 = name == "wtr_bl32";
          add(0, CMD_ACT, 0, 1, 9);
          add(GAP, name == "wtr_mwr_mrr" ? CMD_MWR : CMD_WR, 0, 1, 9, 0, bl32);
          x = GAP + value("wtr") + (bl32 ? 8 : 0) + d;
          if (name == "wtr_mwr_mrr") add(x, CMD_MRR, 0, 0, 0, 0, 1'b0, 5);
          else add(x, CMD_RD, 0, 1, 9, 64);
        end

        // Column to column across ranks
        "rd_rd_rank", "wr_wr_rank", "rd_wr_rank", "wr_rd_rank", "rd_rd_rank_bl32",
        "wr_rd_rank_bl32": begin
          bit bl32;
          bit first_write;
          bit second_write;
          string rule;
          bl32 = name.len() > 10;
          rule = name.substr(0, 9);
          first_write = rule.substr(0, 1) == "wr";
          second_write = rule.substr(3, 4) == "wr";
          add(0, CMD_ACT, 0, 1, 9);
          add(0 + 4, CMD_ACT, 1, 1, 9);
          add(GAP, first_write ? CMD_WR : CMD_RD, 0, 1, 9, 0, bl32);
          add(GAP + value(rule) + (bl32 ? 8 : 0) + d, second_write ? CMD_WR : CMD_RD, 1, 1, 9,
               0);
        end

        // Power states
        "xp": begin
          add(0, CMD_PDE, 0);
          add(GAP, CMD_PDX, 0);
          add(GAP + value("xp") + d, CMD_ACT, 0, 1, 3);
        end
        "cke": begin
          add(0, CMD_PDE, 0);
          add(value("cke") + d, CMD_PDX, 0);
        end
        "sr": begin
          add(0, CMD_SRE, 0);
          add(value("sr") + d, CMD_SRX, 0);
        end
        "xsr": begin
          add(0, CMD_SRE, 0);
          add(GAP, CMD_SRX, 0);
          add(GAP + value("xsr") + d, CMD_ACT, 0, 1, 3);
        end
        "xsr_both": begin
          add(0, CMD_SRE, 0);
          add(4, CMD_SRE, 1);
          add(GAP, CMD_SRX, 0, 0, 0, 0, 1'b0, 0, 0, 3);
          add(GAP + value("xsr") + d, CMD_ACT, 1, 1, 3);
        end

        // Mode registers and calibration
        "mrw": begin
          add(0, CMD_MRW, 0, 0, 0, 0, 1'b0, 13, 8'h5a);
          add(value("mrw") + d, CMD_MRW, 0, 0, 0, 0, 1'b0, 14, 8'h12);
        end
        "mrw_both": begin
          add(0, CMD_MRW, 0, 0, 0, 0, 1'b0, 13, 8'h5a, 3);
          add(value("mrw") + d, CMD_MRW, 1, 0, 0, 0, 1'b0, 14, 8'h12);
        end
        "mrd": begin
          add(0, CMD_MRW, 0, 0, 0, 0, 1'b0, 13, 8'h5a);
          add(value("mrd") + d, CMD_ACT, 0, 1, 3);
        end
        "mrr": begin
          add(0, CMD_MRR, 0, 0, 0, 0, 1'b0, 13);
          add(value("mrr") + d, CMD_ACT, 0, 1, 3);
        end
        "zqcal": begin
          add(0, CMD_ZQSTART, 0);
          add(value("zqcal") + d, CMD_ZQLATCH, 0);
        end
        "zqlat": begin
          add(0, CMD_ZQSTART, 0);
          add(GAP, CMD_ZQLATCH, 0);
          add(GAP + value("zqlat") + d, CMD_ACT, 0, 1, 3);
        end

        // CA bus, shared by the ranks
        "ca": begin
          add(0, CMD_ACT, 0, 1, 3);
          add(4 + d, CMD_PRE, 1, 2);
        end
        "ca_short": begin
          add(0, CMD_PRE, 0, 1);
          add(2 + d, CMD_PRE, 1, 2);
        end

        // Across a clock change, where the check is in real time
        "rcd_switch": begin
          real ready_ns;
          add(0, CMD_ACT, 0, 1, 5);
          ready_ns = real'(base) * TCK_NS + value("rcd") * TCK_NS;
          add(2, CMD_RD, 0, 1, 5, 0, 1'b0, 0, 0, -1, longint'(ready_ns * 1.0e6) + 500000 * d,
              8 * TCK_FS);
        end

        default: $fatal(1, "no case %s", name);
      endcase
    endfunction

    // Cases that break a state rule, each with one violation
    function void play_state(string name);
      case (name)
        "act_open": begin
          add(0, CMD_ACT, 0, 1, 5);
          add(GAP, CMD_ACT, 0, 1, 6);
        end
        "rd_closed":
          add(0, CMD_RD, 0, 1, 5);
        "wr_wrong_row": begin
          add(0, CMD_ACT, 0, 1, 5);
          add(GAP, CMD_WR, 0, 1, 6);
        end
        "refab_open": begin
          add(0, CMD_ACT, 0, 1, 5);
          add(GAP, CMD_REFAB, 0);
        end
        "refpb_open": begin
          add(0, CMD_ACT, 0, 1, 5);
          add(GAP, CMD_REFPB, 0, 1);
        end
        "sre_open": begin
          add(0, CMD_ACT, 0, 1, 5);
          add(GAP, CMD_SRE, 0);
        end
        "zqlatch_alone":
          add(0, CMD_ZQLATCH, 0);
        "in_power_down": begin
          add(0, CMD_PDE, 0);
          add(GAP, CMD_ACT, 0, 1, 5);
        end
        "in_self_refresh": begin
          add(0, CMD_SRE, 0);
          add(GAP, CMD_REFAB, 0);
        end
        "pdx_alone":
          add(0, CMD_PDX, 0);
        "srx_alone":
          add(0, CMD_SRX, 1);
        "cs_none":
          add(0, CMD_ACT, 0, 1, 5, 0, 1'b0, 0, 0, 0);
        "cs_two":
          add(0, CMD_PREA, 0, 0, 0, 0, 1'b0, 0, 0, 3);
        "mwr_bl32": begin
          add(0, CMD_ACT, 0, 1, 5);
          add(GAP, CMD_MWR, 0, 1, 5, 0, 1'b1);
        end
        "col_unaligned": begin
          add(0, CMD_ACT, 0, 1, 5);
          add(GAP, CMD_RD, 0, 1, 5, 16, 1'b1);
        end
        default: $fatal(1, "no state case %s", name);
      endcase
    endfunction

  endclass

  script_builder builder = new();

  // Command script

  task automatic send(longint offset, cmd_e cmd, int rank, int bank = 0, int row = 0,
                      int col = 0, bit bl32 = 1'b0, int mr_addr = 0, int mr_data = 0,
                      int cs = -1, real at_ns = -1.0, real tck_ns = TCK_NS);
    dfi_cmd_t dfi;
    longint tck;
    tck = base + offset;
    if (at_ns < 0.0) at_ns = real'(tck) * TCK_NS;
    if (at_ns > $realtime) #(at_ns - $realtime);
    dfi = '0;
    dfi.cmd = cmd;
    dfi.cs = cs >= 0 ? 2'(cs) : 2'(1 << rank);
    dfi.bank = BANK_W'(bank);
    dfi.row = ROW_W'(row);
    dfi.col = COL_W'(col);
    dfi.bl32 = bl32;
    dfi.mr_addr = MR_ADDR_W'(mr_addr);
    dfi.mr_data = MR_DATA_W'(mr_data);
    request = dfi;
    request_tck = tck;
    request_ns = at_ns;
    request_tck_ns = tck_ns;
    request_valid = 1'b1;
    wait (!request_valid);
    last_sent = tck;
  endtask

  task automatic run_script();
    step_t step;
    while (builder.steps.size() != 0) begin
      step = builder.steps.pop_front();
      send(step.offset, step.cmd, step.rank, step.bank, step.row, step.col, step.bl32,
           step.mr_addr, step.mr_data, step.cs, step.at_fs < 0 ? -1.0 : real'(step.at_fs) / 1.0e6,
           real'(step.tck_fs) / 1.0e6);
    end
  endtask

  // Every command goes to the model from this one place
  initial begin
    forever begin
      wait (request_valid);
      u_dev.command(request, request_tck, request_ns, request_tck_ns, rdata);
      request_valid = 1'b0;
    end
  end

  // Case runners

  task automatic start_case();
    u_dev.reset_state();
    base = last_sent + CASE_GAP;
    builder.base = base;
    builder.timing = timing;
  endtask

  task automatic wait_base();
    if (real'(base) * TCK_NS > $realtime) #(real'(base) * TCK_NS - $realtime);
  endtask

  // Rank 1 waits in self-refresh, so only rank 0 owes refreshes
  task automatic refresh_start(int postpone, int pullin);
    start_case();
    wait_base();
    send(0, CMD_SRE, 1);
    u_dev.set_refresh(1'b1, 4000.0, postpone, pullin);
  endtask

  task automatic fail(string text);
    failures++;
    $error("%s", text);
  endtask

  // Break the rule by one tCK, then meet it exactly. With isolated set the first run must
  // give exactly one violation.
  task automatic spacing_case(string name, string rule, bit isolated);
    int total;
    int broken;
    int hits;
    cases_run++;
    start_case();
    builder.play(name, -1);
    run_script();
    total = u_dev.get_violations();
    broken = u_dev.get_rule_violations(rule);
    if (broken < 1 || (isolated && total != 1)) begin
      fail($sformatf("case %s: %0d violations of %s and %0d in all one tCK early", name,
                     broken, rule, total));
    end
    start_case();
    builder.play(name, 0);
    run_script();
    total = u_dev.get_violations();
    hits = u_dev.get_rule_min_hits(rule);
    if (total != 0 || hits < 1) begin
      fail($sformatf("case %s: %0d violations and %0d hits of %s at the minimum", name, total,
                     hits, rule));
    end
    $display("case %s (%s) caught one tCK early, passed at the minimum", name, rule);
  endtask

  task automatic state_case(string name, string rule);
    cases_run++;
    start_case();
    builder.play_state(name);
    run_script();
    if (u_dev.get_violations() != 1 || u_dev.get_rule_violations(rule) != 1) begin
      fail($sformatf("case %s: %0d violations, %0d of %s", name, u_dev.get_violations(),
                     u_dev.get_rule_violations(rule), rule));
    end
    $display("case %s (%s) caught", name, rule);
  endtask

  // Spacing cases and the rule that each one tests
  localparam int NUM_SPACING_CASES = 70;
  string spacing_names [NUM_SPACING_CASES] = '{
    "rcd_rd",
    "rcd_wr",
    "rcd_mwr",
    "ras_pre",
    "ras_prea",
    "rc",
    "rppb_act",
    "rppb_refpb",
    "rppb_refab",
    "rppb_sre",
    "rppb_pde",
    "rpab_act",
    "rpab_refpb",
    "rpab_refab",
    "rpab_sre",
    "rpab_pde",
    "rtp_pre",
    "rtp_bl32",
    "rtp_prea",
    "wr_pre",
    "wr_bl32",
    "wr_mwr",
    "wr_prea",
    "ccdmw_wr",
    "ccdmw_bl32",
    "ccdmw_mwr",
    "rrd_act",
    "rrd_refpb_act",
    "rrd_act_refpb",
    "faw_act",
    "faw_refpb_dest",
    "faw_refpb_src",
    "ppd_pre",
    "ppd_prea",
    "rfcpb_act",
    "rfcpb_refpb",
    "rfcab",
    "ccd_rd",
    "ccd_rd_bl32",
    "ccd_mrr_rd",
    "ccd_rd_mrr",
    "ccd_wr",
    "ccd_wr_bl32",
    "ccd_wr_mwr",
    "rtw",
    "rtw_bl32",
    "rtw_mrr",
    "wtr",
    "wtr_bl32",
    "wtr_mwr_mrr",
    "rd_rd_rank",
    "rd_rd_rank_bl32",
    "wr_wr_rank",
    "rd_wr_rank",
    "wr_rd_rank",
    "wr_rd_rank_bl32",
    "xp",
    "cke",
    "sr",
    "xsr",
    "xsr_both",
    "mrw",
    "mrw_both",
    "mrd",
    "mrr",
    "zqcal",
    "zqlat",
    "ca",
    "ca_short",
    "rcd_switch"
  };
  string spacing_rules [NUM_SPACING_CASES] = '{
    "rcd",
    "rcd",
    "rcd",
    "ras",
    "ras",
    "rc",
    "rppb",
    "rppb",
    "rppb",
    "rppb",
    "rppb",
    "rpab",
    "rpab",
    "rpab",
    "rpab",
    "rpab",
    "rtp",
    "rtp",
    "rtp",
    "wr",
    "wr",
    "wr",
    "wr",
    "ccdmw",
    "ccdmw",
    "ccdmw",
    "rrd",
    "rrd",
    "rrd",
    "faw",
    "faw",
    "faw",
    "ppd",
    "ppd",
    "rfcpb",
    "rfcpb",
    "rfcab",
    "ccd_rd",
    "ccd_rd",
    "ccd_rd",
    "ccd_rd",
    "ccd_wr",
    "ccd_wr",
    "ccd_wr",
    "rtw",
    "rtw",
    "rtw",
    "wtr",
    "wtr",
    "wtr",
    "rd_rd_rank",
    "rd_rd_rank",
    "wr_wr_rank",
    "rd_wr_rank",
    "wr_rd_rank",
    "wr_rd_rank",
    "xp",
    "cke",
    "sr",
    "xsr",
    "xsr",
    "mrw",
    "mrw",
    "mrd",
    "mrr",
    "zqcal",
    "zqlat",
    "ca",
    "ca",
    "rcd"
  };

  task automatic spacing_cases(bit isolated);
    for (int i = 0; i < NUM_SPACING_CASES; i++) begin
      spacing_case(spacing_names[i], spacing_rules[i], isolated);
    end
  endtask

  // State cases and the rule that each one breaks
  localparam int NUM_STATE_CASES = 15;
  string state_names [NUM_STATE_CASES] = '{
    "act_open",
    "rd_closed",
    "wr_wrong_row",
    "refab_open",
    "refpb_open",
    "sre_open",
    "zqlatch_alone",
    "in_power_down",
    "in_self_refresh",
    "pdx_alone",
    "srx_alone",
    "cs_none",
    "cs_two",
    "mwr_bl32",
    "col_unaligned"
  };
  string state_rules [NUM_STATE_CASES] = '{
    "bank",
    "bank",
    "bank",
    "bank",
    "bank",
    "bank",
    "bank",
    "power",
    "power",
    "power",
    "power",
    "cs",
    "cs",
    "burst",
    "burst"
  };

  // Data store and mode registers
  task automatic data_case();
    logic [511:0] wdata;
    logic [63:0] mask;
    logic [511:0] expected;
    cases_run++;
    start_case();
    for (int i = 0; i < 64; i++) wdata[8*i +: 8] = 8'(i + 8'h40);
    send(0, CMD_ACT, 1, 6, 300);
    send(GAP, CMD_WR, 1, 6, 300, 64, 1'b1);
    u_dev.write_data(wdata, '0);
    send(2 * GAP, CMD_MWR, 1, 6, 300, 80);
    mask = {32'hffffffff, 32'h0000fff0};
    u_dev.write_data(~wdata, mask);
    send(3 * GAP, CMD_RD, 1, 6, 300, 64, 1'b1);
    expected = wdata;
    for (int i = 0; i < 4; i++) expected[256 + 8*i +: 8] = ~wdata[8*i +: 8];
    for (int i = 16; i < 32; i++) expected[256 + 8*i +: 8] = ~wdata[8*i +: 8];
    if (rdata !== expected) fail($sformatf("read data %h, expected %h", rdata, expected));

    // Mode registers
    send(4 * GAP, CMD_MRW, 1, 0, 0, 0, 1'b0, 13, 8'ha5);
    send(5 * GAP, CMD_MRR, 1, 0, 0, 0, 1'b0, 13);
    if (rdata[7:0] !== 8'ha5) fail($sformatf("MR13 read 0x%h", rdata[7:0]));
    u_dev.set_temperature(8'h05, 1);
    send(6 * GAP, CMD_MRR, 1, 0, 0, 0, 1'b0, 4);
    if (rdata[7:0] !== 8'h05) fail($sformatf("MR4 read 0x%h", rdata[7:0]));
    if (u_dev.get_violations() != 0) fail("data case broke a rule");
    if (u_dev.get_cmd_count(CMD_MRR) != 2 || u_dev.get_busy_tck() != 16 + 8 + 16) begin
      fail($sformatf("counters: %0d MRR, %0d busy tCK", u_dev.get_cmd_count(CMD_MRR),
                     u_dev.get_busy_tck()));
    end
    u_dev.set_temperature(8'h03, 0);
    $display("case data: masked write merged, mode registers read back");
  endtask

  // Refresh accounting in real time, tREFI 4000 ns, so one per-bank unit is 640 tCK
  task automatic refresh_cases();
    localparam longint UNIT = 640;
    int count;

    // Postponement: debt 4 is legal, 5 is not
    cases_run++;
    refresh_start(4, 4);
    send(4, CMD_ACT, 0, 1, 1);
    send(4 * UNIT + UNIT / 2, CMD_PRE, 0, 1);
    if (u_dev.get_violations() != 0) fail("refresh debt 4 reported");
    send(5 * UNIT + UNIT / 2, CMD_ACT, 0, 1, 1);
    if (u_dev.get_rule_violations("refresh") != 1) fail("refresh debt 5 missed");
    $display("case refresh_postpone caught");

    // Paying one unit every unit keeps the debt within the limits
    refresh_start(4, 4);
    for (int i = 1; i <= 12; i++) send(i * UNIT, CMD_REFPB, 0, i % 8);
    if (u_dev.get_violations() != 0) fail("steady per-bank refresh reported");
    $display("case refresh_steady passed");

    // Postponed to the limit, then paid
    refresh_start(8, 8);
    send(8 * UNIT + UNIT / 2, CMD_REFAB, 0);
    send(8 * UNIT + UNIT / 2 + 200, CMD_REFPB, 0, 0);
    if (u_dev.get_violations() != 0) fail("refresh at the postponement limit reported");
    $display("case refresh_limit passed");

    // Pull-in: eight units ahead is legal, nine is not
    refresh_start(8, 8);
    send(100, CMD_REFAB, 0);
    if (u_dev.get_violations() != 0) fail("refresh at the pull-in limit reported");
    send(100 + longint'(timing.rfcab), CMD_REFPB, 0, 1);
    if (u_dev.get_rule_violations("refresh") != 1) fail("pull-in beyond the limit missed");
    $display("case refresh_pullin caught");

    // Twice the rate from the readout's reference edge, at most 96 tCK after
    // the MRR, and none in self-refresh
    refresh_start(8, 8);
    u_dev.set_temperature(8'h04, 1);
    send(4, CMD_MRR, 0, 0, 0, 0, 1'b0, 4);
    send(4 * UNIT + 100, CMD_SRE, 0);
    send(20 * UNIT, CMD_SRX, 0);
    count = int'(u_dev.refresh_debt(0, real'(base + 20 * UNIT + 10) * TCK_NS));
    if (count != 8) fail($sformatf("debt %0d after 4 units at twice the rate", count));
    u_dev.set_temperature(8'h03, 0);
    u_dev.set_refresh_rate(0);
    u_dev.set_refresh(1'b0, 4000.0, 8, 8);
    $display("case refresh_rate passed");
  endtask

  // One power-up sequence on both ranks, with one fault chosen by name
  task automatic power_up_case(string fault, string rule);
    longint at;
    int expected;
    real reset_ns;
    cases_run++;
    start_case();
    wait_base();
    u_dev.power_off();
    u_dev.set_power_up(100.0, 200.0, 50.0, 1);
    expected = fault == "none" ? 0 : 1;

    // Reset low, then high after tINIT1
    if (fault == "command_in_reset") begin
      u_dev.dram_reset(1'b1);
      send(4, CMD_PREA, 0);
      #150;
    end else begin
      u_dev.dram_reset(1'b1);
      reset_ns = fault == "reset_short" ? 99.0 : 100.0;
      #(reset_ns);
    end
    u_dev.dram_reset(1'b0);
    at = longint'($realtime / TCK_NS) + 1 - base;

    // CKE with every chip select after tINIT3
    if (fault == "cke_early") begin
      send(at + 240, CMD_PDX, 0, 0, 0, 0, 1'b0, 0, 0, 3);
    end else if (fault == "cke_one_rank") begin
      // The lone PDX wakes rank 0, so the full one also breaks power and xp
      send(at + 296, CMD_PDX, 0);
      expected = 3;
      send(at + 300, CMD_PDX, 0, 0, 0, 0, 1'b0, 0, 0, 3);
    end else begin
      send(at + 300, CMD_PDX, 0, 0, 0, 0, 1'b0, 0, 0, 3);
    end
    at += 300;

    // First command after tINIT5, then MRW and ZQ on both ranks
    if (fault == "first_early") begin
      send(at + 16, CMD_MRW, 0, 0, 0, 0, 1'b0, 13, 1, 3);
    end else begin
      send(at + 70, CMD_MRW, 0, 0, 0, 0, 1'b0, 13, 1, 3);
    end
    at += 70 + longint'(timing.mrd);
    if (fault == "access_before_zq") begin
      send(at, CMD_ACT, 0, 1, 1);
      at += longint'(timing.rc);
    end
    for (int rank = 0; rank < 2; rank++) begin
      send(at, CMD_ZQSTART, rank);
      send(at + longint'(timing.zqcal), CMD_ZQLATCH, rank);
      at += longint'(timing.zqcal) + longint'(timing.zqlat);
    end
    send(at, CMD_ACT, 1, 2, 3);
    if (u_dev.get_violations() != expected
        || (expected > 0 && u_dev.get_rule_violations(rule) < 1)) begin
      fail($sformatf("power-up case %s: %0d violations, %0d of %s", fault,
                     u_dev.get_violations(), u_dev.get_rule_violations(rule), rule));
    end
    if (!u_dev.initialized) fail($sformatf("power-up case %s: not ready", fault));
    $display("case power_up_%s (%0d violations of %s)", fault, expected, rule);
  endtask

  // After SRX a rank owes a full round of refresh before its next SRE
  task automatic round_cases();
    cases_run++;
    start_case();
    send(0, CMD_SRE, 0);
    send(longint'(timing.sr), CMD_SRX, 0);
    send(longint'(timing.sr) + longint'(timing.xsr), CMD_REFAB, 0);
    send(longint'(timing.sr) + longint'(timing.xsr) + longint'(timing.rfcab), CMD_SRE, 0);
    if (u_dev.get_violations() != 0) fail("SRE after a REFAB round reported");
    $display("case round_refab passed");

    cases_run++;
    start_case();
    begin
      longint at;
      send(0, CMD_SRE, 0);
      send(longint'(timing.sr), CMD_SRX, 0);
      at = longint'(timing.sr) + longint'(timing.xsr);
      for (int bank = 0; bank < 7; bank++) begin
        send(at, CMD_REFPB, 0, bank);
        at += longint'(timing.rfcpb) + longint'(timing.pbr2pbr);
      end
      send(at, CMD_SRE, 0);
      if (u_dev.get_rule_violations("refresh") != 1) fail("SRE after seven banks missed");
      at += longint'(timing.sr);
      send(at, CMD_SRX, 0);
      at += longint'(timing.xsr);
      for (int bank = 0; bank < 8; bank++) begin
        send(at, CMD_REFPB, 0, 7 - bank);
        at += longint'(timing.rfcpb) + longint'(timing.pbr2pbr);
      end
      send(at, CMD_SRE, 0);
      if (u_dev.get_violations() != 1) fail("SRE after eight banks reported");
    end
    $display("case round_refpb caught seven banks, passed eight");
  endtask

  initial begin
    $display("checker self-test: every rule broken by one tCK and met exactly");
    u_dev.expect_violations(0);
    timing = isolating_set();
    u_dev.set_timing(timing);
    spacing_cases(1'b1);

    // Per-bank refresh spacing across banks, with pbr2pbr above rfcpb as well
    timing.pbr2pbr = 70;
    u_dev.set_timing(timing);
    spacing_case("pbr2pbr", "pbr2pbr", 1'b1);

    for (int i = 0; i < NUM_STATE_CASES; i++) state_case(state_names[i], state_rules[i]);
    data_case();
    refresh_cases();
    round_cases();
    power_up_case("none", "reset");
    power_up_case("reset_short", "reset");
    power_up_case("command_in_reset", "reset");
    power_up_case("cke_early", "reset");
    power_up_case("cke_one_rank", "reset");
    power_up_case("first_early", "reset");
    power_up_case("access_before_zq", "reset");

    $display("checker self-test: the nominal timing set");
    timing = TIMING_DEFAULT;
    u_dev.set_timing(timing);
    spacing_cases(1'b0);

    // The expected count is checked by the model itself
    start_case();
    u_dev.expect_violations(2);
    send(0, CMD_ACT, 0, 1, 5);
    send(1, CMD_ACT, 0, 2, 5);
    u_dev.check_violations();
    u_dev.report();

    if (failures != 0) $fatal(1, "%0d of %0d cases failed", failures, cases_run);
    $display("%0d cases passed", cases_run);
    $display("PASS models_checker");
    $finish;
  end

endmodule
