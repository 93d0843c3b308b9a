-- Request, MSHR, write-back buffer and memory messages of one set, with
-- every lookup taken atomically in S3 order. A read must return, for each
-- byte, a value that the byte held at some point between its AR and its R.
-- Responses with one ID leave in acceptance order, and every request
-- completes (no deadlock). Lines have two bytes, and a value is the number
-- of the write that stored it (0 is the initial memory contents).

const
  LINES: 2;
  BYTES: 2;
  MSHRS: 2;
  WBBS: 1;
  SLOTS: 2;
  MAXREQ: 4;
  IDS: 2;

type
  line_t: 0..LINES-1;
  byte_t: 0..BYTES-1;
  mshr_t: 0..MSHRS-1;
  wbb_t: 0..WBBS-1;
  slot_t: 0..SLOTS-1;
  val_t: 0..MAXREQ;
  seq_t: 0..MAXREQ;
  id_t: 0..IDS-1;
  strb_t: 1..3;
  ldata_t: array [byte_t] of val_t;

  sstate_t: enum { S_FREE, S_QUEUED, S_HELD, S_WAIT_MSHR, S_WAIT_WBB, S_READY };

  slot_e: record
    state: sstate_t;
    write: boolean;
    line: line_t;
    strb: strb_t;
    id: id_t;
    seq: seq_t;
    mshr: mshr_t;
    data: ldata_t;
    allowed: array [byte_t] of array [val_t] of boolean;
  end;

  way_e: record
    valid: boolean;
    dirty: boolean;
    line: line_t;
    data: ldata_t;
  end;

  fstate_t: enum { F_IDLE, F_ASKED, F_INFLIGHT, F_DONE };

  mshr_e: record
    busy: boolean;
    visible: boolean;
    bypass: boolean;
    line: line_t;
    fill: fstate_t;
    snap: ldata_t;
    data: ldata_t;
    mask: array [byte_t] of boolean;
  end;

  bstate_t: enum { B_FREE, B_READY, B_WRITTEN };

  wbb_e: record
    state: bstate_t;
    line: line_t;
    data: ldata_t;
    mask: array [byte_t] of boolean;
    bypass: boolean;
    slot: slot_t;
  end;

var
  slots: array [slot_t] of slot_e;
  way: way_e;
  mshr: array [mshr_t] of mshr_e;
  wbb: array [wbb_t] of wbb_e;
  mem: array [line_t] of array [byte_t] of val_t;
  golden: array [line_t] of array [byte_t] of val_t;
  issued: seq_t;

function has_byte(strb: strb_t; b: byte_t): boolean;
begin
  if b = 0 then return (strb = 1) | (strb = 3); else return (strb = 2) | (strb = 3); end;
end;

-- Record a new value of a byte in every outstanding read of that line
procedure set_golden(l: line_t; b: byte_t; v: val_t);
begin
  golden[l][b] := v;
  for s: slot_t do
    if slots[s].state != S_FREE & !slots[s].write & slots[s].line = l then
      slots[s].allowed[b][v] := true;
    end;
  end;
end;

procedure release();
begin
  for s: slot_t do
    if slots[s].state = S_HELD then slots[s].state := S_QUEUED; end;
  end;
end;

function free_mshr(var m: mshr_t): boolean;
var
  found: boolean;
begin
  found := false;
  for i: mshr_t do
    if !found & !mshr[i].busy then found := true; m := i; end;
  end;
  return found;
end;

function free_wbb(var e: wbb_t): boolean;
var
  found: boolean;
begin
  found := false;
  for i: wbb_t do
    if !found & wbb[i].state = B_FREE then found := true; e := i; end;
  end;
  return found;
end;

-- Older request of the same ID on the same channel still unanswered
function older_pending(s: slot_t): boolean;
begin
  for o: slot_t do
    if o != s & slots[o].state != S_FREE & slots[o].write = slots[s].write
       & slots[o].id = slots[s].id & slots[o].seq < slots[s].seq then
      return true;
    end;
  end;
  return false;
