-- Home node coherence messages over unordered channels

const
  CNODES: 2;
  NODES: 3;
  LINES: 2;
  VALS: 3;
  RIDS: 5;
  MAXREQ: 4;
  -- Set false to let a node send ReadShared for a line while its own
  -- WriteBack or Evict of that line is still outstanding
  WAIT_FOR_WB: true;

type
  cnode_t: 0..CNODES-1;
  node_t: 0..NODES-1;
  line_t: 0..LINES-1;
  val_t: 0..VALS-1;
  -- Requests: the main request of nodes 0 to 2, then the write-back
  -- buffers of nodes 0 and 1
  rid_t: 0..RIDS-1;
  qpos_t: 0..RIDS-1;
  qlen_t: 0..RIDS;
  -- Snoop IDs: the active transaction of line 0 or 1, then the BIB entry
  slot_t: 0..LINES;

  op_t: enum { READ_SHARED, READ_UNIQUE, UPGRADE, READ_ONCE, WRITE_UNIQUE, WRITE_BACK, EVICT };
  mesi_t: enum { ST_I, ST_S, ST_E, ST_M };
  snp_t: enum { SNP_NONE, SNP_SHARED, SNP_INVALIDATE, SNP_ONCE };
  phase_t: enum { P_IDLE, P_WIRE, P_HOME };
  rd_t: enum { RD_NONE, RD_NODATA, RD_ISSUED, RD_DONE };
  wr_t: enum { WR_NONE, WR_SNOOP, WR_DIRTY, WR_ISSUED, WR_DONE };

  request_t: record
    phase: phase_t;
    op: op_t;
    line: line_t;
    val: val_t;
  end;

  copy_t: record
    st: mesi_t;
    line: line_t;
    val: val_t;
  end;

  srsp_t: record
    valid: boolean;
    data: boolean;
    dirty: boolean;
    val: val_t;
  end;

  cmp_t: record
    valid: boolean;
    data: boolean;
    st: mesi_t;
    val: val_t;
  end;

  entry_t: record
    valid: boolean;
    line: line_t;
    unique: boolean;
    pres: array [cnode_t] of boolean;
  end;

  txn_t: record
    valid: boolean;
    rid: rid_t;
    op: op_t;
    unique: boolean;
    wait: array [cnode_t] of boolean;
    data: boolean;
    dirty: boolean;
    val: val_t;
    rd: rd_t;
    wr: wr_t;
    cmp_data: boolean;
    grant: mesi_t;
    m_if_dirty: boolean;
    cmp_after_b: boolean;
    cmp_sent: boolean;
    ack: boolean;
  end;

  bib_t: record
    valid: boolean;
    line: line_t;
    unique: boolean;
    wait: array [cnode_t] of boolean;
    dirty: boolean;
    val: val_t;
  end;

var
  -- requesters
  req: array [rid_t] of request_t;
  cache: array [cnode_t] of copy_t;
  fill: array [cnode_t] of copy_t;
  wbb: array [cnode_t] of copy_t;

  -- channels
  snp: array [slot_t] of array [cnode_t] of snp_t;
  srsp: array [slot_t] of array [cnode_t] of srsp_t;
  cmp: array [rid_t] of cmp_t;
  ack: array [line_t] of boolean;

  -- home node
  filter: entry_t;
  queue: array [line_t] of array [qpos_t] of rid_t;
  qlen: array [line_t] of qlen_t;
  txn: array [line_t] of txn_t;
  bib: bib_t;

  -- slice and ghost
  mem: array [line_t] of val_t;
  latest: array [line_t] of val_t;
  issued: 0..MAXREQ;

function node_of(r: rid_t): node_t;
begin
  if r < NODES then return r; else return r - NODES; end;
end;

function holds(c: copy_t; l: line_t): boolean;
begin
  return c.st != ST_I & c.line = l;
end;

function unique_copy(c: copy_t; l: line_t): boolean;
begin
  return (c.st = ST_E | c.st = ST_M) & c.line = l;
