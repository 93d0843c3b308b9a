// Bound checker for the tracker quotas, against a shadow of the entries held

module atc_fe_quota_chk #(
    parameter int ENTRIES = 64,
    parameter int ENTRY_W = 6,
    parameter int QUOTA_W = 7
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [16*QUOTA_W-1:0] cfg_reserve,
    input logic [16*QUOTA_W-1:0] cfg_max,
    input logic                  alloc_valid,
    input logic [           3:0] alloc_cls,
    input logic [   ENTRY_W-1:0] alloc_idx,
    input logic                  release_valid,
    input logic [   ENTRY_W-1:0] release_idx,
    input logic [          15:0] may_take,
    // Internal
    input logic [16*QUOTA_W-1:0] held_reg,
    input logic [   QUOTA_W-1:0] free_reg
);

  localparam int CLASSES = 16;

  logic [   ENTRIES-1:0] sh_valid;
  logic [           3:0] sh_cls       [ENTRIES];
  int                    sh_held      [CLASSES];
  int                    sh_free;
  int                    sh_need;
  logic [   CLASSES-1:0] exp_may_take;
  logic [           1:0] settle;
  logic [16*QUOTA_W-1:0] reserve_prev;
  logic [16*QUOTA_W-1:0] max_prev;
  logic                  quota_stable;

  // Quotas of the previous cycle
  always_ff @(posedge clk) begin
    reserve_prev <= cfg_reserve;
    max_prev     <= cfg_max;
    quota_stable <= cfg_reserve == reserve_prev && cfg_max == max_prev;
  end

  // Shadow entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sh_valid <= '0;
      settle   <= '0;
    end else begin
      if (settle != 2'd3) settle <= settle + 2'd1;
      if (release_valid) sh_valid[release_idx] <= 1'b0;
      if (alloc_valid) begin
        sh_valid[alloc_idx] <= 1'b1;
        sh_cls[alloc_idx]   <= alloc_cls;
      end
    end
  end

  // Rule from the shadow and the current quotas
  always_comb begin
    for (int c = 0; c < CLASSES; c++) sh_held[c] = 0;
    sh_free = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (sh_valid[i]) sh_held[sh_cls[i]]++;
      else sh_free++;
    end
    sh_need = 0;
    for (int c = 0; c < CLASSES; c++) begin
      if (int'(cfg_reserve[c*QUOTA_W+:QUOTA_W]) > sh_held[c])
        sh_need += int'(cfg_reserve[c*QUOTA_W+:QUOTA_W]) - sh_held[c];
    end
    for (int c = 0; c < CLASSES; c++) begin
      exp_may_take[c] = sh_held[c] < int'(cfg_max[c*QUOTA_W+:QUOTA_W]) &&
          (sh_held[c] < int'(cfg_reserve[c*QUOTA_W+:QUOTA_W]) || sh_free > sh_need) &&
          sh_free > 0;
    end
  end

  function automatic int held_of(input logic [16*QUOTA_W-1:0] held, input int c);
    held_of = int'(held[c*QUOTA_W+:QUOTA_W]);
  endfunction

  // Entries taken and freed
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !sh_valid[alloc_idx]);
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> sh_valid[release_idx]);

  // No leak: the counts match the entries held
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_reg) == sh_free);
  for (genvar g = 0; g < CLASSES; g++) begin : g_class
    a_held_count :
    assert property (@(posedge clk) disable iff (!rst_n) held_of(held_reg, g) == sh_held[g]);
  end

  // The answer for a cycle is computed one cycle earlier, from the quotas of
  // that cycle, so a class that takes an entry held fewer than that maximum.
  a_below_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && settle != 2'd0 |->
          sh_held[alloc_cls] < int'(max_prev[alloc_cls*QUOTA_W+:QUOTA_W]));

  // With the quotas unchanged for two cycles the answer is exact
  a_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle == 2'd3 && quota_stable && cfg_reserve == reserve_prev && cfg_max == max_prev |->
          may_take == exp_may_take);

endmodule

bind atc_fe_quota atc_fe_quota_chk #(
    .ENTRIES(ENTRIES),
    .ENTRY_W(ENTRY_W),
    .QUOTA_W(QUOTA_W)
) u_chk (.*);
