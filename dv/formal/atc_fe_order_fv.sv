// Formal top of the order structure at four entries, two IDs and two lines

`include "atc_fv_defs.svh"

module atc_fe_order_fv #(
    parameter int ENTRIES = 4,
    parameter int ENTRY_W = 2,
    parameter int ID_W = 1,
    parameter int LINE_W = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               alloc_valid,
    input logic [   ID_W-1:0] alloc_id,
    input logic               alloc_bypass,
    input logic [ LINE_W-1:0] alloc_line,
    input logic               sent_valid,
    input logic [ENTRY_W-1:0] sent_idx,
    input logic               pass_valid,
    input logic [ENTRY_W-1:0] pass_idx
);

  logic               free_valid;
  logic [ENTRY_W-1:0] free_idx;
  logic [ENTRIES-1:0] alloc_same_line;
  logic [ENTRIES-1:0] valid;
  logic [ENTRIES-1:0] head;
  logic [ENTRIES-1:0] ordered;
  logic [ LINE_W-1:0] line_reg   [ENTRIES];
  logic               started = 1'b0;

  // Reset first
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Line compare as the front end makes it, from each entry's own line
  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      line_reg[free_idx] <= alloc_line;
    end
  end
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      alloc_same_line[i] = line_reg[i] == alloc_line;
    end
  end

  atc_fe_order #(
      .ENTRIES   (ENTRIES),
      .ENTRY_W   (ENTRY_W),
      .ID_W      (ID_W),
      .PASS_ORDER(1)
  ) u_order (
      .clk            (clk),
      .rst_n          (rst_n),
      .free_valid     (free_valid),
      .free_idx       (free_idx),
      .alloc_valid    (alloc_valid),
      .alloc_id       (alloc_id),
      .alloc_bypass   (alloc_bypass),
      .alloc_same_line(alloc_same_line),
      .sent_valid     (sent_valid),
      .sent_idx       (sent_idx),
      .pass_valid     (pass_valid),
      .pass_idx       (pass_idx),
      .valid          (valid),
      .head           (head),
      .ordered        (ordered)
  );

  // Induction lemmas on the internal links
  // The ghost holds the true age order, and every link register of the
  // unit is tied to it, so that k-induction closes in a few steps.
  logic [ENTRIES-1:0] lemma_ok;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic youngest_id;
      logic youngest_line;
      logic has_older_line;
      logic next_ok;
      logic pass_next_ok;
      logic prev_found;
      logic prev_passed;
      logic chain_ok;
      logic order_ok;
      youngest_id = 1'b1;
      youngest_line = !u_prop.g_bypass[i];
      has_older_line = 1'b0;
      next_ok = 1'b0;
      pass_next_ok = 1'b0;
      prev_found = 1'b0;
      prev_passed = 1'b0;
      chain_ok = 1'b1;
      order_ok = !u_prop.g_older[i][i];
      for (int j = 0; j < ENTRIES; j++) begin
        logic same_id;
        logic same_line;
        logic between;
        logic between_line;
        logic between_prev;
        same_id = u_prop.g_valid[j] && u_prop.g_id[j] == u_prop.g_id[i];
        same_line = same_id && line_reg[j] == line_reg[i] && !u_prop.g_bypass[j] &&
            !u_prop.g_bypass[i];
        if (j != i && u_prop.g_valid[j] && u_prop.g_older[i][j] == u_prop.g_older[j][i]) begin
          order_ok = 1'b0;
        end
        if (u_prop.g_valid[j] && u_prop.g_older[i][j] &&
            u_prop.g_same[i][j] != (line_reg[j] == line_reg[i])) begin
          order_ok = 1'b0;
        end
        if (same_id && u_prop.g_older[j][i]) begin
          youngest_id = 1'b0;
        end
        if (same_line && u_prop.g_older[j][i]) begin
          youngest_line = 1'b0;
        end
        if (same_line && u_prop.g_older[i][j]) begin
          has_older_line = 1'b1;
          if (u_prop.g_passed[i] && !u_prop.g_passed[j]) begin
            chain_ok = 1'b0;
          end
        end
        between = 1'b0;
        between_line = 1'b0;
        between_prev = 1'b0;
        for (int k = 0; k < ENTRIES; k++) begin
          if (u_prop.g_valid[k] && u_prop.g_id[k] == u_prop.g_id[i] &&
              u_prop.g_older[j][k] && u_prop.g_older[k][i]) begin
            between = 1'b1;
            if (line_reg[k] == line_reg[i] && !u_prop.g_bypass[k]) begin
              between_line = 1'b1;
            end
          end
          if (u_prop.g_valid[k] && u_prop.g_id[k] == u_prop.g_id[i] &&
              line_reg[k] == line_reg[i] && !u_prop.g_bypass[k] &&
              u_prop.g_older[k][j] && u_prop.g_older[i][k]) begin
            between_prev = 1'b1;
          end
          if (u_prop.g_valid[i] && u_prop.g_valid[j] && u_prop.g_valid[k] &&
              u_prop.g_older[i][j] && u_prop.g_older[j][k] && !u_prop.g_older[i][k]) begin
            order_ok = 1'b0;
          end
        end
        if (same_id && u_prop.g_older[j][i] && !between && u_order.succ_reg[i] == j) begin
          next_ok = 1'b1;
        end
        if (same_line && u_prop.g_older[j][i] && !between_line && u_order.pass_succ_reg[i] == j) begin
          pass_next_ok = 1'b1;
        end
        if (same_line && u_prop.g_older[i][j] && !between_prev) begin
          prev_found  = 1'b1;
          prev_passed = u_prop.g_passed[j];
        end
      end
      lemma_ok[i] = !u_prop.g_valid[i] || (
          order_ok && chain_ok &&
          u_order.id_reg[i] == u_prop.g_id[i] &&
          u_order.tail_reg[i] == youngest_id &&
          u_order.succ_valid_reg[i] == !youngest_id &&
          (youngest_id || next_ok) &&
          u_order.pass_tail_reg[i] == youngest_line &&
          u_order.pass_succ_valid_reg[i] == (!u_prop.g_bypass[i] && !youngest_line) &&
          (u_prop.g_bypass[i] || youngest_line || pass_next_ok) &&
          u_order.passed_reg[i] == (u_prop.g_passed[i] || u_prop.g_bypass[i]) &&
          (!has_older_line || u_order.has_pass_pred_reg[i]) &&
          (u_prop.g_bypass[i] || !u_order.has_pass_pred_reg[i] ||
           u_order.pred_passed_reg[i] == (prev_found ? prev_passed : 1'b1)) &&
          (!u_prop.g_bypass[i] || !u_order.has_pass_pred_reg[i]));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      fo_lemma: assert (&lemma_ok);
    end
  end

  // Reachability of full and blocked states
  always_ff @(posedge clk) begin
    if (rst_n) begin
      fo_cover_full: cover (&valid && (valid & ~ordered) != '0);
      fo_cover_chain: cover (&valid && (valid & ~head) == 4'b1110 && sent_valid);
    end
  end

  atc_fe_order_prop #(
      .ENTRIES   (ENTRIES),
      .ENTRY_W   (ENTRY_W),
      .ID_W      (ID_W),
      .PASS_ORDER(1)
  ) u_prop (
      .*
  );

endmodule