end;

procedure clear_copy(var c: copy_t);
begin
  c.st := ST_I;
  undefine c.line;
  undefine c.val;
end;

-- Values only grow, so a line held every value from a ReadOnce's issue to
-- now. Each line takes at most VALS - 1 stores, counting the WriteUniques
-- already issued.
function can_store(l: line_t): boolean;
var
  pending: 0..NODES;
begin
  pending := 0;
  for n: node_t do
    if req[n].phase != P_IDLE & req[n].op = WRITE_UNIQUE & req[n].line = l then
      pending := pending + 1;
    end;
  end;
  return latest[l] + pending < VALS - 1;
end;

function wb_pending(n: cnode_t; l: line_t): boolean;
begin
  return req[NODES + n].phase != P_IDLE & req[NODES + n].line = l;
end;

-- A write-back buffer copy stands for the line until the home node has
-- looked its WriteBack or Evict up. After that the node is out of the
-- filter and its copy only waits for the Comp.
function wb_live(n: cnode_t): boolean;
var
  r: rid_t;
  l: line_t;
begin
  r := NODES + n;
  if wbb[n].st = ST_I then return false; end;
  if req[r].phase = P_WIRE then return true; end;
  l := req[r].line;
  if txn[l].valid & txn[l].rid = r then return false; end;
  for i: qpos_t do
    if i < qlen[l] & queue[l][i] = r then return true; end;
  end;
  return false;
end;

function snoop_pending(n: cnode_t; l: line_t): boolean;
begin
  return (txn[l].valid & snp[l][n] != SNP_NONE)
       | (bib.valid & bib.line = l & snp[LINES][n] != SNP_NONE);
end;

function hit(l: line_t): boolean;
begin
  return filter.valid & filter.line = l;
end;

function needs_entry(op: op_t): boolean;
begin
  return op = READ_SHARED | op = READ_UNIQUE | op = UPGRADE;
end;

-- Whether the head of a line's queue can be looked up now. It waits for a
-- BIB entry of its line, for the set while the only way is busy, and for
-- the BIB while it is full.
function can_look_up(l: line_t): boolean;
var
  r: rid_t;
begin
  if txn[l].valid | qlen[l] = 0 then return false; end;
  if bib.valid & bib.line = l then return false; end;
  r := queue[l][0];
  if needs_entry(req[r].op) & !hit(l) & filter.valid then
    if txn[filter.line].valid | bib.valid then return false; end;
  end;
  return true;
end;

procedure send_snoop(s: slot_t; n: cnode_t; kind: snp_t);
begin
  assert snp[s][n] = SNP_NONE & !srsp[s][n].valid "snoop ID reused while busy";
  snp[s][n] := kind;
end;

-- Snoop every node of the presence vector except the requester
procedure snoop_others(l: line_t; me: node_t; kind: snp_t);
begin
  for n: cnode_t do
    if filter.pres[n] & n != me then
      txn[l].wait[n] := true;
      send_snoop(l, n, kind);
    end;
  end;
end;

procedure set_unique(l: line_t; n: cnode_t);
begin
  filter.valid := true;
  filter.line := l;
  filter.unique := true;
  for k: cnode_t do filter.pres[k] := (k = n); end;
end;

procedure clear_entry();
begin
  filter.valid := false;
  undefine filter.line;
  undefine filter.unique;
  undefine filter.pres;
end;

-- Remove a node, and free an entry that no node is left in
procedure remove_node(n: cnode_t);
var
  any: boolean;
begin
  filter.pres[n] := false;
  any := false;
  for k: cnode_t do if filter.pres[k] then any := true; end; end;
  if !any then clear_entry(); end;
end;

function owner(): cnode_t;
var
  o: cnode_t;
begin
  for k: cnode_t do if filter.pres[k] then o := k; end; end;
  return o;
end;

