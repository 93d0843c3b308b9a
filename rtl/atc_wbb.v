// Write-back buffer for dirty victims, cleaned lines and bypassed writes.
// S3 takes an entry and the data unit writes its line and strobes into the
// buffer RAM a few cycles later. Loaded entries are offered to the memory
// manager oldest first, but never while an older entry of the same line still
// waits for its B. The RAM read port is shared round-robin between the W
// beats and copies of whole entries into MSHRs. An entry leaves the CAM after
// its B once no copy and no tag-missing lookup in S2 or S3 needs it.

module atc_wbb #(
    parameter ENTRIES = 16,
    parameter ENTRY_W = 4,
    parameter LINE_ADDR_W = 39
) (
    input wire       clk,
    input wire       rst_n,
    input wire [4:0] cfg_wb_cap,
    input wire [4:0] cfg_wb_maint,

    // Issue into S1, to know what sits in S2
    input wire       iss_valid,
    input wire [2:0] iss_op,

    // Lookups
    input  wire [LINE_ADDR_W-1:0] s2_lk_laddr,
    input  wire                   s2_tag_hit,
    output reg                    wbb_lk_hit,
    output reg  [    ENTRY_W-1:0] wbb_lk_idx,
    output reg                    wbb_lk_full,
    output reg                    wbb_free_valid,
    output reg  [    ENTRY_W-1:0] wbb_free_idx,
    output reg  [           15:0] wbb_alloc_ok,
    output reg                    wbb_maint_ok,

    // S3 bus
    input wire                   s3_valid,
    input wire [            2:0] s3_op,
    input wire [            3:0] s3_cls,
    input wire [LINE_ADDR_W-1:0] s3_laddr,
    // Bit 5 is used by read tracker indices only
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [            5:0] s3_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [            2:0] s3_kind,
    input wire                   s3_evict_dirty,
    input wire [LINE_ADDR_W-1:0] s3_evict_laddr,
    input wire [    ENTRY_W-1:0] s3_wbb_idx,
    input wire                   s3_copy,
    input wire [    ENTRY_W-1:0] s3_copy_idx,

    // Line data from the data unit
    input wire               wbb_wr_valid,
    input wire [ENTRY_W-1:0] wbb_wr_idx,
    input wire [      511:0] wbb_wr_data,
    input wire [       63:0] wbb_wr_strb,

    // Copies into MSHRs
    input  wire               wbcp_req_valid,
    output reg                wbcp_req_ready,
    input  wire [        4:0] wbcp_req_mshr,
    input  wire [ENTRY_W-1:0] wbcp_req_wbb,
    output reg                wbcp_valid,
    output reg  [        4:0] wbcp_mshr,
    output reg  [      511:0] wbcp_data,

    // Downstream write requests
    output reg                    wb_req_valid,
    input  wire                   wb_req_ready,
    output reg  [    ENTRY_W-1:0] wb_req_idx,
    output reg  [LINE_ADDR_W-1:0] wb_req_laddr,
    input  wire                   wb_rd_en,
    output reg                    wb_rd_ready,
    input  wire [    ENTRY_W-1:0] wb_rd_idx,
    input  wire                   wb_rd_beat,
    output reg  [          255:0] wb_rd_data,
    output reg  [           31:0] wb_rd_strb,
    input  wire                   wb_done_valid,
    input  wire [    ENTRY_W-1:0] wb_done_idx,
    input  wire [            1:0] wb_done_resp,

    // Completions and events
    output reg                   wbb_bdone_valid,
    output reg [            4:0] wbb_bdone_idx,
    output reg [            1:0] wbb_bdone_resp,
    output reg                   wbb_freed,
    output reg                   wb_err_evt,
    output reg [LINE_ADDR_W-1:0] wb_err_laddr,
    output reg                   wbb_idle,
    output reg [    ENTRIES-1:0] wbb_valid,
    output reg [    ENTRIES-1:0] wbb_unacked
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROW_W = LINE_W + LINE_BYTES;
  localparam COUNT_W = 5;

  // Entry state
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] valid_next;
  reg [ENTRIES-1:0] loaded_reg;
  reg [ENTRIES-1:0] loaded_next;
  reg [ENTRIES-1:0] issued_reg;
  reg [ENTRIES-1:0] issued_next;
  reg [ENTRIES-1:0] acked_reg;
  reg [ENTRIES-1:0] acked_next;
  reg [ENTRIES-1:0] copy_pend_reg;
  reg [ENTRIES-1:0] copy_pend_next;
  reg [ENTRIES-1:0] victim_reg;
  reg [ENTRIES-1:0] victim_next;
  reg [ENTRIES-1:0] maint_reg;
  reg [ENTRIES-1:0] maint_next;
  reg [LINE_ADDR_W-1:0] laddr_reg[0:ENTRIES-1];
  reg [LINE_ADDR_W-1:0] laddr_next[0:ENTRIES-1];
  reg [CLS_W-1:0] cls_reg[0:ENTRIES-1];
  reg [CLS_W-1:0] cls_next[0:ENTRIES-1];
  reg [WR_TRK_W-1:0] trk_reg[0:ENTRIES-1];
  reg [WR_TRK_W-1:0] trk_next[0:ENTRIES-1];

  // Age and same-line order
  // Bit j of older_reg[i] is set when entry j was taken before entry i.
  // Bit j of wait_reg[i] is set when entry j is also older and holds the
  // same line. Both are cleared in column n when entry n is taken.
  reg [ENTRIES-1:0] older_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] older_next[0:ENTRIES-1];
  reg [ENTRIES-1:0] wait_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] wait_next[0:ENTRIES-1];

  // The same-line set of a new entry is built one cycle after S3, from the
  // registered line, to keep the compares off the S3 path. The entry data
  // arrives one cycle after S3 at the earliest, so the entry cannot be
  // offered before the set is in place.
  reg order_pend_reg;
  reg order_pend_next;
  reg [ENTRY_W-1:0] order_idx_reg;
  reg [ENTRY_W-1:0] order_idx_next;
  reg [LINE_ADDR_W-1:0] order_laddr_reg;
  reg [LINE_ADDR_W-1:0] order_laddr_next;

  // Entries held by each class and by maintenance
  reg [COUNT_W-1:0] count_reg[0:CLASSES-1];
  reg [COUNT_W-1:0] count_next[0:CLASSES-1];
  reg [COUNT_W-1:0] class_total_reg;
  reg [COUNT_W-1:0] class_total_next;
  reg [COUNT_W-1:0] maint_count_reg;
  reg [COUNT_W-1:0] maint_count_next;

  // Lookups in S2 and S3
  reg s2_valid_reg;
  reg s2_lookup_reg;
  reg [ENTRIES-1:0] s3_hold_reg;

  // Read port
  reg rd_beat_reg;
  reg rd_beat_next;
  reg copy_turn_reg;
  reg copy_turn_next;
  reg wbcp_valid_reg;
  reg [MSHR_W-1:0] wbcp_mshr_reg;

  reg wbb_freed_reg;

  // Allocation
  reg alloc_victim;
  reg alloc_bypass;
  reg alloc;
  reg alloc_maint;
  reg [LINE_ADDR_W-1:0] alloc_laddr;
  reg copy_start;

  // Lookup and issue
  reg [ENTRIES-1:0] lk_match;
  reg [ENTRIES-1:0] lk_newest;
  reg [ENTRIES-1:0] unacked;
  reg [ENTRIES-1:0] issuable;
  reg [ENTRIES-1:0] pick;
  reg [ENTRIES-1:0] same_line;
  reg wb_take;

  // Release
  reg [ENTRIES-1:0] acked_now;
  reg [ENTRIES-1:0] hold_s2;
  reg [ENTRIES-1:0] hold_s3;
  reg [ENTRIES-1:0] copy_hold;
  reg [ENTRIES-1:0] releasable;
  reg release_any;
  reg [ENTRY_W-1:0] release_idx;
  reg release_maint;
  reg [CLS_W-1:0] release_cls;

  // Read port requests and grants
  reg copy_want;
  reg copy_grant;
  reg beat_grant;

  // RAM ports
  reg [ROW_W-1:0] ram_wr_data;
  wire [ROW_W-1:0] ram_rd_data;
  reg ram_rd_en;
  reg [ENTRY_W-1:0] ram_rd_addr;

  integer i;
  integer j;
  integer c;

  // S3 allocation
  // A dirty line that a maintenance clean copies out comes on the S3 bus as
  // KIND_OTHER with s3_evict_dirty, takes an entry like a victim and is
  // charged to maintenance.
  always @* begin
    alloc_victim = s3_valid && s3_evict_dirty &&
        (s3_kind == KIND_ALLOC || s3_kind == KIND_FULL_WRITE || s3_kind == KIND_OTHER);
    alloc_bypass = s3_valid && s3_kind == KIND_BYPASS && s3_op == OP_WRITE;
    alloc = alloc_victim || alloc_bypass;
    alloc_maint = s3_op == OP_MAINT;
    alloc_laddr = alloc_bypass ? s3_laddr : s3_evict_laddr;
    copy_start = s3_valid && s3_copy &&
        (s3_kind == KIND_ALLOC || (s3_kind == KIND_BYPASS && s3_op == OP_READ));
  end

  // Line lookup
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      lk_match[i] = valid_reg[i] && laddr_reg[i] == s2_lk_laddr;
    end

    for (i = 0; i < ENTRIES; i = i + 1) begin
      lk_newest[i] = lk_match[i];
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (lk_match[j] && older_reg[j][i]) begin
          lk_newest[i] = 1'b0;
        end
      end
    end

    wbb_lk_hit  = |lk_match;
    wbb_lk_full = |(lk_newest & victim_reg);
    wbb_lk_idx  = {ENTRY_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (lk_newest[i]) begin
        wbb_lk_idx = wbb_lk_idx | i[ENTRY_W-1:0];
      end
    end
  end

  // Free entry, class caps and the maintenance partition
  // A lowered cap or partition takes no entry away, so a count may stand
  // above its limit until enough entries leave.
  always @* begin
    wbb_free_valid = ~&valid_reg;
    wbb_free_idx   = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        wbb_free_idx = i[ENTRY_W-1:0];
      end
    end

    for (c = 0; c < CLASSES; c = c + 1) begin
      wbb_alloc_ok[c] = wbb_free_valid && count_reg[c] < cfg_wb_cap &&
          {1'b0, class_total_reg} + {1'b0, cfg_wb_maint} < ENTRIES;
    end
    wbb_maint_ok = wbb_free_valid && maint_count_reg < cfg_wb_maint;

    wbb_idle = ~|valid_reg;
    wbb_valid = valid_reg;
    wbb_unacked = valid_reg & ~acked_reg;
  end

  // Oldest issuable entry
  always @* begin
    unacked = valid_reg & ~acked_reg;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      issuable[i] = valid_reg[i] && loaded_reg[i] && !issued_reg[i] && ~|(wait_reg[i] & unacked);
    end

    for (i = 0; i < ENTRIES; i = i + 1) begin
      pick[i] = issuable[i] && ~|(issuable & older_reg[i]);
    end

    wb_req_valid = |issuable;
    wb_req_idx   = {ENTRY_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (pick[i]) begin
        wb_req_idx = wb_req_idx | i[ENTRY_W-1:0];
      end
    end
    wb_req_laddr = laddr_reg[wb_req_idx];
    wb_take = wb_req_valid && wb_req_ready;
  end

  // Same-line set of the newest entry
  always @* begin
    for (j = 0; j < ENTRIES; j = j + 1) begin
      same_line[j] = valid_reg[j] && older_reg[order_idx_reg][j] && laddr_reg[j] == order_laddr_reg;
    end
  end

  // Release
  // A lookup that missed in the tags and matched an entry may copy it in S3,
  // so the entry stays while the lookup is in S2 or S3. A lookup that hit in
  // a way ignores the entry, which keeps a line that is read often from
  // holding its entry for ever. An S3 copy that follows an eviction in the
  // cycle ahead did not match in S2 and is caught through s3_copy_idx. An
  // entry with nothing holding it leaves in the cycle of its B.
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      acked_now[i] = acked_reg[i] || (wb_done_valid && wb_done_idx == i[ENTRY_W-1:0]);
      hold_s2[i]   = s2_valid_reg && s2_lookup_reg && lk_match[i] && !s2_tag_hit;
      hold_s3[i]   = s3_hold_reg[i] && s3_valid && s3_kind != KIND_HIT;
      copy_hold[i] = copy_pend_reg[i] || (copy_start && s3_copy_idx == i[ENTRY_W-1:0]);
    end
    releasable  = valid_reg & acked_now & ~copy_hold & ~hold_s2 & ~hold_s3;

    // One release a cycle, lowest entry first
    release_any = |releasable;
    release_idx = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (releasable[i]) begin
        release_idx = i[ENTRY_W-1:0];
      end
    end
    release_maint = maint_reg[release_idx];
    release_cls   = cls_reg[release_idx];
  end

  // Read port, round-robin between W beats and copies
  // A copy waits for its entry's data, which the data unit writes a few
  // cycles after the S3 that took the entry.
  always @* begin
    copy_want = wbcp_req_valid && loaded_reg[wbcp_req_wbb];
    copy_grant = copy_want && (!wb_rd_en || copy_turn_reg);
    beat_grant = wb_rd_en && !copy_grant;
    wbcp_req_ready = copy_grant;
    wb_rd_ready = beat_grant;
    ram_rd_en = copy_grant || beat_grant;
    ram_rd_addr = copy_grant ? wbcp_req_wbb : wb_rd_idx;

    copy_turn_next = copy_turn_reg;
    if (copy_grant) begin
      copy_turn_next = 1'b0;
    end else if (beat_grant) begin
      copy_turn_next = 1'b1;
    end
  end

  // B and its events
  always @* begin
    wbb_freed = wbb_freed_reg;
    wbb_bdone_valid = wb_done_valid && !victim_reg[wb_done_idx];
    wbb_bdone_idx = trk_reg[wb_done_idx];
    wbb_bdone_resp = wb_done_resp;
    wb_err_evt = wb_done_valid && victim_reg[wb_done_idx] && wb_done_resp != RESP_OKAY;
    wb_err_laddr = laddr_reg[wb_done_idx];
  end

  // Entry updates
  always @* begin
    valid_next = valid_reg;
    loaded_next = loaded_reg;
    issued_next = issued_reg;
    acked_next = acked_reg;
    copy_pend_next = copy_pend_reg;
    victim_next = victim_reg;
    maint_next = maint_reg;
    for (i = 0; i < ENTRIES; i = i + 1) begin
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
      acked_next[wb_done_idx] = 1'b1;
    end

    if (copy_grant) begin
      copy_pend_next[wbcp_req_wbb] = 1'b0;
    end
    if (copy_start) begin
      copy_pend_next[s3_copy_idx] = 1'b1;
    end

    if (release_any) begin
      valid_next[release_idx]  = 1'b0;
      loaded_next[release_idx] = 1'b0;
      issued_next[release_idx] = 1'b0;
      acked_next[release_idx]  = 1'b0;
    end

    if (alloc) begin
      valid_next[s3_wbb_idx] = 1'b1;
      loaded_next[s3_wbb_idx] = 1'b0;
      issued_next[s3_wbb_idx] = 1'b0;
      acked_next[s3_wbb_idx] = 1'b0;
      victim_next[s3_wbb_idx] = alloc_victim;
      maint_next[s3_wbb_idx] = alloc_maint;
      laddr_next[s3_wbb_idx] = alloc_laddr;
      cls_next[s3_wbb_idx] = s3_cls;
      trk_next[s3_wbb_idx] = s3_idx[WR_TRK_W-1:0];
      older_next[s3_wbb_idx] = valid_reg;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        older_next[i][s3_wbb_idx] = 1'b0;
        wait_next[i][s3_wbb_idx]  = 1'b0;
      end
    end

    if (wbb_wr_valid) begin
      loaded_next[wbb_wr_idx] = 1'b1;
    end
  end

  // Class and maintenance counts
  always @* begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      count_next[c] = count_reg[c];
      if (alloc && !alloc_maint && s3_cls == c[CLS_W-1:0]) begin
        count_next[c] = count_next[c] + 1'b1;
      end
      if (release_any && !release_maint && release_cls == c[CLS_W-1:0]) begin
        count_next[c] = count_next[c] - 1'b1;
      end
    end

    class_total_next = class_total_reg;
    maint_count_next = maint_count_reg;
    if (alloc && alloc_maint) begin
      maint_count_next = maint_count_next + 1'b1;
    end
    if (alloc && !alloc_maint) begin
      class_total_next = class_total_next + 1'b1;
    end
    if (release_any && release_maint) begin
      maint_count_next = maint_count_next - 1'b1;
    end
    if (release_any && !release_maint) begin
      class_total_next = class_total_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      loaded_reg <= {ENTRIES{1'b0}};
      issued_reg <= {ENTRIES{1'b0}};
      acked_reg <= {ENTRIES{1'b0}};
      copy_pend_reg <= {ENTRIES{1'b0}};
      victim_reg <= {ENTRIES{1'b0}};
      maint_reg <= {ENTRIES{1'b0}};
      order_pend_reg <= 1'b0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        older_reg[i] <= {ENTRIES{1'b0}};
        wait_reg[i]  <= {ENTRIES{1'b0}};
      end
      for (c = 0; c < CLASSES; c = c + 1) begin
        count_reg[c] <= {COUNT_W{1'b0}};
      end
      class_total_reg <= {COUNT_W{1'b0}};
      maint_count_reg <= {COUNT_W{1'b0}};
      s2_valid_reg <= 1'b0;
      s2_lookup_reg <= 1'b0;
      s3_hold_reg <= {ENTRIES{1'b0}};
      copy_turn_reg <= 1'b0;
      wbcp_valid_reg <= 1'b0;
      wbb_freed_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      loaded_reg <= loaded_next;
      issued_reg <= issued_next;
      acked_reg <= acked_next;
      copy_pend_reg <= copy_pend_next;
      victim_reg <= victim_next;
      maint_reg <= maint_next;
      order_pend_reg <= order_pend_next;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        older_reg[i] <= older_next[i];
        wait_reg[i]  <= wait_next[i];
      end
      for (c = 0; c < CLASSES; c = c + 1) begin
        count_reg[c] <= count_next[c];
      end
      class_total_reg <= class_total_next;
      maint_count_reg <= maint_count_next;
      s2_valid_reg <= iss_valid;
      s2_lookup_reg <= iss_op == OP_READ || iss_op == OP_WRITE;
      s3_hold_reg <= hold_s2;
      copy_turn_reg <= copy_turn_next;
      wbcp_valid_reg <= copy_grant;
      wbb_freed_reg <= release_any;
    end
  end

  // Entry payload
  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      laddr_reg[i] <= laddr_next[i];
      cls_reg[i]   <= cls_next[i];
      trk_reg[i]   <= trk_next[i];
    end
    order_idx_reg <= order_idx_next;
    order_laddr_reg <= order_laddr_next;
    rd_beat_reg <= rd_beat_next;
    wbcp_mshr_reg <= wbcp_req_mshr;
  end

  // Buffer RAM
  // A victim is a whole line, so its strobes are forced on whatever the data
  // unit drives with it.
  always @* begin
    ram_wr_data  = {wbb_wr_strb | {LINE_BYTES{victim_reg[wbb_wr_idx]}}, wbb_wr_data};

    rd_beat_next = beat_grant ? wb_rd_beat : rd_beat_reg;
    if (rd_beat_reg) begin
      wb_rd_data = ram_rd_data[LINE_W-1:M_DATA_W];
      wb_rd_strb = ram_rd_data[ROW_W-1:LINE_W+M_STRB_W];
    end else begin
      wb_rd_data = ram_rd_data[M_DATA_W-1:0];
      wb_rd_strb = ram_rd_data[LINE_W+M_STRB_W-1:LINE_W];
    end

    wbcp_valid = wbcp_valid_reg;
    wbcp_mshr  = wbcp_mshr_reg;
    wbcp_data  = ram_rd_data[LINE_W-1:0];
  end

  atc_ram_1r1w #(
      .DEPTH (ENTRIES),
      .WIDTH (ROW_W),
      .ADDR_W(ENTRY_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (wbb_wr_valid),
      .wr_addr(wbb_wr_idx),
      .wr_data(ram_wr_data)
  );

endmodule
