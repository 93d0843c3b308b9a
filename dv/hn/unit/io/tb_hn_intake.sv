// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl --top-module tb_hn_intake -Mdir build/hn_intake -o Vtb_hn_intake rtl/atc_hn_intake.v dv/hn/checkers/atc_hn_intake_chk.sv dv/hn/unit/io/tb_hn_intake.sv && build/hn_intake/Vtb_hn_intake +seed=1 +verilator+rand+reset+2

module tb_hn_intake;

  localparam int CYCLES = 20000;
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
  logic         alloc_ready;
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

  assign alloc_ready = trk_free_count != 0;

  atc_hn_intake u_intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .slice_id      (SLICE),
      .init_done     (init_done),
      .s_req_valid   (s_req_valid),
      .s_req_ready   (s_req_ready),
      .s_req_opcode  (s_req_opcode),
      .s_req_src     (s_req_src),
      .s_req_txn_id  (s_req_txn_id),
      .s_req_addr    (s_req_addr),
      .s_req_cls     (s_req_cls),
      .s_req_data    (s_req_data),
      .s_req_strb    (s_req_strb),
      .s_req_room    (s_req_room),
      .alloc_valid   (alloc_valid),
      .alloc_ready   (alloc_ready),
      .alloc_idx     (alloc_idx),
      .alloc_op      (alloc_op),
      .alloc_src     (alloc_src),
      .alloc_txn     (alloc_txn),
      .alloc_laddr   (alloc_laddr),
      .alloc_cls     (alloc_cls),
      .alloc_err     (alloc_err),
      .trk_free_count(trk_free_count),
      .dbuf_wr_en    (dbuf_wr_en),
      .dbuf_wr_idx   (dbuf_wr_idx),
      .dbuf_wr_data  (dbuf_wr_data),
      .dbuf_wr_strb  (dbuf_wr_strb),
      .err_valid     (err_valid),
      .err_rec       (err_rec)
  );

  int errors = 0;

  task automatic fail(string what);
    $display("FAIL: %s at %0t", what, $time);
    errors++;
  endtask

  // Requests taken, with what the rules say they become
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
  } request_t;

  request_t taken[$];
  int accepted = 0;
  int allocated = 0;
  int bypassed = 0;
  int logged = 0;
  int error_requests = 0;
  logic [55:0] log_expect[$];
  int free_percent = 50;
  int valid_percent = 70;
  logic room_last = 1'b0;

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
    return r;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_req_valid && s_req_ready) begin
        request_t r;
        r = classify();
        taken.push_back(r);
        if (r.err) begin
          log_expect.push_back({r.code, r.src, r.txn, r.laddr});
          error_requests++;
        end
        accepted++;
        if (alloc_valid && alloc_ready && taken.size() == 1) bypassed++;
      end
      if (s_req_ready && !init_done) fail("request taken before init");
      if (room_last && !s_req_ready) fail("room given but READY low");

      if (alloc_valid && alloc_ready) begin
        request_t r;
        if (taken.size() == 0) begin
          fail("allocation of a request never taken");
        end else begin
          r = taken.pop_front();
          if ({alloc_op, alloc_src, alloc_txn, alloc_laddr, alloc_cls, alloc_err} !=
              {r.op, r.src, r.txn, r.laddr, r.cls, r.err})
            fail("allocation out of order or with wrong fields");
          if (!dbuf_wr_en || dbuf_wr_idx != alloc_idx || dbuf_wr_strb != r.strb)
            fail("line write at allocation");
          if (r.strb != '0 && dbuf_wr_data != r.data) fail("line written");
        end
        allocated++;
      end else if (dbuf_wr_en) begin
        fail("line written without allocation");
      end

      if (err_valid) begin
        if (log_expect.size() == 0 || err_rec != log_expect.pop_front()) fail("error record");
        logged++;
      end
    end
    room_last = rst_n && s_req_room[s_req_cls];
  end

  // Tracker: free count from registered state, entries retire at random
  always @(posedge clk) begin
    logic alloc_now;
    alloc_now = alloc_valid && alloc_ready;
    #1;
    if (!rst_n) begin
      trk_free_count <= 7'd64;
    end else begin
      int next_free;
      next_free = int'(trk_free_count) - int'(alloc_now);
      if (next_free < 64 && $urandom_range(0, 99) < free_percent) next_free++;
      trk_free_count <= 7'(next_free);
      alloc_idx <= 6'($urandom);
    end
  end

  // Requester: a request is held with its fields until taken
  always @(posedge clk) begin
    logic taken_now;
    taken_now = s_req_valid && s_req_ready;
    #1;
    if (taken_now || !s_req_valid) begin
      s_req_valid <= $urandom_range(0, 99) < valid_percent;
      s_req_opcode <= 3'($urandom);
      s_req_src <= 5'($urandom);
      s_req_txn_id <= 8'($urandom);
      s_req_addr <= {$urandom, 16'($urandom)};
      if ($urandom_range(0, 9) != 0) s_req_addr[8:6] <= SLICE;
      s_req_cls <= 4'($urandom);
      for (int w = 0; w < 16; w++) s_req_data[w*32+:32] <= $urandom;
      s_req_strb <= {$urandom, $urandom};
    end
  end

  initial begin
    int seed;
    int first;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (5) @(posedge clk);
    #1 init_done = 1'b1;

    // Tracker often full, then rarely
    free_percent = 20;
    repeat (CYCLES / 2) @(posedge clk);
    free_percent = 95;
    repeat (CYCLES / 2) @(posedge clk);

    // Reset with requests waiting: nothing is taken in reset or before the
    // init sweep ends, and the buffer starts empty
    free_percent = 10;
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
    taken.delete();
    log_expect.delete();
    logged = error_requests;
    @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (5) @(posedge clk);
    if (alloc_valid) fail("allocation after reset without a request");
    #1 init_done = 1'b1;
    free_percent = 95;
    repeat (2000) @(posedge clk);

    // With free entries and a request every cycle, one is taken a cycle
    free_percent  = 100;
    valid_percent = 100;
    repeat (20) @(posedge clk);
    first = accepted;
    repeat (500) @(posedge clk);
    if (accepted - first < 495)
      fail($sformatf("%0d of 500 cycles took a request", accepted - first));

    valid_percent = 0;
    repeat (20) @(posedge clk);
    if (taken.size() != 0) fail("requests left in the buffer");
    if (logged != error_requests) fail("errors not logged");
    if (bypassed == 0) fail("no request allocated in its own cycle");

    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS: %0d requests, %0d allocated in their own cycle, %0d errors logged", allocated,
             bypassed, logged);
    $finish;
  end

endmodule
