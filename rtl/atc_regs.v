// APB4 register file, error log and the init sweep. The lookup counters and
// the quota arrays are submodules. We decode every access in its setup phase
// and register the read data and the refusal, so the access phase completes
// with no wait state. Writes take effect at the end of the access phase. After
// reset the sweep issues one init row per set, and the slice accepts requests
// once every row has passed S3 and the learning unit has cleared its sampler
// histories.

module atc_regs #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] slice_id,

    // APB4 completer
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are accepted and ignored
    input  wire [ 2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,
    output wire        irq,

    // Configuration
    output wire         accept_en,
    output wire [  2:0] cfg_policy,
    output wire [255:0] cfg_way_mask,
    output wire [ 95:0] cfg_mshr_reserve,
    output wire [ 95:0] cfg_mshr_max,
    output wire [111:0] cfg_rd_reserve,
    output wire [111:0] cfg_rd_max,
    output wire [ 95:0] cfg_wr_reserve,
    output wire [ 95:0] cfg_wr_max,
    output wire [  4:0] cfg_wb_cap,
    output wire [  4:0] cfg_wb_maint,
    output wire [  1:0] cfg_epsilon,
    output wire [  3:0] cfg_pdp_cover,
    output wire [ 15:0] cfg_pdp_epoch,
    output wire         lrn_clear,

    // Learning unit
    input wire         lrn_init_busy,
    input wire [111:0] lrn_pd,

    // Error injection
    output wire       inject_single,
    output wire       inject_double,
    output wire [2:0] inject_word,
    input  wire       inject_done,

    // Init rows into the arbiter
    output wire        maint_req_valid,
    input  wire        maint_req_ready,
    output wire [ 2:0] maint_req_op,
    output wire [38:0] maint_req_laddr,

    // Maintenance command
    output wire        maint_start,
    output wire [ 1:0] maint_op,
    output wire        maint_range,
    output wire [ 3:0] maint_way,
    output wire [15:0] maint_set,
    output wire [38:0] maint_laddr,
    output wire [31:0] maint_count,
    input  wire        maint_busy,
    input  wire        maint_done,

    // S3 bus
    input wire       s3_valid,
    input wire [2:0] s3_op,
    input wire [3:0] s3_cls,
    input wire [2:0] s3_kind,
    input wire       s3_evict,

    // Error events
    input wire        ecc_corr_evt,
    input wire        ecc_uncorr_evt,
    input wire [38:0] ecc_err_laddr,
    input wire        wb_err_evt,
    input wire [38:0] wb_err_laddr,
    input wire        fill_err_evt,
    input wire [38:0] fill_err_laddr,

    // Poison table
    output wire [ 2:0] poison_idx,
    output wire        poison_clear,
    input  wire        poison_valid,
    input  wire [38:0] poison_laddr,
    input  wire [ 1:0] poison_lost,

    // Idle flags
    input wire front_idle,
    input wire pipe_idle,
    input wire mshr_idle,
    input wire wbb_idle
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REG_W = APB_DATA_W;
  localparam CNT_W = 32;
  localparam QUOTA_W = 6;
  localparam MSHR_MAX_LIMIT = (1 << QUOTA_W) - 1;
  localparam CAP_W = WB_CAP_W;
  localparam WB_SUM_W = CAP_W + 2;
  localparam PD_W = 7;
  localparam EPS_W = 2;
  localparam IRQ_W = 6;
  localparam COUNTER_W = 6;

  // Register offsets
  localparam [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam [APB_ADDR_W-1:0] ADDR_CONFIG = 12'h004;
  localparam [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam [APB_ADDR_W-1:0] ADDR_IRQ_MASK = 12'h014;
  localparam [APB_ADDR_W-1:0] ADDR_EPSILON = 12'h018;
  localparam [APB_ADDR_W-1:0] ADDR_PDP_CFG = 12'h01C;
  localparam [APB_ADDR_W-1:0] ADDR_WB_CAP = 12'h020;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_CMD = 12'h024;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_SETWAY = 12'h028;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_ADDR_LO = 12'h02C;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_ADDR_HI = 12'h030;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_COUNT = 12'h034;
  localparam [APB_ADDR_W-1:0] ADDR_WB_MAINT = 12'h038;
  localparam [APB_ADDR_W-1:0] ADDR_ECC_CORR = 12'h040;
  localparam [APB_ADDR_W-1:0] ADDR_ECC_UNCORR = 12'h044;
  localparam [APB_ADDR_W-1:0] ADDR_ERR_ADDR_LO = 12'h048;
  localparam [APB_ADDR_W-1:0] ADDR_ERR_ADDR_HI = 12'h04C;
  localparam [APB_ADDR_W-1:0] ADDR_POISON_LOST = 12'h054;
  localparam [APB_ADDR_W-1:0] ADDR_ERR_INJECT = 12'h058;
  localparam [APB_ADDR_W-1:0] ADDR_POISON_IDX = 12'h060;
  localparam [APB_ADDR_W-1:0] ADDR_POISON_ADDR_LO = 12'h064;
  localparam [APB_ADDR_W-1:0] ADDR_POISON_ADDR_HI = 12'h068;
  localparam [APB_ADDR_W-1:0] ADDR_POISON_CLEAR = 12'h06C;
  // Register arrays, selected by paddr[11:6]
  localparam [4:0] PAGE_FIXED = 5'h00;
  localparam [5:0] PAGE_PDP_PD = 6'h02;
  localparam [5:0] PAGE_WAY_MASK = 6'h04;
  localparam [5:0] PAGE_MSHR_QUOTA = 6'h05;
  localparam [5:0] PAGE_RD_QUOTA = 6'h06;
  localparam [5:0] PAGE_WR_QUOTA = 6'h07;
  localparam [3:0] PAGE_COUNTERS = 4'h2;

  // Fixed values
  localparam [REG_W-1:0] ID_VALUE = 32'h4154_4301;
  localparam [REG_W-1:0] CONFIG_VALUE = ((CLASSES - 1) << 24) | ((MSHRS - 1) << 16) |
      ((WAYS - 1) << 8) | SET_W;

  // Fields that are only stored
  localparam [REG_W-1:0] PDP_CFG_MASK = 32'hFFFF_000F;
  localparam [REG_W-1:0] PDP_CFG_RESET = 32'h1000_000E;
  localparam [15:0] EPOCH_MIN = 16'd1024;
  localparam [REG_W-1:0] MAINT_CMD_MASK = 32'h0000_0013;
  localparam [REG_W-1:0] MAINT_SETWAY_MASK = 32'h000F_FFFF;
  localparam [REG_W-1:0] MAINT_ADDR_LO_MASK = 32'hFFFF_FFC0;
  localparam [REG_W-1:0] MAINT_ADDR_HI_MASK = 32'h0000_FFFF;

  // Field positions and reset values
  localparam QUIESCE_BIT = 8;
  localparam MAINT_BUSY_BIT = 3;
  localparam START_BIT = 31;
  localparam RANGE_BIT = 4;
  localparam WAY_LSB = 16;
  localparam LINE_LSB = 9;
  localparam VALID_BIT = 31;
  localparam WORD_LSB = 4;
  localparam IRQ_ECC_CORR = 1;
  localparam IRQ_ECC_UNCORR = 2;
  localparam IRQ_FILL_ERR = 3;
  localparam IRQ_WB_ERR = 4;
  localparam IRQ_POISON_LOST = 5;
  localparam POISON_W = 3;
  localparam [EPS_W-1:0] EPSILON_RESET = 2'd1;
  localparam [CAP_W-1:0] WB_CAP_RESET = 5'd7;
  localparam [CAP_W-1:0] WB_MAINT_RESET = 5'd2;
  localparam QUOTA_RESERVE_RESET = 1;
  localparam MSHR_MAX_RESET = 16;
  localparam [WB_SUM_W-1:0] WB_SPLIT_LIMIT = WBB_ENTRIES;

  // Access phases
  wire                    setup;
  wire                    write_commit;

  // Setup-phase decode
  reg  [       REG_W-1:0] read_data;
  reg                     read_ok;
  reg                     write_ok;
  reg  [       REG_W-1:0] apb_rdata_reg;
  reg                     apb_err_reg;
  reg                     apb_err_next;
  wire [       CLS_W-1:0] paddr_cls;
  wire [   COUNTER_W-1:0] paddr_counter;
  wire                    page_fixed;
  wire                    page_pdp_pd;
  wire                    page_way_mask;
  wire                    page_quota;
  wire                    page_rd_quota;
  wire                    page_wr_quota;
  wire                    page_counters;
  wire                    word_aligned;

  // Write checks
  wire [    POLICY_W-1:0] new_policy;
  wire [       CAP_W-1:0] new_wb_cap;
  wire [       CAP_W-1:0] new_wb_maint;
  wire [    WB_SUM_W-1:0] wb_split_cap;
  wire [    WB_SUM_W-1:0] wb_split_maint;
  wire                    ctrl_refused;
  wire                    wb_cap_refused;
  wire                    wb_maint_refused;
  wire                    quota_refused;
  wire                    rd_quota_refused;
  wire                    wr_quota_refused;
  wire [       REG_W-1:0] quota_rdata;
  wire [       REG_W-1:0] rd_quota_rdata;
  wire [       REG_W-1:0] wr_quota_rdata;
  wire                    maint_refused;
  wire                    maint_running;
  reg                     maint_start_reg;
  wire                    maint_start_next;

  // Registers
  reg  [    POLICY_W-1:0] policy_reg;
  reg  [    POLICY_W-1:0] policy_next;
  reg                     quiesce_reg;
  reg                     quiesce_next;
  reg  [       IRQ_W-1:0] irq_status_reg;
  reg  [       IRQ_W-1:0] irq_status_next;
  reg  [       IRQ_W-1:0] irq_mask_reg;
  reg  [       IRQ_W-1:0] irq_mask_next;
  reg  [       EPS_W-1:0] epsilon_reg;
  reg  [       EPS_W-1:0] epsilon_next;
  reg  [       REG_W-1:0] pdp_cfg_reg;
  reg  [       REG_W-1:0] pdp_cfg_next;
  reg  [       CAP_W-1:0] wb_cap_reg;
  reg  [       CAP_W-1:0] wb_cap_next;
  reg  [       CAP_W-1:0] wb_maint_reg;
  reg  [       CAP_W-1:0] wb_maint_next;
  reg  [       REG_W-1:0] maint_cmd_reg;
  reg  [       REG_W-1:0] maint_cmd_next;
  reg  [       REG_W-1:0] maint_setway_reg;
  reg  [       REG_W-1:0] maint_setway_next;
  reg  [       REG_W-1:0] maint_addr_lo_reg;
  reg  [       REG_W-1:0] maint_addr_lo_next;
  reg  [       REG_W-1:0] maint_addr_hi_reg;
  reg  [       REG_W-1:0] maint_addr_hi_next;
  reg  [       REG_W-1:0] maint_count_reg;
  reg  [       REG_W-1:0] maint_count_next;
  reg  [       CNT_W-1:0] ecc_corr_reg;
  reg  [       CNT_W-1:0] ecc_corr_next;
  reg  [       CNT_W-1:0] ecc_uncorr_reg;
  reg  [       CNT_W-1:0] ecc_uncorr_next;
  reg                     err_valid_reg;
  reg                     err_valid_next;
  reg  [     LADDR_W-1:0] err_laddr_reg;
  reg  [     LADDR_W-1:0] err_laddr_next;
  reg                     inject_single_reg;
  reg                     inject_single_next;
  reg                     inject_double_reg;
  reg                     inject_double_next;
  reg  [             2:0] inject_word_reg;
  reg  [             2:0] inject_word_next;
  reg  [       CNT_W-1:0] poison_lost_reg;
  reg  [       CNT_W-1:0] poison_lost_next;
  reg  [    POISON_W-1:0] poison_idx_reg;
  reg  [    POISON_W-1:0] poison_idx_next;
  reg                     poison_clear_reg;
  reg                     poison_clear_next;
  reg  [CLASSES*WAYS-1:0] way_mask_reg;
  reg  [CLASSES*WAYS-1:0] way_mask_next;
  wire [       CNT_W-1:0] count_rdata;

  // Init rows seen in S3, registered
  reg                     ev_init_reg;
  reg                     ev_init_next;

  // Init sweep
  reg                     sweep_on_reg;
  reg                     ready_reg;
  reg  [        OP_W-1:0] sweep_op_reg;
  reg  [        OP_W-1:0] sweep_op_next;
  reg                     lrn_clear_reg;
  reg                     lrn_clear_next;
  wire                    sweep_busy;
  wire                    state_busy;
  wire                    status_state_reset;
  wire                    policy_change;
  reg  [         SET_W:0] init_issue_reg;
  reg  [         SET_W:0] init_issue_next;
  reg  [         SET_W:0] init_done_reg;
  reg  [         SET_W:0] init_done_next;
  wire                    status_ready;
  wire                    status_idle;
  wire [       IRQ_W-1:0] irq_events;

  // Status
  assign status_ready = ready_reg;
  assign sweep_busy = ~init_done_reg[SET_W];
  assign state_busy = sweep_busy | lrn_init_busy;
  assign status_state_reset = state_busy & (sweep_op_reg == OP_STATE);
  assign status_idle = front_idle & pipe_idle & mshr_idle & wbb_idle;

  // Address decode
  assign setup = s_apb_psel & ~s_apb_penable;
  assign word_aligned = s_apb_paddr[1:0] == 2'b00;
  assign page_fixed = s_apb_paddr[11:7] == PAGE_FIXED;
  assign page_pdp_pd = s_apb_paddr[11:6] == PAGE_PDP_PD;
  assign page_way_mask = s_apb_paddr[11:6] == PAGE_WAY_MASK;
  assign page_quota = s_apb_paddr[11:6] == PAGE_MSHR_QUOTA;
  assign page_rd_quota = s_apb_paddr[11:6] == PAGE_RD_QUOTA;
  assign page_wr_quota = s_apb_paddr[11:6] == PAGE_WR_QUOTA;
  assign page_counters = s_apb_paddr[11:8] == PAGE_COUNTERS;
  assign paddr_cls = s_apb_paddr[5:2];
  assign paddr_counter = s_apb_paddr[7:2];

  // Read mux
  always @* begin
    read_data = {REG_W{1'b0}};
    read_ok   = word_aligned;
    if (page_fixed) begin
      case (s_apb_paddr)
        ADDR_ID: read_data = ID_VALUE;
        ADDR_CONFIG: read_data = CONFIG_VALUE;
        ADDR_CTRL: begin
          read_data[POLICY_W-1:0] = policy_reg;
          read_data[QUIESCE_BIT]  = quiesce_reg;
        end
        ADDR_STATUS:
        read_data[MAINT_BUSY_BIT:0] = {
          maint_running, status_state_reset, status_idle, status_ready
        };
        ADDR_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_reg;
        ADDR_IRQ_MASK: read_data[IRQ_W-1:0] = irq_mask_reg;
        ADDR_EPSILON: read_data[EPS_W-1:0] = epsilon_reg;
        ADDR_PDP_CFG: read_data = pdp_cfg_reg;
        ADDR_WB_CAP: read_data[CAP_W-1:0] = wb_cap_reg;
        ADDR_WB_MAINT: read_data[CAP_W-1:0] = wb_maint_reg;
        ADDR_MAINT_CMD: begin
          read_data = maint_cmd_reg;
          read_data[START_BIT] = maint_running;
        end
        ADDR_MAINT_SETWAY: read_data = maint_setway_reg;
        ADDR_MAINT_ADDR_LO: read_data = maint_addr_lo_reg;
        ADDR_MAINT_ADDR_HI: read_data = maint_addr_hi_reg;
        ADDR_MAINT_COUNT: read_data = maint_count_reg;
        ADDR_ECC_CORR: read_data = ecc_corr_reg;
        ADDR_ECC_UNCORR: read_data = ecc_uncorr_reg;
        ADDR_ERR_ADDR_LO:
        read_data = {
          err_laddr_reg[REG_W-SET_LSB-1:0], slice_id & {SLICE_W{err_valid_reg}}, {OFFSET_W{1'b0}}
        };
        ADDR_ERR_ADDR_HI: begin
          read_data[ADDR_W-REG_W-1:0] = err_laddr_reg[LADDR_W-1:REG_W-SET_LSB];
          read_data[VALID_BIT] = err_valid_reg;
        end
        ADDR_ERR_INJECT: begin
          read_data[0] = inject_single_reg;
          read_data[1] = inject_double_reg;
          read_data[WORD_LSB+:3] = inject_word_reg;
        end
        ADDR_POISON_LOST: read_data = poison_lost_reg;
        ADDR_POISON_IDX: read_data[POISON_W-1:0] = poison_idx_reg;
        ADDR_POISON_ADDR_LO:
        read_data = {
          poison_laddr[REG_W-SET_LSB-1:0] & {(REG_W - SET_LSB) {poison_valid}},
          slice_id & {SLICE_W{poison_valid}},
          {OFFSET_W{1'b0}}
        };
        ADDR_POISON_ADDR_HI: begin
          read_data[ADDR_W-REG_W-1:0] = poison_laddr[LADDR_W-1:REG_W-SET_LSB] &
              {(ADDR_W - REG_W) {poison_valid}};
          read_data[VALID_BIT] = poison_valid;
        end
        ADDR_POISON_CLEAR: ;
        default: read_ok = 1'b0;
      endcase
    end else if (page_pdp_pd) begin
      read_data[PD_W-1:0] = lrn_pd[paddr_cls*PD_W+:PD_W];
    end else if (page_way_mask) begin
      read_data[WAYS-1:0] = way_mask_reg[paddr_cls*WAYS+:WAYS];
    end else if (page_quota) begin
      read_data = quota_rdata;
    end else if (page_rd_quota) begin
      read_data = rd_quota_rdata;
    end else if (page_wr_quota) begin
      read_data = wr_quota_rdata;
    end else if (page_counters) begin
      read_data = count_rdata;
    end else begin
      read_ok = 1'b0;
    end
    if (!read_ok) begin
      read_data = {REG_W{1'b0}};
    end
  end

  // Write checks
  assign new_policy = s_apb_pwdata[POLICY_W-1:0];
  assign new_wb_cap = s_apb_pwdata[CAP_W-1:0];
  assign new_wb_maint = s_apb_pwdata[CAP_W-1:0];

  // A policy change needs quiesce and idle, and starts a state reset
  assign ctrl_refused = (new_policy > POLICY_PDP) |
      ((new_policy != policy_reg) & ~(quiesce_reg & status_idle & ~state_busy));
  assign policy_change = write_commit & (s_apb_paddr == ADDR_CTRL) & (new_policy != policy_reg);

  // Two classes at their cap and the maintenance partition must fit the buffer
  assign wb_split_cap = {new_wb_cap, 1'b0} + {2'b00, wb_maint_reg};
  assign wb_split_maint = {wb_cap_reg, 1'b0} + {2'b00, new_wb_maint};
  assign wb_cap_refused = (new_wb_cap == {CAP_W{1'b0}}) | (wb_split_cap > WB_SPLIT_LIMIT);
  assign wb_maint_refused = (new_wb_maint == {CAP_W{1'b0}}) | (wb_split_maint > WB_SPLIT_LIMIT);

  // A start is refused while a command runs, with OP 0, or for an empty range
  assign maint_running = maint_busy | maint_start_reg;
  assign maint_refused = s_apb_pwdata[START_BIT] &
      (maint_running | (s_apb_pwdata[1:0] == 2'b00) |
       (s_apb_pwdata[RANGE_BIT] & (maint_count_reg == {REG_W{1'b0}})));

  always @* begin
    write_ok = word_aligned & (s_apb_pstrb == 4'hF);
    if (page_fixed) begin
      case (s_apb_paddr)
        ADDR_ID, ADDR_CONFIG, ADDR_STATUS, ADDR_ERR_ADDR_LO, ADDR_POISON_ADDR_LO,
            ADDR_POISON_ADDR_HI:
        write_ok = 1'b0;
        ADDR_CTRL: write_ok = write_ok & ~ctrl_refused;
        ADDR_WB_CAP: write_ok = write_ok & ~wb_cap_refused;
        ADDR_WB_MAINT: write_ok = write_ok & ~wb_maint_refused;
        ADDR_PDP_CFG: write_ok = write_ok & (s_apb_pwdata[31:16] >= EPOCH_MIN);
        ADDR_MAINT_CMD: write_ok = write_ok & ~maint_refused;
        default: write_ok = write_ok & read_ok;
      endcase
    end else if (page_quota) begin
      write_ok = write_ok & ~quota_refused;
    end else if (page_rd_quota) begin
      write_ok = write_ok & ~rd_quota_refused;
    end else if (page_wr_quota) begin
      write_ok = write_ok & ~wr_quota_refused;
    end else if (!(page_way_mask | page_counters)) begin
      write_ok = 1'b0;
    end
  end

  always @* begin
    apb_err_next = apb_err_reg;
    if (setup) begin
      apb_err_next = s_apb_pwrite ? ~write_ok : ~read_ok;
    end
  end

  // Access phase
  assign write_commit = s_apb_psel & s_apb_penable & s_apb_pwrite & ~apb_err_reg;
  assign s_apb_pready = s_apb_psel & s_apb_penable & rst_n;
  assign s_apb_prdata = apb_rdata_reg;
  assign s_apb_pslverr = s_apb_psel & s_apb_penable & apb_err_reg;

  // Error events
  assign irq_events[0] = maint_done;
  assign irq_events[IRQ_ECC_CORR] = ecc_corr_evt;
  assign irq_events[IRQ_ECC_UNCORR] = ecc_uncorr_evt;
  assign irq_events[IRQ_FILL_ERR] = fill_err_evt;
  assign irq_events[IRQ_WB_ERR] = wb_err_evt;
  assign irq_events[IRQ_POISON_LOST] = |poison_lost;

  // Fixed registers
  always @* begin
    policy_next = policy_reg;
    quiesce_next = quiesce_reg;
    irq_status_next = irq_status_reg | irq_events;
    irq_mask_next = irq_mask_reg;
    epsilon_next = epsilon_reg;
    pdp_cfg_next = pdp_cfg_reg;
    wb_cap_next = wb_cap_reg;
    wb_maint_next = wb_maint_reg;
    maint_cmd_next = maint_cmd_reg;
    maint_setway_next = maint_setway_reg;
    maint_addr_lo_next = maint_addr_lo_reg;
    maint_addr_hi_next = maint_addr_hi_reg;
    maint_count_next = maint_count_reg;
    ecc_corr_next = ecc_corr_reg + {{(CNT_W - 1) {1'b0}}, ecc_corr_evt};
    ecc_uncorr_next = ecc_uncorr_reg + {{(CNT_W - 1) {1'b0}}, ecc_uncorr_evt};
    err_valid_next = err_valid_reg;
    err_laddr_next = err_laddr_reg;
    inject_single_next = inject_single_reg & ~inject_done;
    inject_double_next = inject_double_reg & ~inject_done;
    inject_word_next = inject_word_reg;

    // An event in the cycle of a W1C write stays set
    if (write_commit) begin
      case (s_apb_paddr)
        ADDR_CTRL: begin
          policy_next  = new_policy;
          quiesce_next = s_apb_pwdata[QUIESCE_BIT];
        end
        ADDR_IRQ_STATUS: irq_status_next = (irq_status_reg & ~s_apb_pwdata[IRQ_W-1:0]) | irq_events;
        ADDR_IRQ_MASK: irq_mask_next = s_apb_pwdata[IRQ_W-1:0];
        ADDR_EPSILON: epsilon_next = s_apb_pwdata[EPS_W-1:0];
        ADDR_PDP_CFG: pdp_cfg_next = s_apb_pwdata & PDP_CFG_MASK;
        ADDR_WB_CAP: wb_cap_next = new_wb_cap;
        ADDR_WB_MAINT: wb_maint_next = new_wb_maint;
        ADDR_MAINT_CMD: maint_cmd_next = s_apb_pwdata & MAINT_CMD_MASK;
        ADDR_MAINT_SETWAY: maint_setway_next = s_apb_pwdata & MAINT_SETWAY_MASK;
        ADDR_MAINT_ADDR_LO: maint_addr_lo_next = s_apb_pwdata & MAINT_ADDR_LO_MASK;
        ADDR_MAINT_ADDR_HI: maint_addr_hi_next = s_apb_pwdata & MAINT_ADDR_HI_MASK;
        ADDR_MAINT_COUNT: maint_count_next = s_apb_pwdata;
        ADDR_ECC_CORR: ecc_corr_next = {CNT_W{1'b0}};
        ADDR_ECC_UNCORR: ecc_uncorr_next = {CNT_W{1'b0}};
        ADDR_ERR_ADDR_HI: err_valid_next = err_valid_reg & ~s_apb_pwdata[VALID_BIT];
        ADDR_ERR_INJECT: begin
          inject_single_next = s_apb_pwdata[0];
          inject_double_next = s_apb_pwdata[1];
          inject_word_next   = s_apb_pwdata[WORD_LSB+:3];
        end
        default: ;
      endcase
    end

    // First error line, uncorrectable data first
    if (!err_valid_next) begin
      err_valid_next = ecc_uncorr_evt | fill_err_evt | wb_err_evt;
      if (ecc_uncorr_evt) begin
        err_laddr_next = ecc_err_laddr;
      end else if (fill_err_evt) begin
        err_laddr_next = fill_err_laddr;
      end else if (wb_err_evt) begin
        err_laddr_next = wb_err_laddr;
      end
    end
  end

  // Poison table access
  // The clear pulse leaves a cycle after the write, while the index cannot
  // change yet, because the next APB write commits two cycles later at the
  // earliest.
  always @* begin
    poison_lost_next  = poison_lost_reg + {{(CNT_W - 2) {1'b0}}, poison_lost};
    poison_idx_next   = poison_idx_reg;
    poison_clear_next = 1'b0;
    if (write_commit) begin
      case (s_apb_paddr)
        ADDR_POISON_LOST: poison_lost_next = {CNT_W{1'b0}};
        ADDR_POISON_IDX: poison_idx_next = s_apb_pwdata[POISON_W-1:0];
        ADDR_POISON_CLEAR: poison_clear_next = s_apb_pwdata[0];
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_lost_reg  <= {CNT_W{1'b0}};
      poison_idx_reg   <= {POISON_W{1'b0}};
      poison_clear_reg <= 1'b0;
    end else begin
      poison_lost_reg  <= poison_lost_next;
      poison_idx_reg   <= poison_idx_next;
      poison_clear_reg <= poison_clear_next;
    end
  end

  assign poison_idx   = poison_idx_reg;
  assign poison_clear = poison_clear_reg;

  // Way masks
  always @* begin
    way_mask_next = way_mask_reg;
    if (write_commit && page_way_mask) begin
      way_mask_next[paddr_cls*WAYS+:WAYS] = s_apb_pwdata[WAYS-1:0];
    end
  end

  // MSHR and tracker quotas. MSHR_QUOTA.MAX is not limited to the MSHR count.
  atc_regs_quota #(
      .FIELD_W      (QUOTA_W),
      .MAX_LIMIT    (MSHR_MAX_LIMIT),
      .SUM_LIMIT    (MSHRS - 1),
      .RESERVE_RESET(QUOTA_RESERVE_RESET),
      .MAX_RESET    (MSHR_MAX_RESET)
  ) u_mshr_quota (
      .clk          (clk),
      .rst_n        (rst_n),
      .quota_cls    (paddr_cls),
      .quota_wdata  (s_apb_pwdata),
      .quota_write  (write_commit & page_quota),
      .quota_refused(quota_refused),
      .quota_rdata  (quota_rdata),
      .cfg_reserve  (cfg_mshr_reserve),
      .cfg_max      (cfg_mshr_max)
  );

  atc_regs_quota #(
      .FIELD_W      (RD_QUOTA_W),
      .MAX_LIMIT    (RD_TRK),
      .SUM_LIMIT    (RD_TRK - 1),
      .RESERVE_RESET(QUOTA_RESERVE_RESET),
      .MAX_RESET    (RD_TRK)
  ) u_rd_quota (
      .clk          (clk),
      .rst_n        (rst_n),
      .quota_cls    (paddr_cls),
      .quota_wdata  (s_apb_pwdata),
      .quota_write  (write_commit & page_rd_quota),
      .quota_refused(rd_quota_refused),
      .quota_rdata  (rd_quota_rdata),
      .cfg_reserve  (cfg_rd_reserve),
      .cfg_max      (cfg_rd_max)
  );

  atc_regs_quota #(
      .FIELD_W      (WR_QUOTA_W),
      .MAX_LIMIT    (WR_TRK),
      .SUM_LIMIT    (WR_TRK - 1),
      .RESERVE_RESET(QUOTA_RESERVE_RESET),
      .MAX_RESET    (WR_TRK)
  ) u_wr_quota (
      .clk          (clk),
      .rst_n        (rst_n),
      .quota_cls    (paddr_cls),
      .quota_wdata  (s_apb_pwdata),
      .quota_write  (write_commit & page_wr_quota),
      .quota_refused(wr_quota_refused),
      .quota_rdata  (wr_quota_rdata),
      .cfg_reserve  (cfg_wr_reserve),
      .cfg_max      (cfg_wr_max)
  );

  // Lookup counters
  atc_regs_counters u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .s3_valid   (s3_valid),
      .s3_op      (s3_op),
      .s3_cls     (s3_cls),
      .s3_kind    (s3_kind),
      .s3_evict   (s3_evict),
      .count_idx  (paddr_counter),
      .count_clear(write_commit & page_counters),
      .count_rdata(count_rdata)
  );

  always @* begin
    ev_init_next = s3_valid && (s3_op == sweep_op_reg);
  end

  // Init sweep after reset, state sweep after a policy change
  always @* begin
    init_issue_next = init_issue_reg;
    if (maint_req_valid && maint_req_ready) begin
      init_issue_next = init_issue_reg + 1'b1;
    end
    init_done_next = init_done_reg;
    if (ev_init_reg && !init_done_reg[SET_W]) begin
      init_done_next = init_done_reg + 1'b1;
    end
    sweep_op_next  = sweep_op_reg;
    lrn_clear_next = 1'b0;
    if (policy_change) begin
      init_issue_next = {(SET_W + 1) {1'b0}};
      init_done_next  = {(SET_W + 1) {1'b0}};
      sweep_op_next   = OP_STATE;
      lrn_clear_next  = 1'b1;
    end
  end

  assign maint_req_valid = sweep_on_reg & ~init_issue_reg[SET_W];
  assign maint_req_op = sweep_op_reg;
  assign maint_req_laddr = {{(LADDR_W - SET_W) {1'b0}}, init_issue_reg[SET_W-1:0]};

  // Maintenance command, taken by the engine one cycle after the write
  assign maint_start_next = write_commit & (s_apb_paddr == ADDR_MAINT_CMD) &
      s_apb_pwdata[START_BIT];
  assign maint_start = maint_start_reg;
  assign maint_op = maint_cmd_reg[1:0];
  assign maint_range = maint_cmd_reg[RANGE_BIT];
  assign maint_way = maint_setway_reg[WAY_LSB+:WAY_W];
  assign maint_set = maint_setway_reg[WAY_LSB-1:0];
  assign maint_laddr = {maint_addr_hi_reg[ADDR_W-REG_W-1:0], maint_addr_lo_reg[REG_W-1:LINE_LSB]};
  assign maint_count = maint_count_reg;

  // Outputs
  assign accept_en = status_ready & ~state_busy & ~quiesce_reg & rst_n;
  assign lrn_clear = lrn_clear_reg;
  assign cfg_pdp_cover = pdp_cfg_reg[3:0];
  assign cfg_pdp_epoch = pdp_cfg_reg[31:16];
  assign irq = rst_n & (|(irq_status_reg & irq_mask_reg));
  assign cfg_policy = policy_reg;
  assign cfg_way_mask = way_mask_reg;
  assign cfg_wb_cap = wb_cap_reg;
  assign cfg_wb_maint = wb_maint_reg;
  assign cfg_epsilon = epsilon_reg;
  assign inject_single = inject_single_reg;
  assign inject_double = inject_double_reg;
  assign inject_word = inject_word_reg;

  // Flops
  always @(posedge clk) begin
    if (!rst_n) begin
      apb_err_reg <= 1'b0;
      policy_reg <= POLICY_LRU;
      quiesce_reg <= 1'b0;
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_mask_reg <= {IRQ_W{1'b0}};
      epsilon_reg <= EPSILON_RESET;
      pdp_cfg_reg <= PDP_CFG_RESET;
      wb_cap_reg <= WB_CAP_RESET;
      wb_maint_reg <= WB_MAINT_RESET;
      maint_cmd_reg <= {REG_W{1'b0}};
      maint_setway_reg <= {REG_W{1'b0}};
      maint_addr_lo_reg <= {REG_W{1'b0}};
      maint_addr_hi_reg <= {REG_W{1'b0}};
      maint_count_reg <= {REG_W{1'b0}};
      maint_start_reg <= 1'b0;
      ecc_corr_reg <= {CNT_W{1'b0}};
      ecc_uncorr_reg <= {CNT_W{1'b0}};
      err_valid_reg <= 1'b0;
      err_laddr_reg <= {LADDR_W{1'b0}};
      inject_single_reg <= 1'b0;
      inject_double_reg <= 1'b0;
      inject_word_reg <= 3'd0;
      way_mask_reg <= {(CLASSES * WAYS) {1'b1}};
      ev_init_reg <= 1'b0;
      sweep_on_reg <= 1'b0;
      ready_reg <= 1'b0;
      sweep_op_reg <= OP_INIT;
      lrn_clear_reg <= 1'b0;
      init_issue_reg <= {(SET_W + 1) {1'b0}};
      init_done_reg <= {(SET_W + 1) {1'b0}};
    end else begin
      apb_err_reg <= apb_err_next;
      policy_reg <= policy_next;
      quiesce_reg <= quiesce_next;
      irq_status_reg <= irq_status_next;
      irq_mask_reg <= irq_mask_next;
      epsilon_reg <= epsilon_next;
      pdp_cfg_reg <= pdp_cfg_next;
      wb_cap_reg <= wb_cap_next;
      wb_maint_reg <= wb_maint_next;
      maint_cmd_reg <= maint_cmd_next;
      maint_setway_reg <= maint_setway_next;
      maint_addr_lo_reg <= maint_addr_lo_next;
      maint_addr_hi_reg <= maint_addr_hi_next;
      maint_count_reg <= maint_count_next;
      maint_start_reg <= maint_start_next;
      ecc_corr_reg <= ecc_corr_next;
      ecc_uncorr_reg <= ecc_uncorr_next;
      err_valid_reg <= err_valid_next;
      err_laddr_reg <= err_laddr_next;
      inject_single_reg <= inject_single_next;
      inject_double_reg <= inject_double_next;
      inject_word_reg <= inject_word_next;
      way_mask_reg <= way_mask_next;
      ev_init_reg <= ev_init_next;
      sweep_on_reg <= 1'b1;
      init_issue_reg <= init_issue_next;
      ready_reg <= ready_reg | (init_done_reg[SET_W] & ~lrn_init_busy);
      sweep_op_reg <= sweep_op_next;
      lrn_clear_reg <= lrn_clear_next;
      init_done_reg <= init_done_next;
    end
  end

  // Read data
  always @(posedge clk) begin
    if (setup) begin
      apb_rdata_reg <= read_data;
    end
  end

endmodule
