// AXI4 master model

class bsl_axi_master;
  virtual bsl_axi_if vif;
  bsl_ref_model      model;
  int                port;
  string             name;

  // Knobs
  int                aw_gap_max;
  int                w_gap_max;
  int                ar_gap_max;
  int                b_ready_pct = 100;
  int                r_ready_pct = 100;
  bit                r_hold;
  int                max_reads = 16;
  int                max_writes = 16;
  bit                verbose;

  bsl_axi_txn        aw_q[$];
  bsl_axi_txn        w_q[$];
  bsl_axi_txn        ar_q[$];
  bsl_axi_txn        b_pend[$];
  bsl_axi_txn        r_pend[$];
  bsl_axi_txn        r_all[$];
  bsl_axi_txn        w_all[$];

  int                aw_gap;
  int                w_gap;
  int                ar_gap;
  int                w_beat;
  bit                aw_shown;
  bit                ar_shown;
  bit                w_shown;

  bit                prev_b_wait;
  axi_b_t            prev_b;
  bit                prev_r_wait;
  axi_r_t            prev_r;
  bit                prev_rst_n = 1;

  int                errors;
  int                reads_done;
  int                writes_done;
  longint unsigned   r_beats;
  longint unsigned   stall_cycles;

  function new(string name, int port, virtual bsl_axi_if vif, bsl_ref_model model);
    this.name = name;
    this.port = port;
    this.vif = vif;
    this.model = model;
  endfunction

  function void fail(string msg);
    errors++;
    $error("%s: %s", name, msg);
  endfunction

  // Queue a write burst, data and strobes one entry per beat
  function bsl_axi_txn write(logic [AXI_ADDR_W-1:0] addr, int len, int size, axi_burst_e burst,
                             logic [AXI_ID_W-1:0] id, logic [AXI_DATA_W-1:0] data[$],
                             logic [AXI_STRB_W-1:0] strb[$]);
    bsl_axi_txn t;
    t = new(1, port, id, addr, len, size, burst);
    t.data = data;
    t.strb = strb;
    aw_q.push_back(t);
    w_q.push_back(t);
    w_all.push_back(t);
    return t;
  endfunction

  function bsl_axi_txn read(logic [AXI_ADDR_W-1:0] addr, int len, int size, axi_burst_e burst,
                            logic [AXI_ID_W-1:0] id);
    bsl_axi_txn t;
    t = new(0, port, id, addr, len, size, burst);
    ar_q.push_back(t);
    r_all.push_back(t);
    return t;
  endfunction

  function int reads_outstanding();
    return ar_q.size() + r_pend.size();
  endfunction

  function int writes_outstanding();
    return aw_q.size() + b_pend.size() + ((w_q.size() > 0 && aw_q.size() == 0) ? 1 : 0);
  endfunction

  function bit idle();
    return aw_q.size() == 0 && w_q.size() == 0 && ar_q.size() == 0 && b_pend.size() == 0 &&
           r_pend.size() == 0;
  endfunction

  task wait_txn(bsl_axi_txn t);
    while (!t.done && !t.abandoned) @(posedge vif.clk);
  endtask

  task wait_idle();
    while (!idle()) @(posedge vif.clk);
  endtask

  // Drop everything outstanding, as a controller reset loses it
  function void abandon();
    foreach (aw_q[i]) aw_q[i].abandoned = 1;
    foreach (w_q[i]) w_q[i].abandoned = 1;
    foreach (ar_q[i]) ar_q[i].abandoned = 1;
    foreach (b_pend[i]) b_pend[i].abandoned = 1;
    foreach (r_pend[i]) r_pend[i].abandoned = 1;
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    b_pend.delete();
    r_pend.delete();
    w_beat = 0;
    aw_shown = 0;
    ar_shown = 0;
    w_shown = 0;
    prev_b_wait = 0;
    prev_r_wait = 0;
    vif.aw_valid <= 1'b0;
    vif.w_valid <= 1'b0;
    vif.ar_valid <= 1'b0;
  endfunction

  function axi_ax_t pack_ax(bsl_axi_txn t);
    axi_ax_t ax;
    ax = '0;
    ax.id = t.id;
    ax.addr = t.addr;
    ax.len = AXI_LEN_W'(t.len);
    ax.size = 3'(t.size);
    ax.burst = t.burst;
    ax.lock = t.lock;
    return ax;
  endfunction

  function int gap(int max);
    return (max > 0) ? int'($urandom_range(max, 0)) : 0;
  endfunction

  task run();
    vif.aw_valid <= 1'b0;
    vif.w_valid <= 1'b0;
    vif.ar_valid <= 1'b0;
    vif.b_ready <= 1'b0;
    vif.r_ready <= 1'b0;
    vif.aw <= '0;
    vif.w <= '0;
    vif.ar <= '0;
    fork
      forever begin
        @(posedge vif.clk);
        step();
      end
    join_none
  endtask

  // Sample the cycle that just ended, then drive the next one
  function void step();
    longint unsigned now;
    bsl_axi_txn t;
    now = vif.cycle;

    // Check readies during reset
    if (!prev_rst_n && (vif.aw_ready || vif.w_ready || vif.ar_ready))
      fail("a ready is high while the controller is in reset");
    if (!prev_rst_n && (vif.b_valid || vif.r_valid))
      fail("B or R valid while the controller is in reset");
    prev_rst_n = vif.rst_n;
    if (!vif.rst_n) begin
      vif.aw_valid <= 1'b0;
      vif.w_valid <= 1'b0;
      vif.ar_valid <= 1'b0;
      vif.b_ready <= 1'b0;
      vif.r_ready <= 1'b0;
      aw_shown = 0;
      ar_shown = 0;
      w_shown = 0;
      return;
    end

    // AW handshake
    if (aw_shown && vif.aw_valid && vif.aw_ready) begin
      t = aw_q.pop_front();
      model.write_accepted(t, now);
      b_pend.push_back(t);
      aw_shown = 0;
      aw_gap = gap(aw_gap_max);
      if (verbose) $display("%s: AW accepted at %0d: %s", name, now, t.describe());
    end

    // W handshake
    if (w_shown && vif.w_valid && vif.w_ready) begin
      t = w_q[0];
      if (vif.w.last != (w_beat == t.len)) fail("WLAST driven wrongly");
      w_beat++;
      w_shown = 0;
      w_gap = gap(w_gap_max);
      if (w_beat > t.len) begin
        t.w_done = 1;
        t.last_w_cycle = now;
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end

    // B response
    if (prev_b_wait && (!vif.b_valid || vif.b !== prev_b)) fail("B changed or dropped before BREADY");
    if (vif.b_valid && vif.b_ready) begin
      if (b_pend.size() == 0) begin
        fail($sformatf("B with ID %0d and no write outstanding", vif.b.id));
      end else begin
        t = b_pend.pop_front();
        if (vif.b.id !== t.id) fail($sformatf("B ID %0d, expected %0d (%s)", vif.b.id, t.id, t.describe()));
        if (!t.w_done || t.last_w_cycle >= now) fail($sformatf("B before the last W beat (%s)", t.describe()));
        model.write_response(t, vif.b.resp, now);
        t.done = 1;
        writes_done++;
        if (verbose) $display("%s: B %s at %0d: %s", name, vif.b.resp.name(), now, t.describe());
      end
    end
    prev_b_wait = vif.b_valid && !vif.b_ready;
    prev_b = vif.b;

    // AR handshake
    if (ar_shown && vif.ar_valid && vif.ar_ready) begin
      t = ar_q.pop_front();
      model.read_accepted(t, now);
      r_pend.push_back(t);
      ar_shown = 0;
      ar_gap = gap(ar_gap_max);
      if (verbose) $display("%s: AR accepted at %0d: %s", name, now, t.describe());
    end

    // R beats
    if (prev_r_wait && (!vif.r_valid || vif.r !== prev_r)) fail("R changed or dropped before RREADY");
    if (vif.r_valid && !vif.r_ready) stall_cycles++;
    if (vif.r_valid && vif.r_ready) begin
      if (r_pend.size() == 0) begin
        fail($sformatf("R with ID %0d and no read outstanding", vif.r.id));
      end else begin
        t = r_pend[0];
        if (vif.r.id !== t.id) fail($sformatf("R ID %0d, expected %0d (%s)", vif.r.id, t.id, t.describe()));
        t.rdata.push_back(vif.r.data);
        t.rresp.push_back(vif.r.resp);
        r_beats++;
        if (vif.r.last != (t.rdata.size() == t.len + 1))
          fail($sformatf("RLAST %0b on beat %0d of %0d (%s)", vif.r.last, t.rdata.size() - 1, t.len + 1,
                         t.describe()));
        if (vif.r.last || t.rdata.size() == t.len + 1) begin
          void'(r_pend.pop_front());
          model.read_complete(t, now);
          t.done = 1;
          reads_done++;
          if (verbose) $display("%s: R done at %0d: %s", name, now, t.describe());
        end
      end
    end
    prev_r_wait = vif.r_valid && !vif.r_ready;
    prev_r = vif.r;

    // Drive AW
    if (!aw_shown) begin
      if (aw_gap > 0) aw_gap--;
      else if (aw_q.size() > 0 && b_pend.size() < max_writes) begin
        vif.aw <= pack_ax(aw_q[0]);
        aw_shown = 1;
      end
    end
    vif.aw_valid <= aw_shown;

    // Drive W
    if (!w_shown) begin
      if (w_gap > 0) w_gap--;
      else if (w_q.size() > 0) begin
        vif.w.data <= w_q[0].data[w_beat];
        vif.w.strb <= w_q[0].strb[w_beat];
        vif.w.last <= (w_beat == w_q[0].len);
        w_shown = 1;
      end
    end
    vif.w_valid <= w_shown;

    // Drive AR
    if (!ar_shown) begin
      if (ar_gap > 0) ar_gap--;
      else if (ar_q.size() > 0 && r_pend.size() < max_reads) begin
        vif.ar <= pack_ax(ar_q[0]);
        ar_shown = 1;
      end
    end
    vif.ar_valid <= ar_shown;

    // Drive B and R readies
    vif.b_ready <= ($urandom_range(99, 0) < b_ready_pct);
    vif.r_ready <= !r_hold && ($urandom_range(99, 0) < r_ready_pct);
  endfunction
endclass
