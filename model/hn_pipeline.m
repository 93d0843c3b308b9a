-- Home node filter pipeline of one set, cycle by cycle, with the reservation
-- of the bounded waits

const
  ENTRIES: 3;
  LINES: 3;
  WAYS: 2;
  BIBS: 1;
  ARRIVALS: LINES * 3;
  -- Set false to remove the S3 compare with the previous S3's victim
  VICTIM_COMPARE: true;
  -- Set false to park even when a wake-up came while the lookup was in flight
  REISSUE: true;
  -- Set false to remove the forwarding of S3's row to S1 and S2
  FORWARD: true;
  -- Set false to hold back only the allocations of the holder's set, as the
  -- first form of the scheme did: then a hit of another request can make the
  -- way that a retire freed busy again before the holder's lookup (H14)
  HOLD_SET: true;

type
  entry_t: 0..ENTRIES-1;
  arrival_t: 0..ARRIVALS-1;
  arrival_or_none: 0..ARRIVALS;
  entry_or_none: 0..ENTRIES;
  line_t: 0..LINES-1;
  way_t: 0..WAYS-1;
  bib_t: 0..BIBS-1;
  bib_or_none: 0..BIBS;

  -- ALLOC: ReadShared, ReadUnique or Upgrade (allocates on a miss)
  -- FREE: a hit that invalidates the entry (WriteUnique, WriteBack, Evict)
  -- PLAIN: a hit or miss that leaves the entry as it is
  kind_t: enum { ALLOC, FREE, PLAIN };
  -- parked on its line's BIB entry, on the set, on the full BIB, or on the
  -- reservation of another request
  est_t: enum { E_NONE, E_WAIT, E_READY, E_FLIGHT, E_PARK_BIB, E_PARK_SET,
                E_PARK_FULL, E_PARK_RESV, E_ACTIVE, E_DONE };

  entry_e: record
    st: est_t;
    line: line_t;
    kind: kind_t;
    succ: entry_or_none;
    holds_way: boolean;
    way: way_t;
    bib: bib_t;
    woke: boolean;
    -- waits for a resource (see Bounded waits)
    waiting: boolean;
    -- while it holds the reservation: a BIB free, or the retire of a way
    -- holder, has come
    seen_free: boolean;
    seen_ret: boolean;
    -- the lookup in flight started after such an event
    lk_free: boolean;
    lk_ret: boolean;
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
  -- reservation holder, ENTRIES for none
  resv: entry_or_none;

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

-- Entries enter the tracker in index order
function oldest_waiting(): entry_or_none;
begin
  for i: entry_t do
    if entry[i].waiting then return i; end;
  end;
  return ENTRIES;
end;

function parked(i: entry_t): boolean;
begin
  return entry[i].st = E_PARK_SET | entry[i].st = E_PARK_FULL | entry[i].st = E_PARK_RESV;
end;

-- A lookup of e ended active or on its line's BIB entry. The holder gives up
-- the reservation, and its release wakes every waiting request.
procedure stop_waiting(e: entry_t);
begin
  entry[e].waiting := false;
  entry[e].seen_free := false;
  entry[e].seen_ret := false;
  if resv = e then
    resv := ENTRIES;
    for i: entry_t do
      if entry[i].waiting then
        if parked(i) then entry[i].st := E_READY; end;
        if entry[i].st = E_FLIGHT then entry[i].woke := true; end;
      end;
    end;
  end;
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
    stop_waiting(e);
    park(e, E_PARK_BIB);
    return;
  end;
  if s3.bib_hit then
    entry[e].bib := s3.bib;
    stop_waiting(e);
    park(e, E_PARK_BIB);
    return;
  end;

  hit := false;
  for i: way_t do
    if s3.row[i].valid & s3.row[i].line = l then hit := true; w := i; end;
  end;

  -- Holder status is taken here, at the decision. A lookup held back by the
  -- reservation is not repeated on a wake-up, because only the release
  -- lets it go on.
  if resv < ENTRIES & resv != e & (HOLD_SET | (!hit & entry[e].kind = ALLOC)) then
    entry[e].waiting := true;
    entry[e].st := E_PARK_RESV;
    return;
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
    if !found then
      if resv = e & entry[e].lk_ret then
        error "the holder found no way at its first lookup after a retire";
      end;
      entry[e].waiting := true;
      park(e, E_PARK_SET);
      return;
    end;
    if s3.row[v].valid & bib_full() then
      if resv = e & entry[e].lk_free then
        error "the holder found no BIB entry at its first lookup after a free";
      end;
      entry[e].waiting := true;
      park(e, E_PARK_FULL);
      return;
    end;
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
    if i < e & entry[i].st != E_DONE & entry[i].line = l then
      error "a line's requests made active out of arrival order";
    end;
  end;
  stop_waiting(e);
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
  free_before: boolean;
  way_ret: boolean;
