// Memory manager on the AXI4 port to the slice. Read and write requests are
// kept per slot, and each cycle one AR and one AW are chosen round-robin among
// the slots whose class has room at the slice. A request that finds nothing
// waiting and its output free goes out in the next cycle. We present a chosen
// request only if its class still has room in that cycle, and otherwise put it
// back to wait, so a class without room never holds up another. W follows AW
// order through a short queue of slots: the line is read from the data buffer
// when the AW is first presented, not when it is accepted, so the slice may
// take AW and W in either order. R data goes straight into the data buffer. A read
// error and a write error each have an error port of their own, so both of one
// cycle are reported.

module atc_hn_memif (
    input wire       clk,
    input wire       rst_n,
    input wire       init_done,
    input wire [2:0] slice_id,

    // Reads, tracker slots
    input  wire        ar_valid,
    output wire        ar_ready,
    input  wire [ 5:0] ar_idx,
    input  wire [38:0] ar_laddr,
    input  wire [ 3:0] ar_cls,
    // Writes, tracker slots
    input  wire        trk_aw_valid,
    output wire        trk_aw_ready,
    input  wire [ 5:0] trk_aw_idx,
    input  wire [38:0] trk_aw_laddr,
    input  wire [ 3:0] trk_aw_cls,
    // Writes, BIB entries
    input  wire        bib_aw_valid,
    output wire        bib_aw_ready,
    input  wire [ 3:0] bib_aw_idx,
    input  wire [38:0] bib_aw_laddr,
    input  wire [ 3:0] bib_aw_cls,

    // Data buffer
    output wire         dbuf_rd_en,
    output wire [  6:0] dbuf_rd_idx,
    input  wire [511:0] dbuf_rd_data,
    input  wire [ 63:0] dbuf_rd_strb,
    output wire         dbuf_wr_en,
    output wire [  6:0] dbuf_wr_idx,
    output wire [511:0] dbuf_wr_data,

    // Slice responses per slot
    output wire       rd_done_valid,
    output wire [6:0] rd_done_id,
    output wire       rd_done_err,
    output wire       wr_done_valid,
    output wire [6:0] wr_done_id,
    output wire       wr_done_err,

    // Manager read address
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  7:0] m_axi_arid,
    output wire [ 47:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire [  3:0] m_axi_arqos,
    output wire [  3:0] m_axi_aruser,
    // Manager read data
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    // IDs are slots, below 128, and every read is one beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  7:0] m_axi_rid,
    input  wire [511:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    // Manager write address
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  7:0] m_axi_awid,
    output wire [ 47:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire [  3:0] m_axi_awqos,
    output wire [  3:0] m_axi_awuser,
    // Manager write data
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [511:0] m_axi_wdata,
    output wire [ 63:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    // Manager write response
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  7:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Per-class room at the slice
    input wire [15:0] m_axi_arroom,
    input wire [15:0] m_axi_awroom,

    output wire        idle,
    // Slice read errors
    output wire        err_valid,
    output wire [55:0] err_rec,

    // Slice write errors, apart from the read errors on err_*
    output wire        wr_err_valid,
    output wire [55:0] wr_err_rec
);

  `include "atc_hn_defs.vh"
  `include "atc_hn_slot.vh"

  localparam [7:0] BURST_LEN = 8'd0;
  localparam [2:0] BURST_SIZE = 3'd6;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam [HN_SID_W-1:0] LAST_SLOT = HN_SLOTS - 1;
  localparam WQ_DEPTH = 4;
  localparam WQ_W = 2;

  // Lowest requesting slot at or after start, else the lowest one, with a
  // found flag on top
  function [HN_SID_W:0] pick_slot;
    input [HN_SLOTS-1:0] request;
    input [HN_SID_W-1:0] start;
    integer i;
    begin
      pick_slot = {(HN_SID_W + 1) {1'b0}};
      for (i = HN_SLOTS - 1; i >= 0; i = i - 1) begin
        if (request[i]) begin
          pick_slot = {1'b1, i[HN_SID_W-1:0]};
        end
      end
      for (i = HN_SLOTS - 1; i >= 0; i = i - 1) begin
        if (request[i] && (i >= start)) begin
          pick_slot = {1'b1, i[HN_SID_W-1:0]};
        end
      end
    end
  endfunction

  // Fixed burst attributes
  assign m_axi_arlen   = BURST_LEN;
  assign m_axi_arsize  = BURST_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = CACHE_MODIFIABLE;
  assign m_axi_arprot  = 3'd0;
  assign m_axi_arqos   = 4'd0;
  assign m_axi_awlen   = BURST_LEN;
  assign m_axi_awsize  = BURST_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CACHE_MODIFIABLE;
  assign m_axi_awprot  = 3'd0;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_wlast   = 1'b1;

  // Slot table
  reg     [  HN_LADDR_W-1:0] laddr_reg          [0:HN_SLOTS-1];
  reg     [    HN_CLS_W-1:0] cls_reg            [0:HN_SLOTS-1];
  reg     [      HN_TRK-1:0] rd_wait_reg;
  reg     [      HN_TRK-1:0] rd_out_reg;
  reg     [    HN_SLOTS-1:0] wr_wait_reg;
  reg     [    HN_SLOTS-1:0] wr_out_reg;
  wire                       take_en;

  // Requests of this cycle
  wire                       ar_fire;
  wire                       trk_aw_fire;
  wire                       bib_aw_fire;
  wire    [    HN_SID_W-1:0] bib_slot;
  wire    [    HN_SID_W-1:0] ar_slot;
  wire    [    HN_SID_W-1:0] trk_aw_slot;

  // AR choice and output
  reg     [      HN_TRK-1:0] rd_ready;
  wire    [      HN_SID_W:0] ar_pick;
  wire                       ar_free;
  wire                       ar_from_table;
  wire                       ar_bypass;
  wire                       ar_back;
  reg     [    HN_SID_W-1:0] ar_ptr_reg;
  reg                        arvalid_reg;
  reg                        ar_shown_reg;
  reg     [    HN_SID_W-1:0] arid_reg;
  reg     [  HN_LADDR_W-1:0] ar_laddr_reg;
  reg     [    HN_CLS_W-1:0] ar_cls_reg;

  // AW choice and output
  reg     [    HN_SLOTS-1:0] wr_ready;
  wire    [      HN_SID_W:0] aw_pick;
  wire                       aw_first;
  wire                       aw_back;
  wire                       wq_room;
  wire                       aw_free;
  wire                       aw_from_table;
  wire                       trk_aw_room;
  wire                       bib_aw_room;
  wire                       aw_bypass_trk;
  wire                       aw_bypass_bib;
  wire                       aw_load;
  reg     [    HN_SID_W-1:0] aw_load_slot;
  reg     [  HN_LADDR_W-1:0] aw_load_laddr;
  reg     [    HN_CLS_W-1:0] aw_load_cls;
  reg                        bib_turn_reg;
  reg     [    HN_SID_W-1:0] aw_ptr_reg;
  reg                        awvalid_reg;
  reg                        aw_shown_reg;
  reg     [    HN_SID_W-1:0] awid_reg;
  reg     [  HN_LADDR_W-1:0] aw_laddr_reg;
  reg     [    HN_CLS_W-1:0] aw_cls_reg;

  // W queue and stages
  reg     [    HN_SID_W-1:0] wq_reg             [0:WQ_DEPTH-1];
  reg     [        WQ_W-1:0] wq_head_reg;
  reg     [        WQ_W-1:0] wq_tail_reg;
  reg     [          WQ_W:0] wq_count_reg;
  wire                       wq_empty;
  wire                       w_read;
  wire                       wq_push;
  wire                       wq_pop;
  wire                       w_fire;
  reg                        w_fresh_valid_reg;
  reg                        w_fresh_valid_next;
  reg                        w_hold_valid_reg;
  reg                        w_hold_valid_next;
  reg                        w_hold_load;
  reg     [   HN_LINE_W-1:0] w_hold_data_reg;
  reg     [   HN_STRB_W-1:0] w_hold_strb_reg;

  // Responses and errors
  wire                       r_fire;
  wire                       b_fire;
  wire                       r_err;
  wire                       b_err;
  wire    [    HN_SID_W-1:0] r_slot;
  wire    [    HN_SID_W-1:0] b_slot;
  wire    [HN_ERR_REC_W-1:0] r_err_rec;
  wire    [HN_ERR_REC_W-1:0] b_err_rec;
  reg                        rd_err_valid_reg;
  reg     [HN_ERR_REC_W-1:0] rd_err_rec_reg;
  reg                        wr_err_valid_reg;
  reg     [HN_ERR_REC_W-1:0] wr_err_rec_reg;
  integer                    slot;

  // Requests are always taken once the filter sweep is done, because a slot
  // has at most one read and one write
  assign take_en = init_done && rst_n;
  assign ar_ready = take_en;
  assign trk_aw_ready = take_en;
  assign bib_aw_ready = take_en;
  assign ar_fire = ar_valid && take_en;
  assign trk_aw_fire = trk_aw_valid && take_en;
  assign bib_aw_fire = bib_aw_valid && take_en;
  assign ar_slot = {1'b0, ar_idx};
  assign trk_aw_slot = {1'b0, trk_aw_idx};
  assign bib_slot = HN_BIB_BASE | {{(HN_SID_W - HN_BIB_W) {1'b0}}, bib_aw_idx};

  // AR choice
  always @* begin
    for (slot = 0; slot < HN_TRK; slot = slot + 1) begin
      rd_ready[slot] = rd_wait_reg[slot] && m_axi_arroom[cls_reg[slot]];
    end
  end

  assign ar_pick = pick_slot({{(HN_SLOTS - HN_TRK) {1'b0}}, rd_ready}, ar_ptr_reg);
  assign ar_free = !m_axi_arvalid || m_axi_arready;
  assign ar_from_table = ar_free && ar_pick[HN_SID_W];
  assign ar_bypass = ar_free && !ar_pick[HN_SID_W] && ar_fire && m_axi_arroom[ar_cls];
  assign ar_back = arvalid_reg && !m_axi_arvalid;

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg  <= 1'b0;
      ar_shown_reg <= 1'b0;
      ar_ptr_reg   <= {HN_SID_W{1'b0}};
    end else begin
      if (ar_free) begin
        arvalid_reg <= ar_from_table || ar_bypass;
      end
      ar_shown_reg <= m_axi_arvalid && !m_axi_arready;
      if (ar_from_table) begin
        ar_ptr_reg <= (ar_pick[HN_SID_W-1:0] == HN_TRK - 1) ? {HN_SID_W{1'b0}} :
            ar_pick[HN_SID_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_from_table) begin
      arid_reg <= ar_pick[HN_SID_W-1:0];
      ar_laddr_reg <= laddr_reg[slot_index(ar_pick[HN_SID_W-1:0])];
      ar_cls_reg <= cls_reg[slot_index(ar_pick[HN_SID_W-1:0])];
    end else if (ar_bypass) begin
      arid_reg <= ar_slot;
      ar_laddr_reg <= ar_laddr;
      ar_cls_reg <= ar_cls;
    end
  end

  // Room is looked at again in the cycle the read would first be presented,
  // because the bit may have fallen since the read was chosen. Once presented
  // it stays.
  assign m_axi_arvalid = arvalid_reg && (ar_shown_reg || m_axi_arroom[ar_cls_reg]);
  assign m_axi_arid = {1'b0, arid_reg};
  assign m_axi_araddr = {ar_laddr_reg, slice_id, {HN_OFFSET_W{1'b0}}};
  assign m_axi_aruser = ar_cls_reg;

  // AW choice
  // A write is chosen only while the W queue has room for it and for the AW
  // first presented in this cycle. Its W is read in the order the AWs are
  // presented, whichever channel the slice takes first.
  always @* begin
    for (slot = 0; slot < HN_SLOTS; slot = slot + 1) begin
      wr_ready[slot] = wr_wait_reg[slot] && m_axi_awroom[cls_reg[slot]];
    end
  end

  assign aw_pick = pick_slot(wr_ready, aw_ptr_reg);
  assign aw_first = m_axi_awvalid && !aw_shown_reg;
  assign aw_back = awvalid_reg && !m_axi_awvalid;
  assign wq_room = aw_first ? (wq_count_reg < WQ_DEPTH - 1) : (wq_count_reg < WQ_DEPTH);
  assign aw_free = (!m_axi_awvalid || m_axi_awready) && wq_room;
  assign aw_from_table = aw_free && aw_pick[HN_SID_W];
  assign trk_aw_room = trk_aw_fire && m_axi_awroom[trk_aw_cls];
  assign bib_aw_room = bib_aw_fire && m_axi_awroom[bib_aw_cls];
  assign aw_bypass_bib = aw_free && !aw_pick[HN_SID_W] && bib_aw_room &&
      (bib_turn_reg || !trk_aw_room);
  assign aw_bypass_trk = aw_free && !aw_pick[HN_SID_W] && trk_aw_room && !aw_bypass_bib;
  assign aw_load = aw_from_table || aw_bypass_trk || aw_bypass_bib;

  always @* begin
    if (aw_from_table) begin
      aw_load_slot  = aw_pick[HN_SID_W-1:0];
      aw_load_laddr = laddr_reg[slot_index(aw_pick[HN_SID_W-1:0])];
      aw_load_cls   = cls_reg[slot_index(aw_pick[HN_SID_W-1:0])];
    end else if (aw_bypass_bib) begin
      aw_load_slot  = bib_slot;
      aw_load_laddr = bib_aw_laddr;
      aw_load_cls   = bib_aw_cls;
    end else begin
      aw_load_slot  = trk_aw_slot;
      aw_load_laddr = trk_aw_laddr;
      aw_load_cls   = trk_aw_cls;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg  <= 1'b0;
      aw_shown_reg <= 1'b0;
      aw_ptr_reg   <= {HN_SID_W{1'b0}};
      bib_turn_reg <= 1'b0;
    end else begin
      if (!m_axi_awvalid || m_axi_awready) begin
        awvalid_reg <= aw_load;
      end
      aw_shown_reg <= m_axi_awvalid && !m_axi_awready;
      if (aw_from_table) begin
        aw_ptr_reg <= (aw_pick[HN_SID_W-1:0] == LAST_SLOT) ? {HN_SID_W{1'b0}} :
            aw_pick[HN_SID_W-1:0] + 1'b1;
      end
      if (trk_aw_room && bib_aw_room && (aw_bypass_trk || aw_bypass_bib)) begin
        bib_turn_reg <= !bib_turn_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      awid_reg <= aw_load_slot;
      aw_laddr_reg <= aw_load_laddr;
      aw_cls_reg <= aw_load_cls;
    end
  end

  assign m_axi_awvalid = awvalid_reg && (aw_shown_reg || m_axi_awroom[aw_cls_reg]);
  assign m_axi_awid = {1'b0, awid_reg};
  assign m_axi_awaddr = {aw_laddr_reg, slice_id, {HN_OFFSET_W{1'b0}}};
  assign m_axi_awuser = aw_cls_reg;

  // Slot table
  always @(posedge clk) begin
    if (ar_fire) begin
      laddr_reg[ar_slot] <= ar_laddr;
      cls_reg[ar_slot]   <= ar_cls;
    end
    if (trk_aw_fire) begin
      laddr_reg[trk_aw_slot] <= trk_aw_laddr;
      cls_reg[trk_aw_slot]   <= trk_aw_cls;
    end
    if (bib_aw_fire) begin
      laddr_reg[bib_slot] <= bib_aw_laddr;
      cls_reg[bib_slot]   <= bib_aw_cls;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_wait_reg <= {HN_TRK{1'b0}};
      rd_out_reg  <= {HN_TRK{1'b0}};
      wr_wait_reg <= {HN_SLOTS{1'b0}};
      wr_out_reg  <= {HN_SLOTS{1'b0}};
    end else begin
      if (ar_back) begin
        rd_wait_reg[arid_reg[HN_TRK_W-1:0]] <= 1'b1;
        rd_out_reg[arid_reg[HN_TRK_W-1:0]]  <= 1'b0;
      end
      if (r_fire) begin
        rd_out_reg[r_slot[HN_TRK_W-1:0]] <= 1'b0;
      end
      if (ar_from_table) begin
        rd_wait_reg[ar_pick[HN_TRK_W-1:0]] <= 1'b0;
        rd_out_reg[ar_pick[HN_TRK_W-1:0]]  <= 1'b1;
      end
      if (ar_fire) begin
        rd_wait_reg[ar_idx] <= !ar_bypass;
        rd_out_reg[ar_idx]  <= ar_bypass;
      end
      if (aw_back) begin
        wr_wait_reg[awid_reg] <= 1'b1;
        wr_out_reg[awid_reg]  <= 1'b0;
      end
      if (b_fire) begin
        wr_out_reg[b_slot] <= 1'b0;
      end
      if (aw_load) begin
        wr_wait_reg[aw_load_slot] <= 1'b0;
        wr_out_reg[aw_load_slot]  <= 1'b1;
      end
      if (trk_aw_fire && !aw_bypass_trk) begin
        wr_wait_reg[trk_aw_slot] <= 1'b1;
      end
      if (bib_aw_fire && !aw_bypass_bib) begin
        wr_wait_reg[bib_slot] <= 1'b1;
      end
    end
  end

  // W queue
  // With the queue empty, the line of an AW first presented now is read at once.
  assign wq_empty = wq_count_reg == {(WQ_W + 1) {1'b0}};
  assign w_read   = !w_hold_valid_reg && (!wq_empty || aw_first);
  assign wq_pop   = w_read && !wq_empty;
  assign wq_push  = aw_first && !(wq_empty && w_read);

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_head_reg  <= {WQ_W{1'b0}};
      wq_tail_reg  <= {WQ_W{1'b0}};
      wq_count_reg <= {(WQ_W + 1) {1'b0}};
    end else begin
      if (wq_pop) begin
        wq_head_reg <= wq_head_reg + 1'b1;
      end
      if (wq_push) begin
        wq_tail_reg <= wq_tail_reg + 1'b1;
      end
      wq_count_reg <= wq_count_reg + {{WQ_W{1'b0}}, wq_push} - {{WQ_W{1'b0}}, wq_pop};
    end
  end

  always @(posedge clk) begin
    if (wq_push) begin
      wq_reg[wq_tail_reg] <= awid_reg;
    end
  end

  // No read in reset, when the queue state is not yet known
  assign dbuf_rd_en = w_read && rst_n;
  assign dbuf_rd_idx = wq_empty ? awid_reg : wq_reg[wq_head_reg];

  // W stages, as in the completion unit: the fresh line sits on the data
  // buffer's read register, and a stalled one is copied out before the next
  // read overwrites it
  assign w_fire = m_axi_wvalid && m_axi_wready;

  always @* begin
    w_fresh_valid_next = w_fresh_valid_reg;
    w_hold_valid_next = w_hold_valid_reg;
    w_hold_load = 1'b0;
    if (w_hold_valid_reg) begin
      if (w_fire) begin
        w_hold_valid_next = 1'b0;
      end
    end else if (w_fresh_valid_reg && !w_fire) begin
      if (w_read) begin
        w_hold_load = 1'b1;
        w_hold_valid_next = 1'b1;
      end
    end else begin
      w_fresh_valid_next = w_read;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_fresh_valid_reg <= 1'b0;
      w_hold_valid_reg  <= 1'b0;
    end else begin
      w_fresh_valid_reg <= w_fresh_valid_next;
      w_hold_valid_reg  <= w_hold_valid_next;
    end
  end

  always @(posedge clk) begin
    if (w_hold_load) begin
      w_hold_data_reg <= dbuf_rd_data;
      w_hold_strb_reg <= dbuf_rd_strb;
    end
  end

  assign m_axi_wvalid = w_hold_valid_reg || w_fresh_valid_reg;
  assign m_axi_wdata = w_hold_valid_reg ? w_hold_data_reg : dbuf_rd_data;
  assign m_axi_wstrb = w_hold_valid_reg ? w_hold_strb_reg : dbuf_rd_strb;

  // R and B
  assign m_axi_rready = take_en;
  assign m_axi_bready = take_en;
  assign r_fire = m_axi_rvalid && take_en;
  assign b_fire = m_axi_bvalid && take_en;
  assign r_slot = m_axi_rid[HN_SID_W-1:0];
  assign b_slot = m_axi_bid[HN_SID_W-1:0];
  assign r_err = r_fire && m_axi_rresp[1];
  assign b_err = b_fire && m_axi_bresp[1];

  assign dbuf_wr_en = r_fire;
  assign dbuf_wr_idx = r_slot;
  assign dbuf_wr_data = m_axi_rdata;
  assign rd_done_valid = r_fire;
  assign rd_done_id = r_slot;
  assign rd_done_err = m_axi_rresp[1];
  assign wr_done_valid = b_fire;
  assign wr_done_id = b_slot;
  assign wr_done_err = m_axi_bresp[1];

  // Errors
  // Each R and B with SLVERR or DECERR is reported on its own port, registered
  // one cycle after its handshake, so that a read error and a write error of
  // one cycle are both reported and none is ever dropped, however many cycles
  // in a row both fail.
  assign r_err_rec = {
    ERR_SLICE_READ, {HN_NODE_W{1'b0}}, 1'b0, r_slot, laddr_reg[slot_index(r_slot)]
  };
  assign b_err_rec = {
    ERR_SLICE_WRITE, {HN_NODE_W{1'b0}}, 1'b0, b_slot, laddr_reg[slot_index(b_slot)]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_err_valid_reg <= 1'b0;
      wr_err_valid_reg <= 1'b0;
    end else begin
      rd_err_valid_reg <= r_err;
      wr_err_valid_reg <= b_err;
    end
  end

  always @(posedge clk) begin
    if (r_err) begin
      rd_err_rec_reg <= r_err_rec;
    end
    if (b_err) begin
      wr_err_rec_reg <= b_err_rec;
    end
  end

  assign err_valid = rd_err_valid_reg;
  assign err_rec = rd_err_rec_reg;
  assign wr_err_valid = wr_err_valid_reg;
  assign wr_err_rec = wr_err_rec_reg;

  assign idle = !(|rd_wait_reg) && !(|rd_out_reg) && !(|wr_wait_reg) && !(|wr_out_reg) &&
      wq_empty && !m_axi_wvalid && !rd_err_valid_reg && !wr_err_valid_reg;

endmodule
