// Per-class lookup counters (HIT, MISS, BYPASS, EVICT). Every completed read
// or write lookup on the S3 bus is registered once and then bumps the
// counters of its class a cycle later. The register file reads one counter
// by its APB index and clears it on any write.

module atc_regs_counters (
    input wire clk,
    input wire rst_n,

    // S3 bus
    input wire       s3_valid,
    input wire [2:0] s3_op,
    input wire [3:0] s3_cls,
    input wire [2:0] s3_kind,
    input wire       s3_evict,

    // APB side
    input  wire [ 5:0] count_idx,
    input  wire        count_clear,
    output wire [31:0] count_rdata
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = 32;
  localparam COUNT_KINDS = 4;
  localparam COUNTERS = CLASSES * COUNT_KINDS;
  localparam KIND_HIT_COUNT = 0;
  localparam KIND_MISS_COUNT = 1;
  localparam KIND_BYPASS_COUNT = 2;
  localparam KIND_EVICT_COUNT = 3;

  reg     [   COUNTERS*CNT_W-1:0] count_reg;
  reg     [   COUNTERS*CNT_W-1:0] count_next;

  // Lookup events from S3, registered
  reg                             ev_lookup_reg;
  reg                             ev_lookup_next;
  reg                             ev_hit_reg;
  reg                             ev_bypass_reg;
  reg                             ev_evict_reg;
  reg     [            CLS_W-1:0] ev_cls_reg;
  reg     [COUNT_KINDS*CNT_W-1:0] count_inc;
  reg     [      COUNT_KINDS-1:0] count_en;

  integer                         c;
  integer                         k;

  always @* begin
    ev_lookup_next = s3_valid && ((s3_op == OP_READ) || (s3_op == OP_WRITE)) &&
        (s3_kind != KIND_RETURN);
  end

  always @* begin
    count_en[KIND_HIT_COUNT] = ev_lookup_reg & ev_hit_reg;
    count_en[KIND_MISS_COUNT] = ev_lookup_reg & ~ev_hit_reg;
    count_en[KIND_BYPASS_COUNT] = ev_lookup_reg & ev_bypass_reg;
    count_en[KIND_EVICT_COUNT] = ev_lookup_reg & ev_evict_reg;
    for (k = 0; k < COUNT_KINDS; k = k + 1) begin
      count_inc[k*CNT_W+:CNT_W] = count_reg[{ev_cls_reg, k[1:0]}*CNT_W+:CNT_W] + 1'b1;
    end
    count_next = count_reg;
    for (c = 0; c < CLASSES; c = c + 1) begin
      for (k = 0; k < COUNT_KINDS; k = k + 1) begin
        if (count_en[k] && (ev_cls_reg == c[CLS_W-1:0])) begin
          count_next[(c*COUNT_KINDS+k)*CNT_W+:CNT_W] = count_inc[k*CNT_W+:CNT_W];
        end
      end
    end
    if (count_clear) begin
      count_next[count_idx*CNT_W+:CNT_W] = {CNT_W{1'b0}};
    end
  end

  assign count_rdata = count_reg[count_idx*CNT_W+:CNT_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {(COUNTERS * CNT_W) {1'b0}};
      ev_lookup_reg <= 1'b0;
    end else begin
      count_reg <= count_next;
      ev_lookup_reg <= ev_lookup_next;
    end
  end

  // Event payloads, qualified by ev_lookup_reg
  always @(posedge clk) begin
    ev_hit_reg <= s3_kind == KIND_HIT;
    ev_bypass_reg <= s3_kind == KIND_BYPASS;
    ev_evict_reg <= s3_evict;
    ev_cls_reg <= s3_cls;
  end

endmodule