-- Victim of an allocation moves to the BIB
procedure evict_entry();
begin
  bib.valid := true;
  bib.line := filter.line;
  bib.unique := filter.unique;
  bib.dirty := false;
  for n: cnode_t do
    bib.wait[n] := filter.pres[n];
    if filter.pres[n] then send_snoop(LINES, n, SNP_INVALIDATE); end;
  end;
  clear_entry();
end;

-- S3 of the head of a line's queue: the decision table
procedure look_up(l: line_t);
var
  r: rid_t;
  n: node_t;
  op: op_t;
  miss: boolean;
  shared: boolean;
  mine: boolean;
  o: cnode_t;
begin
  r := queue[l][0];
  n := node_of(r);
  op := req[r].op;

  -- plan defaults
  txn[l].valid := true;
  txn[l].rid := r;
  txn[l].op := op;
  txn[l].unique := hit(l) & filter.unique;
  for k: cnode_t do txn[l].wait[k] := false; end;
  txn[l].data := false;
  txn[l].dirty := false;
  undefine txn[l].val;
  txn[l].rd := RD_NONE;
  txn[l].wr := WR_NONE;
  txn[l].cmp_data := false;
  txn[l].grant := ST_I;
  txn[l].m_if_dirty := false;
  txn[l].cmp_after_b := false;
  txn[l].cmp_sent := false;
  txn[l].ack := false;

  miss := !hit(l);
  shared := hit(l) & !filter.unique;
  mine := false;
  if hit(l) & filter.unique then
    o := owner();
    mine := (o = n);
  end;

  -- Upgrade by a node that is no longer a sharer runs as a ReadUnique
  if op = UPGRADE & !(shared & filter.pres[n]) & !(hit(l) & mine) then
    op := READ_UNIQUE;
  end;

  if miss & needs_entry(op) then
    if filter.valid then evict_entry(); end;
  end;

  switch op
  case READ_SHARED:
    txn[l].cmp_data := true;
    txn[l].ack := true;
    if miss | mine then
      txn[l].rd := RD_ISSUED;
      txn[l].grant := ST_E;
      set_unique(l, n);
    elsif shared then
      txn[l].rd := RD_ISSUED;
      txn[l].grant := ST_S;
      filter.pres[n] := true;
    else
      snoop_others(l, n, SNP_SHARED);
      txn[l].rd := RD_NODATA;
      txn[l].wr := WR_DIRTY;
      txn[l].grant := ST_S;
      filter.unique := false;
      filter.pres[n] := true;
    end;

  case READ_UNIQUE:
    txn[l].cmp_data := true;
    txn[l].ack := true;
    txn[l].grant := ST_E;
    if miss | mine then
      txn[l].rd := RD_ISSUED;
    elsif shared then
      snoop_others(l, n, SNP_INVALIDATE);
      txn[l].rd := RD_ISSUED;
    else
      snoop_others(l, n, SNP_INVALIDATE);
      txn[l].rd := RD_NODATA;
      txn[l].m_if_dirty := true;
    end;
    set_unique(l, n);

  case UPGRADE:
    txn[l].ack := true;
    txn[l].grant := ST_E;
    if shared then snoop_others(l, n, SNP_INVALIDATE); end;
    set_unique(l, n);

  case READ_ONCE:
    txn[l].cmp_data := true;
    if hit(l) & filter.unique & !mine then
      snoop_others(l, n, SNP_ONCE);
      txn[l].rd := RD_NODATA;
    else
      txn[l].rd := RD_ISSUED;
    end;

  case WRITE_UNIQUE:
    txn[l].cmp_after_b := true;
    if miss then
      txn[l].wr := WR_ISSUED;
    else
      snoop_others(l, n, SNP_INVALIDATE);
      txn[l].wr := WR_SNOOP;
      clear_entry();
    end;

  case WRITE_BACK:
    if hit(l) & mine then
      txn[l].val := req[r].val;
      txn[l].wr := WR_ISSUED;
      txn[l].cmp_after_b := true;
      clear_entry();
    elsif shared & filter.pres[n] then
      remove_node(n);
    end;

  case EVICT:
    if hit(l) & mine then
      clear_entry();
    elsif shared & filter.pres[n] then
      remove_node(n);
    end;
  end;
