// Controller-wide types and constants

package bsl_pkg;

  import bsl_axi_pkg::*;

  // Build limits. Per-build values are parameters of bsl_top, and these
  // bound every struct field that carries a port, rank or channel number.
  localparam int MAX_CHANNELS = 2;
  localparam int MAX_RANKS = 2;
  localparam int MAX_PORTS = 4;
  localparam int PORT_W = $clog2(MAX_PORTS);
  localparam int RANK_W = $clog2(MAX_RANKS);
  localparam int RT_PORT = 0;

  // DFI-style interface
  localparam int NUM_PHASES = 4;
  localparam int PHASE_W = $clog2(NUM_PHASES);
  localparam int DFI_DATA_W = 128;
  localparam int DFI_MASK_W = DFI_DATA_W / 8;
  localparam int PHASE_DATA_W = DFI_DATA_W / NUM_PHASES;

  // LPDDR4 x16 device geometry
  localparam int NUM_BANKS = 8;
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int ROW_W = 17;
  localparam int COL_W = 10;
  localparam int MR_ADDR_W = 6;
  localparam int MR_DATA_W = 8;

  // Pieces and buffers
  localparam int PIECE_ADDR_W = AXI_ADDR_W - 5;
  localparam int BEATS_PER_SLOT = 4;
  localparam int BEAT_W = $clog2(BEATS_PER_SLOT);
  localparam int QUEUE_DEPTH = 8;
  localparam int QIDX_W = $clog2(QUEUE_DEPTH);
  localparam int WDB_SLOTS = 16;
  localparam int WSLOT_W = $clog2(WDB_SLOTS);
  localparam int INFLIGHT_SLOTS = 16;
  localparam int RT_RBUF_SLOTS = 64;
  localparam int BE_RBUF_SLOTS = 16;
  localparam int RSLOT_W = $clog2(RT_RBUF_SLOTS);

  // Timing counters carry three spare bits for the rescale at a switch
  localparam int RESCALE_BITS = 3;

  // Operating points
  localparam int NUM_POINTS = 4;
  localparam int POINT_W = $clog2(NUM_POINTS);

  // Registers between the scheduler's decision and the DFI command outputs
  localparam int DECISION_TO_DFI = 2;

  // Decoded DRAM commands
  typedef enum logic [4:0] {
    CMD_NOP     = 5'd0,
    CMD_ACT     = 5'd1,
    CMD_RD      = 5'd2,
    CMD_WR      = 5'd3,
    CMD_MWR     = 5'd4,
    CMD_PRE     = 5'd5,
    CMD_PREA    = 5'd6,
    CMD_REFAB   = 5'd7,
    CMD_REFPB   = 5'd8,
    CMD_MRW     = 5'd9,
    CMD_MRR     = 5'd10,
    CMD_SRE     = 5'd11,
    CMD_SRX     = 5'd12,
    CMD_PDE     = 5'd13,
    CMD_PDX     = 5'd14,
    CMD_ZQSTART = 5'd15,
    CMD_ZQLATCH = 5'd16
  } cmd_e;

  // One command slot of the DFI-style bus, placed in its first phase
  typedef struct packed {
    cmd_e                   cmd;
    logic [MAX_RANKS-1:0]   cs;
    logic [BANK_W-1:0]      bank;
    logic [ROW_W-1:0]       row;
    logic [COL_W-1:0]       col;
    logic                   bl32;
    logic [MR_ADDR_W-1:0]   mr_addr;
    logic [MR_DATA_W-1:0]   mr_data;
  } dfi_cmd_t;

  // A command chosen by the scheduler, with the phase it starts in
  typedef struct packed {
    logic               valid;
    logic [PHASE_W-1:0] phase;
    dfi_cmd_t           cmd;
  } issue_t;

  // An issue slot decoded for the timing counters. The chip selects are
  // clear when the slot is empty, and the bank, the phase and the phase with
  // the burst length (BL16 phases first, MRR as BL16) are one-hot.
  typedef struct packed {
    logic [MAX_RANKS-1:0]    cs;
    logic [NUM_BANKS-1:0]    bank;
    logic [NUM_PHASES-1:0]   phase;
    logic [2*NUM_PHASES-1:0] burst;
    logic                 act;
    logic                 rd;
    logic                 wr;
    logic                 pre;
    logic                 prea;
    logic                 refab;
    logic                 refpb;
    logic                 mrw;
    logic                 mrr;
    logic                 sre;
    logic                 srx;
    logic                 pde;
    logic                 pdx;
    logic                 zqstart;
    logic                 zqlatch;
  } issue_decode_t;

  function automatic issue_decode_t decode_issue(issue_t issue);
    issue_decode_t decode;
    decode.cs = issue.valid ? issue.cmd.cs : '0;
    decode.bank = NUM_BANKS'(1) << issue.cmd.bank;
    decode.phase = NUM_PHASES'(1) << issue.phase;
    decode.burst = (2 * NUM_PHASES)'(1)
        << {issue.cmd.bl32 && (issue.cmd.cmd != CMD_MRR), issue.phase};
    decode.act = (issue.cmd.cmd == CMD_ACT);
    decode.rd = (issue.cmd.cmd == CMD_RD);
    decode.wr = (issue.cmd.cmd == CMD_WR) || (issue.cmd.cmd == CMD_MWR);
    decode.pre = (issue.cmd.cmd == CMD_PRE);
    decode.prea = (issue.cmd.cmd == CMD_PREA);
    decode.refab = (issue.cmd.cmd == CMD_REFAB);
    decode.refpb = (issue.cmd.cmd == CMD_REFPB);
    decode.mrw = (issue.cmd.cmd == CMD_MRW);
    decode.mrr = (issue.cmd.cmd == CMD_MRR);
    decode.sre = (issue.cmd.cmd == CMD_SRE);
    decode.srx = (issue.cmd.cmd == CMD_SRX);
    decode.pde = (issue.cmd.cmd == CMD_PDE);
    decode.pdx = (issue.cmd.cmd == CMD_PDX);
    decode.zqstart = (issue.cmd.cmd == CMD_ZQSTART);
    decode.zqlatch = (issue.cmd.cmd == CMD_ZQLATCH);
    return decode;
  endfunction

  // CA bus occupancy in tCK
  function automatic int unsigned ca_length(cmd_e cmd);
    case (cmd)
      CMD_ACT, CMD_RD, CMD_WR, CMD_MWR, CMD_MRW, CMD_MRR, CMD_ZQSTART, CMD_ZQLATCH: return 4;
      CMD_NOP: return 0;
      default: return 2;
    endcase
  endfunction

  // Timing widths, in tCK
  localparam int T_RCD_W = 6;
  localparam int T_RP_W = 6;
  localparam int T_RAS_W = 7;
  localparam int T_RC_W = 7;
  localparam int T_RRD_W = 5;
  localparam int T_FAW_W = 7;
  localparam int T_CCD_W = 4;
  localparam int T_CCDMW_W = 6;
  localparam int T_RTP_W = 5;
  localparam int T_WR_W = 7;
  localparam int T_WTR_W = 6;
  localparam int T_RTW_W = 6;
  localparam int T_RANK_W = 6;
  localparam int T_RFCAB_W = 9;
  localparam int T_RFCPB_W = 8;
  localparam int T_PBR2PBR_W = 7;
  localparam int T_XP_W = 5;
  localparam int T_CKE_W = 5;
  localparam int T_XSR_W = 9;
  localparam int T_SR_W = 5;
  localparam int T_MRW_W = 5;
  localparam int T_MRD_W = 5;
  localparam int T_MRR_W = 4;
  localparam int T_ZQCAL_W = 11;
  localparam int T_ZQLAT_W = 6;
  localparam int T_PPD_W = 3;
  localparam int T_WRDATA_W = 6;
  localparam int T_RDDATA_W = 7;

  // Smallest encodable value of every timing field
  localparam int T_MIN = 4;

  // One operating point's timing set. Column-command spacings hold the
  // BL16 value, and the timing unit adds 8 tCK after a BL32 command.
  typedef struct packed {
    logic [T_RCD_W-1:0]     rcd;
    logic [T_RP_W-1:0]      rppb;
    logic [T_RP_W-1:0]      rpab;
    logic [T_RAS_W-1:0]     ras;
    logic [T_RC_W-1:0]      rc;
    logic [T_RRD_W-1:0]     rrd;
    logic [T_FAW_W-1:0]     faw;
    logic [T_CCD_W-1:0]     ccd;
    logic [T_CCDMW_W-1:0]   ccdmw;
    logic [T_RTP_W-1:0]     rtp;
    logic [T_WR_W-1:0]      wr;
    logic [T_WTR_W-1:0]     wtr;
    logic [T_RTW_W-1:0]     rtw;
    logic [T_RANK_W-1:0]    rd_rd_rank;
    logic [T_RANK_W-1:0]    wr_wr_rank;
    logic [T_RANK_W-1:0]    wr_rd_rank;
    logic [T_RANK_W-1:0]    rd_wr_rank;
    logic [T_RFCAB_W-1:0]   rfcab;
    logic [T_RFCPB_W-1:0]   rfcpb;
    logic [T_PBR2PBR_W-1:0] pbr2pbr;
    logic [T_XP_W-1:0]      xp;
    logic [T_CKE_W-1:0]     cke;
    logic [T_XSR_W-1:0]     xsr;
    logic [T_SR_W-1:0]      sr;
    logic [T_MRW_W-1:0]     mrw;
    logic [T_MRD_W-1:0]     mrd;
    logic [T_MRR_W-1:0]     mrr;
    logic [T_ZQCAL_W-1:0]   zqcal;
    logic [T_ZQLAT_W-1:0]   zqlat;
    logic [T_PPD_W-1:0]     ppd;
    logic [T_WRDATA_W-1:0]  wrdata;
    logic [T_RDDATA_W-1:0]  rddata;
  } timing_t;

  // Nominal 8 Gb set at 320 MHz (tCK 0.78 ns), the reset value of every point
  localparam timing_t TIMING_DEFAULT = '{
    rcd:        6'd23,
    rppb:       6'd23,
    rpab:       6'd27,
    ras:        7'd54,
    rc:         7'd77,
    rrd:        5'd13,
    faw:        7'd52,
    ccd:        4'd8,
    ccdmw:      6'd32,
    rtp:        5'd10,
    wr:         7'd44,
    wtr:        6'd34,
    rtw:        6'd26,
    rd_rd_rank: 6'd12,
    wr_wr_rank: 6'd12,
    wr_rd_rank: 6'd22,
    rd_wr_rank: 6'd26,
    rfcab:      9'd359,
    rfcpb:      8'd180,
    pbr2pbr:    7'd116,
    xp:         5'd10,
    cke:        5'd10,
    xsr:        9'd369,
    sr:         5'd20,
    mrw:        5'd13,
    mrd:        5'd18,
    mrr:        4'd8,
    zqcal:      11'd1280,
    zqlat:      6'd39,
    ppd:        3'd4,
    wrdata:     6'd12,
    rddata:     7'd40
  };

  // Legality for the coming cycle: bit q set means legal in phase q
  typedef logic [NUM_PHASES-1:0] phase_mask_t;

  typedef struct packed {
    phase_mask_t act;
    phase_mask_t rd16;
    phase_mask_t rd32;
    phase_mask_t wr16;
    phase_mask_t wr32;
    phase_mask_t mwr;
    phase_mask_t pre;
    phase_mask_t refpb;
  } bank_legal_t;

  typedef struct packed {
    bank_legal_t [NUM_BANKS-1:0] bank;
    phase_mask_t                 prea;
    phase_mask_t                 refab;
    phase_mask_t                 mrw;
    phase_mask_t                 mrr;
    phase_mask_t                 sre;
    phase_mask_t                 srx;
    phase_mask_t                 pde;
    phase_mask_t                 pdx;
    phase_mask_t                 zqstart;
    phase_mask_t                 zqlatch;
  } rank_legal_t;

  // Address map
  typedef enum logic [1:0] {
    DENSITY_4GB  = 2'd0,
    DENSITY_8GB  = 2'd1,
    DENSITY_16GB = 2'd2
  } density_e;

  localparam int AMAP_POS_W = 6;

  // Column bits above the 32-byte offset are col[9:4]. The lowest
  // col_low_bits of them sit at byte address bit 5 upward and the rest at
  // col_high_pos upward. Every other field is one contiguous group.
  typedef struct packed {
    density_e              density;
    logic                  two_ranks;
    logic                  two_channels;
    logic [2:0]            col_low_bits;
    logic [AMAP_POS_W-1:0] col_high_pos;
    logic [AMAP_POS_W-1:0] chan_pos;
    logic [AMAP_POS_W-1:0] bank_pos;
    logic [AMAP_POS_W-1:0] rank_pos;
    logic [AMAP_POS_W-1:0] row_pos;
    logic                  bank_hash;
  } addr_map_t;

  function automatic int unsigned row_bits(density_e density);
    case (density)
      DENSITY_4GB: return 15;
      DENSITY_8GB: return 16;
      default: return 17;
    endcase
  endfunction

  // Row above rank above bank above channel above column
  function automatic addr_map_t default_addr_map(int num_channels, int num_ranks);
    addr_map_t amap;
    amap.density = DENSITY_8GB;
    amap.two_channels = (num_channels > 1);
    amap.two_ranks = (num_ranks > 1);
    amap.col_low_bits = 3'd6;
    amap.col_high_pos = AMAP_POS_W'(11);
    amap.chan_pos = AMAP_POS_W'(11);
    amap.bank_pos = AMAP_POS_W'(11 + (num_channels > 1 ? 1 : 0));
    amap.rank_pos = AMAP_POS_W'(14 + (num_channels > 1 ? 1 : 0));
    amap.row_pos = AMAP_POS_W'(14 + (num_channels > 1 ? 1 : 0) + (num_ranks > 1 ? 1 : 0));
    amap.bank_hash = 1'b0;
    return amap;
  endfunction

  // Address map as bit selects on a piece address
  localparam int PIECE_OFFSET_BITS = 5;
  localparam int SELECT_POS_W = AMAP_POS_W + 1;

  typedef logic [PIECE_ADDR_W-1:0] piece_select_t;

  typedef struct packed {
    piece_select_t [BANK_W-1:0] bank;
    piece_select_t [BANK_W-1:0] hash;
    piece_select_t              rank;
  } bank_select_t;

  // Select the piece address bits that land at byte address bit pos
  function automatic piece_select_t select_at(logic [SELECT_POS_W-1:0] pos, logic enable);
    piece_select_t select;
    for (int j = 0; j < PIECE_ADDR_W; j++) begin
      select[j] = enable && (pos == SELECT_POS_W'(j + PIECE_OFFSET_BITS));
    end
    return select;
  endfunction

  // Select the piece address bits at byte address bit pos and above
  function automatic piece_select_t select_from(logic [SELECT_POS_W-1:0] pos, logic enable);
    piece_select_t select;
    for (int j = 0; j < PIECE_ADDR_W; j++) begin
      select[j] = enable && (SELECT_POS_W'(j + PIECE_OFFSET_BITS) >= pos);
    end
    return select;
  endfunction

  function automatic bank_select_t bank_selects(addr_map_t amap, logic two_ranks);
    bank_select_t selects;
    for (int i = 0; i < BANK_W; i++) begin
      selects.bank[i] = select_at(SELECT_POS_W'(amap.bank_pos) + SELECT_POS_W'(i), 1'b1);
      selects.hash[i] = select_at(SELECT_POS_W'(amap.row_pos) + SELECT_POS_W'(i), amap.bank_hash);
    end
    selects.rank = select_at(SELECT_POS_W'(amap.rank_pos), two_ranks);
    return selects;
  endfunction

  // Gather a bank-wide field, one select per bit
  function automatic logic [BANK_W-1:0] gather_field(piece_select_t [BANK_W-1:0] selects,
                                                     logic [PIECE_ADDR_W-1:0] addr);
    logic [BANK_W-1:0] field;
    for (int i = 0; i < BANK_W; i++) begin
      field[i] = |(addr & selects[i]);
    end
    return field;
  endfunction

  function automatic logic [BANK_W-1:0] select_bank(bank_select_t selects,
                                                    logic [PIECE_ADDR_W-1:0] addr);
    return gather_field(selects.bank, addr) ^ gather_field(selects.hash, addr);
  endfunction

  function automatic logic [RANK_W-1:0] select_rank(bank_select_t selects,
                                                    logic [PIECE_ADDR_W-1:0] addr);
    return RANK_W'(|(addr & selects.rank));
  endfunction

  // Queue, scheduler and arbiter settings
  typedef struct packed {
    logic [2:0]                  rt_reserved;
    logic [QIDX_W:0]             wr_high_wm;
    logic [QIDX_W:0]             wr_low_wm;
    logic [7:0]                  page_idle;
    logic [7:0]                  age_limit;
    logic [MAX_PORTS-1:0][3:0]   qos_weight;
    logic [9:0]                  starve_limit;
  } ctrl_cfg_t;

  localparam ctrl_cfg_t CTRL_CFG_DEFAULT = '{
    rt_reserved:  3'd2,
    wr_high_wm:   4'd5,
    wr_low_wm:    4'd1,
    page_idle:    8'd16,
    age_limit:    8'd128,
    qos_weight:   {4'd1, 4'd1, 4'd1, 4'd1},
    starve_limit: 10'd256
  };

  // A 32- or 64-byte piece of a burst, from port through arbiter to queue
  typedef struct packed {
    logic                    write;
    logic                    len64;
    logic                    audio;
    logic [PORT_W-1:0]       port;
    logic [PIECE_ADDR_W-1:0] addr;
    logic [RSLOT_W-1:0]      rslot;
    logic [1:0]              half_full;
    logic                    urgent;
  } piece_t;

  // A piece as admitted, with its write data slot
  typedef struct packed {
    piece_t             piece;
    logic [WSLOT_W-1:0] wslot;
  } admit_t;

  // A queue entry as the scheduler sees it
  typedef struct packed {
    logic                    write;
    logic                    len64;
    logic                    audio;
    logic [PORT_W-1:0]       port;
    logic [PIECE_ADDR_W-1:0] addr;
    logic [RANK_W-1:0]       rank;
    logic [BANK_W-1:0]       bank;
    logic [ROW_W-1:0]        row;
    logic [COL_W-1:0]        col;
    logic [RSLOT_W-1:0]      rslot;
    logic [WSLOT_W-1:0]      wslot;
    logic [1:0]              half_full;
    logic                    fwd;
    logic                    urgent;
  } q_entry_t;

  // Write data beat from a port
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } wbeat_t;

  // Write data beat into the channel's write data buffer
  typedef struct packed {
    logic                  valid;
    logic [WSLOT_W-1:0]    wslot;
    logic [BEAT_W-1:0]     beat;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } wdb_write_t;

  // Column operation handed to the datapath in the decision cycle
  typedef enum logic [2:0] {
    DP_NONE = 3'd0,
    DP_RD   = 3'd1,
    DP_WR   = 3'd2,
    DP_MWR  = 3'd3,
    DP_FWD  = 3'd4,
    DP_MRR  = 3'd5
  } dp_op_e;

  typedef struct packed {
    dp_op_e             op;
    logic [PHASE_W-1:0] phase;
    logic               bl32;
    logic               half;
    logic [WSLOT_W-1:0] wslot;
    logic [PORT_W-1:0]  port;
    logic [RSLOT_W-1:0] rslot;
    logic               last;
    logic [RANK_W-1:0]  rank;
  } dp_cmd_t;

  // Read data beat returned to a port's read buffer
  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic [RSLOT_W-1:0]    rslot;
    logic [BEAT_W-1:0]     beat;
    logic [AXI_DATA_W-1:0] data;
  } rret_t;

  // Maintenance requests into the scheduler, lowest priority first
  typedef enum logic [2:0] {
    MPRI_ENTRY      = 3'd0,
    MPRI_BACKGROUND = 3'd1,
    MPRI_POSTPONED  = 3'd2,
    MPRI_DRAIN      = 3'd3,
    MPRI_EXIT       = 3'd4,
    MPRI_LIMIT      = 3'd5,
    MPRI_WINDOW     = 3'd6,
    MPRI_HOLD       = 3'd7
  } maint_prio_e;

  typedef enum int {
    MAINT_REFRESH = 0,
    MAINT_POWER   = 1,
    MAINT_FREQ    = 2,
    MAINT_INIT    = 3
  } maint_source_e;
  localparam int NUM_MAINT = 4;

  typedef struct packed {
    logic                 valid;
    cmd_e                 cmd;
    logic [MAX_RANKS-1:0] cs;
    logic [BANK_W-1:0]    bank;
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;
    maint_prio_e          prio;
  } maint_req_t;

  // Channel state reported to the maintenance units
  typedef struct packed {
    logic                 wdata_empty;
    logic                 queue_empty;
    logic                 audio_queued;
    logic                 inflight_empty;
    logic                 wdb_empty;
    logic [MAX_RANKS-1:0] banks_closed;
  } chan_status_t;

  // MRR readout
  typedef struct packed {
    logic                 valid;
    logic [RANK_W-1:0]    rank;
    logic [MR_DATA_W-1:0] data;
  } mrr_data_t;

endpackage
