// AXI port unit test environment

`timescale 1ns / 1ps

module tb_axi_port_env #(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RANKS = 1,
  parameter bit AUDIO = 1'b0
);
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_cfg_pkg::*;

  localparam int PORT_ID = AUDIO ? RT_PORT : 1;
  localparam int RD_SLOTS = AUDIO ? RT_RBUF_SLOTS : BE_RBUF_SLOTS;
  localparam int QUEUE_ENTRIES = QUEUE_DEPTH;
  localparam int RT_RESERVED = 2;
  localparam int BIG_BURST = 4;
  localparam logic [127:0] POISON = 128'h0bad_f00d_dead_beef_5a5a_c3c3_0f0f_9669;

  // Expected piece, from the splitting rules
  typedef struct {
    logic [PIECE_ADDR_W-1:0] addr;
    logic                    len64;
    int                      chan;
    logic [1:0]              half_full;
    logic [3:0][127:0]       data;
    logic [3:0][15:0]        strb;
    int                      burst_pieces;
    int                      slot;
    int                      burst;
    int                      hold;
  } exp_piece_t;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    axi_resp_e             resp;
    logic                  last;
    int                    burst;
    int                    pieces;
    int                    w_start;
    int                    w_end;
  } exp_r_t;

  typedef struct {
    int                    cycle;
    logic [127:0]          data;
    logic [15:0]           strb;
  } exp_wbeat_t;

  // A burst in flight for the completion statistics
  typedef struct {
    int                    cycle;
    int                    bytes;
  } exp_stat_t;

  // An error event of a refused burst
  typedef struct {
    axi_resp_e             resp;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ID_W-1:0]   id;
  } exp_err_t;

  typedef struct {
    int                    ready_at;
    logic [RSLOT_W-1:0]    rslot;
    logic [PIECE_ADDR_W-1:0] addr;
    logic                  len64;
    int                    next_row;
  } ret_t;

  // Bank of an audio piece, reported from the cycle after its address
  // handshake until two cycles after its take
  typedef logic [NUM_CHANNELS-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] bank_set_t;

  typedef struct {
    int                    chan;
    int                    rank;
    int                    bank;
    int                    accepted;
    int                    released;
    bank_set_t             span;
  } held_t;

  // Clock and reset
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  int   cycle = 0;

  always #1.5625 i_clk = ~i_clk;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  // DUT ports
  addr_map_t                               amap;
  logic                                    fail;
  logic                                    aw_valid;
  logic                                    aw_ready;
  axi_ax_t                                 aw;
  logic                                    w_valid;
  logic                                    w_ready;
  axi_w_t                                  w;
  logic                                    b_valid;
  logic                                    b_ready;
  axi_b_t                                  b;
  logic                                    ar_valid;
  logic                                    ar_ready;
  axi_ax_t                                 ar;
  logic                                    r_valid;
  logic                                    r_ready;
  axi_r_t                                  r;
  logic     [NUM_CHANNELS-1:0]             piece_valid;
  piece_t   [NUM_CHANNELS-1:0]             piece;
  logic     [NUM_CHANNELS-1:0]             piece_take;
  logic                                    wbeat_valid;
  wbeat_t                                  wbeat;
  rret_t    [NUM_CHANNELS-1:0]             rret;
  logic     [NUM_CHANNELS-1:0][QIDX_W:0]   rt_space;
  logic     [NUM_CHANNELS-1:0]             audio_pending;
  logic     [NUM_CHANNELS-1:0]             audio_wake;
  logic     [NUM_CHANNELS-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] audio_banks;
  port_stat_t                              stat;
  err_event_t                              err_decerr;
  err_event_t                              err_slverr;

  bsl_axi_port #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_RANKS   (NUM_RANKS),
    .PORT_ID     (PORT_ID),
    .AUDIO       (AUDIO)
  ) u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_amap         (amap),
    .i_fail         (fail),
    .i_hold_accept  (1'b0),
    .i_aw_valid     (aw_valid),
    .o_aw_ready     (aw_ready),
    .i_aw           (aw),
    .i_w_valid      (w_valid),
    .o_w_ready      (w_ready),
    .i_w            (w),
    .o_b_valid      (b_valid),
    .i_b_ready      (b_ready),
    .o_b            (b),
    .i_ar_valid     (ar_valid),
    .o_ar_ready     (ar_ready),
    .i_ar           (ar),
    .o_r_valid      (r_valid),
    .i_r_ready      (r_ready),
    .o_r            (r),
    .o_piece_valid  (piece_valid),
    .o_piece        (piece),
    .i_piece_take   (piece_take),
    .o_wbeat_valid  (wbeat_valid),
    .o_wbeat        (wbeat),
    .i_rret         (rret),
    .i_rt_space     (rt_space),
    .o_audio_pending(audio_pending),
    .o_audio_wake   (audio_wake),
    .o_audio_banks  (audio_banks),
    .o_stat         (stat),
    .o_err_decerr   (err_decerr),
    .o_err_slverr   (err_slverr)
  );

  // Settings from plusargs
  string test_name = "axi_port";
  string mode = "random";
  int    num_bursts = 400;
  int    error_pct = 0;
  int    rready_pct = 80;
  int    take_pct = 70;
  int    valid_pct = 70;
  int    return_pct = 80;
  int    return_min = 2;
  int    return_max = 30;
  int    retire_max = 40;
  int    be_pct = 60;
  int    r_first = -1;
  int    r_last = -1;
  int    w_first = -1;
  int    w_last = -1;
  int    w_count = 0;
  int    errors = 0;
  bit    verbose = 1'b0;
  int    bready_pct = 80;

  // Fatal error: the cycle whose handshakes first see the failure, whether the
  // channel keeps returning data after it, and a W stop for mid-burst cases
  int    fail_cycle = -1;
  bit    fail_live = 1'b0;
  int    w_limit = -1;
  bit    hold_writes = 1'b0;
  int    w_queued = 0;
  int    w_count_prev = 0;
  int    rd_beats_queued = 0;
  int    r_shown = 0;
  bit    r_waiting = 1'b0;
  int    b_shown = 0;
  bit    b_waiting = 1'b0;

  // Write data by AW order, kept apart from the W queue that the driver pops
  typedef axi_w_t beat_list_t[$];
  beat_list_t aw_data[$];

  function automatic beat_list_t aw_data_front();
    return aw_data[0];
  endfunction

  // Traffic state
  axi_ax_t       ar_todo[$];
  axi_ax_t       aw_todo[$];
  axi_w_t        w_todo[$];
  int            aw_w_end[$];
  exp_r_t        exp_r[$];
  exp_r_t        exp_b[$];
  exp_piece_t    exp_rd[NUM_CHANNELS][$];
  exp_piece_t    exp_wr[$];
  exp_wbeat_t    exp_wbeat[$];
  ret_t          ret_q[NUM_CHANNELS][$];
  int            rd_slot_count[NUM_CHANNELS];
  int            write_bursts = 0;
  int            wr_taken[int];
  int            wr_stream_end[int];
  int            pieces_taken = 0;
  int            r_beats = 0;
  int            b_count = 0;
  int            rready_hold = 0;
  bit            in_reset = 1'b1;
  exp_stat_t     rd_stat_q[$];
  exp_stat_t     wr_stat_q[$];
  exp_err_t      rd_err_q[$];
  exp_err_t      wr_err_q[$];
  int            stats_seen = 0;
  int            events_seen = 0;
  int            refused = 0;
  int            saturated = 0;

  // Queue model for the real-time port
  int            q_free[NUM_CHANNELS];
  int            admit_inflight[NUM_CHANNELS];
  int            retire_at[NUM_CHANNELS][$];
  int            be_takes[NUM_CHANNELS];
  int            audio_waits = 0;

  // Banks of audio pieces held in the port
  held_t         held[int];
  int            next_hold = 0;
  int            banks_checked = 0;
  int            refused_open = 0;

  function automatic void fail_check(string what);
    $error("%0t: %s", $time, what);
    errors++;
  endfunction

  // The port shows the failure from the cycle after i_fail is first sampled
  function automatic bit failed_at(int when);
    return fail_cycle >= 0 && when > fail_cycle;
  endfunction

  // Read data of a 16-byte row
  function automatic logic [127:0] row_data(logic [AXI_ADDR_W-1:0] row_addr);
    logic [127:0] value;
    logic [31:0]  seed;
    seed = 32'(row_addr >> 4) * 32'h9e37_79b1 ^ 32'h5bd1_e995;
    for (int i = 0; i < 4; i++) begin
      seed = seed * 32'h0101_0193 + 32'(i) + 32'h7f4a_7c15;
      value[32*i+:32] = seed ^ 32'(row_addr);
    end
    return value;
  endfunction

  function automatic int channel_of(logic [AXI_ADDR_W-1:0] addr);
    if (NUM_CHANNELS > 1 && amap.two_channels) begin
      return int'(addr[amap.chan_pos]);
    end
    return 0;
  endfunction

  function automatic int rank_of(logic [AXI_ADDR_W-1:0] addr);
    if (NUM_RANKS > 1 && amap.two_ranks) begin
      return int'(addr[amap.rank_pos]);
    end
    return 0;
  endfunction

  function automatic int bank_of(logic [AXI_ADDR_W-1:0] addr);
    int bank;
    bank = int'((addr >> amap.bank_pos) & 7);
    if (amap.bank_hash) begin
      bank = bank ^ int'((addr >> amap.row_pos) & 7);
    end
    return bank;
  endfunction

  // Banks that the port may mark for a burst before it is cut into pieces:
  // those of the bytes it covers on every channel and rank it covers, and
  // every bank when the bytes cross a group above the bank field or differ in
  // the hashed row bits
  function automatic bank_set_t span_of(axi_ax_t ax);
    bank_set_t             span;
    longint unsigned       addrs[$];
    logic [AXI_ADDR_W-1:0] lo;
    logic [AXI_ADDR_W-1:0] hi;
    logic [AXI_ADDR_W-1:0] differ;
    logic [1:0]            chans;
    logic [MAX_RANKS-1:0]  ranks;
    logic [NUM_BANKS-1:0]  banks;
    span = '0;
    chans = '0;
    ranks = '0;
    banks = '0;
    beat_addresses(ax, addrs);
    lo = '1;
    hi = '0;
    foreach (addrs[i]) begin
      logic [AXI_ADDR_W-1:0] first;
      logic [AXI_ADDR_W-1:0] last;
      first = AXI_ADDR_W'(addrs[i]) & ~AXI_ADDR_W'((1 << ax.size) - 1);
      last = first + AXI_ADDR_W'((1 << ax.size) - 1);
      if (first < lo) lo = first;
      if (last > hi) hi = last;
      chans[channel_of(first)] = 1'b1;
      chans[channel_of(last)] = 1'b1;
      ranks[rank_of(first)] = 1'b1;
      ranks[rank_of(last)] = 1'b1;
      banks[bank_of(first)] = 1'b1;
      banks[bank_of(last)] = 1'b1;
    end
    differ = lo ^ hi;
    if (((differ >> (amap.bank_pos + BANK_W)) != '0) ||
        (amap.bank_hash && ((differ >> amap.row_pos) & 7) != '0)) begin
      banks = '1;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (chans[c] && ranks[r]) span[c][r] = banks;
      end
    end
    return span;
  endfunction

  // Note the bank of every piece of an accepted audio burst
  function automatic void hold_pieces(axi_ax_t ax, ref exp_piece_t pieces[$]);
    bank_set_t span;
    if (!AUDIO) return;
    span = span_of(ax);
    foreach (pieces[p]) begin
      held_t h;
      logic [AXI_ADDR_W-1:0] byte_addr;
      byte_addr = AXI_ADDR_W'(pieces[p].addr) << 5;
      h.chan = pieces[p].chan;
      h.rank = rank_of(byte_addr);
      h.bank = bank_of(byte_addr);
      h.accepted = cycle;
      h.released = -1;
      h.span = span;
      held[next_hold] = h;
      pieces[p].hold = next_hold;
      next_hold++;
    end
  endfunction

  // Release a taken piece two cycles on, when its entry is in the queue
  function automatic void release_piece(exp_piece_t e);
    if (AUDIO && held.exists(e.hold)) begin
      held[e.hold].released = cycle + 2;
    end
  endfunction

  function automatic int capacity_bits();
    return 14 + row_bits(amap.density) + int'(amap.two_ranks) +
           int'(NUM_CHANNELS > 1 && amap.two_channels);
  endfunction

  // Response of a burst by the error rules
  function automatic axi_resp_e burst_resp(axi_ax_t ax);
    longint unsigned aligned;
    longint unsigned bytes;
    if (fail_cycle >= 0 && cycle >= fail_cycle) return RESP_SLVERR;
    if (capacity_bits() < AXI_ADDR_W && (ax.addr >> capacity_bits()) != 0) return RESP_DECERR;
    if (ax.size > 4 || ax.burst == BURST_RSVD) return RESP_SLVERR;
    if (ax.burst == BURST_WRAP && !(ax.len inside {1, 3, 7, 15})) return RESP_SLVERR;
    aligned = ax.addr & ~((64'd1 << ax.size) - 1);
    bytes = (longint'(ax.len) + 1) << ax.size;
    if (ax.burst == BURST_INCR && (aligned % 4096) + bytes > 4096) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  // Statistics and error event of an accepted burst
  function automatic exp_stat_t stat_of(axi_ax_t ax);
    exp_stat_t e;
    longint unsigned bytes;
    bytes = (longint'(ax.len) + 1) << ax.size;
    e.cycle = cycle;
    e.bytes = (bytes > 8191) ? 8191 : int'(bytes);
    return e;
  endfunction

  function automatic exp_err_t err_of(axi_ax_t ax, axi_resp_e resp);
    exp_err_t e;
    e.resp = resp;
    e.addr = (ax.burst == BURST_WRAP) ? ax.addr & ~AXI_ADDR_W'((1 << ax.size) - 1) : ax.addr;
    e.id = ax.id;
    return e;
  endfunction

  // Address of every beat
  function automatic void beat_addresses(axi_ax_t ax, ref longint unsigned addrs[$]);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned base;
    addrs.delete();
    bytes = 64'd1 << ax.size;
    aligned = ax.addr & ~(bytes - 1);
    total = (longint'(ax.len) + 1) * bytes;
    base = aligned & ~(total - 1);
    for (int i = 0; i <= int'(ax.len); i++) begin
      case (ax.burst)
        BURST_FIXED: addrs.push_back(ax.addr);
        BURST_WRAP: addrs.push_back(base + ((aligned - base + i * bytes) % total));
        default: addrs.push_back(i == 0 ? ax.addr : aligned + i * bytes);
      endcase
    end
  endfunction

  function automatic logic [15:0] lanes_of(longint unsigned addr, int size);
    logic [15:0] lanes;
    int first;
    int limit;
    first = int'(addr % 16);
    limit = int'((addr % 16) & ~((1 << size) - 1)) + (1 << size);
    for (int i = 0; i < 16; i++) begin
      lanes[i] = (i >= first) && (i < limit);
    end
    return lanes;
  endfunction

  // Pieces of a burst, in beat order
  function automatic void make_pieces(axi_ax_t ax, axi_w_t beats[$], bit write,
                                      ref exp_piece_t pieces[$]);
    longint unsigned addrs[$];
    int              seg_first;
    longint unsigned bytes;
    bytes = 64'd1 << ax.size;
    pieces.delete();
    beat_addresses(ax, addrs);
    seg_first = 0;

    // A FIXED read reads its one address once
    if (!write && ax.burst == BURST_FIXED) begin
      add_piece(ax, beats, write, addrs, 0, 0, addrs[0] / 32, 1'b0, 0, 3, pieces);
      pieces[0].burst_pieces = 1;
      return;
    end

    for (int i = 0; i <= addrs.size(); i++) begin
      bit cut;
      if (i == addrs.size()) begin
        cut = 1'b1;
      end else if (i == 0) begin
        cut = 1'b0;
      end else begin
        cut = (ax.burst == BURST_FIXED) || (addrs[i] / 64 != addrs[i-1] / 64) ||
              (addrs[i] != (addrs[i-1] & ~(bytes - 1)) + bytes);
      end
      if (cut) begin
        longint unsigned lo;
        longint unsigned hi;
        lo = addrs[seg_first];
        hi = (addrs[i-1] & ~(bytes - 1)) + bytes - 1;
        if ((lo % 64 == 0 && hi % 64 == 63) ||
            (!write && ax.burst == BURST_INCR && (lo / 32) % 2 == 0 && (hi / 32) % 2 == 1)) begin
          add_piece(ax, beats, write, addrs, seg_first, i - 1, lo / 64 * 2, 1'b1, 0, 3,
                    pieces);
        end else begin
          for (int h = int'((lo / 32) % 2); h <= int'((hi / 32) % 2); h++) begin
            add_piece(ax, beats, write, addrs, seg_first, i - 1, lo / 64 * 2 + h, 1'b0,
                      2 * h, 2 * h + 1, pieces);
          end
        end
        seg_first = i;
      end
    end
    foreach (pieces[p]) begin
      pieces[p].burst_pieces = pieces.size();
    end
  endfunction

  function automatic void add_piece(axi_ax_t ax, axi_w_t beats[$], bit write,
                                    longint unsigned addrs[$], int first, int last,
                                    longint unsigned piece_addr, bit len64, int row_lo,
                                    int row_hi, ref exp_piece_t pieces[$]);
    exp_piece_t p;
    p.addr = PIECE_ADDR_W'(piece_addr);
    p.len64 = len64;
    p.chan = channel_of(AXI_ADDR_W'(piece_addr * 32));
    p.data = '0;
    p.strb = '0;
    p.half_full = '0;
    p.slot = 0;
    if (write) begin
      for (int k = first; k <= last; k++) begin
        int row;
        logic [15:0] lanes;
        row = int'((addrs[k] / 16) % 4);
        if (row < row_lo || row > row_hi) continue;
        lanes = lanes_of(addrs[k], int'(ax.size)) & beats[k].strb;
        for (int byte_idx = 0; byte_idx < 16; byte_idx++) begin
          if (lanes[byte_idx]) begin
            p.data[row][8*byte_idx+:8] = beats[k].data[8*byte_idx+:8];
            p.strb[row][byte_idx] = 1'b1;
          end
        end
      end
      for (int h = 0; h < 2; h++) begin
        if (2 * h >= row_lo && 2 * h + 1 <= row_hi) begin
          p.half_full[h] = (&p.strb[2*h]) && (&p.strb[2*h+1]);
        end
      end
    end
    pieces.push_back(p);
  endfunction

  // Random legal or illegal burst
  function automatic axi_ax_t random_burst(bit allow_error);
    axi_ax_t ax;
    int      pick;
    longint unsigned room;
    ax = '0;
    ax.id = AXI_ID_W'($urandom);
    ax.lock = ($urandom_range(0, 9) == 0);
    ax.cache = 4'($urandom);
    ax.prot = 3'($urandom);
    ax.qos = 4'($urandom);
    ax.size = ($urandom_range(0, 2) == 0) ? 3'($urandom_range(0, 4)) : 3'd4;
    ax.addr = AXI_ADDR_W'({$urandom, $urandom}) & AXI_ADDR_W'((64'd1 << capacity_bits()) - 1);
    if ($urandom_range(0, 1) == 0) begin
      ax.addr = ax.addr & ~AXI_ADDR_W'((1 << ax.size) - 1);
    end
    if ($urandom_range(0, 3) == 0) begin
      ax.addr[5:0] = '0;
    end
    pick = $urandom_range(0, 99);
    if (pick < 60) begin
      ax.burst = BURST_INCR;
      case ($urandom_range(0, 9))
        0: ax.len = AXI_LEN_W'($urandom_range(0, 255));
        1, 2, 3: ax.len = AXI_LEN_W'($urandom_range(0, 63));
        default: ax.len = AXI_LEN_W'($urandom_range(0, 7));
      endcase
      room = (4096 - ((ax.addr & ~AXI_ADDR_W'((1 << ax.size) - 1)) % 4096)) >> ax.size;
      if (longint'(ax.len) + 1 > room) begin
        ax.len = AXI_LEN_W'(room - 1);
      end
    end else if (pick < 80) begin
      ax.burst = BURST_WRAP;
      ax.len = AXI_LEN_W'((2 << $urandom_range(0, 3)) - 1);
      ax.addr = ax.addr & ~AXI_ADDR_W'((1 << ax.size) - 1);
    end else begin
      ax.burst = BURST_FIXED;
      ax.len = AXI_LEN_W'(($urandom_range(0, 4) == 0) ? $urandom_range(0, 31) :
                          $urandom_range(0, 3));
    end
    if (allow_error && $urandom_range(0, 99) < error_pct) begin
      case ($urandom_range(0, 4))
        0: ax.addr = ax.addr | (AXI_ADDR_W'(1) << $urandom_range(capacity_bits(), AXI_ADDR_W - 1));
        1: begin
          ax.burst = BURST_WRAP;
          ax.len = AXI_LEN_W'($urandom_range(0, 1) ? 2 : $urandom_range(16, 255));
        end
        2: ax.burst = BURST_RSVD;
        3: begin
          ax.burst = BURST_INCR;
          ax.size = 3'd4;
          ax.addr[11:0] = 12'hff0 - 12'(16 * $urandom_range(0, 3));
          ax.len = AXI_LEN_W'($urandom_range(4, 40));
        end
        default: ax.size = 3'($urandom_range(5, 7));
      endcase
    end
    return ax;
  endfunction

  function automatic void random_write_data(axi_ax_t ax, ref axi_w_t beats[$]);
    beats.delete();
    for (int i = 0; i <= int'(ax.len); i++) begin
      axi_w_t beat;
      beat.data = {$urandom, $urandom, $urandom, $urandom};
      beat.strb = ($urandom_range(0, 3) == 0) ? 16'($urandom) : 16'hffff;
      beat.last = (i == int'(ax.len));
      beats.push_back(beat);
    end
  endfunction


  always @(negedge i_clk) begin
    if (in_reset) begin
      ar_valid <= 1'b0;
      aw_valid <= 1'b0;
      w_valid <= 1'b0;
    end else begin
      if (!ar_valid && ar_todo.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
        ar_valid <= 1'b1;
        ar <= ar_todo[0];
      end
      if (!aw_valid && aw_todo.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
        aw_valid <= 1'b1;
        aw <= aw_todo[0];
      end
      if (!w_valid && w_todo.size() > 0 && (w_limit < 0 || w_count < w_limit) &&
          $urandom_range(0, 99) < valid_pct + 15) begin
        w_valid <= 1'b1;
        w <= w_todo[0];
      end
    end
    if (rready_hold > 0) begin
      r_ready <= 1'b0;
    end else begin
      r_ready <= ($urandom_range(0, 99) < rready_pct);
    end
    b_ready <= ($urandom_range(0, 99) < bready_pct);
  end

  // Handshakes and checks on the rising edge
  always @(posedge i_clk) begin
    if (!in_reset) begin
      if (rready_hold > 0) begin
        rready_hold <= rready_hold - 1;
      end

      // Note the cycle in which each R beat and B was first shown
      if (r_valid && !r_waiting) r_shown = cycle;
      if (b_valid && !b_waiting) b_shown = cycle;
      r_waiting = r_valid && !r_ready;
      b_waiting = b_valid && !b_ready;
      w_count_prev = w_count;

      if (ar_valid && ar_ready) begin
        accept_read(ar);
        void'(ar_todo.pop_front());
        ar_valid <= 1'b0;
      end
      if (aw_valid && aw_ready) begin
        accept_write(aw);
        void'(aw_todo.pop_front());
        aw_valid <= 1'b0;
      end
      if (w_valid && w_ready) begin
        if (w_first < 0) w_first = cycle;
        w_last = cycle;
        w_count++;
        void'(w_todo.pop_front());
        w_valid <= 1'b0;
      end
      if (r_valid && r_ready) begin
        check_r();
      end
      if (b_valid && b_ready) begin
        check_b();
      end
      check_stat();
      check_events();
      check_banks();
      check_pieces();
      check_wbeat();
      check_audio();
    end else begin
      if (ar_ready || aw_ready || w_ready) begin
        fail_check("ready high in reset");
      end
    end
  end

  // Expected results of an accepted read
  task automatic accept_read(axi_ax_t ax);
    axi_resp_e       resp;
    longint unsigned addrs[$];
    exp_piece_t      pieces[$];
    axi_w_t          none[$];
    resp = burst_resp(ax);
    if (verbose) begin
      $display("%0d: AR id %0d addr %h len %0d size %0d burst %0d resp %0d", cycle, ax.id,
               ax.addr, ax.len, ax.size, ax.burst, resp);
    end
    rd_stat_q.push_back(stat_of(ax));
    if (resp != RESP_OKAY) begin
      rd_err_q.push_back(err_of(ax, resp));
      refused++;
      refused_open++;
    end
    beat_addresses(ax, addrs);
    for (int i = 0; i <= int'(ax.len); i++) begin
      exp_r_t e;
      e.id = ax.id;
      e.resp = resp;
      e.last = (i == int'(ax.len));
      e.data = (resp == RESP_OKAY) ? row_data(AXI_ADDR_W'(addrs[i] & ~64'd15)) : '0;
      exp_r.push_back(e);
    end
    if (resp == RESP_OKAY) begin
      make_pieces(ax, none, 1'b0, pieces);
      hold_pieces(ax, pieces);
      foreach (pieces[p]) begin
        pieces[p].slot = rd_slot_count[pieces[p].chan] % RD_SLOTS;
        rd_slot_count[pieces[p].chan]++;
        exp_rd[pieces[p].chan].push_back(pieces[p]);
      end
    end
  endtask

  // Expected results of an accepted write
  task automatic accept_write(axi_ax_t ax);
    axi_resp_e  resp;
    exp_piece_t pieces[$];
    exp_r_t     e;
    resp = burst_resp(ax);
    if (verbose) begin
      $display("%0d: AW id %0d addr %h len %0d size %0d burst %0d resp %0d", cycle, ax.id,
               ax.addr, ax.len, ax.size, ax.burst, resp);
    end
    wr_stat_q.push_back(stat_of(ax));
    if (resp != RESP_OKAY) begin
      wr_err_q.push_back(err_of(ax, resp));
      refused++;
      refused_open++;
    end
    e.id = ax.id;
    e.resp = resp;
    e.last = 1'b1;
    e.data = '0;
    e.burst = write_bursts;
    e.pieces = 0;
    e.w_end = aw_w_end.pop_front();
    e.w_start = e.w_end - int'(ax.len) - 1;
    if (resp == RESP_OKAY) begin
      make_pieces(ax, aw_data_front(), 1'b1, pieces);
      hold_pieces(ax, pieces);
      foreach (pieces[p]) begin
        pieces[p].burst = write_bursts;
        exp_wr.push_back(pieces[p]);
      end
      e.pieces = pieces.size();
    end
    exp_b.push_back(e);
    wr_taken[write_bursts] = 0;
    wr_stream_end[write_bursts] = 0;
    write_bursts++;
    void'(aw_data.pop_front());
  endtask

  // Latency of a burst completing now, saturated at 16 bits
  function automatic int latency_of(exp_stat_t e);
    return (cycle - e.cycle > 65535) ? 65535 : cycle - e.cycle;
  endfunction

  // Completion of each burst, with its latency and bytes
  task automatic check_stat();
    bit        rd_end;
    bit        wr_end;
    exp_stat_t e;
    rd_end = r_valid && r_ready && r.last;
    wr_end = b_valid && b_ready;
    if (stat.rd_done !== rd_end || stat.wr_done !== wr_end) begin
      fail_check($sformatf("stat done %0b %0b, expected %0b %0b", stat.rd_done, stat.wr_done,
                           rd_end, wr_end));
    end
    if (rd_end && rd_stat_q.size() > 0) begin
      e = rd_stat_q.pop_front();
      stats_seen++;
      if (int'(stat.rd_latency) != latency_of(e) || int'(stat.rd_bytes) != e.bytes) begin
        fail_check($sformatf("read stat latency %0d bytes %0d, expected %0d %0d",
                             stat.rd_latency, stat.rd_bytes, latency_of(e), e.bytes));
      end
      if (latency_of(e) == 65535) saturated++;
    end
    if (wr_end && wr_stat_q.size() > 0) begin
      e = wr_stat_q.pop_front();
      stats_seen++;
      if (int'(stat.wr_latency) != latency_of(e) || int'(stat.wr_bytes) != e.bytes) begin
        fail_check($sformatf("write stat latency %0d bytes %0d, expected %0d %0d",
                             stat.wr_latency, stat.wr_bytes, latency_of(e), e.bytes));
      end
    end
  endtask

  // Error events, in request order per direction
  task automatic check_events();
    err_event_t ev;
    axi_resp_e  resp;
    if (err_decerr.valid && err_slverr.valid) begin
      fail_check("two error events in one cycle");
    end
    if (!err_decerr.valid && !err_slverr.valid) return;
    ev = err_decerr.valid ? err_decerr : err_slverr;
    resp = err_decerr.valid ? RESP_DECERR : RESP_SLVERR;
    events_seen++;
    if (int'(ev.port) != PORT_ID || ev.info[7:AXI_ID_W] != '0) begin
      fail_check("error event port or info wrong");
    end
    if (rd_err_q.size() > 0 && rd_err_q[0].resp == resp && rd_err_q[0].addr == ev.addr &&
        rd_err_q[0].id == ev.info[AXI_ID_W-1:0]) begin
      void'(rd_err_q.pop_front());
    end else if (wr_err_q.size() > 0 && wr_err_q[0].resp == resp && wr_err_q[0].addr == ev.addr &&
                 wr_err_q[0].id == ev.info[AXI_ID_W-1:0]) begin
      void'(wr_err_q.pop_front());
    end else begin
      fail_check($sformatf("unexpected error event resp %0d addr %h id %0d", resp, ev.addr,
                           ev.info));
    end
  endtask

  task automatic check_r();
    exp_r_t e;
    if (exp_r.size() == 0) begin
      fail_check("R beat with no read outstanding");
      return;
    end
    e = exp_r.pop_front();
    if (e.last && e.resp != RESP_OKAY) refused_open--;
    r_beats++;
    if (r_first < 0) r_first = cycle;
    r_last = cycle;
    if (r.data === POISON) begin
      fail_check("R beat carries data returned after the failure");
    end

    // Every beat shown after the failure reached the port is SLVERR
    if (failed_at(r_shown)) begin
      e.resp = RESP_SLVERR;
    end
    if (r.id !== e.id || r.resp !== e.resp || r.last !== e.last ||
        (e.resp == RESP_OKAY && r.data !== e.data)) begin
      fail_check($sformatf({"R beat: got id %0d resp %0d last %0d data %h, ",
                            "expected id %0d resp %0d last %0d data %h"},
                           r.id, r.resp, r.last, r.data, e.id, e.resp, e.last, e.data));
    end
  endtask

  task automatic check_b();
    exp_r_t e;
    if (exp_b.size() == 0) begin
      fail_check("B with no write outstanding");
      return;
    end
    e = exp_b.pop_front();
    if (e.resp != RESP_OKAY) refused_open--;
    b_count++;
    if (failed_at(b_shown)) begin
      e.resp = RESP_SLVERR;
    end
    if (w_count_prev < e.w_end) begin
      fail_check($sformatf("B of write %0d before its last W beat", e.burst));
    end
    if (b.id !== e.id || b.resp !== e.resp) begin
      fail_check($sformatf("B: got id %0d resp %0d, expected id %0d resp %0d", b.id, b.resp,
                           e.id, e.resp));
    end
    // A failure may drop the pieces that were not taken
    if (fail_cycle < 0 && (wr_taken[e.burst] != e.pieces || wr_stream_end[e.burst] >= cycle)) begin
      fail_check($sformatf("B of write %0d before its data was streamed", e.burst));
    end
    if (fail_cycle >= 0 && wr_taken[e.burst] > e.pieces) begin
      fail_check($sformatf("write %0d had more pieces taken than it has", e.burst));
    end
    wr_taken.delete(e.burst);
    wr_stream_end.delete(e.burst);
  endtask

  // Taken pieces against the expected ones
  task automatic check_pieces();
    if (failed_at(cycle) && piece_valid != '0) begin
      fail_check("piece shown after the failure");
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (piece_valid[c] && piece_take[c]) begin
        exp_piece_t e;
        pieces_taken++;
        if (verbose) begin
          $display("%0d: take channel %0d write %0d addr %h len64 %0d slot %0d", cycle, c,
                   piece[c].write, piece[c].addr, piece[c].len64, piece[c].rslot);
        end
        if (piece[c].port !== PORT_W'(PORT_ID) || piece[c].audio !== AUDIO) begin
          fail_check("piece port or audio flag wrong");
        end
        if (piece[c].write) begin
          if (exp_wr.size() == 0) begin
            fail_check("write piece with none expected");
            continue;
          end
          e = exp_wr.pop_front();
          if (piece[c].addr !== e.addr || piece[c].len64 !== e.len64 || c != e.chan ||
              piece[c].half_full !== e.half_full) begin
            fail_check($sformatf({"write piece: got addr %h len64 %0d chan %0d half_full %b, ",
                                  "expected addr %h len64 %0d chan %0d half_full %b"},
                                 piece[c].addr, piece[c].len64, c, piece[c].half_full, e.addr,
                                 e.len64, e.chan, e.half_full));
          end
          release_piece(e);
          wr_taken[e.burst]++;
          wr_stream_end[e.burst] = cycle + (e.len64 ? 4 : 2);
          for (int k = 0; k < (e.len64 ? 4 : 2); k++) begin
            exp_wbeat_t wb;
            int row;
            row = e.len64 ? k : 2 * int'(e.addr[0]) + k;
            wb.cycle = cycle + 1 + k;
            wb.data = e.data[row];
            wb.strb = e.strb[row];
            exp_wbeat.push_back(wb);
          end
        end else begin
          ret_t ret;
          if (exp_rd[c].size() == 0) begin
            fail_check("read piece with none expected");
            continue;
          end
          e = exp_rd[c].pop_front();
          release_piece(e);
          if (piece[c].addr !== e.addr || piece[c].len64 !== e.len64 ||
              piece[c].half_full !== 2'b00 || int'(piece[c].rslot) != e.slot) begin
            fail_check($sformatf({"read piece on channel %0d: got addr %h len64 %0d slot %0d, ",
                                  "expected addr %h len64 %0d slot %0d"},
                                 c, piece[c].addr, piece[c].len64, piece[c].rslot, e.addr,
                                 e.len64, e.slot));
          end
          ret.ready_at = cycle + $urandom_range(return_min, return_max);
          ret.rslot = piece[c].rslot;
          ret.addr = piece[c].addr;
          ret.len64 = piece[c].len64;
          ret.next_row = piece[c].len64 ? 0 : 2 * int'(piece[c].addr[0]);
          ret_q[c].push_back(ret);
        end
        if (AUDIO) begin
          admit_inflight[c]++;
          retire_at[c].push_back(cycle + $urandom_range(3, retire_max));
          if (q_free[c] - admit_inflight[c] < 0) begin
            fail_check("audio piece taken with no free entry");
          end
        end
      end
    end
  endtask

  // Write beats in the cycles after the take
  task automatic check_wbeat();
    if (exp_wbeat.size() > 0 && exp_wbeat[0].cycle < cycle) begin
      fail_check("write beat missing");
      void'(exp_wbeat.pop_front());
    end
    if (wbeat_valid) begin
      exp_wbeat_t e;
      if (exp_wbeat.size() == 0 || exp_wbeat[0].cycle != cycle) begin
        fail_check("write beat not expected in this cycle");
      end else begin
        e = exp_wbeat.pop_front();
        if (wbeat.strb !== e.strb) begin
          fail_check($sformatf("write strobes %h, expected %h", wbeat.strb, e.strb));
        end
        for (int i = 0; i < 16; i++) begin
          if (e.strb[i] && wbeat.data[8*i+:8] !== e.data[8*i+:8]) begin
            fail_check($sformatf("write data byte %0d: %h, expected %h", i,
                                 wbeat.data[8*i+:8], e.data[8*i+:8]));
            break;
          end
        end
      end
    end
  endtask

  // Real-time port rules against the queue model
  // Every held audio piece shows its bank, and every bank shown belongs to
  // the span of a burst with a piece still held. A refused burst may mark
  // anything until its response, so the second check waits for none open.
  task automatic check_banks();
    int        done[$];
    bank_set_t allowed;
    if (!AUDIO) return;
    if (fail_cycle >= 0) begin
      held.delete();
      return;
    end
    allowed = '0;
    foreach (held[k]) begin
      held_t h;
      h = held[k];
      if (h.released >= 0 && cycle > h.released) begin
        done.push_back(k);
        continue;
      end
      if (h.accepted >= cycle) continue;
      allowed = allowed | h.span;
      banks_checked++;
      if (!audio_banks[h.chan][h.rank][h.bank]) begin
        fail_check($sformatf({"audio piece accepted in cycle %0d (taken in cycle %0d) not shown ",
                              "on channel %0d rank %0d bank %0d"},
                             h.accepted, (h.released >= 0) ? h.released - 2 : -1, h.chan, h.rank,
                             h.bank));
        done.push_back(k);
      end
    end
    foreach (done[i]) held.delete(done[i]);
    if (refused_open == 0 && (bank_set_t'(audio_banks) & ~allowed) != '0) begin
      fail_check($sformatf("audio banks %h shown beyond the spans of the held bursts %h",
                           bank_set_t'(audio_banks), allowed));
    end
  endtask

  task automatic check_audio();
    if (!AUDIO) return;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (piece_valid[c] && !audio_pending[c]) begin
        fail_check($sformatf("audio head on channel %0d without pending", c));
      end
      // A burst that fits the queue at acceptance never waits for an entry
      if (piece_valid[c] && !piece_take[c] && q_free[c] - admit_inflight[c] == 0) begin
        if (piece[c].write ||
            (exp_rd[c].size() > 0 && exp_rd[c][0].burst_pieces <= BIG_BURST)) begin
          fail_check($sformatf("audio piece on channel %0d waits for a queue entry", c));
        end
        audio_waits++;
      end
      if (failed_at(cycle) && audio_pending[c]) begin
        fail_check($sformatf("audio pending on channel %0d after the failure", c));
      end
      if (audio_wake[c] !== (!failed_at(cycle) && ((ar_valid && channel_of(ar.addr) == c) ||
                                                   (aw_valid && channel_of(aw.addr) == c)))) begin
        fail_check($sformatf("audio wake wrong on channel %0d", c));
      end
    end
  endtask

  // Arbiter and channel: decide on the falling edge
  always @(negedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      bit take;
      take = piece_valid[c] && ($urandom_range(0, 99) < take_pct) &&
             !(hold_writes && piece[c].write);
      if (AUDIO && q_free[c] - admit_inflight[c] <= 0) begin
        take = 1'b0;
      end
      piece_take[c] <= take && !in_reset;
    end
  end

  // Queue entries of the real-time port's channels
  always @(posedge i_clk) begin
    if (in_reset) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        q_free[c] = QUEUE_ENTRIES;
        admit_inflight[c] = 0;
        retire_at[c].delete();
        rt_space[c] <= (QIDX_W + 1)'(QUEUE_ENTRIES);
      end
    end else if (AUDIO) begin
      #0.1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int free_now;
        q_free[c] -= admit_inflight[c];
        admit_inflight[c] = 0;
        while (retire_at[c].size() > 0 && retire_at[c][0] <= cycle) begin
          void'(retire_at[c].pop_front());
          q_free[c]++;
        end
        // Best-effort ports fill the queue above the reserve
        free_now = q_free[c];
        if (!audio_pending[c] && free_now > RT_RESERVED && $urandom_range(0, 99) < be_pct) begin
          q_free[c]--;
          be_takes[c]++;
          retire_at[c].push_back(cycle + $urandom_range(4, 30));
          retire_at[c].sort();
        end
        rt_space[c] <= (QIDX_W + 1)'(q_free[c]);
      end
    end
  end

  // Read data back in order per channel
  always @(negedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      rret[c] <= '0;
      if (failed_at(cycle) && !fail_live) begin
        ret_q[c].delete();
      end
      if (!in_reset && ret_q[c].size() > 0 && ret_q[c][0].ready_at <= cycle &&
          $urandom_range(0, 99) < return_pct) begin
        rret_t beat;
        logic [AXI_ADDR_W-1:0] row_addr;
        row_addr = AXI_ADDR_W'({ret_q[c][0].addr[PIECE_ADDR_W-1:1], 6'd0}) +
                   AXI_ADDR_W'(16 * ret_q[c][0].next_row);
        beat.valid = 1'b1;
        beat.port = PORT_W'(PORT_ID);
        beat.rslot = ret_q[c][0].rslot;
        beat.beat = BEAT_W'(ret_q[c][0].next_row);
        beat.data = failed_at(cycle) ? POISON : row_data(row_addr);
        rret[c] <= beat;
        ret_q[c][0].next_row++;
        if (ret_q[c][0].next_row == 4 ||
            (!ret_q[c][0].len64 && ret_q[c][0].next_row % 2 == 0)) begin
          void'(ret_q[c].pop_front());
        end
      end else if (!in_reset && $urandom_range(0, 9) == 0) begin
        rret_t other;
        other.valid = 1'b1;
        other.port = PORT_W'(PORT_ID + 1);
        other.rslot = RSLOT_W'($urandom);
        other.beat = BEAT_W'($urandom);
        other.data = {4{$urandom}};

        // After the failure a live channel also returns stray rows to this port
        if (failed_at(cycle) && fail_live) begin
          other.port = PORT_W'(PORT_ID);
          other.rslot = RSLOT_W'($urandom_range(0, RD_SLOTS - 1));
          other.data = POISON;
        end
        rret[c] <= other;
      end
    end
  end

  // Clear everything that reset throws away
  task automatic flush_all();
    held.delete();
    refused_open = 0;
    ar_todo.delete();
    aw_todo.delete();
    aw_w_end.delete();
    w_todo.delete();
    aw_data.delete();
    exp_r.delete();
    exp_b.delete();
    exp_wr.delete();
    exp_wbeat.delete();
    wr_taken.delete();
    wr_stream_end.delete();
    rd_stat_q.delete();
    wr_stat_q.delete();
    rd_err_q.delete();
    wr_err_q.delete();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      exp_rd[c].delete();
      ret_q[c].delete();
      rd_slot_count[c] = 0;
    end
  endtask

  task automatic reset_dut(int cycles);
    #0.5;
    in_reset = 1'b1;
    i_rst_n <= 1'b0;
    flush_all();
    fail = 1'b0;
    fail_cycle = -1;
    w_limit = -1;
    r_waiting = 1'b0;
    b_waiting = 1'b0;
    w_count_prev = w_count;
    w_queued = w_count;
    rd_beats_queued = r_beats;
    repeat (cycles) @(posedge i_clk);
    #0.5;
    i_rst_n <= 1'b1;
    in_reset = 1'b0;
  endtask

  function automatic bit all_done();
    bit done;
    done = ar_todo.size() == 0 && aw_todo.size() == 0 && w_todo.size() == 0 &&
           exp_r.size() == 0 && exp_b.size() == 0 && exp_wr.size() == 0 &&
           exp_wbeat.size() == 0 && rd_stat_q.size() == 0 && wr_stat_q.size() == 0 &&
           rd_err_q.size() == 0 && wr_err_q.size() == 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      done &= (exp_rd[c].size() == 0) && (ret_q[c].size() == 0);
    end
    return done;
  endfunction

  task automatic send_random(int count, bit allow_error);
    for (int i = 0; i < count; i++) begin
      axi_ax_t ax;
      ax = random_burst(allow_error);
      if ($urandom_range(0, 1) == 0) begin
        queue_read(ax);
      end else begin
        queue_write_burst(ax);
      end
    end
  endtask

  task automatic queue_write_burst(axi_ax_t ax);
    axi_w_t beats[$];
    random_write_data(ax, beats);
    aw_todo.push_back(ax);
    aw_data.push_back(beats);
    foreach (beats[i]) begin
      w_todo.push_back(beats[i]);
    end
    w_queued += beats.size();
    aw_w_end.push_back(w_queued);
  endtask

  task automatic wait_done(int limit);
    int start;
    start = cycle;
    while (!all_done()) begin
      @(posedge i_clk);
      if (cycle - start > limit) begin
        $fatal(1, {"timeout: %0d R and %0d B outstanding, %0d write pieces, ",
                   "%0d read pieces on channel 0"},
               exp_r.size(), exp_b.size(), exp_wr.size(), exp_rd[0].size());
      end
    end
    repeat (20) @(posedge i_clk);
  endtask

  // Bursts of every type and size over a range of lengths and start offsets
  task automatic send_directed();
    int lengths[7] = '{0, 1, 3, 7, 15, 63, 255};
    int offsets[6] = '{0, 1, 16, 31, 48, 63};
    int count = 0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int size = 0; size <= 4; size++) begin
        foreach (lengths[l]) begin
          foreach (offsets[o]) begin
            axi_ax_t ax;
            longint unsigned room;
            ax = '0;
            ax.id = AXI_ID_W'(count);
            ax.size = 3'(size);
            ax.burst = (kind == 0) ? BURST_INCR : (kind == 1) ? BURST_WRAP : BURST_FIXED;
            ax.addr = AXI_ADDR_W'(33'h0004_0000 + 33'(4096 * (count % 64)) + 33'(offsets[o]));
            ax.len = AXI_LEN_W'(lengths[l]);
            if (ax.burst == BURST_WRAP) begin
              if (lengths[l] == 0 || lengths[l] > 15) continue;
              ax.addr = ax.addr & ~AXI_ADDR_W'((1 << size) - 1);
            end
            if (ax.burst == BURST_FIXED && lengths[l] > 15) continue;
            room = (4096 - ((ax.addr & ~AXI_ADDR_W'((1 << size) - 1)) % 4096)) >> size;
            if (longint'(ax.len) + 1 > room) ax.len = AXI_LEN_W'(room - 1);
            if (count % 2 == 0) begin
              queue_read(ax);
            end else begin
              queue_write_burst(ax);
            end
            count++;
          end
        end
      end
    end
    $display("%s: %0d directed bursts queued", test_name, count);
  endtask

  task automatic queue_read(axi_ax_t ax);
    ar_todo.push_back(ax);
    rd_beats_queued += int'(ax.len) + 1;
  endtask

  // Test sequences
  task automatic run_mode();
    case (mode)
      "error": begin
        error_pct = 35;
        send_random(num_bursts, 1'b1);
        wait_done(400000);
        $display("%s: error bursts done, failing the port with a write in its head", test_name);
        fail_with_write_head();
        send_random(60, 1'b1);
        wait_done(100000);
        $display("%s: resetting the failed port", test_name);
        reset_dut($urandom_range(1, 8));
        send_random(60, 1'b0);
        wait_done(100000);
      end
      "fail": begin
        fail_in_flight();
      end
      "audio": begin
        send_random(num_bursts, 1'b0);
        wait_done(400000);
        $display("%s: R held low while audio reads keep arriving", test_name);
        hold_r_ready();
        wait_done(400000);
      end
      "stream": begin
        measure_stream();
      end
      "stat_wrap": begin
        rready_hold = 66000;
        send_random(8, 1'b0);
        wait_done(200000);
        $display("%s: %0d read latencies saturated", test_name, saturated);
        if (saturated == 0) fail_check("no read latency saturated");
        while (cycle < 132000) begin
          send_random(40, 1'b0);
          wait_done(100000);
        end
      end
      "reset": begin
        send_random(num_bursts / 2, 1'b0);
        repeat ($urandom_range(300, 3000)) @(posedge i_clk);
        $display("%s: reset in mid-traffic at cycle %0d", test_name, cycle);
        reset_dut($urandom_range(1, 8));
        send_random(num_bursts / 2, 1'b0);
        wait_done(400000);
      end
      default: begin
        send_directed();
        wait_done(400000);
        $display("%s: directed bursts done, starting random traffic", test_name);
        send_random(num_bursts, 1'b0);
        wait_done(400000);
      end
    endcase
  endtask

  function automatic logic [NUM_CHANNELS-1:0] write_heads();
    logic [NUM_CHANNELS-1:0] heads;
    for (int c = 0; c < NUM_CHANNELS; c++) heads[c] = piece[c].write;
    return heads;
  endfunction

  // Raise i_fail for good and stop expecting pieces once the port has seen it
  // A switch timeout reaches the port as a single-cycle pulse
  task automatic fail_port();
    bit pulse;
    pulse = ($urandom_range(0, 1) == 1);
    void'($value$plusargs("fail_pulse=%d", pulse));
    @(negedge i_clk);
    fail = 1'b1;
    fail_cycle = cycle;
    @(negedge i_clk);
    if (pulse) fail = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      exp_rd[c].delete();
    end
    exp_wr.delete();
  endtask

  // Fail while the only write waits in a head register, so that only the
  // head's drop can answer it
  task automatic fail_with_write_head();
    axi_ax_t ax;
    int      wait_limit;
    ax = '0;
    ax.id = AXI_ID_W'(5);
    ax.size = 3'd4;
    ax.burst = BURST_INCR;
    ax.addr = AXI_ADDR_W'(33'h0030_4000);
    ax.len = 8'd3;
    hold_writes = 1'b1;
    queue_write_burst(ax);
    wait_limit = cycle + 2000;
    while ((piece_valid & write_heads()) == '0 && cycle < wait_limit) begin
      @(negedge i_clk);
    end
    if ((piece_valid & write_heads()) == '0) begin
      fail_check("the write never reached a head");
    end
    fail_port();
    hold_writes = 1'b0;
  endtask

  // Fail with bursts of every kind in flight: a write stopped in mid-W, writes
  // whose AW was taken before any of their data, and a long read partly returned
  task automatic fail_in_flight();
    axi_ax_t ax;
    int      long_read_start;
    int      wait_limit;
    int      refused_before;
    int      outstanding;
    int      drain_start;
    int      drain_bound;
    int      cut;
    int      no_data;
    int      part_data;

    fail_live = ($urandom_range(0, 1) == 1);
    void'($value$plusargs("fail_live=%d", fail_live));
    send_random(num_bursts, 1'b1);

    // A 256-beat write that stops in the middle of its W beats
    ax = '0;
    ax.id = AXI_ID_W'(1);
    ax.size = 3'd4;
    ax.burst = BURST_INCR;
    ax.addr = AXI_ADDR_W'(33'h0030_0000);
    ax.len = 8'd255;
    w_limit = w_queued + $urandom_range(1, 254);
    queue_write_burst(ax);
    ax.id = AXI_ID_W'(2);
    ax.addr = AXI_ADDR_W'(33'h0030_1000);
    ax.len = 8'd63;
    queue_write_burst(ax);

    // A FIXED read, then a 256-beat read to be cut in its R beats
    ax.id = AXI_ID_W'(3);
    ax.burst = BURST_FIXED;
    ax.addr = AXI_ADDR_W'(33'h0030_2010);
    ax.len = 8'd31;
    queue_read(ax);
    long_read_start = rd_beats_queued;
    ax.id = AXI_ID_W'(4);
    ax.burst = BURST_INCR;
    ax.addr = AXI_ADDR_W'(33'h0030_3000);
    ax.len = 8'd255;
    queue_read(ax);

    // More bursts behind them, whose writes wait for their W beats
    send_random(40, 1'b1);

    // Hold R once the long read is partly returned, until W reaches its stop
    cut = $urandom_range(1, 200);
    wait_limit = cycle + 400000;
    while (!(w_count == w_limit && r_beats > long_read_start + cut &&
             r_beats < long_read_start + 256) && cycle < wait_limit) begin
      if (r_beats > long_read_start + cut && r_beats < long_read_start + 256) begin
        rready_hold = 1000000;
      end
      @(negedge i_clk);
    end
    if (cycle >= wait_limit) begin
      fail_check("the mid-burst state before the failure was never reached");
    end
    // Count the mid-burst cases that the failure meets
    no_data = 0;
    part_data = 0;
    foreach (exp_b[i]) begin
      if (w_count <= exp_b[i].w_start) no_data++;
      else if (w_count < exp_b[i].w_end) part_data++;
    end
    $display("%s: failing at cycle %0d, %0d R beats and %0d W beats outstanding", test_name,
             cycle, exp_r.size(), w_todo.size());
    $display("%s: %0d writes without data, %0d in mid-W, long read at beat %0d, channel %s",
             test_name, no_data, part_data, r_beats - long_read_start,
             fail_live ? "live" : "stuck");
    if (no_data == 0 || part_data == 0) begin
      fail_check("no write between AW and W or in mid-W at the failure");
    end
    refused_before = refused;
    fail_port();
    rready_hold = 0;
    w_limit = -1;
    send_random(num_bursts / 4, 1'b1);

    // Keep the backpressure for a while, then drain at full speed against the bound
    repeat ($urandom_range(0, 300)) @(posedge i_clk);
    @(negedge i_clk);
    valid_pct = 100;
    rready_pct = 100;
    bready_pct = 100;
    outstanding = exp_r.size() + w_todo.size();
    foreach (ar_todo[i]) outstanding += int'(ar_todo[i].len) + 1;
    drain_start = cycle;
    drain_bound = 2 * outstanding + 200;
    while ((exp_r.size() > 0 || exp_b.size() > 0 || ar_todo.size() > 0 || aw_todo.size() > 0) &&
           cycle - drain_start <= drain_bound) begin
      @(negedge i_clk);
    end
    $display("%s: %0d beats answered in %0d cycles after the failure, bound %0d", test_name,
             outstanding, cycle - drain_start, drain_bound);
    if (cycle - drain_start > drain_bound) begin
      fail_check("responses after the failure slower than the bound");
    end
    wait_done(100000);
    $display("%s: %0d bursts refused since the failure", test_name, refused - refused_before);

    // Clean traffic after a reset
    valid_pct = 70;
    rready_pct = 80;
    bready_pct = 80;
    reset_dut($urandom_range(1, 8));
    $display("%s: reset after the failure, clean traffic", test_name);
    send_random(num_bursts / 2, 1'b1);
    wait_done(400000);
  endtask

  // Back-to-back bursts with no backpressure: one R and one W beat per cycle
  task automatic measure_stream();
    real r_rate;
    real w_rate;
    valid_pct = 100;
    rready_pct = 100;
    take_pct = 100;
    return_pct = 100;
    return_min = 8;
    return_max = 8;
    retire_max = 4;
    be_pct = 0;
    for (int i = 0; i < 64; i++) begin
      axi_ax_t ax;
      ax = '0;
      ax.id = AXI_ID_W'(i);
      ax.size = 3'd4;
      ax.burst = BURST_INCR;
      ax.addr = AXI_ADDR_W'(33'h0010_0000 + 33'(i * 1024));
      ax.len = AXI_LEN_W'((i % 4 == 0) ? 63 : 4 * (i % 4) - 1);
      queue_read(ax);
    end
    wait_done(100000);
    r_rate = real'(r_beats) / real'(r_last - r_first + 1);
    for (int i = 0; i < 64; i++) begin
      axi_ax_t ax;
      ax = '0;
      ax.id = AXI_ID_W'(i);
      ax.size = 3'd4;
      ax.burst = BURST_INCR;
      ax.addr = AXI_ADDR_W'(33'h0020_0000 + 33'(i * 1024));
      ax.len = AXI_LEN_W'((i % 4 == 0) ? 63 : 4 * (i % 4) - 1);
      queue_write_burst(ax);
    end
    wait_done(100000);
    w_rate = real'(w_count) / real'(w_last - w_first + 1);
    $display("%s: %0d R beats at %0.3f per cycle, %0d W beats at %0.3f per cycle", test_name,
             r_beats, r_rate, w_count, w_rate);
    if (r_rate < 0.97 || w_rate < 0.97) begin
      fail_check("R or W below one beat per cycle");
    end
  endtask

  // Long R stall: audio pieces must keep draining and pending must fall
  task automatic hold_r_ready();
    int be_before[NUM_CHANNELS];
    rready_hold = 4000;
    for (int i = 0; i < 120; i++) begin
      axi_ax_t ax;
      ax = random_burst(1'b0);
      ax.burst = BURST_INCR;
      ax.size = 3'd4;
      ax.addr[11:0] = '0;
      ax.len = AXI_LEN_W'(8 * $urandom_range(1, 8) - 1);

      // Mix in the largest reads: FIXED of 256 beats, and INCR of a whole
      // page from an unaligned start or from its first byte
      case (i % 8)
        1: begin
          ax.burst = BURST_FIXED;
          ax.addr[11:0] = 12'($urandom);
          ax.len = 8'd255;
        end
        3: begin
          ax.addr[11:0] = 12'($urandom_range(1, 15));
          ax.len = 8'd255;
        end
        5: ax.len = 8'd255;
        default: ;
      endcase
      queue_read(ax);
    end
    repeat (3000) @(posedge i_clk);
    for (int c = 0; c < NUM_CHANNELS; c++) be_before[c] = be_takes[c];
    repeat (900) @(posedge i_clk);
    if (ar_todo.size() == 0) begin
      fail_check("read buffer never filled during the R stall");
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (audio_pending[c]) begin
        fail_check($sformatf("audio pending still set on channel %0d with R held low", c));
      end
      if (be_takes[c] == be_before[c]) begin
        fail_check($sformatf("best-effort traffic blocked on channel %0d during the R stall", c));
      end
      $display("%s: channel %0d best-effort takes during the stall %0d", test_name, c,
               be_takes[c] - be_before[c]);
    end
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("bursts=%d", num_bursts));
    void'($value$plusargs("error_pct=%d", error_pct));
    verbose = $test$plusargs("verbose");
    amap = default_addr_map(NUM_CHANNELS, NUM_RANKS);
    if (NUM_CHANNELS > 1) begin
      amap.chan_pos = AMAP_POS_W'($urandom_range(6, 12));
    end
    amap.bank_hash = $test$plusargs("bank_hash");

    // Put the bank, channel and rank bits inside a 4 KB page, so that one
    // burst spans several of each
    if ($test$plusargs("low_map")) begin
      amap.col_low_bits = 3'd2;
      amap.bank_pos = AMAP_POS_W'(7);
      amap.chan_pos = AMAP_POS_W'(10);
      amap.rank_pos = AMAP_POS_W'(11);
      amap.col_high_pos = AMAP_POS_W'(12);
      amap.row_pos = AMAP_POS_W'(16);
    end
    fail = 1'b0;
    piece_take = '0;
    rret = '0;
    r_ready = 1'b0;
    b_ready = 1'b0;
    ar_valid = 1'b0;
    aw_valid = 1'b0;
    w_valid = 1'b0;
    ar = '0;
    aw = '0;
    w = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      rt_space[c] = (QIDX_W + 1)'(QUEUE_ENTRIES);
      q_free[c] = QUEUE_ENTRIES;
      admit_inflight[c] = 0;
      be_takes[c] = 0;
      rd_slot_count[c] = 0;
    end
    $display("%s: mode %s, %0d channels, audio %0d, channel bit %0d", test_name, mode,
             NUM_CHANNELS, AUDIO, amap.chan_pos);
    reset_dut(10);
    run_mode();
    if (errors != 0) begin
      $fatal(1, "%s: %0d checks failed", test_name, errors);
    end
    $display("%s: %0d pieces, %0d R beats, %0d B, audio waits %0d", test_name, pieces_taken,
             r_beats, b_count, audio_waits);
    $display("%s: %0d completions and %0d error events checked", test_name, stats_seen,
             events_seen);
    if (AUDIO) begin
      $display("%s: %0d audio bank samples checked", test_name, banks_checked);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
