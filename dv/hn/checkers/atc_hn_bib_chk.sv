// Assertions on the back-invalidation buffer

module atc_hn_bib_chk #(
    // A finished entry is freed within this many cycles: the free pick turns
    // round 16 entries, one a cycle
    parameter int FREE_BOUND = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic [38:0] q_laddr,
    input logic        q_hit,
    input logic [ 3:0] q_idx,
    input logic        full,
    input logic [ 3:0] alloc_idx,
    input logic        alloc_valid,
    input logic [38:0] alloc_laddr,
    input logic        snp_done_valid,
    input logic [ 6:0] snp_done_id,
    input logic        aw_valid,
    input logic        aw_ready,
    input logic [ 3:0] aw_idx,
    input logic [38:0] aw_laddr,
    input logic        wr_done_valid,
    input logic [ 6:0] wr_done_id,
    input logic        free_valid,
    input logic [ 3:0] free_idx,
    input logic        idle,
    input logic [79:0] cfg_bib_reserve,
    input logic [79:0] cfg_bib_max,
    input logic [15:0] may_take,
    input logic [ 4:0] free_count,
    // Internal
    input logic [15:0] valid_reg,
    input logic [ 1:0] state_reg     [16],
    input logic [38:0] laddr_reg     [16],
    input logic [ 3:0] cls_reg       [16]
);

  localparam logic [1:0] ST_SNOOP = 2'd0;
  localparam logic [1:0] ST_WRITE = 2'd1;
  localparam logic [1:0] ST_WAIT_B = 2'd2;
  localparam logic [1:0] ST_DONE = 2'd3;

  logic       snp_done_bib;
  logic       wr_done_bib;
  logic [3:0] snp_done_idx;
  logic [3:0] wr_done_idx;

  assign snp_done_bib = snp_done_valid && snp_done_id[6:4] == 3'b100;
  assign wr_done_bib  = wr_done_valid && wr_done_id[6:4] == 3'b100;
  assign snp_done_idx = snp_done_id[3:0];
  assign wr_done_idx  = wr_done_id[3:0];

  // Reference results from the entries
  logic       match_any;
  logic       alloc_dup;
  logic       lines_distinct;
  logic [4:0] lowest_free;

  always_comb begin
    match_any = 1'b0;
    alloc_dup = 1'b0;
    lines_distinct = 1'b1;
    lowest_free = 5'd16;
    for (int i = 15; i >= 0; i--) begin
      if (!valid_reg[i]) lowest_free = 5'(i);
    end
    for (int i = 0; i < 16; i++) begin
      if (valid_reg[i] && laddr_reg[i] == q_laddr) match_any = 1'b1;
      if (valid_reg[i] && laddr_reg[i] == alloc_laddr) alloc_dup = 1'b1;
      for (int j = i + 1; j < 16; j++) begin
        if (valid_reg[i] && valid_reg[j] && laddr_reg[i] == laddr_reg[j]) lines_distinct = 1'b0;
      end
    end
  end

  // Allocation
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !full);

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> !valid_reg[alloc_idx] && lowest_free == {1'b0, alloc_idx});

  a_alloc_new_line :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !alloc_dup);

  a_full_exact :
  assert property (@(posedge clk) disable iff (!rst_n) full == (&valid_reg));

  a_alloc_valid_next :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |=> valid_reg[$past(
      alloc_idx
  )] && state_reg[$past(
      alloc_idx
  )] == ST_SNOOP && laddr_reg[$past(
      alloc_idx
  )] == $past(
      alloc_laddr
  ));

  // Line match
  a_lines_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) lines_distinct);

  a_match_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_hit == match_any && (!q_hit || (valid_reg[q_idx] && laddr_reg[q_idx] == q_laddr)));

  a_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n) idle == (valid_reg == 16'd0));

  // Events reach an entry that waits for them
  a_snoop_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_done_bib |-> valid_reg[snp_done_idx] && state_reg[snp_done_idx] == ST_SNOOP);

  a_write_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_done_bib |-> valid_reg[wr_done_idx] && state_reg[wr_done_idx] == ST_WAIT_B);

  // Slice write handshake
  a_aw_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> valid_reg[aw_idx] && state_reg[aw_idx] == ST_WRITE && aw_laddr == laddr_reg[aw_idx]);

  // Write offers go round-robin: a new offer is the first waiting entry
  // after the one taken last
  logic [ 3:0] aw_last;
  logic        aw_held;
  logic [15:0] aw_waiting;

  always_comb
    for (int i = 0; i < 16; i++) aw_waiting[i] = valid_reg[i] && state_reg[i] == ST_WRITE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_last <= 4'd15;
      aw_held <= 1'b0;
    end else begin
      if (aw_valid && aw_ready) aw_last <= aw_idx;
      aw_held <= aw_valid && !aw_ready;
    end
  end

  function automatic logic [3:0] next_waiting(logic [15:0] waiting, logic [3:0] after);
    for (int k = 1; k <= 16; k++) if (waiting[4'(after + k)]) return 4'(after + k);
    return after;
  endfunction

  a_aw_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw_held |-> aw_idx == next_waiting(aw_waiting, aw_last));

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw_ready |=> aw_valid && $stable(
      aw_idx
  ));

  // Free
  a_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> valid_reg[free_idx] && state_reg[free_idx] == ST_DONE);

  a_free_clears :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |=> !valid_reg[$past(free_idx)]);

  for (genvar g = 0; g < 16; g++) begin : g_entry
    int unsigned done_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n || !(valid_reg[g] && state_reg[g] == ST_DONE)) done_cycles <= 0;
      else done_cycles <= done_cycles + 1;
    end

    a_free_bound :
    assert property (@(posedge clk) disable iff (!rst_n) done_cycles < FREE_BOUND);

    // An entry waiting to write is offered
    a_write_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_reg[g] && state_reg[g] == ST_WRITE |-> aw_valid);
  end

  // Class quota, the tracker rule on 16 entries, and a free entry (a quota
  // lowered while entries are held can leave a class under its reserve with
  // none free). The answer of a cycle
  // counts the entries held in it, under the quota of the cycle before, whose
  // reserve sum is one more cycle behind; so it is checked once the quota
  // has been stable for two cycles.
  logic [ 4:0] held          [16];
  logic [ 4:0] free_ref;
  logic [ 8:0] unused_ref;
  logic [15:0] may_take_ref;
  logic [79:0] res_q;
  logic [79:0] max_q;
  logic        quota_settled;
  logic [ 1:0] quota_age;

  always_ff @(posedge clk) begin
    res_q <= cfg_bib_reserve;
    max_q <= cfg_bib_max;
    if (!rst_n || cfg_bib_reserve != res_q || cfg_bib_max != max_q) quota_age <= 2'd0;
    else if (quota_age != 2'd3) quota_age <= quota_age + 2'd1;
  end

  assign quota_settled = quota_age >= 2'd2;

  always_comb begin
    free_ref   = 5'd16;
    unused_ref = '0;
    for (int c = 0; c < 16; c++) held[c] = '0;
    for (int i = 0; i < 16; i++) begin
      if (valid_reg[i]) begin
        held[cls_reg[i]] = held[cls_reg[i]] + 5'd1;
        free_ref = free_ref - 5'd1;
      end
    end
    for (int c = 0; c < 16; c++) begin
      if (res_q[c*5+:5] > held[c]) unused_ref = unused_ref + 9'(res_q[c*5+:5] - held[c]);
    end
    for (int c = 0; c < 16; c++) begin
      may_take_ref[c] = free_ref != 5'd0 && held[c] < max_q[c*5+:5] &&
          (held[c] < res_q[c*5+:5] || 9'(free_ref) > unused_ref);
    end
  end

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == free_ref);

  a_may_take :
  assert property (@(posedge clk) disable iff (!rst_n) quota_settled |-> may_take == may_take_ref);

  // Without an allocation or a quota change a class that may take an entry
  // still may in the next cycle: frees only add room. The reservation holder
  // relies on it, because no other lookup allocates while it holds.
  for (genvar c = 0; c < 16; c++) begin : g_class
    a_may_take_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        may_take[c] && !alloc_valid && quota_settled && cfg_bib_reserve == res_q &&
        cfg_bib_max == max_q |=> may_take[c]);
  end

  // Whatever the quota, a class takes only a free entry
  a_may_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) |may_take |-> !full);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {valid_reg, full, alloc_idx, q_hit, aw_valid, free_valid, idle, may_take, free_count}
  ));

endmodule

bind atc_hn_bib atc_hn_bib_chk u_chk (.*);
