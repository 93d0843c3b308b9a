// Two-entry holding buffer of one address channel in front of its trackers.
// Each cycle one request enters a tracker: the oldest waiting one whose class
// may take an entry, or else the request of this cycle's handshake when its
// class may and no waiting request carries its ID (ID_W bits). Entry 1 may pass
// entry 0 unless both carry the same ID. READY and room are registered.

module atc_fe_hold #(
    parameter DATA_W = 8,
    parameter ID_W   = 8
) (
    input wire clk,
    input wire rst_n,
    input wire accept_en,

    // Address channel
    input  wire              in_valid,
    output wire              in_ready,
    input  wire [       3:0] in_cls,
    input  wire [  ID_W-1:0] in_id,
    input  wire [DATA_W-1:0] in_data,

    // Quota answer for this cycle and the next
    input wire [15:0] may_take,
    input wire [15:0] may_take_next,

    // Request entering a tracker
    output reg              enter_valid,
    output reg [       3:0] enter_cls,
    output reg [  ID_W-1:0] enter_id,
    output reg [DATA_W-1:0] enter_data,

    output wire [15:0] room,
    output wire        empty
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Entries, 0 is the older
  reg  [        1:0] valid_reg;
  reg  [        1:0] valid_next;
  reg  [  CLS_W-1:0] cls_reg    [0:1];
  reg  [   ID_W-1:0] id_reg     [0:1];
  reg  [ DATA_W-1:0] data_reg   [0:1];
  reg                ready_reg;
  reg                ready_next;
  reg  [CLASSES-1:0] room_reg;
  reg  [CLASSES-1:0] room_next;

  wire               in_fire;
  reg                take_old;
  reg                take_young;
  reg                take_in;
  reg                in_same_id;
  reg                keep_old;
  reg                keep_young;
  reg                push;
  reg  [  CLS_W-1:0] cls_next   [0:1];
  reg  [   ID_W-1:0] id_next    [0:1];
  reg  [ DATA_W-1:0] data_next  [0:1];
  reg                leave_next;

  assign in_ready = ready_reg && accept_en;
  assign in_fire  = in_valid && in_ready;

  // Request entering a tracker
  // A waiting entry of the same class as the new request cannot leave either,
  // so only the ID needs comparing.
  always @* begin
    take_old = valid_reg[0] && may_take[cls_reg[0]];
    take_young = valid_reg[1] && may_take[cls_reg[1]] && !take_old && (id_reg[1] != id_reg[0]);
    in_same_id = (valid_reg[0] && (id_reg[0] == in_id)) || (valid_reg[1] && (id_reg[1] == in_id));
    take_in = in_fire && may_take[in_cls] && !take_old && !take_young && !in_same_id;

    enter_valid = take_old || take_young || take_in;
    if (take_old) begin
      enter_cls  = cls_reg[0];
      enter_id   = id_reg[0];
      enter_data = data_reg[0];
    end else if (take_young) begin
      enter_cls  = cls_reg[1];
      enter_id   = id_reg[1];
      enter_data = data_reg[1];
    end else begin
      enter_cls  = in_cls;
      enter_id   = in_id;
      enter_data = in_data;
    end
  end

  // Next entries, in age order
  always @* begin
    keep_old = valid_reg[0] && !take_old;
    keep_young = valid_reg[1] && !take_young;
    push = in_fire && !take_in;
    valid_next[0] = keep_old || keep_young || push;
    valid_next[1] = (keep_old && keep_young) || ((keep_old || keep_young) && push);
    if (keep_old) begin
      cls_next[0]  = cls_reg[0];
      id_next[0]   = id_reg[0];
      data_next[0] = data_reg[0];
    end else if (keep_young) begin
      cls_next[0]  = cls_reg[1];
      id_next[0]   = id_reg[1];
      data_next[0] = data_reg[1];
    end else begin
      cls_next[0]  = in_cls;
      id_next[0]   = in_id;
      data_next[0] = in_data;
    end
    if (keep_old && keep_young) begin
      cls_next[1]  = cls_reg[1];
      id_next[1]   = id_reg[1];
      data_next[1] = data_reg[1];
    end else begin
      cls_next[1]  = in_cls;
      id_next[1]   = in_id;
      data_next[1] = in_data;
    end
  end

  // READY and room for the next cycle
  // A full buffer takes a request when one of its entries will leave. The
  // room bits stay low while anything waits, because a request presented then
  // may share the waiting one's ID.
  always @* begin
    leave_next = (valid_next[0] && may_take_next[cls_next[0]]) ||
        (valid_next[1] && may_take_next[cls_next[1]] && (id_next[1] != id_next[0]));
    ready_next = !valid_next[1] || leave_next;
    room_next = valid_next[0] ? {CLASSES{1'b0}} : may_take_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 2'b00;
      ready_reg <= 1'b1;
      room_reg  <= {CLASSES{1'b1}};
    end else begin
      valid_reg <= valid_next;
      ready_reg <= ready_next;
      room_reg  <= room_next;
    end
  end

  always @(posedge clk) begin
    if (valid_next[0]) begin
      cls_reg[0]  <= cls_next[0];
      id_reg[0]   <= id_next[0];
      data_reg[0] <= data_next[0];
    end
    if (valid_next[1]) begin
      cls_reg[1]  <= cls_next[1];
      id_reg[1]   <= id_next[1];
      data_reg[1] <= data_next[1];
    end
  end

  assign room  = accept_en ? room_reg : {CLASSES{1'b0}};
  assign empty = !valid_reg[0];

endmodule
