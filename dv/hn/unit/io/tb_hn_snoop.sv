// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl --top-module tb_hn_snoop -Mdir build/hn_snoop -o Vtb_hn_snoop rtl/atc_hn_snoop.v dv/hn/checkers/atc_hn_snoop_chk.sv dv/hn/unit/io/tb_hn_snoop.sv && build/hn_snoop/Vtb_hn_snoop +seed=1 +verilator+rand+reset+2

module tb_hn_snoop;

  localparam int SLOTS = 80;
  localparam int CYCLES = 20000;
  localparam logic [2:0] SLICE = 3'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;

  always #5 clk = ~clk;

  logic         req_valid = 1'b0;
  logic [  6:0] req_id = '0;
  logic [  1:0] req_op = '0;
  logic [ 15:0] req_targets = '0;
  logic [ 38:0] req_laddr = '0;
  logic         req_unique = 1'b0;
  logic         m_snp_valid;
  logic         m_snp_ready = 1'b0;
  logic [  1:0] m_snp_opcode;
  logic [ 15:0] m_snp_targets;
  logic [ 47:0] m_snp_addr;
  logic [  6:0] m_snp_id;
  logic         s_srsp_valid = 1'b0;
  logic         s_srsp_ready;
  logic [  3:0] s_srsp_src = '0;
  logic [  6:0] s_srsp_id = '0;
  logic [  1:0] s_srsp_state = '0;
  logic         s_srsp_data_valid = 1'b0;
  logic         s_srsp_dirty = 1'b0;
  logic [511:0] s_srsp_data = '0;
  logic         dbuf_wr_en;
  logic [  6:0] dbuf_wr_idx;
  logic [511:0] dbuf_wr_data;
  logic         done_valid;
  logic [  6:0] done_id;
  logic         done_data;
  logic         done_dirty;
  logic         idle;
  logic         err_valid;
  logic [ 55:0] err_rec;
  logic         ev_dirty_rsp;

  atc_hn_snoop u_snoop (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_id         (SLICE),
      .init_done        (init_done),
      .req_valid        (req_valid),
      .req_id           (req_id),
      .req_op           (req_op),
      .req_targets      (req_targets),
      .req_laddr        (req_laddr),
      .req_unique       (req_unique),
      .m_snp_valid      (m_snp_valid),
      .m_snp_ready      (m_snp_ready),
      .m_snp_opcode     (m_snp_opcode),
      .m_snp_targets    (m_snp_targets),
      .m_snp_addr       (m_snp_addr),
      .m_snp_id         (m_snp_id),
      .s_srsp_valid     (s_srsp_valid),
      .s_srsp_ready     (s_srsp_ready),
      .s_srsp_src       (s_srsp_src),
      .s_srsp_id        (s_srsp_id),
      .s_srsp_state     (s_srsp_state),
      .s_srsp_data_valid(s_srsp_data_valid),
      .s_srsp_dirty     (s_srsp_dirty),
      .s_srsp_data      (s_srsp_data),
      .dbuf_wr_en       (dbuf_wr_en),
      .dbuf_wr_idx      (dbuf_wr_idx),
      .dbuf_wr_data     (dbuf_wr_data),
      .done_valid       (done_valid),
      .done_id          (done_id),
      .done_data        (done_data),
      .done_dirty       (done_dirty),
      .idle             (idle),
      .err_valid        (err_valid),
      .err_rec          (err_rec),
      .ev_dirty_rsp     (ev_dirty_rsp)
  );

  int errors = 0;

  task automatic fail(string what);
    $display("FAIL: %s at %0t", what, $time);
    errors++;
  endtask

  function automatic logic [511:0] random_line();
    logic [511:0] line;
    for (int w = 0; w < 16; w++) line[w*32+:32] = $urandom;
    return line;
  endfunction

  // Snoops in flight as the tracker sees them
  logic [SLOTS-1:0] in_flight = '0;
  logic [SLOTS-1:0] sent = '0;
  logic [15:0] targets[SLOTS];
  logic [38:0] laddr[SLOTS];
  logic [SLOTS-1:0] unique_bit;
  logic [SLOTS-1:0] expect_data;
  logic [SLOTS-1:0] expect_dirty;

  // Responses waiting to be sent
  typedef struct {
    logic [6:0]   id;
    logic [3:0]   src;
    logic         data_valid;
    logic         dirty;
    logic [511:0] data;
    logic         bogus;
    int           due;
  } response_t;

  response_t pending_rsp[$];
  response_t presented;
  logic presenting = 1'b0;
  int cycle = 0;
  int requests = 0;
  int dones = 0;
  int errors_expected = 0;
  int errors_seen = 0;
  // Counted responses with dirty data: expected, seen, and the event due in
  // the cycle after a handshake
  int dirty_expected = 0;
  int dirty_seen = 0;
  int dirty_logged = 0;
  logic dirty_due = 1'b0;
  int bogus_percent = 3;
  int request_percent = 40;
  int ready_percent = 70;

  // The line written for each response with data, checked one cycle later
  logic [511:0] last_line[SLOTS];

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // Line of the response taken in the cycle before
      if (dbuf_wr_en && dbuf_wr_data != last_line[dbuf_wr_idx]) fail("snoop line written");

      // Snoop sent: every target answers once, after a delay
      if (m_snp_valid && m_snp_ready) begin
        logic dirty_given;
        if (!in_flight[m_snp_id] || sent[m_snp_id]) fail("snoop not asked for, or twice");
        if (m_snp_targets != targets[m_snp_id] || m_snp_addr != {laddr[m_snp_id], SLICE, 6'd0})
          fail("snoop fields");
        sent[m_snp_id] = 1'b1;
        dirty_given = 1'b0;
        for (int n = 0; n < 16; n++) begin
          if (m_snp_targets[n]) begin
            response_t r;
            r.id = m_snp_id;
            r.src = 4'(n);
            r.data_valid = $urandom_range(0, 2) == 0;
            r.dirty = r.data_valid && $urandom_range(0, 3) == 0;
            r.data = random_line();
            r.bogus = 1'b0;
            r.due = cycle + $urandom_range(1, 30);
            pending_rsp.push_back(r);
          end
        end
      end

      // Dirty response event, in the cycle after the handshake that counts
      if (ev_dirty_rsp != dirty_due) fail("dirty response event");
      if (ev_dirty_rsp) dirty_seen++;
      dirty_due = 1'b0;

      // Response taken: predict from the rules what it does
      if (s_srsp_valid && s_srsp_ready) begin
        if (!presented.bogus && presented.data_valid && presented.dirty) begin
          dirty_due = 1'b1;
          dirty_expected++;
          if (!unique_bit[presented.id] || expect_dirty[presented.id]) dirty_logged++;
        end
        if (presented.bogus) begin
          errors_expected++;
        end else if (presented.data_valid && presented.dirty && !unique_bit[presented.id]) begin
          errors_expected++;
        end else if (presented.data_valid && presented.dirty && expect_dirty[presented.id]) begin
          errors_expected++;
        end else if (presented.data_valid && (presented.dirty || !expect_dirty[presented.id])) begin
          expect_data[presented.id] = 1'b1;
          expect_dirty[presented.id] = expect_dirty[presented.id] | presented.dirty;
          last_line[presented.id] = presented.data;
        end
        presenting = 1'b0;
      end

      if (done_valid) begin
        if (!in_flight[done_id]) fail("done for an ID not in flight");
        if (done_data != expect_data[done_id] || done_dirty != expect_dirty[done_id])
          fail("done data or dirty flag");
        in_flight[done_id] = 1'b0;
        dones++;
      end
      if (err_valid) errors_seen++;
    end
  end

  // Drivers just after the edge
  always @(posedge clk) begin
    #1;
    req_valid   <= 1'b0;
    m_snp_ready <= $urandom_range(0, 99) < ready_percent;
    if (rst_n) begin
      int id;
      int bogus_id;
      bogus_id = -1;

      // Next response, or a bogus one for an ID with no snoop
      if (!presenting) begin
        if ($urandom_range(0, 99) < bogus_percent) begin
          presented.id = 7'($urandom_range(0, 127));
          presented.src = 4'($urandom);
          presented.data_valid = $urandom_range(0, 1);
          presented.dirty = $urandom_range(0, 1);
          presented.data = random_line();
          presented.bogus = 1'b1;
          if (presented.id < SLOTS && in_flight[presented.id]) begin
            presented.bogus = 1'b0;
          end else begin
            presenting = 1'b1;
            bogus_id   = presented.id;
          end
        end
        if (!presenting) begin
          for (int i = 0; i < pending_rsp.size(); i++) begin
            if (pending_rsp[i].due <= cycle) begin
              presented = pending_rsp[i];
              pending_rsp.delete(i);
              presenting = 1'b1;
              break;
            end
          end
        end
      end
      s_srsp_valid <= presenting;
      s_srsp_id <= presented.id;
      s_srsp_src <= presented.src;
      s_srsp_data_valid <= presented.data_valid;
      s_srsp_dirty <= presented.dirty;
      s_srsp_data <= presented.data;
      s_srsp_state <= 2'($urandom_range(0, 2));

      // New snoop request for a free ID
      id = $urandom_range(0, SLOTS - 1);
      if (init_done && !in_flight[id] && id != bogus_id && $urandom_range(
              0, 99
          ) < request_percent) begin
        logic [15:0] t;
        t = 16'($urandom);
        unique_bit[id] = $urandom_range(0, 1);
        // A unique snoop normally has one target. Some get several, so that a
        // second dirty response can happen.
        if (unique_bit[id] && $urandom_range(0, 3) != 0) t = 16'd1 << $urandom_range(0, 15);
        if (t == '0) t = 16'h0001;
        targets[id] = t;
        laddr[id] = {$urandom, 7'($urandom)};
        in_flight[id] = 1'b1;
        sent[id] = 1'b0;
        expect_data[id] = 1'b0;
        expect_dirty[id] = 1'b0;
        req_valid <= 1'b1;
        req_id <= 7'(id);
        req_op <= 2'($urandom_range(0, 2));
        req_targets <= t;
        req_laddr <= laddr[id];
        req_unique <= unique_bit[id];
        requests++;
      end
    end
  end

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (s_srsp_ready) fail("response taken before init");
    init_done = 1'b1;

    repeat (CYCLES) @(posedge clk);

    // Reset with snoops queued and responses outstanding: nothing is taken
    // in reset, and every ID is free afterwards
    #1 rst_n = 1'b0;
    #1;
    if (s_srsp_ready) fail("response taken in the first cycle of reset");
    repeat (3) begin
      @(posedge clk);
      #1;
      if (s_srsp_ready || m_snp_valid || done_valid) fail("port active in reset");
    end
    init_done = 1'b0;
    pending_rsp.delete();
    presenting = 1'b0;
    in_flight = '0;
    errors_seen = errors_expected;
    dirty_seen = dirty_expected;
    dirty_due = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    #1;
    if (!idle) fail("not idle after reset");
    repeat (4) @(posedge clk);
    #1 init_done = 1'b1;
    repeat (CYCLES / 4) @(posedge clk);
    request_percent = 0;
    bogus_percent   = 0;
    ready_percent   = 100;
    for (int i = 0; i < 1000 && (in_flight != '0 || !idle); i++) @(posedge clk);
    repeat (4) @(posedge clk);

    if (in_flight != '0) fail("snoops never done");
    if (!idle) fail("not idle at the end");
    if (errors_seen != errors_expected) begin
      fail($sformatf("%0d errors logged, %0d expected", errors_seen, errors_expected));
    end
    if (dirty_seen != dirty_expected) begin
      fail($sformatf("%0d dirty response events, %0d expected", dirty_seen, dirty_expected));
    end
    if (dirty_logged == 0) fail("no dirty response that was also logged as an error");
    if (requests < CYCLES / 10) fail("too few snoops");

    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS: %0d snoops done, %0d response errors logged, %0d dirty responses (%0d also errors)",
             dones, errors_seen, dirty_seen, dirty_logged);
    $finish;
  end

endmodule
