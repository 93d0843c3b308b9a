// Assertions on the replay queue: capacity, entries, line order and progress

module atc_replay_chk #(
    // An entry whose wake-up holds is granted within this many cycles. A
    // class gets a turn in at most 16 traffic grants plus maintenance, and in
    // its turn its installs (at most 32 outstanding) and older replays (at
    // most 7) go first.
    parameter int READY_BOUND = 1024
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s3_valid,
    input logic [ 2:0] s3_op,
    input logic [ 3:0] s3_cls,
    input logic [38:0] s3_laddr,
    input logic [ 5:0] s3_idx,
    input logic [ 2:0] s3_kind,
    input logic        s3_park,
    input logic [ 2:0] s3_park_reason,
    input logic        s3_replay,
    input logic [ 2:0] s3_rpq_idx,
    input logic        rpq_grant_valid,
    input logic [ 2:0] rpq_grant_slot,
    input logic [15:0] rpq_offer,
    input logic [47:0] rpq_offer_slot,
    input logic [15:0] wbb_valid,
    // Internal
    input logic [ 7:0] valid_reg,
    input logic [ 7:0] inflight_reg,
    input logic [ 7:0] write_reg,
    input logic [ 3:0] cls_reg        [8],
    input logic [ 5:0] idx_reg        [8],
    input logic [38:0] laddr_reg      [8],
    input logic [ 2:0] reason_reg     [8],
    input logic [ 7:0] older_reg      [8],
    input logic [ 7:0] woken_reg,
    input logic [ 4:0] arg_reg        [8],
    input logic [ 7:0] ready,
    input logic [ 3:0] limit_count
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int GRANT_TO_S3 = 3;

  logic lookup;
  logic parks;
  logic leaves;
  logic completes_new;
  logic takes_mshr;
  logic [7:0] s3_older;

  assign lookup = s3_valid && (s3_op == OP_READ || s3_op == OP_WRITE);
  assign parks = lookup && s3_kind == KIND_RETURN && s3_park;
  assign leaves = lookup && s3_replay && !parks;
  assign completes_new = lookup && !s3_replay && s3_kind != KIND_RETURN;
  assign takes_mshr = lookup && (s3_kind == KIND_ALLOC ||
                                 (s3_kind == KIND_BYPASS && s3_op == OP_READ));
  assign s3_older = s3_replay ? older_reg[s3_rpq_idx] : 8'hff;

  // Derived state, computed here so that the assertions sample it with the
  // rest of their operands
  logic distinct;
  logic tracker_parked;
  logic [3:0] limit_entries;
  logic line_parked;
  logic line_parked_older;
  logic older_mshr_wait;

  always_comb begin
    distinct = 1'b1;
    tracker_parked = 1'b0;
    limit_entries = '0;
    line_parked = 1'b0;
    line_parked_older = 1'b0;
    older_mshr_wait = 1'b0;
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      for (int j = i + 1; j < REPLAY_ENTRIES; j++) begin
        if (valid_reg[i] && valid_reg[j] && write_reg[i] == write_reg[j] &&
            idx_reg[i] == idx_reg[j]) begin
          distinct = 1'b0;
        end
      end
      if (valid_reg[i]) begin
        if (write_reg[i] == (s3_op == OP_WRITE) && idx_reg[i] == s3_idx) tracker_parked = 1'b1;
        if (reason_reg[i] == PARK_MSHR || reason_reg[i] == PARK_WBB_CAP) begin
          limit_entries = limit_entries + 4'd1;
        end
        if (laddr_reg[i] == s3_laddr) begin
          line_parked = 1'b1;
          if (older_reg[s3_rpq_idx][i]) line_parked_older = 1'b1;
        end
        if (s3_older[i] && cls_reg[i] == s3_cls && reason_reg[i] == PARK_MSHR) begin
          older_mshr_wait = 1'b1;
        end
      end
    end
  end

  // Capacity
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) parks && !s3_replay |-> !(&valid_reg));

  // A new request starts a limit wait only while fewer than four entries
  // wait on limits; replays that meet a limit may take the count to eight.
  a_limit_part :
  assert property (@(posedge clk) disable iff (!rst_n)
      parks && !s3_replay && (s3_park_reason == PARK_MSHR || s3_park_reason == PARK_WBB_CAP)
      |-> limit_count < RPQ_LIMIT_ENTRIES);

  a_limit_count :
  assert property (@(posedge clk) disable iff (!rst_n) limit_count == limit_entries);

  // Nothing lost or duplicated. Every grant reaches S3 three cycles later as
  // a replay of the same entry, which is then in flight, and one tracker
  // entry is parked at most once.
  a_grant_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpq_grant_valid |-> valid_reg[rpq_grant_slot] && !inflight_reg[rpq_grant_slot]);

  a_grant_reaches_s3 :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, GRANT_TO_S3
  ) |-> s3_replay == $past(
      rpq_grant_valid, GRANT_TO_S3
  ) && (!s3_replay || s3_rpq_idx == $past(
      rpq_grant_slot, GRANT_TO_S3
  )));

  a_replay_matches_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_replay |-> lookup && valid_reg[s3_rpq_idx] && inflight_reg[s3_rpq_idx] &&
                    idx_reg[s3_rpq_idx] == s3_idx && cls_reg[s3_rpq_idx] == s3_cls &&
                    laddr_reg[s3_rpq_idx] == s3_laddr &&
                    write_reg[s3_rpq_idx] == (s3_op == OP_WRITE));

  a_replay_keeps_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_replay && s3_kind == KIND_RETURN |-> s3_park);

  a_entries_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) distinct);

  a_new_park_not_parked :
  assert property (@(posedge clk) disable iff (!rst_n) parks && !s3_replay |-> !tracker_parked);

  // Line order. A new lookup completes only when no request waits for its
  // line, and a replay leaves only when no older one does. A replay never
  // finds an older request of its line, because it woke after they left.
  a_line_order_new :
  assert property (@(posedge clk) disable iff (!rst_n) completes_new |-> !line_parked);

  a_line_order_replay :
  assert property (@(posedge clk) disable iff (!rst_n) leaves |-> !line_parked_older);

  a_replay_not_behind_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_replay && parks |-> s3_park_reason != PARK_LINE);

  // A freed MSHR goes to the oldest waiting miss of the class
  a_mshr_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n) takes_mshr |-> !older_mshr_wait);

  // Event wake-ups are never lost: a buffer entry that was free in any cycle
  // after the park, or the install of the MSHR, wakes the entry
  for (genvar g = 0; g < REPLAY_ENTRIES; g++) begin : g_events
    a_partial_wakes :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_reg[g] && reason_reg[g] == PARK_WBB_PARTIAL && !wbb_valid[arg_reg[g][3:0]] &&
            !(parks && s3_replay && s3_rpq_idx == g) |=> woken_reg[g]);

    a_bypass_write_wakes :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_reg[g] && reason_reg[g] == PARK_BYPASS_WRITE && s3_valid &&
            s3_kind == KIND_INSTALL && s3_idx[4:0] == arg_reg[g] |=> woken_reg[g]);
  end

  // Progress: a ready entry is granted within the bound
  int unsigned ready_cycles[REPLAY_ENTRIES];

  always_ff @(posedge clk) begin
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      if (!rst_n || !ready[i]) ready_cycles[i] <= 0;
      else ready_cycles[i] <= ready_cycles[i] + 1;
    end
  end

  for (genvar g = 0; g < REPLAY_ENTRIES; g++) begin : g_progress
    a_ready_granted :
    assert property (@(posedge clk) disable iff (!rst_n) ready_cycles[g] < READY_BOUND);
  end

  // An offer names a valid entry of its class
  for (genvar c = 0; c < CLASSES; c++) begin : g_offer
    a_offer_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        rpq_offer[c] |-> valid_reg[rpq_offer_slot[c*RPQ_W+:RPQ_W]] &&
                         cls_reg[rpq_offer_slot[c*RPQ_W+:RPQ_W]] == c[3:0]);
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {valid_reg, inflight_reg, rpq_grant_valid, rpq_offer, s3_park, s3_replay}
  ));

endmodule

bind atc_replay atc_replay_chk u_chk (.*);
