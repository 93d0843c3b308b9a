// Assertions on the MSHR file, bound into every atc_mshr instance

module atc_mshr_chk (
    input logic clk,
    input logic rst_n,

    input logic [95:0] cfg_mshr_reserve,
    input logic [95:0] cfg_mshr_max,
    input logic [15:0] mshr_alloc_ok,
    input logic        mshr_free_valid,

    input logic        s3_valid,
    input logic [ 2:0] s3_kind,
    input logic [38:0] s3_laddr,
    input logic [ 3:0] s3_cls,
    input logic [ 4:0] s3_mshr,
    input logic [ 2:0] s3_op,
    input logic        s3_copy,
    input logic        s3_alloc,
    input logic        s3_merge,
    input logic        s3_install,
    input logic [ 4:0] install_idx,

    input logic [15:0] inst_req,
    input logic [79:0] inst_req_idx,
    input logic        inst_grant_valid,
    input logic [ 4:0] inst_grant_idx,

    input logic       fill_req_valid,
    input logic       fill_req_ready,
    input logic [4:0] fill_req_idx,
    input logic       fill_valid,
    input logic [4:0] fill_idx,
    input logic       fill_beat,

    input logic       wbcp_req_valid,
    input logic       wbcp_req_ready,
    input logic [4:0] wbcp_req_mshr,
    input logic [3:0] wbcp_req_wbb,
    input logic       wbcp_valid,
    input logic [4:0] wbcp_mshr,

    input logic [31:0] mshr_done,
    input logic        copy_done_valid,
    input logic [ 4:0] copy_done_idx,

    input logic [  31:0] entry_valid,
    input logic [  31:0] entry_cam,
    input logic [  31:0] entry_bypass,
    input logic [  31:0] entry_from_buffer,
    input logic [ 127:0] entry_buffer_idx,
    input logic [1247:0] entry_laddr,
    input logic [ 127:0] entry_cls,
    input logic [  31:0] entry_fill_requested,
    input logic [  63:0] entry_beats,
    input logic [  31:0] entry_granted,
    input logic [ 223:0] entry_waiters,
    input logic [  31:0] entry_free,
    input logic [  95:0] class_cnt_reg,
    input logic [   5:0] free_cnt_reg,

    input logic         victim_uncorr_evt,
    input logic [ 38:0] victim_uncorr_laddr,
    input logic         wb_err_evt,
    input logic [ 38:0] wb_err_laddr,
    input logic [  7:0] poison_valid_reg,
    input logic [311:0] poison_laddr_reg
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WAIT_W = RD_TRK_W + 1;
  localparam CNT_W = MSHR_W + 1;
  localparam QUOTA_W = 6;

  // Derived views
  logic                     cam_duplicate;
  logic [        MSHRS-1:0] offered;
  logic [CLASSES*CNT_W-1:0] class_population;

  always_comb begin
    cam_duplicate = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = i + 1; j < MSHRS; j++) begin
        if (entry_cam[i] && entry_cam[j] &&
            entry_laddr[i*LADDR_W+:LADDR_W] == entry_laddr[j*LADDR_W+:LADDR_W]) begin
          cam_duplicate = 1'b1;
        end
      end
    end
  end

  always_comb begin
    offered = '0;
    for (int c = 0; c < CLASSES; c++) begin
      if (inst_req[c]) begin
        offered[inst_req_idx[c*MSHR_W+:MSHR_W]] = 1'b1;
      end
    end
  end

  always_comb begin
    class_population = '0;
    for (int i = 0; i < MSHRS; i++) begin
      if (entry_valid[i]) begin
        class_population[entry_cls[i*CLS_W+:CLS_W]*CNT_W+:CNT_W] += 1'b1;
      end
    end
  end

  // Quotas as the registered quota check saw them
  logic [CLASSES*QUOTA_W-1:0] reserve_seen;
  logic [CLASSES*QUOTA_W-1:0] max_seen;
  logic [        CLASSES-1:0] quota_expected;

  always_ff @(posedge clk) begin
    reserve_seen <= cfg_mshr_reserve;
    max_seen <= cfg_mshr_max;
  end

  always_comb begin
    int need;
    need = 0;
    for (int c = 0; c < CLASSES; c++) begin
      if (int'(reserve_seen[c*QUOTA_W+:QUOTA_W]) > int'(class_cnt_reg[c*CNT_W+:CNT_W])) begin
        need += int'(reserve_seen[c*QUOTA_W+:QUOTA_W]) - int'(class_cnt_reg[c*CNT_W+:CNT_W]);
      end
    end
    for (int c = 0; c < CLASSES; c++) begin
      quota_expected[c] = (class_cnt_reg[c*CNT_W+:CNT_W] < max_seen[c*QUOTA_W+:QUOTA_W]) &&
          ((class_cnt_reg[c*CNT_W+:CNT_W] < reserve_seen[c*QUOTA_W+:QUOTA_W]) ||
           (int'(free_cnt_reg) > need));
    end
  end

  // Quota answer and counts
  a_alloc_ok_exact :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_alloc_ok == quota_expected);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_cnt_reg) == MSHRS - $countones(
      entry_valid
  ));

  a_install_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid |-> (s3_op == OP_INSTALL) == (s3_kind == KIND_INSTALL));

  // Poison table
  // The table marks a fetching MSHR only when it allocates or merges, so a
  // line must never be reported poisoned while such an MSHR holds it. An MSHR
  // that copies from the write-back buffer checks the table again when its
  // copy arrives, and its line's report may come after the allocation.
  function automatic bit line_pending(logic [LADDR_W-1:0] laddr);
    for (int i = 0; i < MSHRS; i++) begin
      if (entry_cam[i] && !entry_from_buffer[i] && entry_laddr[i*LADDR_W+:LADDR_W] == laddr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic poison_duplicate;

  always_comb begin
    poison_duplicate = 1'b0;
    for (int i = 0; i < 8; i++) begin
      for (int j = i + 1; j < 8; j++) begin
        if (poison_valid_reg[i] && poison_valid_reg[j] &&
            poison_laddr_reg[i*LADDR_W+:LADDR_W] == poison_laddr_reg[j*LADDR_W+:LADDR_W]) begin
          poison_duplicate = 1'b1;
        end
      end
    end
  end

  a_poison_victim_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) victim_uncorr_evt |-> !line_pending(
      victim_uncorr_laddr
  ));

  a_poison_wb_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) wb_err_evt |-> !line_pending(wb_err_laddr));

  a_poison_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !poison_duplicate);

  // Allocation and merges
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) s3_alloc |-> !entry_valid[s3_mshr]);

  a_alloc_under_quota :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_alloc |-> mshr_free_valid && mshr_alloc_ok[s3_cls]);

  a_alloc_below_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_alloc |-> class_cnt_reg[s3_cls*CNT_W+:CNT_W] < max_seen[s3_cls*QUOTA_W+:QUOTA_W]);

  a_merge_in_cam :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_merge |-> entry_cam[s3_mshr] && entry_laddr[s3_mshr*LADDR_W+:LADDR_W] == s3_laddr);

  a_no_write_into_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_merge && s3_op == OP_WRITE |-> !entry_bypass[s3_mshr]);

  a_cam_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !cam_duplicate);

  a_waiters_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s3_alloc || s3_merge) && s3_op == OP_READ
      |-> entry_waiters[s3_mshr*WAIT_W+:WAIT_W] < RD_TRK);

  a_class_count :
  assert property (@(posedge clk) disable iff (!rst_n) class_cnt_reg == class_population);

  // Fill requests and beats
  a_fill_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_req_valid && !fill_req_ready |=> fill_req_valid && $stable(
      fill_req_idx
  ));

  a_fill_req_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_req_valid |-> entry_valid[fill_req_idx] && !entry_fill_requested[fill_req_idx]);

  a_fill_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> entry_valid[fill_idx] && entry_fill_requested[fill_idx] &&
      !entry_from_buffer[fill_idx] && !entry_beats[fill_idx*FILL_BEATS+fill_beat]);

  a_fill_req_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_req_valid |-> !entry_from_buffer[fill_req_idx]);

  // Buffer copies
  a_copy_alloc_source :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid && s3_copy |-> s3_alloc);

  a_copy_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbcp_req_valid && !wbcp_req_ready |=> wbcp_req_valid && $stable(
      {wbcp_req_mshr, wbcp_req_wbb}
  ));

  a_copy_req_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbcp_req_valid |-> entry_valid[wbcp_req_mshr] && entry_from_buffer[wbcp_req_mshr] &&
      !entry_fill_requested[wbcp_req_mshr] &&
      wbcp_req_wbb == entry_buffer_idx[wbcp_req_mshr*WBB_W+:WBB_W]);

  a_copy_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbcp_valid |-> entry_valid[wbcp_mshr] && entry_from_buffer[wbcp_mshr] &&
      entry_fill_requested[wbcp_mshr] && entry_beats[wbcp_mshr*FILL_BEATS+:FILL_BEATS] == '0);

  a_copy_data_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbcp_req_valid && wbcp_req_ready |=> wbcp_valid && wbcp_mshr == $past(
      wbcp_req_mshr
  ));

  // Installs
  a_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      inst_grant_valid |-> offered[inst_grant_idx]);

  a_offer_not_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (offered & entry_granted) == '0);

  a_no_reoffer :
  assert property (@(posedge clk) disable iff (!rst_n) inst_grant_valid |=> !offered[$past(
      inst_grant_idx
  )]);

  a_install_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_install |-> entry_cam[install_idx] && entry_granted[install_idx] &&
      entry_beats[install_idx*FILL_BEATS+:FILL_BEATS] == {FILL_BEATS{1'b1}});

  // Copies and retirement
  a_copy_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_done_valid |-> mshr_done[copy_done_idx] &&
      entry_waiters[copy_done_idx*WAIT_W+:WAIT_W] != '0);

  for (genvar m = 0; m < MSHRS; m++) begin : g_retire
    a_retire_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_free[m] |-> (s3_install && install_idx == m) ||
        (copy_done_valid && copy_done_idx == m));
  end

endmodule

bind atc_mshr atc_mshr_chk u_chk (.*);
