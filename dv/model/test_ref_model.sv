// Build and run: verilator --binary --timing -Idv/model dv/model/test_ref_model.sv --top-module test_ref_model
`include "atc_ref_pkg.sv"

module test_ref_model;
  import atc_ref_pkg::*;

  int failures = 0;

  task automatic check(bit condition, string message);
    if (!condition) begin
      failures++;
      $display("ERROR: %s", message);
    end
  endtask

  // Address of a line from its tag and set
  function automatic logic [47:0] line_addr(int set_w, int tag, int set, int slice = 0);
    logic [47:0] addr = 48'(tag) << (set_w + 9);
    return addr | (48'(set) << 9) | (48'(slice) << 6);
  endfunction

  function automatic logic [38:0] laddr_of(logic [47:0] addr);
    return addr[47:9];
  endfunction

  function automatic ref_lookup_t expect_lookup(int kind, int way, bit evict = 0,
                                                bit evict_dirty = 0, logic [38:0] victim = '0);
    ref_lookup_t value = '0;
    value.kind = 3'(kind);
    value.way = 4'(way);
    value.evict = evict;
    value.evict_dirty = evict_dirty;
    value.evict_laddr = victim;
    return value;
  endfunction

  task automatic same(atc_ref_model model, ref_lookup_t got, ref_lookup_t expected, string what);
    bit match = got.kind == expected.kind && got.evict == expected.evict;
    if (expected.kind != 3'(KIND_BYPASS)) match &= got.way == expected.way;
    if (expected.evict)
      match &= got.evict_dirty == expected.evict_dirty && got.evict_laddr == expected.evict_laddr;
    check(match, $sformatf(
          "%s: got %s, expected %s", what, model.lookup_string(got), model.lookup_string(expected)
          ));
  endtask

  // Plays the slice writing a victim back
  task automatic write_back(atc_ref_model model, logic [47:0] addr);
    logic [511:0] value = model.line(addr);
    model.mem_write({addr[47:6], 6'd0}, 0, value[255:0], '1);
    model.mem_write({addr[47:6], 6'd0}, 1, value[511:256], '1);
  endtask

  // LRU fill order, hits and eviction in one set
  task automatic test_one_set(int set_w, int set);
    atc_ref_model model = new(set_w);
    ref_lookup_t got;
    string where = $sformatf("SET_W %0d set %0d", set_w, set);

    for (int way = 0; way < 16; way++)
      check(model.get_state(set, way) == 4'(way), $sformatf("%s: reset rank of way %0d", where, way
            ));

    for (int line = 0; line < 16; line++) begin
      got = model.read(line_addr(set_w, line + 1, set), 0);
      same(model, got, expect_lookup(KIND_ALLOCATE, line), $sformatf("%s line %0d", where, line));
    end
    for (int way = 0; way < 16; way++)
      check(model.get_state(set, way) == 4'(15 - way), $sformatf(
            "%s: rank of way %0d after fill", where, way));

    // The 17th line replaces way 0, which holds the oldest line
    got = model.read(line_addr(set_w, 17, set), 0);
    same(model, got, expect_lookup(KIND_ALLOCATE, 0, 1, 0, laddr_of(line_addr(set_w, 1, set))), {
         where, " line 16"});
    check(model.get_state(set, 0) == 0 && model.get_state(set, 1) == 15 && model.get_state(set, 15
          ) == 1, {where, ": ranks after the 17th line"});

    // A hit in way 1 moves the victim to way 2, then to way 3
    got = model.read(line_addr(set_w, 2, set), 0);
    same(model, got, expect_lookup(KIND_HIT, 1), {where, " hit"});
    check(model.get_state(set, 1) == 0 && model.get_state(set, 0) == 1 && model.get_state(set, 2
          ) == 15, {where, ": ranks after the hit"});
    got = model.read(line_addr(set_w, 18, set), 0);
    same(model, got, expect_lookup(KIND_ALLOCATE, 2, 1, 0, laddr_of(line_addr(set_w, 3, set))), {
         where, " line 17"});
    got = model.read(line_addr(set_w, 19, set), 0);
    same(model, got, expect_lookup(KIND_ALLOCATE, 3, 1, 0, laddr_of(line_addr(set_w, 4, set))), {
         where, " line 18"});

    check(model.hit_count(0) == 1 && model.miss_count(0) == 19 && model.evict_count(0
          ) == 3 && model.bypass_count(0) == 0, {where, ": counters"});
    check(model.errors() == 0, {where, ": model errors"});
  endtask

  // A class limited to ways 4 to 7, with another class in the same set
  task automatic test_masked_class();
    atc_ref_model model = new(10);
    ref_lookup_t got;
    int set = 9;

    model.set_way_mask(3, 16'h00f0);
    for (int line = 0; line < 4; line++) begin
      got = model.read(line_addr(10, line + 1, set), 3);
      same(model, got, expect_lookup(KIND_ALLOCATE, 4 + line), $sformatf("masked line %0d", line));
    end

    got = model.read(line_addr(10, 10, set), 0);
    same(model, got, expect_lookup(KIND_ALLOCATE, 0), "full-mask class in a masked set");

    got = model.read(line_addr(10, 5, set), 3);
    same(model, got, expect_lookup(KIND_ALLOCATE, 4, 1, 0, laddr_of(line_addr(10, 1, set))),
         "masked victim");
    got = model.read(line_addr(10, 6, set), 3);
    same(model, got, expect_lookup(KIND_ALLOCATE, 5, 1, 0, laddr_of(line_addr(10, 2, set))),
         "masked second victim");

    got = model.read(line_addr(10, 3, set), 7);
    same(model, got, expect_lookup(KIND_HIT, 6), "hit by another class");
    got = model.read(line_addr(10, 7, set), 3);
    same(model, got, expect_lookup(KIND_ALLOCATE, 7, 1, 0, laddr_of(line_addr(10, 4, set))),
         "masked victim after a hit");

    check(model.miss_count(3) == 7 && model.evict_count(3) == 3 && model.hit_count(7
          ) == 1 && model.miss_count(0) == 1 && model.evict_count(0) == 0, "masked counters");
    check(model.errors() == 0, "masked: model errors");
  endtask

  // Partial and full writes, dirty victims and the memory image
  task automatic test_dirty();
    atc_ref_model model = new(10);
    ref_lookup_t got;
    int set = 20;
    logic [47:0] line1 = line_addr(10, 1, set);
    logic [47:0] line4 = line_addr(10, 4, set);
    logic [47:0] line6 = line_addr(10, 6, set);
    logic [511:0] data = {16{32'hc0de_0000}};
    logic [511:0] expected;

    model.set_way_mask(5, 16'h0003);

    // Partial write miss allocates and merges into the fetched line
    expected = model.line(line1);
    expected[31:0] = data[31:0];
    got = model.write(line1, 5, data, 64'h0000_0000_0000_000f);
    same(model, got, expect_lookup(KIND_ALLOCATE, 0), "partial write miss");
    check(model.line(line1) == expected, "partial write data");
    check(model.is_dirty(line1), "partial write leaves the line dirty");
    check(model.mem_beat(line1, 0) == atc_ref_init_beat(line1[47:6], 0), "memory untouched");

    got = model.read(line_addr(10, 2, set), 5);
    same(model, got, expect_lookup(KIND_ALLOCATE, 1), "second way");
    got = model.read(line_addr(10, 3, set), 5);
    same(model, got, expect_lookup(KIND_ALLOCATE, 0, 1, 1, laddr_of(line1)), "dirty victim");

    model.set_verbose(0);
    check(model.check_memory() == 1, "missing write-back is found");
    model.set_verbose(1);
    write_back(model, line1);
    check(model.check_memory() == 0, "write-back reached memory");
    check(model.mem_beat(line1, 0) == expected[255:0], "memory beat 0 after write-back");

    got = model.read(line1, 5);
    same(model, got, expect_lookup(KIND_ALLOCATE, 1, 1, 0, laddr_of(line_addr(10, 2, set))),
         "refetch of the written line");
    check(model.line(line1) == expected, "written data survives the refetch");

    // Full write miss installs at once, then hits
    got = model.write(line4, 5, ~data, '1);
    same(model, got, expect_lookup(KIND_FULL_WRITE, 0, 1, 0, laddr_of(line_addr(10, 3, set))),
         "full write miss");
    check(model.line(line4) == ~data, "full write data");
    got = model.write(line4, 5, data, 64'h8000_0000_0000_0000);
    same(model, got, expect_lookup(KIND_HIT, 0), "write hit");
    expected = ~data;
    expected[511:504] = data[511:504];
    check(model.line(line4) == expected, "write hit data");

    got = model.read(line_addr(10, 5, set), 5);
    same(model, got, expect_lookup(KIND_ALLOCATE, 1, 1, 0, laddr_of(line1)), "clean victim");
    got = model.read(line_addr(10, 6, set), 5);
    same(model, got, expect_lookup(KIND_ALLOCATE, 0, 1, 1, laddr_of(line4)), "full-write victim");
    write_back(model, line4);
    check(model.check_memory() == 0, "second write-back reached memory");

    check(model.hit_count(5) == 1 && model.miss_count(5) == 7 && model.evict_count(5) == 5,
          "dirty counters");

    // Dirty data still in the slice is lost by a reset
    got = model.write(line6, 5, data, '1);
    same(model, got, expect_lookup(KIND_HIT, 0), "write baseline reset");
    model.reset();
    check(model.line(line6) == atc_ref_init_line(line6[47:6]), "reset drops dirty data");
    check(model.line(line4) == expected, "reset keeps data in memory");
    check(model.way_of(line4) < 0 && model.get_state(set, 3) == 3, "reset clears tags and ranks");
    check(model.errors() == 1, "dirty: model errors");
  endtask

  // A zero way mask bypasses
  task automatic test_bypass();
    atc_ref_model model = new(10);
    ref_lookup_t got;
    logic [47:0] addr = line_addr(10, 33, 44);
    logic [511:0] data = {8{64'h0123_4567_89ab_cdef}};
    logic [511:0] expected = model.line(addr);

    model.set_way_mask(7, 16'h0000);
    got = model.read(addr, 7);
    same(model, got, expect_lookup(KIND_BYPASS, 0), "bypassed read");
    got = model.write(addr, 7, data, {32'h0, 32'hffff_0000});
    same(model, got, expect_lookup(KIND_BYPASS, 0), "bypassed write");
    expected[255:128] = data[255:128];
    check(model.line(addr) == expected, "bypassed write data");
    check(model.way_of(addr) < 0, "bypass leaves the line uncached");

    model.set_verbose(0);
    check(model.check_memory() == 1, "missing bypassed write is found");
    model.set_verbose(1);
    model.mem_write({addr[47:6], 6'd0}, 0, data[255:0], 32'hffff_0000);
    model.mem_write({addr[47:6], 6'd0}, 1, data[511:256], 32'h0);
    check(model.check_memory() == 0, "bypassed write reached memory");

    got = model.read(addr, 0);
    same(model, got, expect_lookup(KIND_ALLOCATE, 0), "other class allocates");
    got = model.read(addr, 7);
    same(model, got, expect_lookup(KIND_HIT, 0), "zero-mask class hits");
    check(model.bypass_count(7) == 2 && model.miss_count(7) == 2 && model.hit_count(7) == 1,
          "bypass counters");
    model.set_verbose(0);
    check(model.check_lookup(expect_lookup(KIND_HIT, 0), KIND_HIT, 0, 0, 0, '0),
          "check_lookup match");
    check(!model.check_lookup(expect_lookup(KIND_HIT, 0), KIND_HIT, 1, 0, 0, '0),
          "check_lookup way");
    check(!model.check_lookup(
          expect_lookup(KIND_ALLOCATE, 2, 1, 1, 39'h5), KIND_ALLOCATE, 2, 1, 0, 39'h5),
          "check_lookup dirty");
    model.set_verbose(1);
    check(model.errors() == 3, "bypass: model errors");
  endtask

  // Sets wrap at 128 in the reduced build and not at full size
  task automatic test_set_width();
    atc_ref_model reduced = new(7);
    atc_ref_model full = new(10);
    ref_lookup_t  got;
    for (int line = 0; line < 17; line++) begin
      logic [47:0] addr = 48'(line * 128 + 3) << 9;
      got = reduced.read(addr, 0);
      if (line < 16) same(reduced, got, expect_lookup(KIND_ALLOCATE, line), "128-set fill");
      else same(reduced, got, expect_lookup(KIND_ALLOCATE, 0, 1, 0, 39'd3), "128-set victim");
      got = full.read(addr, 0);
      same(full, got, expect_lookup(KIND_ALLOCATE, line / 8), "1024-set spread");
    end
  endtask

  // LFSR step written from the polynomial taps (bits 15, 13, 12 and 10)
  function automatic logic [15:0] next_draw(logic [15:0] value);
    return {value[14:0], ^(value & 16'hb400)};
  endfunction

  function automatic logic [15:0] nth_draw(int cls, int count);
    logic [15:0] value = 16'hace1 ^ 16'(cls);
    repeat (count) value = next_draw(value);
    return value;
  endfunction

  task automatic expect_states(atc_ref_model model, int set, logic [15:0][3:0] expected,
                               logic [15:0] ways, string what);
    for (int way = 0; way < 16; way++)
      if (ways[way])
        check(model.get_state(set, way) == expected[way], $sformatf(
              "%s: way %0d state %0d, expected %0d",
              what,
              way,
              model.get_state(
                  set, way
              ),
              expected[way]
              ));
  endtask

  // SRRIP insertion, promotion, ageing by one add and the victim at RRPV 3
  task automatic test_srrip();
    atc_ref_model model = new(10);
    ref_lookup_t got;
    logic [15:0][3:0] expected;
    int set = 37;

    model.set_policy(POLICY_SRRIP);
    check(model.get_state(set, 0) == 3 && model.get_state(900, 15) == 3, "SRRIP: reset RRPV 3");

    // Invalid ways first, nothing ages
    for (int line = 0; line < 16; line++) begin
      got = model.read(line_addr(10, line + 1, set), 0);
      same(model, got, expect_lookup(KIND_ALLOCATE, line), $sformatf("SRRIP fill %0d", line));
    end
    expected = {16{4'd2}};
    expect_states(model, set, expected, 16'hffff, "SRRIP after fill");

    got = model.read(line_addr(10, 6, set), 0);
    same(model, got, expect_lookup(KIND_HIT, 5), "SRRIP hit");
    check(model.get_state(set, 5) == 0, "SRRIP: hit sets RRPV 0");

    // Largest RRPV 2: one add of 1 ages every way, way 0 is the first at 3
    got = model.read(line_addr(10, 17, set), 0);
    same(model, got, expect_lookup(KIND_ALLOCATE, 0, 1, 0, laddr_of(line_addr(10, 1, set))),
         "SRRIP first victim");
    expected = {16{4'd3}};
    expected[0] = 2;
    expected[5] = 1;
    expect_states(model, set, expected, 16'hffff, "SRRIP after ageing by 1");

    // Largest RRPV 3: nothing ages
    got = model.write(line_addr(10, 18, set), 0, '1, '1);
    same(model, got, expect_lookup(KIND_FULL_WRITE, 1, 1, 0, laddr_of(line_addr(10, 2, set))),
         "SRRIP full write victim");
    expected[1] = 2;
    expect_states(model, set, expected, 16'hffff, "SRRIP without ageing");

    // Only the accessing class's eligible ways age
    model.set_way_mask(4, 16'h0f00);
    got = model.read(line_addr(10, 19, set), 4);
    same(model, got, expect_lookup(KIND_ALLOCATE, 8, 1, 0, laddr_of(line_addr(10, 9, set))),
         "SRRIP masked victim at 3");
    void'(model.read(line_addr(10, 9, set), 4));
    void'(model.read(line_addr(10, 10, set), 4));
    void'(model.read(line_addr(10, 11, set), 4));
    expected[8]  = 2;
    expected[9]  = 2;
    expected[10] = 2;
    expected[11] = 2;
    expect_states(model, set, expected, 16'hffff, "SRRIP masked class fills its ways");
    got = model.read(line_addr(10, 20, set), 4);
    same(model, got, expect_lookup(KIND_ALLOCATE, 8, 1, 0, laddr_of(line_addr(10, 19, set))),
         "SRRIP masked ageing by 1");
    expected[8]  = 2;
    expected[9]  = 3;
    expected[10] = 3;
    expected[11] = 3;
    expect_states(model, set, expected, 16'hffff, "SRRIP masked ageing leaves other ways");

    // Largest RRPV 0: one add of 3
    model.set_way_mask(5, 16'h0003);
    void'(model.read(line_addr(10, 1, set + 1), 5));
    void'(model.read(line_addr(10, 2, set + 1), 5));
    void'(model.read(line_addr(10, 1, set + 1), 5));
    void'(model.read(line_addr(10, 2, set + 1), 5));
    check(model.get_state(set + 1, 0) == 0 && model.get_state(set + 1, 1) == 0,
          "SRRIP: both ways promoted");
    got = model.read(line_addr(10, 3, set + 1), 5);
    same(model, got, expect_lookup(KIND_ALLOCATE, 0, 1, 0, laddr_of(line_addr(10, 1, set + 1))),
         "SRRIP victim after ageing by 3");
    check(model.get_state(set + 1, 0) == 2 && model.get_state(set + 1, 1) == 3,
          "SRRIP: states after ageing by 3");
    check(model.get_state(set + 1, 2) == 3, "SRRIP: way outside the mask untouched");
    check(model.lfsr(5) == 16'hace4, "SRRIP makes no draw");
    check(model.psel(5) == -1 && model.protecting_distance(5) == -1, "SRRIP has no PSEL or PD");
    check(model.errors() == 0, "SRRIP: model errors");
  endtask

  // BRRIP insertion follows the class's LFSR
  task automatic test_brrip();
    atc_ref_model model = new(10);
    ref_lookup_t got;
    int draws = 0;
    int successes[$];
    int expected_successes[$] = '{154, 208};

    check(next_draw(16'hace1) == 16'h59c3 && next_draw(16'h59c3) == 16'hb387,
          "LFSR formula: first steps of class 0");
    model.set_policy(POLICY_BRRIP);
    check(model.lfsr(0) == 16'hace1 && model.lfsr(3) == 16'hace2, "BRRIP: LFSR seeds");

    // EPSILON 1: low 5 bits zero, on draws 154 and 208 of class 0
    for (int line = 0; line < 208; line++) begin
      int set = 100 + line / 16;
      int way = line % 16;
      got = model.read(line_addr(10, 1 + way, set), 0);
      draws++;
      same(model, got, expect_lookup(KIND_ALLOCATE, way), $sformatf("BRRIP insertion %0d", draws));
      check(model.lfsr(0) == nth_draw(0, draws), $sformatf("BRRIP: LFSR after draw %0d", draws));
      if (model.get_state(set, way) == 2) successes.push_back(draws);
      else check(model.get_state(set, way) == 3, $sformatf("BRRIP: RRPV after draw %0d", draws));
      if (draws == 1) check(model.lfsr(0) == 16'h59c3, "BRRIP: first draw of class 0");
    end
    check(successes == expected_successes, $sformatf(
          "BRRIP: RRPV 2 on draws %p, expected %p", successes, expected_successes));

    // A hit makes no draw
    got = model.read(line_addr(10, 1, 100), 0);
    same(model, got, expect_lookup(KIND_HIT, 0), "BRRIP hit");
    check(model.get_state(100, 0) == 0 && model.lfsr(0) == nth_draw(0, 208), "BRRIP: hit");

    // EPSILON 0 with class 3: low 4 bits zero on draws 10, 50 and 130
    model.set_epsilon(0);
    successes.delete();
    expected_successes = '{10, 50, 130};
    for (int line = 0; line < 130; line++) begin
      int set = 300 + line / 16;
      int way = line % 16;
      got = model.read(line_addr(10, 1 + way, set), 3);
      if (model.get_state(set, way) == 2) successes.push_back(line + 1);
    end
    check(successes == expected_successes, $sformatf(
          "BRRIP EPSILON 0: RRPV 2 on draws %p, expected %p", successes, expected_successes));
    check(model.lfsr(0) == nth_draw(0, 208), "BRRIP: class 0 LFSR untouched by class 3");

    // A full set ages by one add and the victim is at 3
    got = model.read(line_addr(10, 40, 100), 0);
    same(model, got, expect_lookup(KIND_ALLOCATE, 1, 1, 0, laddr_of(line_addr(10, 2, 100))),
         "BRRIP victim");
    check(model.errors() == 0, "BRRIP: model errors");
  endtask

  // Leader sets and PSEL
  task automatic test_drrip();
    atc_ref_model model = new(10);
    atc_ref_rrip full = new(1024, POLICY_DRRIP);
    atc_ref_rrip reduced = new(128, POLICY_DRRIP);
    ref_lookup_t got;
    int counts[4];
    int tag = 1;
    logic [15:0] previous;

    // 32 leaders of each kind at both sizes
    foreach (counts[kind]) counts[kind] = 0;
    for (int set = 0; set < 1024; set++) counts[full.leader(set)+1]++;
    check(counts[POLICY_SRRIP+1] == 32 && counts[POLICY_BRRIP+1] == 32, $sformatf(
          "DRRIP: %0d SRRIP and %0d BRRIP leaders in 1024 sets",
          counts[POLICY_SRRIP+1],
          counts[POLICY_BRRIP+1]
          ));
    foreach (counts[kind]) counts[kind] = 0;
    for (int set = 0; set < 128; set++) counts[reduced.leader(set)+1]++;
    check(counts[POLICY_SRRIP+1] == 32 && counts[POLICY_BRRIP+1] == 32, "DRRIP: 128-set leaders");
    check(full.leader(0) == POLICY_SRRIP && full.leader(33) == POLICY_SRRIP && full.leader(31
          ) == POLICY_BRRIP && full.leader(992) == POLICY_BRRIP && full.leader(5) == -1,
          "DRRIP: leader sets at full size");
    check(reduced.leader(33) == POLICY_SRRIP && reduced.leader(3) == POLICY_BRRIP && reduced.leader(
          96) == POLICY_BRRIP && reduced.leader(5) == -1, "DRRIP: leader sets at 128 sets");

    model.set_policy(POLICY_DRRIP);
    check(model.psel(2) == 512, "DRRIP: PSEL after reset");

    // PSEL 512: a follower inserts as BRRIP and draws
    previous = model.lfsr(2);
    got = model.read(line_addr(10, tag++, 5), 2);
    check(model.lfsr(2) == next_draw(previous) && model.get_state(5, 0) == ((model.lfsr(2
          ) & 16'h1f) == 0 ? 2 : 3), "DRRIP: follower inserts as BRRIP");
    check(model.psel(2) == 512, "DRRIP: follower miss leaves PSEL");

    // SRRIP leader: no draw, RRPV 2, PSEL up
    previous = model.lfsr(2);
    got = model.read(line_addr(10, tag, 33), 2);
    check(model.get_state(33, 0) == 2 && model.lfsr(2) == previous && model.psel(2) == 513,
          "DRRIP: SRRIP leader miss");
    got = model.read(line_addr(10, tag++, 33), 2);
    same(model, got, expect_lookup(KIND_HIT, 0), "DRRIP leader hit");
    check(model.psel(2) == 513, "DRRIP: a hit leaves PSEL");

    // BRRIP leader: draws, PSEL down
    repeat (2) begin
      previous = model.lfsr(2);
      got = model.read(line_addr(10, tag++, 31), 2);
      check(model.lfsr(2) == next_draw(previous), "DRRIP: BRRIP leader draws");
    end
    check(model.psel(2) == 511 && model.psel(3) == 512,
          "DRRIP: PSEL after two BRRIP leader misses");

    // PSEL below 512: followers insert as SRRIP without a draw
    previous = model.lfsr(2);
    got = model.read(line_addr(10, tag++, 5), 2);
    same(model, got, expect_lookup(KIND_ALLOCATE, 1), "DRRIP follower as SRRIP");
    check(model.get_state(5, 1) == 2 && model.lfsr(2) == previous, "DRRIP: follower as SRRIP");

    // Another class still follows BRRIP
    previous = model.lfsr(3);
    got = model.read(line_addr(10, tag++, 5), 3);
    check(model.lfsr(3) == next_draw(previous), "DRRIP: PSEL is per class");

    // A bypass in a leader is a miss and moves PSEL
    model.set_way_mask(2, 16'h0000);
    got = model.read(line_addr(10, tag++, 33), 2);
    same(model, got, expect_lookup(KIND_BYPASS, 0), "DRRIP leader bypass");
    check(model.psel(2) == 512, "DRRIP: bypass in an SRRIP leader counts");
    model.set_way_mask(2, 16'hffff);

    // Saturation at both ends
    model.set_way_mask(6, 16'h0001);
    for (int miss = 0; miss < 600; miss++) void'(model.read(line_addr(10, tag++, 0), 6));
    check(model.psel(6) == 1023, $sformatf("DRRIP: PSEL %0d after 600 SRRIP misses", model.psel(6)
          ));
    for (int miss = 0; miss < 1100; miss++) void'(model.read(line_addr(10, tag++, 992), 6));
    check(model.psel(6) == 0, $sformatf("DRRIP: PSEL %0d after 1100 BRRIP misses", model.psel(6)));
    check(model.errors() == 0, "DRRIP: model errors");
  endtask

  // Protection, ageing on every access and bypass when all ways are protected
  task automatic test_pdp();
    atc_ref_model model = new(7);
    ref_lookup_t got;
    logic [15:0][3:0] expected;
    int set = 2;

    model.set_policy(POLICY_PDP);
    model.set_way_mask(1, 16'h000f);
    model.set_way_mask(2, 16'h00f0);
    check(model.protecting_distance(1) == 16 && model.get_state(set, 0) == 0,
          "PDP: PD 16 and RPD 0 after reset");

    // PD 16 ages on every access: RPD 15 minus the accesses since
    for (int line = 0; line < 4; line++) begin
      got = model.read(line_addr(7, line + 1, set), 1);
      same(model, got, expect_lookup(KIND_ALLOCATE, line), $sformatf("PDP fill %0d", line));
    end
    expected = '0;
    expected[3:0] = {4'd15, 4'd14, 4'd13, 4'd12};
    expect_states(model, set, expected, 16'hffff, "PDP after four fills");

    // Accesses 5 to 15 find every eligible way protected
    for (int access = 5; access <= 15; access ++) begin
      got = model.read(line_addr(7, 100 + access, set), 1);
      same(model, got, expect_lookup(KIND_BYPASS, 0), $sformatf("PDP bypass on access %0d", access
           ));
    end
    check(model.get_state(set, 0) == 1, "PDP: way 0 one step from unprotected");

    // Access 16 ages way 0 to 0 and takes it
    got = model.read(line_addr(7, 116, set), 1);
    same(model, got, expect_lookup(KIND_ALLOCATE, 0, 1, 0, laddr_of(line_addr(7, 1, set))),
         "PDP victim once unprotected");
    expected[3:0] = {4'd3, 4'd2, 4'd1, 4'd15};
    expect_states(model, set, expected, 16'hffff, "PDP after access 16");

    // A hit ages first, then sets its own way
    got = model.read(line_addr(7, 2, set), 1);
    same(model, got, expect_lookup(KIND_HIT, 1), "PDP hit");
    expected[3:0] = {4'd2, 4'd1, 4'd15, 4'd14};
    expect_states(model, set, expected, 16'hffff, "PDP after a hit");

    // Another class ages only its own ways, and its hit protects the way
    got = model.read(line_addr(7, 200, set), 2);
    same(model, got, expect_lookup(KIND_ALLOCATE, 4), "PDP other class");
    got = model.read(line_addr(7, 3, set), 2);
    same(model, got, expect_lookup(KIND_HIT, 2), "PDP hit by another class");
    expected[4]   = 14;
    expected[3:0] = {4'd2, 4'd15, 4'd15, 4'd14};
    expect_states(model, set, expected, 16'hffff, "PDP after the other class");

    // A draw on every access, bypasses included
    check(model.lfsr(1) == nth_draw(1, 17) && model.lfsr(2) == nth_draw(2, 2),
          "PDP: one draw per access");
    model.set_way_mask(9, 16'h0000);
    got = model.read(line_addr(7, 1, set), 9);
    same(model, got, expect_lookup(KIND_BYPASS, 0), "PDP zero mask");
    check(model.lfsr(9) == nth_draw(9, 1), "PDP: zero-mask access draws");
    check(model.bypass_count(1) == 11 && model.miss_count(1) == 16 && model.hit_count(1
          ) == 1 && model.evict_count(1) == 1, "PDP counters");
    check(model.errors() == 0, "PDP: model errors");
  endtask

  // Sampler, epochs and the point where a learned PD applies
  task automatic test_pdp_learning();
    atc_ref_model model = new(7);
    ref_lookup_t got;
    int cls = 3;
    int sampled = 0;
    logic [47:0] lines[9];
    int pattern_position = 0;

    foreach (lines[index]) lines[index] = line_addr(7, index + 1, 0);
    model.set_policy(POLICY_PDP);
    model.set_pdp_config(14, 1024);
    model.set_way_mask(cls, 16'h000f);

    // Epochs 0 and 1 alternate two lines, every reuse at distance 2. The PD
    // of epoch 0 applies right after the last access of epoch 1.
    while (sampled < 2048) begin
      got = model.read(lines[sampled%2], cls);
      sampled++;
      if (sampled == 2047)
        check(model.protecting_distance(cls) == 16, "PDP: PD 16 before the end of epoch 1");
    end
    check(model.protecting_distance(cls) == 2, $sformatf(
          "PDP: PD %0d after epoch 1, expected 2", model.protecting_distance(cls)));

    // Access 2048 (line 1 in way 1) was promoted with PD 16, access 2049
    // with PD 2
    check(model.get_state(0, 1) == 15 && model.get_state(0, 0) == 14, "PDP: access 2048");
    got = model.read(lines[0], cls);
    same(model, got, expect_lookup(KIND_HIT, 0), "PDP access 2049");
    check(model.get_state(0, 0) == 2 && model.get_state(0, 1) == 14, "PDP: access 2049 uses PD 2");
    got = model.read(lines[1], cls);
    check(model.get_state(0, 0) == 1 && model.get_state(0, 1) == 2, "PDP: access 2050");
    got = model.read(lines[2], cls);
    same(model, got, expect_lookup(KIND_ALLOCATE, 2), "PDP access 2051");
    got = model.read(lines[3], cls);
    same(model, got, expect_lookup(KIND_ALLOCATE, 3), "PDP access 2052");
    got = model.read(lines[4], cls);
    same(model, got, expect_lookup(KIND_ALLOCATE, 0, 1, 0, laddr_of(lines[0])), "PDP access 2053");
    sampled += 5;

    // Each of four lines seven times in a row: 6 of every 7 reuses at
    // distance 1, the rest at 22, so 14/16 is first covered at 22. Epoch 2
    // starts with 2 reuses at distance 2 and keeps the PD at 2 for epoch 3.
    while (sampled < 4096) begin
      got = model.read(lines[pattern_position/7], cls);
      pattern_position = (pattern_position + 1) % 28;
      sampled++;
      if (sampled == 3072) check(model.protecting_distance(cls) == 2, "PDP: PD 2 after epoch 2");
    end
    check(model.protecting_distance(cls) == 22, $sformatf(
          "PDP: PD %0d after epoch 3, expected 22", model.protecting_distance(cls)));

    // PD 22 ages when the low byte of the draw is below 4096 / 22 = 186.
    // Set 1 is not sampled. Way 0 is protected again every tenth access.
    for (int access = 0; access < 3000; access ++) begin
      logic [15:0] draw = next_draw(model.lfsr(cls));
      logic [ 3:0] rpd = model.get_state(1, 0);
      logic [ 3:0] expected_rpd = rpd;
      if (access % 10 == 0) begin
        got = model.read(line_addr(7, 1, 1), cls);
        check(model.get_state(1, 0) == 15, "PDP: RPD capped at 15");
        continue;
      end
      if (rpd != 0 && draw[7:0] < 8'd186) expected_rpd = rpd - 1;
      got = model.read(line_addr(7, 2, 1), cls);
      check(model.get_state(1, 0) == expected_rpd, $sformatf(
            "PDP: RPD %0d after draw %04h, expected %0d", model.get_state(1, 0), draw, expected_rpd
            ));
    end

    // New lines only, so epoch 4 has no reuses and epoch 5 ends with the
    // PD of epoch 3 kept
    pattern_position = 0;
    while (sampled < 6144) begin
      got = model.read(line_addr(7, 16 + pattern_position, 0), cls);
      pattern_position++;
      sampled++;
      if (sampled == 5120) check(model.protecting_distance(cls) == 22, "PDP: PD 22 after epoch 4");
    end
    check(model.protecting_distance(cls) == 22, $sformatf(
          "PDP: PD %0d after an epoch without reuses, expected 22", model.protecting_distance(cls)
          ));
    check(model.protecting_distance(0) == 16, "PDP: other classes keep PD 16");

    // A policy change resets the learned state
    model.set_policy(POLICY_PDP);
    check(model.protecting_distance(cls) == 16 && model.lfsr(cls) == (16'hace1 ^ 16'(cls)),
          "PDP: state reset");
    check(model.errors() == 0, "PDP learning: model errors");
  endtask

  // Sampler slots and reuse distances, on the policy object alone
  function automatic logic [38:0] sampler_line(int tag, int set);
    return (39'(tag) << 7) | 39'(set);
  endfunction

  task automatic test_pdp_sampler();
    atc_ref_pdp pdp = new(128);
    int cls = 5;
    int loops[6] = '{1, 5, 12, 40, 64, 65};
    int accesses = 400;

    pdp.configure(1, 14, 4096);
    pdp.reset();
    check(pdp.sampled(0) && pdp.sampled(124) && !pdp.sampled(2) && !pdp.sampled(127),
          "sampler: sampled sets at 128 sets");

    // Only counts that are multiples of 4 are written, and a reuse
    // invalidates its slot
    pdp.complete(4, sampler_line(1, 4), cls, 1);
    pdp.complete(4, sampler_line(1, 4), cls, 1);
    check(pdp.reuse_count(cls) == 0, "sampler: count 1 is not written");
    pdp.complete(4, sampler_line(2, 4), cls, 1);
    pdp.complete(4, sampler_line(3, 4), cls, 1);
    pdp.complete(4, sampler_line(3, 4), cls, 1);
    check(pdp.bin_total(cls, 0) == 1, "sampler: count 4 written, reused at distance 1");
    pdp.complete(4, sampler_line(3, 4), cls, 1);
    check(pdp.reuse_count(cls) == 1, "sampler: slot invalid after its reuse");

    // Distance 64 is the last one seen: the slot of count 4 is rewritten
    // at count 68
    pdp.reset();
    for (int n = 1; n <= 3; n++) pdp.complete(8, sampler_line(100 + n, 8), cls, 1);
    pdp.complete(8, sampler_line(7, 8), cls, 1);
    for (int n = 5; n <= 67; n++) pdp.complete(8, sampler_line(100 + n, 8), cls, 1);
    pdp.complete(8, sampler_line(7, 8), cls, 1);
    check(pdp.bin_total(cls, 63) == 1 && pdp.reuse_count(cls) == 1, "sampler: distance 64");
    for (int n = 69; n <= 132; n++) pdp.complete(8, sampler_line(100 + n, 8), cls, 1);
    pdp.complete(8, sampler_line(7, 8), cls, 1);
    check(pdp.reuse_count(cls) == 1, "sampler: distance 65 is not seen");

    // Tags equal in their low 12 bits are one line to the sampler
    pdp.reset();
    for (int n = 1; n <= 3; n++) pdp.complete(12, sampler_line(100 + n, 12), cls, 1);
    pdp.complete(12, sampler_line('h0ab, 12), cls, 1);
    pdp.complete(12, sampler_line('h30ab, 12), cls, 1);
    check(pdp.bin_total(cls, 0) == 1, "sampler: partial tags alias");

    // A loop over L lines reuses each written line L accesses later, so
    // 400 accesses give (400 - L) / 4 reuses in bin L - 1, the count
    // wrapping at 256 on the way
    foreach (loops[index]) begin
      int length = loops[index];
      int expected = length <= 64 ? (accesses - length) / 4 : 0;
      pdp.reset();
      for (int n = 0; n < accesses; n++) pdp.complete(0, sampler_line(n % length, 0), cls, 1);
      check(pdp.reuse_count(cls) == expected && (expected == 0 || pdp.bin_total(cls, length - 1
            ) == expected), $sformatf(
            "sampler: loop over %0d lines, %0d reuses, expected %0d in bin %0d",
            length,
            pdp.reuse_count(
                cls
            ),
            expected,
            length - 1
            ));
    end

    // Other classes and unsampled sets are not counted
    pdp.reset();
    for (int n = 0; n < 8; n++) pdp.complete(12, sampler_line(1, 12), 6, 1);
    for (int n = 0; n < 8; n++) pdp.complete(13, sampler_line(1, 13), cls, 1);
    check(pdp.reuse_count(cls) == 0 && pdp.reuse_count(6) == 1, "sampler: per class and set");
  endtask

  // Scoreboard: data ordering
  task automatic test_scoreboard_data();
    atc_scoreboard board = new(10);
    logic [47:0] addr = line_addr(10, 5, 100, 2);
    logic [47:0] other = line_addr(10, 6, 100, 2);
    logic [511:0] start = atc_ref_init_line(addr[47:6]);
    logic [511:0] a = {16{32'haaaa_aaaa}};
    logic [511:0] b = {16{32'hbbbb_bbbb}};
    logic [511:0] c = {16{32'hcccc_cccc}};
    logic [511:0] mixed;
    int unsigned baseline;

    board.set_slice_id(3'd2);

    // Untouched line reads the initial memory
    board.ar_accepted(1, 8'h01, addr, 0, 0);
    board.r_beat(9, 8'h01, start, RESP_OKAY, 1);
    check(board.errors() == 0, "sb: initial read");

    // Write done baseline the read must be seen
    board.aw_accepted(10, 8'h11, addr, 0, 0);
    board.w_beat(11, a, '1, 1);
    board.b_resp(20, 8'h11, RESP_OKAY);
    board.ar_accepted(25, 8'h02, addr, 0, 0);
    board.r_beat(30, 8'h02, a, RESP_OKAY, 1);
    check(board.errors() == 0, "sb: completed write seen");
    baseline = board.errors();
    board.set_verbose(0);
    board.ar_accepted(31, 8'h02, addr, 0, 0);
    board.r_beat(35, 8'h02, start, RESP_OKAY, 1);
    board.set_verbose(1);
    check(board.errors() == baseline + 1, "sb: stale data is caught");

    // A write in flight at the AR may or may not be seen
    board.aw_accepted(40, 8'h12, addr, 0, 0);
    board.w_beat(41, b, '1, 1);
    board.ar_accepted(42, 8'h03, addr, 0, 0);
    board.ar_accepted(43, 8'h04, addr, 0, 0);
    board.r_beat(48, 8'h03, a, RESP_OKAY, 1);
    board.r_beat(49, 8'h04, b, RESP_OKAY, 1);
    board.b_resp(50, 8'h12, RESP_OKAY);
    check(board.errors() == baseline + 1, "sb: in-flight write either way");
    board.set_verbose(0);
    board.ar_accepted(60, 8'h05, addr, 0, 0);
    board.r_beat(66, 8'h05, a, RESP_OKAY, 1);
    board.set_verbose(1);
    check(board.errors() == baseline + 2, "sb: overwritten data is caught");

    // Overlapping writes with different IDs complete in either order
    board.aw_accepted(100, 8'h21, addr, 0, 0);
    board.aw_accepted(101, 8'h22, addr, 0, 0);
    board.w_beat(101, a, '1, 1);
    board.w_beat(102, c, '1, 1);
    board.b_resp(110, 8'h21, RESP_OKAY);
    board.b_resp(111, 8'h22, RESP_OKAY);
    board.ar_accepted(120, 8'h06, addr, 0, 0);
    board.ar_accepted(121, 8'h07, addr, 0, 0);
    board.r_beat(125, 8'h06, a, RESP_OKAY, 1);
    board.r_beat(126, 8'h07, c, RESP_OKAY, 1);
    check(board.errors() == baseline + 2, "sb: concurrent writes either order");
    board.set_verbose(0);
    board.ar_accepted(122, 8'h08, addr, 0, 0);
    board.r_beat(127, 8'h08, b, RESP_OKAY, 1);
    board.set_verbose(1);
    check(board.errors() == baseline + 3, "sb: value older than both is caught");

    // Same-ID writes apply in acceptance order
    board.aw_accepted(200, 8'h31, addr, 0, 0);
    board.aw_accepted(201, 8'h31, addr, 0, 0);
    board.w_beat(201, b, '1, 1);
    board.w_beat(202, a, '1, 1);
    board.b_resp(210, 8'h31, RESP_OKAY);
    board.b_resp(211, 8'h31, RESP_OKAY);
    board.ar_accepted(220, 8'h09, addr, 0, 0);
    board.r_beat(225, 8'h09, a, RESP_OKAY, 1);
    check(board.errors() == baseline + 3, "sb: same-ID order");
    board.set_verbose(0);
    board.ar_accepted(230, 8'h09, addr, 0, 0);
    board.r_beat(235, 8'h09, b, RESP_OKAY, 1);
    board.set_verbose(1);
    check(board.errors() == baseline + 4, "sb: same-ID older value is caught");

    // Partial strobes keep the other bytes
    board.aw_accepted(300, 8'h41, addr, 0, 0);
    board.w_beat(301, c, {32'h0, 32'hffff_ffff}, 1);
    board.b_resp(305, 8'h41, RESP_OKAY);
    mixed = {a[511:256], c[255:0]};
    board.ar_accepted(310, 8'h0a, addr, 0, 0);
    board.r_beat(315, 8'h0a, mixed, RESP_OKAY, 1);
    check(board.errors() == baseline + 4, "sb: partial write");
    mixed[300+:8] = 8'h5a;
    board.set_verbose(0);
    board.ar_accepted(320, 8'h0a, addr, 0, 0);
    board.r_beat(325, 8'h0a, mixed, RESP_OKAY, 1);
    board.set_verbose(1);
    check(board.errors() == baseline + 5, "sb: one wrong byte is caught");

    // Responses with one ID come back in order: data of the second read
    // returned first does not match the first read
    board.set_verbose(0);
    board.ar_accepted(400, 8'h0b, other, 0, 0);
    board.ar_accepted(401, 8'h0b, addr, 0, 0);
    board.r_beat(405, 8'h0b, {a[511:256], c[255:0]}, RESP_OKAY, 1);
    board.r_beat(406, 8'h0b, atc_ref_init_line(other[47:6]), RESP_OKAY, 1);
    board.set_verbose(1);
    check(board.errors() == baseline + 7, "sb: swapped same-ID responses are caught");

    // Completed and overwritten writes are dropped
    for (int step = 0; step < 200; step++) begin
      board.aw_accepted(longint'(1000 + 10 * step), 8'h50, addr, 0, 0);
      board.w_beat(longint'(1001 + 10 * step), {16{32'(step)}}, '1, 1);
      board.b_resp(longint'(1005 + 10 * step), 8'h50, RESP_OKAY);
    end
    check(board.writes_kept(addr) <= 2, $sformatf("sb: %0d writes kept", board.writes_kept(addr)));
    board.ar_accepted(5000, 8'h0c, addr, 0, 0);
    board.r_beat(5008, 8'h0c, {16{32'd199}}, RESP_OKAY, 1);
    check(board.errors() == baseline + 7, "sb: last of many writes");

    // A reset restarts every line from memory
    board.mem_write({other[47:6], 6'd0}, 1, {8{32'h7777_7777}}, 32'h0000_000f);
    board.reset();
    board.set_slice_id(3'd2);
    mixed = atc_ref_init_line(other[47:6]);
    mixed[256+:32] = 32'h7777_7777;
    check(board.mem_beat({other[47:6], 6'd0}, 1) == mixed[511:256], "sb: memory beat");
    board.ar_accepted(6000, 8'h0d, other, 0, 0);
    board.r_beat(6008, 8'h0d, mixed, RESP_OKAY, 1);
    board.ar_accepted(6001, 8'h0e, addr, 0, 0);
    board.r_beat(6009, 8'h0e, start, RESP_OKAY, 1);
    check(board.errors() == baseline + 7, "sb: reads after reset");
    check(board.outstanding() == 0, "sb: drained");
  endtask

  // Scoreboard: responses and completeness
  task automatic test_scoreboard_responses();
    atc_scoreboard board = new(10);
    logic [47:0] addr = line_addr(10, 1, 1, 0);
    logic [47:0] foreign = line_addr(10, 1, 1, 5);

    // Bursts and slice mismatch
    board.ar_accepted(1, 8'h01, addr, 0, 3);
    for (longint beat = 0; beat < 4; beat++)
      board.r_beat(5 + beat, 8'h01, '0, RESP_SLVERR, beat == 3);
    board.aw_accepted(2, 8'h02, addr, 0, 1);
    board.w_beat(3, '0, '1, 0);
    board.w_beat(4, '0, '1, 1);
    board.b_resp(9, 8'h02, RESP_SLVERR);
    board.ar_accepted(10, 8'h03, foreign, 0, 0);
    board.r_beat(12, 8'h03, '0, RESP_DECERR, 1);
    board.aw_accepted(11, 8'h04, foreign, 0, 0);
    board.w_beat(12, '1, '1, 1);
    board.b_resp(15, 8'h04, RESP_DECERR);
    check(board.errors() == 0 && board.outstanding() == 0, "sb: error responses");
    board.set_verbose(0);
    board.ar_accepted(20, 8'h05, foreign, 0, 0);
    board.r_beat(25, 8'h05, atc_ref_init_line(foreign[47:6]), RESP_OKAY, 1);
    board.ar_accepted(21, 8'h06, addr, 0, 1);
    board.r_beat(26, 8'h06, '0, RESP_SLVERR, 1);
    board.r_beat(27, 8'h06, '0, RESP_SLVERR, 1);
    board.aw_accepted(30, 8'h07, addr, 0, 0);
    board.b_resp(31, 8'h07, RESP_OKAY);
    board.r_beat(32, 8'h08, '0, RESP_OKAY, 1);
    board.b_resp(33, 8'h09, RESP_OKAY);
    board.w_beat(34, '0, '1, 1);
    board.w_beat(35, '0, '1, 1);
    board.ar_accepted(40, 8'h0a, addr, 0, 0);
    board.report();
    board.set_verbose(1);
    // DECERR expected, early RLAST, B baseline W, stray R, stray B, stray W,
    // read with no response, lookups never seen for the two plain requests
    check(board.errors() == 9, $sformatf("sb: protocol faults, %0d errors", board.errors()));
  endtask

  // Scoreboard: lookup trace
  task automatic test_scoreboard_lookups();
    atc_scoreboard board = new(10);
    int set = 77;
    int unsigned baseline;
    longint cycle = 100;

    // Sixteen reads fill the set, installs follow
    for (int line = 0; line < 16; line++) begin
      logic [47:0] addr = line_addr(10, line + 1, set);
      board.ar_accepted(cycle, 8'(line), addr, 1, 0);
      board.lookup(cycle + 3, OP_READ, 1, addr[47:9], KIND_ALLOCATE, line, 0, '0);
      cycle += 4;
    end
    check(board.errors() == 0, "sb: set fill");
    for (int line = 0; line < 16; line++) begin
      logic [47:0] addr = line_addr(10, line + 1, set);
      board.lookup(cycle, OP_FILL, 0, addr[47:9], KIND_INSTALL, line, 0, '0);
      cycle++;
    end

    // Hit, then the oldest way is the victim
    board.ar_accepted(cycle, 8'h20, line_addr(10, 1, set), 2, 0);
    board.lookup(cycle + 3, OP_READ, 2, laddr_of(line_addr(10, 1, set)), KIND_HIT, 0, 0, '0);
    cycle += 4;
    board.ar_accepted(cycle, 8'h21, line_addr(10, 20, set), 1, 0);
    board.lookup(cycle + 3, OP_READ, 1, laddr_of(line_addr(10, 20, set)), KIND_ALLOCATE, 1, 1,
                 laddr_of(line_addr(10, 2, set)));
    cycle += 4;
    board.ar_accepted(cycle, 8'h22, line_addr(10, 20, set), 3, 0);
    board.lookup(cycle + 3, OP_READ, 3, laddr_of(line_addr(10, 20, set)), KIND_MERGE, 0, 0, '0);
    cycle += 4;
    board.aw_accepted(cycle, 8'h23, line_addr(10, 21, set), 1, 0);
    board.lookup(cycle + 3, OP_WRITE, 1, laddr_of(line_addr(10, 21, set)), KIND_FULL_WRITE, 2, 1,
                 laddr_of(line_addr(10, 3, set)));
    cycle += 4;
    check(board.errors() == 0, $sformatf(
          "sb: hit, victim, merge, full write (%0d errors)", board.errors()));
    check(board.hit_count(2) == 1 && board.miss_count(1) == 18 && board.evict_count(1
          ) == 2 && board.miss_count(3) == 1, "sb: counters");

    baseline = board.errors();
    board.set_verbose(0);

    // Victim not the LRU way, and a pending way as victim
    board.ar_accepted(cycle, 8'h24, line_addr(10, 22, set), 1, 0);
    board.lookup(cycle + 3, OP_READ, 1, laddr_of(line_addr(10, 22, set)), KIND_ALLOCATE, 1, 0, '0);
    cycle += 4;
    check(board.errors() == baseline + 2, $sformatf(
          "sb: pending way as victim, %0d errors", board.errors() - baseline));

    // Allocation outside the mask, long after the mask write
    board.set_way_mask(4, 16'h00f0);
    cycle += 100;
    board.ar_accepted(cycle, 8'h25, line_addr(10, 1, set + 1), 4, 0);
    board.lookup(cycle + 3, OP_READ, 4, laddr_of(line_addr(10, 1, set + 1)), KIND_ALLOCATE, 0, 0,
                 '0);
    cycle += 4;
    check(board.errors() == baseline + 4, "sb: allocation outside the mask");

    // A line allocated twice, a lookup without a request, a bypass with
    // eligible ways and a hit on a line that is not there
    board.ar_accepted(cycle, 8'h26, line_addr(10, 1, set + 1), 4, 0);
    board.lookup(cycle + 3, OP_READ, 4, laddr_of(line_addr(10, 1, set + 1)), KIND_ALLOCATE, 5, 0,
                 '0);
    board.lookup(cycle + 4, OP_READ, 4, laddr_of(line_addr(10, 2, set + 1)), KIND_BYPASS, 0, 0, '0);
    board.ar_accepted(cycle, 8'h27, line_addr(10, 3, set + 1), 4, 0);
    board.lookup(cycle + 5, OP_READ, 4, laddr_of(line_addr(10, 3, set + 1)), KIND_HIT, 6, 0, '0);
    cycle += 8;
    board.set_verbose(1);
    check(board.errors() == baseline + 9, $sformatf(
          "sb: line faults, %0d errors", board.errors() - baseline));

    // Zero mask bypasses without complaint
    board.set_way_mask(9, 16'h0000);
    cycle += 100;
    board.ar_accepted(cycle, 8'h28, line_addr(10, 9, set + 2), 9, 0);
    board.lookup(cycle + 3, OP_READ, 9, laddr_of(line_addr(10, 9, set + 2)), KIND_BYPASS, 0, 0, '0);
    check(board.errors() == baseline + 9 && board.bypass_count(9) == 1, "sb: zero-mask bypass");

    board.set_verbose(0);
    board.check_counters(9, 0, 1, 1, 0);
    board.check_counters(9, 0, 1, 0, 0);
    board.set_verbose(1);
    check(board.errors() == baseline + 10, "sb: counter comparison");
  endtask

  // Random in-order traffic: the exact model plays the slice for the
  // scoreboard, so the two must agree on every lookup, byte and count
  task automatic test_model_against_scoreboard(int set_w, int operations, int policy = POLICY_LRU);
    atc_ref_model model = new(set_w);
    atc_scoreboard board = new(set_w);
    longint cycle = 10;
    int unsigned mismatches = 0;

    board.set_slice_id(3'd1);
    if (policy != POLICY_LRU) begin
      model.set_epsilon(0);
      board.set_epsilon(0);
      model.set_pdp_config(12, 1024);
      board.set_pdp_config(12, 1024);
      model.set_policy(policy);
      board.set_policy(policy);
    end
    for (int step = 0; step < operations; step++) begin
      int cls = $urandom_range(3);
      logic [47:0] addr = line_addr(set_w, $urandom_range(40), $urandom_range(2), 1);
      logic [7:0] id = 8'($urandom);
      logic [511:0] data = {16{$urandom}};
      logic [63:0] strb = {$urandom, $urandom};
      ref_lookup_t got;
      bit is_write;

      if ($urandom_range(50) == 0) begin
        logic [15:0] mask = 16'($urandom);
        if ($urandom_range(3) == 0) mask = 16'h0000;
        model.set_way_mask(cls, mask);
        board.set_way_mask(cls, mask);
      end
      if ($urandom_range(4) == 0) strb = '1;

      is_write = $urandom_range(1) == 0;
      if (is_write) begin
        board.aw_accepted(cycle, id, addr, cls, 0);
        board.w_beat(cycle + 1, data, strb, 1);
        got = model.write(addr, cls, data, strb);
      end else begin
        board.ar_accepted(cycle, id, addr, cls, 0);
        got = model.read(addr, cls);
      end
      board.lookup(cycle + 3, is_write ? OP_WRITE : OP_READ, cls, addr[47:9], int'(got.kind),
                   int'(got.way), got.evict, got.evict_laddr);

      // Write back a dirty victim
      if (got.evict && got.evict_dirty) begin
        logic [ 47:0] victim = {got.evict_laddr, 3'd1, 6'd0};
        logic [511:0] value = model.line(victim);
        for (int beat = 0; beat < 2; beat++) begin
          model.mem_write(victim, beat, value[256*beat+:256], '1);
          board.mem_write(victim, beat, value[256*beat+:256], '1);
        end
      end

      // Fetch and install
      if (got.kind == 3'(KIND_ALLOCATE)) begin
        if (!is_write && {board.mem_beat(addr, 1), board.mem_beat(addr, 0)} != model.line(addr))
          mismatches++;
        board.lookup(cycle + 4, OP_FILL, cls, addr[47:9], KIND_INSTALL, int'(got.way), 0, '0);
      end

      // Bypassed write goes to memory with its strobes
      if (is_write && got.kind == 3'(KIND_BYPASS))
        for (int beat = 0; beat < 2; beat++) begin
          model.mem_write(addr, beat, data[256*beat+:256], strb[32*beat+:32]);
          board.mem_write(addr, beat, data[256*beat+:256], strb[32*beat+:32]);
        end

      if (is_write) board.b_resp(cycle + 6, id, RESP_OKAY);
      else board.r_beat(cycle + 6, id, model.line(addr), RESP_OKAY, 1);
      cycle += 10;
    end

    for (int cls = 0; cls < 4; cls++)
      check(model.hit_count(cls) == board.hit_count(cls) && model.miss_count(cls
            ) == board.miss_count(cls) && model.bypass_count(cls) == board.bypass_count(cls
            ) && model.evict_count(cls) == board.evict_count(cls), $sformatf(
            "random SET_W %0d policy %0d: class %0d counters differ", set_w, policy, cls));
    check(mismatches == 0, $sformatf("random: %0d fetches saw stale memory", mismatches));
    check(model.check_memory() == 0, "random: memory check");
    check(board.outstanding() == 0, "random: scoreboard drained");
    check(board.errors() == 0 && model.errors() == 0, $sformatf(
          "random SET_W %0d policy %0d: %0d scoreboard and %0d model errors",
          set_w,
          policy,
          board.errors(),
          model.errors()
          ));
  endtask

  initial begin
    test_one_set(10, 5);
    test_one_set(10, 1023);
    test_one_set(7, 127);
    test_masked_class();
    test_dirty();
    test_bypass();
    test_set_width();
    test_scoreboard_data();
    test_scoreboard_responses();
    test_scoreboard_lookups();
    test_model_against_scoreboard(10, 20000);
    test_model_against_scoreboard(7, 20000);
    test_srrip();
    test_brrip();
    test_drrip();
    test_pdp();
    test_pdp_learning();
    test_pdp_sampler();
    for (int policy = POLICY_SRRIP; policy <= POLICY_PDP; policy++)
    test_model_against_scoreboard(7, 20000, policy);
    if (failures == 0) $display("PASS: reference model self-test");
    else $display("FAIL: reference model self-test, %0d failures", failures);
    $finish;
  end
endmodule
