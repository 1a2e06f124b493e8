// Transaction-level reference model

package bsl_ref_pkg;

  import bsl_axi_pkg::*;

  localparam longint unsigned NEVER = 64'hffff_ffff_ffff_ffff;
  localparam int AUDIO_LATENCY_BOUND = 150;
  localparam int STAT_PORTS = 4;

  // The merged bytes of one burst in one 16-byte row
  class bsl_write_record;
    longint unsigned       row;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    int                    port;
    int                    seq;
    longint unsigned       aw_t;
    longint unsigned       b_t;
    bit                    maybe;
    bit                    durable;
  endclass

  // One AXI burst as the masters issue it and the model judges it
  class bsl_axi_txn;
    bit                    write;
    int                    port;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
    int                    size;
    axi_burst_e            burst;
    bit                    lock;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    logic [AXI_DATA_W-1:0] rdata[$];
    axi_resp_e             rresp[$];
    axi_resp_e             bresp;
    axi_resp_e             expected;
    int                    seq;
    longint unsigned       accept_cycle;
    longint unsigned       last_w_cycle;
    longint unsigned       done_cycle;
    bit                    accepted;
    bit                    w_done;
    bit                    done;
    bit                    abandoned;
    bit                    skip_data_check;
    bsl_write_record               records[$];

    function new(bit write, int port, logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr,
                 int len, int size, axi_burst_e burst);
      this.write = write;
      this.port = port;
      this.id = id;
      this.addr = addr;
      this.len = len;
      this.size = size;
      this.burst = burst;
      last_w_cycle = NEVER;
    endfunction

    function int bytes_per_beat();
      return 1 << size;
    endfunction

    function logic [AXI_ADDR_W-1:0] aligned_addr();
      return (addr >> size) << size;
    endfunction

    function logic [AXI_ADDR_W-1:0] wrap_base();
      longint unsigned total;
      total = longint'(bytes_per_beat()) * (len + 1);
      return addr - (addr % total);
    endfunction

    // Address of beat i by the AXI burst rules
    function logic [AXI_ADDR_W-1:0] beat_addr(int i);
      longint unsigned total;
      case (burst)
        BURST_FIXED: return addr;
        BURST_WRAP: begin
          total = longint'(bytes_per_beat()) * (len + 1);
          return wrap_base() + ((aligned_addr() - wrap_base() + longint'(i) * bytes_per_beat()) % total);
        end
        default: return (i == 0) ? addr : aligned_addr() + longint'(i) * bytes_per_beat();
      endcase
    endfunction

    // Byte lanes that beat i may carry
    function logic [AXI_STRB_W-1:0] lanes(int i);
      logic [AXI_ADDR_W-1:0] a;
      logic [AXI_STRB_W-1:0] m;
      int first;
      int last;
      a = beat_addr(i);
      first = int'(a[3:0]);
      last = int'((((a >> size) << size) % 16) + bytes_per_beat() - 1);
      m = '0;
      for (int k = first; k <= last; k++) m[k] = 1'b1;
      return m;
    endfunction

    // Lowest and highest byte that the burst covers
    function void range(output longint unsigned lo, output longint unsigned hi);
      case (burst)
        BURST_FIXED: begin
          lo = addr;
          hi = aligned_addr() + bytes_per_beat() - 1;
        end
        BURST_WRAP: begin
          lo = wrap_base();
          hi = wrap_base() + longint'(bytes_per_beat()) * (len + 1) - 1;
        end
        default: begin
          lo = addr;
          hi = aligned_addr() + longint'(bytes_per_beat()) * (len + 1) - 1;
        end
      endcase
    endfunction

    function string describe();
      return $sformatf("%s port %0d id %0d addr 0x%09h len %0d size %0d %s",
                       write ? "write" : "read", port, id, addr, len, size, burst.name());
    endfunction
  endclass

  class bsl_ref_model;
    longint unsigned capacity;
    bsl_write_record         rows[longint unsigned][$];
    bsl_axi_txn      reads_out[$];
    bsl_axi_txn      writes_out[$];
    int              seq;
    int              errors;
    int              reads_checked;
    int              writes_checked;
    int              bytes_checked;
    int              max_errors_shown = 20;

    int              covered[string];

    bit              audio_check;
    int              audio_bound = AUDIO_LATENCY_BOUND;
    longint unsigned audio_worst;
    longint unsigned audio_total;
    int              audio_reads;
    longint unsigned exempt_from[$];
    longint unsigned exempt_to[$];
    int              audio_exempt;
    longint unsigned audio_exempt_worst;

    // Completed bursts for the per-port counters, and the firmware window
    bsl_axi_txn      completed[$];
    longint unsigned stat_from;
    longint unsigned stat_to;
    bit              stat_open;
    longint unsigned stat_bursts[STAT_PORTS][2];
    longint unsigned stat_bytes[STAT_PORTS][2];
    longint unsigned stat_latency_sum[STAT_PORTS][2];
    longint unsigned stat_latency_max[STAT_PORTS][2];

    function new(longint unsigned capacity);
      this.capacity = capacity;
    endfunction

    function void fail(string msg);
      errors++;
      if (errors <= max_errors_shown) $error("ref: %s", msg);
    endfunction

    // Response that the interface specification requires
    function axi_resp_e predict(bsl_axi_txn t);
      longint unsigned lo;
      longint unsigned hi;
      t.range(lo, hi);
      if (t.burst == BURST_RSVD) return RESP_SLVERR;
      if (t.burst == BURST_WRAP && !(t.len inside {1, 3, 7, 15})) return RESP_SLVERR;
      if (t.burst == BURST_INCR && (lo >> 12) != (hi >> 12)) return RESP_SLVERR;
      if (hi >= capacity) return RESP_DECERR;
      return RESP_OKAY;
    endfunction

    // A write to byte k of w2's row orders w after it for reads from at
    function bit dominated(bsl_write_record w, bsl_write_record w2, int k, longint unsigned at);
      if (w2 == w || !w2.strb[k] || w2.maybe || w2.b_t == NEVER || w2.b_t >= at) return 0;
      if (w.b_t != NEVER && w2.aw_t > w.b_t) return 1;
      return w2.port == w.port && w2.seq > w.seq;
    endfunction

    function bit byte_dominated(longint unsigned row, bsl_write_record w, int k, longint unsigned at);
      bsl_write_record list[$];
      list = rows[row];
      foreach (list[j]) if (dominated(w, list[j], k, at)) return 1;
      return 0;
    endfunction

    // Drop records that no outstanding or future read can see
    function void prune(longint unsigned row, longint unsigned now);
      longint unsigned horizon;
      bsl_write_record keep[$];
      bsl_write_record list[$];
      bit live;
      horizon = now;
      foreach (reads_out[i]) if (reads_out[i].accept_cycle < horizon) horizon = reads_out[i].accept_cycle;
      if (!rows.exists(row)) return;
      list = rows[row];
      foreach (list[j]) begin
        live = 0;
        for (int k = 0; k < AXI_STRB_W; k++)
          if (list[j].strb[k] && !byte_dominated(row, list[j], k, horizon)) live = 1;
        if (live) keep.push_back(list[j]);
      end
      rows[row] = keep;
    endfunction

    // Count a cover point
    function void count_cover(string name);
      covered[name] = covered.exists(name) ? covered[name] + 1 : 1;
    endfunction

    function void cover_burst(bsl_axi_txn t);
      count_cover($sformatf("%s %s size %0d", t.write ? "write" : "read", t.burst.name(), t.size));
      if (t.addr % (1 << t.size) != 0) count_cover($sformatf("%s unaligned start", t.write ? "write" : "read"));
      if (t.size < 4) count_cover($sformatf("%s narrow", t.write ? "write" : "read"));
      if (t.expected != RESP_OKAY) count_cover($sformatf("%s %s", t.write ? "write" : "read", t.expected.name()));
    endfunction

    // AW handshake
    function void write_accepted(bsl_axi_txn t, longint unsigned cycle);
      bsl_write_record by_row[longint unsigned];
      longint unsigned row;
      t.accept_cycle = cycle;
      t.accepted = 1;
      t.expected = predict(t);
      t.seq = seq++;
      cover_burst(t);
      writes_out.push_back(t);
      if (t.expected != RESP_OKAY) return;
      // Merge the beats of a burst row by row, except FIXED beats, which
      // are separate pieces, so a read may see any one of them
      for (int i = 0; i <= t.len; i++) begin
        bsl_write_record w;
        row = t.beat_addr(i) >> 4;
        if (t.burst == BURST_FIXED || !by_row.exists(row)) begin
          w = new();
          w.row = row;
          w.data = '0;
          w.strb = '0;
          w.port = t.port;
          w.seq = t.seq * (1 << AXI_LEN_W) + ((t.burst == BURST_FIXED) ? i : 0);
          w.aw_t = cycle;
          w.b_t = NEVER;
          t.records.push_back(w);
          rows[row].push_back(w);
          if (t.burst != BURST_FIXED) by_row[row] = w;
        end else begin
          w = by_row[row];
        end
        for (int k = 0; k < AXI_STRB_W; k++) begin
          if (t.strb[i][k]) begin
            w.data[8*k +: 8] = t.data[i][8*k +: 8];
            w.strb[k] = 1'b1;
          end
        end
      end
    endfunction

    // B handshake
    function void write_response(bsl_axi_txn t, axi_resp_e resp, longint unsigned cycle);
      int index;
      index = -1;
      foreach (writes_out[i]) begin
        if (writes_out[i].port == t.port && writes_out[i].id == t.id) begin
          index = i;
          break;
        end
      end
      if (index < 0 || writes_out[index] != t)
        fail($sformatf("B out of order for ID %0d on port %0d (%s)", t.id, t.port, t.describe()));
      foreach (writes_out[i]) begin
        if (writes_out[i] == t) begin
          writes_out.delete(i);
          break;
        end
      end
      writes_checked++;
      t.bresp = resp;
      t.done_cycle = cycle;
      if (stat_open) completed.push_back(t);
      if (resp != t.expected)
        fail($sformatf("B response %s, expected %s (%s)", resp.name(), t.expected.name(), t.describe()));
      foreach (t.records[i]) t.records[i].b_t = cycle;
      foreach (t.records[i]) prune(t.records[i].row, cycle);
    endfunction

    // AR handshake
    function void read_accepted(bsl_axi_txn t, longint unsigned cycle);
      t.accept_cycle = cycle;
      t.accepted = 1;
      t.expected = predict(t);
      t.seq = seq++;
      cover_burst(t);
      reads_out.push_back(t);
    endfunction

    // Check one byte of read data against every write it may legally see
    function bit byte_ok(longint unsigned row, int k, logic [7:0] value, longint unsigned at,
                         output string seen);
      bit settled;
      bit ok;
      bsl_write_record list[$];
      settled = 0;
      ok = 0;
      seen = "";
      if (rows.exists(row)) begin
        list = rows[row];
        foreach (list[j]) begin
          bsl_write_record w;
          w = list[j];
          if (!w.strb[k]) continue;
          if (!w.maybe && w.b_t != NEVER && w.b_t < at) settled = 1;
          if (byte_dominated(row, w, k, at)) continue;
          seen = {seen, $sformatf(" %02h", w.data[8*k +: 8])};
          if (w.b_t == NEVER || w.b_t >= at) count_cover("read meets a write in flight");
          if (w.data[8*k +: 8] === value) ok = 1;
        end
      end
      if (!settled) begin
        seen = {seen, " (never written)"};
        ok = 1;
      end
      return ok;
    endfunction

    // Last R beat
    function void read_complete(bsl_axi_txn t, longint unsigned cycle);
      int index;
      longint unsigned row;
      string allowed;
      index = -1;
      foreach (reads_out[i]) begin
        if (reads_out[i].port == t.port && reads_out[i].id == t.id) begin
          index = i;
          break;
        end
      end
      if (index < 0 || reads_out[index] != t)
        fail($sformatf("R out of order for ID %0d on port %0d (%s)", t.id, t.port, t.describe()));
      reads_checked++;
      t.done_cycle = cycle;
      if (stat_open) completed.push_back(t);
      if (t.rdata.size() != t.len + 1)
        fail($sformatf("%0d R beats, expected %0d (%s)", t.rdata.size(), t.len + 1, t.describe()));
      foreach (t.rresp[i]) begin
        if (t.rresp[i] != t.expected) begin
          fail($sformatf("R beat %0d response %s, expected %s (%s)", i, t.rresp[i].name(),
                         t.expected.name(), t.describe()));
          break;
        end
      end
      if (t.expected == RESP_OKAY && !t.skip_data_check) begin
        for (int i = 0; i <= t.len && i < t.rdata.size(); i++) begin
          row = t.beat_addr(i) >> 4;
          for (int k = 0; k < AXI_STRB_W; k++) begin
            bytes_checked++;
            if (!byte_ok(row, k, t.rdata[i][8*k +: 8], t.accept_cycle, allowed)) begin
              fail($sformatf("beat %0d byte 0x%09h read %02h, allowed%s (%s, accepted at %0d)",
                             i, (row << 4) + k, t.rdata[i][8*k +: 8], allowed, t.describe(),
                             t.accept_cycle));
              break;
            end
          end
        end
      end
      foreach (reads_out[i]) begin
        if (reads_out[i] == t) begin
          reads_out.delete(i);
          break;
        end
      end
      if (t.port == 0 && t.expected == RESP_OKAY) audio_latency(cycle - t.accept_cycle, t);
    endfunction

    // Counter control acting at the end of the given cycle. A burst that
    // completes in that cycle counts after the write, so the snapshot leaves
    // it out and a new window takes it.
    function void stat_control(longint unsigned cycle, bit start, bit stop, bit snapshot);
      if (snapshot) stat_snapshot(cycle);
      if (start) begin
        bsl_axi_txn keep[$];
        foreach (completed[i]) if (completed[i].done_cycle >= cycle) keep.push_back(completed[i]);
        completed = keep;
        stat_from = cycle;
        stat_to = NEVER;
        stat_open = 1;
      end
      if (stop && stat_open && stat_to == NEVER) stat_to = cycle;
    endfunction

    function void stat_snapshot(longint unsigned cycle);
      for (int p = 0; p < STAT_PORTS; p++) begin
        for (int d = 0; d < 2; d++) begin
          stat_bursts[p][d] = 0;
          stat_bytes[p][d] = 0;
          stat_latency_sum[p][d] = 0;
          stat_latency_max[p][d] = 0;
        end
      end
      foreach (completed[i]) begin
        bsl_axi_txn t;
        longint unsigned latency;
        int d;
        t = completed[i];
        if (t.done_cycle < stat_from || t.done_cycle >= cycle || t.done_cycle >= stat_to) continue;
        d = t.write ? 1 : 0;
        latency = t.done_cycle - t.accept_cycle;
        stat_bursts[t.port][d]++;
        stat_bytes[t.port][d] += longint'(t.len + 1) << t.size;
        stat_latency_sum[t.port][d] += latency;
        if (latency > stat_latency_max[t.port][d]) stat_latency_max[t.port][d] = latency;
      end
    endfunction

    // Switch windows, outside which the audio bound applies
    function void exempt_begin(longint unsigned cycle);
      exempt_from.push_back(cycle);
      exempt_to.push_back(NEVER);
    endfunction

    function void exempt_end(longint unsigned cycle);
      if (exempt_to.size() > 0) exempt_to[$] = cycle;
    endfunction

    function bit exempt(bsl_axi_txn t);
      foreach (exempt_from[i]) if (t.accept_cycle <= exempt_to[i] && t.done_cycle >= exempt_from[i]) return 1;
      return 0;
    endfunction

    // Audio read latency, address accepted to last data
    function void audio_latency(longint unsigned cycles, bsl_axi_txn t);
      if (exempt(t)) begin
        audio_exempt++;
        if (cycles > audio_exempt_worst) audio_exempt_worst = cycles;
        return;
      end
      audio_reads++;
      audio_total += cycles;
      if (cycles > audio_worst) audio_worst = cycles;
      if (audio_check && cycles > audio_bound)
        fail($sformatf("audio read latency %0d cycles over the bound of %0d (%s)", cycles,
                       audio_bound, t.describe()));
    endfunction

    // Every completed write has reached the DRAM, as the caller saw the
    // command bus idle
    function void mark_durable();
      bsl_write_record list[$];
      foreach (rows[r]) begin
        list = rows[r];
        foreach (list[j]) if (list[j].b_t != NEVER) list[j].durable = 1;
      end
    endfunction

    // Controller reset: outstanding writes, and completed ones that may still
    // have been queued, may or may not have reached the DRAM
    function void abandon_all(longint unsigned cycle);
      bsl_write_record list[$];
      foreach (writes_out[i]) begin
        writes_out[i].abandoned = 1;
        foreach (writes_out[i].records[j]) begin
          writes_out[i].records[j].maybe = 1;
          writes_out[i].records[j].b_t = cycle;
        end
      end
      foreach (rows[r]) begin
        list = rows[r];
        foreach (list[j]) if (!list[j].durable) list[j].maybe = 1;
      end
      foreach (reads_out[i]) reads_out[i].abandoned = 1;
      writes_out.delete();
      reads_out.delete();
    endfunction

    function int outstanding();
      return reads_out.size() + writes_out.size();
    endfunction

    function void report();
      $display("ref: %0d reads (%0d bytes) and %0d writes checked, %0d errors", reads_checked,
               bytes_checked, writes_checked, errors);
      foreach (covered[name]) $display("ref: cover %s: %0d", name, covered[name]);
      if (audio_reads > 0)
        $display("ref: audio reads %0d, latency worst %0d mean %0d cycles (bound %0d)", audio_reads,
                 audio_worst, audio_total / audio_reads, audio_bound);
      if (audio_exempt > 0)
        $display("ref: audio reads in switch windows %0d, latency worst %0d cycles (no bound)", audio_exempt,
                 audio_exempt_worst);
    endfunction
  endclass

endpackage
