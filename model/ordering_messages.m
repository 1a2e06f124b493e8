-- Request ordering messages

-- Port 0 is the audio port and port 1 a best-effort port, both on one
-- channel and one 64-byte block. Every mailbox holds one message, and a
-- message that its receiver does not expect in its state is an error.

const
  NUM_PORTS: 2;
  AUDIO: 0;
  REQUESTS: 2;
  DEPTH: 3;
  RESERVED: 1;
  NUM_SLOTS: 2;
  NUM_VALUES: 3;
  NUM_KINDS: 5;
  HIGH_WM: 2;
  LOW_WM: 0;

  -- Rejected rules. Set one to true to reproduce its counterexample.
  NO_AUDIO_HOLD: false;
  PLAN_AUDIO_GROUPS: false;
  WATERMARK_ONLY: false;

type
  Port: 0..NUM_PORTS-1;
  Idx: 0..DEPTH-1;
  SlotIdx: 0..NUM_SLOTS-1;
  RSlot: 0..REQUESTS-1;
  Half: 0..1;
  Value: 0..NUM_VALUES;
  Data: 0..NUM_VALUES+1;
  Kind: 0..NUM_KINDS-1;
  Count: 0..REQUESTS;
  Group: enum { READS, WRITES };
  SlotState: enum { SLOT_FREE, SLOT_FILLING, SLOT_READY, SLOT_SENT };
  RBufState: enum { RB_FREE, RB_WAIT, RB_DATA };

  Piece: record
    full: boolean;
    kind: Kind;
    port: Port;
    rslot: RSlot;
    wslot: SlotIdx;
    after_audio: boolean;
  end;

  Entry: record
    valid: boolean;
    piece: Piece;
    fwd: boolean;
    expect: array[Half] of Value;
  end;

var
  -- Ports: accepted head piece, read buffer, responses counted
  issued: array[Port] of Count;
  head: array[Port] of Piece;
  rbuf: array[Port] of array[RSlot] of record
    state: RBufState;
    expect: array[Half] of Value;
    data: array[Half] of Data;
  end;
  rnext: array[Port] of RSlot;
  rtake: array[Port] of RSlot;
  writes_open: array[Port] of Count;
  audio_open: boolean;

  -- Arbiter to queue and port to write data buffer
  admit: Piece;
  wdata: record
    full: boolean;
    slot: SlotIdx;
    value: Value;
  end;

  -- Queue
  entries: array[Idx] of Entry;
  dep: array[Idx] of array[Idx] of boolean;
  older: array[Idx] of array[Idx] of boolean;
  group: Group;

  -- Write data buffer and DRAM
  slots: array[SlotIdx] of record
    state: SlotState;
    data: array[Half] of Value;
    forwards: 0..DEPTH;
  end;
  slot_value: array[SlotIdx] of Value;
  dram: array[Half] of Value;
  newest: array[Half] of Value;
  next_value: Value;

  -- Read return path
  ret: record
    full: boolean;
    port: Port;
    rslot: RSlot;
    data: array[Half] of Data;
  end;

-- Kinds: 0 read low, 1 read 64 bytes, 2 write low, 3 masked write low,
-- 4 write 64 bytes
function is_write(k: Kind): boolean;
begin
  return k >= 2;
end;

function covers(k: Kind; h: Half): boolean;
begin
  return h = 0 | k = 1 | k = 4;
end;

function strobes_full(k: Kind; h: Half): boolean;
begin
  return covers(k, h) & k != 3 & k >= 2;
end;

function free_entries(): 0..DEPTH;
var n: 0..DEPTH;
begin
  n := 0;
  for i: Idx do
    if !entries[i].valid then n := n + 1; end;
  end;
  return n;
end;

function has_dep(i: Idx): boolean;
begin
  return exists j: Idx do dep[i][j] end;
end;

-- An audio entry depends on i, directly or through one more entry
function audio_chain(i: Idx): boolean;
begin
  return exists a: Idx do
    entries[a].valid & entries[a].piece.port = AUDIO
      & (a = i | dep[a][i]
         | exists k: Idx do dep[a][k] & dep[k][i] end)
  end;
end;

