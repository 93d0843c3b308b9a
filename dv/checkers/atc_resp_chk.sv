// Bound checker for the responses unit

module atc_resp_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         rd_alloc_valid,
    input logic [  5:0] rd_alloc_idx,
    input logic [  7:0] rd_alloc_id,
    input logic [  1:0] rd_alloc_err,
    input logic [  7:0] rd_alloc_len,
    input logic         wr_alloc_valid,
    input logic [  4:0] wr_alloc_idx,
    input logic [  7:0] wr_alloc_id,
    input logic [ 63:0] rd_head,
    input logic [ 31:0] wr_head,
    input logic         rd_sent_valid,
    input logic [  5:0] rd_sent_idx,
    input logic         wr_sent_valid,
    input logic [  4:0] wr_sent_idx,
    input logic         d3_rd_valid,
    input logic [  5:0] d3_rd_idx,
    input logic [ 31:0] mshr_done,
    input logic         copy_done_valid,
    input logic [  4:0] copy_done_idx,
    input logic         s_axi_rvalid,
    input logic         s_axi_rready,
    input logic [  7:0] s_axi_rid,
    input logic [511:0] s_axi_rdata,
    input logic [  1:0] s_axi_rresp,
    input logic         s_axi_rlast,
    input logic         s_axi_bvalid,
    input logic         s_axi_bready,
    input logic [  7:0] s_axi_bid,
    input logic [  1:0] s_axi_bresp,
    // Internal state of the unit
    input logic         direct_take,
    input logic         d3_to_rob,
    input logic         land_to_out,
    input logic [  5:0] land_idx_reg,
    input logic         rob_wr_en,
    input logic [  5:0] rob_wr_addr,
    input logic         copy_valid_reg,
    input logic         copy_go,
    input logic         copy_error,
    input logic [  5:0] copy_entry_reg,
    input logic [  4:0] copy_mshr_reg,
    input logic         b_load,
    input logic [  4:0] b_idx,
    input logic [ 63:0] rd_wait_reg
);

  // Shadow of the trackers
  logic [63:0] rd_open;
  logic [ 7:0] rd_id_sh  [64];
  logic [ 7:0] rd_len_sh [64];
  logic [31:0] wr_open;
  logic [ 7:0] wr_id_sh  [32];

  // Expected contents of the R and B registers
  logic        r_loaded;
  logic [ 7:0] r_id_exp;
  logic [ 7:0] r_left_exp;
  logic        b_loaded;
  logic [ 7:0] b_id_exp;

  logic [ 5:0] r_load_idx;
  assign r_load_idx = land_to_out ? land_idx_reg : d3_rd_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_open <= '0;
      wr_open <= '0;
      r_loaded <= 1'b0;
      b_loaded <= 1'b0;
    end else begin
      // Read entries
      if (rd_sent_valid) begin
        rd_open[rd_sent_idx] <= 1'b0;
      end
      if (rd_alloc_valid) begin
        rd_open[rd_alloc_idx] <= 1'b1;
        rd_id_sh[rd_alloc_idx] <= rd_alloc_id;
        rd_len_sh[rd_alloc_idx] <= (rd_alloc_err != 2'b00) ? rd_alloc_len : 8'd0;
      end

      // R register
      if (s_axi_rvalid && s_axi_rready) begin
        r_left_exp <= r_left_exp - 8'd1;
        if (s_axi_rlast) begin
          r_loaded <= 1'b0;
        end
      end
      if (land_to_out || direct_take) begin
        r_loaded <= 1'b1;
        r_id_exp <= rd_id_sh[r_load_idx];
        r_left_exp <= rd_len_sh[r_load_idx];
      end

      // Write entries and B register
      if (wr_sent_valid) begin
        wr_open[wr_sent_idx] <= 1'b0;
      end
      if (wr_alloc_valid) begin
        wr_open[wr_alloc_idx] <= 1'b1;
        wr_id_sh[wr_alloc_idx] <= wr_alloc_id;
      end
      if (s_axi_bvalid && s_axi_bready) begin
        b_loaded <= 1'b0;
      end
      if (b_load) begin
        b_loaded <= 1'b1;
        b_id_exp <= wr_id_sh[b_idx];
      end
    end
  end

  // Trackers are reused only after their response was sent
  a_rd_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_alloc_valid |-> !rd_open[rd_alloc_idx]);
  a_wr_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_alloc_valid |-> !wr_open[wr_alloc_idx]);

  // Every allocated entry is sent once
  a_rd_sent_open :
  assert property (@(posedge clk) disable iff (!rst_n) rd_sent_valid |-> rd_open[rd_sent_idx]);
  a_wr_sent_open :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sent_valid |-> wr_open[wr_sent_idx]);

  // R and B carry only head entries
  a_rd_sent_head :
  assert property (@(posedge clk) disable iff (!rst_n) rd_sent_valid |-> rd_head[rd_sent_idx]);
  a_r_load_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (land_to_out || direct_take) |-> rd_head[r_load_idx]);
  a_wr_sent_head :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sent_valid |-> wr_head[wr_sent_idx]);

  // One load into R a cycle, and only into a free register
  a_r_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(land_to_out && direct_take));
  a_r_load_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (land_to_out || direct_take) |-> !s_axi_rvalid || (s_axi_rready && s_axi_rlast));

  // Beats carry the loaded entry's ID and its beat count
  a_r_beat_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> r_loaded && s_axi_rid == r_id_exp);
  a_r_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> s_axi_rlast == (r_left_exp == 8'd0));
  a_b_beat_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> b_loaded && s_axi_bid == b_id_exp);

  // AXI valid and payload held until the handshake
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid &&
      $stable(s_axi_rid) && $stable(s_axi_rdata) && $stable(s_axi_rresp) && $stable(s_axi_rlast));
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(s_axi_bid) && $stable(s_axi_bresp));

  // Reorder buffer writes never lose a line
  a_d3_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      d3_rd_valid |-> direct_take || (rob_wr_en && rob_wr_addr == d3_rd_idx));
  a_d3_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) d3_rd_valid |-> !rd_wait_reg[d3_rd_idx]);
  a_copy_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_go && !copy_error |-> rob_wr_en && rob_wr_addr == copy_entry_reg && !d3_to_rob);
  a_copy_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid_reg && !copy_go |=> copy_valid_reg &&
      $stable(copy_entry_reg) && $stable(copy_mshr_reg));
  a_copy_done_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_done_valid |-> mshr_done[copy_done_idx]);

  // Nothing is valid right after reset
  a_reset_quiet :
  assert property (@(posedge clk) !$past(rst_n) |-> !s_axi_rvalid && !s_axi_bvalid);

endmodule

bind atc_resp atc_resp_chk u_chk (.*);
