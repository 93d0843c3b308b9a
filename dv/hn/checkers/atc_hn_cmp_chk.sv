// Bound checker for the completion unit: both handshakes, order and lines
// of the completions, and CompAck

module atc_hn_cmp_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         init_done,
    input logic         req_valid,
    input logic         req_ready,
    input logic [  5:0] req_idx,
    input logic [  4:0] req_node,
    input logic [  7:0] req_txn,
    input logic         req_op,
    input logic [  1:0] req_grant,
    input logic         req_err,
    input logic         dbuf_rd_en,
    input logic [  5:0] dbuf_rd_idx,
    input logic [511:0] dbuf_rd_data,
    input logic         m_cmp_valid,
    input logic         m_cmp_ready,
    input logic [  4:0] m_cmp_node,
    input logic [  7:0] m_cmp_txn_id,
    input logic         m_cmp_opcode,
    input logic [  1:0] m_cmp_state,
    input logic         m_cmp_error,
    input logic [  5:0] m_cmp_home_id,
    input logic [511:0] m_cmp_data,
    input logic         s_ack_valid,
    input logic         s_ack_ready,
    input logic [  5:0] s_ack_home_id,
    input logic         ack_valid,
    input logic [  5:0] ack_idx
);

  localparam int DEPTH = 4;
  localparam int FIELD_W = 6 + 5 + 8 + 1 + 2 + 1;

  logic req_fire;
  logic out_fire;
  logic [FIELD_W-1:0] req_fields;
  logic [FIELD_W-1:0] out_fields;

  assign req_fire = req_valid && req_ready;
  assign out_fire = m_cmp_valid && m_cmp_ready;
  assign req_fields = {req_idx, req_node, req_txn, req_op, req_grant, req_err};
  assign out_fields = {
    m_cmp_home_id, m_cmp_node, m_cmp_txn_id, m_cmp_opcode, m_cmp_state, m_cmp_error
  };

  // Completions taken and not yet sent, oldest first. The line is the one
  // the buffer returned in the cycle after the read.
  logic [FIELD_W-1:0] fields_q[DEPTH];
  logic [511:0] data_q[DEPTH];
  int unsigned count;
  logic fill_pending;
  int unsigned fill_slot;
  logic [FIELD_W-1:0] fields_head;
  logic [511:0] data_head;

  assign fields_head = fields_q[0];
  assign data_head   = (fill_pending && count == 1) ? dbuf_rd_data : data_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= 0;
      fill_pending <= 1'b0;
    end else begin
      automatic int unsigned n = count;
      if (fill_pending) data_q[fill_slot] <= dbuf_rd_data;
      if (out_fire) begin
        for (int i = 0; i + 1 < DEPTH; i++) begin
          fields_q[i] <= fields_q[i+1];
          data_q[i]   <= (fill_pending && fill_slot == i + 1) ? dbuf_rd_data : data_q[i+1];
        end
        n = n - 1;
      end
      if (req_fire) begin
        fields_q[n] <= req_fields;
        fill_slot   <= n;
        n = n + 1;
      end
      fill_pending <= req_fire;
      count <= n;
    end
  end

  // Occupancy: the fresh and the hold stage
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 2);

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready |-> count <= 1);

  // Nothing sent that was not taken, in order, with the line read for it
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) m_cmp_valid |-> count > 0);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> out_fields == fields_head);

  a_line :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> m_cmp_data == data_head);

  // Presented the cycle after it was taken when nothing waits
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_fire && !m_cmp_valid |=> m_cmp_valid && out_fields == $past(
      req_fields
  ));

  // One a cycle without backpressure
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) !m_cmp_valid |-> req_ready);

  a_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_rd_en == req_fire && (!req_fire || dbuf_rd_idx == req_idx));

  // Handshake rules on m_cmp
  a_cmp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmp_valid && !m_cmp_ready |=> m_cmp_valid && $stable(
      out_fields
  ) && $stable(
      m_cmp_data
  ));

  a_cmp_reset :
  assert property (@(posedge clk) !rst_n |=> !m_cmp_valid);

  // Tracker side, checked as the tracker's own rule
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_fields
  ));

  // CompAck
  a_ack_ready :
  assert property (@(posedge clk) s_ack_ready == (rst_n && init_done));

  a_ack_pass :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ack_valid == $past(
      s_ack_valid && s_ack_ready
  ) && (!ack_valid || ack_idx == $past(
      s_ack_home_id
  )));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_cmp_valid, req_ready, ack_valid, s_ack_ready}
  ));

endmodule

bind atc_hn_cmp atc_hn_cmp_chk u_chk (.*);
