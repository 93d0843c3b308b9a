// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl -GSET_W=7 --top-module tb_hn_regs -Mdir build/hn_regs -o Vtb_hn_regs rtl/atc_regs_quota.v rtl/atc_hn_regs_counters.v rtl/atc_hn_regs.v dv/hn/checkers/atc_hn_regs_chk.sv dv/hn/unit/io/tb_hn_regs.sv && build/hn_regs/Vtb_hn_regs +seed=1 +verilator+rand+reset+2

module tb_hn_regs #(
    parameter SET_W = 7
);

  localparam int RANDOM_ACCESSES = 4000;

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CONFIG = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_MASK = 12'h014;
  localparam logic [11:0] REG_ERR_COUNT = 12'h018;
  localparam logic [11:0] REG_ERR_INFO = 12'h01C;
  localparam logic [11:0] REG_ERR_ADDR_LO = 12'h020;
  localparam logic [11:0] REG_ERR_ADDR_HI = 12'h024;
  localparam logic [11:0] REG_ECC_CORR = 12'h040;
  localparam logic [11:0] REG_FILTER_INJECT = 12'h044;
  localparam logic [11:0] REG_ECC_UNCORR = 12'h048;
  localparam logic [11:0] REG_REQ = 12'h080;
  localparam logic [11:0] REG_FILTER_HIT = 12'h0A0;
  localparam logic [11:0] REG_FILTER_MISS = 12'h0A4;
  localparam logic [11:0] REG_SNOOP = 12'h0A8;
  localparam logic [11:0] REG_BACK_INV = 12'h0AC;
  localparam logic [11:0] REG_DIRTY_RSP = 12'h0B0;
  localparam logic [11:0] REG_TRK_QUOTA = 12'h100;
  localparam logic [11:0] REG_BIB_QUOTA = 12'h140;

  // Error ports in logging order
  localparam int SOURCES = 6;
  localparam int SRC_INTAKE = 0;
  localparam int SRC_TRK = 1;
  localparam int SRC_SNP = 2;
  localparam int SRC_MEM = 3;
  localparam int SRC_MEM_WR = 4;
  localparam int SRC_PIPE = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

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
  logic         init_done = 1'b0;
  logic         idle = 1'b1;
  logic [  5:0] err_events = '0;
  logic [ 55:0] err_recs              [SOURCES];
  logic         ecc_corr_valid = 1'b0;
  logic         ev_req_valid = 1'b0;
  logic [  2:0] ev_req_op = '0;
  logic         ev_hit = 1'b0;
  logic         ev_miss = 1'b0;
  logic         ev_snoop = 1'b0;
  logic         ev_backinv = 1'b0;
  logic         ev_dirty_rsp = 1'b0;
  logic         inj_used = 1'b0;
  logic         inj_single;
  logic         inj_double;
  logic [  3:0] inj_way;
  logic [111:0] cfg_trk_reserve;
  logic [111:0] cfg_trk_max;
  logic [ 79:0] cfg_bib_reserve;
  logic [ 79:0] cfg_bib_max;

  atc_hn_regs #(
      .SET_W(SET_W)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .init_done       (init_done),
      .idle            (idle),
      .intake_err_valid(err_events[SRC_INTAKE]),
      .intake_err_rec  (err_recs[SRC_INTAKE]),
      .trk_err_valid   (err_events[SRC_TRK]),
      .trk_err_rec     (err_recs[SRC_TRK]),
      .snp_err_valid   (err_events[SRC_SNP]),
      .snp_err_rec     (err_recs[SRC_SNP]),
      .mem_err_valid   (err_events[SRC_MEM]),
      .mem_err_rec     (err_recs[SRC_MEM]),
      .pipe_err_valid  (err_events[SRC_PIPE]),
      .pipe_err_rec    (err_recs[SRC_PIPE]),
      .ecc_corr_valid  (ecc_corr_valid),
      .mem_wr_err_valid(err_events[SRC_MEM_WR]),
      .mem_wr_err_rec  (err_recs[SRC_MEM_WR]),
      .ev_req_valid    (ev_req_valid),
      .ev_req_op       (ev_req_op),
      .ev_hit          (ev_hit),
      .ev_miss         (ev_miss),
      .ev_snoop        (ev_snoop),
      .ev_backinv      (ev_backinv),
      .ev_dirty_rsp    (ev_dirty_rsp),
      .inj_used        (inj_used),
      .inj_single      (inj_single),
      .inj_double      (inj_double),
      .inj_way         (inj_way),
      .cfg_trk_reserve (cfg_trk_reserve),
      .cfg_trk_max     (cfg_trk_max),
      .cfg_bib_reserve (cfg_bib_reserve),
      .cfg_bib_max     (cfg_bib_max)
  );

  int errors = 0;

  task automatic fail(string what);
    $display("FAIL: %s at %0t", what, $time);
    errors++;
  endtask

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic err);
    @(posedge clk);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    if (!pready) fail("access phase without PREADY");
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, '0, rdata, err);
    if (err || rdata !== value) begin
      fail($sformatf("%s: read 0x%08x err %0d, expected 0x%08x", what, rdata, err, value));
    end
  endtask

  task automatic expect_write(logic [11:0] addr, logic [31:0] value, logic refused, string what);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, value, rdata, err);
    if (err !== refused) fail($sformatf("%s: PSLVERR %0d", what, err));
  endtask

  // Error events of one cycle, applied just after the edge
  task automatic pulse_errors(logic [5:0] which);
    @(posedge clk);
    #1;
    err_events = which;
    for (int i = 0; i < SOURCES; i++) begin
      err_recs[i] = {4'(i + 1), 5'($urandom), 8'($urandom), {$urandom, 7'($urandom)}};
    end
    @(posedge clk);
    #1;
    err_events = '0;
  endtask

  // A write whose access phase has one event of the given kind with it
  localparam int WITH_HIT = 0;
  localparam int WITH_PIPE_ERR = 1;
  localparam int WITH_INJ_USED = 2;
  localparam int WITH_REQ0 = 3;

  task automatic write_with_event(input logic [11:0] addr, input logic [31:0] data, input int kind);
    @(posedge clk);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    @(posedge clk);
    #1;
    penable = 1'b1;
    case (kind)
      WITH_HIT: ev_hit = 1'b1;
      WITH_PIPE_ERR: err_events[SRC_PIPE] = 1'b1;
      WITH_INJ_USED: inj_used = 1'b1;
      default: begin
        ev_req_valid = 1'b1;
        ev_req_op = 3'd0;
      end
    endcase
    @(posedge clk);
    if (!pready || pslverr) fail("write with an event refused");
    #1;
    psel = 1'b0;
    penable = 1'b0;
    quiet_events();
  endtask

  task automatic quiet_events();
    err_events = '0;
    ecc_corr_valid = 1'b0;
    ev_req_valid = 1'b0;
    ev_hit = 1'b0;
    ev_miss = 1'b0;
    ev_snoop = 1'b0;
    ev_backinv = 1'b0;
    ev_dirty_rsp = 1'b0;
    inj_used = 1'b0;
  endtask

  // One cycle of counter events, applied just after the edge
  task automatic pulse_counts(input logic req, input logic [2:0] op, input logic [4:0] others);
    @(posedge clk);
    #1;
    ev_req_valid = req;
    ev_req_op = op;
    {ev_dirty_rsp, ev_backinv, ev_snoop, ev_miss, ev_hit} = others;
    @(posedge clk);
    #1;
    quiet_events();
  endtask

  task automatic expect_quota_outputs(int cls, int trk_res, int trk_max, int bib_res, int bib_max,
                                      string what);
    if (int'(cfg_trk_reserve[cls*7+:7]) != trk_res || int'(cfg_trk_max[cls*7+:7]) != trk_max ||
        int'(cfg_bib_reserve[cls*5+:5]) != bib_res || int'(cfg_bib_max[cls*5+:5]) != bib_max)
      fail($sformatf("%s: class %0d quota outputs %0d/%0d %0d/%0d, expected %0d/%0d %0d/%0d",
                     what, cls, cfg_trk_reserve[cls*7+:7], cfg_trk_max[cls*7+:7],
                     cfg_bib_reserve[cls*5+:5], cfg_bib_max[cls*5+:5], trk_res, trk_max,
                     bib_res, bib_max));
  endtask

  function automatic logic [31:0] info_of(logic [55:0] rec);
    return {1'b1, 7'd0, rec[46:39], 3'd0, rec[51:47], 4'd0, rec[55:52]};
  endfunction

  // Random error and ECC events in the background
  logic background = 1'b0;

  always @(posedge clk) begin
    #2;
    if (background) begin
      for (int i = 0; i < SOURCES; i++) begin
        err_events[i] = $urandom_range(0, 9) == 0;
        err_recs[i]   = {4'($urandom), 5'($urandom), 8'($urandom), {$urandom, 7'($urandom)}};
      end
      ecc_corr_valid = $urandom_range(0, 7) == 0;
      idle = $urandom_range(0, 1);
      ev_req_valid = $urandom_range(0, 1);
      ev_req_op = 3'($urandom);
      ev_hit = $urandom_range(0, 3) == 0;
      ev_miss = $urandom_range(0, 3) == 0;
      ev_snoop = $urandom_range(0, 3) == 0;
      ev_backinv = $urandom_range(0, 7) == 0;
      ev_dirty_rsp = $urandom_range(0, 7) == 0;
      inj_used = $urandom_range(0, 15) == 0;
    end
  end

  initial begin
    int seed;
    logic [55:0] first;
    logic [31:0] rdata;
    logic err;
    logic [11:0] addresses[26];
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int i = 0; i < SOURCES; i++) err_recs[i] = '0;

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Fixed values and reset state
    expect_read(REG_ID, 32'h4154_4E01, "ID");
    expect_read(REG_CONFIG, (32'd15 << 16) | (32'd63 << 8) | 32'(SET_W), "CONFIG");
    expect_read(REG_STATUS, 32'h0000_0002, "STATUS before init");
    init_done = 1'b1;
    expect_read(REG_STATUS, 32'h0000_0003, "STATUS after init");
    expect_read(REG_ERR_INFO, 32'h0, "ERR_INFO after reset");
    expect_read(REG_ERR_COUNT, 32'h0, "ERR_COUNT after reset");

    // Refusals: read-only, undefined, partial strobes, unaligned
    expect_write(REG_ID, 32'h1, 1'b1, "write to ID");
    expect_write(REG_ERR_INFO, 32'h1, 1'b1, "write to ERR_INFO");
    expect_write(12'h008, 32'h1, 1'b1, "write to an undefined offset");
    apb(1'b0, 12'h03C, '0, rdata, err);
    if (!err || rdata != 0) fail("read of an undefined offset");
    apb(1'b0, 12'h002, '0, rdata, err);
    if (!err) fail("unaligned read");
    pstrb = 4'h3;
    expect_write(REG_IRQ_MASK, 32'h3, 1'b1, "partial strobes");
    pstrb = 4'hF;
    expect_read(REG_IRQ_MASK, 32'h0, "IRQ_MASK after a refused write");

    // Six errors in one cycle: all count, the intake's is logged
    pulse_errors(6'b111111);
    first = err_recs[SRC_INTAKE];
    expect_read(REG_ERR_COUNT, 32'd6, "ERR_COUNT after six errors");
    expect_read(REG_ERR_INFO, info_of(first), "ERR_INFO of the first error");
    expect_read(REG_ERR_ADDR_LO, {first[22:0], 9'd0}, "ERR_ADDR_LO");
    expect_read(REG_ERR_ADDR_HI, {16'd0, first[38:23]}, "ERR_ADDR_HI");
    expect_read(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS.ERROR");
    expect_read(REG_ECC_UNCORR, 32'd1, "ECC_UNCORR counts the pipeline's error");
    if (irq) fail("irq while masked");

    // A second error leaves the log alone; clearing lets the next one in
    pulse_errors(6'b001000);
    expect_read(REG_ERR_INFO, info_of(first), "ERR_INFO keeps the first error");
    expect_write(REG_ERR_ADDR_HI, 32'h8000_0000, 1'b0, "log clear");
    expect_read(REG_ERR_INFO, 32'd0, "ERR_INFO after the clear");
    expect_read(REG_ERR_ADDR_LO, 32'd0, "ERR_ADDR_LO after the clear");
    expect_read(REG_ERR_ADDR_HI, 32'd0, "ERR_ADDR_HI after the clear");
    pulse_errors(6'b100100);
    first = err_recs[SRC_SNP];
    expect_read(REG_ERR_INFO, info_of(first), "snoop error before the pipeline's");
    expect_read(REG_ERR_COUNT, 32'd9, "ERR_COUNT");
    expect_write(REG_ERR_COUNT, 32'h1234, 1'b0, "ERR_COUNT clear");
    expect_read(REG_ERR_COUNT, 32'd0, "ERR_COUNT after the clear");

    // A slice read error and a slice write error in one cycle: both count,
    // the read's is logged; the write's goes before the pipeline's
    expect_write(REG_ERR_ADDR_HI, 32'h8000_0000, 1'b0, "log clear");
    pulse_errors(6'b011000);
    first = err_recs[SRC_MEM];
    expect_read(REG_ERR_COUNT, 32'd2, "ERR_COUNT after a read and a write error");
    expect_read(REG_ERR_INFO, info_of(first), "the read error before the write error");
    expect_write(REG_ERR_ADDR_HI, 32'h8000_0000, 1'b0, "log clear");
    pulse_errors(6'b110000);
    first = err_recs[SRC_MEM_WR];
    expect_read(REG_ERR_COUNT, 32'd4, "ERR_COUNT after a write and a pipeline error");
    expect_read(REG_ERR_INFO, info_of(first), "the write error before the pipeline's");
    expect_read(REG_ERR_ADDR_LO, {first[22:0], 9'd0}, "ERR_ADDR_LO of the write error");
    // Write errors alone, in consecutive cycles: each counts
    expect_write(REG_ERR_COUNT, 32'h0, 1'b0, "ERR_COUNT clear");
    @(posedge clk);
    #1;
    err_events[SRC_MEM_WR] = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    err_events = '0;
    expect_read(REG_ERR_COUNT, 32'd3, "ERR_COUNT after three write errors");
    expect_write(REG_ERR_ADDR_HI, 32'h8000_0000, 1'b0, "log clear");
    expect_write(REG_ERR_COUNT, 32'h0, 1'b0, "ERR_COUNT clear");

    // ECC_UNCORR: one a cycle of the pipeline's error port, cleared by a
    // write, and an error in the clearing write's cycle counts after it
    expect_read(REG_ECC_UNCORR, 32'd3, "ECC_UNCORR after three pipeline errors");
    expect_write(REG_ECC_UNCORR, 32'hFFFF_FFFF, 1'b0, "ECC_UNCORR clear");
    expect_read(REG_ECC_UNCORR, 32'd0, "ECC_UNCORR after the clear");
    pulse_errors(6'b100000);
    pulse_errors(6'b100000);
    write_with_event(REG_ECC_UNCORR, 32'd0, WITH_PIPE_ERR);
    expect_read(REG_ECC_UNCORR, 32'd1, "ECC_UNCORR: the error of the clearing cycle");
    expect_write(REG_ERR_ADDR_HI, 32'h8000_0000, 1'b0, "log clear");
    expect_write(REG_ERR_COUNT, 32'h0, 1'b0, "ERR_COUNT clear");

    // Event counters: reset value, one event a cycle each, several counters
    // in one cycle
    for (int k = 0; k < 13; k++) begin
      expect_read(REG_REQ + 12'(4 * k), 32'd0, $sformatf("counter %0d after reset", k));
    end
    for (int k = 0; k < 8; k++) begin
      repeat (k + 1) pulse_counts(1'b1, 3'(k), 5'b00000);
    end
    for (int n = 0; n < 7; n++) begin
      pulse_counts(1'b0, 3'd0, {n < 7, n < 6, n < 5, n < 4, n < 3});
    end
    for (int k = 0; k < 8; k++) begin
      expect_read(REG_REQ + 12'(4 * k), 32'(k + 1), $sformatf("REQ[%0d]", k));
    end
    expect_read(REG_FILTER_HIT, 32'd3, "FILTER_HIT");
    expect_read(REG_FILTER_MISS, 32'd4, "FILTER_MISS");
    expect_read(REG_SNOOP, 32'd5, "SNOOP");
    expect_read(REG_BACK_INV, 32'd6, "BACK_INV");
    expect_read(REG_DIRTY_RSP, 32'd7, "DIRTY_RSP");
    apb(1'b0, REG_DIRTY_RSP + 12'd4, '0, rdata, err);
    if (!err || rdata != 0) fail("read past DIRTY_RSP");
    expect_write(REG_DIRTY_RSP + 12'd4, 32'd0, 1'b1, "write past DIRTY_RSP");
    expect_write(REG_REQ + 12'd1, 32'd0, 1'b1, "unaligned counter write");
    // A write clears only its counter, and an event in its cycle counts
    expect_write(REG_REQ + 12'd12, 32'h5555_5555, 1'b0, "REQ[3] clear");
    expect_read(REG_REQ + 12'd12, 32'd0, "REQ[3] after the clear");
    expect_read(REG_REQ + 12'd16, 32'd5, "REQ[4] after clearing REQ[3]");
    write_with_event(REG_FILTER_HIT, 32'd7, WITH_HIT);
    expect_read(REG_FILTER_HIT, 32'd1, "FILTER_HIT: the event of the clearing cycle");
    write_with_event(REG_REQ, 32'd7, WITH_REQ0);
    expect_read(REG_REQ, 32'd1, "REQ[0]: the request of the clearing cycle");
    // Saturation: a counter one below the top takes two events
    // (the counter and the checker's model are set to it directly)
    @(posedge clk);
    #1;
    u_regs.u_counters.count_reg[9*32+:32] = 32'hFFFF_FFFE;
    u_regs.u_chk.counter[9] = 32'hFFFF_FFFE;
    pulse_counts(1'b0, 3'd0, 5'b00010);
    pulse_counts(1'b0, 3'd0, 5'b00010);
    expect_read(REG_FILTER_MISS, 32'hFFFF_FFFF, "FILTER_MISS saturates");
    expect_write(REG_FILTER_MISS, 32'd0, 1'b0, "FILTER_MISS clear");
    expect_read(REG_FILTER_MISS, 32'd0, "FILTER_MISS after the clear");

    // FILTER_INJECT: fields, bits outside them read zero, SINGLE and DOUBLE
    // clear on a use and WAY stays, a write in the cycle of a use wins
    expect_read(REG_FILTER_INJECT, 32'd0, "FILTER_INJECT after reset");
    expect_write(REG_FILTER_INJECT, 32'hFFFF_FF5B, 1'b0, "FILTER_INJECT");
    expect_read(REG_FILTER_INJECT, 32'h0000_0053, "FILTER_INJECT fields");
    if (!inj_single || !inj_double || inj_way != 4'd5) fail("injection outputs");
    @(posedge clk);
    #1 inj_used = 1'b1;
    @(posedge clk);
    #1 inj_used = 1'b0;
    if (inj_single || inj_double || inj_way != 4'd5) fail("injection outputs after a use");
    expect_read(REG_FILTER_INJECT, 32'h0000_0050, "FILTER_INJECT after a use");
    write_with_event(REG_FILTER_INJECT, 32'h0000_00A2, WITH_INJ_USED);
    expect_read(REG_FILTER_INJECT, 32'h0000_00A2, "FILTER_INJECT written in the cycle of a use");
    if (inj_single || !inj_double || inj_way != 4'd10) fail("injection outputs after the write");
    pstrb = 4'h1;
    expect_write(REG_FILTER_INJECT, 32'h0000_0001, 1'b1, "FILTER_INJECT partial strobes");
    pstrb = 4'hF;
    expect_write(REG_FILTER_INJECT, 32'h0000_0000, 1'b0, "FILTER_INJECT clear");

    // Quotas: reset values, reads, outputs from the cycle after the write
    for (int c = 0; c < 16; c++) begin
      expect_read(REG_TRK_QUOTA + 12'(4 * c), 32'h0000_4001, $sformatf("TRK_QUOTA[%0d]", c));
      expect_read(REG_BIB_QUOTA + 12'(4 * c), 32'h0000_1000, $sformatf("BIB_QUOTA[%0d]", c));
      expect_quota_outputs(c, 1, 64, 0, 16, "reset");
    end
    // Bits outside the fields are ignored
    apb(1'b1, REG_TRK_QUOTA + 12'd12, 32'hFFFF_8482, rdata, err);
    if (err) fail("TRK_QUOTA[3] write refused");
    expect_quota_outputs(3, 2, 4, 0, 16, "the cycle after the TRK_QUOTA[3] write");
    expect_read(REG_TRK_QUOTA + 12'd12, 32'h0000_0402, "TRK_QUOTA[3]");
    expect_write(REG_TRK_QUOTA + 12'd8, 32'h0000_0000, 1'b1, "TRK MAX 0");
    expect_write(REG_TRK_QUOTA + 12'd8, 32'h0000_4101, 1'b1, "TRK MAX 65");
    expect_write(REG_TRK_QUOTA + 12'd8, 32'h0000_7F01, 1'b1, "TRK MAX 127");
    expect_write(REG_TRK_QUOTA + 12'd8, 32'h0000_0405, 1'b1, "TRK RESERVE 5 above MAX 4");
    expect_write(REG_TRK_QUOTA + 12'd8, 32'h0000_4040, 1'b1, "TRK RESERVE 64, sum 79");
    expect_read(REG_TRK_QUOTA + 12'd8, 32'h0000_4001, "TRK_QUOTA[2] after refusals");
    // Reserves 2 + 14 and 47: 63 is the most
    expect_write(REG_TRK_QUOTA, 32'h0000_402F, 1'b0, "TRK RESERVE 47, sum 63");
    expect_write(REG_TRK_QUOTA + 12'd4, 32'h0000_4002, 1'b1, "TRK sum 64");
    expect_write(REG_TRK_QUOTA + 12'd4, 32'h0000_4000, 1'b0, "TRK RESERVE 0, sum 62");
    expect_write(REG_TRK_QUOTA + 12'd4, 32'h0000_4001, 1'b0, "TRK RESERVE 1, sum 63");
    pstrb = 4'h3;
    expect_write(REG_TRK_QUOTA + 12'd8, 32'h0000_0101, 1'b1, "TRK partial strobes");
    pstrb = 4'hF;
    expect_write(REG_TRK_QUOTA + 12'd9, 32'h0000_0101, 1'b1, "TRK unaligned");
    apb(1'b0, REG_TRK_QUOTA + 12'd9, '0, rdata, err);
    if (!err) fail("unaligned TRK_QUOTA read");
    expect_read(REG_TRK_QUOTA + 12'd8, 32'h0000_4001, "TRK_QUOTA[2] after refused writes");
    expect_read(REG_TRK_QUOTA, 32'h0000_402F, "TRK_QUOTA[0]");
    expect_quota_outputs(0, 47, 64, 0, 16, "TRK_QUOTA[0]");
    expect_write(REG_TRK_QUOTA, 32'h0000_4001, 1'b0, "TRK_QUOTA[0] back to reset");
    expect_write(REG_TRK_QUOTA + 12'd12, 32'h0000_4001, 1'b0, "TRK_QUOTA[3] back to reset");
    // BIB: MAX at most 16, reserves at most 15 together
    apb(1'b1, REG_BIB_QUOTA + 12'd8, 32'h0000_0803, rdata, err);
    if (err) fail("BIB_QUOTA[2] write refused");
    expect_quota_outputs(2, 1, 64, 3, 8, "the cycle after the BIB_QUOTA[2] write");
    expect_read(REG_BIB_QUOTA + 12'd8, 32'h0000_0803, "BIB_QUOTA[2]");
    expect_write(REG_BIB_QUOTA + 12'd4, 32'h0000_1100, 1'b1, "BIB MAX 17");
    expect_write(REG_BIB_QUOTA + 12'd4, 32'h0000_0000, 1'b1, "BIB MAX 0");
    expect_write(REG_BIB_QUOTA + 12'd4, 32'h0000_0203, 1'b1, "BIB RESERVE 3 above MAX 2");
    expect_write(REG_BIB_QUOTA + 12'd4, 32'h0000_100C, 1'b0, "BIB RESERVE 12, sum 15");
    expect_write(REG_BIB_QUOTA + 12'd60, 32'h0000_1001, 1'b1, "BIB sum 16");
    expect_read(REG_BIB_QUOTA + 12'd60, 32'h0000_1000, "BIB_QUOTA[15] after a refusal");
    expect_quota_outputs(1, 1, 64, 12, 16, "BIB_QUOTA[1]");
    expect_write(REG_BIB_QUOTA + 12'd4, 32'h0000_1000, 1'b0, "BIB_QUOTA[1] back to reset");
    expect_write(REG_BIB_QUOTA + 12'd8, 32'h0000_1000, 1'b0, "BIB_QUOTA[2] back to reset");
    expect_read(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS.ERROR");

    // Interrupt
    expect_write(REG_IRQ_MASK, 32'h1, 1'b0, "IRQ_MASK");
    @(posedge clk);
    if (!irq) fail("irq with ERROR unmasked");
    expect_write(REG_IRQ_STATUS, 32'h1, 1'b0, "IRQ_STATUS clear");
    @(posedge clk);
    if (irq) fail("irq after the clear");

    // Random accesses against the checker's model, with events meanwhile
    addresses = '{
        REG_ID,
        REG_CONFIG,
        REG_STATUS,
        REG_IRQ_STATUS,
        REG_IRQ_MASK,
        REG_ERR_COUNT,
        REG_ERR_INFO,
        REG_ERR_ADDR_LO,
        REG_ERR_ADDR_HI,
        REG_ECC_CORR,
        REG_FILTER_INJECT,
        REG_ECC_UNCORR,
        REG_REQ,
        REG_REQ + 12'd28,
        REG_FILTER_HIT,
        REG_FILTER_MISS,
        REG_SNOOP,
        REG_BACK_INV,
        REG_DIRTY_RSP,
        REG_TRK_QUOTA,
        REG_BIB_QUOTA,
        12'h008,
        12'h04C,
        12'h0B4,
        12'h7FC,
        12'h013
    };
    background = 1'b1;
    for (int i = 0; i < RANDOM_ACCESSES; i++) begin
      logic [11:0] addr;
      logic [31:0] data;
      addr = addresses[$urandom_range(0, 25)];
      data = $urandom;
      // Quota writes of small fields, so that some are taken
      if (addr == REG_TRK_QUOTA || addr == REG_BIB_QUOTA) begin
        addr = addr + 12'(4 * $urandom_range(0, 15));
        if ($urandom_range(0, 3) != 0) begin
          data = {16'($urandom), 1'b0, 7'($urandom_range(0, addr < REG_BIB_QUOTA ? 70 : 18)),
                  1'b0, 7'($urandom_range(0, 6))};
        end
      end
      pstrb = ($urandom_range(0, 9) == 0) ? 4'($urandom) : 4'hF;
      apb($urandom_range(0, 1), addr, data, rdata, err);
      repeat ($urandom_range(0, 2)) @(posedge clk);
    end
    background = 1'b0;
    #3;
    quiet_events();
    pstrb = 4'hF;

    // Reset with errors logged and an access in its access phase: no
    // PREADY in reset, reset values after it, and an access in the first
    // cycle after it
    pulse_errors(6'b000010);
    expect_write(REG_IRQ_MASK, 32'h3, 1'b0, "IRQ_MASK before reset");
    expect_write(REG_TRK_QUOTA + 12'd20, 32'h0000_0302, 1'b0, "TRK_QUOTA[5] before reset");
    expect_write(REG_FILTER_INJECT, 32'h0000_0071, 1'b0, "FILTER_INJECT before reset");
    pulse_counts(1'b1, 3'd6, 5'b11111);
    @(posedge clk);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = REG_ERR_COUNT;
    @(posedge clk);
    #1;
    penable = 1'b1;
    rst_n   = 1'b0;
    #1;
    if (pready || irq) fail("PREADY or irq in reset");
    @(posedge clk);
    #1;
    penable = 1'b0;
    paddr   = REG_ID;
    rst_n   = 1'b1;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(posedge clk);
    if (!pready || pslverr || prdata != 32'h4154_4E01) fail("read in the first cycle after reset");
    #1;
    psel = 1'b0;
    penable = 1'b0;
    expect_read(REG_ERR_COUNT, 32'd0, "ERR_COUNT after reset");
    expect_read(REG_ERR_INFO, 32'd0, "ERR_INFO after reset");
    expect_read(REG_IRQ_MASK, 32'd0, "IRQ_MASK after reset");
    expect_read(REG_TRK_QUOTA + 12'd20, 32'h0000_4001, "TRK_QUOTA[5] after reset");
    expect_read(REG_FILTER_INJECT, 32'd0, "FILTER_INJECT after reset");
    expect_read(REG_REQ + 12'd24, 32'd0, "REQ[6] after reset");
    expect_read(REG_DIRTY_RSP, 32'd0, "DIRTY_RSP after reset");
    for (int c = 0; c < 16; c++) expect_quota_outputs(c, 1, 64, 0, 16, "after reset");
    expect_read(REG_IRQ_STATUS, 32'd0, "IRQ_STATUS after reset");

    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS: directed register checks and %0d random accesses", RANDOM_ACCESSES);
    $finish;
  end

endmodule
