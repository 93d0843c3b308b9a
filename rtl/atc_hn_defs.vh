// Shared constants of the home node, included inside every module body

/* verilator lint_off UNUSEDPARAM */

// Address
localparam HN_ADDR_W = 48;
localparam HN_OFFSET_W = 6;
localparam HN_SLICE_W = 3;
localparam HN_SLICE_LSB = 6;
localparam HN_SET_LSB = 9;
// Line address: request address bits [47:9], {tag, set} at every set count
localparam HN_LADDR_W = 39;

// Lines
localparam HN_LINE_W = 512;
localparam HN_STRB_W = 64;

// Requesters: nodes 0 to 15 cache, 16 to 31 do not
localparam HN_NODE_W = 5;
localparam HN_CNODES = 16;
localparam HN_CNODE_W = 4;
localparam HN_TXN_W = 8;
localparam HN_CLASSES = 16;
localparam HN_CLS_W = 4;

// Entries. Snoop IDs, data buffer slots and manager AXI IDs share one
// numbering: tracker entries 0 to 63, then BIB entries at 64 to 79.
localparam HN_TRK = 64;
localparam HN_TRK_W = 6;
localparam HN_BIB = 16;
localparam HN_BIB_W = 4;
localparam HN_SLOTS = 80;
localparam HN_SID_W = 7;
localparam [HN_SID_W-1:0] HN_BIB_BASE = 7'd64;

// Quota fields of a class: tracker and BIB
localparam HN_TRK_Q_W = 7;
localparam HN_BIB_Q_W = 5;

// Snoop filter geometry. A way holds {valid, unique, presence, tag} in the
// low bits of one 64-bit SECDED word; TAG_W is HN_LADDR_W - SET_W.
localparam HN_WAYS = 16;
localparam HN_WAY_W = 4;
localparam HN_WORD_W = 64;
localparam HN_CODE_W = 72;
localparam HN_ROW_W = HN_WAYS * HN_CODE_W;

// Request opcodes
localparam HN_REQ_OP_W = 3;
localparam [HN_REQ_OP_W-1:0] REQ_READ_SHARED = 3'd0;
localparam [HN_REQ_OP_W-1:0] REQ_READ_UNIQUE = 3'd1;
localparam [HN_REQ_OP_W-1:0] REQ_UPGRADE = 3'd2;
localparam [HN_REQ_OP_W-1:0] REQ_READ_ONCE = 3'd3;
localparam [HN_REQ_OP_W-1:0] REQ_WRITE_UNIQUE = 3'd4;
localparam [HN_REQ_OP_W-1:0] REQ_WRITE_BACK = 3'd5;
localparam [HN_REQ_OP_W-1:0] REQ_EVICT = 3'd6;

// Snoop opcodes
localparam HN_SNP_OP_W = 2;
localparam [HN_SNP_OP_W-1:0] SNP_SHARED = 2'd0;
localparam [HN_SNP_OP_W-1:0] SNP_INVALIDATE = 2'd1;
localparam [HN_SNP_OP_W-1:0] SNP_ONCE = 2'd2;

// State a snoop response says the node kept
localparam HN_KEPT_W = 2;
localparam [HN_KEPT_W-1:0] KEPT_I = 2'd0;
localparam [HN_KEPT_W-1:0] KEPT_S = 2'd1;
localparam [HN_KEPT_W-1:0] KEPT_UNIQUE = 2'd2;

// Completions
localparam [0:0] CMP_COMP = 1'b0;
localparam [0:0] CMP_COMPDATA = 1'b1;
localparam HN_GRANT_W = 2;
localparam [HN_GRANT_W-1:0] GRANT_I = 2'd0;
localparam [HN_GRANT_W-1:0] GRANT_S = 2'd1;
localparam [HN_GRANT_W-1:0] GRANT_E = 2'd2;
localparam [HN_GRANT_W-1:0] GRANT_M = 2'd3;

// Plan of an active transaction, set by S3
localparam HN_RD_W = 2;
localparam [HN_RD_W-1:0] RD_NONE = 2'd0;
localparam [HN_RD_W-1:0] RD_NOW = 2'd1;
// Read the slice after the snoop responses, only if none carried data
localparam [HN_RD_W-1:0] RD_NODATA = 2'd2;

localparam HN_WR_W = 2;
localparam [HN_WR_W-1:0] WR_NONE = 2'd0;
// Write the request's line now (WriteBack)
localparam [HN_WR_W-1:0] WR_NOW = 2'd1;
// Write after the snoop responses (WriteUnique, merged)
localparam [HN_WR_W-1:0] WR_SNOOP = 2'd2;
// Write after the snoop responses, only if one carried dirty data
localparam [HN_WR_W-1:0] WR_DIRTY = 2'd3;

// Plan fields, LSB first
localparam PLAN_SNP = 0;
localparam PLAN_RD = 1;
localparam PLAN_WR = 3;
localparam PLAN_CMP_OP = 5;
localparam PLAN_GRANT = 6;
// Grant M instead when a snoop response carried dirty data
localparam PLAN_M_IF_DIRTY = 8;
// The completion waits for the slice's B
localparam PLAN_CMP_AFTER_B = 9;
localparam PLAN_ACK = 10;
localparam PLAN_WAY_VALID = 11;
localparam PLAN_WAY = 12;
localparam HN_PLAN_W = 16;

// Outcome of S3 for a head
localparam HN_OUT_W = 2;
localparam [HN_OUT_W-1:0] OUT_ACTIVE = 2'd0;
localparam [HN_OUT_W-1:0] OUT_PARK_BIB = 2'd1;
localparam [HN_OUT_W-1:0] OUT_PARK_SET = 2'd2;
localparam [HN_OUT_W-1:0] OUT_PARK_FULL = 2'd3;

// Logged errors
localparam HN_ERR_W = 4;
localparam [HN_ERR_W-1:0] ERR_NONE = 4'd0;
localparam [HN_ERR_W-1:0] ERR_WRONG_SLICE = 4'd1;
localparam [HN_ERR_W-1:0] ERR_BAD_OPCODE = 4'd2;
localparam [HN_ERR_W-1:0] ERR_SLICE_READ = 4'd3;
localparam [HN_ERR_W-1:0] ERR_SLICE_WRITE = 4'd4;
localparam [HN_ERR_W-1:0] ERR_SRSP_UNEXPECTED = 4'd5;
localparam [HN_ERR_W-1:0] ERR_SRSP_DIRTY_TWICE = 4'd6;
localparam [HN_ERR_W-1:0] ERR_SRSP_DIRTY_SHARED = 4'd7;
localparam [HN_ERR_W-1:0] ERR_ACK_UNEXPECTED = 4'd8;
localparam [HN_ERR_W-1:0] ERR_FILTER_UNCORR = 4'd9;
// Error record: {code, node, id, line address}; id is the transaction,
// snoop or home ID that the event carried
localparam HN_ERR_REC_W = HN_ERR_W + HN_NODE_W + 8 + HN_LADDR_W;

// AXI responses
localparam [1:0] HN_RESP_OKAY = 2'b00;
localparam [1:0] HN_RESP_SLVERR = 2'b10;
localparam [1:0] HN_RESP_DECERR = 2'b11;

// APB4
localparam HN_APB_ADDR_W = 12;
localparam HN_APB_DATA_W = 32;
/* verilator lint_on UNUSEDPARAM */
