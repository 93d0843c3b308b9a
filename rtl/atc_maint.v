// Maintenance engine. A command from the register file is walked through the
// tag pipeline as one OP_MAINT lookup per line, issued back to back whenever
// the arbiter grants the maintenance port, and the init and state sweeps of
// the register file keep priority on that port. A lookup that returns is
// parked and sent again after the next install or write-back buffer release.
// The command is done once its last lookup has completed and every buffer
// entry valid at that moment has received its B.

module atc_maint #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // Command from the register file
    input  wire        maint_start,
    input  wire [ 1:0] maint_op,
    input  wire        maint_range,
    input  wire [ 3:0] maint_way,
    /* verilator lint_off UNUSEDSIGNAL */
    // Set bits above SET_W are ignored
    input  wire [15:0] maint_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [38:0] maint_laddr,
    input  wire [31:0] maint_count,
    output wire        maint_busy,
    output wire        maint_done,

    // Init and state sweep rows from the register file
    input  wire        sweep_req_valid,
    output wire        sweep_req_ready,
    input  wire [ 2:0] sweep_req_op,
    input  wire [38:0] sweep_req_laddr,

    // Requests into the arbiter
    output wire        maint_req_valid,
    input  wire        maint_req_ready,
    output wire [ 2:0] maint_req_op,
    output wire [38:0] maint_req_laddr,
    output wire [ 5:0] maint_req_idx,

    // S3 bus
    input wire        s3_valid,
    input wire [ 2:0] s3_op,
    input wire [38:0] s3_laddr,
    input wire [ 2:0] s3_kind,

    // Write-back buffer entries and their B
    input wire [15:0] wbb_unacked,
    input wire        wb_done_valid,
    input wire [ 3:0] wb_done_idx
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // At most four lookups are in flight or parked. A lookup granted in cycle
  // A reaches S3 in cycle A + 3, so four keep one lookup a cycle going.
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam COUNT_W = 3;
  localparam REMAIN_W = 32;

  // Lookup index of OP_MAINT. A set/way lookup carries its operation in
  // [5:4] and the way in [3:0]. A range lookup has zero in [5:4], which no
  // operation uses, and its operation in [1:0].
  localparam MAINT_OP_W = 2;

  // Command
  reg                       busy_reg;
  reg                       busy_next;
  reg                       drain_reg;
  reg                       drain_next;
  reg     [ MAINT_OP_W-1:0] op_reg;
  reg     [ MAINT_OP_W-1:0] op_next;
  reg                       range_reg;
  reg                       range_next;
  reg     [      WAY_W-1:0] way_reg;
  reg     [      WAY_W-1:0] way_next;
  reg     [    LADDR_W-1:0] line_reg;
  reg     [    LADDR_W-1:0] line_next;
  reg     [   REMAIN_W-1:0] remain_reg;
  reg     [   REMAIN_W-1:0] remain_next;
  reg     [    COUNT_W-1:0] inflight_reg;
  reg     [    COUNT_W-1:0] inflight_next;
  reg     [WBB_ENTRIES-1:0] owed_reg;
  reg     [WBB_ENTRIES-1:0] owed_next;

  // Parked lookups
  reg     [      SLOTS-1:0] park_valid_reg;
  reg     [      SLOTS-1:0] park_valid_next;
  reg     [      SLOTS-1:0] park_wake_reg;
  reg     [      SLOTS-1:0] park_wake_next;
  reg     [    LADDR_W-1:0] park_laddr_reg  [0:SLOTS-1];
  reg     [    LADDR_W-1:0] park_laddr_next [0:SLOTS-1];

  wire                      s3_maint;
  wire                      s3_return;
  wire                      release_seen;
  reg     [WBB_ENTRIES-1:0] done_mask;
  reg     [      SLOTS-1:0] park_ready;
  reg                       resend;
  reg     [     SLOT_W-1:0] resend_slot;
  reg     [     SLOT_W-1:0] push_slot;
  reg     [    COUNT_W-1:0] park_count;
  wire                      new_ok;
  wire                      lookups_left;
  wire                      engine_valid;
  wire                      engine_grant;
  wire    [    LADDR_W-1:0] engine_laddr;
  wire    [      IDX_W-1:0] engine_idx;
  integer                   i;

  // S3 results of our lookups
  assign s3_maint = s3_valid & (s3_op == OP_MAINT);
  assign s3_return = s3_maint & (s3_kind == KIND_RETURN);
  assign release_seen = (s3_valid & (s3_kind == KIND_INSTALL)) | wb_done_valid;

  always @* begin
    for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
      done_mask[i] = wb_done_valid & (wb_done_idx == i[WBB_W-1:0]);
    end
  end

  // Parked slots: lowest free to push, lowest woken to resend
  always @* begin
    park_ready  = park_valid_reg & park_wake_reg;
    resend      = |park_ready;
    resend_slot = {SLOT_W{1'b0}};
    push_slot   = {SLOT_W{1'b0}};
    park_count  = {COUNT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (park_ready[i]) begin
        resend_slot = i[SLOT_W-1:0];
      end
      if (!park_valid_reg[i]) begin
        push_slot = i[SLOT_W-1:0];
      end
      park_count = park_count + {{(COUNT_W - 1) {1'b0}}, park_valid_reg[i]};
    end
  end

  // Next lookup: a woken parked line first, else the next new line
  assign new_ok = (remain_reg != {REMAIN_W{1'b0}}) &&
      ((inflight_reg + park_count) < SLOTS[COUNT_W-1:0]);
  assign engine_valid = busy_reg & (resend | new_ok);
  assign engine_laddr = resend ? park_laddr_reg[resend_slot] : line_reg;
  assign engine_idx = range_reg ? {{(IDX_W - MAINT_OP_W) {1'b0}}, op_reg} : {op_reg, way_reg};
  assign engine_grant = engine_valid & maint_req_ready & ~sweep_req_valid;

  // Sweep rows win the port
  assign maint_req_valid = sweep_req_valid | engine_valid;
  assign maint_req_op = sweep_req_valid ? sweep_req_op : OP_MAINT;
  assign maint_req_laddr = sweep_req_valid ? sweep_req_laddr : engine_laddr;
  assign maint_req_idx = sweep_req_valid ? {IDX_W{1'b0}} : engine_idx;
  assign sweep_req_ready = sweep_req_valid & maint_req_ready;

  // Progress of the command
  assign lookups_left = (remain_reg != {REMAIN_W{1'b0}}) ||
      (inflight_reg != {COUNT_W{1'b0}}) || (|park_valid_reg);
  assign maint_busy = busy_reg;
  assign maint_done = busy_reg & drain_reg & (owed_reg == {WBB_ENTRIES{1'b0}});

  always @* begin
    busy_next = busy_reg;
    drain_next = drain_reg;
    op_next = op_reg;
    range_next = range_reg;
    way_next = way_reg;
    line_next = line_reg;
    remain_next = remain_reg;
    owed_next = owed_reg & ~done_mask;

    inflight_next = inflight_reg + {{(COUNT_W - 1) {1'b0}}, engine_grant} -
        {{(COUNT_W - 1) {1'b0}}, s3_maint};
    if (engine_grant && !resend) begin
      line_next   = line_reg + 1'b1;
      remain_next = remain_reg - 1'b1;
    end

    // The snapshot is taken in the cycle after the last lookup has passed
    // S3, so it holds every entry that lookup created.
    if (busy_reg && !drain_reg && !lookups_left) begin
      drain_next = 1'b1;
      owed_next  = wbb_unacked & ~done_mask;
    end
    if (maint_done) begin
      busy_next  = 1'b0;
      drain_next = 1'b0;
    end

    if (maint_start) begin
      busy_next   = 1'b1;
      drain_next  = 1'b0;
      op_next     = maint_op;
      range_next  = maint_range;
      way_next    = maint_way;
      line_next   = maint_range ? maint_laddr : {{(LADDR_W - SET_W) {1'b0}}, maint_set[SET_W-1:0]};
      remain_next = maint_range ? maint_count : {{(REMAIN_W - 1) {1'b0}}, 1'b1};
    end
  end

  // A parked line wakes on any install or buffer release from the cycle of
  // its return on. Waking too early only costs another return.
  always @* begin
    park_valid_next = park_valid_reg;
    park_wake_next  = park_wake_reg | {SLOTS{release_seen}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      park_laddr_next[i] = park_laddr_reg[i];
    end
    if (engine_grant && resend) begin
      park_valid_next[resend_slot] = 1'b0;
      park_wake_next[resend_slot]  = 1'b0;
    end
    if (s3_return) begin
      park_valid_next[push_slot] = 1'b1;
      park_wake_next[push_slot]  = release_seen;
      park_laddr_next[push_slot] = s3_laddr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= 1'b0;
      drain_reg      <= 1'b0;
      op_reg         <= {MAINT_OP_W{1'b0}};
      range_reg      <= 1'b0;
      way_reg        <= {WAY_W{1'b0}};
      line_reg       <= {LADDR_W{1'b0}};
      remain_reg     <= {REMAIN_W{1'b0}};
      inflight_reg   <= {COUNT_W{1'b0}};
      owed_reg       <= {WBB_ENTRIES{1'b0}};
      park_valid_reg <= {SLOTS{1'b0}};
      park_wake_reg  <= {SLOTS{1'b0}};
    end else begin
      busy_reg       <= busy_next;
      drain_reg      <= drain_next;
      op_reg         <= op_next;
      range_reg      <= range_next;
      way_reg        <= way_next;
      line_reg       <= line_next;
      remain_reg     <= remain_next;
      inflight_reg   <= inflight_next;
      owed_reg       <= owed_next;
      park_valid_reg <= park_valid_next;
      park_wake_reg  <= park_wake_next;
    end
  end

  // Parked lines need no reset
  always @(posedge clk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      park_laddr_reg[i] <= park_laddr_next[i];
    end
  end

endmodule
