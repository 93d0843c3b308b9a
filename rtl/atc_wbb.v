// Write-back buffer for dirty victims and bypassed writes.
// S3 takes an entry and the data unit writes its line and strobes into the
// buffer RAM a few cycles later. Entries whose data has arrived are offered
// to the memory manager oldest first, but never while an older entry of the
// same line is still waiting for its B. The entry frees when its B returns.

module atc_wbb (
    input wire       clk,
    input wire       rst_n,
    input wire [4:0] cfg_wb_cap,

    // Lookups
    input  wire [38:0] s2_lk_laddr,
    output reg         wbb_lk_hit,
    output reg  [ 3:0] wbb_lk_idx,
    output reg         wbb_lk_full,
    output reg         wbb_free_valid,
    output reg  [ 3:0] wbb_free_idx,
    output reg  [15:0] wbb_alloc_ok,

    // S3 bus
    input wire        s3_valid,
    input wire [ 2:0] s3_op,
    input wire [ 3:0] s3_cls,
    input wire [38:0] s3_laddr,
    // Bit 5 is used by read tracker indices only
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 5:0] s3_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ 2:0] s3_kind,
    input wire        s3_evict_dirty,
    input wire [38:0] s3_evict_laddr,
    input wire [ 3:0] s3_wbb_idx,

    // Line data from the data unit
    input wire         wbb_wr_valid,
    input wire [  3:0] wbb_wr_idx,
    input wire [511:0] wbb_wr_data,
    input wire [ 63:0] wbb_wr_strb,

    // Downstream write requests
    output reg          wb_req_valid,
    input  wire         wb_req_ready,
    output reg  [  3:0] wb_req_idx,
    output reg  [ 38:0] wb_req_laddr,
    input  wire         wb_rd_en,
    input  wire [  3:0] wb_rd_idx,
    input  wire         wb_rd_beat,
    output reg  [255:0] wb_rd_data,
    output reg  [ 31:0] wb_rd_strb,
    input  wire         wb_done_valid,
    input  wire [  3:0] wb_done_idx,
    input  wire [  1:0] wb_done_resp,

    // Completions and events
    output reg        wbb_bdone_valid,
    output reg [ 4:0] wbb_bdone_idx,
    output reg [ 1:0] wbb_bdone_resp,
    output reg        wbb_freed,
    output reg        wb_err_evt,
    output reg [38:0] wb_err_laddr,
    output reg        wbb_idle,
    output reg [15:0] wbb_valid
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROW_W = LINE_W + LINE_BYTES;
  localparam COUNT_W = 5;

  // Entry state
  reg [WBB_ENTRIES-1:0] valid_reg;
  reg [WBB_ENTRIES-1:0] valid_next;
  reg [WBB_ENTRIES-1:0] loaded_reg;
  reg [WBB_ENTRIES-1:0] loaded_next;
  reg [WBB_ENTRIES-1:0] issued_reg;
  reg [WBB_ENTRIES-1:0] issued_next;
  reg [WBB_ENTRIES-1:0] victim_reg;
  reg [WBB_ENTRIES-1:0] victim_next;
  reg [LADDR_W-1:0] laddr_reg[0:WBB_ENTRIES-1];
  reg [LADDR_W-1:0] laddr_next[0:WBB_ENTRIES-1];
  reg [CLS_W-1:0] cls_reg[0:WBB_ENTRIES-1];
  reg [CLS_W-1:0] cls_next[0:WBB_ENTRIES-1];
  reg [WR_TRK_W-1:0] trk_reg[0:WBB_ENTRIES-1];
  reg [WR_TRK_W-1:0] trk_next[0:WBB_ENTRIES-1];

  // Age and same-line order
  // Bit j of older_reg[i] is set when entry j was taken before entry i.
  // Bit j of wait_reg[i] is set when entry j is also older and holds the
  // same line. Both are cleared in column n when entry n is taken.
  reg [WBB_ENTRIES-1:0] older_reg[0:WBB_ENTRIES-1];
  reg [WBB_ENTRIES-1:0] older_next[0:WBB_ENTRIES-1];
  reg [WBB_ENTRIES-1:0] wait_reg[0:WBB_ENTRIES-1];
  reg [WBB_ENTRIES-1:0] wait_next[0:WBB_ENTRIES-1];

  // The same-line set of a new entry is built one cycle after S3, from the
  // registered line, to keep the 16 compares off the S3 path. The entry data
  // arrives one cycle after S3 at the earliest, so the entry cannot be
  // offered before the set is in place.
  reg order_pend_reg;
  reg order_pend_next;
  reg [WBB_W-1:0] order_idx_reg;
  reg [WBB_W-1:0] order_idx_next;
  reg [LADDR_W-1:0] order_laddr_reg;
  reg [LADDR_W-1:0] order_laddr_next;

  // Entries held per class
  reg [COUNT_W-1:0] count_reg[0:CLASSES-1];
  reg [COUNT_W-1:0] count_next[0:CLASSES-1];

  reg rd_beat_reg;
  reg rd_beat_next;

  // Allocation
  reg alloc_victim;
  reg alloc_bypass;
  reg alloc;
  reg [LADDR_W-1:0] alloc_laddr;

  // Lookup and issue
  reg [WBB_ENTRIES-1:0] lk_match;
  reg [WBB_ENTRIES-1:0] lk_newest;
  reg [WBB_ENTRIES-1:0] issuable;
  reg [WBB_ENTRIES-1:0] pick;
  reg [WBB_ENTRIES-1:0] same_line;
  reg wb_take;

  // RAM ports
  reg [ROW_W-1:0] ram_wr_data;
  wire [ROW_W-1:0] ram_rd_data;

  integer i;
  integer j;
  integer c;

  // S3 allocation
  // A dirty line that a maintenance clean copies out comes on the S3 bus as
  // KIND_OTHER with s3_evict_dirty, and takes an entry like a victim.
  always @* begin
    alloc_victim = s3_valid && s3_evict_dirty &&
        (s3_kind == KIND_ALLOC || s3_kind == KIND_FULL_WRITE || s3_kind == KIND_OTHER);
    alloc_bypass = s3_valid && s3_kind == KIND_BYPASS && s3_op == OP_WRITE;
    alloc = alloc_victim || alloc_bypass;
    alloc_laddr = alloc_bypass ? s3_laddr : s3_evict_laddr;
  end

  // Line lookup
  always @* begin
    for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
      lk_match[i] = valid_reg[i] && laddr_reg[i] == s2_lk_laddr;
    end

    for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
      lk_newest[i] = lk_match[i];
      for (j = 0; j < WBB_ENTRIES; j = j + 1) begin
        if (lk_match[j] && older_reg[j][i]) begin
          lk_newest[i] = 1'b0;
        end
      end
    end

    wbb_lk_hit  = |lk_match;
    wbb_lk_full = |(lk_newest & victim_reg);
    wbb_lk_idx  = {WBB_W{1'b0}};
    for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
      if (lk_newest[i]) begin
        wbb_lk_idx = wbb_lk_idx | i[WBB_W-1:0];
      end
    end
  end

  // Free entry and class cap
  always @* begin
    wbb_free_valid = ~&valid_reg;
    wbb_free_idx   = {WBB_W{1'b0}};
    for (i = WBB_ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        wbb_free_idx = i[WBB_W-1:0];
      end
    end

    for (c = 0; c < CLASSES; c = c + 1) begin
      wbb_alloc_ok[c] = count_reg[c] < cfg_wb_cap;
    end

    wbb_idle  = ~|valid_reg;
    wbb_valid = valid_reg;
  end

  // Oldest issuable entry
  always @* begin
    for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
      issuable[i] = valid_reg[i] && loaded_reg[i] && !issued_reg[i] && ~|(wait_reg[i] & valid_reg);
    end

    for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
      pick[i] = issuable[i] && ~|(issuable & older_reg[i]);
    end

    wb_req_valid = |issuable;
    wb_req_idx   = {WBB_W{1'b0}};
    for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
      if (pick[i]) begin
        wb_req_idx = wb_req_idx | i[WBB_W-1:0];
      end
    end
    wb_req_laddr = laddr_reg[wb_req_idx];
    wb_take = wb_req_valid && wb_req_ready;
  end

  // Same-line set of the newest entry
  always @* begin
    for (j = 0; j < WBB_ENTRIES; j = j + 1) begin
      same_line[j] = valid_reg[j] && older_reg[order_idx_reg][j] && laddr_reg[j] == order_laddr_reg;
    end
  end

  // B and its events
  always @* begin
    wbb_freed = wb_done_valid;
    wbb_bdone_valid = wb_done_valid && !victim_reg[wb_done_idx];
    wbb_bdone_idx = trk_reg[wb_done_idx];
    wbb_bdone_resp = wb_done_resp;
    wb_err_evt = wb_done_valid && victim_reg[wb_done_idx] && wb_done_resp != RESP_OKAY;
    wb_err_laddr = laddr_reg[wb_done_idx];
  end

  // Entry updates
  always @* begin
    valid_next  = valid_reg;
    loaded_next = loaded_reg;
    issued_next = issued_reg;
    victim_next = victim_reg;
    for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
      laddr_next[i] = laddr_reg[i];
      cls_next[i]   = cls_reg[i];
      trk_next[i]   = trk_reg[i];
      older_next[i] = older_reg[i];
      wait_next[i]  = wait_reg[i];
    end
    order_pend_next  = alloc;
    order_idx_next   = s3_wbb_idx;
    order_laddr_next = alloc_laddr;

    if (order_pend_reg) begin
      wait_next[order_idx_reg] = same_line;
    end

    if (wb_take) begin
      issued_next[wb_req_idx] = 1'b1;
    end

    if (wb_done_valid) begin
      valid_next[wb_done_idx]  = 1'b0;
      loaded_next[wb_done_idx] = 1'b0;
      issued_next[wb_done_idx] = 1'b0;
    end

    if (alloc) begin
      valid_next[s3_wbb_idx] = 1'b1;
      loaded_next[s3_wbb_idx] = 1'b0;
      issued_next[s3_wbb_idx] = 1'b0;
      victim_next[s3_wbb_idx] = alloc_victim;
      laddr_next[s3_wbb_idx] = alloc_laddr;
      cls_next[s3_wbb_idx] = s3_cls;
      trk_next[s3_wbb_idx] = s3_idx[WR_TRK_W-1:0];
      older_next[s3_wbb_idx] = valid_reg;
      for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
        older_next[i][s3_wbb_idx] = 1'b0;
        wait_next[i][s3_wbb_idx]  = 1'b0;
      end
    end

    if (wbb_wr_valid) begin
      loaded_next[wbb_wr_idx] = 1'b1;
    end
  end

  // Class counts
  always @* begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      count_next[c] = count_reg[c];
      if (alloc && s3_cls == c[CLS_W-1:0]) begin
        count_next[c] = count_next[c] + 1'b1;
      end
      if (wb_done_valid && cls_reg[wb_done_idx] == c[CLS_W-1:0]) begin
        count_next[c] = count_next[c] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {WBB_ENTRIES{1'b0}};
      loaded_reg <= {WBB_ENTRIES{1'b0}};
      issued_reg <= {WBB_ENTRIES{1'b0}};
      victim_reg <= {WBB_ENTRIES{1'b0}};
      order_pend_reg <= 1'b0;
      for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
        older_reg[i] <= {WBB_ENTRIES{1'b0}};
        wait_reg[i]  <= {WBB_ENTRIES{1'b0}};
      end
      for (c = 0; c < CLASSES; c = c + 1) begin
        count_reg[c] <= {COUNT_W{1'b0}};
      end
    end else begin
      valid_reg <= valid_next;
      loaded_reg <= loaded_next;
      issued_reg <= issued_next;
      victim_reg <= victim_next;
      order_pend_reg <= order_pend_next;
      for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
        older_reg[i] <= older_next[i];
        wait_reg[i]  <= wait_next[i];
      end
      for (c = 0; c < CLASSES; c = c + 1) begin
        count_reg[c] <= count_next[c];
      end
    end
  end

  // Entry payload
  always @(posedge clk) begin
    for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
      laddr_reg[i] <= laddr_next[i];
      cls_reg[i]   <= cls_next[i];
      trk_reg[i]   <= trk_next[i];
    end
    order_idx_reg <= order_idx_next;
    order_laddr_reg <= order_laddr_next;
    rd_beat_reg <= rd_beat_next;
  end

  // Buffer RAM
  // A victim is a whole line, so its strobes are forced on whatever the data
  // unit drives with it.
  always @* begin
    ram_wr_data  = {wbb_wr_strb | {LINE_BYTES{victim_reg[wbb_wr_idx]}}, wbb_wr_data};

    rd_beat_next = wb_rd_en ? wb_rd_beat : rd_beat_reg;
    if (rd_beat_reg) begin
      wb_rd_data = ram_rd_data[LINE_W-1:M_DATA_W];
      wb_rd_strb = ram_rd_data[ROW_W-1:LINE_W+M_STRB_W];
    end else begin
      wb_rd_data = ram_rd_data[M_DATA_W-1:0];
      wb_rd_strb = ram_rd_data[LINE_W+M_STRB_W-1:LINE_W];
    end
  end

  atc_ram_1r1w #(
      .DEPTH (WBB_ENTRIES),
      .WIDTH (ROW_W),
      .ADDR_W(WBB_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (wb_rd_en),
      .rd_addr(wb_rd_idx),
      .rd_data(ram_rd_data),
      .wr_en  (wbb_wr_valid),
      .wr_addr(wbb_wr_idx),
      .wr_data(ram_wr_data)
  );

endmodule
