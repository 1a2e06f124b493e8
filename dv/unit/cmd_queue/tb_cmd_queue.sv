// Command queue testbench

module tb_cmd_queue;
  import bsl_pkg::*;

  localparam int COUNT_W = QIDX_W + 1;
  localparam int NUM_BLOCKS = 3;

  logic                                                     clk;
  logic                                                     rst_n;
  addr_map_t                                                amap;
  logic                                                     admit_valid;
  admit_t                                                   admit;
  logic                                                     retire_valid;
  logic      [QIDX_W-1:0]                                   retire_idx;

  // Two-rank and one-rank instances share every input
  logic      [       1:0][    COUNT_W-1:0]                  free_count;
  logic      [       1:0][    COUNT_W-1:0]                  audio_count;
  logic      [       1:0]                                   new_valid;
  logic      [       1:0][     QIDX_W-1:0]                  new_idx;
  q_entry_t  [       1:0]                                   new_entry;
  logic      [       1:0][QUEUE_DEPTH-1:0]                  valid;
  q_entry_t  [       1:0][QUEUE_DEPTH-1:0]                  entry;
  logic      [       1:0][QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] dep;
  logic      [       1:0][QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older;

  for (genvar d = 0; d < 2; d++) begin : g_dut
    bsl_cmd_queue #(
        .NUM_RANKS(2 - d)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_amap        (amap),
        .i_admit_valid (admit_valid),
        .i_admit       (admit),
        .o_free_count  (free_count[d]),
        .o_audio_count (audio_count[d]),
        .o_new_valid   (new_valid[d]),
        .o_new_idx     (new_idx[d]),
        .o_new_entry   (new_entry[d]),
        .o_valid       (valid[d]),
        .o_entry       (entry[d]),
        .o_dep         (dep[d]),
        .o_older       (older[d]),
        .i_retire_valid(retire_valid),
        .i_retire_idx  (retire_idx)
    );
  end

  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  // Reference queue, kept from the ordering rules
  logic                           ref_valid  [QUEUE_DEPTH];
  piece_t                         ref_piece  [QUEUE_DEPTH];
  logic        [     WSLOT_W-1:0] ref_wslot  [QUEUE_DEPTH];
  logic                           ref_fwd    [QUEUE_DEPTH];
  logic                           ref_dep    [QUEUE_DEPTH] [QUEUE_DEPTH];
  int unsigned                    ref_stamp  [QUEUE_DEPTH];
  int unsigned                    stamp;

  // Expected outcome of the admission of the current cycle
  logic                           exp_fwd;
  logic        [     WSLOT_W-1:0] exp_wslot;
  logic                           exp_dep    [QUEUE_DEPTH];
  int                             exp_idx;

  string                          test_name;
  int                             errors;
  int unsigned                    cycles;
  int unsigned                    admits;
  int unsigned                    fwds;
  int unsigned                    deps;
  int unsigned                    same_cycle;
  logic        [PIECE_ADDR_W-1:0] blocks     [ NUM_BLOCKS];

  function automatic void fail(string what);
    $error("%s: cycle %0d: %s", test_name, cycles, what);
    errors++;
  endfunction

  // Halves of a 64-byte block covered by a piece
  function automatic logic [1:0] halves_of(piece_t p);
    if (p.len64) return 2'b11;
    return p.addr[0] ? 2'b10 : 2'b01;
  endfunction

  function automatic logic same_block(piece_t a, piece_t b);
    return (a.addr >> 1) == (b.addr >> 1);
  endfunction

  function automatic logic overlaps(piece_t a, piece_t b);
    return same_block(a, b) && ((halves_of(a) & halves_of(b)) != 2'b00);
  endfunction

  // Bit-by-bit decode of the programmed map
  function automatic void ref_decode(input addr_map_t m, input logic [PIECE_ADDR_W-1:0] addr,
                                     input int ranks, output logic [RANK_W-1:0] rank,
                                     output logic [BANK_W-1:0] bank, output logic [ROW_W-1:0] row,
                                     output logic [COL_W-1:0] col);
    logic [PIECE_ADDR_W+4:0] byte_addr;
    int row_width;
    int pos;
    byte_addr = {addr, 5'b0};
    row_width = (m.density == DENSITY_4GB) ? 15 : (m.density == DENSITY_8GB) ? 16 : 17;
    row = '0;
    for (int k = 0; k < row_width; k++) begin
      pos = int'(m.row_pos) + k;
      row[k] = (pos < PIECE_ADDR_W + 5) ? byte_addr[pos] : 1'b0;
    end
    for (int k = 0; k < BANK_W; k++) begin
      pos = int'(m.bank_pos) + k;
      bank[k] = (pos < PIECE_ADDR_W + 5) ? byte_addr[pos] : 1'b0;
      if (m.bank_hash) bank[k] ^= row[k];
    end
    rank = '0;
    if (ranks == 2 && m.two_ranks) begin
      pos  = int'(m.rank_pos);
      rank = (pos < PIECE_ADDR_W + 5) ? byte_addr[pos] : 1'b0;
    end
    col = '0;
    for (int k = 0; k < 6; k++) begin
      if (k < int'(m.col_low_bits)) pos = 5 + k;
      else pos = int'(m.col_high_pos) + k - int'(m.col_low_bits);
      col[4+k] = (pos < PIECE_ADDR_W + 5) ? byte_addr[pos] : 1'b0;
    end
  endfunction

  function automatic int ref_count();
    int n = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) if (ref_valid[i]) n++;
    return n;
  endfunction

  function automatic int ref_audio();
    int n = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) if (ref_valid[i] && ref_piece[i].audio) n++;
    return n;
  endfunction

  function automatic logic ref_blocked(int i);
    for (int j = 0; j < QUEUE_DEPTH; j++) if (ref_dep[i][j]) return 1'b1;
    return 1'b0;
  endfunction

  // Expected dependencies and forwarding of a new piece
  function automatic void ref_admit(piece_t p, logic [WSLOT_W-1:0] wslot, logic ret_valid,
                                    int ret_idx);
    logic live[QUEUE_DEPTH];
    int newest[2];
    logic [1:0] halves;
    halves = halves_of(p);
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      live[j] = ref_valid[j] && !(ret_valid && j == ret_idx);
    end

    // Newest live entry on each half, by admission stamp
    for (int h = 0; h < 2; h++) begin
      newest[h] = -1;
      if (!halves[h]) continue;
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (live[j] && same_block(p, ref_piece[j]) && halves_of(ref_piece[j]) [h]) begin
          if (newest[h] < 0 || ref_stamp[j] > ref_stamp[newest[h]]) newest[h] = j;
        end
      end
    end

    exp_fwd = !p.write;
    for (int h = 0; h < 2; h++) begin
      if (!halves[h]) continue;
      if (newest[h] < 0) exp_fwd = 1'b0;
      else if (!ref_piece[newest[h]].write || !ref_piece[newest[h]].half_full[h]) exp_fwd = 1'b0;
    end
    if (halves == 2'b11 && newest[0] != newest[1]) exp_fwd = 1'b0;
    exp_wslot = wslot;
    if (exp_fwd) exp_wslot = ref_wslot[halves[0]?newest[0] : newest[1]];

    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      exp_dep[j] = live[j] && !exp_fwd && overlaps(p, ref_piece[j]) &&
          (p.write || ref_piece[j].write);
    end

    exp_idx = -1;
    for (int i = QUEUE_DEPTH - 1; i >= 0; i--) if (!ref_valid[i]) exp_idx = i;
  endfunction

  // Compare the same-cycle outputs of both instances
  task automatic check_new(piece_t p);
    logic [RANK_W-1:0] rank;
    logic [BANK_W-1:0] bank;
    logic [ ROW_W-1:0] row;
    logic [ COL_W-1:0] col;
    for (int d = 0; d < 2; d++) begin
      ref_decode(amap, p.addr, 2 - d, rank, bank, row, col);
      if (!new_valid[d]) fail("o_new_valid low on an admission");
      if (int'(new_idx[d]) != exp_idx)
        fail($sformatf("index %0d, expected %0d", new_idx[d], exp_idx));
      if (new_entry[d].fwd !== exp_fwd)
        fail($sformatf("fwd %0b, expected %0b", new_entry[d].fwd, exp_fwd));
      if (new_entry[d].wslot !== exp_wslot && (p.write || exp_fwd)) fail("wrong wslot");
      if (new_entry[d].rank !== rank)
        fail($sformatf("rank %0d, expected %0d", new_entry[d].rank, rank));
      if (new_entry[d].bank !== bank)
        fail($sformatf("bank %0d, expected %0d", new_entry[d].bank, bank));
      if (new_entry[d].row !== row) fail($sformatf("row %h, expected %h", new_entry[d].row, row));
      if (new_entry[d].col !== col) fail($sformatf("col %h, expected %h", new_entry[d].col, col));
      if (new_entry[d].write !== p.write || new_entry[d].len64 !== p.len64
          || new_entry[d].audio !== p.audio || new_entry[d].port !== p.port
          || new_entry[d].addr !== p.addr || new_entry[d].rslot !== p.rslot
          || new_entry[d].urgent !== p.urgent) begin
        fail("piece fields not carried");
      end
      if (new_entry[d].half_full !== (p.write ? p.half_full & halves_of(p) : 2'b00))
        fail("half_full");
    end
  endtask

  // Compare the registered tables with the reference
  task automatic check_tables();
    for (int d = 0; d < 2; d++) begin
      if (int'(free_count[d]) != QUEUE_DEPTH - ref_count()) fail("o_free_count");
      if (int'(audio_count[d]) != ref_audio()) fail("o_audio_count");
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (valid[d][i] !== ref_valid[i]) fail($sformatf("o_valid[%0d]", i));
        if (!ref_valid[i]) continue;
        if (entry[d][i].fwd !== ref_fwd[i]) fail($sformatf("o_entry[%0d].fwd", i));
        if (entry[d][i].addr !== ref_piece[i].addr) fail($sformatf("o_entry[%0d].addr", i));
        if ((ref_piece[i].write || ref_fwd[i]) && entry[d][i].wslot !== ref_wslot[i]) begin
          fail($sformatf("o_entry[%0d].wslot", i));
        end
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          if (dep[d][i][j] !== ref_dep[i][j]) fail($sformatf("o_dep[%0d][%0d]", i, j));
          if (ref_valid[j] && i != j && older[d][i][j] !== (ref_stamp[j] < ref_stamp[i])) begin
            fail($sformatf("o_older[%0d][%0d]", i, j));
          end
        end
      end
    end
  endtask

  task automatic ref_reset();
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      ref_valid[i] = 1'b0;
      for (int j = 0; j < QUEUE_DEPTH; j++) ref_dep[i][j] = 1'b0;
    end
  endtask

  // One cycle: drive, check the admission, clock, update and check the tables
  task automatic step(logic do_admit, piece_t p, logic [WSLOT_W-1:0] wslot, logic do_retire,
                      int ret_idx);
    @(negedge clk);
    admit_valid  = do_admit;
    admit.piece  = p;
    admit.wslot  = wslot;
    retire_valid = do_retire;
    retire_idx   = QIDX_W'(ret_idx);
    if (do_retire && !ref_valid[ret_idx]) fail("testbench retires an empty entry");
    if (do_admit) begin
      ref_admit(p, wslot, do_retire, ret_idx);
      #0.5;
      check_new(p);
    end
    @(posedge clk);
    #0.1;
    if (do_retire) begin
      ref_valid[ret_idx] = 1'b0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        ref_dep[i][ret_idx] = 1'b0;
        ref_dep[ret_idx][i] = 1'b0;
      end
    end
    if (do_admit) begin
      ref_valid[exp_idx] = 1'b1;
      ref_piece[exp_idx] = p;
      ref_wslot[exp_idx] = exp_wslot;
      ref_fwd[exp_idx]   = exp_fwd;
      ref_stamp[exp_idx] = ++stamp;
      for (int j = 0; j < QUEUE_DEPTH; j++) ref_dep[exp_idx][j] = exp_dep[j];
      admits++;
      if (exp_fwd) fwds++;
      if (do_retire) same_cycle++;
      for (int j = 0; j < QUEUE_DEPTH; j++) if (exp_dep[j]) deps++;
    end
    cycles++;
    #0.5;
    check_tables();
    @(negedge clk);
    admit_valid  = 1'b0;
    retire_valid = 1'b0;
  endtask

  task automatic idle(int n);
    piece_t p;
    p = '0;
    repeat (n) step(1'b0, p, '0, 1'b0, 0);
  endtask

  task automatic apply_reset();
    piece_t p;
    @(negedge clk);
    rst_n = 1'b0;
    admit_valid = 1'($urandom);
    retire_valid = 1'($urandom);
    admit = admit_t'({$urandom, $urandom, $urandom});
    retire_idx = QIDX_W'($urandom);
    repeat (3) @(negedge clk);
    admit_valid = 1'b0;
    retire_valid = 1'b0;
    rst_n = 1'b1;
    ref_reset();
    p = '0;
  endtask

  // Piece constructors
  function automatic piece_t make_piece(logic write, logic len64, logic [PIECE_ADDR_W-1:0] addr,
                                        logic [1:0] full, logic audio);
    piece_t p;
    p = '0;
    p.write = write;
    p.len64 = len64;
    p.addr = len64 ? {addr[PIECE_ADDR_W-1:1], 1'b0} : addr;
    p.half_full = write ? full & halves_of(p) : 2'b00;
    p.audio = audio;
    p.port = audio ? PORT_W'(RT_PORT) : PORT_W'(1 + $urandom_range(MAX_PORTS - 2));
    p.rslot = RSLOT_W'($urandom);
    p.urgent = !audio && ($urandom_range(3) == 0);
    return p;
  endfunction

  function automatic piece_t random_piece();
    logic [PIECE_ADDR_W-1:0] addr;
    if ($urandom_range(9) < 8)
      addr = blocks[$urandom_range(NUM_BLOCKS-1)] | PIECE_ADDR_W'($urandom_range(1));
    else addr = PIECE_ADDR_W'({$urandom, $urandom});
    return make_piece(
        1'($urandom),
        1'($urandom),
        addr,
        ($urandom_range(
            3
        ) == 0) ? 2'($urandom) : 2'b11,
        ($urandom_range(
            4) == 0)
    );
  endfunction

  function automatic addr_map_t random_map();
    addr_map_t m;
    m = default_addr_map(2, 2);
    m.density = density_e'($urandom_range(2));
    m.two_ranks = 1'($urandom);
    m.two_channels = 1'($urandom);
    m.col_low_bits = 3'($urandom_range(1, 6));
    m.col_high_pos = AMAP_POS_W'($urandom_range(11, 20));
    m.chan_pos = AMAP_POS_W'($urandom_range(6, 20));
    m.bank_pos = AMAP_POS_W'($urandom_range(6, 24));
    m.rank_pos = AMAP_POS_W'($urandom_range(6, 32));
    m.row_pos = AMAP_POS_W'($urandom_range(11, 20));
    m.bank_hash = 1'($urandom);
    return m;
  endfunction

  // Entry of the reference queue holding the piece admitted n admissions ago
  function automatic int newest_entry(int back);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (ref_valid[i] && ref_stamp[i] == stamp - back) return i;
    end
    return -1;
  endfunction

  function automatic int pick_ready();
    int ready[$];
    for (int i = 0; i < QUEUE_DEPTH; i++) if (ref_valid[i] && !ref_blocked(i)) ready.push_back(i);
    if (ready.size() == 0) return -1;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  // Change the address map the way firmware must: with the queue empty, and
  // one idle cycle before the next admission
  task automatic change_map(addr_map_t new_map);
    while (ref_count() > 0) step(1'b0, '0, '0, 1'b1, pick_ready());
    amap = new_map;
    step(1'b0, '0, '0, 1'b0, 0);
  endtask

  // Random admissions and retires
  task automatic run_random(int n, int reset_at);
    piece_t p;
    logic do_admit;
    logic do_retire;
    int ret;
    for (int c = 0; c < n; c++) begin
      if (c % 2000 == 0) begin
        change_map(random_map());
        $display("%s: cycle %0d, %0d admissions, %0d forwarded, %0d dependencies", test_name, c,
                 admits, fwds, deps);
      end
      if (c == reset_at) begin
        $display("%s: reset in mid-traffic", test_name);
        apply_reset();
        step(1'b1, random_piece(), WSLOT_W'($urandom), 1'b0, 0);
      end
      ret = pick_ready();
      do_retire = (ret >= 0) && ($urandom_range(99) < 45);
      do_admit = (ref_count() < QUEUE_DEPTH) && ($urandom_range(99) < 55);
      p = random_piece();
      step(do_admit, p, WSLOT_W'($urandom), do_retire, do_retire ? ret : 0);
    end
  endtask

  // Checks on the registered tables of the directed tests
  function automatic void expect_dep(int i, int j, logic value, string what);
    if (dep[0][i][j] !== value)
      fail($sformatf("%s: o_dep[%0d][%0d] is %0b", what, i, j, dep[0][i][j]));
  endfunction

  function automatic void expect_fwd(int i, logic value, string what);
    if (entry[0][i].fwd !== value)
      fail($sformatf("%s: fwd of entry %0d is %0b", what, i, entry[0][i].fwd));
  endfunction

  // Design review R3: R0 low, Wa low, Wb high, R 64 bytes
  task automatic run_r3();
    int r0, wa, wb, r;
    logic [PIECE_ADDR_W-1:0] x;
    x = blocks[0];
    step(1'b1, make_piece(1'b0, 1'b0, x, 2'b00, 1'b0), '0, 1'b0, 0);
    r0 = newest_entry(0);
    step(1'b1, make_piece(1'b1, 1'b0, x, 2'b01, 1'b0), 4'd1, 1'b0, 0);
    wa = newest_entry(0);
    step(1'b1, make_piece(1'b1, 1'b0, x | 1, 2'b10, 1'b0), 4'd2, 1'b0, 0);
    wb = newest_entry(0);
    step(1'b1, make_piece(1'b0, 1'b1, x, 2'b00, 1'b0), '0, 1'b0, 0);
    r = newest_entry(0);
    expect_dep(wa, r0, 1'b1, "Wa after R0");
    expect_dep(r, wa, 1'b1, "R after Wa");
    expect_dep(r, wb, 1'b1, "R after Wb");
    expect_dep(r, r0, 1'b0, "R not after R0");
    expect_fwd(r, 1'b0, "R spans two writes");
    $display("%s: queued R0 %0d, Wa %0d, Wb %0d, R %0d", test_name, r0, wa, wb, r);

    // Wb issues first, and R must still wait for Wa
    step(1'b0, '0, '0, 1'b1, wb);
    expect_dep(r, wa, 1'b1, "R after Wa once Wb retired");
    idle(3);
    step(1'b0, '0, '0, 1'b1, r0);
    step(1'b0, '0, '0, 1'b1, wa);
    expect_dep(r, wa, 1'b0, "R free after Wa");
    step(1'b0, '0, '0, 1'b1, r);
  endtask

  // A write waits for every older read, not only the newest
  task automatic run_war();
    int r0, r1, w;
    logic [PIECE_ADDR_W-1:0] x;
    x = blocks[2];
    step(1'b1, make_piece(1'b0, 1'b1, x, 2'b00, 1'b0), '0, 1'b0, 0);
    r0 = newest_entry(0);
    step(1'b1, make_piece(1'b0, 1'b0, x, 2'b00, 1'b0), '0, 1'b0, 0);
    r1 = newest_entry(0);
    step(1'b1, make_piece(1'b1, 1'b0, x, 2'b01, 1'b0), 4'd4, 1'b0, 0);
    w = newest_entry(0);
    expect_dep(w, r0, 1'b1, "write after the older 64-byte read");
    expect_dep(w, r1, 1'b1, "write after the newer low read");
    step(1'b0, '0, '0, 1'b1, r1);
    expect_dep(w, r0, 1'b1, "write still after the 64-byte read");
    step(1'b0, '0, '0, 1'b1, r0);
    expect_dep(w, r0, 1'b0, "write free");
    step(1'b0, '0, '0, 1'b1, w);
  endtask

  // A read behind a masked 64-byte write waits for its last column command
  task automatic run_split_write();
    int w, r, lo;
    logic [PIECE_ADDR_W-1:0] x;
    x = blocks[1];
    step(1'b1, make_piece(1'b1, 1'b1, x, 2'b01, 1'b0), 4'd5, 1'b0, 0);
    w = newest_entry(0);
    step(1'b1, make_piece(1'b0, 1'b0, x, 2'b00, 1'b0), '0, 1'b0, 0);
    lo = newest_entry(0);
    step(1'b1, make_piece(1'b0, 1'b1, x, 2'b00, 1'b0), '0, 1'b0, 0);
    r = newest_entry(0);
    expect_dep(r, w, 1'b1, "64-byte read after masked write");
    expect_fwd(r, 1'b0, "masked half does not forward");
    expect_fwd(lo, 1'b1, "full low half forwards");
    if (entry[0][lo].wslot !== 4'd5) fail("forward carries the write's wslot");

    // The first column command retires nothing
    idle(4);
    expect_dep(r, w, 1'b1, "dependency held until the last column command");
    step(1'b0, '0, '0, 1'b1, w);
    expect_dep(r, w, 1'b0, "dependency cleared by the retire");
    expect_fwd(lo, 1'b1, "forward survives its write");
    if (entry[0][lo].wslot !== 4'd5) fail("forward keeps its wslot after the write retired");
    step(1'b0, '0, '0, 1'b1, r);
    step(1'b0, '0, '0, 1'b1, lo);
  endtask

  // Forwarding decisions
  task automatic run_forward();
    int w, r, r2, w2;
    logic [PIECE_ADDR_W-1:0] x;
    x = blocks[2];

    // Full 64-byte write to a 64-byte and a high-half read
    step(1'b1, make_piece(1'b1, 1'b1, x, 2'b11, 1'b0), 4'd7, 1'b0, 0);
    w = newest_entry(0);
    step(1'b1, make_piece(1'b0, 1'b1, x, 2'b00, 1'b0), '0, 1'b0, 0);
    r = newest_entry(0);
    expect_fwd(r, 1'b1, "full write forwards");
    if (entry[0][r].wslot !== 4'd7) fail("forwarded wslot");

    // A read newest on the block stops a later forward
    step(1'b1, make_piece(1'b0, 1'b0, x | 1, 2'b00, 1'b0), '0, 1'b0, 0);
    r2 = newest_entry(0);
    expect_fwd(r2, 1'b0, "newest entry is a read");
    expect_dep(r2, w, 1'b1, "read after the write it cannot forward from");
    expect_dep(r2, r, 1'b0, "no read on read");

    // A masked write never forwards
    step(1'b1, make_piece(1'b1, 1'b0, x, 2'b00, 1'b0), 4'd8, 1'b0, 0);
    w2 = newest_entry(0);
    expect_dep(w2, w, 1'b1, "write after write");
    expect_dep(w2, r, 1'b1, "write after read");
    step(1'b1, make_piece(1'b0, 1'b0, x, 2'b00, 1'b0), '0, 1'b0, 0);
    expect_fwd(newest_entry(0), 1'b0, "masked write");
    expect_dep(newest_entry(0), w2, 1'b1, "read after masked write");
    idle(1);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      int ready;
      ready = pick_ready();
      if (ready >= 0) step(1'b0, '0, '0, 1'b1, ready);
    end
    if (ref_count() != 0) fail("queue did not drain");
  endtask

  // Audio read and best-effort masked write of one address, both orders
  task automatic run_audio_masked();
    int a, w;
    logic [PIECE_ADDR_W-1:0] x;
    x = blocks[0];
    step(1'b1, make_piece(1'b1, 1'b1, x, 2'b10, 1'b0), 4'd3, 1'b0, 0);
    w = newest_entry(0);
    step(1'b1, make_piece(1'b0, 1'b1, x, 2'b00, 1'b1), '0, 1'b0, 0);
    a = newest_entry(0);
    expect_dep(a, w, 1'b1, "audio read after masked write");
    expect_fwd(a, 1'b0, "audio read of a masked write");
    if (audio_count[0] !== 1) fail("audio count");
    step(1'b0, '0, '0, 1'b1, w);
    step(1'b0, '0, '0, 1'b1, a);
    step(1'b1, make_piece(1'b0, 1'b1, x, 2'b00, 1'b1), '0, 1'b0, 0);
    a = newest_entry(0);
    step(1'b1, make_piece(1'b1, 1'b1, x, 2'b10, 1'b0), 4'd3, 1'b0, 0);
    w = newest_entry(0);
    expect_dep(w, a, 1'b1, "masked write after audio read");
    step(1'b0, '0, '0, 1'b1, a);
    if (audio_count[0] !== 0) fail("audio count after retire");
    step(1'b0, '0, '0, 1'b1, w);
  endtask

  // Admission in the cycle its overlapping entry retires
  task automatic run_same_cycle();
    int w, r, w2;
    logic [PIECE_ADDR_W-1:0] x;
    x = blocks[1];
    step(1'b1, make_piece(1'b1, 1'b1, x, 2'b11, 1'b0), 4'd9, 1'b0, 0);
    w = newest_entry(0);
    step(1'b1, make_piece(1'b0, 1'b1, x, 2'b00, 1'b0), '0, 1'b1, w);
    r = newest_entry(0);
    expect_fwd(r, 1'b0, "no forward from the retiring write");
    expect_dep(r, w, 1'b0, "no dependency on the retiring write");
    if (r == w) fail("the retiring entry was reused in its own cycle");
    step(1'b1, make_piece(1'b1, 1'b0, x, 2'b01, 1'b0), 4'd10, 1'b1, r);
    w2 = newest_entry(0);
    expect_dep(w2, r, 1'b0, "no dependency on the retiring read");
    if (valid[0] != (QUEUE_DEPTH'(1) << w2)) fail("only the new write is left");
    step(1'b0, '0, '0, 1'b1, w2);
  endtask

  // Full queue, then a retire and the next admission into the freed entry
  task automatic run_full();
    int freed;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      step(1'b1, make_piece(
           1'($urandom), 1'b0, blocks[0] + PIECE_ADDR_W'(2 * i + 8), 2'b11, 1'($urandom)),
           WSLOT_W'(i), 1'b0, 0);
    end
    if (free_count[0] != 0 || valid[0] != '1) fail("queue not full");
    idle(2);
    freed = 5;
    step(1'b0, '0, '0, 1'b1, freed);
    if (free_count[0] != 1) fail("free count after retire");
    step(1'b1, make_piece(1'b0, 1'b0, blocks[0] + 10, 2'b00, 1'b0), '0, 1'b1, 2);
    if (newest_entry(0) != freed) fail("lowest free entry not used");
    if (free_count[0] != 1) fail("free count after admit and retire");
    for (int i = 0; i < QUEUE_DEPTH; i++) if (ref_valid[i]) step(1'b0, '0, '0, 1'b1, i);
  endtask

  // Decode of every density and map, with and without hashing
  task automatic run_decode();
    piece_t p;
    for (int density = 0; density < 3; density++) begin
      for (int hash = 0; hash < 2; hash++) begin
        for (int map = 0; map < 12; map++) begin
          addr_map_t new_map;
          if (map < 4) new_map = default_addr_map(1 + map % 2, 1 + map / 2);
          else new_map = random_map();
          new_map.density   = density_e'(density);
          new_map.bank_hash = 1'(hash);
          change_map(new_map);
          for (int n = 0; n < 40; n++) begin
            p = make_piece(1'($urandom), 1'($urandom), PIECE_ADDR_W'({$urandom, $urandom}), 2'b11,
                           1'b0);
            step(1'b1, p, '0, ref_count() == QUEUE_DEPTH - 1, newest_entry(QUEUE_DEPTH - 2));
            while (ref_count() > QUEUE_DEPTH - 2) begin
              int ready;
              ready = pick_ready();
              step(1'b0, '0, '0, 1'b1, ready);
            end
          end
        end
        $display("%s: density %0d, hash %0d decoded", test_name, density, hash);
      end
    end
  endtask

  initial begin
    int seed;
    int n;
    int reset_at;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cmd_queue_random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("cycles=%d", n)) n = 20000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    errors = 0;
    cycles = 0;
    stamp = 0;
    admits = 0;
    fwds = 0;
    deps = 0;
    same_cycle = 0;
    for (int b = 0; b < NUM_BLOCKS; b++)
    blocks[b] = PIECE_ADDR_W'({$urandom, $urandom}) & ~PIECE_ADDR_W'(1);
    amap = default_addr_map(2, 2);
    rst_n = 1'b0;
    admit_valid = 1'b0;
    retire_valid = 1'b0;
    admit = '0;
    retire_idx = '0;
    apply_reset();
    $display("%s: reset done", test_name);

    // Admission in the first cycle after reset
    step(1'b1, random_piece(), '0, 1'b0, 0);
    step(1'b0, '0, '0, 1'b1, newest_entry(0));

    case (1'b1)
      test_name.substr(0, 15) == "cmd_queue_random": run_random(n, reset_at);
      test_name == "cmd_queue_r3": run_r3();
      test_name == "cmd_queue_war": run_war();
      test_name == "cmd_queue_split_write": run_split_write();
      test_name == "cmd_queue_forward": run_forward();
      test_name == "cmd_queue_audio_masked": run_audio_masked();
      test_name == "cmd_queue_same_cycle": run_same_cycle();
      test_name == "cmd_queue_full": run_full();
      test_name == "cmd_queue_decode": run_decode();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    idle(2);
    $display(
        "%s: %0d cycles, %0d admissions, %0d forwarded, %0d dependencies, %0d admitted while retiring",
        test_name, cycles, admits, fwds, deps, same_cycle);
    if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
