// Bound checker for a holding buffer: capacity, registered READY and room

module atc_fe_hold_chk #(
    parameter ID_W = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        accept_en,
    input logic        in_valid,
    input logic        in_ready,
    input logic [ 3:0] in_cls,
    input logic [ID_W-1:0] in_id,
    input logic [15:0] may_take,
    input logic        enter_valid,
    input logic [ 3:0] enter_cls,
    input logic [ID_W-1:0] enter_id,
    input logic [15:0] room,
    input logic        empty,
    // Internal
    input logic [ 1:0] valid_reg,
    input logic        ready_next,
    input logic [ 3:0] cls_reg    [2],
    input logic [ID_W-1:0] id_reg     [2],
    input logic        take_old,
    input logic        take_young,
    input logic        take_in
);

  logic in_fire;
  logic in_waits;
  int   waiting;

  assign in_fire  = in_valid && in_ready;
  assign in_waits = in_fire && !take_in;
  assign waiting  = int'(valid_reg[0]) + int'(valid_reg[1]);

  // Capacity
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg[1] |-> valid_reg[0]);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting - int'(enter_valid && !take_in) + int'(in_waits) <= 2);
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (waiting == 0));

  // READY is the flop computed in the previous cycle, gated only by accept_en
  a_ready_flop :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> in_ready == ($past(
      ready_next
  ) && accept_en));
  a_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_ready && waiting == 2 |-> enter_valid && !take_in);

  // A room bit promises entry in the handshake cycle, and with nothing
  // waiting it is exact
  a_room_enters :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire && room[in_cls] |-> take_in);
  a_room_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && waiting == 0 |-> take_in == room[in_cls]);
  a_room_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !accept_en |-> room == '0);

  // Entry order: the oldest entry whose class may take one goes first, the
  // younger passes only with another ID, and the new request passes neither
  // a waiting request of its ID nor one that may leave
  a_old_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg[0] && may_take[cls_reg[0]] |->
          enter_valid && enter_cls == cls_reg[0] && enter_id == id_reg[0] && !take_in);
  a_young_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_young |-> !take_old && id_reg[1] != id_reg[0]);
  a_in_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_in |-> !(valid_reg[0] && id_reg[0] == in_id) && !(valid_reg[1] && id_reg[1] == in_id));
  a_in_class :
  assert property (@(posedge clk) disable iff (!rst_n) take_in |-> may_take[in_cls]);
  a_enter_class :
  assert property (@(posedge clk) disable iff (!rst_n) enter_valid |-> may_take[enter_cls]);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg[1] && may_take[cls_reg[1]] && id_reg[1] != id_reg[0] |-> enter_valid);

endmodule

bind atc_fe_hold atc_fe_hold_chk #(.ID_W(ID_W)) u_chk (.*);