end;

function responses_in(l: line_t): boolean;
begin
  for k: cnode_t do if txn[l].wait[k] then return false; end; end;
  return true;
end;

-- After the last snoop response: slice read or write as the plan says
procedure after_responses(l: line_t);
begin
  if txn[l].rd = RD_NODATA then
    if txn[l].data then txn[l].rd := RD_NONE; else txn[l].rd := RD_ISSUED; end;
  end;
  if txn[l].wr = WR_SNOOP then
    txn[l].wr := WR_ISSUED;
  elsif txn[l].wr = WR_DIRTY then
    if txn[l].dirty then txn[l].wr := WR_ISSUED; else txn[l].wr := WR_NONE; end;
  end;
end;

procedure clear_txn(l: line_t);
begin
  txn[l].valid := false;
  undefine txn[l].rid;
  undefine txn[l].op;
  undefine txn[l].unique;
  undefine txn[l].wait;
  undefine txn[l].data;
  undefine txn[l].dirty;
  undefine txn[l].val;
  undefine txn[l].rd;
  undefine txn[l].wr;
  undefine txn[l].cmp_data;
  undefine txn[l].grant;
  undefine txn[l].m_if_dirty;
  undefine txn[l].cmp_after_b;
  undefine txn[l].cmp_sent;
  undefine txn[l].ack;
end;

-- Steps inside the home node are taken as soon as they can be. Nothing
-- outside sees them except through a message or the next look-up, and
-- every channel already delays each message by any amount.
procedure bib_advance();
begin
  for k: cnode_t do if bib.wait[k] then return; end; end;
  if bib.dirty then mem[bib.line] := bib.val; end;
  bib.valid := false;
  undefine bib.line;
  undefine bib.unique;
  undefine bib.wait;
  undefine bib.dirty;
  undefine bib.val;
end;

-- The slice serves a read or a write at once, which is safe because a
-- line has one home node access in flight at a time
procedure advance(l: line_t);
var
  r: rid_t;
begin
  if !responses_in(l) then return; end;
  after_responses(l);

  if txn[l].rd = RD_ISSUED then
    assert mem[l] = latest[l] "slice read of a stale line";
    txn[l].val := mem[l];
    txn[l].data := true;
    txn[l].rd := RD_DONE;
  end;
  if txn[l].wr = WR_ISSUED then
    if txn[l].op = WRITE_UNIQUE then
      txn[l].val := latest[l] + 1;
      latest[l] := txn[l].val;
    end;
    mem[l] := txn[l].val;
    txn[l].wr := WR_DONE;
  end;

  if !txn[l].cmp_sent then
    if txn[l].cmp_data & !txn[l].data then error "CompData without data"; end;
    r := txn[l].rid;
    if cmp[r].valid then error "completion channel busy"; end;
    cmp[r].valid := true;
    cmp[r].data := txn[l].cmp_data;
    cmp[r].st := txn[l].grant;
    if txn[l].m_if_dirty & txn[l].dirty then cmp[r].st := ST_M; end;
    if txn[l].cmp_data then cmp[r].val := txn[l].val; end;
    txn[l].cmp_sent := true;
  end;

  -- retire
  if !txn[l].ack then
    clear_txn(l);
    for i: qpos_t do
      if i + 1 < qlen[l] then queue[l][i] := queue[l][i + 1]; end;
    end;
    undefine queue[l][qlen[l] - 1];
    qlen[l] := qlen[l] - 1;
  end;
end;

