// Same-line order, issue, lookup, copies and release of the write-back
// buffer, against a ghost of every entry's age, line and progress

`include "atc_fv_defs.svh"

module atc_wbb_prop #(
    parameter int ENTRIES = 16,
    parameter int ENTRY_W = 4,
    parameter int LINE_ADDR_W = 39
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            4:0] cfg_wb_cap,
    input logic [            4:0] cfg_wb_maint,
    input logic                   iss_valid,
    input logic [            2:0] iss_op,
    input logic [LINE_ADDR_W-1:0] s2_lk_laddr,
    input logic                   s2_tag_hit,
    input logic                   wbb_lk_hit,
    input logic [    ENTRY_W-1:0] wbb_lk_idx,
    input logic                   wbb_lk_full,
    input logic                   wbb_free_valid,
    input logic [    ENTRY_W-1:0] wbb_free_idx,
    input logic [           15:0] wbb_alloc_ok,
    input logic                   wbb_maint_ok,
    input logic                   s3_valid,
    input logic [            2:0] s3_op,
    input logic [            3:0] s3_cls,
    input logic [LINE_ADDR_W-1:0] s3_laddr,
    input logic [            2:0] s3_kind,
    input logic                   s3_evict_dirty,
    input logic [LINE_ADDR_W-1:0] s3_evict_laddr,
    input logic [    ENTRY_W-1:0] s3_wbb_idx,
    input logic                   s3_copy,
    input logic [    ENTRY_W-1:0] s3_copy_idx,
    input logic                   wbb_wr_valid,
    input logic [    ENTRY_W-1:0] wbb_wr_idx,
    input logic                   wbcp_req_valid,
    input logic                   wbcp_req_ready,
    input logic [    ENTRY_W-1:0] wbcp_req_wbb,
    input logic                   wb_req_valid,
    input logic                   wb_req_ready,
    input logic [    ENTRY_W-1:0] wb_req_idx,
    input logic [LINE_ADDR_W-1:0] wb_req_laddr,
    input logic                   wb_rd_en,
    input logic                   wb_rd_ready,
    input logic                   wb_done_valid,
    input logic [    ENTRY_W-1:0] wb_done_idx,
    input logic [    ENTRIES-1:0] wbb_valid
);

  localparam logic [2:0] OP_READ = 3'd0;
  localparam logic [2:0] OP_WRITE = 3'd1;
  localparam logic [2:0] OP_MAINT = 3'd3;
  localparam logic [2:0] KIND_HIT = 3'd0;
  localparam logic [2:0] KIND_ALLOC = 3'd1;
  localparam logic [2:0] KIND_FULL_WRITE = 3'd3;
  localparam logic [2:0] KIND_BYPASS = 3'd4;
  localparam logic [2:0] KIND_OTHER = 3'd7;

  // Ghost entries
  logic [    ENTRIES-1:0] g_valid;
  logic [    ENTRIES-1:0] g_loaded;
  logic [    ENTRIES-1:0] g_issued;
  logic [    ENTRIES-1:0] g_acked;
  logic [    ENTRIES-1:0] g_copy;
  logic [    ENTRIES-1:0] g_victim;
  logic [    ENTRIES-1:0] g_maint;
  logic [    ENTRIES-1:0] g_waited;
  logic [LINE_ADDR_W-1:0] g_laddr       [ENTRIES];
  logic [            3:0] g_cls         [ENTRIES];
  // Bit j of g_older[i] is set when entry j was taken before entry i
  logic [    ENTRIES-1:0] g_older       [ENTRIES];

  // Lookups in S2 and S3, and the requests left waiting on the read port
  logic                   g_s2_valid;
  logic                   g_s2_lookup;
  logic [    ENTRIES-1:0] g_s3_match;
  logic                   copy_held;
  logic [    ENTRY_W-1:0] copy_held_wbb;
  logic                   copy_waiting;
  logic                   beat_waiting;

  logic                   alloc;
  logic                   alloc_victim;
  logic                   alloc_maint;
  logic [LINE_ADDR_W-1:0] alloc_laddr;
  logic                   copy_start;
  logic                   copy_take;
  logic                   copy_want;
  logic [    ENTRIES-1:0] blocked;
  logic [    ENTRIES-1:0] ready;
  logic [    ENTRIES-1:0] match;
  logic [    ENTRIES-1:0] newest;
  logic [    ENTRIES-1:0] s2_match;
  logic [    ENTRIES-1:0] may_release;
  logic [    ENTRIES-1:0] release_pick;
  logic                   release_pair;
  logic                   take;
  logic [            4:0] class_held;
  logic [            4:0] cls_held;
  logic [            4:0] maint_held;

  assign take = wb_req_valid && wb_req_ready;
  assign copy_take = wbcp_req_valid && wbcp_req_ready;
  assign copy_want = wbcp_req_valid && g_loaded[wbcp_req_wbb];

  // Entry taken in S3
  always_comb begin
    alloc_victim = s3_valid && s3_evict_dirty &&
        (s3_kind == KIND_ALLOC || s3_kind == KIND_FULL_WRITE || s3_kind == KIND_OTHER);
    alloc = alloc_victim;
    alloc_laddr = s3_evict_laddr;
    if (s3_valid && s3_kind == KIND_BYPASS && s3_op == OP_WRITE) begin
      alloc = 1'b1;
      alloc_laddr = s3_laddr;
    end
    alloc_maint = s3_op == OP_MAINT;
    copy_start = s3_valid && s3_copy &&
        (s3_kind == KIND_ALLOC || (s3_kind == KIND_BYPASS && s3_op == OP_READ));
  end

  // Entries behind an older one of their line, entries ready to go, lookup
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      blocked[i] = 1'b0;
      match[i]   = g_valid[i] && g_laddr[i] == s2_lk_laddr;
      for (int j = 0; j < ENTRIES; j++) begin
        if (g_valid[j] && !g_acked[j] && g_older[i][j] && g_laddr[j] == g_laddr[i]) begin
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

  // Release rule, one entry a cycle, lowest first
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      s2_match[i] = g_s2_valid && g_s2_lookup && !s2_tag_hit && match[i];
      may_release[i] = g_valid[i] && (g_acked[i] || (wb_done_valid && wb_done_idx == ENTRY_W'(i))) &&
          !g_copy[i] &&
          !(copy_start && s3_copy_idx == ENTRY_W'(i)) && !s2_match[i] &&
          !(g_s3_match[i] && s3_valid && s3_kind != KIND_HIT);
    end
    release_pick = may_release & ~(may_release - 1'b1);
    release_pair = |(release_pick & g_waited);
  end

  // Entries held by the class in S3, by all classes and by maintenance
  always_comb begin
    class_held = '0;
    cls_held   = '0;
    maint_held = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (g_valid[i] && g_maint[i]) maint_held = maint_held + 1'b1;
      if (g_valid[i] && !g_maint[i]) class_held = class_held + 1'b1;
      if (g_valid[i] && !g_maint[i] && g_cls[i] == s3_cls) cls_held = cls_held + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_valid <= '0;
      g_loaded <= '0;
      g_issued <= '0;
      g_acked <= '0;
      g_copy <= '0;
      g_waited <= '0;
      g_s2_valid <= 1'b0;
      g_s2_lookup <= 1'b0;
      g_s3_match <= '0;
      copy_held <= 1'b0;
      copy_waiting <= 1'b0;
      beat_waiting <= 1'b0;
    end else begin
      g_s2_valid <= iss_valid;
      g_s2_lookup <= iss_op == OP_READ || iss_op == OP_WRITE;
      g_s3_match <= s2_match;
      copy_held <= wbcp_req_valid && !wbcp_req_ready;
      copy_waiting <= copy_want && !wbcp_req_ready;
      beat_waiting <= wb_rd_en && !wb_rd_ready;
      g_waited <= g_waited | (g_valid & blocked);
      if (wbb_wr_valid) begin
        g_loaded[wbb_wr_idx] <= 1'b1;
      end
      if (take) begin
        g_issued[wb_req_idx] <= 1'b1;
      end
      if (wb_done_valid) begin
        g_acked[wb_done_idx] <= 1'b1;
      end
      if (copy_take) begin
        g_copy[wbcp_req_wbb] <= 1'b0;
      end
      if (copy_start) begin
        g_copy[s3_copy_idx] <= 1'b1;
      end
      g_valid <= (g_valid & ~release_pick) | (alloc ? ENTRIES'(1) << s3_wbb_idx : {ENTRIES{1'b0}});
      if (alloc) begin
        g_loaded[s3_wbb_idx] <= 1'b0;
        g_issued[s3_wbb_idx] <= 1'b0;
        g_acked[s3_wbb_idx]  <= 1'b0;
        g_waited[s3_wbb_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    copy_held_wbb <= wbcp_req_wbb;
    if (alloc) begin
      g_laddr[s3_wbb_idx]  <= alloc_laddr;
      g_cls[s3_wbb_idx]    <= s3_cls;
      g_victim[s3_wbb_idx] <= alloc_victim;
      g_maint[s3_wbb_idx]  <= alloc_maint;
      g_older[s3_wbb_idx]  <= g_valid;
      for (int i = 0; i < ENTRIES; i++) begin
        g_older[i][s3_wbb_idx] <= 1'b0;
      end
    end
  end

  // Neighbours
  `ATC_ASSUME(wp_alloc_free, !alloc || !g_valid[s3_wbb_idx])
  `ATC_ASSUME(wp_data_once, !wbb_wr_valid || (g_valid[wbb_wr_idx] && !g_loaded[wbb_wr_idx]))
  `ATC_ASSUME(
      wp_b_issued,
      !wb_done_valid || (g_valid[wb_done_idx] && g_issued[wb_done_idx] && !g_acked[wb_done_idx]))
  `ATC_ASSUME(
      wp_copy_whole,
      !copy_start || (g_valid[s3_copy_idx] && g_victim[s3_copy_idx] && !g_copy[s3_copy_idx]))
  `ATC_ASSUME(wp_copy_asked, !wbcp_req_valid || g_copy[wbcp_req_wbb])
  `ATC_ASSUME(wp_copy_held, !copy_held || (wbcp_req_valid && wbcp_req_wbb == copy_held_wbb))
  `ATC_ASSUME(wp_beat_held, !beat_waiting || wb_rd_en)

  // Issue in line order, oldest first, once
  `ATC_ASSERT(wp_line_order, !wb_req_valid || !blocked[wb_req_idx])
  `ATC_ASSERT(wp_issue_any, wb_req_valid == (|ready))
  `ATC_ASSERT(wp_issue_ready, !wb_req_valid || ready[wb_req_idx])
  `ATC_ASSERT(wp_oldest_first, !wb_req_valid || !(|(ready & g_older[wb_req_idx])))
  `ATC_ASSERT(wp_issue_line, !wb_req_valid || wb_req_laddr == g_laddr[wb_req_idx])

  // Free entry and lookup
  `ATC_ASSERT(wp_free, wbb_free_valid == !(&g_valid) && (!wbb_free_valid || !g_valid[wbb_free_idx]))
  `ATC_ASSERT(wp_lookup_hit, wbb_lk_hit == (|match))
  `ATC_ASSERT(wp_lookup_newest,
              !wbb_lk_hit || (newest[wbb_lk_idx] && wbb_lk_full == g_victim[wbb_lk_idx]))

  // Release only after the B, with no copy or tag-missing lookup left, and
  // exactly when the rule allows it
  `ATC_ASSERT(wp_release, wbb_valid == g_valid)

  // Copies read loaded entries, and the read port alternates under contention
  `ATC_ASSERT(wp_copy_loaded, !copy_take || g_loaded[wbcp_req_wbb])
  `ATC_ASSERT(wp_port_one, !(wbcp_req_ready && wb_rd_ready))
  `ATC_ASSERT(wp_port_beat, !wb_rd_ready || wb_rd_en)
  `ATC_ASSERT(wp_port_work, !(wb_rd_en || copy_want) || wb_rd_ready || wbcp_req_ready)
  `ATC_ASSERT(wp_copy_fair, !copy_waiting || wbcp_req_ready)
  `ATC_ASSERT(wp_beat_fair, !beat_waiting || wb_rd_ready)

  // Class caps and the maintenance partition
  `ATC_ASSERT(
      wp_class_ok,
      wbb_alloc_ok[s3_cls] == (!(&g_valid) && cls_held < cfg_wb_cap && {1'b0, class_held} + {1'b0, cfg_wb_maint} < ENTRIES))
  `ATC_ASSERT(wp_maint_ok, wbb_maint_ok == (!(&g_valid) && maint_held < cfg_wb_maint))

endmodule

`ifndef FORMAL
bind atc_wbb atc_wbb_prop #(
    .ENTRIES(ENTRIES),
    .ENTRY_W(ENTRY_W),
    .LINE_ADDR_W(LINE_ADDR_W)
) u_prop (.*);
`endif
