// Bound checker for the memory manager and its downstream AXI4 manager port

module atc_memif_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] slice_id,
    input logic         fill_req_valid,
    input logic         fill_req_ready,
    input logic [  4:0] fill_req_idx,
    input logic [ 38:0] fill_req_laddr,
    input logic         fill_valid,
    input logic [  4:0] fill_idx,
    input logic         fill_beat,
    input logic [255:0] fill_data,
    input logic [  1:0] fill_resp,
    input logic         wb_req_valid,
    input logic         wb_req_ready,
    input logic [  3:0] wb_req_idx,
    input logic [ 38:0] wb_req_laddr,
    input logic         wb_rd_en,
    input logic         wb_rd_ready,
    input logic [  3:0] wb_rd_idx,
    input logic         wb_rd_beat,
    input logic [255:0] wb_rd_data,
    input logic [ 31:0] wb_rd_strb,
    input logic         wb_done_valid,
    input logic [  3:0] wb_done_idx,
    input logic [  1:0] wb_done_resp,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  4:0] m_axi_arid,
    input logic [ 47:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arlock,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic [  3:0] m_axi_arqos,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  4:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  4:0] m_axi_awid,
    input logic [ 47:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awlock,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic [  3:0] m_axi_awqos,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  4:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp
);

  localparam int QUEUE_DEPTH = 32;

  logic ar_hs;
  logic r_hs;
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic fill_take;
  logic wb_take;

  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign r_hs = m_axi_rvalid && m_axi_rready;
  assign aw_hs = m_axi_awvalid && m_axi_awready;
  assign w_hs = m_axi_wvalid && m_axi_wready;
  assign b_hs = m_axi_bvalid && m_axi_bready;
  assign fill_take = fill_req_valid && fill_req_ready;
  assign wb_take = wb_req_valid && wb_req_ready;

  // Requests seen, addresses sent and bursts open
  logic [31:0] rd_asked;
  logic [31:0] rd_sent;
  logic [31:0] rd_beat_seen;
  logic [38:0] rd_laddr[32];
  logic [15:0] wr_asked;
  logic [15:0] wr_sent;
  logic [38:0] wr_laddr[16];

  // Write-back order, and beats read from the buffer in flight to W
  logic [3:0] wb_order[QUEUE_DEPTH];
  int wb_order_wr;
  int wb_order_rd;
  logic rd_beat_next;
  logic [288:0] w_expect[QUEUE_DEPTH];
  int w_expect_wr;
  int w_expect_rd;
  logic rd_pend;
  logic rd_pend_last;
  logic w_beat_odd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_asked <= '0;
      rd_sent <= '0;
      rd_beat_seen <= '0;
      wr_asked <= '0;
      wr_sent <= '0;
      wb_order_wr <= 0;
      wb_order_rd <= 0;
      rd_beat_next <= 1'b0;
      w_expect_wr <= 0;
      w_expect_rd <= 0;
      rd_pend <= 1'b0;
      w_beat_odd <= 1'b0;
    end else begin
      if (fill_take) begin
        rd_asked[fill_req_idx] <= 1'b1;
        rd_laddr[fill_req_idx] <= fill_req_laddr;
      end
      if (ar_hs) begin
        rd_sent[m_axi_arid] <= 1'b1;
      end
      if (r_hs) begin
        rd_beat_seen[m_axi_rid] <= !m_axi_rlast;
        if (m_axi_rlast) begin
          rd_asked[m_axi_rid] <= 1'b0;
          rd_sent[m_axi_rid]  <= 1'b0;
        end
      end

      if (wb_take) begin
        wr_asked[wb_req_idx] <= 1'b1;
        wr_laddr[wb_req_idx] <= wb_req_laddr;
        wb_order[wb_order_wr%QUEUE_DEPTH] <= wb_req_idx;
        wb_order_wr <= wb_order_wr + 1;
      end
      if (aw_hs) begin
        wr_sent[m_axi_awid[3:0]] <= 1'b1;
      end
      if (b_hs) begin
        wr_asked[m_axi_bid[3:0]] <= 1'b0;
        wr_sent[m_axi_bid[3:0]]  <= 1'b0;
      end

      if (wb_rd_en && wb_rd_ready) begin
        rd_beat_next <= !rd_beat_next;
        if (wb_rd_beat) begin
          wb_order_rd <= wb_order_rd + 1;
        end
      end
      rd_pend <= wb_rd_en && wb_rd_ready;
      rd_pend_last <= wb_rd_beat;
      if (rd_pend) begin
        w_expect[w_expect_wr%QUEUE_DEPTH] <= {rd_pend_last, wb_rd_strb, wb_rd_data};
        w_expect_wr <= w_expect_wr + 1;
      end
      if (w_hs) begin
        w_expect_rd <= w_expect_rd + 1;
        w_beat_odd  <= !w_beat_odd;
      end
    end
  end

  // AXI manager rules
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr}
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_ar_attrs :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 8'd1 && m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 &&
      !m_axi_arlock && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0 && m_axi_arqos == 4'd0);
  a_aw_attrs :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == 8'd1 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 &&
      !m_axi_awlock && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 && m_axi_awqos == 4'd0);
  a_resp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> m_axi_rready && m_axi_bready);

  // Reads
  a_fill_req_once :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> !rd_asked[fill_req_idx]);
  a_ar_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> rd_asked[m_axi_arid] && !rd_sent[m_axi_arid] &&
      m_axi_araddr == {rd_laddr[m_axi_arid], slice_id, 6'b0});
  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) r_hs |-> rd_sent[m_axi_rid]);
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_hs |-> m_axi_rlast == rd_beat_seen[m_axi_rid]);
  // A beat goes on to the MSHRs one cycle later. In the first cycle of a reset
  // RREADY is still high, and a beat taken then is dropped with the reset.
  a_fill_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid == $past(
      rst_n && r_hs
  ) && (fill_valid -> fill_idx == $past(
      m_axi_rid
  ) && fill_beat == $past(
      m_axi_rlast
  ) && fill_data == $past(
      m_axi_rdata
  ) && fill_resp == $past(
      m_axi_rresp
  )));

  // Writes
  a_wb_req_once :
  assert property (@(posedge clk) disable iff (!rst_n) wb_take |-> !wr_asked[wb_req_idx]);
  a_aw_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> !m_axi_awid[4] && wr_asked[m_axi_awid[3:0]] &&
      !wr_sent[m_axi_awid[3:0]] && m_axi_awaddr == {wr_laddr[m_axi_awid[3:0]], slice_id, 6'b0});
  a_rd_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_rd_en |-> wb_order_rd < wb_order_wr &&
      wb_rd_idx == wb_order[wb_order_rd%QUEUE_DEPTH] && wb_rd_beat == rd_beat_next);
  a_w_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> w_expect_rd < w_expect_wr &&
      {m_axi_wlast, m_axi_wstrb, m_axi_wdata} == w_expect[w_expect_rd%QUEUE_DEPTH]);
  // A refused beat read is asked for again until the buffer grants it
  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_rd_en && !wb_rd_ready |=> wb_rd_en && $stable(
      {wb_rd_idx, wb_rd_beat}
  ));
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast == w_beat_odd);
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_expect_wr - w_expect_rd <= 3);
  a_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_hs |-> !m_axi_bid[4] && wr_sent[m_axi_bid[3:0]]);
  // The same holds for B
  a_wb_done :
  assert property (@(posedge clk) disable iff (!rst_n) wb_done_valid == $past(
      rst_n && b_hs
  ) && (wb_done_valid -> wb_done_idx == $past(
      m_axi_bid[3:0]
  ) && wb_done_resp == $past(
      m_axi_bresp
  )));

