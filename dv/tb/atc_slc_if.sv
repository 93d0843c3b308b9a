// Pins of the slice and its lookup trace, as seen by the testbench

interface atc_slc_if (
    input logic clk
);
  logic         rst_n;
  logic [  2:0] slice_id;
  logic         irq;

  // Upstream read address
  logic         s_axi_arvalid;
  logic         s_axi_arready;
  logic [  7:0] s_axi_arid;
  logic [ 47:0] s_axi_araddr;
  logic [  7:0] s_axi_arlen;
  logic [  2:0] s_axi_arsize;
  logic [  1:0] s_axi_arburst;
  logic         s_axi_arlock;
  logic [  3:0] s_axi_arcache;
  logic [  2:0] s_axi_arprot;
  logic [  3:0] s_axi_arqos;
  logic [  3:0] s_axi_aruser;

  // Upstream read data
  logic         s_axi_rvalid;
  logic         s_axi_rready;
  logic [  7:0] s_axi_rid;
  logic [511:0] s_axi_rdata;
  logic [  1:0] s_axi_rresp;
  logic         s_axi_rlast;

  // Upstream write address
  logic         s_axi_awvalid;
  logic         s_axi_awready;
  logic [  7:0] s_axi_awid;
  logic [ 47:0] s_axi_awaddr;
  logic [  7:0] s_axi_awlen;
  logic [  2:0] s_axi_awsize;
  logic [  1:0] s_axi_awburst;
  logic         s_axi_awlock;
  logic [  3:0] s_axi_awcache;
  logic [  2:0] s_axi_awprot;
  logic [  3:0] s_axi_awqos;
  logic [  3:0] s_axi_awuser;

  // Upstream write data and response
  logic         s_axi_wvalid;
  logic         s_axi_wready;
  logic [511:0] s_axi_wdata;
  logic [ 63:0] s_axi_wstrb;
  logic         s_axi_wlast;
  logic         s_axi_bvalid;
  logic         s_axi_bready;
  logic [  7:0] s_axi_bid;
  logic [  1:0] s_axi_bresp;

  // Class room
  logic [ 15:0] s_axi_arroom;
  logic [ 15:0] s_axi_awroom;

  // Downstream read
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  4:0] m_axi_arid;
  logic [ 47:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic [  3:0] m_axi_arqos;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  4:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;

  // Downstream write
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [  4:0] m_axi_awid;
  logic [ 47:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awlock;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic [  3:0] m_axi_awqos;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [255:0] m_axi_wdata;
  logic [ 31:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  4:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;

  // Configuration
  logic         s_apb_psel;
  logic         s_apb_penable;
  logic         s_apb_pwrite;
  logic [ 11:0] s_apb_paddr;
  logic [ 31:0] s_apb_pwdata;
  logic [  3:0] s_apb_pstrb;
  logic [  2:0] s_apb_pprot;
  logic         s_apb_pready;
  logic [ 31:0] s_apb_prdata;
  logic         s_apb_pslverr;

  // Lookup trace
  logic         s3_valid;
  logic [  2:0] s3_op;
  logic [  3:0] s3_cls;
  logic [ 38:0] s3_laddr;
  logic [  2:0] s3_kind;
  logic [  3:0] s3_way;
  logic         s3_evict;
  logic         s3_evict_dirty;
  logic [ 38:0] s3_evict_laddr;
  logic [  1:0] s3_inst_resp;
endinterface
