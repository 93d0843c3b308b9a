// Class quota terms of one pool of entries, shared by the MSHR file and the
// tracker files. From the class counts and the free count it gives, for every
// count moved by k - BIAS, whether the class is under its reserve and under
// its maximum, and whether the free entries beyond the unused reserves still
// exceed k - BIAS. The owner picks among these with its own events of the
// cycle, so that no event passes through the reserve sum.

module atc_quota_terms #(
    parameter QUOTA_W = 6,
    parameter OFFSETS = 4,
    parameter BIAS    = 2
) (
    input wire [16*QUOTA_W-1:0] count,
    input wire [16*QUOTA_W-1:0] cfg_reserve,
    input wire [16*QUOTA_W-1:0] cfg_max,
    input wire [   QUOTA_W-1:0] free,

    // Unused reserves: the sum over the counts, and the sum that the pool
    // margin is taken against (the same sum or a registered copy of it)
    output reg  [QUOTA_W+3:0] need_sum,
    input  wire [QUOTA_W+3:0] need,

    output reg [   OFFSETS-1:0] margin_above,
    output reg [16*OFFSETS-1:0] under_reserve,
    output reg [16*OFFSETS-1:0] under_max
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NEED_W = QUOTA_W + CLS_W;
  localparam MARGIN_W = NEED_W + 1;
  localparam [QUOTA_W:0] COUNT_BIAS = BIAS;
  localparam [MARGIN_W-1:0] MARGIN_BIAS = BIAS;

  // Class terms and the reserve sum
  always @* begin : class_terms
    integer c;
    integer k;
    reg [QUOTA_W:0] class_count;
    reg [QUOTA_W:0] reserve;
    reg [QUOTA_W:0] maximum;
    need_sum = {NEED_W{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      class_count = {1'b0, count[c*QUOTA_W+:QUOTA_W]};
      reserve = {1'b0, cfg_reserve[c*QUOTA_W+:QUOTA_W]};
      maximum = {1'b0, cfg_max[c*QUOTA_W+:QUOTA_W]};
      if (reserve > class_count) begin
        need_sum = need_sum + {{(NEED_W - QUOTA_W - 1) {1'b0}}, reserve - class_count};
      end
      for (k = 0; k < OFFSETS; k = k + 1) begin
        under_reserve[c*OFFSETS+k] = class_count + k[QUOTA_W:0] < reserve + COUNT_BIAS;
        under_max[c*OFFSETS+k] = class_count + k[QUOTA_W:0] < maximum + COUNT_BIAS;
      end
    end
  end

  // Pool margin
  always @* begin : pool_terms
    integer k;
    reg [MARGIN_W-1:0] margin;
    margin = {{(MARGIN_W - QUOTA_W) {1'b0}}, free} - {1'b0, need};
    for (k = 0; k < OFFSETS; k = k + 1) begin
      margin_above[k] = $signed(margin) > $signed(k[MARGIN_W-1:0] - MARGIN_BIAS);
    end
  end

endmodule
