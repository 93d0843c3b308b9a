-- Home node filter pipeline of one set, cycle by cycle, with the BIB and
-- way reservations of the bounded waits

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
  -- Cycles between the release of a reservation and its assignment, at most
  RESV_GAP: 2;
  -- Set false to let another request take a BIB entry while the BIB
  -- reservation is held and only one is free
  BIB_TWO_FREE: true;
  -- Set false to let another request allocate in the set while the way
  -- reservation is held
  HOLD_ALLOC: true;
  -- Set false for the way reservation as the specification states it, which
  -- holds back only allocations: then a hit of another request can make the
  -- way that a retire freed busy again before the holder's lookup
  HOLD_HITS: true;
  -- Set false for two reservations held apart, as the specification states
  -- them: then the way reservation's holder can wait for a BIB entry while
  -- another request of its set holds the BIB reservation and waits for a
  -- way. True gives both to one holder, the oldest request that waits for
  -- either resource.
  ONE_HOLDER: true;
  -- Set true, with ENTRIES 4 and LINES 4, to run only the four requests of
  -- scenario_arrival in a one-way set, in every timing (see doc/models.rst)
  SCENARIO: false;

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
    -- waits for a BIB entry or for a way (see Bounded waits)
    wait_bib: boolean;
    wait_way: boolean;
    -- while it holds the reservation: a BIB free, or the retire of a way
    -- holder of its set, has come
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
  -- Holders of the BIB and the way reservation (ENTRIES for none), and the
  -- cycles each has been free while requests wait for its resource
  resv_bib: entry_or_none;
  resv_way: entry_or_none;
  gap_bib: 0..RESV_GAP;
  gap_way: 0..RESV_GAP;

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

function bib_free_count(): 0..BIBS;
var n: 0..BIBS;
begin
  n := 0;
  for b: bib_t do if !bib[b].valid then n := n + 1; end; end;
  return n;
end;

-- Oldest request that waits for a BIB entry (for_bib true) or a way, or with
-- ONE_HOLDER for either, ENTRIES for none. Entries enter the tracker in index
-- order.
function oldest_waiter(for_bib: boolean): entry_or_none;
begin
  for i: entry_t do
    if ((for_bib | ONE_HOLDER) & entry[i].wait_bib) | ((!for_bib | ONE_HOLDER) & entry[i].wait_way)
    then
      return i;
    end;
  end;
  return ENTRIES;
end;

-- A lookup of e ended active or waiting for its line in the BIB: it waits
-- for neither resource and gives up any reservation it holds
procedure release(e: entry_t);
begin
  entry[e].wait_bib := false;
  entry[e].wait_way := false;
  entry[e].seen_free := false;
  entry[e].seen_ret := false;
  if resv_bib = e then resv_bib := ENTRIES; end;
  if resv_way = e then resv_way := ENTRIES; end;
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
  held: boolean;
begin
  e := s3.e;
  l := entry[e].line;
  made_busy := WAYS;

  if VICTIM_COMPARE & last_victim.valid & last_victim.line = l then
    entry[e].bib := last_victim.bib;
    release(e);
    park(e, E_PARK_BIB);
    return;
  end;
  if s3.bib_hit then
    entry[e].bib := s3.bib;
    release(e);
    park(e, E_PARK_BIB);
    return;
  end;

  hit := false;
  for i: way_t do
    if s3.row[i].valid & s3.row[i].line = l then hit := true; w := i; end;
  end;

  -- While another request holds the way reservation of the set, an
  -- allocation waits as if every way were busy, and with HOLD_HITS so does a
  -- hit that would make its way busy
  held := resv_way < ENTRIES & resv_way != e;
  if HOLD_HITS & held & hit & entry[e].kind != FREE then
    entry[e].wait_way := true;
    park(e, E_PARK_SET);
    return;
  end;

  if !hit & entry[e].kind = ALLOC then
    -- victim: lowest invalid way, else lowest way that is not busy
    found := false;
    if !(HOLD_ALLOC & held) then
      for i: way_t do
        if !found & i < ways_used & !s3.row[i].valid then found := true; v := i; end;
      end;
      for i: way_t do
        if !found & i < ways_used & !s3.busy[i] then found := true; v := i; end;
      end;
    end;
    if !found then
      if resv_way = e & entry[e].lk_ret then
        error "the way reservation's holder found no way at its first lookup after a retire";
      end;
      entry[e].wait_way := true;
      park(e, E_PARK_SET);
      return;
    end;
    -- The BIB holder takes an entry when one is free, another request only
    -- when two are free while the reservation is held
    if s3.row[v].valid &
       (bib_full() | (BIB_TWO_FREE & resv_bib < ENTRIES & resv_bib != e & bib_free_count() < 2)) then
      if resv_bib = e & entry[e].lk_free then
        error "the BIB reservation's holder found no BIB entry at its first lookup after a free";
      end;
      entry[e].wait_bib := true;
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
  release(e);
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
                ret: entry_or_none; bf: bib_or_none; iss: entry_or_none;
                g: boolean);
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

  -- events that a reservation's holder has been waiting for
  if bf < BIBS & resv_bib < ENTRIES then entry[resv_bib].seen_free := true; end;
  if ret < ENTRIES & resv_way < ENTRIES then
    if entry[ret].holds_way then entry[resv_way].seen_ret := true; end;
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
    entry[arrived].wait_bib := false;
    entry[arrived].wait_way := false;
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

  -- A free reservation goes to the oldest request that waits for its
  -- resource, in this cycle (g) or at the latest RESV_GAP cycles after it
  -- became free with requests waiting. A parked holder is made ready to
  -- look the filter up again at once.
  if resv_bib = ENTRIES & oldest_waiter(true) < ENTRIES then
    if g | gap_bib = RESV_GAP then
      resv_bib := oldest_waiter(true);
      gap_bib := 0;
      if entry[resv_bib].st = E_PARK_FULL | entry[resv_bib].st = E_PARK_SET then
        entry[resv_bib].st := E_READY;
        undefine entry[resv_bib].bib;
      end;
    else
      gap_bib := gap_bib + 1;
    end;
  else
    gap_bib := 0;
  end;
  if resv_way = ENTRIES & oldest_waiter(false) < ENTRIES then
    if g | gap_way = RESV_GAP then
      resv_way := oldest_waiter(false);
      gap_way := 0;
      if entry[resv_way].st = E_PARK_FULL | entry[resv_way].st = E_PARK_SET then
        entry[resv_way].st := E_READY;
        undefine entry[resv_way].bib;
      end;
    else
      gap_way := gap_way + 1;
    end;
  else
    gap_way := 0;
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
      entry[i].wait_bib := false;
      entry[i].wait_way := false;
      entry[i].seen_free := false;
      entry[i].seen_ret := false;
      entry[i].lk_free := false;
      entry[i].lk_ret := false;
    end;
    arrived := 0;
    resv_bib := ENTRIES;
    resv_way := ENTRIES;
    gap_bib := 0;
    gap_way := 0;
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

