// Assertions on the snoop filter pipeline

module atc_hn_pipe_chk #(
    parameter int SET_W = 10
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_done,
    input logic                     iss_valid,
    input logic                     iss_ready,
    input logic [              5:0] iss_idx,
    input logic [             15:0] busy_ways,
    input logic                     bq_hit,
    input logic [              3:0] bq_idx,
    input logic                     bib_full,
    input logic [              3:0] bib_alloc_idx,
    input logic                     bib_alloc_valid,
    input logic [             38:0] bib_alloc_laddr,
    input logic                     s3_valid,
    input logic [              5:0] s3_idx,
    input logic [              1:0] s3_out,
    input logic [              3:0] s3_bib_idx,
    input logic [             15:0] s3_plan,
    input logic                     snp_req_valid,
    input logic [              6:0] snp_req_id,
    input logic [              1:0] snp_req_op,
    input logic [             15:0] snp_req_targets,
    input logic [             38:0] snp_req_laddr,
    input logic                     ecc_corr_valid,
    input logic                     err_valid,
    input logic [             15:0] bib_may_take,
    input logic                     resv_valid,
    input logic [              5:0] resv_idx,
    input logic [        SET_W-1:0] resv_set,
    input logic                     inj_single,
    input logic                     inj_double,
    input logic [              3:0] inj_way,
    input logic                     inj_used,
    input logic                     ev_hit,
    input logic                     ev_miss,
    // Internal
    input logic                     s2_valid_reg,
    input logic [              2:0] s3_op_reg,
    input logic [              4:0] s3_src_reg,
    input logic [             38:0] s3_laddr_reg,
    input logic [              3:0] s3_cls_reg,
    input logic                     evict,
    input logic [16*(57-SET_W)-1:0] row_c,
    input logic [16*(57-SET_W)-1:0] row_new,
    input logic [             15:0] nru_c,
    input logic [             15:0] nru_new,
    input logic [             15:0] hit_c,
    input logic [             15:0] busy_c,
    input logic [             15:0] uncorr_c,
    input logic                     filt_wr_en,
    input logic [        SET_W-1:0] filt_wr_addr,
    input logic                     nru_wr_en,
    input logic [             15:0] nru_wr_data,
    input logic                     touch,
    input logic                     dec_alloc,
    input logic [              3:0] way
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_hn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SETS = 1 << SET_W;
  localparam int TAG_W = HN_LADDR_W - SET_W;
  localparam int ENTRY_W = TAG_W + 18;
  localparam int VALID_BIT = TAG_W + 17;
  localparam int UNIQUE_BIT = TAG_W + 16;
  localparam int ISSUE_TO_S3 = 3;

  logic [SET_W-1:0] s3_set;
  logic [TAG_W-1:0] s3_tag;

  assign s3_set = s3_laddr_reg[SET_W-1:0];
  assign s3_tag = s3_laddr_reg[HN_LADDR_W-1:SET_W];

  // Filter contents as written, kept apart from the RAMs and the forwarding
  logic [16*ENTRY_W-1:0] shadow_row[SETS];
  logic [15:0] shadow_nru[SETS];

  always_ff @(posedge clk) begin
    if (filt_wr_en) shadow_row[filt_wr_addr] <= init_done ? row_new : '0;
    if (nru_wr_en) shadow_nru[filt_wr_addr] <= nru_wr_data;
  end

  // Cycles since reset, for the init sweep and the issue latency
  int unsigned since_reset;

  atc_since_reset #(.LIMIT(SETS + 1)) u_since_reset (.clk, .rst_n, .cycles(since_reset));

  // BIB allocation of the last cycle, for the victim compare
  logic last_alloc_valid;
  logic [38:0] last_alloc_laddr;
  logic [3:0] last_alloc_idx;
  logic s3_bq_hit;
  logic [3:0] s3_bq_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_alloc_valid <= 1'b0;
    end else begin
      last_alloc_valid <= bib_alloc_valid;
    end
    last_alloc_laddr <= bib_alloc_laddr;
    last_alloc_idx <= bib_alloc_idx;
    s3_bq_hit <= s2_valid_reg && bq_hit;
    s3_bq_idx <= bq_idx;
  end

  // Reference results from the corrected row
  logic row_exact;
  logic [15:0] hit_ref;
  logic [15:0] valid_c;
  logic lines_distinct;
  logic entries_sane;
  logic line_kept;
  logic [ENTRY_W-1:0] entry_a;
  logic [ENTRY_W-1:0] entry_b;

  always_comb begin
    row_exact = 1'b1;
    lines_distinct = 1'b1;
    entries_sane = 1'b1;
    line_kept = 1'b0;
    for (int w = 0; w < 16; w++) begin
      entry_a = row_c[w*ENTRY_W+:ENTRY_W];
      valid_c[w] = entry_a[VALID_BIT];
      hit_ref[w] = entry_a[VALID_BIT] && entry_a[TAG_W-1:0] == s3_tag;
      if (!uncorr_c[w] && entry_a != shadow_row[s3_set][w*ENTRY_W+:ENTRY_W]) row_exact = 1'b0;

      entry_a = row_new[w*ENTRY_W+:ENTRY_W];
      if (entry_a[VALID_BIT]) begin
        if (entry_a[TAG_W+:16] == 16'd0) entries_sane = 1'b0;
        if (entry_a[UNIQUE_BIT] && !$onehot(entry_a[TAG_W+:16])) entries_sane = 1'b0;
        if (entry_a[TAG_W-1:0] == s3_tag) line_kept = 1'b1;
      end
      for (int v = w + 1; v < 16; v++) begin
        entry_b = row_new[v*ENTRY_W+:ENTRY_W];
        if (entry_a[VALID_BIT] && entry_b[VALID_BIT] && entry_a[TAG_W-1:0] == entry_b[TAG_W-1:0]) begin
          lines_distinct = 1'b0;
        end
      end
    end
  end

  // Init sweep
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) iss_ready == init_done);

  a_init_length :
  assert property (@(posedge clk) disable iff (!rst_n) init_done == (since_reset >= SETS));

  a_no_lookup_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !s3_valid && !s2_valid_reg);

  // Every issue reaches S3 three cycles later. A reset in any of those
  // cycles drops it, so rst_n must have been high through all three.
  a_issue_to_s3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= ISSUE_TO_S3 |-> s3_valid == $past(
      iss_valid && iss_ready, ISSUE_TO_S3
  ) && (!s3_valid || s3_idx == $past(
      iss_idx, ISSUE_TO_S3
  )));

  // Error requests never reach the pipeline
  a_no_error_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid |-> s3_op_reg != 3'd7 &&
                   (s3_src_reg < 5'd16 || s3_op_reg == REQ_READ_ONCE || s3_op_reg == REQ_WRITE_UNIQUE));

  // Forwarding: S3 sees every earlier write, and hits only its line
  a_row_exact :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> row_exact);

  a_nru_exact :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> nru_c == shadow_nru[s3_set]);

  a_hit_exact :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> hit_c == hit_ref);

  // Filter invariants
  a_line_in_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> lines_distinct);

  a_entries_sane :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> entries_sane);

  a_nru_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) nru_wr_en |-> !(&nru_wr_data));

  a_park_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_out != OUT_ACTIVE |-> row_new == row_c && nru_new == nru_c &&
                                          !bib_alloc_valid && !snp_req_valid);

  // Victim
  a_victim_invalid_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      touch && dec_alloc && !(&valid_c) |-> !valid_c[way]);

  a_victim_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bib_alloc_valid |-> valid_c[way] && !busy_c[way]);

  a_busy_from_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> (busy_c & $past(
      busy_ways
  )) == $past(
      busy_ways
  ));

  // A set park is an allocation that found every way valid and busy, or a
  // lookup of the reservation holder's set by another entry
  logic resv_other;

  assign resv_other = resv_valid && resv_idx != s3_idx;

  a_park_set_all_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_out == OUT_PARK_SET |->
      (dec_alloc && (&valid_c) && (&busy_c)) || (resv_other && resv_set == s3_set));

  a_bib_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      bib_alloc_valid |-> !bib_full && bib_may_take[s3_cls_reg] && s3_valid);

  // A full park is an eviction that the BIB or the class quota refused, or
  // one by another entry than the reservation holder
  a_park_full_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_out == OUT_PARK_FULL |-> dec_alloc && evict &&
                                            (bib_full || !bib_may_take[s3_cls_reg] || resv_other));

  // While the reservation is held, no other lookup takes a BIB entry or
  // touches the holder's set; the holder's lookups follow the ordinary rules
  a_resv_no_other_bib :
  assert property (@(posedge clk) disable iff (!rst_n) resv_other && s3_valid |-> !bib_alloc_valid);

  a_resv_set_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      resv_other && s3_valid && resv_set == s3_set |->
      s3_out == OUT_PARK_SET || s3_out == OUT_PARK_BIB);

  a_resv_holder_takes :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && resv_valid && resv_idx == s3_idx && dec_alloc && evict && !bib_full &&
      bib_may_take[s3_cls_reg] && s3_out != OUT_PARK_BIB && s3_out != OUT_PARK_SET |->
      bib_alloc_valid);

  // BIB lines park, the victim of the last cycle included
  a_last_victim_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && last_alloc_valid && last_alloc_laddr == s3_laddr_reg |->
      s3_out == OUT_PARK_BIB && s3_bib_idx == last_alloc_idx);

  a_bib_line_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_bq_hit |-> s3_out == OUT_PARK_BIB);

  a_park_bib_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_out == OUT_PARK_BIB |->
      (s3_bq_hit && s3_bib_idx == s3_bq_idx) ||
      (last_alloc_valid && last_alloc_laddr == s3_laddr_reg && s3_bib_idx == last_alloc_idx));

  // Snoops: one a cycle, never to nobody, from the active lookup or its victim
  a_snoop_targets :
  assert property (@(posedge clk) disable iff (!rst_n) snp_req_valid |-> snp_req_targets != 16'd0);

  a_own_snoop_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_out == OUT_ACTIVE && s3_plan[PLAN_SNP] |->
      snp_req_valid && snp_req_id == {1'b0, s3_idx} && snp_req_laddr == s3_laddr_reg &&
      !bib_alloc_valid);

  a_victim_snoop_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      bib_alloc_valid |-> snp_req_valid && snp_req_id == HN_BIB_BASE + 7'(bib_alloc_idx) &&
                          snp_req_op == SNP_INVALIDATE && snp_req_laddr == bib_alloc_laddr);

  a_snoop_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_req_valid |-> bib_alloc_valid || (s3_valid && s3_out == OUT_ACTIVE && s3_plan[PLAN_SNP]));

  // Plan way: the way that holds the line after S3, whenever one does
  a_plan_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_out == OUT_ACTIVE && s3_plan[PLAN_WAY_VALID] |->
      row_new[s3_plan[PLAN_WAY+:4]*ENTRY_W+VALID_BIT] &&
      row_new[s3_plan[PLAN_WAY+:4]*ENTRY_W+:TAG_W] == s3_tag);

  a_plan_way_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_out == OUT_ACTIVE && line_kept |-> s3_plan[PLAN_WAY_VALID]);

  // ECC events come with lookups
  a_ecc_with_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_corr_valid || err_valid |-> s3_valid);

  // Injection: the next row a lookup writes after SINGLE or DOUBLE is set
  // takes the error, and the next lookup of that set finds it, however close
  // behind it comes
  logic [SETS-1:0] inj_pend;
  logic [SETS-1:0] inj_pend_double;
  logic [     3:0] inj_pend_way    [SETS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inj_pend <= '0;
    end else begin
      if (s3_valid) inj_pend[s3_set] <= 1'b0;
      if (inj_used) begin
        inj_pend[filt_wr_addr] <= 1'b1;
        inj_pend_double[filt_wr_addr] <= inj_double;
        inj_pend_way[filt_wr_addr] <= inj_way;
      end
    end
  end

  a_inj_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_used |-> s3_valid && init_done && filt_wr_en && (inj_single || inj_double));

  a_inj_next_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && filt_wr_en && (inj_single || inj_double) |-> inj_used);

  a_inj_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && inj_pend[s3_set] |->
      (inj_pend_double[s3_set] ? uncorr_c[inj_pend_way[s3_set]] && err_valid : ecc_corr_valid));

  // Lookup events: one per lookup that ends active, a hit when its line was
  // in a valid way
  a_lookup_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_hit || ev_miss) == (s3_valid && s3_out == OUT_ACTIVE) && !(ev_hit && ev_miss));

  a_hit_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_hit |-> |hit_c);

  a_miss_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_miss |-> hit_c == '0);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {init_done, iss_ready, s3_valid, snp_req_valid, bib_alloc_valid, ecc_corr_valid, err_valid,
       inj_used, ev_hit, ev_miss}
  ));

  a_known_result :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> !$isunknown(
      {s3_out, s3_plan, snp_req_id, snp_req_targets}
  ));

endmodule

bind atc_hn_pipe atc_hn_pipe_chk #(.SET_W(SET_W)) u_chk (.*);
