// Tests of class room, the replay queue, buffer copies and isolation

package atc_tb_room_pkg;
  import atc_ref_pkg::*;
  import atc_tb_pkg::*;
  import atc_tb_tests_pkg::*;
  import atc_tb_directed_pkg::*;
  import atc_tb_maint_pkg::*;

  class atc_room_tests extends atc_maint_tests;
    localparam int STATUS_BUSY_BIT = 3;
    localparam bit [31:0] CLEAN_RANGE = 32'h8000_0011;

    // Spec limits used as bounds
    localparam int HIT_LATENCY_LIMIT = 10;
    localparam int ISOLATION_P99_LIMIT = 16;

    // The interconnect serves one class a cycle per channel, so a request
    // with room can lose one turn to another class
    localparam int ARBITRATION_SLACK = 1;

    // A request sent in cycle k is presented at the earliest in cycle k + 2
    localparam int PRESENT_DELAY = 2;

    atc_policy_tests policy;

    // Shared with forked threads
    bit stream_stop;
    bit stream_running;
    int stream_fetch_peak;
    int stream_write_peak;
    atc_req stream_reqs[$];

    function new(atc_env env);
      super.new(env);
      policy = new(env);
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
        "isolation": test_isolation();
        "regs_limits": test_regs_limits();
        "room_tracker_quota": test_room_tracker_quota();
        "room_hits_beside_misses": test_room_hits_beside_misses();
        "room_ignored": test_room_ignored();
        "room_ready_registered": test_room_ready_registered();
        "replay_hits_pass": test_replay_hits_pass();
        "replay_line_order": test_replay_line_order();
        "replay_class_held": test_replay_class_held();
        "replay_release_park": test_replay_release_park();
        "wbb_copy_poll": test_wbb_copy_poll();
        "wbb_clean_cap1": test_wbb_clean_cap1();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // Helpers

    task begin_room_test(int mode);
      begin_test();
      env.requester.room_mode = mode;
    endtask

    function int percentile(int values[$], int percent);
      return policy.percentile(values, percent);
    endfunction

    function int max_of(int values[$]);
      int best = 0;
      foreach (values[i]) if (values[i] > best) best = values[i];
      return best;
    endfunction

    // Requests of a class sent and not yet answered
    function int in_flight(atc_req reqs[$]);
      int count = 0;
      foreach (reqs[i]) if (!reqs[i].done && !reqs[i].abandoned) count++;
      return count;
    endfunction

    // The first cycle in which one of the requests' trackers was free again
    function int first_freed(atc_req reqs[$]);
      longint best = -1;
      foreach (reqs[i])
      if (reqs[i].tracker_freed && (best < 0 || reqs[i].freed_cycle < best))
        best = reqs[i].freed_cycle;
      return int'(best);
    endfunction

    function int first_done(atc_req reqs[$]);
      longint best = -1;
      foreach (reqs[i])
      if (reqs[i].done && (best < 0 || reqs[i].done_cycle < best)) best = reqs[i].done_cycle;
      return int'(best);
    endfunction

    // A line this test has not used, in its own set
    function bit [47:0] lone_line();
      return fresh_line(fresh_set());
    endfunction

    // Quota writes of a setup, with refusals reported once
    task program_quotas(bit is_write[$], int classes[$], int maxes[$], int reserves[$]);
      int refused = 0;
      foreach (classes[i]) begin
        bit slverr;
        bit [11:0] base = is_write[i] ? REG_WR_QUOTA : REG_RD_QUOTA;
        env.apb_write(base + 12'(4 * classes[i]), (32'(maxes[i]) << 8) | 32'(reserves[i]), slverr);
        env.requester.set_quota(is_write[i], classes[i], maxes[i], reserves[i]);
        if (slverr) refused++;
      end
      if (refused != 0)
        env.error($sformatf("%0d of %0d tracker quota writes refused", refused, classes.size()));
    endtask

    task clean_range(bit [47:0] line, int count);
      env.reg_write(REG_MAINT_ADDR_LO, line[31:0] & 32'hFFFF_FFC0);
      env.reg_write(REG_MAINT_ADDR_HI, {16'h0, line[47:32]});
      env.reg_write(REG_MAINT_COUNT, 32'(count));
      env.reg_write(REG_MAINT_CMD, CLEAN_RANGE);
    endtask

    // Polls STATUS.MAINT_BUSY until clear; false when the limit passed
    task maint_idle_within(int limit, output bit done);
      bit [31:0] status;
      longint deadline = env.cycle + limit;
      done = 0;
      while (env.cycle < deadline) begin
        env.reg_read(REG_STATUS, status);
        if (!status[STATUS_BUSY_BIT]) begin
          done = 1;
          return;
        end
        env.wait_cycles(4);
      end
    endtask

    // ------------------------------------------------------------------
    // Isolation: an unthrottled streamer against a protected class that
    // presents through the room bits, latency from its first ARVALID

    task protected_reads(bit [47:0] addrs[$], bit [7:0] ids[$], int gaps[$], int cls,
                         ref int latencies[$], ref int queue_waits[$]);
      atc_req reqs[$];
      latencies.delete();
      queue_waits.delete();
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
        latencies.push_back(reqs[i].latency());
        queue_waits.push_back(int'(reqs[i].present_cycle - reqs[i].create_cycle) - PRESENT_DELAY);
      end
    endtask

    task stream_misses(int cls, bit writes, int depth);
      int count = 0;
      stream_running = 1;
      while (!stream_stop) begin
        while (env.requester.queued(
            cls, writes
        ) < depth) begin
          bit [47:0] line = line_addr(count % sets, policy.fresh_tag());
          atc_req req;
          if (writes) req = make_write(8'(128 + $urandom_range(127)), line, cls, random_line(), '1);
          else req = make_read(8'(128 + $urandom_range(127)), line, cls);
          stream_reqs.push_back(req);
          env.send(req);
          count++;
        end
        while (stream_reqs.size() != 0 && stream_reqs[0].done) void'(stream_reqs.pop_front());
        if (env.memory.fetch_outstanding > stream_fetch_peak)
          stream_fetch_peak = env.memory.fetch_outstanding;
        if (writes && env.requester.wr_held[cls] > stream_write_peak)
          stream_write_peak = env.requester.wr_held[cls];
        env.wait_cycles(1);
      end
      stream_running = 0;
    endtask

    task test_isolation();
      int policy_id = arg("POLICY", POLICY_LRU);
      int streamer_max = arg("SMAX", 16);
      bit writes = arg("WRITES", 0);
      int reads = arg("PREADS", 2000);
      int gap_min = arg("PGAP_MIN", 2);
      int gap_max = arg("PGAP_MAX", 4);
      int streamer;
      int guarded;
      bit [47:0] lines[$];
      bit [47:0] addrs[$];
      bit [7:0] ids[$];
      int gaps[$];
      int alone[$];
      int loaded[$];
      int alone_waits[$];
      int loaded_waits[$];
      longint hits_before;
      longint alone_hits;
      longint loaded_hits;
      longint streamer_before;
      longint streamer_lookups;
      longint guarded_low;
      bit quota_writes[$];
      int quota_classes[$];
      int quota_maxes[$];
      int quota_reserves[$];

      // A measurement: the figures are printed even when checks fail early
      env.max_errors = 1000;
      start(1);
      env.requester.room_mode = ROOM_INTERCONNECT;
      policy.select_policy(policy_id);
      env.memory.fixed_latency = 1;
      env.memory.min_latency = 54;
      guarded = $urandom_range(15);
      streamer = (guarded + $urandom_range(15, 1)) % 16;
      policy.set_mask(guarded, 16'h00FF);
      policy.set_mask(streamer, 16'hFF00);

      // The streamer gets its full MSHR share and every tracker the idle
      // classes do not reserve. The protected class reserves the trackers its
      // load needs (about three reads in flight), as its integrator would.
      for (int c = 0; c < 16; c++)
        if (c != guarded && c != streamer) begin
          env.reg_write(REG_MSHR_QUOTA + 12'(4 * c), {18'h0, 6'd16, 8'h00});
          quota_writes.push_back(0);
          quota_classes.push_back(c);
          quota_maxes.push_back(RD_MAX_RESET);
          quota_reserves.push_back(0);
          quota_writes.push_back(1);
          quota_classes.push_back(c);
          quota_maxes.push_back(WR_MAX_RESET);
          quota_reserves.push_back(0);
        end
      quota_writes.push_back(0);
      quota_classes.push_back(guarded);
      quota_maxes.push_back(RD_MAX_RESET);
      quota_reserves.push_back(8);
      program_quotas(quota_writes, quota_classes, quota_maxes, quota_reserves);
      env.reg_write(REG_MSHR_QUOTA + 12'(4 * streamer), {18'h0, 6'(streamer_max), 8'h01});
      policy.settle_masks();

      // Four lines a set for the protected class
      for (int i = 0; i < 4 * sets; i++) lines.push_back(line_addr(i % sets, policy.fresh_tag()));
      policy.stream_reads(lines, guarded, 16);
      env.drain();
      wait_memory_quiet();
      env.wait_cycles(50);

      // One stimulus for both phases, IDs apart from the streamer's
      for (int i = 0; i < reads; i++) begin
        addrs.push_back(any_offset(lines[$urandom_range(lines.size()-1)]));
        ids.push_back(8'($urandom_range(63)));
        gaps.push_back($urandom_range(gap_max, gap_min));
      end

      // Alone
      hits_before = env.trace_hit[guarded];
      protected_reads(addrs, ids, gaps, guarded, alone, alone_waits);
      alone_hits = env.trace_hit[guarded] - hits_before;
      env.wait_cycles(50);

      // With the streamer
      stream_stop = 0;
      stream_fetch_peak = 0;
      stream_write_peak = 0;
      streamer_before = env.trace_done[streamer];
      fork
        stream_misses(streamer, writes, 4);
      join_none
      for (int i = 0; i < 2000; i++) begin
        if (writes ? env.requester.wr_held[streamer] >= 16 :
            env.memory.fetch_outstanding >= streamer_max)
          break;
        env.wait_cycles(1);
      end
      hits_before = env.trace_hit[guarded];
      guarded_low = env.requester.room_low_cycles[guarded];
      protected_reads(addrs, ids, gaps, guarded, loaded, loaded_waits);
      loaded_hits = env.trace_hit[guarded] - hits_before;
      guarded_low = env.requester.room_low_cycles[guarded] - guarded_low;
      stream_stop = 1;
      while (stream_running) env.wait_cycles(1);
      streamer_lookups = env.trace_done[streamer] - streamer_before;

      $display(
          "isolation: %s, %s streamer (MSHR MAX %0d), memory latency 54, protected gaps %0d to %0d: hits alone %0d, with the streamer %0d of %0d reads",
          policy.policy_name(policy_id), writes ? "full-line write" : "read miss", streamer_max,
          gap_min, gap_max, alone_hits, loaded_hits, reads);
      $display(
          "isolation: latency ARVALID to R, alone p50 %0d p99 %0d max %0d, with the streamer p50 %0d p99 %0d max %0d cycles (limit %0d at p99)",
          percentile(alone, 50), percentile(alone, 99), max_of(alone), percentile(loaded, 50),
          percentile(loaded, 99), max_of(loaded), ISOLATION_P99_LIMIT);
      $display(
          "isolation: protected reads waited in the interconnect at most %0d cycles alone, %0d with the streamer, room low %0d cycles",
          max_of(alone_waits), max_of(loaded_waits), guarded_low);
      $display(
          "isolation: streamer completed %0d lookups, at most %0d fetches and %0d read and %0d write trackers",
          streamer_lookups, stream_fetch_peak, env.requester.rd_held_peak[streamer],
          env.requester.wr_held_peak[streamer]);

      if (alone_hits != reads)
        env.error($sformatf("alone, %0d of %0d preloaded reads hit", alone_hits, reads));

      // Below its reserve the protected class always has room, so it may
      // lose only a round-robin turn before ARVALID
      if (max_of(loaded_waits) > ARBITRATION_SLACK)
        env.error($sformatf(
                  "protected reads waited up to %0d cycles before ARVALID, limit %0d",
                  max_of(
                      loaded_waits
                  ),
                  ARBITRATION_SLACK
                  ));
      if (loaded_hits != alone_hits)
        env.error($sformatf("%0d hits with the streamer, %0d alone", loaded_hits, alone_hits));
      if (percentile(alone, 99) > ISOLATION_P99_LIMIT)
        env.error(
            $sformatf(
            "p99 latency %0d cycles alone, limit %0d", percentile(alone, 99), ISOLATION_P99_LIMIT));
      if (percentile(loaded, 99) > ISOLATION_P99_LIMIT)
        env.error($sformatf(
                  "p99 latency %0d cycles with the streamer, limit %0d",
                  percentile(
                      loaded, 99
                  ),
                  ISOLATION_P99_LIMIT
                  ));
      if (!writes && stream_fetch_peak != streamer_max)
        env.error(
            $sformatf(
            "streamer reached %0d fetches, its MSHR maximum is %0d", stream_fetch_peak, streamer_max
            ));
      if (writes && stream_write_peak < 16)
        env.error($sformatf("write streamer reached %0d writes in flight", stream_write_peak));
      if (streamer_lookups < 100)
        env.error($sformatf("streamer completed only %0d lookups", streamer_lookups));
      policy.finish_traffic();
    endtask

    // ------------------------------------------------------------------
    // Registers of the tracker quotas and the write-back buffer split

    task test_regs_limits();
      int first;
      int second;
      start(1);

      // Reset values
      expect_reg(REG_WB_CAP, 7, "WB_CAP");
      expect_reg(REG_WB_MAINT, 2, "WB_MAINT");
      for (int c = 0; c < 16; c++) begin
        expect_reg(REG_RD_QUOTA + 12'(4 * c), 32'h4001, $sformatf("RD_QUOTA[%0d]", c));
        expect_reg(REG_WR_QUOTA + 12'(4 * c), 32'h2001, $sformatf("WR_QUOTA[%0d]", c));
        expect_reg(REG_PDP_PD + 12'(4 * c), 16, $sformatf("PDP_PD[%0d]", c));
      end

      // PDP_PD is read-only
      for (int k = 0; k < 4; k++) begin
        int c = $urandom_range(15);
        expect_refused(REG_PDP_PD + 12'(4 * c), 32'(8 + k), $sformatf("PDP_PD[%0d]", c));
        expect_reg(REG_PDP_PD + 12'(4 * c), 16, $sformatf("PDP_PD[%0d] after a write", c));
      end

      // Buffer split: both nonzero and 2 * WB_CAP + WB_MAINT at most 16
      expect_refused(REG_WB_CAP, 0, "WB_CAP 0");
      expect_refused(REG_WB_CAP, 8, "WB_CAP 8 with WB_MAINT 2");
      expect_refused(REG_WB_CAP, 31, "WB_CAP 31");
      expect_refused(REG_WB_MAINT, 0, "WB_MAINT 0");
      expect_refused(REG_WB_MAINT, 3, "WB_MAINT 3 with WB_CAP 7");
      expect_accepted(REG_WB_MAINT, 1, "WB_MAINT 1");
      expect_refused(REG_WB_CAP, 8, "WB_CAP 8 with WB_MAINT 1");
      expect_accepted(REG_WB_CAP, 1, "WB_CAP 1");
      expect_accepted(REG_WB_MAINT, 14, "WB_MAINT 14 with WB_CAP 1");
      expect_refused(REG_WB_MAINT, 15, "WB_MAINT 15 with WB_CAP 1");
      expect_refused(REG_WB_MAINT, 31, "WB_MAINT 31");
      expect_refused(REG_WB_CAP, 2, "WB_CAP 2 with WB_MAINT 14");
      expect_accepted(REG_WB_MAINT, 2, "WB_MAINT back to 2");
      expect_accepted(REG_WB_CAP, 7, "WB_CAP back to 7");
      expect_accepted(REG_WB_MAINT, 2, "WB_MAINT 2 with WB_CAP 7");

      // Read tracker quotas; the other fifteen reserves add up to 15
      first  = $urandom_range(15);
      second = (first + $urandom_range(15, 1)) % 16;
      quota_rules(REG_RD_QUOTA, "RD_QUOTA", first, second, READ_TRACKERS);
      quota_rules(REG_WR_QUOTA, "WR_QUOTA", first, second, WRITE_TRACKERS);
    endtask

    // MAX zero or above the tracker count, RESERVE above MAX and a reserve
    // sum above the tracker count less one are refused
    task quota_rules(bit [11:0] base, string name, int first, int second, int trackers);
      bit [11:0] first_addr = base + 12'(4 * first);
      bit [11:0] second_addr = base + 12'(4 * second);
      int limit = trackers - 1;
      bit [31:0] reset_value = (32'(trackers) << 8) | 32'h1;
      expect_refused(first_addr, 32'h0000, {name, " MAX 0"});
      expect_refused(first_addr, 32'h0001, {name, " MAX 0 with RESERVE 1"});
      expect_refused(first_addr, (32'(trackers + 1) << 8) | 32'h1, {name, " MAX above the trackers"
                     });
      expect_refused(first_addr, (32'(2 * trackers - 1) << 8) | 32'h1, {
                     name, " MAX far above the trackers"});
      expect_refused(first_addr, 32'h0405, {name, " RESERVE above MAX"});
      expect_accepted(first_addr, 32'h0404, {name, " RESERVE equal to MAX"});
      expect_refused(first_addr, (32'(trackers) << 8) | 32'(trackers), {
                     name, " reserve sum above the limit"});
      expect_accepted(first_addr, (32'(trackers) << 8) | 32'(limit - 15), {
                      name, " reserve sum at the limit"});
      expect_refused(first_addr, (32'(trackers) << 8) | 32'(limit - 14), {
                     name, " reserve sum one above"});
      expect_refused(second_addr, (32'(trackers) << 8) | 32'h2, {name, " reserve sum one above"});
      expect_accepted(second_addr, 32'(trackers) << 8, {name, " RESERVE 0"});
      expect_accepted(first_addr, (32'(trackers) << 8) | 32'(limit - 14), {
                      name, " reserve sum at the limit"});
      expect_accepted(first_addr, reset_value, {name, " back to reset"});
      expect_accepted(second_addr, reset_value, {name, " back to reset"});
    endtask

    // ------------------------------------------------------------------
    // Tracker quotas seen at the port, exact through the room rule

    task test_room_tracker_quota();
      int reader;
      int writer;
      int filler;
      int holder;
      atc_req reqs[$];
      atc_req writes[$];
      atc_req later[$];
      int expected_peak;
      begin_room_test(ROOM_INTERCONNECT);
      reader = $urandom_range(15);
      writer = other_class(reader);
      env.memory.fixed_latency = 1;
      env.memory.min_latency = 400;

      // MAX limits reads and writes
      env.set_rd_quota(reader, 5, 2);
      env.set_wr_quota(writer, 3, 1);
      env.wait_cycles(4);
      for (int i = 0; i < 12; i++) reqs.push_back(post_read(random_id(), lone_line(), reader));
      for (int i = 0; i < 8; i++)
        writes.push_back(post_write(
                         random_id(), lone_line(), writer, random_line(), partial_strobe()));
      env.wait_cycles(200);
      if (env.requester.rd_held[reader] != 5)
        env.error($sformatf(
                  "class %0d holds %0d read trackers at RD_QUOTA MAX 5",
                  reader,
                  env.requester.rd_held[reader]
                  ));
      if (env.requester.wr_held[writer] != 3)
        env.error($sformatf(
                  "class %0d holds %0d write trackers at WR_QUOTA MAX 3",
                  writer,
                  env.requester.wr_held[writer]
                  ));

      // A lowered MAX takes nothing away; no new tracker until below it
      env.set_rd_quota(reader, 2, 0);
      wait_all(reqs);
      wait_all(writes);
      if (env.requester.rd_held_peak[reader] != 5 || env.requester.wr_held_peak[writer] != 3)
        env.error($sformatf(
                  "tracker peaks %0d and %0d, quota MAX 5 and 3",
                  env.requester.rd_held_peak[reader],
                  env.requester.wr_held_peak[writer]
                  ));
      foreach (reqs[i]) completed_okay(reqs[i], "read under RD_QUOTA");
      foreach (writes[i]) completed_okay(writes[i], "write under WR_QUOTA");
      env.set_rd_quota(reader, RD_MAX_RESET, 1);

      // Reserves: a filler takes every tracker no other class reserves
      filler = $urandom_range(15);
      holder = other_class(filler);
      for (int c = 0; c < 16; c++) if (c != holder) env.set_rd_quota(c, RD_MAX_RESET, 0);
      env.set_rd_quota(holder, RD_MAX_RESET, 6);
      env.wait_cycles(4);
      env.requester.clear_peaks();
      reqs.delete();
      for (int i = 0; i < 70; i++) reqs.push_back(post_read(random_id(), lone_line(), filler));
      env.wait_cycles(300);
      expected_peak = READ_TRACKERS - 6;
      if (env.requester.rd_held[filler] != expected_peak)
        env.error($sformatf(
                  "filler holds %0d read trackers, expected %0d with a reserve of 6",
                  env.requester.rd_held[filler],
                  expected_peak
                  ));

      // The reserve is taken at once even with the rest full, one read a cycle
      for (int i = 0; i < 6; i++) later.push_back(post_read(random_id(), lone_line(), holder));
      env.wait_cycles(20);
      foreach (later[i])
        if (!later[i].accepted ||
            later[i].accept_cycle - later[i].create_cycle > PRESENT_DELAY + ARBITRATION_SLACK + i)
          env.error($sformatf(
                    "reserved read %0d of class %0d accepted %0d cycles after it was sent",
                    i,
                    holder,
                    later[i].accept_cycle - later[i].create_cycle
                    ));
      if (env.requester.rd_held[holder] != 6)
        env.error(
            $sformatf(
            "class %0d holds %0d of its 6 reserved trackers", holder, env.requester.rd_held[holder]
            ));
      env.memory.fixed_latency = 0;
      env.memory.min_latency   = 20;
      wait_all(reqs);
      wait_all(later);
      foreach (reqs[i]) completed_okay(reqs[i], "filler read");
      foreach (later[i]) completed_okay(later[i], "reserved read");
      env.note($sformatf("room rule checked, %0d mismatches", env.requester.room_mismatches));
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // Second review case 5: a class with MSHR maximum 8 keeps missing while
    // another class's hits are accepted as soon as they are presented

    task test_room_hits_beside_misses();
      int misser;
      int hitter;
      int reads = arg("OPS", 300);
      bit [47:0] lines[$];
      atc_req req;
      int latencies[$];
      int accept_delays[$];
      longint hits_before;
      begin_room_test(ROOM_INTERCONNECT);
      misser = $urandom_range(15);
      hitter = other_class(misser);
      env.set_way_mask(misser, 16'hFF00);
      env.set_way_mask(hitter, 16'h00FF);
      env.reg_write(REG_MSHR_QUOTA + 12'(4 * misser), 32'h0801);
      env.wait_cycles(12);
      for (int i = 0; i < 32; i++) begin
        lines.push_back(lone_line());
        req = post_read(random_id(), lines[i], hitter);
        env.wait_done(req);
      end
      env.memory.fixed_latency = 1;
      env.memory.min_latency = 300;

      stream_stop = 0;
      stream_fetch_peak = 0;
      fork
        stream_misses(misser, 0, 4);
      join_none
      for (int i = 0; i < 3000 && env.requester.rd_held[misser] < 40; i++) env.wait_cycles(1);

      hits_before = env.trace_hit[hitter];
      for (int i = 0; i < reads; i++) begin
        // IDs below 128, apart from the streamer's, so no hit waits for a miss in ID order
        req = make_read(8'($urandom_range(127)), any_offset(lines[$urandom_range(lines.size()-1)]),
                        hitter);
        env.send(req);
        env.wait_done(req);
        completed_okay(req, "hit beside the misses");
        latencies.push_back(req.latency());
        accept_delays.push_back(int'(req.accept_cycle - req.create_cycle) - PRESENT_DELAY);
        env.wait_cycles($urandom_range(3));
      end
      stream_stop = 1;
      while (stream_running) env.wait_cycles(1);

      env.note($sformatf(
               "class %0d held up to %0d read trackers and %0d fetches; class %0d hits accepted within %0d cycles, latency p99 %0d max %0d",
               misser,
               env.requester.rd_held_peak[misser],
               stream_fetch_peak,
               hitter,
               max_of(
                   accept_delays
               ),
               percentile(
                   latencies, 99
               ),
               max_of(
                   latencies
               )
               ));
      if (env.requester.rd_held_peak[misser] < 40)
        env.error($sformatf(
                  "missing class held only %0d read trackers", env.requester.rd_held_peak[misser]));
      if (stream_fetch_peak != 8)
        env.error($sformatf("missing class reached %0d fetches at MSHR MAX 8", stream_fetch_peak));
      if (env.trace_hit[hitter] - hits_before != reads)
        env.error($sformatf("%0d of %0d reads hit", env.trace_hit[hitter] - hits_before, reads));
      if (max_of(accept_delays) > ARBITRATION_SLACK)
        env.error($sformatf(
                  "a hit waited %0d cycles for acceptance, limit %0d",
                  max_of(
                      accept_delays
                  ),
                  ARBITRATION_SLACK
                  ));
      if (percentile(latencies, 99) > ISOLATION_P99_LIMIT)
        env.error($sformatf(
                  "hit latency p99 %0d, limit %0d", percentile(latencies, 99), ISOLATION_P99_LIMIT
                  ));
      env.memory.fixed_latency = 0;
      env.memory.min_latency   = 20;
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // A requester that ignores the room bits: the example of the spec

    task test_room_ignored();
      int slow;
      int fast;
      bit [47:0] hot;
      atc_req first[$];
      atc_req ninth;
      atc_req passer;
      atc_req third;
      atc_req fourth;
      atc_req req;
      int rounds = arg("ROUNDS", 3);
      begin_room_test(ROOM_IGNORE);
      for (int round = 0; round < rounds; round++) begin
        int release_cycle;
        slow = $urandom_range(15);
        fast = other_class(slow);
        env.set_rd_quota(slow, 8, 1);
        hot = lone_line();
        req = post_read(random_id(), hot, fast);
        env.wait_done(req);
        env.memory.fixed_latency = 1;
        env.memory.min_latency   = 500;
        first.delete();
        for (int i = 0; i < 8; i++) first.push_back(post_read(random_id(), lone_line(), slow));
        for (int i = 0; i < 200 && env.requester.rd_held[slow] < 8; i++) env.wait_cycles(1);
        env.wait_cycles(20);

        // Ninth read of the full class, a hit of another class, then two more
        ninth  = post_read(random_id(), lone_line(), slow);
        passer = post_read(random_id(), hot, fast);
        third  = post_read(random_id(), lone_line(), slow);
        fourth = post_read(random_id(), hot, fast);
        wait_all(first);
        env.memory.fixed_latency = 0;
        env.memory.min_latency   = 20;
        env.wait_done(ninth);
        env.wait_done(third);
        env.wait_done(fourth);
        env.wait_done(passer);
        release_cycle = first_done(first);

        if (!ninth.accepted || ninth.accept_cycle != ninth.present_cycle)
          env.error($sformatf(
                    "round %0d: ninth read waited %0d cycles at ARREADY",
                    round,
                    ninth.accept_cycle - ninth.present_cycle
                    ));
        if (passer.accept_cycle != passer.present_cycle)
          env.error($sformatf(
                    "round %0d: hit behind it waited %0d cycles at ARREADY",
                    round,
                    passer.accept_cycle - passer.present_cycle
                    ));
        if (passer.done_cycle >= release_cycle)
          env.error($sformatf(
                    "round %0d: hit behind the full class answered in cycle %0d, after the first read of that class (%0d)",
                    round,
                    passer.done_cycle,
                    release_cycle
                    ));
        if (third.accept_cycle != third.present_cycle)
          env.error($sformatf(
                    "round %0d: third request waited %0d cycles with a free buffer entry",
                    round,
                    third.accept_cycle - third.present_cycle
                    ));
        // READY may rise for the cycle in which the tracker is free again
        if (fourth.accept_cycle < first_freed(first))
          env.error($sformatf(
                    "round %0d: fourth request accepted in cycle %0d with the buffer full, first release in %0d",
                    round,
                    fourth.accept_cycle,
                    first_freed(first)
                    ));
        if (fourth.accept_cycle > release_cycle + 4)
          env.error($sformatf(
                    "round %0d: fourth request accepted in cycle %0d, %0d cycles after a tracker of the class freed",
                    round,
                    fourth.accept_cycle,
                    fourth.accept_cycle - release_cycle
                    ));
        foreach (first[i]) completed_okay(first[i], "read of the full class");
        completed_okay(ninth, "ninth read");
        completed_okay(passer, "hit behind it");
        completed_okay(third, "third request");
        completed_okay(fourth, "fourth request");
        env.note($sformatf(
                 "round %0d: hit answered %0d cycles after ARVALID, fourth accepted %0d cycles after the release",
                 round,
                 passer.latency(),
                 fourth.accept_cycle - release_cycle
                 ));
        env.set_rd_quota(slow, RD_MAX_RESET, 1);
      end
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // READY and room never follow the request of the same cycle

    task wiggle_cycle(bit is_write, int held_class);
      bit [15:0] room_seen[4];
      bit ready_seen[4];
      @(posedge env.vif.clk);
      #2;
      for (int k = 0; k < 4; k++) begin
        ready_seen[k] = is_write ? env.vif.s_axi_awready : env.vif.s_axi_arready;
        room_seen[k]  = is_write ? env.vif.s_axi_awroom : env.vif.s_axi_arroom;
        if (k == 3) break;
        if (is_write) begin
          env.vif.s_axi_awvalid = k < 2;
          env.vif.s_axi_awuser = k == 0 ? 4'(held_class) : 4'($urandom);
          env.vif.s_axi_awid = 8'($urandom);
          env.vif.s_axi_awaddr = 48'({$urandom, $urandom});
        end else begin
          env.vif.s_axi_arvalid = k < 2;
          env.vif.s_axi_aruser = k == 0 ? 4'(held_class) : 4'($urandom);
          env.vif.s_axi_arid = 8'($urandom);
          env.vif.s_axi_araddr = 48'({$urandom, $urandom});
        end
        #2;
      end
      for (int k = 1; k < 4; k++)
        if (ready_seen[k] !== ready_seen[0] || room_seen[k] !== room_seen[0])
          env.error($sformatf(
                    "%s READY %b room %04h at the start of the cycle, READY %b room %04h after the request changed",
                    is_write ? "AW" : "AR",
                    ready_seen[0],
                    room_seen[0],
                    ready_seen[k],
                    room_seen[k]
                    ));
    endtask

    task test_room_ready_registered();
      int held;
      atc_req reqs[$];
      atc_req buffered[$];
      int cycles = arg("OPS", 300);
      begin_room_test(ROOM_INTERCONNECT);
      held = $urandom_range(15);
      env.memory.fixed_latency = 1;
      env.memory.min_latency = 1500;
      env.set_rd_quota(held, 2, 1);
      env.set_wr_quota(held, 1, 1);
      for (int i = 0; i < 2; i++) reqs.push_back(post_read(random_id(), lone_line(), held));
      reqs.push_back(post_write(random_id(), lone_line(), held, random_line(), partial_strobe()));
      for (
          int i = 0;
          i < 200 && (env.requester.rd_held[held] < 2 || env.requester.wr_held[held] < 1);
          i++
      )
        env.wait_cycles(1);
      if (env.requester.rd_held[held] != 2 || env.requester.wr_held[held] != 1)
        env.error("the held class did not reach its tracker MAX");

      // Requests appear and vanish between edges, so no handshake happens
      env.requester.manual_ar = 1;
      env.requester.manual_aw = 1;
      for (int i = 0; i < cycles; i++) begin
        wiggle_cycle(0, held);
        wiggle_cycle(1, held);
      end
      @(negedge env.vif.clk);
      env.vif.s_axi_arvalid   = 0;
      env.vif.s_axi_awvalid   = 0;
      env.requester.manual_ar = 0;
      env.requester.manual_aw = 0;

      // Two more requests of the held class fill each holding buffer, and
      // READY must stay low whatever is presented
      env.requester.room_mode = ROOM_IGNORE;
      for (int i = 0; i < 2; i++) begin
        buffered.push_back(post_read(random_id(), lone_line(), held));
        buffered.push_back(post_write(
                           random_id(), lone_line(), held, random_line(), partial_strobe()));
      end
      for (
          int i = 0;
          i < 100 && in_flight(
              buffered
          ) != 0 && !(buffered[0].accepted && buffered[1].accepted && buffered[2].accepted &&
                      buffered[3].accepted);
          i++
      )
        env.wait_cycles(1);
      env.wait_cycles(2);
      foreach (buffered[i])
        if (!buffered[i].accepted)
          env.error($sformatf("%s not taken into a holding buffer", buffered[i].describe()));
      if (env.vif.s_axi_arready !== 1'b0 || env.vif.s_axi_awready !== 1'b0)
        env.error($sformatf(
                  "ARREADY %b AWREADY %b with both holding buffers full",
                  env.vif.s_axi_arready,
                  env.vif.s_axi_awready
                  ));
      env.requester.manual_ar = 1;
      env.requester.manual_aw = 1;
      for (int i = 0; i < cycles / 2; i++) begin
        wiggle_cycle(0, $urandom_range(15));
        wiggle_cycle(1, $urandom_range(15));
      end
      @(negedge env.vif.clk);
      env.vif.s_axi_arvalid   = 0;
      env.vif.s_axi_awvalid   = 0;
      env.requester.manual_ar = 0;
      env.requester.manual_aw = 0;
      foreach (buffered[i]) reqs.push_back(buffered[i]);
      env.memory.fixed_latency = 0;
      env.memory.min_latency   = 20;
      env.progress();
      wait_all(reqs);
      foreach (reqs[i]) completed_okay(reqs[i], "request of the held class");
      env.note($sformatf(
               "%0d cycles of changing requests, %0d READY or room changes off the edge",
               3 * cycles,
               env.ready_glitches
               ));
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // Replay queue

    // Hits of a class that waits for an MSHR complete meanwhile
    task test_replay_hits_pass();
      int cls;
      bit [47:0] resident[$];
      atc_req misses[$];
      atc_req waiter;
      atc_req hits[$];
      atc_req req;
      trace_event_t found[$];
      int rounds = arg("ROUNDS", 4);
      begin_room_test(ROOM_INTERCONNECT);
      for (int round = 0; round < rounds; round++) begin
        cls = $urandom_range(15);
        env.reg_write(REG_MSHR_QUOTA + 12'(4 * cls), 32'h0201);
        resident.delete();
        for (int i = 0; i < 8; i++) begin
          resident.push_back(lone_line());
          req = post_read(random_id(), resident[i], cls);
          env.wait_done(req);
        end
        env.memory.fixed_latency = 1;
        env.memory.min_latency   = 600;
        misses.delete();
        hits.delete();
        for (int i = 0; i < 2; i++) misses.push_back(post_read(random_id(), lone_line(), cls));
        env.wait_cycles(10);
        waiter = post_read(random_id(), lone_line(), cls);
        env.wait_cycles(10);
        foreach (resident[i]) begin
          hits.push_back(post_read(random_id(), resident[i], cls));
          env.wait_cycles($urandom_range(2));
        end
        wait_all(hits);
        env.memory.fixed_latency = 0;
        env.memory.min_latency   = 20;
        wait_all(misses);
        env.wait_done(waiter);
        foreach (hits[i]) begin
          expect_line(hits[i], resident[i], "hit while the class waits for an MSHR");
          if (hits[i].done_cycle >= waiter.done_cycle || hits[i].latency() > ISOLATION_P99_LIMIT)
            env.error($sformatf(
                      "round %0d: hit %0d answered %0d cycles after ARVALID, the waiting miss in cycle %0d and the hit in %0d",
                      round,
                      i,
                      hits[i].latency(),
                      waiter.done_cycle,
                      hits[i].done_cycle
                      ));
        end
        lookups_of(waiter.addr, TRACE_READ, waiter.accept_cycle, found);
        if (found.size() != 1 || found[0].kind != LOOKUP_ALLOCATE)
          env.error($sformatf(
                    "round %0d: waiting miss completed %0d lookups, first %s",
                    round,
                    found.size(),
                    found.size() != 0 ? kind_name(
                        found[0].kind
                    ) : "none"
                    ));
        if (waits_of(waiter.addr, waiter.accept_cycle) == 0)
          env.error($sformatf("round %0d: the third miss never waited at MSHR MAX 2", round));
        completed_okay(waiter, "miss that waited for an MSHR");
        env.reg_write(REG_MSHR_QUOTA + 12'(4 * cls), 32'h1001);
      end
      finish_idle();
    endtask

    // Requests waiting for one line leave in the order they first waited
    task test_replay_line_order();
      int classes[$];
      int rounds = arg("ROUNDS", 6);
      begin_room_test(ROOM_INTERCONNECT);
      for (int round = 0; round < rounds; round++) begin
        bit [47:0] busy = lone_line();
        bit [47:0] line = lone_line();
        bit [7:0] ids[$];
        atc_req blocker;
        atc_req reqs[$];
        trace_event_t found[$];
        int picked[int];
        longint since;

        classes.delete();
        while (classes.size() < 5) begin
          int cls = $urandom_range(15);
          if (!picked.exists(cls)) begin
            picked[cls] = 1;
            classes.push_back(cls);
          end
        end
        distinct_ids(5, ids);
        env.reg_write(REG_MSHR_QUOTA + 12'(4 * classes[0]), 32'h0101);
        env.memory.fixed_latency = 1;
        env.memory.min_latency = 300;
        since = env.cycle;
        blocker = post_read(random_id(), busy, classes[0]);
        env.wait_cycles(20);

        // The first request waits for its class's MSHR, the others for it
        for (int i = 0; i < 5; i++) begin
          if (i % 2 == 1)
            reqs.push_back(post_write(ids[i], line, classes[i], random_line(), partial_strobe()));
          else reqs.push_back(post_read(ids[i], line, classes[i]));
          env.wait_cycles($urandom_range(6, 3));
        end
        env.wait_done(blocker);
        env.memory.fixed_latency = 0;
        env.memory.min_latency   = 20;
        wait_all(reqs);

        found.delete();
        foreach (env.trace_log[k])
        if (env.trace_log[k].cycle >= since && env.trace_log[k].laddr == line[47:9] &&
              env.trace_log[k].kind != LOOKUP_WAIT && env.trace_log[k].kind != LOOKUP_INSTALL &&
              (env.trace_log[k].op == TRACE_READ || env.trace_log[k].op == TRACE_WRITE))
          found.push_back(env.trace_log[k]);
        if (found.size() != 5) begin
          env.error($sformatf(
                    "round %0d: %0d completed lookups of the line, expected 5", round, found.size()
                    ));
        end else begin
          foreach (found[i])
          if (found[i].cls != classes[i] || found[i].op != (i % 2))
            env.error($sformatf(
                      "round %0d: lookup %0d of the line was class %0d op %0d, expected class %0d op %0d",
                      round,
                      i,
                      found[i].cls,
                      found[i].op,
                      classes[i],
                      i % 2
                      ));
          if (found[0].kind != LOOKUP_ALLOCATE)
            env.error($sformatf(
                      "round %0d: first lookup of the line was %s", round, kind_name(found[0].kind)
                      ));
        end
        foreach (reqs[i]) completed_okay(reqs[i], "request waiting for the line");
        env.reg_write(REG_MSHR_QUOTA + 12'(4 * classes[0]), 32'h1001);
      end
      finish_idle();
    endtask

    // A class at its MSHR maximum with the limit half of the queue full is
    // held, and other classes go on meanwhile
    task test_replay_class_held();
      int held;
      int free;
      atc_req held_reqs[$];
      atc_req free_reqs[$];
      bit [47:0] free_lines[$];
      bit [47:0] held_lines[$];
      trace_event_t found[$];
      longint since;
      int latency = 400;
      int rounds = arg("ROUNDS", 3);
      begin_room_test(ROOM_INTERCONNECT);
      for (int round = 0; round < rounds; round++) begin
        held = $urandom_range(15);
        free = other_class(held);
        env.reg_write(REG_MSHR_QUOTA + 12'(4 * held), 32'h0101);
        free_lines.delete();
        held_lines.delete();
        held_reqs.delete();
        free_reqs.delete();
        for (int i = 0; i < 6; i++) free_lines.push_back(lone_line());
        foreach (free_lines[i]) begin
          atc_req req = post_read(random_id(), free_lines[i], free);
          env.wait_done(req);
        end
        env.memory.fixed_latency = 1;
        env.memory.min_latency = latency;
        since = env.cycle;

        // One miss in the MSHR, four parked at the limit, two more held back
        for (int i = 0; i < 7; i++) begin
          held_lines.push_back(lone_line());
          held_reqs.push_back(post_read(8'(128 + $urandom_range(127)), held_lines[i], held));
          env.wait_cycles(3);
        end
        env.wait_cycles(30);

        // Hits and misses of another class meanwhile
        foreach (free_lines[i]) begin
          // IDs apart from the held class's, so ID order does not tie them
          free_reqs.push_back(post_read(8'($urandom_range(127)), free_lines[i], free));
          free_reqs.push_back(post_read(8'($urandom_range(127)), lone_line(), free));
          env.wait_cycles(2);
        end
        wait_all(free_reqs);
        foreach (free_reqs[i]) begin
          int limit = i % 2 == 0 ? ISOLATION_P99_LIMIT : latency + 60;
          completed_okay(free_reqs[i], "request of the other class");
          if (free_reqs[i].latency() > limit)
            env.error($sformatf(
                      "round %0d: %s took %0d cycles, limit %0d",
                      round,
                      free_reqs[i].describe(),
                      free_reqs[i].latency(),
                      limit
                      ));
        end
        if (first_done(held_reqs) >= 0 && in_flight(held_reqs) < 6)
          env.error($sformatf(
                    "round %0d: %0d requests of the class at MSHR MAX 1 done within one memory latency",
                    round,
                    7 - in_flight(
                        held_reqs
                    )
                    ));

        env.memory.fixed_latency = 0;
        env.memory.min_latency   = 20;
        wait_all(held_reqs);
        foreach (held_reqs[i]) completed_okay(held_reqs[i], "request of the held class");

        // One MSHR at a time, handed to the oldest waiting miss
        for (int i = 0; i < 7; i++) begin
          lookups_of(held_lines[i], TRACE_READ, since, found);
          if (found.size() != 1 || found[0].kind != LOOKUP_ALLOCATE)
            env.error($sformatf("round %0d: miss %0d completed %0d lookups", round, i, found.size()
                      ));
          else if (i > 0 && held_reqs[i].done_cycle < held_reqs[i-1].done_cycle)
            env.error($sformatf(
                      "round %0d: miss %0d answered before the older miss %0d", round, i, i - 1));
        end
        env.reg_write(REG_MSHR_QUOTA + 12'(4 * held), 32'h1001);
      end
      finish_idle();
    endtask

    // Releases and parks in one cycle, at buffer cap 1 and MSHR maximum 1
    task test_replay_release_park();
      int ops = arg("OPS", 3000);
      int classes[$];
      bit [47:0] lines[$];
      longint b_cycles[$];
      int collisions = 0;
      int parks = 0;
      longint since;
      begin_room_test(arg("ROOM", 1) ? ROOM_INTERCONNECT : ROOM_IGNORE);
      env.watchdog_limit = 3000;
      classes.push_back($urandom_range(15));
      classes.push_back(other_class(classes[0]));
      foreach (classes[i]) begin
        env.set_way_mask(classes[i], some_ways(1));
        env.reg_write(REG_MSHR_QUOTA + 12'(4 * classes[i]), 32'h0101);
      end
      env.reg_write(REG_WB_CAP, 1);
      for (int s = 0; s < 2; s++) begin
        int set = fresh_set();
        for (int t = 0; t < 6; t++) lines.push_back(fresh_line(set));
      end
      env.memory.min_latency = 8;
      env.memory.max_latency = 40;
      env.wait_cycles(12);
      since = env.cycle;
      fork
        begin
          while (1) begin
            @(posedge env.vif.clk);
            if (env.vif.m_axi_bvalid === 1'b1 && env.vif.m_axi_bready === 1'b1)
              b_cycles.push_back(env.cycle);
          end
        end
      join_none

      // Writes make every victim dirty; four IDs keep several in flight
      for (int i = 0; i < ops; i++) begin
        int cls = classes[$urandom_range(1)];
        bit [47:0] line = lines[$urandom_range(lines.size()-1)];
        bit [7:0] id = 8'($urandom_range(3));
        env.wait_outstanding_below(8);
        if ($urandom_range(99) < 60)
          void'(post_write(
              id, line, cls, random_line(), $urandom_range(1) ? '1 : partial_strobe()
          ));
        else void'(post_read(id, line, cls));
        if ($urandom_range(7) == 0) env.wait_cycles($urandom_range(5));
      end
      env.drain();

      // Parks within a cycle of a buffer release
      foreach (env.trace_log[k])
        if (env.trace_log[k].cycle >= since && env.trace_log[k].kind == LOOKUP_WAIT &&
            env.trace_log[k].op != TRACE_MAINT) begin
          parks++;
          foreach (b_cycles[j])
          if (b_cycles[j] >= env.trace_log[k].cycle - 1 && b_cycles[j] <= env.trace_log[k].cycle + 1)
            begin
            collisions++;
            break;
          end
        end
      env.note($sformatf(
               "%0d parks, %0d within a cycle of a write-back B, %0d Bs",
               parks,
               collisions,
               b_cycles.size()
               ));
      if (collisions < 5) env.error($sformatf("only %0d parks met a buffer release", collisions));
      read_back_lines(lines, classes[0]);
      finish_idle();
    endtask

    // Writes of different IDs overlapped, so the scoreboard judges the data
    task read_back_lines(bit [47:0] lines[$], int cls);
      foreach (lines[i]) begin
        atc_req req = post_read(random_id(), lines[i], cls);
        env.wait_done(req);
        completed_okay(req, "line read back");
      end
    endtask

    // ------------------------------------------------------------------
    // Write-back buffer copies

    // Polls of an evicted dirty line while memory holds its B: every poll is
    // answered from the buffer entry, the line is never fetched
    task test_wbb_copy_poll();
      int single;
      int rounds = arg("ROUNDS", 4);
      begin_test();
      env.exact = 1;
      single = $urandom_range(15);
      env.set_way_mask(single, some_ways(1));
      env.wait_cycles(12);
      for (int round = 0; round < rounds; round++) begin
        int set = fresh_set();
        bit [47:0] line = fresh_line(set);
        bit [47:0] other = fresh_line(set);
        int fetches_before;
        int write_backs;
        atc_req req;
        bit strb_full = $urandom_range(1);

        exact_op(1, any_offset(line), single, random_line(), strb_full ? '1 : partial_strobe(),
                 req);
        wait_memory_quiet();
        write_backs = wb_count.exists(line) ? wb_count[line] : 0;
        fetches_before = env.memory.fetch_count.exists(line) ? env.memory.fetch_count[line] : 0;

        env.memory.b_stall = 1;
        exact_op(0, any_offset(other), single, 0, 0, req);
        for (int i = 0; i < 500 && !(wb_count.exists(line) && wb_count[line] > write_backs); i++)
        env.wait_cycles(1);
        if (!wb_count.exists(line) || wb_count[line] == write_backs) begin
          env.error($sformatf("round %0d: %010h was not written back", round, line[47:9]));
          env.memory.b_stall = 0;
          continue;
        end

        // Each poll is checked against the model: kind, way and data
        for (int i = 0; i < 12; i++) begin
          int cls = i % 3 == 0 ? single : other_class(single);
          exact_op(0, any_offset(line), cls, 0, 0, req);
          env.progress();
          if (req.latency() > 200)
            env.error($sformatf("round %0d: poll %0d took %0d cycles", round, i, req.latency()));
          env.wait_cycles($urandom_range(3));
        end
        if (env.memory.fetch_count.exists(line) && env.memory.fetch_count[line] != fetches_before)
          env.error($sformatf(
                    "round %0d: %010h fetched %0d times while its write-back had no B",
                    round,
                    line[47:9],
                    env.memory.fetch_count[line] - fetches_before
                    ));
        if (!env.memory.b_stall || env.memory.wb_outstanding == 0)
          env.error($sformatf("round %0d: the write-back got its B during the polls", round));
        env.memory.b_stall = 0;
        env.progress();
        wait_memory_quiet();
      end
      wait_idle(500);
      check_counters(1);
    endtask

    // Lines read every cycle hold no buffer entry once its B is in: a line
    // cleaned by maintenance, and a line of the reading class copied back
    // from its dirty eviction. At caps of 1 a second clean must complete and
    // a dirty eviction of the reading class must go through.
    task test_wbb_clean_cap1();
      int reader;
      bit [47:0] cleaned;
      bit [47:0] second;
      bit [47:0] copied;
      bit [47:0] copied_evictor;
      bit [47:0] victim;
      bit [47:0] evictor;
      int set;
      atc_req req;
      bit done;
      int write_backs;
      longint lookups_before;
      longint hits_before;
      bit [47:0] written[$];
      begin_test();
      reader = $urandom_range(15);
      env.reg_write(REG_WB_MAINT, 1);
      env.reg_write(REG_WB_CAP, 1);
      env.set_way_mask(reader, some_ways(1));
      env.wait_cycles(12);
      cleaned = lone_line();
      second = lone_line();
      set = fresh_set();
      copied = fresh_line(set);
      copied_evictor = fresh_line(set);
      set = fresh_set();
      victim = fresh_line(set);
      evictor = fresh_line(set);
      req = post_write(random_id(), cleaned, reader, random_line(), '1);
      env.wait_done(req);
      req = post_write(random_id(), second, reader, random_line(), '1);
      env.wait_done(req);

      // Clean one line, its B arrives normally
      clean_range(cleaned, 1);
      maint_idle_within(3000, done);
      if (!done) env.error("the first clean did not complete");

      // Evict a dirty line of the class and read it back while memory holds
      // the B, so the read copies it and the line is valid beside its entry
      req = post_write(random_id(), copied, reader, random_line(), '1);
      env.wait_done(req);
      wait_memory_quiet();
      write_backs = wb_count.exists(copied) ? wb_count[copied] : 0;
      env.memory.b_stall = 1;
      req = post_read(random_id(), copied_evictor, reader);
      for (int i = 0; i < 500 && !(wb_count.exists(copied) && wb_count[copied] > write_backs); i++)
        env.wait_cycles(1);
      req = post_read(random_id(), copied, reader);
      for (int i = 0; i < 300 && !req.done; i++) env.wait_cycles(1);
      if (!req.done) env.error("read of a dirty line in the buffer waited for B");
      env.memory.b_stall = 0;
      env.progress();
      env.wait_done(req);
      wait_memory_quiet();

      // Both lines read back to back from here on, all hits
      stream_stop = 0;
      lookups_before = env.trace_done[reader];
      hits_before = env.trace_hit[reader];
      fork
        begin
          int count = 0;
          stream_running = 1;
          while (!stream_stop) begin
            while (env.requester.ar_queue.size() < 2) begin
              void'(post_read(8'($urandom_range(3)), count % 2 == 0 ? cleaned : copied, reader));
              count++;
            end
            env.wait_cycles(1);
          end
          stream_running = 0;
        end
      join_none
      env.wait_cycles(100);

      clean_range(second, 1);
      maint_idle_within(3000, done);
      if (!done) env.error("a clean waited while a cleaned line was read every cycle");

      req = post_write(random_id(), victim, reader, random_line(), '1);
      env.wait_done(req);
      write_backs = wb_count.exists(victim) ? wb_count[victim] : 0;
      req = post_read(random_id(), evictor, reader);
      for (int i = 0; i < 3000 && !req.done; i++) env.wait_cycles(1);
      if (!req.done)
        env.error("a dirty eviction of the reading class waited while its lines were read");
      if (!wb_count.exists(victim) || wb_count[victim] == write_backs)
        env.error($sformatf("the victim %010h was not written back", victim[47:9]));
      stream_stop = 1;
      while (stream_running) env.wait_cycles(1);
      env.drain();
      env.note($sformatf(
               "%0d lookups of the reading class while streaming, %0d hits",
               env.trace_done[reader] - lookups_before,
               env.trace_hit[reader] - hits_before
               ));
      if (env.trace_done[reader] - lookups_before < 200) env.error("too few back-to-back reads");
      written.push_back(cleaned);
      written.push_back(copied);
      written.push_back(victim);
      foreach (written[i]) begin
        req = post_read(random_id(), written[i], reader);
        env.wait_done(req);
        expect_line(req, written[i], "line read back");
      end
      finish_idle();
    endtask
  endclass

endpackage