-- The scenario: way 0 may hold line 0. Entry 0 allocates line 1, entry 1
-- (B) allocates line 2, entry 2 reads line 1 without allocating (a ReadOnce
-- that makes its way busy) and entry 3 (A) allocates line 3.
function scenario_arrival(i: entry_or_none): arrival_or_none;
begin
  if i = 0 then return 3; end;
  if i = 1 then return 6; end;
  if i = 2 then return 5; end;
  if i = 3 then return 9; end;
  return ARRIVALS;
end;

assume "the scenario's set has one way"
  SCENARIO -> ways_used = 1;

ruleset a: arrival_or_none; ret: entry_or_none; bf: bib_or_none; iss: entry_or_none;
        g: boolean do
  rule "clock"
    (a < ARRIVALS -> arrived < ENTRIES)
    & (ret < ENTRIES -> entry[ret].st = E_ACTIVE)
    & (bf < BIBS -> bib[bf].valid)
    & (iss < ENTRIES -> entry[iss].st = E_READY)
    -- an early assignment only while a reservation is free and someone waits
    & (g -> ((resv_bib = ENTRIES & oldest_waiter(true) < ENTRIES)
             | (resv_way = ENTRIES & oldest_waiter(false) < ENTRIES)))
    & (SCENARIO & a < ARRIVALS -> a = scenario_arrival(arrived))
  ==>
  begin
    if a < ARRIVALS then
      clock(true, a / 3, arrival_kind(a), ret, bf, iss, g);
    else
      clock(false, 0, ALLOC, ret, bf, iss, g);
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

-- A request parked on the set or the full BIB has a wake-up to come: the
-- retire of a way holder or a BIB free if it holds the reservation (or
-- there is none), else the assignment of the reservation, which wakes it
invariant "an entry parked on the set waits for a way holder or the way reservation"
  forall i: entry_t do
    entry[i].st = E_PARK_SET ->
      ((exists j: entry_t do entry[j].st = E_ACTIVE & entry[j].holds_way end)
       | (entry[i].wait_way & resv_way != i))
  end;

invariant "an entry parked on the BIB waits while it is full or for the BIB reservation"
  forall i: entry_t do
    entry[i].st = E_PARK_FULL -> (bib_full() | (entry[i].wait_bib & resv_bib != i))
  end;

invariant "a reservation is held by a request that waits for its resource"
  (resv_bib < ENTRIES -> (entry[resv_bib].wait_bib | (ONE_HOLDER & entry[resv_bib].wait_way)))
  & (resv_way < ENTRIES -> (entry[resv_way].wait_way | (ONE_HOLDER & entry[resv_way].wait_bib)));

invariant "with ONE_HOLDER one request holds both reservations"
  ONE_HOLDER -> resv_bib = resv_way;

invariant "a request that waits for a resource is a head that is not active"
  forall i: entry_t do
    (entry[i].wait_bib | entry[i].wait_way) ->
      (entry[i].st = E_READY | entry[i].st = E_FLIGHT | entry[i].st = E_PARK_SET
       | entry[i].st = E_PARK_FULL)
  end;

invariant "a free reservation is assigned within RESV_GAP cycles"
  (gap_bib > 0 -> (resv_bib = ENTRIES & oldest_waiter(true) < ENTRIES))
  & (gap_way > 0 -> (resv_way = ENTRIES & oldest_waiter(false) < ENTRIES));

liveness "every request can complete"
  forall i: entry_t do entry[i].st = E_NONE | entry[i].st = E_DONE end;
