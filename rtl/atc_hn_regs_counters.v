// Event counters of the home node registers: REQ[0..7] (requests by opcode),
// FILTER_HIT, FILTER_MISS, SNOOP, BACK_INV and DIRTY_RSP, at 0x080 + 4k in
// that order. Each counts one event a cycle and saturates. The register file
// reads one counter by its index and clears it on any write, and an event in
// the cycle of the clearing write counts after the clear.

module atc_hn_regs_counters (
    input wire clk,
    input wire rst_n,

    // Events
    input wire       ev_req_valid,
    input wire [2:0] ev_req_op,
    input wire       ev_hit,
    input wire       ev_miss,
    input wire       ev_snoop,
    input wire       ev_backinv,
    input wire       ev_dirty_rsp,

    // APB side
    input  wire [ 3:0] count_idx,
    input  wire        count_clear,
    output wire        count_known,
    output wire [31:0] count_rdata
);

  `include "atc_hn_defs.vh"

  localparam CNT_W = 32;
  localparam REQ_COUNTERS = 8;
  localparam COUNTERS = REQ_COUNTERS + 5;
  localparam IDX_W = 4;
  localparam [IDX_W-1:0] IDX_HIT = 4'd8;
  localparam [IDX_W-1:0] IDX_MISS = 4'd9;
  localparam [IDX_W-1:0] IDX_SNOOP = 4'd10;
  localparam [IDX_W-1:0] IDX_BACK_INV = 4'd11;
  localparam [IDX_W-1:0] IDX_DIRTY_RSP = 4'd12;

  reg [COUNTERS*CNT_W-1:0] count_reg;
  reg [COUNTERS*CNT_W-1:0] count_next;
  reg [      COUNTERS-1:0] count_en;
  reg [         CNT_W-1:0] read_data;

  always @* begin : events
    integer k;
    for (k = 0; k < REQ_COUNTERS; k = k + 1) begin
      count_en[k] = ev_req_valid && (ev_req_op == k[HN_REQ_OP_W-1:0]);
    end
    count_en[IDX_HIT] = ev_hit;
    count_en[IDX_MISS] = ev_miss;
    count_en[IDX_SNOOP] = ev_snoop;
    count_en[IDX_BACK_INV] = ev_backinv;
    count_en[IDX_DIRTY_RSP] = ev_dirty_rsp;
  end

  // Saturating counts. A clear zeroes the base, and the event adds to it.
  always @* begin : counts
    integer k;
    reg [CNT_W-1:0] base;
    for (k = 0; k < COUNTERS; k = k + 1) begin
      base = count_reg[k*CNT_W+:CNT_W];
      if (count_clear && (count_idx == k[IDX_W-1:0])) begin
        base = {CNT_W{1'b0}};
      end
      count_next[k*CNT_W+:CNT_W] = base;
      if (count_en[k] && (base != {CNT_W{1'b1}})) begin
        count_next[k*CNT_W+:CNT_W] = base + 1'b1;
      end
    end
  end

  // Read mux, zero past the last counter
  always @* begin : read_mux
    integer k;
    read_data = {CNT_W{1'b0}};
    for (k = 0; k < COUNTERS; k = k + 1) begin
      if (count_idx == k[IDX_W-1:0]) begin
        read_data = count_reg[k*CNT_W+:CNT_W];
      end
    end
  end

  assign count_known = count_idx <= IDX_DIRTY_RSP;
  assign count_rdata = read_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {(COUNTERS * CNT_W) {1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

endmodule
