// Per-class issue queues, linked through the tracker entries in acceptance order

module atc_fe_classq #(
    parameter ENTRIES = 64,
    parameter ENTRY_W = 6,
    parameter CLASSES = 16,
    parameter CLS_W   = 4
) (
    input wire clk,
    input wire rst_n,

    input wire               push_valid,
    input wire [  CLS_W-1:0] push_cls,
    input wire [ENTRY_W-1:0] push_idx,

    // The popped entry is the head of pop_cls, passed in by the arbiter
    input wire               pop_valid,
    input wire [  CLS_W-1:0] pop_cls,
    input wire [ENTRY_W-1:0] pop_idx,

    output wire [CLASSES*ENTRY_W-1:0] head,

    // State after this cycle, for eligibility kept in registers
    output reg [        CLASSES-1:0] nonempty_next,
    output reg [CLASSES*ENTRY_W-1:0] head_next
);

  integer                       c;
  integer                       i;

  reg     [        CLASSES-1:0] nonempty_reg;
  reg     [CLASSES*ENTRY_W-1:0] head_reg;
  reg     [CLASSES*ENTRY_W-1:0] tail_reg;
  reg     [CLASSES*ENTRY_W-1:0] tail_next;
  reg     [        ENTRY_W-1:0] next_reg     [0:ENTRIES-1];

  reg                           push_here;
  reg                           pop_here;
  reg                           single;
  wire    [        ENTRY_W-1:0] pop_next;

  assign pop_next = next_reg[pop_idx];

  // Head and tail per class
  always @* begin
    nonempty_next = nonempty_reg;
    head_next     = head_reg;
    tail_next     = tail_reg;
    for (c = 0; c < CLASSES; c = c + 1) begin
      push_here = push_valid && (push_cls == c[CLS_W-1:0]);
      pop_here  = pop_valid && (pop_cls == c[CLS_W-1:0]);
      single    = head_reg[c*ENTRY_W+:ENTRY_W] == tail_reg[c*ENTRY_W+:ENTRY_W];
      if (push_here) begin
        tail_next[c*ENTRY_W+:ENTRY_W] = push_idx;
      end
      if (push_here && (!nonempty_reg[c] || (pop_here && single))) begin
        head_next[c*ENTRY_W+:ENTRY_W] = push_idx;
      end else if (pop_here) begin
        head_next[c*ENTRY_W+:ENTRY_W] = pop_next;
      end
      nonempty_next[c] = push_here || (nonempty_reg[c] && !(pop_here && single));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      nonempty_reg <= {CLASSES{1'b0}};
      head_reg     <= {(CLASSES * ENTRY_W) {1'b0}};
      tail_reg     <= {(CLASSES * ENTRY_W) {1'b0}};
    end else begin
      nonempty_reg <= nonempty_next;
      head_reg     <= head_next;
      tail_reg     <= tail_next;
    end
  end

  // Link behind the current tail. A tail popped in the same cycle gets a
  // stale link, which is never read.
  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (push_valid && nonempty_reg[push_cls] &&
          (tail_reg[push_cls*ENTRY_W+:ENTRY_W] == i[ENTRY_W-1:0])) begin
        next_reg[i] <= push_idx;
      end
    end
  end

  assign head = head_reg;

endmodule
