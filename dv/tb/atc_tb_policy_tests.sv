// Replacement policy and isolation tests, included in atc_tb_tests_pkg

class atc_policy_tests extends atc_tests;
  localparam int STATUS_STATE_RESET = 2;
  localparam bit [31:0] CTRL_QUIESCE = 32'h100;
  localparam int LEADER_NONE = 0;
  localparam int LEADER_SRRIP = 1;
  localparam int LEADER_BRRIP = 2;
  localparam bit [11:0] REG_PDP_PD = 12'h080;
  localparam int SAMPLED_SETS = 32;
  localparam int PD_RESET = 16;

  bit [15:0] masks[16];
  bit [38:0] next_tag;

  // What the stimulus reached, from the model's predictions
  int inserted_at[4];
  int follower_inserted_at[4];
  int lowest_psel;
  int highest_psel;
  int pd_changes;
  int last_pd[16];
  int protected_bypasses;
  atc_req streamer_reqs[$];

  // Shared with the streamer threads; locals would be copied into them
  bit streamer_stop;
  bit streamer_running;
  int peak_fetches;
  int peak_writes;

  // Generator of the scan's working-set order
  bit [31:0] order_state;

  function new(atc_env env);
    super.new(env);
    foreach (masks[c]) masks[c] = 16'hFFFF;
    foreach (inserted_at[i]) begin
      inserted_at[i] = 0;
      follower_inserted_at[i] = 0;
    end
    foreach (last_pd[c]) last_pd[c] = 16;
    lowest_psel = 1 << 30;
    highest_psel = -1;
    pd_changes = 0;
    protected_bypasses = 0;
    next_tag = 0;
  endfunction

  task run_policy(string base);
    env.max_errors = arg("MAX_ERRORS", env.max_errors);
    case (base)
      "policy_exact": test_policy_exact();
      "repl_loop": test_repl_loop();
      "repl_scan": test_repl_scan();
      "isolation": test_isolation();
      "pdp_switch": test_pdp_switch();
      "pdp_loop": test_pdp_loop();
      "pdp_b2b": test_pdp_b2b();
      "pdp_cover_edge": test_pdp_cover_edge();
      default: env.error($sformatf("unknown policy test %s", base));
    endcase
  endtask

  function string policy_name(int policy);
    case (policy)
      POLICY_LRU: return "LRU";
      POLICY_SRRIP: return "SRRIP";
      POLICY_BRRIP: return "BRRIP";
      POLICY_DRRIP: return "DRRIP";
      POLICY_PDP: return "PDP";
      default: return $sformatf("policy %0d", policy);
    endcase
  endfunction

  // ------------------------------------------------------------------
  // Sets, tags and configuration

  function int set_of(bit [47:0] addr);
    return int'(addr[47:9]) & (sets - 1);
  endfunction

  function int leader_kind(int set);
    int width = set_w - 5;
    int low = set & ((1 << width) - 1);
    int high = set >> 5;
    if (low == high) return LEADER_SRRIP;
    if (low == (~high & ((1 << width) - 1))) return LEADER_BRRIP;
    return LEADER_NONE;
  endfunction

  function bit sampled_set(int set);
    return (set & ((1 << (set_w - 5)) - 1)) == 0;
  endfunction

  function int pick_set(int kind, bit sampled, int avoid[$]);
    for (int tries = 0; tries < 100000; tries++) begin
      int set = $urandom_range(sets - 1);
      bit taken = 0;
      foreach (avoid[i]) if (avoid[i] == set) taken = 1;
      if (!taken && leader_kind(set) == kind && sampled_set(set) == sampled) return set;
    end
    env.error($sformatf("no set of leader kind %0d, sampled %0d", kind, sampled));
    return 0;
  endfunction

  // Tags never used before in this test
  function bit [38:0] fresh_tag();
    if (next_tag == 0) next_tag = random_tag() & ~39'hFFFFF;
    next_tag++;
    return next_tag & ((39'd1 << (39 - set_w)) - 1);
  endfunction

  task set_mask(int cls, bit [15:0] mask);
    env.set_way_mask(cls, mask);
    masks[cls] = mask;
  endtask

  // A new mask applies to lookups more than 8 cycles after the write
  task settle_masks();
    env.wait_cycles(16);
  endtask

  task program_parameters(int epsilon, int coverage, int epoch);
    env.reg_write(REG_EPSILON, epsilon);
    env.reg_write(REG_PDP_CFG, {16'(epoch), 12'h0, 4'(coverage)});
    env.model.set_epsilon(epsilon);
    env.model.set_pdp_config(coverage, epoch);
    if (env.sb != null) begin
      env.sb.set_epsilon(epsilon);
      env.sb.set_pdp_config(coverage, epoch);
    end
    expect_reg(REG_EPSILON, epsilon, "EPSILON");
    expect_reg(REG_PDP_CFG, {16'(epoch), 12'h0, 4'(coverage)}, "PDP_CFG");
  endtask

  // The mode changes only while quiesced and idle. A refused mode fails the
  // test at once, because nothing that follows would mean anything.
  task select_policy(int policy);
    bit [31:0] status;
    bit [31:0] control;
    bit slverr;
    int polls;

    // Quiesce under the current policy, which must not change yet
    env.reg_read(REG_CTRL, control);
    env.reg_write(REG_CTRL, CTRL_QUIESCE | (control & 32'h7));
    for (polls = 0; polls < 1000; polls++) begin
      env.reg_read(REG_STATUS, status);
      if (status[STATUS_IDLE]) break;
    end
    if (!status[STATUS_IDLE]) env.error($sformatf("STATUS %08h, not idle while quiesced", status));

    env.apb_write(REG_CTRL, CTRL_QUIESCE | 32'(policy), slverr);
    if (slverr) begin
      env.error($sformatf("CTRL.POLICY %0d (%s) refused with PSLVERR", policy, policy_name(policy)
                          ));
      env.finish();
    end

    for (polls = 0; polls < 5000; polls++) begin
      env.reg_read(REG_STATUS, status);
      if (!status[STATUS_STATE_RESET]) break;
    end
    if (status[STATUS_STATE_RESET])
      env.error($sformatf("STATUS.STATE_RESET still set after %0d reads", polls));

    env.reg_write(REG_CTRL, 32'(policy));
    expect_reg(REG_CTRL, 32'(policy), "CTRL after the policy change");
    env.model.set_policy(policy);
    if (env.sb != null) env.sb.set_policy(policy);
    env.note($sformatf("policy %s selected", policy_name(policy)));
  endtask

  // ------------------------------------------------------------------
  // Exact prediction in every policy

  // One exact request, with what the model predicted for it noted
  task policy_op(bit is_write, bit [47:0] addr, int cls, bit [511:0] data = 0,
                 bit [63:0] strb = '1);
    atc_req req;
    int set = set_of(addr);
    bit resident = env.model.way_of(addr) >= 0;
    int unsigned bypasses = env.model.bypass_count(cls);
    int way;
    int psel;
    int state;

    exact_op(is_write, addr, cls, data, strb, req);

    way = env.model.way_of(addr);
    if (!resident && way >= 0) begin
      state = int'(env.model.get_state(set, way));
      if (state < 4) begin
        inserted_at[state]++;
        if (leader_kind(set) == LEADER_NONE) follower_inserted_at[state]++;
      end
    end
    if (env.model.bypass_count(cls) != bypasses && masks[cls] != 0) protected_bypasses++;
    psel = env.model.psel(cls);
    if (psel >= 0) begin
      if (psel < lowest_psel) lowest_psel = psel;
      if (psel > highest_psel) highest_psel = psel;
    end
    for (int c = 0; c < 16; c++) begin
      int pd = env.model.protecting_distance(c);
      if (pd >= 0 && pd != last_pd[c]) begin
        pd_changes++;
        env.note($sformatf("class %0d PD %0d -> %0d", c, last_pd[c], pd));
        last_pd[c] = pd;
      end
    end
  endtask

  task policy_random_op(int cls);
    bit [47:0] addr = any_offset(line_addr(traffic_sets[$urandom_range(traffic_sets.size() - 1)],
                                           traffic_tags[$urandom_range(traffic_tags.size() - 1)]));
    int pick = $urandom_range(99);
    if (pick < 55) policy_op(0, addr, cls);
    else if (pick < 80) policy_op(1, addr, cls, random_line(), partial_strobe());
    else policy_op(1, addr, cls, random_line(), '1);
  endtask

  task policy_masks(bit allow_zero);
    foreach (traffic_classes[i]) begin
      bit [15:0] mask;
      case ($urandom_range(3))
        0: mask = 16'hFFFF;
        1: mask = 16'h3 << (2 * $urandom_range(7));
        default: mask = 16'($urandom);
      endcase
      if (mask == 0) mask = 16'h0100;
      if (allow_zero && i == 0) mask = 0;
      set_mask(traffic_classes[i], mask);
    end
    settle_masks();
  endtask

  task test_policy_exact();
    int policy = arg("POLICY", 1);
    int ops = arg("OPS", 1500);
    int epsilon = arg("EPSILON", $urandom_range(3));
    int used[$];
    int srrip_set;
    int brrip_set;
    int sampled_follower;
    int first_class;
    int second_class;
    int third_class;
    bit [47:0] lines[4];
    int count;

    start(1);
    env.exact = 1;
    env.requester.rready_rate = 70;
    env.requester.bready_rate = 70;
    env.memory.arready_rate = 80;
    env.memory.wready_rate = 80;
    program_parameters(epsilon, arg("COVER", 14), arg("EPOCH", 1024));
    select_policy(policy);

    // Leaders of both kinds, followers, and sets the sampler watches
    srrip_set = pick_set(LEADER_SRRIP, 1, used);
    used.push_back(srrip_set);
    brrip_set = pick_set(LEADER_BRRIP, 1, used);
    used.push_back(brrip_set);
    sampled_follower = pick_set(LEADER_NONE, 1, used);
    used.push_back(sampled_follower);
    used.push_back(pick_set(LEADER_NONE, 0, used));
    used.push_back(pick_set(LEADER_NONE, 0, used));
    set_traffic(1, arg("TAGS", 20), 4, 1);
    traffic_sets = used;
    first_class = traffic_classes[0];
    second_class = traffic_classes[1];
    third_class = traffic_classes[2];
    env.note($sformatf("%s, EPSILON %0d, SRRIP leader %0d, BRRIP leader %0d, sampled follower %0d",
                       policy_name(policy), epsilon, srrip_set, brrip_set, sampled_follower));

    // Random reads, partial and full writes, masks changed now and then
    policy_masks(0);
    for (int i = 0; i < ops; i++) begin
      if (i % 500 == 499) policy_masks($urandom_range(3) == 0);
      policy_random_op(traffic_classes[$urandom_range(traffic_classes.size() - 1)]);
    end

    // Misses in BRRIP leaders pull PSEL down, in SRRIP leaders push it up,
    // with follower traffic after each swing
    set_mask(first_class, 16'h000F << (4 * $urandom_range(3)));
    settle_masks();
    count = 0;
    while (count < 400 && !(policy != POLICY_DRRIP && count >= 100) &&
           !(policy == POLICY_DRRIP && env.model.psel(first_class) < 440)) begin
      policy_op(0, line_addr(brrip_set, fresh_tag()), first_class);
      count++;
    end
    for (int i = 0; i < 40; i++) policy_random_op(first_class);
    count = 0;
    while (count < 600 && !(policy != POLICY_DRRIP && count >= 100) &&
           !(policy == POLICY_DRRIP && env.model.psel(first_class) > 600)) begin
      policy_op($urandom_range(3) == 0, line_addr(srrip_set, fresh_tag()), first_class,
                random_line(), '1);
      count++;
    end
    for (int i = 0; i < 40; i++) policy_random_op(first_class);

    // Sampled-set reuse at distance 2, then seven accesses to each of four
    // lines in turn, then new lines only
    set_mask(second_class, 16'h0F00);
    settle_masks();
    foreach (lines[i]) lines[i] = line_addr(sampled_follower, fresh_tag());
    for (int i = 0; i < arg("LEARN", 2100); i++) begin
      if (i % 16 == 15) policy_random_op(third_class);
      if ($urandom_range(9) == 0) policy_op(1, any_offset(lines[i%2]), second_class, random_line(),
                                            partial_strobe());
      else policy_op(0, any_offset(lines[i%2]), second_class);
    end
    for (int i = 0; i < arg("LEARN", 2100) * 3 / 2; i++) begin
      if (i % 16 == 15) policy_random_op(third_class);
      policy_op(0, any_offset(lines[(i/7)%4]), second_class);
    end
    for (int i = 0; i < 300; i++)
      policy_op($urandom_range(1), line_addr(sampled_follower, fresh_tag()), second_class,
                random_line(), '1);

    env.note($sformatf(
             "%s: new lines at state 0/1/2/3: %0d/%0d/%0d/%0d, in followers %0d/%0d/%0d/%0d",
             policy_name(policy), inserted_at[0], inserted_at[1], inserted_at[2], inserted_at[3],
             follower_inserted_at[0], follower_inserted_at[1], follower_inserted_at[2],
             follower_inserted_at[3]));
    if (policy == POLICY_DRRIP)
      env.note($sformatf("DRRIP: PSEL of class %0d between %0d and %0d", first_class, lowest_psel,
                         highest_psel));
    if (policy == POLICY_PDP)
      env.note($sformatf("PDP: %0d PD changes, %0d misses bypassed protected ways", pd_changes,
                         protected_bypasses));
    env.note($sformatf("%0d fetches, %0d write-backs", env.memory.fetches,
                       env.memory.write_backs));

    // The stimulus must have reached what the policy is about
    if (env.exact_mismatches != 0)
      env.error($sformatf("%0d lookups differed from the model", env.exact_mismatches));
    if (env.memory.write_backs == 0) env.error("no dirty eviction happened");
    case (policy)
      POLICY_SRRIP:
      if (inserted_at[2] == 0 || inserted_at[3] != 0)
        env.error("SRRIP insertions were not all at RRPV 2");
      POLICY_BRRIP:
      if (inserted_at[2] == 0 || inserted_at[3] == 0)
        env.error("BRRIP draws never both failed and succeeded");
      POLICY_DRRIP: begin
        if (lowest_psel >= 512 || highest_psel < 512)
          env.error($sformatf("PSEL stayed on one side of 512 (%0d to %0d)", lowest_psel,
                              highest_psel));
        if (follower_inserted_at[2] == 0 || follower_inserted_at[3] == 0)
          env.error("followers never inserted both as SRRIP and as BRRIP");
      end
      POLICY_PDP: begin
        if (pd_changes < 2) env.error($sformatf("PD changed %0d times, expected 2 or more",
                                                pd_changes));
        if (protected_bypasses == 0) env.error("no miss bypassed protected ways");
      end
      default: env.error($sformatf("policy_exact needs POLICY 1 to 4, got %0d", policy));
    endcase
    check_counters(1);
  endtask

  // ------------------------------------------------------------------
  // Replacement targets

  // Reads one line list in order, with up to outstanding requests in flight
  task stream_reads(bit [47:0] lines[$], int cls, int outstanding);
    foreach (lines[i]) begin
      env.wait_outstanding_below(outstanding);
      env.send(make_read(8'($urandom_range(255)), any_offset(lines[i]), cls));
    end
  endtask

  task finish_traffic();
    env.drain();
    wait_idle(500);
    check_counters(0);
  endtask

  function int popcount(bit [15:0] value);
    int count = 0;
    foreach (value[i]) count += value[i];
    return count;
  endfunction

  // Loop over 1.5 times the class's capacity; hits counted from pass 4 on
  task test_repl_loop();
    int policy = arg("POLICY", POLICY_DRRIP);
    int passes = arg("PASSES", 8);
    bit [15:0] mask = 16'(arg("MASK", 'h00FF));
    int cls;
    int capacity;
    int loop_lines;
    bit [47:0] loop[$];
    bit [47:0] stream[$];
    int seen[bit [38:0]];
    int counted = 0;
    int hits = 0;
    real rate;
    string target_note;

    start(1);
    env.keep_trace = 1;
    if (policy == POLICY_PDP) program_parameters(1, arg("COVER", 14), arg("EPOCH", 4096));
    select_policy(policy);
    cls = $urandom_range(15);
    set_mask(cls, mask);
    settle_masks();
    capacity = sets * popcount(mask);
    loop_lines = capacity * 3 / 2;
    for (int i = 0; i < loop_lines; i++) loop.push_back(line_addr(i % sets, fresh_tag()));
    for (int pass = 0; pass < passes; pass++) foreach (loop[i]) stream.push_back(loop[i]);
    stream_reads(stream, cls, 16);
    env.drain();

    foreach (env.trace_log[i]) begin
      trace_event_t seen_event = env.trace_log[i];
      if (seen_event.op != TRACE_READ || seen_event.kind == LOOKUP_WAIT || seen_event.cls != cls)
        continue;
      if (!seen.exists(seen_event.laddr)) seen[seen_event.laddr] = 0;
      if (seen[seen_event.laddr] >= 3) begin
        counted++;
        if (seen_event.kind == LOOKUP_HIT) hits++;
      end
      seen[seen_event.laddr]++;
    end
    rate = counted == 0 ? 0.0 : 100.0 * real'(hits) / real'(counted);
    if (policy == POLICY_DRRIP) target_note = "target 40%";
    else target_note = "no target, measured only";
    $display(
        "repl_loop: %s, loop of %0d lines over a capacity of %0d (%0d sets x %0d ways), %0d passes, hits from pass 4 on %0d of %0d = %0.1f%% (%s)",
        policy_name(policy), loop_lines, capacity, sets, popcount(mask), passes, hits, counted,
        rate, target_note);
    if (counted != loop_lines * (passes - 3))
      env.error($sformatf("%0d lookups counted from pass 4 on, expected %0d", counted,
                          loop_lines * (passes - 3)));
    if (policy == POLICY_DRRIP && rate < 40.0)
      env.error($sformatf("loop hit rate %0.1f%%, target 40%%", rate));

    // Every hit and bypass was checked by the scoreboard in trace order.
    // The loop puts every reuse of a set at 1.5 times its ways.
    if (policy == POLICY_PDP) begin
      $display("repl_loop: PDP, PD of class %0d learned %0d", cls,
               env.sb.protecting_distance(cls));
      if (env.sb.protecting_distance(cls) != loop_lines / sets)
        env.error($sformatf("the loop taught PD %0d, expected %0d from its length",
                            env.sb.protecting_distance(cls), loop_lines / sets));
      check_pd_registers(1'b0, "after the loop");
    end
    finish_traffic();
  endtask

  // Working set of half the capacity, one access each between the lines of
  // a single-pass scan of four times the capacity. The working set is read in
  // set order with 16 requests in flight, or with +SHUFFLE=1 in one random
  // order, the same on every pass, one request at a time in exact mode.
  task test_repl_scan();
    int policy = arg("POLICY", POLICY_SRRIP);
    bit [15:0] mask = 16'(arg("MASK", 'h00FF));
    bit shuffle = arg("SHUFFLE", 0) != 0;
    int cls;
    int capacity;
    bit [47:0] working[$];
    bit [47:0] stream[$];
    int order[$];
    bit in_working[bit [38:0]];
    int counted = 0;
    int hits = 0;
    int scan_hits = 0;
    longint model_hits = 0;
    int psel_high = 0;
    int psel_low_after = 1 << 30;
    int psel_high_after = -1;
    int leader_misses = 0;
    int follower_misses = 0;
    real rate;
    real model_rate;

    start(1);
    env.keep_trace = 1;
    select_policy(policy);
    // The class sets the BRRIP draws, so it comes from the order generator
    // as well, to repeat across simulators
    if (shuffle) begin
      order_state = 32'(arg("SEED", 1)) * 32'h9E37_79B9 + 32'h7F4A_7C15;
      if (order_state == 0) order_state = 1;
      cls = int'(next_order() % 16);
    end else begin
      cls = $urandom_range(15);
    end
    set_mask(cls, mask);
    settle_masks();
    capacity = sets * popcount(mask);
    for (int i = 0; i < capacity / 2; i++) begin
      working.push_back(line_addr(i % sets, fresh_tag()));
      in_working[working[i][47:9]] = 1;
    end

    if (!shuffle) begin
      for (int i = 0; i < 4 * capacity; i++) begin
        stream.push_back(working[i%working.size()]);
        stream.push_back(line_addr(i % sets, fresh_tag()));
      end
      stream_reads(stream, cls, 16);
    end else begin
      // Fisher-Yates from the generator, so that a seed gives the same order
      // in every simulator
      foreach (working[i]) order.push_back(i);
      for (int i = working.size() - 1; i > 0; i--) begin
        int j = int'(next_order() % 32'(i + 1));
        int swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
      env.exact = 1;
      env.memory.fixed_latency = 1;
      env.memory.min_latency = 20;
      for (int i = 0; i < 4 * capacity; i++) begin
        atc_req req;
        int psel;
        longint hits_before = env.expected_hit[cls];
        exact_op(0, any_offset(working[order[i%working.size()]]), cls, 0, 0, req);
        model_hits += env.expected_hit[cls] - hits_before;
        psel = env.model.psel(cls);
        if (psel >= 512) psel_high++;
        if (i >= working.size() && psel < psel_low_after) psel_low_after = psel;
        if (i >= working.size() && psel > psel_high_after) psel_high_after = psel;
        exact_op(0, any_offset(line_addr(i % sets, fresh_tag())), cls, 0, 0, req);
      end
    end
    env.drain();

    // Every working-set access counts, its first loads included
    foreach (env.trace_log[i]) begin
      trace_event_t seen_event = env.trace_log[i];
      if (seen_event.op != TRACE_READ || seen_event.kind == LOOKUP_WAIT || seen_event.cls != cls)
        continue;
      if (in_working.exists(seen_event.laddr)) begin
        if (counted >= working.size() && seen_event.kind != LOOKUP_HIT) begin
          if (leader_kind(int'(seen_event.laddr) & (sets - 1)) == LEADER_NONE) follower_misses++;
          else leader_misses++;
        end
        counted++;
        if (seen_event.kind == LOOKUP_HIT) hits++;
      end else if (seen_event.kind == LOOKUP_HIT) begin
        scan_hits++;
      end
    end
    rate = counted == 0 ? 0.0 : 100.0 * real'(hits) / real'(counted);
    if (!shuffle) begin
      $display(
          "repl_scan: %s, working set %0d lines, scan %0d lines, capacity %0d (%0d sets x %0d ways), working-set hits %0d of %0d = %0.1f%% (target 85%%)",
          policy_name(policy), working.size(), 4 * capacity, capacity, sets, popcount(mask), hits,
          counted, rate);
    end else begin
      model_rate = 100.0 * real'(model_hits) / real'(4 * capacity);
      $display(
          "repl_scan: %s, random order (seed %0d, class %0d), working set %0d lines, scan %0d lines, capacity %0d (%0d sets x %0d ways), working-set hits %0d of %0d = %0.2f%% (model %0.2f%%, target 85%%)",
          policy_name(policy), arg("SEED", 1), cls, working.size(), 4 * capacity, capacity, sets,
          popcount(mask), hits, counted, rate, model_rate);
      if (policy == POLICY_DRRIP) begin
        $display("repl_scan: PSEL[%0d] at 512 or above after %0.1f%% of working-set accesses", cls,
                 100.0 * real'(psel_high) / real'(4 * capacity));
        $display(
            "repl_scan: after the first pass PSEL[%0d] %0d to %0d, working-set misses %0d in leader sets and %0d in followers",
            cls, psel_low_after, psel_high_after, leader_misses, follower_misses);
      end
      if (env.exact_mismatches != 0)
        env.error($sformatf("%0d lookups differed from the model", env.exact_mismatches));
      if (model_hits != longint'(hits))
        env.error($sformatf("%0d working-set hits, the model predicted %0d", hits, model_hits));
    end
    if (counted != 4 * capacity)
      env.error($sformatf("%0d working-set lookups, expected %0d", counted, 4 * capacity));
    if (scan_hits != 0) env.error($sformatf("%0d scan lines hit", scan_hits));
    if (rate < 85.0) env.error($sformatf("working-set hit rate %0.2f%%, target 85%%", rate));
    finish_traffic();
  endtask

  // xorshift32
  function bit [31:0] next_order();
    order_state ^= order_state << 13;
    order_state ^= order_state >> 17;
    order_state ^= order_state << 5;
    return order_state;
  endfunction

  // ------------------------------------------------------------------
  // PDP learning

  // PDP_PD of every class against the model (exact runs) or the scoreboard,
  // reported once per call
  task check_pd_registers(bit from_model, string what);
    bit [31:0] value;
    bit slverr;
    int expected;
    string wrong = "";
    for (int c = 0; c < 16; c++) begin
      expected = from_model ? env.model.protecting_distance(c) : env.sb.protecting_distance(c);
      env.apb_read(REG_PDP_PD + 12'(4 * c), value, slverr);
      if (slverr) wrong = {wrong, $sformatf(" [%0d] PSLVERR", c)};
      else if (value != 32'(expected))
        wrong = {wrong, $sformatf(" [%0d] %0d not %0d", c, value, expected)};
    end
    if (wrong != "") env.error($sformatf("%s: PDP_PD%s", what, wrong));
  endtask

  function int random_sampled_set();
    return $urandom_range(SAMPLED_SETS - 1) << (set_w - 5);
  endfunction

  // One exact read of a class in the learning set, with other traffic now and then
  task learn_op(bit [47:0] line, int cls, ref int count);
    if (count % 8 == 7) policy_random_op(traffic_classes[0]);
    if ($urandom_range(7) == 0) policy_op(1, any_offset(line), cls, random_line(), partial_strobe());
    else policy_op(0, any_offset(line), cls);
    count++;
  endtask

  // Design review row 14. Each switch to PDP must find the histories clear.
  // Lines that the old mode left in a history are read first, followed by
  // new lines only, so the model finds no reuse in epoch 0 and keeps PD 16
  // at the end of epoch 1. A kept history would add reuses and set another
  // PD. Epochs 1 and 2 loop over 12 and 20 lines to show learning resumes.
  task test_pdp_switch();
    int epoch = arg("EPOCH", 1024);
    int cls;
    int learn_set;
    int count;
    bit [47:0] old_lines[$];
    bit [47:0] short_loop[$];
    bit [47:0] long_loop[$];

    start(1);
    env.exact = 1;
    env.requester.rready_rate = 70;
    env.requester.bready_rate = 70;
    env.memory.max_latency = 60;
    program_parameters(arg("EPSILON", $urandom_range(3)), 14, epoch);
    cls = $urandom_range(15);
    learn_set = random_sampled_set();
    set_traffic(2, 12, 1, 1);
    while (traffic_classes[0] == cls) traffic_classes[0] = $urandom_range(15);
    traffic_sets.push_back(learn_set);
    for (int i = 0; i < 24; i++) old_lines.push_back(line_addr(learn_set, fresh_tag()));
    env.note($sformatf("class %0d learns in set %0d, class %0d adds traffic", cls, learn_set,
                       traffic_classes[0]));

    for (int round = 0; round < 2; round++) begin
      string what = round == 0 ? "LRU to PDP" : "PDP to LRU to PDP";

      // The old mode loops over old_lines; the second round first fills
      // the PDP histories with them and then leaves PDP for a while
      count = 0;
      if (round == 1) begin
        while (count < 300) learn_op(old_lines[count%24], cls, count);
        select_policy(POLICY_LRU);
        count = 0;
      end
      while (count < 300) learn_op(old_lines[count%24], cls, count);
      select_policy(POLICY_PDP);
      check_pd_registers(1'b1, {what, ", right after the switch"});

      // Epoch 0: old lines once each, then new lines
      count = 0;
      foreach (old_lines[i]) learn_op(old_lines[i], cls, count);
      while (count < epoch) learn_op(line_addr(learn_set, fresh_tag()), cls, count);

      // Epoch 1 loops over 12 lines, epoch 2 over 20
      short_loop.delete();
      long_loop.delete();
      for (int i = 0; i < 20; i++) begin
        bit [47:0] line = line_addr(learn_set, fresh_tag());
        if (i < 12) short_loop.push_back(line);
        long_loop.push_back(line);
      end
      while (count < 2 * epoch) learn_op(short_loop[count%12], cls, count);
      if (env.model.protecting_distance(cls) != PD_RESET)
        env.error($sformatf("%s: model PD %0d after epoch 1, expected %0d", what,
                            env.model.protecting_distance(cls), PD_RESET));
      check_pd_registers(1'b1, {what, ", after epoch 1"});
      while (count < 3 * epoch) learn_op(long_loop[count%20], cls, count);
      if (env.model.protecting_distance(cls) != 12)
        env.error($sformatf("%s: model PD %0d after epoch 2, expected 12", what,
                            env.model.protecting_distance(cls)));
      check_pd_registers(1'b1, {what, ", after epoch 2"});

      // PD 12 now steers the lookups of the long loop
      while (count < 3 * epoch + 200) learn_op(long_loop[count%20], cls, count);
      env.note($sformatf("%s: %0d PD changes, %0d misses bypassed protected ways so far", what,
                         pd_changes, protected_bypasses));
    end

    if (env.exact_mismatches != 0)
      env.error($sformatf("%0d lookups differed from the model", env.exact_mismatches));
    check_counters(1);
  endtask

  // A class loops over the same L lines of every set, tag by tag, so that
  // every reuse in a set is at distance L. The PD of epoch 0 applies after
  // the last access of epoch 1, which takes 2 * EPOCH sampled accesses.
  task test_pdp_loop();
    int length = arg("LINES", 12);
    int epoch = arg("EPOCH", 1024);
    bit [15:0] mask = 16'(arg("MASK", 'hFFFF));
    int cls;
    int learn_passes;
    int passes;
    bit [38:0] tags[$];
    longint steady_lookups = 0;
    longint steady_hits = 0;
    longint steady_bypasses = 0;
    bit [31:0] learned;
    atc_req req;

    start(1);
    env.exact = 1;
    env.memory.max_latency = 60;
    program_parameters(arg("EPSILON", $urandom_range(3)), arg("COVER", 14), epoch);
    select_policy(POLICY_PDP);
    cls = $urandom_range(15);
    set_mask(cls, mask);
    settle_masks();
    for (int i = 0; i < length; i++) tags.push_back(fresh_tag());
    learn_passes = (2 * epoch + SAMPLED_SETS * length - 1) / (SAMPLED_SETS * length);
    passes = learn_passes + arg("STEADY", 2);

    for (int pass = 0; pass < passes; pass++) begin
      longint hits_before = env.model.hit_count(cls);
      longint misses_before = env.model.miss_count(cls);
      longint bypasses_before = env.model.bypass_count(cls);
      foreach (tags[i])
      for (int set = 0; set < sets; set++) exact_op(0, any_offset(line_addr(set, tags[i])), cls,
                                                     0, 0, req);
      check_pd_registers(1'b1, $sformatf("loop of %0d lines, pass %0d", length, pass));
      env.note($sformatf("pass %0d: PD %0d, %0d hits, %0d misses, %0d bypasses", pass,
                         env.model.protecting_distance(cls), env.model.hit_count(cls) - hits_before,
                         env.model.miss_count(cls) - misses_before,
                         env.model.bypass_count(cls) - bypasses_before));
      if (pass >= learn_passes) begin
        steady_lookups += env.model.hit_count(cls) - hits_before +
            env.model.miss_count(cls) - misses_before;
        steady_hits += env.model.hit_count(cls) - hits_before;
        steady_bypasses += env.model.bypass_count(cls) - bypasses_before;
      end
    end

    env.reg_read(REG_PDP_PD + 12'(4 * cls), learned);
    $display(
        "pdp_loop: %0d lines per set, %0d ways, PD learned %0d (model %0d), steady state %0d hits and %0d bypasses of %0d lookups = %0.1f%% hits",
        length, popcount(mask), learned, env.model.protecting_distance(cls), steady_hits,
        steady_bypasses, steady_lookups, 100.0 * real'(steady_hits) / real'(steady_lookups));
    if (env.model.protecting_distance(cls) != length)
      env.error($sformatf("model PD %0d after %0d passes, expected %0d from the loop",
                          env.model.protecting_distance(cls), passes, length));
    if (env.exact_mismatches != 0)
      env.error($sformatf("%0d lookups differed from the model", env.exact_mismatches));
    check_counters(1);
  endtask

  // The coverage rule at its edge. One class reads one sampled set, and
  // every access that the sampler writes is reused once. In each epoch 127
  // of them reuse that line at distance 1, 128 at distance 2 and
  // one has no reuse. With COVER 8 the first bin then holds 127 of 255
  // reuses, just short of half (127 * 16 < 8 * 255), so PD is 2. A total
  // counted one short would make it 1. Three epochs are run because the PD
  // of epoch 1, the first after a histogram restart, applies at the end of
  // epoch 2.
  task test_pdp_cover_edge();
    int epoch = 1024;
    int cls;
    int set;
    atc_req req;

    start(1);
    env.exact = 1;
    env.memory.max_latency = 60;
    program_parameters(arg("EPSILON", $urandom_range(3)), 8, epoch);
    select_policy(POLICY_PDP);
    cls = $urandom_range(15);
    set = random_sampled_set();

    for (int round = 0; round < 3; round++) begin
      bit [38:0] tags[$];

      // Access i of the epoch has count i + 1, so accesses 3, 7, 11 and so
      // on are written. The last one, 1023, is never reused, so no reuse
      // crosses into the next epoch.
      for (int i = 0; i < epoch; i++) tags.push_back(fresh_tag());
      for (int block = 0; block < epoch / 4 - 1; block++) begin
        int written = 4 * block + 3;
        if (block % 2 == 1) tags[written+1] = tags[written];
        else tags[written+2] = tags[written];
      end
      foreach (tags[i]) exact_op(0, any_offset(line_addr(set, tags[i])), cls, 0, 0, req);

      check_pd_registers(1'b1, $sformatf("coverage edge, epoch %0d", round));
      env.note($sformatf("epoch %0d: model PD %0d", round, env.model.protecting_distance(cls)));
    end

    if (env.model.protecting_distance(cls) != 2)
      env.error($sformatf("model PD %0d after three epochs, expected 2 from the stimulus",
                          env.model.protecting_distance(cls)));
    if (env.exact_mismatches != 0)
      env.error($sformatf("%0d lookups differed from the model", env.exact_mismatches));
    check_counters(1);
  endtask

  // Design review row 5. Two classes read their own lines of one sampled
  // set back to back, one lookup a cycle, so that the sampler sees accesses
  // of one set in consecutive cycles, of one class and of both. The
  // scoreboard follows the trace order with its own sampler, checks every
  // hit, victim and bypass, and gives the PD that PDP_PD must read.
  task test_pdp_b2b();
    int epoch = 1024;
    int chunks = arg("CHUNKS", 6);
    int lengths[6] = '{8, 2, 5, 8, 3, 6};
    int classes[2];
    int learn_set;
    bit [47:0] lines[2][$];
    int position[2];
    int same_class_pairs = 0;
    int other_class_pairs = 0;
    int pd_values[int];
    trace_event_t previous;
    bit have_previous = 0;

    start(1);
    env.keep_trace = 1;
    program_parameters(arg("EPSILON", $urandom_range(3)), 14, epoch);
    select_policy(POLICY_PDP);
    classes[0] = $urandom_range(15);
    classes[1] = (classes[0] + $urandom_range(15, 1)) % 16;
    learn_set = random_sampled_set();
    set_mask(classes[0], 16'h00FF);
    set_mask(classes[1], 16'hFF00);
    settle_masks();
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 8; i++) lines[k].push_back(line_addr(learn_set, fresh_tag()));
      stream_reads(lines[k], classes[k], 1);
      position[k] = 0;
    end
    env.drain();

    for (int chunk = 0; chunk < chunks; chunk++) begin
      int sent[2] = '{0, 0};
      while (sent[0] < epoch || sent[1] < epoch) begin
        int k = sent[0] >= epoch ? 1 : sent[1] >= epoch ? 0 : $urandom_range(1);
        int burst = $urandom_range(4, 1);
        for (int b = 0; b < burst && sent[k] < epoch; b++) begin
          int length = lengths[(chunk+k)%6];
          bit [47:0] line = lines[k][position[k]%length];
          position[k]++;
          if ($urandom_range(99) < 3) line = line_addr(learn_set, fresh_tag());
          env.wait_outstanding_below(32);
          env.send(make_read(8'($urandom_range(255)), any_offset(line), classes[k]));
          sent[k]++;
        end
      end
      env.drain();
      while (!env.memory.quiet()) env.wait_cycles(1);
      check_pd_registers(1'b0, $sformatf("back-to-back chunk %0d", chunk));
      pd_values[env.sb.protecting_distance(classes[0])] = 1;
      pd_values[env.sb.protecting_distance(classes[1])] = 1;
    end

    foreach (env.trace_log[i]) begin
      trace_event_t row = env.trace_log[i];
      if ((row.op != TRACE_READ && row.op != TRACE_WRITE) || row.kind == LOOKUP_WAIT) continue;
      if (set_of({row.laddr, 9'h0}) != learn_set) continue;
      if (have_previous && previous.cycle + 1 == row.cycle) begin
        if (previous.cls == row.cls) same_class_pairs++;
        else other_class_pairs++;
      end
      previous = row;
      have_previous = 1;
    end
    $display(
        "pdp_b2b: lookups of sampled set %0d in consecutive cycles: %0d of one class, %0d of two, %0d distinct PDs learned",
        learn_set, same_class_pairs, other_class_pairs, pd_values.size());
    if (same_class_pairs < 500 || other_class_pairs < 500)
      env.error("too few back-to-back lookups of the sampled set");
    if (pd_values.size() < 3) env.error("the learned PD hardly moved");
    finish_traffic();
  endtask

  // ------------------------------------------------------------------
  // Isolation

  function int percentile(int values[$], int percent);
    int sorted[$] = values;
    int index;
    if (sorted.size() == 0) return -1;
    sorted.sort();
    index = (sorted.size() * percent + 99) / 100 - 1;
    if (index < 0) index = 0;
    return sorted[index];
  endfunction

  // The protected class replays one fixed list of read hits with fixed gaps
  task protected_phase(bit [47:0] addrs[$], bit [7:0] ids[$], int gaps[$], int cls,
                       ref int latencies[$]);
    atc_req reqs[$];
    latencies.delete();
    foreach (addrs[i]) begin
      atc_req req = make_read(ids[i], addrs[i], cls);
      env.wait_cycles(gaps[i]);
      env.send(req);
      reqs.push_back(req);
    end
    foreach (reqs[i]) begin
      env.wait_done(reqs[i]);
      if (reqs[i].last_resp() != AXI_OKAY)
        env.error($sformatf("%s answered %0d", reqs[i].describe(), reqs[i].last_resp()));
      latencies.push_back(int'(reqs[i].done_cycle - reqs[i].accept_cycle));
    end
  endtask

  task test_isolation();
    int policy = arg("POLICY", POLICY_LRU);
    int streamer_max = arg("SMAX", 16);
    bit writes = arg("WRITES", 0);
    int reads = arg("PREADS", 2000);
    int streamer;
    int protected_class;
    int target;
    bit [47:0] lines[$];
    bit [47:0] addrs[$];
    bit [7:0] ids[$];
    int gaps[$];
    int alone[$];
    int loaded[$];
    longint hits_before;
    longint alone_hits;
    longint loaded_hits;
    longint streamer_before;
    longint streamer_lookups;
    string stream_kind;

    start(1);
    select_policy(policy);
    env.memory.fixed_latency = 1;
    env.memory.min_latency = 54;
    protected_class = $urandom_range(15);
    streamer = (protected_class + $urandom_range(15, 1)) % 16;
    set_mask(protected_class, 16'h00FF);
    set_mask(streamer, 16'hFF00);

    // The streamer's full share: its MAX, and no reserves of idle classes
    // in the way of it
    for (int c = 0; c < 16; c++)
      if (c != protected_class && c != streamer)
        env.reg_write(REG_MSHR_QUOTA + 12'(4 * c), {18'h0, 6'd16, 8'h00});
    env.reg_write(REG_MSHR_QUOTA + 12'(4 * streamer), {18'h0, 6'(streamer_max), 8'h01});
    settle_masks();

    // Preload four lines a set for the protected class
    for (int i = 0; i < 4 * sets; i++) lines.push_back(line_addr(i % sets, fresh_tag()));
    stream_reads(lines, protected_class, 16);
    env.drain();
    while (!env.memory.quiet()) env.wait_cycles(1);
    env.wait_cycles(50);

    // One stimulus for both phases, with IDs apart from the streamer's.
    // The protected class asks for about a quarter of the lookup slots: a
    // streamer at 16 MSHRs and 54 cycles takes near 0.6 of them with its
    // misses and installs, and the pipeline does one lookup a cycle.
    for (int i = 0; i < reads; i++) begin
      addrs.push_back(any_offset(lines[$urandom_range(lines.size() - 1)]));
      ids.push_back(8'($urandom_range(63)));
      gaps.push_back($urandom_range(arg("PGAP_MAX", 6), arg("PGAP_MIN", 2)));
    end

    // Alone
    hits_before = env.trace_hit[protected_class];
    protected_phase(addrs, ids, gaps, protected_class, alone);
    alone_hits = env.trace_hit[protected_class] - hits_before;
    env.wait_cycles(50);

    // With the streamer at its share
    streamer_stop = 0;
    streamer_running = 1;
    peak_fetches = 0;
    peak_writes = 0;
    target = writes ? 24 : streamer_max + 8;
    streamer_before = env.trace_done[streamer];
    fork
      begin
        int count = 0;
        while (!streamer_stop) begin
          if (streamer_in_flight() < target && env.requester.ar_queue.size() < 2 &&
              env.requester.aw_queue.size() < 2) begin
            bit [47:0] line = line_addr(count % sets, fresh_tag());
            atc_req req;
            if (writes)
              req = make_write(8'(128 + $urandom_range(127)), line, streamer, random_line(), '1);
            else req = make_read(8'(128 + $urandom_range(127)), line, streamer);
            streamer_reqs.push_back(req);
            env.send(req);
            count++;
          end
          env.wait_cycles(1);
        end
        streamer_running = 0;
      end
      begin
        while (streamer_running) begin
          if (env.memory.fetch_outstanding > peak_fetches)
            peak_fetches = env.memory.fetch_outstanding;
          if (writes && streamer_in_flight() > peak_writes) peak_writes = streamer_in_flight();
          env.wait_cycles(1);
        end
      end
    join_none
    for (int i = 0; i < 2000; i++) begin
      if (writes ? streamer_in_flight() >= 16 : env.memory.fetch_outstanding >= streamer_max) break;
      env.wait_cycles(1);
    end
    hits_before = env.trace_hit[protected_class];
    protected_phase(addrs, ids, gaps, protected_class, loaded);
    loaded_hits = env.trace_hit[protected_class] - hits_before;
    streamer_stop = 1;
    while (streamer_running) env.wait_cycles(1);
    streamer_lookups = env.trace_done[streamer] - streamer_before;

    if (writes) stream_kind = "full-line write";
    else stream_kind = "read miss";
    $display(
        "isolation: %s, %s streamer (MAX %0d), memory latency 54: protected class hits alone %0d, with the streamer %0d of %0d reads",
        policy_name(policy), stream_kind, streamer_max, alone_hits, loaded_hits, reads);
    $display(
        "isolation: hit latency AR to R, alone p50 %0d p99 %0d max %0d, with the streamer p50 %0d p99 %0d max %0d cycles (limit 16 at p99)",
        percentile(alone, 50), percentile(alone, 99), percentile(alone, 100), percentile(loaded, 50),
        percentile(loaded, 99), percentile(loaded, 100));
    $display(
        "isolation: streamer completed %0d lookups, %0d fetches open at most, %0d writes in flight at most",
        streamer_lookups, peak_fetches, peak_writes);

    if (alone_hits != reads)
      env.error($sformatf("alone, %0d of %0d preloaded reads hit", alone_hits, reads));
    if (loaded_hits != alone_hits)
      env.error($sformatf("%0d hits with the streamer, %0d alone", loaded_hits, alone_hits));
    if (percentile(alone, 99) > 16)
      env.error($sformatf("p99 hit latency %0d cycles alone, limit 16", percentile(alone, 99)));
    if (percentile(loaded, 99) > 16)
      env.error($sformatf("p99 hit latency %0d cycles with the streamer, limit 16",
                          percentile(loaded, 99)));
    if (!writes && peak_fetches < streamer_max)
      env.error($sformatf("streamer reached %0d fetches, its share is %0d", peak_fetches,
                          streamer_max));
    if (writes && peak_writes < 16)
      env.error($sformatf("write streamer reached %0d writes in flight", peak_writes));
    if (streamer_lookups < 100)
      env.error($sformatf("streamer completed only %0d lookups", streamer_lookups));
    finish_traffic();
  endtask

  // Streamer requests sent and not yet answered
  function int streamer_in_flight();
    int count = 0;
    while (streamer_reqs.size() != 0 && (streamer_reqs[0].done || streamer_reqs[0].abandoned))
      void'(streamer_reqs.pop_front());
    foreach (streamer_reqs[i]) if (!streamer_reqs[i].done) count++;
    return count;
  endfunction
endclass
