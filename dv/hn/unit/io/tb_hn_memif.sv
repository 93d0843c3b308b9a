// Run from the repository root: verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl --top-module tb_hn_memif -Mdir build/hn_memif -o Vtb_hn_memif rtl/atc_hn_memif.v dv/hn/checkers/atc_hn_memif_chk.sv dv/hn/unit/io/tb_hn_memif.sv && build/hn_memif/Vtb_hn_memif +seed=1 +verilator+rand+reset+2

module tb_hn_memif;

  localparam int SLOTS = 80;
  localparam int TRK = 64;
  localparam int PHASE_CYCLES = 4000;
  localparam int STREAM_CYCLES = 400;
  localparam logic [2:0] SLICE = 3'd5;

  // Orders in which the slice takes AW and W
  localparam int ORDER_FREE = 0;
  localparam int ORDER_AW_FIRST = 1;
  localparam int ORDER_W_FIRST = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;

  always #5 clk = ~clk;

  // Requests
  logic         ar_valid = 1'b0;
  logic         ar_ready;
  logic [  5:0] ar_idx = '0;
  logic [ 38:0] ar_laddr = '0;
  logic [  3:0] ar_cls = '0;
  logic         trk_aw_valid = 1'b0;
  logic         trk_aw_ready;
  logic [  5:0] trk_aw_idx = '0;
  logic [ 38:0] trk_aw_laddr = '0;
  logic [  3:0] trk_aw_cls = '0;
  logic         bib_aw_valid = 1'b0;
  logic         bib_aw_ready;
  logic [  3:0] bib_aw_idx = '0;
  logic [ 38:0] bib_aw_laddr = '0;
  logic [  3:0] bib_aw_cls = '0;

  // Data buffer
  logic         dbuf_rd_en;
  logic [  6:0] dbuf_rd_idx;
  logic [511:0] dbuf_rd_data;
  logic [ 63:0] dbuf_rd_strb;
  logic         dbuf_wr_en;
  logic [  6:0] dbuf_wr_idx;
  logic [511:0] dbuf_wr_data;

  // Results
  logic         rd_done_valid;
  logic [  6:0] rd_done_id;
  logic         rd_done_err;
  logic         wr_done_valid;
  logic [  6:0] wr_done_id;
  logic         wr_done_err;
  logic         idle;
  logic         err_valid;
  logic [ 55:0] err_rec;
  logic         wr_err_valid;
  logic [ 55:0] wr_err_rec;

  // AXI4
  logic         m_axi_arvalid;
  logic         m_axi_arready = 1'b0;
  logic [  7:0] m_axi_arid;
  logic [ 47:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic [  3:0] m_axi_arqos;
  logic [  3:0] m_axi_aruser;
  logic         m_axi_rvalid = 1'b0;
  logic         m_axi_rready;
  logic [  7:0] m_axi_rid = '0;
  logic [511:0] m_axi_rdata = '0;
  logic [  1:0] m_axi_rresp = '0;
  logic         m_axi_awvalid;
  logic         m_axi_awready = 1'b0;
  logic [  7:0] m_axi_awid;
  logic [ 47:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awlock;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic [  3:0] m_axi_awqos;
  logic [  3:0] m_axi_awuser;
  logic         m_axi_wvalid;
  logic         m_axi_wready = 1'b0;
  logic [511:0] m_axi_wdata;
  logic [ 63:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid = 1'b0;
  logic         m_axi_bready;
  logic [  7:0] m_axi_bid = '0;
  logic [  1:0] m_axi_bresp = '0;
  logic [ 15:0] m_axi_arroom = '1;
  logic [ 15:0] m_axi_awroom = '1;

  atc_hn_memif u_memif (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .slice_id     (SLICE),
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
      .m_axi_rdata  (m_axi_rdata),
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

  int errors = 0;

  task automatic fail(string what);
    $display("FAIL: %s at %0t", what, $time);
    errors++;
  endtask

  function automatic logic [511:0] random_line();
    logic [511:0] line;
    for (int w = 0; w < 16; w++) line[w*32+:32] = $urandom;
    return line;
  endfunction

  // Data buffer read port: registered, holds without a read
  logic [511:0] buffer_line[SLOTS];
  logic [ 63:0] buffer_strb[SLOTS];

  always @(posedge clk) begin
    if (dbuf_rd_en) begin
      dbuf_rd_data <= buffer_line[dbuf_rd_idx];
      dbuf_rd_strb <= buffer_strb[dbuf_rd_idx];
    end
  end

  // Requester side: per-slot state and the fields asked for
  logic [SLOTS-1:0] read_busy = '0;
  logic [SLOTS-1:0] write_busy = '0;
  logic [38:0] slot_laddr[SLOTS];
  logic [3:0] slot_cls[SLOTS];
  int reads_asked = 0;
  int writes_asked = 0;
  int reads_done = 0;
  int writes_done = 0;
  int read_errors = 0;
  int write_errors = 0;
  int errors_logged = 0;
  int read_errors_logged = 0;
  int write_errors_logged = 0;

  // Error records due in the next cycle, and the longest run of cycles in
  // which both an R and a B failed
  logic rd_err_due = 1'b0;
  logic wr_err_due = 1'b0;
  logic [55:0] rd_err_expect;
  logic [55:0] wr_err_expect;
  int both_fail_run = 0;
  int both_fail_longest = 0;

  // Slice side
  int order_mode = ORDER_FREE;
  int ready_percent = 50;
  int delay_max = 20;
  int error_percent = 5;
  int b_percent = 67;
  logic stall_bursts = 1'b0;
  logic [15:0] room_mask = '1;
  logic room_flicker = 1'b0;
  int room_percent = 60;

  typedef struct {
    logic [7:0]  id;
    logic [47:0] addr;
    logic [3:0]  user;
    int          due;
  } beat_t;

  beat_t reads_waiting[$];
  logic [7:0] aw_accepted[$];
  int w_accepted = 0;
  int aw_count = 0;
  logic [7:0] writes_complete[$];
  int write_due[$];
  int cycle = 0;
  int aw_per_class[16];
  int ar_per_class[16];
  int aw_fires = 0;
  int w_fires = 0;

  // Expected W lines in AW order
  logic [511:0] w_line[$];
  logic [63:0] w_strb[$];
  logic [7:0] aw_seen_order[$];

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // AR taken: answer later, out of order
      if (m_axi_arvalid && m_axi_arready) begin
        beat_t b;
        b.id   = m_axi_arid;
        b.addr = m_axi_araddr;
        b.user = m_axi_aruser;
        b.due  = cycle + $urandom_range(1, delay_max);
        if (m_axi_araddr != {slot_laddr[m_axi_arid], SLICE, 6'd0}) fail("AR address");
        if (m_axi_aruser != slot_cls[m_axi_arid]) fail("AR class");
        ar_per_class[m_axi_aruser]++;
        reads_waiting.push_back(b);
      end

      // AW and W, matched in AW order
      if (m_axi_awvalid && m_axi_awready) begin
        if (m_axi_awaddr != {slot_laddr[m_axi_awid], SLICE, 6'd0}) fail("AW address");
        if (m_axi_awuser != slot_cls[m_axi_awid]) fail("AW class");
        aw_accepted.push_back(m_axi_awid);
        aw_per_class[m_axi_awuser]++;
        aw_fires++;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_fires++;
        if (!m_axi_wlast) fail("W without WLAST");
        w_accepted++;
      end

      // R delivered
      if (m_axi_rvalid && m_axi_rready) begin
        if (!rd_done_valid || rd_done_id != m_axi_rid[6:0]) fail("read done");
        if (rd_done_err != m_axi_rresp[1]) fail("read error flag");
        if (!dbuf_wr_en || dbuf_wr_data != m_axi_rdata || dbuf_wr_idx != m_axi_rid[6:0])
          fail("read line into the data buffer");
        read_busy[m_axi_rid] = 1'b0;
        reads_done++;
        if (m_axi_rresp[1]) read_errors++;
      end else if (rd_done_valid) begin
        fail("read done without R");
      end

      // B delivered
      if (m_axi_bvalid && m_axi_bready) begin
        if (!wr_done_valid || wr_done_id != m_axi_bid[6:0]) fail("write done");
        if (wr_done_err != m_axi_bresp[1]) fail("write error flag");
        write_busy[m_axi_bid] = 1'b0;
        writes_done++;
        if (m_axi_bresp[1]) write_errors++;
      end else if (wr_done_valid) begin
        fail("write done without B");
      end

      // Error events, one cycle after their R or B, each on its own port
      if (err_valid != rd_err_due) fail("read error event");
      else if (err_valid && err_rec != rd_err_expect)
        fail($sformatf("read error record %h, expected %h", err_rec, rd_err_expect));
      if (wr_err_valid != wr_err_due) fail("write error event");
      else if (wr_err_valid && wr_err_rec != wr_err_expect)
        fail($sformatf("write error record %h, expected %h", wr_err_rec, wr_err_expect));
      if (err_valid) read_errors_logged++;
      if (wr_err_valid) write_errors_logged++;
      errors_logged = read_errors_logged + write_errors_logged;
      rd_err_due = m_axi_rvalid && m_axi_rready && m_axi_rresp[1];
      wr_err_due = m_axi_bvalid && m_axi_bready && m_axi_bresp[1];
      rd_err_expect = {4'd3, 5'd0, 1'b0, m_axi_rid[6:0], slot_laddr[m_axi_rid[6:0]]};
      wr_err_expect = {4'd4, 5'd0, 1'b0, m_axi_bid[6:0], slot_laddr[m_axi_bid[6:0]]};
      both_fail_run = (rd_err_due && wr_err_due) ? both_fail_run + 1 : 0;
      if (both_fail_run > both_fail_longest) both_fail_longest = both_fail_run;
    end else begin
      rd_err_due = 1'b0;
      wr_err_due = 1'b0;
      both_fail_run = 0;
    end
  end

  // W data against the line of the AW in the same position
  int w_checked = 0;
  logic [7:0] aw_order_q[$];
  logic aw_pending_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_awvalid && !aw_pending_seen) aw_order_q.push_back(m_axi_awid);
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_order_q.size() == 0) begin
          fail("W before its AW was presented");
        end else begin
          logic [7:0] id;
          id = aw_order_q.pop_front();
          if (m_axi_wdata != buffer_line[id] || m_axi_wstrb != buffer_strb[id]) begin
            fail($sformatf("W line of slot %0d", id));
          end
          w_checked++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) aw_pending_seen <= 1'b0;
    else aw_pending_seen <= m_axi_awvalid && !m_axi_awready;
  end

  // Filter sweep: init_done is a register that rises some cycles after reset
  int sweep_cycles = 12;
  int sweep_left = 0;
  int sweep_offers = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done  <= 1'b0;
      sweep_left <= sweep_cycles;
    end else if (sweep_left > 0) begin
      sweep_left <= sweep_left - 1;
    end else begin
      init_done <= 1'b1;
    end
  end

  // Nothing is taken or presented during the sweep, and requests, R and B
  // are taken in every cycle after it
  always @(posedge clk) begin
    if (rst_n && !init_done) begin
      if (ar_valid || trk_aw_valid || bib_aw_valid) sweep_offers++;
      if (ar_ready || trk_aw_ready || bib_aw_ready || m_axi_rready || m_axi_bready ||
          m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)
        fail("port active during the init sweep");
    end
    if (rst_n && init_done &&
        !(ar_ready && trk_aw_ready && bib_aw_ready && m_axi_rready && m_axi_bready))
      fail("a ready low after the init sweep");
  end

  // AR and AW first presented only in a cycle in which their class has room.
  // We also count the requests that the manager put back to wait because
  // their room fell after they were chosen, which the port cannot show.
  logic ar_pending_seen;
  int   room_fell_count = 0;
  int   put_back_count = 0;

  always @(posedge clk) begin
    if (rst_n && (u_memif.ar_back || u_memif.aw_back)) put_back_count++;
  end

  always @(posedge clk) begin
    if (!rst_n) ar_pending_seen <= 1'b0;
    else ar_pending_seen <= m_axi_arvalid && !m_axi_arready;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_arvalid && !ar_pending_seen && !m_axi_arroom[m_axi_aruser])
        fail($sformatf("AR of class %0d first presented without room", m_axi_aruser));
      if (m_axi_awvalid && !aw_pending_seen && !m_axi_awroom[m_axi_awuser])
        fail($sformatf("AW of class %0d first presented without room", m_axi_awuser));
      if (ar_pending_seen && !m_axi_arroom[m_axi_aruser]) room_fell_count++;
      if (aw_pending_seen && !m_axi_awroom[m_axi_awuser]) room_fell_count++;
    end
  end

  function automatic logic [15:0] random_room();
    logic [15:0] room;
    for (int c = 0; c < 16; c++) room[c] = $urandom_range(0, 99) < room_percent;
    return room;
  endfunction

  // Slice drivers, just after the edge
  always @(posedge clk) begin
    #1;
    m_axi_arroom  <= room_flicker ? random_room() : stall_bursts ? room_mask : '1;
    m_axi_awroom  <= room_flicker ? random_room() : stall_bursts ? room_mask : '1;

    // Address and data readies by the chosen order
    m_axi_arready <= $urandom_range(0, 99) < ready_percent;
    case (order_mode)
      ORDER_AW_FIRST: begin
        m_axi_awready <= $urandom_range(0, 99) < ready_percent;
        m_axi_wready  <= ($urandom_range(0, 99) < ready_percent) && (aw_fires > w_fires);
      end
      ORDER_W_FIRST: begin
        m_axi_wready  <= $urandom_range(0, 99) < ready_percent;
        m_axi_awready <= ($urandom_range(0, 99) < ready_percent) && (w_fires > aw_fires);
      end
      default: begin
        m_axi_awready <= $urandom_range(0, 99) < ready_percent;
        m_axi_wready  <= $urandom_range(0, 99) < ready_percent;
      end
    endcase

    // R: one due read, in any order. The slice is reset with us.
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
    end else if (!m_axi_rvalid || m_axi_rready) begin
      m_axi_rvalid <= 1'b0;
      for (int i = 0; i < reads_waiting.size(); i++) begin
        if (reads_waiting[i].due <= cycle && $urandom_range(0, 99) < b_percent) begin
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= reads_waiting[i].id;
          m_axi_rdata <= random_line();
          m_axi_rresp <= ($urandom_range(
              0, 99
          ) < error_percent) ? ($urandom_range(
              0, 1
          ) ? 2'b10 : 2'b11) : 2'b00;
          reads_waiting.delete(i);
          break;
        end
      end
    end

    // B once both AW and W of the oldest write are in
    if (!rst_n) begin
      m_axi_bvalid <= 1'b0;
    end else if (!m_axi_bvalid || m_axi_bready) begin
      m_axi_bvalid <= 1'b0;
      if (aw_accepted.size() > 0 && w_accepted > 0 && $urandom_range(0, 99) < b_percent) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= aw_accepted.pop_front();
        w_accepted--;
        m_axi_bresp <= ($urandom_range(
            0, 99
        ) < error_percent) ? ($urandom_range(
            0, 1
        ) ? 2'b10 : 2'b11) : 2'b00;
      end
    end
  end

  // Requester: new reads and writes on free slots, each held until taken
  int request_percent = 50;

  // While some classes have no room, only a few of their requests are made,
  // so that they do not take every slot
  int blocked_asked = 0;

  function automatic logic [3:0] pick_class();
    logic [3:0] c;
    c = 4'($urandom);
    if (stall_bursts && !room_mask[c]) begin
      if (blocked_asked >= 16) c = 4'($urandom_range(8, 15));
      else blocked_asked++;
    end
    return c;
  endfunction

  task automatic pick_free(input logic [SLOTS-1:0] busy, input int low, input int high,
                           output int slot);
    slot = -1;
    for (int tries = 0; tries < 8; tries++) begin
      int s;
      s = $urandom_range(low, high);
      if (!busy[s]) begin
        slot = s;
        break;
      end
    end
  endtask

  always @(posedge clk) begin
    int   slot;
    logic ar_taken;
    logic trk_taken;
    logic bib_taken;
    ar_taken  = ar_valid && ar_ready;
    trk_taken = trk_aw_valid && trk_aw_ready;
    bib_taken = bib_aw_valid && bib_aw_ready;
    #1;
    if (!rst_n) begin
      ar_valid <= 1'b0;
      trk_aw_valid <= 1'b0;
      bib_aw_valid <= 1'b0;
    end else begin
      if (ar_taken || !ar_valid) begin
        ar_valid <= 1'b0;
        pick_free(read_busy | write_busy, 0, TRK - 1, slot);
        if (slot >= 0 && $urandom_range(0, 99) < request_percent) begin
          read_busy[slot]  = 1'b1;
          slot_laddr[slot] = {$urandom, 7'($urandom)};
          slot_cls[slot]   = pick_class();
          ar_valid <= 1'b1;
          ar_idx   <= 6'(slot);
          ar_laddr <= slot_laddr[slot];
          ar_cls   <= slot_cls[slot];
          reads_asked++;
        end
      end
      if (trk_taken || !trk_aw_valid) begin
        trk_aw_valid <= 1'b0;
        pick_free(read_busy | write_busy, 0, TRK - 1, slot);
        if (slot >= 0 && $urandom_range(0, 99) < request_percent) begin
          write_busy[slot] = 1'b1;
          slot_laddr[slot] = {$urandom, 7'($urandom)};
          slot_cls[slot] = pick_class();
          buffer_line[slot] = random_line();
          buffer_strb[slot] = {$urandom, $urandom};
          trk_aw_valid <= 1'b1;
          trk_aw_idx   <= 6'(slot);
          trk_aw_laddr <= slot_laddr[slot];
          trk_aw_cls   <= slot_cls[slot];
          writes_asked++;
        end
      end
      if (bib_taken || !bib_aw_valid) begin
        bib_aw_valid <= 1'b0;
        pick_free(write_busy, TRK, SLOTS - 1, slot);
        if (slot >= 0 && $urandom_range(0, 99) < request_percent) begin
          write_busy[slot] = 1'b1;
          slot_laddr[slot] = {$urandom, 7'($urandom)};
          slot_cls[slot] = pick_class();
          buffer_line[slot] = random_line();
          buffer_strb[slot] = '1;
          bib_aw_valid <= 1'b1;
          bib_aw_idx   <= 4'(slot - TRK);
          bib_aw_laddr <= slot_laddr[slot];
          bib_aw_cls   <= slot_cls[slot];
          writes_asked++;
        end
      end
    end
  end

  // Reset in mid-traffic: nothing is taken while it is asserted, and every
  // model forgets what was in flight, as the slice and the tracker do
  task automatic reset_mid_traffic();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    #1;
    if (ar_ready || trk_aw_ready || bib_aw_ready || m_axi_rready || m_axi_bready)
      fail("a request or response taken in the first cycle of reset");
    repeat (4) begin
      @(posedge clk);
      #1;
      if (ar_ready || trk_aw_ready || bib_aw_ready || m_axi_rready || m_axi_bready ||
          m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || err_valid)
        fail("port active in reset");
    end
    reads_waiting.delete();
    aw_accepted.delete();
    aw_order_q.delete();
    w_accepted = 0;
    aw_fires = 0;
    w_fires = 0;
    read_busy = '0;
    write_busy = '0;
    reads_asked = reads_done;
    writes_asked = writes_done;
    read_errors_logged = read_errors;
    write_errors_logged = write_errors;
    errors_logged = read_errors + write_errors;
    w_checked = writes_done;
    rst_n = 1'b1;
    #1;
    if (!idle) fail("not idle after reset");
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    request_percent = 0;
    ready_percent = 100;
    stall_bursts = 1'b0;
    room_flicker = 1'b0;
    for (int i = 0; i < 2000 && !(idle && !ar_valid && !trk_aw_valid && !bib_aw_valid); i++) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (!idle) fail("not idle after the drain");
    if (reads_done != reads_asked || writes_done != writes_asked) begin
      fail($sformatf(
           "reads %0d of %0d, writes %0d of %0d done",
           reads_done,
           reads_asked,
           writes_done,
           writes_asked
           ));
    end
  endtask

  initial begin
    int seed;
    int first_aw;
    int first_w;
    int held_ar;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Random order of AW and W, random backpressure
    order_mode = ORDER_FREE;
    run(PHASE_CYCLES);
    drain();

    // The slice takes W only after its AW, then AW only after its W
    request_percent = 50;
    ready_percent = 60;
    order_mode = ORDER_AW_FIRST;
    run(PHASE_CYCLES);
    drain();
    request_percent = 50;
    ready_percent = 60;
    order_mode = ORDER_W_FIRST;
    run(PHASE_CYCLES);
    drain();

    // Room: classes 0 to 7 without room for a while, others must go on
    request_percent = 50;
    ready_percent = 80;
    order_mode = ORDER_FREE;
    room_mask = 16'hFF00;
    blocked_asked = 0;
    stall_bursts = 1'b1;
    for (int c = 0; c < 16; c++) begin
      aw_per_class[c] = 0;
      ar_per_class[c] = 0;
    end
    run(PHASE_CYCLES);
    for (int c = 0; c < 8; c++) begin
      if (ar_per_class[c] != 0 || aw_per_class[c] != 0) fail("request of a class without room");
    end
    held_ar = 0;
    for (int c = 8; c < 16; c++) held_ar += ar_per_class[c] + aw_per_class[c];
    if (held_ar < PHASE_CYCLES / 8) fail("classes with room held up");
    room_mask = '1;
    drain();

    // Room bits that change every cycle: a request chosen with room is
    // presented only if its class still has room in the next cycle, and a
    // presented one stays until taken
    request_percent = 60;
    ready_percent = 50;
    order_mode = ORDER_FREE;
    room_flicker = 1'b1;
    first_aw = aw_fires;
    held_ar = reads_done;
    room_fell_count = 0;
    put_back_count = 0;
    run(PHASE_CYCLES);
    if (reads_done - held_ar < PHASE_CYCLES / 8 || aw_fires - first_aw < PHASE_CYCLES / 8)
      fail($sformatf(
           "flickering room: %0d reads and %0d writes in %0d cycles",
           reads_done - held_ar,
           aw_fires - first_aw,
           PHASE_CYCLES
           ));
    if (room_fell_count == 0) fail("flickering room: no presented request saw its room fall");
    if (put_back_count == 0) fail("flickering room: no chosen request put back");
    drain();

    // Reset with reads and writes in flight, then traffic at once
    request_percent = 60;
    ready_percent = 50;
    order_mode = ORDER_FREE;
    run(PHASE_CYCLES / 4);
    reset_mid_traffic();
    run(PHASE_CYCLES / 4);
    drain();

    // One write a cycle with a slice that never stalls
    order_mode = ORDER_FREE;
    ready_percent = 100;
    delay_max = 4;
    error_percent = 0;
    b_percent = 100;
    request_percent = 100;
    first_aw = aw_fires;
    first_w = w_fires;
    run(STREAM_CYCLES);
    if (aw_fires - first_aw < STREAM_CYCLES * 9 / 10 || w_fires - first_w < STREAM_CYCLES * 9 / 10)
      fail($sformatf(
           "stream: %0d AW and %0d W in %0d cycles",
           aw_fires - first_aw,
           w_fires - first_w,
           STREAM_CYCLES
           ));
    drain();

    // Every R and B fails, with one of each in most cycles: the old shared
    // queue of four lost errors after three such cycles in a row
    order_mode = ORDER_FREE;
    ready_percent = 100;
    delay_max = 2;
    error_percent = 100;
    b_percent = 100;
    request_percent = 100;
    both_fail_longest = 0;
    run(STREAM_CYCLES);
    if (both_fail_longest < 16)
      fail($sformatf("error storm: at most %0d cycles in a row with both an R and a B error",
                     both_fail_longest));
    drain();

    if (read_errors != read_errors_logged || write_errors != write_errors_logged) begin
      fail($sformatf(
           "%0d read and %0d write errors, %0d and %0d reported",
           read_errors,
           write_errors,
           read_errors_logged,
           write_errors_logged
           ));
    end
    if (w_checked != writes_done) fail("W lines checked");
    if (sweep_offers == 0) fail("no request offered during an init sweep");

    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS: %0d reads, %0d writes, %0d slice errors logged", reads_done, writes_done,
             errors_logged);
    $finish;
  end

endmodule
