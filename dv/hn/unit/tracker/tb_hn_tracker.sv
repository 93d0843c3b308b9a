// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl -GSET_W=2 --top-module tb_hn_tracker -Mdir build/hn_tracker -o Vtb_hn_tracker rtl/atc_hn_issue.v rtl/atc_hn_resv.v rtl/atc_hn_tracker.v dv/hn/checkers/atc_hn_tracker_chk.sv dv/hn/unit/tracker/tb_hn_tracker.sv && build/hn_tracker/Vtb_hn_tracker +seed=1 +verilator+rand+reset+2
// Tests: random queue park full errors directed resv resv_bib turns

module tb_hn_tracker #(
    parameter SET_W = 2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_hn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int N = HN_TRK;

  // Entry states of the model
  localparam int M_WAIT = 0;
  localparam int M_FLIGHT = 1;
  localparam int M_PARK = 2;
  localparam int M_ACTIVE = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic                    alloc_valid;
  logic                    alloc_ready;
  logic [    HN_TRK_W-1:0] alloc_idx;
  logic [ HN_REQ_OP_W-1:0] alloc_op;
  logic [   HN_NODE_W-1:0] alloc_src;
  logic [    HN_TXN_W-1:0] alloc_txn;
  logic [  HN_LADDR_W-1:0] alloc_laddr;
  logic [    HN_CLS_W-1:0] alloc_cls;
  logic                    alloc_err;
  logic [      HN_TRK_W:0] free_count;
  logic                    iss_valid;
  logic                    iss_ready;
  logic [    HN_TRK_W-1:0] iss_idx;
  logic [ HN_REQ_OP_W-1:0] iss_op;
  logic [   HN_NODE_W-1:0] iss_src;
  logic [  HN_LADDR_W-1:0] iss_laddr;
  logic [    HN_CLS_W-1:0] iss_cls;
  logic [       SET_W-1:0] busy_set;
  logic [     HN_WAYS-1:0] busy_ways;
  logic                    s3_valid;
  logic [    HN_TRK_W-1:0] s3_idx;
  logic [    HN_OUT_W-1:0] s3_out;
  logic [    HN_BIB_W-1:0] s3_bib_idx;
  logic [   HN_PLAN_W-1:0] s3_plan;
  logic                    bib_free_valid;
  logic [    HN_BIB_W-1:0] bib_free_idx;
  logic                    snp_done_valid;
  logic [    HN_SID_W-1:0] snp_done_id;
  logic                    snp_done_data;
  logic                    snp_done_dirty;
  logic                    ar_valid;
  logic                    ar_ready;
  logic [    HN_TRK_W-1:0] ar_idx;
  logic [  HN_LADDR_W-1:0] ar_laddr;
  logic [    HN_CLS_W-1:0] ar_cls;
  logic                    aw_valid;
  logic                    aw_ready;
  logic [    HN_TRK_W-1:0] aw_idx;
  logic [  HN_LADDR_W-1:0] aw_laddr;
  logic [    HN_CLS_W-1:0] aw_cls;
  logic                    rd_done_valid;
  logic [    HN_SID_W-1:0] rd_done_id;
  logic                    rd_done_err;
  logic                    wr_done_valid;
  logic [    HN_SID_W-1:0] wr_done_id;
  logic                    wr_done_err;
  logic                    cmp_valid;
  logic                    cmp_ready;
  logic [    HN_TRK_W-1:0] cmp_idx;
  logic [   HN_NODE_W-1:0] cmp_node;
  logic [    HN_TXN_W-1:0] cmp_txn;
  logic                    cmp_op;
  logic [  HN_GRANT_W-1:0] cmp_grant;
  logic                    cmp_err;
  logic                    cmp_left_valid;
  logic [    HN_TRK_W-1:0] cmp_left_idx;
  logic                    ack_valid;
  logic [    HN_TRK_W-1:0] ack_idx;
  logic                    idle;
  logic                    err_valid;
  logic [HN_ERR_REC_W-1:0] err_rec;
  logic                    ret_valid;
  logic [    HN_TRK_W-1:0] ret_idx;
  logic                    resv_valid;
  logic [    HN_TRK_W-1:0] resv_idx;
  logic [       SET_W-1:0] resv_set;

  atc_hn_tracker #(
      .SET_W(SET_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (alloc_valid),
      .alloc_ready   (alloc_ready),
      .alloc_idx     (alloc_idx),
      .alloc_op      (alloc_op),
      .alloc_src     (alloc_src),
      .alloc_txn     (alloc_txn),
      .alloc_laddr   (alloc_laddr),
      .alloc_cls     (alloc_cls),
      .alloc_err     (alloc_err),
      .free_count    (free_count),
      .iss_valid     (iss_valid),
      .iss_ready     (iss_ready),
      .iss_idx       (iss_idx),
      .iss_op        (iss_op),
      .iss_src       (iss_src),
      .iss_laddr     (iss_laddr),
      .iss_cls       (iss_cls),
      .busy_set      (busy_set),
      .busy_ways     (busy_ways),
      .s3_valid      (s3_valid),
      .s3_idx        (s3_idx),
      .s3_out        (s3_out),
      .s3_bib_idx    (s3_bib_idx),
      .s3_plan       (s3_plan),
      .bib_free_valid(bib_free_valid),
      .bib_free_idx  (bib_free_idx),
      .snp_done_valid(snp_done_valid),
      .snp_done_id   (snp_done_id),
      .snp_done_data (snp_done_data),
      .snp_done_dirty(snp_done_dirty),
      .ar_valid      (ar_valid),
      .ar_ready      (ar_ready),
      .ar_idx        (ar_idx),
      .ar_laddr      (ar_laddr),
      .ar_cls        (ar_cls),
      .aw_valid      (aw_valid),
      .aw_ready      (aw_ready),
      .aw_idx        (aw_idx),
      .aw_laddr      (aw_laddr),
      .aw_cls        (aw_cls),
      .rd_done_valid (rd_done_valid),
      .rd_done_id    (rd_done_id),
      .rd_done_err   (rd_done_err),
      .wr_done_valid (wr_done_valid),
      .wr_done_id    (wr_done_id),
      .wr_done_err   (wr_done_err),
      .cmp_valid     (cmp_valid),
      .cmp_ready     (cmp_ready),
      .cmp_idx       (cmp_idx),
      .cmp_node      (cmp_node),
      .cmp_txn       (cmp_txn),
      .cmp_op        (cmp_op),
      .cmp_grant     (cmp_grant),
      .cmp_err       (cmp_err),
      .cmp_left_valid(cmp_left_valid),
      .cmp_left_idx  (cmp_left_idx),
      .ack_valid     (ack_valid),
      .ack_idx       (ack_idx),
      .idle          (idle),
      .err_valid     (err_valid),
      .err_rec       (err_rec),
      .ret_valid     (ret_valid),
      .ret_idx       (ret_idx),
      .resv_valid    (resv_valid),
      .resv_idx      (resv_idx),
      .resv_set      (resv_set)
  );

  // ---------------------------------------------------------------------
  // Test knobs, in percent

  string test_name;
  int seed = 1;
  int cycles = 20000;
  int p_alloc = 40;
  int p_alloc_err = 0;
  int p_iss_ready = 80;
  int p_park_bib = 10;
  int p_park_set = 10;
  int p_park_full = 10;
  int p_snp = 50;
  int p_ar_ready = 80;
  int p_aw_ready = 80;
  int p_cmp_ready = 80;
  int p_rd_err = 0;
  int p_wr_err = 0;
  int p_bad_ack = 0;
  int p_bib_busy = 20;
  int p_bib_free = 10;
  int p_foreign = 5;
  int lines = 8;
  int classes = 16;
  int max_delay = 12;
  int cmp_delay = 6;
  int p_cmp_quick = 30;
  int extra_lookup = 2;
  // Reservation tests: lines of one set, plans that take the lowest free
  // way, and lookups that need a BIB entry
  bit one_set = 0;
  bit fill_ways = 0;
  int p_need_bib = 0;
  // Turns test: in windows of this many cycles the slice takes reads, then
  // writes, at a quarter of the rate, and then both at the full rate
  int slow_window = 0;
  int errors = 0;

  task automatic fail(string what);
    errors++;
    $error("%0t: %s", $time, what);
    if (errors >= 10) $fatal(1, "FAIL: too many mismatches");
  endtask

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // ---------------------------------------------------------------------
  // Behavioural model of the tracker rules

  bit m_valid[N];
  bit m_err[N];
  int m_op[N];
  int m_src[N];
  int m_txn[N];
  bit [HN_LADDR_W-1:0] m_laddr[N];
  int m_cls[N];
  longint m_stamp[N];
  int m_state[N];
  bit m_woken[N];
  bit m_woken_res[N];
  int m_why[N];
  // Reservation: entries that wait for a way or a BIB entry, and the holder
  bit m_wres[N];
  bit m_hold;
  int m_holder;
  bit m_holder_bib_freed;
  int m_bib[N];
  bit [HN_PLAN_W-1:0] m_plan[N];
  bit m_snp_pend[N];
  bit m_dirty[N];
  bit m_rd_need[N];
  bit m_rd_out[N];
  bit m_rd_err[N];
  bit m_wr_need[N];
  bit m_wr_out[N];
  bit m_wr_err[N];
  bit m_cmp_sent[N];
  bit m_cmp_out[N];
  bit m_ack_need[N];
  int m_line_q[bit [HN_LADDR_W-1:0]][$];
  longint m_alloc_count;
  int m_last_cls = HN_CLASSES - 1;

  // Offers of the previous cycle that were not taken
  bit held_iss;
  int held_iss_idx;
  bit held_ar;
  int held_ar_idx;
  bit held_aw;
  int held_aw_idx;
  bit held_cmp;
  int held_cmp_idx;
  bit err_due;
  bit [HN_ERR_REC_W-1:0] err_due_rec;
  int retired_last = -1;

  // Round-robin turns. While an entry asks in a channel, every other entry
  // of the channel can be served at most once before it.
  localparam int CHANNELS = 4;
  localparam int CH_AR = 0;
  localparam int CH_AW = 1;
  localparam int CH_CMP = 2;
  localparam int CH_RETIRE = 3;
  bit served_ahead[CHANNELS][N][N];
  int served_ahead_count[CHANNELS][N];
  int served_ahead_max[CHANNELS];
  int turn_misses[CHANNELS];

  function automatic string channel_name(int channel);
    case (channel)
      CH_AR: return "ar";
      CH_AW: return "aw";
      CH_CMP: return "completion";
      default: return "retire";
    endcase
  endfunction

  // One cycle of a channel: the entries that asked at its start, and the
  // entry served, if any. Only the first miss of a channel is reported. The
  // largest count of entries served ahead of an entry in the top quarter is
  // kept for the cover.
  task automatic check_turn(int channel, bit asks[N], bit served, int served_idx);
    for (int i = 0; i < N; i++) begin
      if (!asks[i] || (served && served_idx == i)) begin
        served_ahead[channel][i] = '{default: 0};
        served_ahead_count[channel][i] = 0;
      end else if (served) begin
        if (served_ahead[channel][i][served_idx]) begin
          if (turn_misses[channel] == 0) begin
            fail($sformatf("%s: entry %0d served again while entry %0d waited for %0d turns",
                           channel_name(channel), served_idx, i, served_ahead_count[channel][i]));
          end
          turn_misses[channel]++;
        end
        served_ahead[channel][i][served_idx] = 1;
        served_ahead_count[channel][i]++;
        if (i >= N - N / 4 && served_ahead_count[channel][i] > served_ahead_max[channel]) begin
          served_ahead_max[channel] = served_ahead_count[channel][i];
        end
      end
    end
  endtask

  // Cover counts
  int cov_issue;
  int cov_queue3;
  int cov_queue3_classes;
  int cov_park[4];
  int cov_wake[4];
  int cov_requeue_issue;
  int cov_requeue_flight;
  int cov_requeue_s3;
  int cov_reuse;
  int cov_err_entry;
  int cov_ack_bad;
  int cov_rd_kind[4];
  int cov_wr_kind[4];
  int cov_wr_dirty_done;
  int cov_rd_nodata_read;
  int cov_rd_err_cmp;
  int cov_wr_err_cmp;
  int cov_grant_m;
  int cov_retire;
  int cov_cmp_held;
  int cov_cmp_b2b;
  int cov_full;
  int issue_order_bad;
  int cov_assign;
  int cov_release;
  int cov_release_bib;
  int cov_assign_parked;
  int cov_assign_flight;
  int cov_release_wakes;
  int cov_held_parks;
  int cov_holder_set_park;
  int cov_holder_full_park;
  int cov_holder_way_after_park;
  int cov_holder_bib_after_park;
  bit holder_parked_set;
  bit holder_parked_full;

  // Issue order of every line, checked against allocation order
  longint line_last_issued_stamp[bit [HN_LADDR_W-1:0]];

  function automatic bit is_head(int i);
    return m_valid[i] && !m_err[i] && m_line_q.exists(m_laddr[i]) && m_line_q[m_laddr[i]][0] == i;
  endfunction

  function automatic bit issue_ready(int i);
    return is_head(i) && m_state[i] == M_WAIT;
  endfunction

  function automatic bit cmp_ready_of(int i);
    bit plan_b = m_plan[i][PLAN_CMP_AFTER_B];
    if (!m_valid[i] || m_cmp_sent[i]) return 0;
    if (m_err[i]) return 1;
    return m_state[i] == M_ACTIVE && !m_snp_pend[i] && !m_rd_need[i] && !m_rd_out[i] &&
        !(plan_b && (m_wr_need[i] || m_wr_out[i]));
  endfunction

  function automatic bit retire_ready_of(int i, bit need_left = 1);
    if (!m_valid[i] || !m_cmp_sent[i] || (need_left && m_cmp_out[i]) || m_ack_need[i]) return 0;
    if (m_err[i]) return 1;
    return m_state[i] == M_ACTIVE && !m_snp_pend[i] && !m_rd_need[i] && !m_rd_out[i] &&
        !m_wr_need[i] && !m_wr_out[i];
  endfunction

  // Expected completion fields
  function automatic void cmp_expect(int i, output bit op, output int grant, output bit err);
    if (m_err[i]) begin
      op = (m_op[i] == REQ_READ_SHARED || m_op[i] == REQ_READ_UNIQUE || m_op[i] == REQ_READ_ONCE);
      grant = GRANT_I;
      err = 1;
    end else if (m_rd_err[i]) begin
      op = CMP_COMPDATA;
      grant = GRANT_I;
      err = 1;
    end else begin
      op = m_plan[i][PLAN_CMP_OP];
      grant = (m_plan[i][PLAN_M_IF_DIRTY] && m_dirty[i]) ? GRANT_M : m_plan[i][PLAN_GRANT+:2];
      err = m_plan[i][PLAN_CMP_AFTER_B] && m_wr_err[i];
    end
  endfunction

  // Classes round-robin after the last issued class, oldest first within one
  function automatic int expected_issue();
    for (int k = 1; k <= HN_CLASSES; k++) begin
      int c = (m_last_cls + k) % HN_CLASSES;
      int best = -1;
      for (int i = 0; i < N; i++) begin
        if (issue_ready(i) && m_cls[i] == c && (best < 0 || m_stamp[i] < m_stamp[best])) best = i;
      end
      if (best >= 0) return best;
    end
    return -1;
  endfunction

  function automatic bit [HN_WAYS-1:0] expected_busy(bit [SET_W-1:0] set);
    bit [HN_WAYS-1:0] ways = '0;
    for (int i = 0; i < N; i++) begin
      if (m_valid[i] && m_state[i] == M_ACTIVE && m_plan[i][PLAN_WAY_VALID] &&
          m_laddr[i][SET_W-1:0] == set) begin
        ways[m_plan[i][PLAN_WAY+:HN_WAY_W]] = 1'b1;
      end
    end
    return ways;
  endfunction

  // Line k of a test sits in one of four sets (two at SET_W 1), so that
  // lines meet in a set at every set count
  function automatic bit [HN_LADDR_W-1:0] line_addr(int k);
    int set_bits = (SET_W < 2 || one_set) ? (one_set ? 0 : SET_W) : 2;
    bit [HN_LADDR_W-1:0] laddr;
    laddr = HN_LADDR_W'(k >> set_bits) << SET_W;
    laddr = laddr | HN_LADDR_W'(k & ((1 << set_bits) - 1));
    laddr[28+:8] = 8'h5a;
    return laddr;
  endfunction

  function automatic int free_entries();
    int n = 0;
    for (int i = 0; i < N; i++) if (!m_valid[i]) n++;
    return n;
  endfunction

  function automatic int lowest_free();
    for (int i = 0; i < N; i++) if (!m_valid[i]) return i;
    return -1;
  endfunction

  function automatic bit set_has_holder(bit [SET_W-1:0] set);
    return expected_busy(set) != '0;
  endfunction

  // ---------------------------------------------------------------------
  // Outside units

  typedef struct {
    longint due;
    int id;
    bit flag_a;
    bit flag_b;
  } event_t;

  event_t snp_q[$];
  event_t rd_q[$];
  event_t wr_q[$];
  event_t ack_q[$];
  event_t look_q[$];
  event_t cmp_q[$];
  bit cmp_left_last;
  longint now;
  bit bib_busy[HN_BIB];

  // Scripted S3 results of directed tests, by line
  typedef struct {
    int out;
    int bib;
    bit [HN_PLAN_W-1:0] plan;
  } result_t;
  result_t script[bit [HN_LADDR_W-1:0]][$];

  function automatic void push_event(ref event_t q[$], event_t e);
    int k = 0;
    while (k < q.size() && q[k].due <= e.due) k++;
    q.insert(k, e);
  endfunction

  // Entry with its completion in the completion unit, taken from the unit's
  // own queue and not from the model
  function automatic bit cmp_inside(int i);
    if (cmp_left_valid && cmp_left_idx == i) return 1;
    foreach (cmp_q[k]) if (cmp_q[k].id == i) return 1;
    return 0;
  endfunction

  function automatic bit [HN_PLAN_W-1:0] random_plan();
    bit [HN_PLAN_W-1:0] plan = '0;
    plan[PLAN_SNP] = chance(p_snp);
    plan[PLAN_RD+:2] = $urandom_range(2);
    plan[PLAN_WR+:2] = $urandom_range(3);
    plan[PLAN_CMP_OP] = $urandom_range(1);
    plan[PLAN_GRANT+:2] = $urandom_range(3);
    plan[PLAN_M_IF_DIRTY] = chance(30);
    plan[PLAN_CMP_AFTER_B] = chance(40);
    plan[PLAN_ACK] = chance(50);
    plan[PLAN_WAY_VALID] = chance(70);
    plan[PLAN_WAY+:4] = $urandom_range(15);
    return plan;
  endfunction

  function automatic int busy_bib();
    int list[$];
    for (int b = 0; b < HN_BIB; b++) if (bib_busy[b]) list.push_back(b);
    if (list.size() == 0) return -1;
    return list[$urandom_range(list.size()-1)];
  endfunction

  // Lowest way of a set that no active entry holds
  function automatic int lowest_free_way(bit [HN_WAYS-1:0] busy);
    for (int w = 0; w < HN_WAYS; w++) if (!busy[w]) return w;
    return -1;
  endfunction

  // S3 result of a lookup. The pipeline's reservation rules hold: while an
  // entry holds the reservation, every other lookup of its set waits, and
  // the holder's lookups park for a way only while every way of its set is
  // held, and for the BIB only until a BIB entry is freed.
  function automatic result_t lookup_result(int i);
    result_t r;
    int roll;
    int b;
    bit [SET_W-1:0] set = m_laddr[i][SET_W-1:0];
    bit [HN_WAYS-1:0] busy = expected_busy(set);
    bit holder = m_hold && m_holder == i;
    bit other = m_hold && m_holder != i;
    if (script.exists(m_laddr[i]) && script[m_laddr[i]].size() != 0) begin
      return script[m_laddr[i]].pop_front();
    end
    r.out = OUT_ACTIVE;
    r.bib = 0;
    r.plan = random_plan();
    b = busy_bib();
    if (fill_ways && lowest_free_way(busy) >= 0) begin
      r.plan[PLAN_WAY_VALID] = 1;
      r.plan[PLAN_WAY+:4] = lowest_free_way(busy);
    end
    if (other && m_laddr[m_holder][SET_W-1:0] == set) begin
      if (b >= 0 && chance(10)) begin
        r.out = OUT_PARK_BIB;
        r.bib = b;
      end else begin
        r.out = OUT_PARK_SET;
      end
      return r;
    end
    roll = $urandom_range(99);
    if (roll < p_park_bib) begin
      // The holder's line too may have been evicted while it waited
      if (b >= 0) begin
        r.out = OUT_PARK_BIB;
        r.bib = b;
      end
    end else if (roll < p_park_bib + p_park_set) begin
      if (holder ? busy == '1 : set_has_holder(set)) r.out = OUT_PARK_SET;
    end else if (roll < p_park_bib + p_park_set + p_park_full) begin
      if (b >= 0 && !(holder && m_holder_bib_freed)) begin
        r.out = OUT_PARK_FULL;
        r.bib = $urandom_range(HN_BIB - 1);
      end
    end
    if (r.out == OUT_ACTIVE && fill_ways && busy == '1) r.out = OUT_PARK_SET;
    if (r.out == OUT_ACTIVE && other && chance(p_need_bib)) r.out = OUT_PARK_FULL;
    return r;
  endfunction

  // ---------------------------------------------------------------------
  // Inputs of one cycle


  task automatic drive();
    int b;

    // Intake
    alloc_valid = chance(p_alloc);
    alloc_op = $urandom_range(6);
    alloc_src = $urandom_range(31);
    alloc_txn = $urandom_range(255);
    alloc_laddr = line_addr($urandom_range(lines - 1));
    alloc_cls = $urandom_range(classes - 1);
    alloc_err = chance(p_alloc_err);
    if (alloc_err && chance(30)) alloc_op = 3'd7;

    // Filter pipeline
    iss_ready = chance(p_iss_ready);
    busy_set = $urandom_range((1 << SET_W) - 1);
    s3_valid = 0;
    s3_idx = 0;
    s3_out = OUT_ACTIVE;
    s3_bib_idx = 0;
    s3_plan = '0;
    if (look_q.size() != 0 && look_q[0].due <= now) begin
      result_t r = lookup_result(look_q[0].id);
      s3_valid = 1;
      s3_idx = look_q[0].id;
      s3_out = r.out;
      s3_bib_idx = r.bib;
      s3_plan = r.plan;
      void'(look_q.pop_front());
    end

    // BIB
    bib_free_valid = 0;
    bib_free_idx   = 0;
    if (chance(p_bib_free)) begin
      b = busy_bib();
      if (b >= 0) begin
        bib_free_valid = 1;
        bib_free_idx   = b;
      end
    end
    if (chance(p_bib_busy)) bib_busy[$urandom_range(HN_BIB-1)] = 1;

    // Snoop unit, memory manager and completion unit
    snp_done_valid = 0;
    snp_done_id = 0;
    snp_done_data = 0;
    snp_done_dirty = 0;
    if (snp_q.size() != 0 && snp_q[0].due <= now) begin
      snp_done_valid = 1;
      snp_done_id = snp_q[0].id;
      snp_done_data = snp_q[0].flag_a;
      snp_done_dirty = snp_q[0].flag_b;
      void'(snp_q.pop_front());
    end else if (chance(p_foreign)) begin
      snp_done_valid = 1;
      snp_done_id = HN_BIB_BASE + $urandom_range(HN_BIB - 1);
      snp_done_data = chance(50);
      snp_done_dirty = chance(50);
    end
    ar_ready = chance(p_ar_ready);
    aw_ready = chance(p_aw_ready);
    rd_done_valid = 0;
    rd_done_id = 0;
    rd_done_err = 0;
    if (rd_q.size() != 0 && rd_q[0].due <= now) begin
      rd_done_valid = 1;
      rd_done_id = rd_q[0].id;
      rd_done_err = rd_q[0].flag_a;
      void'(rd_q.pop_front());
    end
    wr_done_valid = 0;
    wr_done_id = 0;
    wr_done_err = 0;
    if (wr_q.size() != 0 && wr_q[0].due <= now) begin
      wr_done_valid = 1;
      wr_done_id = wr_q[0].id;
      wr_done_err = wr_q[0].flag_a;
      void'(wr_q.pop_front());
    end else if (chance(p_foreign)) begin
      wr_done_valid = 1;
      wr_done_id = HN_BIB_BASE + $urandom_range(HN_BIB - 1);
      wr_done_err = chance(50);
    end
    cmp_ready = chance(p_cmp_ready);

    // One completion a cycle leaves on m_cmp, in the order of the cycles they
    // are due. A later completion can pass an earlier one, which the real
    // unit never does, because the tracker must not depend on that order.
    cmp_left_valid = 0;
    cmp_left_idx = 0;
    if (cmp_q.size() != 0 && cmp_q[0].due <= now) begin
      cmp_left_valid = 1;
      cmp_left_idx = cmp_q[0].id;
      void'(cmp_q.pop_front());
    end
    ack_valid = 0;
    ack_idx   = 0;
    if (ack_q.size() != 0 && ack_q[0].due <= now) begin
      ack_valid = 1;
      ack_idx   = ack_q[0].id;
      void'(ack_q.pop_front());
    end else if (chance(p_bad_ack)) begin
      ack_valid = 1;
      ack_idx   = $urandom_range(N - 1);
    end
  endtask

  // ---------------------------------------------------------------------
  // Outputs of one cycle against the model, then the model's next state

  task automatic check_and_step();
    bit alloc_fire;
    bit iss_fire;
    bit ar_fire;
    bit aw_fire;
    bit cmp_fire;
    bit retire_valid;
    int retire_idx;
    bit wake_event;
    int expect_iss;
    bit any;
    bit op;
    int grant;
    bit err;
    bit parked_at_start[N];
    bit [SET_W-1:0] retire_set;
    bit retire_way;
    bit res_release;
    int res_assign;
    bit wres_next[N];
    bit res_ok[N];
    bit res_ev[N];
    bit asks[N];

    // Allocation side
    if (alloc_ready !== (free_entries() != 0)) fail("alloc_ready");
    if (alloc_ready && alloc_idx !== lowest_free())
      fail($sformatf("alloc_idx %0d, expected %0d", alloc_idx, lowest_free()));
    if (free_count !== free_entries())
      fail($sformatf("free_count %0d, expected %0d", free_count, free_entries()));
    if (idle !== (free_entries() == N)) fail("idle");
    if (free_entries() == 0) cov_full++;

    // Reservation
    if (resv_valid !== m_hold) begin
      fail($sformatf("resv_valid %0b, expected %0b", resv_valid, m_hold));
    end else if (m_hold && (resv_idx !== m_holder ||
                            resv_set !== m_laddr[m_holder][SET_W-1:0])) begin
      fail($sformatf("reservation held by %0d, expected %0d", resv_idx, m_holder));
    end

    // Issue
    if (held_iss) expect_iss = held_iss_idx;
    else expect_iss = expected_issue();
    if (iss_valid !== (expect_iss >= 0))
      fail($sformatf("iss_valid %0b, expected entry %0d", iss_valid, expect_iss));
    else if (iss_valid) begin
      if (iss_idx !== expect_iss) fail($sformatf("iss_idx %0d, expected %0d", iss_idx, expect_iss));
      else if (iss_op !== m_op[expect_iss] || iss_src !== m_src[expect_iss] ||
               iss_laddr !== m_laddr[expect_iss] || iss_cls !== m_cls[expect_iss]) begin
        fail("iss fields");
      end
    end

    // Busy ways
    if (busy_ways !== expected_busy(busy_set))
      fail($sformatf("busy_ways %h, expected %h", busy_ways, expected_busy(busy_set)));

    // Slice reads and writes
    any = 0;
    for (int i = 0; i < N; i++) if (m_rd_need[i]) any = 1;
    if (ar_valid !== any) fail($sformatf("ar_valid %0b, expected %0b", ar_valid, any));
    else if (ar_valid) begin
      if (held_ar && ar_idx !== held_ar_idx) fail("ar not held");
      if (!m_rd_need[ar_idx]) fail($sformatf("ar for entry %0d without a read", ar_idx));
      if (ar_laddr !== m_laddr[ar_idx] || ar_cls !== m_cls[ar_idx]) fail("ar fields");
    end
    any = 0;
    for (int i = 0; i < N; i++) if (m_wr_need[i]) any = 1;
    if (aw_valid !== any) fail($sformatf("aw_valid %0b, expected %0b", aw_valid, any));
    else if (aw_valid) begin
      if (held_aw && aw_idx !== held_aw_idx) fail("aw not held");
      if (!m_wr_need[aw_idx]) fail($sformatf("aw for entry %0d without a write", aw_idx));
      if (aw_laddr !== m_laddr[aw_idx] || aw_cls !== m_cls[aw_idx]) fail("aw fields");
    end

    // Completions
    any = 0;
    for (int i = 0; i < N; i++) if (cmp_ready_of(i)) any = 1;
    if (cmp_valid !== any) fail($sformatf("cmp_valid %0b, expected %0b", cmp_valid, any));
    else if (cmp_valid) begin
      if (held_cmp && cmp_idx !== held_cmp_idx) fail("cmp not held");
      if (!cmp_ready_of(cmp_idx)) fail($sformatf("completion of entry %0d not due", cmp_idx));
      cmp_expect(cmp_idx, op, grant, err);
      if (cmp_node !== m_src[cmp_idx] || cmp_txn !== m_txn[cmp_idx] || cmp_op !== op ||
          cmp_grant !== grant || cmp_err !== err) begin
        fail($sformatf(
             "cmp fields of entry %0d: op %0b grant %0d err %0b, expected %0b %0d %0b",
             cmp_idx,
             cmp_op,
             cmp_grant,
             cmp_err,
             op,
             grant,
             err
             ));
      end
    end

    // CompAck error of the previous cycle
    if (err_valid !== err_due) fail($sformatf("err_valid %0b, expected %0b", err_valid, err_due));
    else if (err_valid && err_rec !== err_due_rec) fail("err_rec");

    // Retire: the choice among ready entries is free, so we read it and
    // check that it was allowed
    retire_valid = dut.retire_valid;
    retire_idx = dut.retire_idx;
    any = 0;
    for (int i = 0; i < N; i++) if (retire_ready_of(i)) any = 1;
    if (retire_valid !== any) fail($sformatf("retire %0b, expected %0b", retire_valid, any));
    if (retire_valid && !retire_ready_of(retire_idx))
      fail($sformatf("entry %0d retired early", retire_idx));
    for (int i = 0; i < N; i++) if (retire_ready_of(i, 0) && !retire_ready_of(i)) cov_cmp_held++;

    // Entries whose completion has not left on m_cmp
    if (retire_valid && cmp_inside(retire_idx))
      fail($sformatf("entry %0d retired before its completion left", retire_idx));
    if (alloc_ready && cmp_inside(alloc_idx))
      fail($sformatf("entry %0d offered for allocation before its completion left", alloc_idx));

    // Handshakes
    alloc_fire = alloc_valid && alloc_ready;
    iss_fire = iss_valid && iss_ready;
    ar_fire = ar_valid && ar_ready;
    aw_fire = aw_valid && aw_ready;
    cmp_fire = cmp_valid && cmp_ready;
    wake_event = (retire_valid && any) || bib_free_valid;

    held_iss = iss_valid && !iss_ready;
    held_iss_idx = iss_idx;
    held_ar = ar_valid && !ar_ready;
    held_ar_idx = ar_idx;
    held_aw = aw_valid && !aw_ready;
    held_aw_idx = aw_idx;
    held_cmp = cmp_valid && !cmp_ready;
    held_cmp_idx = cmp_idx;

    // Turns in the four channels
    for (int i = 0; i < N; i++) asks[i] = m_rd_need[i];
    check_turn(CH_AR, asks, ar_fire, ar_idx);
    for (int i = 0; i < N; i++) asks[i] = m_wr_need[i];
    check_turn(CH_AW, asks, aw_fire, aw_idx);
    for (int i = 0; i < N; i++) asks[i] = cmp_ready_of(i);
    check_turn(CH_CMP, asks, cmp_fire, cmp_idx);
    for (int i = 0; i < N; i++) asks[i] = retire_ready_of(i);
    check_turn(CH_RETIRE, asks, retire_valid && any, retire_idx);

    for (int i = 0; i < N; i++) parked_at_start[i] = m_valid[i] && m_state[i] == M_PARK;

    // Reservation: released by a result of the holder that ends its wait,
    // given while none holds it to the oldest entry that waits after this
    // cycle's result. While it is held, retires and BIB frees wake only the
    // holder; the release wakes every waiting entry, and the new holder is
    // woken at once.
    res_release = m_hold && s3_valid && s3_idx == m_holder &&
        (s3_out == OUT_ACTIVE || s3_out == OUT_PARK_BIB);
    wres_next = m_wres;
    if (s3_valid) wres_next[s3_idx] = s3_out == OUT_PARK_SET || s3_out == OUT_PARK_FULL;
    res_assign = -1;
    if (!m_hold) begin
      for (int i = 0; i < N; i++) begin
        if (wres_next[i] && (res_assign < 0 || m_stamp[i] < m_stamp[res_assign])) res_assign = i;
      end
    end
    for (int i = 0; i < N; i++) begin
      res_ok[i] = !m_hold || m_holder == i;
      res_ev[i] = (wake_event && res_ok[i]) || res_release || res_assign == i;
    end
    if (res_release) begin
      cov_release++;
      if (s3_out == OUT_PARK_BIB) cov_release_bib++;
      if (s3_out == OUT_ACTIVE && holder_parked_set) cov_holder_way_after_park++;
      if (s3_out == OUT_ACTIVE && holder_parked_full) cov_holder_bib_after_park++;
      for (int i = 0; i < N; i++) if (parked_at_start[i] && m_wres[i]) cov_release_wakes++;
    end
    if (res_assign >= 0) begin
      cov_assign++;
      if (parked_at_start[res_assign]) cov_assign_parked++;
      if (m_state[res_assign] == M_FLIGHT) cov_assign_flight++;
    end

    // CompAck, against the state at the start of the cycle
    err_due = 0;
    if (ack_valid) begin
      if (m_valid[ack_idx] && m_ack_need[ack_idx]) begin
        m_ack_need[ack_idx] = 0;
      end else begin
        err_due = 1;
        err_due_rec = {ERR_ACK_UNEXPECTED, 5'd0, 2'b00, ack_idx[5:0], 39'd0};
        cov_ack_bad++;
      end
    end

    // Retire
    retire_way = 0;
    retire_set = '0;
    if (retire_valid && any) begin
      int r = retire_idx;
      cov_retire++;
      retire_way = !m_err[r] && m_plan[r][PLAN_WAY_VALID];
      retire_set = m_laddr[r][SET_W-1:0];
      if (!m_err[r]) begin
        if (m_line_q[m_laddr[r]][0] != r)
          fail($sformatf("entry %0d retired before its line head", r));
        void'(m_line_q[m_laddr[r]].pop_front());
        if (m_line_q[m_laddr[r]].size() == 0) m_line_q.delete(m_laddr[r]);
      end
      m_valid[r] = 0;
    end

    // Completion left
    if (cmp_left_valid) begin
      int i = cmp_left_idx;
      if (!m_cmp_out[i]) fail($sformatf("bench: completion of entry %0d left twice", i));
      m_cmp_out[i] = 0;
      if (cmp_left_last) cov_cmp_b2b++;

      // The requester sees the completion only now
      if (m_ack_need[i]) begin
        event_t e;
        e.due = now + 1 + $urandom_range(max_delay);
        e.id  = i;
        push_event(ack_q, e);
      end
    end
    cmp_left_last = cmp_left_valid;

    // Parked entries wake
    for (int i = 0; i < N; i++) begin
      if (parked_at_start[i]) begin
        bit wake = 0;
        case (m_why[i])
          OUT_PARK_BIB: wake = bib_free_valid && bib_free_idx == m_bib[i];
          OUT_PARK_SET: wake = retire_way && retire_set == m_laddr[i][SET_W-1:0] && res_ok[i];
          default: wake = bib_free_valid && res_ok[i];
        endcase
        if ((res_release && m_wres[i]) || res_assign == i) wake = 1;
        if (wake) begin
          m_state[i] = M_WAIT;
          cov_wake[m_why[i]]++;
        end
      end
    end

    // In-flight lookups see wake events
    for (int i = 0; i < N; i++) begin
      if (m_valid[i] && m_state[i] == M_FLIGHT && wake_event) m_woken[i] = 1;
      if (m_valid[i] && m_state[i] == M_FLIGHT && res_ev[i]) m_woken_res[i] = 1;
    end

    // S3 result
    if (s3_valid) begin
      int i = s3_idx;
      if (!m_valid[i] || m_state[i] != M_FLIGHT)
        fail($sformatf("bench: S3 for entry %0d not in flight", i));
      if (s3_out == OUT_ACTIVE) begin
        m_state[i] = M_ACTIVE;
        m_plan[i] = s3_plan;
        m_snp_pend[i] = s3_plan[PLAN_SNP];
        m_dirty[i] = 0;
        m_rd_err[i] = 0;
        m_wr_err[i] = 0;
        m_rd_need[i] = s3_plan[PLAN_RD+:2] == RD_NOW ||
            (s3_plan[PLAN_RD+:2] == RD_NODATA && !s3_plan[PLAN_SNP]);
        m_wr_need[i] = s3_plan[PLAN_WR+:2] == WR_NOW ||
            (s3_plan[PLAN_WR+:2] == WR_SNOOP && !s3_plan[PLAN_SNP]);
        cov_rd_kind[s3_plan[PLAN_RD+:2]]++;
        cov_wr_kind[s3_plan[PLAN_WR+:2]]++;
        if (s3_plan[PLAN_SNP]) begin
          event_t e;
          e.due = now + 1 + $urandom_range(max_delay);
          e.id = i;
          e.flag_a = chance(50);
          e.flag_b = e.flag_a && chance(50);
          push_event(snp_q, e);
        end
      end else begin
        cov_park[s3_out]++;
        if (m_hold && m_holder != i && (s3_out == OUT_PARK_SET || s3_out == OUT_PARK_FULL)) begin
          cov_held_parks++;
        end
        if (m_hold && m_holder == i && s3_out == OUT_PARK_SET) begin
          cov_holder_set_park++;
          holder_parked_set = 1;
        end
        if (m_hold && m_holder == i && s3_out == OUT_PARK_FULL) begin
          cov_holder_full_park++;
          holder_parked_full = 1;
        end
        if (s3_out == OUT_PARK_BIB ? (m_woken[i] || wake_event) : (m_woken_res[i] || res_ev[i])) begin
          m_state[i] = M_WAIT;
          if (wake_event) cov_requeue_s3++;
          else if (m_woken[i]) cov_requeue_flight++;
        end else begin
          m_state[i] = M_PARK;
          m_why[i]   = s3_out;
          m_bib[i]   = s3_bib_idx;
        end
      end
      m_woken[i] = 0;
      m_woken_res[i] = 0;
    end

    // Issue
    if (iss_fire) begin
      int i = iss_idx;
      m_state[i] = M_FLIGHT;
      m_woken[i] = wake_event;
      m_woken_res[i] = res_ev[i];
      if (wake_event) cov_requeue_issue++;
      m_last_cls = m_cls[i];
      cov_issue++;
      if (line_last_issued_stamp.exists(
              m_laddr[i]
          ) && line_last_issued_stamp[m_laddr[i]] > m_stamp[i]) begin
        issue_order_bad++;
        fail($sformatf("entry %0d issued after a younger entry of its line", i));
      end
      line_last_issued_stamp[m_laddr[i]] = m_stamp[i];
      begin
        event_t e;
        longint due = now + 3 + $urandom_range(extra_lookup);
        if (look_q.size() != 0 && look_q[$].due >= due) due = look_q[$].due + 1;
        e.due = due;
        e.id  = i;
        look_q.push_back(e);
      end
    end

    // Snoop done
    if (snp_done_valid && snp_done_id < N) begin
      int i = snp_done_id;
      if (!m_snp_pend[i]) fail("bench: snoop done for an entry without a snoop");
      m_snp_pend[i] = 0;
      m_dirty[i] = snp_done_dirty;
      if (m_plan[i][PLAN_RD+:2] == RD_NODATA && !snp_done_data) begin
        m_rd_need[i] = 1;
        cov_rd_nodata_read++;
      end
      if (m_plan[i][PLAN_WR+:2] == WR_SNOOP ||
          (m_plan[i][PLAN_WR+:2] == WR_DIRTY && snp_done_dirty)) begin
        m_wr_need[i] = 1;
        if (m_plan[i][PLAN_WR+:2] == WR_DIRTY) cov_wr_dirty_done++;
      end
    end

    // Slice responses
    if (rd_done_valid && rd_done_id < N) begin
      m_rd_out[rd_done_id] = 0;
      m_rd_err[rd_done_id] = rd_done_err;
    end
    if (wr_done_valid && wr_done_id < N) begin
      m_wr_out[wr_done_id] = 0;
      m_wr_err[wr_done_id] = wr_done_err;
    end
    if (ar_fire) begin
      event_t e;
      m_rd_need[ar_idx] = 0;
      m_rd_out[ar_idx] = 1;
      e.due = now + 1 + $urandom_range(max_delay);
      e.id = ar_idx;
      e.flag_a = chance(p_rd_err);
      push_event(rd_q, e);
    end
    if (aw_fire) begin
      event_t e;
      m_wr_need[aw_idx] = 0;
      m_wr_out[aw_idx] = 1;
      e.due = now + 1 + $urandom_range(max_delay);
      e.id = aw_idx;
      e.flag_a = chance(p_wr_err);
      push_event(wr_q, e);
    end

    // Completion sent
    if (cmp_fire) begin
      int i = cmp_idx;
      cmp_expect(i, op, grant, err);
      m_cmp_sent[i] = 1;
      m_ack_need[i] = !m_err[i] && m_plan[i][PLAN_ACK] && !err;
      if (m_rd_err[i] && !m_err[i]) cov_rd_err_cmp++;
      if (!m_err[i] && !m_rd_err[i] && err) cov_wr_err_cmp++;
      if (grant == GRANT_M && m_plan[i][PLAN_M_IF_DIRTY] && !m_err[i]) cov_grant_m++;
      m_cmp_out[i] = 1;
      begin
        event_t e;
        e.due = now + 1 + (chance(p_cmp_quick) ? 0 : $urandom_range(cmp_delay - 1));
        e.id  = i;
        push_event(cmp_q, e);
      end
    end

    // Allocation, after the retire of this cycle
    if (alloc_fire) begin
      int i = alloc_idx;
      if (i == retired_last) cov_reuse++;
      m_valid[i] = 1;
      m_err[i] = alloc_err;
      m_op[i] = alloc_op;
      m_src[i] = alloc_src;
      m_txn[i] = alloc_txn;
      m_laddr[i] = alloc_laddr;
      m_cls[i] = alloc_cls;
      m_stamp[i] = m_alloc_count++;
      m_state[i] = M_WAIT;
      m_woken[i] = 0;
      m_woken_res[i] = 0;
      m_wres[i] = 0;
      wres_next[i] = 0;
      m_plan[i] = '0;
      m_snp_pend[i] = 0;
      m_dirty[i] = 0;
      m_rd_need[i] = 0;
      m_rd_out[i] = 0;
      m_rd_err[i] = 0;
      m_wr_need[i] = 0;
      m_wr_out[i] = 0;
      m_wr_err[i] = 0;
      m_cmp_sent[i] = 0;
      m_cmp_out[i] = 0;
      m_ack_need[i] = 0;
      if (alloc_err) cov_err_entry++;
      else begin
        m_line_q[alloc_laddr].push_back(i);
        if (m_line_q[alloc_laddr].size() >= 3) begin
          int q[$] = m_line_q[alloc_laddr];
          cov_queue3++;
          if (m_cls[q[0]] != m_cls[q[1]] && m_cls[q[1]] != m_cls[q[2]]) cov_queue3_classes++;
        end
      end
    end
    retired_last = (retire_valid && any) ? retire_idx : -1;

    // BIB entries that were freed
    if (bib_free_valid) bib_busy[bib_free_idx] = 0;

    // Reservation state for the next cycle
    if (m_hold && !res_release && bib_free_valid) m_holder_bib_freed = 1;
    m_wres = wres_next;
    if (m_hold) begin
      if (res_release) m_hold = 0;
    end else if (res_assign >= 0) begin
      m_hold = 1;
      m_holder = res_assign;
      m_holder_bib_freed = 0;
      holder_parked_set = 0;
      holder_parked_full = 0;
    end
  endtask

  // ---------------------------------------------------------------------
  // Directed sequences

  // Allocate one request in this cycle
  task automatic put(int line, int cls, int op = REQ_READ_SHARED);
    alloc_valid = 1;
    alloc_op = op;
    alloc_src = 3;
    alloc_txn = 8'h40 + line;
    alloc_laddr = line_addr(line);
    alloc_cls = cls;
    alloc_err = 0;
  endtask

  function automatic result_t active_plan(bit snp, int rd, int wr, bit ack);
    result_t r;
    r.out = OUT_ACTIVE;
    r.bib = 0;
    r.plan = '0;
    r.plan[PLAN_SNP] = snp;
    r.plan[PLAN_RD+:2] = rd;
    r.plan[PLAN_WR+:2] = wr;
    r.plan[PLAN_CMP_OP] = CMP_COMPDATA;
    r.plan[PLAN_GRANT+:2] = GRANT_E;
    r.plan[PLAN_ACK] = ack;
    r.plan[PLAN_WAY_VALID] = 1;
    r.plan[PLAN_WAY+:4] = 4'd3;
    return r;
  endfunction

  function automatic result_t park(int out, int bib);
    result_t r;
    r.out  = out;
    r.bib  = bib;
    r.plan = '0;
    return r;
  endfunction

  // ---------------------------------------------------------------------
  // Main loop

  bit directed;
  int directed_step;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));

    case (test_name)
      "random": ;
      "queue": begin
        lines = 2;
        p_alloc = 60;
        p_park_bib = 5;
        p_park_set = 5;
        p_park_full = 5;
      end
      "park": begin
        p_park_bib = 20;
        p_park_set = 20;
        p_park_full = 20;
        p_bib_free = 3;
        p_bib_busy = 10;
        lines = 16;
      end
      "full": begin
        p_alloc = 90;
        lines = 64;
        p_cmp_ready = 30;
        max_delay = 30;
        cmp_delay = 16;
      end
      "errors": begin
        p_alloc_err = 20;
        p_rd_err = 20;
        p_wr_err = 20;
        p_bad_ack = 5;
      end
      // Lines of one set whose active entries take the lowest free way, so
      // the set fills and the holder waits for a way; lookups of other
      // entries also need BIB entries
      "resv": begin
        one_set = 1;
        fill_ways = 1;
        lines = 48;
        p_alloc = 50;
        p_park_bib = 3;
        p_park_set = 0;
        p_park_full = 5;
        p_need_bib = 20;
        p_bib_free = 5;
        max_delay = 60;
        cmp_delay = 30;
        p_cmp_ready = 30;
      end
      // Many waits for the BIB, and few frees
      "resv_bib": begin
        lines = 24;
        p_park_bib = 5;
        p_park_set = 5;
        p_park_full = 30;
        p_need_bib = 40;
        p_bib_free = 3;
        p_bib_busy = 30;
      end
      // One request a cycle and no backpressure but on the slice reads and
      // writes in their windows, so that with the tracker full the low
      // entries keep asking in every channel
      "turns": begin
        p_alloc = 100;
        lines = 64;
        p_iss_ready = 100;
        p_cmp_ready = 100;
        p_bib_busy = 0;
        p_foreign = 0;
        slow_window = 300;
      end
      "directed": begin
        directed = 1;
        extra_lookup = 0;
        max_delay = 2;
        cmp_delay = 2;
        p_cmp_ready = 100;
        cycles = 400;
      end
      default:  $fatal(1, "FAIL: unknown test %s", test_name);
    endcase

    alloc_valid = 0;
    iss_ready = 0;
    s3_valid = 0;
    bib_free_valid = 0;
    snp_done_valid = 0;
    rd_done_valid = 0;
    wr_done_valid = 0;
    ack_valid = 0;
    ar_ready = 0;
    aw_ready = 0;
    cmp_ready = 0;
    cmp_left_valid = 0;
    cmp_left_idx = 0;
    busy_set = 0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    for (now = 0; now < cycles; now++) begin
      if (slow_window != 0) begin
        p_ar_ready = ((now / slow_window) % 3 == 0) ? 25 : 100;
        p_aw_ready = ((now / slow_window) % 3 == 1) ? 25 : 100;
      end
      drive();
      if (directed) directed_inputs();
      #1;
      check_and_step();
      @(negedge clk);
    end

    // Drain: no new requests, everything answers
    p_alloc = 0;
    p_alloc_err = 0;
    p_bad_ack = 0;
    p_iss_ready = 100;
    p_ar_ready = 100;
    p_aw_ready = 100;
    p_cmp_ready = 100;
    p_bib_free = 50;
    for (int k = 0; k < 5000 && free_entries() != N; k++) begin
      drive();
      #1;
      check_and_step();
      @(negedge clk);
      now++;
    end
    if (free_entries() != N || !idle) fail("entries left after the drain");
    if (cmp_q.size() != 0) fail("completions left in the completion unit after the drain");

    report();
  end

  // Cover points that every test must reach, so that no test passes empty
  task automatic need(bit ok, string what);
    if (!ok) fail($sformatf("not covered: %s", what));
  endtask

  task automatic report();
    $display(
        "issues %0d retires %0d queue3 %0d/%0d park %0d/%0d/%0d wake %0d/%0d/%0d requeue %0d/%0d/%0d",
        cov_issue, cov_retire, cov_queue3, cov_queue3_classes, cov_park[OUT_PARK_BIB],
        cov_park[OUT_PARK_SET], cov_park[OUT_PARK_FULL], cov_wake[OUT_PARK_BIB],
        cov_wake[OUT_PARK_SET], cov_wake[OUT_PARK_FULL], cov_requeue_issue, cov_requeue_flight,
        cov_requeue_s3);
    $display("reuse %0d full %0d err entries %0d bad acks %0d rd err %0d wr err %0d grant M %0d",
             cov_reuse, cov_full, cov_err_entry, cov_ack_bad, cov_rd_err_cmp, cov_wr_err_cmp,
             cov_grant_m);
    $display("retire held by m_cmp %0d back-to-back m_cmp %0d", cov_cmp_held, cov_cmp_b2b);
    $display("most turns taken ahead of a top-quarter entry: ar %0d aw %0d completion %0d retire %0d",
             served_ahead_max[CH_AR], served_ahead_max[CH_AW], served_ahead_max[CH_CMP],
             served_ahead_max[CH_RETIRE]);
    $display("entries served twice ahead of a waiting one: ar %0d aw %0d completion %0d retire %0d",
             turn_misses[CH_AR], turn_misses[CH_AW], turn_misses[CH_CMP], turn_misses[CH_RETIRE]);
    $display(
        "reservation: given %0d (parked %0d, in flight %0d) released %0d (on the line's BIB entry %0d) waking %0d, others held back %0d, holder parks set %0d full %0d, then served %0d/%0d",
        cov_assign, cov_assign_parked, cov_assign_flight, cov_release, cov_release_bib,
        cov_release_wakes,
        cov_held_parks, cov_holder_set_park, cov_holder_full_park, cov_holder_way_after_park,
        cov_holder_bib_after_park);
    need(cov_issue > 0 && cov_retire > 0, "issue and retire");
    need(cov_cmp_held > 0, "retire held until the completion left");
    case (test_name)
      "random": begin
        for (int k = 0; k < 3; k++) need(cov_rd_kind[k] > 0, $sformatf("read kind %0d", k));
        for (int k = 0; k < 4; k++) need(cov_wr_kind[k] > 0, $sformatf("write kind %0d", k));
        need(cov_rd_nodata_read > 0, "read after a snoop without data");
        need(cov_wr_dirty_done > 0, "write after a dirty snoop");
        need(cov_grant_m > 0, "M granted after a dirty snoop");
        need(cov_reuse > 0, "entry reused after retire");
        need(cov_cmp_b2b > 0, "completions leaving back to back");
      end
      "queue": need(cov_queue3_classes > 0, "three entries of one line in different classes");
      "park": begin
        for (int k = 1; k < 4; k++) begin
          need(cov_park[k] > 0 && cov_wake[k] > 0, $sformatf("park and wake %0d", k));
        end
        need(cov_requeue_issue > 0 && cov_requeue_flight > 0 && cov_requeue_s3 > 0,
             "wake while in flight");
      end
      "full": need(cov_full > 0 && cov_reuse > 0, "tracker full and reuse");
      "errors": begin
        need(cov_err_entry > 0, "error entries");
        need(cov_ack_bad > 0, "unexpected CompAck");
        need(cov_rd_err_cmp > 0 && cov_wr_err_cmp > 0, "slice errors in completions");
      end
      "directed": need(directed_step >= 5, "directed sequence finished");
      "turns": begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          need(served_ahead_max[channel] >= N / 8,
               $sformatf("%s: an entry of the top quarter waiting while %0d others were served",
                         channel_name(channel), N / 8));
        end
      end
      "resv", "resv_bib": begin
        need(cov_assign > 0 && cov_release > 0, "reservation given and released");
        // The release wakes every parked waiting entry, and a first waiter is
        // still in flight when it is given the reservation, so no holder is
        // parked when it gets it
        need(cov_assign_flight > 0 && cov_assign_parked == 0,
             "reservation given to an entry in flight, and never to a parked one");
        need(cov_release_wakes > 0 && cov_held_parks > 0,
             "other entries held back and woken by the release");
        need(cov_release_bib > 0, "release on a wait for the holder's line in the BIB");
        if (test_name == "resv") begin
          need(cov_holder_set_park > 0 && cov_holder_way_after_park > 0,
               "holder parked for a way and then served");
        end else begin
          need(cov_holder_full_park > 0 && cov_holder_bib_after_park > 0,
               "holder parked for the BIB and then served");
        end
      end
      default: ;
    endcase
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS: %s", test_name);
    $finish;
  endtask

  // Directed: queue order across classes and the in-flight window. Random
  // stimulus is switched off and the steps below drive the intake, S3 and
  // the BIB frees by cycle.
  task automatic directed_inputs();
    alloc_valid = 0;
    bib_free_valid = 0;
    bib_free_idx = 0;
    snp_done_valid = snp_done_valid && snp_done_id < N;
    wr_done_valid = wr_done_valid && wr_done_id < N;
    iss_ready = 1;
    case (now)
      // Five requests to line 1 from four classes, one a cycle, with one
      // to line 2 in between. Line 1 must issue in allocation order although
      // classes 9 and 5 come first in the round-robin after class 12.
      2: begin
        script[line_addr(1)].push_back(active_plan(1, RD_NODATA, WR_NONE, 1));
        script[line_addr(1)].push_back(active_plan(0, RD_NOW, WR_NONE, 1));
        script[line_addr(1)].push_back(active_plan(0, RD_NOW, WR_NONE, 0));
        script[line_addr(1)].push_back(active_plan(0, RD_NONE, WR_NOW, 0));
        script[line_addr(2)].push_back(active_plan(0, RD_NONE, WR_NOW, 0));
        put(1, 12);
      end
      3: put(1, 9);
      4: put(2, 0);
      5: put(1, 5);
      6: put(1, 12, REQ_WRITE_BACK);
      // The same node reads the line back from another class, which must
      // not pass its WriteBack
      7: begin
        script[line_addr(1)].push_back(active_plan(0, RD_NOW, WR_NONE, 1));
        put(1, 4);
        directed_step = 1;
      end
      // Line 3 parks with a BIB free in its issue cycle, then with one
      // while in flight, then with one in its S3 cycle, and then parks for
      // real until entry 7 of the BIB is freed. Lookups take three cycles
      // here, so it issues at 301, 305, 309 and 313.
      300: begin
        script[line_addr(3)].push_back(park(OUT_PARK_BIB, 7));
        script[line_addr(3)].push_back(park(OUT_PARK_BIB, 7));
        script[line_addr(3)].push_back(park(OUT_PARK_FULL, 0));
        script[line_addr(3)].push_back(park(OUT_PARK_BIB, 7));
        script[line_addr(3)].push_back(active_plan(0, RD_NOW, WR_NONE, 0));
        put(3, 2);
        directed_step = 2;
      end
      default: ;
    endcase
    if (now == 301 || now == 306 || now == 312 || now == 340) begin
      bib_free_valid = 1;
      bib_free_idx   = (now == 340 || now == 301) ? 4'd7 : 4'd3;
      directed_step++;
    end
  endtask

  // Watchdog
  initial begin
    @(posedge rst_n);
    repeat (cycles + 10000) @(posedge clk);
    $fatal(1, "FAIL: watchdog");
  end

endmodule