function audio_queued(): boolean;
begin
  return exists a: Idx do
    entries[a].valid & entries[a].piece.port = AUDIO
  end;
end;

-- Ready apart from the read/write group
function ready(i: Idx): boolean;
begin
  if !entries[i].valid | has_dep(i) then
    return false;
  end;
  alias p: entries[i].piece do
    -- A forward may follow its write's column command, so the slot stays
    -- readable until it is freed
    if is_write(p.kind) & slots[p.wslot].state != SLOT_READY then
      return false;
    end;
    if entries[i].fwd & slots[p.wslot].state != SLOT_READY
       & slots[p.wslot].state != SLOT_SENT then
      return false;
    end;
    if !is_write(p.kind) & ret.full then
      return false;
    end;
    -- Only the audio chain reaches the audio bank while audio is queued
    if p.port != AUDIO & audio_queued() & !audio_chain(i) then
      return false;
    end;
  end;
  return true;
end;

function in_group(i: Idx): boolean;
begin
  if audio_chain(i) & !PLAN_AUDIO_GROUPS then
    return true;
  end;
  if entries[i].piece.port = AUDIO then
    return true;
  end;
  return is_write(entries[i].piece.kind) = (group = WRITES);
end;

function writes_counted(): 0..DEPTH;
var n: 0..DEPTH;
begin
  n := 0;
  for i: Idx do
    if entries[i].valid & is_write(entries[i].piece.kind) then
      if WATERMARK_ONLY | !has_dep(i) then n := n + 1; end;
    end;
  end;
  return n;
end;

function any_ready(write: boolean): boolean;
begin
  return exists i: Idx do
    ready(i) & is_write(entries[i].piece.kind) = write
  end;
end;

function audio_read_ready(): boolean;
begin
  return exists i: Idx do
    (ready(i) | PLAN_AUDIO_GROUPS & entries[i].valid)
      & entries[i].piece.port = AUDIO
      & !is_write(entries[i].piece.kind)
  end;
end;

function all_done(): boolean;
begin
  return (forall p: Port do
            issued[p] = REQUESTS & !head[p].full & writes_open[p] = 0
            & forall r: RSlot do rbuf[p][r].state = RB_FREE end
          end)
    & !admit.full & !wdata.full & !ret.full
    & (forall i: Idx do !entries[i].valid end)
    & (forall s: SlotIdx do slots[s].state = SLOT_FREE end);
end;

procedure clear_piece(var p: Piece);
begin
  undefine p;
  p.full := false;
end;

procedure reset_all();
begin
  for p: Port do
    issued[p] := 0;
    clear_piece(head[p]);
    for r: RSlot do
      undefine rbuf[p][r];
      rbuf[p][r].state := RB_FREE;
    end;
    rnext[p] := 0;
    rtake[p] := 0;
    writes_open[p] := 0;
  end;
  audio_open := false;
  clear_piece(admit);
  undefine wdata;
  wdata.full := false;
  for i: Idx do
    undefine entries[i];
    entries[i].valid := false;
    for j: Idx do
      dep[i][j] := false;
      older[i][j] := false;
    end;
  end;
  group := READS;
  for s: SlotIdx do
    undefine slots[s];
    slots[s].state := SLOT_FREE;
    undefine slot_value[s];
  end;
  for h: Half do
    dram[h] := 0;
    newest[h] := 0;
  end;
  next_value := 1;
  undefine ret;
  ret.full := false;
end;

startstate
begin
  reset_all();
end;

-- Start again once everything has completed
rule "restart"
  all_done()
==>
begin
  reset_all();
end;

-- Port accepts a request. The audio port keeps one open at a time.
ruleset p: Port; k: Kind do
  rule "port accepts"
    issued[p] < REQUESTS & !head[p].full
    & (p = AUDIO -> !audio_open)
    & (!is_write(k) -> rbuf[p][rnext[p]].state = RB_FREE)
  ==>
  begin
    head[p].full := true;
    head[p].kind := k;
    head[p].port := p;
    head[p].after_audio := (p != AUDIO) & audio_open;
    if !is_write(k) then
      head[p].rslot := rnext[p];
      rbuf[p][rnext[p]].state := RB_WAIT;
      rnext[p] := (rnext[p] + 1) % REQUESTS;
    end;
    if p = AUDIO then
      audio_open := true;
    end;
    issued[p] := issued[p] + 1;
  end;
