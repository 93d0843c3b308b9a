// Memory manager on the downstream AXI4 port.
// Fill requests from the MSHR file become two-beat reads with the MSHR index
// as ID, and their beats are passed back as they arrive, interleaved or not.
// Write-backs become two-beat writes with the buffer entry as ID. W runs on
// its own behind AW, reading the buffer RAM into a small skid queue so that
// it never needs WREADY to decide a read. The buffer grants each beat read,
// because copies into MSHRs share its read port. Every output is registered.

module atc_memif (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] slice_id,

    // Fill requests and beats
    input  wire         fill_req_valid,
    output reg          fill_req_ready,
    input  wire [  4:0] fill_req_idx,
    input  wire [ 38:0] fill_req_laddr,
    output reg          fill_valid,
    output reg  [  4:0] fill_idx,
    output reg          fill_beat,
    output reg  [255:0] fill_data,
    output reg  [  1:0] fill_resp,

    // Write-backs
    input  wire         wb_req_valid,
    output reg          wb_req_ready,
    input  wire [  3:0] wb_req_idx,
    input  wire [ 38:0] wb_req_laddr,
    output reg          wb_rd_en,
    input  wire         wb_rd_ready,
    output reg  [  3:0] wb_rd_idx,
    output reg          wb_rd_beat,
    input  wire [255:0] wb_rd_data,
    input  wire [ 31:0] wb_rd_strb,
    output reg          wb_done_valid,
    output reg  [  3:0] wb_done_idx,
    output reg  [  1:0] wb_done_resp,

    // Downstream read address
    output reg          m_axi_arvalid,
    input  wire         m_axi_arready,
    output reg  [  4:0] m_axi_arid,
    output reg  [ 47:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire [  3:0] m_axi_arqos,
    // Downstream read data
    input  wire         m_axi_rvalid,
    output reg          m_axi_rready,
    input  wire [  4:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    // Downstream write address
    output reg          m_axi_awvalid,
    input  wire         m_axi_awready,
    output reg  [  4:0] m_axi_awid,
    output reg  [ 47:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire [  3:0] m_axi_awqos,
    // Downstream write data
    output reg          m_axi_wvalid,
    input  wire         m_axi_wready,
    output reg  [255:0] m_axi_wdata,
    output reg  [ 31:0] m_axi_wstrb,
    output reg          m_axi_wlast,
    // Downstream write response
    input  wire         m_axi_bvalid,
    output reg          m_axi_bready,
    // AWID bit 4 is always zero, so BID bit 4 is not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  4:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] m_axi_bresp
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [7:0] BURST_LEN = FILL_BEATS - 1;
  localparam [2:0] BURST_SIZE = 3'd5;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam BEAT_W = M_DATA_W + M_STRB_W + 1;
  localparam QUEUE_CNT_W = WBB_W + 1;
  localparam SKID_CNT_W = 2;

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

  // Response ready, low while in reset
  reg resp_ready_reg;

  // AR output and skid
  reg ar_valid_reg;
  reg ar_valid_next;
  reg [MSHR_W-1:0] ar_id_reg;
  reg [MSHR_W-1:0] ar_id_next;
  reg [LADDR_W-1:0] ar_laddr_reg;
  reg [LADDR_W-1:0] ar_laddr_next;
  reg ar_skid_valid_reg;
  reg ar_skid_valid_next;
  reg [MSHR_W-1:0] ar_skid_id_reg;
  reg [MSHR_W-1:0] ar_skid_id_next;
  reg [LADDR_W-1:0] ar_skid_laddr_reg;
  reg [LADDR_W-1:0] ar_skid_laddr_next;
  reg ar_take;

  // R capture
  reg r_valid_reg;
  reg [MSHR_W-1:0] r_id_reg;
  reg r_last_reg;
  reg [M_DATA_W-1:0] r_data_reg;
  reg [1:0] r_resp_reg;

  // AW output and skid
  reg aw_valid_reg;
  reg aw_valid_next;
  reg [WBB_W-1:0] aw_id_reg;
  reg [WBB_W-1:0] aw_id_next;
  reg [LADDR_W-1:0] aw_laddr_reg;
  reg [LADDR_W-1:0] aw_laddr_next;
  reg aw_skid_valid_reg;
  reg aw_skid_valid_next;
  reg [WBB_W-1:0] aw_skid_id_reg;
  reg [WBB_W-1:0] aw_skid_id_next;
  reg [LADDR_W-1:0] aw_skid_laddr_reg;
  reg [LADDR_W-1:0] aw_skid_laddr_next;
  reg wb_take;

  // W order queue, entries in AW order
  reg [WBB_W-1:0] queue_reg[0:WBB_ENTRIES-1];
  reg [WBB_W-1:0] queue_wr_ptr_reg;
  reg [WBB_W-1:0] queue_wr_ptr_next;
  reg [WBB_W-1:0] queue_rd_ptr_reg;
  reg [WBB_W-1:0] queue_rd_ptr_next;
  reg [QUEUE_CNT_W-1:0] queue_count_reg;
  reg [QUEUE_CNT_W-1:0] queue_count_next;
  reg queue_pop;

  // Buffer reads
  reg rd_fire;
  reg rd_beat_sel_reg;
  reg rd_beat_sel_next;
  reg rd_pend_reg;
  reg rd_last_reg;
  reg [BEAT_W-1:0] rd_beat;
  reg [SKID_CNT_W:0] w_held;

  // W output and its two-beat skid queue
  reg w_valid_reg;
  reg w_valid_next;
  reg [BEAT_W-1:0] w_beat_reg;
  reg [BEAT_W-1:0] w_beat_next;
  reg [BEAT_W-1:0] w_skid_reg[0:1];
  reg [BEAT_W-1:0] w_skid_next[0:1];
  reg [SKID_CNT_W-1:0] w_skid_count_reg;
  reg [SKID_CNT_W-1:0] w_skid_count_next;
  reg w_out_free;

  // B capture
  reg b_valid_reg;
  reg [WBB_W-1:0] b_id_reg;
  reg [1:0] b_resp_reg;

  always @* begin
    m_axi_rready = resp_ready_reg;
    m_axi_bready = resp_ready_reg;
  end

  // Fill requests into AR
  // Ready comes from the skid register alone, to keep ARREADY off the path
  // into the MSHR file. A full skid costs one cycle of acceptance.
  always @* begin
    fill_req_ready = !ar_skid_valid_reg;
    ar_take = fill_req_valid && fill_req_ready;

    ar_valid_next = ar_valid_reg;
    ar_id_next = ar_id_reg;
    ar_laddr_next = ar_laddr_reg;
    ar_skid_valid_next = ar_skid_valid_reg;
    ar_skid_id_next = ar_skid_id_reg;
    ar_skid_laddr_next = ar_skid_laddr_reg;

    if (!ar_valid_reg || m_axi_arready) begin
      if (ar_skid_valid_reg) begin
        ar_valid_next = 1'b1;
        ar_id_next = ar_skid_id_reg;
        ar_laddr_next = ar_skid_laddr_reg;
        ar_skid_valid_next = 1'b0;
      end else begin
        ar_valid_next = ar_take;
        ar_id_next = fill_req_idx;
        ar_laddr_next = fill_req_laddr;
      end
    end else if (ar_take) begin
      ar_skid_valid_next = 1'b1;
      ar_skid_id_next = fill_req_idx;
      ar_skid_laddr_next = fill_req_laddr;
    end

    // Held low through the first cycle of reset too, before the flop clears
    m_axi_arvalid = ar_valid_reg & rst_n;
    m_axi_arid = ar_id_reg;
    m_axi_araddr = {ar_laddr_reg, slice_id, {OFFSET_W{1'b0}}};
  end

  // Fill beats
  always @* begin
    fill_valid = r_valid_reg;
    fill_idx   = r_id_reg;
    fill_beat  = r_last_reg;
    fill_data  = r_data_reg;
    fill_resp  = r_resp_reg;
  end

  // Write-backs into AW and the W order queue
  always @* begin
    // The W order queue has a slot for every buffer entry, so it never fills
    wb_req_ready = !aw_skid_valid_reg;
    wb_take = wb_req_valid && wb_req_ready;

    aw_valid_next = aw_valid_reg;
    aw_id_next = aw_id_reg;
    aw_laddr_next = aw_laddr_reg;
    aw_skid_valid_next = aw_skid_valid_reg;
    aw_skid_id_next = aw_skid_id_reg;
    aw_skid_laddr_next = aw_skid_laddr_reg;

    if (!aw_valid_reg || m_axi_awready) begin
      if (aw_skid_valid_reg) begin
        aw_valid_next = 1'b1;
        aw_id_next = aw_skid_id_reg;
        aw_laddr_next = aw_skid_laddr_reg;
        aw_skid_valid_next = 1'b0;
      end else begin
        aw_valid_next = wb_take;
        aw_id_next = wb_req_idx;
        aw_laddr_next = wb_req_laddr;
      end
    end else if (wb_take) begin
      aw_skid_valid_next = 1'b1;
      aw_skid_id_next = wb_req_idx;
      aw_skid_laddr_next = wb_req_laddr;
    end

    m_axi_awvalid = aw_valid_reg & rst_n;
    m_axi_awid = {1'b0, aw_id_reg};
    m_axi_awaddr = {aw_laddr_reg, slice_id, {OFFSET_W{1'b0}}};
  end

  // Buffer reads for W
  // A read is asked for only when the output and skid queue can hold it even
  // if WREADY stays low, so the request never depends on WREADY.
  always @* begin
    w_held = {{SKID_CNT_W{1'b0}}, w_valid_reg} + {1'b0, w_skid_count_reg} +
        {{SKID_CNT_W{1'b0}}, rd_pend_reg};
    wb_rd_en = queue_count_reg != {QUEUE_CNT_W{1'b0}} && w_held <= 3'd2;
    wb_rd_idx = queue_reg[queue_rd_ptr_reg];
    wb_rd_beat = rd_beat_sel_reg;
    rd_fire = wb_rd_en && wb_rd_ready;
    queue_pop = rd_fire && rd_beat_sel_reg;
    rd_beat_sel_next = rd_fire ? !rd_beat_sel_reg : rd_beat_sel_reg;

    queue_wr_ptr_next = wb_take ? queue_wr_ptr_reg + 1'b1 : queue_wr_ptr_reg;
    queue_rd_ptr_next = queue_pop ? queue_rd_ptr_reg + 1'b1 : queue_rd_ptr_reg;
    queue_count_next = queue_count_reg + {{WBB_W{1'b0}}, wb_take} - {{WBB_W{1'b0}}, queue_pop};
  end

  // W output and skid queue
  always @* begin
    rd_beat = {rd_last_reg, wb_rd_strb, wb_rd_data};
    w_out_free = !w_valid_reg || m_axi_wready;

    w_valid_next = w_valid_reg;
    w_beat_next = w_beat_reg;
    w_skid_next[0] = w_skid_reg[0];
    w_skid_next[1] = w_skid_reg[1];
    w_skid_count_next = w_skid_count_reg;

    if (w_out_free) begin
      if (w_skid_count_reg != {SKID_CNT_W{1'b0}}) begin
        w_valid_next = 1'b1;
        w_beat_next = w_skid_reg[0];
        w_skid_next[0] = w_skid_reg[1];
        if (rd_pend_reg) begin
          if (w_skid_count_reg == 2'd1) begin
            w_skid_next[0] = rd_beat;
          end else begin
            w_skid_next[1] = rd_beat;
          end
        end else begin
          w_skid_count_next = w_skid_count_reg - 1'b1;
        end
      end else begin
        w_valid_next = rd_pend_reg;
        w_beat_next  = rd_beat;
      end
    end else if (rd_pend_reg) begin
      w_skid_count_next = w_skid_count_reg + 1'b1;
      if (w_skid_count_reg == 2'd0) begin
        w_skid_next[0] = rd_beat;
      end else begin
        w_skid_next[1] = rd_beat;
      end
    end

    m_axi_wvalid = w_valid_reg & rst_n;
    {m_axi_wlast, m_axi_wstrb, m_axi_wdata} = w_beat_reg;
  end

  // B to the buffer
  always @* begin
    wb_done_valid = b_valid_reg;
    wb_done_idx   = b_id_reg;
    wb_done_resp  = b_resp_reg;
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      resp_ready_reg <= 1'b0;
      ar_valid_reg <= 1'b0;
      ar_skid_valid_reg <= 1'b0;
      r_valid_reg <= 1'b0;
      aw_valid_reg <= 1'b0;
      aw_skid_valid_reg <= 1'b0;
      queue_wr_ptr_reg <= {WBB_W{1'b0}};
      queue_rd_ptr_reg <= {WBB_W{1'b0}};
      queue_count_reg <= {QUEUE_CNT_W{1'b0}};
      rd_beat_sel_reg <= 1'b0;
      rd_pend_reg <= 1'b0;
      w_valid_reg <= 1'b0;
      w_skid_count_reg <= {SKID_CNT_W{1'b0}};
      b_valid_reg <= 1'b0;
    end else begin
      resp_ready_reg <= 1'b1;
      ar_valid_reg <= ar_valid_next;
      ar_skid_valid_reg <= ar_skid_valid_next;
      r_valid_reg <= m_axi_rvalid && m_axi_rready;
      aw_valid_reg <= aw_valid_next;
      aw_skid_valid_reg <= aw_skid_valid_next;
      queue_wr_ptr_reg <= queue_wr_ptr_next;
      queue_rd_ptr_reg <= queue_rd_ptr_next;
      queue_count_reg <= queue_count_next;
      rd_beat_sel_reg <= rd_beat_sel_next;
      rd_pend_reg <= rd_fire;
      w_valid_reg <= w_valid_next;
      w_skid_count_reg <= w_skid_count_next;
      b_valid_reg <= m_axi_bvalid && m_axi_bready;
    end
  end

  // Payload registers
  always @(posedge clk) begin
    ar_id_reg <= ar_id_next;
    ar_laddr_reg <= ar_laddr_next;
    ar_skid_id_reg <= ar_skid_id_next;
    ar_skid_laddr_reg <= ar_skid_laddr_next;
    r_id_reg <= m_axi_rid;
    r_last_reg <= m_axi_rlast;
    r_data_reg <= m_axi_rdata;
    r_resp_reg <= m_axi_rresp;
    aw_id_reg <= aw_id_next;
    aw_laddr_reg <= aw_laddr_next;
    aw_skid_id_reg <= aw_skid_id_next;
    aw_skid_laddr_reg <= aw_skid_laddr_next;
    if (wb_take) begin
      queue_reg[queue_wr_ptr_reg] <= wb_req_idx;
    end
    rd_last_reg <= rd_beat_sel_reg;
    w_beat_reg <= w_beat_next;
    w_skid_reg[0] <= w_skid_next[0];
    w_skid_reg[1] <= w_skid_next[1];
    b_id_reg <= m_axi_bid[WBB_W-1:0];
    b_resp_reg <= m_axi_bresp;
  end

endmodule
