// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module tb_hn_decide -Mdir build/hn_decide -o Vtb_hn_decide rtl/atc_hn_decide.v dv/hn/unit/decide/tb_hn_decide.sv && build/hn_decide/Vtb_hn_decide +seed=1

module tb_hn_decide;

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_hn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  typedef enum int {
    MISS,
    SHARED,
    UNIQUE_OTHER,
    UNIQUE_SELF
  } state_e;

  // What the decision table asks for one request in one filter state
  typedef struct {
    bit        snoop;
    bit [1:0]  snp_op;
    bit [15:0] targets;
    bit        snp_unique;
    bit [1:0]  rd;
    bit [1:0]  wr;
    bit        cmp_op;
    bit [1:0]  grant;
    bit        m_if_dirty;
    bit        cmp_after_b;
    bit        ack;
    bit        alloc;
    bit        nru;
    bit        valid_after;
    bit        unique_after;
    bit [15:0] presence_after;
  } expect_t;

  // Design under test
  logic [ 2:0] op;
  logic [ 4:0] src;
  logic        hit;
  logic        held_unique;
  logic [15:0] presence;
  logic        snoop;
  logic [ 1:0] snp_op;
  logic [15:0] snp_targets;
  logic        snp_unique;
  logic [ 1:0] rd;
  logic [ 1:0] wr;
  logic        cmp_op;
  logic [ 1:0] grant;
  logic        m_if_dirty;
  logic        cmp_after_b;
  logic        ack;
  logic        alloc;
  logic        keep;
  logic        new_unique;
  logic [15:0] new_presence;
  logic        nru_touch;

  atc_hn_decide u_dut (
      .op          (op),
      .src         (src),
      .hit         (hit),
      .held_unique (held_unique),
      .presence    (presence),
      .snoop       (snoop),
      .snp_op      (snp_op),
      .snp_targets (snp_targets),
      .snp_unique  (snp_unique),
      .rd          (rd),
      .wr          (wr),
      .cmp_op      (cmp_op),
      .grant       (grant),
      .m_if_dirty  (m_if_dirty),
      .cmp_after_b (cmp_after_b),
      .ack         (ack),
      .alloc       (alloc),
      .keep        (keep),
      .new_unique  (new_unique),
      .new_presence(new_presence),
      .nru_touch   (nru_touch)
  );

  int errors = 0;
  int checks = 0;

  // Cells: request x state x caching x requester in P x P-r empty
  int cell_count [7][4][2][2][2];

  // Snoop to a set of nodes; nothing when the set is empty
  function automatic void snoop_to(ref expect_t e, input bit [1:0] kind, input bit [15:0] nodes,
                                   input bit owned);
    if (nodes != 0) begin
      e.snoop = 1;
      e.snp_op = kind;
      e.targets = nodes;
      e.snp_unique = owned;
    end
  endfunction

  function automatic void leave(ref expect_t e, input bit valid, input bit owned,
                                input bit [15:0] nodes);
    e.valid_after = valid;
    e.unique_after = owned;
    e.presence_after = nodes;
  endfunction

  // The table row by row. r is the requester's own bit (none for a
  // non-caching node), p the presence vector the filter holds.
  function automatic expect_t table_entry(int request, state_e state, bit [15:0] r, bit [15:0] p);
    expect_t e = '{default: 0};
    bit r_in_p = (p & r) != 0;
    bit [15:0] p_minus_r = p & ~r;
    bit owned = state == UNIQUE_OTHER || state == UNIQUE_SELF;

    // Unchanged unless a cell says otherwise
    if (state != MISS) leave(e, 1, owned, p);

    case (request)
      0: begin  // ReadShared
        e.ack = 1;
        e.cmp_op = CMP_COMPDATA;
        e.nru = 1;
        case (state)
          MISS: begin
            e.alloc = 1;
            e.rd = RD_NOW;
            e.grant = GRANT_E;
            leave(e, 1, 1, r);
          end
          SHARED: begin
            e.rd = RD_NOW;
            e.grant = GRANT_S;
            leave(e, 1, 0, p | r);
          end
          UNIQUE_OTHER: begin
            snoop_to(e, SNP_SHARED, p, 1);
            e.rd = RD_NODATA;
            e.wr = WR_DIRTY;
            e.grant = GRANT_S;
            leave(e, 1, 0, p | r);
          end
          UNIQUE_SELF: begin
            e.rd = RD_NOW;
            e.grant = GRANT_E;
            leave(e, 1, 1, r);
          end
        endcase
      end

      1, 2: begin  // ReadUnique, Upgrade
        e.ack   = 1;
        e.nru   = 1;
        e.grant = GRANT_E;
        e.alloc = state == MISS;
        leave(e, 1, 1, r);
        if (request == 2 && (state == UNIQUE_SELF || (state == SHARED && r_in_p))) begin
          // Dataless Comp once P-r has answered
          e.cmp_op = CMP_COMP;
          e.rd = RD_NONE;
          if (state == SHARED) snoop_to(e, SNP_INVALIDATE, p_minus_r, 0);
        end else begin
          e.cmp_op = CMP_COMPDATA;
          case (state)
            MISS: e.rd = RD_NOW;
            SHARED: begin
              snoop_to(e, SNP_INVALIDATE, p_minus_r, 0);
              e.rd = RD_NOW;
            end
            UNIQUE_OTHER: begin
              snoop_to(e, SNP_INVALIDATE, p, 1);
              e.rd = RD_NODATA;
              e.m_if_dirty = 1;
            end
            UNIQUE_SELF: e.rd = RD_NOW;
          endcase
        end
      end

      3: begin  // ReadOnce
        e.cmp_op = CMP_COMPDATA;
        e.grant  = GRANT_I;
        if (state == UNIQUE_OTHER) begin
          snoop_to(e, SNP_ONCE, p, 1);
          e.rd = RD_NODATA;
        end else begin
          e.rd = RD_NOW;
        end
      end

      4: begin  // WriteUnique
        e.cmp_op = CMP_COMP;
        e.grant = GRANT_I;
        e.cmp_after_b = 1;
        case (state)
          SHARED: snoop_to(e, SNP_INVALIDATE, p_minus_r, 0);
          UNIQUE_OTHER: snoop_to(e, SNP_INVALIDATE, p, 1);
          default: ;
        endcase
        // Strobed write: after the responses when there are any, else at once
        e.wr = e.snoop ? WR_SNOOP : WR_NOW;
        leave(e, 0, 0, 0);
      end

      5, 6: begin  // WriteBack, Evict
        e.cmp_op = CMP_COMP;
        e.grant  = GRANT_I;
        case (state)
          SHARED:  if (r_in_p) leave(e, p_minus_r != 0, 0, p_minus_r);
          UNIQUE_SELF: begin
            leave(e, 0, 0, 0);
            if (request == 5) begin
              e.wr = WR_NOW;
              e.cmp_after_b = 1;
            end
          end
          default: ;
        endcase
      end

      default: ;
    endcase
    return e;
  endfunction

  task automatic check(int request, int node, state_e state, bit [15:0] p);
    expect_t e;
    bit caching = node < 16;
    bit [15:0] r = caching ? 16'(1) << node : 16'(0);
    bit [15:0] p_seen = state == MISS ? 16'(0) : p;

    e = table_entry(request, state, r, p_seen);
    cell_count[request][state][caching][(p_seen&r)!=0][(p_seen&~r)==0]++;

    op = 3'(request);
    src = 5'(node);
    hit = state != MISS;
    held_unique = state == UNIQUE_OTHER || state == UNIQUE_SELF;
    // A miss presents junk on the entry fields, which must not matter
    presence = p;
    #1;
    checks++;

    if (snoop !== e.snoop || ack !== e.ack || alloc !== e.alloc || rd !== e.rd || wr !== e.wr ||
        cmp_op !== e.cmp_op || grant !== e.grant || m_if_dirty !== e.m_if_dirty ||
        cmp_after_b !== e.cmp_after_b || nru_touch !== e.nru || keep !== e.valid_after ||
        (e.snoop && (snp_op !== e.snp_op || snp_targets !== e.targets ||
                     snp_unique !== e.snp_unique)) ||
        (e.valid_after && (new_unique !== e.unique_after ||
                           new_presence !== e.presence_after))) begin
      errors++;
      if (errors <= 20) begin
        $display("FAIL: op %0d src %0d state %s presence %h", request, node, state.name(), p);
        $display(
            "  got  snoop %b/%0d/%h/%b rd %0d wr %0d cmp %b grant %0d mdirty %b afterb %b ack %b alloc %b nru %b keep %b %b/%h",
            snoop, snp_op, snp_targets, snp_unique, rd, wr, cmp_op, grant, m_if_dirty, cmp_after_b,
            ack, alloc, nru_touch, keep, new_unique, new_presence);
        $display(
            "  want snoop %b/%0d/%h/%b rd %0d wr %0d cmp %b grant %0d mdirty %b afterb %b ack %b alloc %b nru %b keep %b %b/%h",
            e.snoop, e.snp_op, e.targets, e.snp_unique, e.rd, e.wr, e.cmp_op, e.grant, e.m_if_dirty,
            e.cmp_after_b, e.ack, e.alloc, e.nru, e.valid_after, e.unique_after, e.presence_after);
      end
    end
  endtask

  // Reachable cells: caching-only requests from caching nodes, a non-caching
  // node never in P, a miss with P empty, Unique(r) with P = {r}
  function automatic bit reachable(int request, state_e state, bit caching, bit r_in, bit pr_empty);
    if (!caching && request != 3 && request != 4) return 0;
    if (!caching && r_in) return 0;
    case (state)
      MISS: return !r_in && pr_empty;
      SHARED: return r_in || !pr_empty;
      UNIQUE_OTHER: return !r_in && !pr_empty;
      UNIQUE_SELF: return caching && r_in && pr_empty;
    endcase
    return 0;
  endfunction

  int seed;
  int exhaustive_nodes[5] = '{0, 7, 15, 16, 31};
  bit [15:0] p;
  int missing;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int node = 0; node < 32; node++) begin
      for (int request = 0; request < 7; request++) begin
        if (node >= 16 && request != 3 && request != 4) continue;

        // Miss, with junk entry fields
        for (int k = 0; k < 8; k++) check(request, node, MISS, 16'($urandom));

        // Unique: every owner, the requester itself included
        for (int o = 0; o < 16; o++)
        check(request, node, (node == o) ? UNIQUE_SELF : UNIQUE_OTHER, 16'(1) << o);

        // Shared: every presence vector for a few nodes, a sample for the rest
        if (node inside {exhaustive_nodes}) begin
          for (int v = 1; v < 65536; v++) check(request, node, SHARED, 16'(v));
        end else begin
          for (int o = 0; o < 16; o++) check(request, node, SHARED, 16'(1) << o);
          check(request, node, SHARED, 16'hffff);
          for (int k = 0; k < 200; k++) begin
            p = 16'($urandom);
            if (p != 0) check(request, node, SHARED, p);
          end
          if (node < 16) begin
            check(request, node, SHARED, (16'($urandom) | (16'(1) << node)));
            check(request, node, SHARED,
                  (16'($urandom) & ~(16'(1) << node)) | 16'(1) << ((node + 1) % 16));
          end
        end
      end
    end

    missing = 0;
    for (int request = 0; request < 7; request++) begin
      for (int s = 0; s < 4; s++) begin
        for (int c = 0; c < 2; c++) begin
          for (int ri = 0; ri < 2; ri++) begin
            for (int pe = 0; pe < 2; pe++) begin
              if (reachable(
                      request, state_e'(s), c[0], ri[0], pe[0]
                  ) && cell_count[request][s][c][ri][pe] == 0) begin
                missing++;
                $display(
                    "FAIL: cell op %0d state %0d caching %0d r_in_P %0d P-r_empty %0d not reached",
                    request, s, c, ri, pe);
              end
            end
          end
        end
      end
    end

    if (errors != 0 || missing != 0 || checks == 0) begin
      $fatal(1, "FAIL: %0d mismatches, %0d cells not reached, %0d checks", errors, missing, checks);
    end
    $display("PASS: %0d checks, every reachable cell covered", checks);
    $finish;
  end

endmodule
