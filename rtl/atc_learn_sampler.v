// Reuse-distance sampler of PDP learning. A sampled access reads its
// (sampled set, class) row in P1, and in P2 we compare the line against the
// row's four entries in parallel, work out the reuse distance and write the
// row back. Entries are kept in recency order, so the oldest one is always
// the last and a new line simply shifts the row down.

module atc_learn_sampler #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Sampled access, registered at the end of S3
    input wire              in_valid,
    input wire [       3:0] in_cls,
    input wire [       4:0] in_row_set,
    input wire [38-SET_W:0] in_tag,
    input wire              in_buf,
    input wire              in_last,

    // Outcome in P2
    output wire       out_valid,
    output wire [3:0] out_cls,
    output wire       out_buf,
    output wire       out_last,
    output wire       out_reuse,
    output wire [5:0] out_bin
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAG_W = LADDR_W - SET_W;
  localparam SAMPLE_W = 5;
  localparam ROW_ADDR_W = SAMPLE_W + CLS_W;
  localparam ROWS = 1 << ROW_ADDR_W;
  localparam COUNT_W = 8;
  localparam ENTRIES = 4;
  localparam ENTRY_W = 1 + TAG_W + COUNT_W;
  localparam ROW_W = COUNT_W + ENTRIES * ENTRY_W;
  localparam BIN_W = 6;
  localparam [COUNT_W-1:0] FAR = 8'd64;

  // Entry fields
  localparam E_COUNT_LSB = 0;
  localparam E_TAG_LSB = COUNT_W;
  localparam E_VALID = COUNT_W + TAG_W;

  // P1
  reg                      p1_valid_reg;
  reg                      p1_valid_next;
  reg     [ROW_ADDR_W-1:0] p1_addr_reg;
  reg     [ROW_ADDR_W-1:0] p1_addr_next;
  reg     [     TAG_W-1:0] p1_tag_reg;
  reg     [     TAG_W-1:0] p1_tag_next;
  reg                      p1_buf_reg;
  reg                      p1_buf_next;
  reg                      p1_last_reg;
  reg                      p1_last_next;

  // P2
  reg                      p2_valid_reg;
  reg                      p2_valid_next;
  reg     [ROW_ADDR_W-1:0] p2_addr_reg;
  reg     [ROW_ADDR_W-1:0] p2_addr_next;
  reg     [     TAG_W-1:0] p2_tag_reg;
  reg     [     TAG_W-1:0] p2_tag_next;
  reg                      p2_buf_reg;
  reg                      p2_buf_next;
  reg                      p2_last_reg;
  reg                      p2_last_next;
  reg                      p2_row_valid_reg;
  reg                      p2_row_valid_next;
  reg                      p2_fwd_reg;
  reg                      p2_fwd_next;

  // Row written in the previous cycle
  reg     [     ROW_W-1:0] last_row_reg;
  reg     [     ROW_W-1:0] last_row_next;

  // Rows written since the last clear
  reg     [      ROWS-1:0] row_valid_reg;
  reg     [      ROWS-1:0] row_valid_next;

  wire    [     ROW_W-1:0] ram_rd_data;
  reg     [     ROW_W-1:0] row_old;
  reg     [   COUNT_W-1:0] count_new;
  reg     [   ENTRIES-1:0] match;
  reg     [   ENTRIES-1:0] older;
  reg                      hit;
  reg     [   COUNT_W-1:0] hit_count;
  reg     [   COUNT_W-1:0] distance;
  reg     [     BIN_W-1:0] bin;
  reg     [     ROW_W-1:0] row_new;
  reg     [   ENTRY_W-1:0] entry;
  integer                  i;

  atc_ram_1r1w #(
      .DEPTH (ROWS),
      .WIDTH (ROW_W),
      .ADDR_W(ROW_ADDR_W)
  ) u_row_ram (
      .clk    (clk),
      .rd_en  (p1_valid_reg),
      .rd_addr(p1_addr_reg),
      .rd_data(ram_rd_data),
      .wr_en  (p2_valid_reg),
      .wr_addr(p2_addr_reg),
      .wr_data(row_new)
  );

  // P1 capture and RAM read
  always @* begin
    p1_valid_next = in_valid;
    p1_addr_next = {in_row_set, in_cls};
    p1_tag_next = in_tag;
    p1_buf_next = in_buf;
    p1_last_next = in_last;

    p2_valid_next = p1_valid_reg;
    p2_addr_next = p1_addr_reg;
    p2_tag_next = p1_tag_reg;
    p2_buf_next = p1_buf_reg;
    p2_last_next = p1_last_reg;
    p2_row_valid_next = row_valid_reg[p1_addr_reg];

    // The RAM returns the old row when P2 writes the row that P1 reads
    p2_fwd_next = p2_valid_reg & (p2_addr_reg == p1_addr_reg);
  end

  // P2 compare
  always @* begin
    if (p2_fwd_reg) begin
      row_old = last_row_reg;
    end else if (p2_row_valid_reg) begin
      row_old = ram_rd_data;
    end else begin
      row_old = {ROW_W{1'b0}};
    end

    count_new = row_old[ROW_W-1-:COUNT_W] + 1'b1;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      entry = row_old[i*ENTRY_W+:ENTRY_W];
      match[i] = entry[E_VALID] & (entry[E_TAG_LSB+:TAG_W] == p2_tag_reg);
    end
    hit = |match;

    hit_count = {COUNT_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (match[i]) begin
        hit_count = row_old[i*ENTRY_W+E_COUNT_LSB+:COUNT_W];
      end
    end

    // A difference of zero is a distance of 256
    distance = count_new - hit_count;
    if (distance == {COUNT_W{1'b0}} || distance >= FAR) begin
      bin = {BIN_W{1'b1}};
    end else begin
      bin = distance[BIN_W-1:0] - 1'b1;
    end

    // Entry i keeps its place when the hit lies above it
    older[0] = 1'b0;
    for (i = 1; i < ENTRIES; i = i + 1) begin
      older[i] = older[i-1] | match[i-1];
    end

    row_new = row_old;
    row_new[ROW_W-1-:COUNT_W] = count_new;
    row_new[0+:ENTRY_W] = {1'b1, p2_tag_reg, count_new};
    for (i = 1; i < ENTRIES; i = i + 1) begin
      if (!(hit && older[i])) begin
        row_new[i*ENTRY_W+:ENTRY_W] = row_old[(i-1)*ENTRY_W+:ENTRY_W];
      end
    end
  end

  always @* begin
    last_row_next  = row_new;
    row_valid_next = row_valid_reg;
    if (p2_valid_reg) begin
      row_valid_next[p2_addr_reg] = 1'b1;
    end
  end

  assign out_valid = p2_valid_reg;
  assign out_cls   = p2_addr_reg[CLS_W-1:0];
  assign out_buf   = p2_buf_reg;
  assign out_last  = p2_last_reg;
  assign out_reuse = hit;
  assign out_bin   = bin;

  // Control flops
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p2_row_valid_reg <= 1'b0;
      p2_fwd_reg <= 1'b0;
      row_valid_reg <= {ROWS{1'b0}};
    end else begin
      p1_valid_reg <= p1_valid_next;
      p2_valid_reg <= p2_valid_next;
      p2_row_valid_reg <= p2_row_valid_next;
      p2_fwd_reg <= p2_fwd_next;
      row_valid_reg <= row_valid_next;
    end
  end

  // Datapath flops
  always @(posedge clk) begin
    p1_addr_reg  <= p1_addr_next;
    p1_tag_reg   <= p1_tag_next;
    p1_buf_reg   <= p1_buf_next;
    p1_last_reg  <= p1_last_next;
    p2_addr_reg  <= p2_addr_next;
    p2_tag_reg   <= p2_tag_next;
    p2_buf_reg   <= p2_buf_next;
    p2_last_reg  <= p2_last_next;
    last_row_reg <= last_row_next;
  end

endmodule