endmodule

bind atc_memif atc_memif_chk u_chk (.*);

// No fetch of a line that sits in the write-back buffer, checked at the top
// against the entries' lines as S3 allocated them
module atc_fetch_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        fill_req_valid,
    input logic        fill_req_ready,
    input logic [38:0] fill_req_laddr,
    input logic        s3_valid,
    input logic [ 2:0] s3_op,
    input logic [ 2:0] s3_kind,
    input logic [38:0] s3_laddr,
    input logic        s3_evict_dirty,
    input logic [38:0] s3_evict_laddr,
    input logic [ 3:0] s3_wbb_idx,
    input logic [15:0] wbb_valid
);

  localparam logic [2:0] OP_WRITE = 3'd1;
  localparam logic [2:0] KIND_ALLOC = 3'd1;
  localparam logic [2:0] KIND_FULL_WRITE = 3'd3;
  localparam logic [2:0] KIND_BYPASS = 3'd4;
  localparam logic [2:0] KIND_OTHER = 3'd7;

  logic [38:0] entry_laddr  [16];
  logic        alloc_victim;
  logic        alloc_bypass;
  logic        buffered;

  assign alloc_victim = s3_valid && s3_evict_dirty &&
      (s3_kind == KIND_ALLOC || s3_kind == KIND_FULL_WRITE || s3_kind == KIND_OTHER);
  assign alloc_bypass = s3_valid && s3_kind == KIND_BYPASS && s3_op == OP_WRITE;

  always_ff @(posedge clk) begin
    if (alloc_victim || alloc_bypass) begin
      entry_laddr[s3_wbb_idx] <= alloc_bypass ? s3_laddr : s3_evict_laddr;
    end
  end

  always_comb begin
    buffered = 1'b0;
    for (int i = 0; i < 16; i++) begin
      if (wbb_valid[i] && entry_laddr[i] == fill_req_laddr) buffered = 1'b1;
    end
  end

  a_no_fetch_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_req_valid && fill_req_ready |-> !buffered);

endmodule

bind atc_slc atc_fetch_chk u_fetch_chk (.*);
