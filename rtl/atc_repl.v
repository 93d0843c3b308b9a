// Replacement engine of the tag pipeline. It owns the state RAM (4 bits a
// way, holding the LRU rank, the RRPV or the remaining protecting distance)
// and reads the row in S1 next to the tag row. S2 turns the forwarded row into
// an LRU age matrix and per-way level masks, and S3 swaps in the masks of the
// operation one ahead, picks the victim and writes the updated row back.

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
    input  wire [15:0] s3_elig,
    input  wire [15:0] s3_valid_ways,
    input  wire        s3_pdp_age,
    output reg  [15:0] s3_victim,
    output reg         s3_victim_found,

    // S3 update
    input wire        s3_lookup,
    input wire        s3_touch,
    input wire [15:0] s3_touch_way,
    input wire        s3_insert,
    input wire        s3_insert_distant,
    input wire [ 6:0] s3_pd,
    input wire        s3_init
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SETS = 1 << SET_W;
  localparam ROW_W = WAYS * STATE_W;
  localparam PAIRS = WAYS * (WAYS - 1) / 2;
  localparam RRPV_W = 2;
  localparam [RRPV_W-1:0] RRPV_LONG = 2'd2;
  localparam [RRPV_W-1:0] RRPV_DISTANT = 2'd3;
  localparam [STATE_W-1:0] RPD_MAX = 4'd15;

  // Bit of the age matrix for ways i < j, set when way i is older than way j
  function integer pair_index;
    input integer i;
    input integer j;
    begin
      pair_index = i * WAYS - i * (i + 1) / 2 + j - i - 1;
    end
  endfunction

  // Each bit checks every lower bit in its own OR tree, to keep the priority
  // pick shallow
  function [WAYS-1:0] lowest_way;
    input [WAYS-1:0] ways;
    integer k;
    reg [WAYS-1:0] below;
    begin
      for (k = 0; k < WAYS; k = k + 1) begin
        below = ({{(WAYS - 1) {1'b0}}, 1'b1} << k) - 1'b1;
        lowest_way[k] = ways[k] & ~(|(ways & below));
      end
    end
  endfunction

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
  reg [WAYS-1:0] s3_rrpv3_reg;
  reg [WAYS-1:0] s3_rrpv3_next;
  reg [WAYS-1:0] s3_rrpv2_reg;
  reg [WAYS-1:0] s3_rrpv2_next;
  reg [WAYS-1:0] s3_rrpv1_reg;
  reg [WAYS-1:0] s3_rrpv1_next;
  reg [WAYS-1:0] s3_rpd0_reg;
  reg [WAYS-1:0] s3_rpd0_next;
  reg [WAYS-1:0] s3_rpd1_reg;
  reg [WAYS-1:0] s3_rpd1_next;

  // Row written in the previous cycle
  reg fwd_valid_reg;
  reg fwd_valid_next;
  reg [SET_W-1:0] fwd_set_reg;
  reg [SET_W-1:0] fwd_set_next;
  reg [ROW_W-1:0] fwd_row_reg;
  reg [ROW_W-1:0] fwd_row_next;
  reg [WAYS-1:0] fwd_rrpv3;
  reg [WAYS-1:0] fwd_rrpv2;
  reg [WAYS-1:0] fwd_rrpv1;
  reg [WAYS-1:0] fwd_rpd0;
  reg [WAYS-1:0] fwd_rpd1;
  reg [WAYS-1:0] prev_touch_reg;
  reg [WAYS-1:0] prev_touch_next;
  reg prev_init_reg;
  reg prev_init_next;

  wire [ROW_W-1:0] ram_rd_data;
  reg state_wr_en;
  reg [ROW_W-1:0] row_new;

  wire policy_rrip;
  wire policy_pdp;
  reg [ROW_W-1:0] s2_row;
  reg [PAIRS-1:0] s2_older;
  reg [ROW_W-1:0] row_c;
  reg [PAIRS-1:0] older_c;
  wire [WAYS*WAYS-1:0] older_full;
  reg [WAYS-1:0] rrpv3_c;
  reg [WAYS-1:0] rrpv2_c;
  reg [WAYS-1:0] rrpv1_c;
  reg [WAYS-1:0] rpd0_c;
  reg [WAYS-1:0] rpd1_c;
  reg [WAYS-1:0] free_ways;
  reg free_any;
  reg [WAYS-1:0] lru_pick;
  reg [WAYS-1:0] elig3;
  reg [WAYS-1:0] elig2;
  reg [WAYS-1:0] elig1;
  reg [WAYS-1:0] rrip_pick;
  reg [RRPV_W-1:0] rrip_age;
  reg [WAYS-1:0] unprotected;
  reg [WAYS-1:0] unprotected_aged;
  reg [WAYS-1:0] pdp_pick;
  reg pdp_found;
  reg [WAYS-1:0] policy_pick;
  reg policy_found;
  reg [WAYS-1:0] promote_way;
  reg [ROW_W-1:0] promoted_row;
  reg [ROW_W-1:0] rrip_row;
  reg [ROW_W-1:0] pdp_row;
  reg [ROW_W-1:0] init_row;
  reg [RRPV_W-1:0] rrpv_in;
  reg [RRPV_W-1:0] rrpv_insert;
  reg [STATE_W-1:0] rank_up;
  reg [STATE_W-1:0] rpd_in;
  reg [STATE_W-1:0] rpd_set;
  reg rrip_ageing;
  reg pdp_ageing;
  reg [WAYS-1:0] beaten;
  reg [WAYS-1:0] passed;
  integer i;
  integer j;

  assign policy_rrip = (cfg_policy == POLICY_SRRIP) | (cfg_policy == POLICY_BRRIP) |
      (cfg_policy == POLICY_DRRIP);
  assign policy_pdp = (cfg_policy == POLICY_PDP);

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

  // S2 forwarding, age matrix and level masks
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
      s3_rrpv3_next[i] = (s2_row[i*STATE_W+:RRPV_W] == 2'd3);
      s3_rrpv2_next[i] = (s2_row[i*STATE_W+:RRPV_W] == 2'd2);
      s3_rrpv1_next[i] = (s2_row[i*STATE_W+:RRPV_W] == 2'd1);
      s3_rpd0_next[i]  = (s2_row[i*STATE_W+:STATE_W] == 4'd0);
      s3_rpd1_next[i]  = (s2_row[i*STATE_W+:STATE_W] == 4'd1);
    end
  end

  // S3 correction for the operation one ahead
  // For LRU the operation one ahead moved at most one way to the front, which
  // leaves the order of every other pair alone, or it put back the initial
  // order. The level masks of its row are decoded while the ahead select
  // fans out.
  always @* begin
    for (i = 0; i < WAYS; i = i + 1) begin
      fwd_rrpv3[i] = (fwd_row_reg[i*STATE_W+:RRPV_W] == 2'd3);
      fwd_rrpv2[i] = (fwd_row_reg[i*STATE_W+:RRPV_W] == 2'd2);
      fwd_rrpv1[i] = (fwd_row_reg[i*STATE_W+:RRPV_W] == 2'd1);
      fwd_rpd0[i]  = (fwd_row_reg[i*STATE_W+:STATE_W] == 4'd0);
      fwd_rpd1[i]  = (fwd_row_reg[i*STATE_W+:STATE_W] == 4'd1);
    end
    row_c   = s3_ahead_reg ? fwd_row_reg : s3_row_reg;
    rrpv3_c = s3_ahead_reg ? fwd_rrpv3 : s3_rrpv3_reg;
    rrpv2_c = s3_ahead_reg ? fwd_rrpv2 : s3_rrpv2_reg;
    rrpv1_c = s3_ahead_reg ? fwd_rrpv1 : s3_rrpv1_reg;
    rpd0_c  = s3_ahead_reg ? fwd_rpd0 : s3_rpd0_reg;
    rpd1_c  = s3_ahead_reg ? fwd_rpd1 : s3_rpd1_reg;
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
  // Invalid eligible ways go first, lowest index. The RRIP victim is the
  // lowest eligible way at the largest RRPV, which is the one that reaches 3
  // after ageing. PDP picks from both the aged and the unaged masks, so the
  // draw only steers the last mux.
  always @* begin
    free_ways = s3_elig & ~s3_valid_ways;
    free_any  = |free_ways;

    for (i = 0; i < WAYS; i = i + 1) begin
      for (j = 0; j < WAYS; j = j + 1) begin
        beaten[j] = (j == i) | ~s3_elig[j] | older_full[i*WAYS+j];
      end
      lru_pick[i] = s3_elig[i] & (&beaten);
    end

    elig3 = s3_elig & rrpv3_c;
    elig2 = s3_elig & rrpv2_c;
    elig1 = s3_elig & rrpv1_c;
    if (|elig3) begin
      rrip_pick = lowest_way(elig3);
      rrip_age  = 2'd0;
    end else if (|elig2) begin
      rrip_pick = lowest_way(elig2);
      rrip_age  = 2'd1;
    end else if (|elig1) begin
      rrip_pick = lowest_way(elig1);
      rrip_age  = 2'd2;
    end else begin
      rrip_pick = lowest_way(s3_elig);
      rrip_age  = 2'd3;
    end

    unprotected = s3_elig & rpd0_c;
    unprotected_aged = s3_elig & (rpd0_c | rpd1_c);
    if (s3_pdp_age) begin
      pdp_pick  = lowest_way(unprotected_aged);
      pdp_found = |unprotected_aged;
    end else begin
      pdp_pick  = lowest_way(unprotected);
      pdp_found = |unprotected;
    end

    if (policy_pdp) begin
      policy_pick  = pdp_pick;
      policy_found = pdp_found;
    end else if (policy_rrip) begin
      policy_pick  = rrip_pick;
      policy_found = |s3_elig;
    end else begin
      policy_pick  = lru_pick;
      policy_found = |s3_elig;
    end

    s3_victim = free_any ? lowest_way(free_ways) : policy_pick;
    s3_victim_found = free_any | policy_found;
  end

  // State update
  always @* begin
    promote_way = s3_touch ? s3_touch_way : s3_victim;
    rrpv_insert = s3_insert_distant ? RRPV_DISTANT : RRPV_LONG;
    rpd_set = (|s3_pd[6:4]) ? RPD_MAX : s3_pd[3:0];
    rrip_ageing = s3_insert & ~free_any;
    pdp_ageing = s3_lookup & s3_pdp_age;

    for (j = 0; j < WAYS; j = j + 1) begin
      // LRU rank
      for (i = 0; i < WAYS; i = i + 1) begin
        passed[i] = promote_way[i] & older_full[i*WAYS+j];
      end
      rank_up = row_c[j*STATE_W+:STATE_W] + 1'b1;
      if (promote_way[j]) begin
        promoted_row[j*STATE_W+:STATE_W] = {STATE_W{1'b0}};
      end else if (|passed) begin
        promoted_row[j*STATE_W+:STATE_W] = rank_up;
      end else begin
        promoted_row[j*STATE_W+:STATE_W] = row_c[j*STATE_W+:STATE_W];
      end

      // RRPV
      rrpv_in = row_c[j*STATE_W+:RRPV_W];
      if (s3_touch && s3_touch_way[j]) begin
        rrpv_in = {RRPV_W{1'b0}};
      end else if (s3_insert && s3_victim[j]) begin
        rrpv_in = rrpv_insert;
      end else if (rrip_ageing && s3_elig[j]) begin
        rrpv_in = rrpv_in + rrip_age;
      end
      rrip_row[j*STATE_W+:STATE_W] = {{(STATE_W - RRPV_W) {1'b0}}, rrpv_in};

      // Remaining protecting distance
      rpd_in = row_c[j*STATE_W+:STATE_W];
      if ((s3_touch && s3_touch_way[j]) || (s3_insert && s3_victim[j])) begin
        rpd_in = rpd_set;
      end else if (pdp_ageing && s3_elig[j] && rpd_in != {STATE_W{1'b0}}) begin
        rpd_in = rpd_in - 1'b1;
      end
      pdp_row[j*STATE_W+:STATE_W] = rpd_in;

      if (policy_pdp) begin
        init_row[j*STATE_W+:STATE_W] = {STATE_W{1'b0}};
      end else if (policy_rrip) begin
        init_row[j*STATE_W+:STATE_W] = {{(STATE_W - RRPV_W) {1'b0}}, RRPV_DISTANT};
      end else begin
        init_row[j*STATE_W+:STATE_W] = j[STATE_W-1:0];
      end
    end

    if (s3_init) begin
      row_new = init_row;
    end else if (policy_pdp) begin
      row_new = pdp_row;
    end else if (policy_rrip) begin
      row_new = rrip_row;
    end else if (s3_touch || s3_insert) begin
      row_new = promoted_row;
    end else begin
      row_new = row_c;
    end
    state_wr_en = s3_valid_reg & (s3_init | s3_touch | s3_insert | (policy_pdp & pdp_ageing));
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

  // Row data and its masks need no reset
  always @(posedge clk) begin
    s3_row_reg   <= s3_row_next;
    s3_older_reg <= s3_older_next;
    s3_rrpv3_reg <= s3_rrpv3_next;
    s3_rrpv2_reg <= s3_rrpv2_next;
    s3_rrpv1_reg <= s3_rrpv1_next;
    s3_rpd0_reg  <= s3_rpd0_next;
    s3_rpd1_reg  <= s3_rpd1_next;
    fwd_row_reg  <= fwd_row_next;
  end

endmodule
