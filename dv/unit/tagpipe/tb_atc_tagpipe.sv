// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -GSET_W=10 --top-module tb_atc_tagpipe -Mdir build/tagpipe_10 -o Vtb_atc_tagpipe rtl/atc_ram_1r1w.v rtl/atc_repl.v rtl/atc_tagpipe.v dv/checkers/atc_tagpipe_chk.sv dv/unit/tagpipe/tb_atc_tagpipe.sv && build/tagpipe_10/Vtb_atc_tagpipe +seed=1

module tb_atc_tagpipe #(
    parameter SET_W = 10
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAG_W = LADDR_W - SET_W;
  localparam SETS = 1 << SET_W;
  localparam POOL_SETS = 4;
  localparam POOL_TAGS = 24;
  localparam TB_CLASSES = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic [    POLICY_W-1:0] cfg_policy;
  logic [CLASSES*WAYS-1:0] cfg_way_mask;
  logic                    iss_valid;
  logic [        OP_W-1:0] iss_op;
  logic [       CLS_W-1:0] iss_cls;
  logic [     LADDR_W-1:0] iss_laddr;
  logic [       IDX_W-1:0] iss_idx;
  logic                    iss_full;
  logic                    wdb_rd_en;
  logic [    WR_TRK_W-1:0] wdb_rd_idx;
  logic [      MSHR_W-1:0] inst_lk_idx;
  logic [     LADDR_W-1:0] inst_lk_laddr;
  logic [       WAY_W-1:0] inst_lk_way;
  logic                    inst_lk_bypass;
  logic [     LADDR_W-1:0] s2_lk_laddr;
  logic                    mshr_lk_hit;
  logic [      MSHR_W-1:0] mshr_lk_idx;
  logic                    mshr_lk_bypass;
  logic [        WAYS-1:0] mshr_lk_pend;
  logic                    mshr_free_valid;
  logic [      MSHR_W-1:0] mshr_free_idx;
  logic [     CLASSES-1:0] mshr_alloc_ok;
  logic                    wbb_lk_hit;
  logic [       WBB_W-1:0] wbb_lk_idx;
  logic                    wbb_lk_full;
  logic                    wbb_free_valid;
  logic [       WBB_W-1:0] wbb_free_idx;
  logic [     CLASSES-1:0] wbb_alloc_ok;
  logic [             1:0] s3_inst_resp;
  logic                    s3_inst_dirty;
  logic                    s3_valid;
  logic [        OP_W-1:0] s3_op;
  logic [       CLS_W-1:0] s3_cls;
  logic [     LADDR_W-1:0] s3_laddr;
  logic [       IDX_W-1:0] s3_idx;
  logic                    s3_full;
  logic [      KIND_W-1:0] s3_kind;
  logic [       WAY_W-1:0] s3_way;
  logic [      MSHR_W-1:0] s3_mshr;
  logic                    s3_evict;
  logic                    s3_evict_dirty;
  logic [     LADDR_W-1:0] s3_evict_laddr;
  logic [       WBB_W-1:0] s3_wbb_idx;
  logic                    pipe_idle;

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
      .s3_inst_resp   (s3_inst_resp),
      .s3_inst_dirty  (s3_inst_dirty),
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
  } outcome_t;

  // Reference tags and LRU ranks
  logic [TAG_W-1:0] ref_tag[SETS][WAYS];
  bit ref_valid[SETS][WAYS];
  bit ref_dirty[SETS][WAYS];
  int ref_rank[SETS][WAYS];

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
  int lru_victims = 0;
  int resets_done = 0;

  int seed;
  int num_ops;
  bit release_reset = 1'b0;
  bit steady_env = 1'b0;
  logic [KIND_W-1:0] directed_expect[$];

  // Reference model
  function automatic void ref_promote(int set, int way);
    int old_rank;
    old_rank = ref_rank[set][way];
    for (int w = 0; w < WAYS; w++) begin
      if (ref_rank[set][w] < old_rank) ref_rank[set][w]++;
    end
    ref_rank[set][way] = 0;
  endfunction

  function automatic void ref_init_set(int set);
    for (int w = 0; w < WAYS; w++) begin
      ref_valid[set][w] = 1'b0;
      ref_dirty[set][w] = 1'b0;
      ref_tag[set][w]   = '0;
      ref_rank[set][w]  = w;
    end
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

  // Invalid eligible ways first, lowest index, then the largest rank
  function automatic int ref_victim(int set, logic [WAYS-1:0] elig, output bit by_rank);
    int best = -1;
    by_rank = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (elig[w] && !ref_valid[set][w]) return w;
    end
    by_rank = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (elig[w] && (best < 0 || ref_rank[set][w] > ref_rank[set][best])) best = w;
    end
    return best;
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
    bit by_rank;
    bit victim_dirty;
    bit take;

    out = '{default: '0};
    upd = '{default: '0};
    set = int'(op.laddr[SET_W-1:0]);
    tag = op.laddr[LADDR_W-1:SET_W];
    mshr_ok = mshr_free_valid && mshr_alloc_ok[op.cls];
    wbb_ok = wbb_free_valid && wbb_alloc_ok[op.cls];

    case (op.op)
      OP_READ, OP_WRITE: begin
        hit_way = -1;
        for (int w = 0; w < WAYS; w++) begin
          if (ref_valid[set][w] && ref_tag[set][w] == tag) hit_way = w;
        end
        mshr_hit = -1;
        for (int m = 0; m < MSHRS; m++) begin
          if (mshr_in_cam[m] && mshr_line[m] == op.laddr) mshr_hit = m;
        end
        wbb_hit = 1'b0;
        for (int e = 0; e < WBB_ENTRIES; e++) begin
          if (wbb_busy[e] && wbb_line[e] == op.laddr) wbb_hit = 1'b1;
        end
        elig = class_mask[op.cls] & ~ref_pending(set);

        if (hit_way >= 0) begin
          out.kind = KIND_HIT;
          out.way  = hit_way[WAY_W-1:0];
          if (op.op == OP_WRITE) ref_dirty[set][hit_way] = 1'b1;
          ref_promote(set, hit_way);
        end else if (mshr_hit >= 0) begin
          if (mshr_bypass[mshr_hit] && op.op == OP_WRITE) begin
            out.kind = KIND_RETURN;
          end else begin
            out.kind = KIND_MERGE;
            out.mshr = mshr_hit[MSHR_W-1:0];
            if (!mshr_bypass[mshr_hit]) begin
              out.way = mshr_way[mshr_hit][WAY_W-1:0];
              ref_promote(set, mshr_way[mshr_hit]);
            end
            if (op.op == OP_WRITE) begin
              upd.mshr_merge_dirty = 1'b1;
              upd.merge_idx = mshr_hit[MSHR_W-1:0];
            end
          end
        end else if (wbb_hit) begin
          out.kind = KIND_RETURN;
        end else if (elig == '0) begin
          if (op.op == OP_READ && mshr_ok) begin
            out.kind = KIND_BYPASS;
            out.mshr = mshr_free_idx;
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
          end else begin
            out.kind = KIND_RETURN;
          end
        end else begin
          victim = ref_victim(set, elig, by_rank);
          victim_dirty = ref_valid[set][victim] && ref_dirty[set][victim];
          if (op.op == OP_WRITE && op.full) begin
            take = !victim_dirty || wbb_ok;
            out.kind = take ? KIND_FULL_WRITE : KIND_RETURN;
          end else begin
            take = mshr_ok && (!victim_dirty || wbb_ok);
            out.kind = take ? KIND_ALLOC : KIND_RETURN;
          end
          if (take) begin
            out.way = victim[WAY_W-1:0];
            out.evict = ref_valid[set][victim];
            out.evict_dirty = victim_dirty;
            if (out.evict) out.evict_laddr = {ref_tag[set][victim], op.laddr[SET_W-1:0]};
            if (victim_dirty) begin
              out.wbb_idx   = wbb_free_idx;
              upd.wbb_alloc = 1'b1;
              upd.wbb_idx   = wbb_free_idx;
              upd.wbb_line  = out.evict_laddr;
            end
            if (by_rank) lru_victims++;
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
            ref_promote(set, victim);
          end
        end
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
    end
    pending_update = '{default: '0};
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
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (wbb_busy[e] && wbb_line[e] == s2_lk_laddr) begin
        wbb_lk_hit  = 1'b1;
        wbb_lk_idx  = e[WBB_W-1:0];
        wbb_lk_full = 1'b1;
      end
    end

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

    // The lookup index is combinational from iss_idx, which was just driven
    inst_lk_laddr  = mshr_line[iss_idx[MSHR_W-1:0]];
    inst_lk_way    = mshr_way[iss_idx[MSHR_W-1:0]][WAY_W-1:0];
    inst_lk_bypass = mshr_bypass[iss_idx[MSHR_W-1:0]];
    s3_inst_resp   = mshr_resp[s3_idx[MSHR_W-1:0]];
    s3_inst_dirty  = mshr_dirty[s3_idx[MSHR_W-1:0]];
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

  function automatic op_t next_random_op();
    op_t op;
    int  installable[$];
    int  m;
    int  slot;

    op = '{default: '0};
    if ($urandom_range(99) < 12) return op;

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

    if ($urandom_range(99) < 2) begin
      op.valid = 1'b1;
      op.op = OP_MAINT;
      op.laddr = pool_line($urandom_range(POOL_SETS - 1), $urandom_range(POOL_TAGS - 1));
      return op;
    end

    if (last_issued.valid && last_issued.op != OP_INIT && $urandom_range(99) < 10) begin
      return make_lookup(last_issued.laddr);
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
        s3_evict_laddr !== exp.evict_laddr || s3_wbb_idx !== exp.wbb_idx) begin
      $display("op %0d cls %0d line %h: got kind %0d way %0d mshr %0d evict %0b/%0b %h wbb %0d",
               pipe_s3.op, pipe_s3.cls, pipe_s3.laddr, s3_kind, s3_way, s3_mshr, s3_evict,
               s3_evict_dirty, s3_evict_laddr, s3_wbb_idx);
      $display("  expected kind %0d way %0d mshr %0d evict %0b/%0b %h wbb %0d", exp.kind, exp.way,
               exp.mshr, exp.evict, exp.evict_dirty, exp.evict_laddr, exp.wbb_idx);
      $error("S3 outcome differs from the reference");
      errors++;
    end
  endtask

  task automatic check_s2();
    bit expect_read;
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
    drive_issue(op);
    drive_env();
    #3;
    check_s2();
    check_s3();
  endtask

  task automatic init_sets();
    op_t op;
    op = '{default: '0};
    op.valid = 1'b1;
    op.op = OP_INIT;
    for (int s = 0; s < POOL_SETS; s++) begin
      op.laddr = {TAG_W'($urandom), set_pool[s][SET_W-1:0]};
      cycle(op);
    end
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
    return op;
  endfunction

  function automatic int mshr_of(logic [LADDR_W-1:0] laddr);
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_in_cam[m] && mshr_line[m] == laddr) return m;
    end
    return -1;
  endfunction

  op_t plan_ops[$];
  logic [KIND_W-1:0] plan_kinds[$];

  function automatic void plan(logic [OP_W-1:0] code, logic [CLS_W-1:0] cls, int tag_slot, bit full,
                               logic [KIND_W-1:0] kind);
    plan_ops.push_back(directed_op(code, cls, pool_line(0, tag_slot), full));
    plan_kinds.push_back(kind);
  endfunction

  function automatic void plan_idle(int n);
    repeat (n) begin
      plan_ops.push_back('{default: '0});
      plan_kinds.push_back(KIND_OTHER);
    end
  endfunction

  // Known corner cases on one set, with every resource free. An install in
  // the plan names its line, and the MSHR is looked up when it issues.
  task automatic directed_cases();
    op_t op;
    int  m;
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
    plan(OP_READ, 4'd0, 3, 1'b0, KIND_RETURN);
    plan_idle(3);

    while (plan_ops.size() > 0) begin
      op = plan_ops.pop_front();
      if (op.valid) directed_expect.push_back(plan_kinds[0]);
      void'(plan_kinds.pop_front());
      if (op.valid && op.op == OP_INSTALL) begin
        m = mshr_of(op.laddr);
        op.idx = IDX_W'(m);
        mshr_inst_issued[m] = 1'b1;
      end
      cycle(op);
    end
    if (directed_expect.size() != 0) begin
      $error("directed cases left %0d outcomes unchecked", directed_expect.size());
      errors++;
    end
    steady_env = 1'b0;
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
        if (int'(state_row[w*STATE_W+:STATE_W]) != ref_rank[set][w]) begin
          $error("set %0d way %0d rank %0d, expected %0d", set, w, state_row[w*STATE_W+:STATE_W],
                 ref_rank[set][w]);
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

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", num_ops)) num_ops = 40000;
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
    cfg_policy  = POLICY_LRU;

    set_pool[0] = 0;
    set_pool[1] = 1;
    set_pool[2] = SETS - 1;
    set_pool[3] = SETS / 2 + 5;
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
    init_sets();
    directed_cases();

    for (int n = 0; n < num_ops; n++) begin
      if (n == num_ops / 2) reset_pipeline();
      cycle(next_random_op());
    end
    idle_cycles(3);
    check_rams();

    $display("tb_atc_tagpipe SET_W=%0d seed=%0d: %0d operations checked", SET_W, seed, checked);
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
    require("victims by rank", lru_victims, 100);
    require("same set back to back", same_set_pairs, 1000);
    require("install then same line", install_then_lookup, 50);
    require("merge right after same line", alloc_then_same_line, 20);
    require("resets in traffic", resets_done, 1);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
