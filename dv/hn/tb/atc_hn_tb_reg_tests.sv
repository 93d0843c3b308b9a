// Register, counter, filter error, slice error and reset tests of the home node

package atc_hn_tb_reg_tests_pkg;
  import atc_hn_tb_pkg::*;
  import atc_hn_tb_tests_pkg::*;
  import atc_hn_tb_cex_tests_pkg::*;
  import atc_hn_tb_perr_tests_pkg::*;

  localparam bit [11:0] REG_TRK_QUOTA = 12'h100;
  localparam bit [11:0] REG_BIB_QUOTA = 12'h140;
  localparam bit [31:0] TRK_QUOTA_RESET = 32'h0000_4001;
  localparam bit [31:0] BIB_QUOTA_RESET = 32'h0000_1000;
  localparam bit [31:0] TRK_QUOTA_FIELDS = 32'h0000_7F7F;
  localparam bit [31:0] BIB_QUOTA_FIELDS = 32'h0000_1F1F;
  localparam bit [31:0] INJECT_FIELDS = 32'h0000_00F3;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_DECERR = 3;

  class atc_hn_reg_tests extends atc_hn_perr_tests;
    bit [31:0] trk_quota[HN_CLASSES];
    bit [31:0] bib_quota[HN_CLASSES];

    function new(atc_hn_env env);
      super.new(env);
    endfunction

    task run(string name);
      case (name)
        "hn_regs_quota": test_regs_quota();
        "hn_filter_inject.single": test_filter_inject(0);
        "hn_filter_inject.double": test_filter_inject(1);
        "hn_filter_inject.b2b_single": test_filter_inject_b2b(0);
        "hn_filter_inject.b2b_double": test_filter_inject_b2b(1);
        "hn_slice_errors_all": test_slice_errors_all();
        "hn_error_burst": test_error_burst();
        "hn_reset_busy": test_reset_busy();
        "hn_reset_first_cycle": test_reset_first_cycle();
        "hn_reset_short": test_reset_short();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // Register access helpers
    task access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strobe,
                output bit [31:0] rdata, output bit slverr);
      env.apb(write, addr, wdata, rdata, slverr, strobe);
    endtask

    task expect_write(bit [11:0] addr, bit [31:0] data, bit want_error, string what,
                      input bit [3:0] strobe = 4'hF);
      bit [31:0] unused;
      bit slverr;
      access(1, addr, data, strobe, unused, slverr);
      if (slverr != want_error)
        env.error($sformatf("%s: write %h to %h with PSTRB %h got PSLVERR %0b, expected %0b", what,
                            data, addr, strobe, slverr, want_error));
    endtask

    task expect_read(bit [11:0] addr, bit [31:0] mask, bit [31:0] want, bit want_error, string what);
      bit [31:0] data;
      bit slverr;
      access(0, addr, 0, 4'hF, data, slverr);
      if (slverr != want_error || (data & mask) != (want & mask))
        env.error($sformatf("%s: read of %h gave %h PSLVERR %0b, expected %h under %h PSLVERR %0b",
                            what, addr, data, slverr, want, mask, want_error));
    endtask

    // Every quota register against the shadow copy
    task check_quotas(string what);
      for (int c = 0; c < HN_CLASSES; c++) begin
        expect_read(REG_TRK_QUOTA + 12'(4 * c), TRK_QUOTA_FIELDS, trk_quota[c], 0,
                    $sformatf("%s, TRK_QUOTA[%0d]", what, c));
        expect_read(REG_BIB_QUOTA + 12'(4 * c), BIB_QUOTA_FIELDS, bib_quota[c], 0,
                    $sformatf("%s, BIB_QUOTA[%0d]", what, c));
      end
    endtask

    function bit [31:0] quota(int max, int reserve);
      return (32'(max) << 8) | 32'(reserve);
    endfunction

    function int other_reserves(bit bib, int c);
      int sum = 0;
      for (int k = 0; k < HN_CLASSES; k++)
        if (k != c) sum += bib ? int'(bib_quota[k][4:0]) : int'(trk_quota[k][6:0]);
      return sum;
    endfunction

    // A quota write, accepted or refused as the shadow's rules say
    task quota_write(bit bib, int c, int max, int reserve, string what);
      int limit = bib ? HN_BIB_ENTRIES : HN_TRACKERS;
      int sum = reserve + other_reserves(bib, c);
      bit refuse;
      bit [31:0] value = quota(max, reserve);
      refuse = max == 0 || max > limit || reserve > max || sum > limit - 1;
      expect_write((bib ? REG_BIB_QUOTA : REG_TRK_QUOTA) + 12'(4 * c), value, refuse, what);
      if (!refuse) begin
        if (bib) bib_quota[c] = value;
        else trk_quota[c] = value;
      end
    endtask

    // Directed requests of every opcode, one at a time
    task mixed_requests();
      atc_hn_request t;
      bit [47:0] x = fresh();
      bit [47:0] y = fresh();
      read_shared(1, x);
      read_shared(2, x);
      request(1, REQ_UPGRADE, x, t);
      request(17, REQ_READ_ONCE, x, t);
      request(18, REQ_WRITE_UNIQUE, x, t);
      read_unique(3, y);
      request(3, REQ_WRITE_BACK, y, t);
      read_shared(4, y);
      request(4, REQ_EVICT, y, t);
      request(5, REQ_UNDEFINED, y, t);
      clear_error_log();
    endtask

    task test_regs_quota();
      bit [31:0] data;
      bit slverr;
      bit [11:0] undefined[] = '{12'h008, 12'h028, 12'h03C, 12'h04C, 12'h07C, 12'h0B4, 12'h0FC,
                                 12'h180, 12'h200, 12'h800, 12'hFFC};
      bit [11:0] read_only[] = '{REG_ID, REG_CONFIG, REG_STATUS, REG_ERR_INFO, REG_ERR_ADDR_LO};
      bit [3:0] strobes[] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'hE, 4'h8};
      start(0);
      large_caches();

      // Reset values
      foreach (trk_quota[c]) begin
        trk_quota[c] = TRK_QUOTA_RESET;
        bib_quota[c] = BIB_QUOTA_RESET;
      end
      check_quotas("reset");
      expect_read(REG_FILTER_INJECT, '1, 0, 0, "FILTER_INJECT at reset");
      env.check_counters("after reset");

      // Accepted writes, up to the limits
      quota_write(0, 3, 4, 2, "TRK_QUOTA MAX 4 RESERVE 2");
      quota_write(0, 5, 64, 0, "TRK_QUOTA MAX 64 RESERVE 0");
      quota_write(0, 6, 1, 1, "TRK_QUOTA MAX 1 RESERVE 1");
      quota_write(0, 0, 64, 63 - other_reserves(0, 0), "TRK_QUOTA reserves summing to 63");
      quota_write(1, 2, 16, 15, "BIB_QUOTA MAX 16 RESERVE 15");
      quota_write(1, 9, 1, 0, "BIB_QUOTA MAX 1");
      check_quotas("accepted writes");

      // Refused writes change nothing
      quota_write(0, 4, 0, 0, "TRK_QUOTA MAX 0");
      quota_write(0, 4, 65, 1, "TRK_QUOTA MAX 65");
      quota_write(0, 4, 127, 1, "TRK_QUOTA MAX 127");
      quota_write(0, 4, 4, 5, "TRK_QUOTA RESERVE above MAX");
      quota_write(0, 4, 8, 2, "TRK_QUOTA reserves summing to 64");
      quota_write(0, 0, 64, 64, "TRK_QUOTA RESERVE 64");
      quota_write(1, 4, 0, 0, "BIB_QUOTA MAX 0");
      quota_write(1, 4, 17, 0, "BIB_QUOTA MAX 17");
      quota_write(1, 4, 31, 0, "BIB_QUOTA MAX 31");
      quota_write(1, 9, 1, 2, "BIB_QUOTA RESERVE above MAX");
      quota_write(1, 4, 8, 1, "BIB_QUOTA reserves summing to 16");
      check_quotas("refused writes");

      // Lowering one reserve makes room for another
      quota_write(1, 2, 16, 14, "BIB_QUOTA RESERVE 14");
      quota_write(1, 4, 8, 1, "BIB_QUOTA reserves summing to 15");
      quota_write(0, 0, 64, 1, "TRK_QUOTA RESERVE back to 1");
      quota_write(0, 4, 8, 2, "TRK_QUOTA RESERVE 2 once room was made");
      check_quotas("reserves moved");

      // Strobes other than all ones: PSLVERR and no write
      foreach (strobes[i]) begin
        expect_write(REG_TRK_QUOTA + 12'(4 * 7), quota(9, 3), 1, "TRK_QUOTA under partial strobes",
                     strobes[i]);
        expect_write(REG_BIB_QUOTA + 12'(4 * 7), quota(9, 3), 1, "BIB_QUOTA under partial strobes",
                     strobes[i]);
        expect_write(REG_IRQ_MASK, 32'h3, 1, "IRQ_MASK under partial strobes", strobes[i]);
        expect_write(REG_FILTER_INJECT, 32'h51, 1, "FILTER_INJECT under partial strobes", strobes[i]);
      end
      check_quotas("partial strobes");
      expect_read(REG_IRQ_MASK, '1, 0, 0, "IRQ_MASK after partial strobes");
      expect_read(REG_FILTER_INJECT, INJECT_FIELDS, 0, 0, "FILTER_INJECT after partial strobes");

      // Read-only and undefined addresses
      foreach (read_only[i]) begin
        bit [31:0] old_value;
        bit [31:0] new_value;
        access(0, read_only[i], 0, 4'hF, old_value, slverr);
        expect_write(read_only[i], ~old_value, 1, "write to a read-only register");
        access(0, read_only[i], 0, 4'hF, new_value, slverr);
        if (new_value != old_value)
          env.error($sformatf("read-only %h changed from %h to %h", read_only[i], old_value, new_value));
      end
      foreach (undefined[i]) begin
        expect_read(undefined[i], '1, 0, 1, "undefined address");
        expect_write(undefined[i], '1, 1, "undefined address");
        expect_read(undefined[i], '1, 0, 1, "undefined address after a write");
      end
      check_quotas("undefined addresses");
      expect_read(REG_IRQ_MASK, '1, 0, 0, "IRQ_MASK after undefined addresses");
      expect_read(REG_ERR_COUNT, '1, 0, 0, "ERR_COUNT after undefined addresses");

      // FILTER_INJECT holds what is written while no lookup uses it
      expect_write(REG_FILTER_INJECT, 32'hF0, 0, "FILTER_INJECT WAY 15");
      expect_read(REG_FILTER_INJECT, INJECT_FIELDS, 32'hF0, 0, "FILTER_INJECT WAY 15");
      expect_write(REG_FILTER_INJECT, 32'h51, 0, "FILTER_INJECT SINGLE WAY 5");
      expect_read(REG_FILTER_INJECT, INJECT_FIELDS, 32'h51, 0, "FILTER_INJECT SINGLE WAY 5");
      expect_write(REG_FILTER_INJECT, 32'h32, 0, "FILTER_INJECT DOUBLE WAY 3");
      expect_read(REG_FILTER_INJECT, INJECT_FIELDS, 32'h32, 0, "FILTER_INJECT DOUBLE WAY 3");
      expect_write(REG_FILTER_INJECT, 0, 0, "FILTER_INJECT disarmed");
      expect_read(REG_FILTER_INJECT, INJECT_FIELDS, 0, 0, "FILTER_INJECT disarmed");
      expect_write(REG_IRQ_MASK, 32'h3, 0, "IRQ_MASK");
      expect_read(REG_IRQ_MASK, 32'h3, 32'h3, 0, "IRQ_MASK");
      expect_write(REG_IRQ_MASK, 0, 0, "IRQ_MASK cleared");

      // Reset values again, lowering reserves before raising others
      for (int c = 0; c < HN_CLASSES; c++) quota_write(1, c, 16, 0, "BIB_QUOTA back to its reset value");
      for (int c = 0; c < HN_CLASSES; c++) quota_write(0, c, 64, 1, "TRK_QUOTA back to its reset value");
      check_quotas("reset values written back");
      foreach (trk_quota[c])
        if (trk_quota[c] != TRK_QUOTA_RESET || bib_quota[c] != BIB_QUOTA_RESET)
          env.error($sformatf("class %0d quotas not back at their reset values", c));

      // Counters count traffic, keep their value under partial strobes and clear on any write
      mixed_requests();
      env.check_counters("after directed traffic");
      access(0, REG_REQ, 0, 4'hF, data, slverr);
      if (data == 0) env.error("REQ[0] reads zero after ReadShared requests, case not reached");
      expect_write(REG_REQ, 0, 1, "REQ[0] under partial strobes", 4'h7);
      env.check_counters("after a refused counter write");
      env.clear_counters();
      env.check_counters("after clearing");

      // A request in the cycle of the clearing write counts after the clear
      stream_across_clear();

      // Saturation at 0xFFFFFFFF takes 2**32 events and is not reached here
    endtask

    // ReadOnce requests one a cycle while REQ[3] is cleared in their midst
    task stream_across_clear();
      atc_hn_request t[$];
      longint access_cycle = -1;
      int early = 0;
      int late = 0;
      bit same_cycle = 0;
      env.mem.set_fixed(40);
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      env.clear_logs();
      for (int i = 0; i < 32; i++) t.push_back(env.nodes[16 + i % 16].issue(REQ_READ_ONCE, fresh()));
      env.wait_cycles(10);
      fork
        begin
          bit [31:0] unused;
          bit slverr;
          @(negedge env.vif.clk);
          env.vif.s_apb_psel = 1'b1;
          env.vif.s_apb_penable = 1'b0;
          env.vif.s_apb_pwrite = 1'b1;
          env.vif.s_apb_paddr = REG_REQ + 12'(4 * REQ_READ_ONCE);
          env.vif.s_apb_pwdata = 32'hFFFF_FFFF;
          env.vif.s_apb_pstrb = 4'hF;
          @(negedge env.vif.clk);
          env.vif.s_apb_penable = 1'b1;
          #2;
          access_cycle = env.cycle;
          if (!env.vif.s_apb_pready || env.vif.s_apb_pslverr)
            env.error("clearing write to REQ[3] not taken at once");
          @(negedge env.vif.clk);
          env.vif.s_apb_psel = 1'b0;
          env.vif.s_apb_penable = 1'b0;
        end
      join
      foreach (t[i]) wait_done(t[i]);
      env.wait_quiet();
      foreach (env.req_log[i]) begin
        if (env.req_log[i].op != REQ_READ_ONCE) continue;
        if (env.req_log[i].cycle < access_cycle) early++;
        else begin
          late++;
          if (env.req_log[i].cycle == access_cycle) same_cycle = 1;
        end
      end
      if (early == 0 || late == 0 || !same_cycle)
        env.error($sformatf("clear of REQ[3] not met by a request in its cycle: %0d before, %0d after",
                            early, late));
      env.expect_reg(REG_REQ + 12'(4 * REQ_READ_ONCE), '1, late, "REQ[3] after a clear in mid-stream");

      // The lookups of the stream straddle the clear, so start the counters afresh
      env.clear_counters();
      env.mem.latency_min = 20;
      env.mem.latency_max = 200;
      mixed_requests();
    endtask

    // Filter ECC: an error planted in the row that an allocation writes,
    // found by the next lookup of that set
    task arm(bit double_bit, int way);
      bit [31:0] value = 32'(way) << 4;
      value[double_bit ? 1 : 0] = 1'b1;
      env.reg_write(REG_FILTER_INJECT, value);
      env.model.arm_injection(double_bit, way);
    endtask

    task expect_ecc(bit double_bit, int set, int way, string what);
      if (!double_bit) begin
        env.expect_reg(REG_ECC_CORR, '1, 32'(env.model.expected_ecc_corrected()), {what, ", ECC_CORR"});
        env.expect_reg(REG_IRQ_STATUS, 32'h3, 32'h2, {what, ", IRQ_STATUS"});
        env.expect_reg(REG_ERR_COUNT, '1, 0, {what, ", ERR_COUNT"});
        if (!env.vif.irq) env.error($sformatf("%s: irq low with ECC_CORR set and unmasked", what));
        env.reg_write(REG_IRQ_STATUS, 32'h2);
      end else begin
        expect_error_log(ERR_FILTER_UNCORR, 0, way, env.line_addr(39'(set)) & ~48'h1FF, 1);
        env.expect_reg(REG_ECC_UNCORR, '1, 32'(env.model.expected_ecc_uncorrectable()),
                       {what, ", ECC_UNCORR"});
        if (env.model.last_uncorrectable_set() != set || env.model.last_uncorrectable_way() != way)
          env.error($sformatf("%s: the model found set %0d way %0d", what,
                              env.model.last_uncorrectable_set(), env.model.last_uncorrectable_way()));
        if (!env.vif.irq) env.error($sformatf("%s: irq low with ERROR set and unmasked", what));
        clear_error_log();
      end
      env.wait_cycles(2);
      if (env.vif.irq) env.error($sformatf("%s: irq still high after clearing", what));
    endtask

    // Filter ECC through the forwarded rows. The requests come from one node
    // in one class, so they are presented and looked up in consecutive
    // cycles. The error goes into an invalid way, so no line loses its
    // coherence, and exactly one lookup finds it.
    task inject_b2b(bit double_bit, int set, bit two_behind, string what);
      atc_hn_request t[$];
      bit [31:0] value = 32'(15) << 4;
      value[double_bit ? 1 : 0] = 1'b1;
      env.reg_write(REG_FILTER_INJECT, value);
      t.push_back(env.nodes[0].issue(REQ_READ_SHARED, fresh(set), 0));

      // A ReadOnce that misses writes no row, so the lookup after it still
      // takes the injecting write's row from the forwarding registers
      if (two_behind) t.push_back(env.nodes[0].issue(REQ_READ_ONCE, fresh((set + 1) % sets), 0));
      t.push_back(env.nodes[0].issue(REQ_READ_SHARED, fresh(set), 0));
      t.push_back(env.nodes[0].issue(REQ_READ_SHARED, fresh(set), 0));
      foreach (t[i]) wait_done(t[i]);
      env.wait_quiet();

      env.expect_reg(REG_FILTER_INJECT, 32'h3, 0, {what, ", FILTER_INJECT after use"});
      if (!double_bit) begin
        env.expect_reg(REG_ECC_CORR, '1, 1, {what, ", ECC_CORR"});
        env.expect_reg(REG_ECC_UNCORR, '1, 0, {what, ", ECC_UNCORR"});
        env.expect_reg(REG_IRQ_STATUS, 32'h3, 32'h2, {what, ", IRQ_STATUS"});
        env.expect_reg(REG_ERR_COUNT, '1, 0, {what, ", ERR_COUNT"});
        env.reg_write(REG_IRQ_STATUS, 32'h2);
      end else begin
        env.expect_reg(REG_ECC_UNCORR, '1, 1, {what, ", ECC_UNCORR"});
        env.expect_reg(REG_ECC_CORR, '1, 0, {what, ", ECC_CORR"});
        expect_error_log(ERR_FILTER_UNCORR, 0, 15, env.line_addr(39'(set)) & ~48'h1FF, 1);
        clear_error_log();
      end

      // The model follows injected errors in its exact mode only, so the
      // counters start afresh for the end-of-test check
      env.clear_counters();
    endtask

    task test_filter_inject_b2b(bit double_bit);
      string what = double_bit ? "double error" : "single error";
      start(0);
      large_caches();
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;
      env.reg_write(REG_IRQ_MASK, 32'h3);
      inject_b2b(double_bit, 1, 1, {what, ", found two lookups behind"});
      inject_b2b(double_bit, 2, 0, {what, ", found right behind"});
    endtask

    task test_filter_inject(bit double_bit);
      atc_hn_request t;
      int set = 1;
      int way;
      bit [47:0] kept[3];
      bit [47:0] y;
      bit [47:0] lost;
      string what = double_bit ? "double" : "single";
      start(1);
      large_caches();
      env.reg_write(REG_IRQ_MASK, double_bit ? 32'h1 : 32'h2);

      // Three lines in the set, so the next allocation takes way 3
      foreach (kept[i]) begin
        kept[i] = fresh(set);
        read_shared(1 + i, kept[i]);
      end
      way = env.model.next_victim(set);
      if (way != 3) env.error($sformatf("model predicts way %0d for the fourth line of a set", way));
      arm(double_bit, way);
      y = fresh(set);
      read_shared(4, y);
      env.expect_reg(REG_FILTER_INJECT, 32'h3, 0, "FILTER_INJECT after the allocation used it");
      if (env.model.injection_armed()) env.error("the model did not plant the injected error");
      if (env.model.filter_way(y) != way) env.error($sformatf("%h allocated in way %0d, not %0d", y, env.model.filter_way(y), way));
      env.expect_reg(REG_ECC_CORR, '1, 0, "ECC_CORR before the set is looked up again");
      env.expect_reg(REG_ECC_UNCORR, '1, 0, "ECC_UNCORR before the set is looked up again");

      // Look the line up again
      if (!double_bit) begin
        request(5, REQ_READ_SHARED, y, t);
        expect_step("ReadShared after a corrected error", t, SNP_SHARED, mask(4), CMP_COMPDATA, GRANT_S, 0, 0);
      end else begin
        // The node drops its clean copy first, because the lost entry no longer protects it
        env.nodes[4].drop(y);
        request(5, REQ_READ_SHARED, y, t);
        expect_step("ReadShared of the lost line", t, SNP_NONE, 0, CMP_COMPDATA, GRANT_E, 1, 0);
        if (!env.model.last_line_lost(lost) || lost != y)
          env.error($sformatf("the model lost %h, expected %h", lost, y));
        if (env.model.filter_way(y) != way)
          env.error($sformatf("lost line reallocated in way %0d, expected the invalid way %0d",
                              env.model.filter_way(y), way));
      end
      expect_ecc(double_bit, set, way, {what, " error in a valid way"});

      // The row was written back corrected, so the next lookup finds nothing
      request(6, REQ_READ_SHARED, kept[0], t);
      expect_step("ReadShared of another line of the set", t, SNP_SHARED, mask(1), CMP_COMPDATA, GRANT_S, 0, 0);
      env.expect_reg(REG_ECC_CORR, '1, 32'(env.model.expected_ecc_corrected()), "ECC_CORR after a clean lookup");
      env.expect_reg(REG_ECC_UNCORR, '1, 32'(env.model.expected_ecc_uncorrectable()), "ECC_UNCORR after a clean lookup");
      env.expect_reg(REG_ERR_COUNT, '1, 0, "ERR_COUNT after a clean lookup");

      // An error in an invalid way: the lookup's outcome is unchanged
      set = 2;
      kept[0] = fresh(set);
      kept[1] = fresh(set);
      read_unique(1, kept[0]);
      read_shared(2, kept[1]);
      way = 9;
      if (env.model.way_is_valid(set, way)) env.error("way 9 of set 2 is valid, case not reached");
      arm(double_bit, way);
      read_shared(3, fresh(set));
      request(4, REQ_READ_SHARED, kept[0], t);
      expect_step("ReadShared with an error in an invalid way", t, SNP_SHARED, mask(1), CMP_COMPDATA,
                  GRANT_S, 0, 1);
      expect_ecc(double_bit, set, way, {what, " error in an invalid way"});
      if (double_bit && env.model.last_line_lost(lost)) env.error("model lost a line for an invalid way");

      // Injection into a way that is valid but not the one allocated
      set = 3;
      kept[0] = fresh(set);
      kept[1] = fresh(set);
      read_shared(1, kept[0]);
      read_shared(2, kept[1]);
      arm(double_bit, 0);
      read_shared(3, fresh(set));
      if (double_bit) env.nodes[1].drop(kept[0]);
      request(5, REQ_READ_SHARED, kept[0], t);
      if (double_bit)
        expect_step("ReadShared of a line lost by another allocation's row", t, SNP_NONE, 0, CMP_COMPDATA,
                    GRANT_E, 1, 0);
      else
        expect_step("ReadShared after a corrected error in way 0", t, SNP_SHARED, mask(1), CMP_COMPDATA,
                    GRANT_S, 0, 0);
      expect_ecc(double_bit, set, 0, {what, " error in another valid way"});
      env.reg_write(REG_IRQ_MASK, 0);
    endtask

    // Slice errors of every request type that makes an access
    task expect_failed(string what, atc_hn_request t, int opcode, bit want_error);
      int found = 0;
      foreach (env.cmp_log[i]) begin
        atc_hn_seen c = env.cmp_log[i];
        if (c.node != t.src || c.txn != t.txn) continue;
        found++;
        if (c.op != opcode || c.error != want_error || (want_error && c.state != GRANT_I))
          env.error($sformatf("%s: completion opcode %0d state %0d error %0d, expected opcode %0d%s",
                              what, c.op, c.state, c.error, opcode, want_error ? " state I with error" : " without error"));
      end
      if (found != 1) env.error($sformatf("%s: %0d completions, expected one", what, found));
    endtask

    function int access_slot(atc_hn_seen log[$], bit [47:0] addr);
      int slot = -1;
      int count = 0;
      foreach (log[i])
        if (log[i].addr == addr) begin
          slot = log[i].id;
          count++;
        end
      if (count != 1) env.error($sformatf("%0d slice accesses of %h, expected one", count, addr));
      return slot;
    endfunction

    task read_error_case(string what, int resp, atc_hn_request t, int opcode);
      expect_failed(what, t, opcode, 1);
      expect_error_log(ERR_SLICE_READ, 0, access_slot(env.ar_log, t.addr), t.addr, 1);
      foreach (env.r_log[i])
        if (env.r_log[i].op != resp) env.error($sformatf("%s: memory answered %0d", what, env.r_log[i].op));
      clear_error_log();
    endtask

    task write_error_case(string what, atc_hn_request t, bit [47:0] addr, int opcode, bit want_error,
                          bit bib);
      int slot = access_slot(env.aw_log, addr);
      if (t != null) expect_failed(what, t, opcode, want_error);
      if (bib && slot < HN_TRACKERS) env.error($sformatf("%s: slot %0d is not a BIB entry", what, slot));
      if (!bib && slot >= HN_TRACKERS) env.error($sformatf("%s: slot %0d is not a tracker entry", what, slot));
      expect_error_log(ERR_SLICE_WRITE, 0, slot, addr, 1);
      clear_error_log();
    endtask

    function bit dirty_somewhere(bit [47:0] addr);
      for (int n = 0; n < HN_CNODES; n++)
        if (env.nodes[n].state.exists(addr) && env.nodes[n].state[addr] == GRANT_M) return 1;
      return 0;
    endfunction

    task test_slice_errors_all();
      int responses[2] = '{RESP_SLVERR, RESP_DECERR};
      start(1);
      large_caches();
      env.mem.latency_min = 4;
      env.mem.latency_max = 24;
      foreach (responses[r]) begin
        int resp = responses[r];
        string name = resp == RESP_SLVERR ? "SLVERR" : "DECERR";
        atc_hn_request t;
        atc_hn_request held;
        bit [47:0] x;
        bit [47:0] lines[16];
        int way;
        env.mem.error_resp = 2'(resp);

        // Reads: CompData I with the error bit, no CompAck
        x = fresh(0);
        env.mem.read_error[x[47:6]] = 1;
        env.poison(x);
        request(0, REQ_READ_SHARED, x, t);
        read_error_case({"ReadShared, ", name}, resp, t, CMP_COMPDATA);

        x = fresh(0);
        env.mem.read_error[x[47:6]] = 1;
        env.poison(x);
        request(1, REQ_READ_UNIQUE, x, t);
        read_error_case({"ReadUnique, ", name}, resp, t, CMP_COMPDATA);

        x = fresh(0);
        env.mem.read_error[x[47:6]] = 1;
        env.poison(x);
        request(17, REQ_READ_ONCE, x, t);
        read_error_case({"ReadOnce, ", name}, resp, t, CMP_COMPDATA);

        // An Upgrade whose S copy was invalidated while it was held is treated as ReadUnique
        x = fresh(1);
        read_shared(2, x);
        read_shared(3, x);
        held_start(2, REQ_UPGRADE, x, held);
        request(16, REQ_WRITE_UNIQUE, x, t);
        if (!held.lost) env.error("Upgrade not invalidated while held, case not reached");
        env.mem.read_error[x[47:6]] = 1;
        env.poison(x);
        held_release(2, held);
        read_error_case({"Upgrade treated as ReadUnique, ", name}, resp, held, CMP_COMPDATA);

        // Writes: Comp with the error bit for WriteUnique and WriteBack
        x = fresh(1);
        env.mem.write_error[x[47:6]] = 1;
        request(18, REQ_WRITE_UNIQUE, x, t);
        write_error_case({"WriteUnique, ", name}, t, x, CMP_COMP, 1, 0);

        x = fresh(1);
        read_unique(4, x);
        env.mem.write_error[x[47:6]] = 1;
        request(4, REQ_WRITE_BACK, x, t);
        write_error_case({"WriteBack, ", name}, t, x, CMP_COMP, 1, 0);

        // WriteUnique merging an owner's dirty line
        x = fresh(2);
        read_unique(5, x);
        env.mem.write_error[x[47:6]] = 1;
        request(19, REQ_WRITE_UNIQUE, x, t);
        write_error_case({"WriteUnique with snooped dirty data, ", name}, t, x, CMP_COMP, 1, 0);

        // Dirty data of a ReadShared: the CompData has gone, the write is only logged
        x = fresh(2);
        read_unique(6, x);
        env.mem.write_error[x[47:6]] = 1;
        env.poison(x);
        request(7, REQ_READ_SHARED, x, t);
        expect_step({"ReadShared of a dirty line, ", name}, t, SNP_SHARED, mask(6), CMP_COMPDATA, GRANT_S, 0, 1);
        write_error_case({"ReadShared's write of dirty data, ", name}, t, x, CMP_COMPDATA, 0, 0);

        // A BIB write: the NRU victim of a full set is dirty
        fill_set(3, lines, '1);
        way = env.model.next_victim(3);
        x = env.model.line_in_way(3, way);
        if (!env.model.way_is_valid(3, way) || !dirty_somewhere(x)) begin
          env.error($sformatf("victim way %0d of set 3 holds no dirty line, case not reached", way));
        end else begin
          env.mem.write_error[x[47:6]] = 1;
          env.poison(x);
          request(8, REQ_READ_SHARED, fresh(3), t);
          expect_completion({"ReadShared evicting a dirty line, ", name}, t, CMP_COMPDATA, GRANT_E);
          write_error_case({"BIB write, ", name}, null, x, 0, 0, 1);
        end
        env.mem.read_error.delete();
        env.mem.write_error.delete();
      end

      // Lines without errors still work
      begin
        atc_hn_request t;
        request(9, REQ_READ_SHARED, fresh(), t);
        expect_step("ReadShared after slice errors", t, SNP_NONE, 0, CMP_COMPDATA, GRANT_E, 1, 0);
      end
    endtask

    // Every read and write answered SLVERR, Rs and Bs together for many cycles
    task test_error_burst();
      atc_hn_request t[$];
      int count = plusarg("ACCESSES", 24);
      int expected;
      int both = 0;
      int run_length = 0;
      longint first_cycle = -1;
      bit [31:0] info;
      bit [47:0] first_line[$];
      bit [31:0] allowed[$];
      bit found = 0;
      start(0);
      large_caches();
      env.mem.set_fixed(10);
      env.mem.fail_all = 1;
      env.mem.hold_r = 1;
      env.mem.hold_b = 1;
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;

      // Every access waits for the release, so Rs and Bs then come one a cycle each
      for (int i = 0; i < count; i++) begin
        t.push_back(env.nodes[16 + i % 16].issue(REQ_READ_ONCE, fresh()));
        t.push_back(env.nodes[16 + (i + 8) % 16].write_unique(fresh()));
      end
      while (env.ar_log.size() < count || env.mem.writes.size() < count) begin
        env.wait_cycles(1);
        if (env.cycle - env.last_progress > 2000) $fatal(1, "accesses never reached the memory");
      end
      env.wait_cycles(4);
      env.mem.hold_r = 0;
      env.mem.hold_b = 0;
      foreach (t[i]) wait_done(t[i]);
      env.wait_quiet();

      // The case: error Rs and Bs in the same cycles, more than four in a row
      expected = env.r_log.size() + env.b_log.size();
      foreach (env.r_log[i]) begin
        bit with_b = 0;
        foreach (env.b_log[k]) if (env.b_log[k].cycle == env.r_log[i].cycle) with_b = 1;
        if (with_b) begin
          run_length = i > 0 && env.r_log[i - 1].cycle == env.r_log[i].cycle - 1 ? run_length + 1 : 1;
          if (run_length > both) both = run_length;
        end else begin
          run_length = 0;
        end
      end
      if (both <= 4) env.error($sformatf("error Rs and Bs met in at most %0d cycles in a row, case not reached", both));
      foreach (env.r_log[i]) if (env.r_log[i].op != RESP_SLVERR) env.error("memory answered a read without error");
      foreach (env.b_log[i]) if (env.b_log[i].op != RESP_SLVERR) env.error("memory answered a write without error");
      if (env.r_log.size() != count || env.b_log.size() != count)
        env.error($sformatf("%0d Rs and %0d Bs for %0d reads and writes", env.r_log.size(), env.b_log.size(), count));
      foreach (env.cmp_log[i]) if (!env.cmp_log[i].error) env.error("completion without the error bit");

      // Every error counted, the first captured
      env.expect_reg(REG_ERR_COUNT, '1, expected, "ERR_COUNT after the burst");
      if (env.r_log.size() != 0) first_cycle = env.r_log[0].cycle;
      if (env.b_log.size() != 0 && (first_cycle < 0 || env.b_log[0].cycle < first_cycle))
        first_cycle = env.b_log[0].cycle;
      foreach (env.r_log[i])
        if (env.r_log[i].cycle == first_cycle) begin
          allowed.push_back({8'd0, 8'(env.r_log[i].addr), 12'd0, 4'(ERR_SLICE_READ)});
          first_line.push_back(slot_line(env.ar_log, int'(env.r_log[i].addr), env.r_log[i].cycle));
        end
      foreach (env.b_log[i])
        if (env.b_log[i].cycle == first_cycle) begin
          allowed.push_back({8'd0, 8'(env.b_log[i].id), 12'd0, 4'(ERR_SLICE_WRITE)});
          first_line.push_back(slot_line(env.aw_log, env.b_log[i].id, env.b_log[i].cycle));
        end
      env.reg_read(REG_ERR_INFO, info);
      foreach (allowed[i])
        if (info == (allowed[i] | 32'h8000_0000)) begin
          found = 1;
          env.expect_reg(REG_ERR_ADDR_LO, '1, {first_line[i][31:9], 9'd0}, "ERR_ADDR_LO of the first error");
          env.expect_reg(REG_ERR_ADDR_HI, 32'hFFFF, first_line[i][47:32], "ERR_ADDR_HI of the first error");
        end
      if (!found) env.error($sformatf("ERR_INFO %h is none of the errors of cycle %0d", info, first_cycle));
      clear_error_log();
      env.mem.fail_all = 0;
    endtask

    // Line of the last access with this slot before the given cycle
    function bit [47:0] slot_line(atc_hn_seen log[$], int slot, longint cycle);
      bit [47:0] line = '0;
      foreach (log[i]) if (log[i].id == slot && log[i].cycle < cycle) line = log[i].addr;
      return line;
    endfunction

    // Reset with every tracker entry busy behind a stalled slice
    task test_reset_busy();
      atc_hn_request t[$];
      int slots[int];
      longint closed = -1;
      start(0);
      large_caches();
      env.mem.hold_r = 1;
      env.snp_ready_pct = 100;
      env.cmp_ready_pct = 100;

      // ReadOnce from the sixteen non-caching nodes, one class each, so no reserve holds entries back
      for (int i = 0; i < HN_TRACKERS + 8; i++) t.push_back(env.nodes[16 + i % 16].issue(REQ_READ_ONCE, fresh()));
      while (closed < 0 || env.cycle - closed < 50) begin
        env.wait_cycles(1);
        if (env.vif.s_req_ready || env.req_cur == null) closed = -1;
        else if (closed < 0) closed = env.cycle;
        if (env.cycle - env.last_progress > 2000) $fatal(1, "tracker never filled");
      end
      foreach (env.ar_log[i]) slots[env.ar_log[i].id] = 1;
      if (slots.num() != HN_TRACKERS)
        env.error($sformatf("%0d tracker slots read the slice at the reset, expected all %0d", slots.num(), HN_TRACKERS));

      // Reset, then traffic on new and old lines alike
      env.vif.rst_n = 1'b0;
      env.wait_cycles(1);
      env.clear_all();
      env.mem.hold_r = 0;
      env.reset();
      random_setup(plusarg("LINES", 48), 16, 6, plusarg("OPS", 30));
      foreach (t[i]) env.nodes[0].pool.push_back(t[i].addr);
      foreach (env.nodes[n]) env.nodes[n].pool = env.nodes[0].pool;
      wait_ops_done();
    endtask

    // A request in the first cycle the port can take it, and an APB access
    // in the first cycle after reset
    task test_reset_first_cycle();
      start(1);
      large_caches();
      for (int round = 0; round < 3; round++) begin
        atc_hn_request t;
        bit [47:0] x = fresh();
        longint released;
        longint ready_cycle = -1;
        bit [31:0] rdata;
        bit slverr;
        bit ready;
        longint closed_until;

        env.vif.rst_n = 1'b0;
        env.wait_cycles(1);
        env.clear_all();
        env.wait_cycles(4 + round);
        t = env.nodes[round + 1].issue(REQ_READ_SHARED, x);

        // Release, with the APB setup phase in the same cycle
        @(negedge env.vif.clk);
        env.vif.rst_n = 1'b1;
        env.vif.s_apb_psel = 1'b1;
        env.vif.s_apb_penable = 1'b0;
        env.vif.s_apb_pwrite = round == 2;
        env.vif.s_apb_paddr = round == 0 ? REG_ID : round == 1 ? REG_STATUS : REG_IRQ_MASK;
        env.vif.s_apb_pwdata = 32'h3;
        env.vif.s_apb_pstrb = 4'hF;
        #2;
        released = env.cycle;
        fork
          while (ready_cycle < 0) begin
            @(negedge env.vif.clk);
            #2;
            if (env.vif.s_req_ready) ready_cycle = env.cycle;
          end
        join_none
        @(negedge env.vif.clk);
        env.vif.s_apb_penable = 1'b1;
        #1;
        ready = env.vif.s_apb_pready;
        rdata = env.vif.s_apb_prdata;
        slverr = env.vif.s_apb_pslverr;
        @(negedge env.vif.clk);
        env.vif.s_apb_psel = 1'b0;
        env.vif.s_apb_penable = 1'b0;
        if (!ready || slverr)
          env.error($sformatf("round %0d: APB access in the first cycle after reset: PREADY %0b PSLVERR %0b",
                              round, ready, slverr));
        else if (round == 0 && rdata != HN_ID_VALUE)
          env.error($sformatf("ID reads %h in the first cycle after reset", rdata));
        else if (round == 1 && rdata[STATUS_READY])
          env.error("STATUS.READY set in the second cycle after reset, before a sweep of every set");

        // READY within the bound, then the request goes in the first cycle the port is ready
        poll_ready(released, $sformatf("round %0d: ", round), closed_until);
        env.last_progress = env.cycle;
        wait_done(t);
        env.wait_quiet();
        if (ready_cycle < 0 || t.accept_cycle != ready_cycle)
          env.error($sformatf("round %0d: request accepted at %0d, s_req_ready first high at %0d", round,
                              t.accept_cycle, ready_cycle));
        if (ready_cycle - released > (1 << env.set_w) + 16)
          env.error($sformatf("round %0d: s_req_ready first high %0d cycles after reset", round,
                              ready_cycle - released));
        if (ready_cycle >= 0 && ready_cycle <= closed_until)
          env.error($sformatf("round %0d: s_req_ready high in cycle %0d after reset, READY clear until cycle %0d",
                              round, ready_cycle - released, closed_until - released));
        expect_completion("request in the first cycle after the sweep", t, CMP_COMPDATA, GRANT_E);
        if (round == 2) begin
          env.expect_reg(REG_IRQ_MASK, '1, 32'h3, "IRQ_MASK written in the first cycle after reset");
          env.reg_write(REG_IRQ_MASK, 0);
        end
        read_shared(round + 4, x);
        request(round + 1, REQ_UPGRADE, x, t);
      end
    endtask

    // Resets of one to four cycles in the middle of traffic, each taken right
    // after a request handshake so that lookups are in the pipeline
    task test_reset_short();
      int lengths[$] = '{1, 2, 3};
      bit [47:0] pool[$];
      start(0);
      random_setup(plusarg("LINES", 96), 16, 6, 1 << 30);
      pool = env.nodes[0].pool;
      repeat (plusarg("EXTRA", 3)) lengths.push_back($urandom_range(4, 1));

      foreach (lengths[round]) begin
        atc_hn_request first;
        longint released;
        longint opened = -1;
        longint ready_cycle = -1;
        longint closed_until;
        int low = lengths[round];

        env.wait_cycles($urandom_range(500, 200));
        while (env.last_req_cycle < env.cycle - 1) env.wait_cycles(1);
        if (env.quiet()) env.error("no traffic in flight at the reset, case not reached");

        // The env ignores this cycle's handshakes once rst_n is low, and
        // the request queued now is presented from the next cycle on
        env.vif.rst_n = 1'b0;
        #2;
        $display("hn_reset_short: round %0d, a %0d-cycle reset at cycle %0d", round, low, env.cycle);
        env.clear_all();
        first = env.nodes[round % HN_CNODES].issue(REQ_READ_SHARED, pool[round]);
        for (int i = 0; i < low; i++) begin
          string open;
          env.wait_cycles(1);
          open = open_ports();
          if (env.vif.s_apb_pready) open = {open, " PREADY"};
          if (env.vif.irq) open = {open, " irq"};
          if (open != "") env.error($sformatf("round %0d, cycle %0d of a %0d-cycle reset:%s", round, i + 1,
                                              low, open));
        end
        env.vif.rst_n = 1'b1;
        #2;
        released = env.cycle;
        if (env.req_cur != first) env.error($sformatf("round %0d: first request not at the port at release", round));

        fork
          while (ready_cycle < 0) begin
            @(posedge env.vif.clk);
            if (opened < 0 && open_ports() != "") opened = env.cycle;
            if (env.vif.s_req_ready) ready_cycle = env.cycle;
          end
        join_none
        poll_ready(released, $sformatf("round %0d, %0d-cycle reset: ", round, low), closed_until);
        env.last_progress = env.cycle;
        wait_done(first);
        if (opened >= 0 && opened <= closed_until)
          env.error($sformatf("round %0d: ports open in cycle %0d after reset, READY clear until cycle %0d", round,
                              opened - released, closed_until - released));
        if (first.accept_cycle != ready_cycle)
          env.error($sformatf("round %0d: first request accepted at %0d, s_req_ready first high at %0d", round,
                              first.accept_cycle, ready_cycle));
        expect_completion($sformatf("round %0d, first request after a %0d-cycle reset", round, low), first,
                          CMP_COMPDATA, GRANT_E);
        $display("hn_reset_short: round %0d, first request accepted %0d cycles after release", round,
                 first.accept_cycle - released);

        // Traffic again on the same lines, which now read as the slice's reset contents
        traffic(pool, 1 << 30);
      end
      traffic(pool, plusarg("OPS", 40));
      wait_ops_done();
    endtask
  endclass
endpackage