begin
  pre := ram;
  row := ram;
  victim.valid := false;
  undefine victim.line;
  undefine victim.bib;
  made_busy := WAYS;
  woke := ret < ENTRIES | bf < BIBS;
  free_before := resv = ENTRIES;
  way_ret := false;
  if ret < ENTRIES then way_ret := entry[ret].holds_way; end;

  -- a wake-up in any cycle from issue to S3 re-issues the lookup
  if woke then
    for i: entry_t do
      if entry[i].st = E_FLIGHT then entry[i].woke := true; end;
    end;
  end;

  -- events that the holder has been waiting for
  if resv < ENTRIES then
    if bf < BIBS then entry[resv].seen_free := true; end;
    if way_ret then entry[resv].seen_ret := true; end;
  end;

  -- wake-ups reach the entries parked before this cycle. While the
  -- reservation is held they wake only the holder.
  for i: entry_t do
    if bf < BIBS & entry[i].st = E_PARK_BIB & entry[i].bib = bf then
      entry[i].st := E_READY;
      undefine entry[i].bib;
    end;
    if resv = ENTRIES | resv = i then
      if (bf < BIBS & entry[i].st = E_PARK_FULL) | (way_ret & entry[i].st = E_PARK_SET) then
        entry[i].st := E_READY;
      end;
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
    undefine entry[ret].line;
    undefine entry[ret].kind;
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
    entry[arrived].waiting := false;
    entry[arrived].seen_free := false;
    entry[arrived].seen_ret := false;
    entry[arrived].lk_free := false;
    entry[arrived].lk_ret := false;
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
    entry[s3.e].lk_free := false;
    entry[s3.e].lk_ret := false;
  end;

  -- shift, and issue into S1
  s3 := next3;
  s2 := next2;
  clear_stage(s1);
  if iss < ENTRIES then
    entry[iss].st := E_FLIGHT;
    entry[iss].woke := woke;
    entry[iss].lk_free := entry[iss].seen_free;
    entry[iss].lk_ret := entry[iss].seen_ret;
    s1.valid := true;
    s1.e := iss;
  end;

  -- A reservation that was free in this cycle goes to the oldest waiting
  -- request, so a release is followed by one cycle without a holder. The
  -- holder is looked up again, and a lookup of it already in flight is
  -- repeated if it ends waiting.
  if free_before then
    resv := oldest_waiting();
    if resv < ENTRIES then
      if parked(resv) then entry[resv].st := E_READY; end;
      if entry[resv].st = E_FLIGHT then entry[resv].woke := true; end;
    end;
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
      entry[i].waiting := false;
      entry[i].seen_free := false;
      entry[i].seen_ret := false;
      entry[i].lk_free := false;
      entry[i].lk_ret := false;
    end;
    arrived := 0;
    resv := ENTRIES;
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

-- An arrival is one of LINES * 3 pairs of line and kind, line * 3 + 0 for
-- ALLOC, 1 for FREE and 2 for PLAIN, or none (ARRIVALS)
function arrival_kind(a: arrival_t): kind_t;
begin
  if a % 3 = 0 then return ALLOC; end;
  if a % 3 = 1 then return FREE; end;
  return PLAIN;
end;

ruleset a: arrival_or_none; ret: entry_or_none; bf: bib_or_none; iss: entry_or_none do
  rule "clock"
    (a < ARRIVALS -> arrived < ENTRIES)
    & (ret < ENTRIES -> entry[ret].st = E_ACTIVE)
    & (bf < BIBS -> bib[bf].valid)
    & (iss < ENTRIES -> entry[iss].st = E_READY)
  ==>
  begin
    if a < ARRIVALS then
      clock(true, a / 3, arrival_kind(a), ret, bf, iss);
    else
      clock(false, 0, ALLOC, ret, bf, iss);
    end;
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

-- Another request's parked entry is woken by the release, so it needs only
-- a holder. The holder needs the event it parked for.
invariant "a parked waiting entry has a holder to wake it"
  forall i: entry_t do
    parked(i) -> (entry[i].waiting & resv < ENTRIES)
  end;

invariant "a holder parked on the set waits for a way holder"
  forall i: entry_t do
    (resv = i & entry[i].st = E_PARK_SET) ->
      exists j: entry_t do entry[j].st = E_ACTIVE & entry[j].holds_way end
  end;

invariant "a holder parked on the BIB waits while it is full"
  forall i: entry_t do
    (resv = i & entry[i].st = E_PARK_FULL) -> bib_full()
  end;

invariant "the holder is never parked on its own reservation"
  resv < ENTRIES -> entry[resv].st != E_PARK_RESV;

invariant "the reservation is held by a waiting request"
  resv < ENTRIES -> entry[resv].waiting;

invariant "a waiting request is a head that is not active"
  forall i: entry_t do
    entry[i].waiting -> (entry[i].st = E_READY | entry[i].st = E_FLIGHT | parked(i))
  end;

liveness "every request can complete"
  forall i: entry_t do entry[i].st = E_NONE | entry[i].st = E_DONE end;
