// Bound checker for the snoop unit: request contract, m_snp order and
// handshake, and an own model of the response masks that predicts every
// done, error, dirty response event and line written

module atc_hn_snoop_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] slice_id,
    input logic         init_done,
    input logic         req_valid,
    input logic [  6:0] req_id,
    input logic [  1:0] req_op,
    input logic [ 15:0] req_targets,
    input logic [ 38:0] req_laddr,
    input logic         req_unique,
    input logic         m_snp_valid,
    input logic         m_snp_ready,
    input logic [  1:0] m_snp_opcode,
    input logic [ 15:0] m_snp_targets,
    input logic [ 47:0] m_snp_addr,
    input logic [  6:0] m_snp_id,
    input logic         s_srsp_valid,
    input logic         s_srsp_ready,
    input logic [  3:0] s_srsp_src,
    input logic [  6:0] s_srsp_id,
    input logic         s_srsp_data_valid,
    input logic         s_srsp_dirty,
    input logic [511:0] s_srsp_data,
    input logic         dbuf_wr_en,
    input logic [  6:0] dbuf_wr_idx,
    input logic [511:0] dbuf_wr_data,
    input logic         done_valid,
    input logic [  6:0] done_id,
    input logic         done_data,
    input logic         done_dirty,
    input logic         idle,
    input logic         err_valid,
    input logic [ 55:0] err_rec,
    input logic         ev_dirty_rsp
);

  localparam int SLOTS = 80;
  localparam int QUEUE = 128;

  // Requests not yet sent, in arrival order
  logic [6:0] queue[QUEUE];
  int unsigned queued;
  logic [1:0] op[SLOTS];
  logic [15:0] targets[SLOTS];
  logic [38:0] laddr[SLOTS];
  logic [SLOTS-1:0] unique_bit;

  // Responses still expected, and what came with them
  logic [15:0] pending[SLOTS];
  logic [SLOTS-1:0] data_seen;
  logic [SLOTS-1:0] dirty_seen;
  int unsigned busy;

  logic snp_fire;
  logic rsp_fire;

  assign snp_fire = m_snp_valid && m_snp_ready;
  assign rsp_fire = s_srsp_valid && s_srsp_ready;

  // Outcome of this cycle's response under the rules
  logic rsp_ok;
  logic [15:0] rsp_mask;
  logic rsp_write;
  logic rsp_done;
  logic rsp_data;
  logic rsp_dirty;
  logic [3:0] rsp_code;
  logic [38:0] rsp_laddr;

  // The line of an ID with a snoop in flight, zero otherwise
  assign rsp_laddr = (int'(s_srsp_id) < SLOTS && pending[s_srsp_id] != '0) ? laddr[s_srsp_id] : '0;

  always_comb begin
    rsp_ok = int'(s_srsp_id) < SLOTS && pending[s_srsp_id][s_srsp_src];
    rsp_mask = rsp_ok ? pending[s_srsp_id] & ~(16'd1 << s_srsp_src) : '0;
    rsp_code = 4'd0;
    rsp_write = 1'b0;
    rsp_data = 1'b0;
    rsp_dirty = 1'b0;
    if (!rsp_ok) begin
      rsp_code = 4'd5;
    end else begin
      rsp_data  = data_seen[s_srsp_id];
      rsp_dirty = dirty_seen[s_srsp_id];
      if (s_srsp_data_valid && s_srsp_dirty && !unique_bit[s_srsp_id]) begin
        rsp_code = 4'd7;
      end else if (s_srsp_data_valid && s_srsp_dirty && dirty_seen[s_srsp_id]) begin
        rsp_code = 4'd6;
      end else if (s_srsp_data_valid && (s_srsp_dirty || !dirty_seen[s_srsp_id])) begin
        rsp_write = 1'b1;
        rsp_data  = 1'b1;
        rsp_dirty = dirty_seen[s_srsp_id] || s_srsp_dirty;
      end
    end
    rsp_done = rsp_ok && rsp_mask == '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= 0;
      busy   <= 0;
      for (int s = 0; s < SLOTS; s++) pending[s] <= '0;
      data_seen  <= '0;
      dirty_seen <= '0;
    end else begin
      automatic int unsigned n = queued;
      automatic int unsigned b = busy;
      if (snp_fire) begin
        for (int i = 0; i + 1 < QUEUE; i++) queue[i] <= queue[i+1];
        n = n - 1;
      end
      if (req_valid) begin
        queue[n] <= req_id;
        n = n + 1;
        b = b + 1;
      end
      queued <= n;
      if (rsp_fire && rsp_ok) begin
        pending[s_srsp_id] <= rsp_mask;
        data_seen[s_srsp_id] <= rsp_data;
        dirty_seen[s_srsp_id] <= rsp_dirty;
        if (rsp_done) b = b - 1;
      end
      if (req_valid) begin
        op[req_id] <= req_op;
        targets[req_id] <= req_targets;
        laddr[req_id] <= req_laddr;
        unique_bit[req_id] <= req_unique;
        pending[req_id] <= req_targets;
        data_seen[req_id] <= 1'b0;
        dirty_seen[req_id] <= 1'b0;
      end
      busy <= b;
    end
  end

  // Request contract: a known ID with no snoop in flight, never no target
  a_req_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> int'(req_id) < SLOTS && pending[req_id] == '0 && req_targets != '0);

  // Every request is sent once, in arrival order, with its own fields
  a_snp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_valid |-> queued > 0 && m_snp_id == queue[0]);

  a_snp_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_valid |-> m_snp_opcode == op[m_snp_id] && m_snp_targets == targets[m_snp_id] &&
                      m_snp_addr == {laddr[m_snp_id], slice_id, 6'd0});

  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_valid && !m_snp_ready |=> m_snp_valid &&
      $stable(
      {m_snp_id, m_snp_opcode, m_snp_targets, m_snp_addr}
  ));

  // Sent in the next cycle when nothing is ahead of it
  a_snp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && queued == 0 |=> m_snp_valid && m_snp_id == $past(
      req_id
  ));

  // No idle cycle while requests wait
  a_snp_busy :
  assert property (@(posedge clk) disable iff (!rst_n) queued > 0 |-> m_snp_valid);

  a_srsp_ready :
  assert property (@(posedge clk) s_srsp_ready == (rst_n && init_done));

  // Response outcomes, one cycle later for the line and two for done and
  // errors
  a_dbuf_write :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 dbuf_wr_en == $past(
      rsp_fire && rsp_write
  ) && (!dbuf_wr_en || (dbuf_wr_idx == $past(
      s_srsp_id
  ) && dbuf_wr_data == $past(
      s_srsp_data
  ))));

  a_done :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 done_valid == $past(
      rsp_fire && rsp_done, 2
  ) && (!done_valid || {done_id, done_data, done_dirty} == $past(
      {s_srsp_id, rsp_data, rsp_dirty}, 2
  )));

  a_err :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 err_valid == $past(
      rsp_fire && rsp_code != 4'd0, 2
  ) && (!err_valid || err_rec[55:39] == $past(
      {rsp_code, 1'b0, s_srsp_src, 1'b0, s_srsp_id}, 2
  )));

  // A response that counts as an answer and carries dirty data gives one
  // event in the cycle it is counted, one after its handshake, also when it
  // is logged as ERR_SRSP_DIRTY_SHARED or ERR_SRSP_DIRTY_TWICE. A dropped
  // response gives none.
  a_dirty_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ev_dirty_rsp == $past(
      rsp_fire && rsp_ok && s_srsp_data_valid && s_srsp_dirty
  ));

  a_err_laddr :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_fire && rsp_code != 4'd0 |-> ##2 err_rec[38:0] == $past(
      rsp_laddr, 2
  ));

  // The done line is in the data buffer in the cycle of done
  a_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_data |-> !(dbuf_wr_en && dbuf_wr_idx == done_id));

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> busy == 0 && queued == 0);

  a_idle_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy == 0 && queued == 0 && !rsp_fire && !$past(
      rsp_fire
  ) && !$past(
      rsp_fire, 2
  ) && !req_valid |-> idle);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_snp_valid, s_srsp_ready, dbuf_wr_en, done_valid, err_valid, idle, ev_dirty_rsp}
  ));

endmodule

bind atc_hn_snoop atc_hn_snoop_chk u_chk (.*);
