// Formal top of a holding buffer with two IDs, a free quota answer and a
// ghost of each ID's request order

`include "atc_fv_defs.svh"

module atc_fe_hold_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        accept_en,
    input logic        in_valid,
    input logic [ 3:0] in_cls,
    input logic        in_id_bit,
    input logic [15:0] may_take_next
);

  localparam int TAG_W = 2;

  logic             in_ready;
  logic [      7:0] in_id;
  logic [TAG_W-1:0] in_tag;
  logic [     15:0] may_take;
  logic             enter_valid;
  logic [      3:0] enter_cls;
  logic [      7:0] enter_id;
  logic [TAG_W-1:0] enter_tag;
  logic [     15:0] room;
  logic             empty;
  logic             started = 1'b0;

  // Reset first
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // The quota answer is a flop of the next-cycle answer, as in the quota unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      may_take <= '1;
    end else begin
      may_take <= may_take_next;
    end
  end

  // Ghost: each ID's requests are numbered at the handshake and must enter in
  // that order
  logic [TAG_W-1:0] g_accepted[2];
  logic [TAG_W-1:0] g_entered [2];

  assign in_id  = {7'd0, in_id_bit};
  assign in_tag = g_accepted[in_id_bit];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_accepted[0] <= '0;
      g_accepted[1] <= '0;
      g_entered[0]  <= '0;
      g_entered[1]  <= '0;
    end else begin
      if (in_valid && in_ready) g_accepted[in_id_bit] <= g_accepted[in_id_bit] + 1'b1;
      if (enter_valid) g_entered[enter_id[0]] <= g_entered[enter_id[0]] + 1'b1;
    end
  end

  atc_fe_hold #(
      .DATA_W(TAG_W)
  ) u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept_en    (accept_en),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_cls       (in_cls),
      .in_id        (in_id),
      .in_data      (in_tag),
      .may_take     (may_take),
      .may_take_next(may_take_next),
      .enter_valid  (enter_valid),
      .enter_cls    (enter_cls),
      .enter_id     (enter_id),
      .enter_data   (enter_tag),
      .room         (room),
      .empty        (empty)
  );

  // Capacity and READY
  `ATC_ASSERT(a_no_overflow, !(u_hold.keep_old && u_hold.keep_young && u_hold.push))
  `ATC_ASSERT(a_order, !u_hold.valid_reg[1] || u_hold.valid_reg[0])
  `ATC_ASSERT(
      a_ready,
      in_ready == (accept_en && (!u_hold.valid_reg[1] || u_hold.take_old || u_hold.take_young)))

  // Room bits
  `ATC_ASSERT(a_room_enters, !(in_valid && in_ready && room[in_cls]) || u_hold.take_in)
  `ATC_ASSERT(a_room_exact, room == (accept_en && !u_hold.valid_reg[0] ? may_take : 16'd0))

  // Work conserving: a waiting request whose class may enter is not left
  // behind when the entry ahead of it cannot go
  `ATC_ASSERT(a_old_goes, !(u_hold.valid_reg[0] && may_take[u_hold.cls_reg[0]]) || enter_valid)
  `ATC_ASSERT(
      a_young_goes,
      !(u_hold.valid_reg[1] && may_take[u_hold.cls_reg[1]] && u_hold.id_reg[1] != u_hold.id_reg[0]) || enter_valid)
  `ATC_ASSERT(a_enter_class, !enter_valid || may_take[enter_cls])

  // Per-ID order into the trackers
  `ATC_ASSERT(a_id_order, !enter_valid || enter_tag == g_entered[enter_id[0]])

  // Induction lemmas: waiting tags follow the ghost counts
  logic [1:0] waiting_of[2];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      waiting_of[i] = 2'(u_hold.valid_reg[0] && u_hold.id_reg[0] == 8'(i)) +
          2'(u_hold.valid_reg[1] && u_hold.id_reg[1] == 8'(i));
    end
  end

  `ATC_ASSERT(
      l_ids,
      (!u_hold.valid_reg[0] || u_hold.id_reg[0][7:1] == 7'd0) && (!u_hold.valid_reg[1] || u_hold.id_reg[1][7:1] == 7'd0))
  `ATC_ASSERT(l_count0, g_accepted[0] == g_entered[0] + waiting_of[0])
  `ATC_ASSERT(l_count1, g_accepted[1] == g_entered[1] + waiting_of[1])
  `ATC_ASSERT(l_tag0, !u_hold.valid_reg[0] || u_hold.data_reg[0] == g_entered[u_hold.id_reg[0][0]])
  `ATC_ASSERT(
      l_tag1,
      !u_hold.valid_reg[1] || u_hold.data_reg[1] == g_entered[u_hold.id_reg[1][0]] + 2'(u_hold.id_reg[1] == u_hold.id_reg[0]))

`ifdef FORMAL
  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_full : cover (u_hold.valid_reg == 2'b11 && in_ready);
      c_pass : cover (u_hold.take_young);
      c_new_passes : cover (u_hold.take_in && u_hold.valid_reg[0]);
    end
  end
`endif

endmodule
