// Data write queue between D4 and the data banks.
// Encoded lines are pushed in S3 order and drained oldest first, one a cycle.
// A lookup by {set, way} returns the newest queued line of that row, so a read
// that reached its bank before the line drained still sees it. Only the newest
// entry of a row is kept live for lookups, which makes the match one-hot.

module atc_dwq #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // Push from D4
    input wire             push_valid,
    input wire [SET_W+3:0] push_key,
    input wire [    575:0] push_code,

    // Drain of the oldest entry
    input  wire             pop,
    output wire             head_valid,
    output wire [SET_W+3:0] head_key,
    output wire [    575:0] head_code,

    // Row lookup
    input  wire [SET_W+3:0] lookup_key,
    output reg              lookup_hit,
    output reg  [    575:0] lookup_code,

    output wire full
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam KEY_W = SET_W + WAY_W;
  localparam PTR_W = DWQ_CNT_W - 1;

  // Entries are flat vectors, so they stay flops and are never taken for a RAM
  reg     [DWQ_DEPTH*LINE_CODE_W-1:0] entry_code_reg;
  reg     [DWQ_DEPTH*LINE_CODE_W-1:0] entry_code_next;
  reg     [      DWQ_DEPTH*KEY_W-1:0] entry_key_reg;
  reg     [      DWQ_DEPTH*KEY_W-1:0] entry_key_next;

  reg     [            DWQ_DEPTH-1:0] live_reg;
  reg     [            DWQ_DEPTH-1:0] live_next;
  reg     [                PTR_W-1:0] rd_ptr_reg;
  reg     [                PTR_W-1:0] rd_ptr_next;
  reg     [                PTR_W-1:0] wr_ptr_reg;
  reg     [                PTR_W-1:0] wr_ptr_next;
  reg     [            DWQ_CNT_W-1:0] count_reg;
  reg     [            DWQ_CNT_W-1:0] count_next;

  wire                                do_pop;
  integer                             i;

  assign do_pop     = pop && count_reg != 0;
  assign head_valid = count_reg != 0;
  assign head_key   = entry_key_reg[rd_ptr_reg*KEY_W+:KEY_W];
  assign head_code  = entry_code_reg[rd_ptr_reg*LINE_CODE_W+:LINE_CODE_W];
  assign full       = count_reg == DWQ_DEPTH;

  // Lookup
  always @* begin
    lookup_hit  = 1'b0;
    lookup_code = {LINE_CODE_W{1'b0}};
    for (i = 0; i < DWQ_DEPTH; i = i + 1) begin
      if (live_reg[i] && entry_key_reg[i*KEY_W+:KEY_W] == lookup_key) begin
        lookup_hit  = 1'b1;
        lookup_code = lookup_code | entry_code_reg[i*LINE_CODE_W+:LINE_CODE_W];
      end
    end
  end

  // Pointers, entries and live flags
  always @* begin
    live_next       = live_reg;
    entry_code_next = entry_code_reg;
    entry_key_next  = entry_key_reg;
    rd_ptr_next     = rd_ptr_reg;
    wr_ptr_next     = wr_ptr_reg;

    if (do_pop) begin
      live_next[rd_ptr_reg] = 1'b0;
      rd_ptr_next           = rd_ptr_reg + 1'b1;
    end

    // An older entry of the same row stays queued for its drain but leaves
    // the lookup, because the new line replaces it.
    if (push_valid) begin
      for (i = 0; i < DWQ_DEPTH; i = i + 1) begin
        if (entry_key_reg[i*KEY_W+:KEY_W] == push_key) begin
          live_next[i] = 1'b0;
        end
      end
      live_next[wr_ptr_reg]                                = 1'b1;
      entry_code_next[wr_ptr_reg*LINE_CODE_W+:LINE_CODE_W] = push_code;
      entry_key_next[wr_ptr_reg*KEY_W+:KEY_W]              = push_key;
      wr_ptr_next                                          = wr_ptr_reg + 1'b1;
    end

    count_next = count_reg + {{PTR_W{1'b0}}, push_valid} - {{PTR_W{1'b0}}, do_pop};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg   <= {DWQ_DEPTH{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {DWQ_CNT_W{1'b0}};
    end else begin
      live_reg   <= live_next;
      rd_ptr_reg <= rd_ptr_next;
      wr_ptr_reg <= wr_ptr_next;
      count_reg  <= count_next;
    end
  end

  always @(posedge clk) begin
    entry_code_reg <= entry_code_next;
    entry_key_reg  <= entry_key_next;
  end

endmodule
