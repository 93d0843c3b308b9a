// Bound checker for the memory manager: request contract, init sweep, AXI4
// handshakes and fields, room gating, W order and lines, responses and the
// error ports

module atc_hn_memif_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         init_done,
    input logic [  2:0] slice_id,
    input logic         ar_valid,
    input logic         ar_ready,
    input logic [  5:0] ar_idx,
    input logic [ 38:0] ar_laddr,
    input logic [  3:0] ar_cls,
    input logic         trk_aw_valid,
    input logic         trk_aw_ready,
    input logic [  5:0] trk_aw_idx,
    input logic [ 38:0] trk_aw_laddr,
    input logic [  3:0] trk_aw_cls,
    input logic         bib_aw_valid,
    input logic         bib_aw_ready,
    input logic [  3:0] bib_aw_idx,
    input logic [ 38:0] bib_aw_laddr,
    input logic [  3:0] bib_aw_cls,
    input logic         dbuf_rd_en,
    input logic [  6:0] dbuf_rd_idx,
    input logic [511:0] dbuf_rd_data,
    input logic [ 63:0] dbuf_rd_strb,
    input logic         dbuf_wr_en,
    input logic [  6:0] dbuf_wr_idx,
    input logic [511:0] dbuf_wr_data,
    input logic         rd_done_valid,
    input logic [  6:0] rd_done_id,
    input logic         rd_done_err,
    input logic         wr_done_valid,
    input logic [  6:0] wr_done_id,
    input logic         wr_done_err,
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
    input logic         idle,
    input logic         err_valid,
    input logic [ 55:0] err_rec,
    input logic         wr_err_valid,
    input logic [ 55:0] wr_err_rec,
    // Internal: the write chosen for AW
    input logic         aw_load,
    input logic [  6:0] aw_load_slot
);

  localparam int SLOTS = 80;
  localparam int QUEUE = 128;

  // Slot states: requested, presented on AR or AW, answered
  typedef enum logic [1:0] {
    FREE,
    WAITING,
    ISSUED
  } slot_state_t;

  slot_state_t rd_state[SLOTS];
  slot_state_t wr_state[SLOTS];
  logic [38:0] laddr[SLOTS];
  logic [3:0] cls[SLOTS];

  logic ar_fire;
  logic trk_aw_fire;
  logic bib_aw_fire;
  logic [6:0] bib_slot;
  logic ar_new;
  logic aw_new;
  logic w_fire;
  logic r_fire;
  logic b_fire;

  assign ar_fire = ar_valid && ar_ready;
  assign trk_aw_fire = trk_aw_valid && trk_aw_ready;
  assign bib_aw_fire = bib_aw_valid && bib_aw_ready;
  assign bib_slot = 7'd64 + 7'(bib_aw_idx);
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  // A new AR or AW is one presented for the first time
  logic ar_seen;
  logic aw_seen;

  // Room bits and read request of the cycle before
  logic [15:0] arroom_last;
  logic [15:0] awroom_last;
  logic [5:0] ar_idx_last;
  logic [3:0] ar_cls_last;

  always_ff @(posedge clk) begin
    arroom_last <= m_axi_arroom;
    awroom_last <= m_axi_awroom;
    ar_idx_last <= ar_idx;
    ar_cls_last <= ar_cls;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_seen <= 1'b0;
      aw_seen <= 1'b0;
    end else begin
      ar_seen <= m_axi_arvalid && !m_axi_arready;
      aw_seen <= m_axi_awvalid && !m_axi_awready;
    end
  end

  assign ar_new = m_axi_arvalid && !ar_seen;
  assign aw_new = m_axi_awvalid && !aw_seen;

  // Room: some slot waits whose class has room. A request is presented the
  // cycle after it is chosen, so the one on the port no longer waits.
  logic rd_room_waiting;
  logic wr_room_waiting;

  // Room fell: some slot waits whose class had room in the cycle before and
  // has none now. A request chosen then is not presented now.
  logic rd_room_fell;
  logic wr_room_fell;

  always_comb begin
    rd_room_waiting = 1'b0;
    wr_room_waiting = 1'b0;
    rd_room_fell = 1'b0;
    wr_room_fell = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (rd_state[s] == WAITING && m_axi_arroom[cls[s]] &&
          !(m_axi_arvalid && int'(m_axi_arid) == s)) begin
        rd_room_waiting = 1'b1;
      end
      if (wr_state[s] == WAITING && m_axi_awroom[cls[s]] &&
          !(m_axi_awvalid && int'(m_axi_awid) == s)) begin
        wr_room_waiting = 1'b1;
      end
      if (rd_state[s] == WAITING && arroom_last[cls[s]] && !m_axi_arroom[cls[s]]) begin
        rd_room_fell = 1'b1;
      end
      if (wr_state[s] == WAITING && awroom_last[cls[s]] && !m_axi_awroom[cls[s]]) begin
        wr_room_fell = 1'b1;
      end
    end
  end

  // Writes in the order their AWs are first presented, the reads of their
  // lines, and lines read
  logic [6:0] aw_order[QUEUE];
  int unsigned aw_count;
  logic [511:0] line_q[QUEUE];
  logic [63:0] strb_q[QUEUE];
  int unsigned line_count;
  logic read_pending;

  // The error record each R and B with SLVERR or DECERR must give, one cycle
  // after its handshake: code, node 0, the slot as ID and the slot's line
  logic [55:0] r_err_expect;
  logic [55:0] b_err_expect;

  assign r_err_expect = {4'd3, 5'd0, 1'b0, m_axi_rid[6:0], laddr[m_axi_rid[6:0]]};
  assign b_err_expect = {4'd4, 5'd0, 1'b0, m_axi_bid[6:0], laddr[m_axi_bid[6:0]]};

  // Errors reported and errors due, counted from reset
  int unsigned rd_errs_due;
  int unsigned wr_errs_due;
  int unsigned rd_errs_seen;
  int unsigned wr_errs_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        rd_state[s] <= FREE;
        wr_state[s] <= FREE;
      end
      aw_count <= 0;
      line_count <= 0;
      read_pending <= 1'b0;
      rd_errs_due <= 0;
      wr_errs_due <= 0;
      rd_errs_seen <= 0;
      wr_errs_seen <= 0;
    end else begin
      automatic int unsigned n;

      if (ar_fire) begin
        rd_state[7'(ar_idx)] <= WAITING;
        laddr[7'(ar_idx)] <= ar_laddr;
        cls[7'(ar_idx)] <= ar_cls;
      end
      if (trk_aw_fire) begin
        wr_state[7'(trk_aw_idx)] <= WAITING;
        laddr[7'(trk_aw_idx)] <= trk_aw_laddr;
        cls[7'(trk_aw_idx)] <= trk_aw_cls;
      end
      if (bib_aw_fire) begin
        wr_state[bib_slot] <= WAITING;
        laddr[bib_slot] <= bib_aw_laddr;
        cls[bib_slot] <= bib_aw_cls;
      end
      if (ar_new) rd_state[m_axi_arid[6:0]] <= ISSUED;
      if (aw_new) wr_state[m_axi_awid[6:0]] <= ISSUED;
      if (r_fire) rd_state[m_axi_rid[6:0]] <= FREE;
      if (b_fire) wr_state[m_axi_bid[6:0]] <= FREE;

      // AW order
      n = aw_count;
      if (dbuf_rd_en) begin
        for (int i = 0; i + 1 < QUEUE; i++) aw_order[i] <= aw_order[i+1];
        n = n - 1;
      end
      if (aw_new) begin
        aw_order[n] <= m_axi_awid[6:0];
        n = n + 1;
      end
      aw_count <= n;

      // Lines returned by the data buffer, in read order
      n = line_count;
      if (w_fire) begin
        for (int i = 0; i + 1 < QUEUE; i++) begin
          line_q[i] <= line_q[i+1];
          strb_q[i] <= strb_q[i+1];
        end
        n = n - 1;
      end
      if (read_pending) begin
        line_q[n] <= dbuf_rd_data;
        strb_q[n] <= dbuf_rd_strb;
        n = n + 1;
      end
      line_count   <= n;
      read_pending <= dbuf_rd_en;

      // Error events, for the count at idle
      if (r_fire && m_axi_rresp[1]) rd_errs_due <= rd_errs_due + 1;
      if (b_fire && m_axi_bresp[1]) wr_errs_due <= wr_errs_due + 1;
      if (err_valid) rd_errs_seen <= rd_errs_seen + 1;
      if (wr_err_valid) wr_errs_seen <= wr_errs_seen + 1;
    end
  end

  // Request contract: a slot has one read and one write at most
  a_ar_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> rd_state[7'(ar_idx)] == FREE);

  a_trk_aw_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_aw_fire |-> wr_state[7'(trk_aw_idx)] == FREE);

  a_bib_aw_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) bib_aw_fire |-> wr_state[bib_slot] == FREE);

  // Reset and init sweep: nothing is taken or presented until the filter
  // sweep is done, and requests, R and B are taken in every cycle after
  a_reset_ready_low :
  assert property (@(posedge clk)
      !rst_n |-> !(ar_ready || trk_aw_ready || bib_aw_ready || m_axi_rready || m_axi_bready));

  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !(ar_ready || trk_aw_ready || bib_aw_ready || m_axi_rready || m_axi_bready ||
                       m_axi_arvalid || m_axi_awvalid || m_axi_wvalid));

  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> ar_ready && trk_aw_ready && bib_aw_ready && m_axi_rready && m_axi_bready);

  // AXI4 handshakes
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_aruser}
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awuser}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb}
  ));

  a_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arlen == 8'd0 && m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 && !m_axi_arlock &&
      m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0 && m_axi_arqos == 4'd0 &&
      m_axi_awlen == 8'd0 && m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 && !m_axi_awlock &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 && m_axi_awqos == 4'd0 && m_axi_wlast);

  // A new AR or AW is a waiting request of its slot, with its line and
  // class, presented only in a cycle in which its class has room
  a_ar_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_new |-> m_axi_arid < 8'd64 && rd_state[m_axi_arid[6:0]] == WAITING &&
      m_axi_araddr == {laddr[m_axi_arid[6:0]], slice_id, 6'd0} &&
      m_axi_aruser == cls[m_axi_arid[6:0]]);

  a_aw_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_new |-> m_axi_awid < 8'd80 && wr_state[m_axi_awid[6:0]] == WAITING &&
      m_axi_awaddr == {laddr[m_axi_awid[6:0]], slice_id, 6'd0} &&
      m_axi_awuser == cls[m_axi_awid[6:0]]);

  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_new |-> m_axi_arroom[m_axi_aruser]);

  a_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> m_axi_awroom[m_axi_awuser]);

  // A class with room is never held up by one without: a free AR port with
  // a read waiting that has room presents one in the next cycle, unless the
  // room of a waiting read fell in between. A read left unpresented that way
  // must not hold the port, so the property applies again in that cycle.
  a_ar_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_room_waiting && (!m_axi_arvalid || m_axi_arready) |=> m_axi_arvalid || rd_room_fell);

  // The W queue holds the writes presented on AW whose line is not read yet,
  // and a new AW is chosen only while it has room for one more after this
  // cycle's new AW
  a_aw_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_room_waiting && (!m_axi_awvalid || m_axi_awready) && aw_count + 32'(aw_new) < 4
      |=> m_axi_awvalid || wr_room_fell);

  // Latency: AR in the cycle after the request on an idle port, if the class
  // still has room then
  a_ar_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire && m_axi_arroom[ar_cls] && !rd_room_waiting && (!m_axi_arvalid || m_axi_arready)
      |=> m_axi_arroom[ar_cls_last] ? m_axi_arvalid && m_axi_arid == {2'b00, ar_idx_last} :
          !m_axi_arvalid);

  // W: lines read in the order the AWs are first presented, and each W
  // carries the line read for it
  a_w_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_rd_en |-> (aw_count > 0 && dbuf_rd_idx == aw_order[0]) ||
                     (aw_count == 0 && aw_new && dbuf_rd_idx == m_axi_awid[6:0]));

  a_aw_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 aw_new |-> $past(
      aw_load
  ) && m_axi_awid[6:0] == $past(
      aw_load_slot
  ));

  a_w_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> line_count > 0 || read_pending);

  a_w_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> (line_count > 0 && m_axi_wdata == line_q[0] && m_axi_wstrb == strb_q[0]) ||
                 (line_count == 0 && read_pending && m_axi_wdata == dbuf_rd_data &&
                  m_axi_wstrb == dbuf_rd_strb));

  // Responses: R and B name a slot that waits for them
  a_r_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> m_axi_rid < 8'd64 && rd_state[m_axi_rid[6:0]] == ISSUED);

  a_b_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fire |-> m_axi_bid < 8'd80 && wr_state[m_axi_bid[6:0]] == ISSUED);

  a_r_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_done_valid == r_fire && dbuf_wr_en == r_fire &&
      (!r_fire || (rd_done_id == m_axi_rid[6:0] && dbuf_wr_idx == m_axi_rid[6:0] &&
                   dbuf_wr_data == m_axi_rdata && rd_done_err == m_axi_rresp[1])));

  a_b_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_done_valid == b_fire &&
      (!b_fire || (wr_done_id == m_axi_bid[6:0] && wr_done_err == m_axi_bresp[1])));

  // Errors: every R with SLVERR or DECERR gives exactly one read error event,
  // and every such B exactly one write error event, each in the cycle after
  // its handshake with its own record, and no event comes without one. A
  // read and a write error of one cycle are both reported, in every cycle.
  a_rd_err :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 err_valid == $past(
      r_fire && m_axi_rresp[1]
  ) && (!err_valid || err_rec == $past(
      r_err_expect
  )));

  a_wr_err :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 wr_err_valid == $past(
      b_fire && m_axi_bresp[1]
  ) && (!wr_err_valid || wr_err_rec == $past(
      b_err_expect
  )));

  // None due in the first cycle out of reset, when nothing was taken before
  a_err_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !err_valid && !wr_err_valid);

  // Every error due has been reported once the manager is idle
  a_err_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> rd_errs_seen == rd_errs_due && wr_errs_seen == wr_errs_due);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> aw_count == 0 && line_count == 0 && !read_pending);

  for (genvar s = 0; s < SLOTS; s++) begin : g_idle
    a_idle_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        idle |-> rd_state[s] == FREE && wr_state[s] == FREE);
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_axi_arvalid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_rready,
        m_axi_bready,
        dbuf_rd_en,
        idle,
        err_valid,
        wr_err_valid
      }
  ));

endmodule

bind atc_hn_memif atc_hn_memif_chk u_chk (.*);
