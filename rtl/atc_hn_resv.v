// Reservation of the bounded waits, part of the tracker. An entry waits for a
// resource from an S3 result that parks it for a way (OUT_PARK_SET) or a BIB
// entry (OUT_PARK_FULL), the reservation's own parks included, until one of
// its S3 results is active or parks it on its line in the BIB. It keeps
// waiting while a lookup of it is in the pipeline. One entry at a time holds
// the reservation. While none holds it and entries wait, the oldest waiting
// entry takes it for the next cycle, by the age matrix of the issue arbiter,
// and keeps it until an S3 result of its own ends its wait. The release and
// the next assignment are one cycle apart, because the assignment is made in
// the cycle after the release from the waits of that cycle.

module atc_hn_resv #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // Bit j of row i (bit i * 64 + j) is set when entry j entered the
    // tracker before entry i, for every pair of valid entries
    input wire [64*64-1:0] older_flat,
    // Filter set of every entry
    input wire [64*SET_W-1:0] entry_set,

    // S3 result
    input wire       s3_valid,
    input wire [5:0] s3_idx,
    input wire [1:0] s3_out,

    // Entries that wait for a resource, and the holder, both registered
    output wire [63:0] waiting,
    output wire [63:0] holder_oh,
    // The holder's S3 result ends its wait in this cycle
    output wire        release_now,
    // The entry that holds the reservation from the next cycle on, if none
    // holds it in this one
    output reg  [63:0] assign_oh,

    output wire             resv_valid,
    output wire [      5:0] resv_idx,
    output wire [SET_W-1:0] resv_set
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_hn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = HN_TRK;

  reg  [        N-1:0] waiting_reg;
  reg  [        N-1:0] waiting_next;
  reg                  hold_reg;
  reg                  hold_next;
  reg  [        N-1:0] holder_reg;
  reg  [        N-1:0] holder_next;
  reg  [ HN_TRK_W-1:0] idx_reg;
  reg  [ HN_TRK_W-1:0] idx_next;
  reg  [    SET_W-1:0] set_reg;
  reg  [    SET_W-1:0] set_next;

  reg  [        N-1:0] s3_oh;
  wire                 s3_start;
  wire                 s3_end;
  reg  [        N-1:0] oldest;
  reg  [ HN_TRK_W-1:0] oldest_idx;
  reg  [    SET_W-1:0] oldest_set;
  integer i;

  // A park for a way or a BIB entry starts or continues a wait, and an
  // active result or a park on the line's BIB entry ends it
  assign s3_start = s3_valid && (s3_out == OUT_PARK_SET || s3_out == OUT_PARK_FULL);
  assign s3_end = s3_valid && (s3_out == OUT_ACTIVE || s3_out == OUT_PARK_BIB);

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      s3_oh[i] = s3_idx == i[HN_TRK_W-1:0];
    end
    waiting_next = (waiting_reg | (s3_oh & {N{s3_start}})) & ~(s3_oh & {N{s3_end}});

    // Oldest of the entries that wait after this cycle's result: the one
    // with no older waiting entry
    oldest_idx = {HN_TRK_W{1'b0}};
    oldest_set = {SET_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      oldest[i] = waiting_next[i] && !(|(waiting_next & older_flat[i*N+:N]));
      if (oldest[i]) begin
        oldest_idx = oldest_idx | i[HN_TRK_W-1:0];
        oldest_set = oldest_set | entry_set[i*SET_W+:SET_W];
      end
    end
  end

  assign release_now = hold_reg && s3_end && s3_idx == idx_reg;

  always @* begin
    assign_oh   = {N{1'b0}};
    hold_next   = hold_reg && !release_now;
    holder_next = release_now ? {N{1'b0}} : holder_reg;
    idx_next    = idx_reg;
    set_next    = set_reg;
    if (!hold_reg) begin
      assign_oh   = oldest;
      hold_next   = |waiting_next;
      holder_next = oldest;
      idx_next    = oldest_idx;
      set_next    = oldest_set;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= {N{1'b0}};
      hold_reg    <= 1'b0;
      holder_reg  <= {N{1'b0}};
      idx_reg     <= {HN_TRK_W{1'b0}};
      set_reg     <= {SET_W{1'b0}};
    end else begin
      waiting_reg <= waiting_next;
      hold_reg    <= hold_next;
      holder_reg  <= holder_next;
      idx_reg     <= idx_next;
      set_reg     <= set_next;
    end
  end

  assign waiting    = waiting_reg;
  assign holder_oh  = holder_reg;
  assign resv_valid = hold_reg;
  assign resv_idx   = idx_reg;
  assign resv_set   = set_reg;

endmodule
