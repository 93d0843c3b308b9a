-- Home node filter pipeline of one set, cycle by cycle

const
  ENTRIES: 3;
  LINES: 3;
  WAYS: 2;
  BIBS: 1;
  -- Set false to remove the S3 compare with the previous S3's victim
  VICTIM_COMPARE: true;
  -- Set false to park even when a wake-up came while the lookup was in flight
  REISSUE: true;
  -- Set false to remove the forwarding of S3's row to S1 and S2
  FORWARD: true;

type
  entry_t: 0..ENTRIES-1;
  entry_or_none: 0..ENTRIES;
  line_t: 0..LINES-1;
  way_t: 0..WAYS-1;
  bib_t: 0..BIBS-1;
  bib_or_none: 0..BIBS;

  -- ALLOC: ReadShared, ReadUnique or Upgrade (allocates on a miss)
  -- FREE: a hit that invalidates the entry (WriteUnique, WriteBack, Evict)
  -- PLAIN: a hit or miss that leaves the entry as it is
  kind_t: enum { ALLOC, FREE, PLAIN };
  est_t: enum { E_NONE, E_WAIT, E_READY, E_FLIGHT, E_PARK_BIB, E_PARK_SET,
                E_PARK_FULL, E_ACTIVE, E_DONE };

  entry_e: record
    st: est_t;
    line: line_t;
    kind: kind_t;
    succ: entry_or_none;
    holds_way: boolean;
    way: way_t;
    bib: bib_t;
    woke: boolean;
  end;

  tag_e: record
    valid: boolean;
    line: line_t;
  end;
  row_t: array [way_t] of tag_e;

  stage_e: record
    valid: boolean;
    e: entry_t;
    row: row_t;
    bib_hit: boolean;
    bib: bib_t;
    busy: array [way_t] of boolean;
  end;

  bib_e: record
    valid: boolean;
    line: line_t;
  end;

  victim_e: record
    valid: boolean;
    line: line_t;
    bib: bib_t;
  end;

var
  entry: array [entry_t] of entry_e;
  arrived: entry_or_none;
  ram: row_t;
  bib: array [bib_t] of bib_e;
  s1: stage_e;
  s2: stage_e;
  s3: stage_e;
  last_victim: victim_e;
  -- 1 for a one-way set, 2 for a two-way set, fixed by the start state
  ways_used: 1..WAYS;

procedure clear_stage(var s: stage_e);
begin
  s.valid := false;
  undefine s.e;
  undefine s.row;
  undefine s.bib_hit;
  undefine s.bib;
  undefine s.busy;
end;

function bib_full(): boolean;
begin
  for b: bib_t do if !bib[b].valid then return false; end; end;
  return true;
end;

function free_bib(): bib_t;
begin
  for b: bib_t do if !bib[b].valid then return b; end; end;
  error "no free BIB entry";
end;

procedure park(e: entry_t; st: est_t);
begin
  if entry[e].woke & REISSUE then
    entry[e].st := E_READY;
    undefine entry[e].bib;
  else
    entry[e].st := st;
  end;
end;

-- S3: the decision for the entry in S3, writing the row and the BIB.
-- Returns the way it makes busy in this cycle, or WAYS for none.
procedure s3_decide(var row: row_t; var victim: victim_e; var made_busy: 0..WAYS);
var
  e: entry_t;
  l: line_t;
  hit: boolean;
  w: way_t;
  found: boolean;
  v: way_t;
  b: bib_t;
