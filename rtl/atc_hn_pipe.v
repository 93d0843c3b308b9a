// Snoop filter pipeline. S1 reads the filter and NRU rows of the set, S2
// corrects the 16 words and compares their tags, and S3 applies the decision
// table, picks a victim, writes both rows and hands the tracker its result.
// The rows S3 writes are registered and replace the RAM rows of a lookup one
// or two behind on the same set, so back-to-back lookups see each other.
// FILTER_INJECT flips data bits of one way in the next row a lookup writes,
// and the forwarded copies carry the same error to the lookups behind.

module atc_hn_pipe #(
    parameter SET_W = 10
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // Issue
    input  wire        iss_valid,
    output wire        iss_ready,
    input  wire [ 5:0] iss_idx,
    input  wire [ 2:0] iss_op,
    input  wire [ 4:0] iss_src,
    input  wire [38:0] iss_laddr,
    input  wire [ 3:0] iss_cls,

    // Busy ways of the set in S2
    output wire [SET_W-1:0] busy_set,
    input  wire [     15:0] busy_ways,

    // BIB match in S2, allocation in S3
    output wire [38:0] bq_laddr,
    input  wire        bq_hit,
    input  wire [ 3:0] bq_idx,
    input  wire        bib_full,
    input  wire [ 3:0] bib_alloc_idx,
    output wire        bib_alloc_valid,
    output wire [38:0] bib_alloc_laddr,
    output wire [ 3:0] bib_alloc_cls,

    // S3 result
    output wire        s3_valid,
    output wire [ 5:0] s3_idx,
    output reg  [ 1:0] s3_out,
    output reg  [ 3:0] s3_bib_idx,
    output reg  [15:0] s3_plan,

    // Snoop request
    output reg        snp_req_valid,
    output reg [ 6:0] snp_req_id,
    output reg [ 1:0] snp_req_op,
    output reg [15:0] snp_req_targets,
    output reg [38:0] snp_req_laddr,
    output reg        snp_req_unique,

    output wire        ecc_corr_valid,
    output wire        err_valid,
    output wire [55:0] err_rec,

    // BIB quota and the reservation of the bounded waits. The free count is
    // not needed under the single reservation, which holds back every other
    // BIB allocation.
    input wire [     15:0] bib_may_take,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [      4:0] bib_free_count,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire             resv_valid,
    input wire [      5:0] resv_idx,
    input wire [SET_W-1:0] resv_set,

    // Error injection into the next row written by a lookup
    input  wire       inj_single,
    input  wire       inj_double,
    input  wire [3:0] inj_way,
    output wire       inj_used,

    // Lookup events for the counters
    output wire ev_hit,
    output wire ev_miss
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_hn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Filter entry in the low bits of its 64-bit word
  localparam SETS = 1 << SET_W;
  localparam TAG_W = HN_LADDR_W - SET_W;
  localparam PRESENCE_LSB = TAG_W;
  localparam UNIQUE_BIT = TAG_W + HN_CNODES;
  localparam VALID_BIT = TAG_W + HN_CNODES + 1;
  localparam ENTRY_W = TAG_W + HN_CNODES + 2;
  localparam PAD_W = HN_WORD_W - ENTRY_W;
  localparam ENTRIES_W = HN_WAYS * ENTRY_W;
  localparam [SET_W-1:0] LAST_SET = SETS - 1;

  // Lowest set bit of a way vector
  function [HN_WAY_W-1:0] lowest_way;
    input [HN_WAYS-1:0] ways;
    integer k;
    begin
      lowest_way = {HN_WAY_W{1'b0}};
      for (k = HN_WAYS - 1; k >= 0; k = k - 1) begin
        if (ways[k]) begin
          lowest_way = k[HN_WAY_W-1:0];
        end
      end
    end
  endfunction

  // Every bit of the entries of the ways set in a vector
  function [ENTRIES_W-1:0] way_mask;
    input [HN_WAYS-1:0] ways;
    integer k;
    begin
      for (k = 0; k < HN_WAYS; k = k + 1) begin
        way_mask[k*ENTRY_W+:ENTRY_W] = {ENTRY_W{ways[k]}};
      end
    end
  endfunction

  // Init sweep
  reg init_done_reg;
  reg init_done_next;
  reg [SET_W-1:0] init_set_reg;
  reg [SET_W-1:0] init_set_next;

  // S1
  reg s1_valid_reg;
  reg s1_valid_next;
  reg [HN_TRK_W-1:0] s1_idx_reg;
  reg [HN_TRK_W-1:0] s1_idx_next;
  reg [HN_REQ_OP_W-1:0] s1_op_reg;
  reg [HN_REQ_OP_W-1:0] s1_op_next;
  reg [HN_NODE_W-1:0] s1_src_reg;
  reg [HN_NODE_W-1:0] s1_src_next;
  reg [HN_LADDR_W-1:0] s1_laddr_reg;
  reg [HN_LADDR_W-1:0] s1_laddr_next;
  reg [HN_CLS_W-1:0] s1_cls_reg;
  reg [HN_CLS_W-1:0] s1_cls_next;

  // S2
  reg s2_valid_reg;
  reg s2_valid_next;
  reg [HN_TRK_W-1:0] s2_idx_reg;
  reg [HN_TRK_W-1:0] s2_idx_next;
  reg [HN_REQ_OP_W-1:0] s2_op_reg;
  reg [HN_REQ_OP_W-1:0] s2_op_next;
  reg [HN_NODE_W-1:0] s2_src_reg;
  reg [HN_NODE_W-1:0] s2_src_next;
  reg [HN_LADDR_W-1:0] s2_laddr_reg;
  reg [HN_LADDR_W-1:0] s2_laddr_next;
  reg [HN_CLS_W-1:0] s2_cls_reg;
  reg [HN_CLS_W-1:0] s2_cls_next;

  // S3
  reg s3_valid_reg;
  reg s3_valid_next;
  reg [HN_TRK_W-1:0] s3_idx_reg;
  reg [HN_TRK_W-1:0] s3_idx_next;
  reg [HN_REQ_OP_W-1:0] s3_op_reg;
  reg [HN_REQ_OP_W-1:0] s3_op_next;
  reg [HN_NODE_W-1:0] s3_src_reg;
  reg [HN_NODE_W-1:0] s3_src_next;
  reg [HN_LADDR_W-1:0] s3_laddr_reg;
  reg [HN_LADDR_W-1:0] s3_laddr_next;
  reg [HN_CLS_W-1:0] s3_cls_reg;
  reg [HN_CLS_W-1:0] s3_cls_next;
  reg [ENTRIES_W-1:0] s3_row_reg;
  reg [ENTRIES_W-1:0] s3_row_next;
  reg [HN_WAYS-1:0] s3_nru_reg;
  reg [HN_WAYS-1:0] s3_nru_next;
  reg [HN_WAYS-1:0] s3_hit_reg;
  reg [HN_WAYS-1:0] s3_hit_next;
  reg [HN_WAYS-1:0] s3_busy_reg;
  reg [HN_WAYS-1:0] s3_busy_next;
  reg s3_bq_hit_reg;
  reg s3_bq_hit_next;
  reg [HN_BIB_W-1:0] s3_bq_idx_reg;
  reg [HN_BIB_W-1:0] s3_bq_idx_next;
  reg s3_corr_reg;
  reg s3_corr_next;
  reg [HN_WAYS-1:0] s3_uncorr_reg;
  reg [HN_WAYS-1:0] s3_uncorr_next;
  reg s3_ahead_set_reg;
  reg s3_ahead_set_next;
  reg s3_ahead_line_reg;
  reg s3_ahead_line_next;

  // Writes of the previous S3, forwarded to S2 and S3
  reg fwd_valid_reg;
  reg fwd_valid_next;
  reg fwd_nru_valid_reg;
  reg fwd_nru_valid_next;
  reg [SET_W-1:0] fwd_set_reg;
  reg [SET_W-1:0] fwd_set_next;
  reg [ENTRIES_W-1:0] fwd_row_reg;
  reg [ENTRIES_W-1:0] fwd_row_next;
  reg [HN_WAYS-1:0] fwd_nru_reg;
  reg [HN_WAYS-1:0] fwd_nru_next;
  reg [HN_WAYS-1:0] fwd_patch_reg;
  reg [HN_WAYS-1:0] fwd_patch_next;
  reg [ENTRY_W-1:0] fwd_entry_reg;
  reg [ENTRY_W-1:0] fwd_entry_next;
  reg fwd_inj_reg;
  reg fwd_inj_next;
  reg fwd_inj_double_reg;
  reg fwd_inj_double_next;
  reg [HN_WAY_W-1:0] fwd_inj_way_reg;
  reg [HN_WAY_W-1:0] fwd_inj_way_next;
  reg prev_busy_valid_reg;
  reg prev_busy_valid_next;
  reg [HN_WAY_W-1:0] prev_busy_way_reg;
  reg [HN_WAY_W-1:0] prev_busy_way_next;
  reg prev_victim_valid_reg;
  reg prev_victim_valid_next;
  reg [HN_LADDR_W-1:0] prev_victim_laddr_reg;
  reg [HN_LADDR_W-1:0] prev_victim_laddr_next;
  reg [HN_BIB_W-1:0] prev_victim_idx_reg;
  reg [HN_BIB_W-1:0] prev_victim_idx_next;

  // RAM ports
  wire [HN_ROW_W-1:0] filt_rd_data;
  wire [HN_WAYS-1:0] nru_rd_data;
  reg filt_wr_en;
  reg [SET_W-1:0] filt_wr_addr;
  reg [HN_ROW_W-1:0] filt_wr_data;
  reg nru_wr_en;
  reg [HN_WAYS-1:0] nru_wr_data;
  wire [HN_ROW_W-1:0] row_code;

  // S2 decode and compare
  wire [HN_WORD_W-1:0] dec_data[0:HN_WAYS-1];
  wire [HN_WAYS-1:0] dec_corr;
  wire [HN_WAYS-1:0] dec_uncorr;
  wire [SET_W-1:0] s2_set;
  wire [TAG_W-1:0] s2_tag;
  wire s2_fwd;
  wire s2_fwd_nru;
  reg [ENTRIES_W-1:0] ram_row;
  reg [HN_WAYS-1:0] fwd_bad;
  reg [ENTRIES_W-1:0] s2_row;
  reg [HN_WAYS-1:0] s2_hit;

  // S3 corrected state
  wire [SET_W-1:0] s3_set;
  wire [TAG_W-1:0] s3_tag;
  reg same_row;
  reg [ENTRIES_W-1:0] row_c;
  reg [HN_WAYS-1:0] nru_c;
  reg [HN_WAYS-1:0] hit_c;
  reg [HN_WAYS-1:0] busy_c;
  reg corr_c;
  reg [HN_WAYS-1:0] uncorr_c;
  reg [HN_WAYS-1:0] valid_c;
  reg [HN_WAYS-1:0] nru_clear;
  reg [HN_WAYS-1:0] free_ways;
  reg hit_any;
  reg [HN_WAY_W-1:0] hit_way;
  reg [ENTRY_W-1:0] hit_entry;

  // S3 decision
  wire dec_snoop;
  wire [HN_SNP_OP_W-1:0] dec_snp_op;
  wire [HN_CNODES-1:0] dec_snp_targets;
  wire dec_snp_unique;
  wire [HN_RD_W-1:0] dec_rd;
  wire [HN_WR_W-1:0] dec_wr;
  wire dec_cmp_op;
  wire [HN_GRANT_W-1:0] dec_grant;
  wire dec_m_if_dirty;
  wire dec_cmp_after_b;
  wire dec_ack;
  wire dec_alloc;
  wire dec_keep;
  wire dec_new_unique;
  wire [HN_CNODES-1:0] dec_new_presence;
  wire dec_nru_touch;

  reg [HN_WAY_W-1:0] victim;
  reg victim_found;
  reg [ENTRY_W-1:0] victim_entry;
  reg evict;
  reg [HN_LADDR_W-1:0] victim_laddr;
  reg prev_victim_match;
  reg bib_take;
  reg resv_other;
  reg bib_line;
  reg active;
  reg touch;
  reg [HN_WAY_W-1:0] way;
  reg [ENTRY_W-1:0] way_entry;
  reg [ENTRY_W-1:0] new_entry;
  reg [ENTRIES_W-1:0] row_new;
  reg [HN_WAYS-1:0] nru_new;
  reg row_wr;
  reg inj_apply;
  reg [HN_ROW_W-1:0] inj_flip;
  reg [HN_WAY_W-1:0] err_way;
  integer w;

  assign init_done = init_done_reg;
  assign iss_ready = init_done_reg;

  // S1
  always @* begin
    s1_valid_next = iss_valid && init_done_reg;
    s1_idx_next = iss_idx;
    s1_op_next = iss_op;
    s1_src_next = iss_src;
    s1_laddr_next = iss_laddr;
    s1_cls_next = iss_cls;
  end

  atc_ram_1r1w #(
      .DEPTH (SETS),
      .WIDTH (HN_ROW_W),
      .ADDR_W(SET_W)
  ) u_filter_ram (
      .clk    (clk),
      .rd_en  (s1_valid_reg),
      .rd_addr(s1_laddr_reg[SET_W-1:0]),
      .rd_data(filt_rd_data),
      .wr_en  (filt_wr_en),
      .wr_addr(filt_wr_addr),
      .wr_data(filt_wr_data)
  );

  atc_ram_1r1w #(
      .DEPTH (SETS),
      .WIDTH (HN_WAYS),
      .ADDR_W(SET_W)
  ) u_nru_ram (
      .clk    (clk),
      .rd_en  (s1_valid_reg),
      .rd_addr(s1_laddr_reg[SET_W-1:0]),
      .rd_data(nru_rd_data),
      .wr_en  (nru_wr_en),
      .wr_addr(filt_wr_addr),
      .wr_data(nru_wr_data)
  );

  always @* begin
    s2_valid_next = s1_valid_reg;
    s2_idx_next = s1_idx_reg;
    s2_op_next = s1_op_reg;
    s2_src_next = s1_src_reg;
    s2_laddr_next = s1_laddr_reg;
    s2_cls_next = s1_cls_reg;
  end

  // S2 correction
  genvar g;
  generate
    for (g = 0; g < HN_WAYS; g = g + 1) begin : g_way
      atc_secded_dec u_dec (
          .code         (filt_rd_data[g*HN_CODE_W+:HN_CODE_W]),
          .data         (dec_data[g]),
          .corrected    (dec_corr[g]),
          .uncorrectable(dec_uncorr[g])
      );

      atc_secded_enc u_enc (
          .data({{PAD_W{1'b0}}, row_new[g*ENTRY_W+:ENTRY_W]}),
          .code(row_code[g*HN_CODE_W+:HN_CODE_W])
      );
    end
  endgenerate

  assign s2_set = s2_laddr_reg[SET_W-1:0];
  assign s2_tag = s2_laddr_reg[HN_LADDR_W-1:SET_W];
  assign busy_set = s2_set;
  assign bq_laddr = s2_laddr_reg;

  // A row written by S3 in the last cycle is newer than the RAM's, and it is
  // clean, so its errors were already counted, unless the write injected
  // one: then the forwarded row has the error that the RAM holds.
  assign s2_fwd = fwd_valid_reg && fwd_set_reg == s2_set;
  assign s2_fwd_nru = fwd_nru_valid_reg && fwd_set_reg == s2_set;

  // An uncorrectable word reads as an invalid way
  always @* begin
    for (w = 0; w < HN_WAYS; w = w + 1) begin
      ram_row[w*ENTRY_W+:ENTRY_W] = dec_uncorr[w] ? {ENTRY_W{1'b0}} : dec_data[w][ENTRY_W-1:0];
      fwd_bad[w] = fwd_inj_reg && fwd_inj_double_reg && fwd_inj_way_reg == w[HN_WAY_W-1:0];
    end
    s2_row = s2_fwd ? (fwd_row_reg & ~way_mask(fwd_bad)) : ram_row;
    for (w = 0; w < HN_WAYS; w = w + 1) begin
      s2_hit[w] = s2_row[w*ENTRY_W+VALID_BIT] && s2_row[w*ENTRY_W+:TAG_W] == s2_tag;
    end
  end

  always @* begin
    s3_valid_next = s2_valid_reg;
    s3_idx_next = s2_idx_reg;
    s3_op_next = s2_op_reg;
    s3_src_next = s2_src_reg;
    s3_laddr_next = s2_laddr_reg;
    s3_cls_next = s2_cls_reg;
    s3_row_next = s2_row;
    s3_nru_next = s2_fwd_nru ? fwd_nru_reg : nru_rd_data;
    s3_hit_next = s2_hit;
    s3_busy_next = busy_ways;
    s3_bq_hit_next = s2_valid_reg && bq_hit;
    s3_bq_idx_next = bq_idx;
    s3_corr_next = s2_valid_reg && (s2_fwd ? fwd_inj_reg && !fwd_inj_double_reg : |dec_corr);
    s3_uncorr_next = !s2_valid_reg ? {HN_WAYS{1'b0}} : s2_fwd ? fwd_bad : dec_uncorr;

    // The lookup ahead writes its rows in this cycle
    s3_ahead_set_next = s2_valid_reg && s3_valid_reg && s3_set == s2_set;
    s3_ahead_line_next = s2_valid_reg && s3_valid_reg && s3_laddr_reg == s2_laddr_reg;
  end

  // S3 corrected state
  // The lookup ahead changed at most one way of a shared set and wrote the
  // rest back as we corrected it, so only that way is patched, and its hit
  // comes from the line match made in S2. Patching one way keeps the wide
  // row mux off the S3 path. Its errors are then the ones its write
  // injected, and a way it stored uncorrectable reads as invalid.
  assign s3_set = s3_laddr_reg[SET_W-1:0];
  assign s3_tag = s3_laddr_reg[HN_LADDR_W-1:SET_W];

  always @* begin
    same_row = s3_ahead_set_reg && fwd_valid_reg;
    nru_c = (s3_ahead_set_reg && fwd_nru_valid_reg) ? fwd_nru_reg : s3_nru_reg;
    for (w = 0; w < HN_WAYS; w = w + 1) begin
      if (same_row && fwd_bad[w]) begin
        row_c[w*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
        hit_c[w] = 1'b0;
      end else if (same_row && fwd_patch_reg[w]) begin
        row_c[w*ENTRY_W+:ENTRY_W] = fwd_entry_reg;
        hit_c[w] = s3_ahead_line_reg && fwd_entry_reg[VALID_BIT];
      end else begin
        row_c[w*ENTRY_W+:ENTRY_W] = s3_row_reg[w*ENTRY_W+:ENTRY_W];
        hit_c[w] = s3_hit_reg[w];
      end
    end
    busy_c = s3_busy_reg;
    if (s3_ahead_set_reg && prev_busy_valid_reg) begin
      busy_c[prev_busy_way_reg] = 1'b1;
    end
    corr_c   = same_row ? fwd_inj_reg && !fwd_inj_double_reg : s3_corr_reg;
    uncorr_c = same_row ? fwd_bad : s3_uncorr_reg;

    for (w = 0; w < HN_WAYS; w = w + 1) begin
      valid_c[w] = row_c[w*ENTRY_W+VALID_BIT];
    end
    hit_any   = |hit_c;
    hit_way   = lowest_way(hit_c);
    hit_entry = row_c[hit_way*ENTRY_W+:ENTRY_W];
  end

  atc_hn_decide u_decide (
      .op          (s3_op_reg),
      .src         (s3_src_reg),
      .hit         (hit_any),
      .held_unique (hit_entry[UNIQUE_BIT]),
      .presence    (hit_entry[PRESENCE_LSB+:HN_CNODES]),
      .snoop       (dec_snoop),
      .snp_op      (dec_snp_op),
      .snp_targets (dec_snp_targets),
      .snp_unique  (dec_snp_unique),
      .rd          (dec_rd),
      .wr          (dec_wr),
      .cmp_op      (dec_cmp_op),
      .grant       (dec_grant),
      .m_if_dirty  (dec_m_if_dirty),
      .cmp_after_b (dec_cmp_after_b),
      .ack         (dec_ack),
      .alloc       (dec_alloc),
      .keep        (dec_keep),
      .new_unique  (dec_new_unique),
      .new_presence(dec_new_presence),
      .nru_touch   (dec_nru_touch)
  );

  // Victim and outcome
  // An invalid way is taken even when busy, because no transaction can hold
  // a line in it.
  always @* begin
    nru_clear = valid_c & ~busy_c & ~nru_c;
    free_ways = ~busy_c;
    victim_found = !(&valid_c) || (|free_ways);
    if (!(&valid_c)) begin
      victim = lowest_way(~valid_c);
    end else if (|nru_clear) begin
      victim = lowest_way(nru_clear);
    end else begin
      victim = lowest_way(free_ways);
    end
    victim_entry = row_c[victim*ENTRY_W+:ENTRY_W];
    evict = victim_entry[VALID_BIT] && (|victim_entry[PRESENCE_LSB+:HN_CNODES]);
    victim_laddr = {victim_entry[TAG_W-1:0], s3_set};

    // The victim of the lookup ahead is in the BIB only from this cycle on,
    // after our BIB match in S2
    // A victim needs a BIB entry that the class may take. may_take is
    // registered and counts the allocation of the last cycle, like full.
    bib_take = !bib_full && bib_may_take[s3_cls_reg];

    prev_victim_match = prev_victim_valid_reg && prev_victim_laddr_reg == s3_laddr_reg;
    bib_line = s3_bq_hit_reg || prev_victim_match;
    s3_bib_idx = prev_victim_match ? prev_victim_idx_reg : s3_bq_idx_reg;

    // While another entry holds the reservation, every lookup of its set
    // waits, and so does every lookup that needs a BIB entry. The holder's
    // lookups follow the ordinary rules.
    resv_other = resv_valid && resv_idx != s3_idx_reg;

    if (bib_line) begin
      s3_out = OUT_PARK_BIB;
    end else if ((dec_alloc && !victim_found) || (resv_other && resv_set == s3_set)) begin
      s3_out = OUT_PARK_SET;
    end else if (dec_alloc && evict && (!bib_take || resv_other)) begin
      s3_out = OUT_PARK_FULL;
    end else begin
      s3_out = OUT_ACTIVE;
    end
    active = s3_valid_reg && s3_out == OUT_ACTIVE;
    touch  = active && (dec_alloc || hit_any);
    way    = dec_alloc ? victim : hit_way;
  end

  // Filter and NRU rows
  always @* begin
    new_entry = {ENTRY_W{1'b0}};
    if (dec_keep) begin
      new_entry[VALID_BIT] = 1'b1;
      new_entry[UNIQUE_BIT] = dec_new_unique;
      new_entry[PRESENCE_LSB+:HN_CNODES] = dec_new_presence;
      new_entry[TAG_W-1:0] = s3_tag;
    end
    way_entry = row_c[way*ENTRY_W+:ENTRY_W];
    row_new   = row_c;
    if (touch) begin
      row_new[way*ENTRY_W+:ENTRY_W] = new_entry;
    end

    // Writing back an uncorrectable row also clears its bad ways
    row_wr  = s3_valid_reg && ((touch && new_entry != way_entry) || corr_c || (|uncorr_c));

    // Injection flips data bit 0, or bits 0 and 1, of the way's codeword
    // after encoding: a single error, which corrects, or a double one,
    // which does not. The init sweep writes no lookup row.
    inj_apply = row_wr && init_done_reg && (inj_single || inj_double);
    inj_flip  = {HN_ROW_W{1'b0}};
    inj_flip[inj_way*HN_CODE_W+0] = inj_apply;
    inj_flip[inj_way*HN_CODE_W+1] = inj_apply && inj_double;

    nru_new = nru_c;
    if (touch && dec_nru_touch) begin
      nru_new[way] = 1'b1;
      if (&nru_new) begin
        nru_new = {HN_WAYS{1'b0}};
        nru_new[way] = 1'b1;
      end
    end
  end

  // RAM write ports, apart from the rows because the encoders sit between
  always @* begin
    // Init sweep writes every row invalid, ahead of any lookup
    if (!init_done_reg) begin
      filt_wr_en = 1'b1;
      filt_wr_addr = init_set_reg;
      filt_wr_data = {HN_ROW_W{1'b0}};
      nru_wr_en = 1'b1;
      nru_wr_data = {HN_WAYS{1'b0}};
    end else begin
      filt_wr_en = row_wr;
      filt_wr_addr = s3_set;
      filt_wr_data = row_code ^ inj_flip;
      nru_wr_en = s3_valid_reg && nru_new != nru_c;
      nru_wr_data = nru_new;
    end

    init_set_next  = init_done_reg ? init_set_reg : init_set_reg + 1'b1;
    init_done_next = init_done_reg || init_set_reg == LAST_SET;
  end

  // Result, plan and snoop
  assign s3_valid = s3_valid_reg;
  assign s3_idx = s3_idx_reg;
  assign bib_alloc_valid = active && dec_alloc && evict;
  assign bib_alloc_laddr = victim_laddr;
  assign bib_alloc_cls = s3_cls_reg;

  always @* begin
    s3_plan = {HN_PLAN_W{1'b0}};
    s3_plan[PLAN_SNP] = dec_snoop;
    s3_plan[PLAN_RD+:HN_RD_W] = dec_rd;
    s3_plan[PLAN_WR+:HN_WR_W] = dec_wr;
    s3_plan[PLAN_CMP_OP] = dec_cmp_op;
    s3_plan[PLAN_GRANT+:HN_GRANT_W] = dec_grant;
    s3_plan[PLAN_M_IF_DIRTY] = dec_m_if_dirty;
    s3_plan[PLAN_CMP_AFTER_B] = dec_cmp_after_b;
    s3_plan[PLAN_ACK] = dec_ack;
    s3_plan[PLAN_WAY_VALID] = touch && dec_keep;
    s3_plan[PLAN_WAY+:HN_WAY_W] = way;

    // An allocation is a miss, which never snoops for the requester, so one
    // snoop a cycle is enough
    snp_req_valid = 1'b0;
    snp_req_id = {1'b0, s3_idx_reg};
    snp_req_op = dec_snp_op;
    snp_req_targets = dec_snp_targets;
    snp_req_laddr = s3_laddr_reg;
    snp_req_unique = dec_snp_unique;
    if (bib_alloc_valid) begin
      snp_req_valid = 1'b1;
      snp_req_id = HN_BIB_BASE + {{(HN_SID_W - HN_BIB_W) {1'b0}}, bib_alloc_idx};
      snp_req_op = SNP_INVALIDATE;
      snp_req_targets = victim_entry[PRESENCE_LSB+:HN_CNODES];
      snp_req_laddr = victim_laddr;
      snp_req_unique = victim_entry[UNIQUE_BIT];
    end else if (active && dec_snoop) begin
      snp_req_valid = 1'b1;
    end
  end

  // ECC events
  assign ecc_corr_valid = s3_valid_reg && corr_c;
  assign err_valid = s3_valid_reg && (|uncorr_c);
  always @* begin
    err_way = lowest_way(uncorr_c);
  end
  assign err_rec = {
    ERR_FILTER_UNCORR,
    {HN_NODE_W{1'b0}},
    {{(8 - HN_WAY_W) {1'b0}}, err_way},
    {{TAG_W{1'b0}}, s3_set}
  };

  // Forwarding state for the lookups behind
  always @* begin
    fwd_valid_next = filt_wr_en && init_done_reg;
    fwd_nru_valid_next = nru_wr_en && init_done_reg;
    fwd_set_next = s3_set;
    fwd_row_next = row_new;
    fwd_nru_next = nru_new;
    fwd_patch_next = {HN_WAYS{1'b0}};
    fwd_patch_next[way] = touch;
    fwd_entry_next = new_entry;
    fwd_inj_next = inj_apply;
    fwd_inj_double_next = inj_double;
    fwd_inj_way_next = inj_way;
    prev_busy_valid_next = touch && dec_keep;
    prev_busy_way_next = way;
    prev_victim_valid_next = bib_alloc_valid;
    prev_victim_laddr_next = victim_laddr;
    prev_victim_idx_next = bib_alloc_idx;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      init_set_reg <= {SET_W{1'b0}};
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s3_ahead_set_reg <= 1'b0;
      s3_ahead_line_reg <= 1'b0;
      fwd_valid_reg <= 1'b0;
      fwd_nru_valid_reg <= 1'b0;
      fwd_patch_reg <= {HN_WAYS{1'b0}};
      fwd_inj_reg <= 1'b0;
      prev_busy_valid_reg <= 1'b0;
      prev_victim_valid_reg <= 1'b0;
    end else begin
      init_done_reg <= init_done_next;
      init_set_reg <= init_set_next;
      s1_valid_reg <= s1_valid_next;
      s2_valid_reg <= s2_valid_next;
      s3_valid_reg <= s3_valid_next;
      s3_ahead_set_reg <= s3_ahead_set_next;
      s3_ahead_line_reg <= s3_ahead_line_next;
      fwd_valid_reg <= fwd_valid_next;
      fwd_nru_valid_reg <= fwd_nru_valid_next;
      fwd_patch_reg <= fwd_patch_next;
      fwd_inj_reg <= fwd_inj_next;
      prev_busy_valid_reg <= prev_busy_valid_next;
      prev_victim_valid_reg <= prev_victim_valid_next;
    end
  end

  // Payload registers, only read under their valid bits
  always @(posedge clk) begin
    s1_idx_reg <= s1_idx_next;
    s1_op_reg <= s1_op_next;
    s1_src_reg <= s1_src_next;
    s1_laddr_reg <= s1_laddr_next;
    s1_cls_reg <= s1_cls_next;
    s2_idx_reg <= s2_idx_next;
    s2_op_reg <= s2_op_next;
    s2_src_reg <= s2_src_next;
    s2_laddr_reg <= s2_laddr_next;
    s2_cls_reg <= s2_cls_next;
    s3_idx_reg <= s3_idx_next;
    s3_op_reg <= s3_op_next;
    s3_src_reg <= s3_src_next;
    s3_laddr_reg <= s3_laddr_next;
    s3_cls_reg <= s3_cls_next;
    s3_row_reg <= s3_row_next;
    s3_nru_reg <= s3_nru_next;
    s3_hit_reg <= s3_hit_next;
    s3_busy_reg <= s3_busy_next;
    s3_bq_hit_reg <= s3_bq_hit_next;
    s3_bq_idx_reg <= s3_bq_idx_next;
    s3_corr_reg <= s3_corr_next;
    s3_uncorr_reg <= s3_uncorr_next;
    fwd_set_reg <= fwd_set_next;
    fwd_row_reg <= fwd_row_next;
    fwd_nru_reg <= fwd_nru_next;
    fwd_entry_reg <= fwd_entry_next;
    fwd_inj_double_reg <= fwd_inj_double_next;
    fwd_inj_way_reg <= fwd_inj_way_next;
    prev_busy_way_reg <= prev_busy_way_next;
    prev_victim_laddr_reg <= prev_victim_laddr_next;
    prev_victim_idx_reg <= prev_victim_idx_next;
  end

  // Injection and lookup events. Each lookup that ends active counts once,
  // as a hit when it found its line in a valid way.
  assign inj_used = inj_apply;
  assign ev_hit = active && hit_any;
  assign ev_miss = active && !hit_any;


endmodule
