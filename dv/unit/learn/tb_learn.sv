// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl -GSET_W=10 --top-module tb_learn -Mdir build/learn_10 -o Vtb_learn rtl/atc_ram_1r1w.v rtl/atc_learn_sampler.v rtl/atc_learn_hist.v rtl/atc_learn.v dv/checkers/atc_since_reset.sv dv/checkers/atc_learn_chk.sv dv/unit/learn/tb_learn.sv && build/learn_10/Vtb_learn +seed=1 +verilator+rand+reset+2

module tb_learn #(
    parameter SET_W = 10
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAG_W = LADDR_W - SET_W;
  localparam LEADER_W = SET_W - 5;
  localparam SAMPLE_SETS = 32;
  localparam SLOTS = 16;
  localparam PARTIAL_TAG_W = 12;
  localparam BINS = 64;

  // The 512 histories are cleared one a cycle after reset and after a
  // clear, and no lookup arrives meanwhile
  localparam CLEAR_CYCLES = 600;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic [POLICY_W-1:0] cfg_policy;
  logic [         1:0] cfg_epsilon;
  logic [         3:0] cfg_pdp_cover;
  logic [        15:0] cfg_pdp_epoch;
  logic                lrn_clear;
  logic                s3_valid;
  logic [    OP_W-1:0] s3_op;
  logic [   CLS_W-1:0] s3_cls;
  logic [ LADDR_W-1:0] s3_laddr;
  logic [  KIND_W-1:0] s3_kind;
  logic                s3_draw;
  logic [        15:0] lrn_psel_msb;
  logic [        15:0] lrn_brrip_hit;
  logic [        15:0] lrn_pdp_age;
  logic [    16*7-1:0] lrn_pd;

  atc_learn #(
      .SET_W(SET_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_policy   (cfg_policy),
      .cfg_epsilon  (cfg_epsilon),
      .cfg_pdp_cover(cfg_pdp_cover),
      .cfg_pdp_epoch(cfg_pdp_epoch),
      .lrn_clear    (lrn_clear),
      .s3_valid     (s3_valid),
      .s3_op        (s3_op),
      .s3_cls       (s3_cls),
      .s3_laddr     (s3_laddr),
      .s3_kind      (s3_kind),
      .s3_draw      (s3_draw),
      .lrn_psel_msb (lrn_psel_msb),
      .lrn_brrip_hit(lrn_brrip_hit),
      .lrn_pdp_age  (lrn_pdp_age),
      .lrn_pd       (lrn_pd)
  );

  // Reference model of the learned state
  int                         m_psel            [    CLASSES];
  bit     [             15:0] m_lfsr            [    CLASSES];
  int                         m_pd              [    CLASSES];
  int                         m_epoch           [    CLASSES];
  int                         m_hist            [    CLASSES] [   BINS];
  bit                         m_pend_valid      [    CLASSES];
  int                         m_pend            [    CLASSES];

  // Sampler: per sampled set and class, the access count and 16 slots
  int                         m_row_count       [SAMPLE_SETS] [CLASSES];
  bit                         m_slot_valid      [SAMPLE_SETS] [CLASSES] [SLOTS];
  bit     [PARTIAL_TAG_W-1:0] m_slot_tag        [SAMPLE_SETS] [CLASSES] [SLOTS];
  int                         m_slot_count      [SAMPLE_SETS] [CLASSES] [SLOTS];
  longint                     m_slot_order      [SAMPLE_SETS] [CLASSES] [SLOTS];
  longint                     m_slot_writes;

  // Statistics that show the run did something
  int                         errors = 0;
  int                         checks = 0;
  int                         n_reuse = 0;
  int                         n_alias = 0;
  int                         bin_seen          [       BINS];
  int                         n_epochs = 0;
  int                         n_pd_changes = 0;
  int                         n_pd_kept = 0;
  int                         n_same_row = 0;
  int                         n_clears = 0;
  int                         n_psel_moves = 0;
  int                         n_psel_limits = 0;
  int                         n_draws = 0;
  int                         n_brrip_hits = 0;
  int                         pd_seen           [         65];

  bit                         rst_target = 1'b0;
  bit                         prev_sampled;
  int                         prev_row;
  int                         prev_cls;

  function automatic bit [15:0] lfsr_advance(bit [15:0] r);
    bit feedback;
    feedback = r[15] ^ r[13] ^ r[12] ^ r[10];
    return {r[14:0], feedback};
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < CLASSES; c++) begin
      m_psel[c] = 512;
      m_lfsr[c] = 16'hACE1 ^ 16'(c);
      m_pd[c] = 16;
      m_epoch[c] = 0;
      m_pend_valid[c] = 0;
      m_pend[c] = 0;
      for (int b = 0; b < BINS; b++) m_hist[c][b] = 0;
      for (int s = 0; s < SAMPLE_SETS; s++) begin
        m_row_count[s][c] = 0;
        for (int e = 0; e < SLOTS; e++) m_slot_valid[s][c][e] = 1'b0;
      end
    end
  endfunction

  // Smallest d whose bins 1 to d hold at least cover/16 of all reuses
  function automatic int covering_distance(int cls, int fraction);
    longint total = 0;
    longint running = 0;
    for (int b = 0; b < BINS; b++) total += m_hist[cls][b];
    if (total == 0) return 0;
    for (int d = 1; d <= BINS; d++) begin
      running += m_hist[cls][d-1];
      if (running * 16 >= total * fraction) return d;
    end
    return BINS;
  endfunction

  function automatic void model_sample(int cls, int row, bit [PARTIAL_TAG_W-1:0] tag);
    int count;
    int found;
    int distance;
    int slot;

    count = (m_row_count[row][cls] + 1) % 256;
    m_row_count[row][cls] = count;

    // The matching slot written last
    found = -1;
    for (int e = 0; e < SLOTS; e++) begin
      if (m_slot_valid[row][cls][e] && m_slot_tag[row][cls][e] == tag &&
          (found < 0 || m_slot_order[row][cls][e] > m_slot_order[row][cls][found]))
        found = e;
    end
    if (found >= 0) begin
      distance = (count - m_slot_count[row][cls][found] + 256) % 256;
      if (m_hist[cls][distance-1] < 65535) m_hist[cls][distance-1]++;
      m_slot_valid[row][cls][found] = 1'b0;
      bin_seen[distance-1]++;
      n_reuse++;
    end

    // Every fourth access is written into slot n'[5:2]
    if (count % 4 == 0) begin
      slot = (count >> 2) % SLOTS;
      m_slot_writes++;
      m_slot_valid[row][cls][slot] = 1'b1;
      m_slot_tag[row][cls][slot]   = tag;
      m_slot_count[row][cls][slot] = count;
      m_slot_order[row][cls][slot] = m_slot_writes;
    end

    // Epoch close: apply the distance of the epoch before, freeze this one
    m_epoch[cls]++;
    if (m_epoch[cls] >= int'(cfg_pdp_epoch)) begin
      int d;
      m_epoch[cls] = 0;
      n_epochs++;
      if (m_pend_valid[cls]) begin
        if (m_pd[cls] != m_pend[cls]) n_pd_changes++;
        else n_pd_kept++;
        m_pd[cls] = m_pend[cls];
        pd_seen[m_pd[cls]]++;
      end
      d = covering_distance(cls, int'(cfg_pdp_cover));
      m_pend_valid[cls] = (d != 0);
      m_pend[cls] = d;
      for (int b = 0; b < BINS; b++) m_hist[cls][b] = 0;
    end
  endfunction

  // One clock edge of the model, from the inputs driven for this cycle
  function automatic void model_step();
    bit lookup;
    bit [SET_W-1:0] set;
    int cls;
    int row;
    bit sampled_set;

    if (!rst_n || lrn_clear) begin
      model_reset();
      prev_sampled = 0;
      return;
    end

    cls = int'(s3_cls);
    set = s3_laddr[SET_W-1:0];
    lookup = s3_valid && (s3_op == OP_READ || s3_op == OP_WRITE) && s3_kind != KIND_RETURN;

    if (lookup && s3_kind != KIND_HIT && cfg_policy == POLICY_DRRIP) begin
      if (set[LEADER_W-1:0] == set[SET_W-1:5]) begin
        if (m_psel[cls] < 1023) begin
          m_psel[cls]++;
          n_psel_moves++;
        end else begin
          n_psel_limits++;
        end
      end else if (set[LEADER_W-1:0] == ~set[SET_W-1:5]) begin
        if (m_psel[cls] > 0) begin
          m_psel[cls]--;
          n_psel_moves++;
        end else begin
          n_psel_limits++;
        end
      end
    end

    if (s3_valid && s3_draw) begin
      m_lfsr[cls] = lfsr_advance(m_lfsr[cls]);
      n_draws++;
    end

    sampled_set = (set % (1 << (SET_W - 5))) == 0;
    row = int'(set) >> (SET_W - 5);
    if (lookup && sampled_set && cfg_policy == POLICY_PDP) begin
      if (prev_sampled && prev_row == row && prev_cls == cls) n_same_row++;
      model_sample(cls, row, PARTIAL_TAG_W'(s3_laddr >> SET_W));
      prev_sampled = 1;
      prev_row = row;
      prev_cls = cls;
    end else begin
      prev_sampled = 0;
    end
  endfunction

  // Outputs of the model against the design
  task automatic check_outputs();
    for (int c = 0; c < CLASSES; c++) begin
      bit [15:0] next;
      bit exp_msb;
      bit exp_hit;
      bit exp_age;
      int k;
      next = lfsr_advance(m_lfsr[c]);
      k = 4 + int'(cfg_epsilon);
      exp_msb = (m_psel[c] >= 512);
      exp_hit = (next % (1 << k)) == 0;
      exp_age = (m_pd[c] <= 16) || (int'(next[7:0]) < 4096 / m_pd[c]);
      checks++;
      // Learning is defined in PDP mode only, and every switch to it clears
      if (cfg_policy != POLICY_PDP) exp_age = lrn_pdp_age[c];
      if (lrn_psel_msb[c] !== exp_msb || lrn_brrip_hit[c] !== exp_hit ||
          lrn_pdp_age[c] !== exp_age ||
          (cfg_policy == POLICY_PDP && int'(lrn_pd[c*7+:7]) != m_pd[c])) begin
        errors++;
        $display(
            "%0t class %0d: psel_msb %b/%b brrip_hit %b/%b pdp_age %b/%b pd %0d/%0d (design/model)",
            $time, c, lrn_psel_msb[c], exp_msb, lrn_brrip_hit[c], exp_hit, lrn_pdp_age[c], exp_age,
            lrn_pd[c*7+:7], m_pd[c]);
        if (errors >= 10) $fatal(1, "too many mismatches");
      end
    end
  endtask

  // Stimulus
  typedef struct {
    int classes;
    int first_cls;
    int valid_pct;
    int lookup_pct;
    int return_pct;
    int sampled_pct;
    int leader_pct;
    int same_row_pct;
    int rows;
    int draw_pct;
    int far_pct;
    int srrip_pct;
  } knobs_t;

  bit [38:0] pool[CLASSES][8];
  bit [SET_W-1:0] last_set;
  int last_cls;

  function automatic bit [SET_W-1:0] pick_set(knobs_t k, int cls);
    bit [SET_W-1:0] set;
    int r;
    set = SET_W'($urandom);
    r   = $urandom_range(99);
    if (run_class(cls)) begin
      set = '0;
      set[SET_W-1-:5] = 5'(cls);
    end else if (r < k.sampled_pct) begin
      // Row numbers spread per class so that classes share some rows
      set = '0;
      set[SET_W-1-:5] = 5'((cls + $urandom_range(k.rows - 1)) % SAMPLE_SETS);
    end else if (r < k.sampled_pct + k.leader_pct) begin
      if ($urandom_range(99) < k.srrip_pct) set[LEADER_W-1:0] = set[SET_W-1:5];
      else set[LEADER_W-1:0] = ~set[SET_W-1:5];
    end
    return set;
  endfunction

  // Classes 6 and 9 cycle four lines of one row in runs. The first access
  // of each run is a reuse at about three run lengths, which gives distances
  // above 16. Class 8 keeps three hot lines and one cold one, for distances
  // of 64 and more.
  int run_len[CLASSES];
  int run_left[CLASSES];
  int run_line[CLASSES];

  bit all_run = 0;

  function automatic bit run_class(int cls);
    return cls == 6 || cls == 9 || all_run;
  endfunction

  function automatic bit [38:0] pick_tag(knobs_t k, int cls);
    int size;
    int i;
    if (run_class(cls)) begin
      if (run_left[cls] == 0) begin
        run_line[cls] = (run_line[cls] + 1) % 4;
        run_left[cls] = run_len[cls];
      end
      run_left[cls]--;
      return pool[cls][run_line[cls]];
    end
    size = 3 + cls % 4;
    if ($urandom_range(99) < k.far_pct) return pool[cls][size];
    if (cls % 2 == 1 && $urandom_range(19) == 0) return 39'({$urandom, $urandom});
    i = $urandom_range(size - 1);
    if ($urandom_range(1)) i = i / 2;

    // Another line with the same low 12 tag bits
    if ($urandom_range(24) == 0) begin
      n_alias++;
      return pool[cls][i] ^ (39'd1 << $urandom_range(TAG_W - 1, PARTIAL_TAG_W));
    end
    return pool[cls][i];
  endfunction

  task automatic drive_idle();
    s3_valid = 1'b0;
    s3_op = OP_READ;
    s3_cls = '0;
    s3_laddr = '0;
    s3_kind = KIND_HIT;
    s3_draw = 1'b0;
    lrn_clear = 1'b0;
  endtask

  task automatic drive_random(knobs_t k);
    int cls;
    bit [SET_W-1:0] set;
    bit [38:0] tag;
    int r;
    drive_idle();
    if ($urandom_range(99) >= k.valid_pct) return;

    if ($urandom_range(99) < k.same_row_pct) begin
      cls = last_cls;
      set = last_set;
    end else begin
      cls = k.first_cls + $urandom_range(k.classes - 1);
      set = pick_set(k, cls);
    end
    tag = pick_tag(k, cls);
    last_cls = cls;
    last_set = set;

    s3_valid = 1'b1;
    s3_cls = 4'(cls);
    s3_laddr = {tag[TAG_W-1:0], set};
    r = $urandom_range(99);
    if (r < k.lookup_pct) s3_op = $urandom_range(1) ? OP_READ : OP_WRITE;
    else s3_op = OP_W'($urandom_range(OP_INSTALL, OP_INIT));
    r = $urandom_range(99);
    if (r < k.return_pct) s3_kind = KIND_RETURN;
    else s3_kind = KIND_W'($urandom_range(KIND_HIT, KIND_BYPASS));
    if (s3_op == OP_INSTALL) s3_kind = KIND_INSTALL;
    if (s3_op == OP_MAINT || s3_op == OP_INIT) s3_kind = KIND_OTHER;
    s3_draw = ($urandom_range(99) < k.draw_pct);
  endtask

  // One cycle: drive, check the outputs of the state so far, step the model
  task automatic cycle_with(knobs_t k, bit random_traffic);
    @(negedge clk);
    rst_n = rst_target;
    if (random_traffic) drive_random(k);
    #1;
    if (rst_n) check_outputs();
    model_step();
  endtask

  task automatic run_random(knobs_t k, int cycles);
    repeat (cycles) cycle_with(k, 1);
  endtask

  // No lookup and no check while the histories are cleared
  task automatic quiet(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      rst_n = rst_target;
      drive_idle();
      #1;
      model_step();
    end
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    drive_idle();
    lrn_clear = 1'b1;
    n_clears++;
    #1;
    model_step();
    quiet(CLEAR_CYCLES);
  endtask

  task automatic set_config(int policy, int epsilon, int coverage, int epoch);
    cfg_policy = POLICY_W'(policy);
    cfg_epsilon = 2'(epsilon);
    cfg_pdp_cover = 4'(coverage);
    cfg_pdp_epoch = 16'(epoch);
  endtask

  // Every class in turn, one sampled access a cycle, so that all epochs
  // close within 16 cycles. Then one class alone closes its next epoch as
  // early as it can, behind 15 queued walks.
  task automatic walk_stress(int epoch);
    knobs_t k;
    k = '{
        classes: 16,
        first_cls: 0,
        valid_pct: 100,
        lookup_pct: 100,
        return_pct: 0,
        sampled_pct: 100,
        leader_pct: 0,
        same_row_pct: 0,
        rows: 2,
        draw_pct: 50,
        far_pct: 5,
        srrip_pct: 50
    };
    all_run = 1;
    for (int i = 0; i < 16 * epoch; i++) begin
      @(negedge clk);
      drive_random(k);
      s3_op = OP_READ;
      s3_kind = KIND_HIT;
      s3_cls = 4'(i % 16);
      s3_laddr = {pick_tag(k, i % 16), SET_W'(0)};
      s3_laddr[SET_W-1-:5] = 5'(i % 16);
      #1;
      check_outputs();
      model_step();
    end
    for (int i = 0; i < epoch + 8; i++) begin
      @(negedge clk);
      drive_random(k);
      s3_op = OP_WRITE;
      s3_kind = KIND_ALLOC;
      s3_cls = 4'd15;
      s3_laddr = {pick_tag(k, 15), SET_W'(0)};
      s3_laddr[SET_W-1-:5] = 5'd15;
      #1;
      check_outputs();
      model_step();
    end
    all_run = 0;
  endtask

  // One sampled lookup of a class to its own row
  task automatic sampled_lookup(int cls, bit [38:0] tag);
    @(negedge clk);
    drive_idle();
    s3_valid = 1'b1;
    s3_op = $urandom_range(1) ? OP_READ : OP_WRITE;
    s3_kind = KIND_W'($urandom_range(KIND_HIT, KIND_BYPASS));
    s3_draw = $urandom_range(1);
    s3_cls = 4'(cls);
    s3_laddr = {tag[TAG_W-1:0], SET_W'(0)};
    s3_laddr[SET_W-1-:5] = 5'(cls);
    #1;
    check_outputs();
    model_step();
  endtask

  // Period of eight accesses: the line written at count 8k is reused at
  // distance 1 and the one written at 8k + 4 at distance 3, so from epoch 1
  // on each epoch holds as many reuses at 1 as at 3. A coverage of 8 is
  // then met exactly at 1.
  task automatic exact_cover(int cls, int coverage);
    bit [38:0] pattern[8];
    for (int i = 0; i < 8; i++) pattern[i] = 39'(1000 + 16 * cls + i);
    pattern[1] = pattern[0];
    pattern[7] = pattern[4];
    set_config(POLICY_PDP, 1, coverage, 1024);
    pulse_clear();
    for (int count = 1; count <= 3 * 1024 + 4; count++) sampled_lookup(cls, pattern[count%8]);
    if (m_pd[cls] != 1) begin
      errors++;
      $display("exact coverage case of class %0d ended on PD %0d, not 1", cls, m_pd[cls]);
    end
  endtask

  // One epoch of a loop over d lines for every d from 1 to 64, so that
  // every bin fills in turn and the PD walks from 1 to 64
  task automatic walk_bins(int cls);
    int pd_before[BINS+1] = pd_seen;
    set_config(POLICY_PDP, $urandom_range(3), 14, 1024);
    pulse_clear();
    for (int length = 1; length <= BINS + 1; length++) begin
      int loop_length = length > BINS ? BINS : length;
      for (int i = 0; i < 1024; i++) sampled_lookup(cls, 39'(2000 + i % loop_length));
    end
    for (int d = 1; d <= BINS; d++) begin
      if (pd_seen[d] == pd_before[d]) begin
        errors++;
        $display("bin walk of class %0d never applied PD %0d", cls, d);
      end
    end
  endtask

  int seed;
  int edge_cover[4] = '{0, 8, 4, 12};
  bit pd_above_16 = 0;
  int bins_missed = 0;
  knobs_t drrip_knobs;
  knobs_t pdp_knobs;
  knobs_t mixed_knobs;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < CLASSES; c++) begin
      for (int i = 0; i < 8; i++) pool[c][i] = 39'({$urandom, $urandom});
    end
    for (int d = 0; d <= 64; d++) pd_seen[d] = 0;
    for (int b = 0; b < BINS; b++) bin_seen[b] = 0;
    m_slot_writes = 0;
    for (int c = 0; c < CLASSES; c++) begin
      run_len[c]  = $urandom_range(3, 12);
      run_left[c] = 0;
      run_line[c] = 0;
    end
    drive_idle();
    set_config(POLICY_DRRIP, 1, 14, 4096);

    drrip_knobs = '{
        classes: 4,
        first_cls: 2,
        valid_pct: 90,
        lookup_pct: 85,
        return_pct: 10,
        sampled_pct: 5,
        leader_pct: 60,
        same_row_pct: 10,
        rows: 4,
        draw_pct: 30,
        far_pct: 0,
        srrip_pct: 50
    };
    pdp_knobs = '{
        classes: 6,
        first_cls: 5,
        valid_pct: 90,
        lookup_pct: 90,
        return_pct: 8,
        sampled_pct: 85,
        leader_pct: 5,
        same_row_pct: 35,
        rows: 3,
        draw_pct: 60,
        far_pct: 3,
        srrip_pct: 50
    };
    mixed_knobs = '{
        classes: 16,
        first_cls: 0,
        valid_pct: 80,
        lookup_pct: 80,
        return_pct: 10,
        sampled_pct: 40,
        leader_pct: 40,
        same_row_pct: 20,
        rows: 32,
        draw_pct: 40,
        far_pct: 2,
        srrip_pct: 50
    };

    // Reset
    repeat (4) cycle_with(drrip_knobs, 0);
    rst_target = 1'b1;
    quiet(CLEAR_CYCLES);

    // DRRIP selectors and BRRIP draws at every epsilon
    for (int e = 0; e < 4; e++) begin
      cfg_epsilon = 2'(e);
      run_random(drrip_knobs, 5000);
    end

    // Selectors driven into both limits
    drrip_knobs.srrip_pct = 95;
    run_random(drrip_knobs, 12000);
    drrip_knobs.srrip_pct = 5;
    run_random(drrip_knobs, 24000);
    drrip_knobs.srrip_pct = 50;

    // PDP learning with a short epoch, then with another coverage
    set_config(POLICY_PDP, 1, 14, 1024);
    pulse_clear();
    run_random(pdp_knobs, 60000);
    set_config(POLICY_PDP, 3, 15, 1024 + $urandom_range(512));
    pulse_clear();
    run_random(pdp_knobs, 40000);
    set_config(POLICY_PDP, 2, $urandom_range(15), 1024 + $urandom_range(512));
    pulse_clear();
    run_random(pdp_knobs, 40000);

    // Coverage at its ends and at values where the sum often meets the
    // target exactly
    foreach (edge_cover[i]) begin
      set_config(POLICY_PDP, 1, edge_cover[i], 1024);
      pulse_clear();
      run_random(pdp_knobs, 25000);
    end

    exact_cover(6, 8);
    exact_cover(9, 0);

    // Every distance from 1 to 64 in turn
    walk_bins($urandom_range(CLASSES - 1));

    // Clear in the middle of PDP traffic, with sampled accesses around it
    pulse_clear();
    run_random(pdp_knobs, 20000);

    // Walks of all 16 classes queued at once
    set_config(POLICY_PDP, 0, 15, 1024);
    pulse_clear();
    walk_stress(1024);
    walk_stress(1024);

    // Every policy with all classes, each after a clear
    for (int p = 0; p <= 4; p++) begin
      set_config(p, $urandom_range(3), $urandom_range(15), 1024);
      pulse_clear();
      run_random(mixed_knobs, 15000);
    end

    // Reset in the middle of PDP traffic, then back to work once the
    // histories are clear
    set_config(POLICY_PDP, 2, 12, 1024);
    run_random(pdp_knobs, 9000);
    rst_target = 1'b0;
    run_random(pdp_knobs, 4);
    rst_target = 1'b1;
    quiet(CLEAR_CYCLES);
    run_random(pdp_knobs, 30000);

    for (int b = 0; b < BINS; b++) if (bin_seen[b] == 0) bins_missed++;
    $display("learn: %0d checks, %0d reuses, %0d of %0d bins filled, %0d aliased lines, %0d epochs",
             checks, n_reuse, BINS - bins_missed, BINS, n_alias, n_epochs);
    $display("learn: PD changed %0d times and was renewed %0d times, %0d back-to-back row accesses",
             n_pd_changes, n_pd_kept, n_same_row);
    $display("learn: %0d clears, %0d PSEL moves, %0d misses at a PSEL limit, %0d draws", n_clears,
             n_psel_moves, n_psel_limits, n_draws);
    for (int d = 1; d <= 64; d++) begin
      if (pd_seen[d] != 0) $display("learn: PD %0d applied %0d times", d, pd_seen[d]);
    end

    // The run must have exercised what it checks
    for (int d = 17; d <= 64; d++) if (pd_seen[d] != 0) pd_above_16 = 1;
    if (n_pd_changes < 10) begin
      errors++;
      $display("too few PD changes: %0d", n_pd_changes);
    end
    if (n_same_row < 1000 || bins_missed != 0 || n_alias < 100 || n_psel_moves < 1000 ||
        n_psel_limits < 100 || n_clears < 5 || !pd_above_16) begin
      errors++;
      $display("stimulus too weak");
    end

    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
