// Formal top of the port side of the slice: the front end and the responses
// unit wired as the top level wires them, with the back end left free under
// its contract. PORTS_WR watches a write instead of a read.

`include "atc_fv_defs.svh"

module atc_ports_fv (
    input logic clk,
    input logic rst_n,

    // Upstream requester
    input logic        s_axi_arvalid,
    input logic [ 7:0] s_axi_arid,
    input logic [47:0] s_axi_araddr,
    input logic [ 7:0] s_axi_arlen,
    input logic [ 3:0] s_axi_aruser,
    input logic        s_axi_rready,
    input logic        s_axi_awvalid,
    input logic [ 7:0] s_axi_awid,
    input logic [47:0] s_axi_awaddr,
    input logic [ 7:0] s_axi_awlen,
    input logic [ 3:0] s_axi_awuser,
    input logic        s_axi_wvalid,
    input logic        s_axi_wlast,
    input logic        s_axi_bready,
    input logic        accept_en,

    // Back end
    input logic        s3_valid,
    input logic [ 2:0] s3_op,
    input logic [ 3:0] s3_cls,
    input logic [ 5:0] s3_idx,
    input logic [ 2:0] s3_kind,
    input logic        s3_park,
    input logic [ 4:0] s3_mshr,
    input logic [ 1:0] s3_inst_resp,
    input logic        d3_rd_valid,
    input logic [ 5:0] d3_rd_idx,
    input logic [ 1:0] d3_rd_resp,
    input logic        d4_wr_valid,
    input logic [ 4:0] d4_wr_idx,
    input logic [ 1:0] d4_wr_resp,
    input logic [31:0] mshr_done,
    input logic [63:0] mshr_status,
    input logic        wbb_bdone_valid,
    input logic [ 4:0] wbb_bdone_idx,
    input logic [ 1:0] wbb_bdone_resp,

    // Watch selection
    input logic pick
);

  `include "atc_defs.vh"

  // The script narrows the trackers to 4 reads and 2 writes, the classes to
  // two and the IDs to one bit
  if (RD_TRK != 4 || WR_TRK != 2 || CLASSES != 2 || S_ID_W != 1) begin : g_size
    $error("trackers not narrowed");
  end

  logic started = 1'b0;

  // Reset first
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Port and unit nets
  logic         s_axi_arready;
  logic [ 15:0] s_axi_arroom;
  logic         s_axi_awready;
  logic [ 15:0] s_axi_awroom;
  logic         s_axi_wready;
  logic         s_axi_rvalid;
  logic [  7:0] s_axi_rid;
  logic [511:0] s_axi_rdata;
  logic [  1:0] s_axi_rresp;
  logic         s_axi_rlast;
  logic         s_axi_bvalid;
  logic [  7:0] s_axi_bid;
  logic [  1:0] s_axi_bresp;
  logic         rd_alloc_valid;
  logic [  5:0] rd_alloc_idx;
  logic [  7:0] rd_alloc_id;
  logic [  1:0] rd_alloc_err;
  logic [  7:0] rd_alloc_len;
  logic         wr_alloc_valid;
  logic [  4:0] wr_alloc_idx;
  logic [  7:0] wr_alloc_id;
  logic [  1:0] wr_alloc_err;
  logic         wr_err_done_valid;
  logic [  4:0] wr_err_done_idx;
  logic [ 63:0] rd_head;
  logic [ 31:0] wr_head;
  logic         rd_sent_valid;
  logic [  5:0] rd_sent_idx;
  logic         wr_sent_valid;
  logic [  4:0] wr_sent_idx;
  logic [  4:0] copy_rd_idx;
  logic         copy_done_valid;
  logic [  4:0] copy_done_idx;

  // Outputs toward the back end, unused here
  logic         maint_req_ready;
  logic         inst_grant_valid;
  logic [  4:0] inst_grant_idx;
  logic         rpq_grant_valid;
  logic [  2:0] rpq_grant_slot;
  logic         iss_valid;
  logic [  2:0] iss_op;
  logic [  3:0] iss_cls;
  logic [ 38:0] iss_laddr;
  logic [  5:0] iss_idx;
  logic         iss_full;
  logic         iss_replay;
  logic [  2:0] iss_rpq_idx;
  logic [511:0] wdb_rd_data;
  logic [ 63:0] wdb_rd_strb;
  logic         front_idle;

  atc_frontend u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_id         (3'd0),
      .accept_en        (accept_en),
      .cfg_rd_reserve   ({16{7'd1}}),
      .cfg_rd_max       ({16{7'd64}}),
      .cfg_wr_reserve   ({16{6'd1}}),
      .cfg_wr_max       ({16{6'd32}}),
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
      .s_axi_wdata      ('0),
      .s_axi_wstrb      ('0),
      .s_axi_wlast      (s_axi_wlast),
      .maint_req_valid  (1'b0),
      .maint_req_ready  (maint_req_ready),
      .maint_req_op     (3'd0),
      .maint_req_laddr  (39'd0),
      .maint_req_idx    (6'd0),
      .inst_req         (16'd0),
      .inst_req_idx     (80'd0),
      .inst_grant_valid (inst_grant_valid),
      .inst_grant_idx   (inst_grant_idx),
      .dwq_credit_ret   (2'd0),
      .dwq_drain_req    (1'b0),
      .rpq_offer        (16'd0),
      .rpq_offer_slot   (48'd0),
      .rpq_offer_write  (16'd0),
      .rpq_entry_idx    (48'd0),
      .rpq_release      (16'd0),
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
      .wdb_rd_en        (1'b0),
      .wdb_rd_idx       (5'd0),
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
      .d3_rd_data       ('0),
      .d3_rd_resp       (d3_rd_resp),
      .d4_wr_valid      (d4_wr_valid),
      .d4_wr_idx        (d4_wr_idx),
      .d4_wr_resp       (d4_wr_resp),
      .mshr_done        (mshr_done),
      .mshr_status      (mshr_status),
      .copy_rd_idx      (copy_rd_idx),
      .copy_rd_data     ('0),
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

  // Back-end contract
  atc_ports_env_prop u_env (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_alloc_valid (rd_alloc_valid),
      .rd_alloc_idx   (rd_alloc_idx),
      .rd_alloc_err   (rd_alloc_err),
      .wr_alloc_valid (wr_alloc_valid),
      .wr_alloc_idx   (wr_alloc_idx),
      .wr_alloc_err   (wr_alloc_err),
      .s3_valid       (s3_valid),
      .s3_op          (s3_op),
      .s3_idx         (s3_idx),
      .s3_kind        (s3_kind),
      .d3_rd_valid    (d3_rd_valid),
      .d3_rd_idx      (d3_rd_idx),
      .d4_wr_valid    (d4_wr_valid),
      .d4_wr_idx      (d4_wr_idx),
      .wbb_bdone_valid(wbb_bdone_valid),
      .wbb_bdone_idx  (wbb_bdone_idx),
      .mshr_done      (mshr_done),
      .wr_ready       (u_front.wr_ready),
      .rd_wait_reg    (u_resp.rd_wait_reg),
      .rd_mshr_reg    (u_resp.rd_mshr_reg)
  );

  // Small sizes: IDs 0 and 1, classes 0 and 1, two lines, bursts of up to four beats
  always_comb begin
    assume (s_axi_aruser[3:1] == 3'd0 && s_axi_awuser[3:1] == 3'd0);
    assume (s_axi_araddr[47:10] == 38'd0 && s_axi_awaddr[47:10] == 38'd0);
    assume (s_axi_arid[7:1] == 7'd0 && s_axi_awid[7:1] == 7'd0);
    assume (s_axi_arlen < 8'd4 && s_axi_awlen < 8'd4);
  end

  // Port properties
  logic ar_fire;
  logic aw_fire;
  logic [1:0] ar_err;
  logic [1:0] aw_err;
  logic rd_pick;
  logic wr_pick;

  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign ar_err = s_axi_arlen != 8'd0 ? RESP_SLVERR :
      s_axi_araddr[SLICE_LSB+:SLICE_W] != 3'd0 ? RESP_DECERR : RESP_OKAY;
  assign aw_err = s_axi_awlen != 8'd0 ? RESP_SLVERR :
      s_axi_awaddr[SLICE_LSB+:SLICE_W] != 3'd0 ? RESP_DECERR : RESP_OKAY;
`ifdef PORTS_WR
  assign rd_pick = 1'b0;
  assign wr_pick = pick;
`else
  assign rd_pick = pick;
  assign wr_pick = 1'b0;
`endif

  atc_ports_order_prop #(
      .ID_W (1),
      .IDX_W(RD_TRK_W),
      .CNT_W(4)
  ) u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept_valid(ar_fire),
      .accept_id   (s_axi_arid[0]),
      .accept_len  (s_axi_arlen),
      .accept_err  (ar_err),
      .enter_valid (u_front.rd_enter_valid),
      .enter_id    (u_front.rd_enter_id[0]),
      .enter_idx   (u_front.rd_free_idx),
      .load_valid  (u_resp.land_to_out || u_resp.direct_take),
      .load_idx    (u_resp.land_to_out ? u_resp.land_idx_reg : u_resp.d3_rd_idx),
      .out_valid   (s_axi_rvalid),
      .out_ready   (s_axi_rready),
      .out_id      (s_axi_rid[0]),
      .out_last    (s_axi_rlast),
      .out_resp    (s_axi_rresp),
      .pick        (rd_pick)
  );

  atc_ports_order_prop #(
      .ID_W (1),
      .IDX_W(WR_TRK_W),
      .CNT_W(4)
  ) u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept_valid(aw_fire),
      .accept_id   (s_axi_awid[0]),
      .accept_len  (8'd0),
      .accept_err  (aw_err),
      .enter_valid (u_front.wr_enter_valid),
      .enter_id    (u_front.wr_enter_id[0]),
      .enter_idx   (u_front.wr_free_idx),
      .load_valid  (u_resp.b_load),
      .load_idx    (u_resp.b_idx),
      .out_valid   (s_axi_bvalid),
      .out_ready   (s_axi_bready),
      .out_id      (s_axi_bid[0]),
      .out_last    (1'b1),
      .out_resp    (s_axi_bresp),
      .pick        (wr_pick)
  );

  // Reachability: an answer, two answers of one ID in order, an error
  // answer, a full tracker file with a request waiting, a write waiting for
  // an MSHR
  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef PORTS_WR
      pc_answer: cover (s_axi_bvalid && s_axi_bready && u_wr.w_live && u_wr.w_out);
      pc_order: cover (s_axi_bvalid && s_axi_bready && u_wr.w_live && u_wr.w_out &&
                       u_wr.w_ord_start != '0 && u_wr.w_err == RESP_OKAY);
      pc_error: cover (s_axi_bvalid && s_axi_bready && u_wr.w_live && u_wr.w_out &&
                       u_wr.w_err == RESP_SLVERR);
      pc_full: cover (&u_front.wr_valid && !u_front.aw_hold_empty);
      pc_wait: cover (u_resp.wr_wait_reg != '0);
`else
      pc_answer: cover (s_axi_rvalid && s_axi_rready && s_axi_rlast && u_rd.w_live && u_rd.w_out);
      pc_order: cover (s_axi_rvalid && s_axi_rready && s_axi_rlast && u_rd.w_live && u_rd.w_out &&
                       u_rd.w_ord_start != '0 && u_rd.w_err == RESP_OKAY);
      pc_burst: cover (s_axi_rvalid && s_axi_rready && s_axi_rlast && u_rd.w_live && u_rd.w_out &&
                       u_rd.w_len == 8'd3);
      pc_full: cover (&u_front.rd_valid && !u_front.ar_hold_empty);
`endif
    end
  end

endmodule
