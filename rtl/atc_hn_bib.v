// Back-invalidation buffer. An entry holds a filter entry that S3 evicted,
// from the cycle after the allocation until its SnpInvalidate has every
// response and, when one carried dirty data, the slice has acknowledged the
// write of that data. Until the entry is freed, lookups of its line park on it.
// Each entry is charged to the class of the evicting request, and the class
// quota (BIB_QUOTA) says which classes may take an entry in the next cycle.

module atc_hn_bib (
    input wire clk,
    input wire rst_n,

    // Line match for S2
    input  wire [38:0] q_laddr,
    output reg         q_hit,
    output reg  [ 3:0] q_idx,

    // Allocation from S3
    output wire        full,
    output reg  [ 3:0] alloc_idx,
    input  wire        alloc_valid,
    input  wire [38:0] alloc_laddr,
    input  wire [ 3:0] alloc_cls,

    // Snoop responses complete
    input wire       snp_done_valid,
    input wire [6:0] snp_done_id,
    input wire       snp_done_data,
    input wire       snp_done_dirty,

    // Slice write of the dirty line
    output wire        aw_valid,
    input  wire        aw_ready,
    output wire [ 3:0] aw_idx,
    output wire [38:0] aw_laddr,
    output wire [ 3:0] aw_cls,
    input  wire        wr_done_valid,
    input  wire [ 6:0] wr_done_id,
    input  wire        wr_done_err,

    output wire       free_valid,
    output wire [3:0] free_idx,
    output wire       idle,

    // BIB quota: per class, whether it may take an entry in this cycle, and
    // the free entries in this cycle, both counting the last cycle's
    // allocation and free
    input  wire [79:0] cfg_bib_reserve,
    input  wire [79:0] cfg_bib_max,
    output wire [15:0] may_take,
    output wire [ 4:0] free_count
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_hn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Entry states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_SNOOP = 2'd0;
  localparam [STATE_W-1:0] ST_WRITE = 2'd1;
  localparam [STATE_W-1:0] ST_WAIT_B = 2'd2;
  localparam [STATE_W-1:0] ST_DONE = 2'd3;

  // A write error is logged by the memory manager, and the entry frees
  // as on a good B
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_err = wr_done_err;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [HN_BIB-1:0] valid_reg;
  reg [HN_BIB-1:0] valid_next;
  reg [STATE_W-1:0] state_reg[0:HN_BIB-1];
  reg [STATE_W-1:0] state_next[0:HN_BIB-1];
  reg [HN_LADDR_W-1:0] laddr_reg[0:HN_BIB-1];
  reg [HN_LADDR_W-1:0] laddr_next[0:HN_BIB-1];
  reg [HN_CLS_W-1:0] cls_reg[0:HN_BIB-1];
  reg [HN_CLS_W-1:0] cls_next[0:HN_BIB-1];
  reg full_reg;
  reg full_next;
  reg [HN_BIB_W:0] free_count_reg;
  reg [HN_BIB_W:0] free_count_next;
  reg [HN_BIB_W-1:0] aw_ptr_reg;
  reg [HN_BIB_W-1:0] aw_ptr_next;
  reg [HN_BIB_W-1:0] free_ptr_reg;
  reg [HN_BIB_W-1:0] free_ptr_next;

  reg [HN_BIB-1:0] write_wait;
  reg [HN_BIB-1:0] done_wait;
  wire aw_any;
  wire [HN_BIB_W-1:0] aw_pick;
  wire free_any;
  wire [HN_BIB_W-1:0] free_pick;
  wire snp_done_bib;
  wire [HN_BIB_W-1:0] snp_done_idx;
  wire wr_done_bib;
  wire [HN_BIB_W-1:0] wr_done_idx;
  integer i;

  // Line match and free entry
  always @* begin
    q_hit = 1'b0;
    q_idx = {HN_BIB_W{1'b0}};
    for (i = 0; i < HN_BIB; i = i + 1) begin
      if (valid_reg[i] && laddr_reg[i] == q_laddr) begin
        q_hit = 1'b1;
        q_idx = i[HN_BIB_W-1:0];
      end
    end

    alloc_idx = {HN_BIB_W{1'b0}};
    for (i = HN_BIB - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        alloc_idx = i[HN_BIB_W-1:0];
      end
    end

    for (i = 0; i < HN_BIB; i = i + 1) begin
      write_wait[i] = valid_reg[i] && state_reg[i] == ST_WRITE;
      done_wait[i]  = valid_reg[i] && state_reg[i] == ST_DONE;
    end
  end

  assign full = full_reg;
  assign idle = !(|valid_reg);

  // Slice write and free, each round-robin from its pointer
  function [HN_BIB_W:0] rr_pick;
    input [HN_BIB-1:0] request;
    input [HN_BIB_W-1:0] pointer;
    reg [2*HN_BIB-1:0] doubled;
    integer k;
    begin
      doubled = {request, request} >> pointer;
      rr_pick = {1'b0, {HN_BIB_W{1'b0}}};
      for (k = HN_BIB - 1; k >= 0; k = k - 1) begin
        if (doubled[k]) begin
          rr_pick = {1'b1, pointer + k[HN_BIB_W-1:0]};
        end
      end
    end
  endfunction

  assign {aw_any, aw_pick} = rr_pick(write_wait, aw_ptr_reg);
  assign {free_any, free_pick} = rr_pick(done_wait, free_ptr_reg);

  assign aw_valid = aw_any;
  assign aw_idx = aw_pick;
  assign aw_laddr = laddr_reg[aw_pick];
  assign aw_cls = cls_reg[aw_pick];
  assign free_valid = free_any;
  assign free_idx = free_pick;

  // Events for BIB slots 64 to 79
  assign snp_done_bib = snp_done_valid && snp_done_id[HN_SID_W-1:HN_BIB_W] == HN_BIB_BASE[HN_SID_W-1:HN_BIB_W];
  assign snp_done_idx = snp_done_id[HN_BIB_W-1:0];
  assign wr_done_bib = wr_done_valid && wr_done_id[HN_SID_W-1:HN_BIB_W] == HN_BIB_BASE[HN_SID_W-1:HN_BIB_W];
  assign wr_done_idx = wr_done_id[HN_BIB_W-1:0];

  // Entry updates
  // The data flag alone needs no write: a clean line in the response is
  // already in the slice.
  always @* begin
    valid_next = valid_reg;
    for (i = 0; i < HN_BIB; i = i + 1) begin
      state_next[i] = state_reg[i];
      laddr_next[i] = laddr_reg[i];
      cls_next[i]   = cls_reg[i];
    end
    aw_ptr_next   = aw_ptr_reg;
    free_ptr_next = free_ptr_reg;

    if (snp_done_bib && valid_reg[snp_done_idx] && state_reg[snp_done_idx] == ST_SNOOP) begin
      state_next[snp_done_idx] = (snp_done_data && snp_done_dirty) ? ST_WRITE : ST_DONE;
    end

    // An offer stays on its entry until taken
    if (aw_any && aw_ready) begin
      state_next[aw_pick] = ST_WAIT_B;
      aw_ptr_next = aw_pick + 1'b1;
    end else if (aw_any) begin
      aw_ptr_next = aw_pick;
    end

    if (wr_done_bib && valid_reg[wr_done_idx] && state_reg[wr_done_idx] == ST_WAIT_B) begin
      state_next[wr_done_idx] = ST_DONE;
    end

    if (free_any) begin
      valid_next[free_pick] = 1'b0;
      free_ptr_next = free_pick + 1'b1;
    end

    if (alloc_valid) begin
      valid_next[alloc_idx] = 1'b1;
      state_next[alloc_idx] = ST_SNOOP;
      laddr_next[alloc_idx] = alloc_laddr;
      cls_next[alloc_idx]   = alloc_cls;
    end

    full_next = &valid_next;
    free_count_next = free_count_reg + {{HN_BIB_W{1'b0}}, free_any} -
                      {{HN_BIB_W{1'b0}}, alloc_valid};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {HN_BIB{1'b0}};
      full_reg <= 1'b0;
      free_count_reg <= HN_BIB[HN_BIB_W:0];
      aw_ptr_reg <= {HN_BIB_W{1'b0}};
      free_ptr_reg <= {HN_BIB_W{1'b0}};
      for (i = 0; i < HN_BIB; i = i + 1) begin
        state_reg[i] <= ST_SNOOP;
      end
    end else begin
      valid_reg <= valid_next;
      full_reg <= full_next;
      free_count_reg <= free_count_next;
      aw_ptr_reg <= aw_ptr_next;
      free_ptr_reg <= free_ptr_next;
      for (i = 0; i < HN_BIB; i = i + 1) begin
        state_reg[i] <= state_next[i];
      end
    end
  end

  // Line and class are only read while the entry is valid
  always @(posedge clk) begin
    for (i = 0; i < HN_BIB; i = i + 1) begin
      laddr_reg[i] <= laddr_next[i];
      cls_reg[i]   <= cls_next[i];
    end
  end

  // Class quota. An entry is charged to its class from the cycle after the
  // allocation until the cycle after its free, and the answer is registered
  // like full, so it counts the allocation and the free of the last cycle.
  // may_take of a class implies a free entry.
  /* verilator lint_off PINCONNECTEMPTY */
  atc_fe_quota #(
      .ENTRIES(HN_BIB),
      .ENTRY_W(HN_BIB_W),
      .QUOTA_W(HN_BIB_Q_W)
  ) u_quota (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_reserve  (cfg_bib_reserve),
      .cfg_max      (cfg_bib_max),
      .alloc_valid  (alloc_valid),
      .alloc_cls    (alloc_cls),
      .alloc_idx    (alloc_idx),
      .release_valid(free_any),
      .release_idx  (free_pick),
      .may_take     (may_take),
      .may_take_next()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign free_count = free_count_reg;

endmodule
