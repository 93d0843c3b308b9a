// Shared constants of the slice, included inside every module body

// Every module takes the whole set and uses a part of it
/* verilator lint_off UNUSEDPARAM */

// Address
localparam ADDR_W = 48;
localparam OFFSET_W = 6;
localparam SLICE_W = 3;
localparam SLICE_LSB = 6;
localparam SET_LSB = 9;
// Line address {tag, set}: 39 bits at every set count
localparam LADDR_W = 39;

// Cache geometry
localparam WAYS = 16;
localparam WAY_W = 4;
localparam LINE_BYTES = 64;
localparam LINE_W = 512;
localparam WORDS = 8;
localparam WORD_W = 64;
localparam CODE_W = 72;
localparam LINE_CODE_W = 576;
localparam STATE_W = 4;

// Classes and queues
localparam CLASSES = 16;
localparam CLS_W = 4;
localparam MSHRS = 32;
localparam MSHR_W = 5;
localparam RD_TRK = 64;
localparam RD_TRK_W = 6;
localparam WR_TRK = 32;
localparam WR_TRK_W = 5;
localparam IDX_W = 6;
localparam WBB_ENTRIES = 16;
localparam WBB_W = 4;
localparam REPLAY_ENTRIES = 8;
localparam RPQ_W = 3;
// Parks for a class's own limits may hold this many replay entries
localparam RPQ_LIMIT_ENTRIES = 4;
// Replay entries one class may hold
localparam RPQ_CLASS_ENTRIES = 4;
localparam DWQ_DEPTH = 8;
localparam DWQ_CNT_W = 4;

// Tracker quota fields
localparam RD_QUOTA_W = 7;
localparam WR_QUOTA_W = 6;
localparam WB_CAP_W = 5;

// Upstream AXI4
localparam S_DATA_W = 512;
localparam S_STRB_W = 64;
localparam S_ID_W = 8;
localparam USER_W = 4;

// Downstream AXI4
localparam M_DATA_W = 256;
localparam M_STRB_W = 32;
localparam M_ID_W = 5;
localparam FILL_BEATS = 2;

// APB4
localparam APB_ADDR_W = 12;
localparam APB_DATA_W = 32;

// Pipeline operations
localparam OP_W = 3;
localparam [OP_W-1:0] OP_READ = 3'd0;
localparam [OP_W-1:0] OP_WRITE = 3'd1;
localparam [OP_W-1:0] OP_INSTALL = 3'd2;
localparam [OP_W-1:0] OP_MAINT = 3'd3;
localparam [OP_W-1:0] OP_INIT = 3'd4;
localparam [OP_W-1:0] OP_STATE = 3'd5;

// AXI responses
localparam [1:0] RESP_OKAY = 2'b00;
localparam [1:0] RESP_EXOKAY = 2'b01;
localparam [1:0] RESP_SLVERR = 2'b10;
localparam [1:0] RESP_DECERR = 2'b11;

// Replacement policies
localparam POLICY_W = 3;
localparam [POLICY_W-1:0] POLICY_LRU = 3'd0;
localparam [POLICY_W-1:0] POLICY_SRRIP = 3'd1;
localparam [POLICY_W-1:0] POLICY_BRRIP = 3'd2;
localparam [POLICY_W-1:0] POLICY_DRRIP = 3'd3;
localparam [POLICY_W-1:0] POLICY_PDP = 3'd4;

// Lookup outcome in S3, also the trace kind
localparam KIND_W = 3;
localparam [KIND_W-1:0] KIND_HIT = 3'd0;
localparam [KIND_W-1:0] KIND_ALLOC = 3'd1;
localparam [KIND_W-1:0] KIND_MERGE = 3'd2;
localparam [KIND_W-1:0] KIND_FULL_WRITE = 3'd3;
localparam [KIND_W-1:0] KIND_BYPASS = 3'd4;
localparam [KIND_W-1:0] KIND_RETURN = 3'd5;
localparam [KIND_W-1:0] KIND_INSTALL = 3'd6;
localparam [KIND_W-1:0] KIND_OTHER = 3'd7;

// Reason a request waits in the replay queue
localparam PARK_W = 3;
localparam [PARK_W-1:0] PARK_MSHR = 3'd0;
localparam [PARK_W-1:0] PARK_WBB_PARTIAL = 3'd1;
localparam [PARK_W-1:0] PARK_BYPASS_WRITE = 3'd2;
localparam [PARK_W-1:0] PARK_WBB_CAP = 3'd3;
localparam [PARK_W-1:0] PARK_LINE = 3'd4;
/* verilator lint_on UNUSEDPARAM */
