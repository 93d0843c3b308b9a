// Assertions on the home node tracker: handshakes, lookups, line queues,
// retire, and the reservation of the bounded waits

module atc_hn_tracker_chk #(
    // A lookup returns from S3 within this many cycles of its issue
    parameter int LOOKUP_BOUND = 256,
    parameter int SET_W = 10
) (
    input logic        clk,
    input logic        rst_n,
    input logic        alloc_valid,
    input logic        alloc_ready,
    input logic [ 5:0] alloc_idx,
    input logic        alloc_err,
    input logic [ 6:0] free_count,
    input logic        iss_valid,
    input logic        iss_ready,
    input logic [ 5:0] iss_idx,
    input logic [ 2:0] iss_op,
    input logic [ 4:0] iss_src,
    input logic [38:0] iss_laddr,
    input logic [ 3:0] iss_cls,
    input logic        s3_valid,
    input logic [ 5:0] s3_idx,
    input logic [ 1:0] s3_out,
    input logic [15:0] s3_plan,
    input logic        snp_done_valid,
    input logic [ 6:0] snp_done_id,
    input logic        ar_valid,
    input logic        ar_ready,
    input logic [ 5:0] ar_idx,
    input logic [38:0] ar_laddr,
    input logic [ 3:0] ar_cls,
    input logic        aw_valid,
    input logic        aw_ready,
    input logic [ 5:0] aw_idx,
    input logic [38:0] aw_laddr,
    input logic [ 3:0] aw_cls,
    input logic        rd_done_valid,
    input logic [ 6:0] rd_done_id,
    input logic        wr_done_valid,
    input logic [ 6:0] wr_done_id,
    input logic        cmp_valid,
    input logic        cmp_ready,
    input logic [ 5:0] cmp_idx,
    input logic [ 4:0] cmp_node,
    input logic [ 7:0] cmp_txn,
    input logic        cmp_op,
    input logic [ 1:0] cmp_grant,
    input logic        cmp_err,
    input logic        cmp_left_valid,
    input logic [ 5:0] cmp_left_idx,
    input logic        ack_valid,
    input logic [ 5:0] ack_idx,
    input logic        idle,
    input logic        err_valid,
    input logic        bib_free_valid,
    input logic        resv_valid,
    input logic [ 5:0] resv_idx,
    input logic [SET_W-1:0] resv_set,
    // Internal
    input logic [63:0] valid_reg,
    input logic [63:0] err_reg,
    input logic [63:0] head_reg,
    input logic [63:0] has_next_reg,
    input logic [63:0] wait_reg,
    input logic [63:0] flight_reg,
    input logic [63:0] park_reg,
    input logic [63:0] active_reg,
    input logic [38:0] laddr_reg     [64],
    input logic [ 5:0] next_idx_reg  [64],
    input logic [63:0] link_oh,
    input logic [63:0] retire_req,
    input logic [63:0] retire_oh,
    input logic        retire_valid,
    input logic [ 5:0] retire_idx,
    input logic [15:0] plan_reg      [64],
    input logic [ 1:0] why_reg       [64],
    input logic [63:0] res_waiting,
    input logic [63:0] res_holder,
    input logic        res_release
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_hn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int N = 64;

  logic alloc_fire;
  logic iss_fire;
  logic ar_fire;
  logic aw_fire;
  logic cmp_fire;

  assign alloc_fire = alloc_valid && alloc_ready;
  assign iss_fire = iss_valid && iss_ready;
  assign ar_fire = ar_valid && ar_ready;
  assign aw_fire = aw_valid && aw_ready;
  assign cmp_fire = cmp_valid && cmp_ready;

  // Own record of every entry, kept from the ports
  longint unsigned stamp[N];
  longint unsigned alloc_count;
  logic [N-1:0] looking;
  int unsigned look_cycles[N];
  logic [N-1:0] snp_wait;
  logic [N-1:0] rd_open;
  logic [N-1:0] wr_open;
  logic [N-1:0] rd_planned;
  logic [N-1:0] wr_planned;
  logic [N-1:0] cmp_seen;
  logic [N-1:0] cmp_inside;
  logic [N-1:0] ack_wait;
  logic [N-1:0] ack_planned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_count <= 0;
      looking <= '0;
      snp_wait <= '0;
      rd_open <= '0;
      wr_open <= '0;
      rd_planned <= '0;
      wr_planned <= '0;
      cmp_seen <= '0;
      cmp_inside <= '0;
      ack_wait <= '0;
      ack_planned <= '0;
      for (int i = 0; i < N; i++) begin
        stamp[i] <= 0;
        look_cycles[i] <= 0;
      end
    end else begin
      for (int i = 0; i < N; i++) begin
        look_cycles[i] <= looking[i] ? look_cycles[i] + 1 : 0;
      end
      if (alloc_fire) begin
        stamp[alloc_idx] <= alloc_count;
        alloc_count <= alloc_count + 1;
        cmp_seen[alloc_idx] <= 1'b0;
      end
      if (iss_fire) looking[iss_idx] <= 1'b1;
      if (s3_valid) begin
        looking[s3_idx] <= 1'b0;
        if (s3_out == OUT_ACTIVE) begin
          snp_wait[s3_idx] <= s3_plan[PLAN_SNP];
          rd_planned[s3_idx] <= s3_plan[PLAN_RD+:HN_RD_W] == RD_NOW;
          wr_planned[s3_idx] <= s3_plan[PLAN_WR+:HN_WR_W] == WR_NOW;
          ack_planned[s3_idx] <= s3_plan[PLAN_ACK];
        end
      end
      if (snp_done_valid && snp_done_id < HN_TRK) snp_wait[snp_done_id[5:0]] <= 1'b0;
      if (ar_fire) begin
        rd_open[ar_idx] <= 1'b1;
        rd_planned[ar_idx] <= 1'b0;
      end
      if (rd_done_valid && rd_done_id < HN_TRK) rd_open[rd_done_id[5:0]] <= 1'b0;
      if (aw_fire) begin
        wr_open[aw_idx] <= 1'b1;
        wr_planned[aw_idx] <= 1'b0;
      end
      if (wr_done_valid && wr_done_id < HN_TRK) wr_open[wr_done_id[5:0]] <= 1'b0;
      if (cmp_fire) begin
        cmp_seen[cmp_idx] <= 1'b1;
        ack_wait[cmp_idx] <= ack_planned[cmp_idx] && !cmp_err && !err_reg[cmp_idx];
      end
      if (cmp_left_valid) cmp_inside[cmp_left_idx] <= 1'b0;
      if (cmp_fire) cmp_inside[cmp_idx] <= 1'b1;
      if (ack_valid && ack_wait[ack_idx]) ack_wait[ack_idx] <= 1'b0;
      if (retire_valid) ack_planned[retire_idx] <= 1'b0;
    end
  end

  // Derived state, computed here so that the assertions sample it with the
  // rest of their operands
  logic older_on_line;
  logic line_busy_twice;
  logic head_twice;
  logic links_ok;
  logic preds_ok;
  logic [6:0] valid_count;

  always_comb begin
    older_on_line = 1'b0;
    line_busy_twice = 1'b0;
    head_twice = 1'b0;
    links_ok = 1'b1;
    preds_ok = 1'b1;
    valid_count = '0;
    for (int i = 0; i < N; i++) begin
      if (valid_reg[i]) valid_count = valid_count + 7'd1;
      if (valid_reg[i] && !err_reg[i] && laddr_reg[i] == iss_laddr &&
          stamp[i] < stamp[iss_idx]) begin
        older_on_line = 1'b1;
      end
    end
    for (int i = 0; i < N; i++) begin
      automatic int preds = 0;
      automatic logic [5:0] j = next_idx_reg[i];
      if (valid_reg[i] && !err_reg[i] && has_next_reg[i]) begin
        if (!valid_reg[j] || err_reg[j] || head_reg[j] || laddr_reg[j] != laddr_reg[i] ||
            stamp[j] <= stamp[i]) begin
          links_ok = 1'b0;
        end
      end
      if (valid_reg[i] && err_reg[i] && (head_reg[i] || has_next_reg[i])) links_ok = 1'b0;
      if (valid_reg[i] && !err_reg[i] && (flight_reg[i] || park_reg[i] || active_reg[i]) &&
          !head_reg[i]) begin
        links_ok = 1'b0;
      end
      for (int k = 0; k < N; k++) begin
        if (valid_reg[k] && !err_reg[k] && has_next_reg[k] && next_idx_reg[k] == i[5:0]) begin
          preds++;
        end
        if (k > i && valid_reg[i] && valid_reg[k] && !err_reg[i] && !err_reg[k] &&
            laddr_reg[i] == laddr_reg[k]) begin
          if (head_reg[i] && head_reg[k]) head_twice = 1'b1;
          if ((flight_reg[i] || park_reg[i] || active_reg[i]) &&
              (flight_reg[k] || park_reg[k] || active_reg[k])) begin
            line_busy_twice = 1'b1;
          end
        end
      end
      if (valid_reg[i] && !err_reg[i] && preds != (head_reg[i] ? 0 : 1)) preds_ok = 1'b0;
    end
  end

  // Handshakes hold until taken
  a_iss_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid && !iss_ready |=> iss_valid && $stable(
      {iss_idx, iss_op, iss_src, iss_laddr, iss_cls}
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_ready |=> ar_valid && $stable(
      {ar_idx, ar_laddr, ar_cls}
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw_ready |=> aw_valid && $stable(
      {aw_idx, aw_laddr, aw_cls}
  ));

  a_cmp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && !cmp_ready |=> cmp_valid && $stable(
      {cmp_idx, cmp_node, cmp_txn, cmp_op, cmp_grant, cmp_err}
  ));

  // Allocation and free entries
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ready |-> !valid_reg[alloc_idx] && !(|(~valid_reg & ((64'd1 << alloc_idx) - 64'd1))));

  a_alloc_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ready == !(&valid_reg));

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == 7'd64 - valid_count);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle == (valid_reg == '0));

  // Exactly one S3 result for every issue
  a_issue_once :
  assert property (@(posedge clk) disable iff (!rst_n) iss_fire |-> !looking[iss_idx]);

  a_s3_issued :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> looking[s3_idx]);

  for (genvar g = 0; g < N; g++) begin : g_lookup
    a_s3_returns :
    assert property (@(posedge clk) disable iff (!rst_n) look_cycles[g] < LOOKUP_BOUND);
  end

  // Only the oldest entry of a line is issued, and only as a head
  a_issue_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid |-> valid_reg[iss_idx] && !err_reg[iss_idx] && head_reg[iss_idx] &&
                    wait_reg[iss_idx] && !older_on_line);

  // Line queues
  a_one_head_a_line :
  assert property (@(posedge clk) disable iff (!rst_n) !head_twice);

  a_one_busy_a_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_busy_twice);

  a_links :
  assert property (@(posedge clk) disable iff (!rst_n) links_ok && preds_ok);

  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(link_oh));

  a_error_entry_unlinked :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire && alloc_err |=> valid_reg[$past(
      alloc_idx
  )] && !head_reg[$past(
      alloc_idx
  )]);

  // One state at a time
  for (genvar g = 0; g < N; g++) begin : g_state
    a_one_state :
    assert property (@(posedge clk) disable iff (!rst_n) valid_reg[g] && !err_reg[g] |-> $onehot(
        {wait_reg[g], flight_reg[g], park_reg[g], active_reg[g]}
    ));
  end

  // Retire only with nothing outstanding
  a_retire_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(retire_oh));

  a_retire_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> valid_reg[retire_idx] && cmp_seen[retire_idx] &&
                       !snp_wait[retire_idx] && !rd_open[retire_idx] &&
                       !wr_open[retire_idx] && !rd_planned[retire_idx] &&
                       !wr_planned[retire_idx] && !ack_wait[retire_idx] &&
                       !looking[retire_idx]);

  // The entry, and so its home ID and snoop ID, stays taken until its
  // completion has left on m_cmp
  a_cmp_left_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_left_valid |-> cmp_inside[cmp_left_idx]);

  a_retire_cmp_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> !cmp_inside[retire_idx]);

  a_alloc_cmp_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ready |-> !cmp_inside[alloc_idx]);

  // Retires take turns, so a ready entry waits less than one round
  int unsigned retire_wait[N];

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !retire_req[i] || retire_oh[i]) retire_wait[i] <= 0;
      else retire_wait[i] <= retire_wait[i] + 1;
    end
  end

  for (genvar g = 0; g < N; g++) begin : g_retire_turn
    a_retire_turn :
    assert property (@(posedge clk) disable iff (!rst_n) retire_wait[g] < N);
  end

  // Completions name a valid entry that has not completed yet
  a_cmp_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid |-> valid_reg[cmp_idx] && !cmp_seen[cmp_idx] &&
                    (err_reg[cmp_idx] || !snp_wait[cmp_idx]));

  a_cmp_error_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && err_reg[cmp_idx] |-> cmp_err && cmp_grant == GRANT_I);

  a_slice_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_valid |-> active_reg[ar_idx] && !rd_open[ar_idx]) and
      (aw_valid |-> active_reg[aw_idx] && !wr_open[aw_idx]));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {alloc_ready, iss_valid, ar_valid, aw_valid, cmp_valid, idle, err_valid, free_count,
       resv_valid}
  ));

  // ---------------------------------------------------------------------
  // Reservation of the bounded waits

  // Own record of the waits: from a lookup that parks for a way or a BIB
  // entry until one that ends active or parked on the line's BIB entry
  logic [N-1:0] waits;
  logic         holder_rel;
  logic [   5:0] h;
  logic [N-1:0] h_oh;

  assign h = resv_idx;
  assign h_oh = resv_valid ? (64'd1 << resv_idx) : '0;
  assign holder_rel = resv_valid && s3_valid && s3_idx == h &&
      (s3_out == OUT_ACTIVE || s3_out == OUT_PARK_BIB);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waits <= '0;
    end else if (s3_valid) begin
      if (s3_out == OUT_PARK_SET || s3_out == OUT_PARK_FULL) waits[s3_idx] <= 1'b1;
      else waits[s3_idx] <= 1'b0;
    end
  end

  // Ways of the holder's set held by active entries
  logic [15:0] h_ways_held;

  always_comb begin
    h_ways_held = '0;
    for (int i = 0; i < N; i++) begin
      if (active_reg[i] && plan_reg[i][PLAN_WAY_VALID] && laddr_reg[i][SET_W-1:0] == resv_set) begin
        h_ways_held[plan_reg[i][PLAN_WAY+:4]] = 1'b1;
      end
    end
  end

  // Oldest first: no waiting entry is older than the holder when it takes
  // the reservation. One that starts to wait later waits for this holder.
  logic older_waits;

  always_comb begin
    older_waits = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (waits[i] && i[5:0] != h && stamp[i] < stamp[h]) older_waits = 1'b1;
    end
  end

  a_waits_exact :
  assert property (@(posedge clk) disable iff (!rst_n) res_waiting == waits);

  a_waits_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (waits & ~(valid_reg & ~err_reg & head_reg & ~active_reg)) == '0);

  a_one_holder :
  assert property (@(posedge clk) disable iff (!rst_n) res_holder == h_oh);

  a_holder_waits :
  assert property (@(posedge clk) disable iff (!rst_n) resv_valid |-> waits[h]);

  a_holder_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      resv_valid && !$past(resv_valid) |-> !older_waits);

  // Given in the cycle after one in which none holds it and entries wait,
  // kept until a lookup of the holder ends its wait, and free for exactly
  // one cycle after that release when entries wait
  a_given :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(resv_valid) |-> resv_valid == (waits != '0));

  a_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      resv_valid && !holder_rel |=> resv_valid && resv_idx == $past(resv_idx));

  a_released :
  assert property (@(posedge clk) disable iff (!rst_n) holder_rel |-> res_release ##1 !resv_valid);

  a_release_only :
  assert property (@(posedge clk) disable iff (!rst_n) res_release |-> holder_rel);

  // Wake-ups. The new holder is looked up at once, the release wakes every
  // waiting entry, and while the reservation is held no other waiting entry
  // is woken.
  a_holder_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      resv_valid && !$past(resv_valid) |-> !park_reg[h]);

  a_release_wakes :
  assert property (@(posedge clk) disable iff (!rst_n)
      holder_rel |=> ($past(park_reg & waits) & park_reg) == '0);

  a_held_no_wake :
  assert property (@(posedge clk) disable iff (!rst_n)
      resv_valid && !holder_rel |=> ($past(park_reg & waits & ~h_oh) & ~park_reg) == '0);

  // No waiting entry is left without a wake-up: parked for a resource while
  // no entry holds the reservation lasts one cycle, because it is then given
  a_no_stranded_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      !resv_valid && (park_reg & waits) != '0 |=> resv_valid);

  // Bounds. The holder is parked for a way only while every way of its set is
  // held, and a BIB free while it holds leaves it not parked for the BIB.
  a_holder_parked_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      resv_valid && park_reg[h] && why_reg[h] == OUT_PARK_SET |-> &h_ways_held);

  a_holder_bib_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      resv_valid && bib_free_valid |=> !(resv_valid && resv_idx == $past(resv_idx)) ||
                                        !(park_reg[h] && why_reg[h] == OUT_PARK_FULL));

  // The holder allocates at most two of its own lookups after a way of its
  // set is freed while it holds the reservation (a retire of an entry that
  // held a way there): the lookup in flight may still find the set busy and
  // is repeated, and no lookup issued after the free finds it busy, because
  // no other lookup may touch the set.
  logic       way_free_seen;
  logic [1:0] way_results;
  logic       look_after_way;

  always_ff @(posedge clk) begin
    if (!rst_n || !resv_valid || holder_rel) begin
      way_free_seen <= 1'b0;
      way_results <= '0;
      look_after_way <= 1'b0;
    end else begin
      if (!(&h_ways_held)) way_free_seen <= 1'b1;
      if (iss_fire && iss_idx == h) look_after_way <= way_free_seen || !(&h_ways_held);
      if (s3_valid && s3_idx == h && way_free_seen && way_results != 2'd3) begin
        way_results <= way_results + 2'd1;
      end
    end
  end

  a_way_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && resv_valid && s3_idx == h && way_free_seen && way_results >= 2'd1 |->
      s3_out != OUT_PARK_SET);

  a_way_first_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && resv_valid && s3_idx == h && look_after_way |-> s3_out != OUT_PARK_SET);

  // The set of the holder only frees up while it holds
  a_way_monotone :
  assert property (@(posedge clk) disable iff (!rst_n)
      resv_valid && !holder_rel && !(&h_ways_held) |=> !resv_valid || (&h_ways_held) == 1'b0);

endmodule

bind atc_hn_tracker atc_hn_tracker_chk #(.SET_W(SET_W)) u_chk (.*);
