// Replacement policies

// Each policy keeps a 4-bit state per way (the LRU rank, the RRPV or the
// remaining protecting distance). The model takes an invalid eligible way
// itself, so victim() is only asked when every eligible way is valid.
// victim() never changes the state, because the scoreboard asks it on every
// lookup. Changes that a lookup makes besides promote and insert go through
// access(), allocate() and complete().
virtual class atc_ref_policy;
  protected int sets;
  protected logic [15:0][3:0] state[];

  // EPSILON and PDP_CFG fields
  protected int epsilon;
  protected int coverage;
  protected int epoch;

  // Per-class draw LFSRs
  protected logic [15:0] lfsr[REF_CLASSES];

  function new(int set_count);
    sets  = set_count;
    state = new[sets];
    configure(1, 14, 4096);
    reset_draws();
  endfunction

  pure virtual function string name();
  pure virtual function void reset();

  // Hit, or merge into a reserved way
  pure virtual function void promote(int set, int way, int cls);

  // Allocation or full write
  pure virtual function void insert(int set, int way, int cls);

  // Ties go to the lowest way index
  pure virtual function int victim(int set, logic [15:0] eligible, int cls);

  // Empty when the set state is consistent
  virtual function string check(int set);
    return "";
  endfunction

  function logic [3:0] get_state(int set, int way);
    return state[set][way];
  endfunction

  function void configure(int epsilon_value, int cover_value, int epoch_value);
    epsilon = epsilon_value;
    coverage = cover_value;
    epoch = epoch_value;
  endfunction

  // Completed read or write lookup, before its hit, allocation or bypass
  virtual function void access (int set, logic [15:0] eligible, int cls);
  endfunction

  // Allocation or full write into way; occupied holds the valid and reserved
  // ways before it
  virtual function void allocate(int set, int way, logic [15:0] eligible, logic [15:0] occupied,
                                 int cls);
    insert(set, way, cls);
  endfunction

  // Completed read or write lookup, after its action; miss is set for every
  // outcome counted in MISS
  virtual function void complete(int set, logic [38:0] laddr, int cls, bit miss);
  endfunction

  // Learned parameters, -1 where the policy has none
  virtual function int selector(int cls);
    return -1;
  endfunction

  virtual function int distance(int cls);
    return -1;
  endfunction

  function logic [15:0] draw_state(int cls);
    return lfsr[cls];
  endfunction

  protected function void reset_draws();
    foreach (lfsr[cls]) lfsr[cls] = 16'hace1 ^ 16'(cls);
  endfunction

  // One LFSR step, returns the new value
  protected function logic [15:0] draw(int cls);
    logic feedback = lfsr[cls][15] ^ lfsr[cls][13] ^ lfsr[cls][12] ^ lfsr[cls][10];
    lfsr[cls] = {lfsr[cls][14:0], feedback};
    return lfsr[cls];
  endfunction

  protected function int set_width();
    return $clog2(sets);
  endfunction
endclass

