// Home node tracker. Every request holds one of 64 entries from allocation
// to retire, and allocation links it behind the tail of its line so that only
// line heads are offered to the filter pipeline (classes round-robin, oldest
// first within a class). S3 parks a head or hands it a plan, and we then ask
// for the slice accesses and the completion as their events come in and
// retire the entry, one a cycle, once everything is in. The reservation of
// the bounded waits (atc_hn_resv) goes to the oldest entry waiting for a way
// or a BIB entry; while it is held, only the holder is woken by retires and
// BIB frees, and its release wakes every waiting entry.

module atc_hn_tracker #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // Allocation from the intake
    input  wire        alloc_valid,
    output wire        alloc_ready,
    output wire [ 5:0] alloc_idx,
    input  wire [ 2:0] alloc_op,
    input  wire [ 4:0] alloc_src,
    input  wire [ 7:0] alloc_txn,
    input  wire [38:0] alloc_laddr,
    input  wire [ 3:0] alloc_cls,
    input  wire        alloc_err,
    output wire [ 6:0] free_count,

    // Issue into S1
    output wire        iss_valid,
    input  wire        iss_ready,
    output wire [ 5:0] iss_idx,
    output wire [ 2:0] iss_op,
    output wire [ 4:0] iss_src,
    output wire [38:0] iss_laddr,
    output wire [ 3:0] iss_cls,

    // Busy ways of the set in S2
    input  wire [SET_W-1:0] busy_set,
    output reg  [     15:0] busy_ways,

    // S3 result
    input wire        s3_valid,
    input wire [ 5:0] s3_idx,
    input wire [ 1:0] s3_out,
    input wire [ 3:0] s3_bib_idx,
    input wire [15:0] s3_plan,

    // BIB entry freed
    input wire       bib_free_valid,
    input wire [3:0] bib_free_idx,

    // Snoop responses complete
    input wire       snp_done_valid,
    input wire [6:0] snp_done_id,
    input wire       snp_done_data,
    input wire       snp_done_dirty,

    // Slice reads and writes
    output wire        ar_valid,
    input  wire        ar_ready,
    output wire [ 5:0] ar_idx,
    output wire [38:0] ar_laddr,
    output wire [ 3:0] ar_cls,
    output wire        aw_valid,
    input  wire        aw_ready,
    output wire [ 5:0] aw_idx,
    output wire [38:0] aw_laddr,
    output wire [ 3:0] aw_cls,
    input  wire        rd_done_valid,
    input  wire [ 6:0] rd_done_id,
    input  wire        rd_done_err,
    input  wire        wr_done_valid,
    input  wire [ 6:0] wr_done_id,
    input  wire        wr_done_err,

    // Completions
    output wire       cmp_valid,
    input  wire       cmp_ready,
    output wire [5:0] cmp_idx,
    output wire [4:0] cmp_node,
    output wire [7:0] cmp_txn,
    output reg        cmp_op,
    output reg  [1:0] cmp_grant,
    output reg        cmp_err,
    // The completion left on m_cmp
    input  wire       cmp_left_valid,
    input  wire [5:0] cmp_left_idx,

    // CompAck
    input wire       ack_valid,
    input wire [5:0] ack_idx,

    output wire        idle,
    output wire        err_valid,
    output wire [55:0] err_rec,

    // Retire event for the tracker quota
    output wire       ret_valid,
    output wire [5:0] ret_idx,

    // Reservation holder and its set
    output wire             resv_valid,
    output wire [      5:0] resv_idx,
    output wire [SET_W-1:0] resv_set
);

  `include "atc_hn_defs.vh"

  localparam N = HN_TRK;
  localparam [HN_TRK_W:0] ALL_FREE = HN_TRK;

  // Round-robin channels
  localparam CHANNELS = 4;
  localparam CH_AR = 0;
  localparam CH_AW = 1;
  localparam CH_CMP = 2;
  localparam CH_RETIRE = 3;

  integer i;
  integer c;

  // Bits strictly below each position, as a log-depth prefix OR
  function [N-1:0] below_any;
    input [N-2:0] bits;
    reg [N-1:0] acc;
    integer k;
    integer span;
    begin
      acc = {bits, 1'b0};
      for (span = 1; span < N; span = span * 2) begin
        for (k = N - 1; k >= span; k = k - 1) begin
          acc[k] = acc[k] | acc[k-span];
        end
      end
      below_any = acc;
    end
  endfunction

  // Lowest request at or above the pointer, else the lowest of all
  function [N-1:0] rr_first;
    input [N-1:0] req;
    input [N-1:0] upper;
    reg [N-1:0] masked;
    begin
      masked = req & upper;
      if (|masked) rr_first = masked & ~below_any(masked[N-2:0]);
      else rr_first = req & ~below_any(req[N-2:0]);
    end
  endfunction

  function [HN_TRK_W-1:0] encode;
    input [N-1:0] one_hot;
    integer k;
    begin
      encode = {HN_TRK_W{1'b0}};
      for (k = 0; k < N; k = k + 1) begin
        if (one_hot[k]) encode = encode | k[HN_TRK_W-1:0];
      end
    end
  endfunction

  // Entry state
  reg  [           N-1:0] valid_reg;
  reg  [           N-1:0] err_reg;
  reg  [           N-1:0] head_reg;
  reg  [           N-1:0] has_next_reg;
  reg  [           N-1:0] wait_reg;
  reg  [           N-1:0] flight_reg;
  reg  [           N-1:0] park_reg;
  reg  [           N-1:0] active_reg;
  reg  [           N-1:0] woken_reg;
  reg  [           N-1:0] woken_res_reg;
  reg  [           N-1:0] valid_next;
  reg  [           N-1:0] err_next;
  reg  [           N-1:0] head_next;
  reg  [           N-1:0] has_next_next;
  reg  [           N-1:0] wait_next;
  reg  [           N-1:0] flight_next;
  reg  [           N-1:0] park_next;
  reg  [           N-1:0] active_next;
  reg  [           N-1:0] woken_next;
  reg  [           N-1:0] woken_res_next;

  // Plan progress
  reg  [           N-1:0] snp_pend_reg;
  reg  [           N-1:0] snp_dirty_reg;
  reg  [           N-1:0] rd_need_reg;
  reg  [           N-1:0] rd_out_reg;
  reg  [           N-1:0] rd_err_reg;
  reg  [           N-1:0] wr_need_reg;
  reg  [           N-1:0] wr_out_reg;
  reg  [           N-1:0] wr_err_reg;
  reg  [           N-1:0] cmp_sent_reg;
  reg  [           N-1:0] cmp_out_reg;
  reg  [           N-1:0] ack_need_reg;
  reg  [           N-1:0] snp_pend_next;
  reg  [           N-1:0] snp_dirty_next;
  reg  [           N-1:0] rd_need_next;
  reg  [           N-1:0] rd_out_next;
  reg  [           N-1:0] rd_err_next;
  reg  [           N-1:0] wr_need_next;
  reg  [           N-1:0] wr_out_next;
  reg  [           N-1:0] wr_err_next;
  reg  [           N-1:0] cmp_sent_next;
  reg  [           N-1:0] cmp_out_next;
  reg  [           N-1:0] cmp_left_oh;
  reg  [           N-1:0] ack_need_next;

  // Entry payload
  reg  [ HN_REQ_OP_W-1:0] op_reg           [       0:N-1];
  reg  [   HN_NODE_W-1:0] src_reg          [       0:N-1];
  reg  [    HN_TXN_W-1:0] txn_reg          [       0:N-1];
  reg  [  HN_LADDR_W-1:0] laddr_reg        [       0:N-1];
  reg  [    HN_CLS_W-1:0] cls_reg          [       0:N-1];
  reg  [    HN_TRK_W-1:0] next_idx_reg     [       0:N-1];
  reg  [   HN_PLAN_W-1:0] plan_reg         [       0:N-1];
  reg  [    HN_OUT_W-1:0] why_reg          [       0:N-1];
  reg  [    HN_BIB_W-1:0] park_bib_reg     [       0:N-1];

  // Allocation
  reg                     alloc_ready_reg;
  reg  [    HN_TRK_W-1:0] alloc_idx_reg;
  reg  [      HN_TRK_W:0] free_count_reg;
  reg                     alloc_ready_next;
  reg  [    HN_TRK_W-1:0] alloc_idx_next;
  reg  [      HN_TRK_W:0] free_count_next;
  wire                    alloc_fire;
  reg  [           N-1:0] alloc_oh;
  reg  [           N-1:0] line_hit;
  reg  [           N-1:0] link_oh;
  reg  [           N-1:0] free_first;

  // Events as entry vectors
  wire                    iss_fire;
  wire                    ar_fire;
  wire                    aw_fire;
  wire                    cmp_fire;
  reg  [           N-1:0] iss_oh;
  reg  [           N-1:0] s3_oh;
  reg  [           N-1:0] snp_oh;
  reg  [           N-1:0] rd_oh;
  reg  [           N-1:0] wr_oh;
  reg  [           N-1:0] ack_oh;
  wire [           N-1:0] ar_grant;
  wire [           N-1:0] aw_grant;
  wire [           N-1:0] cmp_grant_oh;
  wire [           N-1:0] retire_oh;
  wire                    retire_valid;
  wire [    HN_TRK_W-1:0] retire_idx;

  // Round-robin channels. A grant offered and not taken is held until it
  // is taken, and the pointer then moves past it.
  reg  [           N-1:0] pick_req         [0:CHANNELS-1];
  reg  [           N-1:0] pick_grant       [0:CHANNELS-1];
  reg  [    CHANNELS-1:0] pick_valid;
  reg  [    CHANNELS-1:0] pick_take;
  reg  [           N-1:0] pick_upper_reg   [0:CHANNELS-1];
  reg  [           N-1:0] pick_upper_next  [0:CHANNELS-1];
  reg  [    CHANNELS-1:0] pick_hold_reg;
  reg  [           N-1:0] pick_held_reg    [0:CHANNELS-1];
  wire                    wake_event;

  // S3 result decode
  wire                    s3_active;
  wire                    s3_snp;
  wire [     HN_RD_W-1:0] s3_rd;
  wire [     HN_WR_W-1:0] s3_wr;
  reg  [           N-1:0] s3_act_oh;
  reg  [           N-1:0] s3_park_oh;
  reg  [           N-1:0] s3_requeue_oh;

  // Reservation
  reg  [   N*SET_W-1:0] entry_set;
  wire [           N-1:0] res_waiting;
  wire [           N-1:0] res_holder;
  wire                    res_release;
  wire [           N-1:0] res_assign;
  wire                    res_held;
  reg  [           N-1:0] res_wake_ok;
  reg  [           N-1:0] res_event;

  // Snoop done decode
  wire [     HN_RD_W-1:0] snp_rd;
  wire [     HN_WR_W-1:0] snp_wr;
  wire                    snp_read;
  wire                    snp_write;

  // Readiness
  reg  [           N-1:0] issue_req;
  reg  [           N-1:0] cmp_req;
  reg  [           N-1:0] retire_req;
  reg  [           N-1:0] park_wake;
  reg  [           N-1:0] after_b;
  reg  [           N-1:0] way_held;

  // Retire and the line it frees
  wire [   HN_PLAN_W-1:0] retire_plan;
  wire [       SET_W-1:0] retire_set;
  wire                    retire_frees_way;
  reg  [           N-1:0] succ_oh;

  // Issue arbiter
  reg  [N*HN_CLS_W-1:0] entry_cls;
  wire [           N-1:0] iss_sel;
  wire [    HN_TRK_W-1:0] iss_sel_idx;
  wire [         N*N-1:0] older_flat;

  // Completion fields
  wire [   HN_PLAN_W-1:0] cmp_plan;
  wire [ HN_REQ_OP_W-1:0] cmp_req_op;
  wire                    cmp_expects_ack;

  // CompAck errors
  reg                     err_valid_reg;
  reg  [HN_ERR_REC_W-1:0] err_rec_reg;
  wire                    ack_bad;

  // Event decode

  assign alloc_fire = alloc_valid && alloc_ready_reg;
  assign iss_fire = iss_valid && iss_ready;
  assign ar_fire = ar_valid && ar_ready;
  assign aw_fire = aw_valid && aw_ready;
  assign cmp_fire = cmp_valid && cmp_ready;
  assign wake_event = retire_valid || bib_free_valid;

  assign s3_active = s3_out == OUT_ACTIVE;
  assign s3_snp = s3_plan[PLAN_SNP];
  assign s3_rd = s3_plan[PLAN_RD+:HN_RD_W];
  assign s3_wr = s3_plan[PLAN_WR+:HN_WR_W];

  assign snp_rd = plan_reg[snp_done_id[HN_TRK_W-1:0]][PLAN_RD+:HN_RD_W];
  assign snp_wr = plan_reg[snp_done_id[HN_TRK_W-1:0]][PLAN_WR+:HN_WR_W];
  assign snp_read = snp_rd == RD_NODATA && !snp_done_data;
  assign snp_write = snp_wr == WR_SNOOP || (snp_wr == WR_DIRTY && snp_done_dirty);

  // Slots 64 and up belong to the BIB
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      alloc_oh[i] = alloc_fire && alloc_idx_reg == i[HN_TRK_W-1:0];
      s3_oh[i] = s3_valid && s3_idx == i[HN_TRK_W-1:0];
      snp_oh[i] = snp_done_valid && snp_done_id == i[HN_SID_W-1:0] && snp_pend_reg[i];
      rd_oh[i] = rd_done_valid && rd_done_id == i[HN_SID_W-1:0] && rd_out_reg[i];
      wr_oh[i] = wr_done_valid && wr_done_id == i[HN_SID_W-1:0] && wr_out_reg[i];
      ack_oh[i] = ack_valid && ack_idx == i[HN_TRK_W-1:0];
      cmp_left_oh[i] = cmp_left_valid && cmp_left_idx == i[HN_TRK_W-1:0];
    end
    iss_oh = iss_sel & {N{iss_fire}};
    s3_act_oh = s3_oh & {N{s3_active}};
    s3_park_oh = s3_oh & {N{!s3_active}};
    // A park on the line's BIB entry is repeated after any retire or BIB
    // free seen in flight; a wait for a resource only after an event that
    // would have woken it
    s3_requeue_oh = s3_park_oh & ((s3_out == OUT_PARK_BIB) ? (woken_reg | {N{wake_event}}) :
                                                             (woken_res_reg | res_event));
  end

  // Line match at allocation

  // A tail retiring in this cycle takes no successor, so the new entry
  // becomes the head of its line.
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      line_hit[i] = laddr_reg[i] == alloc_laddr;
    end
    link_oh = line_hit & valid_reg & ~err_reg & ~has_next_reg & ~retire_oh &
              {N{alloc_fire && !alloc_err}};
  end

  // Successor of the retiring entry
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      succ_oh[i] = retire_valid && has_next_reg[retire_idx] &&
                   next_idx_reg[retire_idx] == i[HN_TRK_W-1:0];
    end
  end

  // Parks and wake-ups

  assign retire_plan = plan_reg[retire_idx];
  assign retire_set = laddr_reg[retire_idx][SET_W-1:0];
  assign retire_frees_way = retire_valid && active_reg[retire_idx] && retire_plan[PLAN_WAY_VALID];

  // While the reservation is held, retires and BIB frees wake only the
  // holder among the entries that wait for a resource, and the release wakes
  // all of them. The entry given the reservation is woken at once, and a
  // lookup of it in flight is repeated if it parks.
  always @* begin
    res_wake_ok = {N{!res_held}} | res_holder;
    res_event = ({N{wake_event}} & res_wake_ok) | {N{res_release}} | res_assign;
    for (i = 0; i < N; i = i + 1) begin
      case (why_reg[i])
        OUT_PARK_BIB: park_wake[i] = bib_free_valid && bib_free_idx == park_bib_reg[i];
        OUT_PARK_SET:
        park_wake[i] = retire_frees_way && laddr_reg[i][SET_W-1:0] == retire_set && res_wake_ok[i];
        default: park_wake[i] = bib_free_valid && res_wake_ok[i];
      endcase
    end
    park_wake = (park_wake | (res_waiting & {N{res_release}}) | res_assign) & park_reg;
  end

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      entry_set[i*SET_W+:SET_W] = laddr_reg[i][SET_W-1:0];
    end
  end

  atc_hn_resv #(
      .SET_W(SET_W)
  ) u_resv (
      .clk        (clk),
      .rst_n      (rst_n),
      .older_flat (older_flat),
      .entry_set  (entry_set),
      .s3_valid   (s3_valid),
      .s3_idx     (s3_idx),
      .s3_out     (s3_out),
      .waiting    (res_waiting),
      .holder_oh  (res_holder),
      .release_now(res_release),
      .assign_oh  (res_assign),
      .resv_valid (res_held),
      .resv_idx   (resv_idx),
      .resv_set   (resv_set)
  );

  assign resv_valid = res_held;

  // Entry state

  always @* begin
    valid_next = (valid_reg & ~retire_oh) | alloc_oh;
    err_next = (err_reg & ~retire_oh) | (alloc_oh & {N{alloc_err}});
    head_next = (head_reg & ~retire_oh) | succ_oh | (alloc_oh & {N{!alloc_err && !(|link_oh)}});
    has_next_next = (has_next_reg & ~retire_oh) | link_oh;

    wait_next = (wait_reg & ~iss_oh) | (alloc_oh & {N{!alloc_err}}) | park_wake | s3_requeue_oh;
    flight_next = (flight_reg | iss_oh) & ~s3_oh;
    park_next = (park_reg & ~park_wake) | (s3_park_oh & ~s3_requeue_oh);
    active_next = (active_reg & ~retire_oh) | s3_act_oh;

    // Retires and BIB frees seen while the lookup is in flight, the issue
    // cycle included
    woken_next = flight_next & ((woken_reg & flight_reg) | {N{wake_event}});
    woken_res_next = flight_next & ((woken_res_reg & flight_reg) | res_event);
  end

  // Plan progress
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      after_b[i] = plan_reg[i][PLAN_CMP_AFTER_B];
    end

    snp_pend_next = (snp_pend_reg & ~snp_oh) | (s3_act_oh & {N{s3_snp}});
    snp_dirty_next = (snp_dirty_reg & ~retire_oh) | (snp_oh & {N{snp_done_dirty}});

    rd_need_next = (rd_need_reg & ~(ar_grant & {N{ar_fire}})) | (snp_oh & {N{snp_read}}) |
                   (s3_act_oh & {N{s3_rd == RD_NOW || (s3_rd == RD_NODATA && !s3_snp)}});
    rd_out_next = (rd_out_reg & ~rd_oh) | (ar_grant & {N{ar_fire}});
    rd_err_next = (rd_err_reg & ~retire_oh) | (rd_oh & {N{rd_done_err}});

    wr_need_next = (wr_need_reg & ~(aw_grant & {N{aw_fire}})) | (snp_oh & {N{snp_write}}) |
                   (s3_act_oh & {N{s3_wr == WR_NOW || (s3_wr == WR_SNOOP && !s3_snp)}});
    wr_out_next = (wr_out_reg & ~wr_oh) | (aw_grant & {N{aw_fire}});
    wr_err_next = (wr_err_reg & ~retire_oh) | (wr_oh & {N{wr_done_err}});

    cmp_sent_next = (cmp_sent_reg & ~retire_oh) | (cmp_grant_oh & {N{cmp_fire}});
    cmp_out_next = (cmp_out_reg & ~cmp_left_oh) | (cmp_grant_oh & {N{cmp_fire}});
    ack_need_next = (ack_need_reg & ~ack_oh) | (cmp_grant_oh & {N{cmp_fire && cmp_expects_ack}});
  end

  // What every entry may ask for
  always @* begin
    issue_req = valid_reg & ~err_reg & head_reg & wait_reg;

    cmp_req = valid_reg & ~cmp_sent_reg &
              (err_reg | (active_reg & ~snp_pend_reg & ~rd_need_reg & ~rd_out_reg &
                          ~(after_b & (wr_need_reg | wr_out_reg))));

    retire_req = valid_reg & cmp_sent_reg & ~cmp_out_reg & ~ack_need_reg &
                 (err_reg | (active_reg & ~snp_pend_reg & ~rd_need_reg & ~rd_out_reg &
                             ~wr_need_reg & ~wr_out_reg));
  end

  // Free entries and allocation

  always @* begin
    free_first = ~valid_next & (valid_next + 1'b1);
    alloc_idx_next = encode(free_first);
    alloc_ready_next = !(&valid_next);
    free_count_next = free_count_reg + {{HN_TRK_W{1'b0}}, retire_valid} -
                      {{HN_TRK_W{1'b0}}, alloc_fire};
  end

  assign alloc_ready = alloc_ready_reg;
  assign alloc_idx = alloc_idx_reg;
  assign free_count = free_count_reg;
  assign idle = !(|valid_reg);

  // Issue arbiter

  // Classes round-robin after the class issued last, oldest first within a
  // class, by the age matrix: bit j of row i is set when entry j was
  // allocated before entry i
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      entry_cls[i*HN_CLS_W+:HN_CLS_W] = cls_reg[i];
    end
  end

  atc_hn_issue u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc_oh  (alloc_oh),
      .entry_cls (entry_cls),
      .issue_req (issue_req),
      .iss_ready (iss_ready),
      .iss_valid (iss_valid),
      .iss_sel   (iss_sel),
      .iss_idx   (iss_sel_idx),
      .older_flat(older_flat)
  );

  assign iss_idx = iss_sel_idx;
  assign iss_op = op_reg[iss_sel_idx];
  assign iss_src = src_reg[iss_sel_idx];
  assign iss_laddr = laddr_reg[iss_sel_idx];
  assign iss_cls = cls_reg[iss_sel_idx];

  // Busy ways of the set in S2

  always @* begin
    busy_ways = {HN_WAYS{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      way_held[i] = active_reg[i] && plan_reg[i][PLAN_WAY_VALID] &&
                    laddr_reg[i][SET_W-1:0] == busy_set;
      if (way_held[i]) busy_ways[plan_reg[i][PLAN_WAY+:HN_WAY_W]] = 1'b1;
    end
  end

  // Slice reads and writes

  assign ar_valid = pick_valid[CH_AR];
  assign ar_grant = pick_grant[CH_AR];
  assign ar_idx = encode(ar_grant);
  assign ar_laddr = laddr_reg[ar_idx];
  assign ar_cls = cls_reg[ar_idx];

  assign aw_valid = pick_valid[CH_AW];
  assign aw_grant = pick_grant[CH_AW];
  assign aw_idx = encode(aw_grant);
  assign aw_laddr = laddr_reg[aw_idx];
  assign aw_cls = cls_reg[aw_idx];

  // Completions

  assign cmp_valid = pick_valid[CH_CMP];
  assign cmp_grant_oh = pick_grant[CH_CMP];
  assign cmp_idx = encode(cmp_grant_oh);
  assign cmp_plan = plan_reg[cmp_idx];
  assign cmp_req_op = op_reg[cmp_idx];
  assign cmp_node = src_reg[cmp_idx];
  assign cmp_txn = txn_reg[cmp_idx];

  // A slice read error turns the completion into CompData with state I, and
  // no completion with the error bit expects CompAck.
  always @* begin
    if (err_reg[cmp_idx]) begin
      cmp_op = (cmp_req_op == REQ_READ_SHARED || cmp_req_op == REQ_READ_UNIQUE ||
                cmp_req_op == REQ_READ_ONCE) ? CMP_COMPDATA : CMP_COMP;
      cmp_grant = GRANT_I;
      cmp_err = 1'b1;
    end else if (rd_err_reg[cmp_idx]) begin
      cmp_op = CMP_COMPDATA;
      cmp_grant = GRANT_I;
      cmp_err = 1'b1;
    end else begin
      cmp_op = cmp_plan[PLAN_CMP_OP];
      cmp_grant = (cmp_plan[PLAN_M_IF_DIRTY] && snp_dirty_reg[cmp_idx]) ? GRANT_M :
                  cmp_plan[PLAN_GRANT+:HN_GRANT_W];
      cmp_err = cmp_plan[PLAN_CMP_AFTER_B] && wr_err_reg[cmp_idx];
    end
  end

  assign cmp_expects_ack = cmp_plan[PLAN_ACK] && !cmp_err;

  // Retire

  assign retire_valid = pick_valid[CH_RETIRE];
  assign retire_oh = pick_grant[CH_RETIRE];
  assign retire_idx = encode(retire_oh);

  // Round-robin channels

  always @* begin
    pick_req[CH_AR] = rd_need_reg;
    pick_req[CH_AW] = wr_need_reg;
    pick_req[CH_CMP] = cmp_req;
    pick_req[CH_RETIRE] = retire_req;
    pick_take[CH_AR] = ar_ready;
    pick_take[CH_AW] = aw_ready;
    pick_take[CH_CMP] = cmp_ready;
    pick_take[CH_RETIRE] = 1'b1;
    for (c = 0; c < CHANNELS; c = c + 1) begin
      pick_grant[c] = pick_hold_reg[c] ? pick_held_reg[c] :
          rr_first(pick_req[c], pick_upper_reg[c]);
      pick_valid[c] = pick_hold_reg[c] || (|pick_req[c]);
      pick_upper_next[c] = pick_upper_reg[c];
      // Entries above the one taken go first next time
      if (pick_valid[c] && pick_take[c]) begin
        pick_upper_next[c] = below_any(pick_grant[c][N-2:0]);
      end
    end
  end

  // CompAck that no entry expects

  assign ack_bad   = ack_valid && !ack_need_reg[ack_idx];
  assign err_valid = err_valid_reg;
  assign err_rec   = err_rec_reg;

  // Registers

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg        <= {N{1'b0}};
      err_reg          <= {N{1'b0}};
      head_reg         <= {N{1'b0}};
      has_next_reg     <= {N{1'b0}};
      wait_reg         <= {N{1'b0}};
      flight_reg       <= {N{1'b0}};
      park_reg         <= {N{1'b0}};
      active_reg       <= {N{1'b0}};
      woken_reg        <= {N{1'b0}};
      woken_res_reg    <= {N{1'b0}};
      snp_pend_reg     <= {N{1'b0}};
      snp_dirty_reg    <= {N{1'b0}};
      rd_need_reg      <= {N{1'b0}};
      rd_out_reg       <= {N{1'b0}};
      rd_err_reg       <= {N{1'b0}};
      wr_need_reg      <= {N{1'b0}};
      wr_out_reg       <= {N{1'b0}};
      wr_err_reg       <= {N{1'b0}};
      cmp_sent_reg     <= {N{1'b0}};
      cmp_out_reg      <= {N{1'b0}};
      ack_need_reg     <= {N{1'b0}};
      alloc_ready_reg  <= 1'b1;
      alloc_idx_reg    <= {HN_TRK_W{1'b0}};
      free_count_reg   <= ALL_FREE;
      pick_hold_reg    <= {CHANNELS{1'b0}};
      for (c = 0; c < CHANNELS; c = c + 1) begin
        pick_upper_reg[c] <= {N{1'b1}};
        pick_held_reg[c]  <= {N{1'b0}};
      end
      err_valid_reg <= 1'b0;
      err_rec_reg   <= {HN_ERR_REC_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        plan_reg[i]     <= {HN_PLAN_W{1'b0}};
        why_reg[i]      <= OUT_PARK_FULL;
        park_bib_reg[i] <= {HN_BIB_W{1'b0}};
        next_idx_reg[i] <= {HN_TRK_W{1'b0}};
      end
    end else begin
      valid_reg        <= valid_next;
      err_reg          <= err_next;
      head_reg         <= head_next;
      has_next_reg     <= has_next_next;
      wait_reg         <= wait_next;
      flight_reg       <= flight_next;
      park_reg         <= park_next;
      active_reg       <= active_next;
      woken_reg        <= woken_next;
      woken_res_reg    <= woken_res_next;
      snp_pend_reg     <= snp_pend_next;
      snp_dirty_reg    <= snp_dirty_next;
      rd_need_reg      <= rd_need_next;
      rd_out_reg       <= rd_out_next;
      rd_err_reg       <= rd_err_next;
      wr_need_reg      <= wr_need_next;
      wr_out_reg       <= wr_out_next;
      wr_err_reg       <= wr_err_next;
      cmp_sent_reg     <= cmp_sent_next;
      cmp_out_reg      <= cmp_out_next;
      ack_need_reg     <= ack_need_next;
      alloc_ready_reg  <= alloc_ready_next;
      alloc_idx_reg    <= alloc_idx_next;
      free_count_reg   <= free_count_next;
      pick_hold_reg    <= pick_valid & ~pick_take;
      for (c = 0; c < CHANNELS; c = c + 1) begin
        pick_upper_reg[c] <= pick_upper_next[c];
        pick_held_reg[c]  <= pick_grant[c];
      end
      err_valid_reg <= ack_bad;
      err_rec_reg <= {
        ERR_ACK_UNEXPECTED,
        {HN_NODE_W{1'b0}},
        2'b00,
        ack_idx,
        {HN_LADDR_W{1'b0}}
      };
      for (i = 0; i < N; i = i + 1) begin
        if (s3_act_oh[i]) plan_reg[i] <= s3_plan;
        if (s3_park_oh[i]) begin
          why_reg[i]      <= s3_out;
          park_bib_reg[i] <= s3_bib_idx;
        end
        if (link_oh[i]) next_idx_reg[i] <= alloc_idx_reg;
      end
    end
  end

  // Request fields
  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (alloc_oh[i]) begin
        op_reg[i]    <= alloc_op;
        src_reg[i]   <= alloc_src;
        txn_reg[i]   <= alloc_txn;
        laddr_reg[i] <= alloc_laddr;
        cls_reg[i]   <= alloc_cls;
      end
    end
  end

  // Retire event for the tracker quota
  assign ret_valid = retire_valid;
  assign ret_idx = retire_idx;


endmodule
