// Tests of class quotas, room bits, slice room, isolation and bounded waits

package atc_hn_tb_quota_tests_pkg;
  import atc_hn_tb_pkg::*;
  import atc_hn_tb_tests_pkg::*;
  import atc_hn_tb_cex_tests_pkg::*;
  import atc_hn_tb_perr_tests_pkg::*;
  import atc_hn_tb_reg_tests_pkg::*;

  localparam bit [11:0] REG_TRK_QUOTA = 12'h100;
  localparam bit [11:0] REG_BIB_QUOTA = 12'h140;

  class atc_hn_quota_tests extends atc_hn_reg_tests;
    // Quotas as written
    int trk_reserve[HN_CLASSES];
    int trk_max[HN_CLASSES];
    int bib_reserve[HN_CLASSES];
    int bib_max[HN_CLASSES];

    // Room monitor
    bit watching;
    bit room_exact;
    int retire_slack;
    int unsigned room_high_checks;
    int unsigned room_low_checks;
    int unsigned reserve_checks;
    int unsigned ambiguous;
    int unsigned ready_low_cycles;
    int peak[HN_CLASSES];

    // Lines allocated per set, and the requests of a stream
    bit [47:0] set_lines[int][$];
    atc_hn_request streamed[$];

    function new(atc_hn_env env);
      super.new(env);
      foreach (trk_reserve[c]) begin
        trk_reserve[c] = 1;
        trk_max[c] = HN_TRACKERS;
        bib_reserve[c] = 0;
        bib_max[c] = HN_BIB_ENTRIES;
      end
      retire_slack = plusarg("ROOM_SLACK", 8);
    endfunction

    task run(string name);
      case (name)
        "hn_room_quota": test_room_quota();
        "hn_room_quota.all_classes": test_room_quota_all();
        "hn_room_ignored": test_room_ignored();
        "hn_slice_room": test_slice_room();
        "hn_isolation": test_isolation();
        "hn_bib_quota": test_bib_quota();
        "hn_bounded_wait.bib": test_bounded_bib();
        "hn_bounded_wait.set": test_bounded_set();
        "hn_bounded_wait.quota": test_bounded_quota();
        "hn_compack_wb_buffer.class_max": test_compack_class_max();
        "hn_full_rate": test_full_rate();
        default: begin
          super.run(name);
          return;
        end
      endcase
      watching = 0;
      env.finish();
    endtask

    // Quota registers. A new quota applies from the fourth cycle after the
    // access phase, so we wait that long before any request depends on it.
    task set_trk_quota(int c, int reserve, int max);
      env.reg_write(REG_TRK_QUOTA + 12'(4 * c), {17'd0, 7'(max), 1'b0, 7'(reserve)});
      env.expect_reg(REG_TRK_QUOTA + 12'(4 * c), 32'h7F7F, {17'd0, 7'(max), 1'b0, 7'(reserve)},
                     $sformatf("TRK_QUOTA[%0d]", c));
      trk_reserve[c] = reserve;
      trk_max[c] = max;
      env.wait_cycles(4);
    endtask

    task set_bib_quota(int c, int reserve, int max);
      env.reg_write(REG_BIB_QUOTA + 12'(4 * c), {19'd0, 5'(max), 3'd0, 5'(reserve)});
      env.expect_reg(REG_BIB_QUOTA + 12'(4 * c), 32'h1F1F, {19'd0, 5'(max), 3'd0, 5'(reserve)},
                     $sformatf("BIB_QUOTA[%0d]", c));
      bib_reserve[c] = reserve;
      bib_max[c] = max;
      env.wait_cycles(4);
    endtask

    // Tracker quota rule
    function bit pool_open(int held[HN_CLASSES]);
      int free = HN_TRACKERS;
      int unused = 0;
      foreach (held[d]) begin
        free -= held[d];
        if (trk_reserve[d] > held[d]) unused += trk_reserve[d] - held[d];
      end
      return free > unused;
    endfunction

    function bit may_take(int c, int held[HN_CLASSES]);
      return held[c] < trk_max[c] && (held[c] < trk_reserve[c] || pool_open(held));
    endfunction

    // Room bits against the rule. The model holds an entry from the handshake
    // to the last port event of its transaction, and the tracker holds it a
    // little longer, until the cycle after its retire. An entry whose last
    // event is within retire_slack cycles is therefore counted both ways, and
    // a bit is checked only where both counts give the same answer.
    function void check_room(bit [15:0] room, int low[HN_CLASSES], int high[HN_CLASSES]);
      foreach (low[c]) begin
        if (low[c] > peak[c]) peak[c] = low[c];

        // Up to two requests of a class may wait in the holding buffer
        if (low[c] > trk_max[c] + (room_exact ? 0 : 2))
          env.error($sformatf("class %0d holds %0d tracker entries, MAX %0d", c, low[c], trk_max[c]));
      end
      if (!room_exact) return;

      if (!env.vif.s_req_ready) begin
        ready_low_cycles++;
        env.error("s_req_ready low for an interconnect that follows the room bits");
      end
      foreach (low[c]) begin
        if (may_take(c, high)) begin
          room_high_checks++;
          if (high[c] < trk_reserve[c] && !pool_open(high)) reserve_checks++;
          if (!room[c])
            env.error($sformatf("s_req_room[%0d] low, class holds %0d of MAX %0d RESERVE %0d, %0d held in all",
                                c, high[c], trk_max[c], trk_reserve[c], total(high)));
        end else if (!may_take(c, low)) begin
          room_low_checks++;
          if (room[c])
            env.error($sformatf("s_req_room[%0d] high, class holds %0d of MAX %0d RESERVE %0d, %0d held in all",
                                c, low[c], trk_max[c], trk_reserve[c], total(low)));
        end else begin
          ambiguous++;
        end
      end
    endfunction

    function int total(int held[HN_CLASSES]);
      int sum = 0;
      foreach (held[c]) sum += held[c];
      return sum;
    endfunction

    // Per cycle, after the env has sampled the cycle's handshakes
    task watch_room();
      int previous[HN_CLASSES];
      int now[HN_CLASSES];
      int low[HN_CLASSES];
      int high[HN_CLASSES];
      int ring[16][HN_CLASSES];
      int head = 0;
      if (retire_slack > 15) retire_slack = 15;
      foreach (ring[i, c]) ring[i][c] = 0;
      env.model.entries_by_class(previous);
      while (watching) begin
        bit [15:0] room;
        bit req_fire;
        int cls;
        @(negedge env.vif.clk);
        #2;
        if (!watching) break;
        room = env.vif.s_req_room;
        req_fire = env.vif.s_req_valid && env.vif.s_req_ready;
        cls = env.vif.s_req_cls;

        // Room of this cycle, from the entries at the end of the previous one
        low = previous;
        high = previous;
        for (int i = 1; i <= retire_slack; i++)
          foreach (high[c]) high[c] += ring[(head + 16 - i) % 16][c];
        check_room(room, low, high);

        // Retires of this cycle as the model saw them
        env.model.entries_by_class(now);
        foreach (now[c]) ring[head][c] = previous[c] + int'(req_fire && cls == c) - now[c];
        head = (head + 1) % 16;
        previous = now;
      end
    endtask

    task start_watch(bit exact);
      room_exact = exact;
      watching = 1;
      fork
        watch_room();
      join_none
    endtask

    function void report_watch(string what);
      string peaks = "";
      for (int c = 0; c < 8; c++) peaks = {peaks, $sformatf(" %0d", peak[c])};
      $display("%s: room bits checked high %0d, low %0d, by reserve %0d, undecided %0d; peak entries of classes 0-7:%s",
               what, room_high_checks, room_low_checks, reserve_checks, ambiguous, peaks);
    endfunction

    // Latency of one read: request to AR plus R to completion, or -1
    function int read_latency(atc_hn_request t);
      longint ar = -1;
      longint r = -1;
      longint cmp = -1;
      int id = -1;
      foreach (env.ar_log[i])
        if (env.ar_log[i].addr == t.addr && env.ar_log[i].cycle >= t.accept_cycle) begin
          ar = env.ar_log[i].cycle;
          id = env.ar_log[i].id;
          break;
        end
      foreach (env.r_log[i])
        if (id >= 0 && env.r_log[i].addr == 48'(id) && env.r_log[i].cycle > ar) begin
          r = env.r_log[i].cycle;
          break;
        end
      foreach (env.cmp_log[i])
        if (env.cmp_log[i].node == t.src && env.cmp_log[i].txn == t.txn) cmp = env.cmp_log[i].cycle;
      if (ar < 0 || r < 0 || cmp < 0) return -1;
      return int'(ar - t.accept_cycle) + int'(cmp - r);
    endfunction

    function longint first_ar(bit [47:0] addr, longint since);
      foreach (env.ar_log[i]) if (env.ar_log[i].addr == addr && env.ar_log[i].cycle >= since) return env.ar_log[i].cycle;
      return -1;
    endfunction

    function longint first_aw(bit [47:0] addr, longint since);
      foreach (env.aw_log[i]) if (env.aw_log[i].addr == addr && env.aw_log[i].cycle >= since) return env.aw_log[i].cycle;
      return -1;
    endfunction

    task wait_all(ref atc_hn_request list[$]);
      foreach (list[i]) wait_done(list[i]);
    endtask

    // Every filter set full of clean lines held E by nodes 0 to 7
    task fill_filter(int first_set = 0);
      atc_hn_request t[$];
      if (sets > 4) $fatal(1, "%s needs the SET_W=2 build", env.test_name);
      for (int i = 0; i < (sets - first_set) * HN_WAYS; i++) begin
        int set = first_set + i % (sets - first_set);
        bit [47:0] x = fresh(set);
        set_lines[set].push_back(x);
        t.push_back(env.nodes[i % 8].issue(REQ_READ_SHARED, x));
      end
      wait_all(t);
      env.wait_quiet();
    endtask

    // A new line of the set, remembered for later
    function bit [47:0] set_fresh(int set);
      bit [47:0] x = fresh(set);
      set_lines[set].push_back(x);
      return x;
    endfunction

    function void hold_bib(bit on);
      for (int id = HN_TRACKERS; id < HN_SLOTS; id++) env.hold_srsp_id[id] = on;
    endfunction

    // BIB snoops logged at or after a cycle
    function int bib_snoops_since(longint since);
      int count = 0;
      foreach (env.snp_log[i]) if (env.snp_log[i].id >= HN_TRACKERS && env.snp_log[i].cycle >= since) count++;
      return count;
    endfunction

    function int first_bib_snoop(longint since);
      foreach (env.snp_log[i]) if (env.snp_log[i].id >= HN_TRACKERS && env.snp_log[i].cycle >= since) return i;
      return -1;
    endfunction

    // Cycle of the last snoop response with this ID, or -1
    function longint response_cycle(int id, longint since);
      longint cycle = -1;
      foreach (env.srsp_log[i]) if (env.srsp_log[i].id == id && env.srsp_log[i].cycle >= since) cycle = env.srsp_log[i].cycle;
      return cycle;
    endfunction

    // One evicting ReadShared of a new line, and the ID of the BIB entry it took
    task evict_one(int node, int set, int cls, output atc_hn_request t, output int id);
      longint since = env.cycle;
      t = env.nodes[node].issue(REQ_READ_SHARED, set_fresh(set), cls);
      wait_done_within(t, 1000, $sformatf("eviction of class %0d", cls));
      env.wait_cycles(4);
      id = -1;
      foreach (env.snp_log[i])
        if (env.snp_log[i].id >= HN_TRACKERS && env.snp_log[i].cycle >= since) id = env.snp_log[i].id;
      if (id < 0) env.error($sformatf("allocation of class %0d in a full filter made no BIB snoop", cls));
    endtask

    // Release the held responses of one BIB entry and wait for them. The ID is
    // held again at once, because the next eviction may take the same entry.
    task free_bib(int id, output longint freed);
      longint since = env.cycle;
      longint stop = env.cycle + 200;
      env.hold_srsp_id[id] = 0;
      freed = -1;
      while (freed < 0 && env.cycle < stop) begin
        env.wait_cycles(1);
        if (!env.snp_pending[id]) freed = response_cycle(id, since);
      end
      env.hold_srsp_id[id] = 1;
      if (freed < 0) $fatal(1, "responses of BIB snoop %0d never went out", id);
    endtask

    // Test 1: quotas with an interconnect that follows the room bits
    task test_room_quota();
      int ops = plusarg("OPS", 8);
      start(0);
      set_trk_quota(0, 4, 8);
      set_trk_quota(1, 2, 64);
      set_trk_quota(2, 1, 3);
      set_trk_quota(3, 10, 20);
      random_setup(plusarg("LINES", 96), 16, 16, ops);
      foreach (env.nodes[n]) begin
        env.nodes[n].classes.delete();
        env.nodes[n].classes.push_back(n / 8);
      end

      // Class 1 is heavy and fills the shared entries, class 3 comes in bursts
      for (int n = 8; n < 16; n++) begin
        env.nodes[n].max_open = plusarg("OPEN", 8);
        env.nodes[n].ops_left = 2 * ops;
      end
      for (int n = 24; n < 32; n++) env.nodes[n].issue_pct = 4;
      env.follow_room = 1;
      env.snp_ready_pct = 90;
      env.cmp_ready_pct = 90;
      start_watch(1);
      wait_ops_done();
      env.wait_quiet();
      watching = 0;
      report_watch("hn_room_quota");
      if (room_low_checks == 0) env.error("no class ever met its quota, so no room bit was checked low");
      if (reserve_checks == 0) env.error("no class ever entered by its reserve alone");
      if (peak[0] != trk_max[0] || peak[2] != trk_max[2])
        env.error($sformatf("classes 0 and 2 peaked at %0d and %0d entries, the test needs them at MAX",
                            peak[0], peak[2]));
    endtask

    // Test 1b: every class at a small maximum, two nodes a class
    task test_room_quota_all();
      int ops = plusarg("OPS", 6);
      start(0);
      for (int c = 0; c < HN_CLASSES; c++) set_trk_quota(c, 1, 2);
      random_setup(plusarg("LINES", 96), 16, 16, ops);
      foreach (env.nodes[n]) begin
        env.nodes[n].classes.delete();
        env.nodes[n].classes.push_back(n % HN_CLASSES);
        env.nodes[n].max_open = 4;
      end
      env.follow_room = 1;
      start_watch(1);
      wait_ops_done();
      env.wait_quiet();
      watching = 0;
      report_watch("hn_room_quota.all_classes");
      if (room_low_checks == 0) env.error("no class ever met its quota, so no room bit was checked low");
      foreach (peak[c])
        if (peak[c] != trk_max[c])
          env.error($sformatf("class %0d peaked at %0d entries, the test needs it at MAX %0d", c, peak[c], trk_max[c]));
    endtask

    // Test 2: the example of Acceptance and room, with requests that ignore the room bits
    task test_room_ignored();
      atc_hn_request held[$];
      atc_hn_request fifth;
      atc_hn_request passer;
      atc_hn_request sixth;
      atc_hn_request same_line;
      longint since;
      longint ack_cycle;
      longint rise;
      int latency;
      start(0);
      large_caches();
      env.mem.set_fixed(20);
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      set_trk_quota(3, 1, 4);

      // Four class 3 requests in flight, held by their CompAcks
      env.park_acks = 1;
      for (int i = 0; i < 4; i++) held.push_back(env.nodes[1 + i].issue(REQ_READ_SHARED, fresh(), 3));
      wait_all(held);
      env.wait_cycles(8);
      for (int i = 0; i < 20; i++) begin
        bit [15:0] want = 16'hFFFF & ~16'h0008;
        if (env.vif.s_req_room != want)
          env.error($sformatf("room %h with class 3 at its MAX and the holding buffer empty, expected %h",
                              env.vif.s_req_room, want));
        env.wait_cycles(1);
      end

      // A fifth waits in the holding buffer, and every room bit falls
      fifth = env.nodes[5].issue(REQ_READ_SHARED, fresh(), 3);
      wait_accepted(fifth);
      env.wait_cycles(2);
      for (int i = 0; i < 40; i++) begin
        if (env.vif.s_req_room != 0) env.error($sformatf("room %h while a request waits in the holding buffer", env.vif.s_req_room));
        if (!env.vif.s_req_ready) env.error("s_req_ready low with one request in the holding buffer");
        env.wait_cycles(1);
      end

      // Class 5 to another line passes it and keeps its latency
      env.clear_logs();
      passer = env.nodes[6].issue(REQ_READ_SHARED, fresh(), 5);
      wait_done_within(passer, 200, "class 5 request behind a waiting class 3 request");
      env.wait_cycles(4);
      latency = read_latency(passer);
      $display("hn_room_ignored: class 5 read passed with added latency %0d", latency);
      if (latency < 0 || latency > 8)
        env.error($sformatf("class 5 read behind a waiting class 3 request: added latency %0d, limit 8", latency));
      if (fifth.done || first_ar(fifth.addr, 0) >= 0) env.error("class 3 request over its MAX was looked up");

      // A sixth fills the buffer, and the channel stalls until class 3 frees an entry
      sixth = env.nodes[7].issue(REQ_READ_SHARED, fresh(), 3);
      wait_accepted(sixth);
      since = env.cycle;
      env.wait_cycles(1);
      for (int i = 0; i < 200; i++) begin
        if (env.vif.s_req_ready) env.error($sformatf("s_req_ready high %0d cycles into the stall", i + 1));
        if (env.vif.s_req_room != 0) env.error($sformatf("room %h with the holding buffer full", env.vif.s_req_room));
        env.wait_cycles(1);
      end

      // Released after this cycle's sample, so that the CompAck goes out in the next cycle
      #2;
      if (!env.release_ack(held[0].addr)) $fatal(1, "no parked CompAck of the first class 3 request");

      // The retire follows the CompAck, the fifth enters the cycle after it, and
      // READY rises the cycle after that. The retire itself may lag the CompAck
      // by the same slack as in the room check.
      ack_cycle = -1;
      rise = -1;
      for (int i = 0; i < 40 && rise < 0; i++) begin
        env.wait_cycles(1);
        #2;
        if (ack_cycle < 0 && env.vif.s_ack_valid && env.vif.s_ack_ready) ack_cycle = env.cycle;
        else if (ack_cycle < 0 && env.vif.s_req_ready) env.error("s_req_ready rose before the class 3 CompAck");
        if (ack_cycle >= 0 && env.cycle > ack_cycle && env.vif.s_req_ready) rise = env.cycle;
      end
      $display("hn_room_ignored: stall from cycle %0d, CompAck at %0d, s_req_ready high again at %0d",
               since + 1, ack_cycle, rise);
      if (rise < 0 || rise - ack_cycle > retire_slack + 2)
        env.error($sformatf("s_req_ready not high within %0d cycles of the retiring CompAck (at %0d, rose at %0d)",
                            retire_slack + 2, ack_cycle, rise));

      // The sixth now waits alone, and a class 5 request for its line may not pass it
      env.wait_cycles(4);
      if (first_ar(sixth.addr, 0) >= 0) env.error("sixth class 3 request looked up with its class at MAX");
      env.clear_logs();
      same_line = env.nodes[8].issue(REQ_READ_SHARED, sixth.addr, 5);
      wait_accepted(same_line);
      env.wait_cycles(100);
      if (same_line.done || first_ar(sixth.addr, 0) >= 0)
        env.error("class 5 request passed a waiting class 3 request of its line");
      if (env.vif.s_req_ready) env.error("s_req_ready high with two requests in the holding buffer");

      // Everything drains in order
      env.park_acks = 0;
      env.release_all_acks();
      wait_done(fifth);
      wait_done(sixth);
      wait_done(same_line);
      if (same_line.done_cycle < sixth.done_cycle) env.error("same-line request completed first");
      env.wait_quiet();
    endtask

    // Test 3: one class without room at the slice
    task test_slice_room();
      int blocked = 4;
      int other = 9;
      int closed = plusarg("CLOSED", 1500);
      int base_read = 0;
      int base_aw = 0;
      int base_cmp = 0;
      int read_worst = 0;
      int aw_worst = 0;
      int cmp_worst = 0;
      atc_hn_request stuck[$];
      longint closed_at;
      start(0);
      large_caches();
      env.mem.set_fixed(20);
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;

      // Reads and writes of the other class one at a time, before and during
      for (int pass = 0; pass < 2; pass++) begin
        if (pass == 1) begin
          env.vif.m_axi_arroom[blocked] = 1'b0;
          env.vif.m_axi_awroom[blocked] = 1'b0;
          closed_at = env.cycle;
          for (int i = 0; i < 8; i++) stuck.push_back(env.nodes[i].issue(REQ_READ_SHARED, fresh(), blocked));
          for (int i = 0; i < 4; i++) stuck.push_back(env.nodes[16 + i].write_unique(fresh(), blocked));
          fork
            watch_slice_room(blocked, closed_at + closed);
          join_none
          env.wait_cycles(40);
        end
        for (int i = 0; i < 6; i++) begin
          atc_hn_request t;
          longint aw;
          int latency;
          env.clear_logs();
          t = env.nodes[10].issue(REQ_READ_SHARED, fresh(), other);
          wait_done(t);
          env.wait_cycles(4);
          latency = read_latency(t);
          if (pass == 0 && latency > base_read) base_read = latency;
          if (pass == 1 && latency > read_worst) read_worst = latency;
          if (latency < 0 || latency > 8)
            env.error($sformatf("class %0d read: added latency %0d, limit 8", other, latency));
          if (pass == 0) env.wait_quiet();

          t = env.nodes[24].write_unique(fresh(), other);
          wait_done(t);
          aw = first_aw(t.addr, t.accept_cycle);
          if (aw < 0) begin
            env.error("class write made no slice write");
            continue;
          end
          if (pass == 0) begin
            if (aw - t.accept_cycle > base_aw) base_aw = int'(aw - t.accept_cycle);
            if (t.done_cycle - t.accept_cycle > base_cmp) base_cmp = int'(t.done_cycle - t.accept_cycle);
            env.wait_quiet();
          end else begin
            if (aw - t.accept_cycle > aw_worst) aw_worst = int'(aw - t.accept_cycle);
            if (t.done_cycle - t.accept_cycle > cmp_worst) cmp_worst = int'(t.done_cycle - t.accept_cycle);
          end
        end
      end
      $display("hn_slice_room: class %0d beside a blocked class: read %0d (alone %0d), request to AW %0d (alone %0d), request to Comp %0d (alone %0d)",
               other, read_worst, base_read, aw_worst, base_aw, cmp_worst, base_cmp);
      if (aw_worst > base_aw || cmp_worst > base_cmp)
        env.error("class writes slower beside a class without room at the slice");

      // The blocked class's requests are all inside the home node, waiting for room
      while (env.cycle < closed_at + closed) env.wait_cycles(1);
      foreach (stuck[i]) begin
        if (!stuck[i].accepted) env.error("request of the blocked class never taken on s_req");
        if (stuck[i].done) env.error("request of the blocked class completed without its slice access");
      end
      $display("hn_slice_room: %0d requests of class %0d held %0d cycles without slice room", stuck.size(),
               blocked, closed);

      // Room again: every blocked request completes
      env.vif.m_axi_arroom[blocked] = 1'b1;
      env.vif.m_axi_awroom[blocked] = 1'b1;
      foreach (stuck[i]) wait_done_within(stuck[i], 500, "request of the class after its room returned");
      env.wait_quiet();
    endtask

    // Each cycle with the class's room bits low, ARVALID and AWVALID of the class stay low
    task watch_slice_room(int blocked, longint stop);
      while (env.cycle < stop) begin
        env.wait_cycles(1);
        #2;
        if (env.vif.m_axi_arvalid && env.vif.m_axi_aruser == blocked)
          env.error("ARVALID of a class whose m_axi_arroom bit is low");
        if (env.vif.m_axi_awvalid && env.vif.m_axi_awuser == blocked)
          env.error("AWVALID of a class whose m_axi_awroom bit is low");
      end
    endtask

    // Test 4: the isolation figure
    task test_isolation();
      int cycles = plusarg("CYCLES", 20000);
      int streamer = 1;
      int protected_cls = 2;
      bit arrivals[];
      bit [47:0] protected_lines[$];
      int alone_count;
      int alone_p99;
      int loaded_count;
      int loaded_p99;
      int tail_arrivals = 0;
      atc_hn_request t[$];
      if (sets > 4) $fatal(1, "hn_isolation needs the SET_W=2 build");
      start(0);
      large_caches();
      env.mem.set_fixed(20);
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      foreach (env.nodes[n]) env.nodes[n].capacity = 1 << 20;

      // Set 0 holds the protected lines as Shared, sets 1 to 3 the streamer's victims
      for (int i = 0; i < HN_WAYS; i++) begin
        protected_lines.push_back(fresh(0));
        t.push_back(env.nodes[12].issue(REQ_READ_SHARED, protected_lines[i]));
      end
      wait_all(t);
      t.delete();
      env.wait_quiet();
      foreach (protected_lines[i]) t.push_back(env.nodes[13].issue(REQ_READ_SHARED, protected_lines[i]));
      wait_all(t);
      t.delete();
      fill_filter(1);

      set_trk_quota(streamer, 1, 32);
      set_trk_quota(protected_cls, 8, 64);
      set_bib_quota(protected_cls, 2, 16);
      foreach (env.nodes[n]) begin
        env.nodes[n].snoop_delay_min = 10;
        env.nodes[n].snoop_delay_max = 10;
        env.nodes[n].store_on_grant = 0;
      end
      for (int n = 8; n < 12; n++) env.nodes[n].drop_after_fill = 1;
      env.follow_room = 1;
      env.logging = 0;

      // One protected arrival in four cycles on average, the same in both runs
      arrivals = new[cycles];
      foreach (arrivals[i]) arrivals[i] = $urandom_range(3) == 0;
      for (int i = cycles - 36; i < cycles; i++) tail_arrivals += arrivals[i];

      isolation_run(0, arrivals, protected_lines, streamer, protected_cls, alone_count, alone_p99);
      isolation_run(1, arrivals, protected_lines, streamer, protected_cls, loaded_count, loaded_p99);

      $display("FIGURE hn_isolation p99 %0d cycles from s_req to m_cmp with the streamer (%0d alone), target 36",
               loaded_p99, alone_p99);
      $display("FIGURE hn_isolation completions %0d with the streamer, %0d alone, in %0d cycles",
               loaded_count, alone_count, cycles);
      if (loaded_p99 > 36) env.error($sformatf("protected p99 %0d cycles, target 36", loaded_p99));

      // Only requests of the window's last 36 cycles may complete after it
      if (loaded_count + tail_arrivals < alone_count)
        env.error($sformatf("protected class completed %0d requests beside the streamer, %0d alone",
                            loaded_count, alone_count));
    endtask

    task isolation_run(bit with_streamer, bit arrivals[], bit [47:0] lines[$], int streamer,
                       int protected_cls, output int completions, output int p99);
      atc_hn_request sent[$];
      atc_hn_request in_flight[$];
      bit busy_line[bit [47:0]];
      int latencies[$];
      int backlog = 0;
      int next_node = 8;
      int next_stream = 0;
      int stream_count = 0;
      int next_line = 0;
      int unsigned bib_first;
      longint start_cycle;
      longint end_cycle;
      string run_name;
      completions = 0;

      start_cycle = env.cycle + 1;
      end_cycle = start_cycle + arrivals.size();
      bib_first = env.bib_snp_count;
      for (int i = 0; i < arrivals.size(); i++) begin
        backlog += arrivals[i];

        // Protected reads of lines with none in flight, from nodes that drop them
        for (int k = 0; k < in_flight.size(); k++)
          if (in_flight[k].done) begin
            busy_line.delete(in_flight[k].addr);
            in_flight.delete(k);
            k--;
          end
        while (backlog > 0) begin
          int tries = 0;
          while (busy_line.exists(lines[next_line]) && tries < lines.size()) begin
            next_line = (next_line + 1) % lines.size();
            tries++;
          end
          if (busy_line.exists(lines[next_line])) break;
          busy_line[lines[next_line]] = 1;
          sent.push_back(env.nodes[next_node].issue(REQ_READ_SHARED, lines[next_line], protected_cls));
          in_flight.push_back(sent[$]);
          next_line = (next_line + 1) % lines.size();
          next_node = next_node == 11 ? 8 : next_node + 1;
          backlog--;
        end

        // The streamer always has a ReadUnique of a new line ready
        if (with_streamer) begin
          int queued_stream = 0;
          for (int n = 0; n < 8; n++) queued_stream += env.nodes[n].out_q.size();
          while (queued_stream < 8) begin
            void'(env.nodes[next_stream].issue(REQ_READ_UNIQUE, fresh(1 + stream_count % 3), streamer));
            next_stream = (next_stream + 1) % 8;
            stream_count++;
            queued_stream++;
          end
        end
        env.wait_cycles(1);
      end
      foreach (sent[k]) wait_done(sent[k]);
      env.wait_quiet();

      foreach (sent[k]) begin
        if (sent[k].accept_cycle >= start_cycle && sent[k].accept_cycle < end_cycle)
          latencies.push_back(int'(sent[k].done_cycle - sent[k].accept_cycle));
        if (sent[k].done_cycle >= start_cycle && sent[k].done_cycle < end_cycle) completions++;
      end
      latencies.sort();
      p99 = latencies.size() == 0 ? -1 : latencies[(latencies.size() * 99 + 99) / 100 - 1];
      run_name = with_streamer ? "with the streamer" : "alone";
      $display("hn_isolation, %s: %0d protected requests, p99 %0d, worst %0d, %0d streamer requests, %0d back-invalidations",
               run_name, latencies.size(), p99,
               latencies.size() == 0 ? -1 : latencies[$], stream_count, env.bib_snp_count - bib_first);
      if (with_streamer && env.bib_snp_count - bib_first < arrivals.size() / 8)
        env.error("the streamer back-invalidated too little to load the home node");
    endtask

    // Test 5: BIB maximum and reserve
    task test_bib_quota();
      atc_hn_request t;
      atc_hn_request waiter;
      atc_hn_request other;
      atc_hn_request side;
      atc_hn_request batch[$];
      atc_hn_request reserved[$];
      int ids3[$];
      int id;
      longint since;
      longint freed;
      int holder_snoop;
      int other_snoop;
      start(0);
      large_caches();
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      fill_filter();
      hold_bib(1);

      // Class 3 at a BIB MAX of 3, and class 5 still allocates
      set_bib_quota(3, 0, 3);
      for (int i = 0; i < 3; i++) begin
        evict_one(8 + i, i % sets, 3, t, id);
        ids3.push_back(id);
      end
      evict_one(11, 3, 5, t, id);

      // A fourth of class 3 waits, holds the reservation, and so class 5's next
      // allocation waits too. A class 5 read that needs no victim goes on.
      since = env.cycle;
      waiter = env.nodes[12].issue(REQ_READ_SHARED, set_fresh(0), 3);
      env.wait_cycles(50);
      other = env.nodes[13].issue(REQ_READ_SHARED, set_fresh(2), 5);
      side = env.nodes[16].issue(REQ_READ_ONCE, fresh(1), 5);
      wait_done_within(side, 300, "class 5 ReadOnce that needs no BIB entry");
      env.wait_cycles(200);
      if (waiter.done || bib_snoops_since(since) != 0)
        env.error("class 3 allocated with its BIB entries at MAX");
      if (other.done)
        env.error("class 5 allocation went ahead of the reservation holder");

      // A class 3 entry frees: the holder allocates first, then class 5
      free_bib(ids3[0], freed);
      wait_done_within(waiter, 300, "class 3 allocation after a class 3 BIB free");
      wait_done_within(other, 300, "class 5 allocation after the holder");
      holder_snoop = -1;
      other_snoop = -1;
      foreach (env.snp_log[i])
        if (env.snp_log[i].id >= HN_TRACKERS && env.snp_log[i].cycle > freed) begin
          if (env.set_of(env.snp_log[i].addr) == env.set_of(waiter.addr) && holder_snoop < 0) holder_snoop = i;
          if (env.set_of(env.snp_log[i].addr) == env.set_of(other.addr) && other_snoop < 0) other_snoop = i;
        end
      if (holder_snoop < 0 || other_snoop < 0 || other_snoop < holder_snoop)
        env.error("the class 3 holder did not take the freed BIB entry previous class 5");
      hold_bib(0);
      env.wait_quiet();

      // Class 7 reserves 2 entries: class 3 stops at 14 and waits for its own free
      set_bib_quota(3, 0, 16);
      set_bib_quota(7, 2, 16);
      hold_bib(1);
      since = env.cycle;
      for (int i = 0; i < 15; i++) batch.push_back(env.nodes[8 + i % 8].issue(REQ_READ_SHARED, set_fresh(i % sets), 3));
      env.wait_cycles(400);
      if (bib_snoops_since(since) != 14)
        env.error($sformatf("class 3 took %0d BIB entries with 2 reserved for class 7, expected 14",
                            bib_snoops_since(since)));
      ids3.delete();
      foreach (env.snp_log[i]) if (env.snp_log[i].id >= HN_TRACKERS && env.snp_log[i].cycle >= since) ids3.push_back(env.snp_log[i].id);

      // Class 7 gets both reserved entries once the class 3 holder is served, and a third waits
      for (int i = 0; i < 3; i++) reserved.push_back(env.nodes[13 + i].issue(REQ_READ_SHARED, set_fresh(i % sets), 7));
      env.wait_cycles(100);
      if (ids3.size() != 0) free_bib(ids3[0], freed);
      foreach (batch[i]) wait_done_within(batch[i], 300, "class 3 allocation after its own free");

      // The interconnect's node order decides which two of the three are oldest
      env.wait_cycles(300);
      if (done_count(reserved) != 2)
        env.error($sformatf("%0d class 7 allocations completed with its reserve of 2 and no other entry free",
                            done_count(reserved)));
      if (bib_snoops_since(since) != 17)
        env.error($sformatf("%0d BIB allocations with one class 3 entry freed, expected 14, the holder and 2 of class 7",
                            bib_snoops_since(since)));
      hold_bib(0);
      wait_all(reserved);
      env.wait_quiet();
    endtask

    function int done_count(ref atc_hn_request list[$]);
      int count = 0;
      foreach (list[i]) count += list[i].done;
      return count;
    endfunction

    // Test 6: one request waits while another class streams allocations whose
    // lookups land around each wake-up. A lookup a cycle ahead of the wake-up
    // would take the resource without the reservation.
    task stream_start(int cls, int avoid_set, int count, int same_set);
      for (int i = 0; i < count; i++) begin
        int set = same_set >= 0 ? same_set : (avoid_set + 1 + i % (sets - 1)) % sets;
        streamed.push_back(env.nodes[9 + i % 5].issue(REQ_READ_SHARED, set_fresh(set), cls));
        env.wait_cycles(1);
      end
    endtask

    task test_bounded_bib();
      int rounds = plusarg("ROUNDS", 3);
      start(0);
      large_caches();
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      fill_filter();
      for (int round = 0; round < rounds; round++) begin
        atc_hn_request t;
        atc_hn_request waiter;
        int ids[$];
        int id;
        int frees = 0;
        int snoop = -1;
        int wait_set = round % sets;
        longint freed;
        longint since;

        // BIB full of held entries
        hold_bib(1);
        for (int i = 0; i < HN_BIB_ENTRIES; i++) begin
          evict_one(8 + i % 8, i % sets, 4, t, id);
          ids.push_back(id);
        end
        waiter = env.nodes[14].issue(REQ_READ_SHARED, set_fresh(wait_set), 2);
        env.wait_cycles(30);
        if (waiter.done) env.error("allocation completed with the BIB full");

        // A class 4 allocation every cycle around each free, then frees one at a time
        fork
          stream_start(4, wait_set, 24, -1);
        join_none
        env.wait_cycles(10 + round);
        while (snoop < 0 && frees < 6) begin
          free_bib(ids[frees], freed);
          if (frees == 0) since = freed;
          frees++;
          for (int i = 0; i < 60 && snoop < 0; i++) begin
            env.wait_cycles(1);
            foreach (env.snp_log[k])
              if (snoop < 0 && env.snp_log[k].id >= HN_TRACKERS && env.snp_log[k].cycle > since
                  && env.set_of(env.snp_log[k].addr) == wait_set)
                snoop = k;
          end
        end
        env.wait_cycles(4);
        if (snoop < 0) begin
          env.error($sformatf("round %0d: waiting request took no BIB entry after %0d frees", round, frees));
        end else begin
          int taken = 0;
          foreach (env.snp_log[k])
            if (env.snp_log[k].id >= HN_TRACKERS && env.snp_log[k].cycle > since && k < snoop) taken++;
          $display("FIGURE hn_bounded_wait.bib round %0d: wait of %0d BIB frees (%0d taken by younger requests), %0d cycles from the first free to its BIB snoop",
                   round, frees, taken, env.snp_log[snoop].cycle - since);
          if (taken != 0 || frees > 1)
            env.error($sformatf("round %0d: the oldest waiting request waited %0d BIB frees while younger ones took %0d, bound 1",
                                round, frees, taken));
        end
        hold_bib(0);
        wait_done(waiter);
        wait_all(streamed);
        streamed.delete();
        env.wait_quiet();
      end
    endtask

    // Every way of the set busy with a transaction whose CompAck is parked
    task busy_set(int set, ref bit [47:0] lines[$]);
      atc_hn_request t[$];
      lines.delete();
      for (int i = 0; i < set_lines[set].size(); i++)
        if (env.model.filter_valid(set_lines[set][i])) lines.push_back(set_lines[set][i]);
      if (lines.size() != HN_WAYS) $fatal(1, "set %0d holds %0d known lines, expected 16", set, lines.size());
      env.park_acks = 1;
      foreach (lines[i]) begin
        int node = 8;
        while (env.nodes[node].holds(lines[i]) && node < 15) node++;
        t.push_back(env.nodes[node].issue(REQ_READ_SHARED, lines[i], 6));
      end
      wait_all(t);
      env.wait_cycles(4);
      env.park_acks = 0;
    endtask

    task test_bounded_set();
      int rounds = plusarg("ROUNDS", 3);
      start(0);
      large_caches();
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      fill_filter();
      for (int round = 0; round < rounds; round++) begin
        atc_hn_request waiter;
        atc_hn_request once;
        bit [47:0] lines[$];
        int set = round % sets;
        int retires = 0;
        int ahead = 0;
        longint ar = -1;
        longint released;

        busy_set(set, lines);
        env.clear_logs();
        waiter = env.nodes[15].issue(REQ_READ_SHARED, set_fresh(set), 2);
        env.wait_cycles(30);
        if (waiter.done) env.error("allocation completed with every way of its set busy");

        // New lines of the set every cycle, and a ReadOnce queued behind the line that retires
        once = env.nodes[16].issue(REQ_READ_ONCE, lines[round], 4);
        fork
          stream_start(4, set, 24, set);
        join_none
        env.wait_cycles(10 + round);
        while (ar < 0 && retires < 4) begin
          if (!env.release_ack(lines[round + retires])) $fatal(1, "no parked CompAck for line %h", lines[round + retires]);
          if (retires == 0) released = env.cycle;
          retires++;
          for (int i = 0; i < 150 && ar < 0; i++) begin
            env.wait_cycles(1);
            ar = first_ar(waiter.addr, 0);
          end
        end
        env.wait_cycles(4);

        // Requests of the set served ahead of the waiting one retired in turn,
        // and each such retire counts towards its wait
        foreach (env.cmp_log[i])
          if (env.set_of(env.cmp_log[i].addr) == set && env.cmp_log[i].addr != waiter.addr
              && env.cmp_log[i].cycle > released && (ar < 0 || env.cmp_log[i].cycle < ar))
            ahead++;
        if (ar < 0) begin
          env.error($sformatf("round %0d: waiting request got no way after %0d released retires", round, retires));
        end else begin
          $display("FIGURE hn_bounded_wait.set round %0d: wait of %0d retires in its set (%0d of them by requests served ahead), %0d cycles from the first CompAck release to its AR",
                   round, retires + ahead, ahead, ar - released);
          if (retires + ahead > 1)
            env.error($sformatf("round %0d: the oldest waiting request waited %0d retires in its set, bound 1",
                                round, retires + ahead));
        end
        env.release_all_acks();
        wait_done(waiter);
        wait_done(once);
        wait_all(streamed);
        streamed.delete();
        env.wait_quiet();
      end
    endtask

    task test_bounded_quota();
      int rounds = plusarg("ROUNDS", 2);
      start(0);
      large_caches();
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      fill_filter();
      set_bib_quota(2, 0, 4);
      set_bib_quota(4, 0, 3);
      set_bib_quota(6, 9, 16);
      for (int round = 0; round < rounds; round++) begin
        atc_hn_request t;
        atc_hn_request waiter;
        int ids_a[$];
        int ids_b[$];
        int id;
        int snoop = -1;
        int wait_set = round % sets;
        longint freed;

        // Class 2 at its MAX of 4, class 4 at its MAX of 3, class 6's reserve of 9 unused
        hold_bib(1);
        for (int i = 0; i < 4; i++) begin
          evict_one(8 + i, (wait_set + 1 + i) % sets, 2, t, id);
          ids_a.push_back(id);
        end
        for (int i = 0; i < 3; i++) begin
          evict_one(12 + i, (wait_set + 1 + i) % sets, 4, t, id);
          ids_b.push_back(id);
        end
        waiter = env.nodes[15].issue(REQ_READ_SHARED, set_fresh(wait_set), 2);
        env.wait_cycles(30);
        if (waiter.done) env.error("class 2 allocated over its BIB MAX");

        // Both classes stream allocations, and a class 4 entry frees first
        fork
          stream_start(2, wait_set, 12, -1);
          stream_start(4, wait_set, 12, -1);
        join_none
        env.wait_cycles(6 + round);
        free_bib(ids_b[0], freed);
        env.wait_cycles(60);
        if (first_bib_snoop(freed) >= 0)
          env.error("a BIB entry was taken while the holder's class was at its MAX");
        if (waiter.done) env.error("class 2 holder allocated with its class at MAX");

        // A class 2 entry frees and goes to the holder
        free_bib(ids_a[0], freed);
        for (int i = 0; i < 100 && snoop < 0; i++) begin
          env.wait_cycles(1);
          snoop = first_bib_snoop(freed);
        end
        env.wait_cycles(30);
        if (snoop < 0) begin
          env.error($sformatf("round %0d: holder took no BIB entry after its class freed one", round));
        end else begin
          $display("FIGURE hn_bounded_wait.quota round %0d: wait of 1 own-class BIB free (2 in all), %0d cycles from it to the BIB snoop",
                   round, env.snp_log[snoop].cycle - freed);
          if (env.set_of(env.snp_log[snoop].addr) != wait_set)
            env.error($sformatf("round %0d: a streamed allocation took the entry freed for the holder", round));
        end
        hold_bib(0);
        wait_done(waiter);
        wait_all(streamed);
        streamed.delete();
        env.wait_quiet();
      end
    endtask

    // Test 7: design review H4 under class maxima of 1 and 2
    task test_compack_class_max();
      start(0);
      set_trk_quota(0, 1, 1);
      set_trk_quota(1, 1, 2);
      random_setup(plusarg("LINES", 24), 16, 4, plusarg("OPS", 12));
      foreach (env.nodes[n]) begin
        env.nodes[n].capacity = 2;
        env.nodes[n].wb_depth = 1;
        env.nodes[n].wb_only_for_fills = 1;
        env.nodes[n].snoop_delay_max = 40;
        env.nodes[n].classes.delete();
        env.nodes[n].classes.push_back(0);
        env.nodes[n].classes.push_back(1);
      end
      env.mem.latency_min = 10;
      env.mem.latency_max = 40;
      start_watch(0);
      wait_ops_done();
      env.wait_quiet();
      watching = 0;
      $display("hn_compack_wb_buffer.class_max: peak entries of class 0 %0d, class 1 %0d", peak[0], peak[1]);
    endtask

    // Test 8: the tracker full for a long stretch, with a request offered
    // every cycle and nothing held back on any channel
    task test_full_rate();
      int cycles = plusarg("CYCLES", 6000);
      int need_near = cycles * 2 / 3;
      int need_full = 100;
      int near_cycles = 0;
      int run_length = 0;
      int longest = 0;
      int full_cycles = 0;
      longint oldest = 0;
      int counts[HN_CLASSES];
      bit [HN_CLASSES-1:0] classes_seen = '0;
      start(0);
      for (int c = 0; c < HN_CLASSES; c++) set_trk_quota(c, 0, HN_TRACKERS);
      random_setup(plusarg("LINES", 192), 16, 16, 1 << 30);
      foreach (env.nodes[n]) begin
        env.nodes[n].issue_pct = 100;
        env.nodes[n].max_open = 8;
        env.nodes[n].snoop_delay_min = 0;
        env.nodes[n].snoop_delay_max = 4;
      end
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      env.logging = 0;

      // Most slice accesses are answered at once, which keeps the channels
      // busy. A few take as long as a slice miss, which keeps the tracker
      // full at this rate.
      env.mem.latency_min = 4;
      env.mem.latency_max = 12;
      env.mem.slow_pct = 12;
      env.mem.slow_min = 100;
      env.mem.slow_max = 200;
      env.mem.ar_stall_pct = 0;
      env.mem.aw_stall_pct = 0;
      env.mem.w_stall_pct = 0;

      // The model counts a request from its handshake and the holding buffer
      // has two places, so 60 held by the model is at least 58 entries. With
      // every RESERVE 0, s_req_ready falls only after a cycle in which a
      // waiting request found no free entry, that is with all 64 busy.
      for (int i = 0; i < cycles; i++) begin
        int held = 0;
        env.wait_cycles(1);
        #2;
        env.model.entries_by_class(counts);
        foreach (counts[c]) begin
          held += counts[c];
          if (counts[c] != 0) classes_seen[c] = 1'b1;
        end
        if (!env.vif.s_req_ready) full_cycles++;
        if (held >= HN_TRACKERS - 4) begin
          near_cycles++;
          run_length++;
        end else begin
          run_length = 0;
        end
        if (run_length > longest) longest = run_length;
        foreach (env.nodes[n])
          foreach (env.nodes[n].open[t])
            if (env.nodes[n].open[t].accepted && env.cycle - env.nodes[n].open[t].accept_cycle > oldest)
              oldest = env.cycle - env.nodes[n].open[t].accept_cycle;
      end
      foreach (env.nodes[n]) env.nodes[n].ops_left = 0;

      $display("FIGURE hn_full_rate 60 requests held in %0d of %0d cycles, longest run %0d, s_req_ready low in %0d",
               near_cycles, cycles, longest, full_cycles);
      $display("FIGURE hn_full_rate oldest request in flight %0d cycles, %0d completions", oldest, env.cmp_count);
      if (near_cycles < need_near)
        env.error($sformatf("tracker near full in %0d cycles, the test needs %0d", near_cycles, need_near));
      if (full_cycles < need_full)
        env.error($sformatf("tracker full in %0d cycles, the test needs %0d", full_cycles, need_full));
      if (classes_seen != '1) env.error($sformatf("requests of classes %h only, the test needs all", classes_seen));
    endtask
  endclass
endpackage
