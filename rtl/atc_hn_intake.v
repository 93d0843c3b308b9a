// Request intake: the slice's two-entry holding buffer (atc_fe_hold) ordered by
// line address, in front of the tracker, with the slice's per-class quota
// (atc_fe_quota) over the 64 tracker entries. Each cycle the oldest waiting
// request whose class may take an entry enters the tracker, else the request
// of this cycle's handshake when its class may and no waiting request has its
// line, so an unloaded request enters in its handshake cycle. A waiting request
// passes an older one of another class unless both are for the same line.
// READY and the room bits are registered. The slice and opcode checks run at
// the handshake, and a refused request takes an entry of its class like any
// other. At entry the request's line goes into the data buffer slot of its
// tracker entry.

module atc_hn_intake (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] slice_id,
    input wire       init_done,

    // Requests
    input  wire         s_req_valid,
    output wire         s_req_ready,
    input  wire [  2:0] s_req_opcode,
    input  wire [  4:0] s_req_src,
    input  wire [  7:0] s_req_txn_id,
    // The byte offset of a line address is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 47:0] s_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  3:0] s_req_cls,
    input  wire [511:0] s_req_data,
    input  wire [ 63:0] s_req_strb,
    output wire [ 15:0] s_req_room,

    // Tracker allocation
    output wire        alloc_valid,
    input  wire        alloc_ready,
    input  wire [ 5:0] alloc_idx,
    output wire [ 2:0] alloc_op,
    output wire [ 4:0] alloc_src,
    output wire [ 7:0] alloc_txn,
    output wire [38:0] alloc_laddr,
    output wire [ 3:0] alloc_cls,
    output wire        alloc_err,
    // The quota keeps its own free count, equal to the tracker's
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 6:0] trk_free_count,
    /* verilator lint_on UNUSEDSIGNAL */

    // Request line into the data buffer
    output wire         dbuf_wr_en,
    output wire [  5:0] dbuf_wr_idx,
    output wire [511:0] dbuf_wr_data,
    output wire [ 63:0] dbuf_wr_strb,

    // Error log
    output wire        err_valid,
    output wire [55:0] err_rec,

    // Tracker quota
    input wire [111:0] cfg_trk_reserve,
    input wire [111:0] cfg_trk_max,
    input wire         ret_valid,
    input wire [  5:0] ret_idx,

    // Request event for the counters
    output wire       ev_req_valid,
    output wire [2:0] ev_req_op
);

  `include "atc_hn_defs.vh"

  // Fields held besides the class and the line: op, src, txn, err, line, strobes
  localparam HOLD_W = HN_REQ_OP_W + HN_NODE_W + HN_TXN_W + 1 + HN_LINE_W + HN_STRB_W;
  localparam [HN_REQ_OP_W-1:0] REQ_UNDEFINED = 3'd7;

  // Request of this cycle, checked
  wire                    accept_en;
  wire                    in_fire;
  wire                    wrong_slice;
  wire                    caching_op;
  wire                    bad_opcode;
  wire                    in_err;
  reg  [   HN_STRB_W-1:0] in_strb;
  wire [  HN_LADDR_W-1:0] in_laddr;

  // Quota answers. The tracker's free entry is part of the quota's answer,
  // and alloc_ready only confirms it.
  wire [  HN_CLASSES-1:0] quota_may_take;
  wire [  HN_CLASSES-1:0] quota_may_take_next;
  wire [  HN_CLASSES-1:0] may_take;

  // Request entering the tracker
  wire                    enter_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    hold_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  // Error record
  reg                     err_valid_reg;
  reg  [HN_ERR_REC_W-1:0] err_rec_reg;
  reg  [    HN_ERR_W-1:0] err_code;

  assign accept_en = init_done && rst_n;
  assign in_fire = s_req_valid && s_req_ready;
  assign in_laddr = s_req_addr[HN_ADDR_W-1:HN_SET_LSB];

  // Checks
  assign wrong_slice = s_req_addr[HN_SLICE_LSB+:HN_SLICE_W] != slice_id;
  assign caching_op = (s_req_opcode == REQ_READ_SHARED) || (s_req_opcode == REQ_READ_UNIQUE) ||
      (s_req_opcode == REQ_UPGRADE) || (s_req_opcode == REQ_WRITE_BACK) ||
      (s_req_opcode == REQ_EVICT);
  assign bad_opcode = (s_req_opcode == REQ_UNDEFINED) ||
      (caching_op && (s_req_src >= HN_CNODES[HN_NODE_W-1:0]));
  assign in_err = wrong_slice || bad_opcode;

  // Strobes the line is written with
  always @* begin
    case (s_req_opcode)
      REQ_WRITE_UNIQUE: in_strb = s_req_strb;
      REQ_WRITE_BACK: in_strb = {HN_STRB_W{1'b1}};
      default: in_strb = {HN_STRB_W{1'b0}};
    endcase
  end

  // Holding buffer, ordered by line
  assign may_take = quota_may_take & {HN_CLASSES{alloc_ready}};

  atc_fe_hold #(
      .DATA_W(HOLD_W),
      .ID_W  (HN_LADDR_W)
  ) u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept_en    (accept_en),
      .in_valid     (s_req_valid),
      .in_ready     (s_req_ready),
      .in_cls       (s_req_cls),
      .in_id        (in_laddr),
      .in_data      ({s_req_opcode, s_req_src, s_req_txn_id, in_err, s_req_data, in_strb}),
      .may_take     (may_take),
      .may_take_next(quota_may_take_next),
      .enter_valid  (enter_valid),
      .enter_cls    (alloc_cls),
      .enter_id     (alloc_laddr),
      .enter_data   ({alloc_op, alloc_src, alloc_txn, alloc_err, dbuf_wr_data, dbuf_wr_strb}),
      .room         (s_req_room),
      .empty        (hold_empty)
  );

  // Tracker quota: an entry is held from its entry until its retire
  atc_fe_quota #(
      .ENTRIES(HN_TRK),
      .ENTRY_W(HN_TRK_W),
      .QUOTA_W(HN_TRK_Q_W)
  ) u_quota (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_reserve  (cfg_trk_reserve),
      .cfg_max      (cfg_trk_max),
      .alloc_valid  (enter_valid),
      .alloc_cls    (alloc_cls),
      .alloc_idx    (alloc_idx),
      .release_valid(ret_valid),
      .release_idx  (ret_idx),
      .may_take     (quota_may_take),
      .may_take_next(quota_may_take_next)
  );

  assign alloc_valid = enter_valid;
  assign dbuf_wr_en  = enter_valid;
  assign dbuf_wr_idx = alloc_idx;

  // Error log, one cycle after the handshake
  always @* begin
    err_code = ERR_NONE;
    if (wrong_slice) begin
      err_code = ERR_WRONG_SLICE;
    end else if (bad_opcode) begin
      err_code = ERR_BAD_OPCODE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= in_fire && in_err;
    end
  end

  always @(posedge clk) begin
    if (in_fire) begin
      err_rec_reg <= {err_code, s_req_src, s_req_txn_id, in_laddr};
    end
  end

  assign err_valid = err_valid_reg;
  assign err_rec   = err_rec_reg;

  // Request event
  assign ev_req_valid = in_fire;
  assign ev_req_op = s_req_opcode;

endmodule
