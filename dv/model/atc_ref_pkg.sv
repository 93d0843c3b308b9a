// Reference model and scoreboard of the slice
package atc_ref_pkg;

  localparam int REF_WAYS = 16;
  localparam int REF_CLASSES = 16;
  localparam int REF_LINE_BYTES = 64;

  // Lookup trace encodings
  localparam int OP_READ = 0;
  localparam int OP_WRITE = 1;
  localparam int OP_FILL = 2;
  localparam int OP_MAINT = 3;
  localparam int OP_INIT = 4;

  localparam int KIND_HIT = 0;
  localparam int KIND_ALLOCATE = 1;
  localparam int KIND_MERGE = 2;
  localparam int KIND_FULL_WRITE = 3;
  localparam int KIND_BYPASS = 4;
  localparam int KIND_WAIT = 5;
  localparam int KIND_INSTALL = 6;
  localparam int KIND_OTHER = 7;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  // CTRL.POLICY values
  localparam int POLICY_LRU = 0;
  localparam int POLICY_SRRIP = 1;
  localparam int POLICY_BRRIP = 2;
  localparam int POLICY_DRRIP = 3;
  localparam int POLICY_PDP = 4;

  typedef struct packed {
    logic [2:0]  kind;
    logic [3:0]  way;
    logic        evict;
    logic        evict_dirty;
    logic [38:0] evict_laddr;
  } ref_lookup_t;

  `include "atc_ref_memory.svh"
  `include "atc_ref_policy.svh"
  `include "atc_ref_model.svh"
  `include "atc_scoreboard.svh"
  `include "atc_ref_maint.svh"

endpackage
