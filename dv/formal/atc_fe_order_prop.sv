// Per-ID and per-line order of the front end trackers, against a ghost of
// every entry's age, ID and line

`include "atc_fv_defs.svh"

module atc_fe_order_prop #(
    parameter int ENTRIES = 64,
    parameter int ENTRY_W = 6,
    parameter int ID_W = 8,
    parameter int PASS_ORDER = 0
) (
    input logic               clk,
    input logic               rst_n,
    input logic               free_valid,
    input logic [ENTRY_W-1:0] free_idx,
    input logic               alloc_valid,
    input logic [   ID_W-1:0] alloc_id,
    input logic               alloc_bypass,
    input logic [ENTRIES-1:0] alloc_same_line,
    input logic               sent_valid,
    input logic [ENTRY_W-1:0] sent_idx,
    input logic               pass_valid,
    input logic [ENTRY_W-1:0] pass_idx,
    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES-1:0] head,
    input logic [ENTRIES-1:0] ordered
);

  // Ghost entries
  logic [ENTRIES-1:0] g_valid;
  logic [ENTRIES-1:0] g_bypass;
  logic [ENTRIES-1:0] g_passed;
  logic [   ID_W-1:0] g_id     [ENTRIES];
  // Bit j of g_older[i] is set when entry j was allocated before entry i
  logic [ENTRIES-1:0] g_older  [ENTRIES];
  // Bit j of g_same[i] is set when entry j held the line of entry i when i came
  logic [ENTRIES-1:0] g_same   [ENTRIES];

  logic [ENTRIES-1:0] oldest;
  logic [ENTRIES-1:0] blocked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_valid  <= '0;
      g_passed <= '0;
    end else begin
      if (sent_valid) begin
        g_valid[sent_idx] <= 1'b0;
      end
      if (pass_valid) begin
        g_passed[pass_idx] <= 1'b1;
      end
      if (alloc_valid) begin
        g_valid[free_idx]  <= 1'b1;
        g_passed[free_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      g_id[free_idx]     <= alloc_id;
      g_bypass[free_idx] <= alloc_bypass;
      g_older[free_idx]  <= g_valid;
      g_same[free_idx]   <= alloc_same_line;
      for (int i = 0; i < ENTRIES; i++) begin
        g_older[i][free_idx] <= 1'b0;
      end
    end
  end

  // Oldest entry of each ID, and writes behind an unpassed one of their line
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      oldest[i]  = g_valid[i];
      blocked[i] = 1'b0;
      for (int j = 0; j < ENTRIES; j++) begin
        if (g_valid[j] && g_older[i][j] && g_id[j] == g_id[i]) begin
          oldest[i] = 1'b0;
          if (g_same[i][j] && !g_bypass[j] && !g_passed[j] && !g_bypass[i] && PASS_ORDER != 0) begin
            blocked[i] = 1'b1;
          end
        end
      end
    end
  end

  // Neighbours
  `ATC_ASSUME(fo_alloc_free, !alloc_valid || free_valid)
  `ATC_ASSUME(fo_sent_oldest, !sent_valid || oldest[sent_idx])
  `ATC_ASSUME(fo_sent_passed, !sent_valid || PASS_ORDER == 0 || g_passed[sent_idx] || g_bypass[sent_idx])
  `ATC_ASSUME(fo_pass_once, !pass_valid || (g_valid[pass_idx] && !g_passed[pass_idx] && !g_bypass[pass_idx]))
  `ATC_ASSUME(fo_pass_ordered, !pass_valid || !blocked[pass_idx])

  // Entries, heads and order
  `ATC_ASSERT(fo_valid, valid == g_valid)
  `ATC_ASSERT(fo_free, free_valid == !(&g_valid) && (!free_valid || !g_valid[free_idx]))
  `ATC_ASSERT(fo_head, (head & g_valid) == oldest)
  `ATC_ASSERT(fo_ordered, PASS_ORDER == 0 || (ordered & g_valid) == (~blocked & g_valid))

endmodule

`ifndef FORMAL
bind atc_fe_order atc_fe_order_prop #(
    .ENTRIES   (ENTRIES),
    .ENTRY_W   (ENTRY_W),
    .ID_W      (ID_W),
    .PASS_ORDER(PASS_ORDER)
) u_prop (.*);
`endif
