// Formal top of the write-back buffer at full size, lines drawn from four

`include "atc_fv_defs.svh"

module atc_wbb_fv (
    input logic         clk,
    input logic         rst_n,
    input logic [  4:0] cfg_wb_cap,
    input logic [ 38:0] s2_lk_laddr,
    input logic         s3_valid,
    input logic [  2:0] s3_op,
    input logic [  3:0] s3_cls,
    input logic [ 38:0] s3_laddr,
    input logic [  5:0] s3_idx,
    input logic [  2:0] s3_kind,
    input logic         s3_evict_dirty,
    input logic [ 38:0] s3_evict_laddr,
    input logic [  3:0] s3_wbb_idx,
    input logic         wbb_wr_valid,
    input logic [  3:0] wbb_wr_idx,
    input logic [511:0] wbb_wr_data,
    input logic [ 63:0] wbb_wr_strb,
    input logic         wb_req_ready,
    input logic         wb_rd_en,
    input logic [  3:0] wb_rd_idx,
    input logic         wb_rd_beat,
    input logic         wb_done_valid,
    input logic [  3:0] wb_done_idx,
    input logic [  1:0] wb_done_resp
);

  logic         wbb_lk_hit;
  logic [  3:0] wbb_lk_idx;
  logic         wbb_lk_full;
  logic         wbb_free_valid;
  logic [  3:0] wbb_free_idx;
  logic [ 15:0] wbb_alloc_ok;
  logic         wb_req_valid;
  logic [  3:0] wb_req_idx;
  logic [ 38:0] wb_req_laddr;
  logic [255:0] wb_rd_data;
  logic [ 31:0] wb_rd_strb;
  logic         wbb_bdone_valid;
  logic [  4:0] wbb_bdone_idx;
  logic [  1:0] wbb_bdone_resp;
  logic         wbb_freed;
  logic         wb_err_evt;
  logic [ 38:0] wb_err_laddr;
  logic         wbb_idle;
  logic [ 15:0] wbb_valid;
  logic         started = 1'b0;

  // Reset first
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Four lines keep the state space small and still make same-line pairs
  always_comb begin
    assume (s3_laddr[38:2] == '0);
    assume (s3_evict_laddr[38:2] == '0);
    assume (s2_lk_laddr[38:2] == '0);
  end

  atc_wbb u_wbb (.*);

  atc_wbb_prop u_prop (.*);

  // Reachability of a same-line pair waiting in order
  always_ff @(posedge clk) begin
    if (rst_n) begin
      wp_cover_pair: cover (wb_req_valid && (u_prop.blocked & u_prop.g_loaded) != '0);
    end
  end

endmodule
