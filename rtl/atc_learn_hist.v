// Reuse histograms and the protecting-distance walk of PDP learning. Every
// class has two 64-bin buffers, each in a RAM of its own, so the increment in
// one class's recording buffer and the walk over a frozen buffer never share
// a port. When a class closes an epoch its frozen buffer is queued, and the
// walker reads it one bin a cycle until the running sum covers the programmed
// fraction of the epoch's reuses.

module atc_learn_hist (
    input wire       clk,
    input wire       rst_n,
    input wire       clear,
    input wire [3:0] cfg_cover,

    // Sampled access from P2
    input wire       in_valid,
    input wire [3:0] in_cls,
    input wire       in_buf,
    input wire       in_last,
    input wire       in_reuse,
    input wire [5:0] in_bin,

    // Walk result
    output wire       done_valid,
    output wire [3:0] done_cls,
    output wire [6:0] done_pd,

    // Epoch closed without a reuse
    output wire       empty_valid,
    output wire [3:0] empty_cls
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BUF_ID_W = CLS_W + 1;
  localparam BUFS = 1 << BUF_ID_W;
  localparam BIN_W = 6;
  localparam BINS = 1 << BIN_W;
  localparam COUNT_W = 16;
  localparam TOTAL_W = 16;
  localparam CUM_W = TOTAL_W + 1;
  localparam COVER_W = 4;
  localparam TARGET_W = TOTAL_W + COVER_W;
  localparam PD_W = 7;
  localparam [BIN_W-1:0] LAST_BIN = {BIN_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // H1
  reg                           h1_valid_reg;
  reg                           h1_valid_next;
  reg     [          CLS_W-1:0] h1_cls_reg;
  reg     [          CLS_W-1:0] h1_cls_next;
  reg                           h1_buf_reg;
  reg                           h1_buf_next;
  reg                           h1_last_reg;
  reg                           h1_last_next;
  reg                           h1_reuse_reg;
  reg                           h1_reuse_next;
  reg     [          BIN_W-1:0] h1_bin_reg;
  reg     [          BIN_W-1:0] h1_bin_next;

  // H2
  reg                           h2_valid_reg;
  reg                           h2_valid_next;
  reg     [          CLS_W-1:0] h2_cls_reg;
  reg     [          CLS_W-1:0] h2_cls_next;
  reg                           h2_buf_reg;
  reg                           h2_buf_next;
  reg                           h2_last_reg;
  reg                           h2_last_next;
  reg                           h2_reuse_reg;
  reg                           h2_reuse_next;
  reg     [          BIN_W-1:0] h2_bin_reg;
  reg     [          BIN_W-1:0] h2_bin_next;
  reg                           h2_bin_valid_reg;
  reg                           h2_bin_valid_next;
  reg                           h2_fwd_reg;
  reg                           h2_fwd_next;
  reg     [        COUNT_W-1:0] last_count_reg;
  reg     [        COUNT_W-1:0] last_count_next;

  // Bins written since their buffer was last walked or cleared
  reg     [      BUFS*BINS-1:0] bin_valid_reg;
  reg     [      BUFS*BINS-1:0] bin_valid_next;

  // Per-class totals and frozen buffers
  reg     [CLASSES*TOTAL_W-1:0] rec_total_reg;
  reg     [CLASSES*TOTAL_W-1:0] rec_total_next;
  reg     [CLASSES*TOTAL_W-1:0] frozen_total_reg;
  reg     [CLASSES*TOTAL_W-1:0] frozen_total_next;
  reg     [        CLASSES-1:0] frozen_buf_reg;
  reg     [        CLASSES-1:0] frozen_buf_next;

  // Walk queue in epoch order
  reg     [  CLASSES*CLS_W-1:0] queue_reg;
  reg     [  CLASSES*CLS_W-1:0] queue_next;
  reg     [          CLS_W-1:0] head_reg;
  reg     [          CLS_W-1:0] head_next;
  reg     [          CLS_W-1:0] tail_reg;
  reg     [          CLS_W-1:0] tail_next;
  reg     [            CLS_W:0] queued_reg;
  reg     [            CLS_W:0] queued_next;

  // Walk issue (W0)
  reg                           issue_active_reg;
  reg                           issue_active_next;
  reg     [          BIN_W-1:0] issue_ptr_reg;
  reg     [          BIN_W-1:0] issue_ptr_next;
  reg                           found_early_reg;
  reg                           found_early_next;

  // Walk sum (W1)
  reg                           w1_valid_reg;
  reg                           w1_valid_next;
  reg     [          BIN_W-1:0] w1_bin_reg;
  reg     [          BIN_W-1:0] w1_bin_next;
  reg                           w1_bin_valid_reg;
  reg                           w1_bin_valid_next;
  reg     [       BUF_ID_W-1:0] acc_id_reg;
  reg     [       BUF_ID_W-1:0] acc_id_next;
  reg     [       TARGET_W-1:0] acc_target_reg;
  reg     [       TARGET_W-1:0] acc_target_next;
  reg     [          CUM_W-1:0] acc_cum_reg;
  reg     [          CUM_W-1:0] acc_cum_next;
  reg                           acc_found_reg;
  reg                           acc_found_next;

  // Results
  reg                           done_valid_reg;
  reg                           done_valid_next;
  reg     [          CLS_W-1:0] done_cls_reg;
  reg     [          CLS_W-1:0] done_cls_next;
  reg     [           PD_W-1:0] done_pd_reg;
  reg     [           PD_W-1:0] done_pd_next;
  reg                           empty_valid_reg;
  reg                           empty_valid_next;
  reg     [          CLS_W-1:0] empty_cls_reg;
  reg     [          CLS_W-1:0] empty_cls_next;

  wire    [   BUFS*COUNT_W-1:0] ram_rd_data;
  reg     [           BUFS-1:0] ram_rd_en;
  reg     [     BUFS*BIN_W-1:0] ram_rd_addr;
  reg     [           BUFS-1:0] ram_wr_en;

  reg     [       BUF_ID_W-1:0] h1_id;
  reg     [       BUF_ID_W-1:0] h2_id;
  reg     [        COUNT_W-1:0] count_old;
  reg     [        COUNT_W-1:0] count_new;
  reg                           increment;
  reg     [        TOTAL_W-1:0] total_now;

  reg                           queue_push;
  reg     [          CLS_W-1:0] head_cls;
  reg     [       BUF_ID_W-1:0] head_id;
  reg     [        TOTAL_W-1:0] head_total;
  reg     [       TARGET_W-1:0] head_target;
  reg                           walk_cont;
  reg                           walk_start;
  reg                           walk_rd_en;
  reg     [       BUF_ID_W-1:0] walk_id;
  reg     [          BIN_W-1:0] walk_bin;
  reg     [        COUNT_W-1:0] walk_value;
  reg     [          CUM_W-1:0] walk_sum;
  reg                           walk_take;
  reg                           walk_finish;

  integer                       b;
  integer                       k;

  genvar g;

  // One RAM per class and buffer
  generate
    for (g = 0; g < BUFS; g = g + 1) begin : g_buf
      atc_ram_1r1w #(
          .DEPTH (BINS),
          .WIDTH (COUNT_W),
          .ADDR_W(BIN_W)
      ) u_bin_ram (
          .clk    (clk),
          .rd_en  (ram_rd_en[g]),
          .rd_addr(ram_rd_addr[g*BIN_W+:BIN_W]),
          .rd_data(ram_rd_data[g*COUNT_W+:COUNT_W]),
          .wr_en  (ram_wr_en[g]),
          .wr_addr(h2_bin_reg),
          .wr_data(count_new)
      );
    end
  endgenerate

  // H1 capture and read
  always @* begin
    h1_valid_next = in_valid;
    h1_cls_next = in_cls;
    h1_buf_next = in_buf;
    h1_last_next = in_last;
    h1_reuse_next = in_reuse;
    h1_bin_next = in_bin;

    h1_id = {h1_cls_reg, h1_buf_reg};
    h2_valid_next = h1_valid_reg;
    h2_cls_next = h1_cls_reg;
    h2_buf_next = h1_buf_reg;
    h2_last_next = h1_last_reg;
    h2_reuse_next = h1_reuse_reg;
    h2_bin_next = h1_bin_reg;
    h2_bin_valid_next = bin_valid_reg[{h1_id, h1_bin_reg}];

    // The RAM returns the old count when H2 writes the bin that H1 reads
    h2_id = {h2_cls_reg, h2_buf_reg};
    h2_fwd_next = h2_valid_reg & h2_reuse_reg & (h2_id == h1_id) & (h2_bin_reg == h1_bin_reg);
  end

  // H2 increment and epoch close
  always @* begin
    if (h2_fwd_reg) begin
      count_old = last_count_reg;
    end else if (h2_bin_valid_reg) begin
      count_old = ram_rd_data[h2_id*COUNT_W+:COUNT_W];
    end else begin
      count_old = {COUNT_W{1'b0}};
    end

    increment = h2_valid_reg & h2_reuse_reg;
    if (count_old == COUNT_MAX) begin
      count_new = count_old;
    end else begin
      count_new = count_old + 1'b1;
    end
    last_count_next = count_new;

    total_now = rec_total_reg[h2_cls_reg*TOTAL_W+:TOTAL_W];
    if (increment && count_old != COUNT_MAX) begin
      total_now = total_now + 1'b1;
    end

    rec_total_next = rec_total_reg;
    frozen_total_next = frozen_total_reg;
    frozen_buf_next = frozen_buf_reg;
    queue_push = 1'b0;
    empty_valid_next = 1'b0;
    empty_cls_next = h2_cls_reg;
    if (h2_valid_reg) begin
      if (h2_last_reg) begin
        rec_total_next[h2_cls_reg*TOTAL_W+:TOTAL_W] = {TOTAL_W{1'b0}};
        frozen_total_next[h2_cls_reg*TOTAL_W+:TOTAL_W] = total_now;
        frozen_buf_next[h2_cls_reg] = h2_buf_reg;
        queue_push = (total_now != {TOTAL_W{1'b0}});
        empty_valid_next = (total_now == {TOTAL_W{1'b0}});
      end else begin
        rec_total_next[h2_cls_reg*TOTAL_W+:TOTAL_W] = total_now;
      end
    end
  end

  // W0 issue
  always @* begin
    head_cls = queue_reg[head_reg*CLS_W+:CLS_W];
    head_id = {head_cls, frozen_buf_reg[head_cls]};
    head_total = frozen_total_reg[head_cls*TOTAL_W+:TOTAL_W];

    // Shifted adds instead of a multiplier, cover is only four bits
    head_target = {TARGET_W{1'b0}};
    for (k = 0; k < COVER_W; k = k + 1) begin
      if (cfg_cover[k]) begin
        head_target = head_target + ({{COVER_W{1'b0}}, head_total} << k);
      end
    end

    // A walk that found early has one read of its own still in flight,
    // which W1 drops. The next walk starts in the same cycle.
    walk_cont = issue_active_reg & ~found_early_reg;
    walk_start = ~walk_cont & (queued_reg != {(CLS_W + 1) {1'b0}});
    walk_rd_en = walk_cont | walk_start;
    walk_id = walk_start ? head_id : acc_id_reg;
    walk_bin = walk_start ? {BIN_W{1'b0}} : issue_ptr_reg;

    issue_active_next = walk_rd_en & (walk_bin != LAST_BIN);
    issue_ptr_next = walk_bin + 1'b1;
    w1_valid_next = walk_rd_en;
    w1_bin_next = walk_bin;
    w1_bin_valid_next = bin_valid_reg[{walk_id, walk_bin}];
  end

  // W1 sum and result
  always @* begin
    if (w1_bin_valid_reg) begin
      walk_value = ram_rd_data[acc_id_reg*COUNT_W+:COUNT_W];
    end else begin
      walk_value = {COUNT_W{1'b0}};
    end
    walk_sum = acc_cum_reg + {{(CUM_W - COUNT_W) {1'b0}}, walk_value};
    walk_take = w1_valid_reg & ~acc_found_reg;

    // The last bin always ends the walk, since the sum there is the total
    walk_finish = walk_take & (({walk_sum, 4'b0000} >= {{(CUM_W + 4 - TARGET_W) {1'b0}}, acc_target_reg})
        | (w1_bin_reg == LAST_BIN));

    acc_id_next = acc_id_reg;
    acc_target_next = acc_target_reg;
    acc_cum_next = walk_take ? walk_sum : acc_cum_reg;
    acc_found_next = acc_found_reg | walk_finish;
    found_early_next = walk_finish & (w1_bin_reg != LAST_BIN);
    done_valid_next = walk_finish;
    done_cls_next = acc_id_reg[BUF_ID_W-1:1];
    done_pd_next = {1'b0, w1_bin_reg} + 1'b1;

    if (walk_start) begin
      acc_id_next = head_id;
      acc_target_next = head_target;
      acc_cum_next = {CUM_W{1'b0}};
      acc_found_next = 1'b0;
    end
  end

  // Walk queue
  always @* begin
    queue_next = queue_reg;
    head_next  = head_reg;
    tail_next  = tail_reg;
    if (queue_push) begin
      queue_next[tail_reg*CLS_W+:CLS_W] = h2_cls_reg;
      tail_next = tail_reg + 1'b1;
    end
    if (walk_start) begin
      head_next = head_reg + 1'b1;
    end
    queued_next = queued_reg + {{CLS_W{1'b0}}, queue_push} - {{CLS_W{1'b0}}, walk_start};
  end

  // RAM ports and bin valid bits
  always @* begin
    ram_rd_en = {BUFS{1'b0}};
    ram_wr_en = {BUFS{1'b0}};
    ram_rd_addr = {BUFS{h1_bin_reg}};
    bin_valid_next = bin_valid_reg;
    for (b = 0; b < BUFS; b = b + 1) begin
      if (walk_rd_en && walk_id == b[BUF_ID_W-1:0]) begin
        ram_rd_en[b] = 1'b1;
        ram_rd_addr[b*BIN_W+:BIN_W] = walk_bin;
      end else if (h1_valid_reg && h1_reuse_reg && h1_id == b[BUF_ID_W-1:0]) begin
        ram_rd_en[b] = 1'b1;
      end
      if (increment && h2_id == b[BUF_ID_W-1:0]) begin
        ram_wr_en[b] = 1'b1;
      end
    end
    if (increment) begin
      bin_valid_next[{h2_id, h2_bin_reg}] = 1'b1;
    end
    if (walk_finish) begin
      bin_valid_next[acc_id_reg*BINS+:BINS] = {BINS{1'b0}};
    end
  end

  assign done_valid  = done_valid_reg;
  assign done_cls    = done_cls_reg;
  assign done_pd     = done_pd_reg;
  assign empty_valid = empty_valid_reg;
  assign empty_cls   = empty_cls_reg;

  // Control flops
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      h1_valid_reg <= 1'b0;
      h2_valid_reg <= 1'b0;
      h2_bin_valid_reg <= 1'b0;
      h2_fwd_reg <= 1'b0;
      bin_valid_reg <= {(BUFS * BINS) {1'b0}};
      rec_total_reg <= {(CLASSES * TOTAL_W) {1'b0}};
      frozen_total_reg <= {(CLASSES * TOTAL_W) {1'b0}};
      frozen_buf_reg <= {CLASSES{1'b0}};
      queue_reg <= {(CLASSES * CLS_W) {1'b0}};
      head_reg <= {CLS_W{1'b0}};
      tail_reg <= {CLS_W{1'b0}};
      queued_reg <= {(CLS_W + 1) {1'b0}};
      issue_active_reg <= 1'b0;
      issue_ptr_reg <= {BIN_W{1'b0}};
      found_early_reg <= 1'b0;
      w1_valid_reg <= 1'b0;
      w1_bin_valid_reg <= 1'b0;
      acc_id_reg <= {BUF_ID_W{1'b0}};
      acc_target_reg <= {TARGET_W{1'b0}};
      acc_cum_reg <= {CUM_W{1'b0}};
      acc_found_reg <= 1'b0;
      done_valid_reg <= 1'b0;
      empty_valid_reg <= 1'b0;
    end else begin
      h1_valid_reg <= h1_valid_next;
      h2_valid_reg <= h2_valid_next;
      h2_bin_valid_reg <= h2_bin_valid_next;
      h2_fwd_reg <= h2_fwd_next;
      bin_valid_reg <= bin_valid_next;
      rec_total_reg <= rec_total_next;
      frozen_total_reg <= frozen_total_next;
      frozen_buf_reg <= frozen_buf_next;
      queue_reg <= queue_next;
      head_reg <= head_next;
      tail_reg <= tail_next;
      queued_reg <= queued_next;
      issue_active_reg <= issue_active_next;
      issue_ptr_reg <= issue_ptr_next;
      found_early_reg <= found_early_next;
      w1_valid_reg <= w1_valid_next;
      w1_bin_valid_reg <= w1_bin_valid_next;
      acc_id_reg <= acc_id_next;
      acc_target_reg <= acc_target_next;
      acc_cum_reg <= acc_cum_next;
      acc_found_reg <= acc_found_next;
      done_valid_reg <= done_valid_next;
      empty_valid_reg <= empty_valid_next;
    end
  end

  // Datapath flops
  always @(posedge clk) begin
    h1_cls_reg <= h1_cls_next;
    h1_buf_reg <= h1_buf_next;
    h1_last_reg <= h1_last_next;
    h1_reuse_reg <= h1_reuse_next;
    h1_bin_reg <= h1_bin_next;
    h2_cls_reg <= h2_cls_next;
    h2_buf_reg <= h2_buf_next;
    h2_last_reg <= h2_last_next;
    h2_reuse_reg <= h2_reuse_next;
    h2_bin_reg <= h2_bin_next;
    last_count_reg <= last_count_next;
    w1_bin_reg <= w1_bin_next;
    done_cls_reg <= done_cls_next;
    done_pd_reg <= done_pd_next;
    empty_cls_reg <= empty_cls_next;
  end

endmodule
