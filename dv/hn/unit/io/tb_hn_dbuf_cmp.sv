// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl --top-module tb_hn_dbuf_cmp -Mdir build/hn_dbuf_cmp -o Vtb_hn_dbuf_cmp rtl/atc_hn_dbuf.v rtl/atc_hn_cmp.v dv/hn/checkers/atc_hn_dbuf_chk.sv dv/hn/checkers/atc_hn_cmp_chk.sv dv/hn/unit/io/tb_hn_dbuf_cmp.sv && build/hn_dbuf_cmp/Vtb_hn_dbuf_cmp +seed=1 +verilator+rand+reset+2

module tb_hn_dbuf_cmp;

  localparam int SLOTS = 80;
  localparam int TRK = 64;
  localparam int RANDOM_CYCLES = 20000;
  localparam int STREAM_CYCLES = 500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;

  always #5 clk = ~clk;

  // Data buffer ports
  logic         in_wr_en = 1'b0;
  logic [  5:0] in_wr_idx = '0;
  logic [511:0] in_wr_data = '0;
  logic [ 63:0] in_wr_strb = '0;
  logic         snp_wr_en = 1'b0;
  logic [  6:0] snp_wr_idx = '0;
  logic [511:0] snp_wr_data = '0;
  logic         mem_wr_en = 1'b0;
  logic [  6:0] mem_wr_idx = '0;
  logic [511:0] mem_wr_data = '0;
  logic         mem_rd_en = 1'b0;
  logic [  6:0] mem_rd_idx = '0;
  logic [511:0] mem_rd_data;
  logic [ 63:0] mem_rd_strb;
  logic         cmp_rd_en;
  logic [  5:0] cmp_rd_idx;
  logic [511:0] cmp_rd_data;

  // Completion unit ports
  logic         req_valid = 1'b0;
  logic         req_ready;
  logic [  5:0] req_idx = '0;
  logic [  4:0] req_node = '0;
  logic [  7:0] req_txn = '0;
  logic         req_op = 1'b0;
  logic [  1:0] req_grant = '0;
  logic         req_err = 1'b0;
  logic         m_cmp_valid;
  logic         m_cmp_ready = 1'b0;
  logic [  4:0] m_cmp_node;
  logic [  7:0] m_cmp_txn_id;
  logic         m_cmp_opcode;
  logic [  1:0] m_cmp_state;
  logic         m_cmp_error;
  logic [  5:0] m_cmp_home_id;
  logic [511:0] m_cmp_data;
  logic         s_ack_valid = 1'b0;
  logic         s_ack_ready;
  logic [  5:0] s_ack_home_id = '0;
  logic         ack_valid;
  logic [  5:0] ack_idx;

  atc_hn_dbuf u_dbuf (
      .clk        (clk),
      .in_wr_en   (in_wr_en),
      .in_wr_idx  (in_wr_idx),
      .in_wr_data (in_wr_data),
      .in_wr_strb (in_wr_strb),
      .snp_wr_en  (snp_wr_en),
      .snp_wr_idx (snp_wr_idx),
      .snp_wr_data(snp_wr_data),
      .mem_wr_en  (mem_wr_en),
      .mem_wr_idx (mem_wr_idx),
      .mem_wr_data(mem_wr_data),
      .cmp_rd_en  (cmp_rd_en),
      .cmp_rd_idx (cmp_rd_idx),
      .cmp_rd_data(cmp_rd_data),
      .mem_rd_en  (mem_rd_en),
      .mem_rd_idx (mem_rd_idx),
      .mem_rd_data(mem_rd_data),
      .mem_rd_strb(mem_rd_strb)
  );

  atc_hn_cmp u_cmp (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_idx      (req_idx),
      .req_node     (req_node),
      .req_txn      (req_txn),
      .req_op       (req_op),
      .req_grant    (req_grant),
      .req_err      (req_err),
      .dbuf_rd_en   (cmp_rd_en),
      .dbuf_rd_idx  (cmp_rd_idx),
      .dbuf_rd_data (cmp_rd_data),
      .m_cmp_valid  (m_cmp_valid),
      .m_cmp_ready  (m_cmp_ready),
      .m_cmp_node   (m_cmp_node),
      .m_cmp_txn_id (m_cmp_txn_id),
      .m_cmp_opcode (m_cmp_opcode),
      .m_cmp_state  (m_cmp_state),
      .m_cmp_error  (m_cmp_error),
      .m_cmp_home_id(m_cmp_home_id),
      .m_cmp_data   (m_cmp_data),
      .s_ack_valid  (s_ack_valid),
      .s_ack_ready  (s_ack_ready),
      .s_ack_home_id(s_ack_home_id),
      .ack_valid    (ack_valid),
      .ack_idx      (ack_idx)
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

  // Model of the buffer from the write rules: the intake port writes line
  // and strobes, the snoop and memory ports write the bytes whose strobe is
  // clear (every byte in BIB slots) and set every strobe, snoop data first
  logic [511:0] line_model[SLOTS];
  logic [63:0] strb_model[SLOTS];
  logic [SLOTS-1:0] slot_written = '0;

  function automatic void merge(int slot, logic [511:0] data);
    for (int b = 0; b < 64; b++) begin
      if (slot >= TRK || !strb_model[slot][b]) line_model[slot][b*8+:8] = data[b*8+:8];
    end
    strb_model[slot] = '1;
  endfunction

  // Completions expected on m_cmp, oldest first
  typedef struct {
    logic [22:0]  fields;
    logic [511:0] data;
    logic         data_known;
  } completion_t;

  completion_t expected[$];
  int sent = 0;
  int taken = 0;
  int acks_sent = 0;
  int acks_seen = 0;
  logic [5:0] ack_expect[$];
  logic mem_read_pending = 1'b0;
  logic [511:0] mem_read_line;
  logic [63:0] mem_read_strb;
  int mem_reads_checked = 0;
  logic req_taken = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      // Completion taken: its line is the slot as it was before this cycle
      req_taken = req_valid && req_ready;
      if (req_taken) begin
        completion_t c;
        c.fields = {req_idx, req_node, req_txn, req_op, req_grant, req_err};
        c.data = line_model[req_idx];
        c.data_known = slot_written[req_idx];
        expected.push_back(c);
        taken++;
      end
      if (m_cmp_valid && m_cmp_ready) begin
        if (expected.size() == 0) begin
          fail("completion sent that was never taken");
        end else begin
          completion_t c;
          c = expected.pop_front();
          if ({m_cmp_home_id, m_cmp_node, m_cmp_txn_id, m_cmp_opcode, m_cmp_state, m_cmp_error} !=
              c.fields)
            fail($sformatf(
                 "completion fields 0x%06x, expected 0x%06x",
                 {
                   m_cmp_home_id, m_cmp_node, m_cmp_txn_id, m_cmp_opcode, m_cmp_state, m_cmp_error
                 },
                 c.fields
                 ));
          if (c.data_known && m_cmp_data !== c.data) fail("completion line");
        end
        sent++;
      end

      // Slice write read port
      if (mem_read_pending) begin
        if (mem_rd_data !== mem_read_line || mem_rd_strb !== mem_read_strb) fail("mem read port");
        mem_reads_checked++;
      end
      mem_read_pending <= mem_rd_en && slot_written[mem_rd_idx];
      if (mem_rd_en) begin
        mem_read_line <= line_model[mem_rd_idx];
        mem_read_strb <= strb_model[mem_rd_idx];
      end

      // CompAck passed on
      if (s_ack_valid && s_ack_ready) begin
        ack_expect.push_back(s_ack_home_id);
        acks_sent++;
      end
      if (ack_valid) begin
        if (ack_expect.size() == 0 || ack_idx != ack_expect.pop_front()) fail("CompAck index");
        acks_seen++;
      end
    end

    // Writes of this cycle
    if (in_wr_en) begin
      line_model[in_wr_idx]   = in_wr_data;
      strb_model[in_wr_idx]   = in_wr_strb;
      slot_written[in_wr_idx] = 1'b1;
    end
    if (snp_wr_en && slot_written[snp_wr_idx]) merge(snp_wr_idx, snp_wr_data);
    if (mem_wr_en && slot_written[mem_wr_idx] && !(snp_wr_en && snp_wr_idx == mem_wr_idx)) begin
      merge(mem_wr_idx, mem_wr_data);
    end
  end

  // Drivers, applied just after the edge
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic idle_writes();
    in_wr_en  = 1'b0;
    snp_wr_en = 1'b0;
    mem_wr_en = 1'b0;
    mem_rd_en = 1'b0;
  endtask

  task automatic new_request();
    req_idx   = 6'($urandom_range(0, TRK - 1));
    req_node  = 5'($urandom);
    req_txn   = 8'($urandom);
    req_op    = 1'($urandom);
    req_grant = 2'($urandom);
    req_err   = 1'($urandom);
  endtask

  // Fill every slot through the intake port, BIB slots through snoop data,
  // so that every later read has a known line
  task automatic fill_all();
    for (int s = 0; s < TRK; s++) begin
      in_wr_en   = 1'b1;
      in_wr_idx  = 6'(s);
      in_wr_data = random_line();
      in_wr_strb = {$urandom, $urandom};
      step();
    end
    in_wr_en = 1'b0;
    for (int s = TRK; s < SLOTS; s++) begin
      snp_wr_en = 1'b1;
      snp_wr_idx = 7'(s);
      snp_wr_data = random_line();
      slot_written[s] = 1'b1;
      strb_model[s] = '0;
      step();
    end
    snp_wr_en = 1'b0;
  endtask

  // Directed merge cases on one tracker and one BIB slot
  task automatic directed_merge();
    logic [511:0] request_line;
    logic [511:0] snoop_line;
    logic [511:0] expect_line;
    logic [ 63:0] strobes;

    request_line = random_line();
    snoop_line = random_line();
    strobes = 64'h0000_FFFF_0F0F_8001;
    for (int b = 0; b < 64; b++) begin
      expect_line[b*8+:8] = strobes[b] ? request_line[b*8+:8] : snoop_line[b*8+:8];
    end

    // WriteUnique line, then dirty snoop data, then a slice line that must
    // change nothing
    in_wr_en   = 1'b1;
    in_wr_idx  = 6'd5;
    in_wr_data = request_line;
    in_wr_strb = strobes;
    step();
    in_wr_en = 1'b0;
    snp_wr_en = 1'b1;
    snp_wr_idx = 7'd5;
    snp_wr_data = snoop_line;
    step();
    snp_wr_en   = 1'b0;
    mem_wr_en   = 1'b1;
    mem_wr_idx  = 7'd5;
    mem_wr_data = random_line();
    step();
    mem_wr_en  = 1'b0;
    mem_rd_en  = 1'b1;
    mem_rd_idx = 7'd5;
    step();
    mem_rd_en = 1'b0;
    #1;
    if (mem_rd_data !== expect_line) fail("merge under the request's strobes");
    if (mem_rd_strb !== '1) fail("strobes after merge");

    // Snoop and slice data for one slot in one cycle: snoop data wins
    in_wr_en   = 1'b1;
    in_wr_idx  = 6'd6;
    in_wr_data = request_line;
    in_wr_strb = '0;
    step();
    in_wr_en = 1'b0;
    snp_wr_en = 1'b1;
    snp_wr_idx = 7'd6;
    snp_wr_data = snoop_line;
    mem_wr_en = 1'b1;
    mem_wr_idx = 7'd6;
    mem_wr_data = random_line();
    step();
    idle_writes();
    mem_rd_en  = 1'b1;
    mem_rd_idx = 7'd6;
    step();
    mem_rd_en = 1'b0;
    #1;
    if (mem_rd_data !== snoop_line) fail("snoop data over slice data in one cycle");

    // A BIB slot takes every byte of every write
    snp_wr_en   = 1'b1;
    snp_wr_idx  = 7'd70;
    snp_wr_data = request_line;
    step();
    snp_wr_idx  = 7'd70;
    snp_wr_data = snoop_line;
    step();
    snp_wr_en  = 1'b0;
    mem_rd_en  = 1'b1;
    mem_rd_idx = 7'd70;
    step();
    mem_rd_en = 1'b0;
    #1;
    if (mem_rd_data !== snoop_line || mem_rd_strb !== '1) fail("BIB slot write");

    // A read in the cycle of a write returns the old line
    in_wr_en   = 1'b1;
    in_wr_idx  = 6'd7;
    in_wr_data = request_line;
    in_wr_strb = '1;
    step();
    in_wr_idx  = 6'd7;
    in_wr_data = snoop_line;
    mem_rd_en  = 1'b1;
    mem_rd_idx = 7'd7;
    step();
    in_wr_en  = 1'b0;
    mem_rd_en = 1'b0;
    #1;
    if (mem_rd_data !== request_line) fail("read in the write cycle returns the old line");
  endtask

  // Random traffic with random backpressure on m_cmp
  task automatic random_traffic(int cycles, int ready_percent);
    for (int i = 0; i < cycles; i++) begin
      idle_writes();
      if ($urandom_range(0, 3) == 0) begin
        in_wr_en   = 1'b1;
        in_wr_idx  = 6'($urandom_range(0, TRK - 1));
        in_wr_data = random_line();
        in_wr_strb = {$urandom, $urandom};
      end
      if ($urandom_range(0, 3) == 0) begin
        snp_wr_en   = 1'b1;
        snp_wr_idx  = 7'($urandom_range(0, SLOTS - 1));
        snp_wr_data = random_line();
      end
      if ($urandom_range(0, 3) == 0) begin
        mem_wr_en   = 1'b1;
        mem_wr_idx  = 7'($urandom_range(0, SLOTS - 1));
        mem_wr_data = random_line();
      end
      // The intake never writes a slot that snoop or slice data goes to
      if (in_wr_en && snp_wr_en && snp_wr_idx == {1'b0, in_wr_idx}) snp_wr_en = 1'b0;
      if (in_wr_en && mem_wr_en && mem_wr_idx == {1'b0, in_wr_idx}) mem_wr_en = 1'b0;
      if ($urandom_range(0, 2) == 0) begin
        mem_rd_en  = 1'b1;
        mem_rd_idx = 7'($urandom_range(0, SLOTS - 1));
      end

      // A request stays with its fields until it is taken
      if (!req_valid) begin
        req_valid = $urandom_range(0, 99) < 70;
        new_request();
      end
      m_cmp_ready   = $urandom_range(0, 99) < ready_percent;
      s_ack_valid   = $urandom_range(0, 1);
      s_ack_home_id = 6'($urandom);
      @(posedge clk);
      #1;
      if (req_taken) req_valid = 1'b0;
    end
  endtask

  // Drain without new requests
  task automatic drain();
    idle_writes();
    s_ack_valid = 1'b0;
    m_cmp_ready = 1'b1;
    while (req_valid) begin
      step();
      if (req_taken) req_valid = 1'b0;
    end
    repeat (8) step();
  endtask

  initial begin
    int seed;
    int stream_start;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    repeat (3) step();
    rst_n = 1'b1;
    step();
    if (s_ack_ready) fail("CompAck taken before init");
    init_done = 1'b1;
    step();

    fill_all();
    directed_merge();
    random_traffic(RANDOM_CYCLES / 2, 50);
    random_traffic(RANDOM_CYCLES / 2, 90);

    // Reset with completions stalled on m_cmp: nothing is taken in reset,
    // and none is sent after it
    random_traffic(200, 10);
    rst_n = 1'b0;
    #1;
    if (req_ready || s_ack_ready) fail("taken in the first cycle of reset");
    repeat (3) begin
      step();
      if (req_ready || s_ack_ready || m_cmp_valid || ack_valid) fail("port active in reset");
    end
    req_valid   = 1'b0;
    s_ack_valid = 1'b0;
    expected.delete();
    ack_expect.delete();
    sent = taken;
    acks_seen = acks_sent;
    rst_n = 1'b1;
    step();
    if (m_cmp_valid) fail("completion after reset");
    random_traffic(RANDOM_CYCLES / 4, 50);
    drain();

    // One completion a cycle with the channel always ready
    stream_start = sent;
    m_cmp_ready  = 1'b1;
    for (int i = 0; i < STREAM_CYCLES; i++) begin
      req_valid = 1'b1;
      new_request();
      step();
    end
    req_valid = 1'b0;
    drain();
    if (sent - stream_start != STREAM_CYCLES) begin
      fail($sformatf("stream sent %0d of %0d", sent - stream_start, STREAM_CYCLES));
    end

    if (expected.size() != 0) fail($sformatf("%0d completions never sent", expected.size()));
    if (acks_seen != acks_sent) fail("CompAck lost");
    if (taken < RANDOM_CYCLES / 4) fail("too few completions taken");
    if (mem_reads_checked < RANDOM_CYCLES / 8) fail("too few slice write reads checked");

    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS: %0d completions, %0d read port lines, %0d CompAcks", sent, mem_reads_checked,
             acks_seen);
    $finish;
  end

endmodule