begin
  e := s3.e;
  l := entry[e].line;
  made_busy := WAYS;

  if VICTIM_COMPARE & last_victim.valid & last_victim.line = l then
    entry[e].bib := last_victim.bib;
    park(e, E_PARK_BIB);
    return;
  end;
  if s3.bib_hit then
    entry[e].bib := s3.bib;
    park(e, E_PARK_BIB);
    return;
  end;

  hit := false;
  for i: way_t do
    if s3.row[i].valid & s3.row[i].line = l then hit := true; w := i; end;
  end;

  if !hit & entry[e].kind = ALLOC then
    -- victim: lowest invalid way, else lowest way that is not busy
    found := false;
    for i: way_t do
      if !found & i < ways_used & !s3.row[i].valid then found := true; v := i; end;
    end;
    for i: way_t do
      if !found & i < ways_used & !s3.busy[i] then found := true; v := i; end;
    end;
    if !found then park(e, E_PARK_SET); return; end;
    if s3.row[v].valid & bib_full() then park(e, E_PARK_FULL); return; end;
    if s3.row[v].valid then
      b := free_bib();
      victim.valid := true;
      victim.line := s3.row[v].line;
      victim.bib := b;
    end;
    row[v].valid := true;
    row[v].line := l;
    hit := true;
    w := v;
  end;

  -- active
  for i: entry_t do
    if i != e & entry[i].st = E_ACTIVE & entry[i].line = l then
      error "two active transactions on one line";
    end;
    if i < e & entry[i].line = l & entry[i].st != E_DONE then
      error "a line's requests made active out of arrival order";
    end;
  end;
  entry[e].st := E_ACTIVE;
  entry[e].holds_way := false;
  if hit then
    if entry[e].kind = FREE then
      row[w].valid := false;
      undefine row[w].line;
    else
      entry[e].holds_way := true;
      entry[e].way := w;
      made_busy := w;
    end;
  end;
end;

-- One clock. The environment's events of this cycle: an arrival, a retire,
-- a BIB free and an issue, each optional.
procedure clock(arrive: boolean; al: line_t; ak: kind_t;
                ret: entry_or_none; bf: bib_or_none; iss: entry_or_none);
var
  row: row_t;
  pre: row_t;
  victim: victim_e;
  made_busy: 0..WAYS;
  next2: stage_e;
  next3: stage_e;
  tail: entry_or_none;
  woke: boolean;
begin
  pre := ram;
  row := ram;
  victim.valid := false;
  undefine victim.line;
  undefine victim.bib;
  made_busy := WAYS;
  woke := ret < ENTRIES | bf < BIBS;

  -- a wake-up in any cycle from issue to S3 re-issues the lookup
  if woke then
    for i: entry_t do
      if entry[i].st = E_FLIGHT then entry[i].woke := true; end;
    end;
  end;

  -- wake-ups reach the entries parked before this cycle
  for i: entry_t do
    if bf < BIBS & (entry[i].st = E_PARK_FULL | (entry[i].st = E_PARK_BIB & entry[i].bib = bf)) then
      entry[i].st := E_READY;
      undefine entry[i].bib;
    end;
    if ret < ENTRIES & entry[i].st = E_PARK_SET & entry[ret].holds_way then
      entry[i].st := E_READY;
    end;
  end;

  -- S2 on registered state: BIB match and busy ways
  next3 := s2;
  if s2.valid then
    next3.bib_hit := false;
    undefine next3.bib;
    for b: bib_t do
      if bib[b].valid & bib[b].line = entry[s2.e].line then
        next3.bib_hit := true;
        next3.bib := b;
      end;
    end;
    for i: way_t do next3.busy[i] := false; end;
    for i: entry_t do
      if entry[i].st = E_ACTIVE & entry[i].holds_way then next3.busy[entry[i].way] := true; end;
    end;
  end;

  -- S3
  if s3.valid then s3_decide(row, victim, made_busy); end;
  ram := row;

  -- the way S3 made busy, and its row, forwarded to S2 and S1
  if s2.valid then
    if made_busy < WAYS then next3.busy[made_busy] := true; end;
    if FORWARD then next3.row := row; end;
  end;
  next2 := s1;
  if s1.valid then
    if FORWARD then next2.row := row; else next2.row := pre; end;
  end;

  -- BIB: S3's victim is valid from the next cycle
  if bf < BIBS then
    bib[bf].valid := false;
    undefine bib[bf].line;
  end;
  if victim.valid then
    bib[victim.bib].valid := true;
    bib[victim.bib].line := victim.line;
  end;
  last_victim := victim;

  -- retire: the successor becomes the head
  if ret < ENTRIES then
    if entry[ret].succ < ENTRIES then entry[entry[ret].succ].st := E_READY; end;
    entry[ret].st := E_DONE;
    entry[ret].succ := ENTRIES;
    entry[ret].holds_way := false;
    undefine entry[ret].way;
  end;

  -- arrival: linked behind the tail of its line unless that tail retires now
  if arrive then
    tail := ENTRIES;
    for i: entry_t do
      if i < arrived & entry[i].st != E_DONE & entry[i].line = al & entry[i].succ = ENTRIES then
        tail := i;
      end;
    end;
    entry[arrived].line := al;
    entry[arrived].kind := ak;
    entry[arrived].succ := ENTRIES;
    entry[arrived].holds_way := false;
    entry[arrived].woke := false;
    if tail < ENTRIES then
      entry[tail].succ := arrived;
      entry[arrived].st := E_WAIT;
    else
      entry[arrived].st := E_READY;
    end;
    arrived := arrived + 1;
  end;

  -- the entry leaving S3 has its result
  if s3.valid then
    entry[s3.e].woke := false;
  end;

  -- shift, and issue into S1
  s3 := next3;
  s2 := next2;
  clear_stage(s1);
  if iss < ENTRIES then
    entry[iss].st := E_FLIGHT;
    entry[iss].woke := woke;
    s1.valid := true;
    s1.e := iss;
  end;
