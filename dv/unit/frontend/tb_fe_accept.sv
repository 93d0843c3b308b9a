// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl --top-module tb_fe_accept -Mdir build/fe_accept -o Vtb_fe_accept rtl/atc_quota_terms.v rtl/atc_fe_quota.v rtl/atc_fe_hold.v dv/checkers/atc_fe_quota_chk.sv dv/checkers/atc_fe_hold_chk.sv dv/unit/frontend/tb_fe_accept.sv && build/fe_accept/Vtb_fe_accept +seed=1 +verilator+rand+reset+2

// The defaults are the read channel's, -GENTRIES=32 -GENTRY_W=5 -GQW=6 the write channel's
module tb_fe_accept #(
    parameter int ENTRIES = 64,
    parameter int ENTRY_W = 6,
    parameter int QW = 7
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SEQ_W = 16;
  localparam int CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test: the read channel's holding buffer and quotas
  logic [CLASSES*QW-1:0] cfg_reserve;
  logic [CLASSES*QW-1:0] cfg_max;
  logic                  accept_en;
  logic                  in_valid;
  logic                  in_ready;
  logic [     CLS_W-1:0] in_cls;
  logic [    S_ID_W-1:0] in_id;
  logic [     SEQ_W-1:0] in_seq;
  logic [   CLASSES-1:0] may_take;
  logic [   CLASSES-1:0] may_take_next;
  logic                  enter_valid;
  logic [     CLS_W-1:0] enter_cls;
  logic [    S_ID_W-1:0] enter_id;
  logic [     SEQ_W-1:0] enter_seq;
  logic [   CLASSES-1:0] room;
  logic                  empty;
  logic                  alloc_ok;
  logic [   ENTRY_W-1:0] alloc_idx;
  logic                  release_valid;
  logic [   ENTRY_W-1:0] release_idx;

  atc_fe_hold #(
      .DATA_W(SEQ_W)
  ) u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept_en    (accept_en),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_cls       (in_cls),
      .in_id        (in_id),
      .in_data      (in_seq),
      .may_take     (may_take),
      .may_take_next(may_take_next),
      .enter_valid  (enter_valid),
      .enter_cls    (enter_cls),
      .enter_id     (enter_id),
      .enter_data   (enter_seq),
      .room         (room),
      .empty        (empty)
  );

  atc_fe_quota #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .QUOTA_W(QW)
  ) u_quota (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_reserve  (cfg_reserve),
      .cfg_max      (cfg_max),
      .alloc_valid  (enter_valid),
      .alloc_cls    (enter_cls),
      .alloc_idx    (alloc_idx),
      .release_valid(release_valid),
      .release_idx  (release_idx),
      .may_take     (may_take),
      .may_take_next(may_take_next)
  );

  // Trackers: lowest free entry, as in the order unit
  logic [ENTRIES-1:0] held;

  always @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (release_valid) held[release_idx] <= 1'b0;
      if (enter_valid) held[alloc_idx] <= 1'b1;
    end
  end

  always_comb begin
    alloc_ok  = 1'b0;
    alloc_idx = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!held[i]) begin
        alloc_ok  = 1'b1;
        alloc_idx = ENTRY_W'(i);
      end
    end
  end

  // Reference model of the holding buffer, given the quota answer
  typedef struct packed {
    logic [CLS_W-1:0]  cls;
    logic [S_ID_W-1:0] id;
    logic [SEQ_W-1:0]  seq;
  } req_t;

  req_t waiting[$];
  int errors = 0;
  int entered = 0;
  int waited = 0;
  int passed = 0;
  int full_cycles = 0;
  bit compliant;

  function automatic bit may_leave(input req_t q[$], input logic [CLASSES-1:0] take);
    may_leave = 1'b0;
    for (int i = 0; i < q.size(); i++) begin
      bit blocked;
      blocked = 1'b0;
      for (int j = 0; j < i; j++) if (q[j].id == q[i].id) blocked = 1'b1;
      if (take[q[i].cls] && !blocked) may_leave = 1'b1;
    end
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("ERROR %0t: %s", $time, what);
  endtask

  // Checks on the values of this cycle, before the edge
  always @(negedge clk) begin
    if (rst_n) begin
      req_t cand [$];
      int   pick;
      bit   fire;
      fire = in_valid && in_ready;
      cand = waiting;
      if (fire) cand.push_back('{cls: in_cls, id: in_id, seq: in_seq});
      pick = -1;
      for (int i = 0; i < cand.size() && pick < 0; i++) begin
        bit blocked;
        blocked = 1'b0;
        for (int j = 0; j < i; j++) if (cand[j].id == cand[i].id) blocked = 1'b1;
        if (may_take[cand[i].cls] && !blocked) pick = i;
      end

      if (in_ready != (accept_en && (waiting.size() < 2 || may_leave(waiting, may_take))))
        fail($sformatf("READY %0b with %0d waiting", in_ready, waiting.size()));
      for (int c = 0; c < CLASSES; c++) begin
        if (room[c] != (accept_en && waiting.size() == 0 && may_take[c]))
          fail($sformatf("room[%0d] %0b", c, room[c]));
      end
      if (enter_valid != (pick >= 0))
        fail($sformatf("enter %0b expected %0b", enter_valid, pick >= 0));
      if (enter_valid && pick >= 0 && (enter_seq != cand[pick].seq || enter_cls != cand[pick].cls ||
                                       enter_id != cand[pick].id))
        fail($sformatf("entered request %0d expected %0d", enter_seq, cand[pick].seq));
      if (enter_valid && !alloc_ok) fail("entry without a free tracker");
      if (fire && room[in_cls] && pick != cand.size() - 1) fail("request with room waited");
      if (in_valid && room[in_cls] && !in_ready) fail("READY low for a request with room");

      if (fire && pick != cand.size() - 1) waited++;
      if (pick >= 0) begin
        if (pick < waiting.size()) entered++;
        if (pick > 0) passed++;
        cand.delete(pick);
      end
      if (cand.size() > 2) fail("holding buffer overflow");
      if (waiting.size() == 2) full_cycles++;
      waiting = cand;
    end
  end

  // Quotas that follow the register rules. Either the maxima of the four
  // classes in use bind, or the reserves of the idle classes leave them a
  // small shared pool.
  task automatic draw_quotas();
    int sum;
    bit pool_bound;
    sum = 0;
    pool_bound = $urandom_range(0, 1) == 1;
    for (int c = 0; c < CLASSES; c++) begin
      int m;
      int r;
      if (c < 4) begin
        m = (pool_bound || $urandom_range(0, 3) == 0) ? $urandom_range(8, ENTRIES) :
            $urandom_range(1, 6);
        r = $urandom_range(0, m < 3 ? m : 3);
      end else begin
        m = ENTRIES;
        r = pool_bound ? $urandom_range(2, 5) : $urandom_range(0, 1);
      end
      if (sum + r > ENTRIES - 1) r = 0;
      sum += r;
      cfg_max[c*QW+:QW] = QW'(m);
      cfg_reserve[c*QW+:QW] = QW'(r);
    end
  endtask

  // Trackers complete at random
  task automatic release_step();
    release_valid = 1'b0;
    if (held != '0 && $urandom_range(0, 2) != 0) begin
      int k;
      k = $urandom_range(0, ENTRIES - 1);
      while (!held[k]) k = (k + 1) % ENTRIES;
      release_valid = 1'b1;
      release_idx   = ENTRY_W'(k);
    end
  endtask

  // Stimulus
  int unsigned seed;
  logic [SEQ_W-1:0] next_seq;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < CLASSES; c++) begin
      cfg_max[c*QW+:QW] = QW'(ENTRIES);
      cfg_reserve[c*QW+:QW] = QW'(1);
    end
    accept_en = 1'b0;
    in_valid = 1'b0;
    in_cls = '0;
    in_id = '0;
    in_seq = '0;
    next_seq = '0;
    release_valid = 1'b0;
    release_idx = '0;
    compliant = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int cyc = 0; cyc < CYCLES; cyc++) begin
      @(posedge clk);
      #1;

      if (cyc % 4000 == 0) begin
        draw_quotas();
        compliant = (cyc / 4000) % 3 == 2;
      end else if ($urandom_range(0, 999) == 0) begin
        draw_quotas();
      end
      accept_en = (cyc % 997) > 20;
      #1;

      // A request is held until its handshake
      if (!(in_valid && in_ready)) begin
        if (!in_valid && $urandom_range(0, 3) != 0) begin
          logic [CLS_W-1:0] c;
          c = CLS_W'($urandom_range(0, 3));
          if (!compliant || room[c]) begin
            in_valid = 1'b1;
            in_cls   = c;
            in_id    = S_ID_W'($urandom_range(0, 3));
            in_seq   = next_seq;
            next_seq = next_seq + 1'b1;
          end
        end
      end else if ($urandom_range(0, 3) != 0) begin
        logic [CLS_W-1:0] c;
        c = CLS_W'($urandom_range(0, 3));
        if (!compliant || room[c]) begin
          in_valid = 1'b1;
          in_cls   = c;
          in_id    = S_ID_W'($urandom_range(0, 3));
          in_seq   = next_seq;
          next_seq = next_seq + 1'b1;
        end else begin
          in_valid = 1'b0;
        end
      end else begin
        in_valid = 1'b0;
      end

      release_step();
    end

    // Drain with the quotas of the last phase
    for (int cyc = 0; cyc < 2000; cyc++) begin
      @(posedge clk);
      #1;
      in_valid = 1'b0;
      release_step();
    end
    if (waiting.size() != 0) fail($sformatf("%0d requests never entered", waiting.size()));
    if (waited == 0 || passed == 0 || full_cycles == 0) fail("holding buffer not exercised");
    $display("tb_fe_accept: %0d waited, %0d entered from the buffer, %0d passed, %0d full cycles",
             waited, entered, passed, full_cycles);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
