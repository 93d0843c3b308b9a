// Top-level testbench of the home node

module tb_hn #(
    parameter int SET_W = 10
);
  import atc_hn_tb_pkg::*;
  import atc_hn_tb_tests_pkg::*;
  import atc_hn_tb_cex_tests_pkg::*;
  import atc_hn_tb_perr_tests_pkg::*;
  import atc_hn_tb_reg_tests_pkg::*;
  import atc_hn_tb_quota_tests_pkg::*;
  import atc_hn_tb_port_tests_pkg::*;
  import atc_hn_tb_retire_tests_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  atc_hn_if bus (.clk(clk));

  atc_hn #(
      .SET_W(SET_W)
  ) dut (
      .clk              (clk),
      .rst_n            (bus.rst_n),
      .slice_id         (bus.slice_id),
      .irq              (bus.irq),
      .s_req_valid      (bus.s_req_valid),
      .s_req_ready      (bus.s_req_ready),
      .s_req_opcode     (bus.s_req_opcode),
      .s_req_src        (bus.s_req_src),
      .s_req_txn_id     (bus.s_req_txn_id),
      .s_req_addr       (bus.s_req_addr),
      .s_req_cls        (bus.s_req_cls),
      .s_req_data       (bus.s_req_data),
      .s_req_strb       (bus.s_req_strb),
      .s_req_room       (bus.s_req_room),
      .m_snp_valid      (bus.m_snp_valid),
      .m_snp_ready      (bus.m_snp_ready),
      .m_snp_opcode     (bus.m_snp_opcode),
      .m_snp_targets    (bus.m_snp_targets),
      .m_snp_addr       (bus.m_snp_addr),
      .m_snp_id         (bus.m_snp_id),
      .s_srsp_valid     (bus.s_srsp_valid),
      .s_srsp_ready     (bus.s_srsp_ready),
      .s_srsp_src       (bus.s_srsp_src),
      .s_srsp_id        (bus.s_srsp_id),
      .s_srsp_state     (bus.s_srsp_state),
      .s_srsp_data_valid(bus.s_srsp_data_valid),
      .s_srsp_dirty     (bus.s_srsp_dirty),
      .s_srsp_data      (bus.s_srsp_data),
      .m_cmp_valid      (bus.m_cmp_valid),
      .m_cmp_ready      (bus.m_cmp_ready),
      .m_cmp_node       (bus.m_cmp_node),
      .m_cmp_txn_id     (bus.m_cmp_txn_id),
      .m_cmp_opcode     (bus.m_cmp_opcode),
      .m_cmp_state      (bus.m_cmp_state),
      .m_cmp_error      (bus.m_cmp_error),
      .m_cmp_home_id    (bus.m_cmp_home_id),
      .m_cmp_data       (bus.m_cmp_data),
      .s_ack_valid      (bus.s_ack_valid),
      .s_ack_ready      (bus.s_ack_ready),
      .s_ack_home_id    (bus.s_ack_home_id),
      .m_axi_arvalid    (bus.m_axi_arvalid),
      .m_axi_arready    (bus.m_axi_arready),
      .m_axi_arid       (bus.m_axi_arid),
      .m_axi_araddr     (bus.m_axi_araddr),
      .m_axi_arlen      (bus.m_axi_arlen),
      .m_axi_arsize     (bus.m_axi_arsize),
      .m_axi_arburst    (bus.m_axi_arburst),
      .m_axi_arlock     (bus.m_axi_arlock),
      .m_axi_arcache    (bus.m_axi_arcache),
      .m_axi_arprot     (bus.m_axi_arprot),
      .m_axi_arqos      (bus.m_axi_arqos),
      .m_axi_aruser     (bus.m_axi_aruser),
      .m_axi_rvalid     (bus.m_axi_rvalid),
      .m_axi_rready     (bus.m_axi_rready),
      .m_axi_rid        (bus.m_axi_rid),
      .m_axi_rdata      (bus.m_axi_rdata),
      .m_axi_rresp      (bus.m_axi_rresp),
      .m_axi_rlast      (bus.m_axi_rlast),
      .m_axi_awvalid    (bus.m_axi_awvalid),
      .m_axi_awready    (bus.m_axi_awready),
      .m_axi_awid       (bus.m_axi_awid),
      .m_axi_awaddr     (bus.m_axi_awaddr),
      .m_axi_awlen      (bus.m_axi_awlen),
      .m_axi_awsize     (bus.m_axi_awsize),
      .m_axi_awburst    (bus.m_axi_awburst),
      .m_axi_awlock     (bus.m_axi_awlock),
      .m_axi_awcache    (bus.m_axi_awcache),
      .m_axi_awprot     (bus.m_axi_awprot),
      .m_axi_awqos      (bus.m_axi_awqos),
      .m_axi_awuser     (bus.m_axi_awuser),
      .m_axi_wvalid     (bus.m_axi_wvalid),
      .m_axi_wready     (bus.m_axi_wready),
      .m_axi_wdata      (bus.m_axi_wdata),
      .m_axi_wstrb      (bus.m_axi_wstrb),
      .m_axi_wlast      (bus.m_axi_wlast),
      .m_axi_bvalid     (bus.m_axi_bvalid),
      .m_axi_bready     (bus.m_axi_bready),
      .m_axi_bid        (bus.m_axi_bid),
      .m_axi_bresp      (bus.m_axi_bresp),
      .m_axi_arroom     (bus.m_axi_arroom),
      .m_axi_awroom     (bus.m_axi_awroom),
      .s_apb_psel       (bus.s_apb_psel),
      .s_apb_penable    (bus.s_apb_penable),
      .s_apb_pwrite     (bus.s_apb_pwrite),
      .s_apb_paddr      (bus.s_apb_paddr),
      .s_apb_pwdata     (bus.s_apb_pwdata),
      .s_apb_pstrb      (bus.s_apb_pstrb),
      .s_apb_pprot      (bus.s_apb_pprot),
      .s_apb_pready     (bus.s_apb_pready),
      .s_apb_prdata     (bus.s_apb_prdata),
      .s_apb_pslverr    (bus.s_apb_pslverr)
  );

  // The port checker lets exactly these unexpected CompAcks through
  always_comb dut.u_ports_chk.crafted_acks = bus.crafted_acks;

  atc_hn_env env;
  atc_hn_retire_tests tests;

  initial begin
    string name;
    int seed;
    int slice;
    int limit;

    // Pins driven by the testbench start known
    bus.rst_n = 1'b0;
    bus.s_req_valid = 1'b0;
    bus.s_req_opcode = '0;
    bus.s_req_src = '0;
    bus.s_req_txn_id = '0;
    bus.s_req_addr = '0;
    bus.s_req_cls = '0;
    bus.s_req_data = '0;
    bus.s_req_strb = '0;
    bus.m_snp_ready = 1'b0;
    bus.s_srsp_valid = 1'b0;
    bus.s_srsp_src = '0;
    bus.s_srsp_id = '0;
    bus.s_srsp_state = '0;
    bus.s_srsp_data_valid = 1'b0;
    bus.s_srsp_dirty = 1'b0;
    bus.s_srsp_data = '0;
    bus.m_cmp_ready = 1'b0;
    bus.s_ack_valid = 1'b0;
    bus.s_ack_home_id = '0;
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
    bus.m_axi_arroom = '1;
    bus.m_axi_awroom = '1;
    bus.s_apb_psel = 1'b0;
    bus.s_apb_penable = 1'b0;
    bus.s_apb_pwrite = 1'b0;
    bus.s_apb_paddr = '0;
    bus.s_apb_pwdata = '0;
    bus.s_apb_pstrb = '0;
    bus.s_apb_pprot = '0;

    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    else seed = 0;
    if (!$value$plusargs("SLICE=%d", slice)) slice = 5;
    bus.slice_id = 3'(slice);
    if (!$value$plusargs("TEST=%s", name)) name = "hn_smoke";
    $display("test %s, seed %0d, SET_W %0d, slice %0d", name, seed, SET_W, slice);

    env = new(bus, SET_W, 3'(slice));
    env.test_name = name;
    env.verbose = $test$plusargs("VERBOSE");
    if ($value$plusargs("WATCHDOG=%d", limit)) env.watchdog_limit = limit;
    tests = new(env);
    tests.run(name);
  end
endmodule