end;

-- The set starts with way 0 holding line 0 or nothing, and in a two-way
-- set with way 1 holding line 1 or nothing
ruleset two_ways: boolean; valid0: boolean; valid1: boolean do
  startstate
  begin
    for i: entry_t do
      entry[i].st := E_NONE;
      undefine entry[i].line;
      undefine entry[i].kind;
      entry[i].succ := ENTRIES;
      entry[i].holds_way := false;
      undefine entry[i].way;
      undefine entry[i].bib;
      entry[i].woke := false;
    end;
    arrived := 0;
    for w: way_t do
      ram[w].valid := false;
      undefine ram[w].line;
    end;
    if valid0 then
      ram[0].valid := true;
      ram[0].line := 0;
    end;
    if two_ways then ways_used := 2; else ways_used := 1; end;
    if two_ways & valid1 then
      ram[1].valid := true;
      ram[1].line := 1;
    end;
    for b: bib_t do
      bib[b].valid := false;
      undefine bib[b].line;
    end;
    clear_stage(s1);
    clear_stage(s2);
    clear_stage(s3);
    last_victim.valid := false;
    undefine last_victim.line;
    undefine last_victim.bib;
  end;
end;

ruleset arrive: boolean; al: line_t; ak: kind_t; ret: entry_or_none; bf: bib_or_none; iss: entry_or_none do
  rule "clock"
    (arrive -> arrived < ENTRIES)
    & (!arrive -> (al = 0 & ak = ALLOC))
    & (ret < ENTRIES -> entry[ret].st = E_ACTIVE)
    & (bf < BIBS -> bib[bf].valid)
    & (iss < ENTRIES -> entry[iss].st = E_READY)
  ==>
  begin
    clock(arrive, al, ak, ret, bf, iss);
  end;
end;

invariant "a line is never in the filter and the BIB at once"
  forall w: way_t do forall b: bib_t do
    !(ram[w].valid & bib[b].valid & ram[w].line = bib[b].line)
  end end;

invariant "no transaction is active on a line in the BIB"
  forall i: entry_t do forall b: bib_t do
    !(entry[i].st = E_ACTIVE & bib[b].valid & bib[b].line = entry[i].line)
  end end;

invariant "a line is valid in at most one way"
  forall v: way_t do forall w: way_t do
    v = w | !(ram[v].valid & ram[w].valid & ram[v].line = ram[w].line)
  end end;

invariant "a busy way keeps its line"
  forall i: entry_t do
    (entry[i].st = E_ACTIVE & entry[i].holds_way)
    -> (ram[entry[i].way].valid & ram[entry[i].way].line = entry[i].line)
  end;

invariant "an entry parked on a BIB entry waits for its own line"
  forall i: entry_t do
    entry[i].st = E_PARK_BIB -> (bib[entry[i].bib].valid & bib[entry[i].bib].line = entry[i].line)
  end;

invariant "an entry parked on the set waits for a way holder"
  forall i: entry_t do
    entry[i].st = E_PARK_SET -> exists j: entry_t do entry[j].st = E_ACTIVE & entry[j].holds_way end
  end;

invariant "an entry parked on the BIB waits while it is full"
  forall i: entry_t do
    entry[i].st = E_PARK_FULL -> bib_full()
  end;

liveness "every request can complete"
  forall i: entry_t do entry[i].st = E_NONE | entry[i].st = E_DONE end;
