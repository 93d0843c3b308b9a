// Requester, interconnect and memory models around the home node

package atc_hn_tb_pkg;
  import atc_hn_ref_pkg::*;

  localparam int HN_NODES = 32;
  localparam int HN_CNODES = 16;
  localparam int HN_CLASSES = 16;
  localparam int HN_TRACKERS = 64;
  localparam int HN_BIB_ENTRIES = 16;
  localparam int HN_SLOTS = HN_TRACKERS + HN_BIB_ENTRIES;
  localparam int HN_WAYS = 16;

  // Request opcodes
  localparam int REQ_READ_SHARED = 0;
  localparam int REQ_READ_UNIQUE = 1;
  localparam int REQ_UPGRADE = 2;
  localparam int REQ_READ_ONCE = 3;
  localparam int REQ_WRITE_UNIQUE = 4;
  localparam int REQ_WRITE_BACK = 5;
  localparam int REQ_EVICT = 6;
  localparam int REQ_UNDEFINED = 7;

  // Snoops and what their targets kept
  localparam int SNP_SHARED = 0;
  localparam int SNP_INVALIDATE = 1;
  localparam int SNP_ONCE = 2;
  localparam int SNP_NONE = -1;
  localparam int KEPT_I = 0;
  localparam int KEPT_S = 1;
  localparam int KEPT_UNIQUE = 2;

  // Completions
  localparam int CMP_COMP = 0;
  localparam int CMP_COMPDATA = 1;
  localparam int GRANT_I = 0;
  localparam int GRANT_S = 1;
  localparam int GRANT_E = 2;
  localparam int GRANT_M = 3;

  // Registers
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CONFIG = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
  localparam bit [11:0] REG_IRQ_MASK = 12'h014;
  localparam bit [11:0] REG_ERR_COUNT = 12'h018;
  localparam bit [11:0] REG_ERR_INFO = 12'h01C;
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'h020;
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'h024;
  localparam bit [11:0] REG_ECC_CORR = 12'h040;
  localparam bit [11:0] REG_FILTER_INJECT = 12'h044;
  localparam bit [11:0] REG_ECC_UNCORR = 12'h048;
  localparam bit [11:0] REG_REQ = 12'h080;
  localparam bit [11:0] REG_FILTER_HIT = 12'h0A0;
  localparam bit [11:0] REG_FILTER_MISS = 12'h0A4;
  localparam bit [11:0] REG_SNOOP = 12'h0A8;
  localparam bit [11:0] REG_BACK_INV = 12'h0AC;
  localparam bit [11:0] REG_DIRTY_RSP = 12'h0B0;
  localparam bit [31:0] HN_ID_VALUE = 32'h4154_4E01;
  localparam int STATUS_READY = 0;
  localparam int STATUS_IDLE = 1;
  localparam int IRQ_ERROR = 0;
  localparam int IRQ_ECC_CORR = 1;

  // Logged error codes
  localparam int ERR_WRONG_SLICE = 1;
  localparam int ERR_BAD_OPCODE = 2;
  localparam int ERR_SLICE_READ = 3;
  localparam int ERR_SLICE_WRITE = 4;
  localparam int ERR_FILTER_UNCORR = 9;

  typedef class atc_hn_env;

  `include "atc_hn_tb_mem.svh"
  `include "atc_hn_tb_node.svh"
  `include "atc_hn_tb_env.svh"
endpackage
