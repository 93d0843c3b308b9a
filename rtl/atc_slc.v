// atacamite-slc system-cache slice.
// Requests from the upstream port are queued per class in the front end and
// serialized one a cycle through the three-stage tag pipeline, whose third
// stage (S3) takes every decision that orders accesses to one line. Hits are
// served from the data array, misses through the MSHR file and the memory
// manager, and responses are put back into per-ID order before they leave.

module atc_slc #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] slice_id,
    output wire irq,

    // AxSIZE, AxBURST, AxLOCK, AxCACHE, AxPROT and AxQOS are accepted and
    // ignored, because every request is a whole line
    /* verilator lint_off UNUSEDSIGNAL */

    // Upstream read address
    input  wire         s_axi_arvalid,
    output wire         s_axi_arready,
    input  wire [  7:0] s_axi_arid,
    input  wire [ 47:0] s_axi_araddr,
    input  wire [  7:0] s_axi_arlen,
    input  wire [  2:0] s_axi_arsize,
    input  wire [  1:0] s_axi_arburst,
    input  wire         s_axi_arlock,
    input  wire [  3:0] s_axi_arcache,
    input  wire [  2:0] s_axi_arprot,
    input  wire [  3:0] s_axi_arqos,
    input  wire [  3:0] s_axi_aruser,
    /* verilator lint_on UNUSEDSIGNAL */
    // Upstream read data
    output wire         s_axi_rvalid,
    input  wire         s_axi_rready,
    output wire [  7:0] s_axi_rid,
    output wire [511:0] s_axi_rdata,
    output wire [  1:0] s_axi_rresp,
    output wire         s_axi_rlast,
    /* verilator lint_off UNUSEDSIGNAL */
    // Upstream write address
    input  wire         s_axi_awvalid,
    output wire         s_axi_awready,
    input  wire [  7:0] s_axi_awid,
    input  wire [ 47:0] s_axi_awaddr,
    input  wire [  7:0] s_axi_awlen,
    input  wire [  2:0] s_axi_awsize,
    input  wire [  1:0] s_axi_awburst,
    input  wire         s_axi_awlock,
    input  wire [  3:0] s_axi_awcache,
    input  wire [  2:0] s_axi_awprot,
    input  wire [  3:0] s_axi_awqos,
    input  wire [  3:0] s_axi_awuser,
    /* verilator lint_on UNUSEDSIGNAL */
    // Upstream write data
    input  wire         s_axi_wvalid,
    output wire         s_axi_wready,
    input  wire [511:0] s_axi_wdata,
    input  wire [ 63:0] s_axi_wstrb,
    input  wire         s_axi_wlast,
    // Upstream write response
    output wire         s_axi_bvalid,
    input  wire         s_axi_bready,
    output wire [  7:0] s_axi_bid,
    output wire [  1:0] s_axi_bresp,
    // Per-class room: a read or write of the class presented now enters a tracker
    output wire [ 15:0] s_axi_arroom,
    output wire [ 15:0] s_axi_awroom,

    // Downstream read address
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  4:0] m_axi_arid,
    output wire [ 47:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire [  3:0] m_axi_arqos,
    // Downstream read data
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [  4:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    // Downstream write address
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  4:0] m_axi_awid,
    output wire [ 47:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire [  3:0] m_axi_awqos,
    // Downstream write data
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    // Downstream write response
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  4:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,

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

  `include "atc_defs.vh"

  // Configuration from the register file
  wire                      accept_en;
  wire [      POLICY_W-1:0] cfg_policy;
  wire [  CLASSES*WAYS-1:0] cfg_way_mask;
  wire [     CLASSES*6-1:0] cfg_mshr_reserve;
  wire [     CLASSES*6-1:0] cfg_mshr_max;
  wire [               4:0] cfg_wb_cap;
  wire [      WB_CAP_W-1:0] cfg_wb_maint;
  wire [CLASSES*RD_QUOTA_W-1:0] cfg_rd_reserve;
  wire [CLASSES*RD_QUOTA_W-1:0] cfg_rd_max;
  wire [CLASSES*WR_QUOTA_W-1:0] cfg_wr_reserve;
  wire [CLASSES*WR_QUOTA_W-1:0] cfg_wr_max;
  wire [               1:0] cfg_epsilon;
  wire [               3:0] cfg_pdp_cover;
  wire [              15:0] cfg_pdp_epoch;
  wire                      lrn_clear;
  wire                      inject_single;
  wire                      inject_double;
  wire [               2:0] inject_word;
  wire                      inject_done;

  // Learned replacement values
  wire [       CLASSES-1:0] lrn_psel_msb;
  wire [       CLASSES-1:0] lrn_brrip_hit;
  wire [       CLASSES-1:0] lrn_pdp_age;
  wire [     CLASSES*7-1:0] lrn_pd;
  wire                      s3_draw;
  wire                      lrn_init_busy;

  // Maintenance and sweep requests into the arbiter
  wire                      maint_req_valid;
  wire                      maint_req_ready;
  wire [          OP_W-1:0] maint_req_op;
  wire [       LADDR_W-1:0] maint_req_laddr;
  wire [         IDX_W-1:0] maint_req_idx;
  wire                      sweep_req_valid;
  wire                      sweep_req_ready;
  wire [          OP_W-1:0] sweep_req_op;
  wire [       LADDR_W-1:0] sweep_req_laddr;

  // Maintenance command
  wire                      maint_start;
  wire [               1:0] maint_op;
  wire                      maint_range;
  wire [         WAY_W-1:0] maint_way;
  wire [              15:0] maint_set;
  wire [       LADDR_W-1:0] maint_laddr;
  wire [              31:0] maint_count;
  wire                      maint_busy;
  wire                      maint_done;

  // Issue into S1
  wire                      iss_valid;
  wire [          OP_W-1:0] iss_op;
  wire [         CLS_W-1:0] iss_cls;
  wire [       LADDR_W-1:0] iss_laddr;
  wire [         IDX_W-1:0] iss_idx;
  wire                      iss_full;
  wire                      iss_replay;
  wire [         RPQ_W-1:0] iss_rpq_idx;

  // Write data buffer read, address in S2 and data in S3
  wire                      wdb_rd_en;
  wire [      WR_TRK_W-1:0] wdb_rd_idx;
  wire [        LINE_W-1:0] wdb_rd_data;
  wire [    LINE_BYTES-1:0] wdb_rd_strb;

  // S3 outcome, seen by every unit
  wire                      s3_valid;
  wire [          OP_W-1:0] s3_op;
  wire [         CLS_W-1:0] s3_cls;
  wire [       LADDR_W-1:0] s3_laddr;
  wire [         IDX_W-1:0] s3_idx;
  wire                      s3_full;
  wire [        KIND_W-1:0] s3_kind;
  wire [         WAY_W-1:0] s3_way;
  wire [        MSHR_W-1:0] s3_mshr;
  wire                      s3_evict;
  wire                      s3_evict_dirty;
  wire [       LADDR_W-1:0] s3_evict_laddr;
  wire [         WBB_W-1:0] s3_wbb_idx;
  wire [               1:0] s3_inst_resp;
  wire                      s3_inst_bypass;
  wire                      s3_inst_dirty;
  wire [        LINE_W-1:0] s3_inst_data;
  wire                      s3_park;
  wire                      s3_replay;
  wire [         RPQ_W-1:0] s3_rpq_idx;
  wire                      s3_copy;
  wire [         WBB_W-1:0] s3_copy_idx;
  wire                      s2_tag_hit;
  wire [        PARK_W-1:0] s3_park_reason;
  wire [        MSHR_W-1:0] s3_park_arg;
  wire [REPLAY_ENTRIES-1:0] s3_park_line;
  wire                      s3_park_mshr;
  wire                      s3_park_wbb;

  // Replay queue
  wire                      s2_lk_replay;
  wire [         RPQ_W-1:0] s2_lk_rpq_idx;
  wire [REPLAY_ENTRIES-1:0] rpq_lk_match;
  wire                      rpq_free_valid;
  wire [         RPQ_W-1:0] rpq_free_idx;
  wire                      rpq_limit_room;
  wire [       CLASSES-1:0] rpq_cls_room;
  wire                      rpq_mshr_block;
  wire                      rpq_wbb_block;
  wire [       CLASSES-1:0] rpq_offer;
  wire [ CLASSES*RPQ_W-1:0] rpq_offer_slot;
  wire [       CLASSES-1:0] rpq_offer_write;
  wire [REPLAY_ENTRIES*IDX_W-1:0] rpq_entry_idx;
  wire [       CLASSES-1:0] rpq_release;
  wire                      rpq_grant_valid;
  wire [         RPQ_W-1:0] rpq_grant_slot;

  // MSHR lookups by the tag pipeline
  wire [       LADDR_W-1:0] s2_lk_laddr;
  wire                      mshr_lk_hit;
  wire [        MSHR_W-1:0] mshr_lk_idx;
  wire                      mshr_lk_bypass;
  wire [          WAYS-1:0] mshr_lk_pend;
  wire                      mshr_free_valid;
  wire [        MSHR_W-1:0] mshr_free_idx;
  wire [       CLASSES-1:0] mshr_alloc_ok;
  wire [        MSHR_W-1:0] inst_lk_idx;
  wire [       LADDR_W-1:0] inst_lk_laddr;
  wire [         WAY_W-1:0] inst_lk_way;
  wire                      inst_lk_bypass;

  // Write-back buffer lookups by the tag pipeline
  wire                      wbb_lk_hit;
  wire [         WBB_W-1:0] wbb_lk_idx;
  wire                      wbb_lk_full;
  wire                      wbb_free_valid;
  wire [         WBB_W-1:0] wbb_free_idx;
  wire [       CLASSES-1:0] wbb_alloc_ok;
  wire                      wbb_maint_ok;

  // Copies of whole write-back buffer entries into MSHRs
  wire                      wbcp_req_valid;
  wire                      wbcp_req_ready;
  wire [        MSHR_W-1:0] wbcp_req_mshr;
  wire [         WBB_W-1:0] wbcp_req_wbb;
  wire                      wbcp_valid;
  wire [        MSHR_W-1:0] wbcp_mshr;
  wire [        LINE_W-1:0] wbcp_data;

  // Installs offered to the arbiter, one per class
  wire [       CLASSES-1:0] inst_req;
  wire [CLASSES*MSHR_W-1:0] inst_req_idx;
  wire                      inst_grant_valid;
  wire [        MSHR_W-1:0] inst_grant_idx;

  // Fill path
  wire                      fill_req_valid;
  wire                      fill_req_ready;
  wire [        MSHR_W-1:0] fill_req_idx;
  wire [       LADDR_W-1:0] fill_req_laddr;
  wire                      fill_valid;
  wire [        MSHR_W-1:0] fill_idx;
  wire                      fill_beat;
  wire [      M_DATA_W-1:0] fill_data;
  wire [               1:0] fill_resp;

  // Completed MSHR lines copied to their readers
  wire [         MSHRS-1:0] mshr_done;
  wire [       MSHRS*2-1:0] mshr_status;
  wire [        MSHR_W-1:0] copy_rd_idx;
  wire [        LINE_W-1:0] copy_rd_data;
  wire                      copy_done_valid;
  wire [        MSHR_W-1:0] copy_done_idx;
  wire                      mshr_freed;
  wire                      fill_err_evt;
  wire [       LADDR_W-1:0] fill_err_laddr;

  // Poison table
  wire                      victim_uncorr_evt;
  wire [       LADDR_W-1:0] victim_uncorr_laddr;
  wire [               2:0] poison_idx;
  wire                      poison_clear;
  wire                      poison_valid;
  wire [       LADDR_W-1:0] poison_laddr;
  wire [               1:0] poison_lost;

  // Data array results
  wire                      d3_rd_valid;
  wire [      RD_TRK_W-1:0] d3_rd_idx;
  wire [        LINE_W-1:0] d3_rd_data;
  wire [               1:0] d3_rd_resp;
  wire                      d4_wr_valid;
  wire [      WR_TRK_W-1:0] d4_wr_idx;
  wire [               1:0] d4_wr_resp;
  wire [               1:0] dwq_credit_ret;
  wire                      dwq_drain_req;
  wire                      ecc_corr_evt;
  wire                      ecc_uncorr_evt;
  wire [       LADDR_W-1:0] ecc_err_laddr;

  // Write-back buffer fill and drain
  wire                      wbb_wr_valid;
  wire [         WBB_W-1:0] wbb_wr_idx;
  wire [        LINE_W-1:0] wbb_wr_data;
  wire [    LINE_BYTES-1:0] wbb_wr_strb;
  wire                      wb_req_valid;
  wire                      wb_req_ready;
  wire [         WBB_W-1:0] wb_req_idx;
  wire [       LADDR_W-1:0] wb_req_laddr;
  wire                      wb_rd_en;
  wire [         WBB_W-1:0] wb_rd_idx;
  wire                      wb_rd_beat;
  wire [      M_DATA_W-1:0] wb_rd_data;
  wire [      M_STRB_W-1:0] wb_rd_strb;
  wire                      wb_done_valid;
  wire [         WBB_W-1:0] wb_done_idx;
  wire [               1:0] wb_done_resp;
  wire                      wbb_bdone_valid;
  wire [      WR_TRK_W-1:0] wbb_bdone_idx;
  wire [               1:0] wbb_bdone_resp;
  wire                      wbb_freed;
  wire                      wb_err_evt;
  wire [       LADDR_W-1:0] wb_err_laddr;

  // Response bookkeeping
  wire                      rd_alloc_valid;
  wire [      RD_TRK_W-1:0] rd_alloc_idx;
  wire [        S_ID_W-1:0] rd_alloc_id;
  wire [               1:0] rd_alloc_err;
  wire [               7:0] rd_alloc_len;
  wire                      wr_alloc_valid;
  wire [      WR_TRK_W-1:0] wr_alloc_idx;
  wire [        S_ID_W-1:0] wr_alloc_id;
  wire [               1:0] wr_alloc_err;
  wire                      wr_err_done_valid;
  wire [      WR_TRK_W-1:0] wr_err_done_idx;
  wire [        RD_TRK-1:0] rd_head;
  wire [        WR_TRK-1:0] wr_head;
  wire                      rd_sent_valid;
  wire [      RD_TRK_W-1:0] rd_sent_idx;
  wire                      wr_sent_valid;
  wire [      WR_TRK_W-1:0] wr_sent_idx;

  // Idle flags for quiesce
  wire                      front_idle;
  wire                      pipe_idle;
  wire                      mshr_idle;
  wire                      wbb_idle;
  wire [   WBB_ENTRIES-1:0] wbb_valid;
  wire [   WBB_ENTRIES-1:0] wbb_unacked;

  // The free pulses of the MSHR file and the buffer have no reader, because
  // every wake-up is a level
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      unused_free_pulses;
  assign unused_free_pulses = &{1'b0, mshr_freed, wbb_freed};
  /* verilator lint_on UNUSEDSIGNAL */

  // Request front end
  atc_frontend #(
      .SET_W(SET_W)
  ) u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_id         (slice_id),
      .accept_en        (accept_en),
      .cfg_rd_reserve   (cfg_rd_reserve),
      .cfg_rd_max       (cfg_rd_max),
      .cfg_wr_reserve   (cfg_wr_reserve),
      .cfg_wr_max       (cfg_wr_max),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_arroom     (s_axi_arroom),
      .s_axi_arid       (s_axi_arid),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arlen      (s_axi_arlen),
      .s_axi_aruser     (s_axi_aruser),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_awroom     (s_axi_awroom),
      .s_axi_awid       (s_axi_awid),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awlen      (s_axi_awlen),
      .s_axi_awuser     (s_axi_awuser),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_wlast      (s_axi_wlast),
      .maint_req_valid  (maint_req_valid),
      .maint_req_ready  (maint_req_ready),
      .maint_req_op     (maint_req_op),
      .maint_req_laddr  (maint_req_laddr),
      .maint_req_idx    (maint_req_idx),
      .inst_req         (inst_req),
      .inst_req_idx     (inst_req_idx),
      .inst_grant_valid (inst_grant_valid),
      .inst_grant_idx   (inst_grant_idx),
      .dwq_credit_ret   (dwq_credit_ret),
      .dwq_drain_req    (dwq_drain_req),
      .rpq_offer        (rpq_offer),
      .rpq_offer_slot   (rpq_offer_slot),
      .rpq_offer_write  (rpq_offer_write),
      .rpq_entry_idx    (rpq_entry_idx),
      .rpq_release      (rpq_release),
      .rpq_grant_valid  (rpq_grant_valid),
      .rpq_grant_slot   (rpq_grant_slot),
      .iss_valid        (iss_valid),
      .iss_op           (iss_op),
      .iss_cls          (iss_cls),
      .iss_laddr        (iss_laddr),
      .iss_idx          (iss_idx),
      .iss_full         (iss_full),
      .iss_replay       (iss_replay),
      .iss_rpq_idx      (iss_rpq_idx),
      .wdb_rd_en        (wdb_rd_en),
      .wdb_rd_idx       (wdb_rd_idx),
      .wdb_rd_data      (wdb_rd_data),
      .wdb_rd_strb      (wdb_rd_strb),
      .s3_valid         (s3_valid),
      .s3_op            (s3_op),
      .s3_cls           (s3_cls),
      .s3_idx           (s3_idx),
      .s3_kind          (s3_kind),
      .s3_park          (s3_park),
      .rd_alloc_valid   (rd_alloc_valid),
      .rd_alloc_idx     (rd_alloc_idx),
      .rd_alloc_id      (rd_alloc_id),
      .rd_alloc_err     (rd_alloc_err),
      .rd_alloc_len     (rd_alloc_len),
      .wr_alloc_valid   (wr_alloc_valid),
      .wr_alloc_idx     (wr_alloc_idx),
      .wr_alloc_id      (wr_alloc_id),
      .wr_alloc_err     (wr_alloc_err),
      .wr_err_done_valid(wr_err_done_valid),
      .wr_err_done_idx  (wr_err_done_idx),
      .rd_head          (rd_head),
      .wr_head          (wr_head),
      .rd_sent_valid    (rd_sent_valid),
      .rd_sent_idx      (rd_sent_idx),
      .wr_sent_valid    (wr_sent_valid),
      .wr_sent_idx      (wr_sent_idx),
      .front_idle       (front_idle)
  );

  // Tag pipeline with the replacement engine
  atc_tagpipe #(
      .SET_W(SET_W)
  ) u_tag (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_policy     (cfg_policy),
      .cfg_way_mask   (cfg_way_mask),
      .iss_valid      (iss_valid),
      .iss_op         (iss_op),
      .iss_cls        (iss_cls),
      .iss_laddr      (iss_laddr),
      .iss_idx        (iss_idx),
      .iss_full       (iss_full),
      .iss_replay     (iss_replay),
      .iss_rpq_idx    (iss_rpq_idx),
      .wdb_rd_en      (wdb_rd_en),
      .wdb_rd_idx     (wdb_rd_idx),
      .inst_lk_idx    (inst_lk_idx),
      .inst_lk_laddr  (inst_lk_laddr),
      .inst_lk_way    (inst_lk_way),
      .inst_lk_bypass (inst_lk_bypass),
      .s2_lk_laddr    (s2_lk_laddr),
      .mshr_lk_hit    (mshr_lk_hit),
      .mshr_lk_idx    (mshr_lk_idx),
      .mshr_lk_bypass (mshr_lk_bypass),
      .mshr_lk_pend   (mshr_lk_pend),
      .mshr_free_valid(mshr_free_valid),
      .mshr_free_idx  (mshr_free_idx),
      .mshr_alloc_ok  (mshr_alloc_ok),
      .wbb_lk_hit     (wbb_lk_hit),
      .wbb_lk_idx     (wbb_lk_idx),
      .wbb_lk_full    (wbb_lk_full),
      .wbb_free_valid (wbb_free_valid),
      .wbb_free_idx   (wbb_free_idx),
      .wbb_alloc_ok   (wbb_alloc_ok),
      .wbb_maint_ok   (wbb_maint_ok),
      .s2_tag_hit     (s2_tag_hit),
      .s3_inst_resp   (s3_inst_resp),
      .s3_inst_dirty  (s3_inst_dirty),
      .s2_lk_replay   (s2_lk_replay),
      .s2_lk_rpq_idx  (s2_lk_rpq_idx),
      .rpq_lk_match   (rpq_lk_match),
      .rpq_free_valid (rpq_free_valid),
      .rpq_free_idx   (rpq_free_idx),
      .rpq_limit_room (rpq_limit_room),
      .rpq_cls_room   (rpq_cls_room),
      .rpq_mshr_block (rpq_mshr_block),
      .rpq_wbb_block  (rpq_wbb_block),
      .s3_valid       (s3_valid),
      .s3_op          (s3_op),
      .s3_cls         (s3_cls),
      .s3_laddr       (s3_laddr),
      .s3_idx         (s3_idx),
      .s3_full        (s3_full),
      .s3_kind        (s3_kind),
      .s3_way         (s3_way),
      .s3_mshr        (s3_mshr),
      .s3_evict       (s3_evict),
      .s3_evict_dirty (s3_evict_dirty),
      .s3_evict_laddr (s3_evict_laddr),
      .s3_wbb_idx     (s3_wbb_idx),
      .lrn_psel_msb   (lrn_psel_msb),
      .lrn_brrip_hit  (lrn_brrip_hit),
      .lrn_pdp_age    (lrn_pdp_age),
      .lrn_pd         (lrn_pd),
      .s3_draw        (s3_draw),
      .s3_park        (s3_park),
      .s3_park_reason (s3_park_reason),
      .s3_park_arg    (s3_park_arg),
      .s3_park_line   (s3_park_line),
      .s3_park_mshr   (s3_park_mshr),
      .s3_park_wbb    (s3_park_wbb),
      .s3_replay      (s3_replay),
      .s3_rpq_idx     (s3_rpq_idx),
      .s3_copy        (s3_copy),
      .s3_copy_idx    (s3_copy_idx),
      .pipe_idle      (pipe_idle)
  );

  // Replay queue
  atc_replay u_replay (
      .clk            (clk),
      .rst_n          (rst_n),
      .s2_lk_laddr    (s2_lk_laddr),
      .s2_lk_replay   (s2_lk_replay),
      .s2_lk_rpq_idx  (s2_lk_rpq_idx),
      .rpq_lk_match   (rpq_lk_match),
      .rpq_free_valid (rpq_free_valid),
      .rpq_free_idx   (rpq_free_idx),
      .rpq_limit_room (rpq_limit_room),
      .rpq_cls_room   (rpq_cls_room),
      .rpq_mshr_block (rpq_mshr_block),
      .rpq_wbb_block  (rpq_wbb_block),
      .s3_valid       (s3_valid),
      .s3_op          (s3_op),
      .s3_cls         (s3_cls),
      .s3_laddr       (s3_laddr),
      .s3_idx         (s3_idx),
      .s3_kind        (s3_kind),
      .s3_park        (s3_park),
      .s3_park_reason (s3_park_reason),
      .s3_park_arg    (s3_park_arg),
      .s3_park_line   (s3_park_line),
      .s3_park_mshr   (s3_park_mshr),
      .s3_park_wbb    (s3_park_wbb),
      .s3_replay      (s3_replay),
      .s3_rpq_idx     (s3_rpq_idx),
      .mshr_free_valid(mshr_free_valid),
      .mshr_alloc_ok  (mshr_alloc_ok),
      .wbb_free_valid (wbb_free_valid),
      .wbb_alloc_ok   (wbb_alloc_ok),
      .wbb_valid      (wbb_valid),
      .rpq_offer      (rpq_offer),
      .rpq_offer_slot (rpq_offer_slot),
      .rpq_offer_write(rpq_offer_write),
      .rpq_entry_idx  (rpq_entry_idx),
      .rpq_grant_valid(rpq_grant_valid),
      .rpq_grant_slot (rpq_grant_slot),
      .rpq_release    (rpq_release)
  );

  // Policy learning
  atc_learn #(
      .SET_W(SET_W)
  ) u_learn (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_policy   (cfg_policy),
      .cfg_epsilon  (cfg_epsilon),
      .cfg_pdp_cover(cfg_pdp_cover),
      .cfg_pdp_epoch(cfg_pdp_epoch),
      .lrn_clear    (lrn_clear),
      .s3_valid     (s3_valid),
      .s3_op        (s3_op),
      .s3_cls       (s3_cls),
      .s3_laddr     (s3_laddr),
      .s3_kind      (s3_kind),
      .s3_draw      (s3_draw),
      .lrn_psel_msb (lrn_psel_msb),
      .lrn_brrip_hit(lrn_brrip_hit),
      .lrn_pdp_age  (lrn_pdp_age),
      .lrn_pd       (lrn_pd),
      .lrn_init_busy(lrn_init_busy)
  );

  // MSHR file
  atc_mshr #(
      .SET_W(SET_W)
  ) u_mshr (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_mshr_reserve   (cfg_mshr_reserve),
      .cfg_mshr_max       (cfg_mshr_max),
      .inst_lk_idx        (inst_lk_idx),
      .inst_lk_laddr      (inst_lk_laddr),
      .inst_lk_way        (inst_lk_way),
      .inst_lk_bypass     (inst_lk_bypass),
      .s2_lk_laddr        (s2_lk_laddr),
      .mshr_lk_hit        (mshr_lk_hit),
      .mshr_lk_idx        (mshr_lk_idx),
      .mshr_lk_bypass     (mshr_lk_bypass),
      .mshr_lk_pend       (mshr_lk_pend),
      .mshr_free_valid    (mshr_free_valid),
      .mshr_free_idx      (mshr_free_idx),
      .mshr_alloc_ok      (mshr_alloc_ok),
      .s3_valid           (s3_valid),
      .s3_op              (s3_op),
      .s3_cls             (s3_cls),
      .s3_laddr           (s3_laddr),
      .s3_idx             (s3_idx),
      .s3_kind            (s3_kind),
      .s3_full            (s3_full),
      .s3_way             (s3_way),
      .s3_mshr            (s3_mshr),
      .s3_copy            (s3_copy),
      .s3_copy_idx        (s3_copy_idx),
      .wdb_rd_data        (wdb_rd_data),
      .wdb_rd_strb        (wdb_rd_strb),
      .s3_inst_resp       (s3_inst_resp),
      .s3_inst_bypass     (s3_inst_bypass),
      .s3_inst_dirty      (s3_inst_dirty),
      .s3_inst_data       (s3_inst_data),
      .inst_req           (inst_req),
      .inst_req_idx       (inst_req_idx),
      .inst_grant_valid   (inst_grant_valid),
      .inst_grant_idx     (inst_grant_idx),
      .fill_req_valid     (fill_req_valid),
      .fill_req_ready     (fill_req_ready),
      .fill_req_idx       (fill_req_idx),
      .fill_req_laddr     (fill_req_laddr),
      .fill_valid         (fill_valid),
      .fill_idx           (fill_idx),
      .fill_beat          (fill_beat),
      .fill_data          (fill_data),
      .fill_resp          (fill_resp),
      .wbcp_req_valid     (wbcp_req_valid),
      .wbcp_req_ready     (wbcp_req_ready),
      .wbcp_req_mshr      (wbcp_req_mshr),
      .wbcp_req_wbb       (wbcp_req_wbb),
      .wbcp_valid         (wbcp_valid),
      .wbcp_mshr          (wbcp_mshr),
      .wbcp_data          (wbcp_data),
      .mshr_done          (mshr_done),
      .mshr_status        (mshr_status),
      .copy_rd_idx        (copy_rd_idx),
      .copy_rd_data       (copy_rd_data),
      .copy_done_valid    (copy_done_valid),
      .copy_done_idx      (copy_done_idx),
      .fill_err_evt       (fill_err_evt),
      .fill_err_laddr     (fill_err_laddr),
      .mshr_freed         (mshr_freed),
      .mshr_idle          (mshr_idle),
      .victim_uncorr_evt  (victim_uncorr_evt),
      .victim_uncorr_laddr(victim_uncorr_laddr),
      .wb_err_evt         (wb_err_evt),
      .wb_err_laddr       (wb_err_laddr),
      .poison_idx         (poison_idx),
      .poison_clear       (poison_clear),
      .poison_valid       (poison_valid),
      .poison_laddr       (poison_laddr),
      .poison_lost        (poison_lost)
  );

  // Data array with SECDED
  atc_data #(
      .SET_W(SET_W)
  ) u_data (
      .clk                (clk),
      .rst_n              (rst_n),
      .s3_valid           (s3_valid),
      .s3_op              (s3_op),
      .s3_laddr           (s3_laddr),
      .s3_idx             (s3_idx),
      .s3_full            (s3_full),
      .s3_kind            (s3_kind),
      .s3_way             (s3_way),
      .s3_evict           (s3_evict),
      .s3_evict_dirty     (s3_evict_dirty),
      .s3_evict_laddr     (s3_evict_laddr),
      .s3_wbb_idx         (s3_wbb_idx),
      .s3_inst_resp       (s3_inst_resp),
      .s3_inst_bypass     (s3_inst_bypass),
      .s3_inst_data       (s3_inst_data),
      .wdb_rd_data        (wdb_rd_data),
      .wdb_rd_strb        (wdb_rd_strb),
      .inject_single      (inject_single),
      .inject_double      (inject_double),
      .inject_word        (inject_word),
      .inject_done        (inject_done),
      .d3_rd_valid        (d3_rd_valid),
      .d3_rd_idx          (d3_rd_idx),
      .d3_rd_data         (d3_rd_data),
      .d3_rd_resp         (d3_rd_resp),
      .d4_wr_valid        (d4_wr_valid),
      .d4_wr_idx          (d4_wr_idx),
      .d4_wr_resp         (d4_wr_resp),
      .wbb_wr_valid       (wbb_wr_valid),
      .wbb_wr_idx         (wbb_wr_idx),
      .wbb_wr_data        (wbb_wr_data),
      .wbb_wr_strb        (wbb_wr_strb),
      .dwq_credit_ret     (dwq_credit_ret),
      .dwq_drain_req      (dwq_drain_req),
      .ecc_corr_evt       (ecc_corr_evt),
      .ecc_uncorr_evt     (ecc_uncorr_evt),
      .ecc_err_laddr      (ecc_err_laddr),
      .victim_uncorr_evt  (victim_uncorr_evt),
      .victim_uncorr_laddr(victim_uncorr_laddr)
  );

  // Write-back buffer
  // Grant of a W beat read on the buffer's shared read port
  wire wb_rd_ready;

  atc_wbb u_wbb (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_wb_cap     (cfg_wb_cap),
      .cfg_wb_maint   (cfg_wb_maint),
      .iss_valid      (iss_valid),
      .iss_op         (iss_op),
      .s2_lk_laddr    (s2_lk_laddr),
      .s2_tag_hit     (s2_tag_hit),
      .wbb_lk_hit     (wbb_lk_hit),
      .wbb_lk_idx     (wbb_lk_idx),
      .wbb_lk_full    (wbb_lk_full),
      .wbb_free_valid (wbb_free_valid),
      .wbb_free_idx   (wbb_free_idx),
      .wbb_alloc_ok   (wbb_alloc_ok),
      .wbb_maint_ok   (wbb_maint_ok),
      .s3_valid       (s3_valid),
      .s3_op          (s3_op),
      .s3_cls         (s3_cls),
      .s3_laddr       (s3_laddr),
      .s3_idx         (s3_idx),
      .s3_kind        (s3_kind),
      .s3_evict_dirty (s3_evict_dirty),
      .s3_evict_laddr (s3_evict_laddr),
      .s3_wbb_idx     (s3_wbb_idx),
      .s3_copy        (s3_copy),
      .s3_copy_idx    (s3_copy_idx),
      .wbb_wr_valid   (wbb_wr_valid),
      .wbb_wr_idx     (wbb_wr_idx),
      .wbb_wr_data    (wbb_wr_data),
      .wbb_wr_strb    (wbb_wr_strb),
      .wbcp_req_valid (wbcp_req_valid),
      .wbcp_req_ready (wbcp_req_ready),
      .wbcp_req_mshr  (wbcp_req_mshr),
      .wbcp_req_wbb   (wbcp_req_wbb),
      .wbcp_valid     (wbcp_valid),
      .wbcp_mshr      (wbcp_mshr),
      .wbcp_data      (wbcp_data),
      .wb_req_valid   (wb_req_valid),
      .wb_req_ready   (wb_req_ready),
      .wb_req_idx     (wb_req_idx),
      .wb_req_laddr   (wb_req_laddr),
      .wb_rd_en       (wb_rd_en),
      .wb_rd_ready    (wb_rd_ready),
      .wb_rd_idx      (wb_rd_idx),
      .wb_rd_beat     (wb_rd_beat),
      .wb_rd_data     (wb_rd_data),
      .wb_rd_strb     (wb_rd_strb),
      .wb_done_valid  (wb_done_valid),
      .wb_done_idx    (wb_done_idx),
      .wb_done_resp   (wb_done_resp),
      .wbb_bdone_valid(wbb_bdone_valid),
      .wbb_bdone_idx  (wbb_bdone_idx),
      .wbb_bdone_resp (wbb_bdone_resp),
      .wbb_freed      (wbb_freed),
      .wb_err_evt     (wb_err_evt),
      .wb_err_laddr   (wb_err_laddr),
      .wbb_idle       (wbb_idle),
      .wbb_valid      (wbb_valid),
      .wbb_unacked    (wbb_unacked)
  );

  // Memory manager
  atc_memif u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .slice_id      (slice_id),
      .fill_req_valid(fill_req_valid),
      .fill_req_ready(fill_req_ready),
      .fill_req_idx  (fill_req_idx),
      .fill_req_laddr(fill_req_laddr),
      .fill_valid    (fill_valid),
      .fill_idx      (fill_idx),
      .fill_beat     (fill_beat),
      .fill_data     (fill_data),
      .fill_resp     (fill_resp),
      .wb_req_valid  (wb_req_valid),
      .wb_req_ready  (wb_req_ready),
      .wb_req_idx    (wb_req_idx),
      .wb_req_laddr  (wb_req_laddr),
      .wb_rd_en      (wb_rd_en),
      .wb_rd_ready   (wb_rd_ready),
      .wb_rd_idx     (wb_rd_idx),
      .wb_rd_beat    (wb_rd_beat),
      .wb_rd_data    (wb_rd_data),
      .wb_rd_strb    (wb_rd_strb),
      .wb_done_valid (wb_done_valid),
      .wb_done_idx   (wb_done_idx),
      .wb_done_resp  (wb_done_resp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp)
  );

  // Responses in per-ID order
  atc_resp u_resp (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_alloc_valid   (rd_alloc_valid),
      .rd_alloc_idx     (rd_alloc_idx),
      .rd_alloc_id      (rd_alloc_id),
      .rd_alloc_err     (rd_alloc_err),
      .rd_alloc_len     (rd_alloc_len),
      .wr_alloc_valid   (wr_alloc_valid),
      .wr_alloc_idx     (wr_alloc_idx),
      .wr_alloc_id      (wr_alloc_id),
      .wr_alloc_err     (wr_alloc_err),
      .wr_err_done_valid(wr_err_done_valid),
      .wr_err_done_idx  (wr_err_done_idx),
      .rd_head          (rd_head),
      .wr_head          (wr_head),
      .rd_sent_valid    (rd_sent_valid),
      .rd_sent_idx      (rd_sent_idx),
      .wr_sent_valid    (wr_sent_valid),
      .wr_sent_idx      (wr_sent_idx),
      .s3_valid         (s3_valid),
      .s3_op            (s3_op),
      .s3_idx           (s3_idx),
      .s3_kind          (s3_kind),
      .s3_mshr          (s3_mshr),
      .s3_inst_resp     (s3_inst_resp),
      .d3_rd_valid      (d3_rd_valid),
      .d3_rd_idx        (d3_rd_idx),
      .d3_rd_data       (d3_rd_data),
      .d3_rd_resp       (d3_rd_resp),
      .d4_wr_valid      (d4_wr_valid),
      .d4_wr_idx        (d4_wr_idx),
      .d4_wr_resp       (d4_wr_resp),
      .mshr_done        (mshr_done),
      .mshr_status      (mshr_status),
      .copy_rd_idx      (copy_rd_idx),
      .copy_rd_data     (copy_rd_data),
      .copy_done_valid  (copy_done_valid),
      .copy_done_idx    (copy_done_idx),
      .wbb_bdone_valid  (wbb_bdone_valid),
      .wbb_bdone_idx    (wbb_bdone_idx),
      .wbb_bdone_resp   (wbb_bdone_resp),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp)
  );

  // Registers, counters and the init sweep
  atc_regs #(
      .SET_W(SET_W)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id        (slice_id),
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
      .inject_done     (inject_done),
      .maint_req_valid (sweep_req_valid),
      .maint_req_ready (sweep_req_ready),
      .maint_req_op    (sweep_req_op),
      .maint_req_laddr (sweep_req_laddr),
      .maint_start     (maint_start),
      .maint_op        (maint_op),
      .maint_range     (maint_range),
      .maint_way       (maint_way),
      .maint_set       (maint_set),
      .maint_laddr     (maint_laddr),
      .maint_count     (maint_count),
      .maint_busy      (maint_busy),
      .maint_done      (maint_done),
      .s3_valid        (s3_valid),
      .s3_op           (s3_op),
      .s3_cls          (s3_cls),
      .s3_kind         (s3_kind),
      .s3_evict        (s3_evict),
      .ecc_corr_evt    (ecc_corr_evt),
      .ecc_uncorr_evt  (ecc_uncorr_evt),
      .ecc_err_laddr   (ecc_err_laddr),
      .wb_err_evt      (wb_err_evt),
      .wb_err_laddr    (wb_err_laddr),
      .fill_err_evt    (fill_err_evt),
      .fill_err_laddr  (fill_err_laddr),
      .poison_idx      (poison_idx),
      .poison_clear    (poison_clear),
      .poison_valid    (poison_valid),
      .poison_laddr    (poison_laddr),
      .poison_lost     (poison_lost),
      .front_idle      (front_idle),
      .pipe_idle       (pipe_idle),
      .mshr_idle       (mshr_idle),
      .wbb_idle        (wbb_idle)
  );

  // Clean and invalidate engine, between the sweeps and the arbiter
  atc_maint #(
      .SET_W(SET_W)
  ) u_maint (
      .clk            (clk),
      .rst_n          (rst_n),
      .maint_start    (maint_start),
      .maint_op       (maint_op),
      .maint_range    (maint_range),
      .maint_way      (maint_way),
      .maint_set      (maint_set),
      .maint_laddr    (maint_laddr),
      .maint_count    (maint_count),
      .maint_busy     (maint_busy),
      .maint_done     (maint_done),
      .sweep_req_valid(sweep_req_valid),
      .sweep_req_ready(sweep_req_ready),
      .sweep_req_op   (sweep_req_op),
      .sweep_req_laddr(sweep_req_laddr),
      .maint_req_valid(maint_req_valid),
      .maint_req_ready(maint_req_ready),
      .maint_req_op   (maint_req_op),
      .maint_req_laddr(maint_req_laddr),
      .maint_req_idx  (maint_req_idx),
      .s3_valid       (s3_valid),
      .s3_op          (s3_op),
      .s3_laddr       (s3_laddr),
      .s3_kind        (s3_kind),
      .wbb_unacked    (wbb_unacked),
      .wb_done_valid  (wb_done_valid),
      .wb_done_idx    (wb_done_idx)
  );

endmodule
