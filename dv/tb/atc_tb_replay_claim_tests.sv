// Tests of the replay queue's claims on two resources and its class share

package atc_tb_replay_claim_pkg;
  import atc_ref_pkg::*;
  import atc_tb_pkg::*;
  import atc_tb_tests_pkg::*;
  import atc_tb_directed_pkg::*;
  import atc_tb_maint_pkg::*;
  import atc_tb_room_pkg::*;
  import atc_tb_error_pkg::*;
  import atc_tb_replay_pkg::*;

  class atc_replay_claim_tests extends atc_replay_tests;
    // Cycles an MSHR or a buffer entry needs beyond memory latency before
    // the next request holds it: downstream address and data beats, the
    // install or the B, and the replay lookup of the waiting request
    localparam int HANDOVER = 50;

    // Slack on the response order of two misses whose resources were taken
    // in order: fetch issue, the two beats, the install slot and the R beat
    localparam int RESPONSE_SLACK = 32;

    localparam int COPY_SETS = 16;
    localparam bit [7:0] CLAIM_ID = 8'h00;
    localparam bit [7:0] WAITER_ID = 8'h10;
    localparam bit [7:0] HIT_ID = 8'h20;

    // Shared with the stream threads
    bit copy_stop;
    bit copy_running[2];
    atc_req copy_open[2][$];
    atc_req copy_by_line[bit [47:0]];
    bit share_stop;
    bit share_running;
    atc_req share_open[$];

    function new(atc_env env);
      super.new(env);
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
        "replay_dual_claim": test_replay_dual_claim();
        "replay_class_share": test_replay_class_share();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // Helpers

    function void prune_open(ref atc_req reqs[$]);
      while (reqs.size() != 0 && (reqs[0].done || reqs[0].abandoned)) void'(reqs.pop_front());
    endfunction

    function int open_count(atc_req reqs[$]);
      int count = 0;
      foreach (reqs[i]) if (!reqs[i].done && !reqs[i].abandoned) count++;
      return count;
    endfunction

    // False when some request is still open after the limit
    task wait_all_within(atc_req reqs[$], int limit, output bit done);
      longint deadline = env.cycle + limit;
      done = 0;
      while (env.cycle < deadline) begin
        if (open_count(reqs) == 0) begin
          done = 1;
          return;
        end
        env.wait_cycles(1);
      end
      done = open_count(reqs) == 0;
    endtask

    // First trace cycle of every line, any kind
    function void first_lookups(ref longint first[bit [38:0]]);
      first.delete();
      foreach (env.trace_log[i])
      if ((env.trace_log[i].op == TRACE_READ || env.trace_log[i].op == TRACE_WRITE) &&
            !first.exists(env.trace_log[i].laddr))
        first[env.trace_log[i].laddr] = env.trace_log[i].cycle;
    endfunction

    // ------------------------------------------------------------------
    // Claims on both resources: a copy loop at MSHR MAX 2 and WB_CAP 1, and
    // reads whose victim is dirty in its midst

    // Source reads (kind 0) evict clean lines, destination full-line writes
    // (kind 1) dirty ones. Every line is new and each kind rotates over its
    // own sets, so no two open requests share a set.
    task copy_stream(int kind, int cls, int sets[$], int depth);
      int count = 0;
      copy_running[kind] = 1;
      while (!copy_stop) begin
        prune_open(copy_open[kind]);
        if (open_count(copy_open[kind]) < depth) begin
          bit [47:0] line = fresh_line(sets[count%sets.size()]);
          atc_req req;
          if (kind == 0) req = post_read(8'(1 + count % 127), line, cls);
          else req = post_write(8'(128 + count % 128), line, cls, random_line(), '1);
          copy_open[kind].push_back(req);
          copy_by_line[line] = req;
          count++;
        end else begin
          env.wait_cycles(1);
        end
      end
      copy_running[kind] = 0;
    endtask

    task test_replay_dual_claim();
      int cls;
      int read_sets[$];
      int write_sets[$];
      int read_depth = arg("READ_DEPTH", 4);
      int write_depth = arg("WRITE_DEPTH", 3);
      int rounds = arg("ROUNDS", 3);
      int round_cycles = arg("ROUND_CYCLES", 6000);
      int min_latency = arg("LAT_MIN", 150);
      int max_latency = arg("LAT_MAX", 250);
      bit [47:0] claim_lines[$];
      bit [47:0] dirty_lines[$];
      atc_req claims[$];
      int bounds[$];
      longint stream_ends[$];
      longint first[bit [38:0]];
      longint copy_stopped;
      atc_req req;
      int waited_rounds = 0;

      begin_room_test(ROOM_INTERCONNECT);
      env.watchdog_limit = 5000;
      cls = $urandom_range(15);
      env.set_way_mask(cls, some_ways(1));
      env.reg_write(REG_MSHR_QUOTA + 12'(4 * cls), 32'h0201);
      env.reg_write(REG_WB_CAP, 1);
      for (int i = 0; i < COPY_SETS; i++) read_sets.push_back(fresh_set());
      for (int i = 0; i < COPY_SETS; i++) write_sets.push_back(fresh_set());
      env.wait_cycles(40);

      // Clean lines in the source sets, dirty ones in the destination sets
      env.memory.min_latency = 20;
      env.memory.max_latency = 40;
      begin
        atc_req prep[$];
        foreach (read_sets[i]) prep.push_back(post_read(random_id(), fresh_line(read_sets[i]), cls));
        foreach (write_sets[i])
          prep.push_back(post_write(random_id(), fresh_line(write_sets[i]), cls, random_line(), '1));
        wait_all(prep);
        foreach (prep[i]) void'(completed_okay(prep[i], "preparation of the copy sets"));
      end

      env.memory.min_latency = min_latency;
      env.memory.max_latency = max_latency;
      copy_stop = 0;
      fork
        copy_stream(0, cls, read_sets, read_depth);
        copy_stream(1, cls, write_sets, write_depth);
      join_none
      env.wait_cycles(2000);

      for (int round = 0; round < rounds; round++) begin
        int set = fresh_set();
        int reads_older = 0;
        int writes_older = 0;
        int bound;
        longint stream_end;
        atc_req claim;

        // A dirty line in the class's way, written while the copy runs
        dirty_lines.push_back(fresh_line(set));
        req = post_write(random_id(), dirty_lines[round], cls, random_line(), '1);
        env.wait_done(req);
        void'(completed_okay(req, "dirty line for the claiming read"));

        // Send while the class holds both MSHRs and its buffer entry
        for (int i = 0; i < 2000; i++) begin
          if (env.memory.fetch_outstanding == 2 && env.memory.wb_outstanding == 1) break;
          env.wait_cycles(1);
        end
        claim_lines.push_back(fresh_line(set));
        claim = post_read(CLAIM_ID, claim_lines[round], cls);
        claims.push_back(claim);
        while (!claim.accepted) env.wait_cycles(1);

        // Requests of the class ahead of it, each needing one MSHR or the one entry
        foreach (copy_by_line[line]) begin
          atc_req other = copy_by_line[line];
          if (!other.accepted || (other.done && other.done_cycle <= claim.accept_cycle)) continue;
          if (other.is_write && other.accept_cycle <= claim.accept_cycle) writes_older++;
          if (!other.is_write && other.accept_cycle < claim.accept_cycle) reads_older++;
        end
        bound = (((writes_older > (reads_older + 1) / 2) ? writes_older : (reads_older + 1) / 2) + 1)
            * (max_latency + HANDOVER) + HIT_LATENCY_LIMIT;
        bounds.push_back(bound);
        env.note($sformatf(
                 "round %0d: claiming read of %010h accepted behind %0d reads and %0d writes, bound %0d cycles",
                 round,
                 claim_lines[round][47:9],
                 reads_older,
                 writes_older,
                 bound
                 ));

        // The copy goes on well past the bound
        stream_end = claim.accept_cycle + (round_cycles > 3 * bound ? round_cycles : 3 * bound);
        while (env.cycle < stream_end) env.wait_cycles(1);
        stream_ends.push_back(env.cycle);
        if (!claim.done)
          env.error($sformatf(
                    "round %0d: claiming read still open %0d cycles after acceptance, with the copy running",
                    round,
                    env.cycle - claim.accept_cycle
                    ));
        else if (claim.done_cycle - claim.accept_cycle > bound)
          env.error($sformatf(
                    "round %0d: claiming read answered %0d cycles after acceptance, bound %0d",
                    round,
                    claim.done_cycle - claim.accept_cycle,
                    bound
                    ));
      end

      copy_stop = 1;
      copy_stopped = env.cycle;
      while (copy_running[0] || copy_running[1]) env.wait_cycles(1);
      wait_all(claims);
      env.drain();

      // Trace: the claiming read's own lookups, and no later request of its
      // class taking an MSHR or a buffer entry while it waited
      first_lookups(first);
      foreach (claims[round]) begin
        trace_event_t own[$];
        longint first_wait = -1;
        longint completed = -1;
        int takers = 0;
        int early;
        bit [38:0] line = claim_lines[round][47:9];
        void'(completed_okay(claims[round], "claiming read"));
        foreach (env.trace_log[k])
        if (env.trace_log[k].laddr == line && env.trace_log[k].op == TRACE_READ &&
              env.trace_log[k].cls == cls)
          own.push_back(env.trace_log[k]);
        foreach (own[k]) begin
          if (own[k].kind == LOOKUP_WAIT && first_wait < 0) first_wait = own[k].cycle;
          if (own[k].kind != LOOKUP_WAIT && completed < 0) completed = own[k].cycle;
        end
        if (completed < 0) begin
          env.error($sformatf("round %0d: no completed lookup of the claiming read", round));
          continue;
        end
        foreach (own[k])
        if (own[k].kind != LOOKUP_WAIT) begin
          if (own[k].kind != LOOKUP_ALLOCATE || !own[k].evict || !own[k].evict_dirty ||
              own[k].evict_laddr != dirty_lines[round][47:9])
            env.error($sformatf(
                      "round %0d: claiming read completed as %s evicting %0d/%0d %010h, expected an allocation evicting dirty %010h",
                      round,
                      kind_name(
                          own[k].kind
                      ),
                      own[k].evict,
                      own[k].evict_dirty,
                      own[k].evict_laddr,
                      dirty_lines[round][47:9]
                      ));
          break;
        end
        if (first_wait < 0) begin
          env.note($sformatf("round %0d: the claiming read did not wait", round));
          continue;
        end
        waited_rounds++;

        foreach (env.trace_log[k]) begin
          trace_event_t seen = env.trace_log[k];
          bit mshr;
          bit entry;
          bit [47:0] key;
          if (seen.cycle <= first_wait || seen.cycle >= completed || seen.cls != cls) continue;
          if (seen.op != TRACE_READ && seen.op != TRACE_WRITE) continue;
          if (!first.exists(seen.laddr) || first[seen.laddr] <= first_wait) continue;
          key = (48'(seen.laddr) << 9) | (48'(slice) << 6);
          if (!copy_by_line.exists(key) || copy_by_line[key].accept_cycle <= claims[round].accept_cycle)
            continue;
          mshr = seen.op == TRACE_READ &&
              (seen.kind == LOOKUP_ALLOCATE || seen.kind == LOOKUP_BYPASS);
          entry = ((seen.kind == LOOKUP_ALLOCATE || seen.kind == LOOKUP_FULL_WRITE) &&
                   seen.evict_dirty) || (seen.op == TRACE_WRITE && seen.kind == LOOKUP_BYPASS);
          if (mshr || entry) begin
            string op_text = seen.op == TRACE_READ ? "read" : "write";
            string taken = mshr ? "an MSHR" : "the buffer entry";
            takers++;
            if (takers <= 3)
              env.error($sformatf(
                        "round %0d: later %s of %010h took %s in cycle %0d while the claiming read waited (%0d to %0d)",
                        round,
                        op_text,
                        seen.laddr,
                        taken,
                        seen.cycle,
                        first_wait,
                        completed
                        ));
          end
        end
        if (takers > 3)
          env.error($sformatf("round %0d: %0d later requests took a resource in all", round, takers));

        // Ports: a later miss may finish before the claiming read only by the
        // spread of memory latency
        early = 0;
        foreach (copy_by_line[addr]) begin
          atc_req other = copy_by_line[addr];
          if (!other.accepted || other.accept_cycle <= claims[round].accept_cycle || !other.done)
            continue;
          if (other.done_cycle + (max_latency - min_latency) + RESPONSE_SLACK <
              claims[round].done_cycle)
            early++;
          if (other.done_cycle + (max_latency - min_latency) + RESPONSE_SLACK <
              claims[round].done_cycle && early <= 2)
            env.error($sformatf(
                      "round %0d: %s accepted in cycle %0d after the claiming read (cycle %0d) was answered in cycle %0d, the claiming read in %0d",
                      round,
                      other.describe(),
                      other.accept_cycle,
                      claims[round].accept_cycle,
                      other.done_cycle,
                      claims[round].done_cycle
                      ));
        end
        if (early > 2)
          env.error($sformatf(
                    "round %0d: %0d later requests of the class answered early in all", round, early
                    ));
        env.note($sformatf(
                 "round %0d: claiming read waited from cycle %0d, completed its lookup in %0d, answered %0d cycles after acceptance (bound %0d), round ended in cycle %0d, copy stopped in cycle %0d",
                 round,
                 first_wait,
                 completed,
                 claims[round].done_cycle - claims[round].accept_cycle,
                 bounds[round],
                 stream_ends[round],
                 copy_stopped
                 ));
      end
      if (waited_rounds == 0) env.error("no claiming read ever waited, the copy did not load the class");
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // Class share: a class streaming read pairs at MSHR MAX 2 leaves replay
    // entries to another class, whose waiting read and later hits go on

    // Two reads of every new line, back to back
    task share_stream(int cls, int depth);
      int count = 0;
      share_running = 1;
      while (!share_stop) begin
        prune_open(share_open);
        if (open_count(share_open) + 2 <= depth) begin
          bit [47:0] line = fresh_line($urandom_range(sets - 1));
          for (int i = 0; i < 2; i++) begin
            share_open.push_back(post_read(8'(128 + count % 128), line, cls));
            count++;
          end
        end else begin
          env.wait_cycles(1);
        end
      end
      share_running = 0;
    endtask

    task test_replay_class_share();
      int streamer;
      int sharer;
      int rounds = arg("ROUNDS", 3);
      int hits_per_round = arg("HITS", 16);
      int latency = arg("LATENCY", 200);
      int depth = arg("DEPTH", 16);
      int waiter_count = arg("WAITERS", 4);
      bit [47:0] resident[$];
      int latencies[$];
      int present_waits[$];
      atc_req req;

      begin_room_test(ROOM_INTERCONNECT);
      streamer = $urandom_range(15);
      sharer = other_class(streamer);

      // The sharer's lines sit in ways 0 to 3, where the streamer never allocates
      env.set_way_mask(sharer, 16'h000F);
      env.set_way_mask(streamer, 16'hFFF0);
      env.reg_write(REG_MSHR_QUOTA + 12'(4 * streamer), 32'h0201);
      env.set_rd_quota(sharer, RD_MAX_RESET, 8);
      env.wait_cycles(40);
      for (int i = 0; i < 8; i++) begin
        resident.push_back(lone_line());
        req = post_read(random_id(), resident[i], sharer);
        env.wait_done(req);
        void'(completed_okay(req, "install of a resident line"));
      end
      env.set_way_mask(sharer, 16'h0000);
      env.wait_cycles(40);

      env.memory.fixed_latency = 1;
      env.memory.min_latency = latency;
      share_stop = 0;
      fork
        share_stream(streamer, depth);
      join_none
      env.wait_cycles(3 * latency);

      for (int round = 0; round < rounds; round++) begin
        bit [47:0] held = lone_line();
        atc_req write;
        atc_req waiters[$];
        atc_req hits[$];
        trace_event_t found[$];
        longint since;
        longint release_cycle;
        int open_at_hits;
        int fetches_at_hits;
        int slow;
        int slowest;
        bit done;

        // A partial write bypasses into the buffer and memory holds its B
        env.memory.b_stall = 1;
        write = post_write(random_id(), held, sharer, random_line(), partial_strobe());
        for (int i = 0; i < 500 && !wb_count.exists(held); i++) env.wait_cycles(1);
        if (!wb_count.exists(held)) begin
          env.error($sformatf("round %0d: bypassed write of %010h never reached memory", round,
                              held[47:9]));
          env.memory.b_stall = 0;
          continue;
        end

        // Reads of that line wait, the first for the entry and the others
        // behind it, which fills the four entries left to other classes
        since = env.cycle;
        for (int i = 0; i < waiter_count; i++) begin
          waiters.push_back(post_read(WAITER_ID + 8'(i), held, sharer));
          env.wait_cycles(2);
        end

        // Hits of the same class, one every three or four cycles, while the
        // streamer is sampled
        open_at_hits = open_count(share_open);
        fetches_at_hits = 0;
        for (int i = 0; i < hits_per_round; i++) begin
          hits.push_back(post_read(HIT_ID + 8'(i), resident[i%resident.size()], sharer));
          repeat ($urandom_range(4, 3)) begin
            env.wait_cycles(1);
            if (open_count(share_open) < open_at_hits) open_at_hits = open_count(share_open);
            if (env.memory.fetch_outstanding > fetches_at_hits)
              fetches_at_hits = env.memory.fetch_outstanding;
          end
        end
        wait_all_within(hits, 20 * ISOLATION_P99_LIMIT, done);
        if (!done)
          env.error($sformatf(
                    "round %0d: %0d of %0d hits still open while the read of %010h waits",
                    round,
                    open_count(
                        hits
                    ),
                    hits.size(),
                    held[47:9]
                    ));
        if (waits_of(held, since) < waiter_count)
          env.error($sformatf(
                    "round %0d: %0d waits traced for the %0d reads of %010h by the end of the hits",
                    round,
                    waits_of(
                        held, since
                    ),
                    waiter_count,
                    held[47:9]
                    ));
        if (open_at_hits < 8 || fetches_at_hits != 2)
          env.error($sformatf(
                    "round %0d: streamer kept at least %0d reads open and at most %0d fetches during the hits, expected 8 and 2",
                    round,
                    open_at_hits,
                    fetches_at_hits
                    ));
        if (open_count(waiters) != waiters.size())
          env.error($sformatf(
                    "round %0d: %0d reads of %010h answered while memory held the B of its entry",
                    round,
                    waiters.size() - open_count(
                        waiters
                    ),
                    held[47:9]
                    ));

        slow = 0;
        slowest = 0;
        foreach (hits[i]) begin
          if (!hits[i].done) continue;
          void'(completed_okay(hits[i], "hit beside the waiting read"));
          latencies.push_back(hits[i].latency());
          present_waits.push_back(int'(hits[i].present_cycle - hits[i].create_cycle) -
                                  PRESENT_DELAY);
          if (hits[i].latency() > ISOLATION_P99_LIMIT) slow++;
          if (hits[i].latency() > slowest) slowest = hits[i].latency();
        end
        if (slow != 0)
          env.error($sformatf(
                    "round %0d: %0d of %0d hits took more than %0d cycles from ARVALID, the slowest %0d",
                    round,
                    slow,
                    hits.size(),
                    ISOLATION_P99_LIMIT,
                    slowest
                    ));
        foreach (resident[i]) begin
          lookups_of(resident[i], TRACE_READ, since, found);
          foreach (found[k])
          if (found[k].kind != LOOKUP_HIT)
            env.error($sformatf(
                      "round %0d: resident %010h looked up as %s", round, resident[i][47:9],
                      kind_name(found[k].kind)));
        end

        // Memory answers, then the read completes
        release_cycle = env.cycle;
        env.memory.b_stall = 0;
        env.wait_done(write);
        wait_all(waiters);
        void'(completed_okay(write, "bypassed write"));
        foreach (waiters[i]) begin
          void'(completed_okay(waiters[i], "read behind the bypassed write"));
          if (waiters[i].done_cycle <= release_cycle)
            env.error($sformatf("round %0d: read %0d of the held line answered before its entry's B",
                                round, i));
        end
        env.note($sformatf(
                 "round %0d: streamer kept %0d reads open and reached %0d fetches; hits of class %0d at most %0d cycles so far",
                 round,
                 open_at_hits,
                 fetches_at_hits,
                 sharer,
                 max_of(
                     latencies
                 )
                 ));
        env.wait_cycles($urandom_range(2 * latency, latency));
      end

      share_stop = 1;
      while (share_running) env.wait_cycles(1);
      env.memory.fixed_latency = 0;
      env.memory.min_latency = 20;
      if (max_of(present_waits) > ARBITRATION_SLACK)
        env.error($sformatf(
                  "a hit waited %0d cycles for its room bit, limit %0d",
                  max_of(
                      present_waits
                  ),
                  ARBITRATION_SLACK
                  ));
      env.note($sformatf(
               "class %0d streamed beside class %0d: %0d hits, latency p99 %0d, max %0d",
               streamer,
               sharer,
               latencies.size(),
               percentile(
                   latencies, 99
               ),
               max_of(
                   latencies
               )
               ));
      finish_idle();
    endtask
  endclass

endpackage
