// Replay queue. A lookup that cannot complete in S3 parks here with its
// reason, and we offer it back to the arbiter once that reason has cleared.
// An entry keeps its slot and its age until a replay passes S3 without
// parking again. A class starts a park only while it holds fewer than four
// entries, and a new park for a class's own limits only while fewer than
// four entries wait on limits. An entry parked on a limit claims every
// resource it needs, an MSHR, a buffer entry or both, ahead of later
// requests of its class. We also keep, per class, what a request that went
// back to its class queue waits for, and release the class when that clears.

module atc_replay (
    input wire clk,
    input wire rst_n,

    // Line search in S2
    input  wire [38:0] s2_lk_laddr,
    input  wire        s2_lk_replay,
    input  wire [ 2:0] s2_lk_rpq_idx,
    output reg  [ 7:0] rpq_lk_match,

    // Room and miss order for the operation in S3
    output reg        rpq_free_valid,
    output reg  [2:0] rpq_free_idx,
    output wire       rpq_limit_room,
    output wire [15:0] rpq_cls_room,
    output reg        rpq_mshr_block,
    output reg        rpq_wbb_block,

    // S3 bus
    input wire        s3_valid,
    input wire [ 2:0] s3_op,
    input wire [ 3:0] s3_cls,
    input wire [38:0] s3_laddr,
    input wire [ 5:0] s3_idx,
    input wire [ 2:0] s3_kind,
    input wire        s3_park,
    input wire [ 2:0] s3_park_reason,
    input wire [ 4:0] s3_park_arg,
    input wire [ 7:0] s3_park_line,
    input wire        s3_park_mshr,
    input wire        s3_park_wbb,
    input wire        s3_replay,
    input wire [ 2:0] s3_rpq_idx,

    // Wake-up sources
    input wire        mshr_free_valid,
    input wire [15:0] mshr_alloc_ok,
    input wire        wbb_free_valid,
    input wire [15:0] wbb_alloc_ok,
    input wire [15:0] wbb_valid,

    // Offers to the arbiter, one a class
    output wire [15:0] rpq_offer,
    output wire [47:0] rpq_offer_slot,
    output wire [15:0] rpq_offer_write,
    output wire [47:0] rpq_entry_idx,
    input  wire        rpq_grant_valid,
    input  wire [ 2:0] rpq_grant_slot,

    // Classes whose returned requests may issue again
    output reg [15:0] rpq_release
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // What a returned request waits for
  localparam HOLD_W = 2;
  localparam [HOLD_W-1:0] HOLD_SLOT = 2'd0;
  localparam [HOLD_W-1:0] HOLD_MSHR = 2'd1;
  localparam [HOLD_W-1:0] HOLD_WBB = 2'd2;

  localparam LIMIT_CNT_W = RPQ_W + 1;
  localparam CLS_CNT_W = RPQ_W;

  integer                      i;
  integer                      j;
  integer                      c;

  // Entries
  reg     [REPLAY_ENTRIES-1:0] valid_reg;
  reg     [REPLAY_ENTRIES-1:0] valid_next;
  reg     [REPLAY_ENTRIES-1:0] inflight_reg;
  reg     [REPLAY_ENTRIES-1:0] inflight_next;
  reg     [REPLAY_ENTRIES-1:0] write_reg;
  reg     [REPLAY_ENTRIES-1:0] write_next;
  reg     [REPLAY_ENTRIES-1:0] woken_reg;
  reg     [REPLAY_ENTRIES-1:0] woken_next;
  reg     [         CLS_W-1:0] cls_reg          [0:REPLAY_ENTRIES-1];
  reg     [         CLS_W-1:0] cls_next         [0:REPLAY_ENTRIES-1];
  reg     [         IDX_W-1:0] idx_reg          [0:REPLAY_ENTRIES-1];
  reg     [         IDX_W-1:0] idx_next         [0:REPLAY_ENTRIES-1];
  reg     [       LADDR_W-1:0] laddr_reg        [0:REPLAY_ENTRIES-1];
  reg     [       LADDR_W-1:0] laddr_next       [0:REPLAY_ENTRIES-1];
  reg     [        PARK_W-1:0] reason_reg       [0:REPLAY_ENTRIES-1];
  reg     [        PARK_W-1:0] reason_next      [0:REPLAY_ENTRIES-1];
  reg     [        MSHR_W-1:0] arg_reg          [0:REPLAY_ENTRIES-1];
  reg     [        MSHR_W-1:0] arg_next         [0:REPLAY_ENTRIES-1];
  reg     [REPLAY_ENTRIES-1:0] need_mshr_reg;
  reg     [REPLAY_ENTRIES-1:0] need_mshr_next;
  reg     [REPLAY_ENTRIES-1:0] need_wbb_reg;
  reg     [REPLAY_ENTRIES-1:0] need_wbb_next;

  // Entries held by every class
  reg     [     CLS_CNT_W-1:0] cls_count_reg    [       0:CLASSES-1];
  reg     [     CLS_CNT_W-1:0] cls_count_next   [       0:CLASSES-1];

  // Order between entries. Bit j of older_reg[i] is set when entry j was
  // parked before entry i, of older_cls_reg[i] when it also has the class
  // of entry i, and of line_wait_reg[i] when entry i parked behind entry j
  // on its line. Column n is cleared when entry n is taken.
  reg     [REPLAY_ENTRIES-1:0] older_reg        [0:REPLAY_ENTRIES-1];
  reg     [REPLAY_ENTRIES-1:0] older_next       [0:REPLAY_ENTRIES-1];
  reg     [REPLAY_ENTRIES-1:0] older_cls_reg    [0:REPLAY_ENTRIES-1];
  reg     [REPLAY_ENTRIES-1:0] older_cls_next   [0:REPLAY_ENTRIES-1];
  reg     [REPLAY_ENTRIES-1:0] line_wait_reg    [0:REPLAY_ENTRIES-1];
  reg     [REPLAY_ENTRIES-1:0] line_wait_next   [0:REPLAY_ENTRIES-1];

  // Returned requests
  reg     [CLASSES*HOLD_W-1:0] hold_reg;
  reg     [CLASSES*HOLD_W-1:0] hold_next;

  // Offers, registered
  reg     [       CLASSES-1:0] offer_reg;
  reg     [       CLASSES-1:0] offer_next;
  reg     [ CLASSES*RPQ_W-1:0] offer_slot_reg;
  reg     [ CLASSES*RPQ_W-1:0] offer_slot_next;
  reg     [       CLASSES-1:0] offer_write_reg;
  reg     [       CLASSES-1:0] offer_write_next;
  reg     [       CLASSES-1:0] granted_cls_reg;
  reg     [       CLASSES-1:0] granted_cls_next;

  // Decoded state
  reg     [REPLAY_ENTRIES-1:0] is_mshr;
  reg     [REPLAY_ENTRIES-1:0] is_wbb_cap;
  reg     [REPLAY_ENTRIES-1:0] is_limit;
  reg     [REPLAY_ENTRIES-1:0] claim_mshr;
  reg     [REPLAY_ENTRIES-1:0] claim_wbb;
  reg     [REPLAY_ENTRIES-1:0] mshr_waits;
  reg     [REPLAY_ENTRIES-1:0] wbb_waits;
  reg     [   LIMIT_CNT_W-1:0] limit_count;
  wire                         limit_below;
  reg     [REPLAY_ENTRIES-1:0] wake;
  reg     [REPLAY_ENTRIES-1:0] ready;
  reg     [REPLAY_ENTRIES-1:0] pick;
  reg     [REPLAY_ENTRIES-1:0] cls_match        [       0:CLASSES-1];
  reg     [REPLAY_ENTRIES-1:0] s3_same_cls;
  reg     [REPLAY_ENTRIES-1:0] s3_older;

  // S3 events
  wire                         s3_lookup;
  wire                         parks;
  wire                         new_park;
  wire                         leaves;
  wire                         returns;
  wire                         install_done;
  wire    [         RPQ_W-1:0] park_slot;
  reg     [        HOLD_W-1:0] hold_kind;
  reg     [       CLASSES-1:0] limit_slot;

  // Reasons
  always @* begin
    for (i = 0; i < REPLAY_ENTRIES; i = i + 1) begin
      is_mshr[i]    = valid_reg[i] && (reason_reg[i] == PARK_MSHR);
      is_wbb_cap[i] = valid_reg[i] && (reason_reg[i] == PARK_WBB_CAP);
    end
    is_limit    = is_mshr | is_wbb_cap;
    claim_mshr  = is_limit & need_mshr_reg;
    claim_wbb   = is_limit & need_wbb_reg;
    limit_count = {LIMIT_CNT_W{1'b0}};
    for (i = 0; i < REPLAY_ENTRIES; i = i + 1) begin
      limit_count = limit_count + {{(LIMIT_CNT_W - 1) {1'b0}}, is_limit[i]};
    end
  end

  // A replay that meets its class limit keeps its entry and waits on the
  // limit even when four entries wait already, so that the requests behind
  // it on its line keep their order. Up to eight entries can then wait on
  // limits, and no new limit park is taken until fewer than four do.
  assign limit_below = limit_count < RPQ_LIMIT_ENTRIES[LIMIT_CNT_W-1:0];
  assign rpq_limit_room = limit_below;

  // Class share, from the counts so that it is exact for the op in S3
  genvar g;
  generate
    for (g = 0; g < CLASSES; g = g + 1) begin : g_cls_room
      assign rpq_cls_room[g] = cls_count_reg[g] < RPQ_CLASS_ENTRIES[CLS_CNT_W-1:0];
    end
  endgenerate

  // Lowest free entry
  always @* begin
    rpq_free_valid = ~&valid_reg;
    rpq_free_idx   = {RPQ_W{1'b0}};
    for (i = REPLAY_ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        rpq_free_idx = i[RPQ_W-1:0];
      end
    end
  end

  // Line search in S2. A replay looks only at entries parked before it.
  always @* begin
    for (i = 0; i < REPLAY_ENTRIES; i = i + 1) begin
      rpq_lk_match[i] = valid_reg[i] && (laddr_reg[i] == s2_lk_laddr) &&
          (!s2_lk_replay || older_reg[s2_lk_rpq_idx][i]);
    end
  end

  // Older misses of the class in S3
  always @* begin
    s3_older = s3_replay ? older_reg[s3_rpq_idx] : {REPLAY_ENTRIES{1'b1}};
    for (i = 0; i < REPLAY_ENTRIES; i = i + 1) begin
      s3_same_cls[i] = cls_reg[i] == s3_cls;
    end
    rpq_mshr_block = |(claim_mshr & s3_same_cls & s3_older);
    rpq_wbb_block  = |(claim_wbb & s3_same_cls & s3_older);
  end

  // Wake-ups
  // A limit entry wakes only when it can take every resource it needs and
  // is the oldest entry of its class claiming each of them. The claim stays
  // while it waits for the other one, so a freed MSHR or buffer entry goes
  // to it before any later request of its class.
  always @* begin
    for (i = 0; i < REPLAY_ENTRIES; i = i + 1) begin
      mshr_waits[i] = need_mshr_reg[i] &&
          !(mshr_free_valid && mshr_alloc_ok[cls_reg[i]] && !(|(older_cls_reg[i] & claim_mshr)));
      wbb_waits[i] = need_wbb_reg[i] &&
          !(wbb_free_valid && wbb_alloc_ok[cls_reg[i]] && !(|(older_cls_reg[i] & claim_wbb)));
      case (reason_reg[i])
        PARK_MSHR, PARK_WBB_CAP: begin
          wake[i] = !mshr_waits[i] && !wbb_waits[i];
        end
        PARK_LINE: begin
          wake[i] = !(|(line_wait_reg[i] & valid_reg));
        end
        default: begin
          wake[i] = woken_reg[i];
        end
      endcase
    end
    ready = valid_reg & ~inflight_reg & wake;
    for (i = 0; i < REPLAY_ENTRIES; i = i + 1) begin
      pick[i] = ready[i] && !(|(ready & older_cls_reg[i]));
    end
  end

  // Oldest ready entry of every class
  always @* begin
    offer_next       = {CLASSES{1'b0}};
    offer_slot_next  = {(CLASSES * RPQ_W) {1'b0}};
    offer_write_next = {CLASSES{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      for (i = 0; i < REPLAY_ENTRIES; i = i + 1) begin
        cls_match[c][i] = valid_reg[i] && (cls_reg[i] == c[CLS_W-1:0]);
        if (pick[i] && cls_match[c][i]) begin
          offer_next[c] = 1'b1;
          offer_slot_next[c*RPQ_W+:RPQ_W] = offer_slot_next[c*RPQ_W+:RPQ_W] | i[RPQ_W-1:0];
          offer_write_next[c] = offer_write_next[c] | write_reg[i];
        end
      end
    end
  end

  // The offer of a class granted in the previous cycle was built before the
  // grant marked its entry, so it is dropped for one cycle.
  always @* begin
    granted_cls_next = {CLASSES{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      granted_cls_next[c] = rpq_grant_valid && (cls_reg[rpq_grant_slot] == c[CLS_W-1:0]);
    end
  end

  assign rpq_offer = offer_reg & ~granted_cls_reg;
  assign rpq_offer_slot = offer_slot_reg;
  assign rpq_offer_write = offer_write_reg;

  generate
    for (g = 0; g < REPLAY_ENTRIES; g = g + 1) begin : g_entry_idx
      assign rpq_entry_idx[g*IDX_W+:IDX_W] = idx_reg[g];
    end
  endgenerate

  // S3 events
  assign s3_lookup = s3_valid && ((s3_op == OP_READ) || (s3_op == OP_WRITE));
  assign parks = s3_lookup && (s3_kind == KIND_RETURN) && s3_park;
  assign new_park = parks && !s3_replay;
  assign leaves = s3_lookup && s3_replay && !parks;
  assign returns = s3_lookup && (s3_kind == KIND_RETURN) && !s3_park;
  assign install_done = s3_valid && (s3_kind == KIND_INSTALL);
  assign park_slot = s3_replay ? s3_rpq_idx : rpq_free_idx;

  // What a returned request waits for
  always @* begin
    case (s3_park_reason)
      PARK_MSHR: hold_kind = HOLD_MSHR;
      PARK_WBB_CAP: hold_kind = HOLD_WBB;
      default: hold_kind = HOLD_SLOT;
    endcase
  end

  // Entry updates
  always @* begin
    valid_next    = valid_reg;
    inflight_next = inflight_reg;
    write_next    = write_reg;
    woken_next    = woken_reg;
    need_mshr_next = need_mshr_reg;
    need_wbb_next = need_wbb_reg;
    for (c = 0; c < CLASSES; c = c + 1) begin
      cls_count_next[c] = cls_count_reg[c];
    end
    for (i = 0; i < REPLAY_ENTRIES; i = i + 1) begin
      cls_next[i]       = cls_reg[i];
      idx_next[i]       = idx_reg[i];
      laddr_next[i]     = laddr_reg[i];
      reason_next[i]    = reason_reg[i];
      arg_next[i]       = arg_reg[i];
      older_next[i]     = older_reg[i];
      older_cls_next[i] = older_cls_reg[i];
      line_wait_next[i] = line_wait_reg[i];
    end

    // Buffer entries and bypass installs are events, kept until the replay
    for (i = 0; i < REPLAY_ENTRIES; i = i + 1) begin
      if ((reason_reg[i] == PARK_WBB_PARTIAL) && !wbb_valid[arg_reg[i][WBB_W-1:0]]) begin
        woken_next[i] = 1'b1;
      end
      if ((reason_reg[i] == PARK_BYPASS_WRITE) && install_done &&
          (s3_idx[MSHR_W-1:0] == arg_reg[i])) begin
        woken_next[i] = 1'b1;
      end
    end

    if (rpq_grant_valid) begin
      inflight_next[rpq_grant_slot] = 1'b1;
    end

    if (leaves) begin
      valid_next[s3_rpq_idx]    = 1'b0;
      inflight_next[s3_rpq_idx] = 1'b0;
      cls_count_next[s3_cls]    = cls_count_reg[s3_cls] - {{(CLS_CNT_W - 1) {1'b0}}, 1'b1};
    end

    if (parks) begin
      valid_next[park_slot] = 1'b1;
      inflight_next[park_slot] = 1'b0;
      reason_next[park_slot] = s3_park_reason;
      arg_next[park_slot] = s3_park_arg;
      need_mshr_next[park_slot] = s3_park_mshr;
      need_wbb_next[park_slot] = s3_park_wbb;
      woken_next[park_slot]     = (s3_park_reason == PARK_WBB_PARTIAL) &&
          !wbb_valid[s3_park_arg[WBB_W-1:0]];
      line_wait_next[park_slot] = (s3_park_reason == PARK_LINE) ?
          s3_park_line : {REPLAY_ENTRIES{1'b0}};
    end

    if (new_park) begin
      write_next[park_slot]     = s3_op == OP_WRITE;
      cls_next[park_slot]       = s3_cls;
      idx_next[park_slot]       = s3_idx;
      laddr_next[park_slot]     = s3_laddr;
      cls_count_next[s3_cls]    = cls_count_reg[s3_cls] + {{(CLS_CNT_W - 1) {1'b0}}, 1'b1};
      older_next[park_slot]     = valid_reg;
      older_cls_next[park_slot] = valid_reg & s3_same_cls;
      for (j = 0; j < REPLAY_ENTRIES; j = j + 1) begin
        older_next[j][park_slot]     = 1'b0;
        older_cls_next[j][park_slot] = 1'b0;
        line_wait_next[j][park_slot] = 1'b0;
      end
    end
  end

  // Release of returned requests, a level checked every cycle. Any release
  // by a free entry needs room in the class share too.
  always @* begin
    hold_next = hold_reg;
    if (returns) begin
      hold_next[s3_cls*HOLD_W+:HOLD_W] = hold_kind;
    end
    for (c = 0; c < CLASSES; c = c + 1) begin
      limit_slot[c] = rpq_free_valid && limit_below && rpq_cls_room[c];
      case (hold_next[c*HOLD_W+:HOLD_W])
        HOLD_MSHR: begin
          rpq_release[c] = (mshr_free_valid && mshr_alloc_ok[c] &&
                            !(|(cls_match[c] & claim_mshr))) || limit_slot[c];
        end
        HOLD_WBB: begin
          rpq_release[c] = (wbb_free_valid && wbb_alloc_ok[c] &&
                            !(|(cls_match[c] & claim_wbb))) || limit_slot[c];
        end
        default: begin
          rpq_release[c] = rpq_free_valid && rpq_cls_room[c];
        end
      endcase
    end
  end

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= {REPLAY_ENTRIES{1'b0}};
      inflight_reg    <= {REPLAY_ENTRIES{1'b0}};
      woken_reg       <= {REPLAY_ENTRIES{1'b0}};
      hold_reg        <= {(CLASSES * HOLD_W) {1'b0}};
      offer_reg       <= {CLASSES{1'b0}};
      offer_slot_reg  <= {(CLASSES * RPQ_W) {1'b0}};
      offer_write_reg <= {CLASSES{1'b0}};
      granted_cls_reg <= {CLASSES{1'b0}};
      need_mshr_reg   <= {REPLAY_ENTRIES{1'b0}};
      need_wbb_reg    <= {REPLAY_ENTRIES{1'b0}};
      for (c = 0; c < CLASSES; c = c + 1) begin
        cls_count_reg[c] <= {CLS_CNT_W{1'b0}};
      end
      for (i = 0; i < REPLAY_ENTRIES; i = i + 1) begin
        reason_reg[i]    <= PARK_MSHR;
        older_reg[i]     <= {REPLAY_ENTRIES{1'b0}};
        older_cls_reg[i] <= {REPLAY_ENTRIES{1'b0}};
        line_wait_reg[i] <= {REPLAY_ENTRIES{1'b0}};
        cls_reg[i]       <= {CLS_W{1'b0}};
      end
    end else begin
      valid_reg       <= valid_next;
      inflight_reg    <= inflight_next;
      woken_reg       <= woken_next;
      hold_reg        <= hold_next;
      offer_reg       <= offer_next;
      offer_slot_reg  <= offer_slot_next;
      offer_write_reg <= offer_write_next;
      granted_cls_reg <= granted_cls_next;
      need_mshr_reg   <= need_mshr_next;
      need_wbb_reg    <= need_wbb_next;
      for (c = 0; c < CLASSES; c = c + 1) begin
        cls_count_reg[c] <= cls_count_next[c];
      end
      for (i = 0; i < REPLAY_ENTRIES; i = i + 1) begin
        reason_reg[i]    <= reason_next[i];
        older_reg[i]     <= older_next[i];
        older_cls_reg[i] <= older_cls_next[i];
        line_wait_reg[i] <= line_wait_next[i];
        cls_reg[i]       <= cls_next[i];
      end
    end
  end

  // Entry payload
  always @(posedge clk) begin
    write_reg <= write_next;
    for (i = 0; i < REPLAY_ENTRIES; i = i + 1) begin
      idx_reg[i]   <= idx_next[i];
      laddr_reg[i] <= laddr_next[i];
      arg_reg[i]   <= arg_next[i];
    end
  end

endmodule
