// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl -GSET_W=7 --top-module tb_data -Mdir build/data_7 -o Vtb_data rtl/atc_ram_1rw.v rtl/atc_secded_enc.v rtl/atc_secded_dec.v rtl/atc_dwq.v rtl/atc_data.v dv/checkers/atc_since_reset.sv dv/checkers/atc_data_chk.sv dv/unit/data/tb_data.sv && build/data_7/Vtb_data +seed=1 +verilator+rand+reset+2

module tb_data #(
    parameter SET_W = 7
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAG_W = LADDR_W - SET_W;
  localparam PIPE = 4;
  localparam RING = 8;
  localparam HOT_SETS = 6;
  localparam HOT_WAYS = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic                  s3_valid;
  logic [      OP_W-1:0] s3_op;
  logic [   LADDR_W-1:0] s3_laddr;
  logic [     IDX_W-1:0] s3_idx;
  logic                  s3_full;
  logic [    KIND_W-1:0] s3_kind;
  logic [     WAY_W-1:0] s3_way;
  logic                  s3_evict;
  logic                  s3_evict_dirty;
  logic [   LADDR_W-1:0] s3_evict_laddr;
  logic [     WBB_W-1:0] s3_wbb_idx;
  logic [           1:0] s3_inst_resp;
  logic [    LINE_W-1:0] s3_inst_data;
  logic [    LINE_W-1:0] wdb_rd_data;
  logic [LINE_BYTES-1:0] wdb_rd_strb;
  logic                  inject_single;
  logic                  inject_double;
  logic [           2:0] inject_word;
  logic                  inject_done;
  logic                  d3_rd_valid;
  logic [  RD_TRK_W-1:0] d3_rd_idx;
  logic [    LINE_W-1:0] d3_rd_data;
  logic [           1:0] d3_rd_resp;
  logic                  d4_wr_valid;
  logic [  WR_TRK_W-1:0] d4_wr_idx;
  logic [           1:0] d4_wr_resp;
  logic                  wbb_wr_valid;
  logic [     WBB_W-1:0] wbb_wr_idx;
  logic [    LINE_W-1:0] wbb_wr_data;
  logic [LINE_BYTES-1:0] wbb_wr_strb;
  logic [           1:0] dwq_credit_ret;
  logic                  dwq_drain_req;
  logic                  ecc_corr_evt;
  logic                  ecc_uncorr_evt;
  logic [   LADDR_W-1:0] ecc_err_laddr;

  atc_data #(
      .SET_W(SET_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s3_valid      (s3_valid),
      .s3_op         (s3_op),
      .s3_laddr      (s3_laddr),
      .s3_idx        (s3_idx),
      .s3_full       (s3_full),
      .s3_kind       (s3_kind),
      .s3_way        (s3_way),
      .s3_evict      (s3_evict),
      .s3_evict_dirty(s3_evict_dirty),
      .s3_evict_laddr(s3_evict_laddr),
      .s3_wbb_idx    (s3_wbb_idx),
      .s3_inst_resp  (s3_inst_resp),
      .s3_inst_bypass(1'b0),
      .s3_inst_data  (s3_inst_data),
      .wdb_rd_data   (wdb_rd_data),
      .wdb_rd_strb   (wdb_rd_strb),
      .inject_single (inject_single),
      .inject_double (inject_double),
      .inject_word   (inject_word),
      .inject_done   (inject_done),
      .d3_rd_valid   (d3_rd_valid),
      .d3_rd_idx     (d3_rd_idx),
      .d3_rd_data    (d3_rd_data),
      .d3_rd_resp    (d3_rd_resp),
      .d4_wr_valid   (d4_wr_valid),
      .d4_wr_idx     (d4_wr_idx),
      .d4_wr_resp    (d4_wr_resp),
      .wbb_wr_valid  (wbb_wr_valid),
      .wbb_wr_idx    (wbb_wr_idx),
      .wbb_wr_data   (wbb_wr_data),
      .wbb_wr_strb   (wbb_wr_strb),
      .dwq_credit_ret(dwq_credit_ret),
      .dwq_drain_req (dwq_drain_req),
      .ecc_corr_evt  (ecc_corr_evt),
      .ecc_uncorr_evt(ecc_uncorr_evt),
      .ecc_err_laddr (ecc_err_laddr)
  );

  // Stand-alone codec for the code check
  logic [63:0] code_in;
  logic [71:0] code_word;
  logic [71:0] code_rx;
  logic [63:0] code_out;
  logic        code_corr;
  logic        code_uncorr;

  atc_secded_enc u_code_enc (
      .data(code_in),
      .code(code_word)
  );

  atc_secded_dec u_code_dec (
      .code         (code_rx),
      .data         (code_out),
      .corrected    (code_corr),
      .uncorrectable(code_uncorr)
  );

  // Operations and model state
  typedef struct {
    bit                  valid;
    bit [OP_W-1:0]       op;
    bit [KIND_W-1:0]     kind;
    bit                  full;
    bit                  evict_dirty;
    bit [SET_W-1:0]      set;
    bit [WAY_W-1:0]      way;
    bit [IDX_W-1:0]      idx;
    bit [WBB_W-1:0]      wbb_idx;
    bit [TAG_W-1:0]      tag;
    bit [TAG_W-1:0]      evict_tag;
    bit [1:0]            inst_resp;
    bit [LINE_W-1:0]     wdata;
    bit [LINE_BYTES-1:0] wstrb;
    bit [LINE_W-1:0]     rd_data;
    bit [WORDS-1:0]      rd_bad;
    bit [WORDS-1:0]      rd_flip;
  } op_t;

  // A stored line: data, words stored uncorrectable, words stored with one
  // flipped bit
  typedef struct {
    bit [LINE_W-1:0] data;
    bit [WORDS-1:0]  bad;
    bit [WORDS-1:0]  flip;
  } line_t;

  line_t              mem            [int];
  bit                 written        [int];
  int                 queued_banks   [       $];
  op_t                pipe           [    PIPE];
  op_t                ring           [    RING];
  longint             cycle;
  int                 credits;
  int                 errors;
  bit                 drain_seen;
  bit                 in_reset;
  bit                 inj_single_reg;
  bit                 inj_double_reg;
  bit     [      2:0] inj_word_reg;
  bit     [SET_W-1:0] hot_set        [HOT_SETS];
  bit     [WAY_W-1:0] hot_way        [HOT_WAYS];

  // Event counts, so that a phase can show it reached its case
  int                 n_reads;
  int                 n_writes;
  int                 n_wbb;
  int                 n_corr;
  int                 n_uncorr;
  int                 n_rd_slverr;
  int                 n_wr_slverr;
  int                 n_inject;
  int                 n_drain_req;
  int                 n_fwd_d2;
  int                 n_fwd_d3;
  int                 n_fwd_queue;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  // Operation rules
  function automatic int key_of(input op_t o);
    return int'(o.set) * WAYS + int'(o.way);
  endfunction

  function automatic int bank_of(input op_t o);
    return int'(o.set[1:0]);
  endfunction

  function automatic bit op_reads(input op_t o);
    return o.valid && ((o.op == OP_READ && o.kind == KIND_HIT) ||
        (o.op == OP_WRITE && o.kind == KIND_HIT && !o.full) || o.evict_dirty);
  endfunction

  function automatic bit op_writes(input op_t o);
    return o.valid && ((o.op == OP_WRITE && (o.kind == KIND_HIT || o.kind == KIND_FULL_WRITE)) ||
        (o.op == OP_INSTALL && o.kind == KIND_INSTALL && o.inst_resp == RESP_OKAY));
  endfunction

  function automatic bit op_credit(input op_t o);
    return o.valid && (o.op == OP_WRITE || o.op == OP_INSTALL);
  endfunction

  function automatic bit op_read_resp(input op_t o);
    return o.valid && o.op == OP_READ && o.kind == KIND_HIT;
  endfunction

  function automatic bit op_write_resp(input op_t o);
    return o.valid && o.op == OP_WRITE && (o.kind == KIND_HIT || o.kind == KIND_FULL_WRITE);
  endfunction

  function automatic bit op_to_wbb(input op_t o);
    return o.valid && (o.evict_dirty || (o.op == OP_WRITE && o.kind == KIND_BYPASS));
  endfunction

  function automatic bit op_merges(input op_t o);
    return o.valid && o.op == OP_WRITE && o.kind == KIND_HIT && !o.full;
  endfunction

  // Random values
  function automatic bit [LINE_W-1:0] rand_line();
    bit [LINE_W-1:0] line;
    for (int i = 0; i < LINE_W / 32; i++) begin
      line[i*32+:32] = $urandom;
    end
    return line;
  endfunction

  function automatic bit [LINE_BYTES-1:0] rand_strobes();
    bit [LINE_BYTES-1:0] strobes;
    int word;
    strobes = '0;
    case ($urandom_range(
        0, 4
    ))
      0: strobes[$urandom_range(0, LINE_BYTES-1)] = 1'b1;
      1: strobes[$urandom_range(0, WORDS-1)*8+:8] = 8'hFF;
      2: strobes = {$urandom, $urandom};
      3: begin
        strobes = '1;
        strobes[$urandom_range(0, LINE_BYTES-1)] = 1'b0;
      end
      default: begin
        word = $urandom_range(0, WORDS - 2);
        strobes[word*8+:16] = 16'($urandom);
      end
    endcase
    return strobes;
  endfunction

  function automatic op_t new_op(input bit [OP_W-1:0] op, input bit [KIND_W-1:0] kind,
                                 input bit [SET_W-1:0] set, input bit [WAY_W-1:0] way);
    op_t o;
    o.valid       = 1'b1;
    o.op          = op;
    o.kind        = kind;
    o.full        = 1'b0;
    o.evict_dirty = 1'b0;
    o.set         = set;
    o.way         = way;
    o.idx         = IDX_W'($urandom);
    o.wbb_idx     = WBB_W'($urandom);
    o.tag         = TAG_W'({$urandom, $urandom});
    o.evict_tag   = TAG_W'({$urandom, $urandom});
    o.inst_resp   = RESP_OKAY;
    o.wdata       = rand_line();
    o.wstrb       = '0;
    o.rd_data     = '0;
    o.rd_bad      = '0;
    o.rd_flip     = '0;
    if (op == OP_WRITE) begin
      o.wstrb = rand_strobes();
    end
    return o;
  endfunction

  function automatic op_t read_hit(input bit [SET_W-1:0] set, input bit [WAY_W-1:0] way);
    return new_op(OP_READ, KIND_HIT, set, way);
  endfunction

  function automatic op_t write_hit(input bit [SET_W-1:0] set, input bit [WAY_W-1:0] way,
                                    input bit full);
    op_t o;
    o = new_op(OP_WRITE, KIND_HIT, set, way);
    if (full) begin
      o.full  = 1'b1;
      o.wstrb = '1;
    end
    return o;
  endfunction

  function automatic op_t full_write(input bit [SET_W-1:0] set, input bit [WAY_W-1:0] way,
                                     input bit dirty);
    op_t o;
    o             = new_op(OP_WRITE, KIND_FULL_WRITE, set, way);
    o.full        = 1'b1;
    o.wstrb       = '1;
    o.evict_dirty = dirty;
    return o;
  endfunction

  function automatic op_t alloc(input bit [OP_W-1:0] op, input bit [SET_W-1:0] set,
                                input bit [WAY_W-1:0] way, input bit dirty);
    op_t o;
    o             = new_op(op, KIND_ALLOC, set, way);
    o.evict_dirty = dirty;
    return o;
  endfunction

  function automatic op_t install(input bit [SET_W-1:0] set, input bit [WAY_W-1:0] way,
                                  input bit [1:0] resp);
    op_t o;
    o           = new_op(OP_INSTALL, KIND_INSTALL, set, way);
    o.inst_resp = resp;
    return o;
  endfunction

  function automatic op_t bubble();
    op_t o;
    o = new_op(OP_READ, KIND_OTHER, '0, '0);
    o.valid = 1'b0;
    return o;
  endfunction

  // S3 bus, with noise on every field the operation does not own
  task automatic drive_s3(input op_t o);
    s3_valid       = o.valid;
    s3_op          = o.valid ? o.op : OP_W'($urandom);
    s3_kind        = o.valid ? o.kind : KIND_W'($urandom);
    s3_laddr       = {o.tag, o.set};
    s3_idx         = o.idx;
    s3_full        = o.full;
    s3_way         = o.way;
    s3_evict_dirty = o.valid ? o.evict_dirty : 1'($urandom);
    s3_evict       = s3_evict_dirty || 1'($urandom);
    s3_evict_laddr = {o.evict_tag, o.set};
    s3_wbb_idx     = o.wbb_idx;
    s3_inst_resp   = o.inst_resp;
    s3_inst_data   = (o.valid && o.op == OP_INSTALL) ? o.wdata : rand_line();
    wdb_rd_data    = (o.valid && o.op == OP_WRITE) ? o.wdata : rand_line();
    wdb_rd_strb    = (o.valid && o.op == OP_WRITE) ? o.wstrb : 64'({$urandom, $urandom});
  endtask

  // Model of one cycle: the D4 operation is applied first, then the D3
  // operation reads the model. Injection is taken in the cycle of D4.
  task automatic check_cycle();
    op_t o1;
    op_t o3;
    op_t o4;
    line_t line;
    int exp_ret;
    bit pop;
    bit [1:0] exp_resp;
    bit [WORDS-1:0] written_words;
    bit [LADDR_W-1:0] exp_laddr;

    o1 = ring[(cycle-1)%RING];
    o3 = ring[(cycle-3)%RING];
    o4 = ring[(cycle-4)%RING];

    // Drain and credits
    if (dwq_drain_req !== (queued_banks.size() == DWQ_DEPTH)) begin
      fail($sformatf("drain request %b with %0d queued", dwq_drain_req, queued_banks.size()));
    end
    if (dwq_drain_req) begin
      n_drain_req++;
    end
    pop = queued_banks.size() != 0 && !(op_reads(o1) && bank_of(o1) == queued_banks[0]);
    exp_ret = int'(pop) + int'(op_credit(o4) && !op_writes(o4));
    if (int'(dwq_credit_ret) != exp_ret) begin
      fail($sformatf("credit return %0d, expected %0d", dwq_credit_ret, exp_ret));
    end
    credits += int'(dwq_credit_ret);
    if (credits > DWQ_DEPTH) begin
      fail($sformatf("%0d credits returned beyond the queue depth", credits - DWQ_DEPTH));
    end
    if (pop) begin
      void'(queued_banks.pop_front());
    end

    // D4 write
    if (inject_done !== (op_writes(o4) && (inj_single_reg || inj_double_reg))) begin
      fail($sformatf("inject_done %b", inject_done));
    end
    exp_resp = RESP_OKAY;
    if (op_writes(o4)) begin
      n_writes++;
      line.data = o4.wdata;
      line.bad  = '0;
      line.flip = '0;
      if (op_merges(o4)) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (!o4.wstrb[b]) begin
            line.data[b*8+:8] = o4.rd_data[b*8+:8];
          end
        end
        for (int w = 0; w < WORDS; w++) begin
          written_words[w] = |o4.wstrb[w*8+:8];
        end
        line.bad = o4.rd_bad;
        if (|(o4.rd_bad & written_words)) begin
          exp_resp = RESP_SLVERR;
        end
      end
      if ((inj_single_reg || inj_double_reg) && !line.bad[inj_word_reg]) begin
        n_inject++;
        if (inj_double_reg) begin
          line.bad[inj_word_reg] = 1'b1;
        end else begin
          line.flip[inj_word_reg] = 1'b1;
        end
      end
      mem[key_of(o4)] = line;
      queued_banks.push_back(bank_of(o4));
    end
    if (inject_done) begin
      inj_single_reg = 1'b0;
      inj_double_reg = 1'b0;
    end

    if (d4_wr_valid !== op_write_resp(o4)) begin
      fail($sformatf("d4_wr_valid %b", d4_wr_valid));
    end else if (d4_wr_valid) begin
      if (d4_wr_idx !== o4.idx[WR_TRK_W-1:0] || d4_wr_resp !== exp_resp) begin
        fail($sformatf(
             "d4_wr idx %0d resp %0d, expected %0d %0d",
             d4_wr_idx,
             d4_wr_resp,
             o4.idx[WR_TRK_W-1:0],
             exp_resp
             ));
      end
      if (d4_wr_resp == RESP_SLVERR) begin
        n_wr_slverr++;
      end
    end

    // D4 write-back buffer line
    if (wbb_wr_valid !== op_to_wbb(o4)) begin
      fail($sformatf("wbb_wr_valid %b", wbb_wr_valid));
    end else if (wbb_wr_valid) begin
      n_wbb++;
      if (wbb_wr_idx !== o4.wbb_idx) begin
        fail("write-back buffer index");
      end
      if (o4.evict_dirty) begin
        if (wbb_wr_strb !== '1) begin
          fail("victim strobes");
        end
        for (int w = 0; w < WORDS; w++) begin
          if (!o4.rd_bad[w] && wbb_wr_data[w*WORD_W+:WORD_W] !== o4.rd_data[w*WORD_W+:WORD_W]) begin
            fail($sformatf("victim word %0d of row %0d", w, key_of(o4)));
          end
        end
      end else if (wbb_wr_strb !== o4.wstrb || wbb_wr_data !== o4.wdata) begin
        fail("bypassed write data");
      end
    end

    // D4 events
    exp_laddr = (o4.kind == KIND_HIT) ? {o4.tag, o4.set} : {o4.evict_tag, o4.set};
    if (ecc_corr_evt !== (op_reads(
            o4
        ) && |o4.rd_flip) || ecc_uncorr_evt !== (op_reads(
            o4
        ) && |o4.rd_bad)) begin
      fail($sformatf(
           "ECC events %b %b, expected %b %b",
           ecc_corr_evt,
           ecc_uncorr_evt,
           op_reads(
               o4
           ) && |o4.rd_flip,
           op_reads(
               o4
           ) && |o4.rd_bad
           ));
    end else if ((ecc_corr_evt || ecc_uncorr_evt) && ecc_err_laddr !== exp_laddr) begin
      fail("ECC error line");
    end
    n_corr += int'(ecc_corr_evt);
    n_uncorr += int'(ecc_uncorr_evt);

    // D3 read
    if (op_reads(o3)) begin
      if (!mem.exists(key_of(o3))) begin
        fail("testbench read a row never written");
      end else begin
        line = mem[key_of(o3)];
        o3.rd_data = line.data;
        o3.rd_bad = line.bad;
        o3.rd_flip = line.flip;
        ring[(cycle-3)%RING] = o3;
      end
    end
    if (d3_rd_valid !== op_read_resp(o3)) begin
      fail($sformatf("d3_rd_valid %b", d3_rd_valid));
    end else if (d3_rd_valid) begin
      n_reads++;
      exp_resp = |o3.rd_bad ? RESP_SLVERR : RESP_OKAY;
      if (d3_rd_idx !== o3.idx || d3_rd_resp !== exp_resp) begin
        fail($sformatf(
             "d3_rd idx %0d resp %0d, expected %0d %0d", d3_rd_idx, d3_rd_resp, o3.idx, exp_resp));
      end
      for (int w = 0; w < WORDS; w++) begin
        if (!o3.rd_bad[w] && d3_rd_data[w*WORD_W+:WORD_W] !== o3.rd_data[w*WORD_W+:WORD_W]) begin
          fail($sformatf(
               "read word %0d of row %0d: %h, expected %h",
               w,
               key_of(
                   o3
               ),
               d3_rd_data[w*WORD_W+:WORD_W],
               o3.rd_data[w*WORD_W+:WORD_W]
               ));
        end
      end
      if (d3_rd_resp == RESP_SLVERR) begin
        n_rd_slverr++;
      end
    end

    // Forwarding paths reached
    n_fwd_d2 += int'(u_dut.d2_flags_reg[0] && u_dut.fwd_d2);
    n_fwd_d3 += int'(u_dut.d3_flags_reg[0] && u_dut.fwd_d3);
    n_fwd_queue += int'(u_dut.d2_flags_reg[0] && !u_dut.fwd_d2 && u_dut.dwq_lookup_hit);
  endtask

  // Nothing may leave the unit while it is held in reset
  task automatic check_reset_quiet();
    if (d3_rd_valid || d4_wr_valid || wbb_wr_valid || dwq_credit_ret != 0 || inject_done ||
        ecc_corr_evt || ecc_uncorr_evt || dwq_drain_req) begin
      fail("output active in reset");
    end
  endtask

  task automatic clear_state();
    for (int i = 0; i < PIPE; i++) begin
      pipe[i] = bubble();
    end
    for (int i = 0; i < RING; i++) begin
      ring[i] = bubble();
    end
    mem.delete();
    written.delete();
    queued_banks.delete();
    credits = DWQ_DEPTH;
    drain_seen = 1'b0;
  endtask

  task automatic take_issue(input op_t o);
    if (op_credit(o)) begin
      credits--;
    end
    if (op_writes(o)) begin
      written[key_of(o)] = 1'b1;
    end
  endtask

  // Front end and clock. Every cycle the next operation is issued if the
  // front end rules allow it (a credit per writer, an empty slot after a
  // drain request), and the operation issued three cycles ago is on S3.
  // With reads_pass set, operations without a credit may pass a writer that
  // waits for one, as reads of other classes do.
  // A reset runs for reset_left cycles, and reset_first reaches S3 in the
  // first cycle after it, ahead of the issue pipe.
  op_t issue_q[$];
  int pushed;
  int taken;
  int blocked;
  bit reads_pass;
  bit reset_req;
  bit reset_quiet;
  int reset_left;
  op_t reset_first;

  always @(negedge clk) begin : front_end
    op_t issue;
    int  pick;
    issue = bubble();
    cycle++;

    if (reset_req && !in_reset) begin
      rst_n       = 1'b0;
      in_reset    = 1'b1;
      reset_quiet = 1'b0;
    end else if (reset_req && reset_left > 0) begin
      clear_state();
      reset_left--;
      reset_quiet = 1'b1;
    end else if (reset_req) begin
      pipe[PIPE-2] = reset_first;
      take_issue(reset_first);
      rst_n     = 1'b1;
      in_reset  = 1'b0;
      reset_req = 1'b0;
    end else if (issue_q.size() != 0) begin
      pick = -1;
      if (!issue_q[0].valid) begin
        pick = 0;
      end else if (!drain_seen) begin
        for (int i = 0; i < issue_q.size() && pick < 0; i++) begin
          if (!(op_credit(issue_q[i]) && credits == 0)) begin
            pick = i;
          end else if (!reads_pass) begin
            break;
          end
        end
      end
      if (pick >= 0) begin
        issue = issue_q[pick];
        issue_q.delete(pick);
        take_issue(issue);
        taken++;
        blocked = 0;
      end else if (++blocked > 200) begin
        fail("no credit returned for 200 cycles");
        $fatal(1, "FAIL: %0d errors, no credit returned", errors);
      end
    end

    for (int i = PIPE - 1; i > 0; i--) begin
      pipe[i] = pipe[i-1];
    end
    pipe[0] = issue;
    ring[cycle%RING] = pipe[PIPE-1];
    drive_s3(pipe[PIPE-1]);
    inject_single = inj_single_reg;
    inject_double = inj_double_reg;
    inject_word   = inj_word_reg;

    #1;
    if (!in_reset) begin
      check_cycle();
    end else if (reset_quiet) begin
      check_reset_quiet();
    end
    drain_seen = dwq_drain_req;
  end

  task automatic issue_op(input op_t o);
    issue_q.push_back(o);
    pushed++;
    wait (taken == pushed);
  endtask

  task automatic idle(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      issue_op(bubble());
    end
  endtask

  task automatic settle();
    idle(PIPE + 6);
    for (int i = 0; i < 100 && (credits != DWQ_DEPTH || queued_banks.size() != 0); i++) begin
      idle(1);
    end
    if (credits != DWQ_DEPTH || queued_banks.size() != 0) begin
      fail($sformatf("%0d credits and %0d queued lines after settling", credits, queued_banks.size()
           ));
    end
  endtask

  task automatic apply_reset(input int cycles, input op_t first);
    reset_first = first;
    reset_left  = cycles;
    reset_req   = 1'b1;
    wait (reset_req == 1'b0);
    idle(1);
  endtask

  // Random traffic
  function automatic bit [SET_W-1:0] pick_set(input int hot_percent);
    if ($urandom_range(0, 99) < hot_percent) begin
      return hot_set[$urandom_range(0, HOT_SETS-1)];
    end
    return SET_W'($urandom);
  endfunction

  function automatic bit [WAY_W-1:0] pick_way(input int hot_percent);
    if ($urandom_range(0, 99) < hot_percent) begin
      return hot_way[$urandom_range(0, HOT_WAYS-1)];
    end
    return WAY_W'($urandom);
  endfunction

  function automatic op_t random_op(input int hot_percent);
    bit  [SET_W-1:0] set;
    bit  [WAY_W-1:0] way;
    bit              known;
    int              pick;
    op_t             o;

    set   = pick_set(hot_percent);
    way   = pick_way(hot_percent);
    known = written.exists(int'(set) * WAYS + int'(way));
    pick  = $urandom_range(0, 99);
    if (pick < 25) begin
      o = known ? read_hit(set, way) : write_hit(set, way, 1'b1);
    end else if (pick < 40) begin
      o = write_hit(set, way, !known);
    end else if (pick < 45) begin
      o = write_hit(set, way, 1'b1);
    end else if (pick < 53) begin
      o = full_write(set, way, known && $urandom_range(0, 1) == 1);
    end else if (pick < 61) begin
      o = alloc(
          $urandom_range(
              0, 1
          ) == 1 ? OP_WRITE : OP_READ,
          set,
          way,
          known && $urandom_range(
              0, 4) != 0
      );
    end else if (pick < 66) begin
      o = new_op(OP_WRITE, KIND_BYPASS, set, way);
    end else if (pick < 76) begin
      o = install(set, way, $urandom_range(0, 4) == 0 ? RESP_SLVERR : RESP_OKAY);
    end else if (pick < 79) begin
      o = new_op($urandom_range(0, 1) == 1 ? OP_WRITE : OP_READ, KIND_MERGE, set, way);
    end else if (pick < 82) begin
      o = new_op(OP_W'($urandom_range(0, 2)), KIND_RETURN, set, way);
    end else if (pick < 84) begin
      o = new_op($urandom_range(0, 1) == 1 ? OP_MAINT : OP_INIT, KIND_OTHER, set, way);
      o.evict_dirty = o.op == OP_MAINT && known && $urandom_range(0, 1) == 1;
    end else begin
      o = bubble();
    end
    return o;
  endfunction

  task automatic run_random(input int ops, input int hot_percent);
    for (int i = 0; i < ops; i++) begin
      issue_op(random_op(hot_percent));
    end
  endtask

  // Phases
  task automatic phase_code();
    bit [63:0] a;
    bit [63:0] b;
    bit [ 7:0] check_a;
    bit [ 7:0] check_b;
    int        p;
    int        q;

    for (int n = 0; n < 3000; n++) begin
      a = {$urandom, $urandom};
      if (n == 0) a = '0;
      if (n == 1) a = '1;
      code_in = a;
      code_rx = '0;
      #1;
      if (code_word[63:0] !== a) begin
        fail("codeword data field");
      end
      code_rx = code_word;
      #1;
      if (code_out !== a || code_corr || code_uncorr) begin
        fail($sformatf("clean word %h decoded as %h (%b %b)", a, code_out, code_corr, code_uncorr));
      end

      // One random flip, then two
      p = $urandom_range(0, 71);
      code_rx = code_word;
      code_rx[p] = !code_rx[p];
      #1;
      if (code_out !== a || !code_corr || code_uncorr) begin
        fail($sformatf("single flip at %0d of %h not corrected", p, a));
      end
      q = $urandom_range(0, 70);
      if (q >= p) q++;
      code_rx[q] = !code_rx[q];
      #1;
      if (!code_uncorr || code_corr) begin
        fail($sformatf("double flip at %0d %0d of %h not detected", p, q, a));
      end

      // Linearity
      b = {$urandom, $urandom};
      check_a = code_word[71:64];
      code_in = b;
      #1;
      check_b = code_word[71:64];
      code_in = a ^ b;
      #1;
      if (code_word[71:64] !== (check_a ^ check_b)) begin
        fail("check bits are not linear in the data");
      end
    end

    // Every single and double flip of a few words
    for (int n = 0; n < 8; n++) begin
      a = {$urandom, $urandom};
      code_in = a;
      #1;
      for (p = 0; p < 72; p++) begin
        code_rx = code_word;
        code_rx[p] = !code_rx[p];
        #1;
        if (code_out !== a || !code_corr || code_uncorr) begin
          fail($sformatf("single flip at %0d not corrected", p));
        end
        for (q = p + 1; q < 72; q++) begin
          code_rx = code_word;
          code_rx[p] = !code_rx[p];
          code_rx[q] = !code_rx[q];
          #1;
          if (!code_uncorr || code_corr) begin
            fail($sformatf("double flip at %0d %0d not detected", p, q));
          end
        end
      end
    end
  endtask

  // Two writes to one row, or a write and a victim read, at each distance
  task automatic phase_hazard();
    bit [SET_W-1:0] set;
    bit [WAY_W-1:0] way;

    for (int gap = 0; gap < 6; gap++) begin
      set = SET_W'($urandom);
      way = WAY_W'($urandom);

      // Partial after partial, then reads right behind
      issue_op(write_hit(set, way, 1'b1));
      idle(8);
      issue_op(write_hit(set, way, 1'b0));
      idle(gap);
      issue_op(write_hit(set, way, 1'b0));
      issue_op(read_hit(set, way));
      idle(gap);
      issue_op(read_hit(set, way));

      // Victim read behind a partial write and behind a full write
      issue_op(write_hit(set, way, 1'b0));
      idle(gap);
      issue_op(alloc(OP_READ, set, way, 1'b1));
      issue_op(write_hit(set, way, 1'b1));
      idle(gap);
      issue_op(full_write(set, way, 1'b1));
      idle(gap);
      issue_op(alloc(OP_WRITE, set, way, 1'b1));

      // Install, then partial write and read
      issue_op(install(set, way, RESP_OKAY));
      idle(gap);
      issue_op(write_hit(set, way, 1'b0));
      idle(gap);
      issue_op(read_hit(set, way));

      // A failed install must leave the line alone
      issue_op(install(set, way, RESP_SLVERR));
      idle(gap);
      issue_op(read_hit(set, way));

      // Same set, other way, and same way, other set of one bank
      issue_op(write_hit(set, way ^ 4'h1, 1'b1));
      issue_op(write_hit(set ^ SET_W'(4), way, 1'b1));
      issue_op(read_hit(set, way));
      issue_op(read_hit(set, way ^ 4'h1));
      issue_op(read_hit(set ^ SET_W'(4), way));
      settle();
    end
  endtask

  task automatic phase_inject();
    bit  [SET_W-1:0] set;
    bit  [WAY_W-1:0] way;
    op_t             o;

    for (int gap = 0; gap < 4; gap++) begin
      set = SET_W'($urandom);
      way = WAY_W'($urandom);

      // Single error: corrected on reads, scrubbed by a partial write
      inj_word_reg = 3'($urandom);
      inj_single_reg = 1'b1;
      issue_op(write_hit(set, way, 1'b1));
      idle(gap);
      issue_op(read_hit(set, way));
      idle(gap);
      issue_op(write_hit(set, way, 1'b0));
      issue_op(read_hit(set, way));
      settle();

      // Double error: SLVERR on reads, kept through partial writes, sent
      // with the victim, cleared by a full write
      inj_word_reg   = 3'($urandom);
      inj_double_reg = 1'b1;
      issue_op(install(set, way, RESP_OKAY));
      idle(gap);
      issue_op(read_hit(set, way));
      o = write_hit(set, way, 1'b0);
      o.wstrb = '0;
      o.wstrb[int'(inj_word_reg)*8] = 1'b1;
      idle(gap);
      issue_op(o);
      o = write_hit(set, way, 1'b0);
      o.wstrb = '0;
      o.wstrb[(int'(inj_word_reg)^1)*8+:8] = 8'hFF;
      issue_op(o);
      idle(gap);
      issue_op(read_hit(set, way));
      issue_op(alloc(OP_READ, set, way, 1'b1));

      // Injection into the word that already stays bad changes nothing
      inj_double_reg = 1'b1;
      issue_op(write_hit(set, way, 1'b0));
      idle(gap);
      issue_op(read_hit(set, way));
      issue_op(full_write(set, way, 1'b1));
      idle(gap);
      issue_op(read_hit(set, way));
      settle();
    end
  endtask

  // Partial writes to one bank read that bank every cycle, so nothing drains
  // until the queue fills and the front end leaves slots empty.
  task automatic phase_bank();
    bit [SET_W-1:0] set[2];
    set[0] = hot_set[0] & ~SET_W'(3);
    set[1] = set[0] ^ SET_W'(4);
    for (int i = 0; i < 2; i++) begin
      for (int w = 0; w < HOT_WAYS; w++) begin
        issue_op(write_hit(set[i], hot_way[w], 1'b1));
      end
    end
    reads_pass = 1'b1;
    for (int i = 0; i < 400; i++) begin
      if ($urandom_range(0, 1) == 0) begin
        issue_q.push_back(read_hit(set[$urandom_range(0, 1)], hot_way[$urandom_range(0, HOT_WAYS-1)]
                          ));
      end else begin
        issue_q.push_back(write_hit(
                          set[$urandom_range(0, 1)], hot_way[$urandom_range(0, HOT_WAYS-1)], 1'b0));
      end
      pushed++;
    end
    wait (taken == pushed);
    reads_pass = 1'b0;
    settle();
  endtask

  // Every line the model holds, read back once the queue is empty
  task automatic phase_sweep();
    op_t o;
    int  key;
    settle();
    if (mem.first(key)) begin
      do begin
        o = read_hit(SET_W'(key / WAYS), WAY_W'(key % WAYS));
        issue_op(o);
      end while (mem.next(
          key
      ));
    end
    settle();
  endtask

  task automatic phase_reset();
    for (int r = 0; r < 3; r++) begin
      run_random(300 + 100 * r, 80);
      apply_reset(1 + r, write_hit(hot_set[0], hot_way[0], 1'b1));
      issue_op(read_hit(hot_set[0], hot_way[0]));
      run_random(300, 80);
      settle();
    end
  endtask

  initial begin
    string test;
    int    seed;
    int    ops;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    if (!$value$plusargs("OPS=%d", ops)) ops = 20000;
    void'($urandom(seed));

    errors = 0;
    cycle = 0;
    in_reset = 1'b0;
    pushed = 0;
    taken = 0;
    blocked = 0;
    reads_pass = 1'b0;
    inj_single_reg = 1'b0;
    inj_double_reg = 1'b0;
    inj_word_reg = '0;
    for (int i = 0; i < HOT_SETS; i++) begin
      hot_set[i] = SET_W'($urandom);
    end
    hot_set[1] = {hot_set[0][SET_W-1:2], hot_set[0][1:0] ^ 2'b10};
    for (int i = 0; i < HOT_WAYS; i++) begin
      hot_way[i] = WAY_W'($urandom);
    end
    clear_state();
    drive_s3(bubble());
    inject_single = 1'b0;
    inject_double = 1'b0;
    inject_word   = '0;
    apply_reset(4, write_hit(hot_set[0], hot_way[0], 1'b1));

    if (test == "all" || test == "code") phase_code();
    if (test == "all" || test == "hazard") phase_hazard();
    if (test == "all" || test == "inject") phase_inject();
    if (test == "all" || test == "bank") phase_bank();
    if (test == "all" || test == "random") begin
      run_random(ops, 70);
      run_random(ops / 4, 0);
      settle();
    end
    if (test == "all" || test == "reset") phase_reset();
    phase_sweep();

    $display("reads %0d writes %0d wbb %0d corr %0d uncorr %0d rd_slverr %0d wr_slverr %0d",
             n_reads, n_writes, n_wbb, n_corr, n_uncorr, n_rd_slverr, n_wr_slverr);
    $display("inject %0d drain_req %0d fwd_d2 %0d fwd_d3 %0d fwd_queue %0d", n_inject, n_drain_req,
             n_fwd_d2, n_fwd_d3, n_fwd_queue);

    // A phase that never reached its case has not tested it
    if (test == "all" && (n_corr == 0 || n_uncorr == 0 || n_rd_slverr == 0 || n_wr_slverr == 0 ||
        n_drain_req == 0 || n_fwd_d2 == 0 || n_fwd_d3 == 0 || n_fwd_queue == 0)) begin
      fail("a case was never reached");
    end

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors, seed %0d", errors, seed);
    end
    $display("PASS: test %s seed %0d, %0d cycles", test, seed, cycle);
    $finish;
  end

endmodule
