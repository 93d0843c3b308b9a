// Top-level tests of the slice, selected by +TEST=name

package atc_tb_tests_pkg;
  import atc_ref_pkg::*;
  import atc_tb_pkg::*;

  typedef class atc_policy_tests;
  typedef class atc_check_tests;

  class atc_tests;
    atc_env env;
    int set_w;
    int sets;
    // Rows the init must clear: the sets, or the 512 sampler histories
    int init_rows;
    bit [2:0] slice;

    // Random traffic shape
    int traffic_sets[$];
    bit [38:0] traffic_tags[$];
    int traffic_classes[$];
    bit [7:0] traffic_ids[$];
    int write_percent;
    int full_percent;
    int error_percent;
    int zero_strobe_percent;
    bit touched[bit [47:0]];
    bit traffic_stop;
    bit traffic_running;
    longint traffic_sent;

    function new(atc_env env);
      this.env = env;
      set_w = env.set_w;
      sets = 1 << set_w;
      init_rows = sets > 512 ? sets : 512;
      slice = 0;
      write_percent = 40;
      full_percent = 25;
      error_percent = 0;
      zero_strobe_percent = 0;
      traffic_stop = 0;
      traffic_running = 0;
      traffic_sent = 0;
    endfunction

    // Plusarg with a default
    function int arg(string name, int fallback);
      int value;
      if ($value$plusargs({name, "=%d"}, value)) return value;
      return fallback;
    endfunction

    // Addresses and payloads

    function bit [47:0] line_addr(int set, bit [38:0] tag, bit [2:0] slice_bits = slice);
      return (48'(tag) << (set_w + 9)) | (48'(set) << 9) | (48'(slice_bits) << 6);
    endfunction

    function bit [47:0] any_offset(bit [47:0] addr);
      return addr | 48'($urandom_range(63));
    endfunction

    function bit [38:0] random_tag();
      return 39'({$urandom, $urandom}) & ((39'd1 << (39 - set_w)) - 1);
    endfunction

    function bit [511:0] random_line();
      bit [511:0] value;
      for (int i = 0; i < 16; i++) value[32*i+:32] = $urandom;
      return value;
    endfunction

    function bit [63:0] partial_strobe();
      bit [63:0] strobe;
      case ($urandom_range(
          3
      ))
        0: strobe = 64'h1 << $urandom_range(63);
        1: strobe = {$urandom, $urandom};
        2: strobe = 64'hFF << (8 * $urandom_range(7));
        default: strobe = $urandom_range(1) ? 64'h0000_0000_FFFF_FFFF : 64'hFFFF_FFFF_0000_0000;
      endcase
      if (strobe == 0 || &strobe) strobe = 64'h1 << $urandom_range(63);
      return strobe;
    endfunction

    function atc_req make_read(bit [7:0] id, bit [47:0] addr, int cls, int len = 0);
      atc_req req = new(0, id, addr, 4'(cls), 8'(len));
      return req;
    endfunction

    function atc_req make_write(bit [7:0] id, bit [47:0] addr, int cls, bit [511:0] data,
                                bit [63:0] strb, int len = 0);
      atc_req req = new(1, id, addr, 4'(cls), 8'(len));
      req.wdata.push_back(data);
      req.wstrb.push_back(strb);
      for (int i = 0; i < len; i++) begin
        req.wdata.push_back(random_line());
        req.wstrb.push_back({$urandom, $urandom});
      end
      return req;
    endfunction

    function bit [7:0] random_id();
      return 8'($urandom);
    endfunction

    function bit [511:0] merge(bit [511:0] old_line, bit [511:0] data, bit [63:0] strb);
      for (int i = 0; i < 64; i++) if (strb[i]) old_line[8*i+:8] = data[8*i+:8];
      return old_line;
    endfunction

    function bit [511:0] memory_line(bit [47:0] line);
      return {env.model.mem_beat(line, 1), env.model.mem_beat(line, 0)};
    endfunction

    // Start of every test: reset, sweep, scoreboard
    task start(bit use_scoreboard);
      longint last_not_ready;
      longint first_ready;
      slice = 3'($urandom);
      env.vif.slice_id = slice;
      if (use_scoreboard) begin
        env.sb = new(set_w);
        env.sb.set_slice_id(slice);
      end
      env.run();
      env.reset(4 + $urandom_range(8));
      env.wait_ready(last_not_ready, first_ready);
      env.note($sformatf("slice %0d ready, SET_W %0d", slice, set_w));
    endtask

    // One request of a single in-order requester, checked against the model
    task exact_op(bit is_write, bit [47:0] addr, int cls, bit [511:0] data = 0,
                  bit [63:0] strb = '1, output atc_req req);
      if (is_write) req = make_write(random_id(), addr, cls, data, strb);
      else req = make_read(random_id(), addr, cls);
      env.send(req);
      env.wait_done(req);
      if (req.abandoned) return;
      if (env.exact_queue.size() != 0) begin
        env.error($sformatf("response to %s before its lookup", req.describe()));
        env.exact_queue.delete();
      end
      if (req.last_resp() != AXI_OKAY)
        env.error($sformatf("%s answered %0d", req.describe(), req.last_resp()));
      else if (!is_write && req.rdata[0] != env.model.line(addr))
        env.error(
            $sformatf(
            "%s returned %0h, expected %0h", req.describe(), req.rdata[0], env.model.line(addr)));
    endtask

    task exact_random_op(int cls);
      atc_req req;
      bit [47:0] addr = any_offset(
          line_addr(
              traffic_sets[$urandom_range(
                  traffic_sets.size()-1
              )],
              traffic_tags[$urandom_range(
                  traffic_tags.size()-1)])
      );
      int pick = $urandom_range(99);
      if (pick < 50) exact_op(0, addr, cls, 0, 0, req);
      else if (pick < 80) exact_op(1, addr, cls, random_line(), partial_strobe(), req);
      else exact_op(1, addr, cls, random_line(), '1, req);
    endtask

    // Counter registers against the expected counts of every class
    task check_counters(bit from_model);
      bit [31:0] value;
      longint expected[4];
      string names[4] = '{"HIT", "MISS", "BYPASS", "EVICT"};
      for (int c = 0; c < 16; c++) begin
        if (from_model) begin
          expected = '{
              env.expected_hit[c],
              env.expected_miss[c],
              env.expected_bypass[c],
              env.expected_evict[c]
          };
        end else begin
          expected = '{
              env.trace_hit[c],
              env.cached_requests[c] - env.trace_hit[c],
              env.trace_bypass[c],
              env.trace_evict[c]
          };
          if (env.trace_done[c] != env.cached_requests[c])
            env.error($sformatf(
                      "class %0d: %0d requests reached the cache, %0d lookups completed",
                      c,
                      env.cached_requests[c],
                      env.trace_done[c]
                      ));
        end
        for (int k = 0; k < 4; k++) begin
          env.reg_read(REG_COUNTERS + 12'(16 * c + 4 * k), value);
          if (value != 32'(expected[k]))
            env.error($sformatf("%s[%0d] reads %0d, expected %0d", names[k], c, value, expected[k]
                      ));
        end
      end
    endtask

    task set_traffic(int set_count, int tag_count, int class_count, int id_count);
      int picked[int];
      traffic_sets.delete();
      traffic_tags.delete();
      traffic_classes.delete();
      traffic_ids.delete();
      while (traffic_sets.size() < set_count && traffic_sets.size() < sets) begin
        int set = $urandom_range(sets - 1);
        if (!picked.exists(set)) begin
          picked[set] = 1;
          traffic_sets.push_back(set);
        end
      end
      repeat (tag_count) traffic_tags.push_back(random_tag());
      picked.delete();
      while (traffic_classes.size() < class_count) begin
        int cls = $urandom_range(15);
        if (!picked.exists(cls)) begin
          picked[cls] = 1;
          traffic_classes.push_back(cls);
        end
      end
      repeat (id_count) traffic_ids.push_back(random_id());
    endtask

    // Random way masks for the traffic classes, nonzero unless asked
    task random_masks(bit allow_zero);
      foreach (traffic_classes[i]) begin
        bit [15:0] mask;
        case ($urandom_range(
            3
        ))
          0: mask = 16'hFFFF;
          1: mask = 16'h1 << $urandom_range(15);
          default: mask = 16'($urandom);
        endcase
        if (mask == 0) mask = 16'h8000;
        if (allow_zero && i == 0) mask = 0;
        env.set_way_mask(traffic_classes[i], mask);
      end
    endtask

    function atc_req random_request();
      atc_req req;
      int set = traffic_sets[$urandom_range(traffic_sets.size()-1)];
      bit [38:0] tag = traffic_tags[$urandom_range(traffic_tags.size()-1)];
      int cls = traffic_classes[$urandom_range(traffic_classes.size()-1)];
      bit [7:0] id = traffic_ids[$urandom_range(traffic_ids.size()-1)];
      bit [47:0] line = line_addr(set, tag);
      bit is_write = $urandom_range(99) < write_percent;
      int len = 0;

      if ($urandom_range(99) < error_percent) begin
        if ($urandom_range(1)) len = $urandom_range(7, 1);
        else line = line_addr(set, tag, slice ^ 3'($urandom_range(7, 1)));
      end else begin
        touched[line] = 1;
      end

      if (!is_write) return make_read(id, any_offset(line), cls, len);
      if ($urandom_range(99) < zero_strobe_percent)
        return make_write(id, any_offset(line), cls, random_line(), 0, len);
      if ($urandom_range(99) < full_percent)
        return make_write(id, any_offset(line), cls, random_line(), '1, len);
      return make_write(id, any_offset(line), cls, random_line(), partial_strobe(), len);
    endfunction

    task random_traffic(int count, int outstanding);
      traffic_running = 1;
      for (int i = 0; i < count; i++) begin
        env.wait_outstanding_below(outstanding);
        if (traffic_stop) break;
        env.send(random_request());
        traffic_sent++;
        if ($urandom_range(9) == 0) env.wait_cycles($urandom_range(20));
      end
      traffic_running = 0;
    endtask

    // Read every touched line back; the scoreboard checks the data
    task read_back();
      atc_req reads[$];
      foreach (touched[line]) begin
        atc_req req = make_read(
            random_id(), any_offset(line), traffic_classes[$urandom_range(traffic_classes.size()-1)]
        );
        env.wait_outstanding_below(16);
        env.send(req);
        reads.push_back(req);
      end
      env.drain();
      foreach (reads[i])
        if (!reads[i].done || reads[i].last_resp() != AXI_OKAY)
          env.error($sformatf(
                    "read-back %s: done %0d resp %0d",
                    reads[i].describe(),
                    reads[i].done,
                    reads[i].last_resp()
                    ));
      env.note($sformatf("read back %0d lines", reads.size()));
    endtask

    task wait_idle(int limit);
      bit [31:0] status;
      for (int i = 0; i < limit; i++) begin
        env.reg_read(REG_STATUS, status);
        if (status[STATUS_IDLE]) return;
        env.wait_cycles(8);
      end
      env.error($sformatf(
                "STATUS.IDLE still clear after draining (STATUS %08h, memory %0d/%0d open)",
                status,
                env.memory.fetch_outstanding,
                env.memory.wb_outstanding
                ));
    endtask

    task expect_reg(bit [11:0] addr, bit [31:0] expected, string what);
      bit [31:0] value;
      env.reg_read(addr, value);
      if (value != expected)
        env.error($sformatf(
                  "%s: register %03h reads %08h, expected %08h", what, addr, value, expected));
    endtask

    task expect_refused(bit [11:0] addr, bit [31:0] data, string what, bit [3:0] strb = 4'hF);
      bit [31:0] previous;
      bit [31:0] after;
      bit [31:0] unused;
      bit slverr;
      env.apb_read(addr, previous, slverr);
      env.apb_access(1, addr, data, strb, unused, slverr);
      if (!slverr) env.error($sformatf("%s: write of %08h to %03h not refused", what, data, addr));
      env.apb_read(addr, after, slverr);
      if (after != previous)
        env.error($sformatf(
                  "%s: refused write changed %03h from %08h to %08h", what, addr, previous, after));
    endtask

    task expect_accepted(bit [11:0] addr, bit [31:0] data, string what);
      bit slverr;
      env.apb_write(addr, data, slverr);
      if (slverr) env.error($sformatf("%s: write of %08h to %03h refused", what, data, addr));
      expect_reg(addr, data, what);
    endtask

    // ------------------------------------------------------------------
    // Tests

    task run(string name);
      string base = name;
      env.test_name = name;
      foreach (name[i])
        if (name[i] == ".") begin
          base = name.substr(0, i - 1);
          break;
        end
      case (base)
        "smoke": test_smoke();
        "lru_exact": test_lru_exact();
        "random_multi": test_random_multi();
        "errors": test_errors();
        "reset_mid": test_reset_mid();
        "reset_short": test_reset_short();
        "regs": test_regs();
        "perf_latency": test_perf_latency();
        "perf_throughput": test_perf_throughput();
        "policy_exact", "repl_loop", "repl_scan", "isolation": begin
          atc_policy_tests policy_tests = new(env);
          policy_tests.run_policy(base);
        end
        "ecc_clean", "ecc_count": begin
          atc_check_tests check_tests = new(env);
          check_tests.run_check(base);
        end
        default: begin
          env.error($sformatf("unknown test %s", name));
        end
      endcase
      env.finish();
    endtask

    task test_smoke();
      atc_req req;
      bit [47:0] a, b, c, d;
      int set;
      int cls;
      start(1);
      env.exact = 1;
      set = $urandom_range(sets - 1);
      cls = $urandom_range(15);
      a = line_addr(set, random_tag());
      b = line_addr(set, random_tag());
      c = line_addr(set, random_tag());
      d = line_addr((set + 1) % sets, random_tag());

      exact_op(0, a, cls, 0, 0, req);  // miss
      exact_op(0, any_offset(a), cls, 0, 0, req);  // hit
      exact_op(1, a, cls, random_line(), partial_strobe(), req);  // partial write hit
      exact_op(0, a, (cls + 1) % 16, 0, 0, req);
      exact_op(1, b, cls, random_line(), '1, req);  // full write miss
      exact_op(0, b, cls, 0, 0, req);
      exact_op(1, c, cls, random_line(), partial_strobe(), req);  // partial write miss
      exact_op(0, c, cls, 0, 0, req);
      exact_op(1, d, cls, random_line(), '1, req);
      exact_op(1, d, cls, random_line(), partial_strobe(), req);
      exact_op(0, d, cls, 0, 0, req);
      exact_op(0, a, cls, 0, 0, req);

      if (env.requester.r_beats != 7 || env.requester.b_count != 5)
        env.error($sformatf(
                  "%0d R beats and %0d B seen, expected 7 and 5",
                  env.requester.r_beats,
                  env.requester.b_count
                  ));
      check_counters(1);
    endtask

    task test_lru_exact();
      atc_req req;
      int ops = arg("OPS", 2000);
      start(1);
      env.exact = 1;
      env.requester.rready_rate = 70;
      env.requester.bready_rate = 70;
      env.memory.arready_rate = 80;
      env.memory.wready_rate = 80;
      set_traffic(arg("SETS", 3), arg("TAGS", 24), 4, 1);
      random_masks(0);

      for (int i = 0; i < ops; i++) begin
        int cls;
        if (i % 500 == 499) random_masks($urandom_range(3) == 0);
        cls = traffic_classes[$urandom_range(traffic_classes.size()-1)];
        exact_random_op(cls);
      end

      env.note($sformatf(
               "%0d lookups predicted, %0d fetches, %0d write-backs",
               ops,
               env.memory.fetches,
               env.memory.write_backs
               ));
      if (env.memory.write_backs == 0) env.error("no dirty eviction happened");
      check_counters(1);
    endtask

    task test_random_multi();
      int ops = arg("OPS", 4000);
      int pressure = arg("BP", 60);
      start(1);
      set_traffic(arg("SETS", 6), arg("TAGS", 24), arg("CLASSES", 6), arg("IDS", 16));
      if (arg("MASKS", 1)) random_masks(arg("ZERO_MASK", 0));
      error_percent = arg("ERR_PCT", 2);
      zero_strobe_percent = 1;
      env.requester.ar_rate = 70;
      env.requester.aw_rate = 70;
      env.requester.w_rate = 80;
      env.requester.w_before_aw = $urandom_range(1);
      env.requester.rready_rate = pressure;
      env.requester.bready_rate = pressure;
      env.memory.arready_rate = 80;
      env.memory.awready_rate = 80;
      env.memory.wready_rate = 80;
      if (arg("MAXQ", 0) != 0)
        foreach (traffic_classes[i])
          env.reg_write(REG_MSHR_QUOTA + 12'(4 * traffic_classes[i]), {
                        18'h0, 6'(arg("MAXQ", 0)), 8'h01});
      if (arg("WB_CAP", 0) != 0) env.reg_write(REG_WB_CAP, arg("WB_CAP", 0));
      if (arg("ROOM", 0) != 0) env.requester.room_mode = ROOM_INTERCONNECT;
      foreach (traffic_classes[i]) begin
        if (arg("RDMAX", 0) != 0) env.set_rd_quota(traffic_classes[i], arg("RDMAX", 0), 1);
        if (arg("WRMAX", 0) != 0) env.set_wr_quota(traffic_classes[i], arg("WRMAX", 0), 1);
      end

      fork
        random_traffic(ops, arg("OUTSTANDING", 48));
      join_none
      while (traffic_running || traffic_sent == 0) begin
        if (arg("BSTALL", 0) != 0 && $urandom_range(999) == 0) begin
          env.memory.b_stall = 1;
          env.wait_cycles($urandom_range(2000, 300));
          env.memory.b_stall = 0;
          env.progress();
        end
        env.wait_cycles(1);
      end
      env.drain();
      if (traffic_sent != ops) env.error($sformatf("sent %0d of %0d requests", traffic_sent, ops));
      env.note($sformatf(
               "%0d requests done, %0d fetches (at most %0d open), %0d write-backs",
               traffic_sent,
               env.memory.fetches,
               env.memory.fetch_outstanding_max,
               env.memory.write_backs
               ));
      wait_idle(500);
      read_back();
      check_counters(0);
    endtask

    task test_errors();
      atc_req req;
      bit [47:0] line;
      bit [47:0] mismatched;
      bit [511:0] data;
      bit [511:0] previous;
      bit [31:0] value;
      int set;
      int cls;
      longint lookups;
      longint fetches;
      int read_lengths[4] = '{1, 3, 15, 255};
      int write_lengths[3] = '{1, 2, 7};
      start(0);
      set = $urandom_range(sets - 1);
      cls = $urandom_range(15);

      // Bursts never reach the cache
      lookups = env.lookups;
      fetches = env.memory.fetches;
      foreach (read_lengths[i]) begin
        req = make_read(random_id(), line_addr(set, random_tag()), cls, read_lengths[i]);
        env.send(req);
        env.wait_done(req);
        if (req.rdata.size() != read_lengths[i] + 1)
          env.error($sformatf("%s got %0d beats", req.describe(), req.rdata.size()));
        foreach (req.resp[k])
        if (req.resp[k] != AXI_SLVERR)
          env.error($sformatf("%s beat %0d answered %0d", req.describe(), k, req.resp[k]));
      end
      foreach (write_lengths[i]) begin
        req = make_write(random_id(), line_addr(set, random_tag()), cls, random_line(), '1,
                         write_lengths[i]);
        env.send(req);
        env.wait_done(req);
        if (req.resp.size() != 1 || req.resp[0] != AXI_SLVERR)
          env.error($sformatf("%s answered %0d", req.describe(), req.last_resp()));
      end
      req = make_read(random_id(), line_addr(set, random_tag(), ~slice), cls, 2);
      env.send(req);
      env.wait_done(req);
      if (req.rdata.size() != 3 || req.last_resp() != AXI_SLVERR)
        env.error(
            $sformatf(
            "burst with slice mismatch: %0d beats, resp %0d", req.rdata.size(), req.last_resp()));
      env.wait_cycles(20);
      if (env.lookups != lookups || env.memory.fetches != fetches)
        env.error("a burst was looked up or fetched");

      // Slice mismatch
      line = line_addr(set, random_tag());
      req  = make_write(random_id(), line, cls, random_line(), '1);
      env.send(req);
      env.wait_done(req);
      previous = req.wdata[0];
      mismatched = line ^ (48'($urandom_range(7, 1)) << 6);
      lookups = env.lookups;
      req = make_read(random_id(), mismatched, cls);
      env.send(req);
      env.wait_done(req);
      if (req.rdata.size() != 1 || req.last_resp() != AXI_DECERR)
        env.error($sformatf(
                  "%s: %0d beats, resp %0d", req.describe(), req.rdata.size(), req.last_resp()));
      req = make_write(random_id(), mismatched, cls, random_line(), partial_strobe());
      env.send(req);
      env.wait_done(req);
      if (req.last_resp() != AXI_DECERR)
        env.error($sformatf("%s answered %0d", req.describe(), req.last_resp()));
      env.wait_cycles(20);
      if (env.lookups != lookups) env.error("a request with a slice mismatch was looked up");
      read_expect(line, cls, previous, AXI_OKAY, "line after slice mismatches");

      // A write without strobes changes nothing
      req = make_write(random_id(), line, cls, random_line(), 0);
      env.send(req);
      env.wait_done(req);
      if (req.last_resp() != AXI_OKAY) env.error("write without strobes not answered OKAY");
      read_expect(line, cls, previous, AXI_OKAY, "line after a write without strobes");

      // Fill error: the read fails, the next read fetches again
      env.reg_write(REG_IRQ_MASK, 0);
      line = line_addr(set, random_tag());
      env.memory.fetch_errors[line] = 1;
      read_expect(line, cls, 0, AXI_SLVERR, "read of a line whose fill failed");
      env.wait_cycles(4);
      if (env.vif.irq !== 0) env.error("irq raised with IRQ_MASK clear");
      read_expect(line, cls, memory_line(line), AXI_OKAY, "second read of that line");
      if (env.memory.fetch_count[line] != 2)
        env.error($sformatf("line fetched %0d times, expected 2", env.memory.fetch_count[line]));
      env.reg_read(REG_IRQ_STATUS, value);
      if (!value[IRQ_FILL_ERR]) env.error($sformatf("IRQ_STATUS %08h without FILL_ERR", value));
      env.reg_write(REG_IRQ_MASK, 1 << IRQ_FILL_ERR);
      env.wait_cycles(4);
      if (env.vif.irq !== 1) env.error("irq low with FILL_ERR set and unmasked");
      env.reg_write(REG_IRQ_STATUS, 1 << IRQ_FILL_ERR);
      env.wait_cycles(4);
      env.reg_read(REG_IRQ_STATUS, value);
      if (value[IRQ_FILL_ERR]) env.error("FILL_ERR not cleared by writing one");
      if (env.vif.irq !== 0) env.error("irq still high after clearing FILL_ERR");

      // A partial write whose fill fails is not applied
      line = line_addr(set, random_tag());
      env.memory.fetch_errors[line] = 1;
      req = make_write(random_id(), line, cls, random_line(), partial_strobe());
      env.send(req);
      env.wait_done(req);
      if (req.last_resp() != AXI_SLVERR)
        env.error($sformatf("partial write with a failed fill answered %0d", req.last_resp()));
      read_expect(line, cls, memory_line(line), AXI_OKAY, "line after a failed partial write");

      // Single-bit error: corrected and counted on every read
      env.reg_write(REG_ECC_CORR, 0);
      env.reg_write(REG_IRQ_STATUS, 32'h3F);
      line = line_addr(set, random_tag());
      env.reg_write(REG_ERR_INJECT, 32'h1 | ($urandom_range(7) << 4));
      data = random_line();
      write_expect(line, cls, data, '1, AXI_OKAY, "full write with a single-bit error");
      env.reg_read(REG_ERR_INJECT, value);
      if (value[1:0] != 0) env.error($sformatf("ERR_INJECT reads %08h after use", value));
      read_expect(line, cls, data, AXI_OKAY, "read with a single-bit error");
      read_expect(line, cls, data, AXI_OKAY, "second read with a single-bit error");
      expect_reg(REG_ECC_CORR, 2, "ECC_CORR after two reads");
      env.reg_read(REG_IRQ_STATUS, value);
      if (!value[IRQ_ECC_CORR]) env.error($sformatf("IRQ_STATUS %08h without ECC_CORR", value));

      // Double-bit error: SLVERR, counted, address kept
      env.reg_write(REG_ECC_UNCORR, 0);
      env.reg_write(REG_ERR_ADDR_HI, 32'h8000_0000);
      env.reg_read(REG_ERR_ADDR_HI, value);
      if (value[31]) env.error("ERR_ADDR_HI.VALID set after clearing");
      line = line_addr((set + 1) % sets, random_tag());
      env.reg_write(REG_ERR_INJECT, 32'h2 | ($urandom_range(7) << 4));
      write_expect(line, cls, random_line(), '1, AXI_OKAY, "full write with a double-bit error");
      read_expect(line, cls, 0, AXI_SLVERR, "read with a double-bit error");
      expect_reg(REG_ECC_UNCORR, 1, "ECC_UNCORR after one read");
      expect_reg(REG_ERR_ADDR_LO, line[31:0], "ERR_ADDR_LO");
      expect_reg(REG_ERR_ADDR_HI, {1'b1, 15'h0, line[47:32]}, "ERR_ADDR_HI");
      env.reg_read(REG_IRQ_STATUS, value);
      if (!value[IRQ_ECC_UNCORR]) env.error($sformatf("IRQ_STATUS %08h without ECC_UNCORR", value));
      env.reg_write(REG_IRQ_MASK, 1 << IRQ_ECC_UNCORR);
      env.wait_cycles(4);
      if (env.vif.irq !== 1) env.error("irq low with ECC_UNCORR set and unmasked");
      env.reg_write(REG_IRQ_STATUS, 32'h3F);
      env.wait_cycles(4);
      if (env.vif.irq !== 0) env.error("irq still high after clearing IRQ_STATUS");
      env.reg_write(REG_ECC_UNCORR, 5);
      expect_reg(REG_ECC_UNCORR, 0, "ECC_UNCORR after a write");

      // Write-back answered with an error
      begin
        int wb_set = (set + 2) % sets;
        bit [47:0] first = line_addr(wb_set, random_tag());
        bit [47:0] second = line_addr(wb_set, random_tag());
        longint write_backs = env.memory.write_backs;
        env.set_way_mask(cls, 16'h1 << $urandom_range(15));
        env.memory.write_errors[first] = 1;
        write_expect(first, cls, random_line(), '1, AXI_OKAY, "full write of a line to evict");
        write_expect(second, cls, random_line(), '1, AXI_OKAY, "full write that evicts it");
        while (env.memory.write_backs == write_backs || !env.memory.quiet()) env.wait_cycles(1);
        env.wait_cycles(8);
        env.reg_read(REG_IRQ_STATUS, value);
        if (!value[IRQ_WB_ERR]) env.error($sformatf("IRQ_STATUS %08h without WB_ERR", value));
        env.set_way_mask(cls, 16'hFFFF);
      end
    endtask

    task read_expect(bit [47:0] line, int cls, bit [511:0] data, bit [1:0] resp, string what);
      atc_req req = make_read(random_id(), any_offset(line), cls);
      env.send(req);
      env.wait_done(req);
      if (req.last_resp() != resp)
        env.error($sformatf(
                  "%s: %s answered %0d, expected %0d", what, req.describe(), req.last_resp(), resp
                  ));
      else if (resp == AXI_OKAY && req.rdata[0] != data)
        env.error($sformatf(
                  "%s: %s returned %0h, expected %0h", what, req.describe(), req.rdata[0], data));
    endtask

    task write_expect(bit [47:0] line, int cls, bit [511:0] data, bit [63:0] strb, bit [1:0] resp,
                      string what);
      atc_req req = make_write(random_id(), any_offset(line), cls, data, strb);
      env.send(req);
      env.wait_done(req);
      if (req.last_resp() != resp)
        env.error($sformatf(
                  "%s: %s answered %0d, expected %0d", what, req.describe(), req.last_resp(), resp
                  ));
    endtask

    task test_reset_mid();
      int rounds = arg("ROUNDS", 3);
      start(1);
      for (int round = 0; round < rounds; round++) begin
        longint last_not_ready;
        longint first_ready;
        atc_req first;
        atc_req req;
        bit [47:0] line;
        int cls;

        // Traffic, then reset at a random point or with every MSHR busy
        traffic_stop = 0;
        env.exact = 0;
        env.requester.rready_rate = 70;
        env.requester.bready_rate = 70;
        if (round == 0) begin
          set_traffic(sets, 64, 16, 32);
          write_percent = 0;
          env.memory.fixed_latency = 1;
          env.memory.min_latency = 400;
        end else begin
          set_traffic(6, 24, 6, 8);
          write_percent = 40;
          env.memory.fixed_latency = 0;
          env.memory.min_latency = 20;
        end
        fork
          random_traffic(100000, 64);
        join_none
        if (round == 0) begin
          for (int i = 0; i < 4000 && env.memory.fetch_outstanding < 32; i++) env.wait_cycles(1);
          if (env.memory.fetch_outstanding < 32)
            env.error($sformatf(
                      "only %0d fetches open before the reset", env.memory.fetch_outstanding));
        end else begin
          env.wait_cycles($urandom_range(3000, 100));
        end
        traffic_stop = 1;
        env.note($sformatf(
                 "reset in round %0d with %0d requests and %0d fetches open",
                 round,
                 env.requester.outstanding,
                 env.memory.fetch_outstanding
                 ));
        env.reset($urandom_range(16, 1));
        while (traffic_running) env.wait_cycles(1);
        env.memory.fixed_latency = 0;
        env.memory.min_latency = 20;
        write_percent = 40;

        // First access, presented while the sweep runs
        env.exact = 1;
        set_traffic(3, 20, 3, 1);
        cls  = traffic_classes[0];
        line = any_offset(line_addr(traffic_sets[0], traffic_tags[0]));
        if (round % 2 == 0) first = make_read(random_id(), line, cls);
        else first = make_write(random_id(), line, cls, random_line(), partial_strobe());
        env.send(first);
        env.wait_ready(last_not_ready, first_ready);
        env.wait_done(first);
        // The set sweep and the 512-row sampler history clear run side by side
        if (first_ready - env.release_cycle < init_rows ||
            first_ready - env.release_cycle > init_rows + 64)
          env.error($sformatf(
                    "init took %0d cycles for %0d sets and 512 histories",
                    first_ready - env.release_cycle,
                    sets
                    ));
        if (env.first_upstream_ready >= 0 && env.first_upstream_ready < last_not_ready)
          env.error($sformatf(
                    "upstream ready in cycle %0d, STATUS.READY still clear in cycle %0d",
                    env.first_upstream_ready,
                    last_not_ready
                    ));
        if (!first.accepted || first.accept_cycle < last_not_ready)
          env.error($sformatf(
                    "first %s accepted in cycle %0d, STATUS.READY clear in cycle %0d",
                    first.describe(),
                    first.accept_cycle,
                    last_not_ready
                    ));
        if (first.last_resp() != AXI_OKAY)
          env.error($sformatf("first %s answered %0d", first.describe(), first.last_resp()));
        else if (!first.is_write && first.rdata[0] != env.model.line(line))
          env.error($sformatf(
                    "first %s returned %0h, expected %0h",
                    first.describe(),
                    first.rdata[0],
                    env.model.line(
                        line
                    )
                    ));
        env.note($sformatf(
                 "ready %0d cycles after reset, first %s accepted %0d cycles later",
                 first_ready - env.release_cycle,
                 first.is_write ? "write" : "read",
                 first.accept_cycle - first_ready
                 ));

        // Registers are back at their reset values
        expect_reg(REG_WAY_MASK + 12'(4 * $urandom_range(15)), 32'hFFFF, "WAY_MASK after reset");

        // The model's reset state predicts what follows
        for (int i = 0; i < arg("OPS", 300); i++)
        exact_random_op(traffic_classes[$urandom_range(traffic_classes.size()-1)]);
        check_counters(1);
      end
    endtask

    // Requests accepted by the slice and not yet answered
    function int open_requests(bit is_write);
      int count = 0;
      for (int id = 0; id < 256; id++)
        count += is_write ? env.requester.write_pending[id].size() : env.requester.read_pending[id].size();
      return count;
    endfunction

    // Drive a request at a falling edge, so that the slice sees it valid at
    // the next rising edge. After reset that is the first cycle out of it.
    function void present_now(atc_req req);
      if (env.exact && env.reaches_cache(req)) env.exact_queue.push_back(req);
      env.requester.outstanding++;
      req.create_cycle = env.cycle;
      if (req.is_write) begin
        env.requester.aw_current = req;
        env.requester.w_queue.push_back(req);
        env.requester.drive_aw(req);
      end else begin
        env.requester.ar_current = req;
        env.requester.drive_ar(req);
      end
    endfunction

    task test_reset_short();
      int lengths[3] = '{1, 2, 3};
      start(1);
      foreach (lengths[round]) begin
        longint last_not_ready;
        longint first_ready;
        atc_req first;
        bit [47:0] line;
        int tries = 0;

        // Random traffic until reads and writes are both in flight
        traffic_stop = 0;
        env.exact = 0;
        env.requester.rready_rate = 70;
        env.requester.bready_rate = 70;
        set_traffic(6, 24, 6, 8);
        write_percent = 40;
        fork
          random_traffic(100000, 32);
        join_none
        env.wait_cycles($urandom_range(800, 200));
        while ((open_requests(0) == 0 || open_requests(1) == 0 || env.memory.fetch_outstanding == 0)
               && tries++ < 2000)
          env.wait_cycles(1);
        if (open_requests(0) == 0 || open_requests(1) == 0 || env.memory.fetch_outstanding == 0)
          env.error($sformatf("round %0d: %0d reads, %0d writes and %0d fetches open, the test needs all three",
                              round, open_requests(0), open_requests(1), env.memory.fetch_outstanding));
        traffic_stop = 1;
        env.note($sformatf("reset of %0d cycles with %0d reads, %0d writes, %0d fetches and %0d write-backs open",
                           lengths[round], open_requests(0), open_requests(1),
                           env.memory.fetch_outstanding, env.memory.wb_outstanding));
        env.reset(lengths[round]);

        // First access, valid from the first cycle after reset
        env.exact = 1;
        set_traffic(3, 20, 3, 1);
        line = any_offset(line_addr(traffic_sets[0], traffic_tags[0]));
        if (round % 2 == 0) first = make_read(random_id(), line, traffic_classes[0]);
        else first = make_write(random_id(), line, traffic_classes[0], random_line(), partial_strobe());
        present_now(first);
        #1;
        if (!(first.is_write ? env.vif.s_axi_awvalid : env.vif.s_axi_arvalid))
          env.error($sformatf("round %0d: first %s not presented in the first cycle after reset", round,
                              first.describe()));
        while (traffic_running) env.wait_cycles(1);
        env.wait_ready(last_not_ready, first_ready);
        env.wait_done(first);
        if (first_ready - env.release_cycle < init_rows || first_ready - env.release_cycle > init_rows + 64)
          env.error($sformatf("round %0d: init took %0d cycles for %0d sets and 512 histories", round,
                              first_ready - env.release_cycle, sets));
        if (env.first_upstream_ready >= 0 && env.first_upstream_ready < last_not_ready)
          env.error($sformatf("round %0d: upstream ready in cycle %0d, STATUS.READY still clear in cycle %0d",
                              round, env.first_upstream_ready, last_not_ready));
        if (!first.accepted || first.accept_cycle < last_not_ready)
          env.error($sformatf("round %0d: first %s accepted in cycle %0d, STATUS.READY clear in cycle %0d",
                              round, first.describe(), first.accept_cycle, last_not_ready));
        if (first.last_resp() != AXI_OKAY)
          env.error($sformatf("round %0d: first %s answered %0d", round, first.describe(), first.last_resp()));
        else if (!first.is_write && first.rdata[0] != env.model.line(line))
          env.error($sformatf("round %0d: first %s returned %0h, expected %0h", round, first.describe(),
                              first.rdata[0], env.model.line(line)));

        // The model's reset state predicts what follows
        for (int i = 0; i < arg("OPS", 150); i++)
          exact_random_op(traffic_classes[$urandom_range(traffic_classes.size() - 1)]);
        check_counters(1);
      end
    endtask

    task test_regs();
      bit [31:0] value;
      bit slverr;
      bit [31:0] config_value = 32'(set_w) | (32'd15 << 8) | (32'd31 << 16) | (32'd15 << 24);
      bit [11:0] undefined[$] = '{
          12'h03C,
          12'h050,
          12'h05C,
          12'h070,
          12'h0FC,
          12'h300,
          12'h7FC,
          12'hFFC
      };
      bit [15:0] early_mask = 16'($urandom) | 16'h1;

      // Served during the sweep
      slice = 3'($urandom);
      env.vif.slice_id = slice;
      env.run();
      env.reset(4);
      env.reg_read(REG_ID, value);
      if (value != 32'h4154_4301) env.error($sformatf("ID reads %08h during the sweep", value));
      env.reg_read(REG_STATUS, value);
      if (value[STATUS_READY]) env.error("STATUS.READY set right after reset");
      env.reg_write(REG_WAY_MASK + 12'd8, {16'h0, early_mask});
      begin
        longint last_not_ready;
        longint first_ready;
        env.wait_ready(last_not_ready, first_ready);
      end

      // Reset values
      expect_reg(REG_ID, 32'h4154_4301, "ID");
      expect_reg(REG_CONFIG, config_value, "CONFIG");
      expect_reg(REG_CTRL, 0, "CTRL");
      expect_reg(REG_STATUS, 32'h3, "STATUS when ready and idle");
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS");
      expect_reg(REG_IRQ_MASK, 0, "IRQ_MASK");
      expect_reg(12'h054, 0, "POISON_LOST");
      expect_reg(12'h060, 0, "POISON_IDX");
      expect_reg(12'h064, 0, "POISON_ADDR_LO");
      expect_reg(12'h068, 0, "POISON_ADDR_HI");
      expect_reg(12'h06C, 0, "POISON_CLEAR");
      expect_reg(REG_EPSILON, 1, "EPSILON");
      expect_reg(REG_PDP_CFG, 32'h1000_000E, "PDP_CFG");
      expect_reg(REG_WB_CAP, 7, "WB_CAP");
      expect_reg(REG_MAINT_CMD, 0, "MAINT_CMD");
      expect_reg(REG_MAINT_SETWAY, 0, "MAINT_SETWAY");
      expect_reg(REG_MAINT_ADDR_LO, 0, "MAINT_ADDR_LO");
      expect_reg(REG_MAINT_ADDR_HI, 0, "MAINT_ADDR_HI");
      expect_reg(REG_MAINT_COUNT, 0, "MAINT_COUNT");
      expect_reg(REG_ECC_CORR, 0, "ECC_CORR");
      expect_reg(REG_ECC_UNCORR, 0, "ECC_UNCORR");
      expect_reg(REG_ERR_ADDR_LO, 0, "ERR_ADDR_LO");
      expect_reg(REG_ERR_ADDR_HI, 0, "ERR_ADDR_HI");
      expect_reg(REG_ERR_INJECT, 0, "ERR_INJECT");
      for (int c = 0; c < 16; c++) begin
        expect_reg(REG_WAY_MASK + 12'(4 * c), c == 2 ? {16'h0, early_mask} : 32'hFFFF, "WAY_MASK");
        expect_reg(REG_MSHR_QUOTA + 12'(4 * c), 32'h1001, "MSHR_QUOTA");
        for (int k = 0; k < 4; k++) expect_reg(REG_COUNTERS + 12'(16 * c + 4 * k), 0, "counter");
      end

      // Read-write fields
      expect_accepted(REG_IRQ_MASK, 32'h2A, "IRQ_MASK");
      expect_accepted(REG_IRQ_MASK, 0, "IRQ_MASK");
      expect_accepted(REG_EPSILON, 3, "EPSILON");
      expect_accepted(REG_EPSILON, 1, "EPSILON");
      expect_accepted(REG_PDP_CFG, 32'h0800_0009, "PDP_CFG");
      expect_accepted(REG_PDP_CFG, 32'h1000_000E, "PDP_CFG");
      expect_accepted(REG_MAINT_CMD, 32'h13, "MAINT_CMD");
      expect_accepted(REG_MAINT_CMD, 0, "MAINT_CMD");
      expect_accepted(REG_MAINT_SETWAY, 32'h5_0123 & 32'hF_FFFF, "MAINT_SETWAY");
      expect_accepted(REG_MAINT_ADDR_LO, 32'hDEAD_BEC0, "MAINT_ADDR_LO");
      expect_accepted(REG_MAINT_ADDR_HI, 32'h0000_ABCD, "MAINT_ADDR_HI");
      expect_accepted(REG_MAINT_COUNT, 32'h1234_5678, "MAINT_COUNT");
      expect_accepted(REG_ERR_INJECT, 32'h71, "ERR_INJECT");
      expect_accepted(REG_ERR_INJECT, 0, "ERR_INJECT");
      expect_accepted(REG_WAY_MASK + 12'd60, 32'h0000_A5A5, "WAY_MASK");
      expect_accepted(REG_WAY_MASK + 12'd60, 32'h0000_FFFF, "WAY_MASK");
      expect_accepted(REG_CTRL, 32'h100, "CTRL.QUIESCE");
      expect_reg(REG_STATUS, 32'h3, "STATUS while quiesced");

      // Counters and error counts clear on any write
      env.reg_write(REG_COUNTERS + 12'h24, 32'hFFFF_FFFF);
      expect_reg(REG_COUNTERS + 12'h24, 0, "counter after a write");
      env.reg_write(REG_ECC_CORR, 7);
      expect_reg(REG_ECC_CORR, 0, "ECC_CORR after a write");

      // Read-only, write-one-to-clear, strobes
      expect_refused(REG_ID, 32'h0, "ID");
      expect_refused(REG_CONFIG, 32'h0, "CONFIG");
      expect_refused(REG_STATUS, 32'hF, "STATUS");
      expect_refused(REG_ERR_ADDR_LO, 32'hFFFF_FFC0, "ERR_ADDR_LO");
      env.apb_write(REG_IRQ_STATUS, 32'h3F, slverr);
      if (slverr) env.error("PSLVERR on a write of IRQ_STATUS");
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after writing ones");
      expect_refused(REG_WAY_MASK + 12'd20, 32'h0000_1234, "partial strobe", 4'b0011);
      expect_refused(REG_EPSILON, 32'h2, "partial strobe", 4'b0001);

      // Policy
      for (int policy = 5; policy < 8; policy++)
        expect_refused(REG_CTRL, 32'h100 | policy, "undefined policy while quiesced");
      expect_accepted(REG_CTRL, 32'h0, "CTRL");
      for (int policy = 1; policy < 8; policy++)
        expect_refused(REG_CTRL, policy, "policy change without quiesce");

      // Write-back cap range, WB_MAINT at its reset value of 2
      expect_refused(REG_WB_CAP, 0, "WB_CAP 0");
      expect_refused(REG_WB_CAP, 8, "WB_CAP 8");
      expect_refused(REG_WB_CAP, 17, "WB_CAP 17");
      expect_refused(REG_WB_CAP, 31, "WB_CAP 31");
      expect_accepted(REG_WB_CAP, 1, "WB_CAP 1");
      expect_accepted(REG_WB_CAP, 7, "WB_CAP 7");

      // MSHR quota rules; reserves start at 16 x 1
      expect_refused(REG_MSHR_QUOTA + 12'd12, 32'h0000, "MAX zero");
      expect_refused(REG_MSHR_QUOTA + 12'd12, 32'h0001, "MAX zero with RESERVE 1");
      expect_refused(REG_MSHR_QUOTA + 12'd12, 32'h0405, "RESERVE above MAX");
      expect_accepted(REG_MSHR_QUOTA + 12'd12, 32'h0404, "RESERVE equal to MAX");
      expect_accepted(REG_MSHR_QUOTA + 12'd12, 32'h2801, "MAX 40");
      expect_accepted(REG_MSHR_QUOTA + 12'd0, 32'h140E, "reserve sum 29");
      expect_accepted(REG_MSHR_QUOTA + 12'd4, 32'h1003, "reserve sum 31");
      expect_refused(REG_MSHR_QUOTA + 12'd8, 32'h1002, "reserve sum 32");
      expect_refused(REG_MSHR_QUOTA + 12'd0, 32'h140F, "reserve sum 32");
      expect_accepted(REG_MSHR_QUOTA + 12'd4, 32'h1000, "reserve sum 28");
      expect_accepted(REG_MSHR_QUOTA + 12'd0, 32'h1411, "reserve sum 31");
      expect_accepted(REG_MSHR_QUOTA + 12'd0, 32'h1001, "back to reset");
      expect_accepted(REG_MSHR_QUOTA + 12'd4, 32'h1001, "back to reset");
      expect_accepted(REG_MSHR_QUOTA + 12'd12, 32'h1001, "back to reset");

      // Undefined addresses
      repeat (8) begin
        bit [11:0] addr = 12'h300 + 12'(4 * $urandom_range(12'h33F));
        undefined.push_back(addr);
      end
      foreach (undefined[i]) begin
        env.apb_read(undefined[i], value, slverr);
        if (!slverr || value != 0)
          env.error($sformatf(
                    "read of undefined %03h: %08h, PSLVERR %0d", undefined[i], value, slverr));
        env.apb_write(undefined[i], 32'hFFFF_FFFF, slverr);
        if (!slverr) env.error($sformatf("write of undefined %03h not refused", undefined[i]));
      end

      // Nothing moved
      expect_reg(REG_ID, 32'h4154_4301, "ID at the end");
      expect_reg(REG_CTRL, 0, "CTRL at the end");
      expect_reg(REG_WB_CAP, 7, "WB_CAP at the end");
      expect_reg(REG_IRQ_MASK, 0, "IRQ_MASK at the end");
      expect_reg(REG_ERR_INJECT, 0, "ERR_INJECT at the end");
      for (int c = 0; c < 16; c++) begin
        expect_reg(REG_WAY_MASK + 12'(4 * c), c == 2 ? {16'h0, early_mask} : 32'hFFFF,
                   "WAY_MASK at the end");
        expect_reg(REG_MSHR_QUOTA + 12'(4 * c), 32'h1001, "MSHR_QUOTA at the end");
      end
      if (env.vif.irq !== 0) env.error("irq high at the end");
    endtask

    task test_perf_latency();
      atc_req req;
      int worst = 0;
      int best = 1000;
      int samples = arg("SAMPLES", 16);
      start(1);
      env.exact = 1;
      set_traffic(samples, 1, 4, 1);
      for (int i = 0; i < samples; i++) begin
        int cls = traffic_classes[i%4];
        bit [47:0] line = line_addr(traffic_sets[i], random_tag());
        int latency;
        exact_op(0, line, cls, 0, 0, req);
        env.wait_cycles(40);
        exact_op(0, any_offset(line), cls, 0, 0, req);
        latency = int'(req.done_cycle - req.accept_cycle);
        if (latency > worst) worst = latency;
        if (latency < best) best = latency;
        env.wait_cycles(10);
      end
      if (env.expected_hit[traffic_classes[0]] == 0) env.error("no read hit was measured");
      $display("perf_latency: unloaded read hit, AR to R handshake %0d to %0d cycles (limit 10)",
               best, worst);
      if (worst > 10) env.error($sformatf("read hit latency %0d cycles, limit 10", worst));
    endtask

    task test_perf_throughput();
      int window = arg("WINDOW", 20000);
      int line_count = arg("LINES", 512);
      bit [47:0] lines[$];
      int per_set[int];
      longint beats_before;
      longint cycle_before;
      longint hits_before;
      longint done_before;
      longint hits_after;
      longint done_after;
      real busy;
      start(1);
      set_traffic(1, 1, 4, 64);

      // Preload, at most eight lines a set so nothing is evicted
      while (lines.size() < line_count) begin
        int set = $urandom_range(sets - 1);
        if (!per_set.exists(set)) per_set[set] = 0;
        if (per_set[set] < 8) begin
          per_set[set]++;
          lines.push_back(line_addr(set, random_tag()));
        end
      end
      foreach (lines[i]) begin
        env.wait_outstanding_below(24);
        env.send(make_read(random_id(), lines[i], traffic_classes[i%4]));
      end
      env.drain();
      while (!env.memory.quiet()) env.wait_cycles(1);
      env.wait_cycles(50);

      // All-hit stream, no backpressure
      env.requester.rready_rate = 100;
      env.requester.ar_rate = 100;
      fork
        begin
          while (!traffic_stop) begin
            while (env.requester.ar_queue.size() < 4)
            env.send(make_read(
                     traffic_ids[$urandom_range(
                         traffic_ids.size()-1
                     )],
                     any_offset(
                         lines[$urandom_range(lines.size()-1)]
                     ),
                     traffic_classes[$urandom_range(
                         3)]
                     ));
            env.wait_cycles(1);
          end
        end
      join_none
      env.wait_cycles(200);
      beats_before = env.requester.r_beats;
      cycle_before = env.cycle;
      hits_before  = 0;
      done_before  = 0;
      foreach (traffic_classes[i]) begin
        hits_before += env.trace_hit[traffic_classes[i]];
        done_before += env.trace_done[traffic_classes[i]];
      end
      env.wait_cycles(window);
      busy = 100.0 * real'(env.requester.r_beats - beats_before) / real'(env.cycle - cycle_before);
      hits_after = 0;
      done_after = 0;
      foreach (traffic_classes[i]) begin
        hits_after += env.trace_hit[traffic_classes[i]];
        done_after += env.trace_done[traffic_classes[i]];
      end
      traffic_stop = 1;
      env.drain();

      $display("perf_throughput: R busy %0.2f%% over %0d cycles, %0d reads (target 95%%)", busy,
               env.cycle - cycle_before, env.requester.r_beats - beats_before);
      if (done_after - done_before < window / 2)
        env.error($sformatf("only %0d lookups in the window", done_after - done_before));
      if (hits_after - hits_before != done_after - done_before)
        env.error($sformatf(
                  "%0d of %0d lookups in the window were not hits",
                  (done_after - done_before) - (hits_after - hits_before),
                  done_after - done_before
                  ));
      if (busy < 95.0) env.error($sformatf("R busy %0.2f%%, target 95%%", busy));
    endtask
  endclass

  `include "atc_tb_policy_tests.sv"
  `include "atc_tb_check_tests.sv"

endpackage