class atc_ref_lru extends atc_ref_policy;
  function new(int set_count);
    super.new(set_count);
  endfunction

  virtual function string name();
    return "LRU";
  endfunction

  virtual function void reset();
    foreach (state[set]) for (int way = 0; way < REF_WAYS; way++) state[set][way] = 4'(way);
  endfunction

  virtual function void promote(int set, int way, int cls);
    logic [3:0] old_rank = state[set][way];
    for (int other = 0; other < REF_WAYS; other++)
    if (state[set][other] < old_rank) state[set][other] = state[set][other] + 4'd1;
    state[set][way] = 4'd0;
  endfunction

  virtual function void insert(int set, int way, int cls);
    promote(set, way, cls);
  endfunction

  virtual function int victim(int set, logic [15:0] eligible, int cls);
    int best = -1;
    for (int way = 0; way < REF_WAYS; way++)
    if (eligible[way] && (best < 0 || state[set][way] > state[set][best])) best = way;
    return best;
  endfunction

  virtual function string check(int set);
    logic [15:0] seen = '0;
    for (int way = 0; way < REF_WAYS; way++) seen[state[set][way]] = 1'b1;
    if (seen != 16'hffff) return $sformatf("LRU ranks of set %0d are not a permutation", set);
    return "";
  endfunction
endclass

// SRRIP, BRRIP and DRRIP with a 2-bit RRPV per way
class atc_ref_rrip extends atc_ref_policy;
  localparam int PSEL_MAX = 1023;

  protected int mode;
  protected int psel [REF_CLASSES];

  function new(int set_count, int policy);
    super.new(set_count);
    mode = policy;
  endfunction

  virtual function string name();
    case (mode)
      POLICY_SRRIP: return "SRRIP";
      POLICY_BRRIP: return "BRRIP";
      default: return "DRRIP";
    endcase
  endfunction

  virtual function void reset();
    foreach (state[set]) for (int way = 0; way < REF_WAYS; way++) state[set][way] = 4'd3;
    foreach (psel[cls]) psel[cls] = 512;
    reset_draws();
  endfunction

  virtual function void promote(int set, int way, int cls);
    state[set][way] = 4'd0;
  endfunction

  virtual function void insert(int set, int way, int cls);
    state[set][way] = 4'd2;
    if (uses_brrip(set, cls)) begin
      logic [15:0] value = draw(cls);
      if ((int'(value) & ((1 << (4 + epsilon)) - 1)) != 0) state[set][way] = 4'd3;
    end
  endfunction

  // After ageing the victim is the lowest eligible way at 3, which is the
  // lowest eligible way at the largest RRPV before it
  virtual function int victim(int set, logic [15:0] eligible, int cls);
    int largest = largest_rrpv(set, eligible);
    for (int way = 0; way < REF_WAYS; way++)
    if (eligible[way] && int'(state[set][way]) == largest) return way;
    return -1;
  endfunction

  virtual function void allocate(int set, int way, logic [15:0] eligible, logic [15:0] occupied,
                                 int cls);
    if ((eligible & ~occupied) == 0) begin
      logic [3:0] step = 4'(3 - largest_rrpv(set, eligible));
      for (int other = 0; other < REF_WAYS; other++)
      if (eligible[other]) state[set][other] = state[set][other] + step;
    end
    insert(set, way, cls);
  endfunction

  virtual function void complete(int set, logic [38:0] laddr, int cls, bit miss);
    if (mode != POLICY_DRRIP || !miss) return;
    case (leader(
        set
    ))
      POLICY_SRRIP: if (psel[cls] < PSEL_MAX) psel[cls]++;
      POLICY_BRRIP: if (psel[cls] > 0) psel[cls]--;
      default: ;
    endcase
  endfunction

  virtual function string check(int set);
    for (int way = 0; way < REF_WAYS; way++)
    if (state[set][way] > 3)
      return $sformatf("RRPV %0d in set %0d way %0d", state[set][way], set, way);
    return "";
  endfunction

  virtual function int selector(int cls);
    return mode == POLICY_DRRIP ? psel[cls] : -1;
  endfunction

  // POLICY_SRRIP or POLICY_BRRIP for a leader set, -1 for a follower
  function int leader(int set);
    int width = set_width() - 5;
    int low = set & ((1 << width) - 1);
    int high = set >> 5;
    if (low == high) return POLICY_SRRIP;
    if (low == (~high & ((1 << width) - 1))) return POLICY_BRRIP;
    return -1;
  endfunction

  protected function bit uses_brrip(int set, int cls);
    case (mode)
      POLICY_SRRIP: return 1'b0;
      POLICY_BRRIP: return 1'b1;
      default: begin
        int kind = leader(set);
        if (kind >= 0) return kind == POLICY_BRRIP;
        return psel[cls] >= 512;
      end
    endcase
  endfunction

  protected function int largest_rrpv(int set, logic [15:0] eligible);
    int largest = 0;
    for (int way = 0; way < REF_WAYS; way++)
    if (eligible[way] && int'(state[set][way]) > largest) largest = int'(state[set][way]);
    return largest;
  endfunction
endclass

// Protecting distance policy with a reuse-distance sampler
class atc_ref_pdp extends atc_ref_policy;
  localparam int BINS = 64;
  localparam int BIN_MAX = 65535;
  localparam int SAMPLED_SETS = 32;
  localparam int SLOTS = 16;
  localparam int PARTIAL_TAG_W = 12;
  localparam int COUNT_MODULUS = 256;

  protected int protecting[REF_CLASSES];
  protected int histogram[REF_CLASSES][BINS];
  protected int frozen[REF_CLASSES][BINS];
  protected int epoch_accesses[REF_CLASSES];
  protected int updates;

  // One history per sampled set and class
  protected int history_count[SAMPLED_SETS][REF_CLASSES];
  protected bit slot_valid[SAMPLED_SETS][REF_CLASSES][SLOTS];
  protected logic [PARTIAL_TAG_W-1:0] slot_tag[SAMPLED_SETS][REF_CLASSES][SLOTS];
  protected int slot_count[SAMPLED_SETS][REF_CLASSES][SLOTS];

  // Write order of the slots, to find the one written last among matches
  protected longint slot_order[SAMPLED_SETS][REF_CLASSES][SLOTS];
  protected longint writes;

  // Totals for tests
  protected longint reuses[REF_CLASSES];
  protected longint bin_hits[REF_CLASSES][BINS];

  function new(int set_count);
    super.new(set_count);
  endfunction

  virtual function string name();
    return "PDP";
  endfunction

  virtual function void reset();
    foreach (state[set]) state[set] = '0;
    foreach (protecting[cls]) begin
      protecting[cls] = 16;
      epoch_accesses[cls] = 0;
      reuses[cls] = 0;
      for (int bin = 0; bin < BINS; bin++) begin
        histogram[cls][bin] = 0;
        frozen[cls][bin] = 0;
        bin_hits[cls][bin] = 0;
      end
    end
    for (int row = 0; row < SAMPLED_SETS; row++)
    for (int cls = 0; cls < REF_CLASSES; cls++) begin
      history_count[row][cls] = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_valid[row][cls][slot] = 1'b0;
        slot_tag[row][cls][slot]   = '0;
        slot_count[row][cls][slot] = 0;
        slot_order[row][cls][slot] = 0;
      end
    end
    writes  = 0;
    updates = 0;
    reset_draws();
  endfunction

  // One draw per lookup, then the class's protected ways may lose a step
  virtual function void access (int set, logic [15:0] eligible, int cls);
    logic [15:0] value = draw(cls);
    if (protecting[cls] <= 16 || int'(value[7:0]) < 4096 / protecting[cls])
      for (int way = 0; way < REF_WAYS; way++)
      if (eligible[way] && state[set][way] != 0) state[set][way] = state[set][way] - 4'd1;
  endfunction

  virtual function void promote(int set, int way, int cls);
    state[set][way] = 4'(protecting[cls] < 15 ? protecting[cls] : 15);
  endfunction

  virtual function void insert(int set, int way, int cls);
    promote(set, way, cls);
  endfunction

  // -1 when every eligible way is protected, so the miss bypasses
  virtual function int victim(int set, logic [15:0] eligible, int cls);
    for (int way = 0; way < REF_WAYS; way++) if (eligible[way] && state[set][way] == 0) return way;
    return -1;
  endfunction

  virtual function void complete(int set, logic [38:0] laddr, int cls, bit miss);
    if (sampled(set)) sample (set, laddr, cls);
  endfunction

  virtual function int distance(int cls);
    return protecting[cls];
  endfunction

  // PD changes so far, for tests
  function int distance_updates();
    return updates;
  endfunction

  // Bin of the histogram being filled
  function int bin_count(int cls, int bin);
    return histogram[cls][bin];
  endfunction

  // Reuses found since the last reset, in total and per bin
  function longint reuse_count(int cls);
    return reuses[cls];
  endfunction

  function longint bin_total(int cls, int bin);
    return bin_hits[cls][bin];
  endfunction

  function bit sampled(int set);
    return (set & ((1 << (set_width() - 5)) - 1)) == 0;
  endfunction

  function logic [PARTIAL_TAG_W-1:0] partial_tag(logic [38:0] laddr);
    return PARTIAL_TAG_W'(laddr >> set_width());
  endfunction

  protected function void sample (int set, logic [38:0] laddr, int cls);
    int row = set >> (set_width() - 5);
    logic [PARTIAL_TAG_W-1:0] tag = partial_tag(laddr);
    int count = (history_count[row][cls] + 1) % COUNT_MODULUS;
    int found = -1;
    history_count[row][cls] = count;

    // Reuse: the matching slot written last
    for (int slot = 0; slot < SLOTS; slot++)
    if (slot_valid[row][cls][slot] && slot_tag[row][cls][slot] == tag &&
        (found < 0 || slot_order[row][cls][slot] > slot_order[row][cls][found]))
      found = slot;
    if (found >= 0) begin
      // A slot is rewritten every 64 accesses, so the gap is 1 to 64
      int gap = (count - slot_count[row][cls][found] + COUNT_MODULUS) % COUNT_MODULUS;
      if (histogram[cls][gap-1] < BIN_MAX) histogram[cls][gap-1]++;
      bin_hits[cls][gap-1]++;
      reuses[cls]++;
      slot_valid[row][cls][found] = 1'b0;
    end

    // One access in four is written into slot n'[5:2]
    if (count % 4 == 0) begin
      int slot = (count >> 2) % SLOTS;
      writes++;
      slot_valid[row][cls][slot] = 1'b1;
      slot_tag[row][cls][slot]   = tag;
      slot_count[row][cls][slot] = count;
      slot_order[row][cls][slot] = writes;
    end

    epoch_accesses[cls]++;
    if (epoch_accesses[cls] >= epoch) end_epoch(cls);
  endfunction

  // The histogram frozen one epoch ago sets the PD, then this one is frozen
  protected function void end_epoch(int cls);
    longint total = 0;
    longint covered = 0;
    epoch_accesses[cls] = 0;
    for (int bin = 0; bin < BINS; bin++) total += longint'(frozen[cls][bin]);
    if (total != 0)
      for (int bin = 0; bin < BINS; bin++) begin
        covered += longint'(frozen[cls][bin]);
        if (16 * covered >= longint'(coverage) * total) begin
          if (protecting[cls] != bin + 1) updates++;
          protecting[cls] = bin + 1;
          break;
        end
      end
    for (int bin = 0; bin < BINS; bin++) begin
      frozen[cls][bin] = histogram[cls][bin];
      histogram[cls][bin] = 0;
    end
  endfunction
endclass

function automatic atc_ref_policy atc_ref_new_policy(int policy, int sets);
  case (policy)
    POLICY_LRU: begin
      atc_ref_lru lru = new(sets);
      return lru;
    end
    POLICY_SRRIP, POLICY_BRRIP, POLICY_DRRIP: begin
      atc_ref_rrip rrip = new(sets, policy);
      return rrip;
    end
    POLICY_PDP: begin
      atc_ref_pdp pdp = new(sets);
      return pdp;
    end
    default: return null;
  endcase
endfunction

// Common victim rule: an invalid eligible way first, lowest index first, then
// the policy. Returns -1 when no way is eligible (bypass).
function automatic int atc_ref_pick_way(atc_ref_policy policy, int set, logic [15:0] eligible,
                                        logic [15:0] valid, int cls);
  if (eligible == 0) return -1;
  for (int way = 0; way < REF_WAYS; way++) if (eligible[way] && !valid[way]) return way;
  return policy.victim(set, eligible, cls);
endfunction
