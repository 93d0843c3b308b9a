// Tracker entries of one channel with their per-ID order links.
// A new entry finds the youngest entry of its ID (the one still marked tail)
// in a CAM and links behind it. An entry is head of its ID once its
// predecessor has been sent. With PASS_ORDER set we keep a second chain per
// ID and line over the entries that go through the pipeline, so that a write
// waits until the previous write of its ID to its line has passed S3.

module atc_fe_order #(
    parameter ENTRIES = 64,
    parameter ENTRY_W = 6,
    parameter ID_W = 8,
    parameter PASS_ORDER = 0
) (
    input wire clk,
    input wire rst_n,

    // Allocation at the address handshake
    output reg                free_valid,
    output reg  [ENTRY_W-1:0] free_idx,
    input  wire               alloc_valid,
    input  wire [   ID_W-1:0] alloc_id,
    input  wire               alloc_bypass,
    // Valid entries on the same line as the new one, with PASS_ORDER only
    input  wire [ENTRIES-1:0] alloc_same_line,

    // Response sent, entry freed
    input wire               sent_valid,
    input wire [ENTRY_W-1:0] sent_idx,

    // Entry passed S3 without returning, with PASS_ORDER only
    input wire               pass_valid,
    input wire [ENTRY_W-1:0] pass_idx,

    output wire [ENTRIES-1:0] valid,
    output wire [ENTRIES-1:0] head,
    output wire [ENTRIES-1:0] ordered
);

  integer               i;

  // Entry state
  reg     [ENTRIES-1:0] valid_reg;
  reg     [ENTRIES-1:0] valid_next;
  reg     [ENTRIES-1:0] tail_reg;
  reg     [ENTRIES-1:0] tail_next;
  reg     [ENTRIES-1:0] has_pred_reg;
  reg     [ENTRIES-1:0] has_pred_next;
  reg     [ENTRIES-1:0] succ_valid_reg;
  reg     [ENTRIES-1:0] succ_valid_next;
  reg     [ENTRY_W-1:0] succ_reg             [0:ENTRIES-1];
  reg     [   ID_W-1:0] id_reg               [0:ENTRIES-1];

  // Pass order state
  reg     [ENTRIES-1:0] pass_tail_reg;
  reg     [ENTRIES-1:0] pass_tail_next;
  reg     [ENTRIES-1:0] has_pass_pred_reg;
  reg     [ENTRIES-1:0] has_pass_pred_next;
  reg     [ENTRIES-1:0] pass_succ_valid_reg;
  reg     [ENTRIES-1:0] pass_succ_valid_next;
  reg     [ENTRIES-1:0] passed_reg;
  reg     [ENTRIES-1:0] passed_next;
  reg     [ENTRIES-1:0] pred_passed_reg;
  reg     [ENTRIES-1:0] pred_passed_next;
  reg     [ENTRY_W-1:0] pass_succ_reg        [0:ENTRIES-1];

  // Decoded events
  reg     [ENTRIES-1:0] alloc_onehot;
  reg     [ENTRIES-1:0] sent_onehot;
  reg     [ENTRIES-1:0] pass_onehot;
  reg     [ENTRIES-1:0] clear_pred;
  reg     [ENTRIES-1:0] set_pred_passed;
  reg     [ENTRIES-1:0] same_id;
  reg     [ENTRIES-1:0] id_match;
  reg     [ENTRIES-1:0] pass_match;
  reg     [ENTRIES-1:0] link;
  reg     [ENTRIES-1:0] pass_link;
  wire                  new_has_pred;
  wire                  new_has_pass_pred;
  wire                  new_pred_passed;

  // Lowest free entry
  always @* begin
    free_valid = 1'b0;
    free_idx   = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        free_valid = 1'b1;
        free_idx   = i[ENTRY_W-1:0];
      end
    end
  end

  // Youngest entry of the new ID
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      alloc_onehot[i] = alloc_valid && (free_idx == i[ENTRY_W-1:0]);
      sent_onehot[i] = sent_valid && (sent_idx == i[ENTRY_W-1:0]);
      pass_onehot[i] = pass_valid && (pass_idx == i[ENTRY_W-1:0]);
      same_id[i] = valid_reg[i] && (id_reg[i] == alloc_id);
      id_match[i] = same_id[i] && tail_reg[i];
      pass_match[i] = same_id[i] && alloc_same_line[i] && pass_tail_reg[i] && !alloc_bypass &&
          (PASS_ORDER != 0);
    end
  end

  // A predecessor sent in this cycle leaves the new entry head at once.
  always @* begin
    link      = id_match & ~sent_onehot;
    pass_link = pass_match & ~sent_onehot;
  end

  assign new_has_pred      = |link;
  assign new_has_pass_pred = |pass_link;
  assign new_pred_passed   = |(pass_link & (passed_reg | pass_onehot));

  // Successor of a sent or passing entry
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      clear_pred[i] = sent_valid && succ_valid_reg[sent_idx] &&
          (succ_reg[sent_idx] == i[ENTRY_W-1:0]);
      set_pred_passed[i] = pass_valid && pass_succ_valid_reg[pass_idx] &&
          (pass_succ_reg[pass_idx] == i[ENTRY_W-1:0]);
    end
  end

  // Next state
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      valid_next[i]      = (valid_reg[i] && !sent_onehot[i]) || alloc_onehot[i];
      tail_next[i]       = tail_reg[i];
      succ_valid_next[i] = succ_valid_reg[i];
      has_pred_next[i]   = has_pred_reg[i] && !clear_pred[i];
      if (alloc_onehot[i]) begin
        tail_next[i]       = 1'b1;
        succ_valid_next[i] = 1'b0;
        has_pred_next[i]   = new_has_pred;
      end else if (alloc_valid && id_match[i]) begin
        tail_next[i]       = 1'b0;
        succ_valid_next[i] = 1'b1;
      end
    end
  end

  // Entries that bypass the pipeline stay out of the pass chain. A freed
  // entry has always passed, so its successor needs no update.
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      pass_tail_next[i]       = pass_tail_reg[i];
      pass_succ_valid_next[i] = pass_succ_valid_reg[i];
      has_pass_pred_next[i]   = has_pass_pred_reg[i];
      passed_next[i]          = passed_reg[i] || pass_onehot[i];
      pred_passed_next[i]     = pred_passed_reg[i] || set_pred_passed[i];
      if (alloc_onehot[i]) begin
        pass_tail_next[i]       = !alloc_bypass && (PASS_ORDER != 0);
        pass_succ_valid_next[i] = 1'b0;
        has_pass_pred_next[i]   = new_has_pass_pred;
        passed_next[i]          = alloc_bypass;
        pred_passed_next[i]     = new_pred_passed;
      end else if (alloc_valid && pass_match[i]) begin
        pass_tail_next[i]       = 1'b0;
        pass_succ_valid_next[i] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg           <= {ENTRIES{1'b0}};
      tail_reg            <= {ENTRIES{1'b0}};
      has_pred_reg        <= {ENTRIES{1'b0}};
      succ_valid_reg      <= {ENTRIES{1'b0}};
      pass_tail_reg       <= {ENTRIES{1'b0}};
      has_pass_pred_reg   <= {ENTRIES{1'b0}};
      pass_succ_valid_reg <= {ENTRIES{1'b0}};
      passed_reg          <= {ENTRIES{1'b0}};
      pred_passed_reg     <= {ENTRIES{1'b0}};
    end else begin
      valid_reg           <= valid_next;
      tail_reg            <= tail_next;
      has_pred_reg        <= has_pred_next;
      succ_valid_reg      <= succ_valid_next;
      pass_tail_reg       <= pass_tail_next;
      has_pass_pred_reg   <= has_pass_pred_next;
      pass_succ_valid_reg <= pass_succ_valid_next;
      passed_reg          <= passed_next;
      pred_passed_reg     <= pred_passed_next;
    end
  end

  // Entry fields, read only while the entry is valid
  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (alloc_onehot[i]) begin
        id_reg[i] <= alloc_id;
      end
      if (alloc_valid && id_match[i]) begin
        succ_reg[i] <= free_idx;
      end
      if (alloc_valid && same_id[i] && alloc_same_line[i] && pass_tail_reg[i]) begin
        pass_succ_reg[i] <= free_idx;
      end
    end
  end

  assign valid   = valid_reg;
  assign head    = valid_reg & ~has_pred_reg;
  assign ordered = ~has_pass_pred_reg | pred_passed_reg;

endmodule
