// Replacement engine of the tag pipeline. It owns the state RAM (4 bits a
// way), reads the row in S1 next to the tag row, and in S2 turns the
// forwarded row into a pairwise age matrix. S3 then corrects the matrix for
// the operation one ahead, picks the victim with one AND term per way and
// writes the promoted or inserted row back.

module atc_repl #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] cfg_policy,

    // S1 read
    input wire             s1_valid,
    input wire [SET_W-1:0] s1_set,

    // S3 victim choice
    input  wire [ 3:0] s3_cls,
    input  wire [15:0] s3_elig,
    input  wire [15:0] s3_valid_ways,
    output reg  [15:0] s3_victim,
    output wire        s3_victim_found,

    // S3 update
    input wire        s3_touch,
    input wire [15:0] s3_touch_way,
    input wire        s3_insert,
    input wire        s3_init
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SETS = 1 << SET_W;
  localparam ROW_W = WAYS * STATE_W;
  localparam PAIRS = WAYS * (WAYS - 1) / 2;

  // Bit of the age matrix for ways i < j, set when way i is older than way j
  function integer pair_index;
    input integer i;
    input integer j;
    begin
      pair_index = i * WAYS - i * (i + 1) / 2 + j - i - 1;
    end
  endfunction

  /* verilator lint_off UNUSED */
  // Only LRU is built so far. Every other policy code runs LRU, so the
  // policy and the class are not looked at yet.
  wire [POLICY_W-1:0] unused_policy = cfg_policy;
  wire [CLS_W-1:0] unused_cls = s3_cls;
  /* verilator lint_on UNUSED */

  // Pipeline of the set
  reg s2_valid_reg;
  reg s2_valid_next;
  reg [SET_W-1:0] s2_set_reg;
  reg [SET_W-1:0] s2_set_next;
  reg s3_valid_reg;
  reg s3_valid_next;
  reg [SET_W-1:0] s3_set_reg;
  reg [SET_W-1:0] s3_set_next;
  reg s3_ahead_reg;
  reg s3_ahead_next;
  reg [ROW_W-1:0] s3_row_reg;
  reg [ROW_W-1:0] s3_row_next;
  reg [PAIRS-1:0] s3_older_reg;
  reg [PAIRS-1:0] s3_older_next;

  // Row written in the previous cycle
  reg fwd_valid_reg;
  reg fwd_valid_next;
  reg [SET_W-1:0] fwd_set_reg;
  reg [SET_W-1:0] fwd_set_next;
  reg [ROW_W-1:0] fwd_row_reg;
  reg [ROW_W-1:0] fwd_row_next;
  reg [WAYS-1:0] prev_touch_reg;
  reg [WAYS-1:0] prev_touch_next;
  reg prev_init_reg;
  reg prev_init_next;

  wire [ROW_W-1:0] ram_rd_data;
  reg state_wr_en;
  reg [ROW_W-1:0] row_new;

  reg [ROW_W-1:0] s2_row;
  reg [PAIRS-1:0] s2_older;
  reg [ROW_W-1:0] row_c;
  reg [PAIRS-1:0] older_c;
  wire [WAYS*WAYS-1:0] older_full;
  reg [WAYS-1:0] free_ways;
  reg [WAYS-1:0] free_pick;
  reg [WAYS-1:0] lru_pick;
  reg [WAYS-1:0] promote_way;
  reg [ROW_W-1:0] promoted_row;
  reg [ROW_W-1:0] init_row;
  reg taken;
  reg pick;
  reg bump;
  integer i;
  integer j;

  atc_ram_1r1w #(
      .DEPTH (SETS),
      .WIDTH (ROW_W),
      .ADDR_W(SET_W)
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (s1_valid),
      .rd_addr(s1_set),
      .rd_data(ram_rd_data),
      .wr_en  (state_wr_en),
      .wr_addr(s3_set_reg),
      .wr_data(row_new)
  );

  // S2 forwarding and age matrix
  always @* begin
    if (fwd_valid_reg && fwd_set_reg == s2_set_reg) begin
      s2_row = fwd_row_reg;
    end else begin
      s2_row = ram_rd_data;
    end
    for (i = 0; i < WAYS; i = i + 1) begin
      for (j = i + 1; j < WAYS; j = j + 1) begin
        s2_older[pair_index(i, j)] = s2_row[i*STATE_W+:STATE_W] >= s2_row[j*STATE_W+:STATE_W];
      end
    end
  end

  // S3 correction for the operation one ahead
  // The operation one ahead moved at most one way to the front, which leaves
  // the order of every other pair alone, or it put back the initial order.
  always @* begin
    row_c   = s3_ahead_reg ? fwd_row_reg : s3_row_reg;
    older_c = s3_older_reg;
    if (s3_ahead_reg) begin
      for (i = 0; i < WAYS; i = i + 1) begin
        for (j = i + 1; j < WAYS; j = j + 1) begin
          if (prev_init_reg || prev_touch_reg[i]) begin
            older_c[pair_index(i, j)] = 1'b0;
          end else if (prev_touch_reg[j]) begin
            older_c[pair_index(i, j)] = 1'b1;
          end
        end
      end
    end
  end

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_older_row
      for (gj = 0; gj < WAYS; gj = gj + 1) begin : g_older_col
        if (gi < gj) begin : g_upper
          assign older_full[gi*WAYS+gj] = older_c[pair_index(gi, gj)];
        end else if (gi > gj) begin : g_lower
          assign older_full[gi*WAYS+gj] = ~older_c[pair_index(gj, gi)];
        end else begin : g_diag
          assign older_full[gi*WAYS+gj] = 1'b0;
        end
      end
    end
  endgenerate

  // Victim choice
  // Invalid eligible ways go first, lowest index. Otherwise the oldest
  // eligible way is the one that is older than every other eligible way.
  always @* begin
    free_ways = s3_elig & ~s3_valid_ways;
    taken = 1'b0;
    for (i = 0; i < WAYS; i = i + 1) begin
      free_pick[i] = free_ways[i] & ~taken;
      taken = taken | free_ways[i];
    end

    for (i = 0; i < WAYS; i = i + 1) begin
      pick = s3_elig[i];
      for (j = 0; j < WAYS; j = j + 1) begin
        if (j != i) begin
          pick = pick & (~s3_elig[j] | older_full[i*WAYS+j]);
        end
      end
      lru_pick[i] = pick;
    end

    s3_victim = taken ? free_pick : lru_pick;
  end

  assign s3_victim_found = |s3_elig;

  // State update
  always @* begin
    promote_way = s3_touch ? s3_touch_way : s3_victim;
    for (j = 0; j < WAYS; j = j + 1) begin
      bump = 1'b0;
      for (i = 0; i < WAYS; i = i + 1) begin
        bump = bump | (promote_way[i] & older_full[i*WAYS+j]);
      end
      if (promote_way[j]) begin
        promoted_row[j*STATE_W+:STATE_W] = {STATE_W{1'b0}};
      end else begin
        promoted_row[j*STATE_W+:STATE_W] = row_c[j*STATE_W+:STATE_W] + {{(STATE_W - 1) {1'b0}}, bump};
      end
      init_row[j*STATE_W+:STATE_W] = j[STATE_W-1:0];
    end

    if (s3_init) begin
      row_new = init_row;
    end else if (s3_touch || s3_insert) begin
      row_new = promoted_row;
    end else begin
      row_new = row_c;
    end
    state_wr_en = s3_valid_reg & (s3_init | s3_touch | s3_insert);
  end

  // Pipeline registers
  always @* begin
    s2_valid_next = s1_valid;
    s2_set_next = s1_valid ? s1_set : {SET_W{1'b0}};
    s3_valid_next = s2_valid_reg;
    s3_set_next = s2_set_reg;
    s3_ahead_next = s2_valid_reg & s3_valid_reg & (s3_set_reg == s2_set_reg);
    s3_row_next = s2_row;
    s3_older_next = s2_older;

    fwd_valid_next = s3_valid_reg;
    fwd_set_next = s3_set_reg;
    fwd_row_next = row_new;
    prev_touch_next = (s3_valid_reg & ~s3_init & (s3_touch | s3_insert)) ? promote_way : {WAYS{1'b0}};
    prev_init_next = s3_valid_reg & s3_init;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_set_reg <= {SET_W{1'b0}};
      s3_valid_reg <= 1'b0;
      s3_set_reg <= {SET_W{1'b0}};
      s3_ahead_reg <= 1'b0;
      fwd_valid_reg <= 1'b0;
      fwd_set_reg <= {SET_W{1'b0}};
      prev_touch_reg <= {WAYS{1'b0}};
      prev_init_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s2_valid_next;
      s2_set_reg <= s2_set_next;
      s3_valid_reg <= s3_valid_next;
      s3_set_reg <= s3_set_next;
      s3_ahead_reg <= s3_ahead_next;
      fwd_valid_reg <= fwd_valid_next;
      fwd_set_reg <= fwd_set_next;
      prev_touch_reg <= prev_touch_next;
      prev_init_reg <= prev_init_next;
    end
  end

  // Row data needs no reset
  always @(posedge clk) begin
    s3_row_reg   <= s3_row_next;
    s3_older_reg <= s3_older_next;
    fwd_row_reg  <= fwd_row_next;
  end

endmodule
