// Interconnect, port monitors and register access around the home node

class atc_hn_response;
  int src;
  int id;
  bit [47:0] addr;
  int kept;
  bit data_valid;
  bit dirty;
  bit [511:0] data;
  // Sent on purpose outside the requester rules, so no snoop is owed it
  bit crafted;
endclass

// One handshake as the tests look at it afterwards
class atc_hn_seen;
  longint cycle;
  int op;
  int node;
  int txn;
  int id;
  bit [15:0] targets;
  bit [47:0] addr;
  int state;
  bit error;
  bit [511:0] data;
  bit [63:0] strb;
endclass

class atc_hn_env;
  virtual atc_hn_if vif;
  atc_hn_ref model;
  atc_hn_mem mem;
  atc_hn_node nodes[HN_NODES];

  int set_w;
  bit [2:0] slice_id;
  string test_name;
  longint cycle;
  int unsigned errors;
  int unsigned error_completions;
  bit verbose;

  // Interconnect settings
  bit hold_node[HN_NODES];
  int snp_ready_pct;
  int cmp_ready_pct;
  int req_gap_pct;
  int req_spacing;
  bit park_acks;
  bit hold_srsp_node[HN_CNODES];
  bit hold_srsp_id[HN_SLOTS];
  // Present a request only while its class's room bit is high, classes in turn
  bit follow_room;

  // Interconnect state
  atc_hn_request req_cur;
  int req_next;
  int cls_next;
  atc_hn_response srsp_q[$];
  atc_hn_response srsp_cur;
  int ack_q[$];
  int ack_cur;
  int parked_acks[$];
  longint last_req_cycle;
  bit [15:0] snp_pending[HN_SLOTS];

  // Line order and latest stores
  atc_hn_request line_q[bit [47:0]][$];
  int line_ack[bit [47:0]];
  bit [47:0] ack_line[int];
  bit [511:0] history[bit [47:0]][$];
  bit poisoned[bit [47:0]];
  longint unsigned store_count;

  // Handshake logs for directed checks and figures
  atc_hn_seen req_log[$];
  atc_hn_seen snp_log[$];
  atc_hn_seen srsp_log[$];
  atc_hn_seen cmp_log[$];
  atc_hn_seen ar_log[$];
  atc_hn_seen r_log[$];
  atc_hn_seen aw_log[$];
  atc_hn_seen b_log[$];
  atc_hn_seen ack_log[$];
  int unsigned cmp_count;
  int unsigned req_count;
  int unsigned snp_count;
  int unsigned bib_snp_count;
  int unsigned load_count;
  bit logging;

  // Counter registers are compared with the model at the end unless a test
  // disturbs them on purpose
  bit check_counters_at_end;

  // Set once STATUS.READY has been read set, and cleared by a reset. From
  // then on the home node is initialized and its readies stay high.
  bit initialized;

  // Watchdog
  longint last_progress;
  longint watchdog_limit;
  longint cycle_limit;

  function new(virtual atc_hn_if vif, int set_w, bit [2:0] slice_id);
    this.vif = vif;
    this.set_w = set_w;
    this.slice_id = slice_id;
    model = new(set_w);
    mem = new(vif, this);
    foreach (nodes[n]) nodes[n] = new(this, n);
    snp_ready_pct = 80;
    cmp_ready_pct = 80;
    req_gap_pct = 0;
    req_next = 0;
    ack_cur = -1;
    watchdog_limit = 5000;
    cycle_limit = 2_000_000;
    logging = 1;
    check_counters_at_end = 1;
  endfunction

  // The event simulator goes on after $error, so a broken design could
  // otherwise repeat its errors until the cycle limit
  function void error(string message);
    errors++;
    $error("[cycle %0d] %s", cycle, message);
    if (errors >= 20) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  function void note(string message);
    if (verbose) $display("[cycle %0d] %s", cycle, message);
  endfunction

  function bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Addresses
  function bit [47:0] line_addr(bit [38:0] laddr);
    return {laddr, slice_id, 6'd0};
  endfunction

  function bit [47:0] set_line(int set, int tag);
    return line_addr((39'(tag) << set_w) | 39'(set));
  endfunction

  function int set_of(bit [47:0] addr);
    return int'(addr[47:9] & ((39'd1 << set_w) - 1));
  endfunction

  // Latest stores
  function bit [511:0] latest(bit [47:0] addr);
    if (history.exists(addr) && history[addr].size() != 0) return history[addr][$];
    return atc_hn_mem::initial_line(addr[47:6]);
  endfunction

  function void set_latest(bit [47:0] addr, bit [511:0] data);
    history[addr].push_back(data);
    store_count++;
  endfunction

  function void merge_latest(bit [47:0] addr, bit [511:0] data, bit [63:0] strb);
    bit [511:0] merged = latest(addr);
    for (int b = 0; b < 64; b++) if (strb[b]) merged[b*8+:8] = data[b*8+:8];
    set_latest(addr, merged);
  endfunction

  function void poison(bit [47:0] addr);
    poisoned[addr] = 1;
  endfunction

  function void check_latest(int node, bit [47:0] addr, bit [511:0] data, string what);
    if (poisoned.exists(addr)) return;
    load_count++;
    if (data != latest(addr))
      error($sformatf("node %0d %s of %h is not the latest store", node, what, addr));
  endfunction

  // A ReadOnce may see any store that was the latest at some point after its request
  function void check_since(int node, atc_hn_request t, bit [511:0] data);
    int first = t.history_index;
    if (poisoned.exists(t.addr)) return;
    if (first < 0 && data == atc_hn_mem::initial_line(t.addr[47:6])) return;
    if (history.exists(t.addr))
      for (int i = first < 0 ? 0 : first; i < history[t.addr].size(); i++)
        if (history[t.addr][i] == data) return;
    error($sformatf("node %0d ReadOnce of %h returned a line older than its request", node, t.addr));
  endfunction

  function bit [63:0] unique_word(int node);
    store_count++;
    return (64'(store_count) * 64'h9E37_79B9_7F4A_7C15) ^ {8'(node), 56'd0};
  endfunction

  // Requester side of the interconnect
  function void push_response(int src, int id, bit [47:0] addr, int kept, bit data_valid, bit dirty,
                              bit [511:0] data);
    atc_hn_response response = new();
    response.src = src;
    response.id = id;
    response.addr = addr;
    response.kept = kept;
    response.data_valid = data_valid;
    response.dirty = dirty;
    response.data = data;
    srsp_q.push_back(response);
  endfunction

  // Messages that no state expects, for the protocol error tests
  function void inject_response(int src, int id, bit [47:0] addr, int kept, bit data_valid,
                                bit dirty, bit [511:0] data);
    push_response(src, id, addr, kept, data_valid, dirty, data);
    srsp_q[$].crafted = 1;
  endfunction

  function void inject_ack(int home_id);
    ack_q.push_back(home_id);
    vif.crafted_acks++;
  endfunction

  function void push_ack(int home_id);
    if (park_acks) parked_acks.push_back(home_id);
    else ack_q.push_back(home_id);
  endfunction

  // Parked CompAck of the given line, sent from the next cycle on
  function bit release_ack(bit [47:0] addr);
    foreach (parked_acks[i])
      if (ack_line.exists(parked_acks[i]) && ack_line[parked_acks[i]] == addr) begin
        ack_q.push_back(parked_acks[i]);
        parked_acks.delete(i);
        return 1;
      end
    return 0;
  endfunction

  function void release_all_acks();
    while (parked_acks.size() != 0) ack_q.push_back(parked_acks.pop_front());
  endfunction

  function bit quiet();
    foreach (nodes[n]) if (!nodes[n].idle(hold_node[n])) return 0;
    foreach (snp_pending[i]) if (snp_pending[i] != 0) return 0;
    return req_cur == null && srsp_cur == null && srsp_q.size() == 0 && ack_q.size() == 0
        && parked_acks.size() == 0
        && ack_cur < 0 && !mem.busy() && !vif.m_snp_valid && !vif.m_cmp_valid
        && !vif.m_axi_arvalid && !vif.m_axi_awvalid && !vif.m_axi_wvalid;
  endfunction

  // Drive the testbench side for the coming clock edge
  function void drive();
    if (req_cur == null && follow_room && cycle - last_req_cycle >= req_spacing)
      req_cur = pick_with_room();
    else if (req_cur == null && !chance(req_gap_pct) && cycle - last_req_cycle >= req_spacing) begin
      for (int k = 0; k < HN_NODES; k++) begin
        int n = (req_next + k) % HN_NODES;
        if (!hold_node[n] && nodes[n].out_q.size() != 0) begin
          req_cur = nodes[n].out_q.pop_front();
          req_next = (n + 1) % HN_NODES;
          break;
        end
      end
    end
    vif.s_req_valid = req_cur != null;
    if (req_cur != null) begin
      vif.s_req_opcode = 3'(req_cur.op);
      vif.s_req_src = 5'(req_cur.src);
      vif.s_req_txn_id = 8'(req_cur.txn);
      vif.s_req_addr = req_cur.addr;
      vif.s_req_cls = 4'(req_cur.cls);
      vif.s_req_data = req_cur.data;
      vif.s_req_strb = req_cur.strb;
    end

    vif.m_snp_ready = chance(snp_ready_pct);
    vif.m_cmp_ready = chance(cmp_ready_pct);

    if (srsp_cur == null && srsp_q.size() != 0) begin
      int ready_list[$];
      foreach (srsp_q[i])
        if (!hold_srsp_node[srsp_q[i].src] && !hold_srsp_id[srsp_q[i].id]) ready_list.push_back(i);
      if (ready_list.size() != 0) begin
        int pick = ready_list[$urandom_range(ready_list.size() - 1)];
        srsp_cur = srsp_q[pick];
        srsp_q.delete(pick);
      end
    end
    vif.s_srsp_valid = srsp_cur != null;
    if (srsp_cur != null) begin
      vif.s_srsp_src = 4'(srsp_cur.src);
      vif.s_srsp_id = 7'(srsp_cur.id);
      vif.s_srsp_state = 2'(srsp_cur.kept);
      vif.s_srsp_data_valid = srsp_cur.data_valid;
      vif.s_srsp_dirty = srsp_cur.dirty;
      vif.s_srsp_data = srsp_cur.data;
    end

    if (ack_cur < 0 && ack_q.size() != 0) ack_cur = ack_q.pop_front();
    vif.s_ack_valid = ack_cur >= 0;
    if (ack_cur >= 0) vif.s_ack_home_id = 6'(ack_cur);

    mem.drive();
  endfunction

  // The next class in turn whose room bit is high, and within it the next node
  // in turn whose oldest request is of that class. The room bits are read
  // after the falling edge, where they hold this cycle's value.
  function atc_hn_request pick_with_room();
    for (int k = 0; k < HN_CLASSES; k++) begin
      int c = (cls_next + k) % HN_CLASSES;
      if (!vif.s_req_room[c]) continue;
      for (int j = 0; j < HN_NODES; j++) begin
        int n = (req_next + j) % HN_NODES;
        if (hold_node[n] || nodes[n].out_q.size() == 0 || nodes[n].out_q[0].cls != c) continue;
        req_next = (n + 1) % HN_NODES;
        cls_next = (c + 1) % HN_CLASSES;
        return nodes[n].out_q.pop_front();
      end
    end
    return null;
  endfunction

  function atc_hn_seen seen(int op, bit [47:0] addr);
    atc_hn_seen item = new();
    item.cycle = cycle;
    item.op = op;
    item.addr = addr;
    return item;
  endfunction

  // Handshakes that the coming edge takes: model calls in port order, then
  // the testbench's own state
  function void sample();
    bit req_fire = vif.s_req_valid && vif.s_req_ready;
    bit snp_fire = vif.m_snp_valid && vif.m_snp_ready;
    bit srsp_fire = vif.s_srsp_valid && vif.s_srsp_ready;
    bit cmp_fire = vif.m_cmp_valid && vif.m_cmp_ready;
    bit ack_fire = vif.s_ack_valid && vif.s_ack_ready;
    bit ar_fire = vif.m_axi_arvalid && vif.m_axi_arready;
    bit r_fire = vif.m_axi_rvalid && vif.m_axi_rready;
    bit aw_fire = vif.m_axi_awvalid && vif.m_axi_awready;
    bit w_fire = vif.m_axi_wvalid && vif.m_axi_wready;
    bit b_fire = vif.m_axi_bvalid && vif.m_axi_bready;

    mem.check_port();
    if (!vif.rst_n) begin
      initialized = 0;
      return;
    end
    if (initialized
        && !(vif.s_srsp_ready && vif.s_ack_ready && vif.m_axi_rready && vif.m_axi_bready))
      error($sformatf("ready low after the init sweep: s_srsp %0b s_ack %0b m_axi_r %0b m_axi_b %0b",
                      vif.s_srsp_ready, vif.s_ack_ready, vif.m_axi_rready, vif.m_axi_bready));

    if (req_fire)
      model.request(req_cur.op, req_cur.src, req_cur.txn, req_cur.addr, req_cur.cls, req_cur.data,
                    req_cur.strb, slice_id);
    if (snp_fire) model.snoop(vif.m_snp_opcode, vif.m_snp_targets, vif.m_snp_addr, vif.m_snp_id);
    if (srsp_fire)
      model.snoop_response(vif.s_srsp_src, vif.s_srsp_id, vif.s_srsp_state,
                           vif.s_srsp_data_valid, vif.s_srsp_dirty, vif.s_srsp_data);
    if (cmp_fire)
      model.completion(vif.m_cmp_node, vif.m_cmp_txn_id, vif.m_cmp_opcode, vif.m_cmp_state,
                       vif.m_cmp_error, vif.m_cmp_home_id, vif.m_cmp_data);
    if (ack_fire) model.comp_ack(vif.s_ack_home_id);
    if (ar_fire) model.slice_ar(vif.m_axi_arid, vif.m_axi_araddr, vif.m_axi_aruser);
    if (r_fire) model.slice_r(vif.m_axi_rid, vif.m_axi_rdata, vif.m_axi_rresp);
    if (aw_fire) model.slice_aw(vif.m_axi_awid, vif.m_axi_awaddr, vif.m_axi_awuser);
    if (w_fire) model.slice_w(vif.m_axi_wdata, vif.m_axi_wstrb);
    if (b_fire) model.slice_b(vif.m_axi_bid, vif.m_axi_bresp);

    if (req_fire || snp_fire || srsp_fire || cmp_fire || ack_fire || ar_fire || r_fire || aw_fire
        || w_fire || b_fire)
      last_progress = cycle;

    if (req_fire) take_request();
    if (snp_fire) take_snoop();
    if (cmp_fire) take_completion();
    if (srsp_fire) take_response();
    if (ack_fire) take_ack();
    if (ar_fire) begin
      if (logging) begin
        atc_hn_seen item = seen(vif.m_axi_aruser, vif.m_axi_araddr);
        item.id = vif.m_axi_arid;
        ar_log.push_back(item);
      end
      mem.accept_ar();
    end
    if (r_fire) begin
      if (logging) r_log.push_back(seen(vif.m_axi_rresp, 48'(vif.m_axi_rid)));
      mem.accept_r();
    end
    if (aw_fire) begin
      if (logging) begin
        atc_hn_seen item = seen(vif.m_axi_awuser, vif.m_axi_awaddr);
        item.id = vif.m_axi_awid;
        aw_log.push_back(item);
      end
      mem.accept_aw();
    end
    if (w_fire) mem.accept_w();
    if (b_fire) begin
      if (logging) begin
        atc_hn_seen item = seen(vif.m_axi_bresp, '0);
        item.id = vif.m_axi_bid;
        b_log.push_back(item);
      end
      mem.accept_b();
    end
  endfunction

  function void take_request();
    atc_hn_request t = req_cur;
    req_cur = null;
    last_req_cycle = cycle;
    t.accepted = 1;
    t.accept_cycle = cycle;
    req_count++;
    t.history_index = history.exists(t.addr) ? history[t.addr].size() - 1 : -1;
    if (!t.expect_error) line_q[t.addr].push_back(t);
    if (logging) begin
      atc_hn_seen item = seen(t.op, t.addr);
      item.node = t.src;
      item.txn = t.txn;
      req_log.push_back(item);
    end
    note($sformatf("request op %0d node %0d txn %0d %h", t.op, t.src, t.txn, t.addr));
  endfunction

  function void take_snoop();
    int id = vif.m_snp_id;
    bit [15:0] targets = vif.m_snp_targets;
    atc_hn_seen item = seen(vif.m_snp_opcode, vif.m_snp_addr);
    item.targets = targets;
    item.id = id;
    if (logging) snp_log.push_back(item);
    snp_count++;
    if (id >= HN_TRACKERS) bib_snp_count++;
    note($sformatf("snoop op %0d targets %h id %0d %h", item.op, targets, id, item.addr));
    if (id >= HN_SLOTS) error($sformatf("snoop ID %0d out of range", id));
    else if (snp_pending[id] != 0) error($sformatf("snoop ID %0d reused before its responses", id));
    else snp_pending[id] = targets;
    if (targets == 0) error("snoop with no targets");
    for (int n = 0; n < HN_CNODES; n++) if (targets[n]) nodes[n].on_snoop(item.op, item.addr, id);
  endfunction

  function void take_response();
    int id = srsp_cur.id;
    atc_hn_seen item = seen(srsp_cur.kept, '0);
    item.node = srsp_cur.src;
    item.id = id;
    item.state = srsp_cur.data_valid;
    item.error = srsp_cur.dirty;
    if (logging) srsp_log.push_back(item);
    if (srsp_cur.crafted) begin
      srsp_cur = null;
      return;
    end
    if (!snp_pending[id][srsp_cur.src]) error($sformatf("response of node %0d to snoop %0d not owed", srsp_cur.src, id));
    snp_pending[id][srsp_cur.src] = 1'b0;
    nodes[srsp_cur.src].response_sent(srsp_cur.addr);
    srsp_cur = null;
  endfunction

  function void take_completion();
    int node = vif.m_cmp_node;
    int txn = vif.m_cmp_txn_id;
    int home_id = vif.m_cmp_home_id;
    bit err = vif.m_cmp_error;
    atc_hn_seen item = seen(vif.m_cmp_opcode, '0);
    item.node = node;
    item.txn = txn;
    item.id = home_id;
    item.state = vif.m_cmp_state;
    item.error = err;
    item.data = vif.m_cmp_data;
    cmp_count++;
    note($sformatf("completion node %0d txn %0d opcode %0d state %0d error %0d home %0d", node,
                   txn, item.op, item.state, err, home_id));

    // Every completion waits for all of its transaction's snoop responses
    if (!err && snp_pending[home_id] != 0)
      error($sformatf("completion for home ID %0d while responses of %h are still owed", home_id,
                      snp_pending[home_id]));

    if (nodes[node].open.exists(txn)) begin
      atc_hn_request t = nodes[node].open[txn];
      item.addr = t.addr;
      if (!t.accepted) error($sformatf("completion for node %0d txn %0d before its request", node, txn));
      if (!t.expect_error) begin
        if (line_q[t.addr].size() == 0 || line_q[t.addr][0] != t)
          error($sformatf("completion for %h out of arrival order", t.addr));
        else void'(line_q[t.addr].pop_front());
        if (line_ack.exists(t.addr))
          error($sformatf("completion for %h while the CompAck of home ID %0d is outstanding",
                          t.addr, line_ack[t.addr]));
        if (!err && (t.op == REQ_READ_SHARED || t.op == REQ_READ_UNIQUE || t.op == REQ_UPGRADE)) begin
          line_ack[t.addr] = home_id;
          ack_line[home_id] = t.addr;
        end
      end
    end
    if (logging) cmp_log.push_back(item);
    nodes[node].on_completion(txn, item.op, item.state, err, home_id, item.data);
  endfunction

  function void take_ack();
    int home_id = ack_cur;
    ack_cur = -1;
    if (logging) begin
      atc_hn_seen item = seen(0, ack_line.exists(home_id) ? ack_line[home_id] : '0);
      item.id = home_id;
      ack_log.push_back(item);
    end
    if (ack_line.exists(home_id)) begin
      line_ack.delete(ack_line[home_id]);
      ack_line.delete(home_id);
    end
  endfunction

  // Clock loop: drive after the falling edge, sample just before the rising one
  task run();
    forever begin
      @(negedge vif.clk);
      cycle++;
      drive();
      #1;
      sample();
      mem.tick();
      foreach (nodes[n]) nodes[n].tick();
      if (vif.rst_n && cycle - last_progress > watchdog_limit && !quiet())
        $fatal(1, "watchdog: no handshake for %0d cycles with work outstanding", watchdog_limit);
      if (cycle > cycle_limit) $fatal(1, "watchdog: test ran past %0d cycles", cycle_limit);
    end
  endtask

  task wait_cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  task wait_quiet(int calm_cycles = 24);
    int calm = 0;
    while (calm < calm_cycles) begin
      @(negedge vif.clk);
      #2;
      calm = quiet() ? calm + 1 : 0;
    end
  endtask

  // Registers
  task apb(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata, output bit slverr,
           input bit [3:0] strobe = 4'hF);
    int wait_count = 0;
    @(negedge vif.clk);
    vif.s_apb_psel = 1'b1;
    vif.s_apb_penable = 1'b0;
    vif.s_apb_pwrite = write;
    vif.s_apb_paddr = addr;
    vif.s_apb_pwdata = wdata;
    vif.s_apb_pstrb = strobe;
    vif.s_apb_pprot = 3'd0;
    @(negedge vif.clk);
    vif.s_apb_penable = 1'b1;
    #1;
    while (!vif.s_apb_pready) begin
      @(negedge vif.clk);
      #1;
      if (++wait_count > 1000) $fatal(1, "watchdog: APB access to %h never ready", addr);
    end
    rdata = vif.s_apb_prdata;
    slverr = vif.s_apb_pslverr;
    @(negedge vif.clk);
    vif.s_apb_psel = 1'b0;
    vif.s_apb_penable = 1'b0;
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    apb(0, addr, 0, data, slverr);
    if (slverr) error($sformatf("register read %h got PSLVERR", addr));
  endtask

  task reg_write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit slverr;
    apb(1, addr, data, unused, slverr);
    if (slverr) error($sformatf("register write %h got PSLVERR", addr));
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] mask, bit [31:0] want, string what);
    bit [31:0] data;
    reg_read(addr, data);
    if ((data & mask) != (want & mask))
      error($sformatf("%s: register %h reads %h, expected %h under mask %h", what, addr, data,
                      want, mask));
  endtask

  // Reset, then wait for the filter's init sweep
  task reset();
    bit [31:0] status;
    longint released;
    vif.rst_n = 1'b0;
    wait_cycles(8);
    vif.rst_n = 1'b1;
    released = cycle;
    do begin
      reg_read(REG_STATUS, status);
      if (cycle - released > (1 << set_w) + 200) $fatal(1, "watchdog: STATUS.READY never set");
    end while (!status[STATUS_READY]);

    initialized = 1;

    // A poll takes three cycles, so allow that much past the sweep's bound
    if (cycle - released > (1 << set_w) + 16 + 4)
      error($sformatf("STATUS.READY first read set %0d cycles after reset, bound %0d", cycle - released,
                      (1 << set_w) + 16));
    last_progress = cycle;
  endtask

  task start(bit exact);
    model.set_exact(exact);
    fork
      run();
    join_none
    reset();
  endtask

  // Mark the start of a directed step
  function void clear_logs();
    req_log.delete();
    snp_log.delete();
    srsp_log.delete();
    cmp_log.delete();
    ar_log.delete();
    r_log.delete();
    aw_log.delete();
    b_log.delete();
    ack_log.delete();
  endfunction

  // Everything the testbench holds goes with a reset of the home node
  function void clear_all();
    req_cur = null;
    srsp_q.delete();
    srsp_cur = null;
    ack_q.delete();
    ack_cur = -1;
    parked_acks.delete();
    foreach (snp_pending[i]) snp_pending[i] = '0;
    foreach (hold_srsp_id[i]) hold_srsp_id[i] = 0;
    line_q.delete();
    line_ack.delete();
    ack_line.delete();
    history.delete();
    poisoned.delete();
    foreach (nodes[n]) nodes[n].clear();
    mem.clear();
    model.reset();
    clear_logs();
  endfunction

  function int unsigned total_errors();
    return errors + model.error_count();
  endfunction

  // Event counters against the model, with the home node idle
  task expect_count(bit [11:0] addr, longint unsigned want, string name, string when);
    bit [31:0] value;
    bit [31:0] saturated = want > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(want);
    reg_read(addr, value);
    if (value != saturated) error($sformatf("%s reads %0d %s, expected %0d", name, value, when, saturated));
  endtask

  task check_counters(string when);
    for (int op = 0; op < 8; op++)
      expect_count(REG_REQ + 12'(4 * op), model.expected_requests(op), $sformatf("REQ[%0d]", op), when);
    expect_count(REG_FILTER_HIT, model.expected_hits(), "FILTER_HIT", when);
    expect_count(REG_FILTER_MISS, model.expected_misses(), "FILTER_MISS", when);
    expect_count(REG_SNOOP, model.expected_snoops(), "SNOOP", when);
    expect_count(REG_BACK_INV, model.expected_back_invalidations(), "BACK_INV", when);
    expect_count(REG_DIRTY_RSP, model.expected_dirty_responses(), "DIRTY_RSP", when);
    expect_count(REG_ECC_CORR, model.expected_ecc_corrected(), "ECC_CORR", when);
    expect_count(REG_ECC_UNCORR, model.expected_ecc_uncorrectable(), "ECC_UNCORR", when);
  endtask

  // Clear every event counter by a write, and the model's with them
  task clear_counters();
    for (int op = 0; op < 8; op++) reg_write(REG_REQ + 12'(4 * op), 32'hFFFF_FFFF);
    reg_write(REG_FILTER_HIT, 0);
    reg_write(REG_FILTER_MISS, 1);
    reg_write(REG_SNOOP, 32'h8000_0000);
    reg_write(REG_BACK_INV, 0);
    reg_write(REG_DIRTY_RSP, 32'h5A5A_5A5A);
    reg_write(REG_ECC_CORR, 0);
    reg_write(REG_ECC_UNCORR, 0);
    model.clear_counters();
  endtask

  task finish();
    bit [31:0] status;
    wait_quiet();
    foreach (nodes[n])
      if (nodes[n].wbs.size() != 0) error($sformatf("node %0d still holds write-backs", n));
    foreach (line_q[a]) if (line_q[a].size() != 0) error($sformatf("requests to %h never completed", a));
    reg_read(REG_STATUS, status);
    if (!status[STATUS_READY] || !status[STATUS_IDLE])
      error($sformatf("STATUS %h at the end, expected READY and IDLE", status));

    // Tests that log errors clear the log, and nothing else may log one
    reg_read(REG_ERR_COUNT, status);
    if (status != 0) error($sformatf("ERR_COUNT %0d at the end, expected 0", status));
    reg_read(REG_ERR_INFO, status);
    if (status != 0) error($sformatf("ERR_INFO %h at the end, expected 0", status));
    reg_read(REG_IRQ_STATUS, status);
    if (status != 0) error($sformatf("IRQ_STATUS %h at the end, expected 0", status));
    if (check_counters_at_end) check_counters("at the end");
    model.final_check();
    $display("%0d requests, %0d snoops (%0d back-invalidations), %0d completions, %0d loads checked, %0d slice reads, %0d slice writes",
             req_count, snp_count, bib_snp_count, cmp_count, load_count, mem.read_count,
             mem.write_count);
    if (total_errors() == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, total_errors());
      $fatal(1, "test %s failed", test_name);
    end
  endtask
endclass
