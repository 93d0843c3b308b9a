// Assertions on the tag pipeline and its S3 bus

module atc_tagpipe_chk #(
    parameter SET_W = 10
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              2:0] cfg_policy,
    input logic                     iss_valid,
    input logic                     s2_valid_reg,
    input logic [              2:0] s2_op_reg,
    input logic                     wdb_rd_en,
    input logic                     pipe_idle,
    input logic                     mshr_free_valid,
    input logic [              4:0] mshr_free_idx,
    input logic [             15:0] mshr_alloc_ok,
    input logic                     wbb_free_valid,
    input logic [              3:0] wbb_free_idx,
    input logic [             15:0] wbb_alloc_ok,
    input logic                     wbb_maint_ok,
    input logic                     s3_valid,
    input logic [              2:0] s3_op,
    input logic [              3:0] s3_cls,
    input logic [             38:0] s3_laddr,
    input logic [              5:0] s3_idx,
    input logic                     s3_full,
    input logic [              2:0] s3_kind,
    input logic [              3:0] s3_way,
    input logic [              4:0] s3_mshr,
    input logic                     s3_evict,
    input logic                     s3_evict_dirty,
    input logic [             38:0] s3_evict_laddr,
    input logic [              3:0] s3_wbb_idx,
    input logic                     s3_draw,
    input logic                     s3_park,
    input logic [              2:0] s3_park_reason,
    input logic [              4:0] s3_park_arg,
    input logic [              7:0] s3_park_line,
    input logic                     s3_park_mshr,
    input logic                     s3_park_wbb,
    input logic                     s3_replay,
    input logic [              2:0] s3_rpq_idx,
    input logic                     s3_copy,
    input logic [              3:0] s3_copy_idx,
    input logic [             15:0] hit_ways,
    input logic [             15:0] pend_c,
    input logic [             15:0] s3_mask_reg,
    input logic [             15:0] victim,
    input logic [             15:0] elig_ways,
    input logic [             15:0] valid_ways,
    input logic [             15:0] dirty_ways,
    input logic                     rpq_free_valid,
    input logic                     rpq_limit_room,
    input logic [             15:0] rpq_cls_room,
    input logic                     rpq_mshr_block,
    input logic                     rpq_wbb_block,
    input logic                     tag_wr_en,
    input logic [16*(41-SET_W)-1:0] row_new,
    input logic                     state_wr_en,
    input logic [             63:0] state_row,
    input logic [             63:0] repl_row,
    input logic                     pdp_age
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  function automatic logic ranks_distinct(input logic [63:0] row);
    logic [15:0] seen;
    seen = '0;
    for (int w = 0; w < WAYS; w++) begin
      seen[row[w*STATE_W+:STATE_W]] = 1'b1;
    end
    return &seen;
  endfunction

  function automatic logic rrpv_only(input logic [63:0] row);
    logic upper;
    upper = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      upper = upper | (|row[w*STATE_W+2+:2]);
    end
    return !upper;
  endfunction

  // Lowest eligible way among those with the largest RRPV
  function automatic logic rrip_oldest(input logic [63:0] row, input logic [15:0] elig,
                                       input logic [3:0] way);
    logic [1:0] top;
    int first;
    top   = '0;
    first = -1;
    for (int w = 0; w < WAYS; w++) begin
      if (elig[w] && row[w*STATE_W+:2] > top) top = row[w*STATE_W+:2];
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (elig[w] && row[w*STATE_W+:2] == top) first = w;
    end
    return first == int'(way);
  endfunction

  function automatic logic all_protected(input logic [63:0] row, input logic [15:0] elig,
                                         input logic aged);
    logic ok;
    ok = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (elig[w] && row[w*STATE_W+:STATE_W] <= {3'd0, aged}) ok = 1'b0;
    end
    return ok;
  endfunction

  localparam int TAG_W = 39 - SET_W;
  localparam int ENTRY_W = TAG_W + 2;

  // No two valid ways of a row hold one tag
  function automatic logic tags_unique(input logic [16*ENTRY_W-1:0] row);
    for (int i = 0; i < WAYS; i++) begin
      for (int j = i + 1; j < WAYS; j++) begin
        if (row[i*ENTRY_W+TAG_W+1] && row[j*ENTRY_W+TAG_W+1] &&
            row[i*ENTRY_W+:TAG_W] == row[j*ENTRY_W+:TAG_W]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  logic lookup;
  logic maint;
  logic completed;
  logic takes_mshr;
  logic takes_wbb;
  logic victim_kind;
  logic policy_rrip;
  logic policy_brrip_draws;
  logic limit_park;

  assign lookup = s3_valid && (s3_op == OP_READ || s3_op == OP_WRITE);
  assign takes_mshr = s3_valid &&
      (s3_kind == KIND_ALLOC || (s3_kind == KIND_BYPASS && s3_op == OP_READ));
  assign takes_wbb = s3_valid && (s3_evict_dirty || (s3_kind == KIND_BYPASS && s3_op == OP_WRITE));
  assign limit_park = s3_park_reason == PARK_MSHR || s3_park_reason == PARK_WBB_CAP;
  assign victim_kind = s3_valid && (s3_kind == KIND_ALLOC || s3_kind == KIND_FULL_WRITE);
  assign completed = lookup && s3_kind != KIND_RETURN;
  assign maint = s3_valid && s3_op == OP_MAINT && s3_kind == KIND_OTHER;
  assign policy_rrip = cfg_policy == POLICY_SRRIP || cfg_policy == POLICY_BRRIP ||
      cfg_policy == POLICY_DRRIP;
  assign policy_brrip_draws = cfg_policy == POLICY_BRRIP || cfg_policy == POLICY_DRRIP;

  // Pipeline timing
  a_s3_follows_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) |-> s3_valid == $past(
      iss_valid, 2
  ));

  a_pipe_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_idle == !(iss_valid || s2_valid_reg || s3_valid));

  a_wdb_read_for_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdb_rd_en |-> s2_valid_reg && s2_op_reg == OP_WRITE);

  // Quiet bus between operations
  a_s3_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s3_valid |-> {s3_op, s3_cls, s3_laddr, s3_idx, s3_full, s3_kind, s3_way, s3_mshr,
                     s3_evict, s3_evict_dirty, s3_evict_laddr, s3_wbb_idx, s3_draw, s3_park,
                     s3_park_reason, s3_park_arg, s3_park_line, s3_park_mshr, s3_park_wbb,
                     s3_replay, s3_rpq_idx, s3_copy, s3_copy_idx} == '0);

  a_s3_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s3_valid, s3_draw, pipe_idle, tag_wr_en, state_wr_en}
  ));

  a_s3_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> !$isunknown(
      {s3_kind, s3_way, s3_mshr, s3_evict, s3_evict_dirty, s3_evict_laddr, s3_wbb_idx}
  ));

  // Kind against operation
  a_install_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid |-> (s3_op == OP_INSTALL) == (s3_kind == KIND_INSTALL));

  a_other_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && (s3_op == OP_INIT || s3_op == OP_STATE) |-> s3_kind == KIND_OTHER);

  a_maint_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_op == OP_MAINT |-> s3_kind == KIND_OTHER || s3_kind == KIND_RETURN);

  a_state_row_keeps_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_op == OP_STATE |-> !tag_wr_en && state_wr_en);

  a_lookup_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup |-> s3_kind != KIND_INSTALL && s3_kind != KIND_OTHER);

  a_full_write_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == KIND_FULL_WRITE |-> s3_op == OP_WRITE && s3_full);

  // A line sits in at most one way
  a_hit_unique :
  assert property (@(posedge clk) disable iff (!rst_n) lookup |-> $onehot0(hit_ways));

  a_row_tags_unique :
  assert property (@(posedge clk) disable iff (!rst_n) tag_wr_en |-> tags_unique(row_new));

  a_hit_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == KIND_HIT |-> hit_ways[s3_way]);

  // A victim is in the class mask and never pending
  a_victim_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) victim_kind |-> $onehot(
      victim
  ) && victim[s3_way] && s3_mask_reg[s3_way] && !pend_c[s3_way]);

  a_no_hit_on_victim_kind :
  assert property (@(posedge clk) disable iff (!rst_n) victim_kind |-> hit_ways == '0);

  // Resources taken in S3
  a_mshr_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      takes_mshr |-> mshr_free_valid && mshr_alloc_ok[s3_cls] && s3_mshr == mshr_free_idx);

  a_wbb_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      takes_wbb |-> wbb_free_valid && s3_wbb_idx == wbb_free_idx &&
                    (s3_op == OP_MAINT ? wbb_maint_ok : wbb_alloc_ok[s3_cls]));

  // Parks and copies
  a_park_is_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_park |-> lookup && s3_kind == KIND_RETURN);

  a_park_reason_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup && s3_kind == KIND_RETURN |-> s3_park_reason <= PARK_LINE);

  a_park_line_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_park |-> (s3_park_line != '0) == (s3_park_reason == PARK_LINE));

  // A new request parks only with a free entry and room in its class share,
  // and with room in the limit part for a limit of its class
  a_new_park_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_park && !s3_replay |-> rpq_free_valid && rpq_cls_room[s3_cls] &&
                                (!limit_park || rpq_limit_room));

  // A limit park reports every resource it needs, and no other park reports one
  a_park_needs :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_park && limit_park |->
      s3_park_mshr == (s3_op == OP_READ || (!s3_full && victim != '0)) &&
      s3_park_wbb == ((victim & valid_ways & dirty_ways) != '0 ||
                      (s3_op == OP_WRITE && victim == '0)));

  a_park_needs_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s3_park && limit_park) |-> !s3_park_mshr && !s3_park_wbb);

  // A lookup takes no MSHR or buffer entry that an older limit entry of its
  // class claims. The replay queue checker shows that the two block inputs
  // are exactly those claims.
  a_mshr_not_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup && takes_mshr |-> !rpq_mshr_block);

  a_wbb_not_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup && takes_wbb |-> !rpq_wbb_block);

  a_replay_is_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) s3_replay |-> lookup);

  a_copy_takes_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) s3_copy |-> takes_mshr);

  a_evict_kind :
  assert property (@(posedge clk) disable iff (!rst_n) s3_evict |-> victim_kind || maint);

  a_evict_dirty :
  assert property (@(posedge clk) disable iff (!rst_n) s3_evict_dirty |-> s3_evict || maint);

  a_evict_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_evict && victim_kind |-> s3_evict_laddr[SET_W-1:0] == s3_laddr[SET_W-1:0] &&
                                  s3_evict_laddr != s3_laddr);

  // Maintenance acts on one line of its set, in place
  a_maint_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint && (s3_evict || s3_evict_dirty) |->
          s3_evict_laddr[SET_W-1:0] == s3_laddr[SET_W-1:0] && valid_ways[s3_way]);

  a_maint_range_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint && s3_idx[5:4] == 2'b00 && (s3_evict || s3_evict_dirty) |->
          s3_evict_laddr == s3_laddr && hit_ways[s3_way]);

  a_maint_setway_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint && s3_idx[5:4] != 2'b00 && (s3_evict || s3_evict_dirty) |-> s3_way == s3_idx[3:0]);

  a_maint_no_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_op == OP_MAINT |-> !state_wr_en && !s3_draw && s3_mshr == '0);

  a_maint_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_op == OP_MAINT && s3_kind == KIND_RETURN |-> !tag_wr_en);

  // Returned operations leave the rows alone. A bypass writes no tag, and
  // only PDP ageing writes its state row.
  a_no_write_when_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == KIND_RETURN |-> !tag_wr_en && !state_wr_en);

  a_no_write_when_bypassed :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == KIND_BYPASS |->
          !tag_wr_en && (!state_wr_en || cfg_policy == POLICY_PDP));

  // Only PDP bypasses a lookup that has an eligible way
  a_bypass_without_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == KIND_BYPASS && cfg_policy != POLICY_PDP |-> elig_ways == '0);

  a_bypass_all_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == KIND_BYPASS |-> (elig_ways & ~valid_ways) == '0);

  a_victim_invalid_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_kind && (elig_ways & ~valid_ways) != '0 |-> !valid_ways[s3_way]);

  // Draws
  a_draw_completed :
  assert property (@(posedge clk) disable iff (!rst_n) s3_draw |-> completed);

  a_draw_policy :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_draw |-> policy_brrip_draws || cfg_policy == POLICY_PDP);

  a_draw_every_pdp_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_policy == POLICY_PDP |-> s3_draw == completed);

  a_draw_rrip_insertion :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_brrip_draws && s3_draw |-> victim_kind);

  a_draw_every_brrip_insertion :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_policy == POLICY_BRRIP && victim_kind |-> s3_draw);

  // State rows
  a_state_permutation :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_wr_en && cfg_policy == POLICY_LRU |-> ranks_distinct(
      state_row
  ));

  a_state_rrpv :
  assert property (@(posedge clk) disable iff (!rst_n) state_wr_en && policy_rrip |-> rrpv_only(
      state_row
  ));

  // Victims against the row they were chosen from
  a_rrip_victim_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_rrip && victim_kind && (elig_ways & ~valid_ways) == '0 |->
          rrip_oldest(
      repl_row, elig_ways, s3_way
  ));

  a_pdp_victim_unprotected :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_policy == POLICY_PDP && victim_kind && (elig_ways & ~valid_ways) == '0 |->
          repl_row[s3_way*STATE_W+:STATE_W] <= {3'd0, pdp_age});

  a_pdp_bypass_protected :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_policy == POLICY_PDP && s3_valid && s3_kind == KIND_BYPASS |->
          all_protected(
      repl_row, elig_ways, pdp_age
  ));

endmodule

bind atc_tagpipe atc_tagpipe_chk #(
    .SET_W(SET_W)
) u_chk (
    .*,
    .state_wr_en(u_repl.state_wr_en),
    .state_row  (u_repl.row_new),
    .repl_row   (u_repl.row_c),
    .pdp_age    (u_repl.s3_pdp_age)
);
