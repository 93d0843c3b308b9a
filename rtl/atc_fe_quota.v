// Per-class quotas of one tracker file. A class may take an entry while it
// holds fewer than its maximum and either fewer than its reserve or the free
// entries exceed the unused reserves of all classes together. As in the MSHR
// file, the answer is registered one cycle ahead: this cycle's allocation and
// release only select among comparisons made on the count flops. The unused
// reserve sum is kept in a flop of its own, so no adder sits on that path.

module atc_fe_quota #(
    parameter ENTRIES = 64,
    parameter ENTRY_W = 6,
    parameter QUOTA_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire [16*QUOTA_W-1:0] cfg_reserve,
    input wire [16*QUOTA_W-1:0] cfg_max,

    // Entry taken and entry freed
    input wire               alloc_valid,
    input wire [        3:0] alloc_cls,
    input wire [ENTRY_W-1:0] alloc_idx,
    input wire               release_valid,
    input wire [ENTRY_W-1:0] release_idx,

    output wire [15:0] may_take,
    output reg  [15:0] may_take_next
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = QUOTA_W;
  localparam NEED_W = QUOTA_W + CLS_W;
  // Bit k of a comparison holds for the count moved by k - 1
  localparam OFFSETS = 3;

  reg [        CLS_W-1:0] entry_cls_reg[0:ENTRIES-1];
  reg [CLASSES*CNT_W-1:0] held_reg;
  reg [CLASSES*CNT_W-1:0] held_next;
  reg [        CNT_W-1:0] free_reg;
  reg [        CNT_W-1:0] free_next;
  reg [       NEED_W-1:0] need_reg;
  reg [       NEED_W-1:0] need_next;
  reg [      CLASSES-1:0] may_take_reg;
  reg [      CLASSES-1:0] release_dec;

  always @(posedge clk) begin
    if (alloc_valid) begin
      entry_cls_reg[alloc_idx] <= alloc_cls;
    end
  end

  // Class of the released entry
  // The release index comes late from the responses unit, so we decode each
  // entry's class from its flops and select the one-hot class with the index,
  // rather than muxing out the class and decoding it afterwards.
  always @* begin : release_class
    integer c;
    integer i;
    for (c = 0; c < CLASSES; c = c + 1) begin
      release_dec[c] = 1'b0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if ((release_idx == i[ENTRY_W-1:0]) && (entry_cls_reg[i] == c[CLS_W-1:0])) begin
          release_dec[c] = release_valid;
        end
      end
    end
  end

  // Terms from the flops
  // The pool margin is taken against the registered reserve sum. Bit k of
  // the margin holds for k - 1 pool entries taken, the reverse of the other
  // terms, whose bit k holds for the count moved by k - 1.
  wire [         NEED_W-1:0] need_sum;
  wire [        OFFSETS-1:0] margin_above;
  wire [CLASSES*OFFSETS-1:0] under_reserve;
  wire [CLASSES*OFFSETS-1:0] under_max;
  reg  [        OFFSETS-1:0] free_above;

  atc_quota_terms #(
      .QUOTA_W(QUOTA_W),
      .OFFSETS(OFFSETS),
      .BIAS   (1)
  ) u_quota_terms (
      .count        (held_reg),
      .cfg_reserve  (cfg_reserve),
      .cfg_max      (cfg_max),
      .free         (free_reg),
      .need_sum     (need_sum),
      .need         (need_reg),
      .margin_above (margin_above),
      .under_reserve(under_reserve),
      .under_max    (under_max)
  );

  always @* begin : free_terms
    integer k;
    for (k = 0; k < OFFSETS; k = k + 1) begin
      free_above[k] = {1'b0, free_reg} + k[CNT_W:0] > {{CNT_W{1'b0}}, 1'b1};
    end
  end

  // Events of this cycle
  // An allocation at or above its class's reserve takes a pool entry, and a
  // release that leaves its class at or above the reserve gives one back. The
  // two cancel when they are of the same class.
  reg [CLASSES-1:0] alloc_dec;
  reg               same_class;
  reg               alloc_below;
  reg               release_below;
  reg               pool_up;
  reg               pool_down;

  // Term of the count moved by up - down. The three terms are picked by
  // case, because a 2-bit offset into them could read past the end.
  function offset_term;
    input [OFFSETS-1:0] terms;
    input up;
    input down;
    begin
      case ({up, down})
        2'b10:   offset_term = terms[2];
        2'b01:   offset_term = terms[0];
        default: offset_term = terms[1];
      endcase
    end
  endfunction

  always @* begin : quota_select
    integer c;
    reg [OFFSETS-1:0] class_reserve;
    reg [OFFSETS-1:0] class_max;
    reg pool_ok;
    reg free_ok;
    same_class = 1'b0;
    alloc_below = 1'b0;
    release_below = 1'b0;
    for (c = 0; c < CLASSES; c = c + 1) begin
      alloc_dec[c] = alloc_valid && (alloc_cls == c[CLS_W-1:0]);
      same_class = same_class || (alloc_dec[c] && release_dec[c]);
      alloc_below = alloc_below || (alloc_dec[c] && under_reserve[c*OFFSETS+1]);
      release_below = release_below || (release_dec[c] && under_reserve[c*OFFSETS+0]);
    end

    pool_up = !same_class && release_valid && !release_below;
    pool_down = !same_class && alloc_valid && !alloc_below;
    pool_ok = offset_term(margin_above, pool_down, pool_up);
    free_ok = offset_term(free_above, release_valid, alloc_valid);

    for (c = 0; c < CLASSES; c = c + 1) begin
      class_reserve = under_reserve[c*OFFSETS+:OFFSETS];
      class_max = under_max[c*OFFSETS+:OFFSETS];
      may_take_next[c] = offset_term(class_max, alloc_dec[c], release_dec[c]) &&
          (offset_term(class_reserve, alloc_dec[c], release_dec[c]) || pool_ok) && free_ok;
    end
  end

  // Counts and the reserve sum
  always @* begin : count_update
    integer c;
    reg [CNT_W-1:0] count;
    for (c = 0; c < CLASSES; c = c + 1) begin
      count = held_reg[c*CNT_W+:CNT_W];
      held_next[c*CNT_W+:CNT_W] = count + {{(CNT_W - 1) {1'b0}}, alloc_dec[c]} -
          {{(CNT_W - 1) {1'b0}}, release_dec[c]};
    end
    free_next = free_reg + {{(CNT_W - 1) {1'b0}}, release_valid} -
        {{(CNT_W - 1) {1'b0}}, alloc_valid};
    need_next = need_sum;
    if (!same_class) begin
      need_next = need_sum + {{(NEED_W - 1) {1'b0}}, release_valid && release_below} -
          {{(NEED_W - 1) {1'b0}}, alloc_valid && alloc_below};
    end
  end

  // The sum is one cycle behind a reserve written by software, so the pool
  // part of a new quota takes effect a cycle after the class part.
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg     <= {(CLASSES * CNT_W) {1'b0}};
      free_reg     <= ENTRIES[CNT_W-1:0];
      need_reg     <= {NEED_W{1'b0}};
      may_take_reg <= {CLASSES{1'b1}};
    end else begin
      held_reg     <= held_next;
      free_reg     <= free_next;
      need_reg     <= need_next;
      may_take_reg <= may_take_next;
    end
  end

  assign may_take = may_take_reg;

endmodule
