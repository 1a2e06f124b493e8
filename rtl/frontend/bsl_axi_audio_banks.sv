// Audio banks held in the port

module bsl_axi_audio_banks
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_axi_port_pkg::*;
#(
  parameter int NUM_CHANNELS = 1,
  parameter int NUM_RANKS = 1
) (
  input  logic                                                 i_clk,
  input  logic                                                 i_rst_n,
  input  addr_map_t                                            i_amap,
  input  logic                                                 i_clear,

  // Address handshakes
  input  logic                                                 i_ar_accept,
  input  axi_ax_t                                              i_ar,
  input  logic                                                 i_aw_accept,
  input  axi_ax_t                                              i_aw,

  // Bursts loaded into the splitters
  input  logic                                                 i_ar_take,
  input  burst_t                                               i_ar_burst,
  input  logic                                                 i_rsplit_busy,
  input  logic                                                 i_aw_take,
  input  burst_t                                               i_aw_burst,
  input  logic                                                 i_wsplit_busy,

  // Pieces formed and pieces taken by the arbiter
  input  logic        [NUM_CHANNELS-1:0]                       i_rpiece_push,
  input  logic        [PIECE_ADDR_W-1:0]                       i_rpiece_addr,
  input  logic                                                 i_wpiece_push,
  input  logic                                                 i_wpiece_chan,
  input  logic        [PIECE_ADDR_W-1:0]                       i_wpiece_addr,
  input  logic        [NUM_CHANNELS-1:0]                       i_head_take,
  input  piece_t      [NUM_CHANNELS-1:0]                       i_head,

  output logic        [NUM_CHANNELS-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] o_banks
);

  localparam int COUNT_W = 6;
  localparam int SPAN_W = 16;

  typedef logic [NUM_CHANNELS-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0] bank_set_t;

  bank_select_t         bank_select_nxt;
  bank_select_t         bank_select_r;
  piece_select_t        chan_select_nxt;
  piece_select_t        chan_select_r;
  piece_select_t        bank_above_nxt;
  piece_select_t        bank_above_r;
  piece_select_t        rank_above_nxt;
  piece_select_t        rank_above_r;
  piece_select_t        chan_above_nxt;
  piece_select_t        chan_above_r;

  logic      [NUM_CHANNELS-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0][COUNT_W-1:0] count_r;
  logic      [NUM_CHANNELS-1:0][MAX_RANKS-1:0][NUM_BANKS-1:0][COUNT_W-1:0] count_nxt;
  bank_set_t            rsplit_set_r;
  bank_set_t            wsplit_set_r;
  bank_set_t            take_d1_r;
  bank_set_t            take_d2_r;
  bank_set_t            ar_set_r;
  bank_set_t            aw_set_r;
  bank_set_t            piece_set_r;
  bank_set_t            write_set_r;
  logic                 ar_take_r;
  logic                 aw_take_r;
  bank_set_t            take_set;
  bank_set_t            ar_set;
  bank_set_t            aw_set;
  bank_set_t            ar_burst_set;
  bank_set_t            aw_burst_set;
  bank_set_t            piece_set;
  bank_set_t            write_set;

  // Decode the map as the queue does, with the channel and span selects added
  always_comb begin
    logic two_channels;
    logic two_ranks;
    two_channels = (NUM_CHANNELS > 1) && i_amap.two_channels;
    two_ranks = (NUM_RANKS > 1) && i_amap.two_ranks;
    bank_select_nxt = bank_selects(i_amap, two_ranks);
    chan_select_nxt = select_at(SELECT_POS_W'(i_amap.chan_pos), two_channels);
    bank_above_nxt = select_from(SELECT_POS_W'(i_amap.bank_pos) + SELECT_POS_W'(BANK_W), 1'b1);
    rank_above_nxt = select_from(SELECT_POS_W'(i_amap.rank_pos), two_ranks);
    chan_above_nxt = select_from(SELECT_POS_W'(i_amap.chan_pos), two_channels);
  end

  // Register the selects, loaded in every cycle like the queue decode
  always_ff @(posedge i_clk) begin
    bank_select_r <= bank_select_nxt;
    chan_select_r <= chan_select_nxt;
    bank_above_r <= bank_above_nxt;
    rank_above_r <= rank_above_nxt;
    chan_above_r <= chan_above_nxt;
  end

  // Decode the bank of one piece
  function automatic bank_set_t piece_bank(logic chan, logic [PIECE_ADDR_W-1:0] addr);
    bank_set_t         set;
    logic [RANK_W-1:0] rank;
    logic [BANK_W-1:0] bank;
    rank = select_rank(bank_select_r, addr);
    bank = select_bank(bank_select_r, addr);
    set = '0;
    set[(NUM_CHANNELS > 1) ? chan : 1'b0][rank][bank] = 1'b1;
    return set;
  endfunction

  // Mark every bank that pieces from lo to hi can reach. Within one group of the
  // bits above the bank field the banks run from the bank of lo to that of
  // hi, and otherwise every bank is taken.
  function automatic bank_set_t span_banks(logic [PIECE_ADDR_W-1:0] lo,
                                           logic [PIECE_ADDR_W-1:0] hi);
    bank_set_t               set;
    logic [PIECE_ADDR_W-1:0] differ;
    logic [NUM_BANKS-1:0]    banks;
    logic [NUM_BANKS-1:0]    run;
    logic [MAX_RANKS-1:0]    ranks;
    logic [1:0]              chans;
    logic [BANK_W-1:0]       first;
    logic [BANK_W-1:0]       last;
    logic [BANK_W-1:0]       hash;
    differ = lo ^ hi;
    first = gather_field(bank_select_r.bank, lo);
    last = gather_field(bank_select_r.bank, hi);
    hash = gather_field(bank_select_r.hash, lo);
    for (int b = 0; b < NUM_BANKS; b++) begin
      run[b] = (BANK_W'(b) >= first) && (BANK_W'(b) <= last);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      banks[BANK_W'(b) ^ hash] = run[b];
    end
    if (((differ & bank_above_r) != '0) || (gather_field(bank_select_r.hash, differ) != '0)) begin
      banks = '1;
    end

    ranks = MAX_RANKS'(1) << select_rank(bank_select_r, lo);
    if ((differ & rank_above_r) != '0) begin
      ranks = '1;
    end
    chans = 2'b01 << (|(lo & chan_select_r));
    if ((differ & chan_above_r) != '0) begin
      chans = 2'b11;
    end

    set = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (chans[c] && ranks[r] && (r < NUM_RANKS)) begin
          set[c][r] = banks;
        end
      end
    end
    return set;
  endfunction

  // Mark the banks from the first to the last byte of a burst. A wrap burst takes
  // its whole container and a burst that leaves its page stops at the end
  // of it. The split burst carries an aligned wrap address, which gives the
  // same span as the address of the handshake.
  function automatic bank_set_t burst_banks(logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len,
                                            logic [2:0] size, axi_burst_e burst);
    logic [AXI_ADDR_W-1:0] aligned;
    logic [SPAN_W-1:0]     bytes;
    logic [SPAN_W-1:0]     top;
    logic [PAGE_W-1:0]     base_offset;
    logic [PAGE_W-1:0]     top_offset;
    logic [AXI_ADDR_W-1:0] lo;
    logic [AXI_ADDR_W-1:0] hi;
    aligned = addr & ~(AXI_ADDR_W'((1 << size) - 1));
    bytes = SPAN_W'({1'b0, len} + 9'd1) << size;
    base_offset = aligned[PAGE_W-1:0];
    if (burst == BURST_WRAP) begin
      base_offset = base_offset & ~PAGE_W'(bytes - 1'b1);
    end
    top = SPAN_W'(base_offset) + bytes - 1'b1;
    if (burst == BURST_FIXED) begin
      top_offset = base_offset;
    end else if (top >= SPAN_W'(1 << PAGE_W)) begin
      top_offset = '1;
    end else begin
      top_offset = top[PAGE_W-1:0];
    end
    lo = {aligned[AXI_ADDR_W-1:PAGE_W], base_offset};
    hi = {aligned[AXI_ADDR_W-1:PAGE_W], top_offset};
    return span_banks(lo[AXI_ADDR_W-1:PIECE_OFFSET_BITS], hi[AXI_ADDR_W-1:PIECE_OFFSET_BITS]);
  endfunction

  // Decode what moves in this cycle
  always_comb begin
    ar_set = i_ar_accept ? burst_banks(i_ar.addr, i_ar.len, i_ar.size, i_ar.burst) : '0;
    aw_set = i_aw_accept ? burst_banks(i_aw.addr, i_aw.len, i_aw.size, i_aw.burst) : '0;
    ar_burst_set = burst_banks(i_ar_burst.addr, i_ar_burst.len, i_ar_burst.size, i_ar_burst.burst);
    aw_burst_set = burst_banks(i_aw_burst.addr, i_aw_burst.len, i_aw_burst.size, i_aw_burst.burst);
    piece_set = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (i_rpiece_push[c]) begin
        piece_set = piece_set | piece_bank(1'(c), i_rpiece_addr);
      end
    end
    write_set = i_wpiece_push ? piece_bank(i_wpiece_chan, i_wpiece_addr) : '0;
    take_set = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (i_head_take[c]) begin
        take_set = take_set | piece_bank(1'(c), i_head[c].addr);
      end
    end
  end

  // Count bursts before their split and pieces until the arbiter takes them.
  // A read and a write piece can form on one bank in the same cycle. Every
  // change is counted one cycle late, from registers, so that neither the
  // span decode nor the arbiter's take lies before the adder. The changes
  // of the last cycle are shown beside the count, and a count that is late
  // to fall only keeps a bank marked one cycle longer.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          logic [COUNT_W-1:0] add;
          logic [COUNT_W-1:0] sub;
          add = COUNT_W'(ar_set_r[c][r][b]) + COUNT_W'(aw_set_r[c][r][b])
              + COUNT_W'(piece_set_r[c][r][b]) + COUNT_W'(write_set_r[c][r][b]);
          sub = COUNT_W'(ar_take_r && rsplit_set_r[c][r][b])
              + COUNT_W'(aw_take_r && wsplit_set_r[c][r][b]) + COUNT_W'(take_d1_r[c][r][b]);
          count_nxt[c][r][b] = count_r[c][r][b] + add - sub;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
      rsplit_set_r <= '0;
      wsplit_set_r <= '0;
      take_d1_r <= '0;
      take_d2_r <= '0;
      ar_set_r <= '0;
      aw_set_r <= '0;
      piece_set_r <= '0;
      write_set_r <= '0;
      ar_take_r <= 1'b0;
      aw_take_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      if (i_ar_take) begin
        rsplit_set_r <= ar_burst_set;
      end
      if (i_aw_take) begin
        wsplit_set_r <= aw_burst_set;
      end
      take_d1_r <= take_set;
      take_d2_r <= take_d1_r;
      ar_set_r <= ar_set;
      aw_set_r <= aw_set;
      piece_set_r <= piece_set;
      write_set_r <= write_set;
      ar_take_r <= i_ar_take;
      aw_take_r <= i_aw_take;
    end
  end

  // Keep a taken piece for two cycles more, until its entry is in the queue
  always_comb begin
    o_banks = take_d1_r | take_d2_r | ar_set_r | aw_set_r | piece_set_r | write_set_r;
    if (i_rsplit_busy) begin
      o_banks = o_banks | rsplit_set_r;
    end
    if (i_wsplit_busy) begin
      o_banks = o_banks | wsplit_set_r;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (count_r[c][r][b] != '0) begin
            o_banks[c][r][b] = 1'b1;
          end
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    for (genvar r = 0; r < MAX_RANKS; r++) begin : g_rank
      for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
        a_count_range :
        assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                         (count_nxt[c][r][b] <= COUNT_W'(PIECE_FIFO_DEPTH + WBUF_SLOTS + 16)))
        else $error("audio bank count out of range");
      end
    end
  end
`endif

endmodule
