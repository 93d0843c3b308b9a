// Directed tests for the pipeline model's counterexamples, BIB frees and reset

package atc_hn_tb_cex_tests_pkg;
  import atc_hn_tb_pkg::*;
  import atc_hn_tb_tests_pkg::*;

  class atc_hn_cex_tests extends atc_hn_tests;
    function new(atc_hn_env env);
      super.new(env);
    endfunction

    task run(string name);
      case (name)
        "hn_cex_victim_nonalloc": test_victim_nonalloc();
        "hn_cex_retire_wake": test_retire_wake();
        "hn_cex_forward_free": test_forward_free();
        "hn_bib_two_frees": test_bib_two_frees();
        "hn_reset_mid": test_reset_mid();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // NRU rules with every way valid and none busy
    function int nru_victim(bit [15:0] nru);
      for (int w = 0; w < HN_WAYS; w++) if (!nru[w]) return w;
      return 0;
    endfunction

    function bit [15:0] nru_touch(bit [15:0] nru, int w);
      nru[w] = 1'b1;
      if (&nru) nru = 16'(1) << w;
      return nru;
    endfunction

    function bit [15:0] holders(bit [47:0] addr);
      bit [15:0] result = 0;
      for (int n = 0; n < HN_CNODES; n++) result[n] = env.nodes[n].holds(addr);
      return result;
    endfunction

    function longint request_cycle(atc_hn_request t);
      foreach (env.req_log[i])
        if (env.req_log[i].node == t.src && env.req_log[i].txn == t.txn) return env.req_log[i].cycle;
      return -1;
    endfunction

    function int bib_snoop_index(bit [47:0] addr);
      foreach (env.snp_log[i]) if (env.snp_log[i].id >= HN_TRACKERS && env.snp_log[i].addr == addr) return i;
      return -1;
    endfunction

    function int bib_snoop_count();
      int count = 0;
      foreach (env.snp_log[i]) if (env.snp_log[i].id >= HN_TRACKERS) count++;
      return count;
    endfunction

    task wait_done_within(atc_hn_request t, int limit, string what);
      longint stop = env.cycle + limit;
      while (!t.done && env.cycle < stop) env.wait_cycles(1);
      if (!t.done) env.error($sformatf("%s did not complete within %0d cycles", what, limit));
    endtask

    // Fill a set in way order, so that NRU ends with way 15 alone set
    task fill_set(int set, ref bit [47:0] lines[16], input bit [15:0] dirty);
      for (int k = 0; k < HN_WAYS; k++) begin
        lines[k] = fresh(set);
        if (dirty[k]) read_unique(k, lines[k]);
        else read_shared(k, lines[k]);
      end
    endtask

    // Last cycle of a BIB entry's work: its last response, or the B of its write
    function longint bib_done(int snoop_index, bit [47:0] addr, output bit dirty);
      int id = env.snp_log[snoop_index].id;
      longint start = env.snp_log[snoop_index].cycle;
      longint done = -1;
      dirty = 0;
      foreach (env.srsp_log[i])
        if (env.srsp_log[i].id == id && env.srsp_log[i].cycle > start) begin
          done = env.srsp_log[i].cycle;
          if (env.srsp_log[i].error) dirty = 1;
        end
      foreach (env.aw_log[i])
        if (env.aw_log[i].id == id && env.aw_log[i].addr == addr)
          foreach (env.b_log[k])
            if (env.b_log[k].id == id && env.b_log[k].cycle > env.aw_log[i].cycle) begin
              done = env.b_log[k].cycle;
              break;
            end
      return done;
    endfunction

    // First cycle in which the tracker shows work for a line: snoop, slice access or completion
    function longint first_action(atc_hn_request t);
      longint first = -1;
      foreach (env.snp_log[i])
        if (env.snp_log[i].id < HN_TRACKERS && env.snp_log[i].addr == t.addr
            && (first < 0 || env.snp_log[i].cycle < first))
          first = env.snp_log[i].cycle;
      foreach (env.ar_log[i])
        if (env.ar_log[i].id < HN_TRACKERS && env.ar_log[i].addr == t.addr
            && (first < 0 || env.ar_log[i].cycle < first))
          first = env.ar_log[i].cycle;
      foreach (env.aw_log[i])
        if (env.aw_log[i].id < HN_TRACKERS && env.aw_log[i].addr == t.addr
            && (first < 0 || env.aw_log[i].cycle < first))
          first = env.aw_log[i].cycle;
      foreach (env.cmp_log[i])
        if (env.cmp_log[i].node == t.src && env.cmp_log[i].txn == t.txn
            && (first < 0 || env.cmp_log[i].cycle < first))
          first = env.cmp_log[i].cycle;
      return first;
    endfunction

    // An allocation evicts V, and a request for V that does not allocate follows it
    task test_victim_nonalloc();
      int ops[4] = '{REQ_WRITE_BACK, REQ_READ_ONCE, REQ_WRITE_UNIQUE, REQ_EVICT};
      bit [47:0] ways[16];
      int owner[16];
      bit [15:0] nru;
      int set = 0;
      if (sets > 4) $fatal(1, "hn_cex_victim_nonalloc needs the SET_W=2 build");
      start(0);
      large_caches();
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;

      fill_set(set, ways, '0);
      foreach (owner[k]) begin
        owner[k] = k;
        nru = nru_touch(nru, k);
      end

      foreach (ops[o])
        for (int gap = 1; gap <= 4; gap++) begin
          int w = nru_victim(nru);
          bit [47:0] v = ways[w];
          int holder = owner[w];
          bit dirty = ops[o] != REQ_EVICT;
          int n = ops[o] == REQ_WRITE_BACK || ops[o] == REQ_EVICT ? holder : (holder + gap) % HN_CNODES;
          bit [47:0] y = fresh(set);
          string what = $sformatf("%s of the victim %h at distance %0d", atc_hn_ref_pkg::request_name(ops[o]), v, gap);
          atc_hn_request alloc;
          atc_hn_request late;
          int bib;
          longint done;
          longint first;
          longint arrival;
          bit dirty_seen;

          if (dirty) env.nodes[holder].store(v);

          // The holder answers late, so the BIB entry is still busy when the request arrives
          env.nodes[holder].snoop_delay_min = 30;
          env.nodes[holder].snoop_delay_max = 60;
          env.clear_logs();
          env.req_spacing = gap;
          alloc = env.nodes[n].issue(REQ_READ_SHARED, y);
          case (ops[o])
            REQ_WRITE_BACK, REQ_EVICT: late = env.nodes[n].evict(v);
            REQ_WRITE_UNIQUE: late = env.nodes[n].write_unique(v);
            default: late = env.nodes[n].issue(REQ_READ_ONCE, v);
          endcase
          wait_done(alloc);
          wait_done(late);
          env.wait_quiet();
          env.req_spacing = 0;
          env.nodes[holder].snoop_delay_min = 0;
          env.nodes[holder].snoop_delay_max = 20;

          // V went to the BIB, and the request arrived at the intended distance while the entry was busy
          bib = bib_snoop_index(v);
          arrival = request_cycle(late);
          if (bib < 0) begin
            env.error($sformatf("%s: the allocation of %h did not evict way %0d", what, y, w));
            continue;
          end
          if (env.snp_log[bib].op != SNP_INVALIDATE || env.snp_log[bib].targets != mask(holder))
            env.error($sformatf("%s: back-invalidation op %0d targets %h, expected SnpInvalidate %h",
                                what, env.snp_log[bib].op, env.snp_log[bib].targets, mask(holder)));
          if (bib_snoop_count() != 1) env.error($sformatf("%s: %0d back-invalidations", what, bib_snoop_count()));
          done = bib_done(bib, v, dirty_seen);
          if (arrival - request_cycle(alloc) != gap)
            env.error($sformatf("%s: requests %0d cycles apart", what, arrival - request_cycle(alloc)));
          if (done < 0 || arrival >= done)
            env.error($sformatf("%s: request at %0d, BIB entry done at %0d, case not reached", what,
                                arrival, done));
          if (dirty_seen != dirty) env.error($sformatf("%s: BIB response dirty %0b", what, dirty_seen));

          // The request waits for the whole BIB entry, then sees a miss
          first = first_action(late);
          if (first <= done)
            env.error($sformatf("%s: request acted at %0d, BIB entry done at %0d", what, first, done));
          case (ops[o])
            REQ_WRITE_BACK, REQ_EVICT: expect_step(what, late, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, dirty ? 1 : 0);
            REQ_WRITE_UNIQUE: expect_step(what, late, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 2);
            default: expect_step(what, late, SNP_NONE, 0, CMP_COMPDATA, GRANT_I, 1, dirty ? 1 : 0);
          endcase
          expect_completion({what, ", allocation"}, alloc, CMP_COMPDATA, GRANT_E);
          if (env.mem.read_line(v) != env.latest(v))
            env.error($sformatf("%s: the slice holds a stale %h", what, v));

          ways[w] = y;
          owner[w] = n;
          nru = nru_touch(nru, w);
        end
    endtask

    // Every way valid and busy, and the retire that frees one lands next to the allocation's lookup
    task test_retire_wake();
      bit [47:0] lines[16];
      int set = 1;
      if (sets > 4) $fatal(1, "hn_cex_retire_wake needs the SET_W=2 build");
      start(0);
      large_caches();
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      foreach (env.nodes[n]) env.nodes[n].snoop_delay_max = 4;
      fill_set(set, lines, '0);

      for (int offset = 0; offset < plusarg("OFFSETS", 14); offset++) begin
        atc_hn_request readers[$];
        atc_hn_request alloc;
        bit [47:0] y = fresh(set);
        int w = offset % HN_WAYS;
        bit [15:0] targets;
        longint released;
        int bib;

        // Sixteen readers hold every way stop their CompAcks are let go
        env.park_acks = 1;
        for (int k = 0; k < HN_WAYS; k++)
          for (int i = 0; i < HN_CNODES; i++) begin
            int n = (k + offset + 1 + i) % HN_CNODES;
            if (!env.nodes[n].holds(lines[k])) begin
              readers.push_back(env.nodes[n].issue(REQ_READ_SHARED, lines[k]));
              break;
            end
          end
        if (readers.size() != HN_WAYS) env.error("no free reader for a line of the set");
        foreach (readers[i]) wait_done(readers[i]);
        env.wait_cycles(4);
        env.park_acks = 0;
        if (env.parked_acks.size() != HN_WAYS)
          env.error($sformatf("%0d CompAcks parked, expected %0d", env.parked_acks.size(), HN_WAYS));
        targets = holders(lines[w]);

        env.clear_logs();
        alloc = env.nodes[offset % HN_CNODES].issue(REQ_READ_SHARED, y);
        wait_accepted(alloc);
        env.wait_cycles(offset);
        if (!env.release_ack(lines[w])) env.error($sformatf("no parked CompAck for %h", lines[w]));
        released = env.cycle;
        wait_done_within(alloc, 3000, $sformatf("allocation of %h after a retire at offset %0d", y, offset));
        env.release_all_acks();
        wait_done(alloc);
        env.wait_quiet();

        // The freed way is the only one to take, and nothing was allocated before it was free
        if (alloc.done_cycle <= released)
          env.error($sformatf("allocation completed at %0d with every way busy stop %0d", alloc.done_cycle,
                              released));
        bib = bib_snoop_index(lines[w]);
        if (bib < 0 || bib_snoop_count() != 1)
          env.error($sformatf("offset %0d: %0d back-invalidations, expected one of %h", offset,
                              bib_snoop_count(), lines[w]));
        else if (env.snp_log[bib].op != SNP_INVALIDATE || env.snp_log[bib].targets != targets)
          env.error($sformatf("offset %0d: back-invalidation op %0d targets %h, expected targets %h", offset,
                              env.snp_log[bib].op, env.snp_log[bib].targets, targets));
        expect_completion($sformatf("allocation at offset %0d", offset), alloc, CMP_COMPDATA, GRANT_E);
        lines[w] = y;
      end
    endtask

    // A WriteBack frees its way, and an allocation of the set follows one to three cycles later
    task test_forward_free();
      bit [47:0] lines[16];
      int set = 2;
      if (sets > 4) $fatal(1, "hn_cex_forward_free needs the SET_W=2 build");
      start(0);
      large_caches();
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      fill_set(set, lines, '1);

      for (int round = 0; round < 12; round++) begin
        int w = round;
        int gap = 1 + round % 3;
        bit [47:0] x = lines[w];
        bit [47:0] y = fresh(set);
        string what = $sformatf("allocation %0d cycles after a WriteBack of way %0d", gap, w);
        atc_hn_request wb;
        atc_hn_request alloc;

        env.clear_logs();
        env.req_spacing = gap;
        wb = env.nodes[w].evict(x);
        alloc = env.nodes[w].issue(REQ_READ_SHARED, y);
        wait_done(wb);
        wait_done(alloc);
        env.wait_quiet();
        env.req_spacing = 0;

        if (request_cycle(alloc) - request_cycle(wb) != gap)
          env.error($sformatf("%s: requests %0d cycles apart", what, request_cycle(alloc) - request_cycle(wb)));
        if (wb.op != REQ_WRITE_BACK) env.error($sformatf("%s: the line was not dirty", what));
        expect_step({what, ", WriteBack"}, wb, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 1);
        expect_step(what, alloc, SNP_NONE, 0, CMP_COMPDATA, GRANT_E, 1, 0);

        // The freed way is the only invalid one, so nothing may be evicted
        if (bib_snoop_count() != 0)
          foreach (env.snp_log[i])
            if (env.snp_log[i].id >= HN_TRACKERS)
              env.error($sformatf("%s: evicted %h instead of taking the freed way", what, env.snp_log[i].addr));
        if (env.mem.read_line(x) != env.latest(x)) env.error($sformatf("%s: the slice holds a stale %h", what, x));
        lines[w] = y;
      end
    endtask

    // A dirty BIB entry's B and a clean entry's last response land in one cycle, with a request parked
    // on the clean entry's line
    task test_bib_two_frees();
      if (sets > 4) $fatal(1, "hn_bib_two_frees needs the SET_W=2 build");
      start(0);
      large_caches();
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;

      for (int set = 0; set < sets; set++) begin
        bit [47:0] lines[16];
        bit [47:0] dirty_line;
        bit [47:0] clean_line;
        atc_hn_request first;
        atc_hn_request second;
        atc_hn_request parked;
        longint stop;
        int dirty_bib;
        int clean_bib;
        longint b_cycle = -1;
        longint response_cycle = -1;

        // Ways 0 and 1 are the next two victims: way 0 dirty at node 0, way 1 clean at node 1
        fill_set(set, lines, 16'h0001);
        dirty_line = lines[0];
        clean_line = lines[1];
        env.clear_logs();
        env.hold_srsp_node[1] = 1;
        env.mem.hold_b = 1;
        first = env.nodes[2].issue(REQ_READ_SHARED, fresh(set));
        second = env.nodes[3].issue(REQ_READ_SHARED, fresh(set));
        wait_done(first);
        wait_done(second);

        // Wait for the dirty entry's write and the clean entry's snoop
        stop = env.cycle + 2000;
        while (env.cycle < stop
               && !(bib_snoop_index(clean_line) >= 0 && env.mem.writes.size() == 1 && env.mem.aw_q.size() == 0
                    && env.mem.w_data_q.size() == 0 && env.mem.writes[0].due <= env.cycle))
          env.wait_cycles(1);
        parked = env.nodes[4].issue(REQ_READ_SHARED, clean_line);
        wait_accepted(parked);
        env.wait_cycles(20);
        if (parked.done) env.error($sformatf("ReadShared %h completed while its line was in the BIB", clean_line));

        // Node 1's response waits alone, then both go out together
        stop = env.cycle + 2000;
        while (env.cycle < stop && !(env.srsp_cur == null && env.srsp_q.size() == 1 && env.srsp_q[0].src == 1
                                      && env.mem.b_index < 0))
          env.wait_cycles(1);
        env.hold_srsp_node[1] = 0;
        env.mem.hold_b = 0;
        wait_done_within(parked, 3000, $sformatf("ReadShared %h parked on a BIB entry", clean_line));
        wait_done(parked);
        env.wait_quiet();

        dirty_bib = bib_snoop_index(dirty_line);
        clean_bib = bib_snoop_index(clean_line);
        if (dirty_bib < 0 || clean_bib < 0) begin
          env.error($sformatf("set %0d: victims %h and %h not both evicted", set, dirty_line, clean_line));
          continue;
        end
        foreach (env.b_log[i]) if (env.b_log[i].id == env.snp_log[dirty_bib].id) b_cycle = env.b_log[i].cycle;
        foreach (env.srsp_log[i])
          if (env.srsp_log[i].id == env.snp_log[clean_bib].id && env.srsp_log[i].node == 1)
            response_cycle = env.srsp_log[i].cycle;
        if (b_cycle < 0 || b_cycle != response_cycle)
          env.error($sformatf("set %0d: B at %0d and last response at %0d, case not reached", set, b_cycle,
                              response_cycle));
        if (parked.done_cycle <= response_cycle)
          env.error($sformatf("set %0d: parked ReadShared completed at %0d, before its BIB entry freed", set,
                              parked.done_cycle));
        expect_completion("ReadShared parked on the clean BIB entry", parked, CMP_COMPDATA, GRANT_E);
        if (env.mem.read_line(dirty_line) != env.latest(dirty_line))
          env.error($sformatf("set %0d: the slice holds a stale %h", set, dirty_line));
      end
    endtask

    // Ports that must stay closed in reset and during the init sweep
    function string open_ports();
      string result = "";
      if (env.vif.s_req_ready) result = {result, " s_req_ready"};
      if (env.vif.s_req_room != 0) result = {result, " s_req_room"};
      if (env.vif.s_srsp_ready) result = {result, " s_srsp_ready"};
      if (env.vif.s_ack_ready) result = {result, " s_ack_ready"};
      if (env.vif.m_axi_rready) result = {result, " m_axi_rready"};
      if (env.vif.m_axi_bready) result = {result, " m_axi_bready"};
      if (env.vif.m_snp_valid) result = {result, " m_snp_valid"};
      if (env.vif.m_cmp_valid) result = {result, " m_cmp_valid"};
      if (env.vif.m_axi_arvalid) result = {result, " m_axi_arvalid"};
      if (env.vif.m_axi_awvalid) result = {result, " m_axi_awvalid"};
      if (env.vif.m_axi_wvalid) result = {result, " m_axi_wvalid"};
      return result;
    endfunction

    function void traffic(bit [47:0] pool[$], int ops);
      foreach (env.nodes[n]) begin
        env.nodes[n].pool = pool;
        env.nodes[n].ops_left = n < HN_CNODES + 6 ? ops : 0;
        env.nodes[n].issue_pct = 30;
      end
    endfunction

    // Poll STATUS from the release of a reset until READY is read set, and
    // check the sweep's bound. closed_until is the last cycle in which READY
    // is known to be clear: the last of the sweep's 2**SET_W cycles, or the
    // setup cycle of a later read that found it clear.
    task poll_ready(longint released, string what, output longint closed_until);
      bit [31:0] status;
      longint setup;
      closed_until = released + (1 << env.set_w) - 1;
      do begin
        env.reg_read(REG_STATUS, status);

        // reg_read returns on a falling edge that the clock loop may not have
        // counted yet, so we read the count on the rising edge after it
        @(posedge env.vif.clk);
        setup = env.cycle - 2;
        if (!status[STATUS_READY] && setup > closed_until) closed_until = setup;
        if (setup - released > (1 << env.set_w) + 200) $fatal(1, "watchdog: STATUS.READY never set");
      end while (!status[STATUS_READY]);

      // A read every three cycles
      if (setup - released > (1 << env.set_w) + 16 + 2)
        env.error($sformatf("%sSTATUS.READY first read set in cycle %0d after reset, bound %0d", what,
                            setup - released, (1 << env.set_w) + 16));
    endtask

    task test_reset_mid();
      bit [47:0] pool[$];
      atc_hn_request first;
      longint released;
      longint opened = -1;
      longint room_cycle = -1;
      longint ready_cycle = -1;
      longint closed_until;
      int ops = plusarg("OPS", 60);
      start(0);
      random_setup(plusarg("LINES", 96), 16, 6, 100000);
      pool = env.nodes[0].pool;
      env.snp_ready_pct = 70;
      env.cmp_ready_pct = 70;

      for (int round = 0; round < 2; round++) begin
        env.wait_cycles(600 + $urandom_range(400));
        if (env.quiet()) env.error("no traffic in flight at the reset, case not reached");

        // Reset with traffic in flight, and everything around the home node with it
        env.vif.rst_n = 1'b0;
        env.wait_cycles(1);
        env.clear_all();
        for (int i = 0; i < 12; i++) begin
          string open;
          env.wait_cycles(1);
          #2;
          open = open_ports();
          if (env.vif.s_apb_pready) open = {open, " PREADY"};
          if (env.vif.irq) open = {open, " irq"};
          if (open != "") env.error($sformatf("in reset:%s", open));
        end

        // A request waits at the port from reset on, so it goes in the first cycle it can
        first = env.nodes[5].issue(REQ_READ_SHARED, pool[0]);
        env.vif.rst_n = 1'b1;
        released = env.cycle;

        // Ports as the design sees them on each rising edge, from the first
        // cycle with rst_n high
        fork
          while (room_cycle < 0 || ready_cycle < 0) begin
            @(posedge env.vif.clk);
            if (opened < 0 && open_ports() != "") opened = env.cycle;
            if (ready_cycle < 0 && env.vif.s_req_ready) ready_cycle = env.cycle;
            if (env.vif.s_req_room != 0) room_cycle = env.cycle;
          end
        join_none
        poll_ready(released, "", closed_until);
        env.last_progress = env.cycle;
        wait_done(first);
        if (opened >= 0 && opened <= closed_until)
          env.error($sformatf("ports open in cycle %0d after reset, READY clear until cycle %0d", opened - released,
                              closed_until - released));
        if (room_cycle < 0 || first.accept_cycle > room_cycle + 1)
          env.error($sformatf("first request accepted at %0d, room set at %0d", first.accept_cycle, room_cycle));
        if (first.accept_cycle != ready_cycle)
          env.error($sformatf("first request accepted at %0d, s_req_ready first high at %0d", first.accept_cycle,
                              ready_cycle));
        expect_completion("first request after reset", first, CMP_COMPDATA, GRANT_E);
        opened = -1;
        room_cycle = -1;
        ready_cycle = -1;

        // Traffic again on the same lines, which now read as the slice's reset contents
        traffic(pool, round == 0 ? 100000 : ops);
      end
      wait_ops_done();
    endtask
  endclass
endpackage
