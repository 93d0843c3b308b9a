// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl -GSET_W=7 --top-module tb_hn_regs -Mdir build/hn_regs -o Vtb_hn_regs rtl/atc_hn_regs.v dv/hn/checkers/atc_hn_regs_chk.sv dv/hn/unit/io/tb_hn_regs.sv && build/hn_regs/Vtb_hn_regs +seed=1 +verilator+rand+reset+2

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

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = 4'hF;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;
  logic        init_done = 1'b0;
  logic        idle = 1'b1;
  logic [ 4:0] err_events = '0;
  logic [55:0] err_recs              [5];
  logic        ecc_corr_valid = 1'b0;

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
      .intake_err_valid(err_events[0]),
      .intake_err_rec  (err_recs[0]),
      .trk_err_valid   (err_events[1]),
      .trk_err_rec     (err_recs[1]),
      .snp_err_valid   (err_events[2]),
      .snp_err_rec     (err_recs[2]),
      .mem_err_valid   (err_events[3]),
      .mem_err_rec     (err_recs[3]),
      .pipe_err_valid  (err_events[4]),
      .pipe_err_rec    (err_recs[4]),
      .ecc_corr_valid  (ecc_corr_valid)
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
  task automatic pulse_errors(logic [4:0] which);
    @(posedge clk);
    #1;
    err_events = which;
    for (int i = 0; i < 5; i++) begin
      err_recs[i] = {4'(i + 1), 5'($urandom), 8'($urandom), {$urandom, 7'($urandom)}};
    end
    @(posedge clk);
    #1;
    err_events = '0;
  endtask

  // Random error and ECC events in the background
  logic background = 1'b0;

  always @(posedge clk) begin
    #2;
    if (background) begin
      for (int i = 0; i < 5; i++) begin
        err_events[i] = $urandom_range(0, 9) == 0;
        err_recs[i]   = {4'($urandom), 5'($urandom), 8'($urandom), {$urandom, 7'($urandom)}};
      end
      ecc_corr_valid = $urandom_range(0, 7) == 0;
      idle = $urandom_range(0, 1);
    end
  end

  initial begin
    int seed;
    logic [55:0] first;
    logic [31:0] rdata;
    logic err;
    logic [11:0] addresses[14];
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int i = 0; i < 5; i++) err_recs[i] = '0;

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

    // Five errors in one cycle: all count, the intake's is logged
    pulse_errors(5'b11111);
    first = err_recs[0];
    expect_read(REG_ERR_COUNT, 32'd5, "ERR_COUNT after five errors");
    expect_read(REG_ERR_INFO, {1'b1, 7'd0, first[46:39], 3'd0, first[51:47], 4'd0, first[55:52]},
                "ERR_INFO of the first error");
    expect_read(REG_ERR_ADDR_LO, {first[22:0], 9'd0}, "ERR_ADDR_LO");
    expect_read(REG_ERR_ADDR_HI, {16'd0, first[38:23]}, "ERR_ADDR_HI");
    expect_read(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS.ERROR");
    if (irq) fail("irq while masked");

    // A second error leaves the log alone; clearing lets the next one in
    pulse_errors(5'b01000);
    expect_read(REG_ERR_INFO, {1'b1, 7'd0, first[46:39], 3'd0, first[51:47], 4'd0, first[55:52]},
                "ERR_INFO keeps the first error");
    expect_write(REG_ERR_ADDR_HI, 32'h8000_0000, 1'b0, "log clear");
    expect_read(REG_ERR_INFO, 32'd0, "ERR_INFO after the clear");
    expect_read(REG_ERR_ADDR_LO, 32'd0, "ERR_ADDR_LO after the clear");
    expect_read(REG_ERR_ADDR_HI, 32'd0, "ERR_ADDR_HI after the clear");
    pulse_errors(5'b10100);
    first = err_recs[2];
    expect_read(REG_ERR_INFO, {1'b1, 7'd0, first[46:39], 3'd0, first[51:47], 4'd0, first[55:52]},
                "snoop error before the pipeline's");
    expect_read(REG_ERR_COUNT, 32'd8, "ERR_COUNT");
    expect_write(REG_ERR_COUNT, 32'h1234, 1'b0, "ERR_COUNT clear");
    expect_read(REG_ERR_COUNT, 32'd0, "ERR_COUNT after the clear");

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
        12'h008,
        12'h044,
        12'h7FC,
        12'h013
    };
    background = 1'b1;
    for (int i = 0; i < RANDOM_ACCESSES; i++) begin
      pstrb = ($urandom_range(0, 9) == 0) ? 4'($urandom) : 4'hF;
      apb($urandom_range(0, 1), addresses[$urandom_range(0, 13)], $urandom, rdata, err);
      repeat ($urandom_range(0, 2)) @(posedge clk);
    end
    background = 1'b0;
    pstrb = 4'hF;

    // Reset with errors logged and an access in its access phase: no
    // PREADY in reset, reset values after it, and an access in the first
    // cycle after it
    pulse_errors(5'b00010);
    expect_write(REG_IRQ_MASK, 32'h3, 1'b0, "IRQ_MASK before reset");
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
    expect_read(REG_IRQ_STATUS, 32'd0, "IRQ_STATUS after reset");

    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS: directed register checks and %0d random accesses", RANDOM_ACCESSES);
    $finish;
  end

endmodule
