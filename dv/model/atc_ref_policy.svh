// Replacement policies

// Each policy keeps a 4-bit state per way (the LRU rank, later the RRPV or
// the remaining protecting distance). The model takes an invalid eligible way
// itself, so victim() is only asked when every eligible way is valid.
virtual class atc_ref_policy;
  protected int sets;
  protected logic [15:0][3:0] state[];

  function new(int set_count);
    sets  = set_count;
    state = new[sets];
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

function automatic atc_ref_policy atc_ref_new_policy(int policy, int sets);
  case (policy)
    POLICY_LRU: begin
      atc_ref_lru lru = new(sets);
      return lru;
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
