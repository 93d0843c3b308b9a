// Handshake rules and request bookkeeping on every port of the home node

module atc_hn_ports_chk #(
    parameter int SET_W = 10
) (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] slice_id,
    input logic         irq,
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
    input logic [  1:0] s_srsp_state,
    input logic         s_srsp_data_valid,
    input logic         s_srsp_dirty,
    input logic [511:0] s_srsp_data,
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
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  7:0] m_axi_arid,
    input logic [ 47:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arlock,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic [  3:0] m_axi_arqos,
    input logic [  3:0] m_axi_aruser,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  7:0] m_axi_rid,
    input logic [511:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  7:0] m_axi_awid,
    input logic [ 47:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awlock,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic [  3:0] m_axi_awqos,
    input logic [  3:0] m_axi_awuser,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [511:0] m_axi_wdata,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  7:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic [ 15:0] m_axi_arroom,
    input logic [ 15:0] m_axi_awroom,
    input logic         s_apb_pready
);

  localparam int OP_READ_SHARED = 0;
  localparam int OP_READ_UNIQUE = 1;
  localparam int OP_UPGRADE = 2;

  logic req_fire;
  logic snp_fire;
  logic srsp_fire;
  logic cmp_fire;
  logic ack_fire;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic any_fire;

  assign req_fire = s_req_valid && s_req_ready;
  assign snp_fire = m_snp_valid && m_snp_ready;
  assign srsp_fire = s_srsp_valid && s_srsp_ready;
  assign cmp_fire = m_cmp_valid && m_cmp_ready;
  assign ack_fire = s_ack_valid && s_ack_ready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign any_fire = req_fire || snp_fire || srsp_fire || cmp_fire || ack_fire || ar_fire || r_fire
      || aw_fire || w_fire || b_fire;

  // Valid held until ready, with stable fields
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_req_valid && !s_req_ready |=> s_req_valid
      && $stable({s_req_opcode, s_req_src, s_req_txn_id, s_req_addr, s_req_cls, s_req_data, s_req_strb}));
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_snp_valid && !m_snp_ready |=> m_snp_valid
      && $stable({m_snp_opcode, m_snp_targets, m_snp_addr, m_snp_id}));
  a_srsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_srsp_valid && !s_srsp_ready |=> s_srsp_valid
      && $stable({s_srsp_src, s_srsp_id, s_srsp_state, s_srsp_data_valid, s_srsp_dirty, s_srsp_data}));
  a_cmp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_cmp_valid && !m_cmp_ready |=> m_cmp_valid
      && $stable({m_cmp_node, m_cmp_txn_id, m_cmp_opcode, m_cmp_state, m_cmp_error, m_cmp_home_id, m_cmp_data}));
  a_ack_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_ack_valid && !s_ack_ready |=> s_ack_valid && $stable(s_ack_home_id));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid
      && $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_aruser}));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable({m_axi_rid, m_axi_rdata, m_axi_rresp}));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid
      && $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awuser}));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable({m_axi_bid, m_axi_bresp}));

  // Message fields
  a_snp_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_snp_valid |-> m_snp_targets != 0 && m_snp_opcode <= 2'd2 && m_snp_addr[8:6] == slice_id
      && m_snp_addr[5:0] == 6'd0);
  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen == 8'd0 && m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01
      && !m_axi_arlock && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0 && m_axi_arqos == 4'd0
      && m_axi_araddr[8:6] == slice_id && m_axi_araddr[5:0] == 6'd0);
  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen == 8'd0 && m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01
      && !m_axi_awlock && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 && m_axi_awqos == 4'd0
      && m_axi_awaddr[8:6] == slice_id && m_axi_awaddr[5:0] == 6'd0);
  a_tracker_slot :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid < 8'd64);
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_awvalid |-> m_axi_awid < 8'd80) and (m_snp_valid |-> m_snp_id < 7'd80));

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast);
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({m_snp_valid, m_cmp_valid, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, s_req_ready,
                 s_srsp_ready, s_ack_ready, m_axi_rready, m_axi_bready}));

  // A room bit promises that the next cycle's request of its class is taken
  logic [15:0] room_last;
  logic room_live;

  always_ff @(posedge clk) begin
    room_last <= s_req_room;
    room_live <= rst_n;
  end

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    room_live && s_req_valid && room_last[s_req_cls] |-> s_req_ready);

  // READY low means two requests wait in the holding buffer, and then no class has room
  a_room_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) !s_req_ready |-> s_req_room == 16'h0000);

  // A slice access is first presented only while its class has room at the
  // slice, and then held to its handshake whatever the room bit does
  logic ar_holding;
  logic aw_holding;

  always_ff @(posedge clk) begin
    ar_holding <= rst_n && m_axi_arvalid && !m_axi_arready;
    aw_holding <= rst_n && m_axi_awvalid && !m_axi_awready;
  end

  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !ar_holding |-> m_axi_arroom[m_axi_aruser]);
  a_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !aw_holding |-> m_axi_awroom[m_axi_awuser]);

  // Reset, init sweep, and the readies that stay high afterwards
  int unsigned since_reset = 0;
  int unsigned in_reset = 0;
  logic init_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
      in_reset <= in_reset + 1;
      init_seen <= 1'b0;
      if (in_reset > 1 && (any_fire || s_req_ready || s_srsp_ready || s_ack_ready || m_axi_rready
                           || m_axi_bready || s_apb_pready || m_snp_valid || m_cmp_valid
                           || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || s_req_room != 0 || irq))
        $error("ports: a ready, valid, room or irq output is high in reset");
    end else begin
      in_reset <= 0;
      since_reset <= since_reset + 1;
      if (any_fire && since_reset < (1 << SET_W))
        $error("ports: transfer %0d cycles after reset, before the filter's init sweep can end",
               since_reset);
      if (s_req_room != 0 && since_reset < (1 << SET_W))
        $error("ports: room bits high %0d cycles after reset, before the filter's init sweep can end",
               since_reset);
      if (req_fire) init_seen <= 1'b1;
      if (init_seen && !(s_srsp_ready && s_ack_ready && m_axi_rready && m_axi_bready))
        $error("ports: s_srsp_ready, s_ack_ready, rready or bready low after init");
    end
  end

  // Requests open per node and transaction ID, CompAcks owed per home ID
  bit open_req[32][256];
  int open_op[32][256];
  bit ack_owed[64];
  // CompAcks sent on purpose outside the requester rules, set by the testbench
  int unsigned crafted_acks;
  int unsigned crafted_seen;
  int unsigned open_count;
  int unsigned owed_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (open_req[n, t]) open_req[n][t] <= 1'b0;
      foreach (ack_owed[h]) ack_owed[h] <= 1'b0;
      crafted_seen <= crafted_acks;
      open_count <= 0;
      owed_count <= 0;
    end else begin
      int opened;
      int closed;
      int owed;
      int paid;
      int op;
      opened = 0;
      closed = 0;
      owed = 0;
      paid = 0;
      if (req_fire) begin
        if (open_req[s_req_src][s_req_txn_id])
          $error("ports: node %0d reused transaction ID %0d while it was open", s_req_src, s_req_txn_id);
        open_req[s_req_src][s_req_txn_id] <= 1'b1;
        open_op[s_req_src][s_req_txn_id] <= int'(s_req_opcode);
        opened = 1;
      end
      if (cmp_fire) begin
        if (!open_req[m_cmp_node][m_cmp_txn_id]) begin
          $error("ports: completion to node %0d transaction %0d, which has no open request",
                 m_cmp_node, m_cmp_txn_id);
        end else begin
          op = open_op[m_cmp_node][m_cmp_txn_id];
          open_req[m_cmp_node][m_cmp_txn_id] <= 1'b0;
          closed = 1;
          if (!m_cmp_error && (op == OP_READ_SHARED || op == OP_READ_UNIQUE || op == OP_UPGRADE)) begin
            if (ack_owed[m_cmp_home_id])
              $error("ports: completion with home ID %0d while its CompAck is owed", m_cmp_home_id);
            ack_owed[m_cmp_home_id] <= 1'b1;
            owed = 1;
          end
        end
      end
      if (ack_fire) begin
        if (!ack_owed[s_ack_home_id]) begin
          if (crafted_seen < crafted_acks) crafted_seen <= crafted_seen + 1;
          else $error("ports: CompAck with home ID %0d, which no completion carried", s_ack_home_id);
        end else begin
          ack_owed[s_ack_home_id] <= 1'b0;
          paid = 1;
        end
      end
      open_count <= open_count + opened - closed;
      owed_count <= owed_count + owed - paid;
    end
  end

  final begin
    $display("ports: %0d requests without completion, %0d CompAcks owed", open_count, owed_count);
    a_ports_drained : assert (open_count == 0 && owed_count == 0);
  end

endmodule

bind atc_hn atc_hn_ports_chk #(.SET_W(SET_W)) u_ports_chk (.*);
