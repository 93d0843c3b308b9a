// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --unroll-count 1 -Irtl -GSET_W=10 --top-module tb_atc_tagpipe -Mdir build/tagpipe_10 -o Vtb_atc_tagpipe rtl/atc_ram_1r1w.v rtl/atc_repl.v rtl/atc_tag_decide.v rtl/atc_tagpipe.v dv/checkers/atc_tagpipe_chk.sv dv/unit/tagpipe/tb_atc_tagpipe.sv && build/tagpipe_10/Vtb_atc_tagpipe +seed=1
// Loops stay rolled (--unroll-count 1): unrolled, the C++ took over 20 minutes to compile.

module tb_atc_tagpipe #(
    parameter SET_W = 10
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAG_W = LADDR_W - SET_W;
  localparam SETS = 1 << SET_W;
  localparam POOL_SETS = 6;
  localparam POOL_TAGS = 24;
  localparam TB_CLASSES = 6;
  localparam PD_W = 7;
  localparam LEADER_W = SET_W - 5;
  localparam PSEL_HALF = 512;
  localparam PSEL_MAX = 1023;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic [      POLICY_W-1:0] cfg_policy;
  logic [  CLASSES*WAYS-1:0] cfg_way_mask;
  logic                      iss_valid;
  logic [          OP_W-1:0] iss_op;
  logic [         CLS_W-1:0] iss_cls;
  logic [       LADDR_W-1:0] iss_laddr;
  logic [         IDX_W-1:0] iss_idx;
  logic                      iss_full;
  logic                      iss_replay;
  logic [         RPQ_W-1:0] iss_rpq_idx;
  logic                      wdb_rd_en;
  logic [      WR_TRK_W-1:0] wdb_rd_idx;
  logic [        MSHR_W-1:0] inst_lk_idx;
  logic [       LADDR_W-1:0] inst_lk_laddr;
  logic [         WAY_W-1:0] inst_lk_way;
  logic                      inst_lk_bypass;
  logic [       LADDR_W-1:0] s2_lk_laddr;
  logic                      mshr_lk_hit;
  logic [        MSHR_W-1:0] mshr_lk_idx;
  logic                      mshr_lk_bypass;
  logic [          WAYS-1:0] mshr_lk_pend;
  logic                      mshr_free_valid;
  logic [        MSHR_W-1:0] mshr_free_idx;
  logic [       CLASSES-1:0] mshr_alloc_ok;
  logic                      wbb_lk_hit;
  logic [         WBB_W-1:0] wbb_lk_idx;
  logic                      wbb_lk_full;
  logic                      wbb_free_valid;
  logic [         WBB_W-1:0] wbb_free_idx;
  logic [       CLASSES-1:0] wbb_alloc_ok;
  logic                      wbb_maint_ok;
  logic                      s2_tag_hit;
  logic                      s2_lk_replay;
  logic [         RPQ_W-1:0] s2_lk_rpq_idx;
  logic [REPLAY_ENTRIES-1:0] rpq_lk_match;
  logic                      rpq_free_valid;
  logic [         RPQ_W-1:0] rpq_free_idx;
  logic                      rpq_limit_room;
  logic [       CLASSES-1:0] rpq_cls_room;
  logic                      rpq_mshr_block;
  logic                      rpq_wbb_block;
  logic [               1:0] s3_inst_resp;
  logic                      s3_inst_dirty;
  logic [       CLASSES-1:0] lrn_psel_msb;
  logic [       CLASSES-1:0] lrn_brrip_hit;
  logic [       CLASSES-1:0] lrn_pdp_age;
  logic [  CLASSES*PD_W-1:0] lrn_pd;
  logic                      s3_valid;
  logic [          OP_W-1:0] s3_op;
  logic [         CLS_W-1:0] s3_cls;
  logic [       LADDR_W-1:0] s3_laddr;
  logic [         IDX_W-1:0] s3_idx;
  logic                      s3_full;
  logic [        KIND_W-1:0] s3_kind;
  logic [         WAY_W-1:0] s3_way;
  logic [        MSHR_W-1:0] s3_mshr;
  logic                      s3_evict;
  logic                      s3_evict_dirty;
  logic [       LADDR_W-1:0] s3_evict_laddr;
  logic [         WBB_W-1:0] s3_wbb_idx;
  logic                      s3_draw;
  logic                      s3_park;
  logic [        PARK_W-1:0] s3_park_reason;
  logic [        MSHR_W-1:0] s3_park_arg;
  logic [REPLAY_ENTRIES-1:0] s3_park_line;
  logic                      s3_park_mshr;
  logic                      s3_park_wbb;
  logic                      s3_replay;
  logic [         RPQ_W-1:0] s3_rpq_idx;
  logic                      s3_copy;
  logic [         WBB_W-1:0] s3_copy_idx;
  logic                      pipe_idle;

  atc_tagpipe #(
      .SET_W(SET_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_policy     (cfg_policy),
      .cfg_way_mask   (cfg_way_mask),
      .iss_valid      (iss_valid),
      .iss_op         (iss_op),
      .iss_cls        (iss_cls),
      .iss_laddr      (iss_laddr),
      .iss_idx        (iss_idx),
      .iss_full       (iss_full),
      .iss_replay     (iss_replay),
      .iss_rpq_idx    (iss_rpq_idx),
      .wdb_rd_en      (wdb_rd_en),
      .wdb_rd_idx     (wdb_rd_idx),
      .inst_lk_idx    (inst_lk_idx),
      .inst_lk_laddr  (inst_lk_laddr),
      .inst_lk_way    (inst_lk_way),
      .inst_lk_bypass (inst_lk_bypass),
      .s2_lk_laddr    (s2_lk_laddr),
      .mshr_lk_hit    (mshr_lk_hit),
      .mshr_lk_idx    (mshr_lk_idx),
      .mshr_lk_bypass (mshr_lk_bypass),
      .mshr_lk_pend   (mshr_lk_pend),
      .mshr_free_valid(mshr_free_valid),
      .mshr_free_idx  (mshr_free_idx),
      .mshr_alloc_ok  (mshr_alloc_ok),
      .wbb_lk_hit     (wbb_lk_hit),
      .wbb_lk_idx     (wbb_lk_idx),
      .wbb_lk_full    (wbb_lk_full),
      .wbb_free_valid (wbb_free_valid),
      .wbb_free_idx   (wbb_free_idx),
      .wbb_alloc_ok   (wbb_alloc_ok),
      .wbb_maint_ok   (wbb_maint_ok),
      .s2_tag_hit     (s2_tag_hit),
      .s3_inst_resp   (s3_inst_resp),
      .s3_inst_dirty  (s3_inst_dirty),
      .s2_lk_replay   (s2_lk_replay),
      .s2_lk_rpq_idx  (s2_lk_rpq_idx),
      .rpq_lk_match   (rpq_lk_match),
      .rpq_free_valid (rpq_free_valid),
      .rpq_free_idx   (rpq_free_idx),
      .rpq_limit_room (rpq_limit_room),
      .rpq_cls_room   (rpq_cls_room),
      .rpq_mshr_block (rpq_mshr_block),
      .rpq_wbb_block  (rpq_wbb_block),
      .lrn_psel_msb   (lrn_psel_msb),
      .lrn_brrip_hit  (lrn_brrip_hit),
      .lrn_pdp_age    (lrn_pdp_age),
      .lrn_pd         (lrn_pd),
      .s3_valid       (s3_valid),
      .s3_op          (s3_op),
      .s3_cls         (s3_cls),
      .s3_laddr       (s3_laddr),
      .s3_idx         (s3_idx),
      .s3_full        (s3_full),
      .s3_kind        (s3_kind),
      .s3_way         (s3_way),
      .s3_mshr        (s3_mshr),
      .s3_evict       (s3_evict),
      .s3_evict_dirty (s3_evict_dirty),
      .s3_evict_laddr (s3_evict_laddr),
      .s3_wbb_idx     (s3_wbb_idx),
      .s3_draw        (s3_draw),
      .s3_park        (s3_park),
      .s3_park_reason (s3_park_reason),
      .s3_park_arg    (s3_park_arg),
      .s3_park_line   (s3_park_line),
      .s3_park_mshr   (s3_park_mshr),
      .s3_park_wbb    (s3_park_wbb),
      .s3_replay      (s3_replay),
      .s3_rpq_idx     (s3_rpq_idx),
      .s3_copy        (s3_copy),
      .s3_copy_idx    (s3_copy_idx),
      .pipe_idle      (pipe_idle)
  );

  // Operation as issued
  typedef struct {
    bit valid;
    logic [OP_W-1:0] op;
    logic [CLS_W-1:0] cls;
    logic [LADDR_W-1:0] laddr;
    logic [IDX_W-1:0] idx;
    bit full;
    bit replay;
    logic [RPQ_W-1:0] rpq_idx;
  } op_t;

  // Expected S3 outcome
  typedef struct {
    logic [KIND_W-1:0] kind;
    logic [WAY_W-1:0] way;
    logic [MSHR_W-1:0] mshr;
    bit evict;
    bit evict_dirty;
    logic [LADDR_W-1:0] evict_laddr;
    logic [WBB_W-1:0] wbb_idx;
    bit draw;
    bit park;
    logic [PARK_W-1:0] reason;
    logic [MSHR_W-1:0] park_arg;
    logic [REPLAY_ENTRIES-1:0] park_line;
    bit park_mshr;
    bit park_wbb;
    bit copy;
    logic [WBB_W-1:0] copy_idx;
  } outcome_t;

  // Reference tags and replacement state (LRU rank, RRPV or RPD)
  logic [TAG_W-1:0] ref_tag[SETS][WAYS];
  bit ref_valid[SETS][WAYS];
  bit ref_dirty[SETS][WAYS];
  int ref_state[SETS][WAYS];

  // State of the set being looked up, kept only if the lookup completes
  int work[WAYS];

  // Learned values of every class, as the learning unit keeps them
  int policy;
  int epsilon;
  int psel[CLASSES];
  logic [15:0] lfsr[CLASSES];
  int pd[CLASSES];

  // MSHR file and write-back buffer as seen by the pipeline
  bit mshr_busy[MSHRS];
  bit mshr_in_cam[MSHRS];
  bit mshr_bypass[MSHRS];
  bit mshr_dirty[MSHRS];
  bit mshr_inst_issued[MSHRS];
  logic [LADDR_W-1:0] mshr_line[MSHRS];
  int mshr_way[MSHRS];
  logic [1:0] mshr_resp[MSHRS];
  int mshr_ready_timer[MSHRS];
  int mshr_free_timer[MSHRS];
  bit wbb_busy[WBB_ENTRIES];
  logic [LADDR_W-1:0] wbb_line[WBB_ENTRIES];
  int wbb_timer[WBB_ENTRIES];
  bit wbb_full[WBB_ENTRIES];
  int wbb_age[WBB_ENTRIES];
  int wbb_seq = 0;

  // Replay queue as the pipeline sees it: parked requests with their reason
  // and the order in which they first parked
  bit rpq_valid[REPLAY_ENTRIES];
  bit rpq_inflight[REPLAY_ENTRIES];
  op_t rpq_op[REPLAY_ENTRIES];
  logic [PARK_W-1:0] rpq_reason[REPLAY_ENTRIES];
  bit rpq_need_mshr[REPLAY_ENTRIES];
  bit rpq_need_wbb[REPLAY_ENTRIES];
  int rpq_order[REPLAY_ENTRIES];
  int rpq_seq = 0;

  // Environment updates of one S3 outcome, applied at the next negedge
  typedef struct {
    bit mshr_alloc;
    bit mshr_alloc_bypass;
    bit mshr_alloc_dirty;
    logic [MSHR_W-1:0] mshr_idx;
    logic [LADDR_W-1:0] mshr_line;
    int mshr_way;
    bit mshr_merge_dirty;
    logic [MSHR_W-1:0] merge_idx;
    bit mshr_install;
    logic [MSHR_W-1:0] install_idx;
    bit wbb_alloc;
    logic [WBB_W-1:0] wbb_idx;
    logic [LADDR_W-1:0] wbb_line;
    bit wbb_full;
  } env_update_t;

  env_update_t pending_update;

  op_t pipe_s1;
  op_t pipe_s2;
  op_t pipe_s3;
  op_t prev_s3;
  op_t last_issued;

  int set_pool[POOL_SETS];
  logic [TAG_W-1:0] tag_pool[POOL_SETS][POOL_TAGS];
  logic [WAYS-1:0] class_mask[CLASSES];

  int errors = 0;
  int checked = 0;
  int kind_count[8];
  int same_set_pairs = 0;
  int install_then_lookup = 0;
  int alloc_then_same_line = 0;
  int dirty_evictions = 0;
  int clean_evictions = 0;
  int bypass_reads = 0;
  int bypass_writes = 0;
  int failed_installs = 0;
  int policy_victims = 0;
  int resets_done = 0;
  int aged_victims = 0;
  int draws = 0;
  int brrip_wins = 0;
  int insert_srrip_leader = 0;
  int insert_brrip_leader = 0;
  int insert_follow_srrip = 0;
  int insert_follow_brrip = 0;
  int pdp_ageing_draws = 0;
  int pdp_idle_draws = 0;
  int protected_bypasses = 0;
  int protected_hits = 0;
  int state_rows = 0;
  int maint_cleans = 0;
  int maint_invalidates = 0;
  int maint_setway = 0;
  int maint_returns = 0;
  int maint_absent = 0;
  int policies_run = 0;
  int park_count[8];
  int class_returns = 0;
  int replays_done = 0;
  int replays_parked = 0;
  int copies = 0;
  int mshr_blocked = 0;
  int wbb_blocked = 0;
  int double_claims = 0;
  int share_returns = 0;

  int seed;
  int num_ops;
  bit release_reset = 1'b0;
  bit steady_env = 1'b0;
  logic [KIND_W-1:0] directed_expect[$];

  // Learning unit
  function automatic logic [15:0] lfsr_step(logic [15:0] r);
    return {r[14:0], r[15] ^ r[13] ^ r[12] ^ r[10]};
  endfunction

  function automatic bit brrip_draw_wins(int cls);
    logic [15:0] r;
    r = lfsr_step(lfsr[cls]);
    return (r & ((16'd1 << (4 + epsilon)) - 16'd1)) == 16'd0;
  endfunction

  function automatic bit pdp_draw_ages(int cls);
    logic [15:0] r;
    r = lfsr_step(lfsr[cls]);
    return pd[cls] <= 16 || int'(r[7:0]) < 4096 / pd[cls];
  endfunction

  function automatic void learn_reset();
    for (int c = 0; c < CLASSES; c++) begin
      psel[c] = PSEL_HALF;
      lfsr[c] = 16'hACE1 ^ 16'(c);
      pd[c]   = 16;
    end
  endfunction

  function automatic int random_pd();
    if ($urandom_range(1) == 0) return $urandom_range(16, 1);
    return $urandom_range(64, 17);
  endfunction

  function automatic bit srrip_leader(int set);
    return (set % (1 << LEADER_W)) == (set >> 5);
  endfunction

  function automatic bit brrip_leader(int set);
    return (set % (1 << LEADER_W)) == ((1 << LEADER_W) - 1 - (set >> 5));
  endfunction

  function automatic bit inserts_brrip(int set, int cls);
    if (policy == POLICY_BRRIP) return 1'b1;
    if (policy != POLICY_DRRIP) return 1'b0;
    if (brrip_leader(set)) return 1'b1;
    if (srrip_leader(set)) return 1'b0;
    return psel[cls] >= PSEL_HALF;
  endfunction

  function automatic bit policy_rrip();
    return policy == POLICY_SRRIP || policy == POLICY_BRRIP || policy == POLICY_DRRIP;
  endfunction

  function automatic int pd_steps(int cls);
    return (pd[cls] > 15) ? 15 : pd[cls];
  endfunction

  // Reference model
  function automatic void work_promote(int way);
    int old_rank;
    old_rank = work[way];
    for (int w = 0; w < WAYS; w++) begin
      if (work[w] < old_rank) work[w]++;
    end
    work[way] = 0;
  endfunction

  // Hit, or merge into a reserved way
  function automatic void work_touch(int way, int cls);
    if (policy == POLICY_PDP) work[way] = pd_steps(cls);
    else if (policy_rrip()) work[way] = 0;
    else work_promote(way);
  endfunction

  // Allocation or full write
  function automatic void work_insert(int way, int cls, bit distant);
    if (policy == POLICY_PDP) work[way] = pd_steps(cls);
    else if (policy_rrip()) work[way] = distant ? 3 : 2;
    else work_promote(way);
  endfunction

  function automatic void ref_reset_state(int set);
    for (int w = 0; w < WAYS; w++) begin
      if (policy == POLICY_PDP) ref_state[set][w] = 0;
      else if (policy_rrip()) ref_state[set][w] = 3;
      else ref_state[set][w] = w;
    end
  endfunction

  function automatic void ref_init_set(int set);
    for (int w = 0; w < WAYS; w++) begin
      ref_valid[set][w] = 1'b0;
      ref_dirty[set][w] = 1'b0;
      ref_tag[set][w]   = '0;
    end
    ref_reset_state(set);
  endfunction

  function automatic logic [WAYS-1:0] ref_pending(int set);
    logic [WAYS-1:0] pend = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_in_cam[m] && !mshr_bypass[m] && int'(mshr_line[m][SET_W-1:0]) == set) begin
        pend[mshr_way[m]] = 1'b1;
      end
    end
    return pend;
  endfunction

  // Invalid eligible ways first, lowest index, then the policy on the work
  // copy of the state. RRIP ages the work copy here. PDP gives -1 when every
  // eligible way is protected.
  function automatic int ref_victim(int set, logic [WAYS-1:0] elig, output bit by_policy,
                                    output int aged_by);
    int best = -1;
    int top = 0;
    by_policy = 1'b0;
    aged_by   = 0;
    for (int w = 0; w < WAYS; w++) begin
      if (elig[w] && !ref_valid[set][w]) return w;
    end
    by_policy = 1'b1;
    if (policy_rrip()) begin
      for (int w = 0; w < WAYS; w++) begin
        if (elig[w] && work[w] > top) top = work[w];
      end
      aged_by = 3 - top;
      for (int w = 0; w < WAYS; w++) begin
        if (elig[w]) work[w] += aged_by;
      end
      for (int w = 0; w < WAYS; w++) begin
        if (elig[w] && work[w] == 3) return w;
      end
      return -1;
    end
    if (policy == POLICY_PDP) begin
      for (int w = 0; w < WAYS; w++) begin
        if (elig[w] && work[w] == 0) return w;
      end
      return -1;
    end
    for (int w = 0; w < WAYS; w++) begin
      if (elig[w] && (best < 0 || work[w] > work[best])) best = w;
    end
    return best;
  endfunction

  // Newest buffer entry of a line, or -1
  function automatic int newest_wbb(logic [LADDR_W-1:0] laddr);
    int found;
    found = -1;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (wbb_busy[e] && wbb_line[e] == laddr && (found < 0 || wbb_age[e] > wbb_age[found])) begin
        found = e;
      end
    end
    return found;
  endfunction

  // Entry e parked before the request, which is new or the replay of another
  function automatic bit rpq_ahead(int e, op_t op);
    if (!rpq_valid[e]) return 1'b0;
    if (!op.replay) return 1'b1;
    return e != int'(op.rpq_idx) && rpq_order[e] < rpq_order[op.rpq_idx];
  endfunction

  function automatic bit rpq_limit(int e);
    return rpq_valid[e] && (rpq_reason[e] == PARK_MSHR || rpq_reason[e] == PARK_WBB_CAP);
  endfunction

  // An older limit entry of the class claims an MSHR (or a buffer entry)
  function automatic bit rpq_claimed(op_t op, bit buffer);
    for (int e = 0; e < REPLAY_ENTRIES; e++) begin
      if (rpq_ahead(e, op) && rpq_limit(e) && rpq_op[e].cls == op.cls &&
          (buffer ? rpq_need_wbb[e] : rpq_need_mshr[e])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int rpq_class_entries(int cls);
    int n = 0;
    for (int e = 0; e < REPLAY_ENTRIES; e++) begin
      if (rpq_valid[e] && int'(rpq_op[e].cls) == cls) n++;
    end
    return n;
  endfunction

  function automatic int rpq_limit_entries();
    int n = 0;
    for (int e = 0; e < REPLAY_ENTRIES; e++) begin
      if (rpq_valid[e] && (rpq_reason[e] == PARK_MSHR || rpq_reason[e] == PARK_WBB_CAP)) n++;
    end
    return n;
  endfunction

  // The replay queue after the outcome of a lookup
  function automatic void rpq_update(op_t op, outcome_t out);
    int slot;
    if (out.park) begin
      park_count[out.reason]++;
      if (op.replay) begin
        slot = int'(op.rpq_idx);
        replays_parked++;
      end else begin
        slot = int'(rpq_free_idx);
        if (rpq_valid[slot]) begin
          $error("replay entry %0d taken twice", slot);
          errors++;
        end
        rpq_valid[slot] = 1'b1;
        rpq_op[slot]    = op;
        rpq_order[slot] = rpq_seq++;
      end
      rpq_reason[slot]   = out.reason;
      rpq_need_mshr[slot] = out.park_mshr;
      rpq_need_wbb[slot] = out.park_wbb;
      if (out.park_mshr && out.park_wbb) double_claims++;
      rpq_inflight[slot] = 1'b0;
    end else if (out.kind == KIND_RETURN) begin
      class_returns++;
    end else if (op.replay) begin
      rpq_valid[op.rpq_idx] = 1'b0;
      rpq_inflight[op.rpq_idx] = 1'b0;
      replays_done++;
    end
  endfunction

  function automatic void rpq_clear();
    for (int e = 0; e < REPLAY_ENTRIES; e++) begin
      rpq_valid[e] = 1'b0;
      rpq_inflight[e] = 1'b0;
      rpq_op[e] = '{default: '0};
      rpq_reason[e] = PARK_MSHR;
      rpq_need_mshr[e] = 1'b0;
      rpq_need_wbb[e] = 1'b0;
      rpq_order[e] = 0;
    end
  endfunction

  function automatic outcome_t ref_step(op_t op);
    outcome_t out;
    env_update_t upd;
    int set;
    logic [TAG_W-1:0] tag;
    int hit_way;
    int mshr_hit;
    bit wbb_hit;
    logic [WAYS-1:0] elig;
    bit mshr_ok;
    bit wbb_ok;
    int victim;
    bit by_policy;
    int aged_by;
    bit victim_dirty;
    bit take;
    bit pdp_ages;
    bit brrip;
    bit draw_wins;
    int cls;

    out = '{default: '0};
    upd = '{default: '0};
    set = int'(op.laddr[SET_W-1:0]);
    tag = op.laddr[LADDR_W-1:SET_W];
    cls = int'(op.cls);
    mshr_ok = mshr_free_valid && mshr_alloc_ok[op.cls];
    wbb_ok = wbb_free_valid && wbb_alloc_ok[op.cls];

    case (op.op)
      OP_READ, OP_WRITE: begin
        bit line_wait;
        bit copy_src;
        bit limit;
        int wbb_new;
        hit_way = -1;
        for (int w = 0; w < WAYS; w++) begin
          if (ref_valid[set][w] && ref_tag[set][w] == tag) hit_way = w;
        end
        mshr_hit = -1;
        for (int m = 0; m < MSHRS; m++) begin
          if (mshr_in_cam[m] && mshr_line[m] == op.laddr) mshr_hit = m;
        end
        wbb_new = newest_wbb(op.laddr);
        elig = class_mask[op.cls] & ~ref_pending(set);
        for (int w = 0; w < WAYS; w++) work[w] = ref_state[set][w];

        // Requests parked before this one on its line, and older misses of
        // its class that wait for the same resource
        line_wait = 1'b0;
        for (int e = 0; e < REPLAY_ENTRIES; e++) begin
          if (rpq_ahead(e, op) && rpq_op[e].laddr == op.laddr) begin
            line_wait = 1'b1;
            out.park_line[e] = 1'b1;
          end
        end
        if (mshr_ok && rpq_claimed(op, 1'b0)) mshr_blocked++;
        if (wbb_ok && rpq_claimed(op, 1'b1)) wbb_blocked++;
        mshr_ok = mshr_ok && !rpq_claimed(op, 1'b0);
        wbb_ok  = wbb_ok && !rpq_claimed(op, 1'b1);
        victim  = -1;
        victim_dirty = 1'b0;

        // PDP draws on every completed lookup and ages before the lookup acts
        pdp_ages = 1'b0;
        if (policy == POLICY_PDP) begin
          pdp_ages = pdp_draw_ages(cls);
          if (pdp_ages) begin
            for (int w = 0; w < WAYS; w++) begin
              if (elig[w] && work[w] > 0) work[w]--;
            end
          end
        end

        if (line_wait) begin
          out.kind   = KIND_RETURN;
          out.reason = PARK_LINE;
        end else if (hit_way >= 0) begin
          out.kind = KIND_HIT;
          out.way  = hit_way[WAY_W-1:0];
          if (op.op == OP_WRITE) ref_dirty[set][hit_way] = 1'b1;
          if (policy == POLICY_PDP && work[hit_way] > 0) protected_hits++;
          work_touch(hit_way, cls);
        end else if (mshr_hit >= 0) begin
          if (mshr_bypass[mshr_hit] && op.op == OP_WRITE) begin
            out.kind = KIND_RETURN;
            out.reason = PARK_BYPASS_WRITE;
            out.park_arg = mshr_hit[MSHR_W-1:0];
          end else begin
            out.kind = KIND_MERGE;
            out.mshr = mshr_hit[MSHR_W-1:0];
            if (!mshr_bypass[mshr_hit]) begin
              out.way = mshr_way[mshr_hit][WAY_W-1:0];
              work_touch(mshr_way[mshr_hit], cls);
            end
            if (op.op == OP_WRITE) begin
              upd.mshr_merge_dirty = 1'b1;
              upd.merge_idx = mshr_hit[MSHR_W-1:0];
            end
          end
        end else if (wbb_new >= 0 && !wbb_full[wbb_new]) begin
          out.kind = KIND_RETURN;
          out.reason = PARK_WBB_PARTIAL;
          out.park_arg = MSHR_W'(wbb_new);
        end else begin
          // A whole line in the buffer is copied into the MSHR of a read or
          // a partial write, and is replaced by a full write
          copy_src = wbb_new >= 0;
          victim   = (elig == '0) ? -1 : ref_victim(set, elig, by_policy, aged_by);
          if (victim < 0) begin
            if (op.op == OP_READ && mshr_ok) begin
              out.kind = KIND_BYPASS;
              out.mshr = mshr_free_idx;
              out.copy = copy_src;
              upd.mshr_alloc = 1'b1;
              upd.mshr_alloc_bypass = 1'b1;
              upd.mshr_idx = mshr_free_idx;
              upd.mshr_line = op.laddr;
            end else if (op.op == OP_WRITE && wbb_ok) begin
              out.kind = KIND_BYPASS;
              out.wbb_idx = wbb_free_idx;
              upd.wbb_alloc = 1'b1;
              upd.wbb_idx = wbb_free_idx;
              upd.wbb_line = op.laddr;
              upd.wbb_full = 1'b0;
            end else begin
              out.kind   = KIND_RETURN;
              out.reason = (op.op == OP_READ) ? PARK_MSHR : PARK_WBB_CAP;
            end
            if (out.kind == KIND_BYPASS && elig != '0) protected_bypasses++;
          end else begin
            victim_dirty = ref_valid[set][victim] && ref_dirty[set][victim];
            if (op.op == OP_WRITE && op.full) begin
              take = !victim_dirty || wbb_ok;
              out.kind = take ? KIND_FULL_WRITE : KIND_RETURN;
              out.reason = PARK_WBB_CAP;
            end else begin
              take = mshr_ok && (!victim_dirty || wbb_ok);
              out.kind = take ? KIND_ALLOC : KIND_RETURN;
              out.reason = mshr_ok ? PARK_WBB_CAP : PARK_MSHR;
              out.copy = take && copy_src;
            end
            if (take) begin
              out.reason = PARK_MSHR;
              out.way = victim[WAY_W-1:0];
              out.evict = ref_valid[set][victim];
              out.evict_dirty = victim_dirty;
              if (out.evict) out.evict_laddr = {ref_tag[set][victim], op.laddr[SET_W-1:0]};
              if (victim_dirty) begin
                out.wbb_idx   = wbb_free_idx;
                upd.wbb_alloc = 1'b1;
                upd.wbb_idx   = wbb_free_idx;
                upd.wbb_line  = out.evict_laddr;
                upd.wbb_full  = 1'b1;
              end
              if (by_policy) policy_victims++;
              if (aged_by > 0) aged_victims++;
              if (out.kind == KIND_ALLOC) begin
                out.mshr = mshr_free_idx;
                ref_valid[set][victim] = 1'b0;
                ref_dirty[set][victim] = 1'b0;
                upd.mshr_alloc = 1'b1;
                upd.mshr_alloc_dirty = (op.op == OP_WRITE);
                upd.mshr_idx = mshr_free_idx;
                upd.mshr_line = op.laddr;
                upd.mshr_way = victim;
              end else begin
                ref_tag[set][victim]   = tag;
                ref_valid[set][victim] = 1'b1;
                ref_dirty[set][victim] = 1'b1;
              end

              // BRRIP insertion draws, and a winning draw inserts at 2
              brrip = inserts_brrip(set, cls);
              draw_wins = brrip && brrip_draw_wins(cls);
              out.draw = brrip;
              if (draw_wins) brrip_wins++;
              if (policy == POLICY_DRRIP) begin
                if (srrip_leader(set)) insert_srrip_leader++;
                else if (brrip_leader(set)) insert_brrip_leader++;
                else if (brrip) insert_follow_brrip++;
                else insert_follow_srrip++;
              end
              work_insert(victim, cls, brrip && !draw_wins);
            end
          end
        end
        if (out.copy) begin
          out.copy_idx = WBB_W'(wbb_new);
          copies++;
        end

        // A completed lookup keeps its state, its draw and its PSEL step
        if (out.kind != KIND_RETURN) begin
          out.reason = PARK_MSHR;
          for (int w = 0; w < WAYS; w++) ref_state[set][w] = work[w];
          if (policy == POLICY_PDP) begin
            out.draw = 1'b1;
            if (pdp_ages) pdp_ageing_draws++;
            else pdp_idle_draws++;
          end
          if (out.draw) begin
            lfsr[cls] = lfsr_step(lfsr[cls]);
            draws++;
          end
          if (policy == POLICY_DRRIP && out.kind != KIND_HIT) begin
            if (srrip_leader(set) && psel[cls] < PSEL_MAX) psel[cls]++;
            if (brrip_leader(set) && psel[cls] > 0) psel[cls]--;
          end
        end

        // A replay keeps its entry when it waits again. A new request takes
        // the free entry if its class holds fewer than four, and for a limit
        // of its class only under the limit part. A limit park claims an
        // MSHR for a read or a partial write with a way, and a buffer entry
        // for a dirty victim or a bypassed write.
        limit = out.reason == PARK_MSHR || out.reason == PARK_WBB_CAP;
        if (out.kind == KIND_RETURN) begin
          out.park = op.replay ||
              (rpq_free_valid && rpq_cls_room[op.cls] && (!limit || rpq_limit_room));
          if (!op.replay && rpq_free_valid && (!limit || rpq_limit_room) &&
              !rpq_cls_room[op.cls]) begin
            share_returns++;
          end
        end
        if (out.park && limit) begin
          out.park_mshr = op.op == OP_READ || (victim >= 0 && !op.full);
          out.park_wbb  = victim_dirty || (op.op == OP_WRITE && victim < 0);
        end
        if (!out.park) begin
          out.park_arg  = '0;
          out.park_line = '0;
        end
        rpq_update(op, out);
      end

      OP_INSTALL: begin
        out.kind = KIND_INSTALL;
        if (!mshr_bypass[op.idx[MSHR_W-1:0]]) begin
          out.way = mshr_way[op.idx[MSHR_W-1:0]][WAY_W-1:0];
          if (mshr_resp[op.idx[MSHR_W-1:0]] == RESP_OKAY) begin
            ref_tag[set][out.way]   = tag;
            ref_valid[set][out.way] = 1'b1;
            ref_dirty[set][out.way] = mshr_dirty[op.idx[MSHR_W-1:0]];
          end
        end
        upd.mshr_install = 1'b1;
        upd.install_idx  = op.idx[MSHR_W-1:0];
      end

      OP_INIT: begin
        out.kind = KIND_OTHER;
        ref_init_set(set);
      end

      OP_STATE: begin
        out.kind = KIND_OTHER;
        ref_reset_state(set);
        state_rows++;
      end

      // A range lookup acts on the way its line hits and waits while the
      // line is in an MSHR; a set/way lookup acts on its way and waits while
      // the way is reserved. A clean needs a buffer entry under class 0.
      OP_MAINT: begin
        bit range;
        logic [1:0] mop;
        int way;
        bit pending;
        bit present;
        bit write_back;
        range = op.idx[5:4] == 2'b00;
        mop   = range ? op.idx[1:0] : op.idx[5:4];
        if (range) begin
          way = -1;
          for (int w = 0; w < WAYS; w++) begin
            if (ref_valid[set][w] && ref_tag[set][w] == tag) way = w;
          end
          pending = mshr_of(op.laddr) >= 0;
        end else begin
          way = int'(op.idx[3:0]);
          pending = ref_pending(set) [way];
          maint_setway++;
        end
        present = way >= 0 && ref_valid[set][way];
        write_back = mop[0] && present && ref_dirty[set][way];
        if (pending || (write_back && !(wbb_free_valid && wbb_maint_ok))) begin
          out.kind = KIND_RETURN;
          maint_returns++;
        end else begin
          out.kind = KIND_OTHER;
          if (!present) maint_absent++;
          if (present) begin
            out.way = way[WAY_W-1:0];
          end
          if (write_back) begin
            out.evict_dirty = 1'b1;
            out.evict_laddr = {ref_tag[set][way], op.laddr[SET_W-1:0]};
            out.wbb_idx = wbb_free_idx;
            upd.wbb_alloc = 1'b1;
            upd.wbb_idx = wbb_free_idx;
            upd.wbb_line = out.evict_laddr;
            upd.wbb_full = 1'b1;
            ref_dirty[set][way] = 1'b0;
            maint_cleans++;
          end
          if (mop[1] && present) begin
            out.evict = 1'b1;
            out.evict_laddr = {ref_tag[set][way], op.laddr[SET_W-1:0]};
            ref_valid[set][way] = 1'b0;
            ref_dirty[set][way] = 1'b0;
            maint_invalidates++;
          end
        end
      end

      default: begin
        out.kind = KIND_OTHER;
      end
    endcase

    pending_update = upd;
    return out;
  endfunction

  // Environment
  function automatic void apply_update();
    env_update_t upd;
    upd = pending_update;
    pending_update = '{default: '0};
    if (upd.mshr_alloc) begin
      mshr_busy[upd.mshr_idx] = 1'b1;
      mshr_in_cam[upd.mshr_idx] = 1'b1;
      mshr_bypass[upd.mshr_idx] = upd.mshr_alloc_bypass;
      mshr_dirty[upd.mshr_idx] = upd.mshr_alloc_dirty;
      mshr_line[upd.mshr_idx] = upd.mshr_line;
      mshr_way[upd.mshr_idx] = upd.mshr_way;
      mshr_inst_issued[upd.mshr_idx] = 1'b0;
      mshr_resp[upd.mshr_idx] = (!steady_env && $urandom_range(9) == 0) ? RESP_SLVERR : RESP_OKAY;
      mshr_ready_timer[upd.mshr_idx] = steady_env ? 0 : $urandom_range(12, 1);
    end
    if (upd.mshr_merge_dirty) mshr_dirty[upd.merge_idx] = 1'b1;
    if (upd.mshr_install) begin
      mshr_in_cam[upd.install_idx] = 1'b0;
      mshr_free_timer[upd.install_idx] = $urandom_range(6, 1);
    end
    if (upd.wbb_alloc) begin
      if (wbb_busy[upd.wbb_idx]) begin
        $error("write-back buffer entry %0d taken twice", upd.wbb_idx);
        errors++;
      end
      wbb_busy[upd.wbb_idx]  = 1'b1;
      wbb_line[upd.wbb_idx]  = upd.wbb_line;
      wbb_full[upd.wbb_idx]  = upd.wbb_full;
      wbb_age[upd.wbb_idx]   = wbb_seq++;
      wbb_timer[upd.wbb_idx] = $urandom_range(30, 3);
    end
  endfunction

  function automatic void clear_env();
    for (int m = 0; m < MSHRS; m++) begin
      mshr_busy[m] = 1'b0;
      mshr_in_cam[m] = 1'b0;
      mshr_bypass[m] = 1'b0;
      mshr_dirty[m] = 1'b0;
      mshr_inst_issued[m] = 1'b0;
      mshr_line[m] = '0;
      mshr_way[m] = 0;
      mshr_resp[m] = RESP_OKAY;
      mshr_ready_timer[m] = 0;
      mshr_free_timer[m] = 0;
    end
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      wbb_busy[e]  = 1'b0;
      wbb_line[e]  = '0;
      wbb_timer[e] = 0;
      wbb_full[e]  = 1'b0;
      wbb_age[e]   = 0;
    end
    pending_update = '{default: '0};
    rpq_clear();
  endfunction

  // Timers run once a cycle. A write-back entry never retires while the
  // operation in S3 looks up its line, because that lookup was answered in S2.
  function automatic void run_timers();
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_busy[m] && mshr_in_cam[m] && mshr_ready_timer[m] > 0) mshr_ready_timer[m]--;
      if (mshr_busy[m] && !mshr_in_cam[m]) begin
        if (mshr_free_timer[m] > 0) mshr_free_timer[m]--;
        else mshr_busy[m] = 1'b0;
      end
    end
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (wbb_busy[e]) begin
        if (wbb_timer[e] > 0) wbb_timer[e]--;
        else if (!(pipe_s3.valid && wbb_line[e] == pipe_s3.laddr)) wbb_busy[e] = 1'b0;
      end
    end
  endfunction

  // Answers that the MSHR file and the buffer give in the current cycle
  function automatic void drive_env();
    int start;
    int m;
    mshr_lk_hit = 1'b0;
    mshr_lk_idx = '0;
    mshr_lk_bypass = 1'b0;
    mshr_lk_pend = '0;
    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_in_cam[i]) begin
        if (mshr_line[i] == s2_lk_laddr) begin
          mshr_lk_hit = 1'b1;
          mshr_lk_idx = i[MSHR_W-1:0];
          mshr_lk_bypass = mshr_bypass[i];
        end
        if (!mshr_bypass[i] && mshr_line[i][SET_W-1:0] == s2_lk_laddr[SET_W-1:0]) begin
          mshr_lk_pend[mshr_way[i]] = 1'b1;
        end
      end
    end

    wbb_lk_hit  = 1'b0;
    wbb_lk_idx  = '0;
    wbb_lk_full = 1'b0;
    if (newest_wbb(s2_lk_laddr) >= 0) begin
      wbb_lk_hit  = 1'b1;
      wbb_lk_idx  = WBB_W'(newest_wbb(s2_lk_laddr));
      wbb_lk_full = wbb_full[newest_wbb(s2_lk_laddr)];
    end

    // Replay queue: line search for the operation in S2, room and older
    // misses for the one in S3
    for (int e = 0; e < REPLAY_ENTRIES; e++) begin
      rpq_lk_match[e] = pipe_s2.valid && rpq_ahead(e, pipe_s2) && rpq_op[e].laddr == s2_lk_laddr;
    end
    rpq_free_valid = 1'b0;
    rpq_free_idx   = '0;
    for (int e = REPLAY_ENTRIES - 1; e >= 0; e--) begin
      if (!rpq_valid[e]) begin
        rpq_free_valid = 1'b1;
        rpq_free_idx   = RPQ_W'(e);
      end
    end
    rpq_limit_room = rpq_limit_entries() < RPQ_LIMIT_ENTRIES;
    for (int c = 0; c < CLASSES; c++) begin
      rpq_cls_room[c] = rpq_class_entries(c) < RPQ_CLASS_ENTRIES;
      if (!steady_env && $urandom_range(11) == 0) rpq_cls_room[c] = 1'b0;
    end
    if (!steady_env && $urandom_range(19) == 0) rpq_free_valid = 1'b0;
    if (!steady_env && $urandom_range(9) == 0) rpq_limit_room = 1'b0;
    rpq_mshr_block = pipe_s3.valid && rpq_claimed(pipe_s3, 1'b0);
    rpq_wbb_block = pipe_s3.valid && rpq_claimed(pipe_s3, 1'b1);

    mshr_free_valid = 1'b0;
    mshr_free_idx = '0;
    start = $urandom_range(MSHRS - 1);
    for (int i = 0; i < MSHRS; i++) begin
      m = (start + i) % MSHRS;
      if (!mshr_free_valid && !mshr_busy[m]) begin
        mshr_free_valid = 1'b1;
        mshr_free_idx   = m[MSHR_W-1:0];
      end
    end
    if (!steady_env && $urandom_range(9) == 0) begin
      mshr_free_valid = 1'b0;
      mshr_free_idx   = '0;
    end

    wbb_free_valid = 1'b0;
    wbb_free_idx   = '0;
    for (int e = WBB_ENTRIES - 1; e >= 0; e--) begin
      if (!wbb_busy[e]) begin
        wbb_free_valid = 1'b1;
        wbb_free_idx   = e[WBB_W-1:0];
      end
    end
    if (!steady_env && $urandom_range(7) == 0) begin
      wbb_free_valid = 1'b0;
      wbb_free_idx   = '0;
    end

    for (int c = 0; c < CLASSES; c++) begin
      mshr_alloc_ok[c] = steady_env || ($urandom_range(9) != 0);
      wbb_alloc_ok[c]  = steady_env || ($urandom_range(9) != 0);
    end
    wbb_maint_ok = steady_env || ($urandom_range(9) != 0);

    // The lookup index is combinational from iss_idx, which was just driven
    inst_lk_laddr  = mshr_line[iss_idx[MSHR_W-1:0]];
    inst_lk_way    = mshr_way[iss_idx[MSHR_W-1:0]][WAY_W-1:0];
    inst_lk_bypass = mshr_bypass[iss_idx[MSHR_W-1:0]];
    s3_inst_resp   = mshr_resp[s3_idx[MSHR_W-1:0]];
    s3_inst_dirty  = mshr_dirty[s3_idx[MSHR_W-1:0]];

    // Learned values look one draw ahead
    for (int c = 0; c < CLASSES; c++) begin
      lrn_psel_msb[c] = psel[c] >= PSEL_HALF;
      lrn_brrip_hit[c] = brrip_draw_wins(c);
      lrn_pdp_age[c] = pdp_draw_ages(c);
      lrn_pd[c*PD_W+:PD_W] = PD_W'(pd[c]);
    end
  endfunction

  // Stimulus
  function automatic logic [LADDR_W-1:0] pool_line(int slot, int t);
    return {tag_pool[slot][t], set_pool[slot][SET_W-1:0]};
  endfunction

  function automatic logic [CLS_W-1:0] pick_class();
    int r;
    r = $urandom_range(99);
    if (r < 35) return 4'd0;
    if (r < 50) return 4'd1;
    if (r < 65) return 4'd2;
    if (r < 80) return 4'd3;
    if (r < 88) return 4'd4;
    return 4'd5;
  endfunction

  function automatic op_t make_lookup(logic [LADDR_W-1:0] laddr);
    op_t op;
    op.valid = 1'b1;
    op.cls   = pick_class();
    op.laddr = laddr;
    if ($urandom_range(99) < 60) begin
      op.op   = OP_READ;
      op.idx  = IDX_W'($urandom_range(RD_TRK - 1));
      op.full = 1'b0;
    end else begin
      op.op   = OP_WRITE;
      op.idx  = IDX_W'($urandom_range(WR_TRK - 1));
      op.full = ($urandom_range(99) < 35);
    end
    return op;
  endfunction

  // Maintenance as the engine issues it, often on the line just looked up
  function automatic op_t make_maint();
    op_t op;
    logic [1:0] mop;
    op = '{default: '0};
    op.valid = 1'b1;
    op.op = OP_MAINT;
    mop = 2'($urandom_range(3, 1));
    if ($urandom_range(1) == 0) begin
      if (last_issued.valid && last_issued.op != OP_INIT && $urandom_range(99) < 40) begin
        op.laddr = last_issued.laddr;
      end else begin
        op.laddr = pool_line($urandom_range(POOL_SETS - 1), $urandom_range(POOL_TAGS - 1));
      end
      op.idx = {4'd0, mop};
    end else begin
      op.laddr = LADDR_W'(set_pool[$urandom_range(POOL_SETS-1)]);
      op.idx   = {mop, 4'($urandom_range(WAYS - 1))};
    end
    return op;
  endfunction

  function automatic op_t next_random_op();
    op_t op;
    int  installable[$];
    int  m;
    int  slot;

    op = '{default: '0};
    if ($urandom_range(99) < 12) return op;

    // Replay of a parked request, mostly the first one parked on its line
    if ($urandom_range(99) < 15) begin
      int slots  [$];
      bit behind;
      for (int e = 0; e < REPLAY_ENTRIES; e++) begin
        if (rpq_valid[e] && !rpq_inflight[e]) begin
          behind = 1'b0;
          for (int f = 0; f < REPLAY_ENTRIES; f++) begin
            if (rpq_valid[f] && rpq_order[f] < rpq_order[e] && rpq_op[f].laddr == rpq_op[e].laddr) begin
              behind = 1'b1;
            end
          end
          if (!behind || $urandom_range(9) == 0) slots.push_back(e);
        end
      end
      if (slots.size() > 0) begin
        slot = slots[$urandom_range(slots.size()-1)];
        rpq_inflight[slot] = 1'b1;
        op = rpq_op[slot];
        op.replay = 1'b1;
        op.rpq_idx = RPQ_W'(slot);
        return op;
      end
    end

    // Lookup of the line that was installed one cycle earlier
    if (last_issued.valid && last_issued.op == OP_INSTALL && $urandom_range(99) < 60) begin
      return make_lookup(last_issued.laddr);
    end

    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_busy[i] && mshr_in_cam[i] && !mshr_inst_issued[i] && mshr_ready_timer[i] == 0) begin
        installable.push_back(i);
      end
    end
    if (installable.size() > 0 && $urandom_range(99) < 10 + 5 * installable.size()) begin
      m = installable[$urandom_range(installable.size()-1)];
      mshr_inst_issued[m] = 1'b1;
      op.valid = 1'b1;
      op.op = OP_INSTALL;
      op.cls = pick_class();
      op.laddr = mshr_line[m];
      op.idx = IDX_W'(m);
      return op;
    end

    if ($urandom_range(99) < 4) return make_maint();

    // State rows in traffic, although a policy change only writes them while idle
    if ($urandom_range(199) == 0) begin
      op.valid = 1'b1;
      op.op = OP_STATE;
      op.laddr = pool_line($urandom_range(POOL_SETS - 1), $urandom_range(POOL_TAGS - 1));
      return op;
    end

    if (last_issued.valid && last_issued.op != OP_INIT && $urandom_range(99) < 10) begin
      return make_lookup(last_issued.laddr);
    end

    // A line whose newest buffer entry holds only a bypassed write
    if ($urandom_range(99) < 5) begin
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        if (wbb_busy[e] && !wbb_full[e] && newest_wbb(wbb_line[e]) == e) begin
          return make_lookup(wbb_line[e]);
        end
      end
    end
    slot = $urandom_range(POOL_SETS - 1);
    return make_lookup(pool_line(slot, $urandom_range(POOL_TAGS - 1)));
  endfunction

  task automatic drive_issue(op_t op);
    iss_valid = op.valid;
    iss_op = op.valid ? op.op : '0;
    iss_cls = op.valid ? op.cls : '0;
    iss_laddr = (op.valid && op.op != OP_INSTALL) ? op.laddr : '0;
    iss_idx = op.valid ? op.idx : '0;
    iss_full = op.valid && op.full;
    iss_replay = op.valid && op.replay;
    iss_rpq_idx = (op.valid && op.replay) ? op.rpq_idx : '0;
  endtask

  // Checks in S3
  task automatic check_s3();
    outcome_t exp;
    if (s3_valid !== pipe_s3.valid) begin
      $error("s3_valid %0b, expected %0b", s3_valid, pipe_s3.valid);
      errors++;
      return;
    end
    if (!pipe_s3.valid) return;

    if (prev_s3.valid && pipe_s3.laddr[SET_W-1:0] == prev_s3.laddr[SET_W-1:0]) same_set_pairs++;
    if (prev_s3.valid && prev_s3.op == OP_INSTALL && pipe_s3.op != OP_INSTALL &&
        pipe_s3.laddr == prev_s3.laddr) begin
      install_then_lookup++;
    end

    exp = ref_step(pipe_s3);
    checked++;
    if (directed_expect.size() > 0) begin
      if (exp.kind != directed_expect[0]) begin
        $error("directed case: reference gives kind %0d where %0d was intended", exp.kind,
               directed_expect[0]);
        errors++;
      end
      void'(directed_expect.pop_front());
    end
    kind_count[exp.kind]++;
    if (exp.evict_dirty) dirty_evictions++;
    else if (exp.evict) clean_evictions++;
    if (exp.kind == KIND_BYPASS && pipe_s3.op == OP_READ) bypass_reads++;
    if (exp.kind == KIND_BYPASS && pipe_s3.op == OP_WRITE) bypass_writes++;
    if (pipe_s3.op == OP_INSTALL && s3_inst_resp != RESP_OKAY) failed_installs++;
    if (exp.kind == KIND_MERGE && prev_s3.valid && prev_s3.laddr == pipe_s3.laddr &&
        prev_s3.op != OP_INSTALL) begin
      alloc_then_same_line++;
    end

    if (s3_op !== pipe_s3.op || s3_cls !== pipe_s3.cls || s3_laddr !== pipe_s3.laddr ||
        s3_idx !== pipe_s3.idx || s3_full !== pipe_s3.full) begin
      $error("S3 operation fields differ: op %0d cls %0d laddr %h idx %0d full %0b", s3_op, s3_cls,
             s3_laddr, s3_idx, s3_full);
      errors++;
    end
    if (s3_kind !== exp.kind || s3_way !== exp.way || s3_mshr !== exp.mshr ||
        s3_evict !== exp.evict || s3_evict_dirty !== exp.evict_dirty ||
        s3_evict_laddr !== exp.evict_laddr || s3_wbb_idx !== exp.wbb_idx ||
        s3_draw !== exp.draw || s3_park !== exp.park || s3_park_arg !== exp.park_arg ||
        s3_park_line !== exp.park_line || s3_park_mshr !== exp.park_mshr ||
        s3_park_wbb !== exp.park_wbb || s3_copy !== exp.copy || s3_copy_idx !== exp.copy_idx ||
        s3_park_reason !== ((exp.kind == KIND_RETURN && pipe_s3.op != OP_MAINT) ? exp.reason : '0) ||
        s3_replay !== pipe_s3.replay || s3_rpq_idx !== (pipe_s3.replay ? pipe_s3.rpq_idx : '0)) begin
      $display(
          "op %0d cls %0d line %h: got kind %0d way %0d mshr %0d evict %0b/%0b %h wbb %0d draw %0b",
          pipe_s3.op, pipe_s3.cls, pipe_s3.laddr, s3_kind, s3_way, s3_mshr, s3_evict,
          s3_evict_dirty, s3_evict_laddr, s3_wbb_idx, s3_draw);
      $display("  expected kind %0d way %0d mshr %0d evict %0b/%0b %h wbb %0d draw %0b", exp.kind,
               exp.way, exp.mshr, exp.evict, exp.evict_dirty, exp.evict_laddr, exp.wbb_idx,
               exp.draw);
      $display(
          "  park %0b/%0b reason %0d/%0d arg %0d/%0d line %b/%b needs %0b%0b/%0b%0b copy %0b/%0b %0d/%0d replay %0b",
          s3_park, exp.park, s3_park_reason, exp.reason, s3_park_arg, exp.park_arg, s3_park_line,
          exp.park_line, s3_park_mshr, s3_park_wbb, exp.park_mshr, exp.park_wbb, s3_copy, exp.copy,
          s3_copy_idx, exp.copy_idx, pipe_s3.replay);
      $error("S3 outcome differs from the reference");
      errors++;
    end
  endtask

  task automatic check_s2();
    bit expect_read;
    bit expect_hit;
    expect_read = pipe_s2.valid && pipe_s2.op == OP_WRITE;
    if (wdb_rd_en !== expect_read ||
        (expect_read && wdb_rd_idx !== pipe_s2.idx[WR_TRK_W-1:0])) begin
      $error("write data read %0b idx %0d, expected %0b", wdb_rd_en, wdb_rd_idx, expect_read);
      errors++;
    end
    if (inst_lk_idx !== iss_idx[MSHR_W-1:0]) begin
      $error("inst_lk_idx %0d, expected %0d", inst_lk_idx, iss_idx[MSHR_W-1:0]);
      errors++;
    end
    if (pipe_s2.valid && s2_lk_laddr !== pipe_s2.laddr) begin
      $error("s2_lk_laddr %h, expected %h", s2_lk_laddr, pipe_s2.laddr);
      errors++;
    end
    expect_hit = pipe_s2.valid && (pipe_s2.op == OP_READ || pipe_s2.op == OP_WRITE) &&
        way_holding(pipe_s2.laddr) >= 0;
    if (s2_tag_hit !== expect_hit || s2_lk_replay !== (pipe_s2.valid && pipe_s2.replay) ||
        (pipe_s2.valid && pipe_s2.replay && s2_lk_rpq_idx !== pipe_s2.rpq_idx)) begin
      $error("S2 tag hit %0b or replay %0b/%0d wrong", s2_tag_hit, s2_lk_replay, s2_lk_rpq_idx);
      errors++;
    end
    if (pipe_idle !== !(pipe_s1.valid || pipe_s2.valid || pipe_s3.valid)) begin
      $error("pipe_idle %0b wrong", pipe_idle);
      errors++;
    end
  endtask

  // One cycle: shift, update the environment, issue, then check before the edge
  task automatic cycle(op_t op);
    @(negedge clk);
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 1'b0;
    end
    prev_s3 = pipe_s3;
    pipe_s3 = pipe_s2;
    pipe_s2 = pipe_s1;
    pipe_s1 = op;
    if (op.valid) last_issued = op;
    else last_issued = '{default: '0};
    apply_update();
    run_timers();
    if (!steady_env && $urandom_range(199) == 0) pd[$urandom_range(TB_CLASSES-1)] = random_pd();
    drive_issue(op);
    drive_env();
    #3;
    check_s2();
    check_s3();
  endtask

  task automatic sweep_sets(logic [OP_W-1:0] code, int count);
    op_t op;
    op = '{default: '0};
    op.valid = 1'b1;
    op.op = code;
    for (int s = 0; s < count; s++) begin
      op.laddr = {TAG_W'($urandom), set_pool[s][SET_W-1:0]};
      cycle(op);
    end
  endtask

  task automatic init_sets();
    sweep_sets(OP_INIT, POOL_SETS);
  endtask

  function automatic op_t directed_op(logic [OP_W-1:0] code, logic [CLS_W-1:0] cls,
                                      logic [LADDR_W-1:0] laddr, bit full);
    op_t op;
    op.valid = 1'b1;
    op.op = code;
    op.cls = cls;
    op.laddr = laddr;
    op.idx = '0;
    op.full = full;
    op.replay = 1'b0;
    op.rpq_idx = '0;
    return op;
  endfunction

  function automatic logic [WAY_W-1:0] way_of(logic [LADDR_W-1:0] laddr);
    int set;
    set = int'(laddr[SET_W-1:0]);
    for (int w = 0; w < WAYS; w++) begin
      if (ref_valid[set][w] && ref_tag[set][w] == laddr[LADDR_W-1:SET_W]) return w[WAY_W-1:0];
    end
    $error("line %h is in no way", laddr);
    errors++;
    return '0;
  endfunction

  function automatic int way_holding(logic [LADDR_W-1:0] laddr);
    int set;
    set = int'(laddr[SET_W-1:0]);
    for (int w = 0; w < WAYS; w++) begin
      if (ref_valid[set][w] && ref_tag[set][w] == laddr[LADDR_W-1:SET_W]) return w;
    end
    return -1;
  endfunction

  function automatic int mshr_of(logic [LADDR_W-1:0] laddr);
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_in_cam[m] && mshr_line[m] == laddr) return m;
    end
    return -1;
  endfunction

  op_t plan_ops[$];
  logic [KIND_W-1:0] plan_kinds[$];
  int plan_way_of[int];
  int plan_done = 0;

  function automatic void plan(logic [OP_W-1:0] code, logic [CLS_W-1:0] cls, int tag_slot, bit full,
                               logic [KIND_W-1:0] kind);
    plan_ops.push_back(directed_op(code, cls, pool_line(0, tag_slot), full));
    plan_kinds.push_back(kind);
  endfunction

  function automatic void plan_maint_range(int tag_slot, logic [1:0] mop, logic [KIND_W-1:0] kind);
    op_t op;
    op = directed_op(OP_MAINT, 4'd0, pool_line(0, tag_slot), 1'b0);
    op.idx = {4'd0, mop};
    plan_ops.push_back(op);
    plan_kinds.push_back(kind);
  endfunction

  // Set/way form on the way that holds the line when the operation issues
  function automatic void plan_maint_setway(int tag_slot, logic [1:0] mop, logic [KIND_W-1:0] kind);
    op_t op;
    op = directed_op(OP_MAINT, 4'd0, LADDR_W'(set_pool[0]), 1'b0);
    op.idx = {mop, 4'd0};
    plan_ops.push_back(op);
    plan_kinds.push_back(kind);
    plan_way_of[plan_ops.size()-1] = tag_slot;
  endfunction

  function automatic void plan_idle(int n);
    repeat (n) begin
      plan_ops.push_back('{default: '0});
      plan_kinds.push_back(KIND_OTHER);
    end
  endfunction

  // Run the planned operations. An install in the plan names its line, and
  // the MSHR is looked up when it issues.
  task automatic run_plan();
    op_t op;
    int  m;
    plan_done = 0;
    while (plan_ops.size() > 0) begin
      op = plan_ops.pop_front();
      if (op.valid) directed_expect.push_back(plan_kinds[0]);
      void'(plan_kinds.pop_front());
      if (plan_way_of.exists(plan_done)) begin
        op.idx[WAY_W-1:0] = way_of(pool_line(0, plan_way_of[plan_done]));
      end
      plan_done++;
      if (op.valid && op.op == OP_INSTALL) begin
        m = mshr_of(op.laddr);
        op.idx = IDX_W'(m);
        mshr_inst_issued[m] = 1'b1;
      end
      cycle(op);
    end
    plan_way_of.delete();
    if (directed_expect.size() != 0) begin
      $error("directed cases left %0d outcomes unchecked", directed_expect.size());
      errors++;
    end
  endtask

  // Known corner cases on one set, with every resource free
  task automatic directed_cases();
    steady_env = 1'b1;

    // Only eligible way pending, then a merge, then a hit right after the install
    plan_idle(2);
    plan(OP_READ, 4'd5, 0, 1'b0, KIND_ALLOC);
    plan(OP_READ, 4'd5, 1, 1'b0, KIND_BYPASS);
    plan(OP_WRITE, 4'd0, 0, 1'b0, KIND_MERGE);
    plan_idle(2);
    plan(OP_INSTALL, 4'd0, 0, 1'b0, KIND_INSTALL);
    plan(OP_READ, 4'd0, 0, 1'b0, KIND_HIT);

    // Fill the set with full writes back to back, evict by rank, then look up
    // the dirty victim in the next cycle
    for (int t = 2; t <= WAYS; t++) plan(OP_WRITE, 4'd0, t, 1'b1, KIND_FULL_WRITE);
    plan(OP_READ, 4'd0, 2, 1'b0, KIND_HIT);
    plan(OP_WRITE, 4'd0, WAYS + 1, 1'b1, KIND_FULL_WRITE);
    plan(OP_READ, 4'd1, WAYS + 2, 1'b0, KIND_ALLOC);
    plan(OP_READ, 4'd0, 3, 1'b0, KIND_ALLOC);
    plan_idle(3);
    run_plan();

    // A bypassed write leaves a partial buffer entry. A read of its line in
    // the next cycle parks on it, and a second read right behind parks
    // behind the first.
    plan(OP_WRITE, 4'd4, WAYS + 5, 1'b0, KIND_BYPASS);
    plan(OP_READ, 4'd0, WAYS + 5, 1'b0, KIND_RETURN);
    plan(OP_READ, 4'd1, WAYS + 5, 1'b0, KIND_RETURN);
    plan_idle(3);
    run_plan();

    // Maintenance: clean a dirty line and hit it at once, clean and
    // invalidate it by set and way and find it in the buffer in the next
    // cycle, then invalidate a dirty line that is not written back
    plan(OP_WRITE, 4'd0, WAYS + 3, 1'b1, KIND_FULL_WRITE);
    plan_maint_range(WAYS + 3, 2'd1, KIND_OTHER);
    plan(OP_READ, 4'd0, WAYS + 3, 1'b0, KIND_HIT);
    plan(OP_WRITE, 4'd0, WAYS + 3, 1'b0, KIND_HIT);
    plan_maint_setway(WAYS + 3, 2'd3, KIND_OTHER);
    plan(OP_READ, 4'd0, WAYS + 3, 1'b0, KIND_ALLOC);
    plan(OP_WRITE, 4'd0, WAYS + 4, 1'b1, KIND_FULL_WRITE);
    plan_maint_range(WAYS + 4, 2'd2, KIND_OTHER);
    plan(OP_READ, 4'd0, WAYS + 4, 1'b0, KIND_ALLOC);
    plan_maint_range(WAYS + 4, 2'd3, KIND_RETURN);
    plan_idle(3);
    run_plan();
    steady_env = 1'b0;
  endtask

  // PDP on class 5, which owns way 0 only. A protected line makes the next
  // misses bypass and still hits, and with a distance of 1 it is unprotected
  // one access later.
  task automatic directed_pdp();
    steady_env = 1'b1;
    pd[5] = 16;
    plan_idle(2);
    plan(OP_READ, 4'd5, 0, 1'b0, KIND_ALLOC);
    plan_idle(3);
    plan(OP_INSTALL, 4'd5, 0, 1'b0, KIND_INSTALL);
    plan(OP_READ, 4'd5, 1, 1'b0, KIND_BYPASS);
    plan(OP_WRITE, 4'd5, 2, 1'b0, KIND_BYPASS);
    plan(OP_READ, 4'd5, 0, 1'b0, KIND_HIT);
    plan_idle(3);
    run_plan();

    pd[5] = 1;
    plan(OP_READ, 4'd5, 0, 1'b0, KIND_HIT);
    plan(OP_READ, 4'd5, 3, 1'b0, KIND_ALLOC);
    plan_idle(3);
    run_plan();
    steady_env = 1'b0;
  endtask

  function automatic bit env_busy();
    for (int m = 0; m < MSHRS; m++) if (mshr_busy[m]) return 1'b1;
    for (int e = 0; e < WBB_ENTRIES; e++) if (wbb_busy[e]) return 1'b1;
    return pipe_s1.valid || pipe_s2.valid || pipe_s3.valid;
  endfunction

  // Quiesce before a policy change by installing every MSHR and letting the
  // write-back buffer empty
  task automatic drain();
    op_t op;
    int  guard;
    guard = 0;
    while (env_busy() && guard < 5000) begin
      op = '{default: '0};
      for (int m = 0; m < MSHRS; m++) begin
        if (!op.valid && mshr_busy[m] && mshr_in_cam[m] && !mshr_inst_issued[m] &&
            mshr_ready_timer[m] == 0) begin
          mshr_inst_issued[m] = 1'b1;
          op.valid = 1'b1;
          op.op = OP_INSTALL;
          op.cls = pick_class();
          op.laddr = mshr_line[m];
          op.idx = IDX_W'(m);
        end
      end
      cycle(op);
      guard++;
    end
    if (env_busy()) begin
      $error("slice did not quiesce");
      errors++;
    end
  endtask

  task automatic idle_cycles(int n);
    op_t op;
    op = '{default: '0};
    repeat (n) cycle(op);
  endtask

  // Reset in the middle of traffic, then init again in the first cycle after
  task automatic reset_pipeline();
    op_t op;
    op = '{default: '0};
    @(negedge clk);
    rst_n = 1'b0;
    drive_issue(op);
    repeat (3) @(negedge clk);
    if (s3_valid !== 1'b0 || pipe_idle !== 1'b1) begin
      $error("pipeline not empty in reset");
      errors++;
    end
    pipe_s1 = op;
    pipe_s2 = op;
    pipe_s3 = op;
    prev_s3 = op;
    last_issued = op;
    clear_env();
    learn_reset();
    release_reset = 1'b1;
    resets_done++;
    init_sets();
  endtask

  // Rows left in the RAMs must match the reference
  task automatic check_rams();
    logic [WAYS*(TAG_W+2)-1:0] tag_row;
    logic [WAYS*STATE_W-1:0] state_row;
    int set;
    for (int s = 0; s < POOL_SETS; s++) begin
      set = set_pool[s];
      tag_row = dut.u_tag_ram.mem[set];
      state_row = dut.u_repl.u_state_ram.mem[set];
      for (int w = 0; w < WAYS; w++) begin
        if (tag_row[w*(TAG_W+2)+TAG_W+1] !== ref_valid[set][w] ||
            (ref_valid[set][w] && (tag_row[w*(TAG_W+2)+:TAG_W] !== ref_tag[set][w] ||
                                   tag_row[w*(TAG_W+2)+TAG_W] !== ref_dirty[set][w]))) begin
          $error("set %0d way %0d tag entry differs from the reference", set, w);
          errors++;
        end
        if (int'(state_row[w*STATE_W+:STATE_W]) != ref_state[set][w]) begin
          $error("set %0d way %0d state %0d, expected %0d", set, w, state_row[w*STATE_W+:STATE_W],
                 ref_state[set][w]);
          errors++;
        end
      end
    end
  endtask

  task automatic require(string what, int count, int minimum);
    $display("  %s: %0d", what, count);
    if (count < minimum) begin
      $error("coverage: %s seen %0d times, need %0d", what, count, minimum);
      errors++;
    end
  endtask

  function automatic void clear_counts();
    foreach (kind_count[k]) kind_count[k] = 0;
    same_set_pairs = 0;
    install_then_lookup = 0;
    alloc_then_same_line = 0;
    dirty_evictions = 0;
    clean_evictions = 0;
    bypass_reads = 0;
    bypass_writes = 0;
    failed_installs = 0;
    policy_victims = 0;
    resets_done = 0;
    aged_victims = 0;
    draws = 0;
    brrip_wins = 0;
    insert_srrip_leader = 0;
    insert_brrip_leader = 0;
    insert_follow_srrip = 0;
    insert_follow_brrip = 0;
    pdp_ageing_draws = 0;
    pdp_idle_draws = 0;
    protected_bypasses = 0;
    protected_hits = 0;
    state_rows = 0;
    maint_cleans = 0;
    maint_invalidates = 0;
    maint_setway = 0;
    maint_returns = 0;
    maint_absent = 0;
    foreach (park_count[k]) park_count[k] = 0;
    class_returns = 0;
    replays_done = 0;
    replays_parked = 0;
    copies = 0;
    mshr_blocked = 0;
    wbb_blocked = 0;
    double_claims = 0;
    share_returns = 0;
  endfunction

  function automatic string policy_name(int code);
    case (code)
      POLICY_LRU: return "LRU";
      POLICY_SRRIP: return "SRRIP";
      POLICY_BRRIP: return "BRRIP";
      POLICY_DRRIP: return "DRRIP";
      default: return "PDP";
    endcase
  endfunction

  task automatic report_policy();
    $display("%s, EPSILON %0d:", policy_name(policy), epsilon);
    require("hits", kind_count[KIND_HIT], 100);
    require("allocations", kind_count[KIND_ALLOC], 100);
    require("merges", kind_count[KIND_MERGE], 50);
    require("full writes", kind_count[KIND_FULL_WRITE], 50);
    require("bypassed reads", bypass_reads, 20);
    require("bypassed writes", bypass_writes, 20);
    require("returns", kind_count[KIND_RETURN], 50);
    require("installs", kind_count[KIND_INSTALL], 100);
    require("failed installs", failed_installs, 10);
    require("clean evictions", clean_evictions, 50);
    require("dirty evictions", dirty_evictions, 50);
    require("victims by policy", policy_victims, 100);
    require("same set back to back", same_set_pairs, 1000);
    require("install then same line", install_then_lookup, 50);
    require("merge right after same line", alloc_then_same_line, 20);
    require("resets in traffic", resets_done, 1);
    require("state rows in traffic", state_rows, 20);
    require("maintenance cleans", maint_cleans, 20);
    require("maintenance invalidates", maint_invalidates, 20);
    require("maintenance by set and way", maint_setway, 100);
    require("maintenance returns", maint_returns, 10);
    require("maintenance on absent lines", maint_absent, 50);
    require("parks for an MSHR", park_count[PARK_MSHR], 50);
    require("parks on a partial buffer entry", park_count[PARK_WBB_PARTIAL], 20);
    require("parks of writes on a bypass MSHR", park_count[PARK_BYPASS_WRITE], 5);
    require("parks for a buffer entry", park_count[PARK_WBB_CAP], 50);
    require("parks behind the line", park_count[PARK_LINE], 50);
    require("returns to the class queue", class_returns, 20);
    require("replays that complete", replays_done, 100);
    require("replays that park again", replays_parked, 50);
    require("copies from the buffer", copies, 20);
    require("misses held for an older miss", mshr_blocked, 5);
    require("requests held for an older buffer claim", wbb_blocked, 5);
    require("limit parks that claim both", double_claims, 5);
    require("returns for the class share", share_returns, 5);
    case (policy)
      POLICY_LRU, POLICY_SRRIP: begin
      end
      POLICY_BRRIP: begin
        require("draws", draws, 500);
        require("winning draws", brrip_wins, 5);
      end
      POLICY_DRRIP: begin
        require("draws", draws, 200);
        require("winning draws", brrip_wins, 5);
        require("insertions in SRRIP leaders", insert_srrip_leader, 100);
        require("insertions in BRRIP leaders", insert_brrip_leader, 100);
        require("follower insertions as SRRIP", insert_follow_srrip, 50);
        require("follower insertions as BRRIP", insert_follow_brrip, 50);
      end
      default: begin
        require("draws", draws, 1000);
        require("draws that age", pdp_ageing_draws, 500);
        require("draws that do not age", pdp_idle_draws, 100);
        require("bypasses of protected ways", protected_bypasses, 50);
        require("hits on protected lines", protected_hits, 100);
      end
    endcase
    if (policy_rrip()) require("victims after ageing", aged_victims, 100);
  endtask

  // One policy from its state reset, with directed cases and then random
  // traffic with a reset half way
  task automatic run_policy(int code);
    drain();
    rpq_clear();
    policy = code;
    cfg_policy = code[POLICY_W-1:0];
    epsilon = $urandom_range(3);
    learn_reset();
    clear_counts();

    // A policy change rewrites the state rows and keeps the lines. The
    // directed cases want their own set empty.
    if (policies_run == 0) begin
      init_sets();
    end else begin
      sweep_sets(OP_STATE, POOL_SETS);
      sweep_sets(OP_INIT, 1);
    end
    idle_cycles(3);
    check_rams();
    if (policy == POLICY_PDP) directed_pdp();
    else directed_cases();
    for (int n = 0; n < num_ops; n++) begin
      if (n == num_ops / 2) reset_pipeline();
      cycle(next_random_op());
    end
    idle_cycles(3);
    check_rams();
    report_policy();
    policies_run++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", num_ops)) num_ops = 24000;
    void'($urandom(seed));

    // Way masks: full, low half, high half, interleaved, none, one way
    class_mask[0] = 16'hffff;
    class_mask[1] = 16'h00ff;
    class_mask[2] = 16'hff00;
    class_mask[3] = 16'h0f0f;
    class_mask[4] = 16'h0000;
    class_mask[5] = 16'h0001;
    for (int c = TB_CLASSES; c < CLASSES; c++) class_mask[c] = 16'($urandom);
    for (int c = 0; c < CLASSES; c++) cfg_way_mask[c*WAYS+:WAYS] = class_mask[c];
    policy = POLICY_LRU;
    cfg_policy = POLICY_LRU;
    epsilon = 1;
    learn_reset();

    // Both set edges, two followers, and two leaders of each DRRIP kind
    set_pool[0] = 0;
    set_pool[1] = 1;
    set_pool[2] = SETS - 1;
    set_pool[3] = SETS / 2 + 4;
    set_pool[4] = 31;
    set_pool[5] = SETS - 32;
    for (int s = 0; s < POOL_SETS; s++) begin
      for (int t = 0; t < POOL_TAGS; t++) begin
        tag_pool[s][t] = TAG_W'({$urandom, $urandom});
        for (int u = 0; u < t; u++) begin
          if (tag_pool[s][u] == tag_pool[s][t]) tag_pool[s][t] = tag_pool[s][t] + 1'b1;
        end
      end
    end

    pipe_s1 = '{default: '0};
    pipe_s2 = '{default: '0};
    pipe_s3 = '{default: '0};
    prev_s3 = '{default: '0};
    last_issued = '{default: '0};
    clear_env();
    drive_issue(pipe_s1);
    drive_env();

    repeat (4) @(negedge clk);
    release_reset = 1'b1;
    $display("tb_atc_tagpipe SET_W=%0d seed=%0d", SET_W, seed);
    run_policy(POLICY_LRU);
    run_policy(POLICY_SRRIP);
    run_policy(POLICY_BRRIP);
    run_policy(POLICY_DRRIP);
    run_policy(POLICY_PDP);
    run_policy(POLICY_LRU);

    $display("%0d operations checked", checked);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
