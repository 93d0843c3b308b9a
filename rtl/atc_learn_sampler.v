// Reuse-distance sampler of PDP learning. Each (sampled set, class) pair owns
// one RAM row with an access count and 16 slots of partial tag and count. A
// sampled access reads its row in P1, P2 registers the row with the writes of
// the two accesses ahead forwarded into it, and P3 compares all slots at once,
// finds the reuse distance and writes the row back. After reset and on clear
// a counter of its own writes every row empty, one a cycle.

module atc_learn_sampler (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Sampled access, registered at the end of S3
    input wire        in_valid,
    input wire [ 3:0] in_cls,
    input wire [ 4:0] in_row_set,
    input wire [11:0] in_ptag,
    input wire        in_buf,
    input wire        in_last,

    // Outcome in P3
    output wire       out_valid,
    output wire [3:0] out_cls,
    output wire       out_buf,
    output wire       out_last,
    output wire       out_reuse,
    output wire [5:0] out_bin,

    // Rows still being cleared
    output wire busy
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SAMPLE_W = 5;
  localparam ROW_ADDR_W = SAMPLE_W + CLS_W;
  localparam ROWS = 1 << ROW_ADDR_W;
  localparam [ROW_ADDR_W-1:0] LAST_ROW = ROWS - 1;
  localparam PTAG_W = 12;
  localparam COUNT_W = 8;
  localparam SLOTS = 16;
  localparam SLOT_IDX_W = 4;
  localparam SLOT_W = 1 + PTAG_W + COUNT_W;
  localparam ROW_W = SLOTS * SLOT_W + COUNT_W;
  localparam BIN_W = 6;

  // One access in four is sampled, into the slot named by count bits [5:2]
  localparam SAMPLE_SHIFT = 2;

  // Row fields
  localparam ROW_COUNT_LSB = SLOTS * SLOT_W;
  localparam S_COUNT_LSB = 0;
  localparam S_PTAG_LSB = COUNT_W;
  localparam S_VALID = COUNT_W + PTAG_W;

  // P1
  reg                      p1_valid_reg;
  reg                      p1_valid_next;
  reg     [ROW_ADDR_W-1:0] p1_addr_reg;
  reg     [ROW_ADDR_W-1:0] p1_addr_next;
  reg     [    PTAG_W-1:0] p1_ptag_reg;
  reg     [    PTAG_W-1:0] p1_ptag_next;
  reg                      p1_buf_reg;
  reg                      p1_buf_next;
  reg                      p1_last_reg;
  reg                      p1_last_next;

  // P2
  reg                      p2_valid_reg;
  reg                      p2_valid_next;
  reg     [ROW_ADDR_W-1:0] p2_addr_reg;
  reg     [ROW_ADDR_W-1:0] p2_addr_next;
  reg     [    PTAG_W-1:0] p2_ptag_reg;
  reg     [    PTAG_W-1:0] p2_ptag_next;
  reg                      p2_buf_reg;
  reg                      p2_buf_next;
  reg                      p2_last_reg;
  reg                      p2_last_next;
  reg                      p2_fwd_new_reg;
  reg                      p2_fwd_new_next;
  reg                      p2_fwd_last_reg;
  reg                      p2_fwd_last_next;

  // P3
  reg                      p3_valid_reg;
  reg                      p3_valid_next;
  reg     [ROW_ADDR_W-1:0] p3_addr_reg;
  reg     [ROW_ADDR_W-1:0] p3_addr_next;
  reg     [    PTAG_W-1:0] p3_ptag_reg;
  reg     [    PTAG_W-1:0] p3_ptag_next;
  reg                      p3_buf_reg;
  reg                      p3_buf_next;
  reg                      p3_last_reg;
  reg                      p3_last_next;
  reg     [     ROW_W-1:0] p3_row_reg;
  reg     [     ROW_W-1:0] p3_row_next;

  // Row written by P3 in the previous cycle
  reg     [     ROW_W-1:0] last_row_reg;
  reg     [     ROW_W-1:0] last_row_next;

  // Clear sweep
  reg                      clear_busy_reg;
  reg                      clear_busy_next;
  reg     [ROW_ADDR_W-1:0] clear_row_reg;
  reg     [ROW_ADDR_W-1:0] clear_row_next;

  wire    [     ROW_W-1:0] ram_rd_data;
  wire                     ram_wr_en;
  wire    [ROW_ADDR_W-1:0] ram_wr_addr;
  wire    [     ROW_W-1:0] ram_wr_data;

  reg     [   COUNT_W-1:0] count_old;
  reg     [   COUNT_W-1:0] count_new;
  reg     [SLOT_IDX_W-1:0] newest;
  reg     [     SLOTS-1:0] match;
  reg     [     SLOTS-1:0] take;
  reg     [SLOT_IDX_W-1:0] age;
  reg     [SLOT_IDX_W-1:0] age_other;
  reg                      newer_match;
  reg                      reuse;
  reg     [     BIN_W-1:0] taken_count;
  reg     [     BIN_W-1:0] bin;
  reg                      insert;
  reg     [     ROW_W-1:0] row_new;
  reg     [    SLOT_W-1:0] slot;
  integer                  j;
  integer                  k;

  atc_ram_1r1w #(
      .DEPTH (ROWS),
      .WIDTH (ROW_W),
      .ADDR_W(ROW_ADDR_W)
  ) u_row_ram (
      .clk    (clk),
      .rd_en  (p1_valid_reg),
      .rd_addr(p1_addr_reg),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // P1 capture, RAM read and forward selects
  always @* begin
    p1_valid_next = in_valid;
    p1_addr_next = {in_row_set, in_cls};
    p1_ptag_next = in_ptag;
    p1_buf_next = in_buf;
    p1_last_next = in_last;

    p2_valid_next = p1_valid_reg;
    p2_addr_next = p1_addr_reg;
    p2_ptag_next = p1_ptag_reg;
    p2_buf_next = p1_buf_reg;
    p2_last_next = p1_last_reg;

    // The RAM read misses the writes of P3 in this cycle and the next, so we
    // note now which of the two P2 has to take instead
    p2_fwd_new_next = p2_valid_reg & (p2_addr_reg == p1_addr_reg);
    p2_fwd_last_next = p3_valid_reg & (p3_addr_reg == p1_addr_reg);
  end

  // P2 row capture
  always @* begin
    p3_valid_next = p2_valid_reg;
    p3_addr_next  = p2_addr_reg;
    p3_ptag_next  = p2_ptag_reg;
    p3_buf_next   = p2_buf_reg;
    p3_last_next  = p2_last_reg;

    if (p2_fwd_new_reg) begin
      p3_row_next = row_new;
    end else if (p2_fwd_last_reg) begin
      p3_row_next = last_row_reg;
    end else begin
      p3_row_next = ram_rd_data;
    end
  end

  // P3 compare
  always @* begin
    count_old = p3_row_reg[ROW_COUNT_LSB+:COUNT_W];
    count_new = count_old + 1'b1;
    newest = count_old[SAMPLE_SHIFT+:SLOT_IDX_W];

    for (j = 0; j < SLOTS; j = j + 1) begin
      slot = p3_row_reg[j*SLOT_W+:SLOT_W];
      match[j] = slot[S_VALID] & (slot[S_PTAG_LSB+:PTAG_W] == p3_ptag_reg);
    end
    reuse = |match;

    // Slots are written in index order, so slot newest - a is a samples old.
    // A match is taken unless a younger slot matches too.
    for (j = 0; j < SLOTS; j = j + 1) begin
      age = newest - j[SLOT_IDX_W-1:0];
      newer_match = 1'b0;
      for (k = 0; k < SLOTS; k = k + 1) begin
        age_other = newest - k[SLOT_IDX_W-1:0];
        if (age_other < age) begin
          newer_match = newer_match | match[k];
        end
      end
      take[j] = match[j] & ~newer_match;
    end

    // Distances run from 1 to 64, so bin d - 1 = n - n_slot fits in six bits
    taken_count = {BIN_W{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      taken_count = taken_count | ({BIN_W{take[j]}} & p3_row_reg[j*SLOT_W+S_COUNT_LSB+:BIN_W]);
    end
    bin = count_old[BIN_W-1:0] - taken_count;

    // Row write-back
    insert = (count_new[SAMPLE_SHIFT-1:0] == {SAMPLE_SHIFT{1'b0}});
    row_new = p3_row_reg;
    row_new[ROW_COUNT_LSB+:COUNT_W] = count_new;
    for (j = 0; j < SLOTS; j = j + 1) begin
      if (take[j]) begin
        row_new[j*SLOT_W+S_VALID] = 1'b0;
      end
      if (insert && count_new[SAMPLE_SHIFT+:SLOT_IDX_W] == j[SLOT_IDX_W-1:0]) begin
        row_new[j*SLOT_W+:SLOT_W] = {1'b1, p3_ptag_reg, count_new};
      end
    end
    last_row_next = row_new;
  end

  // Clear sweep, one row a cycle
  always @* begin
    clear_row_next  = clear_row_reg;
    clear_busy_next = clear_busy_reg;
    if (clear_busy_reg) begin
      clear_row_next  = clear_row_reg + 1'b1;
      clear_busy_next = (clear_row_reg != LAST_ROW);
    end
  end

  // Accesses never overlap the sweep, because the port stays closed
  assign ram_wr_en = p3_valid_reg | clear_busy_reg;
  assign ram_wr_addr = clear_busy_reg ? clear_row_reg : p3_addr_reg;
  assign ram_wr_data = clear_busy_reg ? {ROW_W{1'b0}} : row_new;

  assign out_valid = p3_valid_reg;
  assign out_cls = p3_addr_reg[CLS_W-1:0];
  assign out_buf = p3_buf_reg;
  assign out_last = p3_last_reg;
  assign out_reuse = reuse;
  assign out_bin = bin;
  assign busy = clear_busy_reg;

  // Control flops
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p2_fwd_new_reg <= 1'b0;
      p2_fwd_last_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
      clear_busy_reg <= 1'b1;
      clear_row_reg <= {ROW_ADDR_W{1'b0}};
    end else begin
      p1_valid_reg <= p1_valid_next;
      p2_valid_reg <= p2_valid_next;
      p2_fwd_new_reg <= p2_fwd_new_next;
      p2_fwd_last_reg <= p2_fwd_last_next;
      p3_valid_reg <= p3_valid_next;
      clear_busy_reg <= clear_busy_next;
      clear_row_reg <= clear_row_next;
    end
  end

  // Datapath flops
  always @(posedge clk) begin
    p1_addr_reg  <= p1_addr_next;
    p1_ptag_reg  <= p1_ptag_next;
    p1_buf_reg   <= p1_buf_next;
    p1_last_reg  <= p1_last_next;
    p2_addr_reg  <= p2_addr_next;
    p2_ptag_reg  <= p2_ptag_next;
    p2_buf_reg   <= p2_buf_next;
    p2_last_reg  <= p2_last_next;
    p3_addr_reg  <= p3_addr_next;
    p3_ptag_reg  <= p3_ptag_next;
    p3_buf_reg   <= p3_buf_next;
    p3_last_reg  <= p3_last_next;
    p3_row_reg   <= p3_row_next;
    last_row_reg <= last_row_next;
  end

endmodule
