// Top-level tests of the home node

package atc_hn_tb_tests_pkg;
  import atc_hn_tb_pkg::*;

  // Filter states set up ahead of a decision-table cell
  typedef enum int {
    SETUP_MISS,
    SETUP_SHARED_OTHERS,
    SETUP_SHARED_WITH_R,
    SETUP_SHARED_STALE_R,
    SETUP_SHARED_ONLY_R,
    SETUP_UNIQUE_OTHER_E,
    SETUP_UNIQUE_OTHER_M,
    SETUP_UNIQUE_R_E,
    SETUP_UNIQUE_R_M,
    SETUP_UNIQUE_R_STALE
  } setup_t;

  class atc_hn_tests;
    atc_hn_env env;
    int next_tag;
    int next_set;
    int sets;
    string variant;

    function new(atc_hn_env env);
      this.env = env;
      next_tag = 1;
      next_set = 0;
      sets = 1 << env.set_w;
    endfunction

    function int plusarg(string name, int fallback);
      int value;
      if ($value$plusargs({name, "=%d"}, value)) return value;
      return fallback;
    endfunction

    // A line never used before, in the given set or the next one in turn
    function bit [47:0] fresh(int set = -1);
      if (set < 0) begin
        set = next_set;
        next_set = (next_set + 1) % sets;
      end
      return env.set_line(set, next_tag++);
    endfunction

    function bit [15:0] mask(int a, int b = -1, int c = -1);
      bit [15:0] result = 0;
      result[a] = 1'b1;
      if (b >= 0) result[b] = 1'b1;
      if (c >= 0) result[c] = 1'b1;
      return result;
    endfunction

    task start(bit exact);
      env.start(exact);
    endtask

    task wait_done(atc_hn_request t);
      while (!t.done) env.wait_cycles(1);
    endtask

    task wait_accepted(atc_hn_request t);
      while (!t.accepted) env.wait_cycles(1);
    endtask

    // One request on its own: send it, wait for it and for the home node to go quiet
    task step(atc_hn_request t);
      wait_done(t);
      env.wait_quiet();
    endtask

    task request(int node, int op, bit [47:0] addr, output atc_hn_request t);
      env.clear_logs();
      case (op)
        REQ_WRITE_UNIQUE: t = env.nodes[node].write_unique(addr);
        REQ_WRITE_BACK, REQ_EVICT: t = env.nodes[node].evict(addr);
        default: t = env.nodes[node].issue(op, addr);
      endcase
      step(t);
    endtask

    task read_shared(int node, bit [47:0] addr);
      atc_hn_request t;
      request(node, REQ_READ_SHARED, addr, t);
    endtask

    task read_unique(int node, bit [47:0] addr);
      atc_hn_request t;
      request(node, REQ_READ_UNIQUE, addr, t);
    endtask

    // Checks of one directed step against the decision table
    function void expect_snoop(string what, bit [47:0] addr, int op, bit [15:0] targets);
      int found = 0;
      foreach (env.snp_log[i]) begin
        atc_hn_seen s = env.snp_log[i];
        if (s.id >= HN_TRACKERS || s.addr != addr) continue;
        found++;
        if (op == SNP_NONE || s.op != op || s.targets != targets)
          env.error($sformatf("%s: snoop op %0d targets %h, expected op %0d targets %h", what, s.op,
                              s.targets, op, targets));
      end
      if (op != SNP_NONE && found != 1)
        env.error($sformatf("%s: %0d snoops of %h, expected one", what, found, addr));
    endfunction

    function void expect_completion(string what, atc_hn_request t, int opcode, int state);
      int found = 0;
      foreach (env.cmp_log[i]) begin
        atc_hn_seen c = env.cmp_log[i];
        if (c.node != t.src || c.txn != t.txn) continue;
        found++;
        if (c.op != opcode || c.state != state || c.error)
          env.error($sformatf("%s: completion opcode %0d state %0d error %0d, expected %0d %0d",
                              what, c.op, c.state, c.error, opcode, state));
      end
      if (found != 1) env.error($sformatf("%s: %0d completions, expected one", what, found));
    endfunction

    function void expect_slice(string what, bit [47:0] addr, int reads, int writes);
      int seen_reads = 0;
      int seen_writes = 0;
      foreach (env.ar_log[i]) if (env.ar_log[i].addr == addr) seen_reads++;
      foreach (env.aw_log[i]) if (env.aw_log[i].addr == addr) seen_writes++;
      if (reads >= 0 && seen_reads != reads)
        env.error($sformatf("%s: %0d slice reads of %h, expected %0d", what, seen_reads, addr, reads));
      if (writes >= 0 && seen_writes != writes)
        env.error($sformatf("%s: %0d slice writes of %h, expected %0d", what, seen_writes, addr,
                            writes));
    endfunction

    function void expect_step(string what, atc_hn_request t, int snp_op, bit [15:0] targets,
                              int opcode, int state, int reads, int writes);
      expect_snoop(what, t.addr, snp_op, targets);
      expect_completion(what, t, opcode, state);
      expect_slice(what, t.addr, reads, writes);
    endfunction

    // Bring a fresh line to a filter state; r is the requester of the cell, a and b others
    task setup(setup_t kind, bit [47:0] x, int r, int a, int b);
      atc_hn_request t;
      case (kind)
        SETUP_MISS: ;
        SETUP_SHARED_OTHERS: begin
          read_shared(a, x);
          read_shared(b, x);
        end
        SETUP_SHARED_WITH_R, SETUP_SHARED_STALE_R: begin
          read_shared(a, x);
          read_shared(r, x);
          if (kind == SETUP_SHARED_STALE_R) env.nodes[r].drop(x);
        end
        SETUP_SHARED_ONLY_R: begin
          read_shared(a, x);
          read_shared(r, x);
          request(a, REQ_EVICT, x, t);
        end
        SETUP_UNIQUE_OTHER_E: read_shared(a, x);
        SETUP_UNIQUE_OTHER_M: read_unique(a, x);
        SETUP_UNIQUE_R_E, SETUP_UNIQUE_R_STALE: begin
          read_shared(r, x);
          if (kind == SETUP_UNIQUE_R_STALE) env.nodes[r].drop(x);
        end
        SETUP_UNIQUE_R_M: read_unique(r, x);
        default: ;
      endcase
    endtask

    task table_cell(string what, int op, setup_t kind, int r, int snp_op, bit [15:0] targets,
              int opcode, int state, int reads, int writes);
      atc_hn_request t;
      bit [47:0] x = fresh();
      int a = 1;
      int b = 2;
      setup(kind, x, r, a, b);
      request(r, op, x, t);
      expect_step(what, t, snp_op, targets, opcode, state, reads, writes);
    endtask

    // A request of r held back at the interconnect while others change the line
    task held_start(int r, int op, bit [47:0] x, output atc_hn_request t);
      env.hold_node[r] = 1;
      if (op == REQ_WRITE_BACK || op == REQ_EVICT) t = env.nodes[r].evict(x);
      else t = env.nodes[r].issue(op, x);
    endtask

    task held_release(int r, atc_hn_request t);
      env.clear_logs();
      env.hold_node[r] = 0;
      step(t);
    endtask

    // Tests
    task run(string name);
      string base = name;
      variant = "";
      foreach (name[i])
        if (name[i] == ".") begin
          base = name.substr(0, i - 1);
          variant = name.substr(i + 1, name.len() - 1);
          break;
        end
      case (base)
        "hn_smoke": test_smoke();
        "hn_decision_table": test_decision_table();
        "hn_wb_race": test_wb_race();
        "hn_evict_race": test_evict_race();
        "hn_upgrade_lost": test_upgrade_lost();
        "hn_backinv_wb_pending": test_backinv_wb_pending();
        "hn_set_b2b": test_set_b2b();
        "hn_line_order": test_line_order();
        "hn_held_snoop": test_held_snoop();
        "hn_victim_b2b": test_victim_b2b();
        "hn_compack_wb_buffer": test_compack_wb_buffer();
        "hn_random": test_random();
        "hn_errors_request": test_errors_request();
        "hn_slice_errors": test_slice_errors();
        "hn_perf_latency": test_perf_latency();
        "hn_perf_cmp": test_perf_cmp();
        "hn_perf_alloc": test_perf_alloc();
        default: $fatal(1, "unknown test %s", name);
      endcase
      env.finish();
    endtask

    function void large_caches();
      foreach (env.nodes[n]) env.nodes[n].capacity = 4096;
    endfunction

    task test_smoke();
      atc_hn_request t;
      bit [31:0] config_value;
      bit [47:0] x = fresh();
      bit [47:0] y = fresh();
      start(1);
      large_caches();

      env.expect_reg(REG_ID, '1, HN_ID_VALUE, "ID");
      env.reg_read(REG_CONFIG, config_value);
      if (config_value[3:0] != env.set_w || config_value[13:8] != HN_TRACKERS - 1
          || config_value[20:16] != HN_BIB_ENTRIES - 1)
        env.error($sformatf("CONFIG reads %h", config_value));

      request(0, REQ_READ_SHARED, x, t);
      expect_step("ReadShared, miss", t, SNP_NONE, 0, CMP_COMPDATA, GRANT_E, 1, 0);
      request(1, REQ_READ_SHARED, x, t);
      expect_step("ReadShared, owner E", t, SNP_SHARED, mask(0), CMP_COMPDATA, GRANT_S, 0, 0);
      request(0, REQ_UPGRADE, x, t);
      expect_step("Upgrade", t, SNP_INVALIDATE, mask(1), CMP_COMP, GRANT_E, 0, 0);
      request(16, REQ_READ_ONCE, x, t);
      expect_step("ReadOnce, owner M", t, SNP_ONCE, mask(0), CMP_COMPDATA, GRANT_I, 0, 0);
      request(17, REQ_WRITE_UNIQUE, x, t);
      expect_step("WriteUnique, owner M", t, SNP_INVALIDATE, mask(0), CMP_COMP, GRANT_I, 0, 1);
      request(2, REQ_READ_UNIQUE, y, t);
      expect_step("ReadUnique, miss", t, SNP_NONE, 0, CMP_COMPDATA, GRANT_E, 1, 0);
      request(2, REQ_WRITE_BACK, y, t);
      expect_step("WriteBack", t, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 1);
      request(3, REQ_READ_SHARED, x, t);
      expect_step("ReadShared after WriteUnique", t, SNP_NONE, 0, CMP_COMPDATA, GRANT_E, 1, 0);
      request(3, REQ_EVICT, x, t);
      expect_step("Evict", t, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 0);
    endtask

    task test_decision_table();
      int noncaching = 16;
      start(1);
      large_caches();
      foreach (env.nodes[n]) env.nodes[n].store_on_grant = 1;

      // ReadShared
      table_cell("RS miss", REQ_READ_SHARED, SETUP_MISS, 0, SNP_NONE, 0, CMP_COMPDATA, GRANT_E, 1, 0);
      table_cell("RS shared", REQ_READ_SHARED, SETUP_SHARED_OTHERS, 0, SNP_NONE, 0, CMP_COMPDATA, GRANT_S, 1, 0);
      table_cell("RS shared, r stale", REQ_READ_SHARED, SETUP_SHARED_STALE_R, 0, SNP_NONE, 0, CMP_COMPDATA,
           GRANT_S, 1, 0);
      table_cell("RS unique E", REQ_READ_SHARED, SETUP_UNIQUE_OTHER_E, 0, SNP_SHARED, mask(1), CMP_COMPDATA,
           GRANT_S, 0, 0);
      table_cell("RS unique M", REQ_READ_SHARED, SETUP_UNIQUE_OTHER_M, 0, SNP_SHARED, mask(1), CMP_COMPDATA,
           GRANT_S, 0, 1);
      table_cell("RS unique r, stale", REQ_READ_SHARED, SETUP_UNIQUE_R_STALE, 0, SNP_NONE, 0, CMP_COMPDATA,
           GRANT_E, 1, 0);

      // ReadUnique
      table_cell("RU miss", REQ_READ_UNIQUE, SETUP_MISS, 0, SNP_NONE, 0, CMP_COMPDATA, GRANT_E, 1, 0);
      table_cell("RU shared", REQ_READ_UNIQUE, SETUP_SHARED_OTHERS, 0, SNP_INVALIDATE, mask(1, 2),
           CMP_COMPDATA, GRANT_E, 1, 0);
      table_cell("RU shared, r stale", REQ_READ_UNIQUE, SETUP_SHARED_STALE_R, 0, SNP_INVALIDATE, mask(1),
           CMP_COMPDATA, GRANT_E, 1, 0);
      table_cell("RU unique E", REQ_READ_UNIQUE, SETUP_UNIQUE_OTHER_E, 0, SNP_INVALIDATE, mask(1),
           CMP_COMPDATA, GRANT_E, 1, 0);
      table_cell("RU unique M", REQ_READ_UNIQUE, SETUP_UNIQUE_OTHER_M, 0, SNP_INVALIDATE, mask(1),
           CMP_COMPDATA, GRANT_M, 0, 0);
      table_cell("RU unique r, stale", REQ_READ_UNIQUE, SETUP_UNIQUE_R_STALE, 0, SNP_NONE, 0, CMP_COMPDATA,
           GRANT_E, 1, 0);

      // Upgrade from a sharer
      table_cell("Upgrade shared", REQ_UPGRADE, SETUP_SHARED_WITH_R, 0, SNP_INVALIDATE, mask(1), CMP_COMP,
           GRANT_E, 0, 0);
      table_cell("Upgrade sole sharer", REQ_UPGRADE, SETUP_SHARED_ONLY_R, 0, SNP_NONE, 0, CMP_COMP, GRANT_E,
           0, 0);
      upgrade_races();

      // ReadOnce and WriteUnique, from a caching and a non-caching node
      for (int pass = 0; pass < 2; pass++) begin
        int r = pass == 0 ? 0 : noncaching;
        string who = pass == 0 ? "caching" : "non-caching";
        table_cell({"RO miss, ", who}, REQ_READ_ONCE, SETUP_MISS, r, SNP_NONE, 0, CMP_COMPDATA, GRANT_I, 1, 0);
        table_cell({"RO shared, ", who}, REQ_READ_ONCE, SETUP_SHARED_OTHERS, r, SNP_NONE, 0, CMP_COMPDATA,
             GRANT_I, 1, 0);
        table_cell({"RO unique E, ", who}, REQ_READ_ONCE, SETUP_UNIQUE_OTHER_E, r, SNP_ONCE, mask(1),
             CMP_COMPDATA, GRANT_I, 0, 0);
        table_cell({"RO unique M, ", who}, REQ_READ_ONCE, SETUP_UNIQUE_OTHER_M, r, SNP_ONCE, mask(1),
             CMP_COMPDATA, GRANT_I, 0, 0);
        table_cell({"WU miss, ", who}, REQ_WRITE_UNIQUE, SETUP_MISS, r, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 1);
        table_cell({"WU shared, ", who}, REQ_WRITE_UNIQUE, SETUP_SHARED_OTHERS, r, SNP_INVALIDATE,
             mask(1, 2), CMP_COMP, GRANT_I, 0, 1);
        table_cell({"WU unique E, ", who}, REQ_WRITE_UNIQUE, SETUP_UNIQUE_OTHER_E, r, SNP_INVALIDATE,
             mask(1), CMP_COMP, GRANT_I, 0, 1);
        table_cell({"WU unique M, ", who}, REQ_WRITE_UNIQUE, SETUP_UNIQUE_OTHER_M, r, SNP_INVALIDATE,
             mask(1), CMP_COMP, GRANT_I, 0, 1);
        if (pass == 0) begin
          table_cell("RO shared, r stale", REQ_READ_ONCE, SETUP_SHARED_STALE_R, r, SNP_NONE, 0, CMP_COMPDATA,
               GRANT_I, 1, 0);
          table_cell("RO unique r, stale", REQ_READ_ONCE, SETUP_UNIQUE_R_STALE, r, SNP_NONE, 0, CMP_COMPDATA,
               GRANT_I, 1, 0);
          table_cell("WU shared, r stale", REQ_WRITE_UNIQUE, SETUP_SHARED_STALE_R, r, SNP_INVALIDATE, mask(1),
               CMP_COMP, GRANT_I, 0, 1);
          table_cell("WU unique r, stale", REQ_WRITE_UNIQUE, SETUP_UNIQUE_R_STALE, r, SNP_NONE, 0, CMP_COMP,
               GRANT_I, 0, 1);
        end
      end

      // WriteBack and Evict as the line's owner or sharer
      table_cell("WB unique r", REQ_WRITE_BACK, SETUP_UNIQUE_R_M, 0, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 1);
      table_cell("Evict unique r", REQ_EVICT, SETUP_UNIQUE_R_E, 0, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 0);
      table_cell("Evict shared", REQ_EVICT, SETUP_SHARED_WITH_R, 0, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 0);
      writeback_races(1);
      evict_races();

      // Every cell again after the line has left the filter, to see that no state leaked
      read_after_all();
    endtask

    // Each line used so far read once more from a node that does not hold it
    task read_after_all();
      atc_hn_request t;
      bit [47:0] lines[$];
      foreach (env.history[a]) lines.push_back(a);
      foreach (lines[i]) begin
        if (env.nodes[15].holds(lines[i])) continue;
        request(15, REQ_READ_ONCE, lines[i], t);
      end
    endtask

    // Upgrade whose S copy was invalidated while it was held back
    task upgrade_races();
      atc_hn_request held;
      atc_hn_request t;
      bit [47:0] x;

      // Lost to another Upgrade: the line is Unique(a) and dirty when r arrives
      x = fresh();
      setup(SETUP_SHARED_WITH_R, x, 0, 1, 2);
      held_start(0, REQ_UPGRADE, x, held);
      request(1, REQ_UPGRADE, x, t);
      expect_step("Upgrade of a, r sharer", t, SNP_INVALIDATE, mask(0), CMP_COMP, GRANT_E, 0, 0);
      held_release(0, held);
      expect_step("Upgrade lost, unique other", held, SNP_INVALIDATE, mask(1), CMP_COMPDATA, GRANT_M,
                  0, 0);

      // Lost to a WriteUnique that freed the entry: a miss when r arrives
      x = fresh();
      setup(SETUP_SHARED_WITH_R, x, 0, 1, 2);
      held_start(0, REQ_UPGRADE, x, held);
      request(16, REQ_WRITE_UNIQUE, x, t);
      expect_step("WriteUnique over sharers", t, SNP_INVALIDATE, mask(0, 1), CMP_COMP, GRANT_I, 0, 1);
      held_release(0, held);
      expect_step("Upgrade lost, miss", held, SNP_NONE, 0, CMP_COMPDATA, GRANT_E, 1, 0);

      // Lost, then others share the line: Shared(P) without r
      x = fresh();
      setup(SETUP_SHARED_WITH_R, x, 0, 1, 2);
      held_start(0, REQ_UPGRADE, x, held);
      request(16, REQ_WRITE_UNIQUE, x, t);
      read_shared(2, x);
      read_shared(3, x);
      held_release(0, held);
      expect_step("Upgrade lost, shared without r", held, SNP_INVALIDATE, mask(2, 3), CMP_COMPDATA,
                  GRANT_E, 1, 0);
    endtask

    // WriteBack that reaches the home node after a snoop took its line
    task writeback_races(bit all);
      atc_hn_request held;
      atc_hn_request t;
      bit [47:0] x;

      if (all || variant == "snp_shared") begin
        x = fresh();
        read_unique(0, x);
        held_start(0, REQ_WRITE_BACK, x, held);
        request(1, REQ_READ_SHARED, x, t);
        expect_step("SnpShared to a write-back", t, SNP_SHARED, mask(0), CMP_COMPDATA, GRANT_S, 0, 1);
        held_release(0, held);
        expect_step("WriteBack after SnpShared", held, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 0);
      end

      if (all || variant == "snp_invalidate") begin
        x = fresh();
        read_unique(0, x);
        held_start(0, REQ_WRITE_BACK, x, held);
        request(1, REQ_READ_UNIQUE, x, t);
        expect_step("SnpInvalidate to a write-back", t, SNP_INVALIDATE, mask(0), CMP_COMPDATA,
                    GRANT_M, 0, 0);
        held_release(0, held);
        expect_step("WriteBack after SnpInvalidate", held, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 0);

        // Owner changed again, so the line is shared without r
        x = fresh();
        read_unique(0, x);
        held_start(0, REQ_WRITE_BACK, x, held);
        read_unique(1, x);
        read_shared(2, x);
        held_release(0, held);
        expect_step("WriteBack, shared without r", held, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 0);

        // A WriteUnique freed the entry
        x = fresh();
        read_unique(0, x);
        held_start(0, REQ_WRITE_BACK, x, held);
        request(16, REQ_WRITE_UNIQUE, x, t);
        expect_step("WriteUnique over a write-back", t, SNP_INVALIDATE, mask(0), CMP_COMP, GRANT_I,
                    0, 1);
        held_release(0, held);
        expect_step("WriteBack after the entry was freed", held, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 0);
      end

      if (all || variant == "snp_once") begin
        x = fresh();
        read_unique(0, x);
        held_start(0, REQ_WRITE_BACK, x, held);
        request(16, REQ_READ_ONCE, x, t);
        expect_step("SnpOnce to a write-back", t, SNP_ONCE, mask(0), CMP_COMPDATA, GRANT_I, 0, 0);
        held_release(0, held);
        expect_step("WriteBack after SnpOnce", held, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 1);
      end
    endtask

    task evict_races();
      atc_hn_request held;
      atc_hn_request t;
      bit [47:0] x;

      x = fresh();
      read_shared(0, x);
      held_start(0, REQ_EVICT, x, held);
      request(1, REQ_READ_UNIQUE, x, t);
      expect_step("SnpInvalidate to an Evict", t, SNP_INVALIDATE, mask(0), CMP_COMPDATA, GRANT_E, 1, 0);
      held_release(0, held);
      expect_step("Evict, unique other", held, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 0);

      x = fresh();
      read_shared(0, x);
      held_start(0, REQ_EVICT, x, held);
      request(1, REQ_READ_SHARED, x, t);
      expect_step("SnpShared to an Evict", t, SNP_SHARED, mask(0), CMP_COMPDATA, GRANT_S, 1, 0);
      held_release(0, held);
      expect_step("Evict, shared with r", held, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 0);

      x = fresh();
      read_shared(0, x);
      held_start(0, REQ_EVICT, x, held);
      request(16, REQ_WRITE_UNIQUE, x, t);
      expect_step("WriteUnique over an Evict", t, SNP_INVALIDATE, mask(0), CMP_COMP, GRANT_I, 0, 1);
      held_release(0, held);
      expect_step("Evict after the entry was freed", held, SNP_NONE, 0, CMP_COMP, GRANT_I, 0, 0);
    endtask

    task test_wb_race();
      start(1);
      large_caches();
      repeat (plusarg("ROUNDS", 4)) writeback_races(0);
    endtask

    task test_evict_race();
      start(1);
      large_caches();
      repeat (plusarg("ROUNDS", 4)) evict_races();
    endtask

    task test_upgrade_lost();
      start(1);
      large_caches();
      repeat (plusarg("ROUNDS", 4)) upgrade_races();
    endtask

    // A BIB eviction meets a WriteBack of the same line, sent after the
    // snoop has been answered and while it is still owed
    task test_backinv_wb_pending();
      atc_hn_request held;
      atc_hn_request t;
      start(0);
      large_caches();
      for (int round = 0; round < 2; round++) begin
        int set = round % sets;
        bit [47:0] v = fresh(set);
        bit found = 0;
        read_unique(0, v);
        env.nodes[0].snoop_delay_min = round == 0 ? 0 : 150;
        env.nodes[0].snoop_delay_max = round == 0 ? 0 : 150;
        held_start(0, REQ_WRITE_BACK, v, held);
        env.clear_logs();
        for (int i = 0; i < HN_WAYS && !found; i++) begin
          t = env.nodes[1 + i % 8].issue(REQ_READ_SHARED, fresh(set));
          wait_done(t);
          foreach (env.snp_log[k])
            if (env.snp_log[k].addr == v && env.snp_log[k].id >= HN_TRACKERS) found = 1;
          if (round == 0) env.wait_quiet();
        end
        if (!found) env.error($sformatf("no back-invalidation of %h after a full set of allocations", v));
        held_release(0, held);
        expect_completion("WriteBack after back-invalidation", held, CMP_COMP, GRANT_I);
        env.wait_quiet();
        if (env.mem.read_line(v) != env.latest(v))
          env.error($sformatf("memory holds a stale %h after back-invalidation", v));
        read_shared(9, v);
      end
    endtask

    // Requests to distinct lines of one set, back to back
    task test_set_b2b();
      bit [47:0] lines[16];
      atc_hn_request t[$];
      start(0);
      large_caches();
      foreach (env.nodes[n]) env.nodes[n].snoop_delay_max = 4;
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      for (int round = 0; round < plusarg("ROUNDS", 3); round++) begin
        int set = round % sets;
        env.clear_logs();
        for (int n = 0; n < 16; n++) begin
          lines[n] = fresh(set);
          t.push_back(env.nodes[n].issue(REQ_READ_SHARED, lines[n]));
        end
        foreach (t[i]) wait_done(t[i]);
        t.delete();
        env.wait_quiet();

        // Each line is owned by one node, so each read snoops exactly that owner
        env.clear_logs();
        for (int n = 0; n < 16; n++) t.push_back(env.nodes[n].issue(REQ_READ_SHARED, lines[(n + 1) % 16]));
        foreach (t[i]) wait_done(t[i]);
        t.delete();
        env.wait_quiet();
        for (int n = 0; n < 16; n++) begin
          int owner = (n + 1) % 16;
          bit ok = 0;
          foreach (env.snp_log[k])
            if (env.snp_log[k].addr == lines[owner] && env.snp_log[k].id < HN_TRACKERS)
              ok = env.snp_log[k].op == SNP_SHARED && env.snp_log[k].targets == mask(owner);
          if (!ok) env.error($sformatf("ReadShared of %h did not send SnpShared to node %0d alone", lines[owner], owner));
        end

        // New lines into the same set evict, with stores and writes mixed in
        for (int n = 0; n < 16; n++) begin
          t.push_back(env.nodes[n].issue(REQ_READ_UNIQUE, fresh(set)));
          if (n % 4 == 0) t.push_back(env.nodes[16 + n].write_unique(lines[n]));
        end
        foreach (t[i]) wait_done(t[i]);
        t.delete();
        env.wait_quiet();
      end
    endtask

    // Three and more requests to one line from different nodes and classes
    task test_line_order();
      atc_hn_request t[$];
      start(0);
      large_caches();
      for (int round = 0; round < plusarg("ROUNDS", 12); round++) begin
        bit [47:0] x = fresh();
        bit [47:0] y = fresh();
        int first_cls = $urandom_range(15);
        read_unique(1, x);
        foreach (env.nodes[n]) env.hold_node[n] = 1;
        t.push_back(env.nodes[2].issue(REQ_READ_SHARED, x, (first_cls + 5) % 16));
        t.push_back(env.nodes[3].issue(REQ_READ_SHARED, x, (first_cls + 3) % 16));
        t.push_back(env.nodes[4].issue(REQ_READ_UNIQUE, x, first_cls));
        t.push_back(env.nodes[16].issue(REQ_READ_ONCE, x, (first_cls + 9) % 16));
        t.push_back(env.nodes[17].write_unique(x, (first_cls + 1) % 16));
        t.push_back(env.nodes[5].issue(REQ_READ_SHARED, x, (first_cls + 14) % 16));
        foreach (env.nodes[n]) env.hold_node[n] = 0;
        foreach (t[i]) wait_done(t[i]);
        t.delete();
        env.wait_quiet();

        // WriteBack then ReadShared of the same line from one node, in two classes
        read_unique(6, y);
        t.push_back(env.nodes[6].evict(y, first_cls));
        t.push_back(env.nodes[6].issue(REQ_READ_SHARED, y, (first_cls + 1 + $urandom_range(14)) % 16));
        foreach (t[i]) wait_done(t[i]);
        t.delete();
        env.wait_quiet();
        env.nodes[6].drop(y);
      end
    endtask

    // Sharers whose snoop responses are held for hundreds of cycles
    task test_held_snoop();
      atc_hn_request t;
      atc_hn_request held;
      int hold = plusarg("HOLD", 400);
      start(0);
      large_caches();
      for (int round = 0; round < 2; round++) begin
        bit [47:0] x = fresh();
        bit [47:0] flag = fresh();
        longint answered;

        // Upgrade: no Comp before the sharer answers, and the sharer sees the new line
        read_shared(1, x);
        read_shared(2, x);
        read_shared(2, flag);
        env.nodes[2].drop(flag);
        env.nodes[2].snoop_delay_min = hold;
        env.nodes[2].snoop_delay_max = hold;
        env.clear_logs();
        held = env.nodes[1].issue(REQ_UPGRADE, x);
        while (!held.done) begin
          env.wait_cycles(7);
          if (env.nodes[2].state.exists(x)) env.nodes[2].load(x);
        end
        answered = -1;
        foreach (env.srsp_log[i]) if (env.srsp_log[i].node == 2) answered = env.srsp_log[i].cycle;
        if (answered < 0 || held.done_cycle <= answered)
          env.error($sformatf("Upgrade completed at %0d, sharer answered at %0d", held.done_cycle, answered));
        env.wait_quiet();
        env.nodes[2].snoop_delay_min = 0;
        env.nodes[2].snoop_delay_max = 10;
        read_unique(1, flag);
        read_shared(2, flag);
        read_shared(2, x);

        // WriteUnique: the slice write and the Comp wait for the held sharer
        x = fresh();
        read_shared(3, x);
        read_shared(4, x);
        env.nodes[4].snoop_delay_min = hold;
        env.nodes[4].snoop_delay_max = hold;
        env.clear_logs();
        t = env.nodes[16].write_unique(x);
        while (!t.done) begin
          env.wait_cycles(5);
          if (env.nodes[4].state.exists(x)) env.nodes[4].load(x);
        end
        answered = -1;
        foreach (env.srsp_log[i]) if (env.srsp_log[i].node == 4) answered = env.srsp_log[i].cycle;
        foreach (env.aw_log[i])
          if (env.aw_log[i].addr == x && env.aw_log[i].cycle <= answered)
            env.error($sformatf("WriteUnique wrote the slice at %0d, sharer answered at %0d",
                                env.aw_log[i].cycle, answered));
        if (answered < 0 || t.done_cycle <= answered)
          env.error($sformatf("WriteUnique completed at %0d, sharer answered at %0d", t.done_cycle, answered));
        env.wait_quiet();
        env.nodes[4].snoop_delay_min = 0;
        env.nodes[4].snoop_delay_max = 10;
        read_shared(3, x);
      end
    endtask

    // An allocation evicts V, and a request for V follows in the next cycles
    task test_victim_b2b();
      if (sets > 4) $fatal(1, "hn_victim_b2b needs the SET_W=2 build");
      start(0);
      large_caches();
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      for (int set = 0; set < sets; set++) begin
        bit [47:0] lines[16];
        bit [47:0] y = fresh(set);
        atc_hn_request c;
        atc_hn_request d;
        bit found = 0;
        for (int k = 0; k < 16; k++) begin
          lines[k] = fresh(set);
          read_unique(k, lines[k]);
        end

        // Way 0 holds lines[0] and is the NRU victim once all 16 ways are referenced
        env.clear_logs();
        env.hold_node[2] = 1;
        c = env.nodes[1].issue(REQ_READ_SHARED, y);
        d = env.nodes[2].issue(REQ_READ_SHARED, lines[0]);
        wait_accepted(c);
        env.wait_cycles(set);
        env.hold_node[2] = 0;
        wait_done(c);
        wait_done(d);
        env.wait_quiet();
        foreach (env.snp_log[k])
          if (env.snp_log[k].addr == lines[0] && env.snp_log[k].id >= HN_TRACKERS
              && env.snp_log[k].op == SNP_INVALIDATE && env.snp_log[k].targets == mask(0))
            found = 1;
        if (!found) env.error($sformatf("allocation of %h did not back-invalidate way 0 (%h)", y, lines[0]));
      end
    endtask

    function void random_setup(int lines, int caching, int noncaching, int ops);
      bit [47:0] pool[$];
      for (int i = 0; i < lines; i++) pool.push_back(fresh());
      foreach (env.nodes[n]) begin
        atc_hn_node node = env.nodes[n];
        bit active = n < HN_CNODES ? n < caching : n - HN_CNODES < noncaching;
        node.pool = pool;
        node.ops_left = active ? ops : 0;
        node.issue_pct = 30;
        node.classes.delete();
        for (int c = 0; c < 3; c++) node.classes.push_back($urandom_range(15));
      end
    endfunction

    task wait_ops_done();
      bit busy = 1;
      while (busy) begin
        env.wait_cycles(50);
        busy = 0;
        foreach (env.nodes[n]) if (env.nodes[n].ops_left > 0) busy = 1;
      end
    endtask

    task test_compack_wb_buffer();
      start(0);
      random_setup(plusarg("LINES", 24), 16, 4, plusarg("OPS", 150));
      foreach (env.nodes[n]) begin
        env.nodes[n].capacity = 2;
        env.nodes[n].wb_depth = 1;
        env.nodes[n].wb_only_for_fills = 1;
        env.nodes[n].snoop_delay_max = 40;
      end
      wait_ops_done();
    endtask

    task test_random();
      int lines = variant == "full_size" ? 4096 : 96;
      int caching = variant == "noncaching" ? 8 : 16;
      int noncaching = variant == "noncaching" ? 16 : 6;
      start(0);
      random_setup(plusarg("LINES", lines), caching, noncaching, plusarg("OPS", 200));
      if (variant == "full_size") foreach (env.nodes[n]) env.nodes[n].capacity = 64;
      env.snp_ready_pct = 70;
      env.cmp_ready_pct = 70;
      wait_ops_done();
    endtask

    // Error log after a refused request: ERR_INFO, address, count and irq
    task expect_error_log(int code, int node, int id, bit [47:0] addr, int count);
      bit [31:0] info;
      env.reg_read(REG_ERR_INFO, info);
      if (!info[31] || info[3:0] != code || (node >= 0 && info[12:8] != node)
          || (id >= 0 && info[23:16] != id))
        env.error($sformatf("ERR_INFO %h, expected code %0d node %0d id %0d", info, code, node, id));
      env.expect_reg(REG_ERR_ADDR_LO, '1, {addr[31:9], 9'd0}, "ERR_ADDR_LO");
      env.expect_reg(REG_ERR_ADDR_HI, 32'h0000_FFFF, {16'd0, addr[47:32]}, "ERR_ADDR_HI");
      env.expect_reg(REG_ERR_COUNT, '1, count, "ERR_COUNT");
      env.expect_reg(REG_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.ERROR");
    endtask

    task clear_error_log();
      env.reg_write(REG_ERR_ADDR_HI, 32'h8000_0000);
      env.reg_write(REG_ERR_COUNT, 0);
      env.reg_write(REG_IRQ_STATUS, 32'h1);
      env.expect_reg(REG_ERR_INFO, 32'h8000_0000, 0, "ERR_INFO after clearing");
      env.expect_reg(REG_IRQ_STATUS, 32'h1, 0, "IRQ_STATUS after clearing");
    endtask

    task refused(int node, int op, bit [47:0] addr, output atc_hn_request t);
      env.clear_logs();
      t = env.nodes[node].issue(op, addr, -1, {16{32'hDEAD_0000 | op}}, op == REQ_WRITE_UNIQUE ? 64'hFF : 64'd0);
      if (!t.expect_error) env.error("request meant to be refused is a valid one");
      step(t);
      if (env.snp_log.size() != 0 || env.ar_log.size() != 0 || env.aw_log.size() != 0)
        env.error($sformatf("refused request op %0d from node %0d snooped or used the slice", op, node));
    endtask

    task test_errors_request();
      atc_hn_request t;
      atc_hn_request first;
      bit [47:0] x = fresh();
      bit [47:0] wrong = x ^ (48'd1 << 6);
      start(1);
      large_caches();

      // Wrong slice, then irq through the mask
      refused(0, REQ_READ_SHARED, wrong, first);
      refused(16, REQ_WRITE_UNIQUE, wrong, t);
      expect_error_log(ERR_WRONG_SLICE, 0, first.txn, wrong, 2);
      if (env.vif.irq) env.error("irq set with IRQ_MASK clear");
      env.reg_write(REG_IRQ_MASK, 32'h1);
      env.wait_cycles(2);
      if (!env.vif.irq) env.error("irq clear with ERROR set and unmasked");
      clear_error_log();
      env.wait_cycles(2);
      if (env.vif.irq) env.error("irq still set after IRQ_STATUS was cleared");

      // Caching-only opcodes from a non-caching node, and the undefined opcode
      refused(17, REQ_READ_SHARED, x, first);
      refused(17, REQ_READ_UNIQUE, x, t);
      refused(17, REQ_UPGRADE, x, t);
      refused(17, REQ_WRITE_BACK, x, t);
      refused(17, REQ_EVICT, x, t);
      refused(3, REQ_UNDEFINED, x, t);
      expect_error_log(ERR_BAD_OPCODE, 17, first.txn, x, 6);
      if (!env.vif.irq) env.error("irq clear after a logged error");
      clear_error_log();
      env.reg_write(REG_IRQ_MASK, 0);

      // The line is untouched and works as usual
      request(3, REQ_READ_SHARED, x, t);
      expect_step("ReadShared after refused requests", t, SNP_NONE, 0, CMP_COMPDATA, GRANT_E, 1, 0);
      env.expect_reg(REG_ERR_COUNT, '1, 0, "ERR_COUNT after good traffic");

      // Counter writes clear
      env.reg_write(REG_ECC_CORR, 32'h1234_5678);
      env.expect_reg(REG_ECC_CORR, '1, 0, "ECC_CORR after a write");
      env.reg_write(REG_ERR_COUNT, 32'h1234_5678);
      env.expect_reg(REG_ERR_COUNT, '1, 0, "ERR_COUNT after a write");
    endtask

    task test_slice_errors();
      atc_hn_request t;
      bit [47:0] x = fresh();
      bit [47:0] y = fresh();
      bit [47:0] z = fresh();
      int slot;
      start(1);
      large_caches();

      // Read errors: CompData I with the error bit, no CompAck, logged with the slot
      env.mem.read_error[x[47:6]] = 1;
      env.poison(x);
      request(0, REQ_READ_SHARED, x, t);
      if (env.cmp_log.size() != 1 || !env.cmp_log[0].error || env.cmp_log[0].op != CMP_COMPDATA
          || env.cmp_log[0].state != GRANT_I)
        env.error("ReadShared with a slice read error did not get CompData I with error");
      slot = env.ar_log.size() == 1 ? env.ar_log[0].id : -1;
      if (slot < 0) env.error("ReadShared with a slice read error made no single slice read");
      expect_error_log(ERR_SLICE_READ, 0, slot, x, 1);
      clear_error_log();
      request(16, REQ_READ_ONCE, x, t);
      if (env.cmp_log.size() != 1 || !env.cmp_log[0].error)
        env.error("ReadOnce with a slice read error did not get the error bit");
      clear_error_log();

      // Write errors: Comp with the error bit for WriteUnique and WriteBack
      env.mem.write_error[y[47:6]] = 1;
      request(16, REQ_WRITE_UNIQUE, y, t);
      if (env.cmp_log.size() != 1 || !env.cmp_log[0].error || env.cmp_log[0].op != CMP_COMP)
        env.error("WriteUnique with a slice write error did not get Comp with error");
      slot = env.aw_log.size() == 1 ? env.aw_log[0].id : -1;
      if (slot < 0) env.error("WriteUnique with a slice write error made no single slice write");
      expect_error_log(ERR_SLICE_WRITE, 0, slot, y, 1);
      clear_error_log();
      read_unique(1, z);
      env.mem.write_error[z[47:6]] = 1;
      request(1, REQ_WRITE_BACK, z, t);
      if (env.cmp_log.size() != 1 || !env.cmp_log[0].error || env.cmp_log[0].op != CMP_COMP)
        env.error("WriteBack with a slice write error did not get Comp with error");
      clear_error_log();

      // Other lines are unaffected
      request(2, REQ_READ_SHARED, fresh(), t);
      expect_step("ReadShared after slice errors", t, SNP_NONE, 0, CMP_COMPDATA, GRANT_E, 1, 0);
    endtask

    // ReadShared that needs no snoop: request to AR plus R to m_cmp_valid
    task test_perf_latency();
      atc_hn_request t;
      int worst = 0;
      start(1);
      large_caches();
      env.mem.set_fixed(30);
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      for (int i = 0; i < 16; i++) begin
        bit [47:0] x = fresh();
        for (int pass = 0; pass < 3; pass++) begin
          int latency;
          int node = (i + pass * 5) % 16;
          if (pass == 1) begin
            read_shared((i + 7) % 16, x);
            continue;
          end
          request(node, REQ_READ_SHARED, x, t);
          if (env.req_log.size() != 1 || env.ar_log.size() != 1 || env.r_log.size() != 1
              || env.cmp_log.size() != 1 || env.snp_log.size() != 0) begin
            env.error("latency step did not see exactly one request, AR, R and completion");
            continue;
          end
          latency = int'(env.ar_log[0].cycle - env.req_log[0].cycle)
              + int'(env.cmp_log[0].cycle - env.r_log[0].cycle);
          if (latency > worst) worst = latency;
        end
      end
      $display("FIGURE hn_perf_latency %0d", worst);
      if (worst > 8) env.error($sformatf("ReadShared latency %0d cycles over the memory's, limit 8", worst));
    endtask

    // Requests waiting at the interconnect
    function int queued();
      int count = env.req_cur != null;
      foreach (env.nodes[n]) count += env.nodes[n].out_q.size();
      return count;
    endfunction

    task test_perf_cmp();
      bit [47:0] shared_lines[$];
      atc_hn_request t[$];
      int count = plusarg("SHARED", 12 * sets);
      int cycles = plusarg("CYCLES", 20000);
      int warmup = 1000;
      int unsigned first;
      int unsigned busy;
      int unsigned snoops;
      longint stop;
      int next_line = 0;
      int next_node = 0;
      real share;
      start(0);
      large_caches();
      env.logging = 0;
      env.mem.set_fixed(20);
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      foreach (env.nodes[n]) env.nodes[n].snoop_delay_max = 2;

      // Lines shared by two nodes that keep them
      for (int i = 0; i < count; i++) begin
        shared_lines.push_back(fresh(i % sets));
        t.push_back(env.nodes[i % 8].issue(REQ_READ_SHARED, shared_lines[i]));
      end
      foreach (t[i]) wait_done(t[i]);
      t.delete();
      env.wait_quiet();
      for (int i = 0; i < count; i++) t.push_back(env.nodes[8 + i % 7].issue(REQ_READ_SHARED, shared_lines[i]));
      foreach (t[i]) wait_done(t[i]);
      t.delete();
      env.wait_quiet();

      // Stream: ReadOnce of new lines and ReadShared of shared lines from a node that drops them
      env.nodes[15].drop_after_fill = 1;
      stop = env.cycle + warmup + cycles;
      while (env.cycle < stop) begin
        while (queued() < 4) begin
          if (next_node % 2 == 0) begin
            void'(env.nodes[16 + next_node % 16].issue(REQ_READ_ONCE, fresh()));
          end else begin
            void'(env.nodes[15].issue(REQ_READ_SHARED, shared_lines[next_line]));
            next_line = (next_line + 1) % count;
          end
          next_node++;
        end
        if (env.cycle == stop - cycles) begin
          first = env.cmp_count;
          snoops = env.snp_count;
        end
        env.wait_cycles(1);
      end
      busy = env.cmp_count - first;
      if (env.snp_count != snoops)
        env.error($sformatf("%0d snoops in the measured window, the figure needs none", env.snp_count - snoops));
      share = 100.0 * busy / cycles;
      $display("FIGURE hn_perf_cmp %0.1f", share);
      if (busy * 100 < cycles * 95)
        env.error($sformatf("m_cmp carried a line in %0.1f%% of cycles, target 95%%", share));
    endtask

    task test_perf_alloc();
      atc_hn_request t[$];
      int cycles = plusarg("CYCLES", 20000);
      int warmup = 500;
      int unsigned first;
      int unsigned evictions;
      longint stop;
      int next_node = 0;
      real rate;
      if (sets > 4) $fatal(1, "hn_perf_alloc needs the SET_W=2 build");
      start(0);
      large_caches();
      env.logging = 0;
      env.mem.set_fixed(20);
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;

      // Fill the filter with clean lines held E
      for (int i = 0; i < sets * HN_WAYS; i++) t.push_back(env.nodes[i % 16].issue(REQ_READ_SHARED, fresh(i % sets)));
      foreach (t[i]) wait_done(t[i]);
      t.delete();
      env.wait_quiet();
      foreach (env.nodes[n]) begin
        env.nodes[n].snoop_delay_min = 10;
        env.nodes[n].snoop_delay_max = 10;
      end

      // Every new line allocates and evicts a clean one
      stop = env.cycle + warmup + cycles;
      while (env.cycle < stop) begin
        while (queued() < 4) begin
          void'(env.nodes[next_node % 16].issue(REQ_READ_SHARED, fresh()));
          next_node++;
        end
        if (env.cycle == stop - cycles) begin
          first = env.cmp_count;
          evictions = env.bib_snp_count;
        end
        env.wait_cycles(1);
      end

      // Every allocation must have evicted a held line, give or take those in flight
      if (env.bib_snp_count - evictions + 2 * HN_BIB_ENTRIES < env.cmp_count - first)
        env.error($sformatf("%0d back-invalidations for %0d allocations", env.bib_snp_count - evictions,
                            env.cmp_count - first));
      rate = real'(env.cmp_count - first) / cycles;
      $display("FIGURE hn_perf_alloc %0.2f", rate);
      if ((env.cmp_count - first) * 2 < cycles)
        env.error($sformatf("%0.2f allocations a cycle with the filter full, target 0.5", rate));
    endtask
  endclass
endpackage
