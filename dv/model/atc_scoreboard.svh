// Scoreboard for many requesters

class atc_sb_read;
  longint ar_cycle;
  logic [7:0] id;
  logic [47:0] addr;
  int cls;
  int beats;
  int seen;
  logic [1:0] resp;
endclass

class atc_sb_write;
  longint aw_cycle;
  longint b_cycle;
  longint seq;
  logic [7:0] id;
  logic [47:0] addr;
  int cls;
  int beats;
  int seen;
  logic [1:0] resp;
  bit has_data;
  bit done;
  bit uncertain;
  logic [511:0] data;
  logic [63:0] strb;

  // True when this write is applied after other, whatever the slice does
  function bit follows(atc_sb_write other);
    return aw_cycle > other.b_cycle || (id == other.id && seq > other.seq);
  endfunction
endclass

class atc_sb_line;
  atc_sb_write writes[$];
endclass

// Read data is checked byte by byte against the ordering rule. Each line
// keeps the writes that some read may still see: those in flight, and among
// those completed the ones no later completed write has covered. A write
// with an error response may or may not have been applied, so its data is
// accepted but it never hides an older value.
class atc_scoreboard;
  // Lookups up to this many cycles after a way mask write may use the old mask
  localparam longint MASK_SETTLE = 32;

  protected int sets;
  protected logic [2:0] slice_id;
  protected bit allow_slverr;
  protected bit verbose = 1'b1;
  protected longint now;
  protected longint write_seq;

  // Data
  protected atc_ref_memory memory;
  protected atc_ref_memory base;
  protected atc_sb_line line_writes[logic [41:0]];

  // Requests in flight
  protected atc_sb_read reads[256][$];
  protected atc_sb_write writes[256][$];
  protected atc_sb_write write_data_order[$];
  protected int unsigned waiting_lookups[logic [43:0]];

  // Tags as seen on the lookup trace
  protected logic [15:0] valid[];
  protected logic [15:0] pending[];
  protected logic [15:0][38:0] held[];
  protected int line_way[logic [38:0]];
  protected bit bypassed[logic [38:0]];
  protected logic [15:0] way_mask[REF_CLASSES];
  protected logic [15:0] old_mask[REF_CLASSES];
  protected longint mask_cycle[REF_CLASSES];
  protected int policy_id;
  protected atc_ref_policy policy;
  protected int epsilon;
  protected int pdp_cover;
  protected int pdp_epoch;

  // Counts
  protected int unsigned hits[REF_CLASSES];
  protected int unsigned misses[REF_CLASSES];
  protected int unsigned bypasses[REF_CLASSES];
  protected int unsigned evictions[REF_CLASSES];
  protected longint unsigned reads_accepted;
  protected longint unsigned writes_accepted;
  protected longint unsigned reads_checked;
  protected longint unsigned bytes_checked;
  protected longint unsigned responses_with_slverr;
  protected longint unsigned lookup_kinds[8];
  protected int unsigned error_count;

  function new(int set_w);
    sets = 1 << set_w;
    slice_id = '0;
    valid = new[sets];
    pending = new[sets];
    held = new[sets];
    memory = new();
    reset();
  endfunction

  // Everything in flight is abandoned and cached dirty data is lost, so the
  // lines start again from what memory holds now.
  function void reset();
    base = memory.clone();
    line_writes.delete();
    foreach (reads[id]) begin
      reads[id].delete();
      writes[id].delete();
    end
    write_data_order.delete();
    waiting_lookups.delete();
    foreach (valid[set]) begin
      valid[set] = '0;
      pending[set] = '0;
      held[set] = '0;
    end
    line_way.delete();
    bypassed.delete();
    foreach (way_mask[cls]) begin
      way_mask[cls]   = 16'hffff;
      old_mask[cls]   = 16'hffff;
      mask_cycle[cls] = 0;
    end
    epsilon = 1;
    pdp_cover = 14;
    pdp_epoch = 4096;
    policy_id = POLICY_LRU;
    policy = atc_ref_new_policy(policy_id, sets);
    policy.reset();
    clear_counts();
  endfunction

  // Configuration
  function void set_way_mask(int cls, logic [15:0] mask);
    old_mask[cls]   = way_mask[cls];
    way_mask[cls]   = mask;
    mask_cycle[cls] = now;
  endfunction

  function void set_slice_id(logic [2:0] value);
    slice_id = value;
  endfunction

  // Tests that inject errors allow SLVERR on ordinary requests
  function void set_allow_slverr(bit allow);
    allow_slverr = allow;
  endfunction

  function void set_verbose(bit on);
    verbose = on;
  endfunction

  // Exact victim checks run only for modelled policies
  function void set_policy(int value);
    policy_id = value;
    policy = atc_ref_new_policy(value, sets);
    if (policy == null) return;
    policy.configure(epsilon, pdp_cover, pdp_epoch);
    policy.reset();
  endfunction

  function void set_epsilon(int value);
    epsilon = value;
    if (policy != null) policy.configure(epsilon, pdp_cover, pdp_epoch);
  endfunction

  function void set_pdp_config(int coverage, int epoch);
    pdp_cover = coverage;
    pdp_epoch = epoch;
    if (policy != null) policy.configure(epsilon, pdp_cover, pdp_epoch);
  endfunction

  // Upstream reads
  function void ar_accepted(longint cycle, logic [7:0] id, logic [47:0] addr, int cls,
                            logic [7:0] len);
    atc_sb_read read = new();
    note(cycle);
    read.ar_cycle = cycle;
    read.id = id;
    read.addr = addr;
    read.cls = cls;
    read.beats = int'(len) + 1;
    read.resp = expected_resp(addr, len);
    reads[id].push_back(read);
    reads_accepted++;
    if (read.resp == RESP_OKAY) waiting_lookups[lookup_key(OP_READ, cls, addr[47:9])]++;
  endfunction

  function void r_beat(longint cycle, logic [7:0] id, logic [511:0] data, logic [1:0] resp,
                       logic last);
    atc_sb_read read;
    bit final_beat;
    note(cycle);
    if (reads[id].size() == 0) begin
      error($sformatf("R with ID 0x%02h and no read outstanding", id));
      return;
    end
    read = reads[id][0];
    read.seen++;
    final_beat = read.seen == read.beats;
    if (last != final_beat)
      error($sformatf(
            "read 0x%012h ID 0x%02h beat %0d of %0d has RLAST %0d",
            read.addr,
            id,
            read.seen,
            read.beats,
            last
            ));
    if (read.resp != RESP_OKAY) begin
      if (resp != read.resp)
        error($sformatf(
              "read 0x%012h ID 0x%02h: RRESP %0d, expected %0d", read.addr, id, resp, read.resp));
    end else if (resp == RESP_SLVERR && allow_slverr) begin
      responses_with_slverr++;
    end else if (resp != RESP_OKAY) begin
      error($sformatf("read 0x%012h ID 0x%02h: RRESP %0d, expected OKAY", read.addr, id, resp));
    end else begin
      check_read_data(read, cycle, data);
    end
    if (final_beat) void'(reads[id].pop_front());
  endfunction

  // Upstream writes
  function void aw_accepted(longint cycle, logic [7:0] id, logic [47:0] addr, int cls,
                            logic [7:0] len);
    atc_sb_write write = new();
    note(cycle);
    write.aw_cycle = cycle;
    write.b_cycle = -1;
    write.seq = write_seq++;
    write.id = id;
    write.addr = addr;
    write.cls = cls;
    write.beats = int'(len) + 1;
    write.resp = expected_resp(addr, len);
    writes[id].push_back(write);
    write_data_order.push_back(write);
    writes_accepted++;
    if (write.resp == RESP_OKAY) begin
      if (!line_writes.exists(addr[47:6])) line_writes[addr[47:6]] = new();
      line_writes[addr[47:6]].writes.push_back(write);
      waiting_lookups[lookup_key(OP_WRITE, cls, addr[47:9])]++;
    end
  endfunction

  function void w_beat(longint cycle, logic [511:0] data, logic [63:0] strb, logic last);
    atc_sb_write write;
    note(cycle);
    if (write_data_order.size() == 0) begin
      error("W beat accepted with no AW waiting for data");
      return;
    end
    write = write_data_order[0];
    write.seen++;
    if (last != (write.seen == write.beats))
      error($sformatf(
            "write 0x%012h ID 0x%02h beat %0d of %0d has WLAST %0d",
            write.addr,
            write.id,
            write.seen,
            write.beats,
            last
            ));
    if (write.resp == RESP_OKAY) begin
      write.data = data;
      write.strb = strb;
      write.has_data = 1'b1;
    end
    if (write.seen == write.beats) void'(write_data_order.pop_front());
  endfunction

  function void b_resp(longint cycle, logic [7:0] id, logic [1:0] resp);
    atc_sb_write write;
    note(cycle);
    if (writes[id].size() == 0) begin
      error($sformatf("B with ID 0x%02h and no write outstanding", id));
      return;
    end
    write = writes[id].pop_front();
    if (write.seen < write.beats)
      error($sformatf(
            "write 0x%012h ID 0x%02h answered after %0d of %0d W beats",
            write.addr,
            id,
            write.seen,
            write.beats
            ));
    if (write.resp != RESP_OKAY) begin
      if (resp != write.resp)
        error($sformatf(
              "write 0x%012h ID 0x%02h: BRESP %0d, expected %0d", write.addr, id, resp, write.resp
              ));
    end else if (resp != RESP_OKAY) begin
      if (resp == RESP_SLVERR && allow_slverr) responses_with_slverr++;
      else
        error($sformatf("write 0x%012h ID 0x%02h: BRESP %0d, expected OKAY", write.addr, id, resp));
      write.uncertain = 1'b1;
    end
    write.done = 1'b1;
    write.b_cycle = cycle;
    if (write.resp == RESP_OKAY) prune(write.addr[47:6]);
  endfunction

  // Lookup trace
  function void lookup(longint cycle, int op, int cls, logic [38:0] laddr, int kind, int way,
                       logic evict, logic [38:0] evict_laddr, logic [1:0] inst_resp = 2'b00);
    int set = set_of(laddr);
    note(cycle);
    lookup_kinds[kind&7]++;
    case (op)
      OP_READ, OP_WRITE: request_lookup(cycle, op, cls, laddr, set, kind, way, evict, evict_laddr);
      OP_FILL: begin
        if (kind == KIND_INSTALL) begin
          if (!line_way.exists(laddr) || !pending[set][line_way[laddr]]) begin
            // A fetch without a way after a bypass installs nothing
            if (!bypassed.exists(laddr))
              error($sformatf("install of line 0x%010h that has no pending way", laddr));
          end else if (inst_resp != 2'b00) begin
            // Failed fill: the reserved way is freed
            pending[set][line_way[laddr]] = 1'b0;
            line_way.delete(laddr);
          end else if (line_way[laddr] != way)
            error($sformatf(
                  "line 0x%010h installed in way %0d, reserved way %0d", laddr, way, line_way[laddr]
                  ));
          else begin
            pending[set][way] = 1'b0;
            valid[set][way]   = 1'b1;
          end
        end else if (kind == KIND_OTHER && line_way.exists(
                laddr
            ) && pending[set][line_way[laddr]]) begin
          // Failed fill, not installed
          pending[set][line_way[laddr]] = 1'b0;
          line_way.delete(laddr);
        end
      end
      OP_MAINT: begin
        if (evict && line_way.exists(
                evict_laddr
            ) && valid[set_of(
                evict_laddr
            )][line_way[evict_laddr]]) begin
          valid[set_of(evict_laddr)][line_way[evict_laddr]] = 1'b0;
          line_way.delete(evict_laddr);
        end
      end
      default: ;
    endcase
  endfunction

  protected function void request_lookup(longint cycle, int op, int cls, logic [38:0] laddr,
                                         int set, int kind, int way, logic evict,
                                         logic [38:0] evict_laddr);
    string what = $sformatf("%s lookup of line 0x%010h class %0d", op_name(op), laddr, cls);
    logic [43:0] key = lookup_key(op, cls, laddr);
    bit settling = cycle <= mask_cycle[cls] + MASK_SETTLE;
    logic [15:0] reserved = pending[set];
    logic [15:0] eligible = way_mask[cls] & ~reserved;
    logic [15:0] occupied = valid[set] | reserved;
    int expected_new;
    int expected_old;

    if (kind == KIND_WAIT) return;
    if (kind > KIND_BYPASS) begin
      error($sformatf("%s has kind %0d", what, kind));
      return;
    end
    if (!waiting_lookups.exists(key)) begin
      error($sformatf("%s matches no accepted request", what));
    end else begin
      waiting_lookups[key] = waiting_lookups[key] - 1;
      if (waiting_lookups[key] == 0) waiting_lookups.delete(key);
    end

    // Policies that age on every access do it before the victim is chosen.
    // Inside the mask settling window the new mask is assumed.
    if (policy != null) policy.access(set, eligible, cls);
    expected_new = pick(set, way_mask[cls], cls);
    expected_old = settling ? pick(set, old_mask[cls], cls) : expected_new;

    case (kind)
      KIND_HIT: begin
        hits[cls]++;
        if (!line_way.exists(laddr) || !valid[set][line_way[laddr]])
          error($sformatf("%s hits but the line is not valid", what));
        else if (line_way[laddr] != way)
          error($sformatf("%s hits way %0d, line is in way %0d", what, way, line_way[laddr]));
        else policy_promote(set, way, cls);
      end

      KIND_MERGE: begin
        misses[cls]++;
        if (line_way.exists(laddr) && pending[set][line_way[laddr]])
          policy_promote(set, line_way[laddr], cls);
        else if (line_way.exists(laddr))
          error($sformatf("%s merges but the line is valid in way %0d", what, line_way[laddr]));
        else if (!bypassed.exists(laddr))
          error($sformatf("%s merges but the line has no fill pending", what));
      end

      KIND_BYPASS: begin
        misses[cls]++;
        bypasses[cls]++;
        if (line_way.exists(laddr))
          error($sformatf(
                "%s bypasses but the line is %s in way %0d",
                what,
                valid[set][line_way[laddr]] ? "valid" : "pending",
                line_way[laddr]
                ));
        else if (policy != null && expected_new >= 0 && expected_old >= 0)
          error($sformatf("%s bypasses with eligible way %0d", what, expected_new));
        bypassed[laddr] = 1'b1;
      end

      default: begin
        misses[cls]++;
        if (way < 0 || way >= REF_WAYS) begin
          error($sformatf("%s allocates way %0d", what, way));
          return;
        end
        if (!way_mask[cls][way] && !(settling && old_mask[cls][way]))
          error($sformatf("%s allocates way %0d outside mask 0x%04h", what, way, way_mask[cls]));
        if (pending[set][way]) error($sformatf("%s takes way %0d, which is pending", what, way));
        if (line_way.exists(laddr))
          error($sformatf(
                "%s allocates but the line is already %s in way %0d",
                what,
                valid[set][line_way[laddr]] ? "valid" : "pending",
                line_way[laddr]
                ));
        if (policy != null && way != expected_new && way != expected_old)
          error($sformatf("%s takes way %0d, expected way %0d", what, way, expected_new));

        if (valid[set][way]) begin
          if (!evict)
            error($sformatf("%s replaces line 0x%010h without an eviction", what, held[set][way]));
          else if (evict_laddr != held[set][way])
            error($sformatf(
                  "%s evicts 0x%010h, way %0d holds 0x%010h", what, evict_laddr, way, held[set][way]
                  ));
          line_way.delete(held[set][way]);
        end else if (evict) begin
          error($sformatf("%s evicts 0x%010h from an invalid way %0d", what, evict_laddr, way));
        end
        if (evict) evictions[cls]++;

        held[set][way] = laddr;
        line_way[laddr] = way;
        valid[set][way] = kind == KIND_FULL_WRITE;
        pending[set][way] = kind == KIND_ALLOCATE;
        if (policy != null) begin
          if (settling && way != expected_new && way == expected_old)
            eligible = old_mask[cls] & ~reserved;
          policy.allocate(set, way, eligible, occupied, cls);
        end
      end
    endcase
    if (policy != null) policy.complete(set, laddr, cls, kind != KIND_HIT);
  endfunction

  // PD of a class under PDP, in trace order, -1 otherwise
  function int protecting_distance(int cls);
    return policy == null ? -1 : policy.distance(cls);
  endfunction

  function atc_ref_pdp pdp();
    atc_ref_pdp value;
    if (policy == null || !$cast(value, policy)) return null;
    return value;
  endfunction

  // Memory image served by the memory model
  function void mem_write(logic [47:0] line_addr, int beat, logic [255:0] data, logic [31:0] strb);
    memory.write_beat(line_addr, beat, data, strb);
  endfunction

  function logic [255:0] mem_beat(logic [47:0] line_addr, int beat);
    return memory.read_beat(line_addr, beat);
  endfunction

  // Counters as the HIT, MISS, BYPASS and EVICT registers
  function int unsigned hit_count(int cls);
    return hits[cls];
  endfunction

  function int unsigned miss_count(int cls);
    return misses[cls];
  endfunction

  function int unsigned bypass_count(int cls);
    return bypasses[cls];
  endfunction

  function int unsigned evict_count(int cls);
    return evictions[cls];
  endfunction

  // counter: 0 HIT, 1 MISS, 2 BYPASS, 3 EVICT
  function void clear_count(int cls, int counter);
    case (counter)
      0: hits[cls] = 0;
      1: misses[cls] = 0;
      2: bypasses[cls] = 0;
      default: evictions[cls] = 0;
    endcase
  endfunction

  function void clear_counts();
    foreach (hits[cls]) begin
      hits[cls] = 0;
      misses[cls] = 0;
      bypasses[cls] = 0;
      evictions[cls] = 0;
    end
  endfunction

  // Compares register values read with the slice idle
  function void check_counters(int cls, int unsigned hit, int unsigned miss, int unsigned bypass,
                               int unsigned evict);
    if (hit != hits[cls] || miss != misses[cls] || bypass != bypasses[cls] ||
        evict != evictions[cls])
      error($sformatf(
            "class %0d counters hit/miss/bypass/evict %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
            cls,
            hit,
            miss,
            bypass,
            evict,
            hits[cls],
            misses[cls],
            bypasses[cls],
            evictions[cls]
            ));
  endfunction

  function int unsigned errors();
    return error_count;
  endfunction

  // Anything still outstanding at the end never got its response
  function int unsigned outstanding();
    int unsigned count = write_data_order.size();
    foreach (reads[id]) count += reads[id].size() + writes[id].size();
    return count;
  endfunction

  // Writes the scoreboard still keeps for one line
  function int writes_kept(logic [47:0] addr);
    if (!line_writes.exists(addr[47:6])) return 0;
    return line_writes[addr[47:6]].writes.size();
  endfunction

  function void report();
    foreach (reads[id]) begin
      for (int index = 0; index < reads[id].size(); index++)
      error($sformatf(
            "read 0x%012h ID 0x%02h accepted in cycle %0d got no response",
            reads[id][index].addr,
            id,
            reads[id][index].ar_cycle
            ));
      for (int index = 0; index < writes[id].size(); index++)
      error($sformatf(
            "write 0x%012h ID 0x%02h accepted in cycle %0d got no response",
            writes[id][index].addr,
            id,
            writes[id][index].aw_cycle
            ));
    end
    foreach (waiting_lookups[key])
    error($sformatf(
          "%0d %s request(s) of class %0d to line 0x%010h never completed a lookup",
          waiting_lookups[key],
          op_name(
              int'(key[43])
          ),
          key[42:39],
          key[38:0]
          ));

    $display("scoreboard: %0d reads and %0d writes accepted, %0d reads checked (%0d bytes)",
             reads_accepted, writes_accepted, reads_checked, bytes_checked);
    $display(
        "scoreboard: lookups hit %0d allocate %0d merge %0d full write %0d bypass %0d wait %0d install %0d other %0d",
        lookup_kinds[0], lookup_kinds[1], lookup_kinds[2], lookup_kinds[3], lookup_kinds[4],
        lookup_kinds[5], lookup_kinds[6], lookup_kinds[7]);
    for (int cls = 0; cls < REF_CLASSES; cls++)
    if (hits[cls] != 0 || misses[cls] != 0)
      $display(
          "scoreboard: class %0d hit %0d miss %0d bypass %0d evict %0d",
          cls,
          hits[cls],
          misses[cls],
          bypasses[cls],
          evictions[cls]
      );
    if (responses_with_slverr != 0)
      $display("scoreboard: %0d responses with SLVERR allowed", responses_with_slverr);
    $display("scoreboard: %0d errors", error_count);
  endfunction

  // Read data against the ordering rule
  protected function void check_read_data(atc_sb_read read, longint r_cycle, logic [511:0] data);
    logic [41:0] key = read.addr[47:6];
    logic [511:0] start = base.get_line(key);
    atc_sb_write seen[$];
    int bad_bytes = 0;
    int first_bad = -1;

    if (line_writes.exists(key))
      foreach (line_writes[key].writes[index]) begin
        atc_sb_write write = line_writes[key].writes[index];
        if (write.has_data && write.aw_cycle < r_cycle) seen.push_back(write);
      end

    for (int i = 0; i < REF_LINE_BYTES; i++) begin
      logic [7:0] value = data[8*i+:8];
      bit matched = 1'b0;
      bit covered = 1'b0;
      foreach (seen[index]) begin
        atc_sb_write write = seen[index];
        bit completed = write.done && write.b_cycle < read.ar_cycle;
        if (!write.strb[i]) continue;
        if (completed && !write.uncertain) covered = 1'b1;
        if (matched || write.data[8*i+:8] != value) continue;
        if (!completed || write.uncertain || latest(seen, index, i, read.ar_cycle)) matched = 1'b1;
      end
      if (!covered && value == start[8*i+:8]) matched = 1'b1;
      if (!matched) begin
        bad_bytes++;
        if (first_bad < 0) first_bad = i;
      end
    end

    reads_checked++;
    bytes_checked += 64'(REF_LINE_BYTES);
    if (bad_bytes != 0)
      error($sformatf(
            "read 0x%012h ID 0x%02h (AR cycle %0d, R cycle %0d): %0d bytes wrong, first byte %0d is 0x%02h, %0d writes to the line considered",
            read.addr,
            read.id,
            read.ar_cycle,
            r_cycle,
            bad_bytes,
            first_bad,
            data[8*first_bad+:8],
            seen.size()
            ));
  endfunction

  // No completed write to this byte is known to come after seen[index]
  protected function bit latest(const ref atc_sb_write seen[$], int index, int byte_index,
                                longint ar_cycle);
    foreach (seen[other]) begin
      atc_sb_write write = seen[other];
      if (other == index || !write.strb[byte_index] || !write.done || write.uncertain) continue;
      if (write.b_cycle < ar_cycle && write.follows(seen[index])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A completed write can go once every byte it wrote has been rewritten by
  // a completed write known to follow it, and no read in flight or to come
  // has its AR before those completions.
  protected function void prune(logic [41:0] key);
    atc_sb_write kept[$];
    longint horizon = now;
    if (!line_writes.exists(key)) return;
    foreach (reads[id])
    if (reads[id].size() != 0 && reads[id][0].ar_cycle < horizon) horizon = reads[id][0].ar_cycle;

    foreach (line_writes[key].writes[index]) begin
      atc_sb_write write = line_writes[key].writes[index];
      bit hidden = write.done && write.b_cycle < horizon;
      for (int i = 0; i < REF_LINE_BYTES && hidden; i++) begin
        bit rewritten = 1'b0;
        if (!write.strb[i]) continue;
        foreach (line_writes[key].writes[other]) begin
          atc_sb_write later = line_writes[key].writes[other];
          if (other != index && later.done && later.b_cycle < horizon && !later.uncertain &&
              later.strb[i] && later.follows(
                  write
              ))
            rewritten = 1'b1;
        end
        hidden = rewritten;
      end
      if (!hidden) kept.push_back(write);
    end
    line_writes[key].writes = kept;
  endfunction

  // Helpers
  protected function string op_name(int op);
    string name = "write";
    if (op == OP_READ) name = "read";
    return name;
  endfunction

  protected function logic [1:0] expected_resp(logic [47:0] addr, logic [7:0] len);
    if (len != 0) return RESP_SLVERR;
    if (addr[8:6] != slice_id) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  protected function logic [43:0] lookup_key(int op, int cls, logic [38:0] laddr);
    return {op[0], cls[3:0], laddr};
  endfunction

  protected function int set_of(logic [38:0] laddr);
    return int'(laddr & 39'(sets - 1));
  endfunction

  // Way an allocation should take under a mask, -1 for a bypass
  protected function int pick(int set, logic [15:0] mask, int cls);
    if (policy == null) return (mask & ~pending[set]) == 0 ? -1 : 0;
    return atc_ref_pick_way(policy, set, mask & ~pending[set], valid[set] | pending[set], cls);
  endfunction

  protected function void policy_promote(int set, int way, int cls);
    if (policy != null) policy.promote(set, way, cls);
  endfunction

  protected function void note(longint cycle);
    if (cycle > now) now = cycle;
  endfunction

  protected function void error(string message);
    error_count++;
    if (verbose) $display("ERROR: scoreboard: %s", message);
  endfunction
endclass
