-- Tag pipeline of one set, cycle by cycle, with its forwarding and S3
-- corrections. Every decision taken in S3 from the forwarded view must equal
-- the decision taken from the true tag row and MSHR table at that moment.
-- One set of two ways, three lines and two MSHRs is the smallest size at
-- which two lines fight for a way while a third is pending.

const
  WAYS: 2;
  LINES: 3;
  MSHRS: 2;

type
  way_t: 0..WAYS-1;
  line_t: 0..LINES-1;
  mshr_t: 0..MSHRS-1;
  op_t: enum { OP_NONE, OP_READ, OP_INSTALL };
  kind_t: enum { K_NONE, K_HIT, K_MERGE, K_ALLOC, K_RETURN, K_INSTALL };

  tag_t: record
    valid: boolean;
    line: line_t;
  end;

  row_t: record
    tags: array [way_t] of tag_t;
    lru: way_t;
  end;

  mshr_e: record
    busy: boolean;
    visible: boolean;
    complete: boolean;
    granted: boolean;
    line: line_t;
    way: way_t;
  end;

  view_t: record
    row: row_t;
    hit: boolean;
    hit_idx: mshr_t;
    pend: array [way_t] of boolean;
  end;

  stage_t: record
    op: op_t;
    line: line_t;
    idx: mshr_t;
  end;

  -- What an S3 operation changed, kept one cycle for the next operation
  effect_t: record
    valid: boolean;
    row: row_t;
    alloc: boolean;
    inst: boolean;
    line: line_t;
    idx: mshr_t;
    way: way_t;
  end;

var
  ram: row_t;
  mshr: array [mshr_t] of mshr_e;
  s1: stage_t;
  s2: stage_t;
  s3: stage_t;
  s2_row: row_t;
  s3_view: view_t;
  wr_inflight: effect_t;
  last_s3: effect_t;

procedure clear_stage(var s: stage_t);
begin
  s.op := OP_NONE;
  s.line := 0;
  s.idx := 0;
end;

procedure clear_effect(var e: effect_t);
begin
  e.valid := false;
  e.row := ram;
  e.alloc := false;
  e.inst := false;
  e.line := 0;
  e.idx := 0;
  e.way := 0;
end;

function other(w: way_t): way_t;
begin
  if w = 0 then return 1; else return 0; end;
end;

-- MSHR CAM and pending mask over the current table
procedure search(line: line_t; var v: view_t);
begin
  v.hit := false;
  v.hit_idx := 0;
  for w: way_t do v.pend[w] := false; end;
  for m: mshr_t do
    if mshr[m].busy & mshr[m].visible then
      if mshr[m].line = line then
        v.hit := true;
        v.hit_idx := m;
      end;
      v.pend[mshr[m].way] := true;
    end;
  end;
end;

-- S3 decision of a read on a view
procedure decide(line: line_t; v: view_t; var kind: kind_t; var way: way_t);
var
  found: boolean;
  free_m: boolean;
begin
  kind := K_NONE;
  way := 0;
  found := false;
  for w: way_t do
    if !found & v.row.tags[w].valid & v.row.tags[w].line = line then
      found := true;
      way := w;
    end;
  end;
  if found then
    kind := K_HIT;
  elsif v.hit then
    kind := K_MERGE;
    way := mshr[v.hit_idx].way;
  else
    free_m := false;
    for m: mshr_t do
      if !mshr[m].busy then free_m := true; end;
    end;
    found := false;
    -- invalid eligible way first, lowest index
    for w: way_t do
      if !found & !v.pend[w] & !v.row.tags[w].valid then
        found := true;
        way := w;
      end;
    end;
    if !found & !v.pend[v.row.lru] then
      found := true;
      way := v.row.lru;
    end;
    if !found & !v.pend[other(v.row.lru)] then
      found := true;
      way := other(v.row.lru);
    end;
    if found & free_m then
      kind := K_ALLOC;
    else
      kind := K_RETURN;
    end;
  end;
end;

function first_free(): mshr_t;
var
  pick: mshr_t;
  found: boolean;
begin
  pick := 0;
  found := false;
  for m: mshr_t do
    if !found & !mshr[m].busy then
      found := true;
      pick := m;
    end;
  end;
  return pick;
end;

-- One clock: S3 decides and writes, S2 and S1 advance, a new op enters S1
procedure clock(in_op: op_t; in_line: line_t; in_idx: mshr_t);
var
  v: view_t;
  truth: view_t;
  kind: kind_t;
  tkind: kind_t;
  way: way_t;
  tway: way_t;
  eff: effect_t;
  m: mshr_t;
  s2_next: view_t;
  pre: row_t;
