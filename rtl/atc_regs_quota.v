// One array of per-class reserve and maximum pairs (MSHR_QUOTA, RD_QUOTA or
// WR_QUOTA). The register file decodes the page and hands us the class and
// the write data in the setup phase. We check a write against the rules and
// apply it when the register file commits it.

module atc_regs_quota #(
    parameter FIELD_W = 6,
    parameter MAX_LIMIT = 63,
    parameter SUM_LIMIT = 31,
    parameter RESERVE_RESET = 1,
    parameter MAX_RESET = 16
) (
    input wire clk,
    input wire rst_n,

    // APB side
    input  wire [ 3:0] quota_cls,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits outside the two fields are ignored
    input  wire [31:0] quota_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        quota_write,
    output wire        quota_refused,
    output wire [31:0] quota_rdata,

    // Configuration
    output wire [16*FIELD_W-1:0] cfg_reserve,
    output wire [16*FIELD_W-1:0] cfg_max
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REG_W = APB_DATA_W;
  localparam MAX_LSB = 8;
  localparam SUM_W = FIELD_W + CLS_W;
  localparam [SUM_W-1:0] SUM_RESET = CLASSES * RESERVE_RESET;
  localparam [SUM_W-1:0] SUM_MAX = SUM_LIMIT[SUM_W-1:0];
  localparam [SUM_W-1:0] MAX_MAX = MAX_LIMIT;
  localparam [FIELD_W-1:0] RESERVE_INIT = RESERVE_RESET;
  localparam [FIELD_W-1:0] MAX_INIT = MAX_RESET;

  reg  [CLASSES*FIELD_W-1:0] reserve_reg;
  reg  [CLASSES*FIELD_W-1:0] reserve_next;
  reg  [CLASSES*FIELD_W-1:0] max_reg;
  reg  [CLASSES*FIELD_W-1:0] max_next;
  reg  [          SUM_W-1:0] reserve_sum_reg;
  reg  [          SUM_W-1:0] reserve_sum_next;
  wire [        FIELD_W-1:0] new_reserve;
  wire [        FIELD_W-1:0] new_max;
  wire [        FIELD_W-1:0] old_reserve;
  wire [          SUM_W-1:0] reserve_sum_new;
  reg  [          REG_W-1:0] read_data;

  assign new_reserve = quota_wdata[FIELD_W-1:0];
  assign new_max = quota_wdata[MAX_LSB+:FIELD_W];
  assign old_reserve = reserve_reg[quota_cls*FIELD_W+:FIELD_W];

  // The sum of all reserves is kept in a register and moved by each write,
  // to keep a sixteen-input adder off the setup-phase path.
  assign reserve_sum_new = reserve_sum_reg - {{CLS_W{1'b0}}, old_reserve} +
      {{CLS_W{1'b0}}, new_reserve};

  assign quota_refused = (new_max == {FIELD_W{1'b0}}) | ({{CLS_W{1'b0}}, new_max} > MAX_MAX) |
      (new_reserve > new_max) | (reserve_sum_new > SUM_MAX);

  always @* begin
    reserve_next = reserve_reg;
    max_next = max_reg;
    reserve_sum_next = reserve_sum_reg;
    if (quota_write) begin
      reserve_next[quota_cls*FIELD_W+:FIELD_W] = new_reserve;
      max_next[quota_cls*FIELD_W+:FIELD_W] = new_max;
      reserve_sum_next = reserve_sum_new;
    end
  end

  always @* begin
    read_data = {REG_W{1'b0}};
    read_data[FIELD_W-1:0] = old_reserve;
    read_data[MAX_LSB+:FIELD_W] = max_reg[quota_cls*FIELD_W+:FIELD_W];
  end

  assign quota_rdata = read_data;
  assign cfg_reserve = reserve_reg;
  assign cfg_max = max_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_reg <= {CLASSES{RESERVE_INIT}};
      max_reg <= {CLASSES{MAX_INIT}};
      reserve_sum_reg <= SUM_RESET;
    end else begin
      reserve_reg <= reserve_next;
      max_reg <= max_next;
      reserve_sum_reg <= reserve_sum_next;
    end
  end

endmodule
