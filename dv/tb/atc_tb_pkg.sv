// Requester, memory controller and APB models around the slice

package atc_tb_pkg;
  import atc_ref_pkg::*;

  // Lookup trace encodings
  localparam int TRACE_READ = 0;
  localparam int TRACE_WRITE = 1;
  localparam int TRACE_FILL = 2;
  localparam int TRACE_MAINT = 3;
  localparam int TRACE_INIT = 4;

  localparam int LOOKUP_HIT = 0;
  localparam int LOOKUP_ALLOCATE = 1;
  localparam int LOOKUP_MERGE = 2;
  localparam int LOOKUP_FULL_WRITE = 3;
  localparam int LOOKUP_BYPASS = 4;
  localparam int LOOKUP_WAIT = 5;
  localparam int LOOKUP_INSTALL = 6;

  localparam bit [1:0] AXI_OKAY = 2'd0;
  localparam bit [1:0] AXI_SLVERR = 2'd2;
  localparam bit [1:0] AXI_DECERR = 2'd3;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CONFIG = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
  localparam bit [11:0] REG_IRQ_MASK = 12'h014;
  localparam bit [11:0] REG_EPSILON = 12'h018;
  localparam bit [11:0] REG_PDP_CFG = 12'h01C;
  localparam bit [11:0] REG_WB_CAP = 12'h020;
  localparam bit [11:0] REG_MAINT_CMD = 12'h024;
  localparam bit [11:0] REG_MAINT_SETWAY = 12'h028;
  localparam bit [11:0] REG_MAINT_ADDR_LO = 12'h02C;
  localparam bit [11:0] REG_MAINT_ADDR_HI = 12'h030;
  localparam bit [11:0] REG_MAINT_COUNT = 12'h034;
  localparam bit [11:0] REG_WB_MAINT = 12'h038;
  localparam bit [11:0] REG_ECC_CORR = 12'h040;
  localparam bit [11:0] REG_ECC_UNCORR = 12'h044;
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'h048;
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'h04C;
  localparam bit [11:0] REG_ERR_INJECT = 12'h058;
  localparam bit [11:0] REG_PDP_PD = 12'h080;
  localparam bit [11:0] REG_WAY_MASK = 12'h100;
  localparam bit [11:0] REG_MSHR_QUOTA = 12'h140;
  localparam bit [11:0] REG_RD_QUOTA = 12'h180;
  localparam bit [11:0] REG_WR_QUOTA = 12'h1C0;
  localparam bit [11:0] REG_COUNTERS = 12'h200;

  localparam int STATUS_READY = 0;
  localparam int STATUS_IDLE = 1;

  localparam int IRQ_ECC_CORR = 1;
  localparam int IRQ_ECC_UNCORR = 2;
  localparam int IRQ_FILL_ERR = 3;
  localparam int IRQ_WB_ERR = 4;

  // Trackers behind the upstream port
  localparam int READ_TRACKERS = 64;
  localparam int WRITE_TRACKERS = 32;
  localparam int RD_MAX_RESET = 64;
  localparam int WR_MAX_RESET = 32;

  // How the requester treats the room outputs
  localparam int ROOM_IGNORE = 0;
  localparam int ROOM_INTERCONNECT = 1;

  // Cycles after a quota write before the room rule is checked again
  localparam int QUOTA_SETTLE = 4;

  typedef class atc_env;

  // One upstream request and what came back for it
  class atc_req;
    bit             is_write;
    bit     [  7:0] id;
    bit     [ 47:0] addr;
    bit     [  3:0] cls;
    bit     [  7:0] len;
    bit     [  2:0] size;
    bit     [  1:0] burst;
    bit     [511:0] wdata         [$];
    bit     [ 63:0] wstrb         [$];

    bit             aw_done;
    int             w_sent;
    bit             presented;
    longint         create_cycle;
    longint         present_cycle;
    bit             accepted;
    longint         accept_cycle;
    bit             done;
    bit             abandoned;
    longint         done_cycle;
    bit     [511:0] rdata         [$];
    bit     [  1:0] resp          [$];

    // Set once its tracker is free again, when the response is first presented
    bit tracker_freed;
    longint freed_cycle;

    function new(bit is_write, bit [7:0] id, bit [47:0] addr, bit [3:0] cls, bit [7:0] len = 0);
      this.is_write = is_write;
      this.id = id;
      this.addr = addr;
      this.cls = cls;
      this.len = len;
      this.size = 3'($urandom_range(6));
      this.burst = 2'($urandom_range(2));
      aw_done = 0;
      w_sent = 0;
      presented = 0;
      create_cycle = 0;
      present_cycle = 0;
      accepted = 0;
      accept_cycle = 0;
      done = 0;
      abandoned = 0;
      done_cycle = 0;
    endfunction

    // Cycles from the first VALID to the last response beat
    function int latency();
      return int'(done_cycle - present_cycle);
    endfunction

    function bit [1:0] last_resp();
      return resp.size() == 0 ? 2'bxx : resp[resp.size()-1];
    endfunction

    function string describe();
      return $sformatf("%s id %02h addr %012h class %0d len %0d", is_write ? "write" : "read", id,
                       addr, cls, len);
    endfunction
  endclass

  class atc_apb_op;
    bit            write;
    bit     [11:0] addr;
    bit     [31:0] wdata;
    bit     [ 3:0] strb;
    bit     [31:0] rdata;
    bit            slverr;
    bit            done;
    bit            abandoned;
    longint        done_cycle;

    function new(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb);
      this.write = write;
      this.addr = addr;
      this.wdata = wdata;
      this.strb = strb;
      rdata = 0;
      slverr = 0;
      done = 0;
      abandoned = 0;
      done_cycle = 0;
    endfunction
  endclass

  // Upstream AXI requester
  class atc_requester;
    virtual atc_slc_if         vif;
    atc_env                    env;

    int                        ar_rate;
    int                        aw_rate;
    int                        w_rate;
    int                        rready_rate;
    int                        bready_rate;
    bit                        w_before_aw;

    atc_req                    ar_queue         [  $];
    atc_req                    aw_queue         [  $];
    atc_req                    w_queue          [  $];
    atc_req                    ar_current;
    atc_req                    aw_current;
    atc_req                    read_pending     [256] [$];
    atc_req                    write_pending    [256] [$];
    int                        outstanding;

    bit                        r_stalled;
    bit                [  7:0] r_stalled_id;
    bit                [511:0] r_stalled_data;
    bit                [  1:0] r_stalled_resp;
    bit                        r_stalled_last;
    bit                        b_stalled;
    bit                [  7:0] b_stalled_id;
    bit                [  1:0] b_stalled_resp;

    longint                    r_beats;
    longint                    b_count;

    // Interconnect mode: one queue per class, presented only with room
    int                        room_mode;
    bit                        manual_ar;
    bit                        manual_aw;
    atc_req                    ar_class_queue   [ 16] [$];
    atc_req                    aw_class_queue   [ 16] [$];
    int                        ar_turn;
    int                        aw_turn;

    // Trackers held per class, and the room that follows from them
    int                        rd_held          [ 16];
    int                        wr_held          [ 16];
    int                        rd_held_peak     [ 16];
    int                        wr_held_peak     [ 16];
    int                        rd_max           [ 16];
    int                        rd_reserve       [ 16];
    int                        wr_max           [ 16];
    int                        wr_reserve       [ 16];
    bit                        room_check;
    bit                        room_known;
    longint                    room_check_from;
    bit                [ 15:0] ar_room_expected;
    bit                [ 15:0] aw_room_expected;
    longint                    room_mismatches;
    longint                    room_low_cycles  [ 16];

    function new(virtual atc_slc_if vif, atc_env env);
      this.vif = vif;
      this.env = env;
      ar_rate = 100;
      aw_rate = 100;
      w_rate = 100;
      rready_rate = 100;
      bready_rate = 100;
      w_before_aw = 0;
      ar_current = null;
      aw_current = null;
      outstanding = 0;
      r_stalled = 0;
      b_stalled = 0;
      r_beats = 0;
      b_count = 0;
      room_mode = ROOM_IGNORE;
      manual_ar = 0;
      manual_aw = 0;
      ar_turn = 0;
      aw_turn = 0;
      room_check = 1;
      room_mismatches = 0;
      room_check_from = 0;
      reset_quotas();
      clear_trackers();
    endfunction

    function void reset_quotas();
      for (int c = 0; c < 16; c++) begin
        rd_max[c] = RD_MAX_RESET;
        rd_reserve[c] = 1;
        wr_max[c] = WR_MAX_RESET;
        wr_reserve[c] = 1;
      end
    endfunction

    function void clear_trackers();
      for (int c = 0; c < 16; c++) begin
        rd_held[c] = 0;
        wr_held[c] = 0;
        rd_held_peak[c] = 0;
        wr_held_peak[c] = 0;
        room_low_cycles[c] = 0;
      end
      room_known = 0;
    endfunction

    function void clear_peaks();
      for (int c = 0; c < 16; c++) begin
        rd_held_peak[c] = rd_held[c];
        wr_held_peak[c] = wr_held[c];
      end
    endfunction

    function void send(atc_req req);
      outstanding++;
      req.create_cycle = env.cycle;
      if (room_mode == ROOM_INTERCONNECT) begin
        if (req.is_write) aw_class_queue[req.cls].push_back(req);
        else ar_class_queue[req.cls].push_back(req);
      end else if (req.is_write) begin
        aw_queue.push_back(req);
        w_queue.push_back(req);
      end else begin
        ar_queue.push_back(req);
      end
    endfunction

    function void drop_all();
      atc_req req;
      foreach (ar_queue[i]) ar_queue[i].abandoned = 1;
      foreach (aw_queue[i]) aw_queue[i].abandoned = 1;
      foreach (w_queue[i]) w_queue[i].abandoned = 1;
      for (int id = 0; id < 256; id++) begin
        for (int i = 0; i < read_pending[id].size(); i++) read_pending[id][i].abandoned = 1;
        for (int i = 0; i < write_pending[id].size(); i++) write_pending[id][i].abandoned = 1;
        read_pending[id].delete();
        write_pending[id].delete();
      end
      if (ar_current != null) ar_current.abandoned = 1;
      if (aw_current != null) aw_current.abandoned = 1;
      for (int c = 0; c < 16; c++) begin
        foreach (ar_class_queue[c][i]) ar_class_queue[c][i].abandoned = 1;
        foreach (aw_class_queue[c][i]) aw_class_queue[c][i].abandoned = 1;
        ar_class_queue[c].delete();
        aw_class_queue[c].delete();
      end
      clear_trackers();
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      ar_current  = null;
      aw_current  = null;
      outstanding = 0;
      r_stalled   = 0;
      b_stalled   = 0;
      vif.s_axi_arvalid <= 0;
      vif.s_axi_awvalid <= 0;
      vif.s_axi_wvalid  <= 0;
    endfunction

    function void step_reset();
      vif.s_axi_arvalid <= 0;
      vif.s_axi_awvalid <= 0;
      vif.s_axi_wvalid  <= 0;
      vif.s_axi_rready  <= 1'($urandom_range(1));
      vif.s_axi_bready  <= 1'($urandom_range(1));
    endfunction

    function bit chance(int percent);
      return percent >= 100 || $urandom_range(99) < percent;
    endfunction

    function void mark_presented(atc_req req);
      req.presented = 1;
      req.present_cycle = env.cycle + 1;
    endfunction

    function void drive_ar(atc_req req);
      mark_presented(req);
      vif.s_axi_arvalid <= 1;
      vif.s_axi_arid <= req.id;
      vif.s_axi_araddr <= req.addr;
      vif.s_axi_arlen <= req.len;
      vif.s_axi_arsize <= req.size;
      vif.s_axi_arburst <= req.burst;
      vif.s_axi_arlock <= 1'($urandom_range(1));
      vif.s_axi_arcache <= 4'($urandom);
      vif.s_axi_arprot <= 3'($urandom);
      vif.s_axi_arqos <= 4'($urandom);
      vif.s_axi_aruser <= req.cls;
    endfunction

    function void drive_aw(atc_req req);
      mark_presented(req);
      vif.s_axi_awvalid <= 1;
      vif.s_axi_awid <= req.id;
      vif.s_axi_awaddr <= req.addr;
      vif.s_axi_awlen <= req.len;
      vif.s_axi_awsize <= req.size;
      vif.s_axi_awburst <= req.burst;
      vif.s_axi_awlock <= 1'($urandom_range(1));
      vif.s_axi_awcache <= 4'($urandom);
      vif.s_axi_awprot <= 3'($urandom);
      vif.s_axi_awqos <= 4'($urandom);
      vif.s_axi_awuser <= req.cls;
    endfunction

    // Called once per rising edge, with the values the slice saw before it
    function void step();
      atc_req req;

      free_presented();
      check_room();

      // Address and data handshakes
      if (ar_current != null && vif.s_axi_arready) begin
        take_tracker(0, ar_current.cls);
        ar_current.accepted = 1;
        ar_current.accept_cycle = env.cycle;
        read_pending[ar_current.id].push_back(ar_current);
        env.on_ar_accepted(ar_current);
        ar_current = null;
      end
      if (aw_current != null && vif.s_axi_awready) begin
        take_tracker(1, aw_current.cls);
        aw_current.accepted = 1;
        aw_current.aw_done = 1;
        aw_current.accept_cycle = env.cycle;
        write_pending[aw_current.id].push_back(aw_current);
        env.on_aw_accepted(aw_current);
        aw_current = null;
      end
      if (vif.s_axi_wvalid && vif.s_axi_wready && w_queue.size() != 0) begin
        req = w_queue[0];
        if (!req.aw_done)
          env.error($sformatf("W beat %0d accepted before the AW of %s", req.w_sent, req.describe()
                    ));
        env.on_w_beat(req, req.wdata[req.w_sent], req.wstrb[req.w_sent], req.w_sent == req.len);
        req.w_sent++;
        if (req.w_sent > req.len) void'(w_queue.pop_front());
      end

      // Responses
      if (vif.s_axi_rvalid && vif.s_axi_rready) r_beat();
      if (vif.s_axi_bvalid && vif.s_axi_bready) b_resp();
      check_stable();
      predict_room();

      // Next address beats; in interconnect mode they wait for the room bits
      if (manual_ar) begin
        // pins driven by the test
      end else if (room_mode == ROOM_INTERCONNECT) begin
        if (ar_current == null) vif.s_axi_arvalid <= 0;
      end else if (ar_current == null && ar_queue.size() != 0 && chance(ar_rate)) begin
        ar_current = ar_queue.pop_front();
        drive_ar(ar_current);
      end else if (ar_current == null) begin
        vif.s_axi_arvalid <= 0;
      end
      if (manual_aw) begin
        // pins driven by the test
      end else if (room_mode == ROOM_INTERCONNECT) begin
        if (aw_current == null) vif.s_axi_awvalid <= 0;
      end else if (aw_current == null && aw_queue.size() != 0 && chance(aw_rate)) begin
        aw_current = aw_queue.pop_front();
        drive_aw(aw_current);
      end else if (aw_current == null) begin
        vif.s_axi_awvalid <= 0;
      end

      // W is offered once its AW is out, or earlier when asked to
      if (vif.s_axi_wvalid && !vif.s_axi_wready) begin
        // hold the beat
      end else if (w_queue.size() != 0 && (w_queue[0].aw_done || w_queue[0] == aw_current ||
                                           w_before_aw) && chance(
              w_rate
          )) begin
        req = w_queue[0];
        vif.s_axi_wvalid <= 1;
        vif.s_axi_wdata  <= req.wdata[req.w_sent];
        vif.s_axi_wstrb  <= req.wstrb[req.w_sent];
        vif.s_axi_wlast  <= req.w_sent == req.len;
      end else begin
        vif.s_axi_wvalid <= 0;
      end

      vif.s_axi_rready <= chance(rready_rate);
      vif.s_axi_bready <= chance(bready_rate);
    endfunction

    function void r_beat();
      atc_req req;
      bit     last_expected;
      r_beats++;
      env.progress();
      if (read_pending[vif.s_axi_rid].size() == 0) begin
        env.error($sformatf("R beat with ID %02h and no read outstanding", vif.s_axi_rid));
        env.sb_r_beat(vif.s_axi_rid, vif.s_axi_rdata, vif.s_axi_rresp, vif.s_axi_rlast);
        return;
      end
      req = read_pending[vif.s_axi_rid][0];
      req.rdata.push_back(vif.s_axi_rdata);
      req.resp.push_back(vif.s_axi_rresp);
      last_expected = req.rdata.size() == int'(req.len) + 1;
      if (vif.s_axi_rlast !== last_expected)
        env.error(
            $sformatf(
            "RLAST %0d on beat %0d of %s", vif.s_axi_rlast, req.rdata.size() - 1, req.describe()));
      env.sb_r_beat(vif.s_axi_rid, vif.s_axi_rdata, vif.s_axi_rresp, vif.s_axi_rlast);
      if (last_expected || vif.s_axi_rlast) begin
        if (!req.tracker_freed) rd_held[req.cls]--;
        void'(read_pending[vif.s_axi_rid].pop_front());
        req.done = 1;
        req.done_cycle = env.cycle;
        outstanding--;
      end
    endfunction

    function void b_resp();
      atc_req req;
      b_count++;
      env.progress();
      if (write_pending[vif.s_axi_bid].size() == 0) begin
        env.error($sformatf("B with ID %02h and no write outstanding", vif.s_axi_bid));
        env.sb_b_resp(vif.s_axi_bid, vif.s_axi_bresp);
        return;
      end
      req = write_pending[vif.s_axi_bid][0];
      if (req.w_sent <= req.len)
        env.error($sformatf("B before all W beats of %s (%0d sent)", req.describe(), req.w_sent));
      void'(write_pending[vif.s_axi_bid].pop_front());
      if (!req.tracker_freed) wr_held[req.cls]--;
      req.resp.push_back(vif.s_axi_bresp);
      req.done = 1;
      req.done_cycle = env.cycle;
      outstanding--;
      env.sb_b_resp(vif.s_axi_bid, vif.s_axi_bresp);
    endfunction

    // Interconnect mode, called a little after the edge, once the room bits
    // of the new cycle are out: each channel presents the next class in turn
    // whose room bit is high, and W beats follow in AW order.
    function void present();
      int cls;
      if (room_mode != ROOM_INTERCONNECT) return;
      if (!manual_ar && ar_current == null && chance(ar_rate)) begin
        cls = next_class(0);
        if (cls >= 0) begin
          ar_current = ar_class_queue[cls].pop_front();
          ar_turn = (cls + 1) % 16;
          drive_ar(ar_current);
        end
      end
      if (!manual_aw && aw_current == null && chance(aw_rate)) begin
        cls = next_class(1);
        if (cls >= 0) begin
          aw_current = aw_class_queue[cls].pop_front();
          aw_turn = (cls + 1) % 16;
          w_queue.push_back(aw_current);
          drive_aw(aw_current);
        end
      end
    endfunction

    function int next_class(bit is_write);
      bit [15:0] room = is_write ? vif.s_axi_awroom : vif.s_axi_arroom;
      for (int k = 0; k < 16; k++) begin
        int cls = ((is_write ? aw_turn : ar_turn) + k) % 16;
        int waiting = is_write ? aw_class_queue[cls].size() : ar_class_queue[cls].size();
        if (waiting != 0 && room[cls] === 1'b1) return cls;
      end
      return -1;
    endfunction

    function int queued(int cls, bit is_write);
      return is_write ? aw_class_queue[cls].size() : ar_class_queue[cls].size();
    endfunction

    // Quotas as programmed, for the room rule
    function void set_quota(bit is_write, int cls, int max, int reserve);
      if (is_write) begin
        wr_max[cls] = max;
        wr_reserve[cls] = reserve;
      end else begin
        rd_max[cls] = max;
        rd_reserve[cls] = reserve;
      end
      room_check_from = env.cycle + QUOTA_SETTLE;
    endfunction

    function void take_tracker(bit is_write, int cls);
      if (is_write) wr_held[cls]++;
      else rd_held[cls]++;
    endfunction

    // Class c may take a tracker below its MAX, and below its RESERVE or
    // while more trackers are free than the unused reserves of all classes
    function bit [15:0] room_rule(bit is_write);
      bit [15:0] room;
      int free = is_write ? WRITE_TRACKERS : READ_TRACKERS;
      int unused = 0;
      for (int c = 0; c < 16; c++) begin
        int held = is_write ? wr_held[c] : rd_held[c];
        int reserve = is_write ? wr_reserve[c] : rd_reserve[c];
        free -= held;
        if (reserve > held) unused += reserve - held;
      end
      for (int c = 0; c < 16; c++) begin
        int held = is_write ? wr_held[c] : rd_held[c];
        int max = is_write ? wr_max[c] : rd_max[c];
        int reserve = is_write ? wr_reserve[c] : rd_reserve[c];
        room[c] = held < max && (held < reserve || free > unused);
      end
      return room;
    endfunction

    // A tracker is free from the first cycle in which its last R beat or its
    // B is presented, so the room bits of that cycle already count it free.
    // The expected bits of the cycle that just ended are taken again with
    // those trackers released.
    function void free_presented();
      atc_req req;
      bit freed = 0;
      if (vif.s_axi_rvalid && vif.s_axi_rlast && !r_stalled &&
          read_pending[vif.s_axi_rid].size() != 0) begin
        req = read_pending[vif.s_axi_rid][0];
        if (!req.tracker_freed && req.rdata.size() == int'(req.len)) begin
          req.tracker_freed = 1;
          req.freed_cycle = env.cycle;
          rd_held[req.cls]--;
          freed = 1;
        end
      end
      if (vif.s_axi_bvalid && !b_stalled && write_pending[vif.s_axi_bid].size() != 0) begin
        req = write_pending[vif.s_axi_bid][0];
        if (!req.tracker_freed) begin
          req.tracker_freed = 1;
          req.freed_cycle = env.cycle;
          wr_held[req.cls]--;
          freed = 1;
        end
      end
      if (freed && room_known) begin
        ar_room_expected = room_rule(0);
        aw_room_expected = room_rule(1);
      end
    endfunction

    // Peaks are taken at the end of a cycle, so a tracker freed and one
    // taken in the same cycle do not count twice
    function void predict_room();
      for (int c = 0; c < 16; c++) begin
        if (rd_held[c] > rd_held_peak[c]) rd_held_peak[c] = rd_held[c];
        if (wr_held[c] > wr_held_peak[c]) wr_held_peak[c] = wr_held[c];
      end
      ar_room_expected = room_rule(0);
      aw_room_expected = room_rule(1);
      room_known = 1;
    endfunction

    // The room bits of the cycle that just ended, against the rule applied to
    // the trackers held at its start. Only in interconnect mode is the holding
    // buffer known to be empty, so only there is the rule exact. A bit the
    // rule clears must be low, and a bit it sets must be high unless READY
    // was held low (reset, sweep, state reset or quiesce).
    function void check_room();
      for (int c = 0; c < 16; c++) if (vif.s_axi_arroom[c] !== 1'b1) room_low_cycles[c]++;
      if (!room_known || !room_check || room_mode != ROOM_INTERCONNECT) return;
      if (env.cycle < room_check_from) return;
      if ($isunknown({vif.s_axi_arroom, vif.s_axi_awroom})) begin
        room_error("room bits unknown");
        return;
      end
      room_compare("ARROOM", vif.s_axi_arroom, ar_room_expected, vif.s_axi_arready, rd_held);
      room_compare("AWROOM", vif.s_axi_awroom, aw_room_expected, vif.s_axi_awready, wr_held);
    endfunction

    function void room_compare(string name, bit [15:0] seen, bit [15:0] expected, bit ready,
                               int held[16]);
      bit [15:0] wrong = seen & ~expected;
      if (ready) wrong |= expected & ~seen;
      else if (seen != 0) wrong |= seen;
      if (wrong == 0) return;
      for (int c = 0; c < 16; c++)
      if (wrong[c]) begin
        room_error($sformatf(
                   "%s[%0d] is %0d with READY %0d, expected %0d (class holds %0d trackers)",
                   name,
                   c,
                   seen[c],
                   ready,
                   expected[c],
                   held[c]
                   ));
        break;
      end
    endfunction

    // The first mismatches are reported, the rest counted
    function void room_error(string message);
      room_mismatches++;
      if (room_mismatches <= 10) env.error(message);
      else env.errors++;
    endfunction

    // A stalled response must hold its payload until it is taken
    function void check_stable();
      if (r_stalled && !vif.s_axi_rvalid) env.error("RVALID dropped before RREADY");
      else if (r_stalled && (vif.s_axi_rid != r_stalled_id || vif.s_axi_rdata != r_stalled_data ||
                             vif.s_axi_rresp != r_stalled_resp || vif.s_axi_rlast != r_stalled_last))
        env.error("R payload changed while stalled");
      if (b_stalled && !vif.s_axi_bvalid) env.error("BVALID dropped before BREADY");
      else if (b_stalled && (vif.s_axi_bid != b_stalled_id || vif.s_axi_bresp != b_stalled_resp))
        env.error("B payload changed while stalled");
      r_stalled = vif.s_axi_rvalid && !vif.s_axi_rready;
      r_stalled_id = vif.s_axi_rid;
      r_stalled_data = vif.s_axi_rdata;
      r_stalled_resp = vif.s_axi_rresp;
      r_stalled_last = vif.s_axi_rlast;
      b_stalled = vif.s_axi_bvalid && !vif.s_axi_bready;
      b_stalled_id = vif.s_axi_bid;
      b_stalled_resp = vif.s_axi_bresp;
    endfunction
  endclass

  // Memory controller on the downstream port
  class atc_mem_ctrl;
    virtual atc_slc_if vif;
    atc_env env;

    int min_latency;
    int max_latency;
    bit fixed_latency;
    int arready_rate;
    int awready_rate;
    int wready_rate;
    bit b_stall;
    // Lines whose fill data or write-back B the test holds back
    bit fetch_held[bit [47:0]];
    bit b_held[bit [47:0]];
    int fetch_errors[bit [47:0]];
    bit fetch_decerr[bit [47:0]];
    int write_errors[bit [47:0]];

    // Fetches by ARID
    bit fetch_busy[32];
    bit [47:0] fetch_addr[32];
    longint fetch_due[32];
    int fetch_beat[32];
    bit [255:0] fetch_data[32][2];
    bit [1:0] fetch_resp[32];
    int fetch_current;

    // Write-backs by AWID
    bit wb_busy[16];
    bit [47:0] wb_addr[16];
    int wb_beats[16];
    longint wb_due[16];
    bit wb_data_done[16];
    int wb_current;
    int aw_order[$];
    bit [255:0] early_data[$];
    bit [31:0] early_strb[$];
    bit early_last[$];

    longint fetches;
    longint write_backs;
    int fetch_count[bit [47:0]];
    int fetch_outstanding;
    int wb_outstanding;
    int fetch_outstanding_max;

    function new(virtual atc_slc_if vif, atc_env env);
      this.vif = vif;
      this.env = env;
      min_latency = 20;
      max_latency = 200;
      fixed_latency = 0;
      arready_rate = 100;
      awready_rate = 100;
      wready_rate = 100;
      b_stall = 0;
      fetches = 0;
      write_backs = 0;
      fetch_outstanding_max = 0;
      drop_all();
    endfunction

    function void drop_all();
      foreach (fetch_busy[i]) fetch_busy[i] = 0;
      foreach (wb_busy[i]) wb_busy[i] = 0;
      fetch_current = -1;
      wb_current = -1;
      fetch_held.delete();
      b_held.delete();
      fetch_outstanding = 0;
      wb_outstanding = 0;
      aw_order.delete();
      early_data.delete();
      early_strb.delete();
      early_last.delete();
      vif.m_axi_rvalid <= 0;
      vif.m_axi_bvalid <= 0;
    endfunction

    function void step_reset();
      vif.m_axi_rvalid  <= 0;
      vif.m_axi_bvalid  <= 0;
      vif.m_axi_arready <= 1'($urandom_range(1));
      vif.m_axi_awready <= 1'($urandom_range(1));
      vif.m_axi_wready  <= 1'($urandom_range(1));
    endfunction

    function bit chance(int percent);
      return percent >= 100 || $urandom_range(99) < percent;
    endfunction

    function longint due(int extra);
      return env.cycle + extra +
          (fixed_latency ? min_latency : $urandom_range(max_latency, min_latency));
    endfunction

    function void step();
      check_known();
      if (vif.m_axi_arvalid && vif.m_axi_arready) fetch_accept();
      if (vif.m_axi_awvalid && vif.m_axi_awready) wb_accept();
      if (vif.m_axi_wvalid && vif.m_axi_wready) begin
        early_data.push_back(vif.m_axi_wdata);
        early_strb.push_back(vif.m_axi_wstrb);
        early_last.push_back(vif.m_axi_wlast);
      end
      match_w();

      // Read data
      if (fetch_current >= 0) begin
        if (!vif.m_axi_rready) begin
          env.error("downstream RREADY low while RVALID is high");
        end else begin
          fetch_beat[fetch_current]++;
          if (fetch_beat[fetch_current] == 2) begin
            fetch_busy[fetch_current] = 0;
            fetch_outstanding--;
          end
          fetch_current = -1;
        end
      end
      if (fetch_current < 0) pick_fetch();

      // Write responses
      if (wb_current >= 0) begin
        if (!vif.m_axi_bready) begin
          env.error("downstream BREADY low while BVALID is high");
        end else begin
          wb_busy[wb_current] = 0;
          wb_outstanding--;
          wb_current = -1;
        end
      end
      if (wb_current < 0) pick_wb();

      vif.m_axi_arready <= chance(arready_rate);
      vif.m_axi_awready <= chance(awready_rate);
      vif.m_axi_wready  <= chance(wready_rate);
    endfunction

    function void check_known();
      if ($isunknown(
              {
                vif.m_axi_arvalid,
                vif.m_axi_awvalid,
                vif.m_axi_wvalid,
                vif.m_axi_rready,
                vif.m_axi_bready
              }
          ))
        env.error("downstream valid or ready unknown");
    endfunction

    function void fetch_accept();
      int id = vif.m_axi_arid;
      bit [47:0] addr = vif.m_axi_araddr;
      fetches++;
      if (vif.m_axi_arlen != 1 || vif.m_axi_arsize != 5 || vif.m_axi_arburst != 1 ||
          vif.m_axi_arcache != 4'b0011)
        env.error($sformatf(
                  "fetch %012h with ARLEN %0d ARSIZE %0d ARBURST %0d ARCACHE %0h",
                  addr,
                  vif.m_axi_arlen,
                  vif.m_axi_arsize,
                  vif.m_axi_arburst,
                  vif.m_axi_arcache
                  ));
      if (addr[5:0] != 0 || addr[8:6] != vif.slice_id)
        env.error($sformatf("fetch address %012h is not a line of slice %0d", addr, vif.slice_id));
      if (fetch_busy[id]) env.error($sformatf("fetch ARID %0d reused while outstanding", id));
      for (int i = 0; i < 16; i++)
      if (wb_busy[i] && wb_addr[i] == addr)
        env.error($sformatf("fetch of %012h while its write-back (AWID %0d) has no B", addr, i));
      fetch_busy[id] = 1;
      fetch_addr[id] = addr;
      fetch_due[id] = due(0);
      fetch_beat[id] = 0;
      fetch_data[id][0] = env.mem_beat(addr, 0);
      fetch_data[id][1] = env.mem_beat(addr, 1);
      fetch_resp[id] = AXI_OKAY;
      if (fetch_errors.exists(addr) && fetch_errors[addr] > 0) begin
        fetch_resp[id] = fetch_decerr.exists(addr) && fetch_decerr[addr] ? AXI_DECERR : AXI_SLVERR;
        fetch_errors[addr]--;
      end
      if (env.verbose)
        env.note($sformatf(
                 "fetch %012h ARID %0d resp %0d %0h",
                 addr,
                 id,
                 fetch_resp[id],
                 {
                   fetch_data[id][1], fetch_data[id][0]
                 }
                 ));
      if (fetch_count.exists(addr)) fetch_count[addr]++;
      else fetch_count[addr] = 1;
      fetch_outstanding++;
      if (fetch_outstanding > fetch_outstanding_max) fetch_outstanding_max = fetch_outstanding;
    endfunction

    function void pick_fetch();
      int ready[$];
      for (int i = 0; i < 32; i++)
      if (fetch_busy[i] && fetch_due[i] <= env.cycle && fetch_beat[i] < 2 &&
          !fetch_held.exists(fetch_addr[i]))
        ready.push_back(i);
      if (ready.size() == 0) begin
        vif.m_axi_rvalid <= 0;
        return;
      end
      fetch_current = ready[$urandom_range(ready.size()-1)];
      vif.m_axi_rvalid <= 1;
      vif.m_axi_rid <= 5'(fetch_current);
      vif.m_axi_rdata <= fetch_data[fetch_current][fetch_beat[fetch_current]];
      vif.m_axi_rresp <= fetch_resp[fetch_current];
      vif.m_axi_rlast <= fetch_beat[fetch_current] == 1;
    endfunction

    function void wb_accept();
      int id = vif.m_axi_awid;
      bit [47:0] addr = vif.m_axi_awaddr;
      write_backs++;
      if (vif.m_axi_awlen != 1 || vif.m_axi_awsize != 5 || vif.m_axi_awburst != 1 ||
          vif.m_axi_awcache != 4'b0011)
        env.error($sformatf(
                  "write-back %012h with AWLEN %0d AWSIZE %0d AWBURST %0d AWCACHE %0h",
                  addr,
                  vif.m_axi_awlen,
                  vif.m_axi_awsize,
                  vif.m_axi_awburst,
                  vif.m_axi_awcache
                  ));
      if (addr[5:0] != 0 || addr[8:6] != vif.slice_id)
        env.error($sformatf(
                  "write-back address %012h is not a line of slice %0d", addr, vif.slice_id));
      if (id >= 16) env.error($sformatf("write-back AWID %0d out of range", id));
      id = id % 16;
      if (wb_busy[id]) env.error($sformatf("write-back AWID %0d reused while outstanding", id));
      for (int i = 0; i < 16; i++)
      if (wb_busy[i] && wb_addr[i] == addr)
        env.error($sformatf("write-back of %012h while an older one (AWID %0d) has no B", addr, i));
      wb_busy[id] = 1;
      wb_addr[id] = addr;
      wb_beats[id] = 0;
      wb_data_done[id] = 0;
      wb_outstanding++;
      aw_order.push_back(id);
    endfunction

    // Downstream W beats follow AW order and may arrive before their AW
    function void match_w();
      while (aw_order.size() != 0 && early_data.size() != 0) begin
        int id = aw_order[0];
        bit last = early_last.pop_front();
        if (last != (wb_beats[id] == 1))
          env.error($sformatf(
                    "downstream WLAST %0d on beat %0d of %012h", last, wb_beats[id], wb_addr[id]));
        env.mem_write(wb_addr[id], wb_beats[id], early_data.pop_front(), early_strb.pop_front());
        wb_beats[id]++;
        if (wb_beats[id] == 2) begin
          void'(aw_order.pop_front());
          wb_data_done[id] = 1;
          wb_due[id] = due(0);
        end
      end
    endfunction

    function void pick_wb();
      int ready[$];
      if (b_stall) begin
        vif.m_axi_bvalid <= 0;
        return;
      end
      for (int i = 0; i < 16; i++)
      if (wb_busy[i] && wb_data_done[i] && wb_due[i] <= env.cycle && !b_held.exists(wb_addr[i]))
        ready.push_back(i);
      if (ready.size() == 0) begin
        vif.m_axi_bvalid <= 0;
        return;
      end
      wb_current = ready[$urandom_range(ready.size()-1)];
      vif.m_axi_bvalid <= 1;
      vif.m_axi_bid <= 5'(wb_current);
      vif.m_axi_bresp <= AXI_OKAY;
      if (write_errors.exists(wb_addr[wb_current]) && write_errors[wb_addr[wb_current]] > 0) begin
        write_errors[wb_addr[wb_current]]--;
        vif.m_axi_bresp <= AXI_SLVERR;
      end
    endfunction

    function bit quiet();
      return fetch_outstanding == 0 && wb_outstanding == 0;
    endfunction
  endclass

  // APB requester, no wait states expected
  class atc_apb_driver;
    virtual atc_slc_if vif;
    atc_env env;
    atc_apb_op queue[$];
    atc_apb_op current;
    bit access;

    function new(virtual atc_slc_if vif, atc_env env);
      this.vif = vif;
      this.env = env;
      current  = null;
      access   = 0;
    endfunction

    function void drop_all();
      foreach (queue[i]) queue[i].abandoned = 1;
      if (current != null) current.abandoned = 1;
      queue.delete();
      current = null;
      access  = 0;
      vif.s_apb_psel <= 0;
      vif.s_apb_penable <= 0;
    endfunction

    function void step();
      if (current != null && !access) begin
        vif.s_apb_penable <= 1;
        access = 1;
        return;
      end
      if (current != null) begin
        if (!vif.s_apb_pready) begin
          env.error($sformatf(
                    "PREADY low in the access phase of %s %03h",
                    current.write ? "write" : "read",
                    current.addr
                    ));
          return;
        end
        current.rdata = vif.s_apb_prdata;
        current.slverr = vif.s_apb_pslverr;
        current.done = 1;
        current.done_cycle = env.cycle;
        current = null;
        access = 0;
        env.progress();
      end
      if (queue.size() != 0) begin
        current = queue.pop_front();
        vif.s_apb_psel <= 1;
        vif.s_apb_penable <= 0;
        vif.s_apb_pwrite <= current.write;
        vif.s_apb_paddr <= current.addr;
        vif.s_apb_pwdata <= current.write ? current.wdata : $urandom;
        vif.s_apb_pstrb <= current.write ? current.strb : 4'h0;
        vif.s_apb_pprot <= 3'($urandom);
      end else begin
        vif.s_apb_psel <= 0;
        vif.s_apb_penable <= 0;
      end
    endfunction
  endclass

  typedef struct {
    longint    cycle;
    int        op;
    int        cls;
    bit [38:0] laddr;
    int        kind;
    int        way;
    bit        evict;
    bit        evict_dirty;
    bit [38:0] evict_laddr;
  } trace_event_t;

  // Clock loop, checks at the pins, trace and model hookup
  class atc_env;
    virtual atc_slc_if vif;
    int set_w;
    string test_name;
    longint cycle;
    int unsigned errors;
    int unsigned max_errors;
    longint last_progress;
    longint watchdog_limit;
    longint max_cycles;
    longint reset_edges;
    bit finished;

    atc_ref_model model;
    atc_scoreboard sb;
    atc_requester requester;
    atc_mem_ctrl memory;
    atc_apb_driver apb;

    // Exact prediction of every lookup
    bit exact;
    atc_req exact_queue[$];
    longint expected_hit[16];
    longint expected_miss[16];
    longint expected_bypass[16];
    longint expected_evict[16];
    int exact_mismatches;

    // What the trace showed
    longint trace_done[16];
    longint trace_hit[16];
    longint trace_bypass[16];
    longint trace_evict[16];
    longint trace_waits;
    longint trace_installs;
    longint lookups;
    bit keep_trace;
    bit verbose;
    trace_event_t trace_log[$];

    // Requests that reach the cache, by class
    longint cached_requests[16];

    // First upstream ready after the last reset
    longint release_cycle;
    longint first_upstream_ready;

    // READY and room changes away from a clock edge
    time edge_time;
    time clock_period;
    bit steady_reset;
    longint ready_glitches;

    function new(virtual atc_slc_if vif, int set_w);
      this.vif = vif;
      this.set_w = set_w;
      test_name = "none";
      cycle = 0;
      errors = 0;
      max_errors = 30;
      last_progress = 0;
      watchdog_limit = 20000;
      max_cycles = 20_000_000;
      reset_edges = 0;
      finished = 0;
      exact = 0;
      exact_mismatches = 0;
      keep_trace = 0;
      verbose = 0;
      release_cycle = 0;
      first_upstream_ready = -1;
      edge_time = 0;
      clock_period = 0;
      steady_reset = 0;
      ready_glitches = 0;
      model = new(set_w);
      sb = null;
      requester = new(vif, this);
      memory = new(vif, this);
      apb = new(vif, this);
      clear_counts();
    endfunction

    function void clear_counts();
      for (int c = 0; c < 16; c++) begin
        expected_hit[c] = 0;
        expected_miss[c] = 0;
        expected_bypass[c] = 0;
        expected_evict[c] = 0;
        trace_done[c] = 0;
        trace_hit[c] = 0;
        trace_bypass[c] = 0;
        trace_evict[c] = 0;
        cached_requests[c] = 0;
      end
      trace_waits = 0;
      trace_installs = 0;
      lookups = 0;
      exact_queue.delete();
      trace_log.delete();
    endfunction

    function void error(string message);
      errors++;
      $display("ERROR [cycle %0d] %s", cycle, message);
      if (errors >= max_errors && !finished) begin
        $display("stopping after %0d testbench errors", errors);
        finish();
      end
    endfunction

    function void note(string message);
      $display("[cycle %0d] %s", cycle, message);
    endfunction

    function void progress();
      last_progress = cycle;
    endfunction

    function int unsigned total_errors();
      int unsigned total = errors + model.errors();
      if (sb != null) total += sb.errors();
      return total;
    endfunction

    function void finish();
      int unsigned total;
      if (finished) return;
      finished = 1;
      if (sb != null) sb.report();
      total = total_errors();
      if (total == 0) begin
        $display("TEST %s PASSED", test_name);
        $finish;
      end else begin
        $display("TEST %s FAILED (%0d errors)", test_name, total);
        $fatal(1, "test %s failed", test_name);
      end
    endfunction

    // Memory image owned by the model; the scoreboard keeps its own copy
    function bit [255:0] mem_beat(bit [47:0] line_addr, int beat);
      bit [255:0] data = model.mem_beat(line_addr, beat);
      if (sb != null && sb.mem_beat(line_addr, beat) !== data)
        error($sformatf(
              "model and scoreboard memory images differ at %012h beat %0d", line_addr, beat));
      return data;
    endfunction

    function void mem_write(bit [47:0] line_addr, int beat, bit [255:0] data, bit [31:0] strb);
      if (verbose)
        note($sformatf("memory write %012h beat %0d strobes %08h %0h", line_addr, beat, strb, data
             ));
      model.mem_write(line_addr, beat, data, strb);
      if (sb != null) sb.mem_write(line_addr, beat, data, strb);
    endfunction

    function bit reaches_cache(atc_req req);
      return req.len == 0 && req.addr[8:6] == vif.slice_id;
    endfunction

    function void send(atc_req req);
      if (exact && reaches_cache(req)) exact_queue.push_back(req);
      requester.send(req);
    endfunction

    function void log_request(string what, atc_req req);
      if (verbose) note($sformatf("%s %s", what, req.describe()));
    endfunction

    function void on_ar_accepted(atc_req req);
      log_request("accepted", req);
      if (reaches_cache(req)) cached_requests[req.cls]++;
      if (sb != null) sb.ar_accepted(cycle, req.id, req.addr, req.cls, req.len);
    endfunction

    function void on_aw_accepted(atc_req req);
      log_request("accepted", req);
      if (reaches_cache(req)) cached_requests[req.cls]++;
      if (sb != null) sb.aw_accepted(cycle, req.id, req.addr, req.cls, req.len);
    endfunction

    function void on_w_beat(atc_req req, bit [511:0] data, bit [63:0] strb, bit last);
      if (verbose) note($sformatf("W %0h strobes %016h", data, strb));
      if (sb != null) sb.w_beat(cycle, data, strb, last);
    endfunction

    function void sb_r_beat(bit [7:0] id, bit [511:0] data, bit [1:0] resp, bit last);
      if (verbose) note($sformatf("R id %02h resp %0d %0h", id, resp, data));
      if (sb != null) sb.r_beat(cycle, id, data, resp, last);
    endfunction

    function void sb_b_resp(bit [7:0] id, bit [1:0] resp);
      if (verbose) note($sformatf("B id %02h resp %0d", id, resp));
      if (sb != null) sb.b_resp(cycle, id, resp);
    endfunction

    // Lookup trace
    function void trace_step();
      trace_event_t event_now;
      if ($isunknown(vif.s3_valid)) begin
        error("s3_valid unknown");
        return;
      end
      if (!vif.s3_valid) return;
      event_now.cycle = cycle;
      event_now.op = vif.s3_op;
      event_now.cls = vif.s3_cls;
      event_now.laddr = vif.s3_laddr;
      event_now.kind = vif.s3_kind;
      event_now.way = vif.s3_way;
      event_now.evict = vif.s3_evict;
      event_now.evict_dirty = vif.s3_evict_dirty;
      event_now.evict_laddr = vif.s3_evict_laddr;
      lookups++;
      if (keep_trace) trace_log.push_back(event_now);
      if (verbose)
        note($sformatf(
             "lookup op %0d class %0d line %010h kind %0d way %0d evict %0d/%0d %010h",
             event_now.op,
             event_now.cls,
             event_now.laddr,
             event_now.kind,
             event_now.way,
             event_now.evict,
             event_now.evict_dirty,
             event_now.evict_laddr
             ));
      if (sb != null)
        sb.lookup(cycle, event_now.op, event_now.cls, event_now.laddr, event_now.kind,
                  event_now.way, event_now.evict, event_now.evict_laddr, vif.s3_inst_resp);
      if (event_now.kind == LOOKUP_WAIT) trace_waits++;
      if (event_now.kind == LOOKUP_INSTALL) trace_installs++;
      if ((event_now.op == TRACE_READ || event_now.op == TRACE_WRITE) &&
          event_now.kind != LOOKUP_WAIT) begin
        trace_done[event_now.cls]++;
        if (event_now.kind == LOOKUP_HIT) trace_hit[event_now.cls]++;
        if (event_now.kind == LOOKUP_BYPASS) trace_bypass[event_now.cls]++;
        if (event_now.evict) trace_evict[event_now.cls]++;
        if (exact) exact_check(event_now);
      end
    endfunction

    function void exact_check(trace_event_t seen);
      atc_req req;
      ref_lookup_t predicted;
      string what;
      if (exact_queue.size() == 0) begin
        error($sformatf(
              "lookup of %010h class %0d with no request waiting for one", seen.laddr, seen.cls));
        return;
      end
      req = exact_queue.pop_front();
      if (seen.op != int'(req.is_write) || seen.laddr != req.addr[47:9] || seen.cls != req.cls) begin
        error($sformatf(
              "lookup op %0d line %010h class %0d, expected %s",
              seen.op,
              seen.laddr,
              seen.cls,
              req.describe()
              ));
        exact_mismatches++;
        return;
      end
      if (req.is_write) predicted = model.write(req.addr, req.cls, req.wdata[0], req.wstrb[0]);
      else predicted = model.read(req.addr, req.cls);

      if (predicted.kind == LOOKUP_HIT) expected_hit[req.cls]++;
      else expected_miss[req.cls]++;
      if (predicted.kind == LOOKUP_BYPASS) expected_bypass[req.cls]++;
      if (predicted.evict) expected_evict[req.cls]++;

      what = "";
      if (seen.kind != int'(predicted.kind)) what = "kind";
      else if (predicted.kind != LOOKUP_BYPASS && seen.way != int'(predicted.way)) what = "way";
      else if (seen.evict != predicted.evict) what = "eviction";
      else if (predicted.evict && (seen.evict_dirty != predicted.evict_dirty ||
                                   seen.evict_laddr != predicted.evict_laddr))
        what = "evicted line";
      if (what != "") begin
        exact_mismatches++;
        error($sformatf(
              "%s mismatch on %s: seen kind %0d way %0d evict %0d dirty %0d line %010h, predicted kind %0d way %0d evict %0d dirty %0d line %010h",
              what,
              req.describe(),
              seen.kind,
              seen.way,
              seen.evict,
              seen.evict_dirty,
              seen.evict_laddr,
              predicted.kind,
              predicted.way,
              predicted.evict,
              predicted.evict_dirty,
              predicted.evict_laddr
              ));
      end
    endfunction

    // Outputs that must stay low while rst_n is low
    function void check_reset_outputs();
      if (vif.s_axi_arready !== 0 || vif.s_axi_awready !== 0 || vif.s_axi_wready !== 0 ||
          vif.s_axi_rvalid !== 0 || vif.s_axi_bvalid !== 0 || vif.m_axi_arvalid !== 0 ||
          vif.m_axi_awvalid !== 0 || vif.m_axi_wvalid !== 0 || vif.s_apb_pready !== 0 ||
          vif.irq !== 0)
        error($sformatf(
              "in reset: ARREADY %b AWREADY %b WREADY %b RVALID %b BVALID %b m ARVALID %b AWVALID %b WVALID %b PREADY %b irq %b",
              vif.s_axi_arready,
              vif.s_axi_awready,
              vif.s_axi_wready,
              vif.s_axi_rvalid,
              vif.s_axi_bvalid,
              vif.m_axi_arvalid,
              vif.m_axi_awvalid,
              vif.m_axi_wvalid,
              vif.s_apb_pready,
              vif.irq
              ));
    endfunction

    function void check_known();
      if ($isunknown(
              {
                vif.s_axi_arready,
                vif.s_axi_awready,
                vif.s_axi_wready,
                vif.s_axi_rvalid,
                vif.s_axi_bvalid,
                vif.s_apb_pready,
                vif.irq
              }
          ))
        error("upstream ready, valid, PREADY or irq unknown");
    endfunction

    task run();
      fork
        clock_loop();
        edge_watch();
        ready_watch();
      join_none
    endtask

    task edge_watch();
      forever begin
        @(posedge vif.clk);
        if (edge_time != 0) clock_period = $time - edge_time;
        edge_time = $time;
        steady_reset = vif.rst_n;
      end
    endtask

    // ARREADY, AWREADY and the room bits are registers, so they may change
    // only at a clock edge. The interconnect mode changes the requests a
    // little after the edge, which makes any path from a request to them
    // show up here. The edge process and this one can wake in either order
    // within the edge's time step, so a full period counts as the edge too.
    task ready_watch();
      forever begin
        time since;
        @(vif.s_axi_arready or vif.s_axi_awready or vif.s_axi_arroom or vif.s_axi_awroom);
        since = $time - edge_time;
        if (clock_period != 0 && vif.rst_n === 1'b1 && steady_reset && since != 0 &&
            since != clock_period) begin
          ready_glitches++;
          if (ready_glitches <= 10)
            error($sformatf(
                  "ARREADY %b AWREADY %b ARROOM %04h AWROOM %04h changed %0t after the clock edge",
                  vif.s_axi_arready,
                  vif.s_axi_awready,
                  vif.s_axi_arroom,
                  vif.s_axi_awroom,
                  since
                  ));
        end
      end
    endtask

    task clock_loop();
      forever begin
        @(posedge vif.clk);
        cycle++;
        // The state before the first edge in reset is undefined, so checks start at the second
        if (!vif.rst_n) begin
          if (reset_edges != 0) check_reset_outputs();
          reset_edges++;
          requester.step_reset();
          memory.step_reset();
          apb.drop_all();
          last_progress = cycle;
        end else begin
          check_known();
          if (first_upstream_ready < 0 &&
              (vif.s_axi_arready || vif.s_axi_awready || vif.s_axi_wready))
            first_upstream_ready = cycle;
          trace_step();
          requester.step();
          memory.step();
          apb.step();
          if (requester.room_mode == ROOM_INTERCONNECT) begin
            #1;
            requester.present();
          end
        end
        if (cycle - last_progress > watchdog_limit) begin
          error($sformatf(
                "watchdog: nothing completed for %0d cycles (%0d requests, %0d fetches and %0d write-backs outstanding)",
                watchdog_limit,
                requester.outstanding,
                memory.fetch_outstanding,
                memory.wb_outstanding
                ));
          finish();
        end
        if (cycle > max_cycles) begin
          error($sformatf("cycle limit %0d reached", max_cycles));
          finish();
        end
      end
    endtask

    // Test-side helpers; they run on the falling edge, away from the models

    task wait_cycles(int count);
      repeat (count) @(negedge vif.clk);
    endtask

    task wait_done(atc_req req);
      while (!req.done && !req.abandoned) @(negedge vif.clk);
    endtask

    task wait_outstanding_below(int limit);
      while (requester.outstanding >= limit) @(negedge vif.clk);
    endtask

    task drain();
      while (requester.outstanding != 0) @(negedge vif.clk);
    endtask

    task apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                    output bit [31:0] rdata, output bit slverr);
      atc_apb_op op = new(write, addr, wdata, strb);
      apb.queue.push_back(op);
      while (!op.done && !op.abandoned) @(negedge vif.clk);
      rdata  = op.rdata;
      slverr = op.slverr;
    endtask

    task apb_write(bit [11:0] addr, bit [31:0] data, output bit slverr);
      bit [31:0] unused;
      apb_access(1, addr, data, 4'hF, unused, slverr);
    endtask

    task apb_read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
      apb_access(0, addr, 0, 4'h0, data, slverr);
    endtask

    // Register access that must succeed
    task reg_write(bit [11:0] addr, bit [31:0] data);
      bit slverr;
      apb_write(addr, data, slverr);
      if (slverr) error($sformatf("PSLVERR on write of %08h to %03h", data, addr));
    endtask

    task reg_read(bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      apb_read(addr, data, slverr);
      if (slverr) error($sformatf("PSLVERR on read of %03h", addr));
    endtask

    // Tracker quotas, also given to the room rule
    task set_rd_quota(int cls, int max, int reserve);
      reg_write(REG_RD_QUOTA + 12'(4 * cls), (32'(max) << 8) | 32'(reserve));
      requester.set_quota(0, cls, max, reserve);
    endtask

    task set_wr_quota(int cls, int max, int reserve);
      reg_write(REG_WR_QUOTA + 12'(4 * cls), (32'(max) << 8) | 32'(reserve));
      requester.set_quota(1, cls, max, reserve);
    endtask

    task set_way_mask(int cls, bit [15:0] mask);
      reg_write(REG_WAY_MASK + 12'(4 * cls), {16'h0, mask});
      model.set_way_mask(cls, mask);
      if (sb != null) sb.set_way_mask(cls, mask);
    endtask

    // Reset the slice together with every model around it
    task reset(int length);
      @(negedge vif.clk);
      vif.rst_n = 0;
      requester.drop_all();
      memory.drop_all();
      apb.drop_all();
      repeat (length) @(negedge vif.clk);
      model.reset();
      requester.reset_quotas();
      if (sb != null) sb.reset();
      for (int c = 0; c < 16; c++) begin
        model.set_way_mask(c, 16'hFFFF);
        if (sb != null) sb.set_way_mask(c, 16'hFFFF);
      end
      clear_counts();
      vif.rst_n = 1;
      release_cycle = cycle;
      first_upstream_ready = -1;
    endtask

    // Poll STATUS until READY; returns the cycle of the last read that saw it clear
    task wait_ready(output longint last_not_ready, output longint first_ready);
      bit [31:0] status;
      last_not_ready = cycle;
      forever begin
        reg_read(REG_STATUS, status);
        if (status[STATUS_READY]) break;
        last_not_ready = cycle;
      end
      first_ready = cycle;
    endtask
  endclass

endpackage
