// AXI4 memory behind the home node's manager port

// Room of a class at the memory: tied high, closed, dropped for one cycle
// after a high cycle at random, or two high cycles between gaps
localparam int ROOM_HIGH = 0;
localparam int ROOM_LOW = 1;
localparam int ROOM_DROP = 2;
localparam int ROOM_PULSE = 3;

class atc_hn_mem_read;
  int unsigned id;
  bit [47:0] addr;
  longint due;
  bit [1:0] resp;
  bit [511:0] data;
endclass

class atc_hn_mem_write;
  int unsigned id;
  bit [47:0] addr;
  bit [3:0] cls;
  longint due;
  bit [1:0] resp;
endclass

class atc_hn_mem;
  virtual atc_hn_if vif;
  atc_hn_env env;

  bit [511:0] image[bit [41:0]];
  bit read_error[bit [41:0]];
  bit write_error[bit [41:0]];

  // Latency and backpressure
  int latency_min;
  int latency_max;
  // A share of the accesses answered late, as a slice answers its misses
  int slow_pct;
  int slow_min;
  int slow_max;
  int ar_stall_pct;
  int aw_stall_pct;
  int w_stall_pct;
  bit in_order;
  bit hold_b;
  bit hold_r;

  // Error answers: the response code, and every access failing at once
  bit [1:0] error_resp;
  bit fail_all;

  // Set when a real slice answers the manager port. The model then drives
  // nothing and only counts the accesses in flight.
  bit external;
  int unsigned external_open;

  // Room bits, driven per class and cycle only with drive_room set
  bit drive_room;
  int ar_room_mode[HN_CLASSES];
  int aw_room_mode[HN_CLASSES];
  int room_drop_pct;
  int room_gap_min;
  int room_gap_max;
  int ar_room_gap[HN_CLASSES];
  int aw_room_gap[HN_CLASSES];

  // Presentations at the port, per class, and what is held until its handshake
  int unsigned ar_raised[HN_CLASSES];
  int unsigned aw_raised[HN_CLASSES];
  bit ar_open;
  bit aw_open;
  bit w_open;
  bit [84:0] ar_held;
  bit [84:0] aw_held;
  bit [511:0] w_data_held;
  bit [63:0] w_strb_held;
  bit w_last_held;

  atc_hn_mem_read reads[$];
  atc_hn_mem_write aw_q[$];
  bit [511:0] w_data_q[$];
  bit [63:0] w_strb_q[$];
  atc_hn_mem_write writes[$];
  int r_index;
  int b_index;

  // Counts
  int unsigned read_count;
  int unsigned write_count;

  function new(virtual atc_hn_if vif, atc_hn_env env);
    this.vif = vif;
    this.env = env;
    latency_min = 20;
    latency_max = 200;
    ar_stall_pct = 20;
    aw_stall_pct = 20;
    w_stall_pct = 20;
    in_order = 0;
    error_resp = 2'b10;
    r_index = -1;
    b_index = -1;
    room_drop_pct = 30;
    room_gap_min = 3;
    room_gap_max = 8;
  endfunction

  function void clear();
    image.delete();
    reads.delete();
    aw_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    writes.delete();
    r_index = -1;
    b_index = -1;
    external_open = 0;
  endfunction

  function void set_fixed(int latency);
    latency_min = latency;
    latency_max = latency;
    ar_stall_pct = 0;
    aw_stall_pct = 0;
    w_stall_pct = 0;
    in_order = 1;
  endfunction

  static function bit [511:0] initial_line(bit [41:0] key);
    bit [511:0] line;
    for (int i = 0; i < 8; i++) line[i*64+:64] = {key, 3'(i), 19'h2A5C3} ^ 64'hA076_1D64_78BD_642F;
    return line;
  endfunction

  function bit [511:0] read_line(bit [47:0] addr);
    bit [41:0] key = addr[47:6];
    if (image.exists(key)) return image[key];
    return initial_line(key);
  endfunction

  function bit busy();
    if (external) return external_open != 0;
    return reads.size() != 0 || aw_q.size() != 0 || w_data_q.size() != 0 || writes.size() != 0;
  endfunction

  function int draw_latency();
    if (slow_pct != 0 && chance(slow_pct)) return $urandom_range(slow_max, slow_min);
    return $urandom_range(latency_max, latency_min);
  endfunction

  function bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Drive
  function void drive();
    longint now = env.cycle;

    if (external) return;
    if (drive_room)
      for (int c = 0; c < HN_CLASSES; c++) begin
        vif.m_axi_arroom[c] = next_room(0, c);
        vif.m_axi_awroom[c] = next_room(1, c);
      end
    vif.m_axi_arready = !chance(ar_stall_pct);
    vif.m_axi_awready = !chance(aw_stall_pct);
    vif.m_axi_wready = !chance(w_stall_pct);

    if (r_index < 0) begin
      int due_list[$];
      foreach (reads[i]) if (reads[i].due <= now && !hold_r) due_list.push_back(i);
      if (due_list.size() != 0) begin
        r_index = in_order ? due_list[0] : due_list[$urandom_range(due_list.size() - 1)];
        vif.m_axi_rvalid = 1'b1;
        vif.m_axi_rid = 8'(reads[r_index].id);
        vif.m_axi_rdata = reads[r_index].data;
        vif.m_axi_rresp = reads[r_index].resp;
        vif.m_axi_rlast = 1'b1;
      end else begin
        vif.m_axi_rvalid = 1'b0;
        vif.m_axi_rdata = '0;
      end
    end

    if (b_index < 0) begin
      int due_list[$];
      foreach (writes[i]) if (writes[i].due <= now && !hold_b) due_list.push_back(i);
      if (due_list.size() != 0) begin
        b_index = in_order ? due_list[0] : due_list[$urandom_range(due_list.size() - 1)];
        vif.m_axi_bvalid = 1'b1;
        vif.m_axi_bid = 8'(writes[b_index].id);
        vif.m_axi_bresp = writes[b_index].resp;
      end else begin
        vif.m_axi_bvalid = 1'b0;
      end
    end
  endfunction

  // A class's room bit for the coming cycle, from its mode and the bit of this one
  function bit next_room(bit write, int c);
    int mode = write ? aw_room_mode[c] : ar_room_mode[c];
    bit was = write ? vif.m_axi_awroom[c] : vif.m_axi_arroom[c];
    case (mode)
      ROOM_LOW: return 1'b0;
      ROOM_DROP: return !(was && chance(room_drop_pct));
      ROOM_PULSE: begin
        int gap = write ? aw_room_gap[c] : ar_room_gap[c];
        bit high = gap <= 0;
        if (!high) gap = gap - 1;
        else if (was) gap = $urandom_range(room_gap_max, room_gap_min);
        if (write) aw_room_gap[c] = gap;
        else ar_room_gap[c] = gap;
        return high;
      end
      default: return 1'b1;
    endcase
  endfunction

  function void set_room(int c, int mode);
    ar_room_mode[c] = mode;
    aw_room_mode[c] = mode;
  endfunction

  // Manager port rules, every cycle before the edge: AR, AW and W stay up
  // and unchanged until taken, and AR and AW rise only in a cycle in which
  // their class's room bit is high. Bytes of W under a clear strobe are
  // undefined, so only the strobed ones are compared.
  function void check_port();
    bit [84:0] ar = {vif.m_axi_arid, vif.m_axi_araddr, vif.m_axi_arlen, vif.m_axi_arsize,
                     vif.m_axi_arburst, vif.m_axi_arlock, vif.m_axi_arcache, vif.m_axi_arprot,
                     vif.m_axi_arqos, vif.m_axi_aruser};
    bit [84:0] aw = {vif.m_axi_awid, vif.m_axi_awaddr, vif.m_axi_awlen, vif.m_axi_awsize,
                     vif.m_axi_awburst, vif.m_axi_awlock, vif.m_axi_awcache, vif.m_axi_awprot,
                     vif.m_axi_awqos, vif.m_axi_awuser};
    if (external) return;
    if (!vif.rst_n) begin
      ar_open = 0;
      aw_open = 0;
      w_open = 0;
      return;
    end

    if (ar_open) begin
      if (!vif.m_axi_arvalid)
        env.error($sformatf("memory: ARVALID of ID %0d fell before its handshake", ar_held[84:77]));
      else if (ar != ar_held)
        env.error($sformatf("memory: AR of ID %0d changed before its handshake", ar_held[84:77]));
    end else if (vif.m_axi_arvalid) begin
      ar_raised[vif.m_axi_aruser]++;
      if (!vif.m_axi_arroom[vif.m_axi_aruser])
        env.error($sformatf("memory: ARVALID raised for ID %0d of class %0d with m_axi_arroom[%0d] low",
                            vif.m_axi_arid, vif.m_axi_aruser, vif.m_axi_aruser));
    end
    ar_open = vif.m_axi_arvalid && !vif.m_axi_arready;
    ar_held = ar;

    if (aw_open) begin
      if (!vif.m_axi_awvalid)
        env.error($sformatf("memory: AWVALID of ID %0d fell before its handshake", aw_held[84:77]));
      else if (aw != aw_held)
        env.error($sformatf("memory: AW of ID %0d changed before its handshake", aw_held[84:77]));
    end else if (vif.m_axi_awvalid) begin
      aw_raised[vif.m_axi_awuser]++;
      if (!vif.m_axi_awroom[vif.m_axi_awuser])
        env.error($sformatf("memory: AWVALID raised for ID %0d of class %0d with m_axi_awroom[%0d] low",
                            vif.m_axi_awid, vif.m_axi_awuser, vif.m_axi_awuser));
    end
    aw_open = vif.m_axi_awvalid && !vif.m_axi_awready;
    aw_held = aw;

    if (w_open) begin
      bit changed = vif.m_axi_wstrb != w_strb_held || vif.m_axi_wlast != w_last_held;
      for (int b = 0; b < 64; b++)
        if (w_strb_held[b] && vif.m_axi_wdata[b*8+:8] != w_data_held[b*8+:8]) changed = 1;
      if (!vif.m_axi_wvalid) env.error("memory: WVALID fell before its handshake");
      else if (changed) env.error("memory: W beat changed before its handshake");
    end
    w_open = vif.m_axi_wvalid && !vif.m_axi_wready;
    w_data_held = vif.m_axi_wdata;
    w_strb_held = vif.m_axi_wstrb;
    w_last_held = vif.m_axi_wlast;
  endfunction

  // Handshakes of this cycle
  function void accept_ar();
    atc_hn_mem_read read = new();
    if (external) begin
      external_open++;
      read_count++;
      return;
    end
    read.id = vif.m_axi_arid;
    read.addr = vif.m_axi_araddr;
    read.due = env.cycle + draw_latency();
    read.data = read_line(read.addr);
    read.resp = fail_all || read_error.exists(read.addr[47:6]) ? error_resp : 2'b00;
    foreach (reads[i])
      if (reads[i].id == read.id)
        env.error($sformatf("memory: AR ID %0d reused while its read is open", read.id));
    reads.push_back(read);
    read_count++;
  endfunction

  function void accept_r();
    if (external) begin
      external_open--;
      return;
    end
    reads.delete(r_index);
    r_index = -1;
  endfunction

  function void accept_aw();
    atc_hn_mem_write write = new();
    if (external) begin
      external_open++;
      write_count++;
      return;
    end
    write.id = vif.m_axi_awid;
    write.addr = vif.m_axi_awaddr;
    write.cls = vif.m_axi_awuser;
    foreach (writes[i])
      if (writes[i].id == write.id)
        env.error($sformatf("memory: AW ID %0d reused while its write is open", write.id));
    foreach (aw_q[i])
      if (aw_q[i].id == write.id)
        env.error($sformatf("memory: AW ID %0d reused while its write is open", write.id));
    aw_q.push_back(write);
  endfunction

  function void accept_w();
    if (external) return;
    w_data_q.push_back(vif.m_axi_wdata);
    w_strb_q.push_back(vif.m_axi_wstrb);
  endfunction

  function void accept_b();
    if (external) begin
      external_open--;
      return;
    end
    writes.delete(b_index);
    b_index = -1;
  endfunction

  // Pair AW with W in order and apply the write; an injected error leaves the line as it was
  function void tick();
    if (external) return;
    while (aw_q.size() != 0 && w_data_q.size() != 0) begin
      atc_hn_mem_write write = aw_q.pop_front();
      bit [511:0] data = w_data_q.pop_front();
      bit [63:0] strb = w_strb_q.pop_front();
      bit [41:0] key = write.addr[47:6];
      bit [511:0] line = read_line(write.addr);
      if (fail_all || write_error.exists(key)) begin
        write.resp = error_resp;
      end else begin
        for (int b = 0; b < 64; b++) if (strb[b]) line[b*8+:8] = data[b*8+:8];
        image[key] = line;
        write.resp = 2'b00;
      end
      write.due = env.cycle + draw_latency();
      writes.push_back(write);
      write_count++;
    end
  endfunction
endclass
