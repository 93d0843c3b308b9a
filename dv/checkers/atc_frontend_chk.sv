// Bound checker for the request front end, built on a shadow of its trackers
// and of the address handshakes

module atc_frontend_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        accept_en,
    input logic        s_axi_arvalid,
    input logic        s_axi_arready,
    input logic [ 7:0] s_axi_arid,
    input logic [47:0] s_axi_araddr,
    input logic [ 7:0] s_axi_arlen,
    input logic [ 3:0] s_axi_aruser,
    input logic        s_axi_awvalid,
    input logic        s_axi_awready,
    input logic [ 7:0] s_axi_awid,
    input logic [47:0] s_axi_awaddr,
    input logic [ 7:0] s_axi_awlen,
    input logic [ 3:0] s_axi_awuser,
    input logic        s_axi_wvalid,
    input logic        s_axi_wready,
    input logic        maint_req_valid,
    input logic        maint_req_ready,
    input logic [ 2:0] maint_req_op,
    input logic [ 5:0] maint_req_idx,
    input logic [15:0] inst_req,
    input logic [79:0] inst_req_idx,
    input logic        inst_grant_valid,
    input logic [ 4:0] inst_grant_idx,
    input logic [ 1:0] dwq_credit_ret,
    input logic        dwq_drain_req,
    input logic        iss_valid,
    input logic [ 2:0] iss_op,
    input logic [ 5:0] iss_idx,
    input logic        s3_valid,
    input logic [ 2:0] s3_op,
    input logic [ 3:0] s3_cls,
    input logic [ 2:0] s3_kind,
    input logic        s3_park,
    input logic        rd_alloc_valid,
    input logic [ 5:0] rd_alloc_idx,
    input logic [ 7:0] rd_alloc_id,
    input logic        wr_alloc_valid,
    input logic [ 4:0] wr_alloc_idx,
    input logic [ 7:0] wr_alloc_id,
    input logic        wr_err_done_valid,
    input logic [ 4:0] wr_err_done_idx,
    input logic [63:0] rd_head,
    input logic [31:0] wr_head,
    input logic        rd_sent_valid,
    input logic [ 5:0] rd_sent_idx,
    input logic        wr_sent_valid,
    input logic [ 4:0] wr_sent_idx,
    input logic        front_idle,
    // Internal
    input logic [ 1:0] ar_err,
    input logic [ 1:0] aw_err,
    input logic        rd_enter_valid,
    input logic [ 3:0] rd_enter_cls,
    input logic [ 7:0] rd_enter_id,
    input logic [38:0] rd_enter_laddr,
    input logic [ 1:0] rd_enter_err,
    input logic [ 7:0] rd_enter_len,
    input logic        wr_enter_valid,
    input logic [ 3:0] wr_enter_cls,
    input logic [ 7:0] wr_enter_id,
    input logic [38:0] wr_enter_laddr,
    input logic [ 1:0] wr_enter_err,
    input logic        rd_free_valid,
    input logic [ 5:0] rd_free_idx,
    input logic        wr_free_valid,
    input logic [ 4:0] wr_free_idx,
    input logic [ 4:0] wq_head_idx,
    input logic [31:0] wr_data_reg,
    input logic        grant_valid,
    input logic [ 2:0] grant_op,
    input logic [ 3:0] dwq_credits,
    input logic [15:0] ret_full
);

  localparam int RD_TRK = 64;
  localparam int WR_TRK = 32;
  localparam int DWQ_DEPTH = 8;
  localparam logic [2:0] OP_READ = 3'd0;
  localparam logic [2:0] OP_WRITE = 3'd1;
  localparam logic [2:0] OP_INSTALL = 3'd2;
  localparam logic [2:0] OP_MAINT = 3'd3;
  localparam logic [2:0] OP_INIT = 3'd4;
  localparam logic [2:0] OP_STATE = 3'd5;
  localparam logic [2:0] KIND_RETURN = 3'd5;

  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic take;

  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire  = s_axi_wvalid && s_axi_wready;
  assign take    = grant_valid && (grant_op == OP_WRITE || grant_op == OP_INSTALL);

  // Address handshakes waiting for a tracker, and writes waiting for their W
  // beats, in handshake order
  typedef struct packed {
    logic [7:0]  id;
    logic [3:0]  cls;
    logic [38:0] laddr;
    logic [1:0]  err;
    logic [7:0]  len;
    logic [31:0] seq;
  } req_t;

  typedef struct packed {
    logic        entered;
    logic [4:0]  trk;
    logic        err;
    logic [7:0]  len;
    logic [31:0] seq;
  } wreq_t;

  req_t         ar_q     [$];
  req_t         aw_q     [$];
  wreq_t        w_q      [$];
  req_t         ar_now;
  req_t         aw_now;
  req_t         ar_exp;
  req_t         aw_exp;
  int           ar_match;
  int           aw_match;
  logic         ar_found;
  logic         aw_found;
  logic  [31:0] aw_seq;
  logic  [ 7:0] w_beats;
  logic         w_ok;
  logic         w_last;

  // A request entering a tracker must be the oldest waiting one of its ID,
  // counting this cycle's handshake as the youngest; -1 selects that one
  always_comb begin
    ar_now = '{
        id: s_axi_arid,
        cls: s_axi_aruser,
        laddr: s_axi_araddr[47:9],
        err: ar_err,
        len: s_axi_arlen,
        seq: 32'd0
    };
    aw_now = '{
        id: s_axi_awid,
        cls: s_axi_awuser,
        laddr: s_axi_awaddr[47:9],
        err: aw_err,
        len: s_axi_awlen,
        seq: aw_seq
    };
    ar_found = 1'b0;
    ar_match = 0;
    ar_exp = ar_now;
    for (int i = 0; i < ar_q.size(); i++) begin
      if (!ar_found && ar_q[i].id == rd_enter_id) begin
        ar_found = 1'b1;
        ar_match = i;
        ar_exp   = ar_q[i];
      end
    end
    if (!ar_found && ar_fire && s_axi_arid == rd_enter_id) begin
      ar_found = 1'b1;
      ar_match = -1;
    end
    aw_found = 1'b0;
    aw_match = 0;
    aw_exp   = aw_now;
    for (int i = 0; i < aw_q.size(); i++) begin
      if (!aw_found && aw_q[i].id == wr_enter_id) begin
        aw_found = 1'b1;
        aw_match = i;
        aw_exp   = aw_q[i];
      end
    end
    if (!aw_found && aw_fire && s_axi_awid == wr_enter_id) begin
      aw_found = 1'b1;
      aw_match = -1;
    end
    w_ok   = w_q.size() > 0 && w_q[0].entered && w_q[0].trk == wq_head_idx;
    w_last = w_q.size() > 0 && (!w_q[0].err || w_beats == w_q[0].len);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_q.delete();
      aw_q.delete();
      w_q.delete();
      aw_seq  <= '0;
      w_beats <= '0;
    end else begin
      if (rd_enter_valid && ar_found && ar_match >= 0) ar_q.delete(ar_match);
      if (ar_fire && !(rd_enter_valid && ar_found && ar_match < 0)) ar_q.push_back(ar_now);

      if (aw_fire) begin
        w_q.push_back('{entered: 1'b0, trk: 5'd0, err: aw_err != 2'b00, len: s_axi_awlen,
                      seq: aw_seq});
        aw_seq <= aw_seq + 1;
      end
      if (wr_enter_valid && aw_found) begin
        int w;
        w              = int'(aw_exp.seq - w_q[0].seq);
        w_q[w].entered = 1'b1;
        w_q[w].trk     = wr_free_idx;
        if (aw_match >= 0) aw_q.delete(aw_match);
      end
      if (aw_fire && !(wr_enter_valid && aw_found && aw_match < 0)) aw_q.push_back(aw_now);

      if (w_fire && w_q.size() > 0) begin
        w_beats <= w_last ? 8'd0 : w_beats + 8'd1;
        if (w_last) void'(w_q.pop_front());
      end
    end
  end

  // Shadow trackers with acceptance order
  logic [RD_TRK-1:0] sh_rd_valid;
  logic [       7:0] sh_rd_id    [RD_TRK];
  logic [      31:0] sh_rd_seq   [RD_TRK];
  logic [WR_TRK-1:0] sh_wr_valid;
  logic [       7:0] sh_wr_id    [WR_TRK];
  logic [      31:0] sh_wr_seq   [WR_TRK];
  logic [      31:0] seq;
  logic [RD_TRK-1:0] exp_rd_head;
  logic [WR_TRK-1:0] exp_wr_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sh_rd_valid <= '0;
      sh_wr_valid <= '0;
      seq         <= '0;
    end else begin
      seq <= seq + 1;
      if (rd_sent_valid) sh_rd_valid[rd_sent_idx] <= 1'b0;
      if (wr_sent_valid) sh_wr_valid[wr_sent_idx] <= 1'b0;
      if (rd_enter_valid) begin
        sh_rd_valid[rd_free_idx] <= 1'b1;
        sh_rd_id[rd_free_idx]    <= rd_enter_id;
        sh_rd_seq[rd_free_idx]   <= seq;
      end
      if (wr_enter_valid) begin
        sh_wr_valid[wr_free_idx] <= 1'b1;
        sh_wr_id[wr_free_idx]    <= wr_enter_id;
        sh_wr_seq[wr_free_idx]   <= seq;
      end
    end
  end

  // Head of an ID: no older valid entry with the same ID
  always_comb begin
    for (int i = 0; i < RD_TRK; i++) begin
      exp_rd_head[i] = sh_rd_valid[i];
      for (int j = 0; j < RD_TRK; j++) begin
        if (sh_rd_valid[j] && sh_rd_id[j] == sh_rd_id[i] && sh_rd_seq[j] < sh_rd_seq[i])
          exp_rd_head[i] = 1'b0;
      end
    end
    for (int i = 0; i < WR_TRK; i++) begin
      exp_wr_head[i] = sh_wr_valid[i];
      for (int j = 0; j < WR_TRK; j++) begin
        if (sh_wr_valid[j] && sh_wr_id[j] == sh_wr_id[i] && sh_wr_seq[j] < sh_wr_seq[i])
          exp_wr_head[i] = 1'b0;
      end
    end
  end

  // Ready outputs
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_arready && !s_axi_awready && !s_axi_wready);
  a_no_ready_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !accept_en |-> !s_axi_arready && !s_axi_awready);

  // Entering requests and W beats against the handshakes
  a_rd_enter_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_enter_valid |-> ar_found && rd_enter_cls == ar_exp.cls &&
          rd_enter_laddr == ar_exp.laddr && rd_enter_err == ar_exp.err &&
          rd_enter_len == ar_exp.len);
  a_wr_enter_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_enter_valid |-> aw_found && wr_enter_cls == aw_exp.cls &&
          wr_enter_laddr == aw_exp.laddr && wr_enter_err == aw_exp.err);
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_q.size() <= 2 && aw_q.size() <= 2 && w_q.size() <= WR_TRK + 2);
  a_w_order :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_ok && sh_wr_valid[wq_head_idx]);

  // Tracker allocation
  a_rd_not_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_enter_valid |-> rd_free_valid && !sh_rd_valid[rd_free_idx]);
  a_wr_not_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_enter_valid |-> wr_free_valid && !sh_wr_valid[wr_free_idx]);
  a_rd_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_enter_valid |=> rd_alloc_valid && rd_alloc_idx == $past(
      rd_free_idx
  ) && rd_alloc_id == $past(
      rd_enter_id
  ));
  a_wr_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_enter_valid |=> wr_alloc_valid && wr_alloc_idx == $past(
      wr_free_idx
  ) && wr_alloc_id == $past(
      wr_enter_id
  ));
  a_rd_alloc_only :
  assert property (@(posedge clk) disable iff (!rst_n) rd_alloc_valid |-> $past(rd_enter_valid));
  a_wr_alloc_only :
  assert property (@(posedge clk) disable iff (!rst_n) wr_alloc_valid |-> $past(wr_enter_valid));

  // Per-ID order
  a_rd_head :
  assert property (@(posedge clk) disable iff (!rst_n) rd_head == exp_rd_head);
  a_wr_head :
  assert property (@(posedge clk) disable iff (!rst_n) wr_head == exp_wr_head);
  a_rd_sent_head :
  assert property (@(posedge clk) disable iff (!rst_n) rd_sent_valid |-> rd_head[rd_sent_idx]);
  a_wr_sent_head :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sent_valid |-> wr_head[wr_sent_idx]);
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_idle |-> sh_rd_valid == '0 && sh_wr_valid == '0 && ar_q.size() == 0 &&
          aw_q.size() == 0 && w_q.size() == 0);
  a_err_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_err_done_valid |-> sh_wr_valid[wr_err_done_idx]);

  // Return queues and credits
  a_ret_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == KIND_RETURN && s3_op != OP_MAINT && !s3_park |-> !ret_full[s3_cls]);
  a_ret_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == KIND_RETURN |->
          s3_op == OP_READ || s3_op == OP_WRITE || s3_op == OP_MAINT);
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) dwq_credits <= DWQ_DEPTH);
  a_credit_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> dwq_credits != 0);
  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      4'(dwq_credits + dwq_credit_ret) <= 4'(DWQ_DEPTH + take));

  // Issue
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(inst_grant_valid && maint_req_ready));
  a_inst_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      inst_grant_valid |-> grant_valid && grant_op == OP_INSTALL &&
      inst_offered(
      inst_req, inst_req_idx, inst_grant_idx
  ));
  a_inst_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      inst_grant_valid |=> iss_valid && iss_op == OP_INSTALL && iss_idx == {1'b0, $past(
      inst_grant_idx
  )});
  a_maint_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_req_valid && maint_req_ready |=> iss_valid && iss_op == $past(
      maint_req_op
  ) && iss_idx == $past(
      maint_req_idx
  ));
  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_req_valid && maint_req_op == OP_INIT && grant_valid |-> maint_req_ready);
  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n) dwq_drain_req |-> !grant_valid);
  a_iss_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid |-> iss_op inside {OP_READ, OP_WRITE, OP_INSTALL, OP_MAINT, OP_INIT, OP_STATE});
  a_iss_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid && iss_op == OP_READ |-> sh_rd_valid[iss_idx]);
  a_iss_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid && iss_op == OP_WRITE |-> !iss_idx[5] && sh_wr_valid[iss_idx[4:0]] &&
      wr_data_reg[iss_idx[4:0]]);

  // Some class offers the granted install
  function automatic logic inst_offered(input logic [15:0] req, input logic [79:0] idx,
                                        input logic [4:0] grant);
    inst_offered = 1'b0;
    for (int c = 0; c < 16; c++) begin
      if (req[c] && idx[c*5+:5] == grant) inst_offered = 1'b1;
    end
  endfunction

endmodule

bind atc_frontend atc_frontend_chk u_chk (.*);
