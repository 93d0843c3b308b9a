// Requester models: MESI caches for nodes 0 to 15, DMA-like nodes 16 to 31

class atc_hn_request;
  int op;
  int src;
  int txn;
  bit [47:0] addr;
  int cls;
  bit [511:0] data;
  bit [63:0] strb;

  // Request that the home node must refuse with an error completion
  bit expect_error;
  // Upgrade whose S copy was invalidated while it waited
  bit lost;
  bit accepted;
  bit done;
  longint accept_cycle;
  longint done_cycle;
  int history_index;
endclass

class atc_hn_held;
  bit [47:0] addr;
  int state;
  bit [511:0] data;
  // Write-back buffer only: the request that carries it, and whether a snoop took it
  int txn;
  bit gone;
  // Fill buffer only: store once installed
  bit then_store;
endclass

class atc_hn_snoop;
  int op;
  bit [47:0] addr;
  int id;
  longint due;
endclass

class atc_hn_node;
  atc_hn_env env;
  int id;
  bit caching;

  // Settings
  int capacity;
  int wb_depth;
  int max_open;
  int issue_pct;
  int ops_left;
  int snoop_delay_min;
  int snoop_delay_max;
  bit wb_only_for_fills;
  bit drop_after_fill;
  bit store_on_grant;
  // Misbehaving node: the next answers carry this line as dirty data
  int dirty_answers;
  bit [511:0] forged_line;
  bit [47:0] pool[$];
  int classes[$];

  // Cache, fill buffer and write-back buffer
  int state[bit [47:0]];
  bit [511:0] line[bit [47:0]];
  atc_hn_held fills[$];
  atc_hn_held wbs[$];

  atc_hn_request open[int];
  atc_hn_request out_q[$];
  atc_hn_snoop snoops[$];
  int next_txn;

  // Lines with a snoop response not yet taken by the home node. The node
  // leaves them alone until then, so that the reference model sees the
  // response before any later drop or store of the line.
  int answering[bit [47:0]];

  function new(atc_hn_env env, int id);
    this.env = env;
    this.id = id;
    caching = id < HN_CNODES;
    capacity = 4;
    wb_depth = 2;
    max_open = 4;
    issue_pct = 0;
    ops_left = 0;
    snoop_delay_min = 0;
    snoop_delay_max = 20;
    wb_only_for_fills = 0;
    drop_after_fill = 0;
    store_on_grant = 1;
    next_txn = 0;
    classes.push_back(id % HN_CLASSES);
  endfunction

  function void clear();
    state.delete();
    line.delete();
    fills.delete();
    wbs.delete();
    open.delete();
    out_q.delete();
    snoops.delete();
    answering.delete();
    ops_left = 0;
  endfunction

  function void error(string message);
    env.error($sformatf("node %0d: %s", id, message));
  endfunction

  function bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Line bookkeeping
  function bit line_open(bit [47:0] addr);
    foreach (open[t]) if (open[t].addr == addr) return 1;
    return 0;
  endfunction

  function int fill_index(bit [47:0] addr);
    foreach (fills[i]) if (fills[i].addr == addr) return i;
    return -1;
  endfunction

  function int wb_index(bit [47:0] addr);
    foreach (wbs[i]) if (wbs[i].addr == addr) return i;
    return -1;
  endfunction

  function bit holds(bit [47:0] addr);
    return state.exists(addr) || fill_index(addr) >= 0 || wb_index(addr) >= 0;
  endfunction

  // A held node's requests that have not been sent do not count
  function bit idle(bit held);
    if (snoops.size() != 0 || fills.size() != 0) return 0;
    if (!held && out_q.size() != 0) return 0;
    foreach (open[t]) if (open[t].accepted || !held) return 0;
    return 1;
  endfunction

  function int pick_class();
    return classes[$urandom_range(classes.size() - 1)];
  endfunction

  // Requests
  function atc_hn_request issue(int op, bit [47:0] addr, int cls = -1, bit [511:0] data = '0,
                            bit [63:0] strb = '0);
    atc_hn_request t = new();
    int tries = 0;
    while (open.exists(next_txn)) begin
      next_txn = (next_txn + 1) % 256;
      if (++tries > 256) begin
        error("no free transaction ID");
        return null;
      end
    end
    t.op = op;
    t.src = id;
    t.txn = next_txn;
    next_txn = (next_txn + 1) % 256;
    t.addr = addr;
    t.cls = cls < 0 ? pick_class() : cls;
    t.data = data;
    t.strb = strb;

    // The home node ignores these, so they are random on every request
    if (op != REQ_WRITE_UNIQUE) begin
      t.strb = {$urandom(), $urandom()};
      if (op != REQ_WRITE_BACK) for (int i = 0; i < 16; i++) t.data[i*32+:32] = $urandom();
    end
    t.expect_error = op > REQ_EVICT || (!caching && op != REQ_READ_ONCE && op != REQ_WRITE_UNIQUE)
        || addr[8:6] != env.slice_id;
    open[t.txn] = t;
    out_q.push_back(t);
    return t;
  endfunction

  // Move a held line to the write-back buffer and send WriteBack or Evict
  function atc_hn_request evict(bit [47:0] addr, int cls = -1);
    atc_hn_held held = new();
    atc_hn_request t;
    held.addr = addr;
    held.state = state[addr];
    held.data = line[addr];
    state.delete(addr);
    line.delete(addr);
    t = issue(held.state == GRANT_M ? REQ_WRITE_BACK : REQ_EVICT, addr, cls, held.data,
              held.state == GRANT_M ? {64{1'b1}} : 64'd0);
    held.txn = t.txn;
    wbs.push_back(held);
    return t;
  endfunction

  function void drop(bit [47:0] addr);
    if (state[addr] == GRANT_M) begin
      error("silent drop of a dirty line");
      return;
    end
    state.delete(addr);
    line.delete(addr);
    env.model.node_drop(id, addr);
  endfunction

  function void load(bit [47:0] addr);
    env.model.node_load(id, addr, line[addr]);
    env.check_latest(id, addr, line[addr], "load");
  endfunction

  function void store(bit [47:0] addr);
    int lane = $urandom_range(7);
    if (state[addr] != GRANT_E && state[addr] != GRANT_M) begin
      error($sformatf("store to %h without a unique copy", addr));
      return;
    end
    line[addr][lane*64+:64] = env.unique_word(id);
    state[addr] = GRANT_M;
    env.model.node_store(id, addr, line[addr]);
    env.set_latest(addr, line[addr]);
  endfunction

  function atc_hn_request write_unique(bit [47:0] addr, int cls = -1, bit [63:0] strb = '0);
    bit [511:0] data;
    if (strb == 0) begin
      strb = {$urandom(), $urandom()};
      if ($urandom_range(3) == 0) strb = {56'd0, 8'hFF} << ($urandom_range(7) * 8);
      if (strb == 0) strb = 64'h1;
    end
    for (int i = 0; i < 8; i++) data[i*64+:64] = env.unique_word(id);
    return issue(REQ_WRITE_UNIQUE, addr, cls, data, strb);
  endfunction

  // Snoops, answered after the node's own delay and from where the line is now
  function void on_snoop(int op, bit [47:0] addr, int snoop_id);
    atc_hn_snoop snoop = new();
    foreach (snoops[i])
      if (snoops[i].id == snoop_id) error($sformatf("second snoop with ID %0d before the answer", snoop_id));
    if (!caching) error("snoop to a non-caching node");
    snoop.op = op;
    snoop.addr = addr;
    snoop.id = snoop_id;
    snoop.due = env.cycle + $urandom_range(snoop_delay_max, snoop_delay_min);
    snoops.push_back(snoop);
  endfunction

  function void answer(atc_hn_snoop snoop);
    int kept = KEPT_I;
    bit data_valid = 0;
    bit dirty = 0;
    bit [511:0] data = '0;
    bit [47:0] addr = snoop.addr;
    int fill = fill_index(addr);
    int wb = wb_index(addr);

    if (state.exists(addr) || fill >= 0) begin
      int held = state.exists(addr) ? state[addr] : fills[fill].state;
      bit [511:0] copy = state.exists(addr) ? line[addr] : fills[fill].data;
      case (snoop.op)
        SNP_SHARED: begin
          if (held == GRANT_S) error($sformatf("SnpShared to %h held in S", addr));
          data_valid = held != GRANT_S;
          dirty = held == GRANT_M;
          kept = KEPT_S;
          if (state.exists(addr)) state[addr] = GRANT_S;
          else fills[fill].state = GRANT_S;
        end
        SNP_INVALIDATE: begin
          data_valid = held == GRANT_M;
          dirty = held == GRANT_M;
          kept = KEPT_I;
          if (state.exists(addr)) begin
            state.delete(addr);
            line.delete(addr);
            foreach (open[t]) if (open[t].addr == addr && open[t].op == REQ_UPGRADE) open[t].lost = 1;
          end else begin
            fills.delete(fill);
          end
        end
        SNP_ONCE: begin
          if (held == GRANT_S) begin
            error($sformatf("SnpOnce to %h held in S", addr));
            kept = KEPT_S;
          end else begin
            data_valid = 1;
            dirty = held == GRANT_M;
            kept = KEPT_UNIQUE;
          end
        end
        default: error($sformatf("snoop opcode %0d", snoop.op));
      endcase
      data = data_valid ? copy : '0;
    end else if (wb >= 0 && !wbs[wb].gone) begin
      if (snoop.op == SNP_ONCE) begin
        if (wbs[wb].state == GRANT_S) error($sformatf("SnpOnce to %h held in S", addr));
        data_valid = wbs[wb].state != GRANT_S;
        dirty = wbs[wb].state == GRANT_M;
        kept = data_valid ? KEPT_UNIQUE : KEPT_S;
      end else begin
        data_valid = wbs[wb].state == GRANT_M;
        dirty = data_valid;
        wbs[wb].gone = 1;
      end
      data = data_valid ? wbs[wb].data : '0;
    end

    if (dirty_answers > 0) begin
      dirty_answers--;
      data_valid = 1;
      dirty = 1;
      data = forged_line;
    end

    env.push_response(id, snoop.id, addr, kept, data_valid, dirty, data);
    if (answering.exists(addr)) answering[addr]++;
    else answering[addr] = 1;
  endfunction

  function void response_sent(bit [47:0] addr);
    if (--answering[addr] == 0) answering.delete(addr);
  endfunction

  // Completions, checked against the request they answer
  function void on_completion(int txn, int opcode, int granted, bit err, int home_id,
                              bit [511:0] data);
    atc_hn_request t;
    bit ack = 0;
    if (!open.exists(txn)) begin
      error($sformatf("completion for transaction %0d, which is not open", txn));
      return;
    end
    t = open[txn];
    open.delete(txn);
    t.done = 1;
    t.done_cycle = env.cycle;

    if (t.expect_error) begin
      int want = t.op == REQ_READ_SHARED || t.op == REQ_READ_UNIQUE || t.op == REQ_READ_ONCE;
      if (!err || opcode != want || granted != GRANT_I)
        error($sformatf("refused request op %0d got opcode %0d state %0d error %0d", t.op, opcode,
                        granted, err));
      return;
    end

    if (err) begin
      env.error_completions++;
      case (t.op)
        REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE: begin
          if (opcode != CMP_COMPDATA || granted != GRANT_I) error("read error completion not CompData I");
        end
        REQ_UPGRADE: begin
          if (opcode != CMP_COMPDATA || granted != GRANT_I) error("Upgrade error completion not CompData I");
          if (state.exists(t.addr)) drop(t.addr);
        end
        REQ_WRITE_UNIQUE, REQ_WRITE_BACK: begin
          if (opcode != CMP_COMP || granted != GRANT_I) error("write error completion not Comp I");
          env.poison(t.addr);
          if (t.op == REQ_WRITE_BACK) void'(remove_wb(t));
        end
        default: error($sformatf("error completion for op %0d", t.op));
      endcase
      return;
    end

    case (t.op)
      REQ_READ_SHARED: begin
        if (opcode != CMP_COMPDATA || (granted != GRANT_S && granted != GRANT_E))
          error($sformatf("ReadShared %h got opcode %0d state %0d", t.addr, opcode, granted));
        ack = 1;
        env.check_latest(id, t.addr, data, "ReadShared data");
        receive(t.addr, granted, data, 0);
      end
      REQ_READ_UNIQUE: begin
        if (opcode != CMP_COMPDATA || (granted != GRANT_E && granted != GRANT_M))
          error($sformatf("ReadUnique %h got opcode %0d state %0d", t.addr, opcode, granted));
        ack = 1;
        env.check_latest(id, t.addr, data, "ReadUnique data");
        receive(t.addr, granted, data, store_on_grant);
      end
      REQ_UPGRADE: begin
        ack = 1;
        if (!t.lost && state.exists(t.addr)) begin
          if (opcode != CMP_COMP || granted != GRANT_E)
            error($sformatf("Upgrade %h kept S but got opcode %0d state %0d", t.addr, opcode, granted));
          state[t.addr] = GRANT_E;
          if (store_on_grant) store(t.addr);
        end else begin
          if (opcode != CMP_COMPDATA || (granted != GRANT_E && granted != GRANT_M))
            error($sformatf("Upgrade %h lost S but got opcode %0d state %0d", t.addr, opcode, granted));
          env.check_latest(id, t.addr, data, "Upgrade data");
          receive(t.addr, granted, data, store_on_grant);
        end
      end
      REQ_READ_ONCE: begin
        if (opcode != CMP_COMPDATA || granted != GRANT_I)
          error($sformatf("ReadOnce %h got opcode %0d state %0d", t.addr, opcode, granted));
        env.check_since(id, t, data);
      end
      REQ_WRITE_UNIQUE: begin
        if (opcode != CMP_COMP || granted != GRANT_I)
          error($sformatf("WriteUnique %h got opcode %0d state %0d", t.addr, opcode, granted));
        env.merge_latest(t.addr, t.data, t.strb);
      end
      REQ_WRITE_BACK, REQ_EVICT: begin
        if (opcode != CMP_COMP || granted != GRANT_I)
          error($sformatf("op %0d %h got opcode %0d state %0d", t.op, t.addr, opcode, granted));
        if (!remove_wb(t)) error("Comp for a write-back that is not buffered");
      end
      default: error($sformatf("completion for op %0d", t.op));
    endcase

    if (ack) env.push_ack(home_id);
  endfunction

  function bit remove_wb(atc_hn_request t);
    foreach (wbs[i])
      if (wbs[i].txn == t.txn && wbs[i].addr == t.addr) begin
        wbs.delete(i);
        return 1;
      end
    return 0;
  endfunction

  // A granted line goes to the fill buffer and is installed when a way is free
  function void receive(bit [47:0] addr, int granted, bit [511:0] data, bit then_store);
    atc_hn_held held = new();
    held.addr = addr;
    held.state = granted;
    held.data = data;
    held.then_store = then_store;
    fills.push_back(held);
    install();
  endfunction

  function void install();
    while (fills.size() != 0) begin
      if (state.size() >= capacity && !make_room()) return;
      begin
        atc_hn_held held = fills.pop_front();
        state[held.addr] = held.state;
        line[held.addr] = held.data;
        if (held.then_store && held.state != GRANT_S && !answering.exists(held.addr)) store(held.addr);
        if (drop_after_fill && state[held.addr] != GRANT_M) drop(held.addr);
      end
    end
  endfunction

  // Victim for a fill: a clean line is dropped or evicted, a dirty one written back
  function bit make_room();
    bit [47:0] dirty_victim;
    bit have_dirty = 0;
    foreach (state[a]) begin
      if (line_open(a) || answering.exists(a)) continue;
      if (state[a] != GRANT_M) begin
        if (wbs.size() < wb_depth && chance(50)) void'(evict(a));
        else drop(a);
        return 1;
      end
      if (!have_dirty) begin
        dirty_victim = a;
        have_dirty = 1;
      end
    end
    if (have_dirty && wbs.size() < wb_depth) begin
      void'(evict(dirty_victim));
      return 1;
    end
    return 0;
  endfunction

  // One cycle of the node's own activity
  function void tick();
    for (int i = 0; i < snoops.size(); i++)
      if (snoops[i].due <= env.cycle) begin
        answer(snoops[i]);
        snoops.delete(i);
        i--;
      end
    install();
    if (ops_left > 0 && pool.size() != 0 && open.size() < max_open && chance(issue_pct)) act();
  endfunction

  function void act();
    bit [47:0] addr = pool[$urandom_range(pool.size() - 1)];
    int roll = $urandom_range(99);
    if (line_open(addr) || answering.exists(addr)) return;
    ops_left--;

    if (!caching) begin
      if (roll < 50) void'(issue(REQ_READ_ONCE, addr));
      else void'(write_unique(addr));
      return;
    end

    if (state.exists(addr)) begin
      if (roll < 40) load(addr);
      else if (roll < 80) begin
        if (state[addr] == GRANT_S) void'(issue(REQ_UPGRADE, addr));
        else store(addr);
      end else if (state[addr] != GRANT_M && (roll < 90 || wb_only_for_fills)) drop(addr);
      else if (!wb_only_for_fills && wbs.size() < wb_depth) void'(evict(addr));
      return;
    end
    if (holds(addr)) return;
    if (roll < 45) void'(issue(REQ_READ_SHARED, addr));
    else if (roll < 80) void'(issue(REQ_READ_UNIQUE, addr));
    else if (roll < 90) void'(issue(REQ_READ_ONCE, addr));
    else void'(write_unique(addr));
  endfunction
endclass
