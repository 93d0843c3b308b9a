// Formal top of the tag pipeline and the MSHR file, with lines restricted to
// a few tags in sets 0 and 1

`include "atc_fv_defs.svh"

module atc_lines_fv (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] cfg_policy,
    input logic [255:0] cfg_way_mask,
    input logic [ 95:0] cfg_mshr_reserve,
    input logic [ 95:0] cfg_mshr_max,

    // Arbiter choice in cycle A
    input logic        pick_valid,
    input logic [ 2:0] pick_op,
    input logic [ 3:0] pick_cls,
    input logic [38:0] pick_laddr,
    input logic [ 5:0] pick_idx,
    input logic        pick_full,
    input logic        pick_replay,
    input logic [ 2:0] pick_rpq_idx,

    // Write-back buffer and replay queue answers
    input logic        wbb_lk_hit,
    input logic [ 3:0] wbb_lk_idx,
    input logic        wbb_lk_full,
    input logic        wbb_free_valid,
    input logic [ 3:0] wbb_free_idx,
    input logic [15:0] wbb_alloc_ok,
    input logic        wbb_maint_ok,
    input logic [ 7:0] rpq_lk_match,
    input logic        rpq_free_valid,
    input logic [ 2:0] rpq_free_idx,
    input logic        rpq_limit_room,
    input logic        rpq_mshr_block,
    input logic        rpq_wbb_block,
    input logic [15:0] rpq_cls_room,

    // Learned values
    input logic [    15:0] lrn_psel_msb,
    input logic [    15:0] lrn_brrip_hit,
    input logic [    15:0] lrn_pdp_age,
    input logic [16*7-1:0] lrn_pd,

    // Memory, copies and responses
    input logic        fill_req_ready,
    input logic        fill_valid,
    input logic [ 4:0] fill_idx,
    input logic        fill_beat,
    input logic [ 1:0] fill_resp,
    input logic        wbcp_req_ready,
    input logic        wbcp_valid,
    input logic [ 4:0] wbcp_mshr,
    input logic        copy_done_valid,
    input logic [ 4:0] copy_done_idx,
    input logic        victim_uncorr_evt,
    input logic [38:0] victim_uncorr_laddr,
    input logic        wb_err_evt,
    input logic [38:0] wb_err_laddr,
    input logic [ 2:0] poison_idx,
    input logic        poison_clear,

    // Left free for the tag pipeline: the quota answer and the fill status
    input logic [15:0] free_alloc_ok,
    input logic [ 1:0] free_inst_resp,
    input logic        free_inst_dirty
);

  // A 3-bit tag. The logic is the same at every SET_W.
  localparam int SET_W = 36;
  localparam int TAG_W = 39 - SET_W;
  localparam int ENTRY_W = TAG_W + 2;
  localparam int ROW_W = 16 * ENTRY_W;
  // Allocations are held to the first four MSHRs, as by a quota of four
  localparam int MSHRS = 4;
  // Lines {tag, set} with tag 0 to TAGS - 1 and set 0 or 1
`ifdef LINES_TAGS
  localparam int TAGS = `LINES_TAGS;
`else
  localparam int TAGS = 3;
