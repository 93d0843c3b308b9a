// Assertions on the tag pipeline and its S3 bus

module atc_tagpipe_chk #(
    parameter SET_W = 10
) (
    input logic        clk,
    input logic        rst_n,
    input logic        iss_valid,
    input logic        s2_valid_reg,
    input logic [ 2:0] s2_op_reg,
    input logic        wdb_rd_en,
    input logic        pipe_idle,
    input logic        mshr_free_valid,
    input logic [ 4:0] mshr_free_idx,
    input logic [15:0] mshr_alloc_ok,
    input logic        wbb_free_valid,
    input logic [ 3:0] wbb_free_idx,
    input logic [15:0] wbb_alloc_ok,
    input logic        s3_valid,
    input logic [ 2:0] s3_op,
    input logic [ 3:0] s3_cls,
    input logic [38:0] s3_laddr,
    input logic [ 5:0] s3_idx,
    input logic        s3_full,
    input logic [ 2:0] s3_kind,
    input logic [ 3:0] s3_way,
    input logic [ 4:0] s3_mshr,
    input logic        s3_evict,
    input logic        s3_evict_dirty,
    input logic [38:0] s3_evict_laddr,
    input logic [ 3:0] s3_wbb_idx,
    input logic [15:0] hit_ways,
    input logic [15:0] pend_c,
    input logic [15:0] s3_mask_reg,
    input logic [15:0] victim,
    input logic        tag_wr_en,
    input logic        state_wr_en,
    input logic [63:0] state_row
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

  logic lookup;
  logic takes_mshr;
  logic takes_wbb;
  logic victim_kind;

  assign lookup = s3_valid && (s3_op == OP_READ || s3_op == OP_WRITE);
  assign takes_mshr = s3_valid &&
      (s3_kind == KIND_ALLOC || (s3_kind == KIND_BYPASS && s3_op == OP_READ));
  assign takes_wbb = s3_valid && (s3_evict_dirty || (s3_kind == KIND_BYPASS && s3_op == OP_WRITE));
  assign victim_kind = s3_valid && (s3_kind == KIND_ALLOC || s3_kind == KIND_FULL_WRITE);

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
                     s3_evict, s3_evict_dirty, s3_evict_laddr, s3_wbb_idx} == '0);

  a_s3_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s3_valid, pipe_idle, tag_wr_en, state_wr_en}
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
      s3_valid && (s3_op == OP_INIT || s3_op == OP_MAINT) |-> s3_kind == KIND_OTHER);

  a_lookup_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup |-> s3_kind != KIND_INSTALL && s3_kind != KIND_OTHER);

  a_full_write_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == KIND_FULL_WRITE |-> s3_op == OP_WRITE && s3_full);

  // A line sits in at most one way
  a_hit_unique :
  assert property (@(posedge clk) disable iff (!rst_n) lookup |-> $onehot0(hit_ways));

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
      takes_wbb |-> wbb_free_valid && wbb_alloc_ok[s3_cls] && s3_wbb_idx == wbb_free_idx);

  a_evict_kind :
  assert property (@(posedge clk) disable iff (!rst_n) s3_evict |-> victim_kind);

  a_evict_dirty :
  assert property (@(posedge clk) disable iff (!rst_n) s3_evict_dirty |-> s3_evict);

  a_evict_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_evict |-> s3_evict_laddr[SET_W-1:0] == s3_laddr[SET_W-1:0] &&
                   s3_evict_laddr != s3_laddr);

  // Returned and bypassed operations leave the rows alone
  a_no_write_when_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && (s3_kind == KIND_RETURN || s3_kind == KIND_BYPASS) |->
          !tag_wr_en && !state_wr_en);

  // LRU ranks stay a permutation of the set
  a_state_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) state_wr_en |-> ranks_distinct(state_row));

endmodule

bind atc_tagpipe atc_tagpipe_chk #(
    .SET_W(SET_W)
) u_chk (
    .*,
    .state_wr_en(u_repl.state_wr_en),
    .state_row  (u_repl.row_new)
);
