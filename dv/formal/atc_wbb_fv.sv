// Formal top of the write-back buffer with four entries and four lines

`include "atc_fv_defs.svh"

module atc_wbb_fv (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] cfg_wb_cap,
    input logic [4:0] cfg_wb_maint,
    input logic       iss_valid,
    input logic [2:0] iss_op,
    input logic [1:0] s2_lk_laddr,
    input logic       s2_tag_hit,
    input logic       s3_valid,
    input logic [2:0] s3_op,
    input logic [3:0] s3_cls,
    input logic [1:0] s3_laddr,
    input logic [5:0] s3_idx,
    input logic [2:0] s3_kind,
    input logic       s3_evict_dirty,
    input logic [1:0] s3_evict_laddr,
    input logic [1:0] s3_wbb_idx,
    input logic       s3_copy,
    input logic [1:0] s3_copy_idx,
    input logic       wbb_wr_valid,
    input logic [1:0] wbb_wr_idx,
    input logic       wbcp_req_valid,
    input logic [4:0] wbcp_req_mshr,
    input logic [1:0] wbcp_req_wbb,
    input logic       wb_req_ready,
    input logic       wb_rd_en,
    input logic [1:0] wb_rd_idx,
    input logic       wb_rd_beat,
    input logic       wb_done_valid,
    input logic [1:0] wb_done_idx,
    input logic [1:0] wb_done_resp
);

  localparam int ENTRIES = 4;
  localparam int ENTRY_W = 2;
  // Four lines keep the state space small and still make same-line pairs
  localparam int LINE_ADDR_W = 2;

  logic         wbb_lk_hit;
  logic [  1:0] wbb_lk_idx;
  logic         wbb_lk_full;
  logic         wbb_free_valid;
  logic [  1:0] wbb_free_idx;
  logic [ 15:0] wbb_alloc_ok;
  logic         wbb_maint_ok;
  logic         wbcp_req_ready;
  logic         wbcp_valid;
  logic [  4:0] wbcp_mshr;
  logic [511:0] wbcp_data;
  logic         wb_req_valid;
  logic [  1:0] wb_req_idx;
  logic [  1:0] wb_req_laddr;
  logic         wb_rd_ready;
  logic [255:0] wb_rd_data;
  logic [ 31:0] wb_rd_strb;
  logic         wbb_bdone_valid;
  logic [  4:0] wbb_bdone_idx;
  logic [  1:0] wbb_bdone_resp;
  logic         wbb_freed;
  logic         wb_err_evt;
  logic [  1:0] wb_err_laddr;
  logic         wbb_idle;
  logic [  3:0] wbb_valid;
  logic [  3:0] wbb_unacked;
  logic         started = 1'b0;

  // Line data is left out, because the RAM stand-in returns free data
  logic [511:0] wbb_wr_data;
  logic [ 63:0] wbb_wr_strb;

  assign wbb_wr_data = '0;
  assign wbb_wr_strb = '0;

  // Reset first
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Two classes are enough to tell a class's own entries from the others
  always_comb assume (s3_cls[3:1] == '0);

  atc_wbb #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .LINE_ADDR_W(LINE_ADDR_W)
  ) u_wbb (
      .*
  );

  atc_wbb_prop #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .LINE_ADDR_W(LINE_ADDR_W)
  ) u_prop (
      .*
  );

  // Reachability: a same-line pair that waited in order and has retired, and
  // a copy that keeps its entry after the B
  always_ff @(posedge clk) begin
    if (rst_n) begin
      wp_cover_pair : cover (u_prop.release_pair);
      wp_cover_copy_hold : cover (wbcp_req_ready && u_prop.g_acked[wbcp_req_wbb]);
    end
  end

endmodule
