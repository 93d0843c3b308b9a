// Top-level tests of maintenance, quiesce, the policy mode change and the counters

package atc_tb_maint_pkg;
  import atc_ref_pkg::*;
  import atc_tb_pkg::*;
  import atc_tb_tests_pkg::*;
  import atc_tb_directed_pkg::*;

  class atc_maint_tests extends atc_directed_tests;
    localparam int STATUS_STATE_RESET = 2;
    localparam int STATUS_MAINT_BUSY = 3;
    localparam int IRQ_MAINT_DONE = 0;
    localparam bit [31:0] CTRL_QUIESCE = 32'h100;
    localparam bit [31:0] MAINT_START = 32'h8000_0000;
    localparam bit [31:0] MAINT_RANGE = 32'h10;
    localparam bit [11:0] REG_WB_MAINT = 12'h038;
    localparam int WB_CAP_RESET = 7;
    localparam int WB_MAINT_RESET = 2;

    atc_ref_maint_model maint_model;
    atc_maint_scoreboard maint_sb;
    int policy_now;

    // Pin watch, sampled on the falling edge
    int irq_rises;
    longint irq_rise_cycle;
    int trace_index;
    int maint_rows;
    int range_op;
    bit closed;
    longint closed_violations;
    longint w_while_closed;

    // Command in flight
    int rises_before;
    longint maint_start_cycle;

    // First address ready of each channel after the last reset
    longint first_arready;
    longint first_awready;

    // Memory of chosen lines in the cycle done was reported
    bit [47:0] capture_lines[$];
    bit [511:0] captured[bit [47:0]];

    // Traffic of other classes, and lines whose content only this test wrote
    atc_req sent[$];
    bit written[bit [47:0]];
    bit known[bit [47:0]];
    int known_write_percent;

    // Dirty-victim streams of the partition test
    bit stream_stop;
    bit stream_running;

    function new(atc_env env);
      super.new(env);
      policy_now = POLICY_LRU;
      irq_rises = 0;
      irq_rise_cycle = -1;
      trace_index = 0;
      maint_rows = 0;
      range_op = 0;
      closed = 0;
      closed_violations = 0;
      w_while_closed = 0;
      rises_before = 0;
      maint_start_cycle = 0;
      first_arready = -1;
      first_awready = -1;
      known_write_percent = 100;
    endfunction

    task run(string name);
      string base = name;
      foreach (name[i])
        if (name[i] == ".") begin
          base = name.substr(0, i - 1);
          break;
        end
      env.test_name  = name;
      env.max_errors = arg("MAX_ERRORS", env.max_errors);
      case (base)
        "maint_setway": test_maint_setway();
        "maint_range": test_maint_range();
        "maint_done_wb": test_maint_done_wb();
        "mode_change": test_mode_change();
        "quiesce": test_quiesce();
        "counters_random": test_counters_random();
        "reset_mid_maint": test_reset_mid_maint();
        "maint_partition": test_maint_partition();
        "pdp_switch", "pdp_loop", "pdp_b2b", "pdp_cover_edge": begin
          atc_policy_tests policy_tests = new(env);
          policy_tests.run_policy(base);
        end
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // Setup and watches

    task begin_maint();
      longint last_not_ready;
      longint first_ready;
      maint_model = new(set_w);
      env.model = maint_model;
      env.keep_trace = 1;
      slice = 3'($urandom);
      env.vif.slice_id = slice;
      maint_sb = new(set_w);
      maint_sb.set_slice_id(slice);
      env.sb = maint_sb;
      env.run();
      env.reset(4 + $urandom_range(8));
      env.wait_ready(last_not_ready, first_ready);
      fork
        monitor_memory();
        watch_pins();
      join_none
      env.reg_write(REG_IRQ_MASK, 1 << IRQ_MAINT_DONE);
      env.note($sformatf("slice %0d ready, SET_W %0d", slice, set_w));
    endtask

    task watch_pins();
      bit irq_before = 0;
      forever begin
        @(negedge env.vif.clk);
        if (trace_index > env.trace_log.size()) trace_index = 0;
        if (!env.vif.rst_n) begin
          irq_before = 0;
          first_arready = -1;
          first_awready = -1;
          continue;
        end
        if (env.vif.irq === 1'b1 && !irq_before) begin
          irq_rises++;
          irq_rise_cycle = env.cycle;
          captured.delete();
          foreach (capture_lines[i]) captured[capture_lines[i]] = memory_now(capture_lines[i]);
        end
        irq_before = env.vif.irq === 1'b1;

        // Values seen now are sampled at the next rising edge
        if (first_arready < 0 && env.vif.s_axi_arready === 1'b1) first_arready = env.cycle + 1;
        if (first_awready < 0 && env.vif.s_axi_awready === 1'b1) first_awready = env.cycle + 1;

        // Rows of an invalidating range command, for the scoreboard's tags
        while (trace_index < env.trace_log.size()) begin
          trace_event_t row = env.trace_log[trace_index];
          trace_index++;
          if (row.op == TRACE_MAINT) begin
            maint_rows++;
            if (range_op != 0 && row.kind == KIND_OTHER) maint_sb.maint_row(row.laddr, range_op);
          end
        end

        // Upstream closed: no address ready, W still taken
        if (closed) begin
          if (env.vif.s_axi_arready !== 1'b0 || env.vif.s_axi_awready !== 1'b0) begin
            closed_violations++;
            if (closed_violations <= 3)
              env.error($sformatf(
                        "ARREADY %b AWREADY %b while the port must accept no request",
                        env.vif.s_axi_arready,
                        env.vif.s_axi_awready
                        ));
          end
          if (env.vif.s_axi_wvalid === 1'b1 && env.vif.s_axi_wready === 1'b1) w_while_closed++;
        end
      end
    endtask

    function bit [31:0] maint_cmd(int op, bit range_mode);
      return MAINT_START | (range_mode ? MAINT_RANGE : 0) | 32'(op);
    endfunction

    function string op_name(int op);
      case (op)
        MAINT_CLEAN: return "clean";
        MAINT_INVALIDATE: return "invalidate";
        MAINT_CLEAN_INVALIDATE: return "clean and invalidate";
        default: return $sformatf("op %0d", op);
      endcase
    endfunction

    task wait_status(int bit_index, bit value, int limit, string what);
      bit [31:0] status;
      for (int i = 0; i < limit; i++) begin
        env.reg_read(REG_STATUS, status);
        if (status[bit_index] == value) return;
        env.wait_cycles(4);
      end
      env.error($sformatf("%s: STATUS %08h, bit %0d never read %0d", what, status, bit_index, value
                ));
    endtask

    // ------------------------------------------------------------------
    // Commands

    task program_range(bit [47:0] first, int count);
      env.reg_write(REG_MAINT_ADDR_LO, first[31:0] & 32'hFFFF_FFC0);
      env.reg_write(REG_MAINT_ADDR_HI, {16'h0, first[47:32]});
      env.reg_write(REG_MAINT_COUNT, 32'(count));
    endtask

    task program_set_way(int set, int way);
      env.reg_write(REG_MAINT_SETWAY, {12'h0, 4'(way), 16'(set)});
    endtask

    // Writes MAINT_CMD with START and checks the command reads busy
    task start_maint(int op, bit range_mode, string what);
      bit slverr;
      bit [31:0] unused;
      bit [31:0] status;
      longint read_cycle;
      env.reg_write(REG_IRQ_STATUS, 1 << IRQ_MAINT_DONE);
      env.wait_cycles(2);
      if (env.vif.irq !== 1'b0) env.error($sformatf("%s: irq high before the command", what));
      rises_before = irq_rises;
      if (range_mode) range_op = op;
      env.apb_write(REG_MAINT_CMD, maint_cmd(op, range_mode), slverr);
      maint_start_cycle = env.cycle;
      if (slverr)
        env.error($sformatf("%s: MAINT_CMD %08h refused", what, maint_cmd(op, range_mode)));
      env.reg_read(REG_STATUS, status);
      read_cycle = env.cycle;
      env.wait_cycles(2);
      // irq may follow MAINT_DONE by a cycle
      if (status[STATUS_MAINT_BUSY] && irq_rises != rises_before && irq_rise_cycle < read_cycle - 1)
        env.error($sformatf(
                  "%s: MAINT_BUSY read 1 in cycle %0d, done was reported in cycle %0d",
                  what,
                  read_cycle,
                  irq_rise_cycle
                  ));
      if (!status[STATUS_MAINT_BUSY] &&
          (irq_rises == rises_before || irq_rise_cycle > read_cycle + 1))
        env.error($sformatf("%s: MAINT_BUSY read 0 in cycle %0d before done", what, read_cycle));
    endtask

    // Waits for MAINT_DONE on irq; done_cycle is the cycle irq rose
    task wait_maint(string what, int limit, output longint done_cycle);
      bit [31:0] value;
      int waited = 0;
      while (irq_rises == rises_before && waited < limit) begin
        env.wait_cycles(1);
        waited++;
        if (waited % 2000 == 0) env.progress();
      end
      range_op = 0;
      if (irq_rises == rises_before) begin
        env.reg_read(REG_STATUS, value);
        env.error($sformatf("%s: no MAINT_DONE within %0d cycles (STATUS %08h)", what, limit, value
                  ));
        done_cycle = -1;
        return;
      end
      done_cycle = irq_rise_cycle;
      env.reg_read(REG_STATUS, value);
      if (value[STATUS_MAINT_BUSY]) env.error($sformatf("%s: MAINT_BUSY set after done", what));
      env.reg_read(REG_MAINT_CMD, value);
      if (value[31]) env.error($sformatf("%s: MAINT_CMD.START reads 1 after done", what));
      env.reg_read(REG_IRQ_STATUS, value);
      if (!value[IRQ_MAINT_DONE])
        env.error($sformatf("%s: IRQ_STATUS %08h without MAINT_DONE", what, value));
    endtask

    // While a command waits: busy, START set, not done
    task expect_busy(string what);
      bit [31:0] value;
      env.reg_read(REG_STATUS, value);
      if (!value[STATUS_MAINT_BUSY]) env.error($sformatf("%s: MAINT_BUSY clear", what));
      env.reg_read(REG_MAINT_CMD, value);
      if (!value[31]) env.error($sformatf("%s: MAINT_CMD.START reads 0", what));
      env.reg_read(REG_IRQ_STATUS, value);
      if (value[IRQ_MAINT_DONE]) env.error($sformatf("%s: MAINT_DONE already set", what));
      if (irq_rises != rises_before || env.vif.irq !== 1'b0)
        env.error($sformatf("%s: irq rose while the command waits", what));
    endtask

    function bit [511:0] memory_now(bit [47:0] line);
      return maint_model.memory_line(line);
    endfunction

    // Memory of a captured line when done was reported
    function bit [511:0] at_done(bit [47:0] line, string what);
      if (captured.exists(line)) return captured[line];
      env.error($sformatf("%s: line %010h not captured at done", what, line[47:9]));
      return ~memory_now(line);
    endfunction

    function int write_backs_of(bit [47:0] line);
      return wb_count.exists(line) ? wb_count[line] : 0;
    endfunction

    // One exact request whose predicted kind must be the given one
    task exact_expect(bit is_write, bit [47:0] addr, int cls, int kind, string what,
                      bit [511:0] data = 0, bit [63:0] strb = '1);
      atc_req req;
      int hits = int'(maint_model.hit_count(cls));
      int misses = int'(maint_model.miss_count(cls));
      int way = maint_model.way_of(addr);
      exact_op(is_write, addr, cls, data, strb, req);
      if (kind == LOOKUP_HIT && maint_model.hit_count(cls) == hits)
        env.error($sformatf("%s: %010h is not resident in the model", what, addr[47:9]));
      if (kind != LOOKUP_HIT && (maint_model.miss_count(cls) == misses || way >= 0))
        env.error($sformatf("%s: %010h is resident in the model", what, addr[47:9]));
    endtask

    // ------------------------------------------------------------------
    // Set/way commands with one in-order requester

    // A resident line of the set, dirty or clean as asked, other than avoid
    function int pick_line(bit [47:0] lines[$], bit dirty, int avoid);
      foreach (lines[i])
      if (i != avoid && maint_model.way_of(
              lines[i]
          ) >= 0 && maint_model.is_dirty(
              lines[i]
          ) == dirty)
        return i;
      return -1;
    endfunction

    task test_maint_setway();
      int cls;
      int other;
      int set;
      bit [47:0] lines[$];
      bit [511:0] expected_line;
      longint done_cycle;
      int write_backs;
      int target;
      int way;
      atc_req req;

      begin_maint();
      env.exact = 1;
      env.requester.rready_rate = 70;
      env.requester.bready_rate = 70;
      cls = $urandom_range(15);
      other = other_class(cls);
      set = fresh_set();

      // Ten lines in one set, in ways 0 to 9, the rest invalid
      for (int i = 0; i < 10; i++) begin
        lines.push_back(fresh_line(set));
        case (i % 3)
          0: exact_op(1, any_offset(lines[i]), cls, ~memory_line(lines[i]), partial_strobe(), req);
          1: exact_op(0, any_offset(lines[i]), cls, 0, 0, req);
          default: exact_op(1, any_offset(lines[i]), cls, ~memory_line(lines[i]), '1, req);
        endcase
      end
      wait_memory_quiet();

      // Refused writes
      expect_refused(REG_MAINT_CMD, MAINT_START, "MAINT_CMD with OP 0");
      expect_refused(REG_MAINT_CMD, MAINT_START | MAINT_RANGE, "range with OP 0");
      env.reg_write(REG_MAINT_COUNT, 0);
      for (int op = 1; op < 4; op++)
        expect_refused(REG_MAINT_CMD, maint_cmd(op, 1), "range with MAINT_COUNT 0");
      env.wait_cycles(20);
      expect_reg(REG_STATUS, 32'h3, "STATUS after refused commands");
      if (irq_rises != 0 || env.vif.irq !== 1'b0) env.error("irq after refused commands");

      // Clean of a dirty line while memory holds every B
      target = pick_line(lines, 1, -1);
      way = maint_model.way_of(lines[target]);
      expected_line = env.model.line(lines[target]);
      write_backs = write_backs_of(lines[target]);
      capture_lines = '{lines[target]};
      env.memory.b_stall = 1;
      program_set_way(set, way);
      start_maint(MAINT_CLEAN, 0, "clean of a dirty line, B held");
      for (int i = 0; i < 3000 && write_backs_of(lines[target]) == write_backs; i++)
        env.wait_cycles(1);
      if (write_backs_of(lines[target]) != write_backs + 1)
        env.error("clean of a dirty line: no write-back");
      env.wait_cycles(600);
      expect_busy("clean with B held");
      expect_refused(REG_MAINT_CMD, maint_cmd(MAINT_INVALIDATE, 0), "START while busy");
      expect_refused(REG_MAINT_CMD, maint_cmd(MAINT_CLEAN, 1), "range START while busy");
      expect_busy("clean with B held, after refused writes");
      env.memory.b_stall = 0;
      env.progress();
      wait_maint("clean of a dirty line", 5000, done_cycle);
      if (!wb_b_cycle.exists(lines[target])) env.error("clean: the write-back never got its B");
      else if (done_cycle >= 0 && done_cycle < wb_b_cycle[lines[target]])
        env.error($sformatf(
                  "clean: done in cycle %0d, write-back B in cycle %0d",
                  done_cycle,
                  wb_b_cycle[lines[target]]
                  ));
      if (env.vif.irq !== 1'b1) env.error("irq low with MAINT_DONE set and unmasked");
      if (done_cycle >= 0 && at_done(lines[target], "clean") != expected_line)
        env.error("clean: memory does not hold the cleaned line at done");
      void'(maint_model.maint_set_way(set, way, MAINT_CLEAN));

      // Interrupt mask and write-one-to-clear
      env.reg_write(REG_IRQ_MASK, 0);
      env.wait_cycles(3);
      if (env.vif.irq !== 1'b0) env.error("irq high with IRQ_MASK clear");
      env.reg_write(REG_IRQ_MASK, 1 << IRQ_MAINT_DONE);
      env.wait_cycles(3);
      if (env.vif.irq !== 1'b1) env.error("irq low with MAINT_DONE pending and unmasked");
      env.reg_write(REG_IRQ_STATUS, 1 << IRQ_MAINT_DONE);
      env.wait_cycles(3);
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after writing one to MAINT_DONE");
      if (env.vif.irq !== 1'b0) env.error("irq high after MAINT_DONE was cleared");

      // The cleaned line still hits
      exact_expect(0, lines[target], cls, LOOKUP_HIT, "read after clean");

      // Every op on a dirty, a clean and an invalid way
      for (int op = 1; op < 4; op++) begin
        for (int k = 0; k < 3; k++) begin
          string what;
          int index = -1;
          bit was_dirty;
          bit [47:0] line = 0;
          bit [511:0] memory_before = 0;
          int all_write_backs = int'(env.memory.write_backs);
          if (k == 2) begin
            way = -1;
            for (int w = 15; w >= 0 && way < 0; w--) if (!maint_model.way_valid(set, w)) way = w;
          end else begin
            index = pick_line(lines, k == 0, target);
            if (index < 0) begin
              env.error($sformatf("%s: no %s line left", op_name(op), k == 0 ? "dirty" : "clean"));
              continue;
            end
            line = lines[index];
            way = maint_model.way_of(line);
            expected_line = env.model.line(line);
            memory_before = memory_now(line);
            write_backs = write_backs_of(line);
          end
          was_dirty = k == 0;
          what = $sformatf(
              "%s of set %0d way %0d (%s)",
              op_name(
                  op
              ),
              set,
              way,
              k == 2 ? "invalid" : was_dirty ? "dirty" : "clean"
          );
          capture_lines = '{line};
          program_set_way(set, way);
          start_maint(op, 0, what);
          wait_maint(what, 5000, done_cycle);
          wait_memory_quiet();
          if (k == 2) begin
            if (env.memory.write_backs != all_write_backs)
              env.error($sformatf("%s: something was written back", what));
            continue;
          end

          // Memory at done, then the model follows and predicts the read
          if (op != MAINT_INVALIDATE && at_done(line, what) != expected_line)
            env.error($sformatf("%s: memory does not hold the line at done", what));
          if (op == MAINT_INVALIDATE && memory_now(line) != memory_before)
            env.error($sformatf("%s: memory changed although the data is discarded", what));
          if (op != MAINT_INVALIDATE && was_dirty && write_backs_of(line) != write_backs + 1)
            env.error($sformatf(
                      "%s: %0d write-backs of the line, expected 1",
                      what,
                      write_backs_of(
                          line
                      ) - write_backs
                      ));
          void'(maint_model.maint_set_way(set, way, op));
          maint_sb.maint_set_way(set, way, op);
          if (op == MAINT_INVALIDATE && was_dirty) begin
            maint_sb.maint_discard(line);
            if (env.model.line(line) == expected_line)
              env.error($sformatf("%s: the discarded data equals memory, case not reached", what));
          end
          if (op == MAINT_CLEAN) exact_expect(0, line, cls, LOOKUP_HIT, {what, ", read"});
          else exact_expect(0, line, cls, LOOKUP_ALLOCATE, {what, ", read"});
        end
      end

      // Evicting the cleaned line writes nothing back
      way = maint_model.way_of(lines[target]);
      if (way >= 0 && !maint_model.is_dirty(lines[target])) begin
        write_backs = write_backs_of(lines[target]);
        env.set_way_mask(other, 16'h1 << way);
        env.wait_cycles(16);
        exact_op(1, fresh_line(set), other, random_line(), '1, req);
        wait_memory_quiet();
        if (maint_model.way_of(lines[target]) >= 0)
          env.error("the cleaned line was not evicted in the model");
        if (write_backs_of(lines[target]) != write_backs)
          env.error("evicting a cleaned line wrote it back");
        env.set_way_mask(other, 16'hFFFF);
      end else begin
        env.error("the cleaned line is no longer resident and clean");
      end

      if (env.exact_mismatches != 0)
        env.error($sformatf("%0d lookups differed from the model", env.exact_mismatches));
      if (maint_rows == 0) env.error("no maintenance row on the lookup trace");
      check_counters(1);
      wait_memory_quiet();
      void'(maint_model.check_memory());
    endtask
    // ------------------------------------------------------------------
    // Range commands, alone and under traffic of other classes

    task own_write(bit [47:0] line, int cls, bit full);
      atc_req req;
      bit [63:0] strb = full ? '1 : partial_strobe();
      if (!full && !known.exists(line)) strb = '1;
      req = post_write(random_id(), line, cls, random_line(), strb);
      env.wait_done(req);
      if (completed_okay(req, "own write")) known[line] = 1;
    endtask

    task send_traffic(int count, int outstanding, bit [47:0] pool[$]);
      traffic_running = 1;
      for (int i = 0; i < count && !traffic_stop; i++) begin
        atc_req req;
        bit [47:0] line = pool[$urandom_range(pool.size()-1)];
        int cls = traffic_classes[$urandom_range(traffic_classes.size()-1)];
        bit [7:0] id = traffic_ids[$urandom_range(traffic_ids.size()-1)];
        env.wait_outstanding_below(outstanding);
        if (traffic_stop) break;
        if ($urandom_range(99) < write_percent) begin
          bit [63:0] strb = $urandom_range(3) == 0 ? '1 : partial_strobe();
          if (known.exists(line) && $urandom_range(99) >= known_write_percent)
            line = pool[$urandom_range(pool.size()-1)];
          req = make_write(id, any_offset(line), cls, random_line(), strb);
          if (known.exists(line)) written[line] = 1;
          known.delete(line);
        end else begin
          req = make_read(id, any_offset(line), cls);
        end
        touched[line] = 1;
        sent.push_back(req);
        env.send(req);
        traffic_sent++;
        if ($urandom_range(7) == 0) env.wait_cycles($urandom_range(12));
      end
      traffic_running = 0;
    endtask

    task test_maint_range();
      int owner;
      int count = arg("COUNT", 48);
      int rounds = arg("ROUNDS", 4);
      bit [47:0] first;
      bit [38:0] first_laddr;
      bit [47:0] range_lines[$];
      bit [47:0] outside[$];
      bit [47:0] pool[$];
      int cleaned;
      longint done_cycle;
      atc_req req;

      begin_maint();
      env.exact = 1;
      owner = $urandom_range(15);

      // Range across a tag boundary: it starts 16 sets before the end
      first = line_addr(sets - 16, random_tag() & ~39'h1F);
      first_laddr = first[47:9];
      for (int i = 0; i < count; i++) begin
        bit [38:0] laddr = first_laddr + 39'(i);
        range_lines.push_back({laddr, slice, 6'h0});
        outside.push_back(line_addr(int'(laddr) & (sets - 1), random_tag() | 39'h10));
      end

      // Quiet clean and invalidate, predicted exactly
      foreach (range_lines[i]) begin
        case (i % 4)
          0: exact_op(1, any_offset(range_lines[i]), owner, random_line(), partial_strobe(), req);
          1: exact_op(0, any_offset(range_lines[i]), owner, 0, 0, req);
          2: exact_op(1, any_offset(range_lines[i]), owner, random_line(), '1, req);
          default: ;
        endcase
        if (i % 3 == 0) exact_op(1, outside[i], owner, random_line(), '1, req);
      end
      wait_memory_quiet();
      capture_lines = range_lines;
      program_range(any_offset(first), count);
      start_maint(MAINT_CLEAN_INVALIDATE, 1, "quiet range clean and invalidate");
      wait_maint("quiet range clean and invalidate", 20000, done_cycle);
      foreach (range_lines[i])
        if (done_cycle >= 0 && at_done(
                range_lines[i], "quiet range"
            ) != env.model.line(
                range_lines[i]
            ))
          env.error($sformatf("quiet range: line %010h not in memory at done", range_lines[i][47:9]
                    ));
      cleaned = maint_model.maint_range(first_laddr, count, MAINT_CLEAN_INVALIDATE);
      if (cleaned < count / 4) env.error($sformatf("only %0d dirty lines in the range", cleaned));
      foreach (range_lines[i])
        exact_expect(0, range_lines[i], owner, LOOKUP_ALLOCATE, "range line after invalidate");
      for (int i = 0; i < count; i += 3)
        exact_expect(0, outside[i], owner, LOOKUP_HIT, "line outside the range");
      if (env.exact_mismatches != 0)
        env.error($sformatf("%0d lookups differed from the model", env.exact_mismatches));
      check_counters(1);
      foreach (range_lines[i]) begin
        shadow.set_line(range_lines[i][47:6], env.model.line(range_lines[i]));
        known[range_lines[i]]   = 1;
        touched[range_lines[i]] = 1;
      end

      // From here on several requesters, checked by the scoreboard
      env.exact = 0;
      set_traffic(1, 1, 4, 16);
      traffic_classes.delete();
      while (traffic_classes.size() < 3) begin
        int cls = $urandom_range(15);
        bit taken = cls == owner;
        foreach (traffic_classes[k]) if (traffic_classes[k] == cls) taken = 1;
        if (!taken) traffic_classes.push_back(cls);
      end
      foreach (range_lines[i]) begin
        pool.push_back(range_lines[i]);
        pool.push_back(outside[i]);
      end
      env.requester.ar_rate = 80;
      env.requester.aw_rate = 80;
      env.requester.rready_rate = 70;
      env.requester.bready_rate = 70;
      env.memory.arready_rate = 80;
      env.memory.awready_rate = 80;
      env.memory.wready_rate = 80;
      write_percent = 40;
      known_write_percent = 15;

      for (int round = 0; round < rounds; round++) begin
        int op = round % 2 == 0 ? MAINT_CLEAN : MAINT_CLEAN_INVALIDATE;
        int checked = 0;
        int dirty_lines = 0;
        string what = $sformatf("range %s under traffic, round %0d", op_name(op), round);
        written.delete();

        // The owner dirties half the range, every write waited for
        foreach (range_lines[i])
        if ($urandom_range(1)) begin
          own_write(range_lines[i], owner, $urandom_range(1));
          dirty_lines++;
        end

        traffic_stop = 0;
        fork
          send_traffic(100000, 32, pool);
        join_none
        env.wait_cycles($urandom_range(30));
        start_maint(op, 1, what);
        wait_maint(what, 40000, done_cycle);

        // At done, memory held every known line of the range not written since
        foreach (range_lines[i]) begin
          bit [47:0] line = range_lines[i];
          if (written.exists(line) || !known.exists(line) || done_cycle < 0) continue;
          checked++;
          if (at_done(line, what) != shadow.get_line(line[47:6]))
            env.error($sformatf("%s: line %010h not in memory at done", what, line[47:9]));
        end
        traffic_stop = 1;
        while (traffic_running) env.wait_cycles(1);
        env.drain();
        env.note($sformatf(
                 "%s: %0d lines dirtied, %0d checked at done, %0d written by traffic, %0d requests sent",
                 what,
                 dirty_lines,
                 checked,
                 written.size(),
                 traffic_sent
                 ));
        if (checked == 0) env.error($sformatf("%s: no line of the range left to check", what));
        if (written.size() == 0) env.error($sformatf("%s: traffic wrote nothing", what));
      end

      wait_memory_quiet();
      wait_idle(500);
      read_back();
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // Done waits for write-backs whose B is held

    task test_maint_done_wb();
      int cls;
      int second;
      int set;
      int way;
      bit [47:0] victim;
      bit [47:0] newcomer;
      bit [511:0] data;
      longint done_cycle;
      longint evict_cycle;
      longint row_cycle;
      atc_req req;

      begin_maint();
      env.exact = 1;
      cls = $urandom_range(15);
      second = other_class(cls);

      // Review row 7: the line is evicted before the command starts
      set = fresh_set();
      way = $urandom_range(15);
      env.set_way_mask(cls, 16'h1 << way);
      env.wait_cycles(16);
      victim   = fresh_line(set);
      newcomer = fresh_line(set);
      exact_op(1, victim, cls, random_line(), '1, req);
      data = env.model.line(victim);
      wait_memory_quiet();
      env.memory.b_stall = 1;
      exact_op(1, newcomer, cls, random_line(), partial_strobe(), req);
      for (int i = 0; i < 2000 && write_backs_of(victim) == 0; i++) env.wait_cycles(1);
      if (write_backs_of(victim) == 0) env.error("row 7: the dirty victim was not written back");
      program_range(victim - 48'(2 << 9), 5);
      capture_lines = '{victim};
      start_maint(MAINT_CLEAN, 1, "row 7 range clean");
      env.wait_cycles(800);
      expect_busy("row 7 range clean with B held");
      env.memory.b_stall = 0;
      env.progress();
      wait_maint("row 7 range clean", 5000, done_cycle);
      if (!wb_b_cycle.exists(victim)) env.error("row 7: the write-back never got its B");
      else if (done_cycle >= 0 && done_cycle < wb_b_cycle[victim])
        env.error($sformatf(
                  "row 7: done in cycle %0d, the write-back's B in cycle %0d",
                  done_cycle,
                  wb_b_cycle[victim]
                  ));
      if (done_cycle >= 0 && at_done(victim, "row 7") != data)
        env.error("row 7: memory did not hold the evicted line at done");
      if (write_backs_of(newcomer) != 0) env.error("row 7: a line outside the range was cleaned");
      env.note($sformatf(
               "row 7: B in cycle %0d, done in cycle %0d",
               wb_b_cycle.exists(
                   victim
               ) ? wb_b_cycle[victim] : -1,
               done_cycle
               ));
      void'(maint_model.maint_range(victim[47:9] - 39'd2, 5, MAINT_CLEAN));
      env.set_way_mask(cls, 16'hFFFF);
      env.wait_cycles(16);

      // Second review case 4: evicted while the command runs, before it reaches the line
      set = fresh_set();
      way = $urandom_range(15);
      env.set_way_mask(second, 16'h1 << way);
      env.wait_cycles(16);
      victim   = fresh_line(set);
      newcomer = fresh_line(set);
      exact_op(1, victim, second, random_line(), partial_strobe(), req);
      data = env.model.line(victim);
      wait_memory_quiet();
      env.memory.b_stall = 1;
      program_range(victim - 48'((sets - 1) << 9), sets);
      capture_lines = '{victim};
      evict_cycle = -1;
      row_cycle = -1;
      start_maint(MAINT_CLEAN, 1, "case 4 range clean");
      exact_op(1, newcomer, second, random_line(), '1, req);
      for (int i = 0; i < 2000 && write_backs_of(victim) == 0; i++) env.wait_cycles(1);
      env.wait_cycles(800);
      foreach (env.trace_log[i]) begin
        if (env.trace_log[i].cycle < maint_start_cycle) continue;
        if (env.trace_log[i].op == TRACE_WRITE && env.trace_log[i].evict &&
            env.trace_log[i].evict_laddr == victim[47:9] && evict_cycle < 0)
          evict_cycle = env.trace_log[i].cycle;
        if (env.trace_log[i].op == TRACE_MAINT && env.trace_log[i].laddr == victim[47:9] &&
            row_cycle < 0)
          row_cycle = env.trace_log[i].cycle;
      end
      env.note($sformatf(
               "case 4: command from cycle %0d, eviction in cycle %0d, command row of the line in cycle %0d",
               maint_start_cycle,
               evict_cycle,
               row_cycle
               ));
      if (evict_cycle < 0) env.error("case 4: the line was not evicted");
      else if (row_cycle >= 0 && row_cycle < evict_cycle)
        env.error("case 4: the command reached the line before its eviction, case not reached");
      if (write_backs_of(victim) == 0) env.error("case 4: no write-back of the evicted line");
      expect_busy("case 4 range clean with B held");
      env.memory.b_stall = 0;
      env.progress();
      wait_maint("case 4 range clean", 10000, done_cycle);
      if (!wb_b_cycle.exists(victim)) env.error("case 4: the write-back never got its B");
      else if (done_cycle >= 0 && done_cycle < wb_b_cycle[victim])
        env.error($sformatf(
                  "case 4: done in cycle %0d, the write-back's B in cycle %0d",
                  done_cycle,
                  wb_b_cycle[victim]
                  ));
      if (done_cycle >= 0 && at_done(victim, "case 4") != data)
        env.error("case 4: memory did not hold the evicted line at done");
      void'(maint_model.maint_range(victim[47:9] - 39'(sets - 1), sets, MAINT_CLEAN));

      // A write-back the command creates itself
      begin
        bit [47:0] line = fresh_line(fresh_set());
        env.set_way_mask(second, 16'hFFFF);
        env.wait_cycles(16);
        exact_op(1, line, second, random_line(), partial_strobe(), req);
        data = env.model.line(line);
        wait_memory_quiet();
        env.memory.b_stall = 1;
        program_range(line, 1);
        capture_lines = '{line};
        start_maint(MAINT_CLEAN_INVALIDATE, 1, "own write-back");
        for (int i = 0; i < 2000 && write_backs_of(line) == 0; i++) env.wait_cycles(1);
        if (write_backs_of(line) == 0) env.error("own write-back: the command wrote nothing back");
        env.wait_cycles(600);
        expect_busy("own write-back with B held");
        env.memory.b_stall = 0;
        env.progress();
        wait_maint("own write-back", 5000, done_cycle);
        if (!wb_b_cycle.exists(line)) env.error("own write-back: no B");
        else if (done_cycle >= 0 && done_cycle < wb_b_cycle[line])
          env.error(
              $sformatf(
              "own write-back: done in cycle %0d, B in cycle %0d", done_cycle, wb_b_cycle[line]));
        if (done_cycle >= 0 && at_done(line, "own write-back") != data)
          env.error("own write-back: memory did not hold the line at done");
        void'(maint_model.maint_range(line[47:9], 1, MAINT_CLEAN_INVALIDATE));
        exact_expect(0, line, second, LOOKUP_ALLOCATE, "read after clean and invalidate");
      end

      if (env.exact_mismatches != 0)
        env.error($sformatf("%0d lookups differed from the model", env.exact_mismatches));
      check_counters(1);
    endtask

    // ------------------------------------------------------------------
    // Policy mode change

    // Quiesce, wait for idle, change the policy, wait out the state reset
    task change_policy(int policy, bit check_closed, string what);
      bit [31:0] status;
      bit slverr;
      bit seen = 0;
      env.reg_write(REG_CTRL, CTRL_QUIESCE | 32'(policy_now));
      wait_status(STATUS_IDLE, 1, 3000, {what, ", idle while quiesced"});
      if (check_closed) closed = 1;
      env.apb_write(REG_CTRL, CTRL_QUIESCE | 32'(policy), slverr);
      if (slverr)
        env.error($sformatf("%s: policy %0d refused while quiesced and idle", what, policy));
      env.model.set_policy(policy);
      env.sb.set_policy(policy);
      for (int i = 0; i < 5000; i++) begin
        env.reg_read(REG_STATUS, status);
        if (status[STATUS_STATE_RESET]) seen = 1;
        else break;
      end
      if (!seen) env.error($sformatf("%s: STATUS.STATE_RESET never read 1", what));
      if (status[STATUS_STATE_RESET]) env.error($sformatf("%s: state reset never ended", what));
      expect_reg(REG_CTRL, CTRL_QUIESCE | 32'(policy), what);
      closed = 0;
      env.reg_write(REG_CTRL, 32'(policy));
      policy_now = policy;
    endtask

    task test_mode_change();
      int ops = arg("OPS", 300);
      bit [31:0] status;
      bit slverr;
      begin_maint();
      env.exact = 1;
      env.requester.rready_rate = 70;
      env.requester.bready_rate = 70;
      env.memory.arready_rate = 80;
      set_traffic(4, 20, 3, 1);
      random_masks(0);
      env.wait_cycles(16);

      for (int policy = 1; policy < 5; policy++) begin
        atc_req early;
        atc_req held[$];
        longint reopen;
        string what = $sformatf("change to policy %0d", policy);

        // Traffic under the old policy
        for (int i = 0; i < ops; i++)
        exact_random_op(traffic_classes[$urandom_range(traffic_classes.size()-1)]);

        // Refused without quiesce, and while quiesced with requests in the slice
        expect_refused(REG_CTRL, 32'(policy), {what, " without QUIESCE"});
        env.memory.fixed_latency = 1;
        env.memory.min_latency   = 400;
        for (int i = 0; i < 3; i++) begin
          atc_req req = make_read(
              random_id(), line_addr(fresh_set(), random_tag()), traffic_classes[0]
          );
          held.push_back(req);
          env.send(req);
        end
        env.wait_cycles(40);
        env.reg_write(REG_CTRL, CTRL_QUIESCE | 32'(policy_now));
        env.reg_read(REG_STATUS, status);
        if (status[STATUS_IDLE]) env.error($sformatf("%s: idle with three misses open", what));
        env.apb_write(REG_CTRL, CTRL_QUIESCE | 32'(policy), slverr);
        if (!slverr) env.error($sformatf("%s: accepted while requests were in the slice", what));
        expect_reg(REG_CTRL, CTRL_QUIESCE | 32'(policy_now), {what, " refused while busy"});
        wait_all(held);
        foreach (held[i])
        if (held[i].last_resp() != AXI_OKAY || held[i].rdata[0] != env.model.line(held[i].addr))
          env.error($sformatf("%s: %s wrong while quiesced", what, held[i].describe()));
        env.memory.fixed_latency = 0;
        env.memory.min_latency   = 20;

        // The accepted change, with a request waiting at the closed port
        env.reg_write(REG_CTRL, CTRL_QUIESCE | 32'(policy_now));
        wait_status(STATUS_IDLE, 1, 3000, {what, ", idle while quiesced"});
        closed = 1;
        env.apb_write(REG_CTRL, CTRL_QUIESCE | 32'(policy), slverr);
        if (slverr) env.error($sformatf("%s: refused while quiesced and idle", what));
        env.model.set_policy(policy);
        env.sb.set_policy(policy);
        early = make_read(random_id(), any_offset(line_addr(traffic_sets[0], traffic_tags[0])),
                          traffic_classes[1]);
        env.send(early);
        env.reg_read(REG_STATUS, status);
        if (!status[STATUS_STATE_RESET])
          env.error($sformatf("%s: STATUS %08h right after the change, no state reset", what, status
                    ));
        for (int i = 0; i < 5000 && status[STATUS_STATE_RESET]; i++)
        env.reg_read(REG_STATUS, status);
        if (status[STATUS_STATE_RESET]) env.error($sformatf("%s: state reset never ended", what));
        env.wait_cycles(20);
        if (early.accepted) env.error($sformatf("%s: request accepted while quiesced", what));
        closed = 0;
        env.reg_write(REG_CTRL, 32'(policy));
        reopen = env.cycle;
        policy_now = policy;
        expect_reg(REG_CTRL, 32'(policy), what);
        env.wait_done(early);
        if (early.accept_cycle + 2 < reopen)
          env.error($sformatf(
                    "%s: waiting request accepted in cycle %0d, port reopened in %0d",
                    what,
                    early.accept_cycle,
                    reopen
                    ));
        if (early.last_resp() != AXI_OKAY || early.rdata[0] != env.model.line(early.addr))
          env.error($sformatf("%s: %s returned wrong data", what, early.describe()));

        // Undefined policies stay refused
        env.reg_write(REG_CTRL, CTRL_QUIESCE | 32'(policy));
        wait_status(STATUS_IDLE, 1, 3000, what);
        expect_refused(REG_CTRL, CTRL_QUIESCE | 32'(5 + $urandom_range(2)), {what, ", undefined"});
        env.reg_write(REG_CTRL, 32'(policy));

        // Traffic under the new policy
        for (int i = 0; i < ops; i++)
        exact_random_op(traffic_classes[$urandom_range(traffic_classes.size()-1)]);
        env.note($sformatf(
                 "%s: %0d fetches, %0d write-backs so far",
                 what,
                 env.memory.fetches,
                 env.memory.write_backs
                 ));
      end
      if (closed_violations != 0)
        env.error($sformatf("%0d cycles with an address ready while quiesced", closed_violations));
      if (env.exact_mismatches != 0)
        env.error($sformatf("%0d lookups differed from the model", env.exact_mismatches));
      check_counters(1);
    endtask

    // ------------------------------------------------------------------
    // Quiesce under traffic

    task test_quiesce();
      int rounds = arg("ROUNDS", 3);
      bit [47:0] pool[$];
      begin_maint();
      set_traffic(6, 16, 4, 16);
      random_masks(0);
      foreach (traffic_sets[i])
        foreach (traffic_tags[k]) pool.push_back(line_addr(traffic_sets[i], traffic_tags[k]));
      env.requester.ar_rate = 70;
      env.requester.aw_rate = 80;
      env.requester.w_rate = 15;
      env.requester.rready_rate = 70;
      env.requester.bready_rate = 70;
      env.memory.arready_rate = 80;
      env.memory.wready_rate = 80;
      write_percent = 50;

      traffic_stop = 0;
      fork
        send_traffic(100000, 48, pool);
      join_none
      for (int round = 0; round < rounds; round++) begin
        atc_req inflight[$];
        int waiting_w = 0;
        longint quiet_from;
        longint w_before;
        int accepted_late = 0;
        int accepted_after = 0;
        int sent_before;
        bit [31:0] status;

        env.wait_cycles($urandom_range(1500, 600));
        env.reg_write(REG_CTRL, CTRL_QUIESCE);
        quiet_from = env.cycle + 1;
        env.wait_cycles(1);
        closed   = 1;
        w_before = w_while_closed;
        foreach (sent[i])
        if (sent[i].accepted && !sent[i].done) begin
          inflight.push_back(sent[i]);
          if (sent[i].is_write && sent[i].w_sent <= sent[i].len) waiting_w++;
        end

        // Accepted requests complete, the slice empties
        for (int i = 0; i < 20000; i++) begin
          bit all_done = 1;
          foreach (inflight[k]) if (!inflight[k].done) all_done = 0;
          if (all_done) break;
          env.wait_cycles(1);
        end
        foreach (inflight[k])
        if (!inflight[k].done)
          env.error(
              $sformatf(
              "round %0d: accepted %s never completed while quiesced", round, inflight[k].describe()
              ));
        wait_status(STATUS_IDLE, 1, 500, "quiesced slice");
        env.wait_cycles(200);
        env.reg_read(REG_STATUS, status);
        if (!status[STATUS_IDLE])
          env.error($sformatf("round %0d: IDLE fell while quiesced", round));
        if (env.requester.ar_current == null && env.requester.aw_current == null)
          env.error($sformatf("round %0d: no request waited at the closed port", round));
        foreach (sent[i])
        if (sent[i].accepted && sent[i].accept_cycle > quiet_from) accepted_late++;
        if (accepted_late != 0)
          env.error($sformatf(
                    "round %0d: %0d requests accepted while quiesced", round, accepted_late));
        env.note($sformatf(
                 "round %0d: %0d requests open at quiesce, %0d of them writes waiting for W, %0d W beats taken while quiesced",
                 round,
                 inflight.size(),
                 waiting_w,
                 w_while_closed - w_before
                 ));
        if (inflight.size() == 0) env.error($sformatf("round %0d: nothing open at quiesce", round));
        if (waiting_w != 0 && w_while_closed == w_before)
          env.error($sformatf("round %0d: no W beat taken while quiesced", round));

        // Reopen; traffic resumes
        closed = 0;
        sent_before = sent.size();
        env.reg_write(REG_CTRL, 0);
        env.wait_cycles(300);
        foreach (sent[i])
        if (sent[i].accepted && sent[i].accept_cycle > env.cycle - 300) accepted_after++;
        if (accepted_after == 0)
          env.error($sformatf("round %0d: no request accepted after QUIESCE cleared", round));
      end
      traffic_stop = 1;
      while (traffic_running) env.wait_cycles(1);
      env.drain();
      if (closed_violations != 0)
        env.error($sformatf("%0d cycles with an address ready while quiesced", closed_violations));
      wait_memory_quiet();
      wait_idle(500);
      read_back();
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // Counters in every mode

    task test_counters_random();
      int ops = arg("OPS", 1500);
      int order[$] = '{0, 1, 2, 3, 4};
      begin_maint();
      set_traffic(arg("SETS", 6), arg("TAGS", 28), 5, 16);
      random_masks(1);
      env.requester.ar_rate = 70;
      env.requester.aw_rate = 70;
      env.requester.rready_rate = 60;
      env.requester.bready_rate = 60;
      env.memory.arready_rate = 80;
      env.memory.wready_rate = 80;
      error_percent = 2;
      order.shuffle();
      foreach (order[m]) begin
        int policy = order[m];
        int cleared = 0;
        bit [31:0] value;
        longint hits = 0;
        longint misses = 0;
        longint bypasses = 0;
        longint evictions = 0;
        if (policy != policy_now) change_policy(policy, 0, $sformatf("policy %0d", policy));
        foreach (traffic_classes[i]) begin
          hits -= maint_sb.hit_count(traffic_classes[i]);
          misses -= maint_sb.miss_count(traffic_classes[i]);
          bypasses -= maint_sb.bypass_count(traffic_classes[i]);
          evictions -= maint_sb.evict_count(traffic_classes[i]);
        end
        random_traffic(ops, 40);
        finish_idle();
        foreach (traffic_classes[i]) begin
          hits += maint_sb.hit_count(traffic_classes[i]);
          misses += maint_sb.miss_count(traffic_classes[i]);
          bypasses += maint_sb.bypass_count(traffic_classes[i]);
          evictions += maint_sb.evict_count(traffic_classes[i]);
        end
        env.note($sformatf(
                 "policy %0d: hits %0d misses %0d bypasses %0d evictions %0d",
                 policy,
                 hits,
                 misses,
                 bypasses,
                 evictions
                 ));
        if (hits == 0 || misses == 0 || evictions == 0 || bypasses == 0)
          env.error($sformatf("policy %0d: some counter never moved", policy));

        // Any write clears a counter
        for (int c = 0; c < 16; c++)
        for (int k = 0; k < 4; k++)
        if ($urandom_range(2) == 0) begin
          env.reg_write(REG_COUNTERS + 12'(16 * c + 4 * k), $urandom);
          maint_sb.clear_count(c, k);
          env.reg_read(REG_COUNTERS + 12'(16 * c + 4 * k), value);
          if (value != 0)
            env.error(
                $sformatf(
                "counter %03h reads %0d after a write", REG_COUNTERS + 12'(16 * c + 4 * k), value));
          cleared++;
        end
        if (cleared == 0) env.error("no counter was cleared");
      end
      read_back();
      finish_idle();
    endtask

    // ------------------------------------------------------------------
    // Reset in the middle of a command and of a state reset

    task first_access_after_reset(string what);
      longint last_not_ready;
      longint first_ready;
      atc_req first;
      bit [47:0] line = any_offset(
          line_addr(traffic_sets[0], traffic_tags[$urandom_range(traffic_tags.size()-1)])
      );
      int cls = traffic_classes[0];
      env.exact = 1;
      if ($urandom_range(1)) first = make_read(random_id(), line, cls);
      else first = make_write(random_id(), line, cls, random_line(), partial_strobe());
      env.send(first);
      env.wait_ready(last_not_ready, first_ready);
      env.wait_done(first);
      if (!first.accepted || first.accept_cycle < last_not_ready)
        env.error($sformatf(
                  "%s: first %s accepted in cycle %0d, READY clear in cycle %0d",
                  what,
                  first.describe(),
                  first.accept_cycle,
                  last_not_ready
                  ));
      if (first.accepted && first.accept_cycle != (first.is_write ? first_awready : first_arready))
        env.error($sformatf(
                  "%s: first %s accepted in cycle %0d, its ready first high in cycle %0d",
                  what,
                  first.describe(),
                  first.accept_cycle,
                  first.is_write ? first_awready : first_arready
                  ));
      if (first.last_resp() != AXI_OKAY)
        env.error($sformatf("%s: first %s answered %0d", what, first.describe(), first.last_resp()
                  ));
      else if (!first.is_write && first.rdata[0] != env.model.line(line))
        env.error($sformatf(
                  "%s: first %s returned %0h, expected %0h",
                  what,
                  first.describe(),
                  first.rdata[0],
                  env.model.line(
                      line
                  )
                  ));
      env.note($sformatf(
               "%s: ready %0d cycles after reset, first %s accepted in cycle %0d",
               what,
               first_ready - env.release_cycle,
               first.is_write ? "write" : "read",
               first.accept_cycle
               ));

      // Registers are back at reset
      expect_reg(REG_CTRL, 0, {what, ", CTRL"});
      expect_reg(REG_MAINT_CMD, 0, {what, ", MAINT_CMD"});
      expect_reg(REG_IRQ_STATUS, 0, {what, ", IRQ_STATUS"});
      expect_reg(REG_STATUS, 32'h3, {what, ", STATUS"});
      policy_now = POLICY_LRU;
      env.reg_write(REG_IRQ_MASK, 1 << IRQ_MAINT_DONE);
    endtask

    task test_reset_mid_maint();
      int ops = arg("OPS", 200);
      int cls;
      bit [31:0] status;
      bit slverr;
      longint done_cycle;
      atc_req req;
      begin_maint();
      env.exact = 1;
      set_traffic(6, 20, 2, 1);
      cls = traffic_classes[0];

      for (int round = 0; round < 2; round++) begin
        string what = $sformatf("reset during a range command, round %0d", round);
        bit [47:0] first = line_addr(traffic_sets[0], traffic_tags[0]);
        for (int i = 0; i < ops; i++) exact_random_op(traffic_classes[$urandom_range(1)]);
        wait_memory_quiet();
        env.memory.b_stall = round == 0;
        program_range(first, 4 * sets);
        start_maint(MAINT_CLEAN_INVALIDATE, 1, what);
        env.wait_cycles($urandom_range(60, 10));
        env.reg_read(REG_STATUS, status);
        if (!status[STATUS_MAINT_BUSY])
          env.error($sformatf("%s: command not busy at the reset", what));
        range_op = 0;
        env.reset($urandom_range(12, 1));
        env.memory.b_stall = 0;
        first_access_after_reset(what);
        for (int i = 0; i < ops; i++) exact_random_op(traffic_classes[$urandom_range(1)]);

        // The engine still works
        wait_memory_quiet();
        program_range(first, 2 * sets);
        start_maint(MAINT_CLEAN, 1, {what, ", command after reset"});
        wait_maint({what, ", command after reset"}, 20000, done_cycle);
        void'(maint_model.maint_range(first[47:9], 2 * sets, MAINT_CLEAN));
        check_counters(1);
      end

      // Reset while a mode change sweeps the state
      for (int round = 0; round < 2; round++) begin
        int policy = 1 + $urandom_range(3);
        string what = $sformatf("reset during the state reset to policy %0d", policy);
        for (int i = 0; i < ops; i++) exact_random_op(traffic_classes[$urandom_range(1)]);
        env.reg_write(REG_CTRL, CTRL_QUIESCE);
        wait_status(STATUS_IDLE, 1, 3000, what);
        env.apb_write(REG_CTRL, CTRL_QUIESCE | 32'(policy), slverr);
        if (slverr) env.error($sformatf("%s: policy refused", what));
        env.reg_read(REG_STATUS, status);
        if (!status[STATUS_STATE_RESET])
          env.error($sformatf("%s: STATUS %08h, not in the state reset", what, status));
        env.wait_cycles($urandom_range(20));
        env.reset($urandom_range(12, 1));
        first_access_after_reset(what);
        for (int i = 0; i < ops; i++) exact_random_op(traffic_classes[$urandom_range(1)]);
        check_counters(1);
      end
      if (env.exact_mismatches != 0)
        env.error($sformatf("%0d lookups differed from the model", env.exact_mismatches));
    endtask
    // ------------------------------------------------------------------
    // Maintenance partition of the write-back buffer (design review row 15)

    // Completed lookups of a class that evicted a dirty line, in [from, to)
    function int dirty_evictions(int cls, longint from, longint to);
      int count = 0;
      foreach (env.trace_log[i]) begin
        trace_event_t row = env.trace_log[i];
        if (row.cycle < from || row.cycle >= to || row.cls != cls) continue;
        if ((row.op == TRACE_READ || row.op == TRACE_WRITE) && row.kind != LOOKUP_WAIT &&
            row.evict_dirty)
          count++;
      end
      return count;
    endfunction

    function int lines_written_back(bit [47:0] lines[$]);
      int count = 0;
      foreach (lines[i]) if (write_backs_of(lines[i]) != 0) count++;
      return count;
    endfunction

    // Full-line write misses to new lines, alternating between the classes.
    // Once their ways are full every write evicts a dirty line.
    task stream_dirty_victims(int streamers[2], int outstanding);
      int index = 0;
      stream_running = 1;
      while (!stream_stop) begin
        int cls = streamers[index%2];
        bit [47:0] line = fresh_line((index / 2) % sets);
        env.wait_outstanding_below(outstanding);
        void'(post_write(random_id(), line, cls, random_line(), '1));
        index++;
      end
      stream_running = 0;
    endtask

    // Classes 0 and another stream dirty evictions while a range clean
    // writes back a third class's dirty lines. Cleans only take the
    // WB_MAINT entries, so each streamer keeps its WB_CAP entries and its
    // evictions keep their pace. Maintenance takes at most one lookup slot
    // in eight, so each streamer must reach at least 7/8 of its eviction
    // count without the clean in a window of equal length.
    task test_maint_partition();
      int window = arg("WINDOW", 6000);
      int latency = arg("WB_LATENCY", 100);
      int streamers[2];
      int filler;
      bit [38:0] first_tag;
      bit [47:0] filler_lines[$];
      bit [511:0] filler_data[bit [47:0]];
      int alone[2];
      int with_clean[2];
      int cleaned_before;
      int cleaned_in_window;
      longint window_start;
      longint done_cycle;
      bit [31:0] status;

      begin_maint();
      expect_reg(REG_WB_CAP, WB_CAP_RESET, "WB_CAP after reset");
      expect_reg(REG_WB_MAINT, WB_MAINT_RESET, "WB_MAINT after reset");
      env.memory.fixed_latency = 1;
      env.memory.min_latency = latency;
      streamers[0] = 0;
      streamers[1] = $urandom_range(15, 1);
      filler = other_class(streamers[1]);
      while (filler == 0) filler = other_class(streamers[1]);
      env.set_way_mask(streamers[0], 16'h000F);
      env.set_way_mask(streamers[1], 16'h00F0);
      env.set_way_mask(filler, 16'hFF00);
      env.wait_cycles(16);

      // The filler's eight ways of every set hold dirty lines of
      // consecutive line addresses, which one range covers
      first_tag = random_tag() & ~39'h7;
      for (int tag = 0; tag < 8; tag++)
        for (int set = 0; set < sets; set++) begin
          bit [47:0] line = line_addr(set, first_tag + 39'(tag));
          filler_lines.push_back(line);
          used_line[line] = 1;
        end
      foreach (filler_lines[i]) begin
        bit [511:0] data = random_line();
        env.wait_outstanding_below(16);
        void'(post_write(random_id(), filler_lines[i], filler, data, '1));
        filler_data[filler_lines[i]] = data;
      end
      env.drain();

      // Streamers fill their own ways, then every write evicts
      stream_stop = 0;
      fork
        stream_dirty_victims(streamers, 32);
      join_none
      for (int i = 0; i < 400; i++) begin
        env.wait_cycles(100);
        if (dirty_evictions(
                streamers[0], 0, env.cycle
            ) > 100 && dirty_evictions(
                streamers[1], 0, env.cycle
            ) > 100)
          break;
      end
      env.progress();
      env.wait_cycles(1000);

      // Window without maintenance
      window_start = env.cycle;
      env.wait_cycles(window);
      foreach (alone[k]) alone[k] = dirty_evictions(streamers[k], window_start, env.cycle);

      // Window of equal length with the clean running throughout
      capture_lines = filler_lines;
      program_range(filler_lines[0], filler_lines.size());
      start_maint(MAINT_CLEAN, 1, "range clean beside dirty-victim streams");
      env.wait_cycles(200);
      cleaned_before = lines_written_back(filler_lines);
      window_start   = env.cycle;
      env.wait_cycles(window);
      foreach (with_clean[k])
        with_clean[k] = dirty_evictions(streamers[k], window_start, env.cycle);
      cleaned_in_window = lines_written_back(filler_lines) - cleaned_before;
      env.reg_read(REG_STATUS, status);
      if (!status[STATUS_MAINT_BUSY]) env.error("the clean ended inside the measuring window");

      // The clean completes while the streamers keep their entries busy.
      // Its WB_MAINT entries alone need lines * latency / WB_MAINT cycles,
      // and four times that is allowed.
      wait_maint("range clean beside dirty-victim streams",
                 4 * filler_lines.size() * latency / WB_MAINT_RESET + 20000, done_cycle);
      stream_stop = 1;
      while (stream_running) env.wait_cycles(1);
      env.drain();

      $display(
          "maint_partition: dirty evictions in %0d cycles, class %0d %0d alone and %0d with the clean, class %0d %0d alone and %0d with the clean (bound 7/8)",
          window, streamers[0], alone[0], with_clean[0], streamers[1], alone[1], with_clean[1]);
      $display(
          "maint_partition: the clean wrote back %0d lines in the window, %0d lines in all, done in cycle %0d",
          cleaned_in_window, lines_written_back(filler_lines), done_cycle);
      foreach (alone[k]) begin
        if (alone[k] < 100)
          env.error($sformatf("class %0d evicted only %0d dirty lines alone", streamers[k], alone[k]
                    ));
        if (8 * with_clean[k] < 7 * alone[k])
          env.error($sformatf(
                    "class %0d evicted %0d dirty lines beside the clean, %0d alone, bound 7/8",
                    streamers[k],
                    with_clean[k],
                    alone[k]
                    ));
      end
      if (cleaned_in_window < 20)
        env.error($sformatf("the clean wrote back only %0d lines in the window", cleaned_in_window
                  ));

      // Memory held every filler line when done was reported
      if (done_cycle >= 0) begin
        int wrong = 0;
        foreach (filler_lines[i])
        if (at_done(filler_lines[i], "partition clean") != filler_data[filler_lines[i]]) wrong++;
        if (wrong != 0) env.error($sformatf("%0d filler lines not in memory at done", wrong));
      end
      finish_idle();
    endtask
  endclass

endpackage
