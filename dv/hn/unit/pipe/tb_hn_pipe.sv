// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl -GSET_W=2 --top-module tb_hn_pipe -Mdir build/hn_pipe_2 -o Vtb_hn_pipe rtl/atc_ram_1r1w.v rtl/atc_secded_enc.v rtl/atc_secded_dec.v rtl/atc_quota_terms.v rtl/atc_fe_quota.v rtl/atc_hn_decide.v rtl/atc_hn_pipe.v rtl/atc_hn_bib.v dv/checkers/atc_since_reset.sv dv/hn/checkers/atc_hn_pipe_chk.sv dv/hn/checkers/atc_hn_bib_chk.sv dv/hn/unit/pipe/tb_hn_pipe.sv && build/hn_pipe_2/Vtb_hn_pipe +seed=1 +verilator+rand+reset+2

module tb_hn_pipe #(
    parameter SET_W = 2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_hn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SETS = 1 << SET_W;
  localparam TAG_W = HN_LADDR_W - SET_W;
  localparam POOL_TAGS = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic             init_done;
  logic             iss_valid;
  logic             iss_ready;
  logic [      5:0] iss_idx;
  logic [      2:0] iss_op;
  logic [      4:0] iss_src;
  logic [     38:0] iss_laddr;
  logic [      3:0] iss_cls;
  logic [SET_W-1:0] busy_set;
  logic [     15:0] busy_ways;
  logic [     38:0] bq_laddr;
  logic             bq_hit;
  logic [      3:0] bq_idx;
  logic             bib_full;
  logic [      3:0] bib_alloc_idx;
  logic             bib_alloc_valid;
  logic [     38:0] bib_alloc_laddr;
  logic [      3:0] bib_alloc_cls;
  logic             s3_valid;
  logic [      5:0] s3_idx;
  logic [      1:0] s3_out;
  logic [      3:0] s3_bib_idx;
  logic [     15:0] s3_plan;
  logic             snp_req_valid;
  logic [      6:0] snp_req_id;
  logic [      1:0] snp_req_op;
  logic [     15:0] snp_req_targets;
  logic [     38:0] snp_req_laddr;
  logic             snp_req_unique;
  logic             ecc_corr_valid;
  logic             err_valid;
  logic [     55:0] err_rec;
  logic [     15:0] bib_may_take;
  logic [      4:0] bib_free_count;
  logic [     79:0] cfg_bib_reserve;
  logic [     79:0] cfg_bib_max;
  logic             resv_valid;
  logic [      5:0] resv_idx;
  logic [SET_W-1:0] resv_set;
  logic             inj_single;
  logic             inj_double;
  logic [      3:0] inj_way;
  logic             inj_used;
  logic             ev_hit;
  logic             ev_miss;

  atc_hn_pipe #(
      .SET_W(SET_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .iss_valid      (iss_valid),
      .iss_ready      (iss_ready),
      .iss_idx        (iss_idx),
      .iss_op         (iss_op),
      .iss_src        (iss_src),
      .iss_laddr      (iss_laddr),
      .iss_cls        (iss_cls),
      .busy_set       (busy_set),
      .busy_ways      (busy_ways),
      .bq_laddr       (bq_laddr),
      .bq_hit         (bq_hit),
      .bq_idx         (bq_idx),
      .bib_full       (bib_full),
      .bib_alloc_idx  (bib_alloc_idx),
      .bib_alloc_valid(bib_alloc_valid),
      .bib_alloc_laddr(bib_alloc_laddr),
      .bib_alloc_cls  (bib_alloc_cls),
      .s3_valid       (s3_valid),
      .s3_idx         (s3_idx),
      .s3_out         (s3_out),
      .s3_bib_idx     (s3_bib_idx),
      .s3_plan        (s3_plan),
      .snp_req_valid  (snp_req_valid),
      .snp_req_id     (snp_req_id),
      .snp_req_op     (snp_req_op),
      .snp_req_targets(snp_req_targets),
      .snp_req_laddr  (snp_req_laddr),
      .snp_req_unique (snp_req_unique),
      .ecc_corr_valid (ecc_corr_valid),
      .err_valid      (err_valid),
      .err_rec        (err_rec),
      .bib_may_take   (bib_may_take),
      .bib_free_count (bib_free_count),
      .resv_valid     (resv_valid),
      .resv_idx       (resv_idx),
      .resv_set       (resv_set),
      .inj_single     (inj_single),
      .inj_double     (inj_double),
      .inj_way        (inj_way),
      .inj_used       (inj_used),
      .ev_hit         (ev_hit),
      .ev_miss        (ev_miss)
  );

  // The BIB, driven by snoop and slice write models below
  logic        snp_done_valid;
  logic [ 6:0] snp_done_id;
  logic        snp_done_data;
  logic        snp_done_dirty;
  logic        aw_valid;
  logic        aw_ready;
  logic [ 3:0] aw_idx;
  logic [38:0] aw_laddr;
  logic [ 3:0] aw_cls;
  logic        wr_done_valid;
  logic [ 6:0] wr_done_id;
  logic        wr_done_err;
  logic        free_valid;
  logic [ 3:0] free_idx;
  logic        bib_idle;

  atc_hn_bib u_bib (
      .clk           (clk),
      .rst_n         (rst_n),
      .q_laddr       (bq_laddr),
      .q_hit         (bq_hit),
      .q_idx         (bq_idx),
      .full          (bib_full),
      .alloc_idx     (bib_alloc_idx),
      .alloc_valid   (bib_alloc_valid),
      .alloc_laddr   (bib_alloc_laddr),
      .alloc_cls     (bib_alloc_cls),
      .snp_done_valid(snp_done_valid),
      .snp_done_id   (snp_done_id),
      .snp_done_data (snp_done_data),
      .snp_done_dirty(snp_done_dirty),
      .aw_valid      (aw_valid),
      .aw_ready      (aw_ready),
      .aw_idx        (aw_idx),
      .aw_laddr      (aw_laddr),
      .aw_cls        (aw_cls),
      .wr_done_valid (wr_done_valid),
      .wr_done_id    (wr_done_id),
      .wr_done_err   (wr_done_err),
      .free_valid    (free_valid),
      .free_idx      (free_idx),
      .idle          (bib_idle),
      .cfg_bib_reserve(cfg_bib_reserve),
      .cfg_bib_max   (cfg_bib_max),
      .may_take      (bib_may_take),
      .free_count    (bib_free_count)
  );

  // A lookup as the testbench sees it, with what the tracker and the BIB
  // answered while it was in S2
  typedef struct {
    bit        valid;
    bit [5:0]  idx;
    bit [2:0]  op;
    bit [4:0]  src;
    bit [38:0] laddr;
    bit [3:0]  cls;
    bit [15:0] busy;
    bit        bq_hit;
    bit [3:0]  bq_idx;
  } lookup_t;

  lookup_t st1, st2, st3, next_issue;

  // Reference filter
  bit             f_valid [SETS] [16];
  bit             f_unique[SETS] [16];
  bit [     15:0] f_pres  [SETS] [16];
  bit [TAG_W-1:0] f_tag   [SETS] [16];
  bit [     15:0] f_nru   [SETS];

  // Tracker and BIB models. The _q copies are what the design sees, so it
  // reads state of the last clock edge.
  typedef struct {
    bit        valid;
    bit [38:0] laddr;
    bit        way_valid;
    bit [3:0]  way;
    int        release_at;
  } active_t;

  active_t act  [64];
  active_t act_q[64];

  // BIB entries: waiting for the snoop, for the write offer, for the B, done
  typedef enum int {
    B_SNOOP,
    B_WRITE,
    B_WAIT_B,
    B_DONE
  } bib_stage_e;

  typedef struct {
    bit         valid;
    bit [38:0]  laddr;
    bit [3:0]   cls;
    bib_stage_e stage;
    bit         dirty;
    bit         snoop_sent;
    int         event_at;
    int         done_at;
  } bib_entry_t;

  bib_entry_t bib[16];

  // Last S3 result, for the lookup right behind it
  bit prev_valid;
  bit [SET_W-1:0] prev_set;
  bit prev_way_valid;
  bit [3:0] prev_way;
  bit prev_victim_valid;

  // Errors planted in a filter word, or injected through FILTER_INJECT, by
  // set: seen by the next lookup of the set
  bit ecc_pend[SETS];
  bit ecc_dbl[SETS];
  int ecc_way_of[SETS];
  bit ecc_injected[SETS];
  int ecc_at[SETS];
  int n_ecc = 0;

  // Injection through the pipeline's port, armed in random cycles of a phase
  int inj_pct = 0;
  int n_inj = 0;
  int n_inj_used = 0;
  int n_inj_dist[3];
  int n_inj_double = 0;
  int n_ev = 0;
  bit [38:0] prev_victim_line;
  bit [3:0] prev_victim_idx;

  // Traffic settings of the current phase
  int issue_pct = 90;
  int hot_sets = 1;
  int active_hold = 8;
  int bib_hold = 12;
  bit traffic = 0;

  int cycle = 0;
  int errors = 0;
  int lookups = 0;
  int n_same_set = 0;
  int n_victim_park = 0;
  int n_bib_park = 0;
  int n_park_set = 0;
  int n_park_full = 0;
  int n_evict = 0;
  int n_hit = 0;
  int n_bib_write = 0;
  int n_quota_park = 0;
  int n_resv_set_park = 0;
  int n_resv_full_park = 0;
  int n_holder_evict = 0;
  int resv_pct = 0;
  int n_quota_checked = 0;

  // BIB quota of the current phase, stable for this many cycles
  int quota_stable = 0;
  int next_idx = 0;

  // Tracker and BIB answers from last-edge state
  always_comb begin
    busy_ways = '0;
    for (int i = 0; i < 64; i++) begin
      if (act_q[i].valid && act_q[i].way_valid && act_q[i].laddr[SET_W-1:0] == busy_set) begin
        busy_ways[act_q[i].way] = 1'b1;
      end
    end
  end

  function automatic bit [3:0] lowest(bit [15:0] ways);
    for (int w = 0; w < 16; w++) if (ways[w]) return 4'(w);
    return 4'd0;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL: cycle %0d: %s", cycle, what);
  endtask

  // The filter after reset: every way invalid, NRU clear
  task automatic model_clear();
    for (int s = 0; s < SETS; s++) begin
      f_nru[s] = '0;
      for (int w = 0; w < 16; w++) begin
        f_valid[s][w] = 0;
        f_unique[s][w] = 0;
        f_pres[s][w] = '0;
        f_tag[s][w] = '0;
      end
    end
    for (int i = 0; i < 64; i++) act[i] = '{default: 0};
    for (int k = 0; k < 16; k++) begin
      bib[k] = '{0, '0, '0, B_SNOOP, 0, 0, 0, 0};
    end
    st1 = '{default: 0};
    st2 = '{default: 0};
    st3 = '{default: 0};
    next_issue = '{default: 0};
    prev_valid = 0;
    prev_victim_valid = 0;
    for (int s = 0; s < SETS; s++) ecc_pend[s] = 0;
  endtask

  // One lookup in S3, from the rules of the filter alone
  task automatic model_s3(lookup_t l);
    int set = l.laddr[SET_W-1:0];
    bit [TAG_W-1:0] tag = l.laddr[38:SET_W];
    bit [15:0] busy = l.busy;
    bit in_bib = l.bq_hit;
    bit [3:0] bib_idx = l.bq_idx;
    bit hit = 0;
    int hw = 0;
    bit caching = l.src < 16;
    bit [15:0] r = caching ? 16'(1) << l.src[3:0] : 16'(0);
    bit [15:0] p;
    bit held_unique;
    bit [1:0] out;
    bit alloc = 0;
    bit evict = 0;
    int victim = 0;
    bit [15:0] free_ways;
    bit [15:0] eligible;
    bit snoop = 0;
    bit [1:0] snp_op = 0;
    bit [15:0] targets = 0;
    bit snp_unique = 0;
    bit [6:0] snp_id = 0;
    bit [38:0] snp_line = 0;
    bit way_valid = 0;
    int way = 0;
    bit keep;
    bit new_unique;
    bit [15:0] new_pres;
    bit [38:0] victim_line = 0;
    bit [3:0] alloc_idx = bib_alloc_idx;
    bit row_changed = 0;
    bit resv_other;
    bit ecc_here = ecc_pend[set];
    bit exp_inj;

    if (prev_valid && prev_way_valid && prev_set == set) busy[prev_way] = 1;
    if (prev_valid && prev_set == set) n_same_set++;
    if (prev_victim_valid && prev_victim_line == l.laddr) begin
      in_bib  = 1;
      bib_idx = prev_victim_idx;
      n_victim_park++;
    end

    for (int w = 0; w < 16; w++) begin
      if (f_valid[set][w] && f_tag[set][w] == tag) begin
        hit = 1;
        hw  = w;
      end
    end
    p = hit ? f_pres[set][hw] : 16'(0);
    held_unique = hit && f_unique[set][hw];

    // Outcome. While another lookup's entry holds the reservation, a lookup
    // of its set waits whatever it needs, and so does one that needs a BIB
    // entry.
    resv_other = resv_valid && resv_idx != l.idx;
    out = OUT_ACTIVE;
    if (in_bib) begin
      out = OUT_PARK_BIB;
    end else if (resv_other && resv_set == SET_W'(set)) begin
      out = OUT_PARK_SET;
      n_resv_set_park++;
    end else if (!hit && l.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE}) begin
      alloc = 1;
      free_ways = 0;
      eligible = 0;
      for (int w = 0; w < 16; w++) begin
        free_ways[w] = !busy[w];
        eligible[w]  = f_valid[set][w] && !busy[w] && !f_nru[set][w];
      end
      victim = -1;
      for (int w = 15; w >= 0; w--) if (!f_valid[set][w]) victim = w;
      if (victim < 0 && eligible != 0) victim = lowest(eligible);
      if (victim < 0 && free_ways != 0) victim = lowest(free_ways);
      if (victim < 0) out = OUT_PARK_SET;
      else if (f_valid[set][victim] && (bib_full || !bib_may_take[l.cls] || resv_other)) begin
        out = OUT_PARK_FULL;
        if (!bib_full && !bib_may_take[l.cls]) n_quota_park++;
        if (!bib_full && bib_may_take[l.cls]) n_resv_full_park++;
      end else begin
        evict = f_valid[set][victim];
        if (evict && resv_valid && !resv_other) n_holder_evict++;
      end
    end

    // Snoop and filter entry of an active lookup
    keep = hit;
    new_unique = held_unique;
    new_pres = p;
    if (out == OUT_ACTIVE) begin
      case (l.op)
        REQ_READ_SHARED: begin
          if (!hit || (held_unique && (p & r) != 0)) begin
            keep = 1;
            new_unique = 1;
            new_pres = r;
          end else begin
            if (held_unique) begin
              snoop = 1;
              snp_op = SNP_SHARED;
              targets = p;
              snp_unique = 1;
            end
            new_unique = 0;
            new_pres   = p | r;
          end
        end
        REQ_READ_UNIQUE, REQ_UPGRADE: begin
          if ((p & ~r) != 0) begin
            snoop = 1;
            snp_op = SNP_INVALIDATE;
            targets = p & ~r;
            snp_unique = held_unique;
          end
          keep = 1;
          new_unique = 1;
          new_pres = r;
        end
        REQ_READ_ONCE: begin
          if (held_unique && (p & r) == 0) begin
            snoop = 1;
            snp_op = SNP_ONCE;
            targets = p;
            snp_unique = 1;
          end
        end
        REQ_WRITE_UNIQUE: begin
          if ((p & ~r) != 0) begin
            snoop = 1;
            snp_op = SNP_INVALIDATE;
            targets = p & ~r;
            snp_unique = held_unique;
          end
          keep = 0;
        end
        default: begin  // WriteBack, Evict
          if (hit && (p & r) != 0) begin
            keep = !held_unique && (p & ~r) != 0;
            new_pres = p & ~r;
          end
        end
      endcase
      if (snoop) begin
        snp_id   = {1'b0, l.idx};
        snp_line = l.laddr;
      end

      way = alloc ? victim : hw;
      if (evict) begin
        victim_line = {f_tag[set][victim], SET_W'(set)};
        snoop = 1;
        snp_op = SNP_INVALIDATE;
        targets = f_pres[set][victim];
        snp_unique = f_unique[set][victim];
        snp_id = HN_BIB_BASE + 7'(alloc_idx);
        snp_line = victim_line;
        n_evict++;
      end
      if (alloc || hit) begin
        row_changed = f_valid[set][way] != keep ||
            f_unique[set][way] != (keep && new_unique) ||
            f_pres[set][way] != (keep ? new_pres : 16'(0)) ||
            f_tag[set][way] != (keep ? tag : '0);
        f_valid[set][way] = keep;
        f_unique[set][way] = keep && new_unique;
        f_pres[set][way] = keep ? new_pres : 16'(0);
        f_tag[set][way] = keep ? tag : '0;
        way_valid = keep;
        if (l.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE}) begin
          f_nru[set][way] = 1;
          if (&f_nru[set]) f_nru[set] = 16'(1) << way;
        end
      end
      if (hit) n_hit++;
    end
    if (out == OUT_PARK_BIB) n_bib_park++;
    if (out == OUT_PARK_SET) n_park_set++;
    if (out == OUT_PARK_FULL) n_park_full++;

    // Compare
    if (s3_out !== out) begin
      fail($sformatf(
           "lookup %0d line %h op %0d src %0d: outcome %0d, expected %0d",
           l.idx,
           l.laddr,
           l.op,
           l.src,
           s3_out,
           out
           ));
    end else if (out == OUT_PARK_BIB && s3_bib_idx !== bib_idx) begin
      fail($sformatf("lookup %0d: parked on BIB %0d, expected %0d", l.idx, s3_bib_idx, bib_idx));
    end
    if (out == OUT_ACTIVE) begin
      if (s3_plan[PLAN_SNP] !== (snoop && !evict))
        fail($sformatf("lookup %0d: plan snoop %b", l.idx, s3_plan[PLAN_SNP]));
      if (s3_plan[PLAN_WAY_VALID] !== way_valid || (way_valid && s3_plan[PLAN_WAY+:4] !== 4'(way))) begin
        fail($sformatf(
             "lookup %0d: plan way %b/%0d, expected %b/%0d",
             l.idx,
             s3_plan[PLAN_WAY_VALID],
             s3_plan[PLAN_WAY+:4],
             way_valid,
             way
             ));
      end
    end
    if (snp_req_valid !== snoop) begin
      fail($sformatf(
           "lookup %0d line %h op %0d: snoop %b, expected %b",
           l.idx,
           l.laddr,
           l.op,
           snp_req_valid,
           snoop
           ));
    end else if (snoop && (snp_req_id !== snp_id || snp_req_op !== snp_op ||
                           snp_req_targets !== targets || snp_req_unique !== snp_unique ||
                           snp_req_laddr !== snp_line)) begin
      fail($sformatf(
           "lookup %0d: snoop %h/%0d/%h/%b/%h, expected %h/%0d/%h/%b/%h",
           l.idx,
           snp_req_id,
           snp_req_op,
           snp_req_targets,
           snp_req_unique,
           snp_req_laddr,
           snp_id,
           snp_op,
           targets,
           snp_unique,
           snp_line
           ));
    end
    if (bib_alloc_valid !== evict) begin
      fail($sformatf("lookup %0d: BIB allocation %b, expected %b", l.idx, bib_alloc_valid, evict));
    end else if (evict && (bib_alloc_laddr !== victim_line || bib_alloc_cls !== l.cls)) begin
      fail($sformatf(
           "lookup %0d: BIB line %h class %0d, expected %h %0d",
           l.idx,
           bib_alloc_laddr,
           bib_alloc_cls,
           victim_line,
           l.cls
           ));
    end
    if (ecc_here) begin
      if (ecc_corr_valid !== !ecc_dbl[set] || err_valid !== ecc_dbl[set]) begin
        fail($sformatf(
             "lookup %0d: ECC events %b/%b, expected %b/%b (%s %0d cycles before)",
             l.idx,
             ecc_corr_valid,
             err_valid,
             !ecc_dbl[set],
             ecc_dbl[set],
             ecc_injected[set] ? "injected" : "planted",
             cycle - ecc_at[set]
             ));
      end else if (ecc_dbl[set] &&
                   err_rec !== {ERR_FILTER_UNCORR, 5'd0, 8'(ecc_way_of[set]), 39'(set)}) begin
        fail($sformatf("lookup %0d: error record %h", l.idx, err_rec));
      end
      ecc_pend[set] = 0;
      if (ecc_injected[set]) begin
        n_inj++;
        n_inj_dist[cycle-ecc_at[set] > 2 ? 2 : cycle-ecc_at[set]-1]++;
      end else begin
        n_ecc++;
      end
    end else if (err_valid !== 1'b0 || ecc_corr_valid !== 1'b0) begin
      fail("ECC event without a planted error");
    end

    // Counter events
    if (ev_hit !== (out == OUT_ACTIVE && hit) || ev_miss !== (out == OUT_ACTIVE && !hit)) begin
      fail($sformatf("lookup %0d: events hit %b miss %b, outcome %0d hit %b", l.idx, ev_hit,
                     ev_miss, out, hit));
    end
    if (out == OUT_ACTIVE) n_ev++;

    // The row is written when an entry changes or an error is written back,
    // and the first such write after an arming takes the injected error
    exp_inj = (inj_single || inj_double) && (row_changed || ecc_here);
    if (inj_used !== exp_inj) begin
      fail($sformatf("lookup %0d: injection %b, expected %b", l.idx, inj_used, exp_inj));
    end
    if (exp_inj) begin
      ecc_pend[set] = 1;
      ecc_dbl[set] = inj_double;
      ecc_way_of[set] = inj_way;
      ecc_injected[set] = 1;
      ecc_at[set] = cycle;
      n_inj_used++;
      if (inj_double) begin
        n_inj_double++;
        f_valid[set][inj_way] = 0;
        f_unique[set][inj_way] = 0;
        f_pres[set][inj_way] = '0;
        f_tag[set][inj_way] = '0;
      end
    end

    // What the tracker and the BIB keep from it
    if (out == OUT_ACTIVE) begin
      act[l.idx] = '{1, l.laddr, way_valid, 4'(way), cycle + 1 + $urandom_range(0, active_hold)};
    end
    if (evict) begin
      bib[alloc_idx] = '{
          1,
          victim_line,
          l.cls,
          B_SNOOP,
          $urandom_range(0, 1),
          0,
          cycle + 1 + $urandom_range(0, bib_hold),
          0
      };
    end
    prev_valid = 1;
    prev_set = SET_W'(set);
    prev_way_valid = out == OUT_ACTIVE && way_valid;
    prev_way = 4'(way);
    prev_victim_valid = evict;
    prev_victim_line = victim_line;
    prev_victim_idx = alloc_idx;
  endtask

  // The BIB against its entries as of the last clock edge
  task automatic bib_check();
    bit exp_hit = 0;
    bit [3:0] exp_idx = 0;
    bit exp_full = 1;
    bit [3:0] exp_alloc = 0;
    bit exp_idle = 1;
    for (int k = 15; k >= 0; k--) begin
      if (bib[k].valid && bib[k].laddr == bq_laddr) begin
        exp_hit = 1;
        exp_idx = 4'(k);
      end
      if (!bib[k].valid) begin
        exp_full  = 0;
        exp_alloc = 4'(k);
      end else begin
        exp_idle = 0;
      end
    end
    if (bq_hit !== exp_hit || (exp_hit && bq_idx !== exp_idx)) begin
      fail($sformatf("BIB match %b/%0d, expected %b/%0d", bq_hit, bq_idx, exp_hit, exp_idx));
    end
    if (bib_full !== exp_full || (!exp_full && bib_alloc_idx !== exp_alloc)) begin
      fail($sformatf(
           "BIB full %b free %0d, expected %b/%0d", bib_full, bib_alloc_idx, exp_full, exp_alloc));
    end
    if (bib_idle !== exp_idle) fail("BIB idle wrong");

    // Class quota of the entries, once the quota has settled
    begin
      int held[16];
      int free_n = 16;
      int unused = 0;
      bit [15:0] exp_take;
      for (int c = 0; c < 16; c++) held[c] = 0;
      for (int k = 0; k < 16; k++) begin
        if (bib[k].valid) begin
          held[bib[k].cls]++;
          free_n--;
        end
      end
      for (int c = 0; c < 16; c++) begin
        if (cfg_bib_reserve[c*5+:5] > held[c]) unused += cfg_bib_reserve[c*5+:5] - held[c];
      end
      for (int c = 0; c < 16; c++) begin
        exp_take[c] = free_n > 0 && held[c] < cfg_bib_max[c*5+:5] &&
            (held[c] < cfg_bib_reserve[c*5+:5] || free_n > unused);
      end
      if (bib_free_count !== 5'(free_n)) begin
        fail($sformatf("BIB free count %0d, expected %0d", bib_free_count, free_n));
      end
      if (quota_stable >= 2) begin
        n_quota_checked++;
        if (bib_may_take !== exp_take) begin
          fail($sformatf("BIB may_take %h, expected %h", bib_may_take, exp_take));
        end
      end
    end

    // Write offer and free
    if (aw_valid) begin
      if (!bib[aw_idx].valid || bib[aw_idx].stage != B_WRITE || aw_laddr !== bib[aw_idx].laddr ||
          aw_cls !== bib[aw_idx].cls) begin
        fail($sformatf("BIB write offer of entry %0d", aw_idx));
      end
    end
    for (int k = 0; k < 16; k++) begin
      if (bib[k].valid && bib[k].stage == B_WRITE && !aw_valid) fail("BIB write not offered");
      if (bib[k].valid && bib[k].stage == B_DONE && cycle - bib[k].done_at > 16) begin
        fail($sformatf("BIB entry %0d not freed", k));
      end
    end
    if (free_valid && (!bib[free_idx].valid || bib[free_idx].stage != B_DONE)) begin
      fail($sformatf("BIB frees entry %0d early", free_idx));
    end
  endtask

  // Snoop responses and slice writes of the BIB entries, and events of
  // tracker slots, which the BIB must ignore
  task automatic bib_events();
    int pick;
    if (free_valid) bib[free_idx].valid = 0;
    if (snp_done_valid && snp_done_id >= 64) begin
      bib[snp_done_id[3:0]].stage   = bib[snp_done_id[3:0]].dirty ? B_WRITE : B_DONE;
      bib[snp_done_id[3:0]].done_at = cycle;
    end
    if (aw_valid && aw_ready) begin
      n_bib_write++;
      bib[aw_idx].stage = B_WAIT_B;
      bib[aw_idx].event_at = cycle + 1 + $urandom_range(0, 20);
    end
    if (wr_done_valid && wr_done_id >= 64) begin
      bib[wr_done_id[3:0]].stage   = B_DONE;
      bib[wr_done_id[3:0]].done_at = cycle;
    end

    pick = -1;
    for (int k = 0; k < 16; k++) begin
      if (pick < 0 && bib[k].valid && bib[k].stage == B_SNOOP && !bib[k].snoop_sent &&
          bib[k].event_at <= cycle) begin
        pick = k;
      end
    end
    snp_done_valid <= 1'b0;
    snp_done_data  <= 1'b0;
    snp_done_dirty <= 1'b0;
    if (pick >= 0) begin
      bib[pick].snoop_sent = 1;
      snp_done_valid <= 1'b1;
      snp_done_id <= HN_BIB_BASE + 7'(pick);
      snp_done_data <= bib[pick].dirty || $urandom_range(0, 1);
      snp_done_dirty <= bib[pick].dirty;
    end else if ($urandom_range(0, 4) == 0) begin
      snp_done_valid <= 1'b1;
      snp_done_id <= 7'($urandom_range(0, 63));
      snp_done_data <= 1'b1;
      snp_done_dirty <= 1'b1;
    end

    pick = -1;
    for (int k = 0; k < 16; k++) begin
      if (pick < 0 && bib[k].valid && bib[k].stage == B_WAIT_B && bib[k].event_at <= cycle) begin
        pick = k;
        bib[k].event_at = 1 << 30;
      end
    end
    wr_done_valid <= 1'b0;
    wr_done_err   <= 1'($urandom_range(0, 1));
    if (pick >= 0) begin
      wr_done_valid <= 1'b1;
      wr_done_id <= HN_BIB_BASE + 7'(pick);
    end else if ($urandom_range(0, 4) == 0) begin
      wr_done_valid <= 1'b1;
      wr_done_id <= 7'($urandom_range(0, 63));
    end
    aw_ready <= $urandom_range(0, 99) < 60;
  endtask

  // A line with a lookup in flight or an active transaction is not issued
  function automatic bit line_taken(bit [38:0] laddr);
    if (st1.valid && st1.laddr == laddr) return 1;
    if (st2.valid && st2.laddr == laddr) return 1;
    if (st3.valid && st3.laddr == laddr) return 1;
    for (int i = 0; i < 64; i++) if (act[i].valid && act[i].laddr == laddr) return 1;
    return 0;
  endfunction

  function automatic bit idx_taken(int idx);
    if (act[idx].valid) return 1;
    if (st1.valid && st1.idx == idx) return 1;
    if (st2.valid && st2.idx == idx) return 1;
    if (st3.valid && st3.idx == idx) return 1;
    return 0;
  endfunction

  function automatic lookup_t random_lookup();
    lookup_t l = '{default: 0};
    l.src = 5'($urandom_range(0, 31));
    if (l.src < 16) l.op = 3'($urandom_range(0, 6));
    else l.op = $urandom_range(0, 1) ? REQ_READ_ONCE : REQ_WRITE_UNIQUE;
    // Mostly caching reads, so the filter fills
    if (l.src < 16 && $urandom_range(0, 99) < 50) l.op = REQ_READ_SHARED;
    l.laddr = {TAG_W'($urandom_range(1, POOL_TAGS)), SET_W'($urandom_range(0, hot_sets - 1))};
    l.cls   = 4'($urandom);
    return l;
  endfunction

  // Pick the next lookup to present, one a cycle at most
  task automatic choose_issue();
    lookup_t l;
    next_issue = '{default: 0};
    if (!traffic || $urandom_range(0, 99) >= issue_pct) return;
    for (int tries = 0; tries < 8; tries++) begin
      l = random_lookup();
      if (!line_taken(l.laddr)) begin
        for (int k = 0; k < 64 && idx_taken(next_idx); k++) next_idx = (next_idx + 1) % 64;
        if (idx_taken(next_idx)) return;
        l.idx = 6'(next_idx);
        next_idx = (next_idx + 1) % 64;
        l.valid = 1;
        next_issue = l;
        return;
      end
    end
  endtask

  // Directed lookups wait here ahead of random ones
  lookup_t directed[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    quota_stable <= quota_stable + 1;
    if (!rst_n) begin
      model_clear();
      resv_valid <= 1'b0;
      inj_single <= 1'b0;
      inj_double <= 1'b0;
      snp_done_valid <= 1'b0;
      wr_done_valid <= 1'b0;
      aw_ready <= 1'b0;
    end else begin
      bib_check();

      // S3 of the oldest lookup
      if (st3.valid) begin
        if (s3_valid !== 1'b1 || s3_idx !== st3.idx)
          fail($sformatf("lookup %0d missing in S3", st3.idx));
        else model_s3(st3);
        lookups++;
      end else begin
        if (s3_valid !== 1'b0) fail("S3 result without a lookup");
        if (inj_used !== 1'b0 || ev_hit !== 1'b0 || ev_miss !== 1'b0) fail("events without a lookup");
        prev_valid = 0;
        prev_victim_valid = 0;
      end

      // S2 answers
      if (st2.valid) begin
        if (busy_set !== st2.laddr[SET_W-1:0] || bq_laddr !== st2.laddr)
          fail("S2 asks for another line");
        st2.busy   = busy_ways;
        st2.bq_hit = bq_hit;
        st2.bq_idx = bq_idx;
      end

      // Advance
      st3 = st2;
      st2 = st1;
      st1 = '{default: 0};
      if (iss_valid && iss_ready) st1 = next_issue;
      if (iss_valid && !iss_ready && init_done) fail("issue refused after init");

      // Retire and free
      for (int i = 0; i < 64; i++) begin
        if (act[i].valid && act[i].release_at <= cycle) act[i].valid = 0;
      end

      bib_events();

      // Reservation as the tracker would hold it: an entry of a lookup in
      // flight, with its line's set, held for a while. The pipeline only
      // compares the index and the set, so any holder will do.
      if (resv_valid && $urandom_range(0, 99) < 4) begin
        resv_valid <= 1'b0;
      end else if (!resv_valid && $urandom_range(0, 99) < resv_pct) begin
        lookup_t cand[$];
        // Mostly a caching read, which may allocate and evict
        if (st1.valid && st1.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE}) cand.push_back(st1);
        if (st2.valid && st2.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE}) cand.push_back(st2);
        if (cand.size() == 0 || $urandom_range(0, 3) == 0) begin
          if (st1.valid) cand.push_back(st1);
          if (st2.valid) cand.push_back(st2);
          if (st3.valid) cand.push_back(st3);
        end
        if (cand.size() != 0) begin
          lookup_t pick = cand[$urandom_range(0, cand.size() - 1)];
          resv_valid <= 1'b1;
          resv_idx <= pick.idx;
          resv_set <= pick.laddr[SET_W-1:0];
        end else begin
          resv_valid <= 1'b1;
          resv_idx <= 6'($urandom);
          resv_set <= SET_W'($urandom);
        end
      end

      // FILTER_INJECT as the registers keep it: cleared by its use, armed
      // again at random
      if (inj_used) begin
        inj_single <= 1'b0;
        inj_double <= 1'b0;
      end else if (!inj_single && !inj_double && $urandom_range(0, 99) < inj_pct) begin
        case ($urandom_range(0, 2))
          0: inj_single <= 1'b1;
          1: inj_double <= 1'b1;
          default: begin
            inj_single <= 1'b1;
            inj_double <= 1'b1;
          end
        endcase
        inj_way <= 4'($urandom);
      end

      // Next issue, directed first
      if (!(iss_valid && !iss_ready)) begin
        if (directed.size() != 0 && (!directed[0].valid || !line_taken(directed[0].laddr))) begin
          next_issue = directed.pop_front();
          if (next_issue.valid) begin
            for (int k = 0; k < 64 && idx_taken(next_idx); k++) next_idx = (next_idx + 1) % 64;
            next_issue.idx = 6'(next_idx);
            next_idx = (next_idx + 1) % 64;
          end
        end else if (directed.size() != 0) begin
          next_issue = '{default: 0};
        end else begin
          choose_issue();
        end
      end
    end

    act_q <= act;
    iss_valid <= rst_n && next_issue.valid;
    iss_idx <= next_issue.idx;
    iss_op <= next_issue.op;
    iss_src <= next_issue.src;
    iss_laddr <= next_issue.laddr;
    iss_cls <= next_issue.cls;
  end

  // Garbage in the RAMs before a reset, so that the init sweep must clear it
  task automatic scramble_rams();
    for (int s = 0; s < SETS; s++) begin
      for (int b = 0; b < HN_ROW_W; b += 32) u_dut.u_filter_ram.mem[s][b+:32] = $urandom;
      u_dut.u_nru_ram.mem[s] = 16'($urandom);
    end
  endtask

  task automatic do_reset();
    int count;
    #1 rst_n = 1'b0;
    traffic = 0;
    scramble_rams();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    count = 0;
    while (!init_done) begin
      if (iss_ready !== 1'b0) fail("issue ready during the init sweep");
      @(posedge clk);
      #1 count++;
      if (count > SETS + 8) begin
        fail("init sweep did not finish");
        break;
      end
    end
    if (count != SETS) fail($sformatf("init sweep took %0d cycles for %0d sets", count, SETS));
  endtask

  task automatic drain();
    traffic = 0;
    while (directed.size() != 0 || st1.valid || st2.valid || st3.valid || iss_valid) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic run(int cycles);
    traffic = 1;
    repeat (cycles) @(posedge clk);
    drain();
  endtask

  // One or two bits flipped in a word of an idle set. The next lookup of
  // the set corrects or drops the way and writes the row back clean.
  task automatic ecc_errors(int count);
    lookup_t l;
    lookup_t first;
    int b0;
    int b1;
    int ecc_set;
    int ecc_way;
    bit ecc_double;
    for (int n = 0; n < count; n++) begin
      drain();
      ecc_set = $urandom_range(0, SETS - 1);
      ecc_way = $urandom_range(0, 15);
      ecc_double = n % 2;
      b0 = $urandom_range(0, HN_CODE_W - 1);
      b1 = (b0 + $urandom_range(1, HN_CODE_W - 1)) % HN_CODE_W;
      #1;
      u_dut.u_filter_ram.mem[ecc_set][ecc_way*HN_CODE_W+b0] ^= 1'b1;
      if (ecc_double) begin
        u_dut.u_filter_ram.mem[ecc_set][ecc_way*HN_CODE_W+b1] ^= 1'b1;
        f_valid[ecc_set][ecc_way] = 0;
        f_unique[ecc_set][ecc_way] = 0;
        f_pres[ecc_set][ecc_way] = '0;
        f_tag[ecc_set][ecc_way] = '0;
      end
      ecc_pend[ecc_set] = 1;
      ecc_dbl[ecc_set] = ecc_double;
      ecc_way_of[ecc_set] = ecc_way;
      ecc_injected[ecc_set] = 0;
      ecc_at[ecc_set] = cycle;

      // Two lookups of the set: the first sees the error, the second not,
      // also when it follows right behind the write-back
      first = '{default: 0};
      for (int k = 0; k < 2; k++) begin
        do begin
          l = random_lookup();
          l.laddr[SET_W-1:0] = SET_W'(ecc_set);
        end while (line_taken(
            l.laddr
        ) || (k == 1 && l.laddr == first.laddr));
        l.valid = 1;
        first   = l;
        directed.push_back(l);
        if (n % 4 < 2) drain();
      end
      drain();
      if (ecc_pend[ecc_set]) fail("planted filter error not seen");
    end
  endtask

  // Evicting allocation followed at once by a lookup of its victim
  task automatic victim_back_to_back();
    lookup_t y;
    lookup_t v;
    int set = 0;
    int w;
    bit full_set;
    drain();
    repeat (active_hold + bib_hold + 4) @(posedge clk);

    // Fill the set with caching reads of fresh tags until no way is invalid
    for (int round = 0; round < 4; round++) begin
      full_set = 1;
      for (int k = 0; k < 16; k++) if (!f_valid[set][k]) full_set = 0;
      if (full_set) break;
      for (int t = 0; t < 16; t++) begin
        y = '{default: 0};
        y.valid = 1;
        y.op = REQ_READ_SHARED;
        y.src = 5'(t);
        y.laddr = {TAG_W'(POOL_TAGS + 1 + round * 16 + t), SET_W'(set)};
        directed.push_back(y);
        directed.push_back('{default: 0});
      end
      drain();
      repeat (active_hold + bib_hold + 4) @(posedge clk);
    end

    // The victim is the lowest way whose NRU bit is clear
    w = -1;
    for (int k = 15; k >= 0; k--) if (f_valid[set][k] && !f_nru[set][k]) w = k;
    if (w < 0) w = 0;
    y = '{default: 0};
    y.valid = 1;
    y.op = REQ_READ_SHARED;
    y.src = 5'd3;
    y.laddr = {TAG_W'(POOL_TAGS + 100), SET_W'(set)};
    v = '{default: 0};
    v.valid = 1;
    v.op = REQ_READ_SHARED;
    v.src = 5'd9;
    v.laddr = {f_tag[set][w], SET_W'(set)};
    directed.push_back(y);
    directed.push_back(v);
    drain();
  endtask

  // BIB quota: the reset values, or random legal values with small
  // maximums and a few reserves
  task automatic set_quota(bit random_quota);
    int sum = 0;
    #1;
    for (int c = 0; c < 16; c++) begin
      int mx = 16;
      int rs = 0;
      if (random_quota) begin
        mx = $urandom_range(0, 2) == 0 ? 16 : $urandom_range(1, 4);
        rs = $urandom_range(0, 3) == 0 ? $urandom_range(0, mx < 4 ? mx : 4) : 0;
        if (sum + rs > 15) rs = 0;
      end
      sum += rs;
      cfg_bib_max[c*5+:5] = 5'(mx);
      cfg_bib_reserve[c*5+:5] = 5'(rs);
    end
    quota_stable = 0;
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    iss_valid = 1'b0;
    resv_valid = 1'b0;
    resv_idx = '0;
    resv_set = '0;
    inj_single = 1'b0;
    inj_double = 1'b0;
    inj_way = '0;
    for (int k = 0; k < 3; k++) n_inj_dist[k] = 0;
    set_quota(0);

    do_reset();

    // Busy ways and BIB lines short-lived, one hot set
    hot_sets = 1;
    active_hold = 6;
    bib_hold = 10;
    run(3000);

    victim_back_to_back();
    ecc_errors(40);

    // Injected errors, looked up right behind the injecting lookup, two
    // behind and later: one hot set, then all sets
    inj_pct = 20;
    hot_sets = 1;
    active_hold = 6;
    bib_hold = 10;
    run(3000);
    hot_sets = SETS;
    run(2000);
    inj_pct = 0;
    repeat (2) @(posedge clk);
    if (inj_single || inj_double) begin
      // Armed at the end: a lookup that writes uses it
      hot_sets = 1;
      traffic = 1;
      while (inj_single || inj_double) @(posedge clk);
      drain();
    end
    for (int s = 0; s < SETS; s++) begin
      if (ecc_pend[s]) begin
        lookup_t l = random_lookup();
        l.laddr[SET_W-1:0] = SET_W'(s);
        l.valid = 1;
        directed.push_back(l);
        drain();
        if (ecc_pend[s]) fail("injected filter error not seen");
      end
    end
    hot_sets = 1;

    // Every way busy and a full BIB
    active_hold = 400;
    bib_hold = 300;
    run(1500);
    hot_sets = SETS;
    active_hold = 4;
    bib_hold = 1000;
    run(2500);

    // Class quotas of the BIB, with the BIB filling and draining
    for (int k = 0; k < 4; k++) begin
      set_quota(1);
      active_hold = 4;
      bib_hold = 60;
      run(1200);
    end
    set_quota(0);

    // A reservation held now and then, over a few sets, with a busy BIB
    resv_pct = 10;
    hot_sets = SETS;
    active_hold = 8;
    bib_hold = 40;
    run(3000);
    hot_sets = 1;
    run(1500);
    resv_pct = 0;
    @(posedge clk);
    #1 resv_valid = 1'b0;

    // Several sets, mid-traffic reset
    hot_sets = SETS;
    active_hold = 10;
    bib_hold = 10;
    traffic = 1;
    repeat (1000) @(posedge clk);
    do_reset();
    run(3000);

    if (n_same_set == 0 || n_victim_park == 0 || n_bib_park == 0 || n_park_set == 0 ||
        n_park_full == 0 || n_evict == 0 || n_hit == 0 || n_bib_write == 0 || n_ecc != 40 ||
        n_quota_park == 0 || n_quota_checked == 0 || n_inj_used == 0 || n_inj_double == 0 ||
        n_inj_used == n_inj_double || n_inj_dist[0] == 0 || n_inj_dist[1] == 0 ||
        n_inj_dist[2] == 0 || n_ev == 0 || n_resv_set_park == 0 || n_resv_full_park == 0 ||
        n_holder_evict == 0) begin
      fail($sformatf(
           "case not reached: same set %0d, victim park %0d, BIB park %0d, set park %0d, full park %0d, evict %0d, hit %0d, BIB write %0d, quota park %0d, injections %0d (%0d double) seen %0d/%0d/%0d cycles after, reservation parks %0d/%0d, holder evictions %0d",
           n_same_set,
           n_victim_park,
           n_bib_park,
           n_park_set,
           n_park_full,
           n_evict,
           n_hit,
           n_bib_write,
           n_quota_park,
           n_inj_used,
           n_inj_double,
           n_inj_dist[0],
           n_inj_dist[1],
           n_inj_dist[2],
           n_resv_set_park,
           n_resv_full_park,
           n_holder_evict
           ));
    end
    if (errors != 0 || lookups == 0) $fatal(1, "FAIL: %0d errors, seed %0d", errors, seed);
    $display(
        "PASS: seed %0d, %0d lookups, %0d back-to-back on a set, %0d victim parks, %0d evictions, %0d set parks, %0d full parks (%0d by the quota), %0d BIB writes, %0d planted ECC errors, %0d injected (%0d double) and seen 1/2/more cycles after %0d/%0d/%0d, reservation set/BIB parks %0d/%0d, holder evictions %0d",
        seed, lookups, n_same_set, n_victim_park, n_evict, n_park_set, n_park_full, n_quota_park,
        n_bib_write, n_ecc, n_inj_used, n_inj_double, n_inj_dist[0], n_inj_dist[1],
        n_inj_dist[2], n_resv_set_park, n_resv_full_park, n_holder_evict);
    $finish;
  end

endmodule
