// Top-level testbench of the slice

`ifndef TB_SET_W
`define TB_SET_W 10
`endif

module tb_slc #(
    parameter int SET_W = `TB_SET_W
);
  import atc_tb_pkg::*;
  import atc_tb_tests_pkg::*;
  import atc_tb_directed_pkg::*;
  import atc_tb_maint_pkg::*;
  import atc_tb_room_pkg::*;
  import atc_tb_error_pkg::*;
  import atc_tb_replay_pkg::*;
  import atc_tb_replay_claim_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  atc_slc_if bus (.clk(clk));

  atc_slc #(
      .SET_W(SET_W)
  ) dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .slice_id(bus.slice_id),
      .irq(bus.irq),
      .s_axi_arvalid(bus.s_axi_arvalid),
      .s_axi_arready(bus.s_axi_arready),
      .s_axi_arid(bus.s_axi_arid),
      .s_axi_araddr(bus.s_axi_araddr),
      .s_axi_arlen(bus.s_axi_arlen),
      .s_axi_arsize(bus.s_axi_arsize),
      .s_axi_arburst(bus.s_axi_arburst),
      .s_axi_arlock(bus.s_axi_arlock),
      .s_axi_arcache(bus.s_axi_arcache),
      .s_axi_arprot(bus.s_axi_arprot),
      .s_axi_arqos(bus.s_axi_arqos),
      .s_axi_aruser(bus.s_axi_aruser),
      .s_axi_rvalid(bus.s_axi_rvalid),
      .s_axi_rready(bus.s_axi_rready),
      .s_axi_rid(bus.s_axi_rid),
      .s_axi_rdata(bus.s_axi_rdata),
      .s_axi_rresp(bus.s_axi_rresp),
      .s_axi_rlast(bus.s_axi_rlast),
      .s_axi_awvalid(bus.s_axi_awvalid),
      .s_axi_awready(bus.s_axi_awready),
      .s_axi_awid(bus.s_axi_awid),
      .s_axi_awaddr(bus.s_axi_awaddr),
      .s_axi_awlen(bus.s_axi_awlen),
      .s_axi_awsize(bus.s_axi_awsize),
      .s_axi_awburst(bus.s_axi_awburst),
      .s_axi_awlock(bus.s_axi_awlock),
      .s_axi_awcache(bus.s_axi_awcache),
      .s_axi_awprot(bus.s_axi_awprot),
      .s_axi_awqos(bus.s_axi_awqos),
      .s_axi_awuser(bus.s_axi_awuser),
      .s_axi_wvalid(bus.s_axi_wvalid),
      .s_axi_wready(bus.s_axi_wready),
      .s_axi_wdata(bus.s_axi_wdata),
      .s_axi_wstrb(bus.s_axi_wstrb),
      .s_axi_wlast(bus.s_axi_wlast),
      .s_axi_bvalid(bus.s_axi_bvalid),
      .s_axi_bready(bus.s_axi_bready),
      .s_axi_bid(bus.s_axi_bid),
      .s_axi_bresp(bus.s_axi_bresp),
      .s_axi_arroom(bus.s_axi_arroom),
      .s_axi_awroom(bus.s_axi_awroom),
      .m_axi_arvalid(bus.m_axi_arvalid),
      .m_axi_arready(bus.m_axi_arready),
      .m_axi_arid(bus.m_axi_arid),
      .m_axi_araddr(bus.m_axi_araddr),
      .m_axi_arlen(bus.m_axi_arlen),
      .m_axi_arsize(bus.m_axi_arsize),
      .m_axi_arburst(bus.m_axi_arburst),
      .m_axi_arlock(bus.m_axi_arlock),
      .m_axi_arcache(bus.m_axi_arcache),
      .m_axi_arprot(bus.m_axi_arprot),
      .m_axi_arqos(bus.m_axi_arqos),
      .m_axi_rvalid(bus.m_axi_rvalid),
      .m_axi_rready(bus.m_axi_rready),
      .m_axi_rid(bus.m_axi_rid),
      .m_axi_rdata(bus.m_axi_rdata),
      .m_axi_rresp(bus.m_axi_rresp),
      .m_axi_rlast(bus.m_axi_rlast),
      .m_axi_awvalid(bus.m_axi_awvalid),
      .m_axi_awready(bus.m_axi_awready),
      .m_axi_awid(bus.m_axi_awid),
      .m_axi_awaddr(bus.m_axi_awaddr),
      .m_axi_awlen(bus.m_axi_awlen),
      .m_axi_awsize(bus.m_axi_awsize),
      .m_axi_awburst(bus.m_axi_awburst),
      .m_axi_awlock(bus.m_axi_awlock),
      .m_axi_awcache(bus.m_axi_awcache),
      .m_axi_awprot(bus.m_axi_awprot),
      .m_axi_awqos(bus.m_axi_awqos),
      .m_axi_wvalid(bus.m_axi_wvalid),
      .m_axi_wready(bus.m_axi_wready),
      .m_axi_wdata(bus.m_axi_wdata),
      .m_axi_wstrb(bus.m_axi_wstrb),
      .m_axi_wlast(bus.m_axi_wlast),
      .m_axi_bvalid(bus.m_axi_bvalid),
      .m_axi_bready(bus.m_axi_bready),
      .m_axi_bid(bus.m_axi_bid),
      .m_axi_bresp(bus.m_axi_bresp),
      .s_apb_psel(bus.s_apb_psel),
      .s_apb_penable(bus.s_apb_penable),
      .s_apb_pwrite(bus.s_apb_pwrite),
      .s_apb_paddr(bus.s_apb_paddr),
      .s_apb_pwdata(bus.s_apb_pwdata),
      .s_apb_pstrb(bus.s_apb_pstrb),
      .s_apb_pprot(bus.s_apb_pprot),
      .s_apb_pready(bus.s_apb_pready),
      .s_apb_prdata(bus.s_apb_prdata),
      .s_apb_pslverr(bus.s_apb_pslverr)
  );

  // Lookup trace
  assign bus.s3_valid = dut.s3_valid;
  assign bus.s3_op = dut.s3_op;
  assign bus.s3_cls = dut.s3_cls;
  assign bus.s3_laddr = dut.s3_laddr;
  assign bus.s3_kind = dut.s3_kind;
  assign bus.s3_way = dut.s3_way;
  assign bus.s3_evict = dut.s3_evict;
  assign bus.s3_evict_dirty = dut.s3_evict_dirty;
  assign bus.s3_evict_laddr = dut.s3_evict_laddr;
  assign bus.s3_inst_resp = dut.s3_inst_resp;

  atc_env env;
  atc_replay_claim_tests tests;

  initial begin
    string name;
    int seed;
    int watchdog;

    // Pins driven by the testbench start known
    bus.rst_n = 1'b0;
    bus.slice_id = 3'd0;
    bus.s_axi_arvalid = 1'b0;
    bus.s_axi_arid = '0;
    bus.s_axi_araddr = '0;
    bus.s_axi_arlen = '0;
    bus.s_axi_arsize = '0;
    bus.s_axi_arburst = '0;
    bus.s_axi_arlock = 1'b0;
    bus.s_axi_arcache = '0;
    bus.s_axi_arprot = '0;
    bus.s_axi_arqos = '0;
    bus.s_axi_aruser = '0;
    bus.s_axi_rready = 1'b0;
    bus.s_axi_awvalid = 1'b0;
    bus.s_axi_awid = '0;
    bus.s_axi_awaddr = '0;
    bus.s_axi_awlen = '0;
    bus.s_axi_awsize = '0;
    bus.s_axi_awburst = '0;
    bus.s_axi_awlock = 1'b0;
    bus.s_axi_awcache = '0;
    bus.s_axi_awprot = '0;
    bus.s_axi_awqos = '0;
    bus.s_axi_awuser = '0;
    bus.s_axi_wvalid = 1'b0;
    bus.s_axi_wdata = '0;
    bus.s_axi_wstrb = '0;
    bus.s_axi_wlast = 1'b0;
    bus.s_axi_bready = 1'b0;
    bus.m_axi_arready = 1'b0;
    bus.m_axi_rvalid = 1'b0;
    bus.m_axi_rid = '0;
    bus.m_axi_rdata = '0;
    bus.m_axi_rresp = '0;
    bus.m_axi_rlast = 1'b0;
    bus.m_axi_awready = 1'b0;
    bus.m_axi_wready = 1'b0;
    bus.m_axi_bvalid = 1'b0;
    bus.m_axi_bid = '0;
    bus.m_axi_bresp = '0;
    bus.s_apb_psel = 1'b0;
    bus.s_apb_penable = 1'b0;
    bus.s_apb_pwrite = 1'b0;
    bus.s_apb_paddr = '0;
    bus.s_apb_pwdata = '0;
    bus.s_apb_pstrb = '0;
    bus.s_apb_pprot = '0;

    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    else seed = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    $display("test %s, seed %0d, SET_W %0d", name, seed, SET_W);

    env = new(bus, SET_W);
    if ($value$plusargs("WATCHDOG=%d", watchdog)) env.watchdog_limit = watchdog;
    env.verbose = $test$plusargs("VERBOSE");
    tests = new(env);
    tests.run(name);
  end
endmodule
