// Request front end: accepts AR, AW and W, keeps the read and write trackers
// with their per-ID order and class quotas, and issues one operation a cycle
// into S1. Each address channel passes a two-entry holding buffer, which a
// request whose class has room crosses in its handshake cycle, so an unloaded
// read accepted at one edge is issued at the next. Bursts and slice
// mismatches get a tracker entry for ordering but only ever reach the
// responses unit.

module atc_frontend #(
    // Kept for a uniform parameter list, the front end works on whole line addresses
    /* verilator lint_off UNUSEDPARAM */
    parameter SET_W = 10
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] slice_id,
    input wire       accept_en,

    // Tracker quotas
    input wire [111:0] cfg_rd_reserve,
    input wire [111:0] cfg_rd_max,
    input wire [ 95:0] cfg_wr_reserve,
    input wire [ 95:0] cfg_wr_max,

    // Upstream read address
    input  wire        s_axi_arvalid,
    output wire        s_axi_arready,
    output wire [15:0] s_axi_arroom,
    input  wire [ 7:0] s_axi_arid,
    // The line offset is ignored, requests are whole lines
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [47:0] s_axi_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 7:0] s_axi_arlen,
    input  wire [ 3:0] s_axi_aruser,

    // Upstream write address
    input  wire        s_axi_awvalid,
    output wire        s_axi_awready,
    output wire [15:0] s_axi_awroom,
    input  wire [ 7:0] s_axi_awid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [47:0] s_axi_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 7:0] s_axi_awlen,
    input  wire [ 3:0] s_axi_awuser,

    // Upstream write data, beats are counted from AWLEN
    input  wire         s_axi_wvalid,
    output wire         s_axi_wready,
    input  wire [511:0] s_axi_wdata,
    input  wire [ 63:0] s_axi_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // Maintenance and init rows
    input  wire        maint_req_valid,
    output wire        maint_req_ready,
    input  wire [ 2:0] maint_req_op,
    input  wire [38:0] maint_req_laddr,
    input  wire [ 5:0] maint_req_idx,

    // Installs
    input  wire [15:0] inst_req,
    input  wire [79:0] inst_req_idx,
    output wire        inst_grant_valid,
    output wire [ 4:0] inst_grant_idx,

    // Data write queue
    input wire [1:0] dwq_credit_ret,
    input wire       dwq_drain_req,

    // Replay queue
    input  wire [15:0] rpq_offer,
    input  wire [47:0] rpq_offer_slot,
    input  wire [15:0] rpq_offer_write,
    input  wire [47:0] rpq_entry_idx,
    input  wire [15:0] rpq_release,
    output wire        rpq_grant_valid,
    output wire [ 2:0] rpq_grant_slot,

    // Issue into S1
    output reg        iss_valid,
    output reg [ 2:0] iss_op,
    output reg [ 3:0] iss_cls,
    output reg [38:0] iss_laddr,
    output reg [ 5:0] iss_idx,
    output reg        iss_full,
    output reg        iss_replay,
    output reg [ 2:0] iss_rpq_idx,

    // Write data buffer read, data one cycle after the address
    input  wire         wdb_rd_en,
    input  wire [  4:0] wdb_rd_idx,
    output wire [511:0] wdb_rd_data,
    output wire [ 63:0] wdb_rd_strb,

    // S3 bus
    input wire       s3_valid,
    input wire [2:0] s3_op,
    input wire [3:0] s3_cls,
    input wire [5:0] s3_idx,
    input wire [2:0] s3_kind,
    input wire       s3_park,

    // Accepted requests, one cycle after the handshake
    output reg       rd_alloc_valid,
    output reg [5:0] rd_alloc_idx,
    output reg [7:0] rd_alloc_id,
    output reg [1:0] rd_alloc_err,
    output reg [7:0] rd_alloc_len,
    output reg       wr_alloc_valid,
    output reg [4:0] wr_alloc_idx,
    output reg [7:0] wr_alloc_id,
    output reg [1:0] wr_alloc_err,
    output reg       wr_err_done_valid,
    output reg [4:0] wr_err_done_idx,

    // Per-ID order
    output wire [63:0] rd_head,
    output wire [31:0] wr_head,
    input  wire        rd_sent_valid,
    input  wire [ 5:0] rd_sent_idx,
    input  wire        wr_sent_valid,
    input  wire [ 4:0] wr_sent_idx,

    output wire front_idle
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEN_W = 8;
  localparam HOLD_ENTRIES = 2;
  // Every write tracker and holding buffer entry may wait for its W beats
  localparam WQ_DEPTH = WR_TRK + HOLD_ENTRIES;
  localparam WQ_PTR_W = WR_TRK_W + 1;
  localparam WQ_CNT_W = WR_TRK_W + 1;
  localparam [WQ_PTR_W-1:0] WQ_LAST = WQ_DEPTH - 1;
  localparam RD_HOLD_W = LADDR_W + 2 + LEN_W;
  localparam WR_HOLD_W = WQ_PTR_W + LADDR_W + 2;

  integer                   i;

  // Acceptance
  reg     [            1:0] ar_err;
  reg     [            1:0] aw_err;
  wire                      aw_fire;
  wire    [    CLASSES-1:0] rd_may_take;
  wire    [    CLASSES-1:0] rd_may_take_next;
  wire    [    CLASSES-1:0] wr_may_take;
  wire    [    CLASSES-1:0] wr_may_take_next;
  wire                      ar_hold_empty;
  wire                      aw_hold_empty;

  // Requests entering a tracker
  wire                      rd_enter_valid;
  wire    [      CLS_W-1:0] rd_enter_cls;
  wire    [     S_ID_W-1:0] rd_enter_id;
  wire    [    LADDR_W-1:0] rd_enter_laddr;
  wire    [            1:0] rd_enter_err;
  wire    [      LEN_W-1:0] rd_enter_len;
  wire                      wr_enter_valid;
  wire    [      CLS_W-1:0] wr_enter_cls;
  wire    [     S_ID_W-1:0] wr_enter_id;
  wire    [   WQ_PTR_W-1:0] wr_enter_slot;
  wire    [    LADDR_W-1:0] wr_enter_laddr;
  wire    [            1:0] wr_enter_err;
  wire    [   RD_TRK_W-1:0] rd_free_idx;
  wire    [   WR_TRK_W-1:0] wr_free_idx;

  // Read only by the bound checker, the quota keeps a free entry for a class
  // that may enter
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      rd_free_valid;
  wire                      wr_free_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [     RD_TRK-1:0] rd_valid;
  wire    [     WR_TRK-1:0] wr_valid;
  wire    [     WR_TRK-1:0] wr_ordered;
  wire                      wr_pass;
  reg     [     WR_TRK-1:0] wr_same_line;

  // Read order has no S3 pass condition
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [     RD_TRK-1:0] rd_ordered;
  /* verilator lint_on UNUSEDSIGNAL */

  // Entry payload, written at the handshake
  reg     [    LADDR_W-1:0] rd_laddr_reg     [  0:RD_TRK-1];
  reg     [    LADDR_W-1:0] wr_laddr_reg     [  0:WR_TRK-1];
  reg     [     WR_TRK-1:0] wr_full_reg;
  reg     [     WR_TRK-1:0] wr_data_reg;
  reg     [     WR_TRK-1:0] wr_data_next;
  wire    [     WR_TRK-1:0] wr_ready;

  // Writes waiting for W beats, in AW handshake order
  reg     [   WR_TRK_W-1:0] wq_idx_reg       [0:WQ_DEPTH-1];
  reg     [   WQ_DEPTH-1:0] wq_err_reg;
  reg     [   WQ_DEPTH-1:0] wq_entered_reg;
  reg     [   WQ_DEPTH-1:0] wq_entered_next;
  reg     [      LEN_W-1:0] wq_len_reg       [0:WQ_DEPTH-1];
  reg     [   WQ_PTR_W-1:0] wq_rd_ptr_reg;
  reg     [   WQ_PTR_W-1:0] wq_rd_ptr_next;
  reg     [   WQ_PTR_W-1:0] wq_wr_ptr_reg;
  reg     [   WQ_PTR_W-1:0] wq_wr_ptr_next;
  reg     [   WQ_CNT_W-1:0] wq_count_reg;
  reg     [   WQ_CNT_W-1:0] wq_count_next;
  reg     [      LEN_W-1:0] beat_count_reg;
  reg     [      LEN_W-1:0] beat_count_next;
  reg     [   WR_TRK_W-1:0] wq_head_idx;
  reg                       wq_head_err;
  reg     [      LEN_W-1:0] wq_head_len;
  reg                       wq_head_entered;
  wire                      wq_head_last;
  wire                      w_fire;
  wire                      w_store;
  wire                      wq_pop;

  // Arbiter
  wire                      grant_valid;
  wire    [       OP_W-1:0] grant_op;
  wire    [      CLS_W-1:0] grant_cls;
  wire    [      IDX_W-1:0] grant_idx;
  wire                      grant_replay;
  wire    [      RPQ_W-1:0] grant_rpq_idx;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  DWQ_CNT_W-1:0] dwq_credits;
  wire    [    CLASSES-1:0] ret_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [    LADDR_W-1:0] grant_laddr;
  wire    [LINE_CODE_W-1:0] wdb_rd_word;

  // Response classification
  always @* begin
    if (s_axi_arlen != {LEN_W{1'b0}}) begin
      ar_err = RESP_SLVERR;
    end else if (s_axi_araddr[SLICE_LSB+:SLICE_W] != slice_id) begin
      ar_err = RESP_DECERR;
    end else begin
      ar_err = RESP_OKAY;
    end
    if (s_axi_awlen != {LEN_W{1'b0}}) begin
      aw_err = RESP_SLVERR;
    end else if (s_axi_awaddr[SLICE_LSB+:SLICE_W] != slice_id) begin
      aw_err = RESP_DECERR;
    end else begin
      aw_err = RESP_OKAY;
    end
  end

  // Holding buffers
  assign aw_fire = s_axi_awvalid && s_axi_awready;

  atc_fe_hold #(
      .DATA_W(RD_HOLD_W)
  ) u_ar_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept_en    (accept_en),
      .in_valid     (s_axi_arvalid),
      .in_ready     (s_axi_arready),
      .in_cls       (s_axi_aruser),
      .in_id        (s_axi_arid),
      .in_data      ({s_axi_araddr[ADDR_W-1:SET_LSB], ar_err, s_axi_arlen}),
      .may_take     (rd_may_take),
      .may_take_next(rd_may_take_next),
      .enter_valid  (rd_enter_valid),
      .enter_cls    (rd_enter_cls),
      .enter_id     (rd_enter_id),
      .enter_data   ({rd_enter_laddr, rd_enter_err, rd_enter_len}),
      .room         (s_axi_arroom),
      .empty        (ar_hold_empty)
  );

  atc_fe_hold #(
      .DATA_W(WR_HOLD_W)
  ) u_aw_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept_en    (accept_en),
      .in_valid     (s_axi_awvalid),
      .in_ready     (s_axi_awready),
      .in_cls       (s_axi_awuser),
      .in_id        (s_axi_awid),
      .in_data      ({wq_wr_ptr_reg, s_axi_awaddr[ADDR_W-1:SET_LSB], aw_err}),
      .may_take     (wr_may_take),
      .may_take_next(wr_may_take_next),
      .enter_valid  (wr_enter_valid),
      .enter_cls    (wr_enter_cls),
      .enter_id     (wr_enter_id),
      .enter_data   ({wr_enter_slot, wr_enter_laddr, wr_enter_err}),
      .room         (s_axi_awroom),
      .empty        (aw_hold_empty)
  );

  // Class quotas
  atc_fe_quota #(
      .ENTRIES(RD_TRK),
      .ENTRY_W(RD_TRK_W),
      .QUOTA_W(RD_QUOTA_W)
  ) u_rd_quota (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_reserve  (cfg_rd_reserve),
      .cfg_max      (cfg_rd_max),
      .alloc_valid  (rd_enter_valid),
      .alloc_cls    (rd_enter_cls),
      .alloc_idx    (rd_free_idx),
      .release_valid(rd_sent_valid),
      .release_idx  (rd_sent_idx),
      .may_take     (rd_may_take),
      .may_take_next(rd_may_take_next)
  );

  atc_fe_quota #(
      .ENTRIES(WR_TRK),
      .ENTRY_W(WR_TRK_W),
      .QUOTA_W(WR_QUOTA_W)
  ) u_wr_quota (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_reserve  (cfg_wr_reserve),
      .cfg_max      (cfg_wr_max),
      .alloc_valid  (wr_enter_valid),
      .alloc_cls    (wr_enter_cls),
      .alloc_idx    (wr_free_idx),
      .release_valid(wr_sent_valid),
      .release_idx  (wr_sent_idx),
      .may_take     (wr_may_take),
      .may_take_next(wr_may_take_next)
  );

  // Read tracker
  atc_fe_order #(
      .ENTRIES(RD_TRK),
      .ENTRY_W(RD_TRK_W),
      .ID_W   (S_ID_W)
  ) u_rd_order (
      .clk            (clk),
      .rst_n          (rst_n),
      .free_valid     (rd_free_valid),
      .free_idx       (rd_free_idx),
      .alloc_valid    (rd_enter_valid),
      .alloc_id       (rd_enter_id),
      .alloc_bypass   (1'b0),
      .alloc_same_line({RD_TRK{1'b1}}),
      .sent_valid     (rd_sent_valid),
      .sent_idx       (rd_sent_idx),
      .pass_valid     (1'b0),
      .pass_idx       ({RD_TRK_W{1'b0}}),
      .valid          (rd_valid),
      .head           (rd_head),
      .ordered        (rd_ordered)
  );

  // Write tracker. Error writes never reach S3 and stay out of the pass order.
  always @* begin
    for (i = 0; i < WR_TRK; i = i + 1) begin
      wr_same_line[i] = wr_laddr_reg[i] == wr_enter_laddr;
    end
  end
  assign wr_pass = s3_valid && (s3_op == OP_WRITE) && (s3_kind != KIND_RETURN);

  atc_fe_order #(
      .ENTRIES   (WR_TRK),
      .ENTRY_W   (WR_TRK_W),
      .ID_W      (S_ID_W),
      .PASS_ORDER(1)
  ) u_wr_order (
      .clk            (clk),
      .rst_n          (rst_n),
      .free_valid     (wr_free_valid),
      .free_idx       (wr_free_idx),
      .alloc_valid    (wr_enter_valid),
      .alloc_id       (wr_enter_id),
      .alloc_bypass   (wr_enter_err != RESP_OKAY),
      .alloc_same_line(wr_same_line),
      .sent_valid     (wr_sent_valid),
      .sent_idx       (wr_sent_idx),
      .pass_valid     (wr_pass),
      .pass_idx       (s3_idx[WR_TRK_W-1:0]),
      .valid          (wr_valid),
      .head           (wr_head),
      .ordered        (wr_ordered)
  );

  // Line addresses
  always @(posedge clk) begin
    if (rd_enter_valid) begin
      rd_laddr_reg[rd_free_idx] <= rd_enter_laddr;
    end
    if (wr_enter_valid) begin
      wr_laddr_reg[wr_free_idx] <= wr_enter_laddr;
    end
  end

  // Allocation reports
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_alloc_valid <= 1'b0;
      wr_alloc_valid <= 1'b0;
    end else begin
      rd_alloc_valid <= rd_enter_valid;
      wr_alloc_valid <= wr_enter_valid;
    end
  end

  always @(posedge clk) begin
    if (rd_enter_valid) begin
      rd_alloc_idx <= rd_free_idx;
      rd_alloc_id  <= rd_enter_id;
      rd_alloc_err <= rd_enter_err;
      rd_alloc_len <= rd_enter_len;
    end
    if (wr_enter_valid) begin
      wr_alloc_idx <= wr_free_idx;
      wr_alloc_id  <= wr_enter_id;
      wr_alloc_err <= wr_enter_err;
    end
  end

  // W beat queue
  // The depth is not a power of two, so the head is read through a mux that
  // covers exactly the entries that exist.
  always @* begin
    wq_head_idx     = {WR_TRK_W{1'b0}};
    wq_head_err     = 1'b0;
    wq_head_len     = {LEN_W{1'b0}};
    wq_head_entered = 1'b0;
    for (i = 0; i < WQ_DEPTH; i = i + 1) begin
      if (wq_rd_ptr_reg == i[WQ_PTR_W-1:0]) begin
        wq_head_idx     = wq_idx_reg[i];
        wq_head_err     = wq_err_reg[i];
        wq_head_len     = wq_len_reg[i];
        wq_head_entered = wq_entered_reg[i];
      end
    end
  end

  assign wq_head_last = !wq_head_err || (beat_count_reg == wq_head_len);
  // W beats of writes already accepted are taken while new requests are
  // refused, so a quiesced slice can drain. A write still in the holding
  // buffer has no data buffer line yet and holds back its own and later beats.
  assign s_axi_wready = rst_n && (wq_count_reg != {WQ_CNT_W{1'b0}}) && wq_head_entered;
  assign w_fire       = s_axi_wvalid && s_axi_wready;
  assign w_store      = w_fire && !wq_head_err;
  assign wq_pop       = w_fire && wq_head_last;

  always @* begin
    wq_wr_ptr_next = wq_wr_ptr_reg;
    if (aw_fire) begin
      wq_wr_ptr_next = (wq_wr_ptr_reg == WQ_LAST) ? {WQ_PTR_W{1'b0}} : wq_wr_ptr_reg + 1'b1;
    end
    wq_rd_ptr_next = wq_rd_ptr_reg;
    if (wq_pop) begin
      wq_rd_ptr_next = (wq_rd_ptr_reg == WQ_LAST) ? {WQ_PTR_W{1'b0}} : wq_rd_ptr_reg + 1'b1;
    end
    wq_count_next = wq_count_reg + {{(WQ_CNT_W - 1) {1'b0}}, aw_fire} -
        {{(WQ_CNT_W - 1) {1'b0}}, wq_pop};
    wq_entered_next = wq_entered_reg;
    if (aw_fire) begin
      wq_entered_next[wq_wr_ptr_reg] = 1'b0;
    end
    if (wr_enter_valid) begin
      wq_entered_next[wr_enter_slot] = 1'b1;
    end
    if (wq_pop) begin
      beat_count_next = {LEN_W{1'b0}};
    end else if (w_fire) begin
      beat_count_next = beat_count_reg + 1'b1;
    end else begin
      beat_count_next = beat_count_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_rd_ptr_reg     <= {WQ_PTR_W{1'b0}};
      wq_wr_ptr_reg     <= {WQ_PTR_W{1'b0}};
      wq_count_reg      <= {WQ_CNT_W{1'b0}};
      wq_entered_reg    <= {WQ_DEPTH{1'b0}};
      beat_count_reg    <= {LEN_W{1'b0}};
      wr_err_done_valid <= 1'b0;
    end else begin
      wq_rd_ptr_reg     <= wq_rd_ptr_next;
      wq_wr_ptr_reg     <= wq_wr_ptr_next;
      wq_count_reg      <= wq_count_next;
      wq_entered_reg    <= wq_entered_next;
      beat_count_reg    <= beat_count_next;
      wr_err_done_valid <= wq_pop && wq_head_err;
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      wq_err_reg[wq_wr_ptr_reg] <= aw_err != RESP_OKAY;
      wq_len_reg[wq_wr_ptr_reg] <= s_axi_awlen;
    end
    if (wr_enter_valid) begin
      wq_idx_reg[wr_enter_slot] <= wr_free_idx;
    end
    if (wq_pop) begin
      wr_err_done_idx <= wq_head_idx;
    end
  end

  // Write data present
  always @* begin
    for (i = 0; i < WR_TRK; i = i + 1) begin
      wr_data_next[i] = wr_data_reg[i];
      if (wr_enter_valid && (wr_free_idx == i[WR_TRK_W-1:0])) begin
        wr_data_next[i] = 1'b0;
      end
      if (w_store && (wq_head_idx == i[WR_TRK_W-1:0])) begin
        wr_data_next[i] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_data_reg <= {WR_TRK{1'b0}};
    end else begin
      wr_data_reg <= wr_data_next;
    end
  end

  always @(posedge clk) begin
    if (w_store) begin
      wr_full_reg[wq_head_idx] <= &s_axi_wstrb;
    end
  end

  assign wr_ready = wr_valid & wr_data_reg & wr_ordered;

  // Write data buffer, strobes above the data
  atc_ram_1r1w #(
      .DEPTH (WR_TRK),
      .WIDTH (LINE_CODE_W),
      .ADDR_W(WR_TRK_W)
  ) u_wdb (
      .clk    (clk),
      .rd_en  (wdb_rd_en),
      .rd_addr(wdb_rd_idx),
      .rd_data(wdb_rd_word),
      .wr_en  (w_store),
      .wr_addr(wq_head_idx),
      .wr_data({s_axi_wstrb, s_axi_wdata})
  );

  assign wdb_rd_data = wdb_rd_word[LINE_W-1:0];
  assign wdb_rd_strb = wdb_rd_word[LINE_W+:LINE_BYTES];

  // Arbiter
  atc_fe_arb u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_push_valid   (rd_enter_valid && (rd_enter_err == RESP_OKAY)),
      .rd_push_cls     (rd_enter_cls),
      .rd_push_idx     (rd_free_idx),
      .wr_push_valid   (wr_enter_valid && (wr_enter_err == RESP_OKAY)),
      .wr_push_cls     (wr_enter_cls),
      .wr_push_idx     (wr_free_idx),
      .wr_ready        (wr_ready),
      .inst_req        (inst_req),
      .inst_req_idx    (inst_req_idx),
      .inst_grant_valid(inst_grant_valid),
      .inst_grant_idx  (inst_grant_idx),
      .maint_req_valid (maint_req_valid),
      .maint_req_ready (maint_req_ready),
      .maint_req_op    (maint_req_op),
      .maint_req_idx   (maint_req_idx),
      .dwq_credit_ret  (dwq_credit_ret),
      .dwq_drain_req   (dwq_drain_req),
      .rpq_offer       (rpq_offer),
      .rpq_offer_slot  (rpq_offer_slot),
      .rpq_offer_write (rpq_offer_write),
      .rpq_entry_idx   (rpq_entry_idx),
      .rpq_release     (rpq_release),
      .rpq_grant_valid (rpq_grant_valid),
      .rpq_grant_slot  (rpq_grant_slot),
      .s3_valid        (s3_valid),
      .s3_op           (s3_op),
      .s3_cls          (s3_cls),
      .s3_idx          (s3_idx),
      .s3_kind         (s3_kind),
      .s3_park         (s3_park),
      .grant_valid     (grant_valid),
      .grant_op        (grant_op),
      .grant_cls       (grant_cls),
      .grant_idx       (grant_idx),
      .grant_replay    (grant_replay),
      .grant_rpq_idx   (grant_rpq_idx),
      .dwq_credits     (dwq_credits),
      .ret_full        (ret_full)
  );

  // Issue register
  always @* begin
    case (grant_op)
      OP_READ: grant_laddr = rd_laddr_reg[grant_idx];
      OP_WRITE: grant_laddr = wr_laddr_reg[grant_idx[WR_TRK_W-1:0]];
      OP_INSTALL: grant_laddr = {LADDR_W{1'b0}};
      default: grant_laddr = maint_req_laddr;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      iss_valid <= 1'b0;
      iss_op    <= OP_READ;
      iss_cls   <= {CLS_W{1'b0}};
      iss_idx   <= {IDX_W{1'b0}};
      iss_full  <= 1'b0;
      iss_replay <= 1'b0;
      iss_rpq_idx <= {RPQ_W{1'b0}};
    end else begin
      iss_valid <= grant_valid;
      iss_op    <= grant_op;
      iss_cls   <= grant_cls;
      iss_idx   <= grant_idx;
      iss_full  <= (grant_op == OP_WRITE) && wr_full_reg[grant_idx[WR_TRK_W-1:0]];
      iss_replay <= grant_replay;
      iss_rpq_idx <= grant_rpq_idx;
    end
  end

  always @(posedge clk) begin
    if (grant_valid) begin
      iss_laddr <= grant_laddr;
    end
  end

  assign front_idle = !(|rd_valid) && !(|wr_valid) && (wq_count_reg == {WQ_CNT_W{1'b0}}) &&
      ar_hold_empty && aw_hold_empty;

endmodule
