// Bound checker for the write-back buffer, built on a shadow of its entries

module atc_wbb_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  4:0] cfg_wb_cap,
    input logic [  4:0] cfg_wb_maint,
    input logic         iss_valid,
    input logic [  2:0] iss_op,
    input logic [ 38:0] s2_lk_laddr,
    input logic         s2_tag_hit,
    input logic         wbb_lk_hit,
    input logic [  3:0] wbb_lk_idx,
    input logic         wbb_lk_full,
    input logic         wbb_free_valid,
    input logic [  3:0] wbb_free_idx,
    input logic [ 15:0] wbb_alloc_ok,
    input logic         wbb_maint_ok,
    input logic         s3_valid,
    input logic [  2:0] s3_op,
    input logic [  3:0] s3_cls,
    input logic [ 38:0] s3_laddr,
    input logic [  5:0] s3_idx,
    input logic [  2:0] s3_kind,
    input logic         s3_evict_dirty,
    input logic [ 38:0] s3_evict_laddr,
    input logic [  3:0] s3_wbb_idx,
    input logic         s3_copy,
    input logic [  3:0] s3_copy_idx,
    input logic         wbb_wr_valid,
    input logic [  3:0] wbb_wr_idx,
    input logic [511:0] wbb_wr_data,
    input logic         wbcp_req_valid,
    input logic         wbcp_req_ready,
    input logic [  4:0] wbcp_req_mshr,
    input logic [  3:0] wbcp_req_wbb,
    input logic         wbcp_valid,
    input logic [  4:0] wbcp_mshr,
    input logic [511:0] wbcp_data,
    input logic         wb_req_valid,
    input logic         wb_req_ready,
    input logic [  3:0] wb_req_idx,
    input logic [ 38:0] wb_req_laddr,
    input logic         wb_rd_en,
    input logic         wb_rd_ready,
    input logic         wb_done_valid,
    input logic [  3:0] wb_done_idx,
    input logic [  1:0] wb_done_resp,
    input logic         wbb_bdone_valid,
    input logic [  4:0] wbb_bdone_idx,
    input logic [  1:0] wbb_bdone_resp,
    input logic         wbb_freed,
    input logic         wb_err_evt,
    input logic [ 38:0] wb_err_laddr,
    input logic         wbb_idle,
    input logic [ 15:0] wbb_valid,
    input logic [ 15:0] wbb_unacked,
    input logic         release_any,
    input logic [  3:0] release_idx
);

  localparam int ENTRIES = 16;
  localparam logic [2:0] OP_READ = 3'd0;
  localparam logic [2:0] OP_WRITE = 3'd1;
  localparam logic [2:0] OP_MAINT = 3'd3;
  localparam logic [2:0] KIND_HIT = 3'd0;
  localparam logic [2:0] KIND_ALLOC = 3'd1;
  localparam logic [2:0] KIND_FULL_WRITE = 3'd3;
  localparam logic [2:0] KIND_BYPASS = 3'd4;
  localparam logic [2:0] KIND_OTHER = 3'd7;

  // Shadow entries
  logic [ENTRIES-1:0] sh_valid;
  logic [ENTRIES-1:0] sh_loaded;
  logic [ENTRIES-1:0] sh_issued;
  logic [ENTRIES-1:0] sh_acked;
  logic [ENTRIES-1:0] sh_copy;
  logic [ENTRIES-1:0] sh_victim;
  logic [ENTRIES-1:0] sh_maint;
  logic [ENTRIES-1:0] sh_new;
  logic [38:0] sh_laddr[ENTRIES];
  logic [511:0] sh_data[ENTRIES];
  logic [3:0] sh_cls[ENTRIES];
  logic [4:0] sh_trk[ENTRIES];
  longint unsigned sh_seq[ENTRIES];
  longint unsigned seq_count;

  // Lookups in S2 and S3
  logic s2_valid;
  logic s2_lookup;
  logic [ENTRIES-1:0] s3_miss_match;

  // Copy read in flight
  logic copy_out;
  logic [4:0] copy_out_mshr;
  logic [511:0] copy_out_data;

  logic alloc_victim;
  logic alloc_bypass;
  logic alloc;
  logic alloc_maint;
  logic [38:0] alloc_laddr;
  logic copy_start;

  assign alloc_victim = s3_valid && s3_evict_dirty &&
      (s3_kind == KIND_ALLOC || s3_kind == KIND_FULL_WRITE || s3_kind == KIND_OTHER);
  assign alloc_bypass = s3_valid && s3_kind == KIND_BYPASS && s3_op == OP_WRITE;
  assign alloc = alloc_victim || alloc_bypass;
  assign alloc_maint = s3_op == OP_MAINT;
  assign alloc_laddr = alloc_bypass ? s3_laddr : s3_evict_laddr;
  assign copy_start = s3_valid && s3_copy &&
      (s3_kind == KIND_ALLOC || (s3_kind == KIND_BYPASS && s3_op == OP_READ));

  // Derived views of the shadow
  logic [ENTRIES-1:0] blocked;
  logic [ENTRIES-1:0] issuable;
  logic [ENTRIES-1:0] s2_miss_match;
  logic [ENTRIES-1:0] may_release;
  logic older_issuable;
  logic lk_hit;
  logic [3:0] lk_newest;
  logic free_any;
  logic [3:0] free_lowest;
  logic [4:0] held[16];
  int class_held;
  int maint_held;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      blocked[i] = 1'b0;
      for (int j = 0; j < ENTRIES; j++) begin
        if (j != i && sh_valid[j] && !sh_acked[j] && sh_laddr[j] == sh_laddr[i] &&
            sh_seq[j] < sh_seq[i]) begin
          blocked[i] = 1'b1;
        end
      end
      issuable[i] = sh_valid[i] && sh_loaded[i] && !sh_issued[i] && !blocked[i];
    end

    // An entry taken in the previous cycle may be skipped for one cycle
    older_issuable = 1'b0;
    for (int j = 0; j < ENTRIES; j++) begin
      if (issuable[j] && !sh_new[j] && sh_seq[j] < sh_seq[wb_req_idx]) begin
        older_issuable = 1'b1;
      end
    end

    lk_hit = 1'b0;
    lk_newest = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (sh_valid[i] && sh_laddr[i] == s2_lk_laddr) begin
        if (!lk_hit || sh_seq[i] > sh_seq[lk_newest]) begin
          lk_newest = i[3:0];
        end
        lk_hit = 1'b1;
      end
    end

    // An entry stays while a copy or a lookup that missed in the tags needs it
    for (int i = 0; i < ENTRIES; i++) begin
      s2_miss_match[i] = s2_valid && s2_lookup && !s2_tag_hit && sh_valid[i] &&
          sh_laddr[i] == s2_lk_laddr;
      may_release[i] = sh_valid[i] && (sh_acked[i] || (wb_done_valid && wb_done_idx == i[3:0])) &&
          !sh_copy[i] &&
          !(copy_start && s3_copy_idx == i[3:0]) && !s2_miss_match[i] &&
          !(s3_miss_match[i] && s3_valid && s3_kind != KIND_HIT);
    end

    free_any = 1'b0;
    free_lowest = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!sh_valid[i]) begin
        free_any = 1'b1;
        free_lowest = i[3:0];
      end
    end

    class_held = 0;
    maint_held = 0;
    for (int c = 0; c < 16; c++) held[c] = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (sh_valid[i] && sh_maint[i]) maint_held++;
      if (sh_valid[i] && !sh_maint[i]) begin
        class_held++;
        held[sh_cls[i]] = held[sh_cls[i]] + 1'b1;
      end
    end
  end

  // Shadow update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sh_valid <= '0;
      sh_loaded <= '0;
      sh_issued <= '0;
      sh_acked <= '0;
      sh_copy <= '0;
      sh_new <= '0;
      seq_count <= 0;
      s2_valid <= 1'b0;
      s2_lookup <= 1'b0;
      s3_miss_match <= '0;
      copy_out <= 1'b0;
    end else begin
      sh_new <= '0;
      s2_valid <= iss_valid;
      s2_lookup <= iss_op == OP_READ || iss_op == OP_WRITE;
      s3_miss_match <= s2_miss_match;
      copy_out <= wbcp_req_valid && wbcp_req_ready;
      copy_out_mshr <= wbcp_req_mshr;
      copy_out_data <= sh_data[wbcp_req_wbb];
      if (wb_req_valid && wb_req_ready) begin
        sh_issued[wb_req_idx] <= 1'b1;
      end
      if (wb_done_valid) begin
        sh_acked[wb_done_idx] <= 1'b1;
      end
      if (wbcp_req_valid && wbcp_req_ready) begin
        sh_copy[wbcp_req_wbb] <= 1'b0;
      end
      if (copy_start) begin
        sh_copy[s3_copy_idx] <= 1'b1;
      end
      if (release_any) begin
        sh_valid[release_idx] <= 1'b0;
      end
      if (alloc) begin
        sh_valid[s3_wbb_idx] <= 1'b1;
        sh_loaded[s3_wbb_idx] <= 1'b0;
        sh_issued[s3_wbb_idx] <= 1'b0;
        sh_acked[s3_wbb_idx] <= 1'b0;
        sh_new[s3_wbb_idx] <= 1'b1;
        sh_victim[s3_wbb_idx] <= alloc_victim;
        sh_maint[s3_wbb_idx] <= alloc_maint;
        sh_laddr[s3_wbb_idx] <= alloc_laddr;
        sh_cls[s3_wbb_idx] <= s3_cls;
        sh_trk[s3_wbb_idx] <= s3_idx[4:0];
        sh_seq[s3_wbb_idx] <= seq_count;
        seq_count <= seq_count + 1;
      end
      if (wbb_wr_valid) begin
        sh_loaded[wbb_wr_idx] <= 1'b1;
        sh_data[wbb_wr_idx]   <= wbb_wr_data;
      end
    end
  end

  // Allocation and data
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !sh_valid[s3_wbb_idx]);
  a_data_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_wr_valid |-> sh_valid[wbb_wr_idx] && !sh_loaded[wbb_wr_idx]);

  // Class caps and the maintenance partition at allocation. A lowered limit
  // leaves counts above it, so only new entries are checked.
  a_alloc_class_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && !alloc_maint |-> held[s3_cls] < cfg_wb_cap && class_held + cfg_wb_maint < ENTRIES);
  a_alloc_maint_partition :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && alloc_maint |-> maint_held < cfg_wb_maint);

  // Downstream issue
  a_issue_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_req_valid |-> sh_valid[wb_req_idx] && sh_loaded[wb_req_idx] && !sh_issued[wb_req_idx]);
  a_issue_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) wb_req_valid |-> !blocked[wb_req_idx]);
  a_issue_laddr :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_req_valid |-> wb_req_laddr == sh_laddr[wb_req_idx]);
  a_issue_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) wb_req_valid |-> !older_issuable);
  a_issue_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|issuable) && !(wb_req_valid && wb_req_ready) |=> wb_req_valid);

  // Copies into MSHRs
  a_copy_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_start |-> sh_valid[s3_copy_idx] && sh_victim[s3_copy_idx] && !sh_copy[s3_copy_idx]);
  a_copy_req_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbcp_req_valid |-> sh_valid[wbcp_req_wbb] && sh_copy[wbcp_req_wbb]);
  a_copy_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbcp_req_valid && wbcp_req_ready |-> sh_loaded[wbcp_req_wbb]);
  a_copy_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbcp_valid == copy_out &&
      (copy_out -> wbcp_mshr == copy_out_mshr && wbcp_data == copy_out_data));

  // Read port, one grant a cycle and a waiting side served next
  a_port_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(wbcp_req_ready && wb_rd_ready));
  a_port_beat_granted :
  assert property (@(posedge clk) disable iff (!rst_n) wb_rd_ready |-> wb_rd_en);
  a_port_copy_fair :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbcp_req_valid && sh_loaded[wbcp_req_wbb] && !wbcp_req_ready |=> wbcp_req_ready);
  a_port_beat_fair :
  assert property (@(posedge clk) disable iff (!rst_n) wb_rd_en && !wb_rd_ready |=> wb_rd_ready);
  a_port_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_rd_en || (wbcp_req_valid && sh_loaded[wbcp_req_wbb]) |-> wb_rd_ready || wbcp_req_ready);

  // B and release
  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_done_valid |-> sh_valid[wb_done_idx] && sh_issued[wb_done_idx] && !sh_acked[wb_done_idx]);
  a_release_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) release_any |-> may_release[release_idx]);
  a_release_progress :
  assert property (@(posedge clk) disable iff (!rst_n) (|may_release) |-> release_any);
  // A release in the first cycle of a reset is not reported, because the
  // reset clears the flag
  a_release_reported :
  assert property (@(posedge clk) disable iff (!rst_n) wbb_freed == $past(
      rst_n && release_any
  ) && wbb_valid == sh_valid && wbb_unacked == (sh_valid & ~sh_acked));
  a_bdone :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_bdone_valid == (wb_done_valid && !sh_victim[wb_done_idx]));
  a_bdone_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_bdone_valid |-> wbb_bdone_idx == sh_trk[wb_done_idx] && wbb_bdone_resp == wb_done_resp);
  a_err_evt :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_err_evt == (wb_done_valid && sh_victim[wb_done_idx] && wb_done_resp != 2'b00));
  a_err_laddr :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_err_evt |-> wb_err_laddr == sh_laddr[wb_done_idx]);

  // Lookup, free entry and limits
  a_lk_hit :
  assert property (@(posedge clk) disable iff (!rst_n) wbb_lk_hit == lk_hit);
  a_lk_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_hit |-> wbb_lk_idx == lk_newest && wbb_lk_full == sh_victim[lk_newest]);
  a_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_free_valid == free_any && (free_any -> wbb_free_idx == free_lowest));
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wbb_idle == !(|sh_valid));
  a_maint_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_maint_ok == (free_any && maint_held < cfg_wb_maint));

  for (genvar c = 0; c < 16; c++) begin : g_class
    a_alloc_ok :
    assert property (@(posedge clk) disable iff (!rst_n)
        wbb_alloc_ok[c] == (free_any && held[c] < cfg_wb_cap &&
        class_held + cfg_wb_maint < ENTRIES));
  end

endmodule

bind atc_wbb atc_wbb_chk u_chk (.*);