begin
  pre := ram;
  clear_effect(eff);

  -- S2: RAM row read in S1, forwarded from the write in flight, CAM
  -- searched before this cycle's S3 update
  s2_next := s3_view;
  if s2.op != OP_NONE then
    s2_next.row := s2_row;
    if wr_inflight.valid then
      s2_next.row := wr_inflight.row;
    end;
    search(s2.line, s2_next);
  end;

  -- S3: correct the S2 view for the operation one ahead
  v := s3_view;
  if last_s3.valid then
    v.row := last_s3.row;
    if last_s3.alloc then
      v.pend[last_s3.way] := true;
      if last_s3.line = s3.line then
        v.hit := true;
        v.hit_idx := last_s3.idx;
      end;
    end;
    if last_s3.inst then
      if v.hit & v.hit_idx = last_s3.idx then
        v.hit := false;
      end;
      -- pending mask: the installed way is no longer reserved
      v.pend[last_s3.way] := false;
      for mm: mshr_t do
        if mm != last_s3.idx & mshr[mm].busy & mshr[mm].visible & mshr[mm].way = last_s3.way then
          v.pend[last_s3.way] := true;
        end;
      end;
    end;
  end;

  if s3.op = OP_READ then
    -- the true state at this moment
    truth.row := ram;
    search(s3.line, truth);
    decide(s3.line, truth, tkind, tway);
    decide(s3.line, v, kind, way);
    assert kind = tkind "S3 outcome differs from the true state";
    assert (kind = K_RETURN) | (way = tway) "S3 way differs from the true state";
    assert !(kind = K_ALLOC & truth.pend[way]) "a pending way became a victim";
    eff.valid := true;
    eff.row := ram;
    if kind = K_HIT then
      eff.row.lru := other(way);
    elsif kind = K_MERGE then
      eff.row.lru := other(way);
    elsif kind = K_ALLOC then
      m := first_free();
      eff.row.tags[way].valid := false;
      eff.row.lru := other(way);
      eff.alloc := true;
      eff.line := s3.line;
      eff.idx := m;
      eff.way := way;
      mshr[m].busy := true;
      mshr[m].visible := true;
      mshr[m].complete := false;
      mshr[m].granted := false;
      mshr[m].line := s3.line;
      mshr[m].way := way;
    end;
    ram := eff.row;
  elsif s3.op = OP_INSTALL then
    m := s3.idx;
    assert mshr[m].busy & mshr[m].visible "install of an entry not in the CAM";
    eff.valid := true;
    eff.row := ram;
    eff.row.tags[mshr[m].way].valid := true;
    eff.row.tags[mshr[m].way].line := mshr[m].line;
    eff.inst := true;
    eff.line := mshr[m].line;
    eff.idx := m;
    eff.way := mshr[m].way;
    mshr[m].visible := false;
    ram := eff.row;
  end;

  -- advance
  last_s3 := eff;
  s3 := s2;
  if s2.op != OP_NONE then
    s3_view := s2_next;
  end;
  s2 := s1;
  -- the S1 read sees the RAM before this cycle's S3 write
  s2_row := pre;
  wr_inflight := eff;

  s1.op := in_op;
  s1.line := in_line;
  s1.idx := in_idx;
  if in_op = OP_INSTALL then
    s1.line := mshr[in_idx].line;
  end;
end;

startstate
begin
  for w: way_t do
    ram.tags[w].valid := false;
    ram.tags[w].line := 0;
  end;
  ram.lru := 0;
  for m: mshr_t do
    mshr[m].busy := false;
    mshr[m].visible := false;
    mshr[m].complete := false;
    mshr[m].granted := false;
    mshr[m].line := 0;
    mshr[m].way := 0;
  end;
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  s2_row := ram;
  s3_view.row := ram;
  s3_view.hit := false;
  s3_view.hit_idx := 0;
  for w: way_t do s3_view.pend[w] := false; end;
  clear_effect(wr_inflight);
  clear_effect(last_s3);
end;

-- A read enters S1
ruleset l: line_t do
  rule "read"
    true
  ==>
  begin
    clock(OP_READ, l, 0);
  end;
end;

-- A complete MSHR is granted an install slot
ruleset m: mshr_t do
  rule "install"
    mshr[m].busy & mshr[m].complete & !mshr[m].granted
  ==>
  begin
    mshr[m].granted := true;
    clock(OP_INSTALL, 0, m);
  end;
end;

-- A bubble
rule "idle"
  true
==>
begin
  clock(OP_NONE, 0, 0);
end;

-- Memory returns a fill (between clocks)
ruleset m: mshr_t do
  rule "fill"
    mshr[m].busy & mshr[m].visible & !mshr[m].complete
  ==>
  begin
    mshr[m].complete := true;
  end;
end;

-- Waiting reads copied, entry freed after its install
ruleset m: mshr_t do
  rule "retire"
    mshr[m].busy & !mshr[m].visible
  ==>
  begin
    mshr[m].busy := false;
    mshr[m].complete := false;
    mshr[m].granted := false;
  end;
end;

invariant "a line is valid in at most one way"
  forall a: way_t do forall b: way_t do
    (a = b) | !(ram.tags[a].valid & ram.tags[b].valid & ram.tags[a].line = ram.tags[b].line)
  end end;

invariant "a line is in at most one visible MSHR"
  forall a: mshr_t do forall b: mshr_t do
    (a = b) | !(mshr[a].busy & mshr[a].visible & mshr[b].busy & mshr[b].visible & mshr[a].line = mshr[b].line)
  end end;

invariant "a pending line is not also valid in a way"
  forall m: mshr_t do forall w: way_t do
    !(mshr[m].busy & mshr[m].visible & ram.tags[w].valid & ram.tags[w].line = mshr[m].line)
  end end;

invariant "a reserved way holds no valid line"
  forall m: mshr_t do
    !(mshr[m].busy & mshr[m].visible & ram.tags[mshr[m].way].valid)
  end;

invariant "two visible MSHRs never reserve one way"
  forall a: mshr_t do forall b: mshr_t do
    (a = b) | !(mshr[a].busy & mshr[a].visible & mshr[b].busy & mshr[b].visible & mshr[a].way = mshr[b].way)
  end end;
