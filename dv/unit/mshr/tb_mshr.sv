// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl -GSET_W=10 --top-module tb_mshr -Mdir build/mshr_10 -o Vtb_mshr rtl/atc_mshr_entry.v rtl/atc_quota_terms.v rtl/atc_mshr_queue.v rtl/atc_mshr.v dv/checkers/atc_mshr_chk.sv dv/unit/mshr/tb_mshr.sv && build/mshr_10/Vtb_mshr +seed=1 +verilator+rand+reset+2

module tb_mshr #(
    parameter SET_W = 10
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */ localparam QUOTA_W = 6;
  localparam POISON_ENTRIES = 8;
  localparam POISON_W = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic [CLASSES*QUOTA_W-1:0] cfg_mshr_reserve;
  logic [CLASSES*QUOTA_W-1:0] cfg_mshr_max;
  logic [         MSHR_W-1:0] inst_lk_idx;
  logic [        LADDR_W-1:0] inst_lk_laddr;
  logic [          WAY_W-1:0] inst_lk_way;
  logic                       inst_lk_bypass;
  logic [        LADDR_W-1:0] s2_lk_laddr;
  logic                       mshr_lk_hit;
  logic [         MSHR_W-1:0] mshr_lk_idx;
  logic                       mshr_lk_bypass;
  logic [           WAYS-1:0] mshr_lk_pend;
  logic                       mshr_free_valid;
  logic [         MSHR_W-1:0] mshr_free_idx;
  logic [        CLASSES-1:0] mshr_alloc_ok;
  logic                       s3_valid;
  logic [           OP_W-1:0] s3_op;
  logic [          CLS_W-1:0] s3_cls;
  logic [        LADDR_W-1:0] s3_laddr;
  logic [          IDX_W-1:0] s3_idx;
  logic [         KIND_W-1:0] s3_kind;
  logic [          WAY_W-1:0] s3_way;
  logic [         MSHR_W-1:0] s3_mshr;
  logic                       s3_copy;
  logic [          WBB_W-1:0] s3_copy_idx;
  logic                       wbcp_req_valid;
  logic                       wbcp_req_ready;
  logic [         MSHR_W-1:0] wbcp_req_mshr;
  logic [          WBB_W-1:0] wbcp_req_wbb;
  logic                       wbcp_valid;
  logic [         MSHR_W-1:0] wbcp_mshr;
  logic [         LINE_W-1:0] wbcp_data;
  logic [         LINE_W-1:0] wdb_rd_data;
  logic [     LINE_BYTES-1:0] wdb_rd_strb;
  logic [                1:0] s3_inst_resp;
  logic                       s3_inst_dirty;
  logic [         LINE_W-1:0] s3_inst_data;
  logic [        CLASSES-1:0] inst_req;
  logic [ CLASSES*MSHR_W-1:0] inst_req_idx;
  logic                       inst_grant_valid;
  logic [         MSHR_W-1:0] inst_grant_idx;
  logic                       fill_req_valid;
  logic                       fill_req_ready;
  logic [         MSHR_W-1:0] fill_req_idx;
  logic [        LADDR_W-1:0] fill_req_laddr;
  logic                       fill_valid;
  logic [         MSHR_W-1:0] fill_idx;
  logic                       fill_beat;
  logic [       M_DATA_W-1:0] fill_data;
  logic [                1:0] fill_resp;
  logic [          MSHRS-1:0] mshr_done;
  logic [        MSHRS*2-1:0] mshr_status;
  logic [         MSHR_W-1:0] copy_rd_idx;
  logic [         LINE_W-1:0] copy_rd_data;
  logic                       copy_done_valid;
  logic [         MSHR_W-1:0] copy_done_idx;
  logic                       fill_err_evt;
  logic [        LADDR_W-1:0] fill_err_laddr;
  logic                       mshr_freed;
  logic                       mshr_idle;
  logic                       s3_full;
  logic                       victim_uncorr_evt;
  logic [        LADDR_W-1:0] victim_uncorr_laddr;
  logic                       wb_err_evt;
  logic [        LADDR_W-1:0] wb_err_laddr;
  logic [       POISON_W-1:0] poison_idx;
  logic                       poison_clear;
  logic                       poison_valid;
  logic [        LADDR_W-1:0] poison_laddr;
  logic [                1:0] poison_lost;

  atc_mshr #(
      .SET_W(SET_W)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_mshr_reserve   (cfg_mshr_reserve),
      .cfg_mshr_max       (cfg_mshr_max),
      .inst_lk_idx        (inst_lk_idx),
      .inst_lk_laddr      (inst_lk_laddr),
      .inst_lk_way        (inst_lk_way),
      .inst_lk_bypass     (inst_lk_bypass),
      .s2_lk_laddr        (s2_lk_laddr),
      .mshr_lk_hit        (mshr_lk_hit),
      .mshr_lk_idx        (mshr_lk_idx),
      .mshr_lk_bypass     (mshr_lk_bypass),
      .mshr_lk_pend       (mshr_lk_pend),
      .mshr_free_valid    (mshr_free_valid),
      .mshr_free_idx      (mshr_free_idx),
      .mshr_alloc_ok      (mshr_alloc_ok),
      .s3_valid           (s3_valid),
      .s3_op              (s3_op),
      .s3_cls             (s3_cls),
      .s3_laddr           (s3_laddr),
      .s3_idx             (s3_idx),
      .s3_kind            (s3_kind),
      .s3_full            (s3_full),
      .s3_way             (s3_way),
      .s3_mshr            (s3_mshr),
      .s3_copy            (s3_copy),
      .s3_copy_idx        (s3_copy_idx),
      .wdb_rd_data        (wdb_rd_data),
      .wdb_rd_strb        (wdb_rd_strb),
      .s3_inst_resp       (s3_inst_resp),
      .s3_inst_dirty      (s3_inst_dirty),
      .s3_inst_data       (s3_inst_data),
      .inst_req           (inst_req),
      .inst_req_idx       (inst_req_idx),
      .inst_grant_valid   (inst_grant_valid),
      .inst_grant_idx     (inst_grant_idx),
      .fill_req_valid     (fill_req_valid),
      .fill_req_ready     (fill_req_ready),
      .fill_req_idx       (fill_req_idx),
      .fill_req_laddr     (fill_req_laddr),
      .fill_valid         (fill_valid),
      .fill_idx           (fill_idx),
      .fill_beat          (fill_beat),
      .fill_data          (fill_data),
      .fill_resp          (fill_resp),
      .wbcp_req_valid     (wbcp_req_valid),
      .wbcp_req_ready     (wbcp_req_ready),
      .wbcp_req_mshr      (wbcp_req_mshr),
      .wbcp_req_wbb       (wbcp_req_wbb),
      .wbcp_valid         (wbcp_valid),
      .wbcp_mshr          (wbcp_mshr),
      .wbcp_data          (wbcp_data),
      .mshr_done          (mshr_done),
      .mshr_status        (mshr_status),
      .copy_rd_idx        (copy_rd_idx),
      .copy_rd_data       (copy_rd_data),
      .copy_done_valid    (copy_done_valid),
      .copy_done_idx      (copy_done_idx),
      .fill_err_evt       (fill_err_evt),
      .fill_err_laddr     (fill_err_laddr),
      .mshr_freed         (mshr_freed),
      .mshr_idle          (mshr_idle),
      .victim_uncorr_evt  (victim_uncorr_evt),
      .victim_uncorr_laddr(victim_uncorr_laddr),
      .wb_err_evt         (wb_err_evt),
      .wb_err_laddr       (wb_err_laddr),
      .poison_idx         (poison_idx),
      .poison_clear       (poison_clear),
      .poison_valid       (poison_valid),
      .poison_laddr       (poison_laddr),
      .poison_lost        (poison_lost)
  );

  // Reference model of every entry
  bit                           m_valid               [         MSHRS];
  bit                           m_cam                 [         MSHRS];
  bit     [        LADDR_W-1:0] m_laddr               [         MSHRS];
  bit     [          CLS_W-1:0] m_cls                 [         MSHRS];
  bit     [          WAY_W-1:0] m_way                 [         MSHRS];
  bit                           m_bypass              [         MSHRS];
  bit                           m_asked               [         MSHRS];
  bit     [                1:0] m_beats               [         MSHRS];
  bit     [                1:0] m_status              [         MSHRS];
  bit                           m_granted             [         MSHRS];
  bit                           m_installed           [         MSHRS];
  int                           m_waiters             [         MSHRS];
  bit     [         LINE_W-1:0] m_line                [         MSHRS];
  bit     [     LINE_BYTES-1:0] m_mask                [         MSHRS];
  bit                           m_poison              [         MSHRS];
  bit                           m_copy                [         MSHRS];
  bit     [          WBB_W-1:0] m_copy_idx            [         MSHRS];

  // Write-back buffer side: the line of each entry a copy reads, the copy
  // granted in the previous cycle, and the entries some MSHR copies from
  bit     [         LINE_W-1:0] buf_line              [   WBB_ENTRIES];
  bit                           buf_busy              [   WBB_ENTRIES];
  bit                           copy_due;
  int                           copy_due_mshr;

  // Poison table and the lost count, reported one cycle later
  bit                           t_valid               [POISON_ENTRIES];
  bit     [        LADDR_W-1:0] t_laddr               [POISON_ENTRIES];
  int                           exp_lost;

  // Quotas as the design's registered check sees them, one cycle behind
  bit     [CLASSES*QUOTA_W-1:0] seen_reserve;
  bit     [CLASSES*QUOTA_W-1:0] seen_max;

  bit                           exp_err_evt;
  bit     [        LADDR_W-1:0] exp_err_laddr;
  bit                           exp_freed;

  // Memory side: beats owed per entry and the cycle each becomes ready
  bit                           mem_owed              [         MSHRS] [2];
  longint                       mem_ready             [         MSHRS] [2];

  // Grants waiting to reach S3
  int                           install_queue         [             $];
  longint                       install_due           [             $];

  // Knobs of the running phase
  int                           knob_pool;
  int                           knob_classes;
  int                           knob_req_pct;
  int                           knob_read_pct;
  int                           knob_bypass_pct;
  int                           knob_err_pct;
  int                           knob_lat_max;
  int                           knob_ready_pct;
  int                           knob_grant_pct;
  int                           knob_copy_pct;
  int                           knob_source_pct;
  int                           knob_buf_ready_pct;
  int                           knob_reset_per_mil;
  int                           knob_poison_pct;
  int                           knob_unpoison_pct;
  bit     [        LADDR_W-1:0] pool                  [            64];
  bit     [          CLS_W-1:0] class_set             [       CLASSES];

  longint                       cycle;
  int                           errors;

  // Event counts, each must be reached
  int                           n_alloc;
  int                           n_alloc_write;
  int                           n_bypass;
  int                           n_merge_read;
  int                           n_merge_write;
  int                           n_fill_merge_same;
  int                           n_install;
  int                           n_install_dirty;
  int                           n_install_err;
  int                           n_free;
  int                           n_free_at_install;
  int                           n_free_same_cycle;
  int                           n_copy;
  int                           n_buf_alloc;
  int                           n_buf_fill;
  int                           n_buf_fill_merge_same;
  int                           n_buf_fill_poison;
  int                           n_buf_wait;
  int                           n_err_evt;
  int                           n_quota_block;
  int                           n_full;
  int                           n_pend_alias;
  int                           n_reset_busy;
  int                           n_alloc_b2b;
  int                           n_refuse_after_alloc;
  int                           n_alloc_with_retire;
  int                           n_pool_refusal;
  int                           n_cfg_change;
  int                           n_two_retire_class;
  int                           n_two_retire_edge;
  int                           n_poison_new;
  int                           n_poison_known;
  int                           n_poison_both;
  int                           n_poison_lost;
  int                           n_poison_alloc;
  int                           n_poison_beside;
  int                           n_poison_merge;
  int                           n_poison_install;
  int                           n_clear_soft;
  int                           n_clear_write;
  int                           n_clear_kept;

  // Last allocation, for back-to-back cases
  longint                       last_alloc_cycle;
  int                           last_alloc_cls;

  function automatic bit [LINE_W-1:0] random_line();
    bit [LINE_W-1:0] value;
    for (int w = 0; w < LINE_W / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit [LINE_BYTES-1:0] random_strobes();
    bit [LINE_BYTES-1:0] value;
    case ($urandom_range(
        3
    ))
      0: value = {$urandom, $urandom} & {$urandom, $urandom};
      1: value = 64'hff << (8 * $urandom_range(7));
      2: value = {$urandom, $urandom};
      default: value = 64'h1 << $urandom_range(63);
    endcase
    if (value == '0) value = 64'h1;
    if (value == '1) value[$urandom_range(63)] = 1'b0;
    return value;
  endfunction

  function automatic bit [1:0] rank(bit [1:0] resp);
    return resp[1] ? resp : RESP_OKAY;
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < MSHRS; i++) begin
      m_valid[i] = 0;
      m_cam[i] = 0;
      m_asked[i] = 0;
      m_beats[i] = 0;
      m_granted[i] = 0;
      m_installed[i] = 0;
      m_waiters[i] = 0;
      mem_owed[i][0] = 0;
      mem_owed[i][1] = 0;
    end
    for (int e = 0; e < WBB_ENTRIES; e++) buf_busy[e] = 0;
    copy_due = 0;
    install_queue.delete();
    install_due.delete();
    exp_err_evt = 0;
    exp_freed   = 0;
    exp_lost    = 0;
    for (int e = 0; e < POISON_ENTRIES; e++) t_valid[e] = 0;
  endfunction

  function automatic int class_count(int c);
    int n = 0;
    for (int i = 0; i < MSHRS; i++) if (m_valid[i] && m_cls[i] == c) n++;
    return n;
  endfunction

  function automatic int free_count();
    int n = 0;
    for (int i = 0; i < MSHRS; i++) if (!m_valid[i]) n++;
    return n;
  endfunction

  function automatic bit quota_ok(int c);
    int held = 0;
    int count = class_count(c);
    int reserve = seen_reserve[c*QUOTA_W+:QUOTA_W];
    int maximum = seen_max[c*QUOTA_W+:QUOTA_W];
    for (int k = 0; k < CLASSES; k++) begin
      int r = seen_reserve[k*QUOTA_W+:QUOTA_W];
      int n = class_count(k);
      if (r > n) held += r - n;
    end
    return (count < maximum) && (count < reserve || free_count() > held);
  endfunction

  function automatic int lowest_free();
    for (int i = 0; i < MSHRS; i++) if (!m_valid[i]) return i;
    return -1;
  endfunction

  function automatic int cam_find(bit [LADDR_W-1:0] laddr);
    for (int i = 0; i < MSHRS; i++) if (m_cam[i] && m_laddr[i] == laddr) return i;
    return -1;
  endfunction

  function automatic bit [WAYS-1:0] pending_ways(bit [LADDR_W-1:0] laddr);
    bit [WAYS-1:0] ways = '0;
    for (int i = 0; i < MSHRS; i++) begin
      if (m_cam[i] && !m_bypass[i] && m_laddr[i][SET_W-1:0] == laddr[SET_W-1:0]) begin
        ways[m_way[i]] = 1'b1;
      end
    end
    return ways;
  endfunction
  function automatic int table_find(bit [LADDR_W-1:0] laddr);
    for (int e = 0; e < POISON_ENTRIES; e++) if (t_valid[e] && t_laddr[e] == laddr) return e;
    return -1;
  endfunction

  // Status as reads and the install see it
  function automatic bit [1:0] entry_status(int i);
    return (m_poison[i] && !m_status[i][1]) ? RESP_SLVERR : m_status[i];
  endfunction

  function automatic bit offerable(int i);
    return m_valid[i] && m_beats[i] == 2'b11 && !m_granted[i];
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "too many mismatches");
  endtask

  // Configuration within the register rules: maximum 1 or more, reserve at
  // most the maximum, reserves adding up to 31 or less
  task automatic random_config(bit tight);
    int budget = 31;
    for (int c = 0; c < CLASSES; c++) begin
      int maximum = tight ? $urandom_range(1, 6) : $urandom_range(1, 34);
      int reserve = $urandom_range(0, maximum < 4 ? maximum : 4);
      if (reserve > budget) reserve = budget;
      budget -= reserve;
      cfg_mshr_max[c*QUOTA_W+:QUOTA_W] = maximum;
      cfg_mshr_reserve[c*QUOTA_W+:QUOTA_W] = reserve;
    end
  endtask

  // Reserves of idle classes fill the budget, so the pool test of the two
  // active classes decides near its edge
  task automatic pool_config();
    int budget = 31 - $urandom_range(1);
    for (int c = 0; c < CLASSES; c++) begin
      int reserve = (c < 2) ? $urandom_range(1, 3) : 0;
      cfg_mshr_reserve[c*QUOTA_W+:QUOTA_W] = reserve;
      cfg_mshr_max[c*QUOTA_W+:QUOTA_W] = (c < 2) ? $urandom_range(3, 20) : 3;
      budget -= reserve;
    end
    for (int c = 2; budget > 0; c = (c == CLASSES - 1) ? 2 : c + 1) begin
      if (cfg_mshr_reserve[c*QUOTA_W+:QUOTA_W] < 3) begin
        cfg_mshr_reserve[c*QUOTA_W+:QUOTA_W] += 1;
        budget--;
      end
    end
  endtask  // One idle class's reserve moves by one within the budget. Raised while
  // the pool is at its edge, it leaves fewer free entries than held ones.
  task automatic nudge_reserve();
    int total = 0;
    int c = $urandom_range(2, CLASSES - 1);
    int reserve = cfg_mshr_reserve[c*QUOTA_W+:QUOTA_W];
    for (int k = 0; k < CLASSES; k++) total += cfg_mshr_reserve[k*QUOTA_W+:QUOTA_W];
    if (total < 31 && reserve < 3) reserve++;
    else if (reserve > 0) reserve--;
    cfg_mshr_reserve[c*QUOTA_W+:QUOTA_W] = reserve;
  endtask

  // Lines in a few sets, some of which only share the low seven set bits
  task automatic random_pool();
    bit [9:0] sets[6];
    for (int s = 0; s < 6; s++) begin
      sets[s] = {3'($urandom), 7'($urandom_range(2))};
    end
    for (int p = 0; p < 64; p++) begin
      pool[p] = {29'($urandom_range(7)), sets[$urandom_range(5)]};
    end
    for (int c = 0; c < CLASSES; c++) class_set[c] = CLS_W'($urandom);
  endtask

  function automatic bit [LADDR_W-1:0] pick_line();
    return pool[$urandom_range(knob_pool-1)];
  endfunction

  // Drive idle inputs with junk where the design must ignore them
  task automatic drive_idle();
    s3_valid = 1'b0;
    s3_op = OP_W'($urandom);
    s3_cls = CLS_W'($urandom);
    s3_laddr = {$urandom, $urandom};
    s3_idx = IDX_W'($urandom);
    s3_kind = KIND_W'($urandom);
    s3_way = WAY_W'($urandom);
    s3_mshr = MSHR_W'($urandom);
    s3_copy = 1'b0;
    s3_copy_idx = WBB_W'($urandom);
    wbcp_req_ready = 1'b0;
    wbcp_valid = 1'b0;
    wbcp_mshr = MSHR_W'($urandom);
    wbcp_data = random_line();
    wdb_rd_data = random_line();
    wdb_rd_strb = {$urandom, $urandom};
    inst_grant_valid = 1'b0;
    inst_grant_idx = MSHR_W'($urandom);
    fill_req_ready = 1'b0;
    fill_valid = 1'b0;
    fill_idx = MSHR_W'($urandom);
    fill_beat = 1'($urandom);
    fill_data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    fill_resp = 2'($urandom);
    copy_done_valid = 1'b0;
    copy_done_idx = MSHR_W'($urandom);
    copy_rd_idx = MSHR_W'($urandom);
    inst_lk_idx = MSHR_W'($urandom);
    s2_lk_laddr = pick_line();
    s3_full = 1'($urandom);
    victim_uncorr_evt = 1'b0;
    victim_uncorr_laddr = {$urandom, $urandom};
    wb_err_evt = 1'b0;
    wb_err_laddr = {$urandom, $urandom};
    poison_idx = POISON_W'($urandom);
    poison_clear = 1'b0;
  endtask

  // Outputs from flops, checked at the start of a cycle
  task automatic check_state();
    bit [MSHRS-1:0] done;
    int free_idx = lowest_free();
    int want_fill = 0;
    int want_copy = 0;

    for (int i = 0; i < MSHRS; i++) begin
      done[i] = m_valid[i] && m_installed[i];
      if (done[i] && mshr_status[i*2+:2] != ((entry_status(
              i
          ) == RESP_OKAY) ? RESP_OKAY : RESP_SLVERR)) begin
        fail($sformatf("status of %0d is %0d, expected %0d", i, mshr_status[i*2+:2], entry_status(i)
             ));
      end
      if (m_valid[i] && !m_asked[i] && !m_copy[i]) want_fill++;
      if (m_valid[i] && !m_asked[i] && m_copy[i]) want_copy++;
    end
    if (mshr_done !== done) fail($sformatf("done %h, expected %h", mshr_done, done));
    if (mshr_idle !== (free_count() == MSHRS)) fail("idle");
    if (mshr_free_valid !== (free_idx >= 0)) fail("free valid");
    if (free_idx >= 0 && mshr_free_idx !== free_idx)
      fail($sformatf("free idx %0d, expected %0d", mshr_free_idx, free_idx));
    for (int c = 0; c < CLASSES; c++) begin
      if (mshr_alloc_ok[c] !== quota_ok(c)) fail($sformatf("alloc ok of class %0d", c));
    end

    // Any complete, ungranted entry of the class may be offered
    for (int c = 0; c < CLASSES; c++) begin
      bit any = 0;
      int idx = inst_req_idx[c*MSHR_W+:MSHR_W];
      for (int i = 0; i < MSHRS; i++) if (offerable(i) && m_cls[i] == c) any = 1;
      if (inst_req[c] !== any) fail($sformatf("install offer of class %0d", c));
      if (inst_req[c] && !(offerable(idx) && m_cls[idx] == c))
        fail($sformatf("class %0d offers entry %0d", c, idx));
    end

    // Any entry that has not asked for its fill yet may ask
    if (fill_req_valid !== (want_fill != 0)) fail("fill request valid");
    if (fill_req_valid) begin
      if (!m_valid[fill_req_idx] || m_asked[fill_req_idx])
        fail($sformatf("fill request of entry %0d", fill_req_idx));
      if (fill_req_laddr !== m_laddr[fill_req_idx]) fail("fill request line");
    end

    // Copies are asked for once, from the entry S3 named, and never fetched
    if (wbcp_req_valid !== (want_copy != 0)) fail("copy request valid");
    if (wbcp_req_valid) begin
      if (!m_valid[wbcp_req_mshr] || !m_copy[wbcp_req_mshr] || m_asked[wbcp_req_mshr])
        fail($sformatf("copy request of entry %0d", wbcp_req_mshr));
      if (wbcp_req_wbb !== m_copy_idx[wbcp_req_mshr]) fail("copy request source");
    end

    if (fill_err_evt !== exp_err_evt) fail("fill error event");
    if (exp_err_evt && fill_err_laddr !== exp_err_laddr) fail("fill error line");
    if (mshr_freed !== exp_freed) fail("freed pulse");
    if (poison_lost !== 2'(exp_lost))
      fail($sformatf("lost %0d, expected %0d", poison_lost, exp_lost));
  endtask

  // Combinational answers, checked once the cycle's inputs have settled
  task automatic check_lookups();
    int hit = cam_find(s2_lk_laddr);
    if (mshr_lk_hit !== (hit >= 0)) fail("lookup hit");
    if (hit >= 0 && mshr_lk_idx !== hit) fail("lookup index");
    if (hit >= 0 && mshr_lk_bypass !== m_bypass[hit]) fail("lookup bypass");
    if (mshr_lk_pend !== pending_ways(s2_lk_laddr))
      fail($sformatf("pending ways %h, expected %h", mshr_lk_pend, pending_ways(s2_lk_laddr)));
    if (m_valid[inst_lk_idx]) begin
      if (inst_lk_laddr !== m_laddr[inst_lk_idx] || inst_lk_way !== m_way[inst_lk_idx] ||
          inst_lk_bypass !== m_bypass[inst_lk_idx])
        fail("install lookup");
    end
    if (m_valid[copy_rd_idx] && m_beats[copy_rd_idx] == 2'b11 && copy_rd_data !== m_line[copy_rd_idx]) begin
      fail($sformatf("copy data of entry %0d", copy_rd_idx));
    end
    if (poison_valid !== t_valid[poison_idx]) fail($sformatf("poison entry %0d valid", poison_idx));
    if (t_valid[poison_idx] && poison_laddr !== t_laddr[poison_idx])
      fail($sformatf("poison entry %0d line", poison_idx));
    if (s3_valid && s3_kind == KIND_INSTALL) begin
      int i = s3_idx[MSHR_W-1:0];
      if (s3_inst_resp !== ((entry_status(i) == RESP_OKAY) ? RESP_OKAY : RESP_SLVERR))
        fail("install status");
      if (s3_inst_dirty !== (m_mask[i] != '0)) fail("install dirty");
      if (s3_inst_data !== m_line[i]) fail("install data");
    end
  endtask
  function automatic bit [LADDR_W-1:0] pick_poisoned();
    int listed[$];
    for (int e = 0; e < POISON_ENTRIES; e++) if (t_valid[e]) listed.push_back(e);
    if (listed.size() == 0) return pick_line();
    return t_laddr[listed[$urandom_range(listed.size()-1)]];
  endfunction

  // Poison reports from the data array and the write-back buffer, and
  // software clears. A reported line is never held by a fetching MSHR, but
  // may be held by one that copies from the write-back buffer.
  task automatic drive_poison();
    if ($urandom_range(99) < knob_poison_pct) begin
      victim_uncorr_laddr = ($urandom_range(3) == 0) ? pick_poisoned() : pick_line();
      victim_uncorr_evt = (cam_find(victim_uncorr_laddr) < 0) ||
          m_copy[cam_find(victim_uncorr_laddr)];
    end
    if ($urandom_range(99) < knob_poison_pct) begin
      case ($urandom_range(
          3
      ))
        0: wb_err_laddr = pick_poisoned();
        1: wb_err_laddr = victim_uncorr_laddr;
        default: wb_err_laddr = pick_line();
      endcase
      wb_err_evt = (cam_find(wb_err_laddr) < 0) || m_copy[cam_find(wb_err_laddr)];
    end
    if ($urandom_range(99) < knob_unpoison_pct) poison_clear = 1'b1;
  endtask

  // Fill source of a new MSHR: memory, or a whole buffer entry that no other
  // MSHR copies from, holding a fresh line
  task automatic pick_source();
    int entry = $urandom_range(WBB_ENTRIES - 1);
    if ($urandom_range(99) >= knob_source_pct || buf_busy[entry]) return;
    s3_copy = 1'b1;
    s3_copy_idx = WBB_W'(entry);
    buf_line[entry] = random_line();
  endtask

  // One S3 operation, legal against the model as the tag pipeline would make it
  task automatic pick_s3();
    if (install_queue.size() != 0 && install_due[0] <= cycle) begin
      int i = install_queue.pop_front();
      void'(install_due.pop_front());
      s3_valid = 1'b1;
      s3_kind = KIND_INSTALL;
      s3_op = OP_INSTALL;
      s3_idx = IDX_W'(i);
      s3_laddr = m_laddr[i];
      s3_cls = m_cls[i];
      s3_way = m_way[i];
      return;
    end
    if ($urandom_range(99) >= knob_req_pct) begin
      // Operations that touch no MSHR
      if ($urandom_range(1)) begin
        s3_valid = 1'b1;
        s3_laddr = $urandom_range(1) ? pick_poisoned() : pick_line();
        case ($urandom_range(
            3
        ))
          0: begin
            s3_kind = KIND_HIT;
            s3_op   = $urandom_range(1) ? OP_READ : OP_WRITE;
          end
          1: begin
            s3_kind = KIND_FULL_WRITE;
            s3_op   = OP_WRITE;
            s3_full = 1'b1;
          end
          2: begin
            s3_kind = KIND_RETURN;
            s3_op   = $urandom_range(1) ? OP_READ : OP_WRITE;
          end
          default: begin
            s3_kind = KIND_OTHER;
            s3_op   = $urandom_range(1) ? OP_MAINT : OP_INIT;
          end
        endcase
      end
      return;
    end

    s3_valid = 1'b1;
    s3_cls = class_set[$urandom_range(knob_classes-1)];
    s3_laddr = pick_line();
    s3_op = ($urandom_range(99) < knob_read_pct) ? OP_READ : OP_WRITE;
    s3_idx = IDX_W'($urandom);
    begin
      int hit = cam_find(s3_laddr);
      if (hit >= 0) begin
        if ((m_bypass[hit] && s3_op == OP_WRITE) || m_waiters[hit] >= RD_TRK) begin
          s3_kind = KIND_RETURN;
        end else begin
          s3_kind = KIND_MERGE;
          s3_mshr = MSHR_W'(hit);
          if (s3_op == OP_WRITE) wdb_rd_strb = random_strobes();
        end
      end else if (lowest_free() < 0 || !quota_ok(s3_cls)) begin
        if (lowest_free() >= 0) begin
          int count = class_count(s3_cls);
          n_quota_block++;
          if (last_alloc_cycle == cycle - 1 && last_alloc_cls == s3_cls) n_refuse_after_alloc++;
          if (count < seen_max[s3_cls*QUOTA_W+:QUOTA_W] &&
              count >= seen_reserve[s3_cls*QUOTA_W+:QUOTA_W])
            n_pool_refusal++;
        end
        s3_kind = KIND_RETURN;
      end else begin
        bit [WAYS-1:0] pend = pending_ways(s3_laddr);
        int way;
        bit want_bypass = (pend == '1) || ($urandom_range(99) < knob_bypass_pct);
        if (want_bypass) begin
          // A bypassed write goes to the write-back buffer, not to an MSHR
          s3_kind = KIND_BYPASS;
          if (s3_op == OP_READ) s3_mshr = MSHR_W'(lowest_free());
          if (s3_op == OP_WRITE) s3_mshr = MSHR_W'($urandom);
          if (s3_op == OP_READ) pick_source();
        end else begin
          do way = $urandom_range(WAYS - 1); while (pend[way]);
          s3_kind = KIND_ALLOC;
          s3_way  = WAY_W'(way);
          s3_mshr = MSHR_W'(lowest_free());
          if (s3_op == OP_WRITE) wdb_rd_strb = random_strobes();
          pick_source();
        end
      end
    end
  endtask  // Clears and new lines both act on the table as it stood at the start of
  // the cycle, and a known line stays listed even when it is cleared
  task automatic update_table();
    bit known[POISON_ENTRIES];
    bit clear[POISON_ENTRIES];
    bit was_free[POISON_ENTRIES];
    bit [LADDR_W-1:0] arriving[$];
    int lost = 0;
    bit full_done = s3_valid && s3_op == OP_WRITE && s3_full &&
        (s3_kind == KIND_HIT || s3_kind == KIND_FULL_WRITE || s3_kind == KIND_BYPASS);

    if (victim_uncorr_evt) arriving.push_back(victim_uncorr_laddr);
    if (wb_err_evt && !(victim_uncorr_evt && victim_uncorr_laddr == wb_err_laddr))
      arriving.push_back(wb_err_laddr);
    if (victim_uncorr_evt && wb_err_evt) n_poison_both++;

    for (int e = 0; e < POISON_ENTRIES; e++) begin
      bit by_software = poison_clear && poison_idx == e;
      bit by_write = full_done && t_laddr[e] == s3_laddr;
      was_free[e] = !t_valid[e];
      clear[e] = t_valid[e] && (by_software || by_write);
      known[e] = 0;
      foreach (arriving[a]) if (t_valid[e] && t_laddr[e] == arriving[a]) known[e] = 1;
      if (t_valid[e] && by_software) n_clear_soft++;
      if (t_valid[e] && by_write) n_clear_write++;
      if (clear[e] && known[e]) n_clear_kept++;
      if (known[e]) n_poison_known++;
    end

    for (int e = 0; e < POISON_ENTRIES; e++) if (clear[e] && !known[e]) t_valid[e] = 0;

    // New lines take the lowest entries that were free at the start
    foreach (arriving[a]) begin
      bit listed = 0;
      int slot = -1;
      for (int e = 0; e < POISON_ENTRIES; e++)
      if (known[e] && t_laddr[e] == arriving[a]) listed = 1;
      if (listed) continue;
      for (int e = POISON_ENTRIES - 1; e >= 0; e--) if (was_free[e]) slot = e;
      if (slot < 0) begin
        lost++;
        n_poison_lost++;
      end else begin
        was_free[slot] = 0;
        t_valid[slot]  = 1;
        t_laddr[slot]  = arriving[a];
        n_poison_new++;
      end
    end
    exp_lost = lost;
  endtask

  // Apply the cycle's events to the model, in the order the hardware defines
  task automatic update_model();
    bit freed_any = 0;
    int freed_n = 0;
    int freed_cls[CLASSES] = '{default: 0};
    int held_before[CLASSES];
    int grant_i = inst_grant_idx;
    int copy_i = copy_done_idx;
    int fill_i = fill_idx;
    int s3_i = s3_mshr;
    bit s3_alloc = s3_valid && (s3_kind == KIND_ALLOC || (s3_kind == KIND_BYPASS && s3_op == OP_READ));
    bit s3_merge = s3_valid && s3_kind == KIND_MERGE;
    bit s3_install = s3_valid && s3_kind == KIND_INSTALL;
    int inst_i = s3_idx[MSHR_W-1:0];
    bit s3_poisoned = (table_find(
        s3_laddr
    ) >= 0) || (victim_uncorr_evt && victim_uncorr_laddr == s3_laddr) ||
        (wb_err_evt && wb_err_laddr == s3_laddr);

    exp_err_evt = 0;

    if (fill_req_valid && fill_req_ready) begin
      m_asked[fill_req_idx] = 1;
      for (int b = 0; b < 2; b++) begin
        mem_owed[fill_req_idx][b]  = 1;
        mem_ready[fill_req_idx][b] = cycle + $urandom_range(1, knob_lat_max);
      end
    end

    if (wbcp_req_valid && wbcp_req_ready) begin
      m_asked[wbcp_req_mshr] = 1;
      copy_due = 1;
      copy_due_mshr = wbcp_req_mshr;
    end else if (wbcp_req_valid) begin
      n_buf_wait++;
    end

    // A buffer copy stands for both beats with OKAY and goes under the mask,
    // and a line listed as poisoned by then fails the fill
    if (wbcp_valid) begin
      int i = wbcp_mshr;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (!m_mask[i][b]) m_line[i][b*8+:8] = wbcp_data[b*8+:8];
      end
      m_beats[i] = 2'b11;
      buf_busy[m_copy_idx[i]] = 0;
      if (table_find(
              m_laddr[i]
          ) >= 0 || (victim_uncorr_evt && victim_uncorr_laddr == m_laddr[i]) ||
              (wb_err_evt && wb_err_laddr == m_laddr[i])) begin
        m_poison[i] = 1;
        n_buf_fill_poison++;
      end
      n_buf_fill++;
      if ((s3_alloc || s3_merge) && s3_i == i && s3_op == OP_WRITE) n_buf_fill_merge_same++;
    end

    // Fill beat bytes go under the old mask. A merge in the same cycle is
    // applied afterwards and overwrites them.
    if (fill_valid) begin
      if (fill_resp[1] && !m_status[fill_i][1]) begin
        exp_err_evt   = 1;
        exp_err_laddr = m_laddr[fill_i];
        n_err_evt++;
      end
      for (int b = 0; b < 32; b++) begin
        int byte_i = fill_beat * 32 + b;
        if (!m_mask[fill_i][byte_i]) m_line[fill_i][byte_i*8+:8] = fill_data[b*8+:8];
      end
      m_beats[fill_i][fill_beat] = 1;
      if (rank(fill_resp) > m_status[fill_i]) m_status[fill_i] = rank(fill_resp);
      if ((s3_alloc || s3_merge) && s3_i == fill_i && s3_op == OP_WRITE) begin
        n_fill_merge_same++;
      end
    end

    if (s3_alloc) begin
      m_valid[s3_i] = 1;
      m_cam[s3_i] = 1;
      m_laddr[s3_i] = s3_laddr;
      m_cls[s3_i] = s3_cls;
      m_way[s3_i] = s3_way;
      m_bypass[s3_i] = (s3_kind == KIND_BYPASS);
      m_asked[s3_i] = 0;
      m_beats[s3_i] = 0;
      m_status[s3_i] = RESP_OKAY;
      m_granted[s3_i] = 0;
      m_installed[s3_i] = 0;
      m_waiters[s3_i] = 0;
      m_mask[s3_i] = '0;
      m_poison[s3_i] = s3_poisoned;
      m_copy[s3_i] = s3_copy;
      m_copy_idx[s3_i] = s3_copy_idx;
      if (s3_copy) begin
        buf_busy[s3_copy_idx] = 1;
        n_buf_alloc++;
      end
      if (s3_poisoned) n_poison_alloc++;
      if (s3_poisoned && table_find(s3_laddr) < 0) n_poison_beside++;
      n_alloc++;
      if (last_alloc_cycle == cycle - 1 && last_alloc_cls == s3_cls) n_alloc_b2b++;
      last_alloc_cycle = cycle;
      last_alloc_cls   = s3_cls;
      if (s3_kind == KIND_BYPASS) n_bypass++;
      if (s3_op == OP_WRITE) n_alloc_write++;
    end
    if (s3_merge && s3_poisoned) begin
      m_poison[s3_i] = 1;
      n_poison_merge++;
    end
    if (s3_merge) begin
      if (s3_op == OP_READ) n_merge_read++;
      else n_merge_write++;
    end
    if (s3_alloc || s3_merge) begin
      if (s3_op == OP_READ) m_waiters[s3_i]++;
      if (s3_op == OP_WRITE) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (wdb_rd_strb[b]) begin
            m_line[s3_i][b*8+:8] = wdb_rd_data[b*8+:8];
            m_mask[s3_i][b] = 1;
          end
        end
      end
    end

    if (s3_install) begin
      m_cam[inst_i] = 0;
      m_installed[inst_i] = 1;
      n_install++;
      if (m_mask[inst_i] != '0) n_install_dirty++;
      if (m_status[inst_i] != RESP_OKAY) n_install_err++;
      if (m_poison[inst_i]) n_poison_install++;
    end
    if (inst_grant_valid) begin
      m_granted[grant_i] = 1;
      install_queue.push_back(grant_i);
      install_due.push_back(cycle + $urandom_range(2, 6));
    end
    if (copy_done_valid) begin
      m_waiters[copy_i]--;
      n_copy++;
    end
    for (int c = 0; c < CLASSES; c++) held_before[c] = class_count(c);
    if (s3_alloc) held_before[s3_cls]--;
    for (int i = 0; i < MSHRS; i++) begin
      if (m_valid[i] && m_installed[i] && m_waiters[i] == 0) begin
        if (s3_alloc && m_cls[i] == s3_cls && i != s3_i) n_alloc_with_retire++;
        freed_cls[m_cls[i]]++;
        if (freed_cls[m_cls[i]] == 2) begin
          n_two_retire_class++;
          if (held_before[m_cls[i]] == seen_reserve[m_cls[i]*QUOTA_W+:QUOTA_W] + 1)
            n_two_retire_edge++;
        end
        m_valid[i] = 0;
        m_installed[i] = 0;
        freed_any = 1;
        freed_n++;
        n_free++;
        if (s3_install && inst_i == i) n_free_at_install++;
      end
    end
    if (freed_n > 1) n_free_same_cycle++;
    update_table();
    exp_freed = freed_any;
  endtask

  // The other units around the MSHR file
  task automatic drive_cycle();
    drive_idle();

    // Arbiter grants one offered install
    if ($urandom_range(99) < knob_grant_pct && inst_req != '0) begin
      int c;
      do c = $urandom_range(CLASSES - 1); while (!inst_req[c]);
      inst_grant_valid = 1'b1;
      inst_grant_idx   = inst_req_idx[c*MSHR_W+:MSHR_W];
    end

    fill_req_ready = ($urandom_range(99) < knob_ready_pct);

    // Buffer grants a copy now and then, and returns the line a cycle later
    wbcp_req_ready = ($urandom_range(99) < knob_buf_ready_pct);
    if (copy_due) begin
      wbcp_valid = 1'b1;
      wbcp_mshr  = MSHR_W'(copy_due_mshr);
      wbcp_data  = buf_line[m_copy_idx[copy_due_mshr]];
      copy_due   = 0;
    end

    // Memory returns one ready beat of any entry
    begin
      int ready_i[$];
      int ready_b[$];
      for (int i = 0; i < MSHRS; i++) begin
        for (int b = 0; b < 2; b++) begin
          if (mem_owed[i][b] && mem_ready[i][b] <= cycle) begin
            ready_i.push_back(i);
            ready_b.push_back(b);
          end
        end
      end
      if (ready_i.size() != 0 && $urandom_range(3) != 0) begin
        int k = $urandom_range(ready_i.size() - 1);
        int r = $urandom_range(99);
        fill_valid = 1'b1;
        fill_idx = MSHR_W'(ready_i[k]);
        fill_beat = 1'(ready_b[k]);
        mem_owed[ready_i[k]][ready_b[k]] = 0;
        if (r < knob_err_pct / 2) fill_resp = RESP_SLVERR;
        else if (r < knob_err_pct) fill_resp = RESP_DECERR;
        else if (r < knob_err_pct + 2) fill_resp = RESP_EXOKAY;
        else fill_resp = RESP_OKAY;
      end
    end

    // Responses unit copies one waiting read, otherwise peeks at any line
    begin
      int ready_i[$];
      for (int i = 0; i < MSHRS; i++) begin
        if (m_valid[i] && m_installed[i] && m_waiters[i] > 0) ready_i.push_back(i);
      end
      if (ready_i.size() != 0 && $urandom_range(99) < knob_copy_pct) begin
        int i = ready_i[$urandom_range(ready_i.size()-1)];
        copy_done_valid = 1'b1;
        copy_done_idx = MSHR_W'(i);
        copy_rd_idx = MSHR_W'(i);
      end
    end

    if ($urandom_range(1)) inst_lk_idx = MSHR_W'($urandom_range(MSHRS - 1));
    if ($urandom_range(3) == 0) s2_lk_laddr = {$urandom, $urandom};
    drive_poison();
    pick_s3();
    if ($urandom_range(1) && s3_valid && s3_kind != KIND_INSTALL) s2_lk_laddr = s3_laddr;
  endtask

  // Configuration modes of a phase
  localparam int CFG_KEEP = 0;
  localparam int CFG_WIDE = 1;
  localparam int CFG_TIGHT = 2;
  localparam int CFG_OPEN = 3;
  localparam int CFG_POOL = 4;

  // Quotas change between a cycle's checks and its inputs. The design's
  // answer in that cycle still comes from the old quotas, as seen_* hold them.
  task automatic run_phase(string name, int cycles, int cfg_mode);
    int start_errors = errors;
    random_pool();
    if (cfg_mode == CFG_POOL) begin
      class_set[0] = 0;
      class_set[1] = 1;
    end
    for (int n = 0; n < cycles; n++) begin
      @(posedge clk);
      #1;
      cycle++;

      if (rst_n) check_state();

      if (n == 0 && cfg_mode == CFG_WIDE) random_config(0);
      if (n == 0 && cfg_mode == CFG_TIGHT) random_config(1);
      if (cfg_mode == CFG_POOL && n % 2000 == 0) begin
        pool_config();
        n_cfg_change++;
      end else if (cfg_mode == CFG_POOL && n % 25 == 10) begin
        nudge_reserve();
        n_cfg_change++;
      end
      if (n == 0 && cfg_mode == CFG_OPEN) begin
        for (int c = 0; c < CLASSES; c++) begin
          cfg_mshr_max[c*QUOTA_W+:QUOTA_W] = 32;
          cfg_mshr_reserve[c*QUOTA_W+:QUOTA_W] = 0;
        end
      end

      if (free_count() == 0) n_full++;
      if ($urandom_range(
              999
          ) < knob_reset_per_mil || (free_count() == 0 && $urandom_range(
              499
          ) == 0)) begin
        if (free_count() < 8) n_reset_busy++;
        drive_idle();
        rst_n = 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        #1;
        rst_n = 1'b1;
        model_reset();
        seen_reserve = cfg_mshr_reserve;
        seen_max = cfg_mshr_max;
        cycle += 3;
      end

      if ($urandom_range(4999) == 0 && cfg_mode != CFG_POOL) begin
        random_config(knob_classes > 8);
        n_cfg_change++;
      end

      drive_cycle();
      #1;
      check_lookups();
      // Lookups where only the low set bits match
      begin
        for (int i = 0; i < MSHRS; i++) begin
          if (m_cam[i] && !m_bypass[i] && m_laddr[i][SET_W-1:0] == s2_lk_laddr[SET_W-1:0] &&
              m_laddr[i][9:0] != s2_lk_laddr[9:0])
            n_pend_alias++;
        end
      end
      update_model();
      seen_reserve = cfg_mshr_reserve;
      seen_max = cfg_mshr_max;
    end
    $display("phase %s, %0d cycles, %0d mismatches", name, cycles, errors - start_errors);
  endtask

  initial begin
    int seed;
    int cycles;
    seed   = 1;
    cycles = 20000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    knob_pool = 48;
    knob_poison_pct = 0;
    knob_unpoison_pct = 0;
    knob_source_pct = 0;
    knob_buf_ready_pct = 50;
    last_alloc_cycle = -10;
    last_alloc_cls = 0;
    random_config(0);
    seen_reserve = cfg_mshr_reserve;
    seen_max = cfg_mshr_max;
    random_pool();
    drive_idle();
    model_reset();
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int phase = 0; phase < 7; phase++) begin
      string name;
      int cfg_mode;
      cfg_mode = CFG_KEEP;
      case (phase)
        0: begin
          // Mixed traffic over many lines
          name = "mixed";
          knob_pool = 48;
          knob_classes = 4;
          knob_req_pct = 70;
          knob_read_pct = 60;
          knob_bypass_pct = 5;
          knob_err_pct = 4;
          knob_lat_max = 30;
          knob_ready_pct = 70;
          knob_grant_pct = 60;
          knob_copy_pct = 50;
          knob_source_pct = 20;
          knob_buf_ready_pct = 60;
          knob_reset_per_mil = 0;
          knob_poison_pct = 2;
          knob_unpoison_pct = 2;
        end
        1: begin
          // Few lines and slow memory, so merges pile up on pending fills
          name = "merge";
          knob_source_pct = 40;
          knob_pool = 4;
          knob_read_pct = 50;
          knob_lat_max = 150;
          knob_req_pct = 90;
        end
        2: begin
          // Every class with tight quotas
          name = "quota";
          cfg_mode = CFG_TIGHT;
          knob_pool = 64;
          knob_classes = 16;
          knob_lat_max = 60;
          knob_read_pct = 70;
        end
        3: begin
          // Fill errors
          name = "errors";
          cfg_mode = CFG_WIDE;
          knob_pool = 16;
          knob_classes = 3;
          knob_err_pct = 40;
          knob_lat_max = 20;
        end
        5: begin
          // Back-to-back misses of two classes at the edge of the shared pool,
          // with fast installs and copies so that entries retire meanwhile
          name = "pool";
          cfg_mode = CFG_POOL;
          knob_pool = 64;
          knob_classes = 2;
          knob_req_pct = 95;
          knob_read_pct = 60;
          knob_bypass_pct = 5;
          knob_err_pct = 2;
          knob_lat_max = 8;
          knob_ready_pct = 90;
          knob_grant_pct = 90;
          knob_copy_pct = 90;
          knob_reset_per_mil = 0;
        end
        6: begin
          // Poisoned lines on a small pool fill the table, allocations and
          // full-line writes meet listed lines
          name = "poison";
          cfg_mode = CFG_WIDE;
          knob_pool = 12;
          knob_classes = 3;
          knob_req_pct = 70;
          knob_read_pct = 70;
          knob_bypass_pct = 5;
          knob_err_pct = 2;
          knob_lat_max = 20;
          knob_ready_pct = 80;
          knob_grant_pct = 70;
          knob_copy_pct = 60;
          knob_reset_per_mil = 1;
          knob_poison_pct = 10;
          knob_unpoison_pct = 5;
          knob_source_pct = 40;
          knob_buf_ready_pct = 30;
        end
        default: begin
          // Slow copies and grants keep every entry busy, with resets in traffic
          name = "busy";
          cfg_mode = CFG_OPEN;
          knob_pool = 64;
          knob_classes = 2;
          knob_err_pct = 4;
          knob_copy_pct = 5;
          knob_source_pct = 10;
          knob_buf_ready_pct = 20;
          knob_grant_pct = 10;
          knob_ready_pct = 30;
          knob_reset_per_mil = 1;
        end
      endcase
      // The pool phase runs longer because a quota raised while the pool is
      // at its edge, followed by two retirements of one class, is rare
      run_phase(name, (cfg_mode == CFG_POOL) ? 3 * cycles : cycles, cfg_mode);
    end

    $display(
        "allocs %0d (writes %0d, bypass %0d), merges %0d reads %0d writes, fill and merge in one cycle %0d",
        n_alloc, n_alloc_write, n_bypass, n_merge_read, n_merge_write, n_fill_merge_same);
    $display(
        "installs %0d (dirty %0d, failed %0d), frees %0d (at install %0d, two at once %0d), copies %0d",
        n_install, n_install_dirty, n_install_err, n_free, n_free_at_install, n_free_same_cycle,
        n_copy);
    $display(
        "back-to-back allocs of a class %0d, refusals right after an alloc %0d, alloc and retire of a class in one cycle %0d, two retirements of a class in one cycle %0d (%0d of them from one above the reserve), pool refusals %0d, quota changes %0d",
        n_alloc_b2b, n_refuse_after_alloc, n_alloc_with_retire, n_two_retire_class,
        n_two_retire_edge, n_pool_refusal, n_cfg_change);
    $display(
        "poisoned lines new %0d, known %0d, two in a cycle %0d, lost %0d; poisoned allocs %0d (beside the arrival %0d), merges %0d, installs %0d; clears by software %0d, by full writes %0d, kept by a new report %0d",
        n_poison_new, n_poison_known, n_poison_both, n_poison_lost, n_poison_alloc, n_poison_beside,
        n_poison_merge, n_poison_install, n_clear_soft, n_clear_write, n_clear_kept);
    $display(
        "buffer copies: allocs %0d, lines %0d (with a merge in the same cycle %0d, poisoned %0d), refused requests %0d",
        n_buf_alloc, n_buf_fill, n_buf_fill_merge_same, n_buf_fill_poison, n_buf_wait);
    $display(
        "fill error events %0d, quota refusals %0d, all busy cycles %0d, set alias lookups %0d, resets with 8 or fewer free %0d",
        n_err_evt, n_quota_block, n_full, n_pend_alias, n_reset_busy);

    if (n_alloc == 0 || n_alloc_write == 0 || n_bypass == 0 || n_merge_read == 0 || n_merge_write == 0 ||
        n_fill_merge_same == 0 || n_install_dirty == 0 || n_install_err == 0 || n_free_at_install == 0 ||
        n_free_same_cycle == 0 || n_err_evt == 0 || n_quota_block == 0 || n_full == 0 || n_reset_busy == 0 ||
        (SET_W < 10 && n_pend_alias == 0) || n_alloc_b2b == 0 || n_refuse_after_alloc == 0 ||
        n_alloc_with_retire == 0 || n_two_retire_class == 0 || n_two_retire_edge == 0 || n_pool_refusal == 0 ||        n_cfg_change == 0 || n_poison_new == 0 || n_poison_known == 0 || n_poison_both == 0 ||
        n_poison_lost == 0 || n_poison_alloc == 0 || n_poison_beside == 0 || n_poison_merge == 0 ||
        n_poison_install == 0 || n_clear_soft == 0 || n_clear_write == 0 || n_clear_kept == 0 ||
        n_buf_alloc == 0 || n_buf_fill == 0 || n_buf_fill_merge_same == 0 || n_buf_fill_poison == 0 ||
        n_buf_wait == 0) begin
      $error("an expected event was never reached");
      errors++;
    end

    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