startstate
begin
  for r: rid_t do
    req[r].phase := P_IDLE;
    undefine req[r].op;
    undefine req[r].line;
    undefine req[r].val;
    cmp[r].valid := false;
    undefine cmp[r].data;
    undefine cmp[r].st;
    undefine cmp[r].val;
  end;
  for n: cnode_t do
    clear_copy(cache[n]);
    clear_copy(fill[n]);
    clear_copy(wbb[n]);
  end;
  for s: slot_t do
    for n: cnode_t do
      snp[s][n] := SNP_NONE;
      srsp[s][n].valid := false;
      undefine srsp[s][n].data;
      undefine srsp[s][n].dirty;
      undefine srsp[s][n].val;
    end;
  end;
  clear_entry();
  for l: line_t do
    ack[l] := false;
    undefine queue[l];
    qlen[l] := 0;
    clear_txn(l);
    mem[l] := 0;
    latest[l] := 0;
  end;
  issued := 0;
  bib.valid := false;
  undefine bib.line;
  undefine bib.unique;
  undefine bib.wait;
  undefine bib.dirty;
  undefine bib.val;
end;

------------------------------------------------------------------------
-- Requesters

-- Caching node issues a request
ruleset n: cnode_t; l: line_t; op: op_t do
  rule "caching request"
    req[n].phase = P_IDLE & fill[n].st = ST_I & issued < MAXREQ
    & op != WRITE_BACK & op != EVICT
    & ((WAIT_FOR_WB | op != READ_SHARED) -> !wb_pending(n, l))
    & (op = UPGRADE -> (holds(cache[n], l) & cache[n].st = ST_S))
    & (op != UPGRADE -> !holds(cache[n], l))
    & (op = WRITE_UNIQUE -> can_store(l))
  ==>
  begin
    issued := issued + 1;
    req[n].phase := P_WIRE;
    req[n].op := op;
    req[n].line := l;
    if op = READ_ONCE then req[n].val := latest[l]; end;
  end;
end;

-- Non-caching node issues a request
ruleset l: line_t; write: boolean do
  rule "non-caching request"
    req[CNODES].phase = P_IDLE & (write -> can_store(l)) & issued < MAXREQ
  ==>
  begin
    issued := issued + 1;
    req[CNODES].phase := P_WIRE;
    req[CNODES].line := l;
    if write then
      req[CNODES].op := WRITE_UNIQUE;
    else
      req[CNODES].op := READ_ONCE;
      req[CNODES].val := latest[l];
    end;
  end;
end;

ruleset n: cnode_t do
  rule "store"
    (cache[n].st = ST_E | cache[n].st = ST_M) & can_store(cache[n].line)
  ==>
  begin
    cache[n].st := ST_M;
    cache[n].val := cache[n].val + 1;
    latest[cache[n].line] := cache[n].val;
  end;
end;

-- A line with an Upgrade outstanding is kept
ruleset n: cnode_t do
  rule "silent drop"
    (cache[n].st = ST_S | cache[n].st = ST_E)
    & !(req[n].phase != P_IDLE & req[n].op = UPGRADE)
  ==>
  begin
    clear_copy(cache[n]);
  end;
end;

ruleset n: cnode_t do
  rule "evict to the write-back buffer"
    cache[n].st != ST_I & req[NODES + n].phase = P_IDLE & issued < MAXREQ
    & !(req[n].phase != P_IDLE & req[n].op = UPGRADE)
  ==>
  begin
    issued := issued + 1;
    wbb[n] := cache[n];
    req[NODES + n].phase := P_WIRE;
    req[NODES + n].line := cache[n].line;
    if cache[n].st = ST_M then
      req[NODES + n].op := WRITE_BACK;
      req[NODES + n].val := cache[n].val;
    else
      req[NODES + n].op := EVICT;
    end;
    clear_copy(cache[n]);
  end;
end;

ruleset n: cnode_t do
  rule "install"
    fill[n].st != ST_I & (cache[n].st = ST_I | cache[n].line = fill[n].line)
  ==>
  begin
    cache[n] := fill[n];
    clear_copy(fill[n]);
  end;
end;

