// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl -GSET_W=7 --top-module tb_regs -Mdir build/regs_7 -o Vtb_regs rtl/atc_regs_counters.v rtl/atc_regs_quota.v rtl/atc_regs.v dv/checkers/atc_regs_chk.sv dv/unit/regs/tb_regs.sv && build/regs_7/Vtb_regs +seed=1 +verilator+rand+reset+2

module tb_regs #(
    parameter SET_W = 7
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SETS = 1 << SET_W;
  localparam PIPE_DELAY = 3;
  localparam READY_SLACK = 4;

  // Register offsets under test
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_WB_CAP = 12'h020;
  localparam bit [11:0] REG_WB_MAINT = 12'h038;
  localparam bit [11:0] REG_PDP_PD = 12'h080;
  localparam bit [11:0] REG_MSHR_QUOTA = 12'h140;
  localparam bit [11:0] REG_RD_QUOTA = 12'h180;
  localparam bit [11:0] REG_WR_QUOTA = 12'h1C0;
  localparam int STATUS_READY = 0;
  localparam int STATUS_STATE_RESET = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [ 11:0] paddr = '0;
  logic [ 31:0] pwdata = '0;
  logic [  3:0] pstrb = 4'hF;
  logic         pready;
  logic [ 31:0] prdata;
  logic         pslverr;
  logic         irq;
  logic         accept_en;
  logic [  2:0] cfg_policy;
  logic [255:0] cfg_way_mask;
  logic [ 95:0] cfg_mshr_reserve;
  logic [ 95:0] cfg_mshr_max;
  logic [111:0] cfg_rd_reserve;
  logic [111:0] cfg_rd_max;
  logic [ 95:0] cfg_wr_reserve;
  logic [ 95:0] cfg_wr_max;
  logic [  4:0] cfg_wb_cap;
  logic [  4:0] cfg_wb_maint;
  logic [  1:0] cfg_epsilon;
  logic [  3:0] cfg_pdp_cover;
  logic [ 15:0] cfg_pdp_epoch;
  logic         lrn_clear;
  logic         lrn_init_busy = 1'b0;
  logic [111:0] lrn_pd = '0;
  logic         inject_single;
  logic         inject_double;
  logic [  2:0] inject_word;
  logic         sweep_valid;
  logic         sweep_ready = 1'b0;
  logic [  2:0] sweep_op;
  logic [ 38:0] sweep_laddr;
  logic         maint_start;
  logic [  1:0] maint_op;
  logic         maint_range;
  logic [  3:0] maint_way;
  logic [ 15:0] maint_set;
  logic [ 38:0] maint_laddr;
  logic [ 31:0] maint_count;
  logic         s3_valid = 1'b0;
  logic [  2:0] s3_op = '0;
  logic [  2:0] poison_idx;
  logic         poison_clear;

  atc_regs #(
      .SET_W(SET_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id        (3'd0),
      .s_apb_psel      (psel),
      .s_apb_penable   (penable),
      .s_apb_pwrite    (pwrite),
      .s_apb_paddr     (paddr),
      .s_apb_pwdata    (pwdata),
      .s_apb_pstrb     (pstrb),
      .s_apb_pprot     (3'd0),
      .s_apb_pready    (pready),
      .s_apb_prdata    (prdata),
      .s_apb_pslverr   (pslverr),
      .irq             (irq),
      .accept_en       (accept_en),
      .cfg_policy      (cfg_policy),
      .cfg_way_mask    (cfg_way_mask),
      .cfg_mshr_reserve(cfg_mshr_reserve),
      .cfg_mshr_max    (cfg_mshr_max),
      .cfg_rd_reserve  (cfg_rd_reserve),
      .cfg_rd_max      (cfg_rd_max),
      .cfg_wr_reserve  (cfg_wr_reserve),
      .cfg_wr_max      (cfg_wr_max),
      .cfg_wb_cap      (cfg_wb_cap),
      .cfg_wb_maint    (cfg_wb_maint),
      .cfg_epsilon     (cfg_epsilon),
      .cfg_pdp_cover   (cfg_pdp_cover),
      .cfg_pdp_epoch   (cfg_pdp_epoch),
      .lrn_clear       (lrn_clear),
      .lrn_init_busy   (lrn_init_busy),
      .lrn_pd          (lrn_pd),
      .inject_single   (inject_single),
      .inject_double   (inject_double),
      .inject_word     (inject_word),
      .inject_done     (1'b0),
      .maint_req_valid (sweep_valid),
      .maint_req_ready (sweep_ready),
      .maint_req_op    (sweep_op),
      .maint_req_laddr (sweep_laddr),
      .maint_start     (maint_start),
      .maint_op        (maint_op),
      .maint_range     (maint_range),
      .maint_way       (maint_way),
      .maint_set       (maint_set),
      .maint_laddr     (maint_laddr),
      .maint_count     (maint_count),
      .maint_busy      (1'b0),
      .maint_done      (1'b0),
      .s3_valid        (s3_valid),
      .s3_op           (s3_op),
      .s3_cls          (4'd0),
      .s3_kind         (KIND_OTHER),
      .s3_evict        (1'b0),
      .ecc_corr_evt    (1'b0),
      .ecc_uncorr_evt  (1'b0),
      .ecc_err_laddr   (39'd0),
      .wb_err_evt      (1'b0),
      .wb_err_laddr    (39'd0),
      .fill_err_evt    (1'b0),
      .fill_err_laddr  (39'd0),
      .poison_idx      (poison_idx),
      .poison_clear    (poison_clear),
      .poison_valid    (1'b0),
      .poison_laddr    (39'd0),
      .poison_lost     (2'd0),
      .front_idle      (1'b1),
      .pipe_idle       (1'b1),
      .mshr_idle       (1'b1),
      .wbb_idle        (1'b1)
  );

  int errors = 0;
  int checks = 0;
  int n_refused = 0;
  int n_accepted = 0;

  task automatic fail(string text);
    errors++;
    $display("ERROR at %0t: %s", $time, text);
  endtask

  // APB accesses, driven after the falling edge
  task automatic apb(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                     output bit [31:0] rdata, output bit slverr);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    #1;
    if (!pready) fail($sformatf("PREADY low in the access phase of %03h", addr));
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic reg_read(input bit [11:0] addr, output bit [31:0] value);
    bit slverr;
    apb(1'b0, addr, '0, value, slverr);
    if (slverr) fail($sformatf("PSLVERR on a read of %03h", addr));
  endtask

  task automatic expect_read(input bit [11:0] addr, input bit [31:0] expected, input string name);
    bit [31:0] value;
    reg_read(addr, value);
    checks++;
    if (value != expected)
      fail($sformatf("%s (%03h) reads %08h, expected %08h", name, addr, value, expected));
  endtask

  task automatic expect_write(input bit [11:0] addr, input bit [31:0] value, input bit refused,
                              input string name);
    bit [31:0] unused;
    bit slverr;
    apb(1'b1, addr, value, unused, slverr);
    checks++;
    if (slverr != refused)
      fail($sformatf(
           "%s: write of %08h to %03h gave PSLVERR %0d, expected %0d",
           name,
           value,
           addr,
           slverr,
           refused
           ));
    if (refused) n_refused++;
    else n_accepted++;
  endtask

  // Init and state rows: every accepted row reaches S3 a few cycles later
  bit [2:0] row_op_pipe[PIPE_DELAY];
  bit row_pipe[PIPE_DELAY];
  int rows_passed = 0;
  int ready_chance = 70;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < PIPE_DELAY; i++) row_pipe[i] <= 1'b0;
      rows_passed <= 0;
    end else begin
      row_pipe[0] <= sweep_valid && sweep_ready;
      row_op_pipe[0] <= sweep_op;
      for (int i = 1; i < PIPE_DELAY; i++) begin
        row_pipe[i] <= row_pipe[i-1];
        row_op_pipe[i] <= row_op_pipe[i-1];
      end
      if (row_pipe[PIPE_DELAY-1]) rows_passed <= rows_passed + 1;
    end
  end

  always @(negedge clk) begin
    sweep_ready = $urandom_range(99) < ready_chance;
    s3_valid = row_pipe[PIPE_DELAY-1];
    s3_op = row_op_pipe[PIPE_DELAY-1];
  end

  // Learning unit stand-in: the histories take busy_cycles after reset and
  // after each clear
  int busy_cycles = 0;
  int busy_left = 0;

  always @(posedge clk) begin
    if (!rst_n || lrn_clear) busy_left <= busy_cycles;
    else if (busy_left != 0) busy_left <= busy_left - 1;
  end

  always @(negedge clk) lrn_init_busy = busy_left != 0;

  // The port may open only once every row has passed and the histories are
  // clear, and must open soon after
  int done_cycle = -1;
  int open_cycle = -1;
  int cycle = 0;
  int rows_at_start = 0;
  bit watch = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (watch) begin
      if (accept_en && open_cycle < 0) open_cycle <= cycle;
      if (done_cycle < 0 && rows_passed - rows_at_start == SETS && !lrn_init_busy)
        done_cycle <= cycle;
    end
  end

  task automatic check_opening(input string name, input bit quiesced);
    int limit = 0;
    while (done_cycle < 0 && limit < 20000) begin
      @(posedge clk);
      limit++;
    end
    repeat (READY_SLACK + 2) @(posedge clk);
    checks++;
    if (done_cycle < 0) fail($sformatf("%s: rows or history clear never finished", name));
    else if (quiesced) begin
      if (open_cycle >= 0) fail($sformatf("%s: port opened while quiesced", name));
    end else if (open_cycle < 0) begin
      fail($sformatf("%s: port still closed %0d cycles after the clear", name, READY_SLACK));
    end else if (open_cycle < done_cycle) begin
      fail($sformatf(
           "%s: port opened at cycle %0d, before the clear ended at %0d",
           name,
           open_cycle,
           done_cycle
           ));
    end else if (open_cycle > done_cycle + READY_SLACK) begin
      fail($sformatf("%s: port opened %0d cycles after the clear", name, open_cycle - done_cycle));
    end
  endtask

  task automatic start_watch();
    @(negedge clk);
    done_cycle = -1;
    open_cycle = -1;
    rows_at_start = rst_n ? rows_passed : 0;
    watch = 1'b1;
  endtask

  task automatic reset_and_wait(input int history_cycles, input string name);
    bit [31:0] value;
    busy_cycles = history_cycles;
    watch = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    start_watch();
    // READY stays low until the port may open
    repeat (20) @(negedge clk);
    reg_read(REG_STATUS, value);
    checks++;
    if (value[STATUS_READY]) fail($sformatf("%s: STATUS.READY set during the sweep", name));
    check_opening(name, 1'b0);
    reg_read(REG_STATUS, value);
    checks++;
    if (!value[STATUS_READY]) fail($sformatf("%s: STATUS.READY low after the clear", name));
  endtask

  // Quota model: reserve and maximum per class for each of the three arrays
  int m_reserve[3][CLASSES];
  int m_max[3][CLASSES];
  int m_wb_cap;
  int m_wb_maint;

  localparam int FIELD_W[3] = '{6, 7, 6};
  localparam int MAX_LIMIT[3] = '{63, 64, 32};
  localparam int SUM_LIMIT[3] = '{31, 63, 31};
  localparam int MAX_RESET[3] = '{16, 64, 32};
  localparam bit [11:0] QUOTA_BASE[3] = '{REG_MSHR_QUOTA, REG_RD_QUOTA, REG_WR_QUOTA};

  function automatic void model_reset();
    for (int q = 0; q < 3; q++) begin
      for (int c = 0; c < CLASSES; c++) begin
        m_reserve[q][c] = 1;
        m_max[q][c] = MAX_RESET[q];
      end
    end
    m_wb_cap   = 7;
    m_wb_maint = 2;
  endfunction

  // Rule that refuses a quota write, REFUSE_NONE if it is taken
  localparam int REFUSE_NONE = 0;
  localparam int REFUSE_MAX_ZERO = 1;
  localparam int REFUSE_MAX_LIMIT = 2;
  localparam int REFUSE_RESERVE = 3;
  localparam int REFUSE_SUM = 4;
  int n_reason[3][5];

  function automatic int quota_rule(int q, int cls, int reserve, int max);
    int total = reserve;
    for (int c = 0; c < CLASSES; c++) if (c != cls) total += m_reserve[q][c];
    if (max == 0) return REFUSE_MAX_ZERO;
    if (max > MAX_LIMIT[q]) return REFUSE_MAX_LIMIT;
    if (reserve > max) return REFUSE_RESERVE;
    if (total > SUM_LIMIT[q]) return REFUSE_SUM;
    return REFUSE_NONE;
  endfunction

  function automatic int field(bit [111:0] bus, int width, int cls);
    int value = 0;
    for (int b = 0; b < width; b++) value += int'(bus[cls*width+b]) << b;
    return value;
  endfunction

  task automatic check_quota_outputs();
    for (int c = 0; c < CLASSES; c++) begin
      checks++;
      if (field(
              {16'd0, cfg_mshr_reserve}, 6, c
          ) != m_reserve[0][c] || field(
              {16'd0, cfg_mshr_max}, 6, c
          ) != m_max[0][c] || field(
              cfg_rd_reserve, 7, c
          ) != m_reserve[1][c] || field(
              cfg_rd_max, 7, c
          ) != m_max[1][c] || field(
              {16'd0, cfg_wr_reserve}, 6, c
          ) != m_reserve[2][c] || field(
              {16'd0, cfg_wr_max}, 6, c
          ) != m_max[2][c])
        fail($sformatf("quota outputs of class %0d differ from the model", c));
    end
    checks++;
    if (int'(cfg_wb_cap) != m_wb_cap || int'(cfg_wb_maint) != m_wb_maint)
      fail($sformatf(
           "cfg_wb_cap %0d cfg_wb_maint %0d, model %0d %0d",
           cfg_wb_cap,
           cfg_wb_maint,
           m_wb_cap,
           m_wb_maint
           ));
  endtask

  task automatic check_all_quotas(input string name);
    for (int q = 0; q < 3; q++) begin
      for (int c = 0; c < CLASSES; c++) begin
        expect_read(QUOTA_BASE[q] + 12'(4 * c), 32'(m_reserve[q][c]) | (32'(m_max[q][c]) << 8),
                    name);
      end
    end
    expect_read(REG_WB_CAP, 32'(m_wb_cap), name);
    expect_read(REG_WB_MAINT, 32'(m_wb_maint), name);
    check_quota_outputs();
  endtask

  // Values near the limits are drawn more often than others
  function automatic int draw_field(int width, int limit);
    int choice = $urandom_range(9);
    if (choice < 3) return $urandom_range(3);
    if (choice < 6) return limit - 1 + $urandom_range(2);
    return $urandom_range((1 << width) - 1);
  endfunction

  task automatic random_quota_write();
    int q = $urandom_range(2);
    int cls = $urandom_range(CLASSES - 1);
    int width = FIELD_W[q];
    int reserve;
    int max;
    bit [31:0] value;
    int rule;
    // Small reserves keep the sum near its limit without staying above it
    reserve = ($urandom_range(3) == 0) ? draw_field(width, SUM_LIMIT[q] / 4) : $urandom_range(5);
    max = draw_field(width, MAX_LIMIT[q]);
    if ($urandom_range(3) == 0) max = reserve + $urandom_range(1);
    reserve = reserve & ((1 << width) - 1);
    max = max & ((1 << width) - 1);
    value = 32'(reserve) | (32'(max) << 8);
    // Bits outside the fields must not matter
    if ($urandom_range(3) == 0)
      value = value | ($urandom() & ~(32'((1 << width) - 1) | (32'((1 << width) - 1) << 8)));
    rule = quota_rule(q, cls, reserve, max);
    n_reason[q][rule]++;
    expect_write(QUOTA_BASE[q] + 12'(4 * cls), value, rule != REFUSE_NONE, "quota");
    if (rule == REFUSE_NONE) begin
      m_reserve[q][cls] = reserve;
      m_max[q][cls] = max;
    end
  endtask

  task automatic random_wb_write();
    bit maint_reg = $urandom_range(1);
    int value = ($urandom_range(3) == 0) ? $urandom_range(31) : $urandom_range(9);
    int cap = maint_reg ? m_wb_cap : value;
    int maint = maint_reg ? value : m_wb_maint;
    bit ok = value != 0 && 2 * cap + maint <= 16;
    expect_write(maint_reg ? REG_WB_MAINT : REG_WB_CAP, 32'(value) | ($urandom() & 32'hFFFF_FFE0),
                 !ok, maint_reg ? "WB_MAINT" : "WB_CAP");
    if (ok) begin
      m_wb_cap   = cap;
      m_wb_maint = maint;
    end
  endtask

  initial begin
    bit [31:0] value;
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int c = 0; c < CLASSES; c++) lrn_pd[c*7+:7] = 7'($urandom_range(1, 64));

    // Reset with the history clear shorter and longer than the sweep
    reset_and_wait(SETS / 2, "history clear shorter than the sweep");
    reset_and_wait(4 * SETS + 37, "history clear longer than the sweep");
    ready_chance = 100;
    reset_and_wait(SETS + PIPE_DELAY + 1, "history clear about as long as the sweep");
    ready_chance = 70;

    // Reset values
    model_reset();
    check_all_quotas("reset value");
    for (int c = 0; c < CLASSES; c++)
    expect_read(REG_PDP_PD + 12'(4 * c), 32'(lrn_pd[c*7+:7]), "PDP_PD");

    // PDP_PD is read-only and follows the learning unit
    for (int c = 0; c < CLASSES; c++) begin
      expect_write(REG_PDP_PD + 12'(4 * c), 32'h7F, 1'b1, "PDP_PD write");
      lrn_pd[c*7+:7] = 7'($urandom_range(1, 64));
      expect_read(REG_PDP_PD + 12'(4 * c), 32'(lrn_pd[c*7+:7]), "PDP_PD after a change");
    end
    begin
      bit slverr;
      apb(1'b0, 12'h0C0, '0, value, slverr);
      checks++;
      if (!slverr || value != 0)
        fail($sformatf("read of undefined 0C0: %08h, PSLVERR %0d", value, slverr));
    end

    // Fixed cases at the edges of every rule
    expect_write(REG_RD_QUOTA, 32'h0000, 1'b1, "RD MAX 0");
    expect_write(REG_RD_QUOTA, 32'h4101, 1'b1, "RD MAX 65");
    expect_write(REG_RD_QUOTA, 32'h7F01, 1'b1, "RD MAX 127");
    expect_write(REG_RD_QUOTA, 32'h4041, 1'b1, "RD RESERVE 65 above MAX 64");
    expect_write(REG_RD_QUOTA, 32'h4030, 1'b0, "RD RESERVE 48, sum 63");
    expect_write(REG_RD_QUOTA + 12'd4, 32'h4002, 1'b1, "RD sum 64");
    expect_write(REG_RD_QUOTA, 32'h4001, 1'b0, "RD back to reset");
    expect_write(REG_WR_QUOTA, 32'h2101, 1'b1, "WR MAX 33");
    expect_write(REG_WR_QUOTA, 32'h3F01, 1'b1, "WR MAX 63");
    expect_write(REG_WR_QUOTA, 32'h0000, 1'b1, "WR MAX 0");
    expect_write(REG_WR_QUOTA, 32'h2010, 1'b0, "WR RESERVE 16, sum 31");
    expect_write(REG_WR_QUOTA + 12'd60, 32'h2002, 1'b1, "WR sum 32");
    expect_write(REG_WR_QUOTA, 32'h2001, 1'b0, "WR back to reset");
    expect_write(REG_WB_CAP, 32'd8, 1'b1, "WB_CAP 8 with WB_MAINT 2");
    expect_write(REG_WB_MAINT, 32'd3, 1'b1, "WB_MAINT 3 with WB_CAP 7");
    expect_write(REG_WB_MAINT, 32'd0, 1'b1, "WB_MAINT 0");
    expect_write(REG_WB_CAP, 32'd0, 1'b1, "WB_CAP 0");
    expect_write(REG_WB_CAP, 32'd1, 1'b0, "WB_CAP 1");
    expect_write(REG_WB_MAINT, 32'd14, 1'b0, "WB_MAINT 14 with WB_CAP 1");
    expect_write(REG_WB_MAINT, 32'd15, 1'b1, "WB_MAINT 15");
    expect_write(REG_WB_CAP, 32'd2, 1'b1, "WB_CAP 2 with WB_MAINT 14");
    expect_write(REG_WB_MAINT, 32'd2, 1'b0, "WB_MAINT back to 2");
    expect_write(REG_WB_CAP, 32'd7, 1'b0, "WB_CAP back to 7");
    expect_write(REG_WB_CAP, 32'd7, 1'b0, "WB_CAP 7 again");
    pstrb = 4'h1;
    expect_write(REG_RD_QUOTA, 32'h4001, 1'b1, "RD partial strobe");
    expect_write(REG_WB_MAINT, 32'd2, 1'b1, "WB_MAINT partial strobe");
    pstrb = 4'hF;
    check_all_quotas("after the fixed cases");

    // Random writes against the model
    for (int i = 0; i < 4000; i++) begin
      if ($urandom_range(4) == 0) random_wb_write();
      else random_quota_write();
      if (i % 50 == 0) check_quota_outputs();
    end
    check_all_quotas("after the random writes");

    // A state reset keeps the port closed until the history clear ends,
    // even when QUIESCE is dropped right after the policy change
    busy_cycles = 3 * SETS;
    expect_write(REG_CTRL, 32'h100, 1'b0, "quiesce");
    start_watch();
    expect_write(REG_CTRL, 32'h101, 1'b0, "policy change");
    expect_write(REG_CTRL, 32'h001, 1'b0, "quiesce dropped");
    repeat (SETS + 20) @(negedge clk);
    checks++;
    if (!lrn_init_busy) fail("test stand-in: history clear already over");
    reg_read(REG_STATUS, value);
    checks++;
    if (!value[STATUS_STATE_RESET]) fail("STATUS.STATE_RESET low while the histories are cleared");
    expect_write(REG_CTRL, 32'h101, 1'b0, "quiesce during the history clear");
    expect_write(REG_CTRL, 32'h102, 1'b1, "policy change during the history clear");
    expect_write(REG_CTRL, 32'h001, 1'b0, "quiesce dropped again");
    check_opening("state reset", 1'b0);
    reg_read(REG_STATUS, value);
    checks++;
    if (value[STATUS_STATE_RESET]) fail("STATUS.STATE_RESET still set after the history clear");

    // And stays closed while quiesced, also once the clear is over
    expect_write(REG_CTRL, 32'h101, 1'b0, "quiesce");
    start_watch();
    expect_write(REG_CTRL, 32'h103, 1'b0, "policy change while quiesced");
    check_opening("state reset while quiesced", 1'b1);
    expect_write(REG_CTRL, 32'h003, 1'b0, "quiesce dropped");
    repeat (2) @(negedge clk);
    checks++;
    if (!accept_en) fail("port closed after QUIESCE dropped");

    // Quotas and the buffer split survive a state reset
    check_all_quotas("after the state resets");

    $display("regs: %0d checks, %0d writes accepted, %0d refused", checks, n_accepted, n_refused);
    for (int q = 0; q < 3; q++) begin
      $display(
          "regs: quota array %0d: taken %0d, refused for MAX 0 %0d, MAX above %0d %0d, RESERVE above MAX %0d, reserve sum %0d",
          q, n_reason[q][REFUSE_NONE], n_reason[q][REFUSE_MAX_ZERO], MAX_LIMIT[q],
          n_reason[q][REFUSE_MAX_LIMIT], n_reason[q][REFUSE_RESERVE], n_reason[q][REFUSE_SUM]);
      // MSHR_QUOTA.MAX cannot exceed its field
      for (int rule = REFUSE_NONE; rule <= REFUSE_SUM; rule++) begin
        if (n_reason[q][rule] < 10 && !(q == 0 && rule == REFUSE_MAX_LIMIT)) begin
          errors++;
          $display("stimulus too weak: quota array %0d, rule %0d seen %0d times", q, rule,
                   n_reason[q][rule]);
        end
      end
    end
    if (n_refused < 500 || n_accepted < 500) begin
      errors++;
      $display("stimulus too weak");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
