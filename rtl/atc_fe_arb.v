// Issue arbiter of the front end. Classes take turns round-robin, and in its
// turn a class offers its install, else its woken replay, else its oldest
// returned request once the replay queue releases the class, else its next
// new read or write (alternating when it has both). Maintenance gets one
// slot in eight against traffic and every slot traffic leaves. Write and
// install slots are paid for with data write queue credits.

module atc_fe_arb (
    input wire clk,
    input wire rst_n,

    // New requests into the class queues
    input wire       rd_push_valid,
    input wire [3:0] rd_push_cls,
    input wire [5:0] rd_push_idx,
    input wire       wr_push_valid,
    input wire [3:0] wr_push_cls,
    input wire [4:0] wr_push_idx,

    // Write entries with their data in and no older write of the same ID and
    // line still ahead of S3
    input wire [31:0] wr_ready,

    // Installs
    input  wire [15:0] inst_req,
    input  wire [79:0] inst_req_idx,
    output reg         inst_grant_valid,
    output reg  [ 4:0] inst_grant_idx,

    // Maintenance and init rows
    input  wire       maint_req_valid,
    output reg        maint_req_ready,
    input  wire [2:0] maint_req_op,
    input  wire [5:0] maint_req_idx,

    // Data write queue
    input wire [1:0] dwq_credit_ret,
    input wire       dwq_drain_req,

    // Replays offered by the replay queue, one a class
    input  wire [15:0] rpq_offer,
    input  wire [47:0] rpq_offer_slot,
    input  wire [15:0] rpq_offer_write,
    input  wire [47:0] rpq_entry_idx,
    input  wire [15:0] rpq_release,
    output reg         rpq_grant_valid,
    output reg  [ 2:0] rpq_grant_slot,

    // Returns from S3
    input wire       s3_valid,
    input wire [2:0] s3_op,
    input wire [3:0] s3_cls,
    input wire [5:0] s3_idx,
    input wire [2:0] s3_kind,
    input wire       s3_park,

    // Winner of this cycle
    output reg       grant_valid,
    output reg [2:0] grant_op,
    output reg [3:0] grant_cls,
    output reg [5:0] grant_idx,
    output reg       grant_replay,
    output reg [2:0] grant_rpq_idx,

    // Status for the checker
    output wire [ 3:0] dwq_credits,
    output reg  [15:0] ret_full
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Return queue of each class. When the first op of a class returns, at
  // most three more of it sit in S2, S1 and the grant of that cycle, and no
  // new request of the class is granted while its queue is not empty, so
  // four entries cannot overflow.
  localparam RET_DEPTH = 4;
  localparam RET_PTR_W = 2;
  localparam RET_CNT_W = 3;

  // Source chosen in a class turn
  localparam SRC_W = 3;
  localparam [SRC_W-1:0] SRC_INSTALL = 3'd0;
  localparam [SRC_W-1:0] SRC_REPLAY = 3'd1;
  localparam [SRC_W-1:0] SRC_RETURN = 3'd2;
  localparam [SRC_W-1:0] SRC_READ = 3'd3;
  localparam [SRC_W-1:0] SRC_WRITE = 3'd4;

  localparam [2:0] MAINT_TURN = 3'd7;

  integer                         c;
  integer                         k;

  // Class queues
  wire    [          CLASSES-1:0] rdq_nonempty_next;
  // Reads need no readiness check at the head
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ CLASSES*RD_TRK_W-1:0] rdq_head_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [ CLASSES*RD_TRK_W-1:0] rdq_head;
  wire    [          CLASSES-1:0] wrq_nonempty_next;
  wire    [ CLASSES*WR_TRK_W-1:0] wrq_head_next;
  wire    [ CLASSES*WR_TRK_W-1:0] wrq_head;
  reg                             rd_pop;
  reg                             wr_pop;

  // Return queues
  reg     [CLASSES*RET_DEPTH-1:0] ret_write_reg;
  reg     [            IDX_W-1:0] ret_idx_reg       [0:CLASSES*RET_DEPTH-1];
  reg     [CLASSES*RET_PTR_W-1:0] ret_rd_ptr_reg;
  reg     [CLASSES*RET_PTR_W-1:0] ret_rd_ptr_next;
  reg     [CLASSES*RET_PTR_W-1:0] ret_wr_ptr_reg;
  reg     [CLASSES*RET_PTR_W-1:0] ret_wr_ptr_next;
  reg     [CLASSES*RET_CNT_W-1:0] ret_count_reg;
  reg     [CLASSES*RET_CNT_W-1:0] ret_count_next;
  wire                            ret_push;
  reg                             ret_pop;

  // Turn state
  reg     [          CLASSES-1:0] prefer_write_reg;
  reg     [          CLASSES-1:0] prefer_write_next;
  reg     [          CLASSES-1:0] rr_mask_reg;
  reg     [          CLASSES-1:0] rr_mask_next;
  reg     [                  2:0] maint_count_reg;
  reg     [                  2:0] maint_count_next;
  reg     [        DWQ_CNT_W-1:0] credit_reg;
  reg     [        DWQ_CNT_W-1:0] credit_next;

  // Per-class eligibility, kept in registers so that the arbiter starts
  // from flops
  reg     [          CLASSES-1:0] elig_return_reg;
  reg     [          CLASSES-1:0] elig_return_next;
  reg     [          CLASSES-1:0] elig_read_reg;
  reg     [          CLASSES-1:0] elig_read_next;
  reg     [          CLASSES-1:0] elig_write_reg;
  reg     [          CLASSES-1:0] elig_write_next;
  reg                             ret_empty_next;

  // Per-class offers
  wire                            credit_ok;
  reg     [          CLASSES-1:0] cls_req;
  reg     [    CLASSES*SRC_W-1:0] cand_src;
  reg     [     CLASSES*OP_W-1:0] cand_op;
  reg     [    CLASSES*IDX_W-1:0] cand_idx;
  reg     [    CLASSES*RPQ_W-1:0] cand_slot;
  reg     [            RPQ_W-1:0] replay_slot;
  reg                             ret_head_write;
  reg     [            IDX_W-1:0] ret_head_idx;
  reg     [         WR_TRK_W-1:0] wr_head_next_idx;
  reg                             offer_install;
  reg                             offer_replay;
  reg                             offer_return;
  reg                             offer_read;
  reg                             offer_write;

  // Arbitration
  reg     [          CLASSES-1:0] pick_high;
  reg     [          CLASSES-1:0] pick_low;
  reg                             found_high;
  reg                             found_low;
  reg     [          CLASSES-1:0] cls_grant;
  reg                             init_sweep;
  reg                             traffic_any;
  reg                             maint_win;
  reg                             traffic_win;
  reg     [            SRC_W-1:0] win_src;
  reg     [             OP_W-1:0] win_op;
  reg     [            IDX_W-1:0] win_idx;
  reg     [            CLS_W-1:0] win_cls;
  reg     [            RPQ_W-1:0] win_slot;
  reg                             take_credit;
  reg                             seen_grant;

  atc_fe_classq #(
      .ENTRIES(RD_TRK),
      .ENTRY_W(RD_TRK_W),
      .CLASSES(CLASSES),
      .CLS_W  (CLS_W)
  ) u_rdq (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (rd_push_valid),
      .push_cls     (rd_push_cls),
      .push_idx     (rd_push_idx),
      .pop_valid    (rd_pop),
      .pop_cls      (win_cls),
      .pop_idx      (win_idx),
      .head         (rdq_head),
      .nonempty_next(rdq_nonempty_next),
      .head_next    (rdq_head_next)
  );

  atc_fe_classq #(
      .ENTRIES(WR_TRK),
      .ENTRY_W(WR_TRK_W),
      .CLASSES(CLASSES),
      .CLS_W  (CLS_W)
  ) u_wrq (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (wr_push_valid),
      .push_cls     (wr_push_cls),
      .push_idx     (wr_push_idx),
      .pop_valid    (wr_pop),
      .pop_cls      (win_cls),
      .pop_idx      (win_idx[WR_TRK_W-1:0]),
      .head         (wrq_head),
      .nonempty_next(wrq_nonempty_next),
      .head_next    (wrq_head_next)
  );

  assign credit_ok = credit_reg != {DWQ_CNT_W{1'b0}};

  // Offers of each class
  always @* begin
    cls_req   = {CLASSES{1'b0}};
    cand_src  = {(CLASSES * SRC_W) {1'b0}};
    cand_op   = {(CLASSES * OP_W) {1'b0}};
    cand_idx  = {(CLASSES * IDX_W) {1'b0}};
    cand_slot = {(CLASSES * RPQ_W) {1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      // Head of the class's return queue
      ret_head_write = 1'b0;
      ret_head_idx = {IDX_W{1'b0}};
      for (k = 0; k < RET_DEPTH; k = k + 1) begin
        if (ret_rd_ptr_reg[c*RET_PTR_W+:RET_PTR_W] == k[RET_PTR_W-1:0]) begin
          ret_head_write = ret_write_reg[c*RET_DEPTH+k];
          ret_head_idx = ret_idx_reg[c*RET_DEPTH+k];
        end
      end

      // Install offers come straight from the MSHR file, which drops an
      // offer on its grant within the same cycle.
      replay_slot = rpq_offer_slot[c*RPQ_W+:RPQ_W];
      offer_install = inst_req[c] && credit_ok;
      offer_replay = rpq_offer[c] && (!rpq_offer_write[c] || credit_ok);
      offer_return = elig_return_reg[c] && (!ret_head_write || credit_ok);
      offer_read = elig_read_reg[c];
      offer_write = elig_write_reg[c] && credit_ok;
      cls_req[c] = offer_install || offer_replay || offer_return || offer_read || offer_write;
      cand_slot[c*RPQ_W+:RPQ_W] = replay_slot;

      if (offer_install) begin
        cand_src[c*SRC_W+:SRC_W] = SRC_INSTALL;
        cand_op[c*OP_W+:OP_W]    = OP_INSTALL;
        cand_idx[c*IDX_W+:IDX_W] = {1'b0, inst_req_idx[c*MSHR_W+:MSHR_W]};
      end else if (offer_replay) begin
        cand_src[c*SRC_W+:SRC_W] = SRC_REPLAY;
        cand_op[c*OP_W+:OP_W]    = rpq_offer_write[c] ? OP_WRITE : OP_READ;
        cand_idx[c*IDX_W+:IDX_W] = rpq_entry_idx[replay_slot*IDX_W+:IDX_W];
      end else if (offer_return) begin
        cand_src[c*SRC_W+:SRC_W] = SRC_RETURN;
        cand_op[c*OP_W+:OP_W]    = ret_head_write ? OP_WRITE : OP_READ;
        cand_idx[c*IDX_W+:IDX_W] = ret_head_idx;
      end else if (offer_write && (!offer_read || prefer_write_reg[c])) begin
        cand_src[c*SRC_W+:SRC_W] = SRC_WRITE;
        cand_op[c*OP_W+:OP_W]    = OP_WRITE;
        cand_idx[c*IDX_W+:IDX_W] = {1'b0, wrq_head[c*WR_TRK_W+:WR_TRK_W]};
      end else begin
        cand_src[c*SRC_W+:SRC_W] = SRC_READ;
        cand_op[c*OP_W+:OP_W]    = OP_READ;
        cand_idx[c*IDX_W+:IDX_W] = rdq_head[c*RD_TRK_W+:RD_TRK_W];
      end
    end
  end

  // Round-robin over classes, starting after the last winner
  always @* begin
    pick_high  = {CLASSES{1'b0}};
    pick_low   = {CLASSES{1'b0}};
    found_high = 1'b0;
    found_low  = 1'b0;
    for (c = 0; c < CLASSES; c = c + 1) begin
      if (cls_req[c] && rr_mask_reg[c] && !found_high) begin
        pick_high[c] = 1'b1;
        found_high   = 1'b1;
      end
      if (cls_req[c] && !found_low) begin
        pick_low[c] = 1'b1;
        found_low   = 1'b1;
      end
    end
    cls_grant = found_high ? pick_high : pick_low;
  end

  // Maintenance against traffic
  always @* begin
    init_sweep = maint_req_valid && (maint_req_op == OP_INIT);
    traffic_any = (|cls_req) && !init_sweep;
    maint_win   = maint_req_valid && !dwq_drain_req &&
        (init_sweep || !traffic_any || (maint_count_reg == MAINT_TURN));
    traffic_win = traffic_any && !dwq_drain_req && !maint_win;
  end

  // Winner fields, AND-OR over the one-hot class grant
  always @* begin
    win_src  = {SRC_W{1'b0}};
    win_op   = {OP_W{1'b0}};
    win_idx  = {IDX_W{1'b0}};
    win_cls  = {CLS_W{1'b0}};
    win_slot = {RPQ_W{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      win_src  = win_src | ({SRC_W{cls_grant[c]}} & cand_src[c*SRC_W+:SRC_W]);
      win_op   = win_op | ({OP_W{cls_grant[c]}} & cand_op[c*OP_W+:OP_W]);
      win_idx  = win_idx | ({IDX_W{cls_grant[c]}} & cand_idx[c*IDX_W+:IDX_W]);
      win_cls  = win_cls | ({CLS_W{cls_grant[c]}} & c[CLS_W-1:0]);
      win_slot = win_slot | ({RPQ_W{cls_grant[c]}} & cand_slot[c*RPQ_W+:RPQ_W]);
    end
  end

  // Grant
  always @* begin
    grant_valid      = maint_win || traffic_win;
    grant_op         = maint_win ? maint_req_op : win_op;
    grant_cls        = maint_win ? {CLS_W{1'b0}} : win_cls;
    grant_idx        = maint_win ? maint_req_idx : win_idx;
    grant_replay     = traffic_win && (win_src == SRC_REPLAY);
    grant_rpq_idx    = win_slot;
    rpq_grant_valid  = grant_replay;
    rpq_grant_slot   = win_slot;
    inst_grant_valid = traffic_win && (win_src == SRC_INSTALL);
    inst_grant_idx   = win_idx[MSHR_W-1:0];
    maint_req_ready  = maint_win;
    rd_pop           = traffic_win && (win_src == SRC_READ);
    wr_pop           = traffic_win && (win_src == SRC_WRITE);
    ret_pop          = traffic_win && (win_src == SRC_RETURN);
  end

  // Returns from S3. A parked request waits in the replay queue, and a
  // returned maintenance lookup goes back to its engine.
  assign ret_push = s3_valid && (s3_kind == KIND_RETURN) && (s3_op != OP_MAINT) && !s3_park;

  always @* begin
    ret_rd_ptr_next = ret_rd_ptr_reg;
    ret_wr_ptr_next = ret_wr_ptr_reg;
    ret_count_next  = ret_count_reg;
    for (c = 0; c < CLASSES; c = c + 1) begin
      if (ret_push && (s3_cls == c[CLS_W-1:0])) begin
        ret_wr_ptr_next[c*RET_PTR_W+:RET_PTR_W] = ret_wr_ptr_reg[c*RET_PTR_W+:RET_PTR_W] + 1'b1;
      end
      if (ret_pop && (win_cls == c[CLS_W-1:0])) begin
        ret_rd_ptr_next[c*RET_PTR_W+:RET_PTR_W] = ret_rd_ptr_reg[c*RET_PTR_W+:RET_PTR_W] + 1'b1;
      end
      ret_count_next[c*RET_CNT_W+:RET_CNT_W] = ret_count_reg[c*RET_CNT_W+:RET_CNT_W] +
          {{(RET_CNT_W - 1) {1'b0}}, ret_push && (s3_cls == c[CLS_W-1:0])} -
          {{(RET_CNT_W - 1) {1'b0}}, ret_pop && (win_cls == c[CLS_W-1:0])};
      ret_full[c] = ret_count_reg[c*RET_CNT_W+:RET_CNT_W] == RET_DEPTH[RET_CNT_W-1:0];
    end
  end

  // Eligibility for the next cycle. A write head that gets ready in this
  // cycle is seen one cycle later, which is only conservative because a
  // queued write never loses its readiness.
  always @* begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      ret_empty_next = ret_count_next[c*RET_CNT_W+:RET_CNT_W] == {RET_CNT_W{1'b0}};
      wr_head_next_idx = wrq_head_next[c*WR_TRK_W+:WR_TRK_W];
      elig_return_next[c] = !ret_empty_next && rpq_release[c];
      elig_read_next[c] = ret_empty_next && rdq_nonempty_next[c];
      elig_write_next[c] = ret_empty_next && wrq_nonempty_next[c] && wr_ready[wr_head_next_idx];
    end
  end

  // Turn state and credits
  always @* begin
    prefer_write_next = prefer_write_reg;
    rr_mask_next      = rr_mask_reg;
    maint_count_next  = maint_count_reg;
    if (rd_pop) begin
      prefer_write_next[win_cls] = 1'b1;
    end
    if (wr_pop) begin
      prefer_write_next[win_cls] = 1'b0;
    end
    seen_grant = 1'b0;
    for (c = 0; c < CLASSES; c = c + 1) begin
      if (traffic_win) begin
        rr_mask_next[c] = seen_grant;
      end
      seen_grant = seen_grant || cls_grant[c];
    end
    if (maint_win) begin
      maint_count_next = 3'd0;
    end else if (traffic_win && maint_req_valid && (maint_count_reg != MAINT_TURN)) begin
      maint_count_next = maint_count_reg + 3'd1;
    end
    take_credit = grant_valid && ((grant_op == OP_WRITE) || (grant_op == OP_INSTALL));
    credit_next = credit_reg + {{(DWQ_CNT_W - 2) {1'b0}}, dwq_credit_ret} -
        {{(DWQ_CNT_W - 1) {1'b0}}, take_credit};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_rd_ptr_reg   <= {(CLASSES * RET_PTR_W) {1'b0}};
      ret_wr_ptr_reg   <= {(CLASSES * RET_PTR_W) {1'b0}};
      ret_count_reg    <= {(CLASSES * RET_CNT_W) {1'b0}};
      elig_return_reg  <= {CLASSES{1'b0}};
      elig_read_reg    <= {CLASSES{1'b0}};
      elig_write_reg   <= {CLASSES{1'b0}};
      prefer_write_reg <= {CLASSES{1'b0}};
      rr_mask_reg      <= {CLASSES{1'b0}};
      maint_count_reg  <= 3'd0;
      credit_reg       <= DWQ_DEPTH[DWQ_CNT_W-1:0];
    end else begin
      ret_rd_ptr_reg   <= ret_rd_ptr_next;
      ret_wr_ptr_reg   <= ret_wr_ptr_next;
      ret_count_reg    <= ret_count_next;
      elig_return_reg  <= elig_return_next;
      elig_read_reg    <= elig_read_next;
      elig_write_reg   <= elig_write_next;
      prefer_write_reg <= prefer_write_next;
      rr_mask_reg      <= rr_mask_next;
      maint_count_reg  <= maint_count_next;
      credit_reg       <= credit_next;
    end
  end

  // Return queue slots, valid between the read and write pointers
  always @(posedge clk) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      for (k = 0; k < RET_DEPTH; k = k + 1) begin
        if (ret_push && (s3_cls == c[CLS_W-1:0]) &&
            (ret_wr_ptr_reg[c*RET_PTR_W+:RET_PTR_W] == k[RET_PTR_W-1:0])) begin
          ret_write_reg[c*RET_DEPTH+k] <= s3_op == OP_WRITE;
          ret_idx_reg[c*RET_DEPTH+k]   <= s3_idx;
        end
      end
    end
  end

  assign dwq_credits = credit_reg;

endmodule
