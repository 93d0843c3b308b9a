// Line placement rules across the tag pipeline and the MSHR file

`include "atc_fv_defs.svh"

module atc_lines_prop #(
    parameter int SET_W = 10,
    // Entries that can hold a line (fewer in the proof)
    parameter int MSHRS = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s2_valid,
    input logic [              2:0] s2_op,
    input logic [16*(41-SET_W)-1:0] s2_row,
    input logic                     s3_valid,
    input logic [              2:0] s3_op,
    input logic [             38:0] s3_laddr,
    input logic [              5:0] s3_idx,
    input logic [              2:0] s3_kind,
    input logic [              3:0] s3_way,
    input logic [             15:0] elig_ways,
    input logic [             15:0] victim,
    input logic                     victim_found,
    input logic [16*(41-SET_W)-1:0] row_c,
    input logic                     tag_wr_en,
    input logic [16*(41-SET_W)-1:0] row_new,
    input logic [             31:0] entry_cam,
    input logic [             31:0] entry_bypass,
    input logic [           1247:0] entry_laddr,
    input logic [            127:0] entry_way
);

  localparam int WAYS = 16;
  localparam int LADDR_W = 39;
  localparam int TAG_W = LADDR_W - SET_W;
  localparam int ENTRY_W = TAG_W + 2;
  localparam int VALID_BIT = TAG_W + 1;
  localparam logic [2:0] OP_INSTALL = 3'd2;
  localparam logic [2:0] OP_INIT = 3'd4;
  localparam logic [2:0] KIND_ALLOC = 3'd1;
  localparam logic [2:0] KIND_FULL_WRITE = 3'd3;

  function automatic logic tags_unique(input logic [WAYS*ENTRY_W-1:0] row);
    logic same;
    same = 1'b0;
    for (int i = 0; i < WAYS; i++) begin
      for (int j = i + 1; j < WAYS; j++) begin
        same = same | (row[i*ENTRY_W+VALID_BIT] && row[j*ENTRY_W+VALID_BIT] &&
                       row[i*ENTRY_W+:TAG_W] == row[j*ENTRY_W+:TAG_W]);
      end
    end
    return !same;
  endfunction

  // A valid way of the row holds the line of an MSHR in the CAM. The entry
  // named by skip is left out (the install that writes the row).
  function automatic logic row_meets_cam(input logic [WAYS*ENTRY_W-1:0] row,
                                         input logic [SET_W-1:0] set, input logic skip_en,
                                         input logic [4:0] skip);
    logic meet;
    logic pending;
    meet = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      pending = entry_cam[m] && !(skip_en && skip == m[4:0]) &&
          entry_laddr[m*LADDR_W+:SET_W] == set;
      for (int w = 0; w < WAYS; w++) begin
        meet = meet | (pending && row[w*ENTRY_W+VALID_BIT] &&
                       row[w*ENTRY_W+:TAG_W] == entry_laddr[m*LADDR_W+SET_W+:TAG_W]);
      end
    end
    return meet;
  endfunction

  logic cam_duplicate;
  logic victim_reserved;
  logic victim_kind;
  logic s3_install;

  always_comb begin
    cam_duplicate = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = i + 1; j < MSHRS; j++) begin
        if (entry_cam[i] && entry_cam[j] &&
            entry_laddr[i*LADDR_W+:LADDR_W] == entry_laddr[j*LADDR_W+:LADDR_W]) begin
          cam_duplicate = 1'b1;
        end
      end
    end
  end

  // Reserved ways are taken from the MSHR entries themselves, not from the
  // pending mask that the tag pipeline corrects in S3
  always_comb begin
    victim_reserved = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (entry_cam[m] && !entry_bypass[m] &&
          entry_laddr[m*LADDR_W+:SET_W] == s3_laddr[SET_W-1:0] &&
          entry_way[m*4+:4] == s3_way) begin
        victim_reserved = 1'b1;
      end
    end
  end

  assign victim_kind = s3_valid && (s3_kind == KIND_ALLOC || s3_kind == KIND_FULL_WRITE);
  assign s3_install = s3_valid && s3_op == OP_INSTALL;

  // The replacement engine offers one eligible way, or none and says so.
  // The proof leaves the victim free under this rule.
  `ATC_ASSUME(ln_victim_shape,
              (victim & ~elig_ways) == '0 && (victim & (victim - 1'b1)) == '0 &&
              victim_found == (victim != '0))

  // Rows read before the init sweep hold anything, so init rows are left out
  `ATC_ASSERT(ln_s2_tags_unique, !s2_valid || s2_op == OP_INIT || tags_unique(s2_row))
  `ATC_ASSERT(ln_s3_tags_unique, !s3_valid || s3_op == OP_INIT || tags_unique(row_c))
  `ATC_ASSERT(ln_write_tags_unique, !tag_wr_en || tags_unique(row_new))
  `ATC_ASSERT(ln_mshr_unique, !cam_duplicate)
  `ATC_ASSERT(ln_victim_not_reserved, !victim_kind || !victim_reserved)
  `ATC_ASSERT(ln_s3_way_or_mshr,
              !s3_valid || s3_op == OP_INIT ||
              !row_meets_cam(row_c, s3_laddr[SET_W-1:0], 1'b0, 5'd0))
  `ATC_ASSERT(ln_write_way_or_mshr,
              !tag_wr_en || !row_meets_cam(row_new, s3_laddr[SET_W-1:0], s3_install, s3_idx[4:0]))

endmodule

`ifndef FORMAL
bind atc_slc atc_lines_prop #(
    .SET_W(SET_W)
) u_lines_prop (
    .clk         (clk),
    .rst_n       (rst_n),
    .s2_valid    (u_tag.s2_valid_reg),
    .s2_op       (u_tag.s2_op_reg),
    .s2_row      (u_tag.s2_row),
    .s3_valid    (u_tag.s3_valid),
    .s3_op       (u_tag.s3_op),
    .s3_laddr    (u_tag.s3_laddr),
    .s3_idx      (u_tag.s3_idx),
    .s3_kind     (u_tag.s3_kind),
    .s3_way      (u_tag.s3_way),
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
`endif
