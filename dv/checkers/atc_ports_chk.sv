// Upstream answers against accepted requests, and the back-end contract that
// the port proof assumes, bound at the top level

module atc_ports_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] slice_id,
    input logic         s_axi_arvalid,
    input logic         s_axi_arready,
    input logic [  7:0] s_axi_arid,
    input logic [ 47:0] s_axi_araddr,
    input logic [  7:0] s_axi_arlen,
    input logic         s_axi_rvalid,
    input logic         s_axi_rready,
    input logic [  7:0] s_axi_rid,
    input logic [  1:0] s_axi_rresp,
    input logic         s_axi_rlast,
    input logic         s_axi_awvalid,
    input logic         s_axi_awready,
    input logic [  7:0] s_axi_awid,
    input logic [ 47:0] s_axi_awaddr,
    input logic [  7:0] s_axi_awlen,
    input logic         s_axi_bvalid,
    input logic         s_axi_bready,
    input logic [  7:0] s_axi_bid,
    input logic [  1:0] s_axi_bresp,
    // Front end
    input logic         rd_enter_valid,
    input logic [  7:0] rd_enter_id,
    input logic [  5:0] rd_free_idx,
    input logic         wr_enter_valid,
    input logic [  7:0] wr_enter_id,
    input logic [  4:0] wr_free_idx,
    input logic [ 31:0] wr_ready,
    // Responses unit
    input logic         land_to_out,
    input logic [  5:0] land_idx_reg,
    input logic         direct_take,
    input logic         b_load,
    input logic [  4:0] b_idx,
    input logic [ 63:0] rd_wait_reg,
    input logic [319:0] rd_mshr_reg,
    // Back end toward the front end and the responses unit
    input logic         rd_alloc_valid,
    input logic [  5:0] rd_alloc_idx,
    input logic [  1:0] rd_alloc_err,
    input logic         wr_alloc_valid,
    input logic [  4:0] wr_alloc_idx,
    input logic [  1:0] wr_alloc_err,
    input logic         s3_valid,
    input logic [  2:0] s3_op,
    input logic [  5:0] s3_idx,
    input logic [  2:0] s3_kind,
    input logic         d3_rd_valid,
    input logic [  5:0] d3_rd_idx,
    input logic         d4_wr_valid,
    input logic [  4:0] d4_wr_idx,
    input logic         wbb_bdone_valid,
    input logic [  4:0] wbb_bdone_idx,
    input logic [ 31:0] mshr_done
);

  logic [1:0] ar_err;
  logic [1:0] aw_err;

  // Expected error of a request, from its handshake
  assign ar_err = s_axi_arlen != 8'd0 ? 2'b10 : s_axi_araddr[8:6] != slice_id ? 2'b11 : 2'b00;
  assign aw_err = s_axi_awlen != 8'd0 ? 2'b10 : s_axi_awaddr[8:6] != slice_id ? 2'b11 : 2'b00;

  // Each channel watches one request at a time, the next one accepted once
  // the last has been answered
  atc_ports_order_prop #(
      .ID_W (8),
      .IDX_W(6)
  ) u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept_valid(s_axi_arvalid && s_axi_arready),
      .accept_id   (s_axi_arid),
      .accept_len  (s_axi_arlen),
      .accept_err  (ar_err),
      .enter_valid (rd_enter_valid),
      .enter_id    (rd_enter_id),
      .enter_idx   (rd_free_idx),
      .load_valid  (land_to_out || direct_take),
      .load_idx    (land_to_out ? land_idx_reg : d3_rd_idx),
      .out_valid   (s_axi_rvalid),
      .out_ready   (s_axi_rready),
      .out_id      (s_axi_rid),
      .out_last    (s_axi_rlast),
      .out_resp    (s_axi_rresp),
      .pick        (1'b1)
  );

  atc_ports_order_prop #(
      .ID_W (8),
      .IDX_W(5)
  ) u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept_valid(s_axi_awvalid && s_axi_awready),
      .accept_id   (s_axi_awid),
      .accept_len  (8'd0),
      .accept_err  (aw_err),
      .enter_valid (wr_enter_valid),
      .enter_id    (wr_enter_id),
      .enter_idx   (wr_free_idx),
      .load_valid  (b_load),
      .load_idx    (b_idx),
      .out_valid   (s_axi_bvalid),
      .out_ready   (s_axi_bready),
      .out_id      (s_axi_bid),
      .out_last    (1'b1),
      .out_resp    (s_axi_bresp),
      .pick        (1'b1)
  );

  atc_ports_env_prop u_env (.*);

  // Requests still unanswered, and answers since the last reset
  int rd_open;
  int wr_open;
  int rd_answers;
  int wr_answers;
  int rd_watched;
  int wr_watched;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_answers <= 0;
      wr_answers <= 0;
      rd_watched <= 0;
      wr_watched <= 0;
    end else begin
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast) rd_answers <= rd_answers + 1;
      if (s_axi_bvalid && s_axi_bready) wr_answers <= wr_answers + 1;
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast && u_rd.w_live && u_rd.w_out) begin
        rd_watched <= rd_watched + 1;
      end
      if (s_axi_bvalid && s_axi_bready && u_wr.w_live && u_wr.w_out) begin
        wr_watched <= wr_watched + 1;
      end
    end
  end

  // Every accepted request answered by the end of the test
  final begin
    rd_open = 0;
    wr_open = 0;
    for (int i = 0; i < 256; i++) begin
      rd_open += int'(u_rd.open_cnt[i]);
      wr_open += int'(u_wr.open_cnt[i]);
    end
    $display("ports: %0d R bursts and %0d Bs, %0d and %0d of them watched, %0d and %0d unanswered",
             rd_answers, wr_answers, rd_watched, wr_watched, rd_open, wr_open);
    a_ports_drained : assert (rd_open == 0 && wr_open == 0);
  end

endmodule

bind atc_slc atc_ports_chk u_ports_chk (
    .*,
    .rd_enter_valid(u_front.rd_enter_valid),
    .rd_enter_id   (u_front.rd_enter_id),
    .rd_free_idx   (u_front.rd_free_idx),
    .wr_enter_valid(u_front.wr_enter_valid),
    .wr_enter_id   (u_front.wr_enter_id),
    .wr_free_idx   (u_front.wr_free_idx),
    .wr_ready      (u_front.wr_ready),
    .land_to_out   (u_resp.land_to_out),
    .land_idx_reg  (u_resp.land_idx_reg),
    .direct_take   (u_resp.direct_take),
    .b_load        (u_resp.b_load),
    .b_idx         (u_resp.b_idx),
    .rd_wait_reg   (u_resp.rd_wait_reg),
    .rd_mshr_reg   (u_resp.rd_mshr_reg)
);
