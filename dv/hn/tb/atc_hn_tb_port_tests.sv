// Manager port room and init sweep tests of the home node

package atc_hn_tb_port_tests_pkg;
  import atc_hn_tb_pkg::*;
  import atc_hn_tb_tests_pkg::*;
  import atc_hn_tb_cex_tests_pkg::*;
  import atc_hn_tb_perr_tests_pkg::*;
  import atc_hn_tb_reg_tests_pkg::*;
  import atc_hn_tb_quota_tests_pkg::*;

  class atc_hn_port_tests extends atc_hn_quota_tests;
    // Room bits of the channel under test in the cycle before, and the
    // outcomes of the port idle rounds, reads then writes
    bit [15:0] room_before;
    int unsigned next_count[2];
    int unsigned idle_count[2];
    int unsigned pulse_count[2];
    int worst_wait[2];

    function new(atc_hn_env env);
      super.new(env);
    endfunction

    task run(string name);
      case (name)
        "hn_room_drop": test_room_drop();
        "hn_init_ready": test_init_ready(4);
        "hn_init_ready.full_size": test_init_ready(2);
        "hn_port_idle": test_port_idle();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // Drive one channel's room bits for the coming cycle and look at the
    // port in it. With ARREADY and AWREADY high every valid cycle is a new
    // presentation, whose bit must be high in this cycle and the one before.
    task port_cycle(bit write, bit [15:0] room, output bit valid, output int cls,
                    output bit [47:0] addr);
      string channel = write ? "AW" : "AR";
      @(negedge env.vif.clk);
      if (write) env.vif.m_axi_awroom = room;
      else env.vif.m_axi_arroom = room;
      #2;
      valid = write ? env.vif.m_axi_awvalid : env.vif.m_axi_arvalid;
      cls = write ? env.vif.m_axi_awuser : env.vif.m_axi_aruser;
      addr = write ? env.vif.m_axi_awaddr : env.vif.m_axi_araddr;
      if (!(write ? env.vif.m_axi_awready : env.vif.m_axi_arready))
        env.error($sformatf("%sREADY low, the test needs it high", channel));
      if (valid && !(room[cls] && room_before[cls]))
        env.error($sformatf("%s of class %0d for %h presented with its room bit %0b, and %0b in the cycle before",
                            channel, cls, addr, room[cls], room_before[cls]));
      room_before = room;
    endtask

    task hold_room(bit write, bit [15:0] room, int cycles);
      bit valid;
      int cls;
      bit [47:0] addr;
      repeat (cycles) port_cycle(write, room, valid, cls, addr);
    endtask

    function atc_hn_request line_access(bit write, int node, int cls);
      if (write) return env.nodes[node].write_unique(fresh(), cls, '1);
      return env.nodes[node].issue(REQ_READ_ONCE, fresh(), cls);
    endfunction

    // One round: accesses of classes c and d wait with every room bit low.
    // Both bits rise in cycle t, and c's falls in t+1 while d's stays high.
    // The port shows d's access in t+1, or nothing in t+1 and d's in t+2.
    // Then c's bit comes back, first in single-cycle pulses, which may choose
    // its access but must never present it.
    task idle_round(bit write, int round);
      string what = $sformatf("%s round %0d", write ? "write" : "read", round);
      int c = $urandom_range(HN_CLASSES - 1);
      int d = (c + 1 + $urandom_range(HN_CLASSES - 2)) % HN_CLASSES;
      int node = HN_CNODES + (2 * round) % HN_CNODES;
      atc_hn_request early[$];
      atc_hn_request access_c;
      atc_hn_request access_d;
      bit valid;
      int cls;
      bit [47:0] addr;
      int count;
      int waited;
      bit found;

      // Other accesses first, so that the port's choice starts elsewhere
      hold_room(write, '1, 1);
      count = $urandom_range(3);
      for (int i = 0; i < count; i++)
        early.push_back(line_access(write, HN_CNODES + (2 * round + 5 + i) % HN_CNODES,
                                    $urandom_range(HN_CLASSES - 1)));
      foreach (early[i]) wait_done_within(early[i], 2000, {what, ", access before the case"});

      // Both accesses wait at the port
      hold_room(write, '0, 1);
      if ($urandom_range(1)) begin
        access_c = line_access(write, node, c);
        hold_room(write, '0, $urandom_range(3));
        access_d = line_access(write, node + 1, d);
      end else begin
        access_d = line_access(write, node + 1, d);
        hold_room(write, '0, $urandom_range(3));
        access_c = line_access(write, node, c);
      end
      while (!access_c.accepted || !access_d.accepted) hold_room(write, '0, 1);
      hold_room(write, '0, 16 + $urandom_range(8));
      env.note($sformatf("%s: class %0d %h and class %0d %h wait", what, c, access_c.addr, d,
                         access_d.addr));

      // Cycle t
      port_cycle(write, mask(c, d), valid, cls, addr);

      // Cycle t+1, then t+2 if the port was idle
      port_cycle(write, mask(d), valid, cls, addr);
      if (valid) begin
        if (addr == access_d.addr) next_count[write]++;
        else env.error($sformatf("%s: class %0d presented for %h in t+1, expected class %0d for %h", what, cls,
                                 addr, d, access_d.addr));
      end else begin
        port_cycle(write, mask(d), valid, cls, addr);
        if (!valid) env.error($sformatf("%s: port idle in t+1 and t+2 with class %0d waiting and its bit high", what, d));
        else if (addr == access_d.addr) idle_count[write]++;
        else env.error($sformatf("%s: class %0d presented for %h in t+2, expected class %0d for %h", what, cls,
                                 addr, d, access_d.addr));
      end

      // Past a wrong outcome, d still has to go before c's part
      waited = 0;
      while (!(valid && addr == access_d.addr) && waited < 20) begin
        port_cycle(write, mask(d), valid, cls, addr);
        waited++;
      end
      if (!(valid && addr == access_d.addr))
        env.error($sformatf("%s: class %0d never presented with its bit high", what, d));

      // Single-cycle pulses of c's bit
      hold_room(write, '0, 1 + $urandom_range(2));
      count = $urandom_range(2);
      for (int i = 0; i < count; i++) begin
        hold_room(write, mask(c), 1);
        hold_room(write, '0, 1 + $urandom_range(2));
        pulse_count[write]++;
      end

      // c's bit steady from cycle u, and its access in u+1 at the earliest
      waited = 0;
      found = 0;
      while (!found && waited < 20) begin
        port_cycle(write, mask(c), valid, cls, addr);
        waited++;
        found = valid && addr == access_c.addr;
        if (valid && !found)
          env.error($sformatf("%s: class %0d presented for %h, only class %0d waits", what, cls, addr, c));
      end
      if (!found) env.error($sformatf("%s: class %0d not presented in 20 cycles of its bit high", what, c));
      else if (waited - 2 > worst_wait[write]) worst_wait[write] = waited - 2;

      hold_room(write, '1, 1);
      wait_done_within(access_c, 2000, {what, ", class c"});
      wait_done_within(access_d, 2000, {what, ", class d"});
    endtask

    task test_port_idle();
      int rounds = plusarg("ROUNDS", 40);
      start(0);
      env.mem.drive_room = 0;
      env.mem.ar_stall_pct = 0;
      env.mem.aw_stall_pct = 0;
      env.mem.w_stall_pct = 0;
      env.mem.latency_min = 4;
      env.mem.latency_max = 40;
      room_before = '1;

      for (int write = 0; write < 2; write++) begin
        for (int round = 0; round < rounds; round++)
          idle_round(write, round);
        hold_room(write, '1, 1);
        env.wait_quiet();
      end

      $display("FIGURE hn_port_idle reads: d presented in t+1 %0d, port idle in t+1 and d in t+2 %0d, c pulses %0d, c presented up to %0d cycles after its bit's second high cycle",
               next_count[0], idle_count[0], pulse_count[0], worst_wait[0]);
      $display("FIGURE hn_port_idle writes: d presented in t+1 %0d, port idle in t+1 and d in t+2 %0d, c pulses %0d, c presented up to %0d cycles after its bit's second high cycle",
               next_count[1], idle_count[1], pulse_count[1], worst_wait[1]);
      for (int write = 0; write < 2; write++)
        if (next_count[write] == 0 || idle_count[write] == 0)
          env.error($sformatf("%s: only one outcome of the fallen bit was seen, the case was not reached",
                              write ? "writes" : "reads"));
    endtask

    // Reads and writes of both classes on new lines: ReadUnique, ReadShared
    // and ReadOnce misses, WriteUnique, then WriteBacks of the lines stored
    // to and a ReadShared of a dirty line, whose data goes to the slice in
    // the reader's class
    task mixed_batch(int blocked, int other, int limit, string what);
      atc_hn_request t[$];
      bit [47:0] owned[$];
      bit [47:0] dirty_line = fresh();
      int write_backs = 0;
      for (int i = 0; i < 4; i++) begin
        owned.push_back(fresh());
        t.push_back(env.nodes[4 + i].issue(REQ_READ_UNIQUE, owned[i], blocked));
        t.push_back(env.nodes[8 + i].issue(REQ_READ_SHARED, fresh(), i % 2 ? blocked : other));
        t.push_back(env.nodes[16 + i].issue(REQ_READ_ONCE, fresh(), blocked));
        t.push_back(env.nodes[20 + i].write_unique(fresh(), blocked));
        t.push_back(env.nodes[24 + i].issue(REQ_READ_ONCE, fresh(), other));
        t.push_back(env.nodes[28 + i].write_unique(fresh(), other));
      end
      t.push_back(env.nodes[12].issue(REQ_READ_UNIQUE, dirty_line, other));
      foreach (t[i]) wait_done_within(t[i], limit, what);
      t.delete();

      foreach (owned[i]) begin
        atc_hn_node node = env.nodes[4 + i];
        if (node.state.exists(owned[i]) && node.state[owned[i]] == GRANT_M) begin
          t.push_back(node.evict(owned[i], blocked));
          write_backs++;
        end
      end
      if (write_backs == 0) env.error($sformatf("%s: no line left dirty to write back", what));
      t.push_back(env.nodes[13].issue(REQ_READ_SHARED, dirty_line, blocked));
      foreach (t[i]) wait_done_within(t[i], limit, what);
      env.wait_quiet();
    endtask

    task test_room_drop();
      int blocked = 13;
      int other = 2;
      int closed = plusarg("CLOSED", 1500);
      int bound = plusarg("BOUND", 300);
      int reads_before;
      int writes_before;
      int reads = 0;
      int writes = 0;
      int worst = 0;
      longint closed_at;
      atc_hn_request stuck[$];
      start(0);
      large_caches();
      env.mem.drive_room = 1;

      // Class 13's bits high for two cycles, then low for 3 to 8, with AR and
      // AW taken at once. Class 2 has room throughout.
      env.mem.ar_stall_pct = 0;
      env.mem.aw_stall_pct = 0;
      env.mem.set_room(blocked, ROOM_PULSE);
      reads_before = env.mem.ar_raised[blocked];
      writes_before = env.mem.aw_raised[blocked];
      for (int round = 0; round < 3; round++) mixed_batch(blocked, other, 2000, "room pulses");
      $display("hn_room_drop: %0d reads and %0d writes of class %0d presented in two-cycle room pulses",
               env.mem.ar_raised[blocked] - reads_before, env.mem.aw_raised[blocked] - writes_before,
               blocked);
      if (env.mem.ar_raised[blocked] - reads_before < 30 || env.mem.aw_raised[blocked] - writes_before < 12)
        env.error("too few accesses of the pulsed class to test the room rule");

      // Random traffic in three classes, the bits of classes 5 and 13 dropped
      // for single cycles, AR and AW stalled at random
      env.mem.ar_stall_pct = 20;
      env.mem.aw_stall_pct = 20;
      env.mem.room_drop_pct = 40;
      env.mem.set_room(5, ROOM_DROP);
      env.mem.set_room(blocked, ROOM_DROP);
      random_setup(plusarg("LINES", 48), 16, 6, plusarg("OPS", 25));
      foreach (env.nodes[n]) env.nodes[n].classes = '{other, 5, blocked};
      wait_ops_done();
      env.wait_quiet();
      env.mem.set_room(5, ROOM_HIGH);

      // Class 13 without room for a long stretch. Its requests wait inside
      // while class 2 goes on. The specification bounds the latency of one
      // request at a time only, so with eight class 2 requests in flight we
      // allow each one 300 cycles from its handshake to its completion, ten
      // times the unloaded read path with the slice's 20 cycles.
      env.mem.set_fixed(20);
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      env.mem.set_room(blocked, ROOM_LOW);
      closed_at = env.cycle;
      for (int i = 0; i < 4; i++) begin
        stuck.push_back(env.nodes[16 + i].issue(REQ_READ_ONCE, fresh(), blocked));
        stuck.push_back(env.nodes[20 + i].write_unique(fresh(), blocked));
      end
      stuck.push_back(env.nodes[4].issue(REQ_READ_SHARED, fresh(), blocked));
      stuck.push_back(env.nodes[5].issue(REQ_READ_UNIQUE, fresh(), blocked));
      env.wait_cycles(40);
      reads_before = env.mem.ar_raised[other];
      writes_before = env.mem.aw_raised[other];
      while (env.cycle < closed_at + closed) begin
        atc_hn_request t[$];
        for (int i = 0; i < 4; i++) begin
          t.push_back(env.nodes[8 + i].issue(i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, fresh(), other));
          t.push_back(env.nodes[24 + i].write_unique(fresh(), other));
        end
        foreach (t[i]) begin
          wait_done_within(t[i], 2 * bound, "class 2 request beside a class without room");
          if (!t[i].done) continue;
          if (t[i].done_cycle - t[i].accept_cycle > worst) worst = int'(t[i].done_cycle - t[i].accept_cycle);
          if (t[i].op == REQ_WRITE_UNIQUE) writes++;
          else reads++;
        end
      end
      $display("hn_room_drop: %0d reads and %0d writes of class %0d beside class %0d without room, worst %0d cycles",
               reads, writes, other, blocked, worst);
      if (worst > bound)
        env.error($sformatf("class %0d request took %0d cycles beside a class without room, bound %0d", other,
                            worst, bound));
      if (env.mem.ar_raised[other] - reads_before < reads || env.mem.aw_raised[other] - writes_before < writes)
        env.error($sformatf("class %0d presented %0d ARs and %0d AWs for %0d reads and %0d writes", other,
                            env.mem.ar_raised[other] - reads_before, env.mem.aw_raised[other] - writes_before,
                            reads, writes));
      foreach (stuck[i]) begin
        if (!stuck[i].accepted) env.error("class 13 request never taken on s_req");
        if (stuck[i].done) env.error("class 13 request completed without room at the slice");
      end

      // Room again in pulses: every waiting request completes
      env.mem.set_room(blocked, ROOM_PULSE);
      foreach (stuck[i]) wait_done_within(stuck[i], 1000, "class 13 request after its room returned");
      env.wait_quiet();
    endtask

    // Reset for the given number of cycles, release, and poll STATUS back to
    // back from the first cycle with rst_n high. READY only rises after a
    // reset, so a read that finds it clear proves it clear in the read's
    // setup cycle, whichever phase samples the register. The sweep clears
    // one set a cycle, so READY is also clear in the first 2**SET_W cycles.
    // The ports must stay closed in all those cycles. A request waits at
    // the port from reset on and must be taken in the first cycle it can.
    task reset_closed(int round, int length, bit [47:0] line, bit follow);
      atc_hn_request first;
      int cls = round % HN_CLASSES;
      int k = 0;
      int setup = -1;
      int last_clear = -1;
      int ready_read = -1;
      int first_open = -1;
      int first_ready = -1;
      int first_room = -1;
      int first_take = -1;
      int closed_until;
      string opened = "";

      @(negedge env.vif.clk);
      env.vif.rst_n = 1'b0;
      for (int i = 1; i < length; i++) begin
        string open;
        @(negedge env.vif.clk);
        if (i == 1) env.clear_all();
        #2;
        open = open_ports();
        if (env.vif.s_apb_pready) open = {open, " PREADY"};
        if (env.vif.irq) open = {open, " irq"};
        if (open != "") env.error($sformatf("round %0d: in reset cycle %0d:%s", round, i + 1, open));
      end
      @(negedge env.vif.clk);
      if (length == 1) env.clear_all();

      // Nothing left over from before the reset is presented
      env.vif.s_req_valid = 1'b0;
      env.vif.s_srsp_valid = 1'b0;
      env.vif.s_ack_valid = 1'b0;
      env.vif.m_axi_rvalid = 1'b0;
      env.vif.m_axi_bvalid = 1'b0;
      env.follow_room = follow;
      first = env.nodes[round % HN_CNODES].issue(REQ_READ_SHARED, line, cls);
      env.vif.rst_n = 1'b1;

      while (first_take < 0 || ready_read < 0) begin
        string open;
        if (ready_read >= 0) begin
          env.vif.s_apb_psel = 1'b0;
          env.vif.s_apb_penable = 1'b0;
        end else if (setup < 0 || k == setup + 2) begin
          env.vif.s_apb_psel = 1'b1;
          env.vif.s_apb_penable = 1'b0;
          env.vif.s_apb_pwrite = 1'b0;
          env.vif.s_apb_paddr = REG_STATUS;
          env.vif.s_apb_pwdata = '0;
          env.vif.s_apb_pstrb = 4'hF;
          env.vif.s_apb_pprot = 3'd0;
          setup = k;
        end else begin
          env.vif.s_apb_penable = 1'b1;
        end
        #2;
        open = open_ports();
        if (open != "" && first_open < 0) begin
          first_open = k;
          opened = open;
        end
        if (env.vif.s_req_ready && first_ready < 0) first_ready = k;
        if (env.vif.s_req_room[cls] && first_room < 0) first_room = k;
        if (env.vif.s_req_valid && env.vif.s_req_ready && first_take < 0) first_take = k;
        if (env.vif.s_apb_psel && env.vif.s_apb_penable) begin
          if (!env.vif.s_apb_pready || env.vif.s_apb_pslverr)
            env.error($sformatf("round %0d: STATUS read in cycle %0d: PREADY %0b PSLVERR %0b", round, k,
                                env.vif.s_apb_pready, env.vif.s_apb_pslverr));
          if (!env.vif.s_apb_prdata[STATUS_READY]) last_clear = setup;
          else if (ready_read < 0) begin
            ready_read = setup;
            env.initialized = 1;
          end
        end
        if (k > sets + 200) $fatal(1, "watchdog: round %0d: READY read %0d, request taken %0d", round,
                                   ready_read, first_take);
        @(negedge env.vif.clk);
        k++;
      end
      env.vif.s_apb_psel = 1'b0;
      env.vif.s_apb_penable = 1'b0;
      env.last_progress = env.cycle;

      closed_until = last_clear > sets - 1 ? last_clear : sets - 1;
      $display("hn_init_ready: round %0d, reset %0d cycles: READY read clear in cycle %0d, set in %0d, ports closed until %0d, first open %0d (%s), request taken in %0d",
               round, length, last_clear, ready_read, closed_until, first_open, opened, first_take);
      if (first_open >= 0 && first_open <= closed_until)
        env.error($sformatf("round %0d:%s open in cycle %0d after reset, READY still clear until cycle %0d",
                            round, opened, first_open, closed_until));
      if (ready_read > sets + 17)
        env.error($sformatf("round %0d: STATUS.READY first read set in cycle %0d, bound %0d", round,
                            ready_read, sets + 16));
      if (first_take > sets + 16)
        env.error($sformatf("round %0d: waiting request taken in cycle %0d, READY due by %0d", round,
                            first_take, sets + 16));
      if (follow ? first_take != first_room : first_take != first_ready)
        env.error($sformatf("round %0d: request taken in cycle %0d, s_req_ready first high in %0d, room in %0d",
                            round, first_take, first_ready, first_room));
      wait_done(first);
      env.follow_room = 0;
      expect_completion("first request after reset", first, CMP_COMPDATA, GRANT_E);
    endtask

    // Resets of several lengths, the first from power-up and the others in
    // random traffic
    task test_init_ready(int rounds);
      int lengths[4] = '{6, 3, 13, 4};
      int ops = plusarg("OPS", 40);
      bit [47:0] pool[$];
      env.model.set_exact(0);
      fork
        env.run();
      join_none
      for (int i = 0; i < plusarg("LINES", 64); i++) pool.push_back(fresh());
      env.snp_ready_pct = 70;
      env.cmp_ready_pct = 70;

      for (int round = 0; round < rounds; round++) begin
        if (round > 0) begin
          env.wait_cycles(300 + $urandom_range(300));
          if (env.quiet()) env.error("no traffic in flight at the reset, case not reached");
        end
        reset_closed(round, lengths[round % 4], pool[round], round % 2);
        traffic(pool, round == rounds - 1 ? ops : 100000);
      end
      wait_ops_done();
    endtask
  endclass
endpackage
