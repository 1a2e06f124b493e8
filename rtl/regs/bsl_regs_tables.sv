// MRW and temperature tables

module bsl_regs_tables
  import bsl_pkg::*;
  import bsl_cfg_pkg::*;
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

    // Tables
    output temp_entry_t [    TEMP_ENTRIES-1:0]                  o_temp_table,
    output mrw_entry_t  [      NUM_POINTS-1:0][MRW_ENTRIES-1:0] o_mrw_table,
    output mrw_entry_t  [INIT_MRW_ENTRIES-1:0]                  o_init_mrw_table
);

  localparam int TEMP_IDX_W = $clog2(TEMP_ENTRIES);
  localparam int MRW_TABLE_LSB = MRW_IDX_W + POINT_W;

  // Decode the index of each table
  function automatic logic mrw_hit(index_t index);
    return (index >> MRW_TABLE_LSB) == (word_index(MRW_TABLE_BASE) >> MRW_TABLE_LSB);
  endfunction

  function automatic logic init_mrw_hit(index_t index);
    return (index >> INIT_MRW_IDX_W) == (word_index(INIT_MRW_TABLE_BASE) >> INIT_MRW_IDX_W);
  endfunction

  function automatic logic temp_hit(index_t index);
    return (index >> TEMP_IDX_W) == (word_index(TEMP_TABLE_BASE) >> TEMP_IDX_W);
  endfunction

  // Entry words
  function automatic word_t mrw_word(mrw_entry_t entry);
    word_t word;
    word = '0;
    word[5:0] = entry.mr_addr;
    word[15:8] = entry.mr_data;
    word[23:16] = entry.wait_cycles;
    return word;
  endfunction

  function automatic mrw_entry_t mrw_entry(word_t word);
    mrw_entry_t entry;
    entry.mr_addr = word[5:0];
    entry.mr_data = word[15:8];
    entry.wait_cycles = word[23:16];
    return entry;
  endfunction

  function automatic word_t temp_word(temp_entry_t entry);
    word_t word;
    word = '0;
    word[0] = entry.valid;
    word[1] = entry.out_of_range;
    word[6:4] = entry.shift;
    word[15:8] = entry.mask;
    word[23:16] = entry.match;
    return word;
  endfunction

  function automatic temp_entry_t temp_entry(word_t word);
    temp_entry_t entry;
    entry.valid = word[0];
    entry.out_of_range = word[1];
    entry.shift = word[6:4];
    entry.mask = word[15:8];
    entry.match = word[23:16];
    return entry;
  endfunction

  // Registers
  temp_entry_t [    TEMP_ENTRIES-1:0]                  temp_r;
  mrw_entry_t  [      NUM_POINTS-1:0][MRW_ENTRIES-1:0] mrw_r;
  mrw_entry_t  [INIT_MRW_ENTRIES-1:0]                  init_mrw_r;

  temp_entry_t [    TEMP_ENTRIES-1:0]                  temp_nxt;
  mrw_entry_t  [      NUM_POINTS-1:0][MRW_ENTRIES-1:0] mrw_nxt;
  mrw_entry_t  [INIT_MRW_ENTRIES-1:0]                  init_mrw_nxt;

  // Select the read word
  logic        [         POINT_W-1:0]                  read_point;
  logic        [       MRW_IDX_W-1:0]                  read_entry;
  logic        [  INIT_MRW_IDX_W-1:0]                  read_init_entry;
  logic        [      TEMP_IDX_W-1:0]                  read_temp_entry;

  assign read_point = i_index[MRW_IDX_W+:POINT_W];
  assign read_entry = i_index[MRW_IDX_W-1:0];
  assign read_init_entry = i_index[INIT_MRW_IDX_W-1:0];
  assign read_temp_entry = i_index[TEMP_IDX_W-1:0];

  always_comb begin
    o_hit = 1'b1;
    o_read_only = 1'b0;
    o_rdata = '0;
    if (mrw_hit(i_index)) begin
      o_rdata = mrw_word(mrw_r[read_point][read_entry]);
    end else if (init_mrw_hit(i_index)) begin
      o_rdata = mrw_word(init_mrw_r[read_init_entry]);
    end else if (temp_hit(i_index)) begin
      o_rdata = temp_word(temp_r[read_temp_entry]);
    end else begin
      o_hit = 1'b0;
    end
  end

  // Write one entry under the byte strobes
  logic [       POINT_W-1:0] write_point;
  logic [     MRW_IDX_W-1:0] write_entry;
  logic [INIT_MRW_IDX_W-1:0] write_init_entry;
  logic [    TEMP_IDX_W-1:0] write_temp_entry;

  assign write_point = i_write.index[MRW_IDX_W+:POINT_W];
  assign write_entry = i_write.index[MRW_IDX_W-1:0];
  assign write_init_entry = i_write.index[INIT_MRW_IDX_W-1:0];
  assign write_temp_entry = i_write.index[TEMP_IDX_W-1:0];

  always_comb begin
    temp_nxt = temp_r;
    mrw_nxt = mrw_r;
    init_mrw_nxt = init_mrw_r;

    if (i_write.valid) begin
      if (mrw_hit(i_write.index)) begin
        mrw_nxt[write_point][write_entry] =
            mrw_entry(merge(mrw_word(mrw_r[write_point][write_entry]), i_write.data, i_write.mask));
      end
      if (init_mrw_hit(i_write.index)) begin
        init_mrw_nxt[write_init_entry] =
            mrw_entry(merge(mrw_word(init_mrw_r[write_init_entry]), i_write.data, i_write.mask));
      end
      if (temp_hit(i_write.index)) begin
        temp_nxt[write_temp_entry] =
            temp_entry(merge(temp_word(temp_r[write_temp_entry]), i_write.data, i_write.mask));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      temp_r <= '0;
      mrw_r <= '0;
      init_mrw_r <= '0;
    end else begin
      temp_r <= temp_nxt;
      mrw_r <= mrw_nxt;
      init_mrw_r <= init_mrw_nxt;
    end
  end

  // Outputs
  assign o_temp_table = temp_r;
  assign o_mrw_table = mrw_r;
  assign o_init_mrw_table = init_mrw_r;

`ifndef SYNTHESIS
  // The three tables never share a word
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {mrw_hit(i_index), init_mrw_hit(i_index), temp_hit(i_index)}
  ))
  else $error("table decode overlaps");
`endif

endmodule
