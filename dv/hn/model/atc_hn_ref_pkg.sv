// Reference model of the home node
package atc_hn_ref_pkg;

  localparam int HN_REF_WAYS = 16;
  localparam int HN_REF_CACHING = 16;
  localparam int HN_REF_ENTRIES = 64;
  localparam int HN_REF_SLOTS = 80;

  // Request opcodes
  localparam int READ_SHARED = 0;
  localparam int READ_UNIQUE = 1;
  localparam int UPGRADE = 2;
  localparam int READ_ONCE = 3;
  localparam int WRITE_UNIQUE = 4;
  localparam int WRITE_BACK = 5;
  localparam int EVICT = 6;

  // Snoop opcodes
  localparam int SNOOP_SHARED = 0;
  localparam int SNOOP_INVALIDATE = 1;
  localparam int SNOOP_ONCE = 2;

  // State a snoop response says the node kept
  localparam int KEEPS_I = 0;
  localparam int KEEPS_S = 1;
  localparam int KEEPS_UNIQUE = 2;

  // Completion opcodes, and the states granted and held by a node
  localparam int COMP = 0;
  localparam int COMP_DATA = 1;
  localparam int STATE_I = 0;
  localparam int STATE_S = 1;
  localparam int STATE_E = 2;
  localparam int STATE_M = 3;

  localparam int RESP_OKAY = 0;
  localparam int RESP_EXOKAY = 1;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_DECERR = 3;

  // Filter state a lookup finds
  localparam int CASE_MISS = 0;
  localparam int CASE_SHARED = 1;
  localparam int CASE_OTHER = 2;
  localparam int CASE_SELF = 3;

  // Slice accesses of a plan
  localparam int READ_NONE = 0;
  localparam int READ_NOW = 1;
  localparam int READ_NO_DATA = 2;
  localparam int WRITE_NONE = 0;
  localparam int WRITE_NOW = 1;
  localparam int WRITE_AFTER_SNOOP = 2;
  localparam int WRITE_IF_DIRTY = 3;

  function automatic bit resp_error(int resp);
    return resp == RESP_SLVERR || resp == RESP_DECERR;
  endfunction

  function automatic bit [511:0] byte_mask(bit [63:0] strb);
    bit [511:0] mask;
    for (int i = 0; i < 64; i++) mask[i*8+:8] = {8{strb[i]}};
    return mask;
  endfunction

  function automatic bit [511:0] merge_line(bit [511:0] base, bit [511:0] data, bit [63:0] strb);
    bit [511:0] mask = byte_mask(strb);
    return (base & ~mask) | (data & mask);
  endfunction

  function automatic bit same_bytes(bit [511:0] a, bit [511:0] b, bit [63:0] known);
    return ((a ^ b) & byte_mask(known)) == '0;
  endfunction

  function automatic string request_name(int op);
    case (op)
      READ_SHARED: return "ReadShared";
      READ_UNIQUE: return "ReadUnique";
      UPGRADE: return "Upgrade";
      READ_ONCE: return "ReadOnce";
      WRITE_UNIQUE: return "WriteUnique";
      WRITE_BACK: return "WriteBack";
      EVICT: return "Evict";
      default: return $sformatf("opcode %0d", op);
    endcase
  endfunction

  function automatic string snoop_name(int op);
    case (op)
      SNOOP_SHARED: return "SnpShared";
      SNOOP_INVALIDATE: return "SnpInvalidate";
      SNOOP_ONCE: return "SnpOnce";
      default: return $sformatf("snoop opcode %0d", op);
    endcase
  endfunction

  function automatic string state_name(int state);
    case (state)
      STATE_I: return "I";
      STATE_S: return "S";
      STATE_E: return "E";
      default: return "M";
    endcase
  endfunction

  // One request from its handshake to its retire
  class atc_hn_txn;
    int op;
    int src;
    int txn_id;
    int cls;
    bit [47:0] addr;
    bit [38:0] laddr;
    bit [511:0] data;
    bit [63:0] strb;
    bit bad;
    int entry = -1;

    // Plan, fixed at the lookup
    bit looked_up;
    int filter_case;
    bit snoop_planned;
    int snoop_op;
    bit [15:0] snoop_targets;
    bit unique_snoop;
    int read_plan;
    int write_plan;
    int cmp_opcode;
    int grant;
    bit m_if_dirty;
    bit cmp_after_b;
    bit ack_planned;

    // Progress
    bit snoop_sent;
    bit [15:0] pending;
    bit snoop_data_valid;
    bit clean_invalidate;
    bit dirty_seen;
    bit [511:0] snoop_data;
    bit read_sent;
    bit read_done;
    bit read_error;
    bit [511:0] read_data;
    bit write_ready;
    bit write_sent;
    bit write_done;
    bit write_error;
    bit [511:0] write_data;
    bit [63:0] write_strb;
    bit cmp_sent;
    bit cmp_error;
    bit ack_done;

    // Line values a ReadOnce may return
    bit [511:0] window_value[$];
    bit [63:0] window_known[$];

    function string name();
      return $sformatf("%s node %0d txn %0d line 0x%h", request_name(op), src, txn_id,
                       {addr[47:6], 6'd0});
    endfunction
  endclass

  // Back-invalidation buffer entry, from its snoop to its free
  class atc_hn_bib;
    int id;
    int cls;
    bit [38:0] laddr;
    bit [15:0] pending;
    bit unique_line;
    bit dirty_seen;
    bit [511:0] dirty_data;
    bit write_ready;
    bit write_sent;
  endclass

  // Eviction predicted in exact mode, not yet seen on the snoop port
  class atc_hn_victim;
    bit [38:0] laddr;
    bit [15:0] targets;
    bit unique_line;
    int cls;
  endclass

  // Slice write from AW to B
  class atc_hn_write;
    bit [38:0] laddr;
    atc_hn_txn txn;
    atc_hn_bib bib;
    bit checked;
    bit [511:0] expected_data;
    bit [63:0] expected_strb;
    bit w_seen;
    bit [63:0] strb;
  endclass

  // Everything the model knows about one line
  class atc_hn_line;
    bit [38:0] laddr;
    atc_hn_txn queue[$];

    // Filter entry
    bit valid;
    bit unique_line;
    bit [15:0] presence;
    int way = -1;

    // What each caching node may hold
    int held[HN_REF_CACHING];

    // Latest value and the slice's copy, byte by byte where known
    bit [511:0] value;
    bit [63:0] known;
    bit [511:0] memory;
    bit [63:0] memory_known;

    atc_hn_bib bib;
    bit evicting;
    atc_hn_txn once_readers[$];
  endclass

  class atc_hn_ref;
    protected int set_width;
    protected int sets;
    protected bit exact;
    protected bit verbose = 1'b1;
    protected int errors;
    protected string last_message;
    protected string messages[$];
    protected int drops_allowed;
    protected int strap = -1;

    protected atc_hn_line lines[bit [38:0]];
    protected atc_hn_txn by_key[int];
    protected atc_hn_txn entries[int];
    protected atc_hn_bib bibs[int];
    protected atc_hn_txn reads[int];
    protected atc_hn_write writes[int];
    protected atc_hn_write unpaired_aw[$];
    protected bit [511:0] early_w_data[$];
    protected bit [63:0] early_w_strb[$];

    // Filter rows, exact mode only
    protected bit [38:0] way_line[];
    protected bit [15:0] way_valid[];
    protected bit [15:0] nru[];
    protected atc_hn_victim victims[$];

    // Event counters as the registers should read them once idle
    protected longint unsigned requests_seen[8];
    protected longint unsigned hits;
    protected longint unsigned misses;
    protected longint unsigned snoops_seen;
    protected longint unsigned bib_snoops_seen;
    protected longint unsigned evictions;
    protected longint unsigned dirty_answers;
    protected longint unsigned ecc_corrected;
    protected longint unsigned ecc_uncorrectable;

    // Filter error injection, exact mode only: armed by FILTER_INJECT, then
    // planted in the next row written, then found by the next lookup of that set
    protected bit inject_armed;
    protected bit inject_double;
    protected int inject_way;
    protected int planted_way[int];
    protected bit planted_double[int];
    protected int uncorrectable_set;
    protected int uncorrectable_way;
    protected bit [38:0] lost_line;
    protected bit line_lost;

    function new(int set_w);
      set_width = set_w;
      sets = 1 << set_w;
      way_line = new[sets * HN_REF_WAYS];
      way_valid = new[sets];
      nru = new[sets];
    endfunction

    function void set_exact(bit on);
      if (on && !exact) begin
        foreach (lines[laddr])
          if (lines[laddr].valid) begin
            fail("exact mode must be set before the first request");
            break;
          end
      end
      exact = on;
    endfunction

    // A reset of the home node, its requesters and the slice abandons every
    // transaction, the filter and what the model knew of the slice's lines.
    function void reset();
      lines.delete();
      by_key.delete();
      entries.delete();
      bibs.delete();
      reads.delete();
      writes.delete();
      unpaired_aw.delete();
      early_w_data.delete();
      early_w_strb.delete();
      victims.delete();
      foreach (way_valid[set]) begin
        way_valid[set] = '0;
        nru[set] = '0;
      end
      clear_counters();
      inject_armed = 1'b0;
      planted_way.delete();
      planted_double.delete();
      uncorrectable_set = -1;
      uncorrectable_way = -1;
      line_lost = 1'b0;
    endfunction

    // A write of a counter register clears it
    function void clear_counters();
      foreach (requests_seen[op]) requests_seen[op] = 0;
      hits = 0;
      misses = 0;
      snoops_seen = 0;
      bib_snoops_seen = 0;
      evictions = 0;
      dirty_answers = 0;
      ecc_corrected = 0;
      ecc_uncorrectable = 0;
    endfunction

    // Expected counter values
    function longint unsigned expected_requests(int op);
      return requests_seen[op];
    endfunction

    function longint unsigned expected_hits();
      return hits;
    endfunction

    function longint unsigned expected_misses();
      return misses;
    endfunction

    function longint unsigned expected_snoops();
      return snoops_seen;
    endfunction

    // Exact mode predicts every victim, otherwise the snoop IDs of the BIB tell
    function longint unsigned expected_back_invalidations();
      return exact ? evictions : bib_snoops_seen;
    endfunction

    function longint unsigned expected_dirty_responses();
      return dirty_answers;
    endfunction

    function longint unsigned expected_ecc_corrected();
      return ecc_corrected;
    endfunction

    function longint unsigned expected_ecc_uncorrectable();
      return ecc_uncorrectable;
    endfunction

    // FILTER_INJECT written with SINGLE or DOUBLE set
    function void arm_injection(bit double_bit, int way);
      if (!exact) fail("filter error injection needs exact mode");
      inject_armed = 1'b1;
      inject_double = double_bit;
      inject_way = way;
    endfunction

    function void disarm_injection();
      inject_armed = 1'b0;
    endfunction

    function bit injection_armed();
      return inject_armed;
    endfunction

    // Set and way of the last uncorrectable way found, and the line it held
    function int last_uncorrectable_set();
      return uncorrectable_set;
    endfunction

    function int last_uncorrectable_way();
      return uncorrectable_way;
    endfunction

    function bit last_line_lost(output bit [47:0] addr);
      addr = line_address(lost_line);
      return line_lost;
    endfunction

    // Victim way that the next allocation in a set takes, exact mode with
    // nothing busy
    function int next_victim(int set);
      for (int i = 0; i < HN_REF_WAYS; i++) if (!way_valid[set][i]) return i;
      for (int i = 0; i < HN_REF_WAYS; i++) if (!nru[set][i]) return i;
      return 0;
    endfunction

    function bit [47:0] line_in_way(int set, int way);
      return way_valid[set][way] ? line_address(way_line[set*HN_REF_WAYS+way]) : '0;
    endfunction

    function bit way_is_valid(int set, int way);
      return way_valid[set][way];
    endfunction

    function void set_verbose(bit on);
      verbose = on;
    endfunction

    function int error_count();
      return errors;
    endfunction

    function string last_error();
      return last_message;
    endfunction

    // The first messages raised, oldest first
    function string error_message(int index);
      return index < messages.size() ? messages[index] : "";
    endfunction

    // The next count snoop responses or CompAcks that no state expects, or
    // responses that do not fit the node's copy, are taken as logged by the
    // home node instead of flagged.
    function void expect_dropped(int count);
      drops_allowed += count;
    endfunction

    // Contents of the memory behind the home node before the test
    function void preload(bit [47:0] addr, bit [511:0] line);
      atc_hn_line record = line_of(addr[47:9]);
      record.memory = line;
      record.memory_known = '1;
      record.value = line;
      record.known = '1;
    endfunction

    // Filter state of a line as the model has it
    function bit filter_valid(bit [47:0] addr);
      return lines.exists(addr[47:9]) && lines[addr[47:9]].valid;
    endfunction

    function bit filter_unique(bit [47:0] addr);
      return filter_valid(addr) && lines[addr[47:9]].unique_line;
    endfunction

    function bit [15:0] filter_presence(bit [47:0] addr);
      return filter_valid(addr) ? lines[addr[47:9]].presence : '0;
    endfunction

    // Filter way of a line and the NRU row of a set, exact mode only
    function int filter_way(bit [47:0] addr);
      return filter_valid(addr) ? lines[addr[47:9]].way : -1;
    endfunction

    function bit [15:0] nru_row(int set);
      return nru[set];
    endfunction

    // State a node may hold a line in
    function int node_state(int node, bit [47:0] addr);
      if (node >= HN_REF_CACHING || !lines.exists(addr[47:9])) return STATE_I;
      return lines[addr[47:9]].held[node];
    endfunction

    // True when nothing is in flight
    function bit idle();
      return by_key.num() == 0 && bibs.num() == 0 && reads.num() == 0 && writes.num() == 0 &&
          early_w_data.size() == 0 && victims.size() == 0;
    endfunction

    // Requests
    function void request(int op, int src, int txn, bit [47:0] addr, int cls, bit [511:0] data,
                          bit [63:0] strb, int slice_id);
      atc_hn_txn t = new();
      int key = src * 256 + txn;

      if (exact && !idle()) fail($sformatf("request %s node %0d txn %0d before idle: %s",
                                           request_name(op), src, txn, outstanding()));
      strap = slice_id;
      requests_seen[op & 7]++;
      t.op = op;
      t.src = src;
      t.txn_id = txn;
      t.cls = cls;
      t.addr = addr;
      t.laddr = addr[47:9];
      t.data = data;
      t.strb = strb;
      t.bad = addr[8:6] != 3'(slice_id) || op < READ_SHARED || op > EVICT ||
          (src >= HN_REF_CACHING && op != READ_ONCE && op != WRITE_UNIQUE);

      if (by_key.exists(key)) begin
        fail($sformatf("node %0d reuses txn %0d while it is in flight", src, txn));
        return;
      end
      by_key[key] = t;
      if (t.bad) return;

      begin
        atc_hn_line line = line_of(t.laddr);
        line.queue.push_back(t);
        if (op == READ_ONCE) begin
          t.window_value.push_back(line.value);
          t.window_known.push_back(line.known);
          line.once_readers.push_back(t);
        end
        if (exact && line.queue.size() == 1 && line.bib == null && !line.evicting) lookup(t);
      end
    endfunction

    // Snoops
    function void snoop(int op, bit [15:0] targets, bit [47:0] addr, int id);
      snoops_seen++;
      if (id >= HN_REF_ENTRIES) bib_snoops_seen++;
      if (!address_ok(addr, "snoop")) return;
      if (targets == '0) fail($sformatf("%s with no target, id %0d", snoop_name(op), id));
      if (id >= HN_REF_ENTRIES) bib_snoop(op, targets, addr[47:9], id);
      else tracker_snoop(op, targets, addr[47:9], id);
    endfunction

    protected function void tracker_snoop(int op, bit [15:0] targets, bit [38:0] laddr, int id);
      atc_hn_txn t = head_of(laddr, "snoop");
      if (t == null) return;
      claim_entry(t, id, "snoop");
      if (t.snoop_sent) begin
        fail($sformatf("second snoop for %s", t.name()));
        return;
      end
      if (!t.snoop_planned) begin
        fail($sformatf("%s to 0x%h for %s, which needs no snoop", snoop_name(op), targets,
                       t.name()));
        return;
      end
      if (op != t.snoop_op || targets != t.snoop_targets)
        fail($sformatf("%s to 0x%h for %s, expected %s to 0x%h", snoop_name(op), targets,
                       t.name(), snoop_name(t.snoop_op), t.snoop_targets));
      check_inclusion(lines[laddr], op, targets, t.src, t.name());
      t.snoop_sent = 1'b1;
      t.pending = targets;
    endfunction

    protected function void bib_snoop(int op, bit [15:0] targets, bit [38:0] laddr, int id);
      atc_hn_bib bib = new();
      atc_hn_line line = line_of(laddr);
      string what = $sformatf("back-invalidation of line 0x%h, id %0d", line_address(laddr), id);

      if (id >= HN_REF_SLOTS || bibs.exists(id)) begin
        fail($sformatf("%s uses a snoop ID already in flight", what));
        return;
      end
      if (op != SNOOP_INVALIDATE) fail($sformatf("%s is a %s", what, snoop_name(op)));
      bib.id = id;
      bib.laddr = laddr;
      bib.pending = targets;
      bib.cls = -1;

      if (exact) begin
        atc_hn_victim victim;
        if (victims.size() == 0) begin
          fail($sformatf("%s, no eviction predicted", what));
        end else begin
          victim = victims.pop_front();
          if (victim.laddr != laddr || victim.targets != targets)
            fail($sformatf("%s to 0x%h, expected victim line 0x%h to 0x%h", what, targets,
                           line_address(victim.laddr), victim.targets));
          bib.cls = victim.cls;
          bib.unique_line = victim.unique_line;
          if (lines.exists(victim.laddr)) lines[victim.laddr].evicting = 1'b0;
        end
      end else begin
        if (!line.valid) fail($sformatf("%s, which the filter does not hold", what));
        else if (line.presence != targets)
          fail($sformatf("%s to 0x%h, the filter has presence 0x%h", what, targets, line.presence));
        if (line.queue.size() != 0 && line.queue[0].looked_up)
          fail($sformatf("%s while %s is active on it", what, line.queue[0].name()));
        bib.unique_line = line.unique_line;
        invalidate(line);
      end

      check_inclusion(line, op, targets, -1, what);
      if (line.bib != null) fail($sformatf("%s while another BIB entry holds the line", what));
      line.bib = bib;
      bibs[id] = bib;
    endfunction

    // Every node that may hold the line must be among the targets
    protected function void check_inclusion(atc_hn_line line, int op, bit [15:0] targets,
                                            int requester, string what);
      for (int node = 0; node < HN_REF_CACHING; node++) begin
        if (node == requester || targets[node]) begin
          if (targets[node] && op == SNOOP_ONCE && line.held[node] == STATE_S)
            fail($sformatf("%s sends SnpOnce to node %0d, which holds the line in S", what, node));
          continue;
        end
        if (line.held[node] == STATE_I) continue;
        if (op == SNOOP_INVALIDATE || line.held[node] >= STATE_E)
          fail($sformatf("%s misses node %0d, which may hold the line in %s", what, node,
                         state_name(line.held[node])));
      end
    endfunction

    // Snoop responses
    function void snoop_response(int src, int id, int kept, bit data_valid, bit dirty,
                                 bit [511:0] data);
      atc_hn_line line;
      atc_hn_txn t;
      atc_hn_bib bib;
      int op;
      string what;

      if (id >= HN_REF_ENTRIES && bibs.exists(id) && bibs[id].pending[src]) bib = bibs[id];
      else if (id < HN_REF_ENTRIES && entries.exists(id) && entries[id].snoop_sent &&
               entries[id].pending[src])
        t = entries[id];
      if (t == null && bib == null) begin
        if (drops_allowed > 0) drops_allowed--;
        else fail($sformatf("snoop response from node %0d for id %0d, which no snoop expects",
                            src, id));
        return;
      end

      if (data_valid && dirty) dirty_answers++;
      if (t != null) begin
        line = lines[t.laddr];
        op = t.snoop_op;
        t.pending[src] = 1'b0;
        what = $sformatf("node %0d's response to %s for %s", src, snoop_name(op), t.name());
      end else begin
        line = lines[bib.laddr];
        op = SNOOP_INVALIDATE;
        bib.pending[src] = 1'b0;
        what = $sformatf("node %0d's response to the back-invalidation of line 0x%h", src,
                         line_address(bib.laddr));
      end
      check_response(line, src, op, kept, data_valid, dirty, data, what);

      // Data
      if (t != null && data_valid) begin
        if (dirty && (!t.unique_snoop || t.dirty_seen)) begin
          // logged by the home node, data discarded
        end else if (t.unique_snoop && !t.snoop_data_valid) begin
          t.snoop_data_valid = 1'b1;
          t.clean_invalidate = op == SNOOP_INVALIDATE && !dirty;
          t.dirty_seen = dirty;
          t.snoop_data = data;
        end
      end
      if (bib != null && data_valid && dirty && bib.unique_line && !bib.dirty_seen) begin
        bib.dirty_seen = 1'b1;
        bib.dirty_data = data;
      end

      // Last response
      if (t != null && t.pending == '0) begin
        if (t.write_plan == WRITE_AFTER_SNOOP) begin
          if (t.dirty_seen) expect_write(t, merge_line(t.snoop_data, t.data, t.strb), '1);
          else expect_write(t, t.data, t.strb);
        end else if (t.write_plan == WRITE_IF_DIRTY && t.dirty_seen) begin
          expect_write(t, t.snoop_data, '1);
        end
        try_retire(t);
      end
      if (bib != null && bib.pending == '0) begin
        if (bib.dirty_seen) bib.write_ready = 1'b1;
        else free_bib(bib);
      end
    endfunction

    // A response must fit what the node may hold, and leaves it in the state it kept
    protected function void check_response(atc_hn_line line, int src, int op, int kept,
                                           bit data_valid, bit dirty, bit [511:0] data,
                                           string what);
      int held = line.held[src];
      bit ok = 1'b1;

      if (dirty && !data_valid) ok = 1'b0;
      if (held == STATE_M && kept != KEEPS_UNIQUE && !data_valid) ok = 1'b0;
      if (data_valid && held < STATE_E) ok = 1'b0;
      if (data_valid && dirty != (held == STATE_M)) ok = 1'b0;
      case (op)
        SNOOP_INVALIDATE: if (kept != KEEPS_I || (data_valid && !dirty)) ok = 1'b0;
        SNOOP_SHARED: if (kept == KEEPS_UNIQUE || (kept == KEEPS_S && held == STATE_I)) ok = 1'b0;
        default: if (kept == KEEPS_S || (kept == KEEPS_UNIQUE && held < STATE_E)) ok = 1'b0;
      endcase
      if (!ok) begin
        if (drops_allowed > 0) drops_allowed--;
        else
          fail($sformatf("%s (kept %0d, data %0b, dirty %0b) does not fit a node in %s", what,
                         kept, data_valid, dirty, state_name(held)));
      end else if (data_valid) begin
        check_value(line, data, what);
      end
      if (kept == KEEPS_I) line.held[src] = STATE_I;
      else if (kept == KEEPS_S) line.held[src] = STATE_S;
    endfunction

    // Completions
    function void completion(int node, int txn, int opcode, int state, bit error, int home_id,
                             bit [511:0] data);
      int key = node * 256 + txn;
      atc_hn_txn t;
      atc_hn_line line;
      int expect_opcode;
      int expect_state;
      bit expect_error;
      bit from_snoop;
      string what;

      if (!by_key.exists(key)) begin
        fail($sformatf("completion to node %0d txn %0d, which has no request in flight", node,
                       txn));
        return;
      end
      t = by_key[key];
      what = $sformatf("completion of %s", t.name());

      // Refused requests
      if (t.bad) begin
        expect_opcode = t.op == READ_SHARED || t.op == READ_UNIQUE || t.op == READ_ONCE ?
            COMP_DATA : COMP;
        if (opcode != expect_opcode || state != STATE_I || !error)
          fail($sformatf("%s: opcode %0d state %s error %0b, expected opcode %0d state I error 1",
                         what, opcode, state_name(state), error, expect_opcode));
        if (home_id < 0 || home_id >= HN_REF_ENTRIES)
          fail($sformatf("%s carries home ID %0d, not a tracker entry", what, home_id));
        else if (entries.exists(home_id))
          fail($sformatf("%s carries home ID %0d, which %s holds", what, home_id,
                         entries[home_id].name()));
        by_key.delete(key);
        return;
      end

      line = lines[t.laddr];
      if (line.queue[0] != t) begin
        fail($sformatf("%s ahead of %s, which arrived first", what, line.queue[0].name()));
        return;
      end
      if (t.cmp_sent) begin
        fail($sformatf("second %s", what));
        return;
      end
      if (!t.looked_up) begin
        if (line.bib != null || line.evicting) begin
          fail($sformatf("%s while a BIB entry holds the line", what));
          return;
        end
        lookup(t);
      end
      claim_entry(t, home_id, "completion");

      // Ordering within the transaction
      if (!responses_done(t)) fail($sformatf("%s before every snoop response", what));
      if (t.cmp_opcode == COMP_DATA && !(from_snoop_data(t) || t.read_done))
        fail($sformatf("%s before its data", what));
      if (t.cmp_after_b && t.write_plan != WRITE_NONE && !t.write_done)
        fail($sformatf("%s before the slice's B", what));

      // Expected fields
      from_snoop = from_snoop_data(t);
      expect_error = (t.cmp_opcode == COMP_DATA && !from_snoop && t.read_error) ||
          (t.cmp_after_b && t.write_error);
      expect_opcode = t.cmp_opcode;
      expect_state = expect_error ? STATE_I : t.m_if_dirty && t.dirty_seen ? STATE_M : t.grant;
      if (opcode != expect_opcode || state != expect_state || error != expect_error)
        fail($sformatf("%s: opcode %0d state %s error %0b, expected opcode %0d state %s error %0b",
                       what, opcode, state_name(state), error, expect_opcode,
                       state_name(expect_state), expect_error));
      if (opcode == COMP_DATA && !expect_error && !error && t.cmp_opcode == COMP_DATA) begin
        bit [511:0] source = from_snoop ? t.snoop_data : t.read_data;
        if (data != source)
          fail($sformatf("%s carries data other than its %s", what,
                         from_snoop ? "snoop response's" : "slice read's"));
      end
      t.cmp_sent = 1'b1;
      t.cmp_error = error;

      // Requester's copy and the latest value
      if (!error) begin
        case (t.op)
          READ_SHARED, READ_UNIQUE, UPGRADE: begin
            if (t.op == UPGRADE && opcode == COMP && line.held[t.src] == STATE_I)
              fail($sformatf("%s is dataless, but the node no longer holds the line", what));
            if (opcode == COMP_DATA) check_value(line, data, what);
            grant_line(line, t.src, opcode == COMP && line.held[t.src] == STATE_M ? STATE_M : state,
                       what);
          end
          READ_ONCE: check_once(line, t, data, what);
          WRITE_UNIQUE: begin
            for (int other = 0; other < HN_REF_CACHING; other++)
              if (other != t.src && line.held[other] != STATE_I)
                fail($sformatf("%s while node %0d may hold the line in %s", what, other,
                               state_name(line.held[other])));
            new_value(line, merge_line(line.value, t.data, t.strb), line.known | t.strb);
          end
          default: line.held[t.src] = STATE_I;
        endcase
      end else if (t.op == WRITE_BACK || t.op == EVICT) begin
        line.held[t.src] = STATE_I;
      end
      try_retire(t);
    endfunction

    function void comp_ack(int home_id);
      atc_hn_txn t;
      if (entries.exists(home_id)) t = entries[home_id];
      if (t == null || !t.cmp_sent || !t.ack_planned || t.cmp_error || t.ack_done) begin
        if (drops_allowed > 0) drops_allowed--;
        else fail($sformatf("CompAck for home ID %0d, which expects none", home_id));
        return;
      end
      t.ack_done = 1'b1;
      try_retire(t);
    endfunction

    // Slice reads
    function void slice_ar(int id, bit [47:0] addr, int cls);
      atc_hn_txn t;
      if (!address_ok(addr, "slice read")) return;
      if (id >= HN_REF_ENTRIES) begin
        fail($sformatf("slice read of line 0x%h with ID %0d, which is not a tracker entry", addr,
                       id));
        return;
      end
      if (reads.exists(id) || writes.exists(id)) begin
        fail($sformatf("slice read with ID %0d while another access uses it", id));
        return;
      end
      t = head_of(addr[47:9], "slice read");
      if (t == null) return;
      claim_entry(t, id, "slice read");
      if (t.read_sent) begin
        fail($sformatf("second slice read for %s", t.name()));
        return;
      end
      if (!read_allowed(t)) begin
        if (t.read_plan == READ_NO_DATA && !responses_done(t))
          fail($sformatf("slice read for %s before the snoop responses", t.name()));
        else if (t.read_plan == READ_NO_DATA)
          fail($sformatf("slice read for %s, whose snoop response carried the line", t.name()));
        else fail($sformatf("slice read for %s, which needs none", t.name()));
        return;
      end
      if (cls != t.cls)
        fail($sformatf("slice read for %s in class %0d, expected %0d", t.name(), cls, t.cls));
      t.read_sent = 1'b1;
      reads[id] = t;
    endfunction

    function void slice_r(int id, bit [511:0] data, int resp);
      atc_hn_txn t;
      atc_hn_line line;
      if (!reads.exists(id)) begin
        fail($sformatf("slice R with ID %0d, which has no read in flight", id));
        return;
      end
      t = reads[id];
      reads.delete(id);
      line = lines[t.laddr];
      t.read_done = 1'b1;
      if (resp_error(resp)) begin
        t.read_error = 1'b1;
      end else begin
        if (!same_bytes(data, line.memory, line.memory_known))
          fail($sformatf("slice R for %s differs from the memory image", t.name()));
        line.memory = merge_line(data, line.memory, line.memory_known);
        line.memory_known = '1;
        t.read_data = data;
      end
      try_retire(t);
    endfunction

    // Slice writes
    function void slice_aw(int id, bit [47:0] addr, int cls);
      atc_hn_write write = new();
      if (!address_ok(addr, "slice write")) return;
      if (writes.exists(id) || reads.exists(id)) begin
        fail($sformatf("slice write with ID %0d while another access uses it", id));
        return;
      end
      write.laddr = addr[47:9];

      if (id >= HN_REF_ENTRIES) begin
        atc_hn_bib bib = bibs.exists(id) ? bibs[id] : null;
        if (bib == null || !bib.write_ready || bib.write_sent) begin
          fail($sformatf("slice write with BIB ID %0d, which has no dirty line to write", id));
        end else begin
          if (bib.laddr != addr[47:9])
            fail($sformatf("BIB write of line 0x%h to 0x%h", line_address(bib.laddr), addr));
          if (bib.cls >= 0 && cls != bib.cls)
            fail($sformatf("BIB write of line 0x%h in class %0d, expected %0d", addr, cls,
                           bib.cls));
          bib.write_sent = 1'b1;
          write.bib = bib;
          write.checked = 1'b1;
          write.expected_data = bib.dirty_data;
          write.expected_strb = '1;
        end
      end else begin
        atc_hn_txn t = head_of(addr[47:9], "slice write");
        if (t != null) begin
          claim_entry(t, id, "slice write");
          if (!t.write_ready || t.write_sent) begin
            if (t.write_plan != WRITE_NONE && !t.write_sent && !responses_done(t))
              fail($sformatf("slice write for %s before the snoop responses", t.name()));
            else fail($sformatf("slice write for %s, which needs none now", t.name()));
          end else begin
            if (cls != t.cls)
              fail($sformatf("slice write for %s in class %0d, expected %0d", t.name(), cls,
                             t.cls));
            t.write_sent = 1'b1;
            write.txn = t;
            write.checked = 1'b1;
            write.expected_data = t.write_data;
            write.expected_strb = t.write_strb;
          end
        end
      end

      writes[id] = write;
      if (early_w_data.size() != 0) begin
        pair_w(write, early_w_data.pop_front(), early_w_strb.pop_front());
      end else begin
        unpaired_aw.push_back(write);
      end
    endfunction

    function void slice_w(bit [511:0] data, bit [63:0] strb);
      if (unpaired_aw.size() != 0) begin
        pair_w(unpaired_aw.pop_front(), data, strb);
      end else begin
        early_w_data.push_back(data);
        early_w_strb.push_back(strb);
      end
    endfunction

    protected function void pair_w(atc_hn_write write, bit [511:0] data, bit [63:0] strb);
      atc_hn_line line = line_of(write.laddr);
      string what = write.txn != null ? write.txn.name() :
          $sformatf("BIB write of line 0x%h", line_address(write.laddr));
      write.w_seen = 1'b1;
      write.strb = strb;
      if (write.checked) begin
        if (strb != write.expected_strb)
          fail($sformatf("slice W for %s with strobes 0x%h, expected 0x%h", what, strb,
                         write.expected_strb));
        else if (!same_bytes(data, write.expected_data, strb))
          fail($sformatf("slice W for %s carries the wrong data", what));
      end
      line.memory = merge_line(line.memory, data, strb);
      line.memory_known |= strb;
    endfunction

    function void slice_b(int id, int resp);
      atc_hn_write write;
      atc_hn_line line;
      if (!writes.exists(id)) begin
        fail($sformatf("slice B with ID %0d, which has no write in flight", id));
        return;
      end
      write = writes[id];
      writes.delete(id);
      if (!write.w_seen) begin
        fail($sformatf("slice B with ID %0d before its W", id));
        foreach (unpaired_aw[i])
          if (unpaired_aw[i] == write) begin
            unpaired_aw.delete(i);
            break;
          end
      end
      line = line_of(write.laddr);

      // A failed write may or may not have reached the slice
      if (resp_error(resp)) begin
        line.memory_known &= ~write.strb;
        line.known = '0;
      end

      if (write.txn != null) begin
        write.txn.write_done = 1'b1;
        write.txn.write_error = resp_error(resp);
        try_retire(write.txn);
      end
      if (write.bib != null) free_bib(write.bib);
    endfunction

    // Requester side
    function void node_store(int node, bit [47:0] addr, bit [511:0] line);
      atc_hn_line record = line_of(addr[47:9]);
      if (node >= HN_REF_CACHING || record.held[node] < STATE_E) begin
        fail($sformatf("node %0d stores to line 0x%h without a unique copy", node,
                       {addr[47:6], 6'd0}));
        return;
      end
      for (int other = 0; other < HN_REF_CACHING; other++)
        if (other != node && record.held[other] != STATE_I)
          fail($sformatf("node %0d stores to line 0x%h while node %0d may hold it in %s", node,
                         {addr[47:6], 6'd0}, other, state_name(record.held[other])));
      record.held[node] = STATE_M;
      new_value(record, line, '1);
    endfunction

    function void node_load(int node, bit [47:0] addr, bit [511:0] line);
      atc_hn_line record = line_of(addr[47:9]);
      string what = $sformatf("node %0d's load of line 0x%h", node, {addr[47:6], 6'd0});
      if (node >= HN_REF_CACHING || record.held[node] == STATE_I)
        fail($sformatf("%s, which it does not hold", what));
      check_value(record, line, what);
    endfunction

    function void node_drop(int node, bit [47:0] addr);
      atc_hn_line record = line_of(addr[47:9]);
      if (node >= HN_REF_CACHING) return;
      if (record.held[node] == STATE_M)
        fail($sformatf("node %0d drops dirty line 0x%h silently", node, {addr[47:6], 6'd0}));
      record.held[node] = STATE_I;
    endfunction

    // End of test
    function void final_check();
      int count[int];

      if (!idle()) fail($sformatf("still outstanding at the end: %s", outstanding()));
      foreach (lines[laddr]) begin
        if (lines[laddr].valid) begin
          int set = int'(laddr & ((39'd1 << set_width) - 1));
          count[set] = count.exists(set) ? count[set] + 1 : 1;
        end
      end
      foreach (count[set])
        if (count[set] > HN_REF_WAYS)
          fail($sformatf("filter set %0d holds %0d lines", set, count[set]));
      if (drops_allowed > 0)
        fail($sformatf("%0d expected dropped messages never came", drops_allowed));
    endfunction

    // Lookup: the decision table
    protected function void lookup(atc_hn_txn t);
      atc_hn_line line = lines[t.laddr];
      bit [15:0] self = t.src < HN_REF_CACHING ? 16'(1) << t.src : '0;
      bit [15:0] others;
      int set = set_of(t.laddr);
      bit row_written = 1'b0;
      string row_before;

      if (exact) begin
        row_written = find_planted(set);
        row_before = row_image(set);
      end
      others = line.presence & ~self;

      t.looked_up = 1'b1;
      if (!line.valid) t.filter_case = CASE_MISS;
      else if (!line.unique_line) t.filter_case = CASE_SHARED;
      else if (line.presence == self) t.filter_case = CASE_SELF;
      else t.filter_case = CASE_OTHER;
      if (t.filter_case == CASE_MISS) misses++;
      else hits++;
      t.read_plan = READ_NONE;
      t.write_plan = WRITE_NONE;
      t.cmp_opcode = COMP;
      t.grant = STATE_I;

      case (t.op)
        READ_SHARED: begin
          t.cmp_opcode = COMP_DATA;
          t.ack_planned = 1'b1;
          case (t.filter_case)
            CASE_MISS: begin
              allocate(t, line);
              t.read_plan = READ_NOW;
              t.grant = STATE_E;
            end
            CASE_SHARED: begin
              t.read_plan = READ_NOW;
              t.grant = STATE_S;
              line.presence |= self;
              touch(line);
            end
            CASE_OTHER: begin
              plan_snoop(t, SNOOP_SHARED, others);
              t.read_plan = READ_NO_DATA;
              t.write_plan = WRITE_IF_DIRTY;
              t.grant = STATE_S;
              line.unique_line = 1'b0;
              line.presence |= self;
              touch(line);
            end
            default: begin
              t.read_plan = READ_NOW;
              t.grant = STATE_E;
              touch(line);
            end
          endcase
        end

        READ_UNIQUE, UPGRADE: begin
          t.cmp_opcode = COMP_DATA;
          t.ack_planned = 1'b1;
          t.grant = STATE_E;
          if (t.op == UPGRADE && (t.filter_case == CASE_SELF ||
                                  (t.filter_case == CASE_SHARED && (line.presence & self) != 0)))
          begin
            t.cmp_opcode = COMP;
            plan_snoop(t, SNOOP_INVALIDATE, others);
          end else begin
            case (t.filter_case)
              CASE_MISS: allocate(t, line);
              CASE_SHARED: plan_snoop(t, SNOOP_INVALIDATE, others);
              CASE_OTHER: begin
                plan_snoop(t, SNOOP_INVALIDATE, others);
                t.m_if_dirty = 1'b1;
              end
              default: ;
            endcase
            t.read_plan = t.filter_case == CASE_OTHER ? READ_NO_DATA : READ_NOW;
          end
          if (t.filter_case != CASE_MISS) touch(line);
          line.unique_line = 1'b1;
          line.presence = self;
        end

        READ_ONCE: begin
          t.cmp_opcode = COMP_DATA;
          if (t.filter_case == CASE_OTHER) begin
            plan_snoop(t, SNOOP_ONCE, others);
            t.read_plan = READ_NO_DATA;
          end else begin
            t.read_plan = READ_NOW;
          end
        end

        WRITE_UNIQUE: begin
          t.cmp_after_b = 1'b1;
          plan_snoop(t, SNOOP_INVALIDATE, others);
          if (t.snoop_planned) begin
            t.write_plan = WRITE_AFTER_SNOOP;
          end else begin
            t.write_plan = WRITE_NOW;
            expect_write(t, t.data, t.strb);
          end
          if (line.valid) invalidate(line);
        end

        WRITE_BACK: begin
          if (t.filter_case == CASE_SELF) begin
            t.write_plan = WRITE_NOW;
            t.cmp_after_b = 1'b1;
            expect_write(t, t.data, '1);
            invalidate(line);
          end else if (t.filter_case == CASE_SHARED) begin
            remove(line, self);
          end
        end

        default: begin
          if (t.filter_case == CASE_SELF) invalidate(line);
          else if (t.filter_case == CASE_SHARED) remove(line, self);
        end
      endcase

      // Snoops to a unique owner may return the line
      t.unique_snoop = t.filter_case == CASE_OTHER;

      if (exact && (row_written || row_image(set) != row_before) && inject_armed) begin
        planted_way[set] = inject_way;
        planted_double[set] = inject_double;
        inject_armed = 1'b0;
      end
    endfunction

    // Entries of a filter row, to tell whether a lookup wrote it
    protected function string row_image(int set);
      string text = "";
      for (int i = 0; i < HN_REF_WAYS; i++)
        if (way_valid[set][i]) begin
          atc_hn_line other = lines[way_line[set*HN_REF_WAYS+i]];
          text = {text, $sformatf("%0d:%h:%0b:%h ", i, other.laddr, other.unique_line,
                                  other.presence)};
        end
      return text;
    endfunction

    // An injected error that the lookup finds: a single one is corrected and
    // the row written back, a double one invalidates the way
    protected function bit find_planted(int set);
      int way;
      if (!planted_way.exists(set)) return 1'b0;
      way = planted_way[set];
      if (!planted_double[set]) begin
        ecc_corrected++;
      end else begin
        ecc_uncorrectable++;
        uncorrectable_set = set;
        uncorrectable_way = way;
        line_lost = way_valid[set][way];
        if (line_lost) begin
          lost_line = way_line[set*HN_REF_WAYS+way];
          invalidate(lines[lost_line]);
        end
      end
      planted_way.delete(set);
      planted_double.delete(set);
      return 1'b1;
    endfunction

    protected function void plan_snoop(atc_hn_txn t, int op, bit [15:0] targets);
      if (targets == '0) return;
      t.snoop_planned = 1'b1;
      t.snoop_op = op;
      t.snoop_targets = targets;
    endfunction

    protected function void expect_write(atc_hn_txn t, bit [511:0] data, bit [63:0] strb);
      t.write_ready = 1'b1;
      t.write_data = data;
      t.write_strb = strb;
    endfunction

    // Filter entries
    protected function void allocate(atc_hn_txn t, atc_hn_line line);
      line.valid = 1'b1;
      line.unique_line = 1'b1;
      line.presence = t.src < HN_REF_CACHING ? 16'(1) << t.src : '0;
      if (exact) place(t, line);
    endfunction

    protected function void invalidate(atc_hn_line line);
      if (exact && line.way >= 0) way_valid[set_of(line.laddr)][line.way] = 1'b0;
      line.valid = 1'b0;
      line.unique_line = 1'b0;
      line.presence = '0;
      line.way = -1;
    endfunction

    protected function void remove(atc_hn_line line, bit [15:0] self);
      line.presence &= ~self;
      if (line.presence == '0) invalidate(line);
    endfunction

    // Victim: lowest invalid way, else lowest NRU-clear way that is not busy,
    // else lowest way that is not busy
    protected function void place(atc_hn_txn t, atc_hn_line line);
      int set = set_of(line.laddr);
      bit [15:0] busy = '0;
      int way = -1;

      for (int i = 0; i < HN_REF_WAYS; i++) begin
        if (way_valid[set][i]) begin
          atc_hn_line other = lines[way_line[set*HN_REF_WAYS+i]];
          if (other.queue.size() != 0 && other.queue[0].looked_up) busy[i] = 1'b1;
        end
      end
      for (int i = 0; i < HN_REF_WAYS && way < 0; i++) if (!way_valid[set][i]) way = i;
      for (int i = 0; i < HN_REF_WAYS && way < 0; i++) if (!busy[i] && !nru[set][i]) way = i;
      for (int i = 0; i < HN_REF_WAYS && way < 0; i++) if (!busy[i]) way = i;
      if (way < 0) begin
        fail($sformatf("%s finds every way of set %0d busy", t.name(), set));
        return;
      end

      if (way_valid[set][way]) begin
        atc_hn_line old = lines[way_line[set*HN_REF_WAYS+way]];
        atc_hn_victim victim = new();
        victim.laddr = old.laddr;
        victim.targets = old.presence;
        victim.unique_line = old.unique_line;
        victim.cls = t.cls;
        victims.push_back(victim);
        evictions++;
        old.valid = 1'b0;
        old.unique_line = 1'b0;
        old.presence = '0;
        old.way = -1;
        old.evicting = 1'b1;
      end
      way_line[set*HN_REF_WAYS+way] = line.laddr;
      way_valid[set][way] = 1'b1;
      line.way = way;
      touch(line);
    endfunction

    // NRU: set the way's bit, and when all are set keep only this one
    protected function void touch(atc_hn_line line);
      int set;
      if (!exact || line.way < 0) return;
      set = set_of(line.laddr);
      nru[set][line.way] = 1'b1;
      if (nru[set] == '1) nru[set] = 16'(1) << line.way;
    endfunction

    // Progress of a transaction
    protected function bit responses_done(atc_hn_txn t);
      return !t.snoop_planned || (t.snoop_sent && t.pending == '0);
    endfunction

    protected function bit from_snoop_data(atc_hn_txn t);
      return t.read_plan == READ_NO_DATA && t.snoop_data_valid && !t.read_sent;
    endfunction

    protected function bit read_needed(atc_hn_txn t);
      if (t.read_plan == READ_NOW) return 1'b1;
      return t.read_plan == READ_NO_DATA && responses_done(t) && (!t.snoop_data_valid ||
                                                                  t.read_sent);
    endfunction

    // A clean line returned to SnpInvalidate may be used or ignored
    protected function bit read_allowed(atc_hn_txn t);
      if (t.read_plan == READ_NOW) return 1'b1;
      return t.read_plan == READ_NO_DATA && responses_done(t) &&
          (!t.snoop_data_valid || t.clean_invalidate);
    endfunction

    protected function bit write_needed(atc_hn_txn t);
      if (t.write_plan == WRITE_NOW || t.write_plan == WRITE_AFTER_SNOOP) return 1'b1;
      return t.write_plan == WRITE_IF_DIRTY && responses_done(t) && t.dirty_seen;
    endfunction

    protected function void try_retire(atc_hn_txn t);
      atc_hn_line line;
      if (!t.looked_up || !t.cmp_sent || !responses_done(t)) return;
      if (read_needed(t) && !t.read_done) return;
      if (write_needed(t) && !t.write_done) return;
      if (t.ack_planned && !t.cmp_error && !t.ack_done) return;

      line = lines[t.laddr];
      void'(line.queue.pop_front());
      if (t.entry >= 0) entries.delete(t.entry);
      by_key.delete(t.src * 256 + t.txn_id);
      if (t.op == READ_ONCE)
        foreach (line.once_readers[i])
          if (line.once_readers[i] == t) begin
            line.once_readers.delete(i);
            break;
          end
      if (exact && line.queue.size() != 0 && line.bib == null && !line.evicting)
        lookup(line.queue[0]);
    endfunction

    protected function void free_bib(atc_hn_bib bib);
      atc_hn_line line = lines[bib.laddr];
      bibs.delete(bib.id);
      line.bib = null;
      if (exact && line.queue.size() != 0 && !line.evicting) lookup(line.queue[0]);
    endfunction

    // The transaction a message on a line belongs to: the oldest one
    protected function atc_hn_txn head_of(bit [38:0] laddr, string what);
      atc_hn_line line;
      if (!lines.exists(laddr) || lines[laddr].queue.size() == 0) begin
        fail($sformatf("%s for line 0x%h, which has no request in flight", what,
                       line_address(laddr)));
        return null;
      end
      line = lines[laddr];
      if (line.bib != null || line.evicting) begin
        fail($sformatf("%s for line 0x%h while a BIB entry holds it", what, line_address(laddr)));
        return null;
      end
      if (!line.queue[0].looked_up) lookup(line.queue[0]);
      return line.queue[0];
    endfunction

    protected function void claim_entry(atc_hn_txn t, int id, string what);
      if (id < 0 || id >= HN_REF_ENTRIES) begin
        fail($sformatf("%s for %s carries ID %0d, not a tracker entry", what, t.name(), id));
        return;
      end
      if (t.entry < 0) begin
        if (entries.exists(id))
          fail($sformatf("%s for %s uses entry %0d, which %s holds", what, t.name(), id,
                         entries[id].name()));
        t.entry = id;
        entries[id] = t;
      end else if (t.entry != id) begin
        fail($sformatf("%s for %s carries ID %0d, its entry is %0d", what, t.name(), id,
                       t.entry));
      end
    endfunction

    // Node copies and line values
    protected function void grant_line(atc_hn_line line, int node, int state, string what);
      for (int other = 0; other < HN_REF_CACHING; other++) begin
        if (other == node || line.held[other] == STATE_I) continue;
        if (state >= STATE_E || line.held[other] >= STATE_E)
          fail($sformatf("%s grants %s while node %0d may hold the line in %s", what,
                         state_name(state), other, state_name(line.held[other])));
      end
      if (node < HN_REF_CACHING) line.held[node] = state;
    endfunction

    protected function void check_value(atc_hn_line line, bit [511:0] data, string what);
      if (!same_bytes(data, line.value, line.known))
        fail($sformatf("%s carries a value other than the latest store", what));
      line.value = merge_line(data, line.value, line.known);
      line.known = '1;
    endfunction

    // A ReadOnce may return any value the line had since its request
    protected function void check_once(atc_hn_line line, atc_hn_txn t, bit [511:0] data,
                                       string what);
      bit match = 1'b0;
      foreach (t.window_value[i])
        if (same_bytes(data, t.window_value[i], t.window_known[i])) match = 1'b1;
      if (!match) fail($sformatf("%s carries a value the line never had since the request", what));
      line.value = merge_line(data, line.value, line.known);
      line.known = '1;
    endfunction

    protected function void new_value(atc_hn_line line, bit [511:0] value, bit [63:0] known);
      line.value = value;
      line.known = known;
      foreach (line.once_readers[i]) begin
        line.once_readers[i].window_value.push_back(value);
        line.once_readers[i].window_known.push_back(known);
      end
    endfunction

    // Helpers
    protected function atc_hn_line line_of(bit [38:0] laddr);
      if (!lines.exists(laddr)) begin
        atc_hn_line line = new();
        line.laddr = laddr;
        lines[laddr] = line;
      end
      return lines[laddr];
    endfunction

    protected function int set_of(bit [38:0] laddr);
      return int'(laddr & ((39'd1 << set_width) - 1));
    endfunction

    protected function bit [47:0] line_address(bit [38:0] laddr);
      return {laddr, 3'(strap), 6'd0};
    endfunction

    protected function bit address_ok(bit [47:0] addr, string what);
      if (addr[5:0] != 6'd0 || int'(addr[8:6]) != strap) begin
        fail($sformatf("%s address 0x%h is not a line of slice %0d", what, addr, strap));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    protected function string missing(atc_hn_txn t);
      string text = "";
      if (!t.looked_up) return "lookup";
      if (t.snoop_planned && !t.snoop_sent) text = {text, " snoop"};
      if (t.snoop_sent && t.pending != '0) text = {text, $sformatf(" responses 0x%h", t.pending)};
      if (read_needed(t) && !t.read_done) text = {text, t.read_sent ? " R" : " slice read"};
      if (write_needed(t) && !t.write_done) text = {text, t.write_sent ? " B" : " slice write"};
      if (!t.cmp_sent) text = {text, " completion"};
      else if (t.ack_planned && !t.cmp_error && !t.ack_done) text = {text, " CompAck"};
      return text;
    endfunction

    // Everything in flight, for messages
    function string outstanding();
      string text = "";
      foreach (by_key[key]) begin
        atc_hn_txn t = by_key[key];
        text = {text, $sformatf("[%s waits for%s] ", t.name(), t.bad ? " completion" : missing(t))};
      end
      foreach (bibs[id])
        text = {text, $sformatf("[BIB %0d line 0x%h waits for %s] ", id,
                                line_address(bibs[id].laddr),
                                bibs[id].pending != '0 ? "responses" :
                                bibs[id].write_sent ? "B" : "slice write")};
      foreach (victims[i])
        text = {text, $sformatf("[back-invalidation of line 0x%h to 0x%h] ",
                                line_address(victims[i].laddr), victims[i].targets)};
      if (reads.num() != 0) text = {text, $sformatf("[%0d slice reads] ", reads.num())};
      if (writes.num() != 0) text = {text, $sformatf("[%0d slice writes] ", writes.num())};
      if (early_w_data.size() != 0)
        text = {text, $sformatf("[%0d W without AW] ", early_w_data.size())};
      return text;
    endfunction

    protected function void fail(string message);
      errors++;
      last_message = message;
      if (messages.size() < 64) messages.push_back(message);
      if (verbose) $error("reference model: %s", message);
    endfunction
  endclass

endpackage
