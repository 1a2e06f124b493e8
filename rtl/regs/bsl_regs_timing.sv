// Shadowed timing sets

module bsl_regs_timing
  import bsl_pkg::*;
  import bsl_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  index_t     i_index,
    input  reg_write_t i_write,
    output logic       o_hit,
    output logic       o_read_only,
    output word_t      o_rdata,

    // Live sets
    output timing_t [NUM_POINTS-1:0] o_timing_set
);

  // Timing sets sit at 0x100 + 0x40 * point, nine words each
  localparam int TIMING_WORDS = 9;
  localparam int TIMING_WORD_W = 4;
  localparam int SET_INDEX_W = 4;
  localparam int PAGE_LSB = SET_INDEX_W + POINT_W;
  localparam logic [INDEX_W-PAGE_LSB-1:0] TIMING_PAGE = (INDEX_W - PAGE_LSB)'(word_index(
      TIMING_SET_BASE
  ) >> PAGE_LSB);

  function automatic word_t timing_word(timing_t t, logic [TIMING_WORD_W-1:0] index);
    word_t word;
    word = '0;
    case (index)
      TIMING_WORD_W'(0): begin
        word[5:0]   = t.rcd;
        word[13:8]  = t.rppb;
        word[21:16] = t.rpab;
        word[30:24] = t.ras;
      end
      TIMING_WORD_W'(1): begin
        word[6:0]   = t.rc;
        word[12:8]  = t.rrd;
        word[22:16] = t.faw;
        word[27:24] = t.ccd;
      end
      TIMING_WORD_W'(2): begin
        word[5:0]   = t.ccdmw;
        word[12:8]  = t.rtp;
        word[22:16] = t.wr;
        word[29:24] = t.wtr;
      end
      TIMING_WORD_W'(3): begin
        word[5:0]   = t.rtw;
        word[13:8]  = t.rd_rd_rank;
        word[21:16] = t.wr_wr_rank;
        word[29:24] = t.wr_rd_rank;
      end
      TIMING_WORD_W'(4): begin
        word[5:0]   = t.rd_wr_rank;
        word[15:8]  = t.rfcpb;
        word[22:16] = t.pbr2pbr;
        word[26:24] = t.ppd;
      end
      TIMING_WORD_W'(5): begin
        word[8:0]   = t.rfcab;
        word[24:16] = t.xsr;
      end
      TIMING_WORD_W'(6): begin
        word[4:0]   = t.xp;
        word[12:8]  = t.cke;
        word[20:16] = t.sr;
        word[28:24] = t.mrw;
      end
      TIMING_WORD_W'(7): begin
        word[4:0]   = t.mrd;
        word[11:8]  = t.mrr;
        word[21:16] = t.zqlat;
      end
      TIMING_WORD_W'(8): begin
        word[10:0]  = t.zqcal;
        word[21:16] = t.wrdata;
        word[30:24] = t.rddata;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic timing_t timing_update(timing_t t, logic [TIMING_WORD_W-1:0] index,
                                            word_t word);
    timing_t result;
    result = t;
    case (index)
      TIMING_WORD_W'(0): begin
        result.rcd  = word[5:0];
        result.rppb = word[13:8];
        result.rpab = word[21:16];
        result.ras  = word[30:24];
      end
      TIMING_WORD_W'(1): begin
        result.rc  = word[6:0];
        result.rrd = word[12:8];
        result.faw = word[22:16];
        result.ccd = word[27:24];
      end
      TIMING_WORD_W'(2): begin
        result.ccdmw = word[5:0];
        result.rtp = word[12:8];
        result.wr = word[22:16];
        result.wtr = word[29:24];
      end
      TIMING_WORD_W'(3): begin
        result.rtw = word[5:0];
        result.rd_rd_rank = word[13:8];
        result.wr_wr_rank = word[21:16];
        result.wr_rd_rank = word[29:24];
      end
      TIMING_WORD_W'(4): begin
        result.rd_wr_rank = word[5:0];
        result.rfcpb = word[15:8];
        result.pbr2pbr = word[22:16];
        result.ppd = word[26:24];
      end
      TIMING_WORD_W'(5): begin
        result.rfcab = word[8:0];
        result.xsr   = word[24:16];
      end
      TIMING_WORD_W'(6): begin
        result.xp  = word[4:0];
        result.cke = word[12:8];
        result.sr  = word[20:16];
        result.mrw = word[28:24];
      end
      TIMING_WORD_W'(7): begin
        result.mrd   = word[4:0];
        result.mrr   = word[11:8];
        result.zqlat = word[21:16];
      end
      TIMING_WORD_W'(8): begin
        result.zqcal  = word[10:0];
        result.wrdata = word[21:16];
        result.rddata = word[30:24];
      end
      default: result = t;
    endcase
    return result;
  endfunction

  // Registers
  timing_t [   NUM_POINTS-1:0] shadow_r;
  timing_t [   NUM_POINTS-1:0] live_r;
  logic    [   NUM_POINTS-1:0] commit_r;

  timing_t [   NUM_POINTS-1:0] shadow_nxt;
  timing_t [   NUM_POINTS-1:0] live_nxt;
  logic    [   NUM_POINTS-1:0] commit_nxt;

  // Decode the set and word of an address
  logic                        read_hit;
  logic                        write_hit;
  logic    [      POINT_W-1:0] read_point;
  logic    [TIMING_WORD_W-1:0] read_word;
  logic    [      POINT_W-1:0] write_point;
  logic    [TIMING_WORD_W-1:0] write_word;

  assign read_point = i_index[SET_INDEX_W+:POINT_W];
  assign read_word = i_index[TIMING_WORD_W-1:0];
  assign read_hit = (i_index[INDEX_W-1:PAGE_LSB] == TIMING_PAGE) &&
      (read_word < TIMING_WORD_W'(TIMING_WORDS));
  assign write_point = i_write.index[SET_INDEX_W+:POINT_W];
  assign write_word = i_write.index[TIMING_WORD_W-1:0];
  assign write_hit = (i_write.index[INDEX_W-1:PAGE_LSB] == TIMING_PAGE) &&
      (write_word < TIMING_WORD_W'(TIMING_WORDS));

  // Select the read word
  always_comb begin
    o_hit = 1'b1;
    o_read_only = 1'b0;
    o_rdata = '0;
    if (i_index == ADDR_TIMING_COMMIT) begin
      o_rdata = '0;
    end else if (read_hit) begin
      o_rdata = timing_word(shadow_r[read_point], read_word);
    end else begin
      o_hit = 1'b0;
    end
  end

  // Write the shadows and commit
  word_t timing_new;

  assign timing_new = merge(
      timing_word(shadow_r[write_point], write_word), i_write.data, i_write.mask
  );

  always_comb begin
    shadow_nxt = shadow_r;
    live_nxt   = live_r;
    commit_nxt = '0;

    if (i_write.valid && write_hit) begin
      shadow_nxt[write_point] = timing_update(shadow_r[write_point], write_word, timing_new);
    end
    if (i_write.valid && i_write.index == ADDR_TIMING_COMMIT) begin
      commit_nxt = NUM_POINTS'(i_write.data & i_write.mask);
    end

    for (int p = 0; p < NUM_POINTS; p++) begin
      if (commit_nxt[p]) begin
        live_nxt[p] = shadow_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= {NUM_POINTS{TIMING_DEFAULT}};
      live_r   <= {NUM_POINTS{TIMING_DEFAULT}};
      commit_r <= '0;
    end else begin
      shadow_r <= shadow_nxt;
      live_r   <= live_nxt;
      commit_r <= commit_nxt;
    end
  end

  assign o_timing_set = live_r;

`ifndef SYNTHESIS
  // Commits
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_r != '0 |=> commit_r == '0 || $past(
      i_write.valid
  ))
  else $error("commit held without a write");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_r == '0 |-> $stable(
      o_timing_set
  ) || $past(
      !i_rst_n
  ))
  else $error("live timing set changed without a commit");
`endif

endmodule
