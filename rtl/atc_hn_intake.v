// Request intake: a two-entry holding buffer in arrival order in front of the
// tracker. A request taken while the buffer is empty is allocated in its own
// handshake cycle when a tracker entry is free, otherwise the oldest waiting
// request is allocated first, so requests never pass each other. The slice
// and opcode checks run at the handshake. At allocation the request's line
// goes into the data buffer slot of its tracker entry.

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
    input  wire [ 6:0] trk_free_count,

    // Request line into the data buffer
    output wire         dbuf_wr_en,
    output wire [  5:0] dbuf_wr_idx,
    output wire [511:0] dbuf_wr_data,
    output wire [ 63:0] dbuf_wr_strb,

    // Error log
    output wire        err_valid,
    output wire [55:0] err_rec,

    // Tracker quota
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [111:0] cfg_trk_reserve,
    input wire [111:0] cfg_trk_max,
    input wire         ret_valid,
    input wire [  5:0] ret_idx,
    /* verilator lint_on UNUSEDSIGNAL */

    // Request event for the counters
    output wire       ev_req_valid,
    output wire [2:0] ev_req_op
);

  `include "atc_hn_defs.vh"

  // Request fields kept per entry: op, src, txn, laddr, cls, err
  localparam FIELD_W = HN_REQ_OP_W + HN_NODE_W + HN_TXN_W + HN_LADDR_W + HN_CLS_W + 1;
  localparam ENTRY_W = FIELD_W + HN_LINE_W + HN_STRB_W;
  localparam [HN_REQ_OP_W-1:0] REQ_UNDEFINED = 3'd7;

  // Entries, 0 is the older
  reg  [             1:0] valid_reg;
  reg  [             1:0] valid_next;
  reg  [     ENTRY_W-1:0] entry_reg     [0:1];
  reg  [     ENTRY_W-1:0] entry_next    [0:1];
  reg                     ready_reg;
  reg                     ready_next;
  reg                     room_reg;
  reg                     room_next;

  // Request of this cycle, checked
  wire                    in_fire;
  wire                    wrong_slice;
  wire                    caching_op;
  wire                    bad_opcode;
  wire                    in_err;
  reg  [   HN_STRB_W-1:0] in_strb;
  wire [     ENTRY_W-1:0] in_entry;
  wire [  HN_LADDR_W-1:0] in_laddr;

  // Allocation
  wire                    take_old;
  wire                    take_in;
  wire                    alloc_fire;
  wire [     ENTRY_W-1:0] alloc_entry;
  reg                     keep_old;
  reg                     keep_young;
  reg                     push;
  reg                     leave_next;

  // Error record
  reg                     err_valid_reg;
  reg  [HN_ERR_REC_W-1:0] err_rec_reg;
  reg  [    HN_ERR_W-1:0] err_code;

  assign s_req_ready = ready_reg && rst_n;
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

  assign in_entry = {
    s_req_opcode, s_req_src, s_req_txn_id, in_laddr, s_req_cls, in_err, s_req_data, in_strb
  };

  // Allocation, oldest first
  assign take_old = valid_reg[0] && alloc_ready;
  assign take_in = in_fire && !valid_reg[0] && alloc_ready;
  assign alloc_valid = valid_reg[0] || in_fire;
  assign alloc_fire = take_old || take_in;
  assign alloc_entry = valid_reg[0] ? entry_reg[0] : in_entry;
  assign {alloc_op, alloc_src, alloc_txn, alloc_laddr, alloc_cls, alloc_err} =
      alloc_entry[ENTRY_W-1:HN_LINE_W+HN_STRB_W];

  assign dbuf_wr_en = alloc_fire;
  assign dbuf_wr_idx = alloc_idx;
  assign dbuf_wr_data = alloc_entry[HN_STRB_W+:HN_LINE_W];
  assign dbuf_wr_strb = alloc_entry[HN_STRB_W-1:0];

  // Next entries
  always @* begin
    keep_old = valid_reg[0] && !take_old;
    keep_young = valid_reg[1];
    push = in_fire && !take_in;
    valid_next[0] = keep_old || keep_young || push;
    valid_next[1] = (keep_old && keep_young) || ((keep_old || keep_young) && push);
    if (keep_old) begin
      entry_next[0] = entry_reg[0];
    end else if (keep_young) begin
      entry_next[0] = entry_reg[1];
    end else begin
      entry_next[0] = in_entry;
    end
    if (keep_old && keep_young) begin
      entry_next[1] = entry_reg[1];
    end else begin
      entry_next[1] = in_entry;
    end
  end

  // READY and room for the next cycle
  // A full buffer takes a request only when its oldest entry is sure to
  // leave next cycle. The tracker's free count can only grow apart from our
  // own allocation, so one entry left after this cycle's allocation is
  // enough. Room is given only while the buffer will be empty, because READY
  // then holds one cycle later whatever arrives meanwhile.
  always @* begin
    leave_next = valid_next[0] && (trk_free_count > {{HN_TRK_W{1'b0}}, alloc_fire});
    ready_next = init_done && (!valid_next[1] || leave_next);
    room_next  = init_done && !valid_next[0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 2'b00;
      ready_reg <= 1'b0;
      room_reg  <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      ready_reg <= ready_next;
      room_reg  <= room_next;
    end
  end

  always @(posedge clk) begin
    if (valid_next[0]) begin
      entry_reg[0] <= entry_next[0];
    end
    if (valid_next[1]) begin
      entry_reg[1] <= entry_next[1];
    end
  end

  assign s_req_room = {HN_CLASSES{room_reg && rst_n}};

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
  assign ev_req_valid = s_req_valid && s_req_ready;
  assign ev_req_op = s_req_opcode;


endmodule
