// Decision table of S3. From the request and the filter state of its line it
// gives the snoop, the slice accesses and the completion of the transaction,
// and the filter entry it leaves behind. A miss of a caching read only asks
// for an allocation here; the pipeline picks the way.

module atc_hn_decide (
    input wire [2:0] op,
    input wire [4:0] src,

    // Filter state of the line
    input wire        hit,
    input wire        held_unique,
    input wire [15:0] presence,

    // Snoop to the line's holders
    output reg        snoop,
    output reg [ 1:0] snp_op,
    output reg [15:0] snp_targets,
    output reg        snp_unique,

    // Plan
    output reg [1:0] rd,
    output reg [1:0] wr,
    output reg       cmp_op,
    output reg [1:0] grant,
    output reg       m_if_dirty,
    output reg       cmp_after_b,
    output reg       ack,

    // Entry after the transaction
    output reg        alloc,
    output reg        keep,
    output reg        new_unique,
    output reg [15:0] new_presence,
    output reg        nru_touch
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_hn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg caching;
  reg [HN_CNODES-1:0] holders;
  reg [HN_CNODES-1:0] self;
  reg [HN_CNODES-1:0] others;
  reg self_in;
  reg shared_hit;
  reg owner_hit;
  reg self_hit;

  always @* begin
    // Filter state
    // A non-caching node has no presence bit, so for it every state is
    // someone else's.
    caching = !src[HN_NODE_W-1];
    self = caching ? ({{(HN_CNODES - 1) {1'b0}}, 1'b1} << src[HN_CNODE_W-1:0]) : {HN_CNODES{1'b0}};
    holders = hit ? presence : {HN_CNODES{1'b0}};
    others = holders & ~self;
    self_in = |(holders & self);
    shared_hit = hit && !held_unique;
    owner_hit = hit && held_unique && !self_in;
    self_hit = hit && held_unique && self_in;

    snoop = 1'b0;
    snp_op = SNP_INVALIDATE;
    snp_targets = {HN_CNODES{1'b0}};
    snp_unique = hit && held_unique;
    rd = RD_NONE;
    wr = WR_NONE;
    cmp_op = CMP_COMP;
    grant = GRANT_I;
    m_if_dirty = 1'b0;
    cmp_after_b = 1'b0;
    ack = 1'b0;
    alloc = 1'b0;
    keep = hit;
    new_unique = hit && held_unique;
    new_presence = holders;
    nru_touch = 1'b0;

    case (op)
      REQ_READ_SHARED: begin
        ack = 1'b1;
        cmp_op = CMP_COMPDATA;
        nru_touch = 1'b1;
        if (owner_hit) begin
          snoop = 1'b1;
          snp_op = SNP_SHARED;
          snp_targets = holders;
          rd = RD_NODATA;
          wr = WR_DIRTY;
          grant = GRANT_S;
          new_unique = 1'b0;
          new_presence = holders | self;
        end else if (shared_hit) begin
          rd = RD_NOW;
          grant = GRANT_S;
          new_presence = holders | self;
        end else begin
          alloc = !hit;
          rd = RD_NOW;
          grant = GRANT_E;
          keep = 1'b1;
          new_unique = 1'b1;
          new_presence = self;
        end
      end

      REQ_READ_UNIQUE, REQ_UPGRADE: begin
        ack = 1'b1;
        nru_touch = 1'b1;
        alloc = !hit;
        keep = 1'b1;
        new_unique = 1'b1;
        new_presence = self;
        grant = GRANT_E;
        snoop = |others;
        snp_op = SNP_INVALIDATE;
        snp_targets = others;
        if (op == REQ_UPGRADE && (self_hit || (shared_hit && self_in))) begin
          cmp_op = CMP_COMP;
        end else if (owner_hit) begin
          cmp_op = CMP_COMPDATA;
          rd = RD_NODATA;
          m_if_dirty = 1'b1;
        end else begin
          cmp_op = CMP_COMPDATA;
          rd = RD_NOW;
        end
      end

      REQ_READ_ONCE: begin
        cmp_op = CMP_COMPDATA;
        if (owner_hit) begin
          snoop = 1'b1;
          snp_op = SNP_ONCE;
          snp_targets = holders;
          rd = RD_NODATA;
        end else begin
          rd = RD_NOW;
        end
      end

      // The requester holds no copy, so its own bit is stale and the entry
      // goes whatever it said
      REQ_WRITE_UNIQUE: begin
        cmp_after_b = 1'b1;
        keep = 1'b0;
        snoop = |others;
        snp_op = SNP_INVALIDATE;
        snp_targets = others;
        wr = snoop ? WR_SNOOP : WR_NOW;
      end

      REQ_WRITE_BACK: begin
        if (self_hit) begin
          wr = WR_NOW;
          cmp_after_b = 1'b1;
          keep = 1'b0;
        end else if (shared_hit) begin
          keep = |others;
          new_presence = others;
        end
      end

      REQ_EVICT: begin
        if (self_hit) begin
          keep = 1'b0;
        end else if (shared_hit) begin
          keep = |others;
          new_presence = others;
        end
      end

      default: begin
        keep = hit;
      end
    endcase

    if (!keep) begin
      new_unique   = 1'b0;
      new_presence = {HN_CNODES{1'b0}};
    end
  end

endmodule
