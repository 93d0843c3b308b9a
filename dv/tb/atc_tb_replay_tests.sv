// Replay queue tests: the limit part and waiting requests that meet a class limit

package atc_tb_replay_pkg;
  import atc_ref_pkg::*;
  import atc_tb_pkg::*;
  import atc_tb_tests_pkg::*;
  import atc_tb_directed_pkg::*;
  import atc_tb_room_pkg::*;
  import atc_tb_error_pkg::*;

  class atc_replay_tests extends atc_error_tests;
    // Fill and B latency of lines the test does not hold
    localparam int MEMORY_LATENCY = 40;

    // Cycles allowed for each step to show its effect
    localparam int STEP_LIMIT = 2000;

    // Cycles left after a release before checking that nothing moved
    localparam int SETTLE = 300;

    // Requests parked on a class limit at most
    localparam int LIMIT_ENTRIES = 4;

    bit [7:0] next_id;
    bit [7:0] next_further_id;

    function new(atc_env env);
      super.new(env);
      next_id = 8'd128;
      next_further_id = 8'd0;
    endfunction

    task run(string name);
      string base = name;
      foreach (name[i])
        if (name[i] == ".") begin
          base = name.substr(0, i - 1);
          break;
        end
      env.test_name = name;
      case (base)
        "replay_room_mshr":   test_replay_room(0);
        "replay_room_wb_cap": test_replay_room(1);
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // Helpers

    // Scenario requests take IDs from 128 up and the further class from 0
    // up, so per-ID order ties none of them together
    function bit [7:0] scenario_id();
      next_id = next_id == 8'd255 ? 8'd128 : next_id + 8'd1;
      return next_id;
    endfunction

    function bit [7:0] further_id();
      next_further_id = next_further_id == 8'd127 ? 8'd0 : next_further_id + 8'd1;
      return next_further_id;
    endfunction

    function void pick_classes(int count, ref int classes[$]);
      bit taken[int];
      classes.delete();
      while (classes.size() < count) begin
        int cls = $urandom_range(15);
        if (!taken.exists(cls)) begin
          taken[cls] = 1;
          classes.push_back(cls);
        end
      end
    endfunction

    // Waits (kind 5) traced on a line and class since a cycle
    function int parks_of(bit [47:0] line, int cls, longint since);
      int count = 0;
      foreach (env.trace_log[i])
      if (env.trace_log[i].cycle >= since && env.trace_log[i].laddr == line[47:9] &&
            env.trace_log[i].cls == cls && env.trace_log[i].kind == LOOKUP_WAIT)
        count++;
      return count;
    endfunction

    task wait_parks(bit [47:0] line, int cls, longint since, int count, string what);
      for (int i = 0; i < STEP_LIMIT; i++) begin
        if (parks_of(line, cls, since) >= count) return;
        env.wait_cycles(1);
      end
      env.error($sformatf(
                "%s: %0d waits of class %0d on line %010h within %0d cycles, expected %0d",
                what,
                parks_of(
                    line, cls, since
                ),
                cls,
                line[47:9],
                STEP_LIMIT,
                count
                ));
    endtask

    // Cycle of the first completed read or write lookup of a line and class
    function longint completed_at(bit [47:0] line, int cls, int op, longint since);
      foreach (env.trace_log[i])
      if (env.trace_log[i].cycle >= since && env.trace_log[i].laddr == line[47:9] &&
            env.trace_log[i].cls == cls && env.trace_log[i].op == op &&
            env.trace_log[i].kind != LOOKUP_WAIT)
        return env.trace_log[i].cycle;
      return -1;
    endfunction

    task wait_fetched(bit [47:0] line, string what);
      for (int i = 0; i < STEP_LIMIT; i++) begin
        if (env.memory.fetch_count.exists(line)) return;
        env.wait_cycles(1);
      end
      env.error($sformatf(
                "%s: line %010h not fetched within %0d cycles", what, line[47:9], STEP_LIMIT));
    endtask

    task wait_written_back(bit [47:0] line, string what);
      for (int i = 0; i < STEP_LIMIT; i++) begin
        if (wb_count.exists(line)) return;
        env.wait_cycles(1);
      end
      env.error($sformatf(
                "%s: line %010h not written back within %0d cycles", what, line[47:9], STEP_LIMIT));
    endtask

    task wait_done_within(atc_req req, int limit);
      for (int i = 0; i < limit && !req.done && !req.abandoned; i++) env.wait_cycles(1);
    endtask

    // A class at its MSHR maximum of 1, its one miss held at memory
    task hold_miss(int cls, output bit [47:0] line, output atc_req req);
      line = lone_line();
      env.memory.fetch_held[line] = 1;
      req = post_read(scenario_id(), line, cls);
      wait_fetched(line, $sformatf("held miss of class %0d", cls));
    endtask

    // A class at a write-back cap of 1, its bypassed write's B held
    task hold_bypass(int cls, output bit [47:0] line, output atc_req req);
      line = lone_line();
      env.memory.b_held[line] = 1;
      req = post_write(scenario_id(), line, cls, random_line(), partial_strobe());
      wait_written_back(line, $sformatf("held bypass of class %0d", cls));
    endtask

    // A request of a class at its limit, which needs the limit: a miss, or
    // a bypassed write
    function atc_req limit_request(bit cap, int cls, bit [47:0] line);
      if (cap) return post_write(scenario_id(), line, cls, random_line(), partial_strobe());
      return post_read(scenario_id(), line, cls);
    endfunction

    function void release_line(bit cap, bit [47:0] line);
      if (cap) env.memory.b_held.delete(line);
      else env.memory.fetch_held.delete(line);
      env.note($sformatf("memory lets the %s of %012h go", cap ? "B" : "fill", line));
      env.progress();
    endfunction

    // Hits and misses of the further class, a request every 2 to 4 cycles
    task further_traffic(int cls, bit [47:0] resident[$], ref atc_req hits[$],
                         ref atc_req misses[$]);
      foreach (resident[i]) begin
        hits.push_back(post_read(further_id(), resident[i], cls));
        env.wait_cycles($urandom_range(4, 2));
        if (i % 2 == 1) begin
          misses.push_back(post_read(further_id(), lone_line(), cls));
          env.wait_cycles($urandom_range(4, 2));
        end
      end
    endtask

    // Every request of the further class answered before the held lines
    // are let go, hits within the isolation bound
    task check_further(atc_req hits[$], atc_req misses[$], bit [47:0] resident[$], string when);
      for (int i = 0; i < STEP_LIMIT && (in_flight(hits) != 0 || in_flight(misses) != 0); i++)
        env.wait_cycles(1);
      foreach (hits[i]) begin
        if (!hits[i].done) begin
          env.error(
              $sformatf(
              "%s: hit %s not answered within %0d cycles", when, hits[i].describe(), STEP_LIMIT));
          continue;
        end
        expect_line(hits[i], resident[i], $sformatf("%s: hit of the further class", when));
        if (hits[i].latency() > ISOLATION_P99_LIMIT)
          env.error($sformatf(
                    "%s: hit %s took %0d cycles from ARVALID, limit %0d",
                    when,
                    hits[i].describe(),
                    hits[i].latency(),
                    ISOLATION_P99_LIMIT
                    ));
      end
      foreach (misses[i])
        if (!misses[i].done)
          env.error(
              $sformatf(
              "%s: miss %s not answered within %0d cycles", when, misses[i].describe(), STEP_LIMIT
              ));
        else completed_okay(misses[i], $sformatf("%s: miss of the further class", when));
    endtask


    // ------------------------------------------------------------------
    // A waiting request meets its class limit with the limit part full
    //
    // Class Z writes line L and memory holds the B. R1 of class B waits
    // for that buffer entry, and a read R2 and a write W2 of class C wait
    // behind R1. Four classes at their limit take the four limit entries.
    // Memory then sends Z's B, and R1's lookup finds class B at its limit
    // with the limit part full, so R1 must keep its entry. With cap = 0 the
    // limit is an MSHR maximum of 1 and R1 is a read. With cap = 1 it is a
    // write-back cap of 1 and R1 is a write. R1 then counts as a fifth
    // limit entry. LIMIT_FIRST=1 frees a limit entry before class B's own
    // limit, and otherwise class B's limit frees first.
    //
    // Z, B and C have zero way masks. A read of B or C then holds a bypass
    // MSHR, and W2 waits for its install instead of merging into the fill,
    // so the data of R1 and R2 show the order of the line: R2 holds R1's
    // bytes in the cap case and neither holds W2's.

    task test_replay_room(bit cap);
      bit limit_first = arg("LIMIT_FIRST", 0) != 0;
      int r1_op = cap ? TRACE_WRITE : TRACE_READ;
      int classes[$];
      int zero, owner, follower, further, extra;
      int limited[LIMIT_ENTRIES];
      bit [47:0] line;
      bit [47:0] owner_line;
      bit [47:0] owner_new_line;
      bit [47:0] extra_line;
      bit [47:0] first_release;
      bit [47:0] second_release;
      bit [47:0] limited_line[LIMIT_ENTRIES];
      bit [47:0] waiting_line[LIMIT_ENTRIES];
      bit [47:0] resident[$];
      bit [511:0] before_w2;
      atc_req zero_write, owner_held, extra_held;
      atc_req limited_held[LIMIT_ENTRIES];
      atc_req limited_wait[LIMIT_ENTRIES];
      atc_req r1, r2, w2, owner_new, extra_new, req;
      atc_req hits[$], misses[$];
      longint since, released;
      longint r1_at, r2_at, w2_at, owner_new_at;
      int r1_kind;
      int waits;

      begin_room_test(ROOM_INTERCONNECT);
      env.memory.fixed_latency = 1;
      env.memory.min_latency   = MEMORY_LATENCY;
      pick_classes(9, classes);
      zero = classes[0];
      owner = classes[1];
      follower = classes[2];
      further = classes[3];
      extra = classes[4];
      foreach (limited[k]) limited[k] = classes[5+k];
      env.note($sformatf(
               "%s, %s first: Z %0d, B %0d, C %0d, further %0d, E %0d, limited %0d %0d %0d %0d",
               cap ? "write-back cap 1" : "MSHR maximum 1",
               limit_first ? "limit entry" : "class B's limit",
               zero,
               owner,
               follower,
               further,
               extra,
               limited[0],
               limited[1],
               limited[2],
               limited[3]
               ));

      env.set_way_mask(zero, 0);
      env.set_way_mask(owner, 0);
      env.set_way_mask(follower, 0);
      if (cap) begin
        env.reg_write(REG_WB_CAP, 1);
        env.set_way_mask(extra, 0);
        foreach (limited[k]) env.set_way_mask(limited[k], 0);
      end else begin
        env.reg_write(REG_MSHR_QUOTA + 12'(4 * owner), 32'h0101);
        env.reg_write(REG_MSHR_QUOTA + 12'(4 * extra), 32'h0101);
        foreach (limited[k]) env.reg_write(REG_MSHR_QUOTA + 12'(4 * limited[k]), 32'h0101);
      end
      env.set_rd_quota(further, RD_MAX_RESET, 8);
      env.wait_cycles(12);

      // Resident lines of the further class
      for (int i = 0; i < 8; i++) begin
        resident.push_back(lone_line());
        req = post_read(further_id(), resident[i], further);
        env.wait_done(req);
      end

      // Classes B and E at their limit
      if (cap) begin
        hold_bypass(owner, owner_line, owner_held);
        hold_bypass(extra, extra_line, extra_held);
      end else begin
        hold_miss(owner, owner_line, owner_held);
        hold_miss(extra, extra_line, extra_held);
      end

      // Z's bypassed write, its B held
      since = env.cycle;
      line = lone_line();
      env.memory.b_held[line] = 1;
      zero_write = post_write(scenario_id(), line, zero, random_line(), partial_strobe());
      wait_written_back(line, "bypassed write of class Z");

      // R1 waits for the buffer entry, R2 and W2 behind it
      if (cap) r1 = post_write(scenario_id(), line, owner, random_line(), partial_strobe());
      else r1 = post_read(scenario_id(), line, owner);
      wait_parks(line, owner, since, 1, "R1");
      r2 = post_read(scenario_id(), line, follower);
      wait_parks(line, follower, since, 1, "R2");
      before_w2 = shadow.get_line(line[47:6]);
      w2 = post_write(scenario_id(), line, follower, random_line(), partial_strobe());
      wait_parks(line, follower, since, 2, "W2");

      // Four classes at their limit, one more request each in the limit part
      foreach (limited[k]) begin
        if (cap) hold_bypass(limited[k], limited_line[k], limited_held[k]);
        else hold_miss(limited[k], limited_line[k], limited_held[k]);
        waiting_line[k] = lone_line();
        limited_wait[k] = limit_request(cap, limited[k], waiting_line[k]);
        wait_parks(waiting_line[k], limited[k], since, 1, $sformatf("limit request %0d", k));
      end

      further_traffic(further, resident, hits, misses);
      check_further(hits, misses, resident, "limit part full");

      // Z's B: R1 meets class B's limit with the limit part full
      released = env.cycle;
      release_line(1, line);
      env.wait_done(zero_write);
      completed_okay(zero_write, "bypassed write of class Z");
      wait_parks(line, owner, released, 1, "R1 after the buffer entry's B");
      env.wait_cycles(SETTLE);
      if (r1.done || r2.done || w2.done)
        env.error(
            $sformatf(
            "R1 %0d, R2 %0d, W2 %0d answered with class B at its limit", r1.done, r2.done, w2.done
            ));

      // New limit requests of B and E meanwhile, and the further class
      hits.delete();
      misses.delete();
      owner_new_line = lone_line();
      owner_new = limit_request(cap, owner, owner_new_line);
      extra_new = limit_request(cap, extra, lone_line());
      further_traffic(further, resident, hits, misses);
      check_further(hits, misses, resident, "R1 waiting for room");

      // When a limit entry frees first, R1 still waits for class B's limit.
      // When class B's own limit frees first, R1 is its oldest request that
      // needs the freed resource and takes it, although more than four
      // entries wait on limits.
      first_release  = limit_first ? limited_line[0] : owner_line;
      second_release = limit_first ? owner_line : limited_line[0];
      release_line(cap, first_release);
      if (limit_first) begin
        env.wait_cycles(SETTLE);
        if (r1.done)
          env.error($sformatf(
                    "R1 answered in cycle %0d with class B still at its limit", r1.done_cycle));
      end else begin
        wait_done_within(r1, STEP_LIMIT);
        if (!r1.done)
          env.error($sformatf(
                    "R1 not answered within %0d cycles of class B's release", STEP_LIMIT));
      end

      // The MSHR that class B frees belongs to R1, its oldest waiting miss
      owner_new_at = completed_at(owner_new_line, owner, r1_op, since);
      r1_at = completed_at(line, owner, r1_op, since);
      if (!cap && owner_new_at >= 0 && (r1_at < 0 || owner_new_at < r1_at))
        env.error($sformatf(
                  "class B's new miss completed its lookup in cycle %0d, R1 in %0d",
                  owner_new_at,
                  r1_at
                  ));

      // Second release: R1, R2 and W2 go while the other limits stay held
      release_line(cap, second_release);
      wait_done_within(r1, STEP_LIMIT);
      wait_done_within(r2, STEP_LIMIT);
      wait_done_within(w2, STEP_LIMIT);
      if (!r1.done || !r2.done || !w2.done)
        env.error($sformatf(
                  "R1 %0d, R2 %0d, W2 %0d answered within %0d cycles of the second release",
                  r1.done,
                  r2.done,
                  w2.done,
                  STEP_LIMIT
                  ));
      for (int k = 1; k < LIMIT_ENTRIES; k++)
        if (limited_wait[k].done)
          env.error($sformatf("limit request %0d answered while its class's request is held", k));
      if (extra_new.done) env.error("class E's new request answered while class E is held");
      completed_okay(owner_held, "held request of class B");
      completed_okay(limited_held[0], "first released limit class");

      // Per-line order and data
      r1_at = completed_at(line, owner, r1_op, since);
      r2_at = completed_at(line, follower, TRACE_READ, since);
      w2_at = completed_at(line, follower, TRACE_WRITE, since);
      if (r1_at < 0 || r2_at < 0 || w2_at < 0 || !(r1_at < r2_at && r2_at < w2_at))
        env.error($sformatf(
                  "lookups of L completed in cycles R1 %0d, R2 %0d, W2 %0d", r1_at, r2_at, w2_at));
      r1_kind = -1;
      foreach (env.trace_log[i])
        if (env.trace_log[i].cycle == r1_at && env.trace_log[i].laddr == line[47:9])
          r1_kind = env.trace_log[i].kind;
      if (r1_at >= 0 && r1_kind != LOOKUP_BYPASS)
        env.error($sformatf("R1 completed as %s, expected a bypass", kind_name(r1_kind)));
      if (cap) completed_okay(r1, "R1");
      else expect_bytes(r1, before_w2, before_w2, "R1");
      expect_bytes(r2, before_w2, before_w2, "R2");
      completed_okay(w2, "W2");
      owner_new_at = completed_at(owner_new_line, owner, r1_op, since);
      if (!cap && owner_new_at >= 0 && r1_at >= 0 && owner_new_at < r1_at)
        env.error(
            $sformatf(
            "class B's new miss completed its lookup in cycle %0d, R1 in %0d", owner_new_at, r1_at
            ));

      // Let the rest go, the further class still running
      hits.delete();
      misses.delete();
      further_traffic(further, resident, hits, misses);
      check_further(hits, misses, resident, "three limit entries held");
      release_line(cap, extra_line);
      for (int k = LIMIT_ENTRIES - 1; k > 0; k--) begin
        env.wait_cycles($urandom_range(40, 5));
        release_line(cap, limited_line[k]);
      end
      env.drain();
      foreach (limited_held[k]) completed_okay(limited_held[k], "held request of a limited class");
      foreach (limited_wait[k]) completed_okay(limited_wait[k], "limit request");
      completed_okay(extra_held, "held request of class E");
      completed_okay(extra_new, "new limit request of class E");
      completed_okay(owner_new, "new request of class B");

      // W2's effect, read back alone
      req = post_read(further_id(), line, further);
      env.wait_done(req);
      expect_line(req, line, "L after W2");

      waits = 0;
      foreach (env.trace_log[i])
        if (env.trace_log[i].kind == LOOKUP_WAIT && env.trace_log[i].cycle >= since) waits++;
      env.note($sformatf(
               "%0d waits traced, lookups of L completed in cycles R1 %0d R2 %0d W2 %0d",
               waits,
               r1_at,
               r2_at,
               w2_at
               ));
      finish_idle();
    endtask
  endclass

endpackage
