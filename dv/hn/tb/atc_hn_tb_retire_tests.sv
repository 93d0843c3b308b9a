// Retire timing of the home node, seen on the room bit of a one-entry class

package atc_hn_tb_retire_tests_pkg;
  import atc_hn_tb_pkg::*;
  import atc_hn_tb_tests_pkg::*;
  import atc_hn_tb_cex_tests_pkg::*;
  import atc_hn_tb_perr_tests_pkg::*;
  import atc_hn_tb_reg_tests_pkg::*;
  import atc_hn_tb_quota_tests_pkg::*;
  import atc_hn_tb_port_tests_pkg::*;

  localparam int FOLLOW_NONE = 0;
  localparam int FOLLOW_WAITING = 1;
  localparam int FOLLOW_AT_RETIRE = 2;

  class atc_hn_retire_tests extends atc_hn_port_tests;
    // The measured class has a tracker MAX of 1, so its room bit is low
    // while its one transaction holds the entry
    int measured_cls;
    int other_cls;
    bit room_at[longint];
    int unsigned measured;

    // Expected retire of the last measurement, and the events that decide it
    longint due_cycle;
    string last_event;

    function new(atc_hn_env env);
      super.new(env);
      measured_cls = 6;
      other_cls = 9;
    endfunction

    task run(string name);
      case (name)
        "hn_retire_timing": test_retire_timing();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // One cycle on, read after the cycle's handshakes were sampled
    task tick();
      @(negedge env.vif.clk);
      #2;
      room_at[env.cycle] = env.vif.s_req_room[measured_cls];
      if (!env.vif.s_req_ready) env.error("s_req_ready low while a retire is measured");
    endtask

    function void count_event(longint at, string name);
      if (at > due_cycle) begin
        due_cycle = at;
        last_event = name;
      end else if (at == due_cycle) begin
        last_event = {last_event, " and ", name};
      end
    endfunction

    // The retire cycle by the rule: an R, a B or the completion counts from the
    // cycle after its handshake, the CompAck from the second cycle after it and
    // the last snoop response from the third, and the transaction retires in
    // the first cycle in which all have counted
    function longint expected_retire(int home_id, longint since);
      due_cycle = -1;
      last_event = "none";
      count_log(env.srsp_log, home_id, since, 3, "snoop response");
      foreach (env.r_log[i])
        if (env.r_log[i].addr == 48'(home_id) && env.r_log[i].cycle >= since)
          count_event(env.r_log[i].cycle + 1, "R");
      count_log(env.b_log, home_id, since, 1, "B");
      count_log(env.cmp_log, home_id, since, 1, "completion");
      count_log(env.ack_log, home_id, since, 2, "CompAck");
      return due_cycle;
    endfunction

    // Every handshake of a log with this home ID since a cycle counts after a delay
    function void count_log(ref atc_hn_seen log[$], input int home_id, input longint since, input int delay,
                            input string what);
      foreach (log[i]) if (log[i].id == home_id && log[i].cycle >= since) count_event(log[i].cycle + delay, what);
    endfunction

    function int home_id_of(atc_hn_request t);
      foreach (env.cmp_log[i]) if (env.cmp_log[i].node == t.src && env.cmp_log[i].txn == t.txn) return env.cmp_log[i].id;
      return -1;
    endfunction

    // First handshake of a log with this home ID, -1 if none
    function longint first_cycle(ref atc_hn_seen log[$], input int home_id);
      foreach (log[i]) if (log[i].id == home_id) return log[i].cycle;
      return -1;
    endfunction

    function longint cmp_cycle(int home_id);
      return first_cycle(env.cmp_log, home_id);
    endfunction

    function longint ack_cycle(int home_id);
      return first_cycle(env.ack_log, home_id);
    endfunction

    function longint b_cycle(int home_id);
      return first_cycle(env.b_log, home_id);
    endfunction

    // Requests issued after this go out in the next cycle, which tick records
    task start_measure();
      env.clear_logs();
      room_at.delete();
      tick();
    endtask

    // Cycles until the request is done, the last release has had its
    // handshake and the room bit is back up
    task settle(atc_hn_request t, longint released, string what);
      int count = 0;
      while (!(t.done && env.cycle > released + 1 && room_at.exists(env.cycle) && room_at[env.cycle])) begin
        tick();
        if (++count > 1000) begin
          env.error($sformatf("%s: room bit of class %0d not back within 1000 cycles", what, measured_cls));
          break;
        end
      end
    endtask

    // The room bit must be high in the request's handshake cycle, low from
    // the next cycle to the expected retire and high in the cycle after it
    function longint check_retire(string what, atc_hn_request t, output int home_id);
      longint rise = -1;
      longint retire;
      home_id = home_id_of(t);
      if (home_id < 0) begin
        env.error($sformatf("%s: no completion logged", what));
        return -1;
      end
      retire = expected_retire(home_id, t.accept_cycle);
      for (longint c = t.accept_cycle + 1; c <= env.cycle; c++)
        if (room_at.exists(c) && room_at[c]) begin
          rise = c;
          break;
        end
      measured++;
      $display("hn_retire_timing: %s: request %0d, home ID %0d, last to count %s, retire due %0d, room up in %0d (due %0d)",
               what, t.accept_cycle, home_id, last_event, retire, rise, retire + 1);
      if (!room_at.exists(t.accept_cycle) || !room_at[t.accept_cycle])
        env.error($sformatf("%s: request presented in cycle %0d without room", what, t.accept_cycle));
      if (rise != retire + 1)
        env.error($sformatf("%s: s_req_room[%0d] rose in cycle %0d, the retire rule gives %0d", what,
                            measured_cls, rise, retire + 1));
      return retire;
    endfunction

    // A. CompAck last, held for some cycles after the completion
    task case_compack(int round, int hold);
      string what = $sformatf("CompAck %0d cycles after the completion", hold + 1);
      atc_hn_request t;
      bit [47:0] x = fresh();
      longint released;
      longint retire;
      int home_id;
      int count = 0;
      if (round % 2) begin
        read_shared(2, x);
        read_shared(3, x);
        what = {"ReadUnique of a Shared line, ", what};
      end else begin
        what = {"ReadShared miss, ", what};
      end
      start_measure();
      env.park_acks = 1;
      t = env.nodes[1 + 4 * (round % 2)].issue(round % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, x, measured_cls);
      while (!t.done) begin
        tick();
        if (++count > 1000) $fatal(1, "%s: no completion within 1000 cycles", what);
      end
      repeat (hold) tick();
      if (!env.release_ack(x)) env.error($sformatf("%s: no CompAck parked", what));
      released = env.cycle;
      env.park_acks = 0;
      settle(t, released, what);
      retire = check_retire(what, t, home_id);
      if (ack_cycle(home_id) != cmp_cycle(home_id) + hold + 1 || retire != ack_cycle(home_id) + 2)
        env.error($sformatf("%s: case not reached, completion in %0d, CompAck in %0d, %s last", what,
                            cmp_cycle(home_id), ack_cycle(home_id), last_event));
      env.wait_quiet();
    endtask

    // B. No CompAck, the completion held at m_cmp by a low ready
    task case_no_ack(int round, int hold);
      string what = round % 2 ? "WriteUnique miss" : "ReadOnce miss";
      atc_hn_request t;
      bit [47:0] x = fresh();
      longint released;
      longint retire;
      longint valid_at;
      int home_id;
      int count = 0;
      what = hold < 0 ? {what, ", m_cmp_ready high"} : $sformatf("%s, m_cmp_ready low %0d cycles", what, hold + 1);
      start_measure();
      env.cmp_ready_pct = hold < 0 ? 100 : 0;
      if (round % 2) t = env.nodes[17].write_unique(x, measured_cls);
      else t = env.nodes[16].issue(REQ_READ_ONCE, x, measured_cls);
      while (!env.vif.m_cmp_valid) begin
        tick();
        if (++count > 1000) $fatal(1, "%s: no completion within 1000 cycles", what);
      end
      valid_at = env.cycle;
      repeat (hold < 0 ? 0 : hold) tick();
      env.cmp_ready_pct = 100;
      released = env.cycle;
      settle(t, released, what);
      retire = check_retire(what, t, home_id);
      if (cmp_cycle(home_id) != valid_at + hold + 1 || retire != cmp_cycle(home_id) + 1)
        env.error($sformatf("%s: case not reached, m_cmp_valid in %0d, handshake in %0d, %s last", what, valid_at,
                            cmp_cycle(home_id), last_event));
      env.wait_quiet();
    endtask

    // C. ReadShared of a line that another node holds in M. The CompData S
    // goes out before the slice write's B, which we release offset cycles
    // after the CompAck (before it when negative).
    task case_dirty(int offset, int follow);
      string what = $sformatf("ReadShared of an M line, B %0d cycles after the CompAck", offset);
      int owner = 4;
      int reader = 12;
      atc_hn_request t;
      atc_hn_request follower;
      bit [47:0] x = fresh();
      int home_id;
      int ack_at;
      int b_at;
      int last_release;
      longint released;
      longint retire;
      int count = 0;

      read_unique(owner, x);
      if (!env.nodes[owner].state.exists(x) || env.nodes[owner].state[x] != GRANT_M)
        env.error($sformatf("%s: owner does not hold the line in M", what));
      if (follow == FOLLOW_WAITING) what = {what, ", ReadOnce waiting on the line"};
      if (follow == FOLLOW_AT_RETIRE) what = {what, ", ReadShared presented at the retire"};
      start_measure();
      env.park_acks = 1;
      env.mem.hold_b = 1;
      t = env.nodes[reader].issue(REQ_READ_SHARED, x, measured_cls);

      // CompData S without the B, and the write due at the memory
      while (!(t.done && env.mem.writes.size() != 0 && env.mem.writes[0].due <= env.cycle)) begin
        tick();
        if (++count > 1000) $fatal(1, "%s: no CompData S before the B, or no slice write", what);
      end
      home_id = home_id_of(t);
      if (follow == FOLLOW_WAITING) follower = env.nodes[20].issue(REQ_READ_ONCE, x, other_cls);

      // CompAck and B released in the chosen order
      ack_at = offset < 0 ? -offset : 0;
      b_at = offset < 0 ? 0 : offset;
      last_release = ack_at > b_at ? ack_at : b_at;
      for (int k = 0; k <= last_release; k++) begin
        if (k == ack_at && !env.release_ack(x)) env.error($sformatf("%s: no CompAck parked", what));
        if (k == b_at) env.mem.hold_b = 0;
        if (k < last_release) tick();
      end
      released = env.cycle;
      env.park_acks = 0;

      // The ReadShared is presented in the retire cycle that the rule gives,
      // known once both handshakes are in
      count = 0;
      while (follow == FOLLOW_AT_RETIRE && follower == null && count++ < 100) begin
        tick();
        if (ack_cycle(home_id) >= 0 && b_cycle(home_id) >= 0) begin
          retire = expected_retire(home_id, t.accept_cycle);
          if (env.cycle == retire - 1) follower = env.nodes[3].issue(REQ_READ_SHARED, x, other_cls);
          else if (env.cycle >= retire) break;
        end
      end
      settle(t, released, what);

      if (ack_cycle(home_id) < 0 || b_cycle(home_id) < 0 || b_cycle(home_id) - ack_cycle(home_id) != offset)
        env.error($sformatf("%s: case not reached, CompAck in %0d and B in %0d", what, ack_cycle(home_id),
                            b_cycle(home_id)));
      retire = check_retire(what, t, home_id);
      expect_completion(what, t, CMP_COMPDATA, GRANT_S);
      expect_snoop(what, x, SNP_SHARED, mask(owner));

      // The line's next request is looked up only after the retire, so its
      // slice read comes after the retire cycle
      if (follow == FOLLOW_WAITING) begin
        longint ar;
        wait_done_within(follower, 1000, {what, ": waiting ReadOnce"});
        ar = first_ar(x, follower.accept_cycle);
        $display("hn_retire_timing: %s: ReadOnce taken in %0d, its AR in %0d, retire %0d", what,
                 follower.accept_cycle, ar, retire);
        if (follower.accept_cycle >= retire)
          env.error($sformatf("%s: case not reached, the ReadOnce came in cycle %0d, not before the retire", what,
                              follower.accept_cycle));
        if (ar <= retire)
          env.error($sformatf("%s: the waiting ReadOnce read the slice in cycle %0d, retire in %0d", what, ar,
                              retire));
      end

      // A ReadShared of the now Shared line presented in the retire cycle
      // meets the added read latency
      if (follow == FOLLOW_AT_RETIRE) begin
        int latency;
        if (follower == null) begin
          env.error($sformatf("%s: case not reached, the retire cycle passed before the ReadShared was sent", what));
        end else begin
          wait_done_within(follower, 1000, {what, ": ReadShared at the retire"});
          env.wait_cycles(2);
          latency = read_latency(follower);
          $display("hn_retire_timing: %s: ReadShared taken in %0d, added latency %0d", what, follower.accept_cycle,
                   latency);
          if (follower.accept_cycle != retire)
            env.error($sformatf("%s: case not reached, ReadShared taken in %0d, retire in %0d", what,
                                follower.accept_cycle, retire));
          if (latency < 0 || latency > 8)
            env.error($sformatf("%s: ReadShared presented in the retire cycle: added latency %0d, limit 8", what,
                                latency));
        end
      end
      env.wait_quiet();
    endtask

    task test_retire_timing();
      int holds[5] = '{0, 1, 2, 5, 12};
      int cmp_holds[5] = '{-1, 0, 1, 3, 8};
      int offsets[7] = '{0, 1, 2, 5, -1, -2, -5};
      start(0);
      large_caches();
      env.mem.set_fixed(6);
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      foreach (env.nodes[n]) begin
        env.nodes[n].snoop_delay_min = 1;
        env.nodes[n].snoop_delay_max = 6;
      end
      set_trk_quota(measured_cls, 1, 1);

      for (int round = 0; round < 2; round++)
        foreach (holds[i]) case_compack(round * 5 + i, holds[i]);
      for (int round = 0; round < 2; round++)
        foreach (cmp_holds[i]) case_no_ack(round * 5 + i, cmp_holds[i]);
      foreach (offsets[i])
        for (int follow = FOLLOW_NONE; follow <= FOLLOW_AT_RETIRE; follow++) case_dirty(offsets[i], follow);

      $display("hn_retire_timing: %0d retires measured, %0d back-invalidations", measured, env.bib_snp_count);
      if (measured != 41) env.error($sformatf("%0d retires measured, expected 41", measured));

      // An eviction beside a measurement would add a BIB write and snoop
      if (env.bib_snp_count != 0) env.error("the filter evicted a line during the test");
    endtask
  endclass
endpackage
