// Directed top-level tests for the review hazards and the corner cases

package atc_tb_directed_pkg;
  import atc_ref_pkg::*;
  import atc_tb_pkg::*;
  import atc_tb_tests_pkg::*;

  class atc_directed_tests extends atc_tests;
    // Expected lines, for sequences whose write order is fixed
    atc_ref_memory shadow;

    // Downstream write-backs per line address
    longint wb_accept_cycle[bit [47:0]];
    longint wb_b_cycle[bit [47:0]];
    int wb_count[bit [47:0]];
    int fetch_peak;
    int wb_peak;

    bit used_set[int];
    bit used_line[bit [47:0]];

    function new(atc_env env);
      super.new(env);
      shadow = new();
      fetch_peak = 0;
      wb_peak = 0;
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
        "rv1_single_id_quota": test_rv1_single_id_quota();
        "rv2_partial_burst": test_rv2_partial_burst();
        "rv3_bank_writes": test_rv3_bank_writes();
        "corner_pending": test_corner_pending();
        "corner_hit_fill": test_corner_hit_fill();
        "corner_wbb_read": test_corner_wbb_read();
        "corner_zero_mask": test_corner_zero_mask();
        "corner_reset_busy": test_corner_reset_busy();
        "second_review_wbb_pair": test_second_review_wbb_pair();
        "second_review_partial3": test_second_review_partial3();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // Helpers

    task begin_test();
      env.keep_trace = 1;
      start(1);
      fork
        monitor_memory();
      join_none
    endtask

    // Sampled on the falling edge, after the memory model has stepped
    task monitor_memory();
      bit busy[16];
      bit [47:0] addr[16];
      foreach (busy[i]) busy[i] = 0;
      forever begin
        @(negedge env.vif.clk);
        if (env.memory.fetch_outstanding > fetch_peak) fetch_peak = env.memory.fetch_outstanding;
        if (env.memory.wb_outstanding > wb_peak) wb_peak = env.memory.wb_outstanding;
        for (int i = 0; i < 16; i++) begin
          if (!busy[i] && env.memory.wb_busy[i]) begin
            wb_accept_cycle[env.memory.wb_addr[i]] = env.cycle;
            if (wb_count.exists(env.memory.wb_addr[i])) wb_count[env.memory.wb_addr[i]]++;
            else wb_count[env.memory.wb_addr[i]] = 1;
          end
          if (busy[i] && !env.memory.wb_busy[i] && env.vif.rst_n) wb_b_cycle[addr[i]] = env.cycle;
          busy[i] = env.memory.wb_busy[i];
          addr[i] = env.memory.wb_addr[i];
        end
      end
    endtask

    function int fresh_set(int bank = -1);
      int set = 0;
      for (int tries = 0; tries < 10000; tries++) begin
        set = $urandom_range(sets - 1);
        if (bank >= 0) set = (set & ~3) | bank;
        if (!used_set.exists(set)) break;
      end
      used_set[set] = 1;
      return set;
    endfunction

    function bit in_set(bit [38:0] laddr, int set);
      return (laddr & 39'(sets - 1)) == 39'(set);
    endfunction

    function bit [47:0] fresh_line(int set);
      bit [47:0] line;
      do line = line_addr(set, random_tag()); while (used_line.exists(line));
      used_line[line] = 1;
      return line;
    endfunction

    function void distinct_ids(int count, ref bit [7:0] ids[$]);
      bit taken[bit [7:0]];
      ids.delete();
      while (ids.size() < count) begin
        bit [7:0] id = random_id();
        if (!taken.exists(id)) begin
          taken[id] = 1;
          ids.push_back(id);
        end
      end
    endfunction

    function int other_class(int cls);
      return (cls + 1 + $urandom_range(14)) % 16;
    endfunction

    // A mask of exactly count ways
    function bit [15:0] some_ways(int count);
      bit [15:0] mask = 0;
      while ($countones(mask) < count) mask[$urandom_range(15)] = 1;
      return mask;
    endfunction

    // Disjoint nonzero strobes, some bytes left to nobody
    function void split_strobes(int count, ref bit [63:0] strobes[$]);
      int order[64];
      strobes.delete();
      repeat (count) strobes.push_back(0);
      foreach (order[i]) order[i] = i;
      for (int i = 63; i > 0; i--) begin
        int j = $urandom_range(i);
        int keep = order[i];
        order[i] = order[j];
        order[j] = keep;
      end
      for (int i = 0; i < 64; i++) begin
        int owner = i < count ? i : $urandom_range(count);
        if (owner < count) strobes[owner][order[i]] = 1;
      end
    endfunction

    function atc_req post_write(bit [7:0] id, bit [47:0] line, int cls, bit [511:0] data,
                                bit [63:0] strb);
      atc_req req = make_write(id, any_offset(line), cls, data, strb);
      env.send(req);
      shadow.merge_line(line[47:6], data, strb);
      return req;
    endfunction

    function atc_req post_read(bit [7:0] id, bit [47:0] line, int cls);
      atc_req req = make_read(id, any_offset(line), cls);
      env.send(req);
      return req;
    endfunction

    function bit completed_okay(atc_req req, string what);
      if (!req.done) begin
        env.error($sformatf("%s: %s never completed", what, req.describe()));
        return 0;
      end
      if (req.last_resp() != AXI_OKAY) begin
        env.error($sformatf("%s: %s answered %0d", what, req.describe(), req.last_resp()));
        return 0;
      end
      return 1;
    endfunction

    // Every byte must hold its value in first or in second
    function void expect_bytes(atc_req req, bit [511:0] first, bit [511:0] second, string what);
      int wrong = 0;
      int first_wrong = -1;
      if (!completed_okay(req, what) || req.is_write) return;
      for (int i = 0; i < 64; i++)
      if (req.rdata[0][8*i+:8] != first[8*i+:8] && req.rdata[0][8*i+:8] != second[8*i+:8]) begin
        wrong++;
        if (first_wrong < 0) first_wrong = i;
      end
      if (wrong != 0)
        env.error($sformatf(
                  "%s: %s returned %0d wrong bytes, first byte %0d is %02h, expected %02h",
                  what,
                  req.describe(),
                  wrong,
                  first_wrong,
                  req.rdata[0][8*first_wrong+:8],
                  first[8*first_wrong+:8]
                  ));
    endfunction

    function void expect_line(atc_req req, bit [47:0] line, string what);
      bit [511:0] expected = shadow.get_line(line[47:6]);
      expect_bytes(req, expected, expected, what);
    endfunction

    task wait_all(atc_req reqs[$]);
      foreach (reqs[i]) env.wait_done(reqs[i]);
    endtask

    task wait_memory_quiet();
      while (!env.memory.quiet()) env.wait_cycles(1);
    endtask

    // Completed lookups (kind other than wait) of one line and operation
    function void lookups_of(bit [47:0] line, int op, longint since, ref trace_event_t found[$]);
      found.delete();
      foreach (env.trace_log[i])
      if (env.trace_log[i].cycle >= since && env.trace_log[i].laddr == line[47:9] &&
            env.trace_log[i].op == op && env.trace_log[i].kind != LOOKUP_WAIT)
        found.push_back(env.trace_log[i]);
    endfunction

    function int waits_of(bit [47:0] line, longint since);
      int count = 0;
      foreach (env.trace_log[i])
      if (env.trace_log[i].cycle >= since && env.trace_log[i].laddr == line[47:9] &&
            env.trace_log[i].kind == LOOKUP_WAIT)
        count++;
      return count;
    endfunction

    task wait_lookups(bit [47:0] line, int op, longint since, int count, int limit,
                      ref trace_event_t found[$]);
      for (int i = 0; i < limit; i++) begin
        lookups_of(line, op, since, found);
        if (found.size() >= count) return;
        env.wait_cycles(1);
      end
    endtask

    function string kind_name(int kind);
      case (kind)
        LOOKUP_HIT: return "hit";
        LOOKUP_ALLOCATE: return "allocate";
        LOOKUP_MERGE: return "merge";
        LOOKUP_FULL_WRITE: return "full write";
        LOOKUP_BYPASS: return "bypass";
        LOOKUP_WAIT: return "wait";
        LOOKUP_INSTALL: return "install";
        default: return $sformatf("kind %0d", kind);
      endcase
    endfunction

    // The first completed lookup of a line must be of the given kind
    task expect_kind(bit [47:0] line, int op, longint since, int kind, string what);
      trace_event_t found[$];
      wait_lookups(line, op, since, 1, 2000, found);
      if (found.size() == 0)
        env.error($sformatf("%s: no lookup of line %010h traced", what, line[47:9]));
      else if (found[0].kind != kind)
        env.error($sformatf(
                  "%s: lookup of line %010h was %s, expected %s",
                  what,
                  line[47:9],
                  kind_name(
                      found[0].kind
                  ),
                  kind_name(
                      kind
                  )
                  ));
    endtask

    // Counter registers against the scoreboard, with the slice idle
    task finish_idle();
      bit [31:0] value[4];
      env.drain();
      wait_memory_quiet();
      wait_idle(500);
      for (int c = 0; c < 16; c++) begin
        for (int k = 0; k < 4; k++) env.reg_read(REG_COUNTERS + 12'(16 * c + 4 * k), value[k]);
        env.sb.check_counters(c, value[0], value[1], value[2], value[3]);
      end
    endtask

    // ------------------------------------------------------------------
    // Design review row 1: single-ID reads, MSHR maximum 4, write-back cap full

    task test_rv1_single_id_quota();
      int rounds = arg("ROUNDS", 4);
      int stall = arg("STALL", 800);
      int cls;
      bit [7:0] id;
      bit [47:0] resident[$];
      int blocked_rounds = 0;
      begin_test();
      cls = $urandom_range(15);
      id  = random_id();
      env.set_way_mask(cls, some_ways(2));
      env.reg_write(REG_MSHR_QUOTA + 12'(4 * cls), 32'h0000_0401);
      env.reg_write(REG_WB_CAP, 2);
      env.wait_cycles(12);

      for (int round = 0; round < rounds; round++) begin
        int dirty_sets[3];
        bit [47:0] lines[$];
        bit [47:0] younger[$];
        atc_req writes[$];
        atc_req reads[$];
        longint stall_start;
        int done_in_stall = 0;
        int younger_installs = 0;
        trace_event_t found[$];

        // Both eligible ways dirty in three sets
        foreach (dirty_sets[i]) begin
          dirty_sets[i] = fresh_set();
          repeat (2)
          writes.push_back(post_write(random_id(), fresh_line(dirty_sets[i]), cls, random_line(), '1
                           ));
        end
        wait_all(writes);
        wait_memory_quiet();

        // The three oldest reads need dirty victims, the younger ones do not
        foreach (dirty_sets[i]) lines.push_back(fresh_line(dirty_sets[i]));
        for (int i = 0; i < 6; i++) begin
          younger.push_back(fresh_line(fresh_set()));
          resident.push_back(younger[i]);
        end
        for (int i = 0; i < 3 && round != 0; i++)
        younger.push_back(resident[$urandom_range(resident.size()-7)]);
        for (int i = younger.size() - 1; i > 0; i--) begin
          int j = $urandom_range(i);
          bit [47:0] keep = younger[i];
          younger[i] = younger[j];
          younger[j] = keep;
        end
        foreach (younger[i]) lines.push_back(younger[i]);

        env.memory.b_stall = 1;
        stall_start = env.cycle;
        foreach (lines[i]) reads.push_back(post_read(id, lines[i], cls));
        env.wait_cycles(stall);

        foreach (reads[i]) if (reads[i].done) done_in_stall++;
        foreach (younger[i]) begin
          lookups_of(younger[i], TRACE_FILL, stall_start, found);
          foreach (found[k]) if (found[k].kind == LOOKUP_INSTALL) younger_installs++;
        end
        if (reads[2].done)
          env.error($sformatf(
                    "round %0d: read with a dirty victim completed while the class's write-backs had no B",
                    round
                    ));
        else blocked_rounds++;
        // The waiting read claims an MSHR as well as a buffer entry, so no
        // younger miss of its class may allocate before it
        if (younger_installs != 0)
          env.error($sformatf(
                    "round %0d: %0d younger lines installed while the oldest read claimed an MSHR",
                    round,
                    younger_installs
                    ));
        if (env.memory.wb_outstanding != 2)
          env.error($sformatf(
                    "round %0d: %0d write-backs open during the stall, expected the cap of 2",
                    round,
                    env.memory.wb_outstanding
                    ));
        env.note($sformatf(
                 "round %0d: %0d of %0d reads done and %0d younger lines installed while B was held",
                 round,
                 done_in_stall,
                 reads.size(),
                 younger_installs
                 ));

        env.memory.b_stall = 0;
        env.progress();
        wait_all(reads);
        foreach (reads[i])
        expect_line(reads[i], lines[i], $sformatf("round %0d read %0d", round, i));
      end

      finish_idle();
      env.note($sformatf("at most %0d fetches and %0d write-backs open", fetch_peak, wb_peak));
      if (fetch_peak > 4)
        env.error($sformatf("%0d fetches open for a class with MAX 4", fetch_peak));
      if (fetch_peak < 4)
        env.error($sformatf("only %0d fetches open, the quota was never full", fetch_peak));
      if (wb_peak > 2) env.error($sformatf("%0d write-backs open with WB_CAP 2", wb_peak));
      if (blocked_rounds == 0) env.error("no read ever waited for a write-back buffer entry");
    endtask

    // ------------------------------------------------------------------
    // Design review row 2: partial-write hits to one line back to back

    task test_rv2_partial_burst();
      int iterations = arg("OPS", 40);
      int distance_seen[4] = '{0, 0, 0, 0};
      int victim_seen[4] = '{0, 0, 0, 0};
      int single;
      int way;
      begin_test();

      for (int it = 0; it < iterations; it++) begin
        int cls = $urandom_range(15);
        bit [47:0] line = fresh_line($urandom_range(sets - 1));
        int count = $urandom_range(4, 2);
        bit spread = $urandom_range(1);
        bit [63:0] strobes[$];
        bit [7:0] ids[$];
        atc_req writes[$];
        atc_req req;
        atc_req behind;
        longint since;
        trace_event_t found[$];

        if ($urandom_range(1)) req = post_write(random_id(), line, cls, random_line(), '1);
        else req = post_read(random_id(), line, cls);
        env.wait_done(req);
        expect_line(req, line, "line made resident");

        split_strobes(count, strobes);
        distinct_ids(count, ids);
        since = env.cycle;
        for (int i = 0; i < count; i++) begin
          if (i != 0 && spread) env.wait_cycles($urandom_range(3, 1));
          writes.push_back(post_write(ids[i], line, $urandom_range(15), random_line(), strobes[i]));
        end
        behind = post_read(random_id(), line, cls);
        wait_all(writes);
        env.wait_done(behind);
        completed_okay(behind, "read right behind the writes");
        foreach (writes[i]) completed_okay(writes[i], "partial write");
        req = post_read(random_id(), line, $urandom_range(15));
        env.wait_done(req);
        expect_line(req, line, "read after the partial writes");

        lookups_of(line, TRACE_WRITE, since, found);
        if (found.size() != count)
          env.error($sformatf("%0d write lookups traced for %0d writes", found.size(), count));
        foreach (found[i]) begin
          if (found[i].kind != LOOKUP_HIT)
            env.error($sformatf("partial write to a resident line was %s", kind_name(found[i].kind)
                      ));
          if (i != 0 && found[i].cycle - found[i-1].cycle <= 3)
            distance_seen[found[i].cycle-found[i-1].cycle]++;
        end
      end
      for (int d = 1; d <= 3; d++) begin
        env.note($sformatf("partial-write hits %0d cycles apart: %0d", d, distance_seen[d]));
        if (distance_seen[d] == 0)
          env.error($sformatf("no two partial-write hits to one line were %0d cycles apart", d));
      end

      // One-way class: partial writes, then a miss that evicts the line
      single = $urandom_range(15);
      way = $urandom_range(15);
      env.set_way_mask(single, 16'h1 << way);
      env.wait_cycles(12);
      for (int it = 0; it < iterations / 2; it++) begin
        int set = $urandom_range(sets - 1);
        bit [47:0] line = fresh_line(set);
        bit [47:0] other = fresh_line(set);
        int count = $urandom_range(3, 1);
        bit [63:0] strobes[$];
        bit [7:0] ids[$];
        atc_req burst[$];
        atc_req req;
        longint since;
        trace_event_t found[$];
        trace_event_t evictor[$];

        req = post_read(random_id(), line, single);
        env.wait_done(req);
        expect_line(req, line, "line read into the single way");

        split_strobes(count, strobes);
        distinct_ids(count, ids);
        since = env.cycle;
        for (int i = 0; i < count; i++) begin
          if (i != 0 && $urandom_range(1)) env.wait_cycles($urandom_range(2, 1));
          burst.push_back(post_write(ids[i], line, single, random_line(), strobes[i]));
        end
        if ($urandom_range(1)) env.wait_cycles($urandom_range(2, 1));
        burst.push_back(
            post_write(
            random_id(), other, single, random_line(), $urandom_range(1) ? '1 : partial_strobe()));
        wait_all(burst);
        foreach (burst[i]) completed_okay(burst[i], "partial or evicting write");
        wait_memory_quiet();

        lookups_of(line, TRACE_WRITE, since, found);
        lookups_of(other, TRACE_WRITE, since, evictor);
        if (evictor.size() == 0 || evictor[0].kind == LOOKUP_HIT ||
            evictor[0].kind == LOOKUP_BYPASS || !evictor[0].evict ||
            !evictor[0].evict_dirty || evictor[0].evict_laddr != line[47:9])
          env.error($sformatf(
                    "write of %010h in the single way did not evict %010h dirty (%0d lookups, first %s evict %0d/%0d %010h)",
                    other[47:9],
                    line[47:9],
                    evictor.size(),
                    evictor.size() != 0 ? kind_name(
                        evictor[0].kind
                    ) : "none",
                    evictor.size() != 0 ? evictor[0].evict : 0,
                    evictor.size() != 0 ? evictor[0].evict_dirty : 0,
                    evictor.size() != 0 ? evictor[0].evict_laddr : 0
                    ));
        else if (found.size() != 0 && evictor[0].cycle - found[found.size()-1].cycle <= 3)
          victim_seen[evictor[0].cycle-found[found.size()-1].cycle]++;

        req = post_read(random_id(), line, single);
        env.wait_done(req);
        expect_line(req, line, "evicted line read back");
      end
      for (int d = 1; d <= 3; d++)
        env.note($sformatf(
                 "eviction %0d cycles behind the last partial write: %0d", d, victim_seen[d]));
      if (victim_seen[1] == 0) env.error("no eviction came one cycle behind a partial write");
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // Design review row 3: partial-write hits to one bank back to back

    task test_rv3_bank_writes();
      int ops = arg("OPS", 2000);
      int bank;
      bit [47:0] lines[$];
      bit [7:0] line_id[$];
      atc_req reqs[$];
      longint since;
      int write_lookups = 0;
      int longest = 0;
      int run_length = 0;
      longint previous = -10;
      longint hit_cycles[$];
      int densest = 0;
      begin_test();
      bank = $urandom_range(3);

      // Four resident lines in each of eight sets of one bank
      for (int s = 0; s < 8; s++) begin
        int set = fresh_set(bank);
        for (int t = 0; t < 4; t++) begin
          lines.push_back(fresh_line(set));
          line_id.push_back(8'(lines.size()));
        end
      end
      foreach (lines[i])
        reqs.push_back(post_write(random_id(), lines[i], $urandom_range(15), random_line(), '1));
      wait_all(reqs);
      reqs.delete();
      env.wait_cycles(20);

      // Writes to one line share an ID, so they apply in order
      since = env.cycle;
      for (int i = 0; i < ops; i++) begin
        int k = $urandom_range(lines.size() - 1);
        env.wait_outstanding_below(40);
        if ($urandom_range(99) < 80)
          reqs.push_back(post_write(
                         line_id[k], lines[k], $urandom_range(15), random_line(), partial_strobe()
                         ));
        else reqs.push_back(post_read(random_id(), lines[k], $urandom_range(15)));
      end
      env.drain();
      foreach (reqs[i]) completed_okay(reqs[i], "bank stream");

      foreach (lines[i]) begin
        atc_req req = post_read(random_id(), lines[i], $urandom_range(15));
        env.wait_done(req);
        expect_line(req, lines[i], "bank line read back");
      end

      foreach (env.trace_log[i]) begin
        trace_event_t seen = env.trace_log[i];
        if (seen.cycle < since || seen.op != TRACE_WRITE || seen.kind == LOOKUP_WAIT) continue;
        write_lookups++;
        if (seen.kind != LOOKUP_HIT)
          env.error($sformatf(
                    "partial write to resident line %010h was %s", seen.laddr, kind_name(seen.kind)
                    ));
        if (seen.laddr[1:0] != 2'(bank))
          env.error($sformatf("write lookup of %010h outside bank %0d", seen.laddr, bank));
        run_length = seen.cycle == previous + 1 ? run_length + 1 : 1;
        previous   = seen.cycle;
        if (run_length > longest) longest = run_length;
        hit_cycles.push_back(seen.cycle);
      end
      for (int first = 0, last = 0; last < hit_cycles.size(); last++) begin
        while (hit_cycles[last] - hit_cycles[first] >= 16) first++;
        if (last - first + 1 > densest) densest = last - first + 1;
      end
      env.note($sformatf(
               "%0d partial-write hits to bank %0d, longest back-to-back run %0d, at most %0d in 16 cycles",
               write_lookups,
               bank,
               longest,
               densest
               ));
      if (longest < arg("RUN", 4) || densest < arg("DENSITY", 8))
        env.error($sformatf(
                  "partial-write hits to the bank too sparse: longest run %0d, %0d in 16 cycles",
                  longest,
                  densest
                  ));
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // Every eligible way pending, then a hit after the fill

    task test_corner_pending();
      int rounds = arg("ROUNDS", 6);
      begin_test();
      for (int round = 0; round < rounds; round++) begin
        int ways = 1 + round % 2;
        int cls = $urandom_range(15);
        int set = fresh_set();
        bit [47:0] pending_lines[$];
        bit [47:0] extra_read = fresh_line(set);
        bit [47:0] extra_write = fresh_line(set);
        atc_req reqs[$];
        atc_req merged;
        atc_req bypass_read;
        atc_req bypass_write;
        atc_req req;
        longint since;
        longint late_lookup = 0;
        trace_event_t found[$];

        env.set_way_mask(cls, some_ways(ways));
        env.wait_cycles(12);
        env.memory.fixed_latency = 1;
        env.memory.min_latency = arg("LATENCY", 300);

        since = env.cycle;
        for (int i = 0; i < ways; i++) begin
          pending_lines.push_back(fresh_line(set));
          reqs.push_back(post_read(random_id(), pending_lines[i], cls));
        end
        foreach (pending_lines[i])
        expect_kind(pending_lines[i], TRACE_READ, since, LOOKUP_ALLOCATE, "miss to a free way");

        // Every eligible way is now reserved
        merged = post_read(random_id(), pending_lines[0], cls);
        bypass_read = post_read(random_id(), extra_read, cls);
        bypass_write = post_write(random_id(), extra_write, cls, random_line(), partial_strobe());
        wait_lookups(pending_lines[0], TRACE_READ, since, 2, 2000, found);
        if (found.size() < 2) env.error("second read of a pending line was not traced");
        else if (found[1].kind != LOOKUP_MERGE)
          env.error($sformatf(
                    "read of a pending line was %s, expected merge", kind_name(found[1].kind)));
        expect_kind(extra_read, TRACE_READ, since, LOOKUP_BYPASS, "read miss, all ways pending");
        expect_kind(extra_write, TRACE_WRITE, since, LOOKUP_BYPASS, "write miss, all ways pending");
        lookups_of(extra_read, TRACE_READ, since, found);
        if (found.size() != 0) late_lookup = found[0].cycle;
        lookups_of(extra_write, TRACE_WRITE, since, found);
        if (found.size() != 0 && found[0].cycle > late_lookup) late_lookup = found[0].cycle;

        reqs.push_back(merged);
        reqs.push_back(bypass_read);
        reqs.push_back(bypass_write);
        wait_all(reqs);
        foreach (pending_lines[i]) begin
          lookups_of(pending_lines[i], TRACE_FILL, since, found);
          if (found.size() == 0 || found[0].kind != LOOKUP_INSTALL)
            env.error($sformatf("no install traced for %010h", pending_lines[i][47:9]));
          else if (found[0].cycle <= late_lookup)
            env.error($sformatf(
                      "%010h was installed before the bypassed lookups, so its way was not pending",
                      pending_lines[i][47:9]
                      ));
        end
        foreach (pending_lines[i]) expect_line(reqs[i], pending_lines[i], "filled read");
        expect_line(merged, pending_lines[0], "merged read");
        expect_line(bypass_read, extra_read, "bypassed read");
        completed_okay(bypass_write, "bypassed write");

        // After the fills the ways are free again
        env.memory.fixed_latency = 0;
        env.memory.min_latency   = 20;
        wait_memory_quiet();
        env.wait_cycles(40);
        since = env.cycle;
        req   = post_read(random_id(), pending_lines[ways-1], cls);
        env.wait_done(req);
        expect_line(req, pending_lines[ways-1], "read after the fill");
        expect_kind(pending_lines[ways-1], TRACE_READ, since, LOOKUP_HIT, "read after the fill");
        req = post_read(random_id(), extra_read, cls);
        env.wait_done(req);
        expect_line(req, extra_read, "bypassed line read again");
        expect_kind(extra_read, TRACE_READ, since, LOOKUP_ALLOCATE, "bypassed line read again");
        req = post_read(random_id(), extra_write, cls);
        env.wait_done(req);
        expect_line(req, extra_write, "bypass-written line read back");
      end
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // A hit and a fill's install to one set in consecutive cycles

    task test_corner_hit_fill();
      int iterations = arg("OPS", 60);
      int set;
      int owner;
      int filler;
      bit [15:0] owner_mask;
      bit [47:0] owned[$];
      bit [7:0] owned_id[$];
      bit [47:0] filled[$];
      atc_req reqs[$];
      bit hit_cycle[longint];
      int leading = 0;
      int trailing = 0;
      int installs = 0;
      begin_test();
      set = fresh_set();
      owner = $urandom_range(15);
      filler = other_class(owner);
      owner_mask = some_ways(8);
      env.set_way_mask(owner, owner_mask);
      env.set_way_mask(filler, ~owner_mask);
      env.wait_cycles(12);

      // The owner's lines stay resident, the filler misses in its own ways
      for (int i = 0; i < 8; i++) begin
        atc_req req;
        owned.push_back(fresh_line(set));
        owned_id.push_back(8'(i + 1));
        req = post_write(owned_id[i], owned[i], owner, random_line(), '1);
        env.wait_done(req);
      end
      env.memory.min_latency = 20;
      env.memory.max_latency = 60;

      for (int it = 0; it < iterations; it++) begin
        bit [47:0] line = fresh_line(set);
        int window = $urandom_range(140, 60);
        int again = $urandom_range(window - 1);
        int density = $urandom_range(90, 40);
        filled.push_back(line);
        reqs.push_back(post_read(random_id(), line, filler));
        for (int c = 0; c < window; c++) begin
          if (c == again) reqs.push_back(post_read(random_id(), line, filler));
          if ($urandom_range(99) < density) begin
            int k = $urandom_range(7);
            if ($urandom_range(99) < 70)
              reqs.push_back(post_read(random_id(), owned[k], $urandom_range(15)));
            else
              reqs.push_back(
                  post_write(
                  owned_id[k], owned[k], $urandom_range(15), random_line(), partial_strobe()));
          end
          env.wait_cycles(1);
        end
      end
      env.drain();
      foreach (reqs[i]) completed_okay(reqs[i], "hit and fill traffic");
      wait_memory_quiet();
      foreach (owned[i]) begin
        atc_req req = post_read(random_id(), owned[i], $urandom_range(15));
        env.wait_done(req);
        expect_line(req, owned[i], "owner line read back");
      end
      foreach (filled[i]) begin
        atc_req req = post_read(random_id(), filled[i], filler);
        env.wait_done(req);
        expect_line(req, filled[i], "filled line read back");
      end

      foreach (env.trace_log[i])
        if ((env.trace_log[i].op == TRACE_READ || env.trace_log[i].op == TRACE_WRITE) &&
            env.trace_log[i].kind == LOOKUP_HIT && in_set(
                env.trace_log[i].laddr, set
            ))
          hit_cycle[env.trace_log[i].cycle] = 1;
      foreach (env.trace_log[i])
        if (env.trace_log[i].op == TRACE_FILL && env.trace_log[i].kind == LOOKUP_INSTALL && in_set(
                env.trace_log[i].laddr, set
            )) begin
          installs++;
          if (hit_cycle.exists(env.trace_log[i].cycle - 1)) leading++;
          if (hit_cycle.exists(env.trace_log[i].cycle + 1)) trailing++;
        end
      env.note($sformatf(
               "%0d installs, %0d right after a hit to the set and %0d right before one",
               installs,
               leading,
               trailing
               ));
      if (leading == 0 || trailing == 0 || leading + trailing < iterations / 3)
        env.error("too few installs next to a hit in the same set");
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // Reads of a dirty line in the write-back buffer while memory holds B

    task test_corner_wbb_read();
      int rounds = arg("ROUNDS", 4);
      int stall = arg("STALL", 600);
      int single;
      int poller;
      int waits = 0;
      begin_test();
      single = $urandom_range(15);
      poller = other_class(single);
      env.set_way_mask(single, some_ways(1));
      env.wait_cycles(12);

      for (int round = 0; round < rounds; round++) begin
        int set = fresh_set();
        bit [47:0] line = fresh_line(set);
        bit [47:0] other = fresh_line(set);
        bit [511:0] prior;
        bit [511:0] after;
        atc_req req;
        atc_req evictor;
        atc_req late_write;
        atc_req polls[$];
        longint since;
        int write_backs;
        int fetches;

        // Dirty line in the single way
        if ($urandom_range(1)) begin
          req = post_write(random_id(), line, single, random_line(), '1);
        end else begin
          req = post_read(random_id(), line, single);
          env.wait_done(req);
          req = post_write(random_id(), line, single, random_line(), partial_strobe());
        end
        env.wait_done(req);
        completed_okay(req, "write of the line to evict");
        wait_memory_quiet();
        prior = shadow.get_line(line[47:6]);
        write_backs = wb_count.exists(line) ? wb_count[line] : 0;

        env.memory.b_stall = 1;
        since = env.cycle;
        evictor = post_read(random_id(), other, single);
        for (int i = 0; i < 500 && !(wb_count.exists(line) && wb_count[line] > write_backs); i++)
        env.wait_cycles(1);
        if (!wb_count.exists(line) || wb_count[line] == write_backs) begin
          env.error($sformatf("round %0d: dirty line %010h was not written back", round, line[47:9]
                    ));
          env.memory.b_stall = 0;
          continue;
        end

        // Poll the line, with one partial write among the polls. The buffer
        // entry holds the whole line, so it is copied and nothing waits for B.
        late_write = null;
        fetches = env.memory.fetch_count.exists(line) ? env.memory.fetch_count[line] : 0;
        for (int i = 0; i < 20; i++) begin
          if (i == 10)
            late_write = post_write(random_id(), line, poller, random_line(), partial_strobe());
          polls.push_back(post_read(random_id(), line, i % 3 == 0 ? single : poller));
          env.wait_cycles($urandom_range(25, 5));
        end
        after = shadow.get_line(line[47:6]);
        while (env.cycle < wb_accept_cycle[line] + stall && (in_flight_of(
            polls
        ) != 0 || !late_write.done))
        env.wait_cycles(1);

        foreach (polls[i])
        if (!polls[i].done)
          env.error($sformatf(
                    "round %0d: poll %0d of %010h still waits %0d cycles after its write-back",
                    round,
                    i,
                    line[47:9],
                    stall
                    ));
        if (!late_write.done)
          env.error($sformatf(
                    "round %0d: write to %010h still waits %0d cycles after its write-back",
                    round,
                    line[47:9],
                    stall
                    ));
        if (env.memory.fetch_count.exists(line) && env.memory.fetch_count[line] != fetches)
          env.error($sformatf(
                    "round %0d: %010h fetched while its write-back had no B", round, line[47:9]));
        if (env.memory.wb_outstanding == 0)
          env.error($sformatf("round %0d: no write-back open during the polls", round));

        env.memory.b_stall = 0;
        env.progress();
        wait_all(polls);
        env.wait_done(late_write);
        env.wait_done(evictor);
        foreach (polls[i])
        expect_bytes(polls[i], prior, after, $sformatf("round %0d poll %0d", round, i));
        completed_okay(late_write, "write to the buffered line");
        expect_line(evictor, other, "evicting read");
        req = post_read(random_id(), line, poller);
        env.wait_done(req);
        expect_line(req, line, "line read after every B");
        waits += waits_of(line, since);
      end
      env.note($sformatf("%0d lookups of buffered lines traced as waits", waits));
      finish_idle();
    endtask

    function int in_flight_of(atc_req reqs[$]);
      int count = 0;
      foreach (reqs[i]) if (!reqs[i].done && !reqs[i].abandoned) count++;
      return count;
    endfunction

    // ------------------------------------------------------------------
    // Zero way mask: every miss bypasses, exact against the model

    task exact_held_write(bit [47:0] line, int cls, bit [511:0] data, bit [63:0] strb);
      atc_req req = make_write(random_id(), any_offset(line), cls, data, strb);
      int sent;

      // A line still in the write-back buffer would hold the write back until B
      wait_memory_quiet();
      sent = wb_count.exists(line) ? wb_count[line] : 0;
      env.memory.b_stall = 1;
      env.send(req);
      for (int i = 0; i < 400 && !(wb_count.exists(line) && wb_count[line] > sent); i++)
        env.wait_cycles(1);
      if (!wb_count.exists(line) || wb_count[line] == sent)
        env.error($sformatf("bypassed %s was not sent to memory", req.describe()));
      env.wait_cycles($urandom_range(60, 20));
      if (req.done) env.error($sformatf("B of bypassed %s before memory's B", req.describe()));
      env.memory.b_stall = 0;
      env.progress();
      env.wait_done(req);
      if (!wb_b_cycle.exists(line) || req.done_cycle <= wb_b_cycle[line])
        env.error($sformatf(
                  "B of bypassed %s in cycle %0d, memory's B in cycle %0d",
                  req.describe(),
                  req.done_cycle,
                  wb_b_cycle.exists(
                      line
                  ) ? wb_b_cycle[line] : -1
                  ));
      if (env.exact_queue.size() != 0) begin
        env.error($sformatf("response to %s before its lookup", req.describe()));
        env.exact_queue.delete();
      end
      if (req.last_resp() != AXI_OKAY)
        env.error($sformatf("%s answered %0d", req.describe(), req.last_resp()));
    endtask

    task test_corner_zero_mask();
      int ops = arg("OPS", 300);
      int zero;
      int normal;
      bit [47:0] lines[$];
      int held = 0;
      begin_test();
      env.exact = 1;
      zero = $urandom_range(15);
      normal = other_class(zero);
      env.set_way_mask(zero, 0);
      env.set_way_mask(normal, some_ways($urandom_range(16, 1)));
      env.wait_cycles(12);
      for (int s = 0; s < 2; s++) begin
        int set = fresh_set();
        for (int t = 0; t < 10; t++) lines.push_back(fresh_line(set));
      end

      for (int i = 0; i < ops; i++) begin
        atc_req req;
        int cls = $urandom_range(99) < 70 ? zero : normal;
        bit [47:0] line = lines[$urandom_range(lines.size()-1)];
        int pick = $urandom_range(99);
        bit [63:0] strb = pick < 80 ? partial_strobe() : '1;
        if (pick < 45) exact_op(0, any_offset(line), cls, 0, 0, req);
        else if (cls == zero && env.model.way_of(line) < 0) begin
          exact_held_write(line, cls, random_line(), strb);
          held++;
        end else exact_op(1, any_offset(line), cls, random_line(), strb, req);
      end

      env.note($sformatf(
               "class %0d: %0d lookups, %0d bypasses predicted, %0d writes held at memory",
               zero,
               env.trace_done[zero],
               env.expected_bypass[zero],
               held
               ));
      if (env.expected_bypass[zero] < ops / 8 || held < 10)
        env.error("too few bypasses for the zero-mask class");
      if (env.trace_bypass[zero] != env.expected_bypass[zero])
        env.error(
            $sformatf(
            "%0d bypasses traced, %0d predicted", env.trace_bypass[zero], env.expected_bypass[zero]
            ));
      wait_memory_quiet();
      wait_idle(500);
      check_counters(1);
    endtask

    // ------------------------------------------------------------------
    // Reset with all 32 MSHRs busy, then exact traffic from the reset model

    task test_corner_reset_busy();
      int ops = arg("OPS", 300);
      atc_req reqs[$];
      atc_req first;
      atc_req req;
      bit [47:0] dirty[$];
      bit [47:0] line;
      longint last_not_ready;
      longint first_ready;
      int open_fetches;
      begin_test();
      set_traffic(4, 12, 3, 1);

      // Dirty lines that the reset will lose
      foreach (traffic_tags[i])
        if (i < 6) begin
          line = line_addr(traffic_sets[i%4], traffic_tags[i]);
          dirty.push_back(line);
          reqs.push_back(post_write(random_id(), line, traffic_classes[0], random_line(), '1));
        end
      wait_all(reqs);
      reqs.delete();

      // Every class misses, memory answers late
      env.memory.fixed_latency = 1;
      env.memory.min_latency = 3000;
      env.watchdog_limit = 10000;
      for (int i = 0; i < 48; i++)
        reqs.push_back(post_read(random_id(), fresh_line(fresh_set()), i % 16));
      for (int i = 0; i < 2000 && env.memory.fetch_outstanding < 32; i++) env.wait_cycles(1);
      env.wait_cycles($urandom_range(20));
      open_fetches = env.memory.fetch_outstanding;
      if (open_fetches != 32)
        env.error($sformatf("%0d fetches open before the reset, expected 32", open_fetches));
      env.note(
          $sformatf(
          "reset with %0d requests and %0d fetches open", env.requester.outstanding, open_fetches));
      env.reset($urandom_range(16, 1));
      env.memory.fixed_latency = 0;
      env.memory.min_latency = 20;
      env.watchdog_limit = 20000;
      foreach (reqs[i])
        if (reqs[i].done)
          env.error($sformatf("%s completed with memory still holding it", reqs[i].describe()));

      // First request presented during the sweep
      env.exact = 1;
      line = any_offset(dirty[$urandom_range(dirty.size()-1)]);
      first = make_read(random_id(), line, traffic_classes[1]);
      env.send(first);
      env.wait_ready(last_not_ready, first_ready);
      env.wait_done(first);
      if (!first.accepted || first.accept_cycle < last_not_ready)
        env.error($sformatf(
                  "first read accepted in cycle %0d, STATUS.READY clear in cycle %0d",
                  first.accept_cycle,
                  last_not_ready
                  ));
      if (first.last_resp() != AXI_OKAY)
        env.error($sformatf("first read after reset answered %0d", first.last_resp()));
      else if (first.rdata[0] != env.model.line(line))
        env.error($sformatf(
                  "first read after reset returned %0h, expected %0h",
                  first.rdata[0],
                  env.model.line(
                      line
                  )
                  ));

      // Dirty data was lost, so the lines read as memory
      foreach (dirty[i]) exact_op(0, any_offset(dirty[i]), traffic_classes[2], 0, 0, req);
      for (int i = 0; i < ops; i++)
        exact_random_op(traffic_classes[$urandom_range(traffic_classes.size()-1)]);
      wait_memory_quiet();
      wait_idle(500);
      check_counters(1);
    endtask

    // ------------------------------------------------------------------
    // Second review row 1: full and partial write-back entries of one line

    task test_second_review_wbb_pair();
      int rounds = arg("ROUNDS", 9);
      int owner;
      int zero;
      int reader;
      begin_test();
      owner  = $urandom_range(15);
      zero   = other_class(owner);
      reader = other_class(owner);
      while (reader == zero) reader = other_class(owner);
      env.set_way_mask(owner, some_ways(1));
      env.set_way_mask(zero, 0);
      env.wait_cycles(12);

      // Variant 0: dirty eviction, partial write, read. Variant 1: dirty
      // eviction, read, partial write. Variant 2: the line is only in memory,
      // so the partial write bypasses into the buffer, then the read. A read
      // copies a whole newest entry (variant 1), and the zero-mask write
      // behind it then finds the line. A zero-mask write that misses
      // bypasses, and a read waits for the B of a bypassed newest entry
      // (variants 0 and 2).
      for (int round = 0; round < rounds; round++) begin
        int variant = round % 3;
        int set = fresh_set();
        bit [47:0] line = fresh_line(set);
        bit [47:0] other = fresh_line(set);
        bit [511:0] prior;
        bit [511:0] after;
        bit [63:0] strb = partial_strobe();
        int write_backs;
        atc_req req;
        atc_req evictor;
        atc_req partial;
        atc_req early;
        trace_event_t writes_seen[$];
        trace_event_t reads_seen[$];
        longint since;
        longint first_b;

        req = post_write(random_id(), line, owner, random_line(), '1);
        env.wait_done(req);
        if (variant == 2) begin
          evictor = post_read(random_id(), other, owner);
          env.wait_done(evictor);
        end
        wait_memory_quiet();
        prior = shadow.get_line(line[47:6]);
        write_backs = wb_count.exists(line) ? wb_count[line] : 0;

        env.memory.b_stall = 1;
        since = env.cycle;
        if (variant == 2) partial = post_write(random_id(), line, zero, random_line(), strb);
        else evictor = post_read(random_id(), other, owner);
        for (int i = 0; i < 500 && !(wb_count.exists(line) && wb_count[line] > write_backs); i++)
        env.wait_cycles(1);
        if (!wb_count.exists(line) || wb_count[line] == write_backs)
          env.error($sformatf("round %0d: no write-back of line %010h", round, line[47:9]));

        if (variant == 0) begin
          partial = post_write(random_id(), line, zero, random_line(), strb);
          env.wait_cycles($urandom_range(30, 5));
          early = post_read(random_id(), line, reader);
        end else if (variant == 1) begin
          early = post_read(random_id(), line, reader);
          env.wait_cycles($urandom_range(30, 5));
          partial = post_write(random_id(), line, zero, random_line(), strb);
        end else begin
          env.wait_cycles($urandom_range(30, 5));
          early = post_read(random_id(), line, reader);
        end
        after = shadow.get_line(line[47:6]);
        env.wait_cycles(400);
        if (early.done != (variant == 1) || partial.done != (variant == 1))
          env.error($sformatf(
                    "round %0d variant %0d: read done %0d, partial write done %0d while no write-back of the line had B",
                    round,
                    variant,
                    early.done,
                    partial.done
                    ));

        env.memory.b_stall = 0;
        env.progress();
        for (int i = 0; i < 2000 && !(wb_b_cycle.exists(line) && wb_b_cycle[line] > since); i++)
        env.wait_cycles(1);
        first_b = wb_b_cycle.exists(line) ? wb_b_cycle[line] : env.cycle;
        env.wait_done(early);
        env.wait_done(partial);
        if (variant != 2) env.wait_done(evictor);
        wait_memory_quiet();
        completed_okay(partial, "zero-mask partial write");
        expect_bytes(early, prior, after, $sformatf("round %0d read before any B", round));
        if (variant != 1 && early.done && early.done_cycle <= first_b)
          env.error($sformatf(
                    "round %0d: read answered in cycle %0d, first B of the line in %0d",
                    round,
                    early.done_cycle,
                    first_b
                    ));

        // A read behind a bypassed entry completes its lookup only after B
        lookups_of(line, TRACE_WRITE, since, writes_seen);
        lookups_of(line, TRACE_READ, since, reads_seen);
        if (variant != 1 && (writes_seen.size() == 0 || writes_seen[0].kind != LOOKUP_BYPASS))
          env.error($sformatf("round %0d: zero-mask write miss was not a bypass", round));
        if (variant == 1 && (writes_seen.size() == 0 || !(writes_seen[0].kind inside {LOOKUP_HIT,
                                                                                      LOOKUP_MERGE})))
          env.error($sformatf("round %0d: zero-mask write behind a copying read missed", round));
        if (variant == 1 && (reads_seen.size() == 0 || reads_seen[0].kind != LOOKUP_ALLOCATE ||
                             reads_seen[0].cycle >= first_b))
          env.error(
              $sformatf(
              "round %0d: read of a dirty buffered line was not a copying miss before B", round));
        if (variant != 1 && reads_seen.size() != 0 && reads_seen[0].cycle <= first_b)
          env.error($sformatf(
                    "round %0d: read of a buffered line completed its lookup in cycle %0d, B in %0d",
                    round,
                    reads_seen[0].cycle,
                    first_b
                    ));
        env.note($sformatf(
                 "round %0d variant %0d: partial write %s, read %s, %0d write-backs of the line",
                 round,
                 variant,
                 writes_seen.size() != 0 ? kind_name(
                     writes_seen[0].kind
                 ) : "not traced",
                 reads_seen.size() != 0 ? kind_name(
                     reads_seen[0].kind
                 ) : "not traced",
                 wb_count[line] - write_backs
                 ));

        // Both writes have their B now, so every read sees the partial write
        req = post_read(random_id(), line, reader);
        env.wait_done(req);
        expect_line(req, line, "read after both B");
        req = post_read(random_id(), line, owner);
        env.wait_done(req);
        expect_line(req, line, "second read after both B");
      end
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // Second review row 3: partial writes three cycles apart, full behind partial

    task test_second_review_partial3();
      int iterations = arg("OPS", 30);
      int three_apart = 0;
      int full_behind = 0;
      begin_test();
      for (int it = 0; it < iterations; it++) begin
        int cls = $urandom_range(15);
        bit [47:0] line = fresh_line($urandom_range(sets - 1));
        bit [63:0] strobes[$];
        bit [7:0] ids[$];
        bit [511:0] partial_line;
        bit [511:0] full_data;
        atc_req first;
        atc_req second;
        atc_req req;
        longint since;
        trace_event_t found[$];

        req = post_write(random_id(), line, cls, random_line(), '1);
        env.wait_done(req);

        // Two partial writes three cycles apart
        split_strobes(2, strobes);
        distinct_ids(2, ids);
        since = env.cycle;
        first = post_write(ids[0], line, cls, random_line(), strobes[0]);
        env.wait_cycles(three_apart == 0 && it > iterations / 2 ? $urandom_range(4, 2) : 3);
        second = post_write(ids[1], line, $urandom_range(15), random_line(), strobes[1]);
        env.wait_done(first);
        env.wait_done(second);
        completed_okay(first, "first partial write");
        completed_okay(second, "second partial write");
        req = post_read(random_id(), line, cls);
        env.wait_done(req);
        expect_line(req, line, "two partial writes three cycles apart");
        lookups_of(line, TRACE_WRITE, since, found);
        if (found.size() == 2 && found[1].cycle - found[0].cycle == 3) three_apart++;

        // A full write one cycle behind a partial write, different IDs: either order
        since = env.cycle;
        distinct_ids(2, ids);
        first = make_write(ids[0], any_offset(line), cls, random_line(), partial_strobe());
        full_data = random_line();
        second = make_write(ids[1], any_offset(line), $urandom_range(15), full_data, '1);
        env.send(first);
        env.wait_cycles(1);
        env.send(second);
        partial_line = merge(full_data, first.wdata[0], first.wstrb[0]);
        env.wait_done(first);
        env.wait_done(second);
        completed_okay(first, "partial write ahead of a full write");
        completed_okay(second, "full write behind a partial write");
        req = post_read(random_id(), line, cls);
        env.wait_done(req);
        expect_bytes(req, full_data, partial_line, "full write one cycle behind a partial write");
        lookups_of(line, TRACE_WRITE, since, found);
        if (found.size() == 2 && found[1].cycle - found[0].cycle == 1) full_behind++;

        // The same with one ID: acceptance order decides. The full write
        // covers every byte, so the line is known again after it.
        since = env.cycle;
        first = post_write(ids[0], line, cls, random_line(), partial_strobe());
        env.wait_cycles(1);
        second = post_write(ids[0], line, cls, random_line(), '1);
        env.wait_cycles(1);
        req = post_write(ids[0], line, cls, random_line(), partial_strobe());
        env.wait_done(req);
        completed_okay(first, "same-ID partial write");
        completed_okay(second, "same-ID full write");
        completed_okay(req, "same-ID partial write behind a full write");
        req = post_read(random_id(), line, cls);
        env.wait_done(req);
        expect_line(req, line, "same-ID writes");
      end
      env.note($sformatf(
               "partial writes three cycles apart in S3: %0d, full write one cycle behind: %0d",
               three_apart,
               full_behind
               ));
      if (three_apart == 0) env.error("no two partial writes reached S3 three cycles apart");
      if (full_behind == 0) env.error("no full write reached S3 one cycle behind a partial write");
      finish_idle();
    endtask
  endclass

endpackage
