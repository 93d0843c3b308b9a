// MSHR file: 32 miss entries with an address CAM, line buffers, quotas and
// the poison table. Entries are allocated, merged into and installed from the
// S3 bus, and ask in allocation order for their fill, either from memory or,
// when S3 found the line in a whole write-back buffer entry, as a copy of that
// entry. Once the line is complete the entry offers its install to the
// arbiter. The tag pipeline searches the CAM in S2 for merges and for the
// ways still reserved in a set.

module atc_mshr #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // Class quotas
    input wire [95:0] cfg_mshr_reserve,
    input wire [95:0] cfg_mshr_max,

    // Install lookup in S1
    input  wire [ 4:0] inst_lk_idx,
    output wire [38:0] inst_lk_laddr,
    output wire [ 3:0] inst_lk_way,
    output wire        inst_lk_bypass,

    // Lookup in S2
    input  wire [38:0] s2_lk_laddr,
    output reg         mshr_lk_hit,
    output reg  [ 4:0] mshr_lk_idx,
    output reg         mshr_lk_bypass,
    output reg  [15:0] mshr_lk_pend,
    output reg         mshr_free_valid,
    output reg  [ 4:0] mshr_free_idx,
    output wire [15:0] mshr_alloc_ok,

    // S3 bus
    input wire         s3_valid,
    input wire [  2:0] s3_op,
    input wire [  3:0] s3_cls,
    input wire [ 38:0] s3_laddr,
    // The top bit only matters for tracker indices
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  5:0] s3_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  2:0] s3_kind,
    input wire         s3_full,
    input wire [  3:0] s3_way,
    input wire [  4:0] s3_mshr,
    input wire         s3_copy,
    input wire [  3:0] s3_copy_idx,
    input wire [511:0] wdb_rd_data,
    input wire [ 63:0] wdb_rd_strb,

    // Install data in S3
    output wire [  1:0] s3_inst_resp,
    output wire         s3_inst_bypass,
    output wire         s3_inst_dirty,
    output wire [511:0] s3_inst_data,

    // Install offers
    output reg  [15:0] inst_req,
    output reg  [79:0] inst_req_idx,
    input  wire        inst_grant_valid,
    input  wire [ 4:0] inst_grant_idx,

    // Fill requests and beats
    output wire         fill_req_valid,
    input  wire         fill_req_ready,
    output wire [  4:0] fill_req_idx,
    output wire [ 38:0] fill_req_laddr,
    input  wire         fill_valid,
    input  wire [  4:0] fill_idx,
    input  wire         fill_beat,
    input  wire [255:0] fill_data,
    input  wire [  1:0] fill_resp,

    // Copies from the write-back buffer
    output wire         wbcp_req_valid,
    input  wire         wbcp_req_ready,
    output wire [  4:0] wbcp_req_mshr,
    output wire [  3:0] wbcp_req_wbb,
    input  wire         wbcp_valid,
    input  wire [  4:0] wbcp_mshr,
    input  wire [511:0] wbcp_data,

    // Completed lines and copies
    output wire [ 31:0] mshr_done,
    output reg  [ 63:0] mshr_status,
    input  wire [  4:0] copy_rd_idx,
    output wire [511:0] copy_rd_data,
    input  wire         copy_done_valid,
    input  wire [  4:0] copy_done_idx,

    output wire        fill_err_evt,
    output wire [38:0] fill_err_laddr,
    output wire        mshr_freed,
    output wire        mshr_idle,

    // Poison table
    input  wire        victim_uncorr_evt,
    input  wire [38:0] victim_uncorr_laddr,
    input  wire        wb_err_evt,
    input  wire [38:0] wb_err_laddr,
    input  wire [ 2:0] poison_idx,
    input  wire        poison_clear,
    output wire        poison_valid,
    output wire [38:0] poison_laddr,
    output wire [ 1:0] poison_lost
);

  // Only part of the shared constants is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam QUOTA_W = 6;
  localparam CNT_W = MSHR_W + 1;
  localparam NEED_W = QUOTA_W + CLS_W;
  localparam WAIT_W = RD_TRK_W + 1;

  // S3 events
  wire s3_alloc;
  wire s3_merge;
  wire s3_join;
  wire s3_install;
  wire s3_fetch;
  wire s3_buffer_copy;
  wire [MSHR_W-1:0] install_idx;

  assign s3_alloc = s3_valid & ((s3_kind == KIND_ALLOC) | ((s3_kind == KIND_BYPASS) & (s3_op == OP_READ)));
  assign s3_merge = s3_valid & (s3_kind == KIND_MERGE);
  assign s3_join = s3_alloc | s3_merge;
  assign s3_buffer_copy = s3_alloc & s3_copy;
  assign s3_fetch = s3_alloc & ~s3_copy;
  // Installs are known from the operation alone, which keeps retirement and
  // the quota check off the late S3 decision
  assign s3_install = s3_valid & (s3_op == OP_INSTALL);
  assign install_idx = s3_idx[MSHR_W-1:0];

  // Entries
  wire [           MSHRS-1:0] entry_valid;
  wire [           MSHRS-1:0] entry_cam;
  wire [   MSHRS*LADDR_W-1:0] entry_laddr;
  wire [     MSHRS*CLS_W-1:0] entry_cls;
  wire [     MSHRS*WAY_W-1:0] entry_way;
  wire [           MSHRS-1:0] entry_bypass;
  wire [     MSHRS*WBB_W-1:0] entry_buffer_idx;
  // Fill progress, install and waiter state are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           MSHRS-1:0] entry_from_buffer;
  wire [           MSHRS-1:0] entry_fill_requested;
  wire [MSHRS*FILL_BEATS-1:0] entry_beats;
  wire [           MSHRS-1:0] entry_installed;
  wire [    MSHRS*WAIT_W-1:0] entry_waiters;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           MSHRS-1:0] entry_complete;
  wire [         MSHRS*2-1:0] entry_status;
  wire [         MSHRS*2-1:0] entry_fill_status;
  wire [           MSHRS-1:0] entry_granted;
  wire [           MSHRS-1:0] entry_dirty;
  wire [    MSHRS*LINE_W-1:0] entry_line;
  wire [           MSHRS-1:0] entry_free;

  wire                        fill_req_fire;
  wire                        wbcp_req_fire;
  wire                        s3_poisoned;
  wire                        copy_poisoned;

  genvar m;
  generate
    for (m = 0; m < MSHRS; m = m + 1) begin : g_entry
      wire target;
      wire asked;
      assign target = (s3_mshr == m);
      assign asked = (fill_req_fire & (fill_req_idx == m)) | (wbcp_req_fire & (wbcp_req_mshr == m));

      atc_mshr_entry u_entry (
          .clk               (clk),
          .rst_n             (rst_n),
          .alloc_en          (s3_alloc & target),
          .alloc_laddr       (s3_laddr),
          .alloc_cls         (s3_cls),
          .alloc_way         (s3_way),
          .alloc_bypass      (s3_kind == KIND_BYPASS),
          .alloc_poison      (s3_poisoned),
          .alloc_copy        (s3_copy),
          .alloc_copy_idx    (s3_copy_idx),
          .poison_en         (s3_merge & target & s3_poisoned),
          .read_en           (s3_join & target & (s3_op == OP_READ)),
          .write_en          (s3_join & target & (s3_op == OP_WRITE)),
          .write_data        (wdb_rd_data),
          .write_strb        (wdb_rd_strb),
          .install_en        (s3_install & (install_idx == m)),
          .grant_en          (inst_grant_valid & (inst_grant_idx == m)),
          .fill_req_en       (asked),
          .fill_en           (fill_valid & (fill_idx == m)),
          .fill_beat         (fill_beat),
          .fill_data         (fill_data),
          .fill_resp         (fill_resp),
          .copy_en           (copy_done_valid & (copy_done_idx == m)),
          .buffer_fill_en    (wbcp_valid & (wbcp_mshr == m)),
          .buffer_fill_data  (wbcp_data),
          .buffer_fill_poison(copy_poisoned),
          .valid             (entry_valid[m]),
          .in_cam            (entry_cam[m]),
          .laddr             (entry_laddr[m*LADDR_W+:LADDR_W]),
          .cls               (entry_cls[m*CLS_W+:CLS_W]),
          .way               (entry_way[m*WAY_W+:WAY_W]),
          .bypass            (entry_bypass[m]),
          .from_buffer       (entry_from_buffer[m]),
          .buffer_idx        (entry_buffer_idx[m*WBB_W+:WBB_W]),
          .fill_requested    (entry_fill_requested[m]),
          .beats             (entry_beats[m*FILL_BEATS+:FILL_BEATS]),
          .complete          (entry_complete[m]),
          .status            (entry_status[m*2+:2]),
          .fill_status       (entry_fill_status[m*2+:2]),
          .granted           (entry_granted[m]),
          .installed         (entry_installed[m]),
          .waiters           (entry_waiters[m*WAIT_W+:WAIT_W]),
          .dirty             (entry_dirty[m]),
          .line              (entry_line[m*LINE_W+:LINE_W]),
          .free_now          (entry_free[m])
      );
    end
  endgenerate

  // CAM search
  // Hits compare the whole line address. Pending ways only need the set.
  always @* begin : cam_search
    integer i;
    mshr_lk_hit = 1'b0;
    mshr_lk_idx = {MSHR_W{1'b0}};
    mshr_lk_bypass = 1'b0;
    mshr_lk_pend = {WAYS{1'b0}};
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (entry_cam[i] && (entry_laddr[i*LADDR_W+:LADDR_W] == s2_lk_laddr)) begin
        mshr_lk_hit = 1'b1;
        mshr_lk_idx = mshr_lk_idx | i[MSHR_W-1:0];
        mshr_lk_bypass = mshr_lk_bypass | entry_bypass[i];
      end
      if (entry_cam[i] && !entry_bypass[i] &&
          (entry_laddr[i*LADDR_W+:SET_W] == s2_lk_laddr[SET_W-1:0])) begin
        mshr_lk_pend[entry_way[i*WAY_W+:WAY_W]] = 1'b1;
      end
    end
  end

  // Install lookup
  assign inst_lk_laddr = entry_laddr[inst_lk_idx*LADDR_W+:LADDR_W];
  assign inst_lk_way = entry_way[inst_lk_idx*WAY_W+:WAY_W];
  assign inst_lk_bypass = entry_bypass[inst_lk_idx];

  // Lowest free entry
  always @* begin : free_search
    integer i;
    mshr_free_valid = 1'b0;
    mshr_free_idx   = {MSHR_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (!entry_valid[i]) begin
        mshr_free_valid = 1'b1;
        mshr_free_idx   = i[MSHR_W-1:0];
      end
    end
  end

  // Class counts and quota check
  // We time the quota answer one cycle ahead so that S3 reads it from flops.
  // The reserve sum is taken over the count flops alone. The retirements of
  // this cycle (at most two, one by its install and one by its last copy)
  // and the late allocation of S3 only select among comparisons made in
  // parallel with it, so neither passes through the sum. Because the answer
  // is registered, a quota written by software reaches S3 one cycle later
  // than the register itself.
  reg  [CLASSES*CNT_W-1:0] class_cnt_reg;
  reg  [CLASSES*CNT_W-1:0] class_cnt_next;
  reg  [        CNT_W-1:0] free_cnt_reg;
  reg  [        CNT_W-1:0] free_cnt_next;
  reg  [      CLASSES-1:0] alloc_ok_reg;
  reg  [      CLASSES-1:0] alloc_ok_next;

  wire                     retire_install;
  wire                     retire_copy;
  wire [        CLS_W-1:0] retire_install_cls;
  wire [        CLS_W-1:0] retire_copy_cls;

  assign retire_install = s3_install & entry_free[install_idx];
  assign retire_copy = copy_done_valid & entry_free[copy_done_idx] &
      ~(s3_install & (install_idx == copy_done_idx));
  assign retire_install_cls = entry_cls[install_idx*CLS_W+:CLS_W];
  assign retire_copy_cls = entry_cls[copy_done_idx*CLS_W+:CLS_W];

  // Terms from the flops
  // Bit k of a class's under_reserve and under_max compares its count moved
  // by k - 2 (from two retirements down to one allocation up).
  localparam OFFSETS = 4;

  wire [         NEED_W-1:0] reserve_need;
  wire [        OFFSETS-1:0] margin_above;
  wire [CLASSES*OFFSETS-1:0] under_reserve;
  wire [CLASSES*OFFSETS-1:0] under_max;

  atc_quota_terms #(
      .QUOTA_W(QUOTA_W),
      .OFFSETS(OFFSETS),
      .BIAS   (2)
  ) u_quota_terms (
      .count        (class_cnt_reg),
      .cfg_reserve  (cfg_mshr_reserve),
      .cfg_max      (cfg_mshr_max),
      .free         (free_cnt_reg),
      .need_sum     (reserve_need),
      .need         (reserve_need),
      .margin_above (margin_above),
      .under_reserve(under_reserve),
      .under_max    (under_max)
  );

  // Retirements and the allocation
  // A retirement gives the pool one free entry, and takes one back into the
  // held part when its class is then below its reserve. Only the others
  // widen the margin.
  reg [CLASSES*2-1:0] retire_dec;
  reg [  CLASSES-1:0] alloc_hit;
  reg                 install_widens;
  reg                 copy_widens;
  reg [          1:0] widen;
  reg                 pool_ok_keep;
  reg                 pool_ok_plus;
  reg                 pool_ok_alloc;
  reg [  CLASSES-1:0] below_reserve;
  reg [  CLASSES-1:0] below_max;
  reg [  CLASSES-1:0] ok_keep;
  reg [  CLASSES-1:0] ok_alloc;

  always @* begin : quota_select
    integer c;
    reg ins;
    reg cpy;
    reg [1:0] keep_k;
    reg [1:0] plus_k;
    reg same_class;
    reg [OFFSETS-1:0] class_reserve;
    reg [OFFSETS-1:0] class_max;
    for (c = 0; c < CLASSES; c = c + 1) begin
      ins = retire_install && (retire_install_cls == c[CLS_W-1:0]);
      cpy = retire_copy && (retire_copy_cls == c[CLS_W-1:0]);
      retire_dec[c*2+:2] = {ins & cpy, ins ^ cpy};
      alloc_hit[c] = s3_alloc && (s3_cls == c[CLS_W-1:0]);
    end

    same_class = retire_install && (retire_install_cls == retire_copy_cls);
    install_widens = retire_install && !under_reserve[{retire_install_cls, 2'd1}];
    copy_widens = retire_copy && !(same_class ? under_reserve[{retire_copy_cls, 2'd0}] :
        under_reserve[{retire_copy_cls, 2'd1}]);
    widen = {1'b0, install_widens} + {1'b0, copy_widens};

    // Chosen by case rather than by an index of 2 - widen (at most 2), so
    // that no read of margin_above reaches past its end
    case (widen)
      2'd0: begin
        pool_ok_keep = margin_above[2];
        pool_ok_plus = margin_above[3];
      end
      2'd1: begin
        pool_ok_keep = margin_above[1];
        pool_ok_plus = margin_above[2];
      end
      default: begin
        pool_ok_keep = margin_above[0];
        pool_ok_plus = margin_above[1];
      end
    endcase

    for (c = 0; c < CLASSES; c = c + 1) begin
      keep_k = 2'd2 - retire_dec[c*2+:2];
      class_reserve = under_reserve[c*OFFSETS+:OFFSETS];
      class_max = under_max[c*OFFSETS+:OFFSETS];
      below_reserve[c] = class_reserve[keep_k];
      below_max[c] = class_max[keep_k];
    end
    pool_ok_alloc = below_reserve[s3_cls] ? pool_ok_keep : pool_ok_plus;

    for (c = 0; c < CLASSES; c = c + 1) begin
      plus_k = 2'd3 - retire_dec[c*2+:2];
      class_reserve = under_reserve[c*OFFSETS+:OFFSETS];
      class_max = under_max[c*OFFSETS+:OFFSETS];
      ok_keep[c] = below_max[c] && (below_reserve[c] || pool_ok_keep);
      if (s3_cls == c[CLS_W-1:0]) begin
        ok_alloc[c] = class_max[plus_k] && (class_reserve[plus_k] || pool_ok_alloc);
      end else begin
        ok_alloc[c] = below_max[c] && (below_reserve[c] || pool_ok_alloc);
      end
    end
    alloc_ok_next = s3_alloc ? ok_alloc : ok_keep;
  end

  // Count update
  always @* begin : count_update
    integer c;
    reg [CNT_W-1:0] count;
    for (c = 0; c < CLASSES; c = c + 1) begin
      count = class_cnt_reg[c*CNT_W+:CNT_W];
      case ({
        alloc_hit[c], retire_dec[c*2+:2]
      })
        3'b001:  class_cnt_next[c*CNT_W+:CNT_W] = count - 1'b1;
        3'b010:  class_cnt_next[c*CNT_W+:CNT_W] = count - {{(CNT_W - 2) {1'b0}}, 2'd2};
        3'b100:  class_cnt_next[c*CNT_W+:CNT_W] = count + 1'b1;
        3'b110:  class_cnt_next[c*CNT_W+:CNT_W] = count - 1'b1;
        default: class_cnt_next[c*CNT_W+:CNT_W] = count;
      endcase
    end
    free_cnt_next = free_cnt_reg + {{(CNT_W - 1) {1'b0}}, retire_install} +
        {{(CNT_W - 1) {1'b0}}, retire_copy} - {{(CNT_W - 1) {1'b0}}, s3_alloc};
  end

  // Every class holds nothing after reset, and the register rules keep each
  // maximum at 1 or more and the reserves at 31 or less, so all may allocate
  always @(posedge clk) begin
    if (!rst_n) begin
      class_cnt_reg <= {(CLASSES * CNT_W) {1'b0}};
      free_cnt_reg  <= MSHRS[CNT_W-1:0];
      alloc_ok_reg  <= {CLASSES{1'b1}};
    end else begin
      class_cnt_reg <= class_cnt_next;
      free_cnt_reg  <= free_cnt_next;
      alloc_ok_reg  <= alloc_ok_next;
    end
  end

  assign mshr_alloc_ok = alloc_ok_reg;

  // Fill requests and buffer copies, each in allocation order
  atc_mshr_queue u_fill_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (s3_fetch),
      .push_idx(s3_mshr),
      .pop     (fill_req_fire),
      .valid   (fill_req_valid),
      .head_idx(fill_req_idx)
  );

  assign fill_req_fire  = fill_req_valid & fill_req_ready;
  assign fill_req_laddr = entry_laddr[fill_req_idx*LADDR_W+:LADDR_W];

  atc_mshr_queue u_copy_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (s3_buffer_copy),
      .push_idx(s3_mshr),
      .pop     (wbcp_req_fire),
      .valid   (wbcp_req_valid),
      .head_idx(wbcp_req_mshr)
  );

  assign wbcp_req_fire  = wbcp_req_valid & wbcp_req_ready;
  assign wbcp_req_wbb   = entry_buffer_idx[wbcp_req_mshr*WBB_W+:WBB_W];

  // Install offers, lowest complete entry per class
  // Offers come straight from the granted flags, so an entry granted in
  // this cycle is already gone from the next cycle's offer.
  wire [MSHRS-1:0] offerable;

  assign offerable = entry_valid & entry_complete & ~entry_granted;

  always @* begin : offer_select
    integer c;
    integer i;
    inst_req = {CLASSES{1'b0}};
    inst_req_idx = {(CLASSES * MSHR_W) {1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      for (i = MSHRS - 1; i >= 0; i = i - 1) begin
        if (offerable[i] && (entry_cls[i*CLS_W+:CLS_W] == c[CLS_W-1:0])) begin
          inst_req[c] = 1'b1;
          inst_req_idx[c*MSHR_W+:MSHR_W] = i[MSHR_W-1:0];
        end
      end
    end
  end

  // Completed lines, copies and installs
  // Waiting reads are answered only once the install has passed S3, so a
  // requester that waits for its data always finds the line in the tags
  assign mshr_done = entry_valid & entry_installed;
  // Any failed fill answers SLVERR upstream, DECERR from memory included
  always @* begin : status_map
    integer entry;
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      mshr_status[entry*2+:2] = (entry_status[entry*2+:2] == RESP_OKAY) ? RESP_OKAY : RESP_SLVERR;
    end
  end
  assign copy_rd_data   = entry_line[copy_rd_idx*LINE_W+:LINE_W];

  assign s3_inst_resp   = mshr_status[install_idx*2+:2];
  assign s3_inst_bypass = entry_bypass[install_idx];
  assign s3_inst_dirty  = entry_dirty[install_idx];
  assign s3_inst_data   = entry_line[install_idx*LINE_W+:LINE_W];

  // Fill error report, one pulse for the first failing beat of an entry
  reg               fill_err_evt_reg;
  reg               fill_err_evt_next;
  reg [LADDR_W-1:0] fill_err_laddr_reg;
  reg [LADDR_W-1:0] fill_err_laddr_next;
  reg               mshr_freed_reg;
  reg               mshr_freed_next;

  always @* begin
    fill_err_evt_next   = fill_valid & fill_resp[1] & ~entry_fill_status[fill_idx*2+1];
    fill_err_laddr_next = fill_err_laddr_reg;
    if (fill_valid) begin
      fill_err_laddr_next = entry_laddr[fill_idx*LADDR_W+:LADDR_W];
    end
    mshr_freed_next = |entry_free;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_err_evt_reg <= 1'b0;
      mshr_freed_reg   <= 1'b0;
    end else begin
      fill_err_evt_reg <= fill_err_evt_next;
      mshr_freed_reg   <= mshr_freed_next;
    end
  end

  always @(posedge clk) begin
    fill_err_laddr_reg <= fill_err_laddr_next;
  end

  assign fill_err_evt = fill_err_evt_reg;
  assign fill_err_laddr = fill_err_laddr_reg;
  assign mshr_freed = mshr_freed_reg;
  assign mshr_idle = ~|entry_valid;

  // Poison table
  // A line enters when a dirty victim with an uncorrectable word is written
  // back or a write-back gets an error response, and both can arrive in one
  // cycle. The line is never in a way or an MSHR then, so a later read misses
  // and its MSHR is marked in S3, which makes the fill fail as a fill error
  // would. A completed full-line write and software clear entries.
  localparam POISON_ENTRIES = 8;
  localparam POISON_W = 3;

  reg  [        POISON_ENTRIES-1:0] poison_valid_reg;
  reg  [        POISON_ENTRIES-1:0] poison_valid_next;
  reg  [POISON_ENTRIES*LADDR_W-1:0] poison_laddr_reg;
  reg  [POISON_ENTRIES*LADDR_W-1:0] poison_laddr_next;
  reg  [                       1:0] poison_lost_reg;
  reg  [                       1:0] poison_lost_next;

  reg  [        POISON_ENTRIES-1:0] victim_match;
  reg  [        POISON_ENTRIES-1:0] wb_match;
  reg  [        POISON_ENTRIES-1:0] s3_match;
  reg  [        POISON_ENTRIES-1:0] copy_match;
  reg  [        POISON_ENTRIES-1:0] clear_hit;
  reg  [        POISON_ENTRIES-1:0] first_free;
  reg  [        POISON_ENTRIES-1:0] second_free;
  reg  [        POISON_ENTRIES-1:0] victim_slot;
  reg  [        POISON_ENTRIES-1:0] wb_slot;
  wire                              victim_new;
  wire                              wb_new;
  wire                              full_write_done;
  wire [               LADDR_W-1:0] copy_laddr;

  assign copy_laddr = entry_laddr[wbcp_mshr*LADDR_W+:LADDR_W];

  always @* begin : poison_match
    integer e;
    for (e = 0; e < POISON_ENTRIES; e = e + 1) begin
      victim_match[e] = poison_valid_reg[e] &&
          (poison_laddr_reg[e*LADDR_W+:LADDR_W] == victim_uncorr_laddr);
      wb_match[e] = poison_valid_reg[e] && (poison_laddr_reg[e*LADDR_W+:LADDR_W] == wb_err_laddr);
      s3_match[e] = poison_valid_reg[e] && (poison_laddr_reg[e*LADDR_W+:LADDR_W] == s3_laddr);
      copy_match[e] = poison_valid_reg[e] && (poison_laddr_reg[e*LADDR_W+:LADDR_W] == copy_laddr);
    end
  end

  // A line arriving in this cycle counts at once, so an allocation beside
  // its arrival is marked too
  assign s3_poisoned = (|s3_match) | (victim_uncorr_evt & (victim_uncorr_laddr == s3_laddr)) |
      (wb_err_evt & (wb_err_laddr == s3_laddr));

  // A copied line is checked again when it arrives. The victim's poison report
  // comes from the data array after S3, so an MSHR allocated right behind
  // the eviction can miss it at allocation.
  assign copy_poisoned = (|copy_match) | (victim_uncorr_evt & (victim_uncorr_laddr == copy_laddr)) |
      (wb_err_evt & (wb_err_laddr == copy_laddr));

  assign victim_new = victim_uncorr_evt & ~|victim_match;
  assign wb_new = wb_err_evt & ~|wb_match &
      ~(victim_uncorr_evt & (victim_uncorr_laddr == wb_err_laddr));

  // Full-line writes that leave good data behind: a hit, an install without
  // a fill, or a bypass to memory
  assign full_write_done = s3_valid & (s3_op == OP_WRITE) & s3_full &
      ((s3_kind == KIND_HIT) | (s3_kind == KIND_FULL_WRITE) | (s3_kind == KIND_BYPASS));

  // Two lowest free entries, taken from the table as it stood at the start of
  // the cycle
  always @* begin : poison_free
    integer e;
    reg found;
    first_free = {POISON_ENTRIES{1'b0}};
    second_free = {POISON_ENTRIES{1'b0}};
    found = 1'b0;
    for (e = 0; e < POISON_ENTRIES; e = e + 1) begin
      if (!poison_valid_reg[e]) begin
        if (!found) begin
          first_free[e] = 1'b1;
        end else if (second_free == {POISON_ENTRIES{1'b0}}) begin
          second_free[e] = 1'b1;
        end
        found = 1'b1;
      end
    end
  end

  always @* begin : poison_update
    integer e;
    victim_slot = victim_new ? first_free : {POISON_ENTRIES{1'b0}};
    wb_slot = wb_new ? (victim_new ? second_free : first_free) : {POISON_ENTRIES{1'b0}};
    poison_lost_next = {1'b0, victim_new & ~|first_free} +
        {1'b0, wb_new & ~|(victim_new ? second_free : first_free)};

    for (e = 0; e < POISON_ENTRIES; e = e + 1) begin
      clear_hit[e] = (poison_clear && (poison_idx == e[POISON_W-1:0])) ||
          (full_write_done && s3_match[e]);
    end

    // A line that is poisoned again in the cycle it is cleared stays listed
    poison_valid_next = (poison_valid_reg & ~clear_hit) | victim_slot | wb_slot |
        (victim_uncorr_evt ? victim_match : {POISON_ENTRIES{1'b0}}) |
        (wb_err_evt ? wb_match : {POISON_ENTRIES{1'b0}});

    poison_laddr_next = poison_laddr_reg;
    for (e = 0; e < POISON_ENTRIES; e = e + 1) begin
      if (victim_slot[e]) begin
        poison_laddr_next[e*LADDR_W+:LADDR_W] = victim_uncorr_laddr;
      end
      if (wb_slot[e]) begin
        poison_laddr_next[e*LADDR_W+:LADDR_W] = wb_err_laddr;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_valid_reg <= {POISON_ENTRIES{1'b0}};
      poison_lost_reg  <= 2'd0;
    end else begin
      poison_valid_reg <= poison_valid_next;
      poison_lost_reg  <= poison_lost_next;
    end
  end

  always @(posedge clk) begin
    poison_laddr_reg <= poison_laddr_next;
  end

  assign poison_valid = poison_valid_reg[poison_idx];
  assign poison_laddr = poison_laddr_reg[poison_idx*LADDR_W+:LADDR_W];
  assign poison_lost  = poison_lost_reg;

endmodule
