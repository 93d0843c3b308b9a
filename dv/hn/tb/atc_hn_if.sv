// Pins of the home node as seen by the testbench

interface atc_hn_if (
    input logic clk
);
  logic         rst_n;
  logic [  2:0] slice_id;
  logic         irq;

  // Requests
  logic         s_req_valid;
  logic         s_req_ready;
  logic [  2:0] s_req_opcode;
  logic [  4:0] s_req_src;
  logic [  7:0] s_req_txn_id;
  logic [ 47:0] s_req_addr;
  logic [  3:0] s_req_cls;
  logic [511:0] s_req_data;
  logic [ 63:0] s_req_strb;
  logic [ 15:0] s_req_room;

  // Snoops and their responses
  logic         m_snp_valid;
  logic         m_snp_ready;
  logic [  1:0] m_snp_opcode;
  logic [ 15:0] m_snp_targets;
  logic [ 47:0] m_snp_addr;
  logic [  6:0] m_snp_id;
  logic         s_srsp_valid;
  logic         s_srsp_ready;
  logic [  3:0] s_srsp_src;
  logic [  6:0] s_srsp_id;
  logic [  1:0] s_srsp_state;
  logic         s_srsp_data_valid;
  logic         s_srsp_dirty;
  logic [511:0] s_srsp_data;

  // Completions and CompAck
  logic         m_cmp_valid;
  logic         m_cmp_ready;
  logic [  4:0] m_cmp_node;
  logic [  7:0] m_cmp_txn_id;
  logic         m_cmp_opcode;
  logic [  1:0] m_cmp_state;
  logic         m_cmp_error;
  logic [  5:0] m_cmp_home_id;
  logic [511:0] m_cmp_data;
  logic         s_ack_valid;
  logic         s_ack_ready;
  logic [  5:0] s_ack_home_id;

  // Manager port to the memory
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  7:0] m_axi_arid;
  logic [ 47:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic [  3:0] m_axi_arqos;
  logic [  3:0] m_axi_aruser;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  7:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [  7:0] m_axi_awid;
  logic [ 47:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awlock;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic [  3:0] m_axi_awqos;
  logic [  3:0] m_axi_awuser;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [511:0] m_axi_wdata;
  logic [ 63:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  7:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic [ 15:0] m_axi_arroom;
  logic [ 15:0] m_axi_awroom;

  // Registers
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

  // CompAcks that the testbench sends outside the requester rules
  int unsigned crafted_acks = 0;
endinterface