end;

-- Arbiter takes a head, the audio port first
ruleset p: Port; s: SlotIdx do
  rule "arbiter takes"
    head[p].full & !admit.full
    & (is_write(head[p].kind) -> slots[s].state = SLOT_FREE & !wdata.full)
    & (!is_write(head[p].kind) -> s = 0)
    & (p = AUDIO -> free_entries() >= 1)
    & (p != AUDIO -> free_entries() > RESERVED
                     & (NO_AUDIO_HOLD | !head[AUDIO].full))
  ==>
  begin
    admit := head[p];
    if is_write(head[p].kind) then
      admit.wslot := s;
      slots[s].state := SLOT_FILLING;
      slots[s].forwards := 0;
      slot_value[s] := next_value;
      wdata.full := true;
      wdata.slot := s;
      wdata.value := next_value;
      if next_value = NUM_VALUES then next_value := 1;
      else next_value := next_value + 1; end;
    end;
    clear_piece(head[p]);
  end;
end;

-- Write data reaches the buffer
rule "write data"
  wdata.full
==>
begin
  if slots[wdata.slot].state != SLOT_FILLING then
    error "write data for a slot that was not allocated";
  end;
  slots[wdata.slot].state := SLOT_READY;
  for h: Half do
    slots[wdata.slot].data[h] := wdata.value;
  end;
  undefine wdata;
  wdata.full := false;
end;

-- Queue admits with the hazard compare, and a write is acknowledged
ruleset n: Idx do
  rule "queue admits"
    admit.full & !entries[n].valid
    & forall j: Idx do j < n -> entries[j].valid end
  ==>
  var
    newest_idx: array[Half] of 0..DEPTH;
    fwd_ok: boolean;
    src: 0..DEPTH;
    overlap: boolean;
  begin
    alias k: admit.kind do
      for h: Half do
        newest_idx[h] := DEPTH;
        if covers(k, h) then
          for j: Idx do
            if entries[j].valid & covers(entries[j].piece.kind, h) then
              if newest_idx[h] = DEPTH then
                newest_idx[h] := j;
              elsif older[j][newest_idx[h]] then
                newest_idx[h] := j;
              end;
            end;
          end;
        end;
      end;
      fwd_ok := !is_write(k);
      src := DEPTH;
      for h: Half do
        if covers(k, h) then
          if newest_idx[h] = DEPTH then
            fwd_ok := false;
          elsif src != DEPTH & src != newest_idx[h] then
            fwd_ok := false;
          else
            src := newest_idx[h];
            if !strobes_full(entries[src].piece.kind, h) then
              fwd_ok := false;
            end;
          end;
        end;
      end;

      entries[n].valid := true;
      entries[n].piece := admit;
      entries[n].fwd := fwd_ok;
      for j: Idx do
        overlap := entries[j].valid & j != n
          & (covers(k, 0) & covers(entries[j].piece.kind, 0)
             | covers(k, 1) & covers(entries[j].piece.kind, 1));
        dep[n][j] := overlap & !fwd_ok
          & (is_write(k) | is_write(entries[j].piece.kind));
        older[n][j] := entries[j].valid & j != n;
        older[j][n] := false;
      end;
      if is_write(k) then
        for h: Half do
          if covers(k, h) then newest[h] := slot_value[admit.wslot]; end;
        end;
        writes_open[admit.port] := writes_open[admit.port] + 1;
      else
        for h: Half do
          if covers(k, h) then
            entries[n].expect[h] := newest[h];
            rbuf[admit.port][admit.rslot].expect[h] := newest[h];
          end;
        end;
        if fwd_ok then
          entries[n].piece.wslot := entries[src].piece.wslot;
          slots[entries[src].piece.wslot].forwards :=
            slots[entries[src].piece.wslot].forwards + 1;
        end;
      end;
    end;
    clear_piece(admit);
  end;
end;

