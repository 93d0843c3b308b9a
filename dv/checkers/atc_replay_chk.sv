// Assertions on the replay queue: capacity, class share, entries, line
// order, resource claims and progress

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
    input logic        s3_park_mshr,
    input logic        s3_park_wbb,
    input logic        s3_replay,
    input logic [ 2:0] s3_rpq_idx,
    input logic        rpq_grant_valid,
    input logic [ 2:0] rpq_grant_slot,
    input logic [15:0] rpq_offer,
    input logic [47:0] rpq_offer_slot,
    input logic [15:0] wbb_valid,
    input logic        mshr_free_valid,
    input logic [15:0] mshr_alloc_ok,
    input logic        wbb_free_valid,
    input logic [15:0] wbb_alloc_ok,
    input logic [ 2:0] rpq_free_idx,
    input logic [15:0] rpq_cls_room,
    input logic        rpq_mshr_block,
    input logic        rpq_wbb_block,
    input logic [15:0] rpq_release,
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
    input logic [ 3:0] limit_count,
    input logic [ 7:0] need_mshr_reg,
    input logic [ 7:0] need_wbb_reg,
    input logic [31:0] hold_next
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
  logic takes_wbb_bypass;
  logic [7:0] s3_older;
  logic s3_limit_reason;

  assign lookup = s3_valid && (s3_op == OP_READ || s3_op == OP_WRITE);
  assign parks = lookup && s3_kind == KIND_RETURN && s3_park;
  assign leaves = lookup && s3_replay && !parks;
  assign completes_new = lookup && !s3_replay && s3_kind != KIND_RETURN;
  assign takes_mshr = lookup && (s3_kind == KIND_ALLOC ||
                                 (s3_kind == KIND_BYPASS && s3_op == OP_READ));
  assign takes_wbb_bypass = lookup && s3_kind == KIND_BYPASS && s3_op == OP_WRITE;
  assign s3_older = s3_replay ? older_reg[s3_rpq_idx] : 8'hff;
  assign s3_limit_reason = s3_park_reason == PARK_MSHR || s3_park_reason == PARK_WBB_CAP;

  // Cycles since reset, up to the grant latency
  int unsigned since_reset;

  atc_since_reset #(.LIMIT(GRANT_TO_S3)) u_since_reset (.clk, .rst_n, .cycles(since_reset));

  // Resources reported at the last park of every entry, kept here apart
  // from the entry's own copy
  logic [7:0] claims_mshr;
  logic [7:0] claims_wbb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claims_mshr <= '0;
      claims_wbb  <= '0;
    end else if (parks) begin
      claims_mshr[s3_replay ? s3_rpq_idx : rpq_free_idx] <= s3_park_mshr && s3_limit_reason;
      claims_wbb[s3_replay ? s3_rpq_idx : rpq_free_idx]  <= s3_park_wbb && s3_limit_reason;
    end
  end

  // Derived state, computed here so that the assertions sample it with the
  // rest of their operands
  logic distinct;
  logic tracker_parked;
  logic [3:0] limit_entries;
  logic line_parked;
  logic line_parked_older;
  logic older_mshr_claim;
  logic older_wbb_claim;
  logic [7:0] limit_entry;
  logic [3:0] class_entries[CLASSES];

  always_comb begin
    distinct = 1'b1;
    tracker_parked = 1'b0;
    limit_entries = '0;
    line_parked = 1'b0;
    line_parked_older = 1'b0;
    older_mshr_claim = 1'b0;
    older_wbb_claim = 1'b0;
    for (int c = 0; c < CLASSES; c++) class_entries[c] = '0;
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      for (int j = i + 1; j < REPLAY_ENTRIES; j++) begin
        if (valid_reg[i] && valid_reg[j] && write_reg[i] == write_reg[j] &&
            idx_reg[i] == idx_reg[j]) begin
          distinct = 1'b0;
        end
      end
      limit_entry[i] = valid_reg[i] && (reason_reg[i] == PARK_MSHR || reason_reg[i] == PARK_WBB_CAP);
      if (valid_reg[i]) begin
        class_entries[cls_reg[i]] = class_entries[cls_reg[i]] + 4'd1;
        if (write_reg[i] == (s3_op == OP_WRITE) && idx_reg[i] == s3_idx) tracker_parked = 1'b1;
        if (limit_entry[i]) begin
          limit_entries = limit_entries + 4'd1;
        end
        if (laddr_reg[i] == s3_laddr) begin
          line_parked = 1'b1;
          if (older_reg[s3_rpq_idx][i]) line_parked_older = 1'b1;
        end
        if (s3_older[i] && cls_reg[i] == s3_cls && limit_entry[i]) begin
          if (claims_mshr[i]) older_mshr_claim = 1'b1;
          if (claims_wbb[i]) older_wbb_claim = 1'b1;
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

  // Class share. A class starts a park, limit or not, only while it holds
  // fewer than four entries, so it never holds more than four. The room bit
  // that S3 reads is exact for the entries of earlier cycles.
  a_class_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      parks && !s3_replay |-> class_entries[s3_cls] < RPQ_CLASS_ENTRIES);

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_share
    a_class_share :
    assert property (@(posedge clk) disable iff (!rst_n) class_entries[c] <= RPQ_CLASS_ENTRIES);

    a_class_room_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        rpq_cls_room[c] == (class_entries[c] < RPQ_CLASS_ENTRIES));

    // A class held for want of an entry is released only when one is free
    // and its share has room
    a_slot_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        rpq_release[c] && hold_next[c*2+:2] == 2'd0 |->
        !(&valid_reg) && class_entries[c] < RPQ_CLASS_ENTRIES);
  end

  // Nothing lost or duplicated. Every grant reaches S3 three cycles later as
  // a replay of the same entry, which is then in flight, and one tracker
  // entry is parked at most once. A reset in any of the three cycles drops
  // the grant, so the latency is checked only with rst_n high through all.
  a_grant_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpq_grant_valid |-> valid_reg[rpq_grant_slot] && !inflight_reg[rpq_grant_slot]);

  a_grant_reaches_s3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset == GRANT_TO_S3 |-> s3_replay == $past(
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

  // Claims. A lookup of class c that takes an MSHR (an allocation or a read
  // bypass) finds no valid entry of class c, parked before it, whose last
  // park was on a class limit (PARK_MSHR or PARK_WBB_CAP) and reported an
  // MSHR need; the same holds for buffer entries and the buffer need. A
  // request new to the queue counts every entry as parked before it. The
  // blocks S3 reads are exactly these claims; the tag pipeline checker
  // shows that a lookup that takes a resource never sees its block, which
  // covers the dirty victims that this checker cannot see.
  a_claims_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      (need_mshr_reg & limit_entry) == (claims_mshr & limit_entry) &&
      (need_wbb_reg & limit_entry) == (claims_wbb & limit_entry));

  a_limit_claims :
  assert property (@(posedge clk) disable iff (!rst_n)
      parks && s3_park_reason == PARK_MSHR |-> s3_park_mshr);

  a_limit_claims_wbb :
  assert property (@(posedge clk) disable iff (!rst_n)
      parks && s3_park_reason == PARK_WBB_CAP |-> s3_park_wbb);

  a_mshr_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup |-> rpq_mshr_block == older_mshr_claim);

  a_wbb_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup |-> rpq_wbb_block == older_wbb_claim);

  a_mshr_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n) takes_mshr |-> !older_mshr_claim);

  a_wbb_bypass_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n) takes_wbb_bypass |-> !older_wbb_claim);

  // A limit entry is ready only when its class may take every resource it
  // claims and no older entry of its class claims the same one
  for (genvar g = 0; g < REPLAY_ENTRIES; g++) begin : g_claim_ready
    logic older_mshr;
    logic older_wbb;

    always_comb begin
      older_mshr = 1'b0;
      older_wbb  = 1'b0;
      for (int j = 0; j < REPLAY_ENTRIES; j++) begin
        if (older_reg[g][j] && limit_entry[j] && cls_reg[j] == cls_reg[g]) begin
          older_mshr = older_mshr | claims_mshr[j];
          older_wbb  = older_wbb | claims_wbb[j];
        end
      end
    end

    a_claim_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        ready[g] && limit_entry[g] |->
        (!claims_mshr[g] || (mshr_free_valid && mshr_alloc_ok[cls_reg[g]] && !older_mshr)) &&
        (!claims_wbb[g] || (wbb_free_valid && wbb_alloc_ok[cls_reg[g]] && !older_wbb)));
  end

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
