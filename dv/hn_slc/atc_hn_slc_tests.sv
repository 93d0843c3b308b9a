// Tests of the home node in front of the slice

package atc_hn_slc_pkg;
  import atc_hn_tb_pkg::*;
  import atc_hn_tb_tests_pkg::*;

  localparam bit [31:0] SLICE_ID_VALUE = 32'h4154_4301;

  // Memory controller and APB port of the slice, and what the home node sent it
  class atc_hn_slc_link;
    virtual atc_slc_if vif;
    virtual atc_hn_if hn_vif;
    atc_hn_env env;
    atc_tb_pkg::atc_env slice;
    int set_w;

    bit seeded[bit [41:0]];
    int unsigned reads_of[16];
    int unsigned writes_of[16];

    // Figures read from the slice at the end
    longint unsigned hits;
    longint unsigned misses;
    longint unsigned evictions;

    function new(virtual atc_slc_if vif, virtual atc_hn_if hn_vif, atc_hn_env env, int set_w);
      this.vif = vif;
      this.hn_vif = hn_vif;
      this.env = env;
      this.set_w = set_w;
      slice = new(vif, set_w);
      slice.test_name = env.test_name;
      slice.verbose = env.verbose;
      env.mem.external = 1;
    endfunction

    // The home node's checks take a line never written to hold the initial
    // pattern of its own memory model. We write that pattern into the slice's
    // memory image on the first fetch or write-back of each line, which is
    // the same as starting the image with it.
    function void seed(bit [47:0] addr);
      bit [41:0] key = addr[47:6];
      bit [511:0] line;
      if (seeded.exists(key)) return;
      seeded[key] = 1;
      line = atc_hn_mem::initial_line(key);
      slice.model.mem_write({key, 6'd0}, 0, line[255:0], '1);
      slice.model.mem_write({key, 6'd0}, 1, line[511:256], '1);
    endfunction

    // Downstream models on the rising edge, as in the slice's own testbench
    task run();
      forever begin
        @(posedge vif.clk);
        slice.cycle++;
        if (!vif.rst_n) begin
          slice.memory.step_reset();
          slice.apb.drop_all();
          foreach (reads_of[c]) begin
            reads_of[c] = 0;
            writes_of[c] = 0;
          end
        end else begin
          if (vif.m_axi_arvalid && vif.m_axi_arready) seed(vif.m_axi_araddr);
          if (vif.m_axi_awvalid && vif.m_axi_awready) seed(vif.m_axi_awaddr);
          if (hn_vif.m_axi_arvalid && hn_vif.m_axi_arready) reads_of[hn_vif.m_axi_aruser]++;
          if (hn_vif.m_axi_awvalid && hn_vif.m_axi_awready) writes_of[hn_vif.m_axi_awuser]++;
          slice.memory.step();
          slice.apb.step();
        end
      end
    endtask

    task expect_reg(bit [11:0] addr, bit [31:0] mask, bit [31:0] want, string what);
      bit [31:0] value;
      slice.reg_read(addr, value);
      if ((value & mask) != (want & mask))
        env.error($sformatf("slice %s: register %h reads %h, expected %h under mask %h", what, addr,
                            value, want, mask));
    endtask

    // ID, CONFIG and READY of the slice once the home node is up
    task check_start();
      bit [31:0] status;
      longint stop = env.cycle + (longint'(1) << set_w) + 1000;
      expect_reg(atc_tb_pkg::REG_ID, '1, SLICE_ID_VALUE, "ID");
      expect_reg(atc_tb_pkg::REG_CONFIG, '1, 32'h0F1F_0F00 | 32'(set_w), "CONFIG");
      do begin
        slice.reg_read(atc_tb_pkg::REG_STATUS, status);
        if (env.cycle > stop) begin
          env.error("slice STATUS.READY never set");
          break;
        end
      end while (!status[atc_tb_pkg::STATUS_READY]);
    endtask

    // The slice drains its write-backs, then its counters must account for
    // every access of the home node and its error state must be clear
    task check_end();
      bit [31:0] value;
      longint stop = env.cycle + 20000;
      do begin
        slice.reg_read(atc_tb_pkg::REG_STATUS, value);
        if (env.cycle > stop) begin
          env.error($sformatf("slice STATUS %h, never IDLE after the traffic", value));
          break;
        end
      end while (!value[atc_tb_pkg::STATUS_IDLE] || !slice.memory.quiet());

      hits = 0;
      misses = 0;
      evictions = 0;
      for (int c = 0; c < 16; c++) begin
        bit [31:0] hit;
        bit [31:0] miss;
        bit [31:0] evict;
        bit [11:0] base = atc_tb_pkg::REG_COUNTERS + 12'(16 * c);
        slice.reg_read(base, hit);
        slice.reg_read(base + 12'h4, miss);
        slice.reg_read(base + 12'hC, evict);
        if (hit + miss != reads_of[c] + writes_of[c])
          env.error($sformatf("slice class %0d counts %0d hits and %0d misses for %0d reads and %0d writes",
                              c, hit, miss, reads_of[c], writes_of[c]));
        hits += hit;
        misses += miss;
        evictions += evict;
      end

      expect_reg(atc_tb_pkg::REG_IRQ_STATUS, '1, 0, "IRQ_STATUS at the end");
      expect_reg(atc_tb_pkg::REG_ECC_CORR, '1, 0, "ECC_CORR at the end");
      expect_reg(atc_tb_pkg::REG_ECC_UNCORR, '1, 0, "ECC_UNCORR at the end");
      expect_reg(atc_tb_pkg::REG_ERR_ADDR_HI, 32'h8000_0000, 0, "ERR_ADDR_HI.VALID at the end");
      if (slice.vif.irq) env.error("slice irq set at the end");
      if (slice.total_errors() != 0)
        env.error($sformatf("%0d errors on the slice's memory and APB ports", slice.total_errors()));
      $display("slice: %0d hits, %0d misses, %0d evictions, %0d fetches, %0d write-backs, %0d cycles",
               hits, misses, evictions, slice.memory.fetches, slice.memory.write_backs, env.cycle);
    endtask
  endclass

  class atc_hn_slc_tests extends atc_hn_tests;
    atc_hn_slc_link link;

    function new(atc_hn_env env, atc_hn_slc_link link);
      super.new(env);
      this.link = link;
    endfunction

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
        "hnslc_smoke": test_slice_smoke();
        "hnslc_random": test_slice_random();
        default: $fatal(1, "unknown test %s", name);
      endcase
      link.check_end();
      if (base == "hnslc_random") begin
        if (env.bib_snp_count == 0) env.error("no back-invalidation in the random traffic");
        if (link.evictions == 0) env.error("no slice eviction in the random traffic");
      end
      env.finish();
    endtask

    // Each line read once more by a non-caching node, which checks its value.
    // Exact mode takes one request at a time.
    task read_back(bit [47:0] lines[$], bit exact);
      atc_hn_request sent[$];
      foreach (lines[i]) begin
        sent.push_back(env.nodes[HN_CNODES + i % HN_CNODES].issue(REQ_READ_ONCE, lines[i]));
        if (exact) step(sent[$]);
      end
      foreach (sent[i]) wait_done(sent[i]);
      env.wait_quiet();
    endtask

    // The home node's smoke steps, each checked for its slice accesses
    task test_slice_smoke();
      bit [47:0] lines[$];
      test_smoke();
      link.check_start();
      foreach (env.history[a]) lines.push_back(a);
      read_back(lines, 1);
    endtask

    // Lines of four slice sets, so that both the filter and the slice evict
    task test_slice_random();
      int count = plusarg("LINES", 96);
      int ops = plusarg("OPS", 20);
      bit [47:0] pool[$];
      start(0);
      link.check_start();
      for (int i = 0; i < count; i++)
        pool.push_back(env.line_addr((39'(1 + i / 4) << link.set_w) | 39'(i % 4)));
      foreach (env.nodes[n]) begin
        atc_hn_node node = env.nodes[n];
        bit active = n < HN_CNODES || n - HN_CNODES < 6;
        node.pool = pool;
        node.ops_left = active ? ops : 0;
        node.issue_pct = 30;
        node.classes.delete();
        for (int c = 0; c < 3; c++) node.classes.push_back($urandom_range(15));
      end
      env.snp_ready_pct = 70;
      env.cmp_ready_pct = 70;
      wait_ops_done();
      env.wait_quiet();
      read_back(pool, 0);
    endtask
  endclass
endpackage
