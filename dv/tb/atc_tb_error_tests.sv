// Tests of poisoned lines: uncorrectable victims and failed write-backs

package atc_tb_error_pkg;
  import atc_ref_pkg::*;
  import atc_tb_pkg::*;
  import atc_tb_tests_pkg::*;
  import atc_tb_directed_pkg::*;
  import atc_tb_maint_pkg::*;
  import atc_tb_room_pkg::*;

  class atc_error_tests extends atc_room_tests;
    localparam bit [11:0] REG_POISON_LOST = 12'h054;
    localparam bit [11:0] REG_POISON_IDX = 12'h060;
    localparam bit [11:0] REG_POISON_ADDR_LO = 12'h064;
    localparam bit [11:0] REG_POISON_ADDR_HI = 12'h068;
    localparam bit [11:0] REG_POISON_CLEAR = 12'h06C;
    localparam int IRQ_POISON_LOST = 5;
    localparam int POISON_ENTRIES = 8;
    localparam int POISON_VALID_BIT = 31;
    localparam int ERR_VALID_BIT = 31;
    localparam bit [31:0] INJECT_DOUBLE = 32'h2;
    localparam bit [31:0] IRQ_ALL = 32'h3F;

    // Bounds for the downstream model, whose latency is at most 200 cycles
    localparam int WRITE_BACK_LIMIT = 2000;
    localparam int MAINT_LIMIT = 5000;

    function new(atc_env env);
      super.new(env);
    endfunction

    task run(string name);
      string base = name;
      foreach (name[i])
        if (name[i] == ".") begin
          base = name.substr(0, i - 1);
          break;
        end
      env.test_name = name;
      case (base)
        "poison_evict": test_poison_evict();
        "poison_wb_error": test_poison_wb_error();
        "poison_table_full": test_poison_table_full();
        "poison_clean": test_poison_clean();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------
    // Helpers

    // The model predicts nothing about poisoned lines, so these tests run
    // without the scoreboard and take every expected value from the rules
    task begin_error_test();
      env.keep_trace = 1;
      start(0);
      fork
        monitor_memory();
      join_none
      env.reg_write(REG_IRQ_MASK, 0);
      env.reg_write(REG_IRQ_STATUS, IRQ_ALL);
    endtask

    // Bits 0 and 1 of one data word, as a double injection flips them
    function bit [511:0] double_flip(int word);
      return 512'h3 << (64 * word);
    endfunction

    task inject_double(int word);
      env.reg_write(REG_ERR_INJECT, INJECT_DOUBLE | (32'(word) << 4));
    endtask

    task read_entry(int index, output bit valid, output bit [47:0] addr);
      bit [31:0] low;
      bit [31:0] high;
      env.reg_write(REG_POISON_IDX, 32'(index));
      env.reg_read(REG_POISON_ADDR_LO, low);
      env.reg_read(REG_POISON_ADDR_HI, high);
      valid = high[POISON_VALID_BIT];
      addr  = {high[15:0], low};
    endtask

    task expect_entry(int index, bit [47:0] line, string what);
      bit valid;
      bit [47:0] addr;
      read_entry(index, valid, addr);
      if (!valid || addr != line)
        env.error($sformatf(
                  "%s: poison entry %0d valid %0d line %012h, expected %012h",
                  what,
                  index,
                  valid,
                  addr,
                  line
                  ));
    endtask

    task expect_free(int index, string what);
      bit valid;
      bit [47:0] addr;
      read_entry(index, valid, addr);
      if (valid)
        env.error($sformatf("%s: poison entry %0d holds %012h, expected free", what, index, addr));
    endtask

    // The listed lines in entries 0 to count - 1 and nothing above
    task expect_table(bit [47:0] lines[$], string what);
      foreach (lines[i]) expect_entry(i, lines[i], what);
      for (int i = lines.size(); i < POISON_ENTRIES; i++) expect_free(i, what);
    endtask

    task clear_entry(int index);
      env.reg_write(REG_POISON_IDX, 32'(index));
      env.reg_write(REG_POISON_CLEAR, 1);
    endtask

    task expect_irq_bit(int index, bit value, string what);
      bit [31:0] status;
      env.reg_read(REG_IRQ_STATUS, status);
      if (status[index] != value)
        env.error($sformatf("%s: IRQ_STATUS %08h, bit %0d expected %0d", what, status, index, value
                  ));
    endtask

    // IRQ_STATUS bits named by mask, and ERR_ADDR_HI.VALID, written back
    // to 0 so that the next check sees only what follows
    task clear_errors(bit [31:0] mask = IRQ_ALL);
      env.reg_write(REG_IRQ_STATUS, mask);
      env.reg_write(REG_ERR_ADDR_HI, 32'h1 << ERR_VALID_BIT);
    endtask

    // With VALID 0 the slice bits of the kept line read 0
    task expect_err_addr(bit [47:0] line, bit valid, string what);
      bit [31:0] low;
      bit [31:0] high;
      bit [31:0] expected_low = line[31:0];
      bit [31:0] expected_high = {valid, 15'h0, line[47:32]};
      if (!valid) expected_low[8:6] = 0;
      env.reg_read(REG_ERR_ADDR_LO, low);
      env.reg_read(REG_ERR_ADDR_HI, high);
      if (low != expected_low || high != expected_high)
        env.error($sformatf(
                  "%s: ERR_ADDR_HI/LO %08h %08h, expected %08h %08h",
                  what,
                  high,
                  low,
                  expected_high,
                  expected_low
                  ));
    endtask

    // A fill that memory answered OKAY, of a poisoned line or not, sets no
    // FILL_ERR and leaves ERR_ADDR with VALID 0 on the line kept before
    task expect_fill_quiet(bit [47:0] kept, string what);
      expect_irq_bit(IRQ_FILL_ERR, 0, {what, ", FILL_ERR"});
      expect_err_addr(kept, 0, {what, ", ERR_ADDR"});
    endtask

    function int fetches_of(bit [47:0] line);
      return env.memory.fetch_count.exists(line) ? env.memory.fetch_count[line] : 0;
    endfunction

    // Waits until the line has been written back count times
    task wait_write_back(bit [47:0] line, int count, string what);
      int seen = write_backs_of(line);
      for (int i = 0; i < WRITE_BACK_LIMIT && seen < count; i++) begin
        env.wait_cycles(1);
        seen = write_backs_of(line);
      end
      if (seen < count)
        env.error($sformatf(
                  "%s: %012h written back %0d times, expected %0d", what, line, seen, count));
    endtask

    task wait_quiet_within(int limit, string what);
      for (int i = 0; i < limit && !env.memory.quiet(); i++) env.wait_cycles(1);
      if (!env.memory.quiet())
        env.error($sformatf("%s: memory still busy after %0d cycles", what, limit));
      env.wait_cycles(8);
    endtask

    task expect_memory(bit [47:0] line, bit [511:0] data, string what);
      if (memory_line(line) != data)
        env.error($sformatf("%s: memory holds %0h, expected %0h", what, memory_line(line), data));
    endtask

    // A dirty line evicted by a full write of another line of its set,
    // with the write-back's B in before it returns
    task evict_by(bit [47:0] line, bit [47:0] evictor, int cls, string what);
      int count_before = write_backs_of(line);
      write_expect(evictor, cls, random_line(), '1, AXI_OKAY, {what, ", evicting write"});
      wait_write_back(line, count_before + 1, what);
      wait_quiet_within(WRITE_BACK_LIMIT, what);
    endtask

    // ------------------------------------------------------------------
    // Tests

    // A dirty line with an uncorrectable word is evicted and stays
    // poisoned, in the buffer and in memory, until a full-line write
    task test_poison_evict();
      int cls;
      int other;
      int word;
      int set;
      int fetches;
      bit [47:0] line;
      bit [47:0] evictor;
      bit [47:0] third;
      bit [511:0] data;
      bit [511:0] fresh;
      bit [47:0] listed[$];
      bit [31:0] value;
      trace_event_t found[$];
      longint start_cycle;
      begin_error_test();
      cls = $urandom_range(15);
      other = other_class(cls);
      word = $urandom_range(7);
      set = fresh_set();
      line = fresh_line(set);
      evictor = fresh_line(set);
      third = fresh_line(set);
      env.set_way_mask(cls, some_ways(1));
      env.wait_cycles(12);
      expect_table(listed, "after reset");

      // Dirty line with a bad word
      env.reg_write(REG_ECC_UNCORR, 0);
      inject_double(word);
      data = random_line();
      write_expect(line, cls, data, '1, AXI_OKAY, "full write with a double-bit error");
      expect_reg(REG_ECC_UNCORR, 0, "ECC_UNCORR before the eviction");

      // Evict it while memory holds every B
      env.memory.b_stall = 1;
      write_expect(evictor, cls, random_line(), '1, AXI_OKAY, "write that evicts the bad line");
      wait_write_back(line, 1, "bad victim");
      env.wait_cycles(20);
      expect_memory(line, data ^ double_flip(word), "bad victim written back");
      listed.push_back(line);
      expect_table(listed, "after the eviction");
      expect_reg(REG_ECC_UNCORR, 1, "ECC_UNCORR after the victim read");
      expect_err_addr(line, 1, "after the victim read");
      clear_errors();

      // Reads copy the buffer entry and must fail
      fetches = fetches_of(line);
      start_cycle = env.cycle;
      read_expect(line, other, 0, AXI_SLVERR, "read while the write-back waits for B");
      read_expect(line, other_class(cls), 0, AXI_SLVERR, "second read while the B is held");
      read_expect(line, cls, 0, AXI_SLVERR, "read of the own class while the B is held");
      lookups_of(line, TRACE_READ, start_cycle, found);
      if (found.size() != 3)
        env.error($sformatf("%0d read lookups of the line, expected 3", found.size()));
      foreach (found[i])
        if (found[i].kind == LOOKUP_HIT)
          env.error($sformatf("read %0d of the evicted line hit", i));
      if (!env.memory.b_stall || env.memory.wb_outstanding == 0)
        env.error("the write-back got its B during the reads");
      if (fetches_of(line) != fetches)
        env.error("the line was fetched while its write-back had no B");
      expect_fill_quiet(line, "after the reads from the buffer");
      env.memory.b_stall = 0;
      wait_quiet_within(WRITE_BACK_LIMIT, "release of the held B");
      expect_irq_bit(IRQ_WB_ERR, 0, "write-backs answered OKAY");

      // From memory, every read fails
      fetches = fetches_of(line);
      read_expect(line, other, 0, AXI_SLVERR, "read fetched from memory");
      read_expect(line, cls, 0, AXI_SLVERR, "second read fetched from memory");
      fetches = fetches_of(line) - fetches;
      if (fetches < 2)
        env.error($sformatf("line fetched %0d times for two reads after the B, expected 2", fetches
                  ));
      write_expect(line, other, random_line(), partial_strobe(), AXI_SLVERR,
                   "partial write of the listed line");
      read_expect(line, other, 0, AXI_SLVERR, "read after the refused partial write");
      expect_table(listed, "after reads and a partial write");
      expect_fill_quiet(line, "after the fills from memory");
      expect_reg(REG_ECC_UNCORR, 1, "ECC_UNCORR after the fills from memory");

      // A full-line write leaves good data and frees the entry
      fresh = random_line();
      write_expect(line, cls, fresh, '1, AXI_OKAY, "full write of the listed line");
      listed.delete();
      expect_table(listed, "after the full write");
      read_expect(line, other, fresh, AXI_OKAY, "read after the full write");
      evict_by(line, third, cls, "rewritten line");
      expect_memory(line, fresh, "rewritten line written back");
      read_expect(line, other, fresh, AXI_OKAY, "read of the rewritten line from memory");

      // Rewritten while the bad write-back still waits for its B
      set = fresh_set();
      line = fresh_line(set);
      evictor = fresh_line(set);
      third = fresh_line(set);
      inject_double(word);
      write_expect(line, cls, random_line(), '1, AXI_OKAY, "second line with a double-bit error");
      env.memory.b_stall = 1;
      write_expect(evictor, cls, random_line(), '1, AXI_OKAY, "write that evicts the second line");
      wait_write_back(line, 1, "second bad victim");
      env.wait_cycles(20);
      expect_err_addr(line, 1, "after the second victim read");
      listed.push_back(line);
      expect_table(listed, "after the second eviction");
      fresh = random_line();
      write_expect(line, cls, fresh, '1, AXI_OKAY, "full write while the bad write-back waits");
      listed.delete();
      expect_table(listed, "after the full write beside the held B");
      read_expect(line, other, fresh, AXI_OKAY, "read while the bad write-back waits");
      env.memory.b_stall = 0;
      wait_quiet_within(WRITE_BACK_LIMIT, "release of the second held B");
      read_expect(line, other, fresh, AXI_OKAY, "read after the bad write-back's B");
      evict_by(line, third, cls, "second rewritten line");
      expect_memory(line, fresh, "second rewritten line written back");
      read_expect(line, other, fresh, AXI_OKAY, "read of the second rewritten line from memory");
      env.reg_read(REG_POISON_LOST, value);
      if (value != 0) env.error($sformatf("POISON_LOST reads %0d", value));
    endtask

    // A write-back answered SLVERR poisons its line until software
    // clears the entry
    task test_poison_wb_error();
      int cls;
      int other;
      int set;
      int fetches;
      bit [47:0] line;
      bit [47:0] evictor;
      bit [511:0] stale;
      bit [511:0] data;
      bit [47:0] listed[$];
      bit [31:0] value;
      begin_error_test();
      cls = $urandom_range(15);
      other = other_class(cls);
      set = fresh_set();
      line = fresh_line(set);
      evictor = fresh_line(set);
      env.set_way_mask(cls, some_ways(1));
      env.wait_cycles(12);
      stale = memory_line(line);

      // Dirty line whose write-back fails
      data  = random_line();
      write_expect(line, cls, data, '1, AXI_OKAY, "full write of the line");
      env.memory.write_errors[line] = 1;
      evict_by(line, evictor, cls, "failing write-back");
      expect_memory(line, data, "failing write-back data");
      expect_irq_bit(IRQ_WB_ERR, 1, "write-back answered SLVERR");
      expect_err_addr(line, 1, "after the failed write-back");
      listed.push_back(line);
      expect_table(listed, "after the failed write-back");
      clear_errors();

      // Our memory model stores the beats before it answers. Put the old
      // line back, as a memory that dropped the write would hold it.
      env.mem_write(line, 0, stale[255:0], '1);
      env.mem_write(line, 1, stale[511:256], '1);

      // Listed: every read fails
      fetches = fetches_of(line);
      read_expect(line, cls, 0, AXI_SLVERR, "read of the listed line");
      read_expect(line, other, 0, AXI_SLVERR, "read of the listed line by another class");
      write_expect(line, other, random_line(), partial_strobe(), AXI_SLVERR,
                   "partial write of the listed line");
      read_expect(line, other, 0, AXI_SLVERR, "read after the refused partial write");
      if (fetches_of(line) == fetches) env.error("reads of the listed line fetched nothing");
      expect_table(listed, "after the reads");
      expect_fill_quiet(line, "after the fills of the listed line");

      // Memory fails the fill too, which sets FILL_ERR and keeps the line
      fetches = fetches_of(line);
      env.memory.fetch_errors[line] = 1;
      read_expect(line, cls, 0, AXI_SLVERR, "read whose fill memory answered SLVERR");
      if (fetches_of(line) != fetches + 1)
        env.error($sformatf(
                  "%0d fetches for the failing fill, expected 1", fetches_of(line) - fetches));
      expect_irq_bit(IRQ_FILL_ERR, 1, "poisoned fill answered SLVERR");
      expect_err_addr(line, 1, "poisoned fill answered SLVERR");
      expect_table(listed, "after the failing fill");
      read_expect(line, other, 0, AXI_SLVERR, "read after the failing fill");
      clear_errors();

      // The same with DECERR from memory
      fetches = fetches_of(line);
      env.memory.fetch_errors[line] = 1;
      env.memory.fetch_decerr[line] = 1;
      read_expect(line, other, 0, AXI_SLVERR, "read whose fill memory answered DECERR");
      env.memory.fetch_decerr.delete(line);
      if (fetches_of(line) != fetches + 1)
        env.error($sformatf(
                  "%0d fetches for the DECERR fill, expected 1", fetches_of(line) - fetches));
      expect_irq_bit(IRQ_FILL_ERR, 1, "poisoned fill answered DECERR");
      expect_err_addr(line, 1, "poisoned fill answered DECERR");
      expect_table(listed, "after the DECERR fill");
      clear_errors();

      // Cleared by software: memory's copy comes back
      clear_entry(0);
      env.reg_read(REG_POISON_CLEAR, value);
      if (value != 0) env.error($sformatf("POISON_CLEAR reads %08h", value));
      listed.delete();
      expect_table(listed, "after POISON_CLEAR");
      read_expect(line, other, stale, AXI_OKAY, "read after POISON_CLEAR");
      read_expect(line, cls, stale, AXI_OKAY, "second read after POISON_CLEAR");
      expect_fill_quiet(line, "after the fills following POISON_CLEAR");
    endtask

    // Eight entries, a line that is reported twice, overflow and reuse of
    // a cleared entry
    task test_poison_table_full();
      int cls;
      bit [47:0] lines[12];
      bit [511:0] written[12];
      bit [47:0] listed[$];
      bit [31:0] value;
      begin_error_test();
      cls = $urandom_range(15);
      env.set_way_mask(cls, some_ways(1));
      env.reg_write(REG_POISON_LOST, 0);
      env.wait_cycles(12);

      // Lines 0 and 7 carry a bad word and also get SLVERR on their
      // write-back, so each is reported twice
      for (int i = 0; i < 11; i++) begin
        int set = fresh_set();
        bit ecc = i == 0 || i == 7 || i == 9;
        bit wb_error = i != 9;
        string what = $sformatf("line %0d", i);
        bit [47:0] evictor;
        lines[i] = fresh_line(set);
        evictor = fresh_line(set);
        written[i] = random_line();
        if (ecc) inject_double($urandom_range(7));
        write_expect(lines[i], cls, written[i], '1, AXI_OKAY, {what, ", full write"});
        if (wb_error) env.memory.write_errors[lines[i]] = 1;
        evict_by(lines[i], evictor, cls, what);

        if (i < POISON_ENTRIES) begin
          listed.push_back(lines[i]);
          expect_table(listed, what);
          expect_reg(REG_POISON_LOST, 0, {what, ", POISON_LOST"});
          expect_irq_bit(IRQ_POISON_LOST, 0, what);
        end else if (i < 10) begin
          expect_table(listed, what);
          expect_reg(REG_POISON_LOST, i - 7, {what, ", POISON_LOST"});
          expect_irq_bit(IRQ_POISON_LOST, 1, what);
        end

        // A cleared entry in the middle is the lowest free one
        if (i == 9) begin
          clear_entry(3);
          expect_free(3, "entry 3 after POISON_CLEAR");
          read_expect(lines[3], cls, memory_line(lines[3]), AXI_OKAY, "cleared line 3");
        end
        if (i == 10) begin
          listed[3] = lines[10];
          expect_table(listed, "line 10 after entry 3 was cleared");
          expect_reg(REG_POISON_LOST, 2, "POISON_LOST after line 10");
        end
      end

      // Line 0's victim read was the first error, and VALID kept it. Clear
      // all but POISON_LOST, which the interrupt check below still needs.
      expect_err_addr(lines[0], 1, "after eleven evictions");
      clear_errors(IRQ_ALL & ~(32'h1 << IRQ_POISON_LOST));

      // Listed lines still fail
      read_expect(lines[0], cls, 0, AXI_SLVERR, "line 0 (entry 0)");
      read_expect(lines[7], other_class(cls), 0, AXI_SLVERR, "line 7 (entry 7)");
      read_expect(lines[10], cls, 0, AXI_SLVERR, "line 10 (entry 3)");
      expect_fill_quiet(lines[0], "after the fills of listed lines");

      // Interrupt and counter clear
      env.reg_write(REG_IRQ_MASK, 1 << IRQ_POISON_LOST);
      env.wait_cycles(4);
      if (env.vif.irq !== 1'b1) env.error("irq low with POISON_LOST set and unmasked");
      env.reg_write(REG_IRQ_STATUS, IRQ_ALL);
      env.wait_cycles(4);
      if (env.vif.irq !== 1'b0) env.error("irq high after clearing IRQ_STATUS");
      env.reg_write(REG_POISON_LOST, 7);
      expect_reg(REG_POISON_LOST, 0, "POISON_LOST after a write");
    endtask

    // A clean keeps the bad line valid, and it fails until a full-line
    // write replaces it
    task test_poison_clean();
      int cls;
      int other;
      int word;
      int set;
      int fetches;
      bit [47:0] line;
      bit [47:0] evictor;
      bit [511:0] data;
      bit [511:0] fresh;
      bit [63:0] strobe;
      bit done;
      bit valid;
      bit [47:0] addr;
      int listed_at;
      trace_event_t found[$];
      longint start_cycle;
      begin_error_test();
      cls = $urandom_range(15);
      other = other_class(cls);
      word = $urandom_range(7);
      set = fresh_set();
      line = fresh_line(set);
      evictor = fresh_line(set);
      env.set_way_mask(cls, some_ways(1));
      env.wait_cycles(12);

      inject_double(word);
      data = random_line();
      write_expect(line, cls, data, '1, AXI_OKAY, "full write with a double-bit error");

      // Clean without invalidate
      clean_range(line, 1);
      maint_idle_within(MAINT_LIMIT, done);
      if (!done) env.error("clean of the bad line did not finish");
      if (write_backs_of(line) != 1)
        env.error($sformatf("clean wrote the line back %0d times, expected 1", write_backs_of(line)
                  ));
      expect_memory(line, data ^ double_flip(word), "cleaned bad line");
      expect_err_addr(line, 1, "after the clean's read of the bad word");
      clear_errors();
      for (int i = 0; i < POISON_ENTRIES; i++) begin
        read_entry(i, valid, addr);
        if (valid) env.note($sformatf("after the clean, poison entry %0d holds %012h", i, addr));
      end

      // Still valid, and every read fails on the bad word
      env.reg_write(REG_ECC_UNCORR, 0);
      fetches = fetches_of(line);
      start_cycle = env.cycle;
      read_expect(line, cls, 0, AXI_SLVERR, "read of the cleaned bad line");
      read_expect(line, other, 0, AXI_SLVERR, "second read of the cleaned bad line");
      lookups_of(line, TRACE_READ, start_cycle, found);
      foreach (found[i])
        if (found[i].kind != LOOKUP_HIT)
          env.error($sformatf(
                    "read %0d of the cleaned line was kind %0d, expected a hit", i, found[i].kind));
      if (found.size() != 2) env.error($sformatf("%0d read lookups, expected 2", found.size()));
      if (fetches_of(line) != fetches) env.error("the cleaned line was fetched");
      expect_reg(REG_ECC_UNCORR, 2, "ECC_UNCORR after two reads");
      expect_irq_bit(IRQ_FILL_ERR, 0, "hits on the bad word");
      expect_err_addr(line, 1, "hits on the bad word");

      // A partial write into the bad word fails
      strobe = 64'hFF << (8 * word);
      strobe &= ~(64'h1 << (8 * word));
      write_expect(line, other, random_line(), strobe, AXI_SLVERR,
                   "partial write into the bad word");
      read_expect(line, cls, 0, AXI_SLVERR, "read after the partial write");

      // Full-line write replaces it
      fresh = random_line();
      write_expect(line, other, fresh, '1, AXI_OKAY, "full write of the cleaned line");
      read_expect(line, cls, fresh, AXI_OKAY, "read after the full write");
      for (int i = 0; i < POISON_ENTRIES; i++) begin
        read_entry(i, valid, addr);
        if (valid && addr == line) env.error($sformatf("entry %0d still lists the line", i));
      end
      evict_by(line, evictor, cls, "replaced line");
      expect_memory(line, fresh, "replaced line written back");
      read_expect(line, other, fresh, AXI_OKAY, "read of the replaced line from memory");

      // A clean whose write-back fails lists the line and leaves it valid.
      // Once evicted, its fill fails without FILL_ERR.
      set = fresh_set();
      line = fresh_line(set);
      evictor = fresh_line(set);
      clear_errors();
      write_expect(line, cls, random_line(), '1, AXI_OKAY, "full write of the line to clean");
      env.memory.write_errors[line] = 1;
      clean_range(line, 1);
      maint_idle_within(MAINT_LIMIT, done);
      if (!done) env.error("clean with a failing write-back did not finish");
      wait_quiet_within(WRITE_BACK_LIMIT, "clean with a failing write-back");
      expect_irq_bit(IRQ_WB_ERR, 1, "clean answered SLVERR");
      expect_err_addr(line, 1, "after the failed clean");
      listed_at = -1;
      for (int i = 0; i < POISON_ENTRIES; i++) begin
        read_entry(i, valid, addr);
        if (valid && addr == line && listed_at < 0) listed_at = i;
      end
      if (listed_at < 0) env.error("the line of the failed clean is not listed");
      clear_errors();
      write_expect(evictor, cls, random_line(), '1, AXI_OKAY, "write that evicts the cleaned line");
      wait_quiet_within(WRITE_BACK_LIMIT, "eviction of the cleaned line");
      fetches = fetches_of(line);
      read_expect(line, other, 0, AXI_SLVERR, "read of the listed line after its eviction");
      if (fetches_of(line) == fetches) env.error("the listed line was not fetched");
      expect_fill_quiet(line, "after the fill of the line of the failed clean");
      if (listed_at >= 0) expect_entry(listed_at, line, "after the fill of the listed line");
    endtask
  endclass

endpackage
