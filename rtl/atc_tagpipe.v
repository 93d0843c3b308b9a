// Tag pipeline. S1 reads the tag row and the replacement state row of the
// set, S2 compares the 16 tags and looks the line up in the MSHR and
// write-back buffer CAMs, and S3 decides the operation, writes both rows and
// drives the S3 bus. Every S2 result is corrected in S3 for the operation one
// ahead, and the row written in the previous cycle is forwarded into S2, so
// back-to-back operations on one set see each other. The replay queue is
// searched by line in S2 like the CAMs.

module atc_tagpipe #(
    parameter SET_W = 10
) (
    input wire         clk,
    input wire         rst_n,
    input wire [  2:0] cfg_policy,
    input wire [255:0] cfg_way_mask,

    // Issue into S1
    input wire        iss_valid,
    input wire [ 2:0] iss_op,
    input wire [ 3:0] iss_cls,
    input wire [38:0] iss_laddr,
    input wire [ 5:0] iss_idx,
    input wire        iss_full,
    input wire        iss_replay,
    input wire [ 2:0] iss_rpq_idx,

    // Write data buffer read in S2
    output wire       wdb_rd_en,
    output wire [4:0] wdb_rd_idx,

    // Install line lookup in S1
    output wire [ 4:0] inst_lk_idx,
    input  wire [38:0] inst_lk_laddr,
    input  wire [ 3:0] inst_lk_way,
    input  wire        inst_lk_bypass,

    // MSHR and write-back buffer lookups in S2, free entries in S3
    output wire [38:0] s2_lk_laddr,
    input  wire        mshr_lk_hit,
    input  wire [ 4:0] mshr_lk_idx,
    input  wire        mshr_lk_bypass,
    input  wire [15:0] mshr_lk_pend,
    input  wire        mshr_free_valid,
    input  wire [ 4:0] mshr_free_idx,
    input  wire [15:0] mshr_alloc_ok,
    input  wire        wbb_lk_hit,
    input  wire [ 3:0] wbb_lk_idx,
    input  wire        wbb_lk_full,
    input  wire        wbb_free_valid,
    input  wire [ 3:0] wbb_free_idx,
    input  wire [15:0] wbb_alloc_ok,
    input  wire        wbb_maint_ok,
    output wire        s2_tag_hit,
    input  wire [ 1:0] s3_inst_resp,
    input  wire        s3_inst_dirty,

    // Replay queue search in S2, room and miss order in S3
    output wire       s2_lk_replay,
    output wire [2:0] s2_lk_rpq_idx,
    input  wire [7:0] rpq_lk_match,
    input  wire       rpq_free_valid,
    input  wire [2:0] rpq_free_idx,
    input  wire       rpq_limit_room,
    input  wire [15:0] rpq_cls_room,
    input  wire       rpq_mshr_block,
    input  wire       rpq_wbb_block,

    // Learned values of every class, for the draw made in S3
    input wire [    15:0] lrn_psel_msb,
    input wire [    15:0] lrn_brrip_hit,
    input wire [    15:0] lrn_pdp_age,
    input wire [16*7-1:0] lrn_pd,

    // S3 bus
    output wire        s3_valid,
    output wire [ 2:0] s3_op,
    output wire [ 3:0] s3_cls,
    output wire [38:0] s3_laddr,
    output wire [ 5:0] s3_idx,
    output wire        s3_full,
    output reg  [ 2:0] s3_kind,
    output reg  [ 3:0] s3_way,
    output reg  [ 4:0] s3_mshr,
    output reg         s3_evict,
    output reg         s3_evict_dirty,
    output reg  [38:0] s3_evict_laddr,
    output reg  [ 3:0] s3_wbb_idx,
    output wire        s3_draw,
    output wire        s3_park,
    output wire [ 2:0] s3_park_reason,
    output reg  [ 4:0] s3_park_arg,
    output wire [ 7:0] s3_park_line,
    output wire        s3_park_mshr,
    output wire        s3_park_wbb,
    output wire        s3_replay,
    output wire [ 2:0] s3_rpq_idx,
    output wire        s3_copy,
    output wire [ 3:0] s3_copy_idx,

    output wire pipe_idle
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SETS = 1 << SET_W;
  localparam TAG_W = LADDR_W - SET_W;
  localparam ENTRY_W = TAG_W + 2;
  localparam DIRTY_BIT = TAG_W;
  localparam VALID_BIT = TAG_W + 1;
  localparam ROW_W = WAYS * ENTRY_W;
  localparam LEADER_W = SET_W - 5;
  localparam PD_W = 7;

  // Maintenance lookup index. A set/way lookup carries its operation in
  // [5:4] and the way in [3:0]. A range lookup has zero in [5:4] and its
  // operation in [1:0]. Operation bit 0 cleans and bit 1 invalidates.
  localparam MAINT_OP_W = 2;
  localparam MAINT_SETWAY_LSB = 4;
  localparam MAINT_CLEAN_BIT = 0;
  localparam MAINT_INVAL_BIT = 1;

  // S2 registers
  reg s2_valid_reg;
  reg s2_valid_next;
  reg [OP_W-1:0] s2_op_reg;
  reg [OP_W-1:0] s2_op_next;
  reg [CLS_W-1:0] s2_cls_reg;
  reg [CLS_W-1:0] s2_cls_next;
  reg [LADDR_W-1:0] s2_laddr_reg;
  reg [LADDR_W-1:0] s2_laddr_next;
  reg [IDX_W-1:0] s2_idx_reg;
  reg [IDX_W-1:0] s2_idx_next;
  reg s2_full_reg;
  reg s2_full_next;
  reg [WAY_W-1:0] s2_inst_way_reg;
  reg [WAY_W-1:0] s2_inst_way_next;
  reg s2_inst_bypass_reg;
  reg s2_inst_bypass_next;
  reg s2_replay_reg;
  reg s2_replay_next;
  reg [RPQ_W-1:0] s2_rpq_idx_reg;
  reg [RPQ_W-1:0] s2_rpq_idx_next;

  // S3 registers
  reg s3_valid_reg;
  reg s3_valid_next;
  reg [OP_W-1:0] s3_op_reg;
  reg [OP_W-1:0] s3_op_next;
  reg [CLS_W-1:0] s3_cls_reg;
  reg [CLS_W-1:0] s3_cls_next;
  reg [LADDR_W-1:0] s3_laddr_reg;
  reg [LADDR_W-1:0] s3_laddr_next;
  reg [IDX_W-1:0] s3_idx_reg;
  reg [IDX_W-1:0] s3_idx_next;
  reg s3_full_reg;
  reg s3_full_next;
  reg [WAY_W-1:0] s3_inst_way_reg;
  reg [WAY_W-1:0] s3_inst_way_next;
  reg s3_inst_bypass_reg;
  reg s3_inst_bypass_next;
  reg [ROW_W-1:0] s3_row_reg;
  reg [ROW_W-1:0] s3_row_next;
  reg [WAYS-1:0] s3_hit_reg;
  reg [WAYS-1:0] s3_hit_next;
  reg s3_mshr_hit_reg;
  reg s3_mshr_hit_next;
  reg [MSHR_W-1:0] s3_mshr_idx_reg;
  reg [MSHR_W-1:0] s3_mshr_idx_next;
  reg s3_mshr_bypass_reg;
  reg s3_mshr_bypass_next;
  reg [WAY_W-1:0] s3_mshr_way_reg;
  reg [WAY_W-1:0] s3_mshr_way_next;
  reg [WAYS-1:0] s3_pend_reg;
  reg [WAYS-1:0] s3_pend_next;
  reg s3_wbb_hit_reg;
  reg s3_wbb_hit_next;
  reg [WBB_W-1:0] s3_wbb_idx_reg;
  reg [WBB_W-1:0] s3_wbb_idx_next;
  reg s3_wbb_full_reg;
  reg s3_wbb_full_next;
  reg s3_replay_reg;
  reg s3_replay_next;
  reg [RPQ_W-1:0] s3_rpq_idx_reg;
  reg [RPQ_W-1:0] s3_rpq_idx_next;
  reg [REPLAY_ENTRIES-1:0] s3_rpq_match_reg;
  reg [REPLAY_ENTRIES-1:0] s3_rpq_match_next;
  reg [WAYS-1:0] s3_mask_reg;
  reg [WAYS-1:0] s3_mask_next;
  reg s3_ahead_set_reg;
  reg s3_ahead_set_next;
  reg s3_ahead_line_reg;
  reg s3_ahead_line_next;
  reg s3_srrip_leader_reg;
  reg s3_srrip_leader_next;
  reg s3_brrip_leader_reg;
  reg s3_brrip_leader_next;

  // Effects of the operation that left S3 in the previous cycle
  reg fwd_valid_reg;
  reg fwd_valid_next;
  reg [SET_W-1:0] fwd_set_reg;
  reg [SET_W-1:0] fwd_set_next;
  reg [ROW_W-1:0] fwd_row_reg;
  reg [ROW_W-1:0] fwd_row_next;
  reg [WAYS-1:0] prev_tag_clr_reg;
  reg [WAYS-1:0] prev_tag_clr_next;
  reg [WAYS-1:0] prev_tag_set_reg;
  reg [WAYS-1:0] prev_tag_set_next;
  reg prev_init_reg;
  reg prev_init_next;
  reg prev_alloc_reg;
  reg prev_alloc_next;
  reg prev_alloc_bypass_reg;
  reg prev_alloc_bypass_next;
  reg [MSHR_W-1:0] prev_mshr_reg;
  reg [MSHR_W-1:0] prev_mshr_next;
  reg [WAY_W-1:0] prev_way_reg;
  reg [WAY_W-1:0] prev_way_next;
  reg [WAYS-1:0] prev_pend_set_reg;
  reg [WAYS-1:0] prev_pend_set_next;
  reg [WAYS-1:0] prev_pend_clr_reg;
  reg [WAYS-1:0] prev_pend_clr_next;
  reg prev_inst_reg;
  reg prev_inst_next;
  reg [WAYS-1:0] prev_wbb_victim_reg;
  reg [WAYS-1:0] prev_wbb_victim_next;
  reg prev_wbb_line_reg;
  reg prev_wbb_line_next;
  reg [WBB_W-1:0] prev_wbb_idx_reg;
  reg [WBB_W-1:0] prev_wbb_idx_next;
  reg prev_rpq_new_reg;
  reg prev_rpq_new_next;
  reg prev_rpq_leave_reg;
  reg prev_rpq_leave_next;
  reg [RPQ_W-1:0] prev_rpq_slot_reg;
  reg [RPQ_W-1:0] prev_rpq_slot_next;

  // Reserved way of every MSHR, for merges that promote it
  reg [MSHRS*WAY_W-1:0] mshr_way_reg;
  reg [MSHRS*WAY_W-1:0] mshr_way_next;

  // S1
  wire [LADDR_W-1:0] s1_laddr;
  wire [ROW_W-1:0] tag_rd_data;

  // S2
  wire [SET_W-1:0] s2_set;
  wire [TAG_W-1:0] s2_tag;
  reg [ROW_W-1:0] s2_row;
  reg [WAYS-1:0] s2_hit;

  // S3
  wire [SET_W-1:0] s3_set;
  wire [TAG_W-1:0] s3_tag;
  reg [ROW_W-1:0] row_c;
  reg [WAYS-1:0] valid_ways;
  reg [WAYS-1:0] dirty_ways;
  reg [WAYS-1:0] hit_ways;
  reg mshr_hit_c;
  reg [MSHR_W-1:0] mshr_idx_c;
  reg mshr_bypass_c;
  reg [WAY_W-1:0] mshr_way_c;
  reg [WAYS-1:0] pend_c;
  reg wbb_hit_c;
  reg [WBB_W-1:0] wbb_idx_c;
  reg wbb_full_c;
  reg [REPLAY_ENTRIES-1:0] rpq_match_c;
  reg [REPLAY_ENTRIES-1:0] prev_rpq_onehot;
  reg [WAYS-1:0] elig_ways;
  wire [WAYS-1:0] victim;
  wire victim_found;
  reg [WAY_W-1:0] victim_way;
  reg [TAG_W-1:0] victim_tag;
  reg victim_valid;
  reg victim_dirty;
  reg [WAY_W-1:0] hit_way;
  reg [WAYS-1:0] inst_onehot;
  reg [WAYS-1:0] merge_onehot;
  reg mshr_ok;
  reg wbb_ok;
  wire [KIND_W-1:0] kind;
  wire copy;
  wire park;
  wire [PARK_W-1:0] park_reason;
  wire park_mshr;
  wire park_wbb;
  reg do_hit;
  reg do_alloc;
  reg do_full;
  reg do_merge;
  reg do_bypass;
  reg do_install;
  reg do_maint;
  reg do_init;
  reg do_state;
  reg lookup_done;
  reg insert_brrip;
  reg draw;
  reg inst_write;
  reg touch;
  reg [WAYS-1:0] touch_way;
  reg [ROW_W-1:0] row_new;
  reg tag_wr_en;
  reg [ENTRY_W-1:0] entry;
  integer w;

  // Maintenance
  reg maint_range;
  reg [MAINT_OP_W-1:0] maint_op;
  reg [WAY_W-1:0] maint_way;
  reg [WAYS-1:0] maint_target;
  reg maint_present;
  reg maint_pending;
  reg maint_write_back;
  reg maint_clear;
  reg [TAG_W-1:0] maint_tag;

  // S1
  assign inst_lk_idx = iss_idx[MSHR_W-1:0];
  assign s1_laddr = (iss_op == OP_INSTALL) ? inst_lk_laddr : iss_laddr;

  atc_ram_1r1w #(
      .DEPTH (SETS),
      .WIDTH (ROW_W),
      .ADDR_W(SET_W)
  ) u_tag_ram (
      .clk    (clk),
      .rd_en  (iss_valid),
      .rd_addr(s1_laddr[SET_W-1:0]),
      .rd_data(tag_rd_data),
      .wr_en  (tag_wr_en),
      .wr_addr(s3_set),
      .wr_data(row_new)
  );

  always @* begin
    s2_valid_next = iss_valid;
    s2_op_next = {OP_W{1'b0}};
    s2_cls_next = {CLS_W{1'b0}};
    s2_laddr_next = {LADDR_W{1'b0}};
    s2_idx_next = {IDX_W{1'b0}};
    s2_full_next = 1'b0;
    s2_inst_way_next = {WAY_W{1'b0}};
    s2_inst_bypass_next = 1'b0;
    s2_replay_next = 1'b0;
    s2_rpq_idx_next = {RPQ_W{1'b0}};
    if (iss_valid) begin
      s2_replay_next = iss_replay;
      s2_rpq_idx_next = iss_rpq_idx;
      s2_op_next = iss_op;
      s2_cls_next = iss_cls;
      s2_laddr_next = s1_laddr;
      s2_idx_next = iss_idx;
      s2_full_next = iss_full & (iss_op == OP_WRITE);
      if (iss_op == OP_INSTALL) begin
        s2_inst_way_next = inst_lk_way;
        s2_inst_bypass_next = inst_lk_bypass;
      end
    end
  end

  // S2 forwarding and tag compare
  assign s2_set = s2_laddr_reg[SET_W-1:0];
  assign s2_tag = s2_laddr_reg[LADDR_W-1:SET_W];
  assign s2_lk_laddr = s2_laddr_reg;
  assign wdb_rd_en = s2_valid_reg & (s2_op_reg == OP_WRITE);
  assign wdb_rd_idx = s2_idx_reg[WR_TRK_W-1:0];
  assign s2_lk_replay = s2_replay_reg;
  assign s2_lk_rpq_idx = s2_rpq_idx_reg;

  always @* begin
    if (fwd_valid_reg && fwd_set_reg == s2_set) begin
      s2_row = fwd_row_reg;
    end else begin
      s2_row = tag_rd_data;
    end
    for (w = 0; w < WAYS; w = w + 1) begin
      s2_hit[w] = s2_row[w*ENTRY_W+VALID_BIT] && (s2_row[w*ENTRY_W+:TAG_W] == s2_tag);
    end
  end

  // Rows read by the init sweep are not known yet, so only lookups report
  assign s2_tag_hit = s2_valid_reg & ((s2_op_reg == OP_READ) | (s2_op_reg == OP_WRITE)) & (|s2_hit);

  always @* begin
    s3_valid_next = s2_valid_reg;
    s3_op_next = s2_op_reg;
    s3_cls_next = s2_cls_reg;
    s3_laddr_next = s2_laddr_reg;
    s3_idx_next = s2_idx_reg;
    s3_full_next = s2_full_reg;
    s3_inst_way_next = s2_inst_way_reg;
    s3_inst_bypass_next = s2_inst_bypass_reg;
    s3_row_next = s2_row;
    s3_hit_next = s2_valid_reg ? s2_hit : {WAYS{1'b0}};
    s3_mshr_hit_next = s2_valid_reg & mshr_lk_hit;
    s3_mshr_idx_next = mshr_lk_hit ? mshr_lk_idx : {MSHR_W{1'b0}};
    s3_mshr_bypass_next = mshr_lk_hit & mshr_lk_bypass;
    s3_mshr_way_next = mshr_way_reg[mshr_lk_idx*WAY_W+:WAY_W];
    s3_pend_next = s2_valid_reg ? mshr_lk_pend : {WAYS{1'b0}};
    s3_wbb_hit_next = s2_valid_reg & wbb_lk_hit;
    s3_wbb_idx_next = wbb_lk_idx;
    s3_wbb_full_next = wbb_lk_full;
    s3_replay_next = s2_replay_reg;
    s3_rpq_idx_next = s2_rpq_idx_reg;
    s3_rpq_match_next = s2_valid_reg ? rpq_lk_match : {REPLAY_ENTRIES{1'b0}};
    s3_mask_next = cfg_way_mask[s2_cls_reg*WAYS+:WAYS];
    s3_ahead_set_next = s2_valid_reg & s3_valid_reg & (s3_set == s2_set);
    s3_ahead_line_next = s2_valid_reg & s3_valid_reg & (s3_laddr_reg == s2_laddr_reg);
    s3_srrip_leader_next = (s2_set[LEADER_W-1:0] == s2_set[SET_W-1:5]);
    s3_brrip_leader_next = (s2_set[LEADER_W-1:0] == ~s2_set[SET_W-1:5]);
  end

  // S3 correction for the operation one ahead
  // The row of the operation one ahead replaces ours when the set matches.
  // Hits, CAM results and pending ways are patched from its recorded
  // effects rather than compared again, to keep S3 short.
  assign s3_set = s3_laddr_reg[SET_W-1:0];
  assign s3_tag = s3_laddr_reg[LADDR_W-1:SET_W];

  always @* begin
    row_c = s3_ahead_set_reg ? fwd_row_reg : s3_row_reg;
    for (w = 0; w < WAYS; w = w + 1) begin
      valid_ways[w] = row_c[w*ENTRY_W+VALID_BIT];
      dirty_ways[w] = row_c[w*ENTRY_W+DIRTY_BIT];
    end

    hit_ways = s3_hit_reg;
    pend_c = s3_pend_reg;
    wbb_hit_c = s3_wbb_hit_reg;
    wbb_idx_c = s3_wbb_idx_reg;
    wbb_full_c = s3_wbb_full_reg;
    if (s3_ahead_set_reg) begin
      if (prev_init_reg) begin
        hit_ways = {WAYS{1'b0}};
      end else begin
        hit_ways = (s3_hit_reg & ~prev_tag_clr_reg) |
            (prev_tag_set_reg & {WAYS{s3_ahead_line_reg}});
      end
      pend_c = (s3_pend_reg | prev_pend_set_reg) & ~prev_pend_clr_reg;

      // An entry that the operation one ahead created for our line is its
      // newest: a victim or a cleaned line is whole, a bypassed write is not.
      if (|(s3_hit_reg & prev_wbb_victim_reg)) begin
        wbb_hit_c  = 1'b1;
        wbb_idx_c  = prev_wbb_idx_reg;
        wbb_full_c = 1'b1;
      end else if (s3_ahead_line_reg && prev_wbb_line_reg) begin
        wbb_hit_c  = 1'b1;
        wbb_idx_c  = prev_wbb_idx_reg;
        wbb_full_c = 1'b0;
      end
    end

    // Replay entries on our line. One that the operation ahead parked anew
    // is older than a new request and younger than a replay, and one that
    // it let go has left.
    for (w = 0; w < REPLAY_ENTRIES; w = w + 1) begin
      prev_rpq_onehot[w] = prev_rpq_slot_reg == w[RPQ_W-1:0];
    end
    rpq_match_c = s3_rpq_match_reg;
    if (prev_rpq_leave_reg) begin
      rpq_match_c = rpq_match_c & ~prev_rpq_onehot;
    end
    if (prev_rpq_new_reg && s3_ahead_line_reg && !s3_replay_reg) begin
      rpq_match_c = rpq_match_c | prev_rpq_onehot;
    end

    mshr_hit_c = s3_mshr_hit_reg;
    mshr_idx_c = s3_mshr_idx_reg;
    mshr_bypass_c = s3_mshr_bypass_reg;
    mshr_way_c = s3_mshr_way_reg;
    if (s3_ahead_line_reg && prev_alloc_reg) begin
      mshr_hit_c = 1'b1;
      mshr_idx_c = prev_mshr_reg;
      mshr_bypass_c = prev_alloc_bypass_reg;
      mshr_way_c = prev_way_reg;
    end else if (s3_ahead_line_reg && prev_inst_reg) begin
      mshr_hit_c = 1'b0;
      mshr_idx_c = {MSHR_W{1'b0}};
      mshr_bypass_c = 1'b0;
    end

    elig_ways = s3_mask_reg & ~pend_c;
  end

  // Replacement state and victim
  atc_repl #(
      .SET_W(SET_W)
  ) u_repl (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_policy       (cfg_policy),
      .s1_valid         (iss_valid),
      .s1_set           (s1_laddr[SET_W-1:0]),
      .s3_elig          (elig_ways),
      .s3_valid_ways    (valid_ways),
      .s3_pdp_age       (lrn_pdp_age[s3_cls_reg]),
      .s3_victim        (victim),
      .s3_victim_found  (victim_found),
      .s3_lookup        (lookup_done),
      .s3_touch         (touch),
      .s3_touch_way     (touch_way),
      .s3_insert        (do_alloc | do_full),
      .s3_insert_distant(insert_brrip & ~lrn_brrip_hit[s3_cls_reg]),
      .s3_pd            (lrn_pd[s3_cls_reg*PD_W+:PD_W]),
      .s3_init          (do_init | do_state)
  );

  // Victim and hit details
  always @* begin
    victim_way = {WAY_W{1'b0}};
    victim_tag = {TAG_W{1'b0}};
    hit_way = {WAY_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      if (victim[w]) begin
        victim_way = victim_way | w[WAY_W-1:0];
        victim_tag = victim_tag | row_c[w*ENTRY_W+:TAG_W];
      end
      if (hit_ways[w]) begin
        hit_way = hit_way | w[WAY_W-1:0];
      end
    end
    victim_valid = |(victim & valid_ways);
    victim_dirty = |(victim & valid_ways & dirty_ways);
    for (w = 0; w < WAYS; w = w + 1) begin
      inst_onehot[w]  = (s3_inst_way_reg == w[WAY_W-1:0]);
      merge_onehot[w] = (mshr_way_c == w[WAY_W-1:0]);
    end
  end

  // Maintenance target
  // A range lookup acts on the way its line hits and waits while the line is
  // in an MSHR. A set/way lookup acts on the named way and waits while that
  // way is reserved for a fill. Neither looks at the write-back buffer CAM.
  always @* begin
    maint_range = s3_idx_reg[IDX_W-1:MAINT_SETWAY_LSB] == {(IDX_W - MAINT_SETWAY_LSB) {1'b0}};
    maint_op = maint_range ? s3_idx_reg[MAINT_OP_W-1:0] : s3_idx_reg[IDX_W-1:MAINT_SETWAY_LSB];
    maint_way = maint_range ? hit_way : s3_idx_reg[WAY_W-1:0];
    maint_tag = {TAG_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      maint_target[w] = maint_range ? hit_ways[w] : (s3_idx_reg[WAY_W-1:0] == w[WAY_W-1:0]);
      if (maint_target[w]) begin
        maint_tag = maint_tag | row_c[w*ENTRY_W+:TAG_W];
      end
    end
    maint_present = |(maint_target & valid_ways);
    maint_pending = maint_range ? mshr_hit_c : |(maint_target & pend_c);
    maint_write_back = maint_op[MAINT_CLEAN_BIT] & (|(maint_target & valid_ways & dirty_ways));
    maint_clear = maint_op[MAINT_INVAL_BIT] & maint_present;
  end

  // Decision
  always @* begin
    mshr_ok = mshr_free_valid & mshr_alloc_ok[s3_cls_reg];
    wbb_ok  = wbb_free_valid & wbb_alloc_ok[s3_cls_reg];
  end

  atc_tag_decide u_decide (
      .op              (s3_op_reg),
      .full            (s3_full_reg),
      .replay          (s3_replay_reg),
      .line_wait       (|rpq_match_c),
      .hit             (|hit_ways),
      .mshr_hit        (mshr_hit_c),
      .mshr_bypass     (mshr_bypass_c),
      .wbb_hit         (wbb_hit_c),
      .wbb_full        (wbb_full_c),
      .victim_found    (victim_found),
      .victim_dirty    (victim_dirty),
      .mshr_ok         (mshr_ok),
      .mshr_block      (rpq_mshr_block),
      .wbb_ok          (wbb_ok),
      .wbb_block       (rpq_wbb_block),
      .maint_pending   (maint_pending),
      .maint_write_back(maint_write_back),
      .maint_wbb_ok    (wbb_free_valid & wbb_maint_ok),
      .rpq_free_valid  (rpq_free_valid),
      .rpq_limit_room  (rpq_limit_room),
      .rpq_cls_room    (rpq_cls_room[s3_cls_reg]),
      .kind            (kind),
      .copy            (copy),
      .park            (park),
      .park_reason     (park_reason),
      .park_mshr       (park_mshr),
      .park_wbb        (park_wbb)
  );

  always @* begin
    do_hit = s3_valid_reg & (kind == KIND_HIT);
    do_alloc = s3_valid_reg & (kind == KIND_ALLOC);
    do_full = s3_valid_reg & (kind == KIND_FULL_WRITE);
    do_merge = s3_valid_reg & (kind == KIND_MERGE);
    do_bypass = s3_valid_reg & (kind == KIND_BYPASS);
    do_install = s3_valid_reg & (kind == KIND_INSTALL);
    do_maint = s3_valid_reg & (s3_op_reg == OP_MAINT) & (kind == KIND_OTHER);
    do_init = s3_valid_reg & (s3_op_reg == OP_INIT);
    do_state = s3_valid_reg & (s3_op_reg == OP_STATE);
    inst_write = do_install & ~s3_inst_bypass_reg & (s3_inst_resp == RESP_OKAY);

    // A merge promotes the way reserved by its MSHR, as a hit would
    touch = do_hit | (do_merge & ~mshr_bypass_c);
    touch_way = do_hit ? hit_ways : merge_onehot;

    // Draws from the class LFSR
    lookup_done = do_hit | do_alloc | do_full | do_merge | do_bypass;
    insert_brrip = (cfg_policy == POLICY_BRRIP) |
        ((cfg_policy == POLICY_DRRIP) &
         (s3_brrip_leader_reg | (~s3_srrip_leader_reg & lrn_psel_msb[s3_cls_reg])));
    draw = ((cfg_policy == POLICY_PDP) & lookup_done) | ((do_alloc | do_full) & insert_brrip);
  end

  // S3 bus
  assign s3_valid = s3_valid_reg;
  assign s3_op = s3_op_reg;
  assign s3_cls = s3_cls_reg;
  assign s3_laddr = s3_laddr_reg;
  assign s3_idx = s3_idx_reg;
  assign s3_full = s3_full_reg;
  assign s3_draw = draw;
  assign s3_park = s3_valid_reg & park;
  // The reason is given for a request that goes back to its class queue too
  assign s3_park_reason = (s3_valid_reg && (kind == KIND_RETURN) && (s3_op_reg != OP_MAINT)) ?
      park_reason : {PARK_W{1'b0}};
  assign s3_park_line = s3_park ? rpq_match_c : {REPLAY_ENTRIES{1'b0}};
  assign s3_park_mshr = s3_valid_reg & park_mshr;
  assign s3_park_wbb = s3_valid_reg & park_wbb;
  assign s3_replay = s3_valid_reg & s3_replay_reg;
  assign s3_rpq_idx = s3_replay ? s3_rpq_idx_reg : {RPQ_W{1'b0}};
  assign s3_copy = copy & (do_alloc | (do_bypass & (s3_op_reg == OP_READ)));
  assign s3_copy_idx = s3_copy ? wbb_idx_c : {WBB_W{1'b0}};

  always @* begin
    s3_kind = s3_valid_reg ? kind : {KIND_W{1'b0}};

    s3_way  = {WAY_W{1'b0}};
    if (do_hit) begin
      s3_way = hit_way;
    end else if (do_alloc || do_full) begin
      s3_way = victim_way;
    end else if (do_merge && !mshr_bypass_c) begin
      s3_way = mshr_way_c;
    end else if (do_install && !s3_inst_bypass_reg) begin
      s3_way = s3_inst_way_reg;
    end else if (do_maint && maint_present) begin
      s3_way = maint_way;
    end

    s3_mshr = {MSHR_W{1'b0}};
    if (do_alloc || (do_bypass && s3_op_reg == OP_READ)) begin
      s3_mshr = mshr_free_idx;
    end else if (do_merge) begin
      s3_mshr = mshr_idx_c;
    end

    // A maintenance lookup reports an invalidated line as evicted and a
    // cleaned line as dirty, and the two may come alone or together.
    s3_evict = ((do_alloc | do_full) & victim_valid) | (do_maint & maint_clear);
    s3_evict_dirty = ((do_alloc | do_full) & victim_dirty) | (do_maint & maint_write_back);
    s3_evict_laddr = {LADDR_W{1'b0}};
    if (do_maint && (maint_clear || maint_write_back)) begin
      s3_evict_laddr = {maint_tag, s3_set};
    end else if ((do_alloc || do_full) && victim_valid) begin
      s3_evict_laddr = {victim_tag, s3_set};
    end
    s3_wbb_idx = (s3_evict_dirty || (do_bypass && s3_op_reg == OP_WRITE)) ?
        wbb_free_idx : {WBB_W{1'b0}};

    s3_park_arg = {MSHR_W{1'b0}};
    if (s3_park && (park_reason == PARK_WBB_PARTIAL)) begin
      s3_park_arg = {1'b0, wbb_idx_c};
    end else if (s3_park && (park_reason == PARK_BYPASS_WRITE)) begin
      s3_park_arg = mshr_idx_c;
    end
  end

  // New tag row
  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      entry = row_c[w*ENTRY_W+:ENTRY_W];
      if (do_init) begin
        entry = {ENTRY_W{1'b0}};
      end
      if (do_alloc && victim[w]) begin
        entry[VALID_BIT] = 1'b0;
        entry[DIRTY_BIT] = 1'b0;
      end
      if (do_full && victim[w]) begin
        entry = {1'b1, 1'b1, s3_tag};
      end
      if (do_hit && s3_op_reg == OP_WRITE && hit_ways[w]) begin
        entry[DIRTY_BIT] = 1'b1;
      end
      if (do_maint && maint_target[w]) begin
        if (maint_write_back) begin
          entry[DIRTY_BIT] = 1'b0;
        end
        if (maint_clear) begin
          entry[VALID_BIT] = 1'b0;
          entry[DIRTY_BIT] = 1'b0;
        end
      end
      if (inst_write && inst_onehot[w]) begin
        entry = {1'b1, s3_inst_dirty, s3_tag};
      end
      row_new[w*ENTRY_W+:ENTRY_W] = entry;
    end
    tag_wr_en = do_init | do_alloc | do_full | inst_write | (do_hit & (s3_op_reg == OP_WRITE)) |
        (do_maint & (maint_write_back | maint_clear));
  end

  // Effects recorded for the next operation
  always @* begin
    fwd_valid_next = s3_valid_reg;
    fwd_set_next = s3_set;
    fwd_row_next = row_new;
    prev_tag_clr_next = {WAYS{1'b0}};
    prev_tag_set_next = {WAYS{1'b0}};
    prev_pend_set_next = {WAYS{1'b0}};
    prev_pend_clr_next = {WAYS{1'b0}};
    prev_wbb_victim_next = {WAYS{1'b0}};
    if (do_alloc) begin
      prev_tag_clr_next  = victim;
      prev_pend_set_next = victim;
    end
    if (do_full) begin
      prev_tag_clr_next = victim;
      prev_tag_set_next = victim;
    end
    if (inst_write) begin
      prev_tag_clr_next = inst_onehot;
      prev_tag_set_next = inst_onehot;
    end
    if (do_install && !s3_inst_bypass_reg) begin
      prev_pend_clr_next = inst_onehot;
    end
    if (do_maint && maint_clear) begin
      prev_tag_clr_next = maint_target;
    end
    if (do_maint && maint_write_back) begin
      prev_wbb_victim_next = maint_target;
    end else if (s3_evict_dirty) begin
      prev_wbb_victim_next = victim;
    end
    prev_init_next = do_init;
    prev_alloc_next = do_alloc | (do_bypass & (s3_op_reg == OP_READ));
    prev_alloc_bypass_next = do_bypass;
    prev_mshr_next = mshr_free_idx;
    prev_way_next = victim_way;
    prev_inst_next = do_install;
    prev_wbb_line_next = do_bypass & (s3_op_reg == OP_WRITE);
    prev_wbb_idx_next = wbb_free_idx;
    prev_rpq_new_next = s3_park & ~s3_replay_reg;
    prev_rpq_leave_next = s3_replay & ~s3_park;
    prev_rpq_slot_next = s3_replay_reg ? s3_rpq_idx_reg : rpq_free_idx;

    mshr_way_next = mshr_way_reg;
    if (do_alloc) begin
      mshr_way_next[mshr_free_idx*WAY_W+:WAY_W] = victim_way;
    end
  end

  assign pipe_idle = ~iss_valid & ~s2_valid_reg & ~s3_valid_reg;

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_op_reg <= {OP_W{1'b0}};
      s2_cls_reg <= {CLS_W{1'b0}};
      s2_laddr_reg <= {LADDR_W{1'b0}};
      s2_idx_reg <= {IDX_W{1'b0}};
      s2_full_reg <= 1'b0;
      s2_inst_way_reg <= {WAY_W{1'b0}};
      s2_inst_bypass_reg <= 1'b0;
      s2_replay_reg <= 1'b0;
      s2_rpq_idx_reg <= {RPQ_W{1'b0}};
      s3_valid_reg <= 1'b0;
      s3_op_reg <= {OP_W{1'b0}};
      s3_cls_reg <= {CLS_W{1'b0}};
      s3_laddr_reg <= {LADDR_W{1'b0}};
      s3_idx_reg <= {IDX_W{1'b0}};
      s3_full_reg <= 1'b0;
      s3_inst_way_reg <= {WAY_W{1'b0}};
      s3_inst_bypass_reg <= 1'b0;
      s3_hit_reg <= {WAYS{1'b0}};
      s3_mshr_hit_reg <= 1'b0;
      s3_mshr_idx_reg <= {MSHR_W{1'b0}};
      s3_mshr_bypass_reg <= 1'b0;
      s3_mshr_way_reg <= {WAY_W{1'b0}};
      s3_pend_reg <= {WAYS{1'b0}};
      s3_wbb_hit_reg <= 1'b0;
      s3_wbb_idx_reg <= {WBB_W{1'b0}};
      s3_wbb_full_reg <= 1'b0;
      s3_replay_reg <= 1'b0;
      s3_rpq_idx_reg <= {RPQ_W{1'b0}};
      s3_rpq_match_reg <= {REPLAY_ENTRIES{1'b0}};
      s3_mask_reg <= {WAYS{1'b0}};
      s3_ahead_set_reg <= 1'b0;
      s3_ahead_line_reg <= 1'b0;
      s3_srrip_leader_reg <= 1'b0;
      s3_brrip_leader_reg <= 1'b0;
      fwd_valid_reg <= 1'b0;
      fwd_set_reg <= {SET_W{1'b0}};
      prev_tag_clr_reg <= {WAYS{1'b0}};
      prev_tag_set_reg <= {WAYS{1'b0}};
      prev_init_reg <= 1'b0;
      prev_alloc_reg <= 1'b0;
      prev_alloc_bypass_reg <= 1'b0;
      prev_mshr_reg <= {MSHR_W{1'b0}};
      prev_way_reg <= {WAY_W{1'b0}};
      prev_pend_set_reg <= {WAYS{1'b0}};
      prev_pend_clr_reg <= {WAYS{1'b0}};
      prev_inst_reg <= 1'b0;
      prev_wbb_victim_reg <= {WAYS{1'b0}};
      prev_wbb_line_reg <= 1'b0;
      prev_wbb_idx_reg <= {WBB_W{1'b0}};
      prev_rpq_new_reg <= 1'b0;
      prev_rpq_leave_reg <= 1'b0;
      prev_rpq_slot_reg <= {RPQ_W{1'b0}};
      mshr_way_reg <= {MSHRS * WAY_W{1'b0}};
    end else begin
      s2_valid_reg <= s2_valid_next;
      s2_op_reg <= s2_op_next;
      s2_cls_reg <= s2_cls_next;
      s2_laddr_reg <= s2_laddr_next;
      s2_idx_reg <= s2_idx_next;
      s2_full_reg <= s2_full_next;
      s2_inst_way_reg <= s2_inst_way_next;
      s2_inst_bypass_reg <= s2_inst_bypass_next;
      s2_replay_reg <= s2_replay_next;
      s2_rpq_idx_reg <= s2_rpq_idx_next;
      s3_valid_reg <= s3_valid_next;
      s3_op_reg <= s3_op_next;
      s3_cls_reg <= s3_cls_next;
      s3_laddr_reg <= s3_laddr_next;
      s3_idx_reg <= s3_idx_next;
      s3_full_reg <= s3_full_next;
      s3_inst_way_reg <= s3_inst_way_next;
      s3_inst_bypass_reg <= s3_inst_bypass_next;
      s3_hit_reg <= s3_hit_next;
      s3_mshr_hit_reg <= s3_mshr_hit_next;
      s3_mshr_idx_reg <= s3_mshr_idx_next;
      s3_mshr_bypass_reg <= s3_mshr_bypass_next;
      s3_mshr_way_reg <= s3_mshr_way_next;
      s3_pend_reg <= s3_pend_next;
      s3_wbb_hit_reg <= s3_wbb_hit_next;
      s3_wbb_idx_reg <= s3_wbb_idx_next;
      s3_wbb_full_reg <= s3_wbb_full_next;
      s3_replay_reg <= s3_replay_next;
      s3_rpq_idx_reg <= s3_rpq_idx_next;
      s3_rpq_match_reg <= s3_rpq_match_next;
      s3_mask_reg <= s3_mask_next;
      s3_ahead_set_reg <= s3_ahead_set_next;
      s3_ahead_line_reg <= s3_ahead_line_next;
      s3_srrip_leader_reg <= s3_srrip_leader_next;
      s3_brrip_leader_reg <= s3_brrip_leader_next;
      fwd_valid_reg <= fwd_valid_next;
      fwd_set_reg <= fwd_set_next;
      prev_tag_clr_reg <= prev_tag_clr_next;
      prev_tag_set_reg <= prev_tag_set_next;
      prev_init_reg <= prev_init_next;
      prev_alloc_reg <= prev_alloc_next;
      prev_alloc_bypass_reg <= prev_alloc_bypass_next;
      prev_mshr_reg <= prev_mshr_next;
      prev_way_reg <= prev_way_next;
      prev_pend_set_reg <= prev_pend_set_next;
      prev_pend_clr_reg <= prev_pend_clr_next;
      prev_inst_reg <= prev_inst_next;
      prev_wbb_victim_reg <= prev_wbb_victim_next;
      prev_wbb_line_reg <= prev_wbb_line_next;
      prev_wbb_idx_reg <= prev_wbb_idx_next;
      prev_rpq_new_reg <= prev_rpq_new_next;
      prev_rpq_leave_reg <= prev_rpq_leave_next;
      prev_rpq_slot_reg <= prev_rpq_slot_next;
      mshr_way_reg <= mshr_way_next;
    end
  end

  // Row data needs no reset
  always @(posedge clk) begin
    s3_row_reg  <= s3_row_next;
    fwd_row_reg <= fwd_row_next;
  end

endmodule
