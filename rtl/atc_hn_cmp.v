// Completion unit. A completion taken from the tracker reads its line from the
// data buffer in the same cycle and is presented on m_cmp in the next, with the
// line straight from the buffer's read register. When m_cmp stalls while a new
// completion is taken, we copy the stalled one and its line into a hold stage
// first, so the buffer register can take the next read and one completion a
// cycle is kept up without ever dropping one. CompAck is passed on registered.

module atc_hn_cmp (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // Completions from the tracker
    input  wire       req_valid,
    output wire       req_ready,
    input  wire [5:0] req_idx,
    input  wire [4:0] req_node,
    input  wire [7:0] req_txn,
    input  wire       req_op,
    input  wire [1:0] req_grant,
    input  wire       req_err,

    // Data buffer read
    output wire         dbuf_rd_en,
    output wire [  5:0] dbuf_rd_idx,
    input  wire [511:0] dbuf_rd_data,

    // Completion channel
    output wire         m_cmp_valid,
    input  wire         m_cmp_ready,
    output wire [  4:0] m_cmp_node,
    output wire [  7:0] m_cmp_txn_id,
    output wire         m_cmp_opcode,
    output wire [  1:0] m_cmp_state,
    output wire         m_cmp_error,
    output wire [  5:0] m_cmp_home_id,
    output wire [511:0] m_cmp_data,

    // CompAck
    input  wire       s_ack_valid,
    output wire       s_ack_ready,
    input  wire [5:0] s_ack_home_id,
    output wire       ack_valid,
    output wire [5:0] ack_idx
);

  `include "atc_hn_defs.vh"

  // Completion fields without the line: idx, node, txn, op, grant, err
  localparam FIELD_W = HN_TRK_W + HN_NODE_W + HN_TXN_W + 1 + HN_GRANT_W + 1;

  // Line on the buffer's read register
  reg                  fresh_valid_reg;
  reg                  fresh_valid_next;
  reg  [  FIELD_W-1:0] fresh_fields_reg;
  reg  [  FIELD_W-1:0] fresh_fields_next;

  // Older completion with its own copy of the line
  reg                  hold_valid_reg;
  reg                  hold_valid_next;
  reg  [  FIELD_W-1:0] hold_fields_reg;
  reg  [HN_LINE_W-1:0] hold_data_reg;
  reg                  hold_load;

  reg                  ack_valid_reg;
  reg  [ HN_TRK_W-1:0] ack_idx_reg;

  wire                 req_fire;
  wire                 out_fire;
  wire [  FIELD_W-1:0] req_fields;
  wire [  FIELD_W-1:0] out_fields;

  assign req_ready = rst_n && !hold_valid_reg;
  assign req_fire = req_valid && req_ready;
  assign req_fields = {req_idx, req_node, req_txn, req_op, req_grant, req_err};

  assign dbuf_rd_en = req_fire;
  assign dbuf_rd_idx = req_idx;

  // Presented completion
  assign m_cmp_valid = hold_valid_reg || fresh_valid_reg;
  assign out_fields = hold_valid_reg ? hold_fields_reg : fresh_fields_reg;
  assign m_cmp_data = hold_valid_reg ? hold_data_reg : dbuf_rd_data;
  assign out_fire = m_cmp_valid && m_cmp_ready;
  assign {m_cmp_home_id, m_cmp_node, m_cmp_txn_id, m_cmp_opcode, m_cmp_state, m_cmp_error} =
      out_fields;

  // Stages
  // A new completion is taken only while the hold stage is empty. The fresh
  // one moves into the hold stage when it stalls and a new read is made.
  always @* begin
    fresh_valid_next = fresh_valid_reg;
    fresh_fields_next = fresh_fields_reg;
    hold_valid_next = hold_valid_reg;
    hold_load = 1'b0;
    if (hold_valid_reg) begin
      if (out_fire) begin
        hold_valid_next = 1'b0;
      end
    end else if (fresh_valid_reg && !out_fire) begin
      if (req_fire) begin
        hold_load = 1'b1;
        hold_valid_next = 1'b1;
        fresh_fields_next = req_fields;
      end
    end else begin
      fresh_valid_next = req_fire;
      if (req_fire) begin
        fresh_fields_next = req_fields;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_valid_reg <= 1'b0;
      hold_valid_reg  <= 1'b0;
    end else begin
      fresh_valid_reg <= fresh_valid_next;
      hold_valid_reg  <= hold_valid_next;
    end
  end

  always @(posedge clk) begin
    fresh_fields_reg <= fresh_fields_next;
    if (hold_load) begin
      hold_fields_reg <= fresh_fields_reg;
      hold_data_reg   <= dbuf_rd_data;
    end
  end

  // CompAck
  assign s_ack_ready = rst_n && init_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_valid_reg <= 1'b0;
    end else begin
      ack_valid_reg <= s_ack_valid && s_ack_ready;
    end
  end

  always @(posedge clk) begin
    ack_idx_reg <= s_ack_home_id;
  end

  assign ack_valid = ack_valid_reg;
  assign ack_idx   = ack_idx_reg;

endmodule
