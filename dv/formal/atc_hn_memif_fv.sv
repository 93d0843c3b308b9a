// Formal top of the home node's memory manager, with a ghost of every slot's
// accesses and of the W order the port owes

`include "atc_fv_defs.svh"

module atc_hn_memif_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        init_done,
    input logic [ 2:0] slice_id,

    // Tracker and BIB
    input logic        ar_valid,
    input logic [ 5:0] ar_idx,
    input logic [38:0] ar_laddr,
    input logic [ 3:0] ar_cls,
    input logic        trk_aw_valid,
    input logic [ 5:0] trk_aw_idx,
    input logic [38:0] trk_aw_laddr,
    input logic [ 3:0] trk_aw_cls,
    input logic        bib_aw_valid,
    input logic [ 3:0] bib_aw_idx,
    input logic [38:0] bib_aw_laddr,
    input logic [ 3:0] bib_aw_cls,

    // Slice
    input logic        m_axi_arready,
    input logic        m_axi_rvalid,
    input logic [ 7:0] m_axi_rid,
    input logic [ 1:0] m_axi_rresp,
    input logic        m_axi_awready,
    input logic        m_axi_wready,
    input logic        m_axi_bvalid,
    input logic [ 7:0] m_axi_bid,
    input logic [ 1:0] m_axi_bresp,
    input logic [15:0] m_axi_arroom,
    input logic [15:0] m_axi_awroom
);

  `include "atc_hn_defs.vh"

  // The script may narrow the slot counts, and every size must keep the
  // numbering of the full one
  if (HN_SLOTS != HN_TRK + HN_BIB || HN_BIB_BASE != HN_SID_W'(HN_TRK) ||
      HN_TRK != 2 ** HN_TRK_W || HN_BIB != 2 ** HN_BIB_W || HN_SLOTS > 2 ** HN_SID_W) begin : g_size
    $error("slot constants do not fit together");
  end

  localparam int QUEUE = 8;
  localparam int QUEUE_W = 3;
  // The W queue of the manager has four places, and the hold and fresh
  // stages of the W output each keep one more line
  localparam int W_QUEUE = 4;
  localparam int W_BACKLOG = W_QUEUE + 2;
  localparam int W_KEEP_UP = 2;

  typedef enum logic [1:0] {
    FREE,
    WAITING,
    SHOWN,
    OUT
  } access_t;

  // Manager outputs
  logic                ar_ready;
  logic                trk_aw_ready;
  logic                bib_aw_ready;
  logic                dbuf_rd_en;
  logic [         6:0] dbuf_rd_idx;
  logic [       511:0] dbuf_rd_data;
  logic [        63:0] dbuf_rd_strb;
  logic                dbuf_wr_en;
  logic [         6:0] dbuf_wr_idx;
  logic [       511:0] dbuf_wr_data;
  logic                rd_done_valid;
  logic [         6:0] rd_done_id;
  logic                rd_done_err;
  logic                wr_done_valid;
  logic [         6:0] wr_done_id;
  logic                wr_done_err;
  logic                m_axi_arvalid;
  logic [         7:0] m_axi_arid;
  logic [        47:0] m_axi_araddr;
  logic [         7:0] m_axi_arlen;
  logic [         2:0] m_axi_arsize;
  logic [         1:0] m_axi_arburst;
  logic                m_axi_arlock;
  logic [         3:0] m_axi_arcache;
  logic [         2:0] m_axi_arprot;
  logic [         3:0] m_axi_arqos;
  logic [         3:0] m_axi_aruser;
  logic                m_axi_rready;
  logic                m_axi_awvalid;
  logic [         7:0] m_axi_awid;
  logic [        47:0] m_axi_awaddr;
  logic [         7:0] m_axi_awlen;
  logic [         2:0] m_axi_awsize;
  logic [         1:0] m_axi_awburst;
  logic                m_axi_awlock;
  logic [         3:0] m_axi_awcache;
  logic [         2:0] m_axi_awprot;
  logic [         3:0] m_axi_awqos;
  logic [         3:0] m_axi_awuser;
  logic                m_axi_wvalid;
  logic [       511:0] m_axi_wdata;
  logic [        63:0] m_axi_wstrb;
  logic                m_axi_wlast;
  logic                m_axi_bready;
  logic                idle;
  logic                err_valid;
  logic [        55:0] err_rec;
  logic                wr_err_valid;
  logic [        55:0] wr_err_rec;

  // Data buffer stand-in: a registered read whose line is its own slot
  // number, so every W beat names the write it belongs to
  logic [HN_SID_W-1:0] dbuf_tag;

  always_ff @(posedge clk) begin
    if (dbuf_rd_en) dbuf_tag <= dbuf_rd_idx[HN_SID_W-1:0];
  end

  assign dbuf_rd_data = 512'(dbuf_tag);
  assign dbuf_rd_strb = 64'(dbuf_tag);

  atc_hn_memif u_memif (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .slice_id     (slice_id),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_idx       (ar_idx),
      .ar_laddr     (ar_laddr),
      .ar_cls       (ar_cls),
      .trk_aw_valid (trk_aw_valid),
      .trk_aw_ready (trk_aw_ready),
      .trk_aw_idx   (trk_aw_idx),
      .trk_aw_laddr (trk_aw_laddr),
      .trk_aw_cls   (trk_aw_cls),
      .bib_aw_valid (bib_aw_valid),
      .bib_aw_ready (bib_aw_ready),
      .bib_aw_idx   (bib_aw_idx),
      .bib_aw_laddr (bib_aw_laddr),
      .bib_aw_cls   (bib_aw_cls),
      .dbuf_rd_en   (dbuf_rd_en),
      .dbuf_rd_idx  (dbuf_rd_idx),
      .dbuf_rd_data (dbuf_rd_data),
      .dbuf_rd_strb (dbuf_rd_strb),
      .dbuf_wr_en   (dbuf_wr_en),
      .dbuf_wr_idx  (dbuf_wr_idx),
      .dbuf_wr_data (dbuf_wr_data),
      .rd_done_valid(rd_done_valid),
      .rd_done_id   (rd_done_id),
      .rd_done_err  (rd_done_err),
      .wr_done_valid(wr_done_valid),
      .wr_done_id   (wr_done_id),
      .wr_done_err  (wr_done_err),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_aruser (m_axi_aruser),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (512'd0),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (1'b1),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awuser (m_axi_awuser),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arroom (m_axi_arroom),
      .m_axi_awroom (m_axi_awroom),
      .idle         (idle),
      .err_valid    (err_valid),
      .err_rec      (err_rec),
      .wr_err_valid (wr_err_valid),
      .wr_err_rec   (wr_err_rec)
  );

  // Handshakes
  logic                ar_fire;
  logic                trk_aw_fire;
  logic                bib_aw_fire;
  logic [HN_SID_W-1:0] bib_slot;
  logic                ar_hs;
  logic                aw_hs;
  logic                w_hs;
  logic                r_hs;
  logic                b_hs;

  assign ar_fire = ar_valid && ar_ready;
  assign trk_aw_fire = trk_aw_valid && trk_aw_ready;
  assign bib_aw_fire = bib_aw_valid && bib_aw_ready;
  assign bib_slot = HN_SID_W'(HN_TRK) + HN_SID_W'(bib_aw_idx);
  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign aw_hs = m_axi_awvalid && m_axi_awready;
  assign w_hs = m_axi_wvalid && m_axi_wready;
  assign r_hs = m_axi_rvalid && m_axi_rready;
  assign b_hs = m_axi_bvalid && m_axi_bready;

  // Last cycle: reset, init, and what each address channel presented
  logic                started = 1'b0;
  logic                was_reset;
  logic                was_init;
  logic                ar_held;
  logic [         7:0] ar_held_id;
  logic [        47:0] ar_held_addr;
  logic [         3:0] ar_held_user;
  logic                aw_held;
  logic [         7:0] aw_held_id;
  logic [        47:0] aw_held_addr;
  logic [         3:0] aw_held_user;
  logic                w_held;
  logic [HN_SID_W-1:0] w_held_line;
  logic [         2:0] slice_id_last;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    was_reset <= !rst_n;
    was_init <= init_done;
    slice_id_last <= slice_id;
    ar_held <= rst_n && m_axi_arvalid && !m_axi_arready;
    ar_held_id <= m_axi_arid;
    ar_held_addr <= m_axi_araddr;
    ar_held_user <= m_axi_aruser;
    aw_held <= rst_n && m_axi_awvalid && !m_axi_awready;
    aw_held_id <= m_axi_awid;
    aw_held_addr <= m_axi_awaddr;
    aw_held_user <= m_axi_awuser;
    w_held <= rst_n && m_axi_wvalid && !m_axi_wready;
    w_held_line <= m_axi_wdata[HN_SID_W-1:0];
  end

  logic ar_new;
  logic aw_new;

  assign ar_new = m_axi_arvalid && !ar_held;
  assign aw_new = m_axi_awvalid && !aw_held;

  // Ghost of every slot: its line and class, its read and its write, and
  // whether the write's W beat has gone
  access_t             rd_state   [HN_SLOTS];
  access_t             wr_state   [HN_SLOTS];
  logic                w_sent     [HN_SLOTS];
  logic    [     38:0] slot_laddr [HN_SLOTS];
  logic    [      3:0] slot_cls   [HN_SLOTS];

  // Writes in the order of their first AW, until their W beat
  logic    [HN_SID_W-1:0] w_order [QUEUE];
  logic    [ QUEUE_W:0] w_count;

  // Consecutive cycles in which a waiting access had its room bit, a free
  // port and no presentation, and for reads the two-cycle windows missed
  logic    [      7:0] ar_starve  [HN_TRK];
  logic    [      7:0] aw_starve  [HN_SLOTS];
  logic    [      1:0] ar_missed  [HN_TRK];
  logic                ar_counts  [HN_TRK];
  logic                aw_counts  [HN_SLOTS];

  always_comb begin
    for (int s = 0; s < HN_TRK; s++) begin
      ar_counts[s] = rd_state[s] == WAITING && m_axi_arroom[slot_cls[s]] &&
          (!m_axi_arvalid || m_axi_arready) && !(m_axi_arvalid && m_axi_arid == 8'(s));
    end
    for (int s = 0; s < HN_SLOTS; s++) begin
      aw_counts[s] = wr_state[s] == WAITING && m_axi_awroom[slot_cls[s]] &&
          (!m_axi_awvalid || m_axi_awready) && !(m_axi_awvalid && m_axi_awid == 8'(s)) &&
          w_count <= (QUEUE_W + 1)'(W_KEEP_UP);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < HN_SLOTS; s++) begin
        rd_state[s] <= FREE;
        wr_state[s] <= FREE;
        w_sent[s] <= 1'b0;
        aw_starve[s] <= '0;
      end
      for (int s = 0; s < HN_TRK; s++) begin
        ar_starve[s] <= '0;
        ar_missed[s] <= '0;
      end
      w_count <= '0;
    end else begin
      automatic logic [QUEUE_W:0] n = w_count;

      // Requests
      if (ar_fire) begin
        rd_state[ar_idx] <= WAITING;
        slot_laddr[ar_idx] <= ar_laddr;
        slot_cls[ar_idx] <= ar_cls;
        ar_missed[ar_idx] <= '0;
      end
      if (trk_aw_fire) begin
        wr_state[trk_aw_idx] <= WAITING;
        w_sent[trk_aw_idx] <= 1'b0;
        slot_laddr[trk_aw_idx] <= trk_aw_laddr;
        slot_cls[trk_aw_idx] <= trk_aw_cls;
      end
      if (bib_aw_fire) begin
        wr_state[bib_slot] <= WAITING;
        w_sent[bib_slot] <= 1'b0;
        slot_laddr[bib_slot] <= bib_aw_laddr;
        slot_cls[bib_slot] <= bib_aw_cls;
      end

      // Address channels
      if (m_axi_arvalid) begin
        rd_state[m_axi_arid[HN_SID_W-1:0]] <= m_axi_arready ? OUT : SHOWN;
      end
      if (m_axi_awvalid) begin
        wr_state[m_axi_awid[HN_SID_W-1:0]] <= m_axi_awready ? OUT : SHOWN;
      end

      // Responses
      if (r_hs) rd_state[m_axi_rid[HN_SID_W-1:0]] <= FREE;
      if (b_hs) wr_state[m_axi_bid[HN_SID_W-1:0]] <= FREE;

      // W order
      if (w_hs) begin
        w_sent[w_order[0]] <= 1'b1;
        for (int i = 0; i + 1 < QUEUE; i++) w_order[i] <= w_order[i+1];
        n = n - 1'b1;
      end
      if (aw_new) begin
        w_order[n] <= m_axi_awid[HN_SID_W-1:0];
        n = n + 1'b1;
      end
      w_count <= n;

      // Waits
      for (int s = 0; s < HN_TRK; s++) begin
        ar_starve[s] <= ar_counts[s] ? ar_starve[s] + 1'b1 : 8'd0;
        if (ar_counts[s] && ar_starve[s] == 8'd1 && ar_missed[s] != 2'd3) begin
          ar_missed[s] <= ar_missed[s] + 1'b1;
        end
      end
      for (int s = 0; s < HN_SLOTS; s++) begin
        aw_starve[s] <= aw_counts[s] ? aw_starve[s] + 1'b1 : 8'd0;
      end
    end
  end

  // Reset first, then the filter sweep's flag rises once
  always_comb if (!started) assume (!rst_n);
  always_ff @(posedge clk) begin
    if (started && was_reset) assume (!init_done);
    if (started && !was_reset && was_init) assume (init_done);
    if (started) assume (slice_id == slice_id_last);
  end

  // Tracker and BIB: a slot asks for one read and one write at a time, and
  // both carry the slot's line and class
  `ATC_ASSUME(e_ar_slot, !ar_fire || (7'(ar_idx) < 7'(HN_TRK) && rd_state[ar_idx] == FREE))
  `ATC_ASSUME(e_ar_line,
              !ar_fire || wr_state[ar_idx] == FREE ||
              (ar_laddr == slot_laddr[ar_idx] && ar_cls == slot_cls[ar_idx]))
  `ATC_ASSUME(e_trk_aw_slot,
              !trk_aw_fire || (7'(trk_aw_idx) < 7'(HN_TRK) && wr_state[trk_aw_idx] == FREE))
  `ATC_ASSUME(e_trk_aw_line,
              !trk_aw_fire || rd_state[trk_aw_idx] == FREE ||
              (trk_aw_laddr == slot_laddr[trk_aw_idx] && trk_aw_cls == slot_cls[trk_aw_idx]))
  `ATC_ASSUME(e_same_slot,
              !(ar_fire && trk_aw_fire && ar_idx == trk_aw_idx) ||
              (ar_laddr == trk_aw_laddr && ar_cls == trk_aw_cls))
  `ATC_ASSUME(e_bib_aw_slot,
              !bib_aw_fire || (5'(bib_aw_idx) < 5'(HN_BIB) && wr_state[bib_slot] == FREE))

  // Slice: one R for a read it took, and one B for a write whose AW and W it
  // took
  `ATC_ASSUME(e_r_slot,
              !r_hs || (m_axi_rid < 8'(HN_TRK) && rd_state[m_axi_rid[HN_SID_W-1:0]] == OUT))
  `ATC_ASSUME(e_b_slot,
              !b_hs || (m_axi_bid < 8'(HN_SLOTS) && wr_state[m_axi_bid[HN_SID_W-1:0]] == OUT &&
                        w_sent[m_axi_bid[HN_SID_W-1:0]]))

  // Reset and init sweep: nothing is taken while either lasts, and nothing
  // is presented from the first clock edge in reset until the sweep is done
  always_ff @(posedge clk) begin
    if (!rst_n || !init_done) begin
      a_quiet_ready: assert (!ar_ready && !trk_aw_ready && !bib_aw_ready &&
                             !m_axi_rready && !m_axi_bready);
    end
    if (started && (was_reset || !init_done)) begin
      a_quiet_valid: assert (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);
    end
  end

  // Room: an address is first presented only with its class's room bit high
  `ATC_ASSERT(a_ar_room, !ar_new || m_axi_arroom[m_axi_aruser])
  `ATC_ASSERT(a_aw_room, !aw_new || m_axi_awroom[m_axi_awuser])

  // AXI: a presented address stays, unchanged, until its handshake
  `ATC_ASSERT(a_ar_stable,
              !ar_held || (m_axi_arvalid && m_axi_arid == ar_held_id &&
                           m_axi_araddr == ar_held_addr && m_axi_aruser == ar_held_user))
  `ATC_ASSERT(a_aw_stable,
              !aw_held || (m_axi_awvalid && m_axi_awid == aw_held_id &&
                           m_axi_awaddr == aw_held_addr && m_axi_awuser == aw_held_user))

  // Once: a new address is a waiting access of its slot with the slot's line
  // and class, and a handshake ends a presentation
  `ATC_ASSERT(a_ar_once,
              !ar_new || (m_axi_arid < 8'(HN_TRK) &&
                          rd_state[m_axi_arid[HN_SID_W-1:0]] == WAITING &&
                          m_axi_araddr == {slot_laddr[m_axi_arid[HN_SID_W-1:0]], slice_id, 6'd0} &&
                          m_axi_aruser == slot_cls[m_axi_arid[HN_SID_W-1:0]]))
  `ATC_ASSERT(a_aw_once,
              !aw_new || (m_axi_awid < 8'(HN_SLOTS) &&
                          wr_state[m_axi_awid[HN_SID_W-1:0]] == WAITING &&
                          m_axi_awaddr == {slot_laddr[m_axi_awid[HN_SID_W-1:0]], slice_id, 6'd0} &&
                          m_axi_awuser == slot_cls[m_axi_awid[HN_SID_W-1:0]]))
  `ATC_ASSERT(a_ar_hs_once,
              !ar_hs || rd_state[m_axi_arid[HN_SID_W-1:0]] inside {WAITING, SHOWN})
  `ATC_ASSERT(a_aw_hs_once,
              !aw_hs || wr_state[m_axi_awid[HN_SID_W-1:0]] inside {WAITING, SHOWN})

  // Progress: a waiting access that keeps its room bit and a free port is
  // presented within one round of the slots. For writes the W channel must
  // keep up, because the manager stops choosing while its W queue is full.
  for (genvar s = 0; s < HN_TRK; s++) begin : g_ar_wait
    `ATC_ASSERT(a_ar_wait, ar_starve[s] <= 8'(HN_TRK))
  end
  for (genvar s = 0; s < HN_SLOTS; s++) begin : g_aw_wait
    `ATC_ASSERT(a_aw_wait, aw_starve[s] <= 8'(HN_SLOTS))
  end

  // W beats come in the order of the first AWs, never ahead of their AW,
  // and a refused beat stays with the same line
  `ATC_ASSERT(a_w_order,
              !m_axi_wvalid || (w_count != '0 && m_axi_wdata[HN_SID_W-1:0] == w_order[0]))
  `ATC_ASSERT(a_w_stable, !w_held || (m_axi_wvalid && m_axi_wdata[HN_SID_W-1:0] == w_held_line))
  `ATC_ASSERT(a_w_backlog, w_count <= (QUEUE_W + 1)'(W_BACKLOG))

`ifdef FV_COVER
  // Reachable corners
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_ar_room_lost: cover (ar_held && m_axi_arvalid && !m_axi_arroom[m_axi_aruser]);
      c_aw_room_lost: cover (aw_held && m_axi_awvalid && !m_axi_awroom[m_axi_awuser]);
      c_ar_back: cover (u_memif.ar_back);
      c_aw_back: cover (u_memif.aw_back);
      c_w_before_aw: cover (w_hs && wr_state[w_order[0]] == SHOWN);
      c_ar_wait_bound: cover (ar_starve[2] == 8'(HN_TRK));
      c_aw_wait_bound: cover (aw_starve[5] == 8'(HN_SLOTS));
      c_ar_missed_thrice: cover (ar_missed[1] == 2'd3 && rd_state[1] == WAITING);
      c_w_queue_full: cover (u_memif.wq_count_reg == 3'(W_QUEUE));
      c_bib_turn: cover (u_memif.aw_bypass_bib && trk_aw_fire && m_axi_awroom[trk_aw_cls]);
    end
  end
`endif

`ifndef FV_NO_LEMMAS
  // Induction lemmas: the manager's slot table and output registers follow
  // the ghost
  logic [HN_SID_W-1:0] w_line[QUEUE];
  logic [ QUEUE_W:0] w_lines;

  logic [QUEUE_W:0] w_staged;

  assign w_staged = (QUEUE_W + 1)'(u_memif.w_hold_valid_reg) +
      (QUEUE_W + 1)'(u_memif.w_fresh_valid_reg);
  assign w_lines = w_staged + (QUEUE_W + 1)'(u_memif.wq_count_reg);

  for (genvar i = 0; i < QUEUE; i++) begin : g_w_line
    logic [QUEUE_W:0] place;

    assign place = (QUEUE_W + 1)'(i) - w_staged;
    assign w_line[i] =
        (i == 0 && u_memif.w_hold_valid_reg) ? u_memif.w_hold_data_reg[HN_SID_W-1:0] :
        (QUEUE_W + 1)'(i) < w_staged ? dbuf_tag :
        u_memif.wq_reg[2'(u_memif.wq_head_reg + place[1:0])];
  end

  `ATC_ASSERT(l_empty_before_init,
              init_done || (u_memif.rd_wait_reg == '0 && u_memif.rd_out_reg == '0 &&
                            u_memif.wr_wait_reg == '0 && u_memif.wr_out_reg == '0 &&
                            !u_memif.arvalid_reg && !u_memif.awvalid_reg &&
                            u_memif.wq_count_reg == '0 && !u_memif.w_fresh_valid_reg &&
                            !u_memif.w_hold_valid_reg && w_count == '0))
  `ATC_ASSERT(l_ar_shown, u_memif.ar_shown_reg == ar_held && (!ar_held || u_memif.arvalid_reg))
  `ATC_ASSERT(l_aw_shown, u_memif.aw_shown_reg == aw_held && (!aw_held || u_memif.awvalid_reg))
  `ATC_ASSERT(l_ar_out,
              !u_memif.arvalid_reg || (u_memif.arid_reg < HN_SID_W'(HN_TRK) &&
                                       u_memif.rd_out_reg[u_memif.arid_reg[HN_TRK_W-1:0]] &&
                                       u_memif.ar_laddr_reg == slot_laddr[u_memif.arid_reg] &&
                                       u_memif.ar_cls_reg == slot_cls[u_memif.arid_reg]))
  `ATC_ASSERT(l_aw_out,
              !u_memif.awvalid_reg || (u_memif.awid_reg < HN_SID_W'(HN_SLOTS) &&
                                       u_memif.wr_out_reg[u_memif.awid_reg] &&
                                       u_memif.aw_laddr_reg == slot_laddr[u_memif.awid_reg] &&
                                       u_memif.aw_cls_reg == slot_cls[u_memif.awid_reg]))
  `ATC_ASSERT(l_ar_ptr, u_memif.ar_ptr_reg < HN_SID_W'(HN_TRK))
  `ATC_ASSERT(l_aw_ptr, u_memif.aw_ptr_reg < HN_SID_W'(HN_SLOTS))

  for (genvar s = 0; s < HN_TRK; s++) begin : g_rd_lemma
    logic in_reg;
    logic [HN_TRK_W-1:0] ahead;

    assign in_reg = u_memif.arvalid_reg && u_memif.arid_reg == HN_SID_W'(s);
    assign ahead = HN_TRK_W'(s) - u_memif.ar_ptr_reg[HN_TRK_W-1:0];

    `ATC_ASSERT(l_rd_free,
                (rd_state[s] == FREE) == (!u_memif.rd_wait_reg[s] && !u_memif.rd_out_reg[s]))
    `ATC_ASSERT(l_rd_waiting,
                (rd_state[s] == WAITING) ==
                (u_memif.rd_wait_reg[s] || (in_reg && !u_memif.ar_shown_reg)))
    `ATC_ASSERT(l_rd_shown, (rd_state[s] == SHOWN) == (in_reg && u_memif.ar_shown_reg))
    `ATC_ASSERT(l_rd_one, !(u_memif.rd_wait_reg[s] && u_memif.rd_out_reg[s]))
    `ATC_ASSERT(l_rd_line,
                rd_state[s] == FREE || (u_memif.laddr_reg[s] == slot_laddr[s] &&
                                        u_memif.cls_reg[s] == slot_cls[s]))
    `ATC_ASSERT(l_ar_round,
                ar_starve[s] == '0 || !u_memif.rd_wait_reg[s] ||
                8'(ahead) + ar_starve[s] <= 8'(HN_TRK - 1))
  end

  for (genvar s = 0; s < HN_SLOTS; s++) begin : g_wr_lemma
    logic in_reg;
    logic [HN_SID_W:0] ahead;
    logic queued;

    assign in_reg = u_memif.awvalid_reg && u_memif.awid_reg == HN_SID_W'(s);
    assign ahead = (HN_SID_W + 1)'(s) >= (HN_SID_W + 1)'(u_memif.aw_ptr_reg) ?
        (HN_SID_W + 1)'(s) - (HN_SID_W + 1)'(u_memif.aw_ptr_reg) :
        (HN_SID_W + 1)'(s + HN_SLOTS) - (HN_SID_W + 1)'(u_memif.aw_ptr_reg);

    always_comb begin
      queued = 1'b0;
      for (int i = 0; i < QUEUE; i++) begin
        if ((QUEUE_W + 1)'(i) < w_count && w_order[i] == HN_SID_W'(s)) queued = 1'b1;
      end
    end

    `ATC_ASSERT(l_wr_free,
                (wr_state[s] == FREE) == (!u_memif.wr_wait_reg[s] && !u_memif.wr_out_reg[s]))
    `ATC_ASSERT(l_wr_waiting,
                (wr_state[s] == WAITING) ==
                (u_memif.wr_wait_reg[s] || (in_reg && !u_memif.aw_shown_reg)))
    `ATC_ASSERT(l_wr_shown, (wr_state[s] == SHOWN) == (in_reg && u_memif.aw_shown_reg))
    `ATC_ASSERT(l_wr_one, !(u_memif.wr_wait_reg[s] && u_memif.wr_out_reg[s]))
    `ATC_ASSERT(l_wr_line,
                wr_state[s] == FREE || (u_memif.laddr_reg[s] == slot_laddr[s] &&
                                        u_memif.cls_reg[s] == slot_cls[s]))
    `ATC_ASSERT(l_wr_queued,
                queued == (wr_state[s] inside {SHOWN, OUT} && !w_sent[s]))
    `ATC_ASSERT(l_wr_sent, !w_sent[s] || wr_state[s] != WAITING)
    `ATC_ASSERT(l_aw_round,
                aw_starve[s] == '0 || !u_memif.wr_wait_reg[s] ||
                8'(ahead) + aw_starve[s] <= 8'(HN_SLOTS - 1))
  end

  for (genvar i = 0; i < QUEUE; i++) begin : g_w_lemma
    `ATC_ASSERT(l_w_line, (QUEUE_W + 1)'(i) >= w_count || w_order[i] == w_line[i])
    for (genvar j = i + 1; j < QUEUE; j++) begin : g_pair
      `ATC_ASSERT(l_w_unique, (QUEUE_W + 1)'(j) >= w_count || w_order[i] != w_order[j])
    end
  end

  `ATC_ASSERT(l_w_lines, w_lines == w_count && u_memif.wq_count_reg <= 3'(W_QUEUE) &&
                         (!u_memif.w_hold_valid_reg || u_memif.w_fresh_valid_reg) &&
                         u_memif.wq_tail_reg == 2'(u_memif.wq_head_reg + u_memif.wq_count_reg))
`endif

endmodule
