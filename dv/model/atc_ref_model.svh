// Exact model for one in-order requester

// With one requester that waits for every response, each fill is installed
// before the next lookup, so no way is ever pending and no merge happens.
// Every outcome then follows from the tags, the way masks and the policy.
class atc_ref_model;
  protected int sets;

  // Tags per set
  protected logic [15:0] valid[];
  protected logic [15:0] dirty[];
  protected logic [15:0][41:0] lines[];

  protected logic [15:0] way_mask[REF_CLASSES];
  protected int policy_id;
  protected atc_ref_policy policy;
  protected int epsilon;
  protected int pdp_cover;
  protected int pdp_epoch;

  // memory is what the memory model serves, image is what reads must return
  protected atc_ref_memory memory;
  protected atc_ref_memory image;

  protected int unsigned hits[REF_CLASSES];
  protected int unsigned misses[REF_CLASSES];
  protected int unsigned bypasses[REF_CLASSES];
  protected int unsigned evictions[REF_CLASSES];

  protected int unsigned error_count;
  protected bit verbose = 1'b1;

  function new(int set_w);
    sets = 1 << set_w;
    valid = new[sets];
    dirty = new[sets];
    lines = new[sets];
    memory = new();
    reset();
  endfunction

  // Dirty lines held in the slice are lost, so reads then see memory.
  function void reset();
    foreach (valid[set]) begin
      valid[set] = '0;
      dirty[set] = '0;
      lines[set] = '0;
    end
    epsilon = 1;
    pdp_cover = 14;
    pdp_epoch = 4096;
    policy_id = POLICY_LRU;
    policy = atc_ref_new_policy(policy_id, sets);
    policy.reset();
    foreach (way_mask[cls]) way_mask[cls] = 16'hffff;
    clear_counts();
    image = memory.clone();
  endfunction

  function void set_way_mask(int cls, logic [15:0] mask);
    way_mask[cls] = mask;
  endfunction

  // A policy change is followed by a replacement state reset
  function void set_policy(int value);
    atc_ref_policy next = atc_ref_new_policy(value, sets);
    if (next == null) begin
      error($sformatf("policy %0d is not modelled", value));
      return;
    end
    policy_id = value;
    policy = next;
    policy.configure(epsilon, pdp_cover, pdp_epoch);
    policy.reset();
  endfunction

  // EPSILON register, 0 to 3
  function void set_epsilon(int value);
    epsilon = value;
    policy.configure(epsilon, pdp_cover, pdp_epoch);
  endfunction

  // PDP_CFG fields
  function void set_pdp_config(int coverage, int epoch);
    pdp_cover = coverage;
    pdp_epoch = epoch;
    policy.configure(epsilon, pdp_cover, pdp_epoch);
  endfunction

  function void set_verbose(bit on);
    verbose = on;
  endfunction

  // Lookups
  function ref_lookup_t read(logic [47:0] addr, int cls);
    return lookup(addr, cls, 1'b0, 1'b0);
  endfunction

  function ref_lookup_t write(logic [47:0] addr, int cls, logic [511:0] data, logic [63:0] strb);
    image.merge_line(addr[47:6], data, strb);
    return lookup(addr, cls, 1'b1, &strb);
  endfunction

  protected function ref_lookup_t lookup(logic [47:0] addr, int cls, bit is_write, bit full);
    ref_lookup_t result = '0;
    logic [41:0] key = addr[47:6];
    int set = set_of(addr[47:9]);
    int way = find_way(set, addr[47:9]);
    string problem;

    policy.access(set, way_mask[cls], cls);
    if (way >= 0) begin
      result.kind = 3'(KIND_HIT);
      result.way  = 4'(way);
      if (is_write) dirty[set][way] = 1'b1;
      policy.promote(set, way, cls);
      hits[cls]++;
    end else begin
      misses[cls]++;
      way = atc_ref_pick_way(policy, set, way_mask[cls], valid[set], cls);
      if (way < 0) begin
        result.kind = 3'(KIND_BYPASS);
        bypasses[cls]++;
      end else begin
        logic [15:0] occupied = valid[set];
        result.kind = full ? 3'(KIND_FULL_WRITE) : 3'(KIND_ALLOCATE);
        result.way  = 4'(way);
        if (valid[set][way]) begin
          result.evict = 1'b1;
          result.evict_dirty = dirty[set][way];
          result.evict_laddr = lines[set][way][41:3];
          evictions[cls]++;
        end
        valid[set][way] = 1'b1;
        dirty[set][way] = is_write;
        lines[set][way] = key;
        policy.allocate(set, way, way_mask[cls], occupied, cls);
      end
    end
    policy.complete(set, addr[47:9], cls, result.kind != 3'(KIND_HIT));

    problem = policy.check(set);
    if (problem != "") error(problem);
    for (int first = 0; first < REF_WAYS; first++)
    for (int second = first + 1; second < REF_WAYS; second++)
    if (valid[set][first] && valid[set][second] &&
            lines[set][first][41:3] == lines[set][second][41:3])
      error($sformatf("set %0d holds one line in ways %0d and %0d", set, first, second));
    return result;
  endfunction

  // Data
  function logic [511:0] line(logic [47:0] addr);
    return image.get_line(addr[47:6]);
  endfunction

  function logic [255:0] mem_beat(logic [47:0] line_addr, int beat);
    return memory.read_beat(line_addr, beat);
  endfunction

  function void mem_write(logic [47:0] line_addr, int beat, logic [255:0] data, logic [31:0] strb);
    memory.write_beat(line_addr, beat, data, strb);
  endfunction

  // Call with the slice idle. Every line that the slice does not hold dirty
  // must then read the same in memory as in the expected image, which shows
  // that dirty victims and bypassed writes reached memory.
  function int unsigned check_memory();
    logic [41:0] keys[$];
    int unsigned found = 0;
    image.get_keys(keys);
    foreach (keys[index]) begin
      if (held_dirty(keys[index])) continue;
      if (memory.get_line(keys[index]) != image.get_line(keys[index])) begin
        error($sformatf("memory line 0x%012h differs from the expected image", {keys[index], 6'd0}
              ));
        found++;
      end
    end
    memory.get_keys(keys);
    foreach (keys[index]) begin
      if (image.written(keys[index]) || held_dirty(keys[index])) continue;
      if (memory.get_line(keys[index]) != atc_ref_init_line(keys[index])) begin
        error($sformatf(
              "memory line 0x%012h was written but never by a requester", {keys[index], 6'd0}));
        found++;
      end
    end
    return found;
  endfunction

  // Compares one traced lookup with a prediction
  function bit check_lookup(ref_lookup_t expected, int kind, int way, logic evict,
                            logic evict_dirty, logic [38:0] evict_laddr, string what = "");
    ref_lookup_t observed = '0;
    bit same;
    observed.kind = 3'(kind);
    observed.way = 4'(way);
    observed.evict = evict;
    observed.evict_dirty = evict_dirty;
    observed.evict_laddr = evict_laddr;

    same = observed.kind == expected.kind && observed.evict == expected.evict;
    if (kind != KIND_BYPASS) same &= observed.way == expected.way;
    if (expected.evict)
      same &= observed.evict_dirty == expected.evict_dirty &&
              observed.evict_laddr == expected.evict_laddr;
    if (!same)
      error($sformatf(
            "%s lookup: expected %s, got %s", what, lookup_string(expected), lookup_string(observed)
            ));
    return same;
  endfunction

  function string lookup_string(ref_lookup_t value);
    string text;
    case (int'(value.kind))
      KIND_HIT: text = $sformatf("hit way %0d", value.way);
      KIND_ALLOCATE: text = $sformatf("allocate way %0d", value.way);
      KIND_MERGE: text = "merge";
      KIND_FULL_WRITE: text = $sformatf("full write way %0d", value.way);
      KIND_BYPASS: text = "bypass";
      default: text = $sformatf("kind %0d", value.kind);
    endcase
    if (value.evict)
      text = {
        text,
        $sformatf(" evicting %s 0x%010h", value.evict_dirty ? "dirty" : "clean", value.evict_laddr)
      };
    return text;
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

  // State queries for tests
  function int way_of(logic [47:0] addr);
    return find_way(set_of(addr[47:9]), addr[47:9]);
  endfunction

  function bit is_dirty(logic [47:0] addr);
    int way = way_of(addr);
    return way >= 0 && dirty[set_of(addr[47:9])][way];
  endfunction

  function logic [3:0] get_state(int set, int way);
    return policy.get_state(set, way);
  endfunction

  function int get_policy();
    return policy_id;
  endfunction

  // PSEL of a class under DRRIP, -1 otherwise
  function int psel(int cls);
    return policy.selector(cls);
  endfunction

  // PD of a class under PDP, -1 otherwise
  function int protecting_distance(int cls);
    return policy.distance(cls);
  endfunction

  // The PDP policy with its sampler, null in other modes
  function atc_ref_pdp pdp();
    atc_ref_pdp value;
    if (!$cast(value, policy)) return null;
    return value;
  endfunction

  function logic [15:0] lfsr(int cls);
    return policy.draw_state(cls);
  endfunction

  function int unsigned errors();
    return error_count;
  endfunction

  // Helpers
  protected function int set_of(logic [38:0] laddr);
    return int'(laddr & 39'(sets - 1));
  endfunction

  protected function int find_way(int set, logic [38:0] laddr);
    for (int way = 0; way < REF_WAYS; way++)
    if (valid[set][way] && lines[set][way][41:3] == laddr) return way;
    return -1;
  endfunction

  protected function bit held_dirty(logic [41:0] key);
    int set = set_of(key[41:3]);
    int way = find_way(set, key[41:3]);
    return way >= 0 && dirty[set][way];
  endfunction

  protected function void error(string message);
    error_count++;
    if (verbose) $display("ERROR: reference model: %s", message);
  endfunction
endclass