-- Port returns a write response
ruleset p: Port do
  rule "write response"
    writes_open[p] > 0
  ==>
  begin
    writes_open[p] := writes_open[p] - 1;
  end;
end;

-- Scheduler issues the column command or FWD of one entry
ruleset i: Idx do
  rule "issue"
    ready(i) & in_group(i)
  ==>
  begin
    alias e: entries[i] do
      if e.piece.port != AUDIO & e.piece.after_audio & audio_open then
        error "best-effort request passed an earlier audio request";
      end;
      if is_write(e.piece.kind) then
        for h: Half do
          if covers(e.piece.kind, h) then
            dram[h] := slots[e.piece.wslot].data[h];
          end;
        end;
        slots[e.piece.wslot].state := SLOT_SENT;
      else
        ret.full := true;
        ret.port := e.piece.port;
        ret.rslot := e.piece.rslot;
        for h: Half do
          if covers(e.piece.kind, h) then
            if e.fwd then
              ret.data[h] := slots[e.piece.wslot].data[h];
            else
              ret.data[h] := dram[h];
            end;
          else
            ret.data[h] := 0;
          end;
        end;
        if e.fwd then
          slots[e.piece.wslot].forwards := slots[e.piece.wslot].forwards - 1;
        end;
      end;
      if e.piece.port = AUDIO then
        audio_open := false;
        for j: Idx do
          if entries[j].valid then entries[j].piece.after_audio := false; end;
        end;
        if head[1].full then head[1].after_audio := false; end;
        if admit.full then admit.after_audio := false; end;
      end;
    end;

    -- Retire and free the write slot once nothing reads it
    for j: Idx do
      dep[j][i] := false;
      older[j][i] := false;
      older[i][j] := false;
    end;
    undefine entries[i];
    entries[i].valid := false;
    for s: SlotIdx do
      if slots[s].state = SLOT_SENT & slots[s].forwards = 0 then
        undefine slots[s];
        undefine slot_value[s];
        slots[s].state := SLOT_FREE;
      end;
    end;
  end;
end;

-- Read data reaches the port's read buffer
rule "read return"
  ret.full
==>
begin
  if rbuf[ret.port][ret.rslot].state != RB_WAIT then
    error "read data for a slot that is not waiting";
  end;
  rbuf[ret.port][ret.rslot].state := RB_DATA;
  rbuf[ret.port][ret.rslot].data := ret.data;
  undefine ret;
  ret.full := false;
end;

-- Port drains its read buffer in allocation order
ruleset p: Port do
  rule "read response"
    rbuf[p][rtake[p]].state = RB_DATA
  ==>
  begin
    alias b: rbuf[p][rtake[p]] do
      for h: Half do
        if !isundefined(b.expect[h]) then
          if b.data[h] != b.expect[h] then
            error "read returned data other than the newest write";
          end;
        end;
      end;
      undefine b;
      b.state := RB_FREE;
    end;
    rtake[p] := (rtake[p] + 1) % REQUESTS;
  end;
end;

-- Read/write group switch
rule "switch to writes"
  group = READS & !audio_read_ready() & any_ready(true)
  & (writes_counted() >= HIGH_WM | (!WATERMARK_ONLY & !any_ready(false)))
==>
begin
  group := WRITES;
end;

rule "switch to reads"
  group = WRITES
  & (audio_read_ready()
     | (any_ready(false)
        & (writes_counted() <= LOW_WM | (!WATERMARK_ONLY & !any_ready(true)))))
==>
begin
  group := READS;
end;

invariant "dependency only on a valid older entry"
  forall i: Idx do forall j: Idx do
    dep[i][j] -> (entries[i].valid & entries[j].valid & older[i][j])
  end end;

invariant "forwarded read has no dependency"
  forall i: Idx do
    (entries[i].valid & !isundefined(entries[i].fwd))
      -> (entries[i].fwd -> !has_dep(i))
  end;

cover "audio read behind a best-effort masked write"
  exists w: Idx do exists a: Idx do
    entries[w].valid & entries[w].piece.port != AUDIO
      & entries[w].piece.kind = 3
    & entries[a].valid & entries[a].piece.port = AUDIO
      & !is_write(entries[a].piece.kind) & dep[a][w]
  end end;
