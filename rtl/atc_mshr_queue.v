// MSHR indices in allocation order, for the fill requests and for the
// buffer copies. Every MSHR is in the queue at most once, so it never holds
// more than MSHRS entries and needs no full flag.

module atc_mshr_queue (
    input wire clk,
    input wire rst_n,

    input wire       push,
    input wire [4:0] push_idx,
    input wire       pop,

    output wire       valid,
    output wire [4:0] head_idx
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = MSHR_W + 1;

  reg [MSHRS*MSHR_W-1:0] queue_reg;
  reg [MSHRS*MSHR_W-1:0] queue_next;
  reg [      MSHR_W-1:0] head_reg;
  reg [      MSHR_W-1:0] head_next;
  reg [      MSHR_W-1:0] tail_reg;
  reg [      MSHR_W-1:0] tail_next;
  reg [       CNT_W-1:0] count_reg;
  reg [       CNT_W-1:0] count_next;

  assign valid    = (count_reg != {CNT_W{1'b0}});
  assign head_idx = queue_reg[head_reg*MSHR_W+:MSHR_W];

  always @* begin
    queue_next = queue_reg;
    head_next  = head_reg;
    tail_next  = tail_reg;
    if (push) begin
      queue_next[tail_reg*MSHR_W+:MSHR_W] = push_idx;
      tail_next = tail_reg + 1'b1;
    end
    if (pop) begin
      head_next = head_reg + 1'b1;
    end
    count_next = count_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
  end

  // The queue is reset too, so the head index is known from reset on
  always @(posedge clk) begin
    if (!rst_n) begin
      queue_reg <= {(MSHRS * MSHR_W) {1'b0}};
      head_reg  <= {MSHR_W{1'b0}};
      tail_reg  <= {MSHR_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
    end else begin
      queue_reg <= queue_next;
      head_reg  <= head_next;
      tail_reg  <= tail_next;
      count_reg <= count_next;
    end
  end

endmodule
