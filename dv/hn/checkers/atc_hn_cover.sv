// Cover points of the home node test plan

module atc_hn_cover #(
    parameter int SET_W = 10
) (
    input logic                clk,
    input logic                rst_n,

    // Ports
    input logic                s_req_valid,
    input logic                s_req_ready,
    input logic [         2:0] s_req_opcode,
    input logic [        63:0] s_req_strb,
    input logic                m_cmp_valid,
    input logic                m_cmp_ready,
    input logic [         5:0] m_cmp_home_id,

    // Between the units
    input logic                alloc_valid,
    input logic                alloc_ready,
    input logic [         5:0] alloc_idx,
    input logic [         2:0] alloc_op,
    input logic [         4:0] alloc_src,
    input logic [         3:0] alloc_cls,
    input logic                s3_valid,
    input logic [         5:0] s3_idx,
    input logic [         1:0] s3_out,
    input logic                bib_full,
    input logic                bib_alloc_valid,
    input logic                bib_aw_valid,
    input logic                bib_aw_ready,
    input logic                snp_done_valid,
    input logic [         6:0] snp_done_id,
    input logic                snp_done_data,
    input logic                snp_done_dirty,
    input logic                rd_done_valid,
    input logic [         6:0] rd_done_id,
    input logic                rd_done_err,
    input logic                wr_done_valid,
    input logic [         6:0] wr_done_id,
    input logic                wr_done_err,
    input logic                intake_err_valid,
    input logic [        55:0] intake_err_rec,
    input logic                snp_err_valid,
    input logic [        55:0] snp_err_rec,
    input logic                trk_err_valid,
    input logic [        55:0] trk_err_rec,
    input logic                resv_valid,
    input logic [         5:0] resv_idx,
    input logic [   SET_W-1:0] resv_set,

    // Inside the units
    input logic [         2:0] s3_op,
    input logic [   SET_W-1:0] s3_set,
    input logic [         4:0] s3_src,
    input logic                s3_hit,
    input logic [  56-SET_W:0] s3_entry,
    input logic                s3_prev_victim,
    input logic [       111:0] cfg_trk_max,
    input logic [       111:0] trk_held,
    input logic [         1:0] hold_valid,
    input logic [         2:0] hold_op_0,
    input logic [         2:0] hold_op_1,
    input logic [         4:0] hold_src_0,
    input logic [         4:0] hold_src_1,
    input logic [        63:0] trk_valid,
    input logic [        63:0] trk_head,
    input logic [        63:0] trk_link,
    input logic [        63:0] trk_park,
    input logic [        63:0] trk_wake,
    input logic [        63:0] trk_requeue,
    input logic [        63:0] trk_active,
    input logic [        63:0] trk_snp_pend,
    input logic [        63:0] trk_ack_need,
    input logic [         2:0] trk_op [64],
    input logic [         4:0] trk_src [64],
    input logic [         3:0] trk_cls [64],
    input logic [        15:0] trk_plan [64],
    input logic [         1:0] trk_why [64],
    input logic [         3:0] trk_park_bib [64],
    input logic [        15:0] bib_valid,
    input logic [         1:0] bib_state [16]
);

  localparam int TAG_W = 39 - SET_W;
  localparam int UNIQUE_BIT = TAG_W + 16;

  localparam logic [2:0] REQ_READ_SHARED = 3'd0;
  localparam logic [2:0] REQ_READ_UNIQUE = 3'd1;
  localparam logic [2:0] REQ_UPGRADE = 3'd2;
  localparam logic [2:0] REQ_READ_ONCE = 3'd3;
  localparam logic [2:0] REQ_WRITE_UNIQUE = 3'd4;
  localparam logic [2:0] REQ_WRITE_BACK = 3'd5;
  localparam logic [2:0] REQ_EVICT = 3'd6;

  localparam logic [1:0] OUT_ACTIVE = 2'd0;
  localparam logic [1:0] OUT_PARK_BIB = 2'd1;
  localparam logic [1:0] OUT_PARK_SET = 2'd2;
  localparam logic [1:0] OUT_PARK_FULL = 2'd3;

  localparam logic [1:0] BIB_SNOOP = 2'd0;
  localparam logic [1:0] BIB_WAIT_B = 2'd2;

  localparam logic [3:0] ERR_WRONG_SLICE = 4'd1;
  localparam logic [3:0] ERR_BAD_OPCODE = 4'd2;
  localparam logic [3:0] ERR_SRSP_UNEXPECTED = 4'd5;
  localparam logic [3:0] ERR_SRSP_DIRTY_SHARED = 4'd7;
  localparam logic [3:0] ERR_ACK_UNEXPECTED = 4'd8;

  localparam int PLAN_CMP_OP = 5;

  // Filter state of a lookup, as the decision table names it
  localparam logic [2:0] STATE_MISS = 3'd0;
  localparam logic [2:0] STATE_SHARED_WITH = 3'd1;
  localparam logic [2:0] STATE_SHARED_WITHOUT = 3'd2;
  localparam logic [2:0] STATE_UNIQUE_OTHER = 3'd3;
  localparam logic [2:0] STATE_UNIQUE_REQUESTER = 3'd4;

  // A snoop response held this long counts as held for many cycles
  localparam int HOLD_LONG = 64;

  // Decision table
  logic        lookup_active;
  logic [15:0] requester_bit;
  logic [15:0] presence;
  logic [ 2:0] filter_state;

  assign lookup_active = s3_valid && s3_out == OUT_ACTIVE;
  assign requester_bit = s3_src[4] ? 16'd0 : 16'd1 << s3_src[3:0];
  assign presence = s3_entry[TAG_W+:16];

  always_comb begin
    if (!s3_hit) filter_state = STATE_MISS;
    else if (!s3_entry[UNIQUE_BIT]) filter_state = |(presence & requester_bit) ?
        STATE_SHARED_WITH : STATE_SHARED_WITHOUT;
    else filter_state = presence == requester_bit ? STATE_UNIQUE_REQUESTER : STATE_UNIQUE_OTHER;
  end

  covergroup decision_cg @(posedge clk iff (rst_n && lookup_active));
    request_cp: coverpoint s3_op {
      bins read_shared = {REQ_READ_SHARED};
      bins read_unique = {REQ_READ_UNIQUE};
      bins upgrade = {REQ_UPGRADE};
      bins read_once = {REQ_READ_ONCE};
      bins write_unique = {REQ_WRITE_UNIQUE};
      bins write_back = {REQ_WRITE_BACK};
      bins evict = {REQ_EVICT};
    }
    state_cp: coverpoint filter_state {
      bins miss = {STATE_MISS};
      bins shared_with_requester = {STATE_SHARED_WITH};
      bins shared_without_requester = {STATE_SHARED_WITHOUT};
      bins unique_other = {STATE_UNIQUE_OTHER};
      bins unique_requester = {STATE_UNIQUE_REQUESTER};
    }
    table_cx: cross request_cp, state_cp;
  endgroup

  decision_cg decision = new;

  // Entry views
  logic        alloc_fire;
  logic        s_req_fire;
  logic        bib_snoop_finish;
  logic        bib_write_finish;
  logic [ 3:0] bib_snoop_idx;
  logic [63:0] wake_bib;
  logic [63:0] wake_set;
  logic [63:0] wake_full;
  logic [63:0] parked_on_finish;
  logic [63:0] upgrade_held;
  logic [63:0] write_unique_held;
  logic [ 1:0] ack_owed_by_node;
  logic        link_write_back_read;
  logic        link_other_class;
  logic        write_back_waits;
  logic [ 4:0] bib_count;

  logic [ 6:0] snoop_wait_reg     [64];
  logic [63:0] parked_full_reg;
  logic [63:0] parked_set_reg;
  logic        bib_alloc_prev_reg;
  logic        resv_prev_reg;
  logic [ 5:0] resv_idx_prev_reg;
  logic        resv_new;
  logic        other_lookup_waits;

  assign alloc_fire = alloc_valid && alloc_ready;
  assign s_req_fire = s_req_valid && s_req_ready;
  assign bib_snoop_idx = snp_done_id[3:0];
  assign bib_snoop_finish = snp_done_valid && snp_done_id[6] && bib_valid[bib_snoop_idx] &&
      bib_state[bib_snoop_idx] == BIB_SNOOP && !(snp_done_data && snp_done_dirty);
  assign bib_write_finish = wr_done_valid && wr_done_id[6] && bib_valid[wr_done_id[3:0]] &&
      bib_state[wr_done_id[3:0]] == BIB_WAIT_B;

  always_comb begin
    link_write_back_read = 1'b0;
    link_other_class = 1'b0;
    bib_count = '0;
    for (int i = 0; i < 64; i++) begin
      wake_bib[i] = trk_wake[i] && trk_why[i] == OUT_PARK_BIB;
      wake_set[i] = trk_wake[i] && trk_why[i] == OUT_PARK_SET;
      wake_full[i] = trk_wake[i] && trk_why[i] == OUT_PARK_FULL;
      parked_on_finish[i] = trk_park[i] && trk_why[i] == OUT_PARK_BIB &&
          (trk_park_bib[i] == bib_snoop_idx || trk_park_bib[i] == wr_done_id[3:0]);
      upgrade_held[i] = snoop_wait_reg[i] >= HOLD_LONG && trk_op[i] == REQ_UPGRADE &&
          !trk_plan[i][PLAN_CMP_OP];
      write_unique_held[i] = snoop_wait_reg[i] >= HOLD_LONG && trk_op[i] == REQ_WRITE_UNIQUE;
      if (trk_link[i] && trk_op[i] == REQ_WRITE_BACK && trk_src[i] == alloc_src &&
          alloc_op == REQ_READ_SHARED) begin
        link_write_back_read = 1'b1;
        link_other_class = trk_cls[i] != alloc_cls;
      end
    end
    for (int k = 0; k < 16; k++) bib_count += 5'(bib_valid[k]);
    ack_owed_by_node = '0;
    for (int i = 0; i < 64; i++) begin
      if (trk_valid[i] && trk_ack_need[i] && trk_src[i] == hold_src_0) ack_owed_by_node[0] = 1'b1;
      if (trk_valid[i] && trk_ack_need[i] && trk_src[i] == hold_src_1) ack_owed_by_node[1] = 1'b1;
    end
    write_back_waits = (hold_valid[0] && hold_op_0 == REQ_WRITE_BACK && ack_owed_by_node[0]) ||
        (hold_valid[1] && hold_op_1 == REQ_WRITE_BACK && ack_owed_by_node[1]);
  end

  // Snoop waits, earlier parks and previous events
  always_ff @(posedge clk) begin
    for (int i = 0; i < 64; i++) begin
      if (!rst_n || !(trk_active[i] && trk_snp_pend[i])) snoop_wait_reg[i] <= '0;
      else if (snoop_wait_reg[i] != 7'h7f) snoop_wait_reg[i] <= snoop_wait_reg[i] + 7'd1;
    end
    if (!rst_n) begin
      parked_full_reg <= '0;
      parked_set_reg <= '0;
      bib_alloc_prev_reg <= 1'b0;
      resv_prev_reg <= 1'b0;
    end else begin
      if (s3_valid) begin
        parked_full_reg[s3_idx] <= s3_out == OUT_PARK_FULL;
        parked_set_reg[s3_idx] <= s3_out == OUT_PARK_SET;
      end
      bib_alloc_prev_reg <= bib_alloc_valid;
      resv_prev_reg <= resv_valid;
    end
  end

  always_ff @(posedge clk) resv_idx_prev_reg <= resv_idx;

  assign resv_new = resv_valid && (!resv_prev_reg || resv_idx != resv_idx_prev_reg);
  assign other_lookup_waits = s3_valid && resv_valid && s3_idx != resv_idx &&
      s3_out != OUT_ACTIVE && s3_out != OUT_PARK_BIB;

  // Parks by reason and their wake-ups
  cov_park_bib: cover property (@(posedge clk) disable iff (!rst_n) s3_valid && s3_out == OUT_PARK_BIB);
  cov_park_set: cover property (@(posedge clk) disable iff (!rst_n) s3_valid && s3_out == OUT_PARK_SET);
  cov_park_full: cover property (@(posedge clk) disable iff (!rst_n) s3_valid && s3_out == OUT_PARK_FULL);
  cov_wake_bib: cover property (@(posedge clk) disable iff (!rst_n) |wake_bib);
  cov_wake_set: cover property (@(posedge clk) disable iff (!rst_n) |wake_set);
  cov_wake_full: cover property (@(posedge clk) disable iff (!rst_n) |wake_full);
  cov_wake_in_flight: cover property (@(posedge clk) disable iff (!rst_n) |trk_requeue);

  // Back-invalidation buffer
  cov_bib_full: cover property (@(posedge clk) disable iff (!rst_n) bib_full);
  cov_bib_two_finish: cover property (@(posedge clk) disable iff (!rst_n)
      bib_snoop_finish && bib_write_finish);
  cov_bib_dirty_victim: cover property (@(posedge clk) disable iff (!rst_n)
      bib_aw_valid && bib_aw_ready);

  // Request and protocol errors. ERR_SRSP_DIRTY_TWICE has no point, because
  // a snoop of a unique line has exactly one target, so a second dirty answer
  // is logged as unexpected.
  cov_err_wrong_slice: cover property (@(posedge clk) disable iff (!rst_n)
      intake_err_valid && intake_err_rec[55:52] == ERR_WRONG_SLICE);
  cov_err_bad_opcode: cover property (@(posedge clk) disable iff (!rst_n)
      intake_err_valid && intake_err_rec[55:52] == ERR_BAD_OPCODE);
  cov_err_srsp_unexpected: cover property (@(posedge clk) disable iff (!rst_n)
      snp_err_valid && snp_err_rec[55:52] == ERR_SRSP_UNEXPECTED);
  cov_err_srsp_dirty_shared: cover property (@(posedge clk) disable iff (!rst_n)
      snp_err_valid && snp_err_rec[55:52] == ERR_SRSP_DIRTY_SHARED);
  cov_err_ack_unexpected: cover property (@(posedge clk) disable iff (!rst_n)
      trk_err_valid && trk_err_rec[55:52] == ERR_ACK_UNEXPECTED);

  // Slice errors by path
  cov_slice_read_error: cover property (@(posedge clk) disable iff (!rst_n)
      rd_done_valid && rd_done_err && !rd_done_id[6]);
  cov_slice_write_error_write_unique: cover property (@(posedge clk) disable iff (!rst_n)
      wr_done_valid && wr_done_err && !wr_done_id[6] && trk_op[wr_done_id[5:0]] == REQ_WRITE_UNIQUE);
  cov_slice_write_error_write_back: cover property (@(posedge clk) disable iff (!rst_n)
      wr_done_valid && wr_done_err && !wr_done_id[6] && trk_op[wr_done_id[5:0]] == REQ_WRITE_BACK);
  cov_slice_write_error_dirty_read: cover property (@(posedge clk) disable iff (!rst_n)
      wr_done_valid && wr_done_err && !wr_done_id[6] && trk_op[wr_done_id[5:0]] == REQ_READ_SHARED);
  cov_slice_write_error_bib: cover property (@(posedge clk) disable iff (!rst_n)
      wr_done_valid && wr_done_err && wr_done_id[6]);

  // The reservation taken after a wait for each resource, the holder served,
  // and other lookups held back by it
  cov_resv_taken_bib: cover property (@(posedge clk) disable iff (!rst_n)
      resv_new && trk_why[resv_idx] == OUT_PARK_FULL);
  cov_resv_taken_set: cover property (@(posedge clk) disable iff (!rst_n)
      resv_new && trk_why[resv_idx] == OUT_PARK_SET);
  cov_resv_honoured_bib: cover property (@(posedge clk) disable iff (!rst_n)
      resv_valid && lookup_active && s3_idx == resv_idx && bib_alloc_valid);
  cov_resv_honoured_set: cover property (@(posedge clk) disable iff (!rst_n)
      resv_valid && lookup_active && s3_idx == resv_idx && parked_set_reg[s3_idx]);
  cov_resv_holds_bib: cover property (@(posedge clk) disable iff (!rst_n)
      other_lookup_waits && s3_out == OUT_PARK_FULL && !bib_full);
  cov_resv_holds_set: cover property (@(posedge clk) disable iff (!rst_n)
      other_lookup_waits && s3_set == resv_set);

  // Each class holding its TRK_QUOTA.MAX tracker entries. Written out one
  // statement at a time, because the coverage file merges cover statements
  // that share a source line.
  cov_class_max_0: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[0*7+:7] >= cfg_trk_max[0*7+:7]);
  cov_class_max_1: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[1*7+:7] >= cfg_trk_max[1*7+:7]);
  cov_class_max_2: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[2*7+:7] >= cfg_trk_max[2*7+:7]);
  cov_class_max_3: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[3*7+:7] >= cfg_trk_max[3*7+:7]);
  cov_class_max_4: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[4*7+:7] >= cfg_trk_max[4*7+:7]);
  cov_class_max_5: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[5*7+:7] >= cfg_trk_max[5*7+:7]);
  cov_class_max_6: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[6*7+:7] >= cfg_trk_max[6*7+:7]);
  cov_class_max_7: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[7*7+:7] >= cfg_trk_max[7*7+:7]);
  cov_class_max_8: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[8*7+:7] >= cfg_trk_max[8*7+:7]);
  cov_class_max_9: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[9*7+:7] >= cfg_trk_max[9*7+:7]);
  cov_class_max_10: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[10*7+:7] >= cfg_trk_max[10*7+:7]);
  cov_class_max_11: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[11*7+:7] >= cfg_trk_max[11*7+:7]);
  cov_class_max_12: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[12*7+:7] >= cfg_trk_max[12*7+:7]);
  cov_class_max_13: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[13*7+:7] >= cfg_trk_max[13*7+:7]);
  cov_class_max_14: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[14*7+:7] >= cfg_trk_max[14*7+:7]);
  cov_class_max_15: cover property (@(posedge clk) disable iff (!rst_n)
      trk_held[15*7+:7] >= cfg_trk_max[15*7+:7]);

  // Design review rows H1 to H11
  cov_h1_third_in_line: cover property (@(posedge clk) disable iff (!rst_n) |(trk_link & ~trk_head));
  cov_h1_write_back_read_classes: cover property (@(posedge clk) disable iff (!rst_n)
      link_write_back_read && link_other_class);
  cov_h2_upgrade_held: cover property (@(posedge clk) disable iff (!rst_n) |upgrade_held);
  cov_h2_write_unique_held: cover property (@(posedge clk) disable iff (!rst_n) |write_unique_held);
  cov_h3_victim_next_lookup: cover property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_prev_victim);
  cov_h3_victim_next_nonalloc: cover property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_prev_victim && s3_op >= REQ_READ_ONCE);
  cov_h4_write_back_behind_ack: cover property (@(posedge clk) disable iff (!rst_n)
      write_back_waits);
  cov_h5_evict_b2b: cover property (@(posedge clk) disable iff (!rst_n)
      bib_alloc_valid && bib_alloc_prev_reg);
  cov_h6_read_strobes: cover property (@(posedge clk) disable iff (!rst_n)
      s_req_fire && s_req_opcode == REQ_READ_SHARED && s_req_strb != '0);
  cov_h6_write_back_strobes: cover property (@(posedge clk) disable iff (!rst_n)
      s_req_fire && s_req_opcode == REQ_WRITE_BACK && s_req_strb != '1);
  cov_h7_two_finish_parked: cover property (@(posedge clk) disable iff (!rst_n)
      bib_snoop_finish && bib_write_finish && |parked_on_finish);
  cov_h8_full_again: cover property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_out == OUT_PARK_FULL && parked_full_reg[s3_idx]);
  cov_h8_set_again: cover property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_out == OUT_PARK_SET && parked_set_reg[s3_idx]);
  cov_h9_last_entry_b2b: cover property (@(posedge clk) disable iff (!rst_n)
      bib_alloc_valid && bib_alloc_prev_reg && bib_count == 5'd15);
  cov_h10_write_unique_cmp_stall: cover property (@(posedge clk) disable iff (!rst_n)
      m_cmp_valid && !m_cmp_ready && trk_op[m_cmp_home_id] == REQ_WRITE_UNIQUE && alloc_fire);
  cov_h11_write_back_then_read: cover property (@(posedge clk) disable iff (!rst_n) link_write_back_read);

endmodule

bind atc_hn atc_hn_cover #(.SET_W(SET_W)) u_cover (
    .s3_op(u_pipe.s3_op_reg),
    .s3_set(u_pipe.s3_set),
    .s3_src(u_pipe.s3_src_reg),
    .s3_hit(u_pipe.hit_any),
    .s3_entry(u_pipe.hit_entry),
    .s3_prev_victim(u_pipe.prev_victim_match),
    .trk_held(u_intake.u_quota.held_reg),
    // Opcode and node lead the holding buffer's data
    .hold_valid(u_intake.u_hold.valid_reg),
    .hold_op_0(u_intake.u_hold.data_reg[0][592:590]),
    .hold_op_1(u_intake.u_hold.data_reg[1][592:590]),
    .hold_src_0(u_intake.u_hold.data_reg[0][589:585]),
    .hold_src_1(u_intake.u_hold.data_reg[1][589:585]),
    .trk_valid(u_tracker.valid_reg),
    .trk_head(u_tracker.head_reg),
    .trk_link(u_tracker.link_oh),
    .trk_park(u_tracker.park_reg),
    .trk_wake(u_tracker.park_wake),
    .trk_requeue(u_tracker.s3_requeue_oh),
    .trk_active(u_tracker.active_reg),
    .trk_snp_pend(u_tracker.snp_pend_reg),
    .trk_ack_need(u_tracker.ack_need_reg),
    .trk_op(u_tracker.op_reg),
    .trk_src(u_tracker.src_reg),
    .trk_cls(u_tracker.cls_reg),
    .trk_plan(u_tracker.plan_reg),
    .trk_why(u_tracker.why_reg),
    .trk_park_bib(u_tracker.park_bib_reg),
    .bib_valid(u_bib.valid_reg),
    .bib_state(u_bib.state_reg),
    .*
);
