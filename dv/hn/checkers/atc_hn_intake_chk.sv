// Bound checker for the request intake: handshakes, buffer depth, arrival
// order, the request checks and the line written at allocation

module atc_hn_intake_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] slice_id,
    input logic         init_done,
    input logic         s_req_valid,
    input logic         s_req_ready,
    input logic [  2:0] s_req_opcode,
    input logic [  4:0] s_req_src,
    input logic [  7:0] s_req_txn_id,
    input logic [ 47:0] s_req_addr,
    input logic [  3:0] s_req_cls,
    input logic [511:0] s_req_data,
    input logic [ 63:0] s_req_strb,
    input logic [ 15:0] s_req_room,
    input logic         alloc_valid,
    input logic         alloc_ready,
    input logic [  5:0] alloc_idx,
    input logic [  2:0] alloc_op,
    input logic [  4:0] alloc_src,
    input logic [  7:0] alloc_txn,
    input logic [ 38:0] alloc_laddr,
    input logic [  3:0] alloc_cls,
    input logic         alloc_err,
    input logic [  6:0] trk_free_count,
    input logic         dbuf_wr_en,
    input logic [  5:0] dbuf_wr_idx,
    input logic [511:0] dbuf_wr_data,
    input logic [ 63:0] dbuf_wr_strb,
    input logic         err_valid,
    input logic [ 55:0] err_rec
);

  localparam int DEPTH = 4;
  localparam int FIELD_W = 3 + 5 + 8 + 39 + 4 + 1;

  typedef struct packed {
    logic [FIELD_W-1:0] fields;
    logic [511:0] data;
    logic [63:0] strb;
  } request_t;

  // The request of this cycle as the rules classify it
  logic in_fire;
  logic wrong_slice;
  logic bad_opcode;
  logic [3:0] code;
  request_t incoming;

  assign in_fire = s_req_valid && s_req_ready;

  always_comb begin
    wrong_slice = s_req_addr[8:6] != slice_id;
    bad_opcode = s_req_opcode == 3'd7 ||
        (s_req_src >= 5'd16 && s_req_opcode inside {3'd0, 3'd1, 3'd2, 3'd5, 3'd6});
    code = wrong_slice ? 4'd1 : bad_opcode ? 4'd2 : 4'd0;
    incoming.fields = {
      s_req_opcode, s_req_src, s_req_txn_id, s_req_addr[47:9], s_req_cls, wrong_slice || bad_opcode
    };
    incoming.data = s_req_data;
    incoming.strb = s_req_opcode == 3'd4 ? s_req_strb : s_req_opcode == 3'd5 ? '1 : '0;
  end

  // Requests taken and not yet allocated, oldest first
  request_t waiting[DEPTH];
  int unsigned count;
  request_t head;
  logic alloc_fire;

  assign alloc_fire = alloc_valid && alloc_ready;
  assign head = count > 0 ? waiting[0] : incoming;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= 0;
    end else begin
      automatic int unsigned n = count;
      if (alloc_fire && count > 0) begin
        for (int i = 0; i + 1 < DEPTH; i++) waiting[i] <= waiting[i+1];
        n = n - 1;
      end
      if (in_fire && !(alloc_fire && count == 0)) begin
        waiting[n] <= incoming;
        n = n + 1;
      end
      count <= n;
    end
  end

  // Depth and READY
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 2);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire && count == 2 |-> alloc_fire);

  a_ready_init :
  assert property (@(posedge clk) s_req_ready |-> rst_n && init_done);

  a_room_init :
  assert property (@(posedge clk) s_req_room != '0 |-> rst_n && init_done);

  // A room bit promises READY in the next cycle
  for (genvar c = 0; c < 16; c++) begin : g_room
    a_room_ready :
    assert property (@(posedge clk) disable iff (!rst_n) s_req_room[c] ##1 rst_n |-> s_req_ready);
  end

  // Allocation in arrival order, in the handshake cycle when nothing waits
  a_alloc_valid :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid == (count > 0 || in_fire));

  a_alloc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> {alloc_op, alloc_src, alloc_txn, alloc_laddr, alloc_cls, alloc_err} ==
                      head.fields);

  a_alloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_ready |=> alloc_valid &&
      $stable(
      {alloc_op, alloc_src, alloc_txn, alloc_laddr, alloc_cls, alloc_err}
  ));

  // Line into the data buffer at allocation
  a_dbuf_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_wr_en == alloc_fire &&
      (!alloc_fire || (dbuf_wr_idx == alloc_idx && dbuf_wr_strb == head.strb)));

  a_dbuf_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && head.strb != '0 |-> dbuf_wr_data == head.data);

  // Error log
  a_err_log :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 err_valid == $past(
      in_fire && code != 4'd0
  ));

  a_err_rec :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && code != 4'd0 |=>
      err_rec == {$past(
      code
  ), $past(
      s_req_src
  ), $past(
      s_req_txn_id
  ), $past(
      s_req_addr[47:9]
  )});

  // The tracker offers an entry exactly while one is free
  a_trk_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ready == (trk_free_count != 0));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_req_ready, s_req_room, alloc_valid, dbuf_wr_en, err_valid}
  ));

endmodule

bind atc_hn_intake atc_hn_intake_chk u_chk (.*);