-- Completion arrives; CompAck goes out at once
ruleset r: rid_t do
  rule "completion"
    cmp[r].valid
  ==>
  var
    n: node_t;
    l: line_t;
  begin
    n := node_of(r);
    l := req[r].line;
    if req[r].phase != P_HOME then error "completion for no outstanding request"; end;
    switch req[r].op
    case READ_SHARED, READ_UNIQUE, UPGRADE:
      if cmp[r].data then
        if cmp[r].st = ST_I then error "CompData I for a caching read"; end;
        if req[r].op = READ_SHARED & cmp[r].st = ST_M then error "M granted to ReadShared"; end;
        fill[n].st := cmp[r].st;
        fill[n].line := l;
        fill[n].val := cmp[r].val;
      else
        if req[r].op != UPGRADE then error "Comp for a read"; end;
        if !(holds(cache[n], l) & cache[n].st = ST_S) then error "Comp for an Upgrade whose line is gone"; end;
        cache[n].st := cmp[r].st;
      end;
      if ack[l] then error "second CompAck in flight"; end;
      ack[l] := true;
    case READ_ONCE:
      if !cmp[r].data | cmp[r].st != ST_I then error "ReadOnce without CompData I"; end;
      assert cmp[r].val >= req[r].val "ReadOnce returned a value older than its issue";
    else
      if cmp[r].data | cmp[r].st != ST_I then error "write or evict without Comp I"; end;
      if r >= NODES then clear_copy(wbb[n]); end;
    end;
    req[r].phase := P_IDLE;
    undefine req[r].op;
    undefine req[r].line;
    undefine req[r].val;
    cmp[r].valid := false;
    undefine cmp[r].data;
    undefine cmp[r].st;
    undefine cmp[r].val;
  end;
end;

-- Snoop answered from the cache, the fill buffer or the write-back buffer
ruleset s: slot_t; n: cnode_t do
  rule "snoop"
    snp[s][n] != SNP_NONE
  ==>
  var
    l: line_t;
    kind: snp_t;
    st: mesi_t;
    v: val_t;
  begin
    if s = LINES then l := bib.line; else l := s; end;
    kind := snp[s][n];
    snp[s][n] := SNP_NONE;
    srsp[s][n].valid := true;
    srsp[s][n].data := false;
    srsp[s][n].dirty := false;

    if holds(cache[n], l) | holds(fill[n], l) then
      if holds(cache[n], l) then st := cache[n].st; v := cache[n].val;
      else st := fill[n].st; v := fill[n].val; end;
      switch kind
      case SNP_SHARED:
        if st = ST_E | st = ST_M then
          srsp[s][n].data := true;
          srsp[s][n].dirty := (st = ST_M);
          srsp[s][n].val := v;
          st := ST_S;
        end;
      case SNP_INVALIDATE:
        if st = ST_M then
          srsp[s][n].data := true;
          srsp[s][n].dirty := true;
          srsp[s][n].val := v;
        end;
        st := ST_I;
      case SNP_ONCE:
        if st = ST_S then error "SnpOnce to a sharer"; end;
        srsp[s][n].data := true;
        srsp[s][n].dirty := (st = ST_M);
        srsp[s][n].val := v;
      end;
      if holds(cache[n], l) then
        cache[n].st := st;
        if st = ST_I then clear_copy(cache[n]); end;
      else
        fill[n].st := st;
        if st = ST_I then clear_copy(fill[n]); end;
      end;
    elsif holds(wbb[n], l) then
      if kind = SNP_ONCE | wbb[n].st = ST_M then
        srsp[s][n].data := true;
        srsp[s][n].dirty := (wbb[n].st = ST_M);
        srsp[s][n].val := wbb[n].val;
      end;
      if kind != SNP_ONCE then clear_copy(wbb[n]); end;
    end;
  end;
end;

------------------------------------------------------------------------
-- Home node

ruleset r: rid_t do
  rule "request arrives"
    req[r].phase = P_WIRE
  ==>
  var
    l: line_t;
  begin
    l := req[r].line;
    req[r].phase := P_HOME;
    queue[l][qlen[l]] := r;
    qlen[l] := qlen[l] + 1;
  end;