end;

-- Older same-ID write to the same line that has not passed S3
function older_write_unissued(s: slot_t): boolean;
begin
  for o: slot_t do
    if o != s & slots[o].write & slots[o].id = slots[s].id & slots[o].line = slots[s].line
       & slots[o].seq < slots[s].seq
       & (slots[o].state = S_QUEUED | slots[o].state = S_HELD) then
      return true;
    end;
  end;
  return false;
end;

-- Apply a write's bytes to a line image and to the golden value
procedure apply_write(s: slot_t; var data: ldata_t);
begin
  for b: byte_t do
    if has_byte(slots[s].strb, b) then
      data[b] := slots[s].data[b];
      set_golden(slots[s].line, b, slots[s].data[b]);
    end;
  end;
end;

-- One lookup in S3
procedure lookup(s: slot_t);
var
  l: line_t;
  m: mshr_t;
  e: wbb_t;
  hit_m: boolean;
  hm: mshr_t;
  in_wbb: boolean;
  pending: boolean;
  full: boolean;
begin
  l := slots[s].line;
  hit_m := false;
  hm := 0;
  pending := false;
  for i: mshr_t do
    if mshr[i].busy & mshr[i].visible then
      if mshr[i].line = l then hit_m := true; hm := i; end;
      if !mshr[i].bypass then pending := true; end;
    end;
  end;
  in_wbb := false;
  for i: wbb_t do
    if wbb[i].state != B_FREE & wbb[i].line = l then in_wbb := true; end;
  end;
  full := slots[s].strb = 3;

  if way.valid & way.line = l then
    -- hit
    if slots[s].write then
      apply_write(s, way.data);
      way.dirty := true;
      slots[s].state := S_READY;
    else
      for b: byte_t do slots[s].data[b] := way.data[b]; end;
      slots[s].state := S_READY;
    end;
  elsif hit_m then
    if slots[s].write & mshr[hm].bypass then
      slots[s].state := S_HELD;
    else
      -- merge
      if slots[s].write then
        apply_write(s, mshr[hm].data);
        for b: byte_t do
          if has_byte(slots[s].strb, b) then mshr[hm].mask[b] := true; end;
        end;
      end;
      slots[s].mshr := hm;
      slots[s].state := S_WAIT_MSHR;
    end;
  elsif in_wbb then
    slots[s].state := S_HELD;
  elsif pending then
    -- every eligible way reserved: bypass
    if slots[s].write then
      if free_wbb(e) then
        wbb[e].state := B_READY;
        wbb[e].line := l;
        wbb[e].bypass := true;
        wbb[e].slot := s;
        for b: byte_t do
          wbb[e].mask[b] := has_byte(slots[s].strb, b);
          wbb[e].data[b] := 0;
        end;
        apply_write(s, wbb[e].data);
        slots[s].state := S_WAIT_WBB;
      else
        slots[s].state := S_HELD;
      end;
    else
      if free_mshr(m) then
        mshr[m].busy := true;
        mshr[m].visible := true;
        mshr[m].bypass := true;
        mshr[m].line := l;
        mshr[m].fill := F_ASKED;
        for b: byte_t do mshr[m].mask[b] := false; mshr[m].data[b] := 0; mshr[m].snap[b] := 0; end;
        slots[s].mshr := m;
        slots[s].state := S_WAIT_MSHR;
      else
        slots[s].state := S_HELD;
      end;
    end;
  elsif way.valid & way.dirty & !free_wbb(e) then
    slots[s].state := S_HELD;
  elsif !(slots[s].write & full) & !free_mshr(m) then
    slots[s].state := S_HELD;
  else
    -- victim
    if way.valid & way.dirty then
      if free_wbb(e) then
        wbb[e].state := B_READY;
        wbb[e].line := way.line;
        wbb[e].bypass := false;
        wbb[e].slot := 0;
        for b: byte_t do wbb[e].mask[b] := true; wbb[e].data[b] := way.data[b]; end;
      end;
    end;
    if slots[s].write & full then
      -- full write installs at once
      way.valid := true;
      way.dirty := true;
      way.line := l;
      apply_write(s, way.data);
      slots[s].state := S_READY;
    else
      way.valid := false;
      if free_mshr(m) then
        mshr[m].busy := true;
        mshr[m].visible := true;
        mshr[m].bypass := false;
        mshr[m].line := l;
        mshr[m].fill := F_ASKED;
        for b: byte_t do mshr[m].mask[b] := false; mshr[m].data[b] := 0; mshr[m].snap[b] := 0; end;
        if slots[s].write then
          apply_write(s, mshr[m].data);
          for b: byte_t do
            if has_byte(slots[s].strb, b) then mshr[m].mask[b] := true; end;
          end;
        end;
        slots[s].mshr := m;
        slots[s].state := S_WAIT_MSHR;
      end;
    end;
  end;
