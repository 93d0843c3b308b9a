// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl --top-module tb_hn_intake -Mdir build/hn_intake -o Vtb_hn_intake rtl/atc_quota_terms.v rtl/atc_fe_quota.v rtl/atc_fe_hold.v rtl/atc_hn_intake.v dv/hn/checkers/atc_hn_intake_chk.sv dv/hn/unit/io/tb_hn_intake.sv && build/hn_intake/Vtb_hn_intake +seed=1 +verilator+rand+reset+2

module tb_hn_intake;

  localparam int CYCLES = 20000;
  localparam int ENTRIES = 64;
  localparam int CLASSES = 16;
  localparam logic [2:0] SLICE = 3'd6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;

  always #5 clk = ~clk;

  logic         s_req_valid = 1'b0;
  logic         s_req_ready;
  logic [  2:0] s_req_opcode = '0;
  logic [  4:0] s_req_src = '0;
  logic [  7:0] s_req_txn_id = '0;
  logic [ 47:0] s_req_addr = '0;
  logic [  3:0] s_req_cls = '0;
  logic [511:0] s_req_data = '0;
  logic [ 63:0] s_req_strb = '0;
  logic [ 15:0] s_req_room;
  logic         alloc_valid;
  logic         alloc_ready = 1'b1;
  logic [  5:0] alloc_idx = '0;
  logic [  2:0] alloc_op;
  logic [  4:0] alloc_src;
  logic [  7:0] alloc_txn;
  logic [ 38:0] alloc_laddr;
  logic [  3:0] alloc_cls;
  logic         alloc_err;
  logic [  6:0] trk_free_count = 7'd64;
  logic         dbuf_wr_en;
  logic [  5:0] dbuf_wr_idx;
  logic [511:0] dbuf_wr_data;
  logic [ 63:0] dbuf_wr_strb;
  logic         err_valid;
  logic [ 55:0] err_rec;
  logic [111:0] cfg_trk_reserve;
  logic [111:0] cfg_trk_max;
  logic         ret_valid = 1'b0;
  logic [  5:0] ret_idx = '0;
  logic         ev_req_valid;
  logic [  2:0] ev_req_op;

  atc_hn_intake u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .slice_id       (SLICE),
      .init_done      (init_done),
      .s_req_valid    (s_req_valid),
      .s_req_ready    (s_req_ready),
      .s_req_opcode   (s_req_opcode),
      .s_req_src      (s_req_src),
      .s_req_txn_id   (s_req_txn_id),
      .s_req_addr     (s_req_addr),
      .s_req_cls      (s_req_cls),
      .s_req_data     (s_req_data),
      .s_req_strb     (s_req_strb),
      .s_req_room     (s_req_room),
      .alloc_valid    (alloc_valid),
      .alloc_ready    (alloc_ready),
      .alloc_idx      (alloc_idx),
      .alloc_op       (alloc_op),
      .alloc_src      (alloc_src),
      .alloc_txn      (alloc_txn),
      .alloc_laddr    (alloc_laddr),
      .alloc_cls      (alloc_cls),
      .alloc_err      (alloc_err),
      .trk_free_count (trk_free_count),
      .dbuf_wr_en     (dbuf_wr_en),
      .dbuf_wr_idx    (dbuf_wr_idx),
      .dbuf_wr_data   (dbuf_wr_data),
      .dbuf_wr_strb   (dbuf_wr_strb),
      .err_valid      (err_valid),
      .err_rec        (err_rec),
      .cfg_trk_reserve(cfg_trk_reserve),
      .cfg_trk_max    (cfg_trk_max),
      .ret_valid      (ret_valid),
      .ret_idx        (ret_idx),
      .ev_req_valid   (ev_req_valid),
      .ev_req_op      (ev_req_op)
  );

  int errors = 0;
  int cyc = 0;

  task automatic fail(string what);
    $display("FAIL: %s at cycle %0d", what, cyc);
    errors++;
  endtask

  always @(posedge clk) cyc <= cyc + 1;

  // TRK_QUOTA as the register file drives it: RESERVE 1 and MAX 64 at reset
  int reserve[CLASSES];
  int maximum[CLASSES];
  int cfg_changed_at = 0;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      cfg_trk_reserve[c*7+:7] = 7'(reserve[c]);
      cfg_trk_max[c*7+:7] = 7'(maximum[c]);
    end
  end

  task automatic set_quota(int c, int res, int max);
    reserve[c] = res;
    maximum[c] = max;
    cfg_changed_at = cyc;
  endtask

  task automatic default_quotas();
    for (int c = 0; c < CLASSES; c++) begin
      reserve[c] = 1;
      maximum[c] = ENTRIES;
    end
    cfg_changed_at = cyc;
  endtask

  // ---------------------------------------------------------------------
  // Tracker: entries taken at allocation, retired one a cycle on ret_*
  // and free from the next cycle, alloc_idx the lowest free entry
  // ---------------------------------------------------------------------
  logic [ENTRIES-1:0] trk_valid = '0;
  logic [3:0] trk_cls[ENTRIES];
  int retire_percent = 50;
  int retire_class = -1;  // a directed retire of one entry of this class

  function automatic int popcount(logic [ENTRIES-1:0] v);
    int n = 0;
    for (int i = 0; i < ENTRIES; i++) n += int'(v[i]);
    return n;
  endfunction

  always @(posedge clk) begin
    logic alloc_now;
    logic [5:0] alloc_at;
    logic [3:0] alloc_class;
    logic ret_now;
    logic [5:0] ret_at;
    alloc_now = alloc_valid && alloc_ready;
    alloc_at = alloc_idx;
    alloc_class = alloc_cls;
    ret_now = ret_valid;
    ret_at = ret_idx;
    #1;
    if (!rst_n) begin
      trk_valid = '0;
      ret_valid = 1'b0;
    end else begin
      if (ret_now) trk_valid[ret_at] = 1'b0;
      if (alloc_now) begin
        if (trk_valid[alloc_at]) fail("allocation of a taken entry");
        trk_valid[alloc_at] = 1'b1;
        trk_cls[alloc_at]   = alloc_class;
      end
      ret_valid = 1'b0;
      if (retire_class >= 0) begin
        for (int i = 0; i < ENTRIES; i++) begin
          if (!ret_valid && trk_valid[i] && trk_cls[i] == 4'(retire_class)) begin
            ret_valid = 1'b1;
            ret_idx   = 6'(i);
          end
        end
        retire_class = -1;
      end else if (trk_valid != '0 && $urandom_range(0, 99) < retire_percent) begin
        int pick;
        pick = $urandom_range(0, ENTRIES - 1);
        while (!trk_valid[pick]) pick = (pick + 1) % ENTRIES;
        ret_valid = 1'b1;
        ret_idx   = 6'(pick);
      end
    end
    alloc_ready = !(&trk_valid);
    trk_free_count = 7'(ENTRIES - popcount(trk_valid));
    alloc_idx = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) if (!trk_valid[i]) alloc_idx = 6'(i);
  end

  // ---------------------------------------------------------------------
  // Reference: the rules of Acceptance and room on the bench's own count of
  // the entries each class holds
  // ---------------------------------------------------------------------
  typedef struct {
    logic [2:0]   op;
    logic [4:0]   src;
    logic [7:0]   txn;
    logic [38:0]  laddr;
    logic [3:0]   cls;
    logic         err;
    logic [3:0]   code;
    logic [511:0] data;
    logic [63:0]  strb;
    int           taken_at;
  } request_t;

  request_t waiting[$];
  int held[CLASSES];
  int taken_cycle[256];
  int entered_cycle[256];
  int accepted = 0;
  int allocated = 0;
  int at_handshake = 0;
  int passed = 0;
  int line_waits = 0;
  int ready_low = 0;
  int logged = 0;
  int error_requests = 0;
  logic [55:0] log_expect[$];

  function automatic request_t classify();
    request_t r;
    logic caching;
    r.op = s_req_opcode;
    r.src = s_req_src;
    r.txn = s_req_txn_id;
    r.laddr = s_req_addr[47:9];
    r.cls = s_req_cls;
    caching = s_req_opcode inside {3'd0, 3'd1, 3'd2, 3'd5, 3'd6};
    if (s_req_addr[8:6] != SLICE) r.code = 4'd1;
    else if (s_req_opcode == 3'd7 || (caching && s_req_src >= 5'd16)) r.code = 4'd2;
    else r.code = 4'd0;
    r.err  = r.code != 4'd0;
    r.data = s_req_data;
    case (s_req_opcode)
      3'd4: r.strb = s_req_strb;
      3'd5: r.strb = '1;
      default: r.strb = '0;
    endcase
    r.taken_at = cyc;
    return r;
  endfunction

  // Class c may take an entry while it holds fewer than MAX, and fewer than
  // RESERVE or more entries are free than the unused reserves of all classes
  function automatic logic [CLASSES-1:0] quota_may_take();
    int free = ENTRIES;
    int unused = 0;
    logic [CLASSES-1:0] may;
    for (int c = 0; c < CLASSES; c++) begin
      free -= held[c];
      if (reserve[c] > held[c]) unused += reserve[c] - held[c];
    end
    for (int c = 0; c < CLASSES; c++) begin
      may[c] = held[c] < maximum[c] && (held[c] < reserve[c] || free > unused) && free > 0;
    end
    return may;
  endfunction

  // A new quota applies from the fourth cycle after it is written, which is
  // the third after it reaches the intake
  function automatic logic quota_settled();
    return cyc >= cfg_changed_at + 3;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      request_t list[$];
      logic [CLASSES-1:0] may;
      int expect_pos;
      int enter_pos;
      logic fire;
      logic alloc_fire;
      logic settled;

      may = quota_may_take();
      settled = quota_settled();
      fire = s_req_valid && s_req_ready;
      alloc_fire = alloc_valid && alloc_ready;

      // Room and READY, from the state at the start of the cycle
      if (settled && init_done) begin
        logic any_leaves;
        any_leaves = 1'b0;
        if (waiting.size() > 0 && may[waiting[0].cls]) any_leaves = 1'b1;
        if (waiting.size() > 1 && may[waiting[1].cls] && waiting[1].cls != waiting[0].cls &&
            waiting[1].laddr != waiting[0].laddr)
          any_leaves = 1'b1;
        if (s_req_ready != (waiting.size() < 2 || any_leaves))
          fail($sformatf("READY %0d with %0d waiting", s_req_ready, waiting.size()));
        if (waiting.size() == 0 && s_req_room != may)
          fail($sformatf("room 0x%04x, the quota gives 0x%04x", s_req_room, may));
      end
      if (waiting.size() != 0 && s_req_room != '0) fail("room with a request waiting");
      if (!init_done && (s_req_ready || s_req_room != '0)) fail("request port open before init");
      if (!s_req_ready && init_done) ready_low++;

      // The queue of this cycle: waiting requests, then the handshake's
      list = waiting;
      if (fire) begin
        request_t r;
        r = classify();
        list.push_back(r);
        taken_cycle[r.txn] = cyc;
        if (r.err) begin
          log_expect.push_back({r.code, r.src, r.txn, r.laddr});
          error_requests++;
        end
        accepted++;
        if (!ev_req_valid || ev_req_op != r.op) fail("request event");
      end else if (ev_req_valid) begin
        fail("request event without a handshake");
      end

      // The first request that may enter: its class may take an entry and no
      // older one is of its class or its line
      expect_pos = -1;
      for (int i = 0; i < list.size() && expect_pos < 0; i++) begin
        logic blocked;
        blocked = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (list[j].cls == list[i].cls || list[j].laddr == list[i].laddr) blocked = 1'b1;
        end
        if (may[list[i].cls] && !blocked) expect_pos = i;
      end

      enter_pos = -1;
      if (alloc_fire) begin
        for (int i = list.size() - 1; i >= 0; i--) begin
          if ({alloc_op, alloc_src, alloc_txn, alloc_laddr, alloc_cls, alloc_err} ==
              {list[i].op, list[i].src, list[i].txn, list[i].laddr, list[i].cls, list[i].err})
            enter_pos = i;
        end
        if (enter_pos < 0) begin
          fail("allocation of a request never taken");
        end else begin
          for (int j = 0; j < enter_pos; j++) begin
            if (list[j].laddr == list[enter_pos].laddr) fail("request passed one of its line");
          end
          if (!dbuf_wr_en || dbuf_wr_idx != alloc_idx || dbuf_wr_strb != list[enter_pos].strb)
            fail("line write at allocation");
          if (list[enter_pos].strb != '0 && dbuf_wr_data != list[enter_pos].data)
            fail("line written");
        end
      end else if (dbuf_wr_en) begin
        fail("line written without allocation");
      end
      if (alloc_valid && !alloc_ready) fail("allocation offered with no entry free");

      if (settled) begin
        if (alloc_fire != (expect_pos >= 0) || (alloc_fire && enter_pos != expect_pos))
          fail($sformatf("entered position %0d, the rules give %0d", enter_pos, expect_pos));
      end

      // Tallies
      if (alloc_fire && enter_pos >= 0) begin
        request_t r;
        r = list[enter_pos];
        entered_cycle[r.txn] = cyc;
        if (r.taken_at == cyc) at_handshake++;
        if (enter_pos > 0) passed++;
        list.delete(enter_pos);
        allocated++;
        held[r.cls]++;
      end
      for (int i = 0; i < list.size(); i++) begin
        for (int j = 0; j < i; j++) begin
          if (list[j].laddr == list[i].laddr && may[list[i].cls] && list[j].cls != list[i].cls)
            line_waits++;
        end
      end
      if (ret_valid) held[trk_cls[ret_idx]]--;
      waiting = list;

      if (err_valid) begin
        if (log_expect.size() == 0 || err_rec != log_expect.pop_front()) fail("error record");
        logged++;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Requester
  // ---------------------------------------------------------------------
  // Random mode: a request is held with its fields until taken, and follows
  // the room bits when follow_room is set. Directed tests drive the port
  // themselves.
  logic random_mode = 1'b0;
  logic follow_room = 1'b0;
  int valid_percent = 70;
  int lines = 0;  // nonzero: addresses from this many lines
  int class_count = 16;
  logic [7:0] next_txn = '0;

  task automatic random_fields();
    s_req_opcode = 3'($urandom);
    s_req_src = 5'($urandom);
    s_req_txn_id = next_txn;
    next_txn++;
    s_req_addr = {$urandom, 16'($urandom)};
    if (lines != 0) s_req_addr[47:9] = 39'($urandom_range(1, lines));
    if ($urandom_range(0, 9) != 0) s_req_addr[8:6] = SLICE;
    s_req_cls = 4'($urandom_range(0, class_count - 1));
    for (int w = 0; w < 16; w++) s_req_data[w*32+:32] = $urandom;
    s_req_strb = {$urandom, $urandom};
  endtask

  always @(posedge clk) begin
    logic taken_now;
    taken_now = s_req_valid && s_req_ready;
    #1;
    if (random_mode) begin
      if (follow_room) begin
        // A new request in every cycle whose room bit allows it
        random_fields();
        s_req_valid = ($urandom_range(0, 99) < valid_percent) && s_req_room[s_req_cls];
      end else if (taken_now || !s_req_valid) begin
        random_fields();
        s_req_valid = $urandom_range(0, 99) < valid_percent;
      end
    end
  end

  // Directed request: presented in the next cycle and held until taken
  task automatic send(input logic [3:0] cls, input logic [38:0] laddr, input logic [7:0] txn,
                      input logic wrong_slice = 1'b0);
    @(posedge clk);
    #1;
    s_req_valid = 1'b1;
    s_req_opcode = 3'd0;
    s_req_src = 5'd1;
    s_req_txn_id = txn;
    s_req_addr = {laddr, wrong_slice ? ~SLICE : SLICE, 6'd0};
    s_req_cls = cls;
    s_req_data = '0;
    s_req_strb = '0;
    taken_cycle[txn] = -1;
    entered_cycle[txn] = -1;
    do @(posedge clk); while (!(s_req_valid && s_req_ready));
    #1;
    s_req_valid = 1'b0;
  endtask

  task automatic expect_entered(logic [7:0] txn, int cycle, string what);
    if (entered_cycle[txn] != cycle)
      fail($sformatf("%s: entered at %0d, expected %0d (taken at %0d)", what, entered_cycle[txn],
                     cycle, taken_cycle[txn]));
  endtask

  task automatic expect_room(logic [15:0] value, string what);
    if (s_req_room !== value)
      fail($sformatf("%s: room 0x%04x, expected 0x%04x", what, s_req_room, value));
  endtask

  // Wait until every entry has retired, then stop retiring
  task automatic drain();
    retire_percent = 100;
    while (trk_valid != '0 || waiting.size() != 0) @(posedge clk);
    retire_percent = 0;
    repeat (2) @(posedge clk);
    #1;
  endtask

  // Stop the random requester once its request, if any, is taken
  task automatic stop_random();
    valid_percent = 0;
    while (s_req_valid) @(posedge clk);
    random_mode = 1'b0;
    #1;
  endtask

  // Retire one entry of a class in the next cycle, and return that cycle
  task automatic retire_one(int cls, output int at);
    @(posedge clk);
    retire_class = cls;
    @(posedge clk);
    at = cyc;
    if (!ret_valid) fail($sformatf("no entry of class %0d to retire", cls));
    #1;
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------
  initial begin
    int seed;
    int first;
    int at;
    int low_before;
    int handshake_before;
    logic [15:0] room_expect;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int c = 0; c < CLASSES; c++) held[c] = 0;
    default_quotas();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    if (s_req_ready || s_req_room != '0) fail("request port open before init");
    init_done = 1'b1;
    @(posedge clk);
    #1;
    expect_room('1, "after init, every class has room");
    if (!s_req_ready) fail("READY low after init");

    // The specification's example. TRK_QUOTA[3].MAX = 4, nothing retires.
    // Four requests of class 3, one of them refused for its slice, enter at
    // their handshakes and fill the quota.
    retire_percent = 0;
    set_quota(3, 1, 4);
    repeat (4) @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      send(4'd3, 39'(100 + i), 8'(i), i == 2);
      expect_entered(8'(i), taken_cycle[i], "class 3 request under its maximum");
    end
    @(posedge clk);
    #1;
    expect_room(16'hFFF7, "class 3 at its maximum");
    // A fifth of class 3 waits in the holding buffer
    send(4'd3, 39'd104, 8'd4);
    expect_room(16'h0000, "a request waits");
    // A request of class 5 to another line passes it at its handshake
    send(4'd5, 39'd105, 8'd5);
    expect_entered(8'd5, taken_cycle[5], "class 5 request passing the waiting one");
    // A sixth of class 3 fills the buffer, and READY stays low
    send(4'd3, 39'd106, 8'd6);
    @(posedge clk);
    #1;
    repeat (20) begin
      if (s_req_ready) fail("READY with two requests of a full class waiting");
      @(posedge clk);
      #1;
    end
    if (entered_cycle[4] != -1 || entered_cycle[6] != -1) fail("class 3 request over its maximum");
    // A class 3 entry retires: the fifth enters in the next cycle and READY
    // is high in it. A class 7 request taken then enters a cycle later,
    // passing the sixth.
    retire_one(3, at);
    if (!s_req_ready) fail("READY low after a class 3 entry retired");
    s_req_valid = 1'b1;
    s_req_cls = 4'd7;
    s_req_txn_id = 8'd7;
    s_req_addr = {39'd107, SLICE, 6'd0};
    @(posedge clk);
    if (!(s_req_valid && s_req_ready)) fail("class 7 request not taken");
    #1;
    s_req_valid = 1'b0;
    @(posedge clk);
    #1;
    expect_entered(8'd4, at + 1, "fifth class 3 request after the retire");
    expect_entered(8'd7, at + 2, "class 7 request behind it");
    if (entered_cycle[6] != -1) fail("sixth class 3 request over its maximum");

    // Same line: with the sixth waiting, a class 5 request to its line is
    // taken and waits behind it although class 5 has room
    send(4'd5, 39'd106, 8'd8);
    repeat (5) @(posedge clk);
    #1;
    if (entered_cycle[8] != -1) fail("request passed a waiting one of its line");
    if (s_req_ready) fail("READY with two blocked requests");
    retire_one(3, at);
    repeat (2) @(posedge clk);
    #1;
    expect_entered(8'd6, at + 1, "sixth class 3 request after the retire");
    expect_entered(8'd8, at + 2, "class 5 request behind the one of its line");
    drain();
    default_quotas();
    repeat (4) @(posedge clk);

    // Reserve rule. Class 0 reserves 10, class 1 none, the rest 1 each: 24
    // entries stay for unused reserves, so class 1 gets 40 entries
    set_quota(0, 10, 64);
    set_quota(1, 0, 64);
    repeat (4) @(posedge clk);
    for (int i = 0; i < 40; i++) begin
      send(4'd1, 39'(200 + i), 8'(16 + i));
      expect_entered(8'(16 + i), taken_cycle[16+i], "class 1 request above the reserves");
    end
    @(posedge clk);
    #1;
    expect_room(16'hFFFD, "class 1 stopped by the unused reserves");
    // Class 0 takes its ten: then the 14 free entries are exactly the
    // unused reserves of classes 2 to 15
    for (int i = 0; i < 10; i++) begin
      send(4'd0, 39'(300 + i), 8'(64 + i));
      expect_entered(8'(64 + i), taken_cycle[64+i], "class 0 request within its reserve");
    end
    @(posedge clk);
    #1;
    expect_room(16'hFFFC, "classes 0 and 1 stopped, the others within their reserve");
    send(4'd2, 39'd400, 8'd80);
    expect_entered(8'd80, taken_cycle[80], "class 2 request within its reserve");
    @(posedge clk);
    #1;
    expect_room(16'hFFF8, "class 2 at its reserve");
    // A class 1 entry retires: one entry above the reserves is free, and
    // every class may take it
    retire_one(1, at);
    expect_room(16'hFFFF, "a free entry above the reserves");
    drain();
    default_quotas();
    repeat (4) @(posedge clk);

    // A lowered maximum: class 4 holds 3 and MAX falls to 2. The room bit
    // falls by the fourth cycle after the write (the third after the new
    // value reaches the intake) and stays low until the class is below 2.
    for (int i = 0; i < 3; i++) send(4'd4, 39'(500 + i), 8'(90 + i));
    @(posedge clk);
    #1;
    set_quota(4, 1, 2);
    repeat (3) @(posedge clk);
    #1;
    expect_room(16'hFFEF, "class 4 above a lowered maximum");
    retire_one(4, at);
    expect_room(16'hFFEF, "class 4 at a lowered maximum");
    retire_one(4, at);
    expect_room(16'hFFFF, "class 4 below a lowered maximum");
    set_quota(4, 1, 64);
    drain();

    // An interconnect that follows the room bits never sees READY low and
    // never waits, even with tight quotas
    for (int c = 0; c < CLASSES; c++) set_quota(c, c < 4 ? 2 : 0, c < 8 ? 4 : 16);
    repeat (4) @(posedge clk);
    low_before = ready_low;
    handshake_before = at_handshake;
    first = accepted;
    retire_percent = 40;
    valid_percent = 90;
    lines = 8;
    follow_room = 1'b1;
    random_mode = 1'b1;
    repeat (CYCLES / 4) @(posedge clk);
    stop_random();
    if (ready_low != low_before) fail($sformatf("READY low in %0d cycles", ready_low - low_before));
    if (at_handshake - handshake_before != accepted - first)
      fail("a request that followed its room bit waited");
    drain();

    // Requests that ignore the room bits, few lines, tight and changing
    // quotas, and the tracker often full
    follow_room = 1'b0;
    random_mode = 1'b1;
    valid_percent = 70;
    low_before = ready_low;
    for (int phase = 0; phase < 8; phase++) begin
      int sum;
      sum = 0;
      lines = phase % 2 == 0 ? 3 : 0;
      class_count = phase < 4 ? 4 : 16;
      for (int c = 0; c < CLASSES; c++) begin
        int res;
        int max;
        max = $urandom_range(1, phase < 6 ? 8 : 64);
        res = $urandom_range(0, max < 4 ? max : 4);
        if (sum + res > 63) res = 0;
        sum += res;
        set_quota(c, res, max);
      end
      retire_percent = phase % 3 == 0 ? 20 : 60;
      repeat (CYCLES / 8) @(posedge clk);
    end
    default_quotas();
    retire_percent = 95;
    class_count = 16;
    lines = 0;
    repeat (2000) @(posedge clk);

    // Reset with requests waiting: nothing is taken in reset or before the
    // init sweep ends, and the buffer starts empty
    retire_percent = 10;
    repeat (200) @(posedge clk);
    #1 rst_n = 1'b0;
    #1;
    if (s_req_ready || s_req_room != '0) fail("request port open in the first cycle of reset");
    repeat (3) begin
      @(posedge clk);
      #1;
      if (s_req_ready || s_req_room != '0) fail("request port open in reset");
    end
    init_done = 1'b0;
    waiting.delete();
    log_expect.delete();
    for (int c = 0; c < CLASSES; c++) held[c] = 0;
    logged = error_requests;
    @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (5) @(posedge clk);
    if (alloc_valid) fail("allocation after reset without a request");
    #1 init_done = 1'b1;
    retire_percent = 95;
    repeat (2000) @(posedge clk);

    // With free entries and a request every cycle, one is taken a cycle
    retire_percent = 100;
    valid_percent  = 100;
    repeat (20) @(posedge clk);
    first = accepted;
    repeat (500) @(posedge clk);
    if (accepted - first < 495)
      fail($sformatf("%0d of 500 cycles took a request", accepted - first));

    stop_random();
    retire_percent = 100;
    repeat (20) @(posedge clk);
    if (waiting.size() != 0) fail("requests left in the buffer");
    if (logged != error_requests) fail("errors not logged");
    if (at_handshake == 0) fail("no request entered at its handshake");
    if (passed == 0) fail("no request passed an older one of another class");
    if (line_waits == 0) fail("no request waited behind one of its line");
    if (ready_low == low_before) fail("READY never low with the room bits ignored");

    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS: %0d requests, %0d at their handshake, %0d passing, %0d errors logged",
             allocated, at_handshake, passed, logged);
    $finish;
  end

endmodule
