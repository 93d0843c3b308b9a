// Same-line order, issue and lookup of the write-back buffer, against a
// ghost of every entry's age, line and progress

`include "atc_fv_defs.svh"

module atc_wbb_prop (
    input logic        clk,
    input logic        rst_n,
    input logic [38:0] s2_lk_laddr,
    input logic        wbb_lk_hit,
    input logic [ 3:0] wbb_lk_idx,
    input logic        wbb_free_valid,
    input logic [ 3:0] wbb_free_idx,
    input logic        s3_valid,
    input logic [ 2:0] s3_op,
    input logic [38:0] s3_laddr,
    input logic [ 2:0] s3_kind,
    input logic        s3_evict_dirty,
    input logic [38:0] s3_evict_laddr,
    input logic [ 3:0] s3_wbb_idx,
    input logic        wbb_wr_valid,
    input logic [ 3:0] wbb_wr_idx,
    input logic        wb_req_valid,
    input logic        wb_req_ready,
    input logic [ 3:0] wb_req_idx,
    input logic [38:0] wb_req_laddr,
    input logic        wb_done_valid,
    input logic [ 3:0] wb_done_idx
);

  localparam int ENTRIES = 16;
  localparam logic [2:0] OP_WRITE = 3'd1;
  localparam logic [2:0] KIND_ALLOC = 3'd1;
  localparam logic [2:0] KIND_FULL_WRITE = 3'd3;
  localparam logic [2:0] KIND_BYPASS = 3'd4;
  localparam logic [2:0] KIND_OTHER = 3'd7;

  // Ghost entries
  logic [ENTRIES-1:0] g_valid;
  logic [ENTRIES-1:0] g_loaded;
  logic [ENTRIES-1:0] g_issued;
  logic [       38:0] g_laddr  [ENTRIES];
  // Bit j of g_older[i] is set when entry j was taken before entry i
  logic [ENTRIES-1:0] g_older  [ENTRIES];

  logic               alloc;
  logic [       38:0] alloc_laddr;
  logic [ENTRIES-1:0] blocked;
  logic [ENTRIES-1:0] ready;
  logic [ENTRIES-1:0] match;
  logic [ENTRIES-1:0] newest;
  logic               take;

  assign take = wb_req_valid && wb_req_ready;

  // Entry taken in S3
  always_comb begin
    alloc = s3_valid && s3_evict_dirty &&
        (s3_kind == KIND_ALLOC || s3_kind == KIND_FULL_WRITE || s3_kind == KIND_OTHER);
    alloc_laddr = s3_evict_laddr;
    if (s3_valid && s3_kind == KIND_BYPASS && s3_op == OP_WRITE) begin
      alloc = 1'b1;
      alloc_laddr = s3_laddr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_valid  <= '0;
      g_loaded <= '0;
      g_issued <= '0;
    end else begin
      if (wbb_wr_valid) begin
        g_loaded[wbb_wr_idx] <= 1'b1;
      end
      if (take) begin
        g_issued[wb_req_idx] <= 1'b1;
      end
      if (wb_done_valid) begin
        g_valid[wb_done_idx] <= 1'b0;
      end
      if (alloc) begin
        g_valid[s3_wbb_idx]  <= 1'b1;
        g_loaded[s3_wbb_idx] <= 1'b0;
        g_issued[s3_wbb_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      g_laddr[s3_wbb_idx] <= alloc_laddr;
      g_older[s3_wbb_idx] <= g_valid;
      for (int i = 0; i < ENTRIES; i++) begin
        g_older[i][s3_wbb_idx] <= 1'b0;
      end
    end
  end

  // Entries behind an older one of their line, entries ready to go, lookup
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      blocked[i] = 1'b0;
      match[i]   = g_valid[i] && g_laddr[i] == s2_lk_laddr;
      for (int j = 0; j < ENTRIES; j++) begin
        if (g_valid[j] && g_older[i][j] && g_laddr[j] == g_laddr[i]) begin
          blocked[i] = 1'b1;
        end
      end
      ready[i] = g_valid[i] && g_loaded[i] && !g_issued[i] && !blocked[i];
    end
    for (int i = 0; i < ENTRIES; i++) begin
      newest[i] = match[i];
      for (int j = 0; j < ENTRIES; j++) begin
        if (match[j] && g_older[j][i]) begin
          newest[i] = 1'b0;
        end
      end
    end
  end

  // Neighbours
  `ATC_ASSUME(wp_alloc_free, !alloc || !g_valid[s3_wbb_idx])
  `ATC_ASSUME(wp_data_once, !wbb_wr_valid || (g_valid[wbb_wr_idx] && !g_loaded[wbb_wr_idx]))
  `ATC_ASSUME(wp_b_issued, !wb_done_valid || (g_valid[wb_done_idx] && g_issued[wb_done_idx]))

  // Issue in line order, oldest first, once
  `ATC_ASSERT(wp_line_order, !wb_req_valid || !blocked[wb_req_idx])
  `ATC_ASSERT(wp_issue_any, wb_req_valid == (|ready))
  `ATC_ASSERT(wp_issue_ready, !wb_req_valid || ready[wb_req_idx])
  `ATC_ASSERT(wp_oldest_first, !wb_req_valid || !(|(ready & g_older[wb_req_idx])))
  `ATC_ASSERT(wp_issue_line, !wb_req_valid || wb_req_laddr == g_laddr[wb_req_idx])

  // Free entry and lookup
  `ATC_ASSERT(wp_free, wbb_free_valid == !(&g_valid) && (!wbb_free_valid || !g_valid[wbb_free_idx]))
  `ATC_ASSERT(wp_lookup_hit, wbb_lk_hit == (|match))
  `ATC_ASSERT(wp_lookup_newest, !wbb_lk_hit || newest[wbb_lk_idx])

endmodule

`ifndef FORMAL
bind atc_wbb atc_wbb_prop u_prop (.*);
`endif
