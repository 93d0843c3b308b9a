// Self-test of the home node reference model
module test_hn_ref;
  import atc_hn_ref_pkg::*;

  localparam int SLICE = 5;
  localparam bit [63:0] ALL = '1;

  atc_hn_ref model;
  int failures = 0;
  int checks = 0;
  int set_w = 2;
  int refused_ops[5] = '{READ_SHARED, READ_UNIQUE, UPGRADE, WRITE_BACK, EVICT};

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $display("ERROR: %s", message);
    end
  endtask

  function automatic bit contains(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
      if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit [47:0] line_addr(int tag, int set = 0);
    return (48'(tag) << (set_w + 9)) | (48'(set) << 9) | (48'(SLICE) << 6);
  endfunction

  function automatic bit [511:0] value(int n);
    bit [511:0] line;
    for (int i = 0; i < 16; i++) line[i*32+:32] = 32'(n) * 32'h9e3779b9 + 32'(i);
    return line;
  endfunction

  // Fresh model; negative cases run quiet and look for the message
  task automatic start(bit exact = 1'b1, int width = 2);
    set_w = width;
    model = new(width);
    model.set_exact(exact);
  endtask

  task automatic quiet();
    model.set_verbose(1'b0);
  endtask

  task automatic clean(string what);
    model.final_check();
    check(model.error_count() == 0, $sformatf("%s: model flagged '%s'", what,
                                              model.error_message(0)));
  endtask

  task automatic flagged(string what, string text);
    bit seen = 1'b0;
    for (int i = 0; i < model.error_count() && i < 64; i++)
      if (contains(model.error_message(i), text)) seen = 1'b1;
    check(seen, $sformatf("%s: no message with '%s' (first: '%s')", what, text,
                          model.error_message(0)));
  endtask

  task automatic filter_is(bit [47:0] addr, bit valid, bit unique_line, bit [15:0] presence,
                           string what);
    check(model.filter_valid(addr) == valid &&
          (!valid || (model.filter_unique(addr) == unique_line &&
                      model.filter_presence(addr) == presence)),
          $sformatf("%s: filter valid %0b unique %0b presence 0x%h, expected %0b %0b 0x%h", what,
                    model.filter_valid(addr), model.filter_unique(addr),
                    model.filter_presence(addr), valid, unique_line, presence));
  endtask

  // Flows that need no snoop
  task automatic from_slice(int op, int node, int txn, bit [47:0] addr, int entry,
                            bit [511:0] line, int state, int cls = 0);
    model.request(op, node, txn, addr, cls, '0, '0, SLICE);
    model.slice_ar(entry, addr, cls);
    model.slice_r(entry, line, RESP_OKAY);
    model.completion(node, txn, COMP_DATA, state, 1'b0, entry, line);
    if (op != READ_ONCE) model.comp_ack(entry);
  endtask

  task automatic dataless(int op, int node, int txn, bit [47:0] addr, int entry, int cls = 0);
    model.request(op, node, txn, addr, cls, '0, '0, SLICE);
    model.completion(node, txn, COMP, STATE_I, 1'b0, entry, '0);
  endtask

  // Nodes 1 and 2 share the line, read from the slice
  task automatic make_shared(bit [47:0] addr, bit [511:0] line);
    from_slice(READ_SHARED, 1, 1, addr, 1, line, STATE_E);
    model.request(READ_SHARED, 2, 1, addr, 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, addr, 2);
    model.snoop_response(1, 2, KEEPS_S, 1'b1, 1'b0, line);
    model.completion(2, 1, COMP_DATA, STATE_S, 1'b0, 2, line);
    model.comp_ack(2);
  endtask

  // Node 1 holds the line in M with the given value
  task automatic make_modified(bit [47:0] addr, bit [511:0] old, bit [511:0] line);
    from_slice(READ_UNIQUE, 1, 2, addr, 3, old, STATE_E);
    model.node_store(1, addr, line);
  endtask

  // ReadShared
  task automatic test_read_shared();
    bit [47:0] a = line_addr(1);
    bit [47:0] b = line_addr(2);
    bit [47:0] c = line_addr(3);

    start();
    model.preload(a, value(1));
    from_slice(READ_SHARED, 1, 1, a, 4, value(1), STATE_E);
    filter_is(a, 1, 1, 16'h0002, "ReadShared miss");

    model.node_drop(1, a);
    from_slice(READ_SHARED, 1, 2, a, 4, value(1), STATE_E);
    filter_is(a, 1, 1, 16'h0002, "ReadShared on its own unique entry");

    // Clean owner: its data, no slice read
    model.request(READ_SHARED, 2, 3, a, 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, a, 9);
    model.snoop_response(1, 9, KEEPS_S, 1'b1, 1'b0, value(1));
    model.completion(2, 3, COMP_DATA, STATE_S, 1'b0, 9, value(1));
    model.comp_ack(9);
    filter_is(a, 1, 0, 16'h0006, "ReadShared from a clean owner");

    from_slice(READ_SHARED, 3, 4, a, 9, value(1), STATE_S);
    filter_is(a, 1, 0, 16'h000e, "ReadShared on a shared entry");

    // Dirty owner: passed on as S and written to the slice
    make_modified(b, value(2), value(3));
    model.request(READ_SHARED, 2, 5, b, 7, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, b, 11);
    model.snoop_response(1, 11, KEEPS_S, 1'b1, 1'b1, value(3));
    model.completion(2, 5, COMP_DATA, STATE_S, 1'b0, 11, value(3));
    model.slice_aw(11, b, 7);
    model.slice_w(value(3), ALL);
    model.comp_ack(11);
    model.slice_b(11, RESP_OKAY);
    filter_is(b, 1, 0, 16'h0006, "ReadShared from a dirty owner");
    from_slice(READ_SHARED, 4, 6, b, 12, value(3), STATE_S);

    // Owner dropped the line: slice read after the response
    from_slice(READ_SHARED, 1, 7, c, 13, value(4), STATE_E);
    model.node_drop(1, c);
    model.request(READ_SHARED, 2, 8, c, 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, c, 14);
    model.snoop_response(1, 14, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_ar(14, c, 0);
    model.slice_r(14, value(4), RESP_OKAY);
    model.completion(2, 8, COMP_DATA, STATE_S, 1'b0, 14, value(4));
    model.comp_ack(14);
    filter_is(c, 1, 0, 16'h0006, "ReadShared after the owner dropped the line");
    clean("ReadShared cells");

    // Wrong grant, early read, missing write
    start();
    quiet();
    model.request(READ_SHARED, 1, 1, a, 0, '0, '0, SLICE);
    model.slice_ar(4, a, 0);
    model.slice_r(4, value(1), RESP_OKAY);
    model.completion(1, 1, COMP_DATA, STATE_S, 1'b0, 4, value(1));
    flagged("ReadShared miss granted S", "expected opcode 1 state E");

    start();
    make_modified(b, value(2), value(3));
    quiet();
    model.request(READ_SHARED, 2, 5, b, 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, b, 11);
    model.slice_ar(11, b, 0);
    flagged("slice read before the owner answered", "before the snoop responses");

    start();
    make_modified(b, value(2), value(3));
    quiet();
    model.request(READ_SHARED, 2, 5, b, 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, b, 11);
    model.snoop_response(1, 11, KEEPS_S, 1'b1, 1'b1, value(3));
    model.completion(2, 5, COMP_DATA, STATE_S, 1'b0, 11, value(3));
    model.comp_ack(11);
    model.final_check();
    flagged("dirty data never written to the slice", "slice write");

    start();
    make_modified(b, value(2), value(3));
    quiet();
    model.request(READ_SHARED, 2, 5, b, 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, b, 11);
    model.snoop_response(1, 11, KEEPS_S, 1'b1, 1'b1, value(3));
    model.completion(2, 5, COMP_DATA, STATE_S, 1'b0, 11, value(2));
    flagged("stale data passed on", "data other than its snoop response's");
  endtask

  // ReadUnique
  task automatic test_read_unique();
    bit [47:0] a = line_addr(1);
    bit [47:0] b = line_addr(2);

    start();
    from_slice(READ_UNIQUE, 3, 1, a, 5, value(1), STATE_E);
    filter_is(a, 1, 1, 16'h0008, "ReadUnique miss");

    model.node_drop(3, a);
    from_slice(READ_UNIQUE, 3, 2, a, 5, value(1), STATE_E);
    filter_is(a, 1, 1, 16'h0008, "ReadUnique on its own stale entry");

    // Sharers: invalidate and read at once
    make_shared(b, value(2));
    model.request(READ_UNIQUE, 3, 3, b, 2, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0006, b, 20);
    model.slice_ar(20, b, 2);
    model.snoop_response(2, 20, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_r(20, value(2), RESP_OKAY);
    model.snoop_response(1, 20, KEEPS_I, 1'b0, 1'b0, '0);
    model.completion(3, 3, COMP_DATA, STATE_E, 1'b0, 20, value(2));
    model.comp_ack(20);
    filter_is(b, 1, 1, 16'h0008, "ReadUnique on a shared entry");

    // Dirty owner: passed on as M
    model.node_store(3, b, value(5));
    model.request(READ_UNIQUE, 4, 4, b, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0008, b, 21);
    model.snoop_response(3, 21, KEEPS_I, 1'b1, 1'b1, value(5));
    model.completion(4, 4, COMP_DATA, STATE_M, 1'b0, 21, value(5));
    model.comp_ack(21);
    filter_is(b, 1, 1, 16'h0010, "ReadUnique from a dirty owner");
    clean("ReadUnique cells");
    flagged_quiet_drop();

    // Clean owner: slice read after the response
    start();
    from_slice(READ_UNIQUE, 4, 1, b, 5, value(2), STATE_E);
    model.request(READ_UNIQUE, 5, 2, b, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0010, b, 22);
    model.snoop_response(4, 22, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_ar(22, b, 0);
    model.slice_r(22, value(2), RESP_OKAY);
    model.completion(5, 2, COMP_DATA, STATE_E, 1'b0, 22, value(2));
    model.comp_ack(22);
    filter_is(b, 1, 1, 16'h0020, "ReadUnique from a clean owner");
    clean("ReadUnique from a clean owner");

    // The requester is never snooped, and every sharer is
    start();
    make_shared(b, value(2));
    quiet();
    model.request(READ_UNIQUE, 1, 3, b, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0006, b, 20);
    flagged("ReadUnique snoops its requester", "expected SnpInvalidate to 0x0004");

    start();
    make_shared(b, value(2));
    quiet();
    model.request(READ_UNIQUE, 3, 3, b, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, b, 20);
    flagged("ReadUnique misses a sharer", "misses node 2");

    // Completion before a held response
    start();
    make_shared(b, value(2));
    quiet();
    model.request(READ_UNIQUE, 3, 3, b, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0006, b, 20);
    model.slice_ar(20, b, 0);
    model.slice_r(20, value(2), RESP_OKAY);
    model.snoop_response(1, 20, KEEPS_I, 1'b0, 1'b0, '0);
    model.completion(3, 3, COMP_DATA, STATE_E, 1'b0, 20, value(2));
    flagged("ReadUnique completes before every response", "before every snoop response");
    flagged("unique grant while a sharer remains", "while node 2 may hold the line in S");
  endtask

  // A dirty line dropped silently is a requester fault
  task automatic flagged_quiet_drop();
    bit [47:0] d = line_addr(9);
    start();
    from_slice(READ_UNIQUE, 7, 40, d, 30, value(9), STATE_E);
    model.node_store(7, d, value(10));
    quiet();
    model.node_drop(7, d);
    check(model.error_count() == 1 && contains(model.last_error(), "drops dirty line"),
          "silent drop of a dirty line not flagged");
  endtask

  // Upgrade
  task automatic test_upgrade();
    bit [47:0] a = line_addr(1);

    start();
    make_shared(a, value(1));
    model.request(UPGRADE, 1, 3, a, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0004, a, 30);
    model.snoop_response(2, 30, KEEPS_I, 1'b0, 1'b0, '0);
    model.completion(1, 3, COMP, STATE_E, 1'b0, 30, '0);
    model.comp_ack(30);
    filter_is(a, 1, 1, 16'h0002, "Upgrade with another sharer");
    model.node_store(1, a, value(2));

    // Own unique entry: Comp at once
    model.request(UPGRADE, 1, 4, a, 0, '0, '0, SLICE);
    model.completion(1, 4, COMP, STATE_E, 1'b0, 31, '0);
    model.comp_ack(31);
    filter_is(a, 1, 1, 16'h0002, "Upgrade on its own unique entry");
    clean("Upgrade, sharer and own entry");

    // Sole sharer: no snoop
    start();
    make_shared(a, value(1));
    dataless(EVICT, 2, 3, a, 5);
    filter_is(a, 1, 0, 16'h0002, "Evict of one sharer");
    model.request(UPGRADE, 1, 4, a, 0, '0, '0, SLICE);
    model.completion(1, 4, COMP, STATE_E, 1'b0, 6, '0);
    model.comp_ack(6);
    filter_is(a, 1, 1, 16'h0002, "Upgrade by the sole sharer");
    clean("Upgrade by the sole sharer");

    // Miss and other owner: as ReadUnique
    start();
    from_slice(UPGRADE, 2, 1, a, 8, value(1), STATE_E);
    filter_is(a, 1, 1, 16'h0004, "Upgrade miss");
    model.node_store(2, a, value(3));
    model.request(UPGRADE, 1, 2, a, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0004, a, 8);
    model.snoop_response(2, 8, KEEPS_I, 1'b1, 1'b1, value(3));
    model.completion(1, 2, COMP_DATA, STATE_M, 1'b0, 8, value(3));
    model.comp_ack(8);
    filter_is(a, 1, 1, 16'h0002, "Upgrade on another owner");
    clean("Upgrade miss and other owner");

    // Shared without the requester: as ReadUnique
    start();
    make_shared(a, value(1));
    model.request(UPGRADE, 3, 3, a, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0006, a, 9);
    model.slice_ar(9, a, 0);
    model.snoop_response(1, 9, KEEPS_I, 1'b0, 1'b0, '0);
    model.snoop_response(2, 9, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_r(9, value(1), RESP_OKAY);
    model.completion(3, 3, COMP_DATA, STATE_E, 1'b0, 9, value(1));
    model.comp_ack(9);
    filter_is(a, 1, 1, 16'h0008, "Upgrade from outside the sharers");
    clean("Upgrade from outside the sharers");

    // Comp before the sharer's response
    start();
    make_shared(a, value(1));
    quiet();
    model.request(UPGRADE, 1, 3, a, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0004, a, 30);
    model.completion(1, 3, COMP, STATE_E, 1'b0, 30, '0);
    flagged("Upgrade completes before the sharer answers", "before every snoop response");

    start();
    make_shared(a, value(1));
    quiet();
    model.request(UPGRADE, 1, 3, a, 0, '0, '0, SLICE);
    model.completion(1, 3, COMP, STATE_E, 1'b0, 30, '0);
    model.final_check();
    flagged("Upgrade without its snoop", "waits for snoop");
  endtask

  // ReadOnce
  task automatic test_read_once();
    bit [47:0] a = line_addr(1);
    bit [47:0] b = line_addr(2);

    start();
    from_slice(READ_ONCE, 20, 1, a, 3, value(1), STATE_I);
    filter_is(a, 0, 0, '0, "ReadOnce miss");
    make_shared(a, value(1));
    from_slice(READ_ONCE, 21, 2, a, 3, value(1), STATE_I);
    filter_is(a, 1, 0, 16'h0006, "ReadOnce on a shared entry");

    // Dirty owner answers with data and keeps its line
    make_modified(b, value(2), value(3));
    model.request(READ_ONCE, 20, 3, b, 0, '0, '0, SLICE);
    model.snoop(SNOOP_ONCE, 16'h0002, b, 4);
    model.snoop_response(1, 4, KEEPS_UNIQUE, 1'b1, 1'b1, value(3));
    model.completion(20, 3, COMP_DATA, STATE_I, 1'b0, 4, value(3));
    filter_is(b, 1, 1, 16'h0002, "ReadOnce from a dirty owner");
    check(model.node_state(1, b) == STATE_M, "owner keeps M after SnpOnce");

    // Owner without the line: slice read
    model.node_store(1, b, value(4));
    model.request(WRITE_BACK, 1, 4, b, 0, value(4), ALL, SLICE);
    model.slice_aw(5, b, 0);
    model.slice_w(value(4), ALL);
    model.slice_b(5, RESP_OKAY);
    model.completion(1, 4, COMP, STATE_I, 1'b0, 5, '0);
    from_slice(READ_UNIQUE, 1, 5, b, 5, value(4), STATE_E);
    model.node_drop(1, b);
    model.request(READ_ONCE, 22, 6, b, 0, '0, '0, SLICE);
    model.snoop(SNOOP_ONCE, 16'h0002, b, 6);
    model.snoop_response(1, 6, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_ar(6, b, 0);
    model.slice_r(6, value(4), RESP_OKAY);
    model.completion(22, 6, COMP_DATA, STATE_I, 1'b0, 6, value(4));

    // Own stale entry: slice read
    from_slice(READ_UNIQUE, 3, 7, line_addr(3), 7, value(11), STATE_E);
    model.node_drop(3, line_addr(3));
    from_slice(READ_ONCE, 3, 8, line_addr(3), 7, value(11), STATE_I);
    filter_is(line_addr(3), 1, 1, 16'h0008, "ReadOnce leaves the filter alone");
    clean("ReadOnce cells");

    // No CompAck, and data the line never had
    start();
    quiet();
    from_slice(READ_ONCE, 20, 1, a, 3, value(1), STATE_I);
    model.comp_ack(3);
    flagged("CompAck after ReadOnce", "expects none");

    start();
    make_modified(b, value(2), value(3));
    quiet();
    model.request(READ_ONCE, 20, 3, b, 0, '0, '0, SLICE);
    model.snoop(SNOOP_ONCE, 16'h0002, b, 4);
    model.snoop_response(1, 4, KEEPS_UNIQUE, 1'b1, 1'b1, value(2));
    model.completion(20, 3, COMP_DATA, STATE_I, 1'b0, 4, value(2));
    flagged("stale snoop data", "other than the latest store");
    flagged("ReadOnce of a stale value", "never had since the request");

    start();
    make_shared(a, value(1));
    quiet();
    model.request(READ_ONCE, 20, 3, a, 0, '0, '0, SLICE);
    model.snoop(SNOOP_ONCE, 16'h0006, a, 4);
    flagged("SnpOnce to sharers", "needs no snoop");
  endtask

  // WriteUnique
  task automatic test_write_unique();
    bit [47:0] a = line_addr(1);
    bit [47:0] b = line_addr(2);
    bit [63:0] strb = 64'h00ff_0000_f0f0_0001;
    bit [511:0] merged;

    start();
    model.preload(a, value(1));
    model.request(WRITE_UNIQUE, 20, 1, a, 6, value(2), strb, SLICE);
    model.slice_aw(10, a, 6);
    model.slice_w(value(2), strb);
    model.slice_b(10, RESP_OKAY);
    model.completion(20, 1, COMP, STATE_I, 1'b0, 10, '0);
    filter_is(a, 0, 0, '0, "WriteUnique miss");
    merged = merge_line(value(1), value(2), strb);
    from_slice(READ_SHARED, 1, 2, a, 10, merged, STATE_E);

    // Sharers: invalidate, then write with strobes
    model.request(READ_SHARED, 2, 3, a, 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, a, 11);
    model.snoop_response(1, 11, KEEPS_S, 1'b1, 1'b0, merged);
    model.completion(2, 3, COMP_DATA, STATE_S, 1'b0, 11, merged);
    model.comp_ack(11);
    model.node_drop(2, a);
    model.request(WRITE_UNIQUE, 2, 4, a, 0, value(3), strb, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, a, 12);
    model.snoop_response(1, 12, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_aw(12, a, 0);
    model.slice_w(value(3), strb);
    model.slice_b(12, RESP_OKAY);
    model.completion(2, 4, COMP, STATE_I, 1'b0, 12, '0);
    filter_is(a, 0, 0, '0, "WriteUnique on a shared entry");

    // Dirty owner: merged under the strobes, full-line write
    make_modified(b, value(4), value(5));
    model.request(WRITE_UNIQUE, 21, 5, b, 0, value(6), strb, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, b, 13);
    model.snoop_response(1, 13, KEEPS_I, 1'b1, 1'b1, value(5));
    model.slice_aw(13, b, 0);
    model.slice_w(merge_line(value(5), value(6), strb), ALL);
    model.slice_b(13, RESP_OKAY);
    model.completion(21, 5, COMP, STATE_I, 1'b0, 13, '0);
    filter_is(b, 0, 0, '0, "WriteUnique on a dirty owner");
    from_slice(READ_SHARED, 3, 6, b, 13, merge_line(value(5), value(6), strb), STATE_E);

    // Clean owner: strobes only
    model.request(WRITE_UNIQUE, 21, 7, b, 0, value(7), strb, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0008, b, 14);
    model.snoop_response(3, 14, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_aw(14, b, 0);
    model.slice_w(value(7), strb);
    model.slice_b(14, RESP_OKAY);
    model.completion(21, 7, COMP, STATE_I, 1'b0, 14, '0);

    // Own stale entry: no snoop
    from_slice(READ_SHARED, 3, 8, b, 14, merge_line(merge_line(value(5), value(6), strb),
                                                    value(7), strb), STATE_E);
    model.node_drop(3, b);
    model.request(WRITE_UNIQUE, 3, 9, b, 0, value(8), strb, SLICE);
    model.slice_aw(15, b, 0);
    model.slice_w(value(8), strb);
    model.slice_b(15, RESP_OKAY);
    model.completion(3, 9, COMP, STATE_I, 1'b0, 15, '0);
    filter_is(b, 0, 0, '0, "WriteUnique on its own stale entry");
    clean("WriteUnique cells");

    // Comp before B, write before the responses, request bytes lost in the merge
    start();
    quiet();
    model.request(WRITE_UNIQUE, 20, 1, a, 0, value(2), strb, SLICE);
    model.slice_aw(10, a, 0);
    model.slice_w(value(2), strb);
    model.completion(20, 1, COMP, STATE_I, 1'b0, 10, '0);
    flagged("WriteUnique completes before B", "before the slice's B");

    start();
    make_shared(a, value(1));
    quiet();
    model.request(WRITE_UNIQUE, 20, 1, a, 0, value(2), strb, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0006, a, 10);
    model.slice_aw(10, a, 0);
    flagged("WriteUnique writes before the responses", "before the snoop responses");

    start();
    make_modified(b, value(4), value(5));
    quiet();
    model.request(WRITE_UNIQUE, 21, 5, b, 0, value(6), strb, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, b, 13);
    model.snoop_response(1, 13, KEEPS_I, 1'b1, 1'b1, value(5));
    model.slice_aw(13, b, 0);
    model.slice_w(merge_line(value(6), value(5), strb), ALL);
    flagged("merge with the owner's bytes winning", "wrong data");
  endtask

  // WriteBack and Evict
  task automatic test_write_back_evict();
    bit [47:0] a = line_addr(1);
    bit [47:0] b = line_addr(2);

    start();
    make_modified(a, value(1), value(2));
    model.request(WRITE_BACK, 1, 4, a, 3, value(2), ALL, SLICE);
    model.slice_aw(2, a, 3);
    model.slice_w(value(2), ALL);
    model.slice_b(2, RESP_OKAY);
    model.completion(1, 4, COMP, STATE_I, 1'b0, 2, '0);
    filter_is(a, 0, 0, '0, "WriteBack of its own unique entry");
    check(model.node_state(1, a) == STATE_I, "WriteBack leaves the node without the line");

    dataless(WRITE_BACK, 1, 5, a, 2);
    from_slice(READ_SHARED, 3, 6, a, 2, value(2), STATE_E);
    dataless(WRITE_BACK, 1, 7, a, 2);
    filter_is(a, 1, 1, 16'h0008, "WriteBack on another owner");

    make_shared(b, value(3));
    dataless(WRITE_BACK, 3, 8, b, 2);
    filter_is(b, 1, 0, 16'h0006, "WriteBack from outside the sharers");
    dataless(WRITE_BACK, 1, 9, b, 2);
    filter_is(b, 1, 0, 16'h0004, "WriteBack from a sharer");

    dataless(EVICT, 3, 10, b, 2);
    filter_is(b, 1, 0, 16'h0004, "Evict from outside the sharers");
    dataless(EVICT, 2, 11, b, 2);
    filter_is(b, 0, 0, '0, "Evict of the last sharer");
    dataless(EVICT, 2, 12, b, 2);
    model.node_drop(3, a);
    dataless(EVICT, 1, 13, a, 2);
    filter_is(a, 1, 1, 16'h0008, "Evict on another owner");
    dataless(EVICT, 3, 14, a, 2);
    filter_is(a, 0, 0, '0, "Evict of its own unique entry");
    clean("WriteBack and Evict cells");

    start();
    make_modified(a, value(1), value(2));
    quiet();
    model.request(WRITE_BACK, 1, 4, a, 3, value(2), ALL, SLICE);
    model.completion(1, 4, COMP, STATE_I, 1'b0, 2, '0);
    flagged("WriteBack that drops the data", "before the slice's B");

    start();
    quiet();
    model.request(WRITE_BACK, 1, 4, a, 3, value(2), ALL, SLICE);
    model.slice_aw(2, a, 3);
    flagged("WriteBack on a miss writes the slice", "needs none");
  endtask

  // Allocation whose victim's holders answer without data
  task automatic evict_clean(int node, int tag, bit [47:0] victim, bit [15:0] targets, int cls);
    model.request(READ_SHARED, node, tag, line_addr(tag), cls, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, targets, victim, 70);
    for (int holder = 0; holder < 16; holder++)
      if (targets[holder]) model.snoop_response(holder, 70, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_ar(6, line_addr(tag), cls);
    model.slice_r(6, value(tag), RESP_OKAY);
    model.completion(node, tag, COMP_DATA, STATE_E, 1'b0, 6, value(tag));
    model.comp_ack(6);
  endtask

  // Victims and NRU, one set of 16 ways
  task automatic test_victims();
    bit [47:0] v;
    bit [47:0] y;

    start(1'b1, 1);
    for (int tag = 0; tag < 16; tag++)
      from_slice(READ_SHARED, 1, tag, line_addr(tag), tag, value(tag), STATE_E);
    check(model.filter_way(line_addr(5)) == 5, "sixteenth way filled in order");
    check(model.nru_row(0) == 16'h8000, $sformatf("NRU row 0x%h after filling the set, expected 0x8000",
                                                  model.nru_row(0)));

    // ReadOnce leaves NRU alone, a hit sets the way
    model.request(READ_ONCE, 20, 16, line_addr(3), 0, '0, '0, SLICE);
    model.snoop(SNOOP_ONCE, 16'h0002, line_addr(3), 1);
    model.snoop_response(1, 1, KEEPS_UNIQUE, 1'b1, 1'b0, value(3));
    model.completion(20, 16, COMP_DATA, STATE_I, 1'b0, 1, value(3));
    check(model.nru_row(0) == 16'h8000, "ReadOnce changed NRU");
    model.request(READ_SHARED, 2, 17, line_addr(3), 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, line_addr(3), 1);
    model.snoop_response(1, 1, KEEPS_S, 1'b1, 1'b0, value(3));
    model.completion(2, 17, COMP_DATA, STATE_S, 1'b0, 1, value(3));
    model.comp_ack(1);
    check(model.nru_row(0) == 16'h8008, $sformatf("NRU row 0x%h after a hit on way 3",
                                                  model.nru_row(0)));

    // Allocation evicts way 0, clean holder
    y = line_addr(16);
    model.request(READ_SHARED, 4, 18, y, 9, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, line_addr(0), 64);
    model.slice_ar(2, y, 9);
    model.slice_r(2, value(16), RESP_OKAY);
    model.completion(4, 18, COMP_DATA, STATE_E, 1'b0, 2, value(16));
    model.comp_ack(2);
    model.snoop_response(1, 64, KEEPS_I, 1'b0, 1'b0, '0);
    check(model.filter_way(y) == 0 && !model.filter_valid(line_addr(0)),
          "first victim is way 0");
    check(model.nru_row(0) == 16'h8009, "allocation sets its way's NRU bit");

    // An invalid way is taken before any victim, and Evict leaves NRU alone
    dataless(EVICT, 1, 19, line_addr(7), 3);
    check(model.nru_row(0) == 16'h8009, "Evict changed NRU");
    from_slice(READ_SHARED, 4, 20, line_addr(17), 3, value(17), STATE_E);
    check(model.filter_way(line_addr(17)) == 7, "invalid way 7 taken first");

    // Node 1 makes way 1 dirty
    v = line_addr(1);
    model.request(UPGRADE, 1, 21, v, 0, '0, '0, SLICE);
    model.completion(1, 21, COMP, STATE_E, 1'b0, 4, '0);
    model.comp_ack(4);
    model.node_store(1, v, value(41));
    check(model.nru_row(0) == 16'h808b, $sformatf("NRU row 0x%h", model.nru_row(0)));

    // Lowest valid way with a clear NRU bit
    model.request(READ_UNIQUE, 5, 22, line_addr(18), 12, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, line_addr(2), 79);
    model.slice_ar(5, line_addr(18), 12);
    model.slice_r(5, value(18), RESP_OKAY);
    model.snoop_response(1, 79, KEEPS_I, 1'b0, 1'b0, '0);
    model.completion(5, 22, COMP_DATA, STATE_E, 1'b0, 5, value(18));
    model.comp_ack(5);
    check(model.filter_way(line_addr(18)) == 2, "NRU-clear way 2 is the victim");

    // Ways 4 to 14 but 7 go next, and setting way 14 leaves only its bit
    for (int tag = 19; tag < 29; tag++) begin
      int way = tag < 22 ? tag - 15 : tag - 14;
      evict_clean(6, tag, line_addr(way), 16'h0002, 13);
    end
    check(model.nru_row(0) == 16'h4000, $sformatf("NRU row 0x%h after the wrap, expected 0x4000",
                                                  model.nru_row(0)));
    evict_clean(6, 29, y, 16'h0010, 13);
    check(model.nru_row(0) == 16'h4001, $sformatf("NRU row 0x%h", model.nru_row(0)));

    // Dirty victim: written back by the BIB in the evicting request's class
    model.request(READ_SHARED, 6, 30, line_addr(30), 14, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, v, 66);
    model.slice_ar(6, line_addr(30), 14);
    model.slice_r(6, value(30), RESP_OKAY);
    model.completion(6, 30, COMP_DATA, STATE_E, 1'b0, 6, value(30));
    model.comp_ack(6);
    model.snoop_response(1, 66, KEEPS_I, 1'b1, 1'b1, value(41));
    model.slice_aw(66, v, 14);
    model.slice_w(value(41), ALL);
    model.slice_b(66, RESP_OKAY);
    check(model.nru_row(0) == 16'h4003, $sformatf("NRU row 0x%h", model.nru_row(0)));

    // The written-back line comes from the slice
    model.request(READ_SHARED, 2, 31, v, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0020, line_addr(18), 67);
    model.slice_ar(8, v, 0);
    model.snoop_response(5, 67, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_r(8, value(41), RESP_OKAY);
    model.completion(2, 31, COMP_DATA, STATE_E, 1'b0, 8, value(41));
    model.comp_ack(8);
    clean("victims and NRU");

    // Wrong victim, wrong class, stale memory
    start(1'b1, 1);
    for (int tag = 0; tag < 16; tag++)
      from_slice(READ_SHARED, 1, tag, line_addr(tag), tag, value(tag), STATE_E);
    quiet();
    model.request(READ_SHARED, 4, 18, line_addr(16), 9, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, line_addr(15), 64);
    flagged("victim with its NRU bit set", "expected victim line");

    start(1'b1, 1);
    for (int tag = 0; tag < 16; tag++)
      from_slice(READ_SHARED, 1, tag, line_addr(tag), tag, value(tag), STATE_E);
    model.request(READ_SHARED, 4, 18, line_addr(16), 9, '0, '0, SLICE);
    model.slice_ar(2, line_addr(16), 9);
    model.slice_r(2, value(16), RESP_OKAY);
    model.completion(4, 18, COMP_DATA, STATE_E, 1'b0, 2, value(16));
    model.comp_ack(2);
    quiet();
    model.final_check();
    flagged("eviction without its back-invalidation", "back-invalidation of line");

    start(1'b1, 1);
    for (int tag = 0; tag < 16; tag++)
      from_slice(READ_SHARED, 1, tag, line_addr(tag), tag, value(tag), STATE_E);
    model.node_store(1, line_addr(0), value(41));
    model.request(READ_SHARED, 4, 18, line_addr(16), 9, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, line_addr(0), 64);
    model.snoop_response(1, 64, KEEPS_I, 1'b1, 1'b1, value(41));
    quiet();
    model.slice_aw(64, line_addr(0), 4);
    flagged("BIB write in another class", "expected 9");
    model.slice_w(value(41), ALL);
    model.slice_b(64, RESP_OKAY);
    model.slice_ar(2, line_addr(0), 9);
    flagged("read of the line the BIB holds", "which has no request in flight");
  endtask


  // Refused requests get an error completion and touch nothing
  task automatic test_refused();
    bit [47:0] a = line_addr(1);
    bit [47:0] other_slice = {a[47:9], 3'(SLICE ^ 1), 6'd0};

    start();
    model.request(READ_SHARED, 1, 1, other_slice, 0, '0, '0, SLICE);
    model.completion(1, 1, COMP_DATA, STATE_I, 1'b1, 0, '0);
    model.request(WRITE_UNIQUE, 20, 2, other_slice, 0, value(1), ALL, SLICE);
    model.completion(20, 2, COMP, STATE_I, 1'b1, 0, '0);
    foreach (refused_ops[i]) begin
      int op = refused_ops[i];
      model.request(op, 20, 3 + i, a, 0, value(1), ALL, SLICE);
      model.completion(20, 3 + i, op == READ_SHARED || op == READ_UNIQUE ? COMP_DATA : COMP,
                       STATE_I, 1'b1, 0, '0);
    end
    model.request(7, 1, 9, a, 0, '0, '0, SLICE);
    model.completion(1, 9, COMP, STATE_I, 1'b1, 0, '0);
    filter_is(a, 0, 0, '0, "refused requests");
    from_slice(READ_SHARED, 1, 10, a, 1, value(1), STATE_E);
    clean("refused requests");

    start();
    quiet();
    model.request(READ_UNIQUE, 20, 1, a, 0, '0, '0, SLICE);
    model.completion(20, 1, COMP_DATA, STATE_E, 1'b0, 0, value(1));
    flagged("ReadUnique from a non-caching node served", "expected opcode 1 state I error 1");

    start();
    quiet();
    model.request(7, 1, 1, a, 0, '0, '0, SLICE);
    model.completion(1, 1, COMP, STATE_I, 1'b1, 0, '0);
    model.comp_ack(0);
    flagged("CompAck after an error completion", "expects none");

    start();
    quiet();
    model.request(READ_SHARED, 1, 1, other_slice, 0, '0, '0, SLICE);
    model.slice_ar(0, other_slice, 0);
    flagged("request for another slice reads the slice", "not a line of slice");
  endtask

  // Slice R and B errors
  task automatic test_slice_errors();
    bit [47:0] a = line_addr(1);
    bit [47:0] b = line_addr(2);

    start();
    model.request(READ_SHARED, 1, 1, a, 0, '0, '0, SLICE);
    model.slice_ar(3, a, 0);
    model.slice_r(3, '0, 2);
    model.completion(1, 1, COMP_DATA, STATE_I, 1'b1, 3, '0);
    filter_is(a, 1, 1, 16'h0002, "ReadShared with an R error keeps its entry");
    model.request(READ_SHARED, 2, 2, a, 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, a, 3);
    model.snoop_response(1, 3, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_ar(3, a, 0);
    model.slice_r(3, value(1), RESP_OKAY);
    model.completion(2, 2, COMP_DATA, STATE_S, 1'b0, 3, value(1));
    model.comp_ack(3);

    model.request(WRITE_UNIQUE, 20, 3, b, 0, value(2), ALL, SLICE);
    model.slice_aw(4, b, 0);
    model.slice_w(value(2), ALL);
    model.slice_b(4, 2);
    model.completion(20, 3, COMP, STATE_I, 1'b1, 4, '0);

    make_modified(b, value(3), value(4));
    model.request(WRITE_BACK, 1, 4, b, 0, value(4), ALL, SLICE);
    model.slice_aw(5, b, 0);
    model.slice_w(value(4), ALL);
    model.slice_b(5, 3);
    model.completion(1, 4, COMP, STATE_I, 1'b1, 5, '0);

    // A failed dirty-data write is only logged
    make_modified(b, value(5), value(6));
    model.request(READ_SHARED, 2, 5, b, 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, b, 6);
    model.snoop_response(1, 6, KEEPS_S, 1'b1, 1'b1, value(6));
    model.completion(2, 5, COMP_DATA, STATE_S, 1'b0, 6, value(6));
    model.comp_ack(6);
    model.slice_aw(6, b, 0);
    model.slice_w(value(6), ALL);
    model.slice_b(6, 2);
    clean("slice errors");

    start();
    quiet();
    model.request(READ_SHARED, 1, 1, a, 0, '0, '0, SLICE);
    model.slice_ar(3, a, 0);
    model.slice_r(3, '0, 2);
    model.completion(1, 1, COMP_DATA, STATE_E, 1'b0, 3, '0);
    flagged("R error hidden", "expected opcode 1 state I error 1");

    start();
    quiet();
    model.request(READ_SHARED, 1, 1, a, 0, '0, '0, SLICE);
    model.slice_ar(3, a, 0);
    model.slice_r(3, '0, 2);
    model.completion(1, 1, COMP_DATA, STATE_I, 1'b1, 3, '0);
    model.comp_ack(3);
    flagged("CompAck after an R error", "expects none");

    start();
    quiet();
    model.request(WRITE_UNIQUE, 20, 3, b, 0, value(2), ALL, SLICE);
    model.slice_aw(4, b, 0);
    model.slice_w(value(2), ALL);
    model.slice_b(4, 2);
    model.completion(20, 3, COMP, STATE_I, 1'b0, 4, '0);
    flagged("B error hidden", "expected opcode 0 state I error 1");
  endtask

  // WriteBack meeting a snoop of its own line, any mode
  task automatic test_write_back_races();
    bit [47:0] x = line_addr(1);

    // SnpShared: the WriteBack copy gives the dirty line and the WriteBack is dropped
    start(1'b0);
    make_modified(x, value(1), value(2));
    model.request(READ_SHARED, 2, 10, x, 0, '0, '0, SLICE);
    model.request(WRITE_BACK, 1, 11, x, 1, value(2), ALL, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, x, 20);
    model.snoop_response(1, 20, KEEPS_I, 1'b1, 1'b1, value(2));
    model.completion(2, 10, COMP_DATA, STATE_S, 1'b0, 20, value(2));
    model.slice_aw(20, x, 0);
    model.comp_ack(20);
    model.slice_w(value(2), ALL);
    model.slice_b(20, RESP_OKAY);
    model.completion(1, 11, COMP, STATE_I, 1'b0, 21, '0);
    filter_is(x, 1, 0, 16'h0004, "WriteBack after SnpShared");
    from_slice(READ_SHARED, 3, 12, x, 22, value(2), STATE_S);
    clean("WriteBack race with SnpShared");

    // SnpInvalidate: the line goes on as M
    start(1'b0);
    make_modified(x, value(1), value(2));
    model.request(READ_UNIQUE, 2, 10, x, 0, '0, '0, SLICE);
    model.request(WRITE_BACK, 1, 11, x, 1, value(2), ALL, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, x, 20);
    model.snoop_response(1, 20, KEEPS_I, 1'b1, 1'b1, value(2));
    model.completion(2, 10, COMP_DATA, STATE_M, 1'b0, 20, value(2));
    model.comp_ack(20);
    model.completion(1, 11, COMP, STATE_I, 1'b0, 21, '0);
    filter_is(x, 1, 1, 16'h0004, "WriteBack after SnpInvalidate");
    check(model.node_state(2, x) == STATE_M, "new owner holds M");
    clean("WriteBack race with SnpInvalidate");

    // SnpOnce: the copy answers and the WriteBack still writes
    start(1'b0);
    make_modified(x, value(1), value(2));
    model.request(READ_ONCE, 20, 10, x, 0, '0, '0, SLICE);
    model.request(WRITE_BACK, 1, 11, x, 1, value(2), ALL, SLICE);
    model.snoop(SNOOP_ONCE, 16'h0002, x, 20);
    model.snoop_response(1, 20, KEEPS_UNIQUE, 1'b1, 1'b1, value(2));
    model.completion(20, 10, COMP_DATA, STATE_I, 1'b0, 20, value(2));
    model.slice_aw(21, x, 1);
    model.slice_w(value(2), ALL);
    model.slice_b(21, RESP_OKAY);
    model.completion(1, 11, COMP, STATE_I, 1'b0, 21, '0);
    filter_is(x, 0, 0, '0, "WriteBack after SnpOnce");
    clean("WriteBack race with SnpOnce");

    // Evict: the clean copy answers I
    start(1'b0);
    from_slice(READ_SHARED, 1, 1, x, 3, value(1), STATE_E);
    model.request(READ_SHARED, 2, 10, x, 0, '0, '0, SLICE);
    model.request(EVICT, 1, 11, x, 1, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, x, 20);
    model.snoop_response(1, 20, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_ar(20, x, 0);
    model.slice_r(20, value(1), RESP_OKAY);
    model.completion(2, 10, COMP_DATA, STATE_S, 1'b0, 20, value(1));
    model.comp_ack(20);
    model.completion(1, 11, COMP, STATE_I, 1'b0, 21, '0);
    filter_is(x, 1, 0, 16'h0004, "Evict after SnpShared");
    clean("Evict race");

    // The dropped WriteBack must not write
    start(1'b0);
    make_modified(x, value(1), value(2));
    quiet();
    model.request(READ_UNIQUE, 2, 10, x, 0, '0, '0, SLICE);
    model.request(WRITE_BACK, 1, 11, x, 1, value(2), ALL, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, x, 20);
    model.snoop_response(1, 20, KEEPS_I, 1'b1, 1'b1, value(2));
    model.completion(2, 10, COMP_DATA, STATE_M, 1'b0, 20, value(2));
    model.comp_ack(20);
    model.slice_aw(21, x, 1);
    flagged("stale WriteBack written", "needs none");
  endtask

  // Two Upgrades of one line: the second finds the line gone
  task automatic test_upgrade_lost();
    bit [47:0] x = line_addr(1);

    start(1'b0);
    make_shared(x, value(1));
    model.request(UPGRADE, 2, 10, x, 0, '0, '0, SLICE);
    model.request(UPGRADE, 1, 11, x, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, x, 20);
    model.snoop_response(1, 20, KEEPS_I, 1'b0, 1'b0, '0);
    model.completion(2, 10, COMP, STATE_E, 1'b0, 20, '0);
    model.comp_ack(20);
    model.node_store(2, x, value(3));
    model.snoop(SNOOP_INVALIDATE, 16'h0004, x, 21);
    model.snoop_response(2, 21, KEEPS_I, 1'b1, 1'b1, value(3));
    model.completion(1, 11, COMP_DATA, STATE_M, 1'b0, 21, value(3));
    model.comp_ack(21);
    filter_is(x, 1, 1, 16'h0002, "lost Upgrade");
    clean("lost Upgrade");

    start(1'b0);
    make_shared(x, value(1));
    model.request(UPGRADE, 2, 10, x, 0, '0, '0, SLICE);
    model.request(UPGRADE, 1, 11, x, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, x, 20);
    model.snoop_response(1, 20, KEEPS_I, 1'b0, 1'b0, '0);
    model.completion(2, 10, COMP, STATE_E, 1'b0, 20, '0);
    model.comp_ack(20);
    quiet();
    model.completion(1, 11, COMP, STATE_E, 1'b0, 21, '0);
    flagged("dataless Comp for a lost Upgrade", "no longer holds the line");
    flagged("lost Upgrade without its snoop", "before every snoop response");
  endtask

  // Back-invalidation meets a WriteBack waiting on the same line, any mode
  task automatic test_back_invalidation();
    bit [47:0] v = line_addr(1);
    bit [47:0] y = line_addr(2);

    start(1'b0);
    make_modified(v, value(1), value(2));
    model.request(READ_SHARED, 4, 10, y, 3, '0, '0, SLICE);
    model.request(WRITE_BACK, 1, 11, v, 1, value(2), ALL, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, v, 64);
    model.slice_ar(7, y, 3);
    model.snoop_response(1, 64, KEEPS_I, 1'b1, 1'b1, value(2));
    model.slice_r(7, value(9), RESP_OKAY);
    model.slice_aw(64, v, 3);
    model.completion(4, 10, COMP_DATA, STATE_E, 1'b0, 7, value(9));
    model.slice_w(value(2), ALL);
    model.comp_ack(7);
    model.slice_b(64, RESP_OKAY);
    model.completion(1, 11, COMP, STATE_I, 1'b0, 8, '0);
    filter_is(v, 0, 0, '0, "WriteBack after its line was evicted");
    from_slice(READ_SHARED, 3, 12, v, 9, value(2), STATE_E);
    clean("back-invalidation with a WriteBack waiting");

    // The next request on an evicted line waits for the BIB entry
    start(1'b0);
    make_modified(v, value(1), value(2));
    model.request(READ_SHARED, 4, 10, y, 3, '0, '0, SLICE);
    model.request(READ_SHARED, 3, 11, v, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, v, 64);
    model.snoop_response(1, 64, KEEPS_I, 1'b1, 1'b1, value(2));
    quiet();
    model.slice_ar(8, v, 0);
    flagged("read of an evicted line before its write", "while a BIB entry holds it");

    // A lookup that missed the eviction in flight
    start(1'b0);
    make_modified(v, value(1), value(2));
    quiet();
    model.request(READ_SHARED, 4, 10, y, 3, '0, '0, SLICE);
    model.request(READ_SHARED, 3, 11, v, 0, '0, '0, SLICE);
    model.slice_ar(8, v, 0);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, v, 64);
    flagged("victim line read from the slice", "before the snoop responses");
    flagged("victim with an active transaction", "is active on it");

    // Back-invalidation that misses a holder
    start(1'b0);
    make_shared(v, value(1));
    quiet();
    model.snoop(SNOOP_INVALIDATE, 16'h0002, v, 64);
    flagged("back-invalidation with part of the presence", "the filter has presence 0x0006");
    flagged("back-invalidation misses a sharer", "misses node 2");
  endtask

  // Per-line order: WriteBack then ReadShared from one node in two classes
  task automatic test_line_order();
    bit [47:0] x = line_addr(1);
    bit [47:0] z = line_addr(2);

    start(1'b0);
    make_modified(x, value(1), value(2));
    model.request(WRITE_BACK, 1, 10, x, 1, value(2), ALL, SLICE);
    model.request(READ_SHARED, 1, 11, x, 2, '0, '0, SLICE);
    model.request(READ_SHARED, 5, 12, z, 2, '0, '0, SLICE);
    model.slice_ar(30, z, 2);
    model.slice_aw(31, x, 1);
    model.slice_w(value(2), ALL);
    model.slice_r(30, value(7), RESP_OKAY);
    model.completion(5, 12, COMP_DATA, STATE_E, 1'b0, 30, value(7));
    model.slice_b(31, RESP_OKAY);
    model.completion(1, 10, COMP, STATE_I, 1'b0, 31, '0);
    model.comp_ack(30);
    model.slice_ar(31, x, 2);
    model.slice_r(31, value(2), RESP_OKAY);
    model.completion(1, 11, COMP_DATA, STATE_E, 1'b0, 31, value(2));
    model.comp_ack(31);
    clean("WriteBack then ReadShared");

    start(1'b0);
    make_modified(x, value(1), value(2));
    quiet();
    model.request(WRITE_BACK, 1, 10, x, 1, value(2), ALL, SLICE);
    model.request(READ_SHARED, 1, 11, x, 2, '0, '0, SLICE);
    model.slice_ar(31, x, 2);
    flagged("ReadShared read before the WriteBack", "needs none");

    start(1'b0);
    make_modified(x, value(1), value(2));
    quiet();
    model.request(WRITE_BACK, 1, 10, x, 1, value(2), ALL, SLICE);
    model.request(READ_SHARED, 1, 11, x, 2, '0, '0, SLICE);
    model.completion(1, 11, COMP_DATA, STATE_E, 1'b0, 31, value(2));
    flagged("completion out of arrival order", "which arrived first");

    // Two lines may not share a tracker entry
    start(1'b0);
    quiet();
    model.request(READ_SHARED, 1, 1, x, 0, '0, '0, SLICE);
    model.request(READ_SHARED, 2, 2, z, 0, '0, '0, SLICE);
    model.slice_ar(9, x, 0);
    model.slice_ar(9, z, 0);
    flagged("entry used twice", "while another access uses it");
    model.completion(2, 2, COMP_DATA, STATE_E, 1'b0, 9, '0);
    flagged("completion with a busy entry", "which ReadShared node 1");
  endtask

  // Values, node copies and bookkeeping
  task automatic test_values();
    bit [47:0] x = line_addr(1);

    // A ReadOnce may see a store made after its request
    start(1'b0);
    make_modified(x, value(1), value(2));
    model.request(READ_ONCE, 20, 1, x, 0, '0, '0, SLICE);
    model.node_store(1, x, value(3));
    model.node_load(1, x, value(3));
    model.snoop(SNOOP_ONCE, 16'h0002, x, 5);
    model.snoop_response(1, 5, KEEPS_UNIQUE, 1'b1, 1'b1, value(3));
    model.completion(20, 1, COMP_DATA, STATE_I, 1'b0, 5, value(3));

    // Bad messages the home node logs and drops
    model.expect_dropped(3);
    model.snoop_response(7, 40, KEEPS_I, 1'b0, 1'b0, '0);
    model.comp_ack(12);
    make_shared(line_addr(2), value(4));
    model.request(READ_UNIQUE, 3, 2, line_addr(2), 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0006, line_addr(2), 6);
    model.snoop_response(1, 6, KEEPS_I, 1'b1, 1'b1, value(8));
    model.snoop_response(2, 6, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_ar(6, line_addr(2), 0);
    model.slice_r(6, value(4), RESP_OKAY);
    model.completion(3, 2, COMP_DATA, STATE_E, 1'b0, 6, value(4));
    model.comp_ack(6);
    clean("ReadOnce window and dropped messages");

    start();
    from_slice(READ_SHARED, 1, 1, x, 3, value(1), STATE_E);
    quiet();
    model.node_load(1, x, value(2));
    flagged("load of a stale value", "other than the latest store");
    model.node_load(2, x, value(1));
    flagged("load without a copy", "which it does not hold");

    start();
    make_shared(x, value(1));
    quiet();
    model.node_store(2, x, value(5));
    flagged("store to a shared copy", "without a unique copy");

    // A response that keeps S from an owner breaks the single writer
    start();
    from_slice(READ_SHARED, 1, 1, x, 3, value(1), STATE_E);
    quiet();
    model.request(READ_UNIQUE, 2, 2, x, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, x, 4);
    model.snoop_response(1, 4, KEEPS_S, 1'b0, 1'b0, '0);
    model.slice_ar(4, x, 0);
    model.slice_r(4, value(1), RESP_OKAY);
    model.completion(2, 2, COMP_DATA, STATE_E, 1'b0, 4, value(1));
    flagged("SnpInvalidate answered S", "does not fit a node in E");
    flagged("unique grant beside a sharer", "grants E while node 1 may hold");

    start();
    model.preload(x, value(1));
    quiet();
    model.request(READ_SHARED, 1, 1, x, 0, '0, '0, SLICE);
    model.slice_ar(3, x, 0);
    model.slice_r(3, value(2), RESP_OKAY);
    flagged("slice data other than the last write", "differs from the memory image");

    start();
    quiet();
    model.request(READ_SHARED, 1, 1, x, 0, '0, '0, SLICE);
    model.slice_ar(3, x, 0);
    model.request(READ_SHARED, 2, 2, line_addr(2), 0, '0, '0, SLICE);
    flagged("request before idle in exact mode", "before idle");
    model.slice_r(5, value(2), RESP_OKAY);
    flagged("R for no read", "has no read in flight");
    model.slice_b(5, RESP_OKAY);
    flagged("B for no write", "has no write in flight");
    model.slice_w(value(1), ALL);
    model.snoop_response(4, 9, KEEPS_I, 1'b0, 1'b0, '0);
    flagged("response to no snoop", "which no snoop expects");
    model.expect_dropped(1);
    model.final_check();
    flagged("W without AW", "W without AW");
    flagged("lost completion", "waits for R completion");
    flagged("expected drop never seen", "never came");
  endtask


  // Points the interface leaves open, and reset
  task automatic test_open_points();
    bit [47:0] x = line_addr(1);
    bit [47:0] z = line_addr(2);

    // EXOKAY is a normal response
    start();
    model.request(READ_SHARED, 1, 1, x, 0, '0, '0, SLICE);
    model.slice_ar(3, x, 0);
    model.slice_r(3, value(1), RESP_EXOKAY);
    model.completion(1, 1, COMP_DATA, STATE_E, 1'b0, 3, value(1));
    model.comp_ack(3);
    model.request(WRITE_UNIQUE, 20, 2, z, 0, value(2), ALL, SLICE);
    model.slice_aw(4, z, 0);
    model.slice_w(value(2), ALL);
    model.slice_b(4, RESP_EXOKAY);
    model.completion(20, 2, COMP, STATE_I, 1'b0, 4, '0);
    clean("EXOKAY responses");

    // A clean line returned to SnpInvalidate may be used
    start();
    from_slice(READ_SHARED, 1, 1, x, 3, value(1), STATE_E);
    model.expect_dropped(1);
    model.request(READ_UNIQUE, 2, 2, x, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, x, 4);
    model.snoop_response(1, 4, KEEPS_I, 1'b1, 1'b0, value(1));
    model.completion(2, 2, COMP_DATA, STATE_E, 1'b0, 4, value(1));
    model.comp_ack(4);
    clean("clean line to SnpInvalidate used");

    // or ignored
    start();
    from_slice(READ_SHARED, 1, 1, x, 3, value(1), STATE_E);
    model.expect_dropped(1);
    model.request(READ_UNIQUE, 2, 2, x, 0, '0, '0, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0002, x, 4);
    model.snoop_response(1, 4, KEEPS_I, 1'b1, 1'b0, value(1));
    model.slice_ar(4, x, 0);
    model.slice_r(4, value(1), RESP_OKAY);
    model.completion(2, 2, COMP_DATA, STATE_E, 1'b0, 4, value(1));
    model.comp_ack(4);
    clean("clean line to SnpInvalidate ignored");

    // Dirty data from a sharer is discarded: no merge, and no BIB write
    start(1'b0);
    make_shared(x, value(1));
    model.expect_dropped(2);
    model.request(WRITE_UNIQUE, 20, 3, x, 0, value(2), 64'h0f, SLICE);
    model.snoop(SNOOP_INVALIDATE, 16'h0006, x, 4);
    model.snoop_response(1, 4, KEEPS_I, 1'b1, 1'b1, value(9));
    model.snoop_response(2, 4, KEEPS_I, 1'b0, 1'b0, '0);
    model.slice_aw(4, x, 0);
    model.slice_w(value(2), 64'h0f);
    model.slice_b(4, RESP_OKAY);
    model.completion(20, 3, COMP, STATE_I, 1'b0, 4, '0);
    make_shared(z, value(3));
    model.snoop(SNOOP_INVALIDATE, 16'h0006, z, 70);
    model.snoop_response(2, 70, KEEPS_I, 1'b1, 1'b1, value(9));
    model.snoop_response(1, 70, KEEPS_I, 1'b0, 1'b0, '0);
    from_slice(READ_SHARED, 4, 4, z, 5, value(3), STATE_E);
    clean("dirty data from sharers discarded");

    // A slot has one slice access at a time
    start(1'b0);
    quiet();
    model.request(WRITE_UNIQUE, 20, 1, z, 0, value(2), ALL, SLICE);
    model.request(READ_SHARED, 1, 2, x, 0, '0, '0, SLICE);
    model.slice_aw(4, z, 0);
    model.slice_ar(4, x, 0);
    flagged("read and write on one slot", "while another access uses it");

    // A refused request holds an entry of its own
    start(1'b0);
    quiet();
    model.request(READ_SHARED, 1, 1, x, 0, '0, '0, SLICE);
    model.request(EVICT, 20, 2, x, 0, '0, '0, SLICE);
    model.slice_ar(4, x, 0);
    model.completion(20, 2, COMP, STATE_I, 1'b1, 4, '0);
    flagged("refused request on a busy entry", "carries home ID 4, which ReadShared");

    // Reset in mid-traffic, then traffic on the same lines
    start();
    make_modified(x, value(1), value(2));
    model.request(READ_SHARED, 2, 3, x, 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, x, 5);
    model.reset();
    check(model.idle() && !model.filter_valid(x), "reset leaves the model idle and empty");
    from_slice(READ_SHARED, 2, 3, x, 5, value(7), STATE_E);
    filter_is(x, 1, 1, 16'h0004, "first request after reset");
    clean("reset in mid-traffic");
  endtask

  // Event counters and filter error injection
  task automatic test_counters();
    bit [47:0] x = line_addr(1);
    bit [47:0] y = line_addr(2);
    bit [47:0] a = line_addr(3, 1);
    bit [47:0] b = line_addr(4, 1);
    bit [47:0] lost;

    start();
    make_shared(x, value(1));
    make_modified(y, value(2), value(3));
    model.request(READ_SHARED, 2, 5, y, 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, y, 6);
    model.snoop_response(1, 6, KEEPS_S, 1'b1, 1'b1, value(3));
    model.completion(2, 5, COMP_DATA, STATE_S, 1'b0, 6, value(3));
    model.slice_aw(6, y, 0);
    model.slice_w(value(3), ALL);
    model.slice_b(6, RESP_OKAY);
    model.comp_ack(6);
    model.request(7, 3, 1, x, 0, '0, '0, SLICE);
    model.completion(3, 1, COMP, STATE_I, 1'b1, 9, '0);
    check(model.expected_requests(READ_SHARED) == 3 && model.expected_requests(READ_UNIQUE) == 1 &&
          model.expected_requests(7) == 1, "requests counted by opcode, refused ones too");
    check(model.expected_hits() == 2 && model.expected_misses() == 2,
          $sformatf("hits %0d and misses %0d, expected 2 and 2", model.expected_hits(),
                    model.expected_misses()));
    check(model.expected_snoops() == 2 && model.expected_dirty_responses() == 1,
          "snoops and dirty responses counted");
    model.clear_counters();
    check(model.expected_requests(READ_SHARED) == 0 && model.expected_hits() == 0,
          "counters cleared");

    // A double-bit error planted by the allocation of b, found by the next lookup
    from_slice(READ_SHARED, 1, 6, a, 1, value(4), STATE_E);
    check(model.next_victim(1) == 1, "next victim of a set with one line is way 1");
    model.arm_injection(1'b1, 1);
    from_slice(READ_SHARED, 2, 7, b, 2, value(5), STATE_E);
    check(!model.injection_armed() && model.filter_way(b) == 1, "injection planted by the allocation");
    model.node_drop(2, b);
    from_slice(READ_SHARED, 3, 8, b, 3, value(5), STATE_E);
    check(model.expected_ecc_uncorrectable() == 1 && model.last_uncorrectable_way() == 1 &&
          model.last_uncorrectable_set() == 1 && model.last_line_lost(lost) && lost == b,
          "uncorrectable way found and its line lost");
    filter_is(b, 1, 1, 16'h0008, "lost line allocated again");
    check(model.expected_misses() == 3 && model.expected_hits() == 0, "lost line looked up as a miss");

    // A single-bit error in an invalid way changes nothing else
    model.arm_injection(1'b0, 9);
    from_slice(READ_SHARED, 4, 9, line_addr(5, 1), 4, value(6), STATE_E);
    model.request(READ_SHARED, 5, 10, a, 0, '0, '0, SLICE);
    model.snoop(SNOOP_SHARED, 16'h0002, a, 5);
    model.snoop_response(1, 5, KEEPS_S, 1'b1, 1'b0, value(4));
    model.completion(5, 10, COMP_DATA, STATE_S, 1'b0, 5, value(4));
    model.comp_ack(5);
    check(model.expected_ecc_corrected() == 1 && model.expected_ecc_uncorrectable() == 1,
          "corrected error counted once");
    clean("counters and injection");
  endtask

  initial begin
    test_read_shared();
    test_read_unique();
    test_upgrade();
    test_read_once();
    test_write_unique();
    test_write_back_evict();
    test_victims();
    test_refused();
    test_slice_errors();
    test_write_back_races();
    test_upgrade_lost();
    test_back_invalidation();
    test_line_order();
    test_values();
    test_open_points();
    test_counters();
    if (failures == 0) $display("TEST test_hn_ref PASSED (%0d checks)", checks);
    else $display("TEST test_hn_ref FAILED: %0d of %0d checks", failures, checks);
    $finish;
  end

endmodule
