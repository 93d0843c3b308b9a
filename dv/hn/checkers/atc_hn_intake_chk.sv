// Bound checker for the request intake: handshakes, buffer depth, the class
// quota and room bits against a model of the tracker entries each class holds,
// the order in which requests enter the tracker, the request checks and the
// line written at allocation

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
    input logic [ 55:0] err_rec,
    input logic [111:0] cfg_trk_reserve,
    input logic [111:0] cfg_trk_max,
    input logic         ret_valid,
    input logic [  5:0] ret_idx,
    input logic         ev_req_valid,
    input logic [  2:0] ev_req_op
);

  localparam int ENTRIES = 64;
  localparam int CLASSES = 16;
  localparam int DEPTH = 4;
  localparam int FIELD_W = 3 + 5 + 8 + 39 + 4 + 1;
  // A new quota reaches the intake in the first cycle after the write's access
  // phase and applies from the fourth, so it is checked once it has been on
  // the inputs for three cycles before the current one
  localparam int CFG_SETTLE = 2;

  typedef struct packed {
    logic [2:0]   op;
    logic [4:0]   src;
    logic [7:0]   txn;
    logic [38:0]  laddr;
    logic [3:0]   cls;
    logic         err;
    logic [511:0] data;
    logic [63:0]  strb;
  } request_t;

  // The request of this cycle as the rules classify it
  logic in_fire;
  logic alloc_fire;
  logic wrong_slice;
  logic bad_opcode;
  logic [3:0] code;
  request_t incoming;

  assign in_fire = s_req_valid && s_req_ready;
  assign alloc_fire = alloc_valid && alloc_ready;

  always_comb begin
    wrong_slice = s_req_addr[8:6] != slice_id;
    bad_opcode = s_req_opcode == 3'd7 ||
        (s_req_src >= 5'd16 && s_req_opcode inside {3'd0, 3'd1, 3'd2, 3'd5, 3'd6});
    code = wrong_slice ? 4'd1 : bad_opcode ? 4'd2 : 4'd0;
    incoming.op = s_req_opcode;
    incoming.src = s_req_src;
    incoming.txn = s_req_txn_id;
    incoming.laddr = s_req_addr[47:9];
    incoming.cls = s_req_cls;
    incoming.err = wrong_slice || bad_opcode;
    incoming.data = s_req_data;
    incoming.strb = s_req_opcode == 3'd4 ? s_req_strb : s_req_opcode == 3'd5 ? '1 : '0;
  end

  // Tracker entries held per class, from the entries taken and retired
  int held[CLASSES];
  logic [3:0] entry_cls[ENTRIES];
  logic [ENTRIES-1:0] entry_held;
  int unsigned cfg_age;
  logic [111:0] cfg_reserve_q;
  logic [111:0] cfg_max_q;
  logic cfg_settled;

  // The quota rule on the entries held at the end of the previous cycle
  int free_model;
  int unused_reserve;
  logic [CLASSES-1:0] may_take;

  always_comb begin
    free_model = ENTRIES;
    unused_reserve = 0;
    for (int c = 0; c < CLASSES; c++) begin
      automatic int reserve = int'(cfg_trk_reserve[c*7+:7]);
      free_model -= held[c];
      if (reserve > held[c]) unused_reserve += reserve - held[c];
    end
    for (int c = 0; c < CLASSES; c++) begin
      may_take[c] = held[c] < int'(cfg_trk_max[c*7+:7]) &&
          (held[c] < int'(cfg_trk_reserve[c*7+:7]) || free_model > unused_reserve) &&
          free_model > 0;
    end
  end

  // Requests taken and not yet in the tracker, oldest first. The request of
  // this cycle's handshake joins the list behind them.
  request_t waiting[DEPTH];
  int unsigned count;
  request_t queue[DEPTH];
  int unsigned queue_len;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) queue[i] = waiting[i];
    queue_len = count;
    if (in_fire && count < DEPTH) begin
      queue[count] = incoming;
      queue_len = count + 1;
    end
  end

  // A queued request may enter when its class may take an entry and no older
  // queued request is of its class or its line. The first such one enters.
  logic [DEPTH-1:0] blocked;
  logic [DEPTH-1:0] eligible;
  int expect_pos;
  int enter_pos;

  always_comb begin
    expect_pos = -1;
    for (int i = 0; i < DEPTH; i++) begin
      blocked[i] = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (queue[j].cls == queue[i].cls || queue[j].laddr == queue[i].laddr) blocked[i] = 1'b1;
      end
      eligible[i] = i < queue_len && may_take[queue[i].cls] && !blocked[i];
      if (eligible[i] && expect_pos < 0) expect_pos = i;
    end
  end

  // The queued request that entered: the first one with the fields allocated
  always_comb begin
    enter_pos = -1;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (i < queue_len && {queue[i].op, queue[i].src, queue[i].txn, queue[i].laddr,
                            queue[i].cls, queue[i].err} ==
          {alloc_op, alloc_src, alloc_txn, alloc_laddr, alloc_cls, alloc_err})
        enter_pos = i;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= 0;
      entry_held <= '0;
      for (int c = 0; c < CLASSES; c++) held[c] <= 0;
      cfg_age <= 0;
    end else begin
      automatic int unsigned n = 0;
      for (int i = 0; i < DEPTH; i++) begin
        if (i < queue_len && !(alloc_fire && i == enter_pos)) begin
          waiting[n] <= queue[i];
          n++;
        end
      end
      count <= n;

      for (int c = 0; c < CLASSES; c++) begin
        held[c] <= held[c] + int'(alloc_fire && alloc_cls == 4'(c)) -
            int'(ret_valid && entry_held[ret_idx] && entry_cls[ret_idx] == 4'(c));
      end
      if (ret_valid) entry_held[ret_idx] <= 1'b0;
      if (alloc_fire) begin
        entry_held[alloc_idx] <= 1'b1;
        entry_cls[alloc_idx]  <= alloc_cls;
      end

      cfg_age <= (cfg_trk_reserve != cfg_reserve_q || cfg_trk_max != cfg_max_q) ? 0 :
          cfg_age < CFG_SETTLE ? cfg_age + 1 : cfg_age;
    end
    cfg_reserve_q <= cfg_trk_reserve;
    cfg_max_q <= cfg_trk_max;
  end

  // The quota of this cycle was already on the inputs three cycles before
  assign cfg_settled = cfg_age >= CFG_SETTLE && cfg_trk_reserve == cfg_reserve_q &&
      cfg_trk_max == cfg_max_q;

  // Depth
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 2);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire && count == 2 |-> alloc_fire);

  // READY is a register: high exactly while the buffer has an entry free at
  // the end of the cycle whatever is presented, from the state the previous
  // cycle left
  a_ready_init :
  assert property (@(posedge clk) s_req_ready |-> rst_n && init_done);

  a_ready_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && cfg_settled |-> s_req_ready == (count < 2 || (|eligible[1:0])));

  // Room bits: low in reset and until init, low while a request waits, and
  // with the buffer empty exactly the quota rule
  a_room_init :
  assert property (@(posedge clk) s_req_room != '0 |-> rst_n && init_done);

  a_room_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) count != 0 |-> s_req_room == '0);

  a_room_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && count == 0 && cfg_settled |-> s_req_room == may_take);

  // A room bit promises READY in the next cycle
  for (genvar c = 0; c < 16; c++) begin : g_room
    a_room_ready :
    assert property (@(posedge clk) disable iff (!rst_n) s_req_room[c] ##1 rst_n |-> s_req_ready);
  end

  // Entry into the tracker: only what the tracker takes, one queued request,
  // never past an older one of its class or its line, and under a settled
  // quota exactly the first that may enter
  a_alloc_taken :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_ready);

  a_alloc_known :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> enter_pos >= 0);

  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && enter_pos >= 0 |-> !blocked[enter_pos]);

  a_enter_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_settled |-> alloc_fire == (expect_pos >= 0) && (!alloc_fire || enter_pos == expect_pos));

  // The quota: a class takes an entry only below its maximum, and beyond its
  // reserve only while more entries are free than all unused reserves
  a_quota_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && cfg_settled |-> held[alloc_cls] < int'(cfg_trk_max[alloc_cls*7+:7]));

  a_quota_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && cfg_settled |->
      held[alloc_cls] < int'(cfg_trk_reserve[alloc_cls*7+:7]) || free_model > unused_reserve);

  // The tracker frees exactly the entries the quota counts
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(trk_free_count) == free_model);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> entry_held[ret_idx]);

  // Line into the data buffer at allocation
  a_dbuf_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_wr_en == alloc_fire &&
      (!alloc_fire || enter_pos < 0 ||
       (dbuf_wr_idx == alloc_idx && dbuf_wr_strb == queue[enter_pos].strb)));

  a_dbuf_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && enter_pos >= 0 && queue[enter_pos].strb != '0 |->
      dbuf_wr_data == queue[enter_pos].data);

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

  // Request event
  a_ev_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_req_valid == in_fire && (!in_fire || ev_req_op == s_req_opcode));

  // The tracker offers an entry exactly while one is free
  a_trk_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ready == (trk_free_count != 0));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_req_ready, s_req_room, alloc_valid, dbuf_wr_en, err_valid, ev_req_valid}
  ));

endmodule

bind atc_hn_intake atc_hn_intake_chk u_chk (.*);