end;

startstate
begin
  for s: slot_t do
    slots[s].state := S_FREE;
    slots[s].write := false;
    slots[s].line := 0;
    slots[s].strb := 3;
    slots[s].id := 0;
    slots[s].seq := 0;
    slots[s].mshr := 0;
    for b: byte_t do
      slots[s].data[b] := 0;
      for v: val_t do slots[s].allowed[b][v] := false; end;
    end;
  end;
  way.valid := false;
  way.dirty := false;
  way.line := 0;
  for b: byte_t do way.data[b] := 0; end;
  for m: mshr_t do
    mshr[m].busy := false;
    mshr[m].visible := false;
    mshr[m].bypass := false;
    mshr[m].line := 0;
    mshr[m].fill := F_IDLE;
    for b: byte_t do mshr[m].snap[b] := 0; mshr[m].data[b] := 0; mshr[m].mask[b] := false; end;
  end;
  for e: wbb_t do
    wbb[e].state := B_FREE;
    wbb[e].line := 0;
    wbb[e].bypass := false;
    wbb[e].slot := 0;
    for b: byte_t do wbb[e].data[b] := 0; wbb[e].mask[b] := false; end;
  end;
  for l: line_t do for b: byte_t do mem[l][b] := 0; golden[l][b] := 0; end; end;
  issued := 0;
end;

-- A read or a write is accepted
ruleset s: slot_t; w: boolean; l: line_t; st: strb_t; i: id_t do
  rule "accept"
    slots[s].state = S_FREE & issued < MAXREQ & (w | st = 3)
  ==>
  begin
    issued := issued + 1;
    slots[s].state := S_QUEUED;
    slots[s].write := w;
    slots[s].line := l;
    slots[s].strb := st;
    slots[s].id := i;
    slots[s].seq := issued;
    slots[s].mshr := 0;
    for b: byte_t do
      if w then slots[s].data[b] := issued; else slots[s].data[b] := 0; end;
      for v: val_t do slots[s].allowed[b][v] := false; end;
      if !w then slots[s].allowed[b][golden[l][b]] := true; end;
    end;
  end;
end;

-- A queued request passes S3
ruleset s: slot_t do
  rule "lookup"
    slots[s].state = S_QUEUED & !(slots[s].write & older_write_unissued(s))
  ==>
  begin
    lookup(s);
  end;
end;

-- Memory serves a fetch, reading its image now and answering later
ruleset m: mshr_t do
  rule "fetch"
    mshr[m].busy & mshr[m].fill = F_ASKED
  ==>
  begin
    for e: wbb_t do
      assert !(wbb[e].state != B_FREE & wbb[e].line = mshr[m].line) "fetch of a line held in the write-back buffer";
    end;
    for b: byte_t do mshr[m].snap[b] := mem[mshr[m].line][b]; end;
    mshr[m].fill := F_INFLIGHT;
  end;