end;

ruleset l: line_t do
  rule "look up"
    can_look_up(l)
  ==>
  begin
    look_up(l);
    advance(l);
  end;
end;

-- Transaction's snoop response
ruleset l: line_t; n: cnode_t do
  rule "snoop response"
    srsp[l][n].valid
  ==>
  begin
    if !(txn[l].valid & txn[l].wait[n]) then error "snoop response not expected"; end;
    txn[l].wait[n] := false;
    if srsp[l][n].data then
      if srsp[l][n].dirty then
        if !txn[l].unique then error "dirty data for a line the filter had Shared"; end;
        if txn[l].dirty then error "second dirty response"; end;
        txn[l].dirty := true;
      end;
      txn[l].data := true;
      if txn[l].op != WRITE_UNIQUE then txn[l].val := srsp[l][n].val; end;
    end;
    srsp[l][n].valid := false;
    undefine srsp[l][n].data;
    undefine srsp[l][n].dirty;
    undefine srsp[l][n].val;
    advance(l);
  end;
end;

-- BIB entry's snoop response
ruleset n: cnode_t do
  rule "BIB snoop response"
    srsp[LINES][n].valid
  ==>
  begin
    if !(bib.valid & bib.wait[n]) then error "BIB snoop response not expected"; end;
    bib.wait[n] := false;
    if srsp[LINES][n].dirty then
      if !bib.unique then error "dirty data for a line the filter had Shared"; end;
      if bib.dirty then error "second dirty response"; end;
      bib.dirty := true;
      bib.val := srsp[LINES][n].val;
    end;
    srsp[LINES][n].valid := false;
    undefine srsp[LINES][n].data;
    undefine srsp[LINES][n].dirty;
    undefine srsp[LINES][n].val;
    bib_advance();
  end;
end;

ruleset l: line_t do
  rule "CompAck"
    ack[l]
  ==>
  begin
    if !(txn[l].valid & txn[l].ack & txn[l].cmp_sent) then error "CompAck not expected"; end;
    ack[l] := false;
    txn[l].ack := false;
    advance(l);
  end;
end;

-- The run may rest once every request has completed
rule "done"
  issued = MAXREQ & forall r: rid_t do req[r].phase = P_IDLE end
==>
begin
end;

------------------------------------------------------------------------
-- Properties

invariant "single writer or many readers"
  forall n: cnode_t do forall m: cnode_t do forall l: line_t do
    ((unique_copy(cache[n], l) | unique_copy(fill[n], l)) & n != m)
    -> !(holds(cache[m], l) | holds(fill[m], l) | (wb_live(m) & wbb[m].line = l))
  end end end;

invariant "every copy holds the latest store"
  forall n: cnode_t do
    (cache[n].st != ST_I -> cache[n].val = latest[cache[n].line])
    & (fill[n].st != ST_I -> fill[n].val = latest[fill[n].line])
    & (wb_live(n) -> wbb[n].val = latest[wbb[n].line])
  end;

invariant "the filter includes every held line"
  forall n: cnode_t do forall l: line_t do
    (holds(cache[n], l) | holds(fill[n], l) | (wb_live(n) & wbb[n].line = l))
    -> ((hit(l) & filter.pres[n]) | snoop_pending(n, l))
  end end;

invariant "a unique copy is the filter's unique owner"
  forall n: cnode_t do forall l: line_t do
    (unique_copy(cache[n], l) | unique_copy(fill[n], l))
    -> ((hit(l) & filter.unique & filter.pres[n]) | snoop_pending(n, l))
  end end;

invariant "a unique entry has exactly one node"
  filter.valid & filter.unique
  -> exists n: cnode_t do filter.pres[n] & forall m: cnode_t do m = n | !filter.pres[m] end end;

liveness "every request can complete"
  forall r: rid_t do req[r].phase = P_IDLE end;