`endif

  localparam logic [2:0] OP_READ = 3'd0;
  localparam logic [2:0] OP_WRITE = 3'd1;
  localparam logic [2:0] OP_INSTALL = 3'd2;
  localparam logic [2:0] OP_MAINT = 3'd3;

  // Issue register
  logic        iss_valid;
  logic [ 2:0] iss_op;
  logic [ 3:0] iss_cls;
  logic [38:0] iss_laddr;
  logic [ 5:0] iss_idx;
  logic        iss_full;
  logic        iss_replay;
  logic [ 2:0] iss_rpq_idx;

  // Between the units
  logic        wdb_rd_en;
  logic [ 4:0] wdb_rd_idx;
  logic [ 4:0] inst_lk_idx;
  logic [38:0] inst_lk_laddr;
  logic [ 3:0] inst_lk_way;
  logic        inst_lk_bypass;
  logic [38:0] s2_lk_laddr;
  logic        mshr_lk_hit;
  logic [ 4:0] mshr_lk_idx;
  logic        mshr_lk_bypass;
  logic [15:0] mshr_lk_pend;
  logic        mshr_free_valid;
  logic [ 4:0] mshr_free_idx;
  logic [15:0] mshr_alloc_ok;
  logic        s2_tag_hit;
  logic [ 1:0] s3_inst_resp;
  logic        s3_inst_bypass;
  logic        s3_inst_dirty;
  logic [511:0] s3_inst_data;
  logic        s2_lk_replay;
  logic [ 2:0] s2_lk_rpq_idx;
  logic        s3_valid;
  logic [ 2:0] s3_op;
  logic [ 3:0] s3_cls;
  logic [38:0] s3_laddr;
  logic [ 5:0] s3_idx;
  logic        s3_full;
  logic [ 2:0] s3_kind;
  logic [ 3:0] s3_way;
  logic [ 4:0] s3_mshr;
  logic        s3_evict;
  logic        s3_evict_dirty;
  logic [38:0] s3_evict_laddr;
  logic [ 3:0] s3_wbb_idx;
  logic        s3_draw;
  logic        s3_park;
  logic [ 2:0] s3_park_reason;
  logic        s3_park_mshr;
  logic        s3_park_wbb;
  logic [ 4:0] s3_park_arg;
  logic [ 7:0] s3_park_line;
  logic        s3_replay;
  logic [ 2:0] s3_rpq_idx;
  logic        s3_copy;
  logic [ 3:0] s3_copy_idx;
  logic        pipe_idle;
  logic [15:0] inst_req;
  logic [79:0] inst_req_idx;
  logic        inst_grant_valid;
  logic [ 4:0] inst_grant_idx;
  logic        fill_req_valid;
  logic [ 4:0] fill_req_idx;
  logic [38:0] fill_req_laddr;
  logic        wbcp_req_valid;
  logic [ 4:0] wbcp_req_mshr;
  logic [ 3:0] wbcp_req_wbb;
  logic [31:0] mshr_done;
  logic [63:0] mshr_status;
  logic [511:0] copy_rd_data;
  logic        fill_err_evt;
  logic [38:0] fill_err_laddr;
  logic        mshr_freed;
  logic        mshr_idle;
  logic        poison_valid;
  logic [38:0] poison_laddr;
  logic [ 1:0] poison_lost;

  // Line data is left out of the proof
  logic [511:0] wdb_rd_data;
  logic [ 63:0] wdb_rd_strb;
  logic [255:0] fill_data;
  logic [511:0] wbcp_data;
  logic [  4:0] copy_rd_idx;

  assign wdb_rd_data = '0;
  assign wdb_rd_strb = '0;
  assign fill_data = '0;
  assign wbcp_data = '0;
  assign copy_rd_idx = '0;

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // The rows start cleared, as the init sweep leaves them, so the pipeline
  // registers before reset must not write one
  always_comb if (!rst_n) assume (!u_tag.tag_wr_en);

  function automatic logic line_ok(input logic [38:0] laddr);
    return laddr[38:SET_W] < TAGS && laddr[SET_W-1:1] == '0;
  endfunction

  // Arbiter. An install is granted when it is issued, and only when the MSHR
  // file offers it.
  assign inst_grant_valid = pick_valid && pick_op == OP_INSTALL;
  assign inst_grant_idx = pick_idx[4:0];

  always_comb begin
    assume (pick_op == OP_READ || pick_op == OP_WRITE || pick_op == OP_INSTALL ||
            pick_op == OP_MAINT);
    if (pick_valid && pick_op != OP_INSTALL) assume (line_ok(pick_laddr));
    if (mshr_free_idx >= MSHRS) assume (free_alloc_ok == '0);
    // Way masks within ways 0 to 3 keep the victim choice small
`ifdef LINES_FOUR_WAYS
    for (int c = 0; c < 16; c++) assume (cfg_way_mask[c*16+4+:12] == '0);
`endif
    if (inst_grant_valid) begin
      assume (inst_req[pick_cls] && inst_req_idx[pick_cls*5+:5] == pick_idx[4:0]);
    end
  end

  // The choice is issued at once. The front end registers it, which only
  // shifts the trace by a cycle.
  assign iss_valid = pick_valid;
  assign iss_op = pick_op;
  assign iss_cls = pick_cls;
  assign iss_laddr = (pick_op == OP_INSTALL) ? '0 : pick_laddr;
  assign iss_idx = pick_idx;
  assign iss_full = pick_full && pick_op == OP_WRITE;
  assign iss_replay = pick_replay && (pick_op == OP_READ || pick_op == OP_WRITE);
  assign iss_rpq_idx = pick_rpq_idx;

  atc_tagpipe #(
      .SET_W(SET_W)
  ) u_tag (
      .*,
      .mshr_alloc_ok(free_alloc_ok),
      .s3_inst_resp (free_inst_resp),
      .s3_inst_dirty(free_inst_dirty)
  );

  atc_mshr #(
      .SET_W(SET_W)
  ) u_mshr (
      .*
  );

  atc_lines_prop #(
      .SET_W(SET_W),
      .MSHRS(MSHRS)
  ) u_prop (
      .clk         (clk),
      .rst_n       (rst_n),
      .s2_valid    (u_tag.s2_valid_reg),
      .s2_op       (u_tag.s2_op_reg),
      .s2_row      (u_tag.s2_row),
      .s3_valid    (s3_valid),
      .s3_op       (s3_op),
      .s3_laddr    (s3_laddr),
      .s3_idx      (s3_idx),
      .s3_kind     (s3_kind),
      .s3_way      (s3_way),
      .elig_ways   (u_tag.elig_ways),
      .victim      (u_tag.victim),
      .victim_found(u_tag.victim_found),
      .row_c       (u_tag.row_c),
      .tag_wr_en   (u_tag.tag_wr_en),
      .row_new     (u_tag.row_new),
      .entry_cam   (u_mshr.entry_cam),
      .entry_bypass(u_mshr.entry_bypass),
      .entry_laddr (u_mshr.entry_laddr),
      .entry_way   (u_mshr.entry_way)
  );

  // Contents of the two tag rows
  logic [ROW_W-1:0] tag_row0;
  logic [ROW_W-1:0] tag_row1;

  assign tag_row0 = u_tag.u_tag_ram.row0;
  assign tag_row1 = u_tag.u_tag_ram.row1;

  // Checked in reset too, because the rows keep their contents through it
  always_ff @(posedge clk) begin
    lf_row0_unique : assert (u_prop.tags_unique(tag_row0));
    lf_row1_unique : assert (u_prop.tags_unique(tag_row1));
  end
  `ATC_ASSERT(lf_row0_way_or_mshr, !u_prop.row_meets_cam(tag_row0, SET_W'(0), 1'b0, 5'd0))
  `ATC_ASSERT(lf_row1_way_or_mshr, !u_prop.row_meets_cam(tag_row1, SET_W'(1), 1'b0, 5'd0))

  logic        s2_valid;
  logic        s3_live;
  logic [38:0] s2_laddr;

  assign s2_valid = u_tag.s2_valid_reg;
  assign s2_laddr = u_tag.s2_laddr_reg;
  assign s3_live = u_tag.s3_valid_reg;

  // Reachability: two lookups of one line meet in S2 and S3, a lookup right
  // behind the install of its set hits the installed way, a miss merges into
  // the MSHR that the lookup ahead allocated, and a set allocates while
  // another of its ways is reserved
  logic lookup_s2;
  logic lookup_s3;

  assign lookup_s2 = s2_valid && (u_tag.s2_op_reg == OP_READ || u_tag.s2_op_reg == OP_WRITE);
  assign lookup_s3 = s3_live && (s3_op == OP_READ || s3_op == OP_WRITE);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      lc_meet : cover (lookup_s2 && lookup_s3 && s2_laddr == s3_laddr);
      lc_install_then_hit : cover (lookup_s3 && u_tag.prev_inst_reg && u_tag.s3_ahead_line_reg &&
                                   u_tag.do_hit);
      lc_merge_behind_alloc : cover (lookup_s3 && u_tag.prev_alloc_reg &&
                                     u_tag.s3_ahead_line_reg && u_tag.do_merge);
      lc_alloc_beside_pending : cover (u_tag.do_alloc && u_tag.pend_c != '0);
    end
  end

endmodule
