// atacamite-slc home node: the point of coherence for one slice's lines.
// Requests enter a 64-entry tracker, which links each one behind the youngest
// entry of its line, and only the head of a line's queue is looked up in the
// three-stage snoop filter pipeline. S3 decides the snoops, the slice accesses
// and the completion of the transaction and writes the filter, moving evicted
// filter entries to the back-invalidation buffer (BIB).

module atc_hn #(
    parameter SET_W = 10
) (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] slice_id,
    output wire      irq,

    // Requests
    input  wire         s_req_valid,
    output wire         s_req_ready,
    input  wire [  2:0] s_req_opcode,
    input  wire [  4:0] s_req_src,
    input  wire [  7:0] s_req_txn_id,
    input  wire [ 47:0] s_req_addr,
    input  wire [  3:0] s_req_cls,
    input  wire [511:0] s_req_data,
    input  wire [ 63:0] s_req_strb,
    output wire [ 15:0] s_req_room,

    // Snoops
    output wire         m_snp_valid,
    input  wire         m_snp_ready,
    output wire [  1:0] m_snp_opcode,
    output wire [ 15:0] m_snp_targets,
    output wire [ 47:0] m_snp_addr,
    output wire [  6:0] m_snp_id,

    // Snoop responses
    input  wire         s_srsp_valid,
    output wire         s_srsp_ready,
    input  wire [  3:0] s_srsp_src,
    input  wire [  6:0] s_srsp_id,
    input  wire [  1:0] s_srsp_state,
    input  wire         s_srsp_data_valid,
    input  wire         s_srsp_dirty,
    input  wire [511:0] s_srsp_data,

    // Completions
    output wire         m_cmp_valid,
    input  wire         m_cmp_ready,
    output wire [  4:0] m_cmp_node,
    output wire [  7:0] m_cmp_txn_id,
    output wire         m_cmp_opcode,
    output wire [  1:0] m_cmp_state,
    output wire         m_cmp_error,
    output wire [  5:0] m_cmp_home_id,
    output wire [511:0] m_cmp_data,

    // CompAck
    input  wire       s_ack_valid,
    output wire       s_ack_ready,
    input  wire [5:0] s_ack_home_id,

    // Manager read address
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,
    output wire [ 7:0] m_axi_arid,
    output wire [47:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire        m_axi_arlock,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    output wire [ 3:0] m_axi_arqos,
    output wire [ 3:0] m_axi_aruser,
    // Manager read data
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [  7:0] m_axi_rid,
    input  wire [511:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    // Manager write address
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [ 7:0] m_axi_awid,
    output wire [47:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire [ 3:0] m_axi_awqos,
    output wire [ 3:0] m_axi_awuser,
    // Manager write data
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [511:0] m_axi_wdata,
    output wire [ 63:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    // Manager write response
    input  wire       m_axi_bvalid,
    output wire       m_axi_bready,
    input  wire [7:0] m_axi_bid,
    input  wire [1:0] m_axi_bresp,
    // Per-class room at the slice
    input  wire [15:0] m_axi_arroom,
    input  wire [15:0] m_axi_awroom,

    // Configuration
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr
);

`include "atc_hn_defs.vh"

  wire init_done;

  // Intake to tracker
  wire                   alloc_valid;
  wire                   alloc_ready;
  wire [   HN_TRK_W-1:0] alloc_idx;
  wire [HN_REQ_OP_W-1:0] alloc_op;
  wire [  HN_NODE_W-1:0] alloc_src;
  wire [   HN_TXN_W-1:0] alloc_txn;
  wire [ HN_LADDR_W-1:0] alloc_laddr;
  wire [   HN_CLS_W-1:0] alloc_cls;
  wire                   alloc_err;
  wire [     HN_TRK_W:0] trk_free_count;

  // Tracker to filter pipeline
  wire                   iss_valid;
  wire                   iss_ready;
  wire [   HN_TRK_W-1:0] iss_idx;
  wire [HN_REQ_OP_W-1:0] iss_op;
  wire [  HN_NODE_W-1:0] iss_src;
  wire [ HN_LADDR_W-1:0] iss_laddr;
  wire [   HN_CLS_W-1:0] iss_cls;
  wire [      SET_W-1:0] busy_set;
  wire [    HN_WAYS-1:0] busy_ways;

  // S3 outcome
  wire                 s3_valid;
  wire [ HN_TRK_W-1:0] s3_idx;
  wire [ HN_OUT_W-1:0] s3_out;
  wire [ HN_BIB_W-1:0] s3_bib_idx;
  wire [HN_PLAN_W-1:0] s3_plan;

  // Filter pipeline and BIB
  wire [HN_LADDR_W-1:0] bq_laddr;
  wire                  bq_hit;
  wire [  HN_BIB_W-1:0] bq_idx;
  wire                  bib_full;
  wire [  HN_BIB_W-1:0] bib_alloc_idx;
  wire                  bib_alloc_valid;
  wire [HN_LADDR_W-1:0] bib_alloc_laddr;
  wire [  HN_CLS_W-1:0] bib_alloc_cls;
  wire                  bib_free_valid;
  wire [  HN_BIB_W-1:0] bib_free_idx;

  // Snoop requests from S3
  wire                   snp_req_valid;
  wire [   HN_SID_W-1:0] snp_req_id;
  wire [HN_SNP_OP_W-1:0] snp_req_op;
  wire [  HN_CNODES-1:0] snp_req_targets;
  wire [ HN_LADDR_W-1:0] snp_req_laddr;
  wire                   snp_req_unique;

  // Snoop responses complete
  wire                snp_done_valid;
  wire [HN_SID_W-1:0] snp_done_id;
  wire                snp_done_data;
  wire                snp_done_dirty;

  // Slice accesses
  wire                  ar_valid;
  wire                  ar_ready;
  wire [  HN_TRK_W-1:0] ar_idx;
  wire [HN_LADDR_W-1:0] ar_laddr;
  wire [  HN_CLS_W-1:0] ar_cls;
  wire                  trk_aw_valid;
  wire                  trk_aw_ready;
  wire [  HN_TRK_W-1:0] trk_aw_idx;
  wire [HN_LADDR_W-1:0] trk_aw_laddr;
  wire [  HN_CLS_W-1:0] trk_aw_cls;
  wire                  bib_aw_valid;
  wire                  bib_aw_ready;
  wire [  HN_BIB_W-1:0] bib_aw_idx;
  wire [HN_LADDR_W-1:0] bib_aw_laddr;
  wire [  HN_CLS_W-1:0] bib_aw_cls;
  wire                  rd_done_valid;
  wire [  HN_SID_W-1:0] rd_done_id;
  wire                  rd_done_err;
  wire                  wr_done_valid;
  wire [  HN_SID_W-1:0] wr_done_id;
  wire                  wr_done_err;

  // Completions and CompAck
  wire                  cmp_valid;
  wire                  cmp_ready;
  wire [  HN_TRK_W-1:0] cmp_idx;
  wire [ HN_NODE_W-1:0] cmp_node;
  wire [  HN_TXN_W-1:0] cmp_txn;
  wire                  cmp_op;
  wire [HN_GRANT_W-1:0] cmp_grant;
  wire                  cmp_err;
  wire                  ack_valid;
  wire [  HN_TRK_W-1:0] ack_idx;

  // Data buffer ports
  wire                  dbuf_in_wr_en;
  wire [  HN_TRK_W-1:0] dbuf_in_wr_idx;
  wire [ HN_LINE_W-1:0] dbuf_in_wr_data;
  wire [ HN_STRB_W-1:0] dbuf_in_wr_strb;
  wire                  dbuf_snp_wr_en;
  wire [  HN_SID_W-1:0] dbuf_snp_wr_idx;
  wire [ HN_LINE_W-1:0] dbuf_snp_wr_data;
  wire                  dbuf_mem_wr_en;
  wire [  HN_SID_W-1:0] dbuf_mem_wr_idx;
  wire [ HN_LINE_W-1:0] dbuf_mem_wr_data;
  wire                  dbuf_cmp_rd_en;
  wire [  HN_TRK_W-1:0] dbuf_cmp_rd_idx;
  wire [ HN_LINE_W-1:0] dbuf_cmp_rd_data;
  wire                  dbuf_mem_rd_en;
  wire [  HN_SID_W-1:0] dbuf_mem_rd_idx;
  wire [ HN_LINE_W-1:0] dbuf_mem_rd_data;
  wire [ HN_STRB_W-1:0] dbuf_mem_rd_strb;

  // Errors and events for the registers
  wire                    intake_err_valid;
  wire [HN_ERR_REC_W-1:0] intake_err_rec;
  wire                    trk_err_valid;
  wire [HN_ERR_REC_W-1:0] trk_err_rec;
  wire                    snp_err_valid;
  wire [HN_ERR_REC_W-1:0] snp_err_rec;
  wire                    mem_err_valid;
  wire [HN_ERR_REC_W-1:0] mem_err_rec;
  wire                    pipe_err_valid;
  wire [HN_ERR_REC_W-1:0] pipe_err_rec;
  wire                    ecc_corr_valid;
  wire                    mem_wr_err_valid;
  wire [HN_ERR_REC_W-1:0] mem_wr_err_rec;

  // Quotas, reservations, injection and counter events
  wire [ HN_CLASSES*HN_TRK_Q_W-1:0] cfg_trk_reserve;
  wire [ HN_CLASSES*HN_TRK_Q_W-1:0] cfg_trk_max;
  wire [ HN_CLASSES*HN_BIB_Q_W-1:0] cfg_bib_reserve;
  wire [ HN_CLASSES*HN_BIB_Q_W-1:0] cfg_bib_max;
  wire                              ret_valid;
  wire [              HN_TRK_W-1:0] ret_idx;
  wire [            HN_CLASSES-1:0] bib_may_take;
  wire [                HN_BIB_W:0] bib_free_count;
  wire                              resv_valid;
  wire [              HN_TRK_W-1:0] resv_idx;
  wire [                 SET_W-1:0] resv_set;
  wire                              inj_single;
  wire                              inj_double;
  wire [              HN_WAY_W-1:0] inj_way;
  wire                              inj_used;
  wire                              ev_req_valid;
  wire [           HN_REQ_OP_W-1:0] ev_req_op;
  wire                              ev_hit;
  wire                              ev_miss;
  wire                              ev_dirty_rsp;
  wire                    trk_idle;
  wire                    bib_idle;
  wire                    snp_idle;
  wire                    mem_idle;

  // Request intake
  atc_hn_intake u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .slice_id       (slice_id),
      .init_done      (init_done),
      .s_req_valid    (s_req_valid),
      .s_req_ready    (s_req_ready),
      .s_req_opcode   (s_req_opcode),
      .s_req_src      (s_req_src),
      .s_req_txn_id   (s_req_txn_id),
      .s_req_addr     (s_req_addr),
      .s_req_cls      (s_req_cls),
      .s_req_data     (s_req_data),
      .s_req_strb     (s_req_strb),
      .s_req_room     (s_req_room),
      .alloc_valid    (alloc_valid),
      .alloc_ready    (alloc_ready),
      .alloc_idx      (alloc_idx),
      .alloc_op       (alloc_op),
      .alloc_src      (alloc_src),
      .alloc_txn      (alloc_txn),
      .alloc_laddr    (alloc_laddr),
      .alloc_cls      (alloc_cls),
      .alloc_err      (alloc_err),
      .trk_free_count (trk_free_count),
      .dbuf_wr_en     (dbuf_in_wr_en),
      .dbuf_wr_idx    (dbuf_in_wr_idx),
      .dbuf_wr_data   (dbuf_in_wr_data),
      .dbuf_wr_strb   (dbuf_in_wr_strb),
      .err_valid      (intake_err_valid),
      .err_rec        (intake_err_rec),
      .cfg_trk_reserve(cfg_trk_reserve),
      .cfg_trk_max    (cfg_trk_max),
      .ret_valid      (ret_valid),
      .ret_idx        (ret_idx),
      .ev_req_valid   (ev_req_valid),
      .ev_req_op      (ev_req_op)
  );

  // Tracker
  atc_hn_tracker #(
      .SET_W(SET_W)
  ) u_tracker (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (alloc_valid),
      .alloc_ready   (alloc_ready),
      .alloc_idx     (alloc_idx),
      .alloc_op      (alloc_op),
      .alloc_src     (alloc_src),
      .alloc_txn     (alloc_txn),
      .alloc_laddr   (alloc_laddr),
      .alloc_cls     (alloc_cls),
      .alloc_err     (alloc_err),
      .free_count    (trk_free_count),
      .iss_valid     (iss_valid),
      .iss_ready     (iss_ready),
      .iss_idx       (iss_idx),
      .iss_op        (iss_op),
      .iss_src       (iss_src),
      .iss_laddr     (iss_laddr),
      .iss_cls       (iss_cls),
      .busy_set      (busy_set),
      .busy_ways     (busy_ways),
      .s3_valid      (s3_valid),
      .s3_idx        (s3_idx),
      .s3_out        (s3_out),
      .s3_bib_idx    (s3_bib_idx),
      .s3_plan       (s3_plan),
      .bib_free_valid(bib_free_valid),
      .bib_free_idx  (bib_free_idx),
      .snp_done_valid(snp_done_valid),
      .snp_done_id   (snp_done_id),
      .snp_done_data (snp_done_data),
      .snp_done_dirty(snp_done_dirty),
      .ar_valid      (ar_valid),
      .ar_ready      (ar_ready),
      .ar_idx        (ar_idx),
      .ar_laddr      (ar_laddr),
      .ar_cls        (ar_cls),
      .aw_valid      (trk_aw_valid),
      .aw_ready      (trk_aw_ready),
      .aw_idx        (trk_aw_idx),
      .aw_laddr      (trk_aw_laddr),
      .aw_cls        (trk_aw_cls),
      .rd_done_valid (rd_done_valid),
      .rd_done_id    (rd_done_id),
      .rd_done_err   (rd_done_err),
      .wr_done_valid (wr_done_valid),
      .wr_done_id    (wr_done_id),
      .wr_done_err   (wr_done_err),
      .cmp_valid     (cmp_valid),
      .cmp_ready     (cmp_ready),
      .cmp_idx       (cmp_idx),
      .cmp_node      (cmp_node),
      .cmp_txn       (cmp_txn),
      .cmp_op        (cmp_op),
      .cmp_grant     (cmp_grant),
      .cmp_err       (cmp_err),
      .cmp_left_valid(m_cmp_valid && m_cmp_ready),
      .cmp_left_idx  (m_cmp_home_id),
      .ack_valid     (ack_valid),
      .ack_idx       (ack_idx),
      .idle          (trk_idle),
      .err_valid     (trk_err_valid),
      .err_rec       (trk_err_rec),
      .ret_valid     (ret_valid),
      .ret_idx       (ret_idx),
      .resv_valid    (resv_valid),
      .resv_idx      (resv_idx),
      .resv_set      (resv_set)
  );

  // Snoop filter pipeline
  atc_hn_pipe #(
      .SET_W(SET_W)
  ) u_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .iss_valid      (iss_valid),
      .iss_ready      (iss_ready),
      .iss_idx        (iss_idx),
      .iss_op         (iss_op),
      .iss_src        (iss_src),
      .iss_laddr      (iss_laddr),
      .iss_cls        (iss_cls),
      .busy_set       (busy_set),
      .busy_ways      (busy_ways),
      .bq_laddr       (bq_laddr),
      .bq_hit         (bq_hit),
      .bq_idx         (bq_idx),
      .bib_full       (bib_full),
      .bib_alloc_idx  (bib_alloc_idx),
      .bib_alloc_valid(bib_alloc_valid),
      .bib_alloc_laddr(bib_alloc_laddr),
      .bib_alloc_cls  (bib_alloc_cls),
      .s3_valid       (s3_valid),
      .s3_idx         (s3_idx),
      .s3_out         (s3_out),
      .s3_bib_idx     (s3_bib_idx),
      .s3_plan        (s3_plan),
      .snp_req_valid  (snp_req_valid),
      .snp_req_id     (snp_req_id),
      .snp_req_op     (snp_req_op),
      .snp_req_targets(snp_req_targets),
      .snp_req_laddr  (snp_req_laddr),
      .snp_req_unique (snp_req_unique),
      .ecc_corr_valid (ecc_corr_valid),
      .err_valid      (pipe_err_valid),
      .err_rec        (pipe_err_rec),
      .bib_may_take   (bib_may_take),
      .bib_free_count (bib_free_count),
      .resv_valid     (resv_valid),
      .resv_idx       (resv_idx),
      .resv_set       (resv_set),
      .inj_single     (inj_single),
      .inj_double     (inj_double),
      .inj_way        (inj_way),
      .inj_used       (inj_used),
      .ev_hit         (ev_hit),
      .ev_miss        (ev_miss)
  );

  // Back-invalidation buffer
  atc_hn_bib u_bib (
      .clk           (clk),
      .rst_n         (rst_n),
      .q_laddr       (bq_laddr),
      .q_hit         (bq_hit),
      .q_idx         (bq_idx),
      .full          (bib_full),
      .alloc_idx     (bib_alloc_idx),
      .alloc_valid   (bib_alloc_valid),
      .alloc_laddr   (bib_alloc_laddr),
      .alloc_cls     (bib_alloc_cls),
      .snp_done_valid(snp_done_valid),
      .snp_done_id   (snp_done_id),
      .snp_done_data (snp_done_data),
      .snp_done_dirty(snp_done_dirty),
      .aw_valid      (bib_aw_valid),
      .aw_ready      (bib_aw_ready),
      .aw_idx        (bib_aw_idx),
      .aw_laddr      (bib_aw_laddr),
      .aw_cls        (bib_aw_cls),
      .wr_done_valid (wr_done_valid),
      .wr_done_id    (wr_done_id),
      .wr_done_err   (wr_done_err),
      .free_valid    (bib_free_valid),
      .free_idx      (bib_free_idx),
      .idle          (bib_idle),
      .cfg_bib_reserve(cfg_bib_reserve),
      .cfg_bib_max   (cfg_bib_max),
      .may_take      (bib_may_take),
      .free_count    (bib_free_count)
  );

  // Snoop unit
  atc_hn_snoop u_snoop (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_id         (slice_id),
      .init_done        (init_done),
      .req_valid        (snp_req_valid),
      .req_id           (snp_req_id),
      .req_op           (snp_req_op),
      .req_targets      (snp_req_targets),
      .req_laddr        (snp_req_laddr),
      .req_unique       (snp_req_unique),
      .m_snp_valid      (m_snp_valid),
      .m_snp_ready      (m_snp_ready),
      .m_snp_opcode     (m_snp_opcode),
      .m_snp_targets    (m_snp_targets),
      .m_snp_addr       (m_snp_addr),
      .m_snp_id         (m_snp_id),
      .s_srsp_valid     (s_srsp_valid),
      .s_srsp_ready     (s_srsp_ready),
      .s_srsp_src       (s_srsp_src),
      .s_srsp_id        (s_srsp_id),
      .s_srsp_state     (s_srsp_state),
      .s_srsp_data_valid(s_srsp_data_valid),
      .s_srsp_dirty     (s_srsp_dirty),
      .s_srsp_data      (s_srsp_data),
      .dbuf_wr_en       (dbuf_snp_wr_en),
      .dbuf_wr_idx      (dbuf_snp_wr_idx),
      .dbuf_wr_data     (dbuf_snp_wr_data),
      .done_valid       (snp_done_valid),
      .done_id          (snp_done_id),
      .done_data        (snp_done_data),
      .done_dirty       (snp_done_dirty),
      .idle             (snp_idle),
      .err_valid        (snp_err_valid),
      .err_rec          (snp_err_rec),
      .ev_dirty_rsp     (ev_dirty_rsp)
  );

  // Memory manager
  atc_hn_memif u_memif (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .slice_id     (slice_id),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_idx       (ar_idx),
      .ar_laddr     (ar_laddr),
      .ar_cls       (ar_cls),
      .trk_aw_valid (trk_aw_valid),
      .trk_aw_ready (trk_aw_ready),
      .trk_aw_idx   (trk_aw_idx),
      .trk_aw_laddr (trk_aw_laddr),
      .trk_aw_cls   (trk_aw_cls),
      .bib_aw_valid (bib_aw_valid),
      .bib_aw_ready (bib_aw_ready),
      .bib_aw_idx   (bib_aw_idx),
      .bib_aw_laddr (bib_aw_laddr),
      .bib_aw_cls   (bib_aw_cls),
      .dbuf_rd_en   (dbuf_mem_rd_en),
      .dbuf_rd_idx  (dbuf_mem_rd_idx),
      .dbuf_rd_data (dbuf_mem_rd_data),
      .dbuf_rd_strb (dbuf_mem_rd_strb),
      .dbuf_wr_en   (dbuf_mem_wr_en),
      .dbuf_wr_idx  (dbuf_mem_wr_idx),
      .dbuf_wr_data (dbuf_mem_wr_data),
      .rd_done_valid(rd_done_valid),
      .rd_done_id   (rd_done_id),
      .rd_done_err  (rd_done_err),
      .wr_done_valid(wr_done_valid),
      .wr_done_id   (wr_done_id),
      .wr_done_err  (wr_done_err),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_aruser (m_axi_aruser),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awuser (m_axi_awuser),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arroom (m_axi_arroom),
      .m_axi_awroom (m_axi_awroom),
      .idle         (mem_idle),
      .err_valid    (mem_err_valid),
      .err_rec      (mem_err_rec),
      .wr_err_valid (mem_wr_err_valid),
      .wr_err_rec   (mem_wr_err_rec)
  );

  // Completion unit
  atc_hn_cmp u_cmp (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .req_valid    (cmp_valid),
      .req_ready    (cmp_ready),
      .req_idx      (cmp_idx),
      .req_node     (cmp_node),
      .req_txn      (cmp_txn),
      .req_op       (cmp_op),
      .req_grant    (cmp_grant),
      .req_err      (cmp_err),
      .dbuf_rd_en   (dbuf_cmp_rd_en),
      .dbuf_rd_idx  (dbuf_cmp_rd_idx),
      .dbuf_rd_data (dbuf_cmp_rd_data),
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

  // Data buffer
  atc_hn_dbuf u_dbuf (
      .clk        (clk),
      .in_wr_en   (dbuf_in_wr_en),
      .in_wr_idx  (dbuf_in_wr_idx),
      .in_wr_data (dbuf_in_wr_data),
      .in_wr_strb (dbuf_in_wr_strb),
      .snp_wr_en  (dbuf_snp_wr_en),
      .snp_wr_idx (dbuf_snp_wr_idx),
      .snp_wr_data(dbuf_snp_wr_data),
      .mem_wr_en  (dbuf_mem_wr_en),
      .mem_wr_idx (dbuf_mem_wr_idx),
      .mem_wr_data(dbuf_mem_wr_data),
      .cmp_rd_en  (dbuf_cmp_rd_en),
      .cmp_rd_idx (dbuf_cmp_rd_idx),
      .cmp_rd_data(dbuf_cmp_rd_data),
      .mem_rd_en  (dbuf_mem_rd_en),
      .mem_rd_idx (dbuf_mem_rd_idx),
      .mem_rd_data(dbuf_mem_rd_data),
      .mem_rd_strb(dbuf_mem_rd_strb)
  );

  // Registers
  atc_hn_regs #(
      .SET_W(SET_W)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_pready    (s_apb_pready),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq),
      .init_done       (init_done),
      .idle            (trk_idle & bib_idle & snp_idle & mem_idle),
      .intake_err_valid(intake_err_valid),
      .intake_err_rec  (intake_err_rec),
      .trk_err_valid   (trk_err_valid),
      .trk_err_rec     (trk_err_rec),
      .snp_err_valid   (snp_err_valid),
      .snp_err_rec     (snp_err_rec),
      .mem_err_valid   (mem_err_valid),
      .mem_err_rec     (mem_err_rec),
      .pipe_err_valid  (pipe_err_valid),
      .pipe_err_rec    (pipe_err_rec),
      .ecc_corr_valid  (ecc_corr_valid),
      .mem_wr_err_valid(mem_wr_err_valid),
      .mem_wr_err_rec  (mem_wr_err_rec),
      .ev_req_valid    (ev_req_valid),
      .ev_req_op       (ev_req_op),
      .ev_hit          (ev_hit),
      .ev_miss         (ev_miss),
      .ev_snoop        (m_snp_valid && m_snp_ready),
      .ev_backinv      (bib_alloc_valid),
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

endmodule
