// Directed tests for snoop responses and CompAcks that no state expects

package atc_hn_tb_perr_tests_pkg;
  import atc_hn_tb_pkg::*;
  import atc_hn_tb_tests_pkg::*;
  import atc_hn_tb_cex_tests_pkg::*;

  localparam int ERR_SRSP_UNEXPECTED = 5;
  localparam int ERR_SRSP_DIRTY_TWICE = 6;
  localparam int ERR_SRSP_DIRTY_SHARED = 7;
  localparam int ERR_ACK_UNEXPECTED = 8;

  class atc_hn_perr_tests extends atc_hn_cex_tests;
    function new(atc_hn_env env);
      super.new(env);
    endfunction

    task run(string name);
      case (name)
        "hn_protocol_errors": test_protocol_errors();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    function bit [511:0] junk_line();
      bit [511:0] data;
      for (int i = 0; i < 16; i++) data[i*32+:32] = 32'hBAD0_0000 | i;
      return data;
    endfunction

    // Tracker snoop of a line once it has been sent
    task wait_snoop(bit [47:0] addr, output int id);
      longint stop = env.cycle + 500;
      id = -1;
      while (id < 0 && env.cycle < stop) begin
        foreach (env.snp_log[i]) if (env.snp_log[i].id < HN_TRACKERS && env.snp_log[i].addr == addr) id = env.snp_log[i].id;
        if (id < 0) env.wait_cycles(1);
      end
      if (id < 0) $fatal(1, "no snoop of %h", addr);
    endtask

    task wait_response(int node, int id);
      longint stop = env.cycle + 500;
      bit found = 0;
      while (!found && env.cycle < stop) begin
        foreach (env.srsp_log[i]) if (env.srsp_log[i].node == node && env.srsp_log[i].id == id) found = 1;
        if (!found) env.wait_cycles(1);
      end
      if (!found) $fatal(1, "node %0d never answered snoop %0d", node, id);
    endtask

    // Inject one message while the home node is quiet
    task quiet_response(int src, int id);
      env.model.expect_dropped(1);
      env.inject_response(src, id, '0, KEPT_I, 0, 0, '0);
      env.wait_quiet();
    endtask

    task quiet_ack(int home_id);
      env.model.expect_dropped(1);
      env.inject_ack(home_id);
      env.wait_quiet();
    endtask

    // A normal request afterwards completes
    task goes_on(string what);
      atc_hn_request t;
      request(6, REQ_READ_SHARED, fresh(), t);
      expect_step({"ReadShared after ", what}, t, SNP_NONE, 0, CMP_COMPDATA, GRANT_E, 1, 0);
    endtask

    function int first_responder(int id);
      foreach (env.srsp_log[i]) if (env.srsp_log[i].id == id && env.srsp_log[i].state != 0) return env.srsp_log[i].node;
      return -1;
    endfunction

    task test_protocol_errors();
      atc_hn_request t;
      atc_hn_request bad;
      bit [47:0] x;
      int id;
      int home_id;
      start(1);
      large_caches();
      env.snp_ready_pct = 100;

      // Response with no snoop outstanding: dropped, line 0
      quiet_response(2, 5);
      expect_error_log(ERR_SRSP_UNEXPECTED, 2, 5, '0, 1);
      quiet_response(9, 70);
      env.expect_reg(REG_ERR_COUNT, '1, 2, "ERR_COUNT after two unexpected responses");
      expect_error_log(ERR_SRSP_UNEXPECTED, 2, 5, '0, 2);
      clear_error_log();
      goes_on("a response with no snoop");

      // Response from a node that is not a target, while the owner holds its answer
      x = fresh();
      read_unique(1, x);
      env.clear_logs();
      env.hold_srsp_node[1] = 1;
      t = env.nodes[4].issue(REQ_READ_SHARED, x);
      wait_snoop(x, id);
      env.model.expect_dropped(1);
      env.inject_response(2, id, x, KEPT_I, 0, 0, '0);
      wait_response(2, id);
      env.wait_cycles(20);
      if (t.done) env.error("ReadShared completed on a response from a node it did not snoop");
      env.hold_srsp_node[1] = 0;
      step(t);
      expect_snoop("non-target response", x, SNP_SHARED, mask(1));
      expect_completion("non-target response", t, CMP_COMPDATA, GRANT_S);
      expect_error_log(ERR_SRSP_UNEXPECTED, 2, id, x, 1);
      clear_error_log();
      goes_on("a response from a non-target");

      // Duplicate from a target that has answered, while the other sharer has not
      x = fresh();
      read_shared(1, x);
      read_shared(2, x);
      env.clear_logs();
      env.hold_srsp_node[2] = 1;
      t = env.nodes[3].issue(REQ_READ_UNIQUE, x);
      wait_snoop(x, id);
      wait_response(1, id);
      env.model.expect_dropped(1);
      env.inject_response(1, id, x, KEPT_I, 0, 0, '0);
      env.wait_cycles(20);
      if (t.done) env.error("ReadUnique completed on a duplicate response");
      env.hold_srsp_node[2] = 0;
      step(t);
      expect_step("duplicate response", t, SNP_INVALIDATE, mask(1, 2), CMP_COMPDATA, GRANT_E, 1, 0);
      expect_error_log(ERR_SRSP_UNEXPECTED, 1, id, x, 1);
      clear_error_log();
      goes_on("a duplicate response");

      // Dirty data to a snoop of a Shared line counts as the answer and is discarded.
      // The requester's data check then fails if the forged line reaches it.
      x = fresh();
      read_shared(1, x);
      read_shared(2, x);
      env.nodes[1].dirty_answers = 1;
      env.nodes[1].forged_line = junk_line();
      env.model.expect_dropped(1);
      request(3, REQ_READ_UNIQUE, x, t);
      expect_step("dirty response to a Shared line", t, SNP_INVALIDATE, mask(1, 2), CMP_COMPDATA,
                  GRANT_E, 1, 0);
      id = env.snp_log.size() != 0 ? env.snp_log[0].id : -1;
      expect_error_log(ERR_SRSP_DIRTY_SHARED, 1, id, x, 1);
      clear_error_log();
      goes_on("a dirty response to a Shared line");

      // Two sharers answer dirty: both are logged and both lines discarded
      x = fresh();
      read_shared(1, x);
      read_shared(2, x);
      env.nodes[1].dirty_answers = 1;
      env.nodes[1].forged_line = junk_line();
      env.nodes[2].dirty_answers = 1;
      env.nodes[2].forged_line = ~junk_line();
      env.model.expect_dropped(2);
      request(3, REQ_READ_UNIQUE, x, t);
      expect_step("two dirty responses to a Shared line", t, SNP_INVALIDATE, mask(1, 2),
                  CMP_COMPDATA, GRANT_E, 1, 0);
      id = env.snp_log.size() != 0 ? env.snp_log[0].id : -1;
      expect_error_log(ERR_SRSP_DIRTY_SHARED, first_responder(id), id, x, 2);
      clear_error_log();
      goes_on("two dirty responses");

      // CompAck for a free entry
      quiet_ack(17);
      expect_error_log(ERR_ACK_UNEXPECTED, 0, 17, '0, 1);
      clear_error_log();

      // CompAck for the entry of an error completion
      request(3, REQ_UNDEFINED, fresh(), bad);
      home_id = env.cmp_log.size() != 0 ? env.cmp_log[0].id : 0;
      clear_error_log();
      quiet_ack(home_id);
      expect_error_log(ERR_ACK_UNEXPECTED, 0, home_id, '0, 1);
      clear_error_log();

      // A second CompAck right behind the real one
      x = fresh();
      env.park_acks = 1;
      env.clear_logs();
      t = env.nodes[5].issue(REQ_READ_SHARED, x);
      wait_done(t);
      home_id = env.cmp_log[0].id;
      env.park_acks = 0;
      env.model.expect_dropped(1);
      env.release_all_acks();
      env.inject_ack(home_id);
      env.wait_quiet();
      expect_completion("acknowledged twice", t, CMP_COMPDATA, GRANT_E);
      expect_error_log(ERR_ACK_UNEXPECTED, 0, home_id, '0, 1);
      clear_error_log();
      goes_on("unexpected CompAcks");
    endtask
  endclass
endpackage
