// Write data buffer

module bsl_dp_wdb
  import bsl_pkg::*;
  import bsl_axi_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Allocation and beat writes
  output logic                       o_free_valid,
  output logic       [  WSLOT_W-1:0] o_free_slot,
  input  logic                       i_alloc,
  input  wdb_write_t                 i_write,
  output logic       [WDB_SLOTS-1:0] o_slot_ready,
  output logic                       o_empty,

  // Entries being admitted
  input logic                      i_piece_valid,
  input logic [       WSLOT_W-1:0] i_piece_slot,
  input logic [BEATS_PER_SLOT-1:0] i_piece_beats,
  input logic                      i_ref_valid,
  input logic [       WSLOT_W-1:0] i_ref_slot,

  // Completions
  input logic               i_write_done,
  input logic [WSLOT_W-1:0] i_write_done_slot,
  input logic               i_fwd_done,
  input logic [WSLOT_W-1:0] i_fwd_done_slot,

  // Read port
  input  logic                      i_read_en,
  input  logic [WSLOT_W+BEAT_W-1:0] i_read_row,
  output logic [    AXI_DATA_W-1:0] o_read_data,
  output logic [    AXI_STRB_W-1:0] o_read_strb
);

  localparam int ROWS = WDB_SLOTS * BEATS_PER_SLOT;
  localparam int ROW_BITS = AXI_STRB_W + AXI_DATA_W;
  localparam int REF_W = 4;
  localparam logic [REF_W-1:0] REF_MAX = '1;

  logic [WDB_SLOTS-1:0]                     alloc_r;
  logic [WDB_SLOTS-1:0]                     alloc_nxt;
  logic [WDB_SLOTS-1:0]                     known_r;
  logic [WDB_SLOTS-1:0]                     known_nxt;
  logic [WDB_SLOTS-1:0]                     done_r;
  logic [WDB_SLOTS-1:0]                     done_nxt;
  logic [WDB_SLOTS-1:0][BEATS_PER_SLOT-1:0] need_r;
  logic [WDB_SLOTS-1:0][BEATS_PER_SLOT-1:0] need_nxt;
  logic [WDB_SLOTS-1:0][BEATS_PER_SLOT-1:0] written_r;
  logic [WDB_SLOTS-1:0][BEATS_PER_SLOT-1:0] written_nxt;
  logic [WDB_SLOTS-1:0][         REF_W-1:0] refs_r;
  logic [WDB_SLOTS-1:0][         REF_W-1:0] refs_nxt;
  logic [WDB_SLOTS-1:0]                     ready_r;
  logic [WDB_SLOTS-1:0]                     ready_nxt;
  logic                                     free_valid_r;
  logic                                     free_valid_nxt;
  logic [  WSLOT_W-1:0]                     free_slot_r;
  logic [  WSLOT_W-1:0]                     free_slot_nxt;

  logic                                     piece_valid_r;
  logic [  WSLOT_W-1:0]                     piece_slot_r;
  logic [BEATS_PER_SLOT-1:0]                piece_beats_r;
  logic                                     ref_valid_r;
  logic [  WSLOT_W-1:0]                     ref_slot_r;
  logic [WDB_SLOTS-1:0]                     take;
  logic [WDB_SLOTS-1:0]                     release_now;
  logic [WDB_SLOTS-1:0]                     ref_inc;
  logic [WDB_SLOTS-1:0]                     ref_dec;
  logic [ ROW_BITS-1:0]                     ram_rdata;

  // Update slot state
  always_comb begin
    for (int s = 0; s < WDB_SLOTS; s++) begin
      take[s] = i_alloc && (free_slot_r == WSLOT_W'(s));
      ref_inc[s] = ref_valid_r && (ref_slot_r == WSLOT_W'(s));
      release_now[s] = alloc_r[s] && done_r[s] && (refs_r[s] == '0) && !ref_inc[s];
      ref_dec[s] = i_fwd_done && (i_fwd_done_slot == WSLOT_W'(s));

      alloc_nxt[s] = (alloc_r[s] && !release_now[s]) || take[s];

      known_nxt[s] = known_r[s];
      need_nxt[s] = need_r[s];
      written_nxt[s] = written_r[s];
      done_nxt[s] = done_r[s];
      if (take[s]) begin
        known_nxt[s] = 1'b0;
        need_nxt[s] = '0;
        written_nxt[s] = '0;
        done_nxt[s] = 1'b0;
      end else begin
        if (piece_valid_r && (piece_slot_r == WSLOT_W'(s))) begin
          known_nxt[s] = 1'b1;
          need_nxt[s]  = piece_beats_r;
        end
        if (i_write.valid && (i_write.wslot == WSLOT_W'(s))) begin
          written_nxt[s][i_write.beat] = 1'b1;
        end
        if (i_write_done && (i_write_done_slot == WSLOT_W'(s))) begin
          done_nxt[s] = 1'b1;
        end
      end

      refs_nxt[s] = refs_r[s];
      if (ref_inc[s] && !ref_dec[s]) begin
        refs_nxt[s] = refs_r[s] + 1'b1;
      end else if (ref_dec[s] && !ref_inc[s]) begin
        refs_nxt[s] = refs_r[s] - 1'b1;
      end

      ready_nxt[s] = alloc_nxt[s] && known_nxt[s] && ((need_nxt[s] & ~written_nxt[s]) == '0);
    end
  end

  // Offer the lowest free slot
  always_comb begin
    free_valid_nxt = !(&alloc_nxt);
    free_slot_nxt  = '0;
    for (int s = WDB_SLOTS - 1; s >= 0; s--) begin
      if (!alloc_nxt[s]) begin
        free_slot_nxt = WSLOT_W'(s);
      end
    end
  end

  // Take admissions one cycle late. They come late in the cycle, behind the
  // scheduler's decision and the queue's forward check. A forward keeps its
  // slot until the count has caught up. A write's last beat lands no earlier
  // than the cycle after its admission, so the late need costs no cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      piece_valid_r <= 1'b0;
      piece_slot_r <= '0;
      piece_beats_r <= '0;
      ref_valid_r <= 1'b0;
      ref_slot_r <= '0;
    end else begin
      piece_valid_r <= i_piece_valid;
      piece_slot_r <= i_piece_slot;
      piece_beats_r <= i_piece_beats;
      ref_valid_r <= i_ref_valid;
      ref_slot_r <= i_ref_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      known_r <= '0;
      done_r <= '0;
      need_r <= '0;
      written_r <= '0;
      refs_r <= '0;
      ready_r <= '0;
      free_valid_r <= 1'b0;
      free_slot_r <= '0;
    end else begin
      alloc_r <= alloc_nxt;
      known_r <= known_nxt;
      done_r <= done_nxt;
      need_r <= need_nxt;
      written_r <= written_nxt;
      refs_r <= refs_nxt;
      ready_r <= ready_nxt;
      free_valid_r <= free_valid_nxt;
      free_slot_r <= free_slot_nxt;
    end
  end

  assign o_free_valid = free_valid_r;
  assign o_free_slot = free_slot_r;
  assign o_slot_ready = ready_r;
  assign o_empty = (alloc_r == '0);

  // Data and strobes, one beat per row
  bsl_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_ram (
    .i_clk  (i_clk),
    .i_we   (i_write.valid),
    .i_waddr({i_write.wslot, i_write.beat}),
    .i_wdata({i_write.strb, i_write.data}),
    .i_re   (i_read_en),
    .i_raddr(i_read_row),
    .o_rdata(ram_rdata)
  );

  assign o_read_data = ram_rdata[AXI_DATA_W-1:0];
  assign o_read_strb = ram_rdata[ROW_BITS-1:AXI_DATA_W];

`ifndef SYNTHESIS
  logic [WSLOT_W-1:0] read_slot;
  assign read_slot = i_read_row[WSLOT_W+BEAT_W-1:BEAT_W];

  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> free_valid_r)
  else $error("slot allocated without an offer");

  a_write_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write.valid |-> alloc_r[i_write.wslot] && !done_r[i_write.wslot])
  else $error("beat written to slot %0d that is not allocated", i_write.wslot);

  a_piece_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    piece_valid_r |-> alloc_r[piece_slot_r] && !known_r[piece_slot_r])
  else $error("write entry admitted on slot %0d out of turn", piece_slot_r);

  a_piece_before_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    piece_valid_r |-> (piece_beats_r & ~written_r[piece_slot_r]) != '0)
  else $error("write entry on slot %0d counted after all its data", piece_slot_r);

  a_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_en |-> ready_r[read_slot])
  else $error("slot %0d read before all its beats were written", read_slot);

  a_ref_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_valid |-> alloc_r[i_ref_slot] && !done_r[i_ref_slot])
  else $error("forward admitted on slot %0d after its data left", i_ref_slot);

  a_ref_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ref_valid_r && !(i_fwd_done && i_fwd_done_slot == ref_slot_r) |-> refs_r[ref_slot_r] != REF_MAX)
  else $error("forward count of slot %0d overflows", ref_slot_r);

  a_fwd_done_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_done |-> alloc_r[i_fwd_done_slot] && refs_r[i_fwd_done_slot] != '0)
  else $error("forward completed on slot %0d with no forward counted", i_fwd_done_slot);

  a_write_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_done |-> alloc_r[i_write_done_slot] && !done_r[i_write_done_slot])
  else $error("slot %0d finished twice", i_write_done_slot);

  for (genvar s = 0; s < WDB_SLOTS; s++) begin : g_slot_checks
    a_free_no_refs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_r[s] && !alloc_nxt[s] |-> refs_r[s] == '0 && !ref_inc[s] && done_r[s])
    else $error("slot %0d freed with forwards pending", s);
  end
`endif

endmodule