end;

ruleset m: mshr_t do
  rule "fill"
    mshr[m].busy & mshr[m].fill = F_INFLIGHT
  ==>
  begin
    for b: byte_t do
      if !mshr[m].mask[b] then mshr[m].data[b] := mshr[m].snap[b]; end;
      mshr[m].snap[b] := 0;
    end;
    mshr[m].fill := F_DONE;
  end;
end;

-- Install in S3, then every waiter is answered and the entry frees
ruleset m: mshr_t do
  rule "install"
    mshr[m].busy & mshr[m].fill = F_DONE
  ==>
  var
    dirty: boolean;
  begin
    dirty := false;
    for b: byte_t do if mshr[m].mask[b] then dirty := true; end; end;
    if !mshr[m].bypass then
      way.valid := true;
      way.dirty := dirty;
      way.line := mshr[m].line;
      for b: byte_t do way.data[b] := mshr[m].data[b]; end;
    end;
    for s: slot_t do
      if slots[s].state = S_WAIT_MSHR & slots[s].mshr = m then
        if !slots[s].write then
          for b: byte_t do slots[s].data[b] := mshr[m].data[b]; end;
        end;
        slots[s].state := S_READY;
      end;
    end;
    mshr[m].busy := false;
    mshr[m].visible := false;
    mshr[m].bypass := false;
    mshr[m].line := 0;
    mshr[m].fill := F_IDLE;
    for b: byte_t do mshr[m].snap[b] := 0; mshr[m].data[b] := 0; mshr[m].mask[b] := false; end;
    release();
  end;
end;

-- Memory accepts a write-back, then answers B
ruleset e: wbb_t do
  rule "write back"
    wbb[e].state = B_READY
  ==>
  begin
    for b: byte_t do
      if wbb[e].mask[b] then mem[wbb[e].line][b] := wbb[e].data[b]; end;
    end;
    wbb[e].state := B_WRITTEN;
  end;
end;

ruleset e: wbb_t do
  rule "write response"
    wbb[e].state = B_WRITTEN
  ==>
  begin
    if wbb[e].bypass then
      slots[wbb[e].slot].state := S_READY;
    end;
    wbb[e].state := B_FREE;
    wbb[e].line := 0;
    wbb[e].bypass := false;
    wbb[e].slot := 0;
    for b: byte_t do wbb[e].data[b] := 0; wbb[e].mask[b] := false; end;
    release();
  end;
end;

-- Responses in per-ID order
ruleset s: slot_t do
  rule "respond"
    slots[s].state = S_READY & !older_pending(s)
  ==>
  begin
    if !slots[s].write then
      for b: byte_t do
        assert slots[s].allowed[b][slots[s].data[b]] "read returned a value its byte never held while it was outstanding";
      end;
    end;
    slots[s].state := S_FREE;
    for b: byte_t do
      slots[s].data[b] := 0;
      for v: val_t do slots[s].allowed[b][v] := false; end;
    end;
    slots[s].line := 0;
    slots[s].strb := 3;
    slots[s].id := 0;
    slots[s].seq := 0;
    slots[s].write := false;
    slots[s].mshr := 0;
  end;
end;

-- The run may rest once everything has been answered
rule "done"
  issued = MAXREQ & forall s: slot_t do slots[s].state = S_FREE end
==>
begin
end;

invariant "a line is never valid and pending at once"
  forall m: mshr_t do
    !(mshr[m].busy & mshr[m].visible & way.valid & way.line = mshr[m].line)
  end;

invariant "a line is in at most one visible MSHR"
  forall a: mshr_t do forall b: mshr_t do
    (a = b) | !(mshr[a].busy & mshr[a].visible & mshr[b].busy & mshr[b].visible & mshr[a].line = mshr[b].line)
  end end;

invariant "the cache holds the latest value of a valid line"
  way.valid -> forall b: byte_t do way.data[b] = golden[way.line][b] end;
