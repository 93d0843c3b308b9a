// APB4 registers of the home node: identification, status, the error log and
// counters, the interrupt, filter error injection and the class quotas. As in
// the slice, every access is decoded in its setup phase and the read data and
// refusal are registered, so the access phase completes with no wait state.
// Up to six error ports (five units, the memory manager with two) report in
// one cycle. Each error counts, and the first by unit order is logged while
// the log is empty. The event counters are a submodule, and the quota arrays
// are the slice's (atc_regs_quota).

module atc_hn_regs #(
    parameter SET_W = 10
) (
    input wire       clk,
    input wire       rst_n,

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

    // Status
    input wire init_done,
    input wire idle,

    // Error events, in logging order
    input wire        intake_err_valid,
    input wire [55:0] intake_err_rec,
    input wire        trk_err_valid,
    input wire [55:0] trk_err_rec,
    input wire        snp_err_valid,
    input wire [55:0] snp_err_rec,
    input wire        mem_err_valid,
    input wire [55:0] mem_err_rec,
    input wire        pipe_err_valid,
    input wire [55:0] pipe_err_rec,
    input wire        ecc_corr_valid,

    // Second error port of the memory manager, logged after the first
    input wire        mem_wr_err_valid,
    input wire [55:0] mem_wr_err_rec,

    // Counter events
    input wire       ev_req_valid,
    input wire [2:0] ev_req_op,
    input wire       ev_hit,
    input wire       ev_miss,
    input wire       ev_snoop,
    input wire       ev_backinv,
    input wire       ev_dirty_rsp,

    // Error injection
    input  wire       inj_used,
    output wire       inj_single,
    output wire       inj_double,
    output wire [3:0] inj_way,

    // Quotas
    output wire [111:0] cfg_trk_reserve,
    output wire [111:0] cfg_trk_max,
    output wire [ 79:0] cfg_bib_reserve,
    output wire [ 79:0] cfg_bib_max
);

  `include "atc_hn_defs.vh"

  localparam REG_W = HN_APB_DATA_W;
  localparam CNT_W = 32;
  localparam IRQ_W = 2;
  localparam SOURCES = 6;
  localparam SUM_W = 3;
  localparam TRK_Q_W = HN_TRK_Q_W;
  localparam BIB_Q_W = HN_BIB_Q_W;

  // Register offsets
  localparam [HN_APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam [HN_APB_ADDR_W-1:0] ADDR_CONFIG = 12'h004;
  localparam [HN_APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam [HN_APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam [HN_APB_ADDR_W-1:0] ADDR_IRQ_MASK = 12'h014;
  localparam [HN_APB_ADDR_W-1:0] ADDR_ERR_COUNT = 12'h018;
  localparam [HN_APB_ADDR_W-1:0] ADDR_ERR_INFO = 12'h01C;
  localparam [HN_APB_ADDR_W-1:0] ADDR_ERR_ADDR_LO = 12'h020;
  localparam [HN_APB_ADDR_W-1:0] ADDR_ERR_ADDR_HI = 12'h024;
  localparam [HN_APB_ADDR_W-1:0] ADDR_ECC_CORR = 12'h040;
  localparam [HN_APB_ADDR_W-1:0] ADDR_FILTER_INJECT = 12'h044;
  localparam [HN_APB_ADDR_W-1:0] ADDR_ECC_UNCORR = 12'h048;

  // Pages of 16 words: event counters, TRK_QUOTA and BIB_QUOTA
  localparam [5:0] PAGE_COUNTERS = 6'h02;
  localparam [5:0] PAGE_TRK_QUOTA = 6'h04;
  localparam [5:0] PAGE_BIB_QUOTA = 6'h05;

  // Fixed values
  localparam [REG_W-1:0] ID_VALUE = 32'h4154_4E01;
  localparam [REG_W-1:0] CONFIG_VALUE = ((HN_BIB - 1) << 16) | ((HN_TRK - 1) << 8) | SET_W;

  // Field positions
  localparam IRQ_ERROR = 0;
  localparam IRQ_ECC_CORR = 1;
  localparam INFO_NODE_LSB = 8;
  localparam INFO_ID_LSB = 16;
  localparam VALID_BIT = 31;
  localparam LO_LADDR_W = REG_W - HN_SET_LSB;
  localparam HI_ADDR_W = HN_ADDR_W - REG_W;
  localparam INJ_SINGLE = 0;
  localparam INJ_DOUBLE = 1;
  localparam INJ_WAY_LSB = 4;

  // Error record fields
  localparam REC_LADDR_LSB = 0;
  localparam REC_ID_LSB = HN_LADDR_W;
  localparam REC_NODE_LSB = REC_ID_LSB + 8;
  localparam REC_CODE_LSB = REC_NODE_LSB + HN_NODE_W;

  // Access phases
  wire                    setup;
  wire                    write_commit;
  wire                    word_aligned;
  reg  [       REG_W-1:0] read_data;
  reg                     read_ok;
  reg                     write_ok;
  reg  [       REG_W-1:0] apb_rdata_reg;
  reg                     apb_err_reg;
  reg                     apb_err_next;

  // Registers
  reg  [       IRQ_W-1:0] irq_status_reg;
  reg  [       IRQ_W-1:0] irq_status_next;
  reg  [       IRQ_W-1:0] irq_mask_reg;
  reg  [       IRQ_W-1:0] irq_mask_next;
  reg  [       CNT_W-1:0] err_count_reg;
  reg  [       CNT_W-1:0] err_count_next;
  reg  [       CNT_W-1:0] ecc_corr_reg;
  reg  [       CNT_W-1:0] ecc_corr_next;
  reg  [       CNT_W-1:0] ecc_uncorr_reg;
  reg  [       CNT_W-1:0] ecc_uncorr_next;
  reg                     inj_single_reg;
  reg                     inj_single_next;
  reg                     inj_double_reg;
  reg                     inj_double_next;
  reg  [    HN_WAY_W-1:0] inj_way_reg;
  reg  [    HN_WAY_W-1:0] inj_way_next;
  reg                     log_valid_reg;
  reg                     log_valid_next;
  reg  [HN_ERR_REC_W-1:0] log_rec_reg;
  reg  [HN_ERR_REC_W-1:0] log_rec_next;

  // Error events
  wire [     SOURCES-1:0] err_events;
  wire [       SUM_W-1:0] err_sum;
  wire [         CNT_W:0] err_count_sum;
  wire [       CNT_W-1:0] err_count_base;
  wire [         CNT_W:0] ecc_corr_sum;
  wire [       CNT_W-1:0] ecc_corr_base;
  wire [         CNT_W:0] ecc_uncorr_sum;
  wire [       CNT_W-1:0] ecc_uncorr_base;
  wire [       IRQ_W-1:0] irq_events;
  reg  [HN_ERR_REC_W-1:0] first_rec;
  wire                    count_clear;
  wire                    ecc_clear;
  wire                    uncorr_clear;

  // Pages
  wire                    page_counters;
  wire                    page_trk_quota;
  wire                    page_bib_quota;
  wire [    HN_CLS_W-1:0] paddr_idx;
  wire                    counter_known;
  wire [       REG_W-1:0] counter_rdata;
  wire                    trk_quota_refused;
  wire                    bib_quota_refused;
  wire [       REG_W-1:0] trk_quota_rdata;
  wire [       REG_W-1:0] bib_quota_rdata;

  // Log fields
  wire [    HN_ERR_W-1:0] log_code;
  wire [   HN_NODE_W-1:0] log_node;
  wire [             7:0] log_id;
  wire [  HN_LADDR_W-1:0] log_laddr;

  assign log_code = log_rec_reg[REC_CODE_LSB+:HN_ERR_W];
  assign log_node = log_rec_reg[REC_NODE_LSB+:HN_NODE_W];
  assign log_id = log_rec_reg[REC_ID_LSB+:8];
  assign log_laddr = log_rec_reg[REC_LADDR_LSB+:HN_LADDR_W];

  // Address decode
  assign setup = s_apb_psel & ~s_apb_penable;
  assign word_aligned = s_apb_paddr[1:0] == 2'b00;
  assign page_counters = s_apb_paddr[11:6] == PAGE_COUNTERS;
  assign page_trk_quota = s_apb_paddr[11:6] == PAGE_TRK_QUOTA;
  assign page_bib_quota = s_apb_paddr[11:6] == PAGE_BIB_QUOTA;
  assign paddr_idx = s_apb_paddr[5:2];

  // Read mux
  always @* begin
    read_data = {REG_W{1'b0}};
    read_ok   = word_aligned;
    case (s_apb_paddr)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_CONFIG: read_data = CONFIG_VALUE;
      ADDR_STATUS: read_data[1:0] = {idle, init_done};
      ADDR_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_reg;
      ADDR_IRQ_MASK: read_data[IRQ_W-1:0] = irq_mask_reg;
      ADDR_ERR_COUNT: read_data = err_count_reg;
      ADDR_ERR_INFO: begin
        read_data[HN_ERR_W-1:0] = log_code & {HN_ERR_W{log_valid_reg}};
        read_data[INFO_NODE_LSB+:HN_NODE_W] = log_node & {HN_NODE_W{log_valid_reg}};
        read_data[INFO_ID_LSB+:8] = log_id & {8{log_valid_reg}};
        read_data[VALID_BIT] = log_valid_reg;
      end
      ADDR_ERR_ADDR_LO:
      read_data = {
        log_laddr[LO_LADDR_W-1:0] & {LO_LADDR_W{log_valid_reg}},
        {HN_SLICE_W{1'b0}},
        {HN_OFFSET_W{1'b0}}
      };
      ADDR_ERR_ADDR_HI: begin
        read_data[HI_ADDR_W-1:0] = log_laddr[HN_LADDR_W-1:LO_LADDR_W] & {HI_ADDR_W{log_valid_reg}};
      end
      ADDR_ECC_CORR: read_data = ecc_corr_reg;
      ADDR_FILTER_INJECT: begin
        read_data[INJ_SINGLE] = inj_single_reg;
        read_data[INJ_DOUBLE] = inj_double_reg;
        read_data[INJ_WAY_LSB+:HN_WAY_W] = inj_way_reg;
      end
      ADDR_ECC_UNCORR: read_data = ecc_uncorr_reg;
      default: begin
        if (page_counters) begin
          read_data = counter_rdata;
          read_ok   = read_ok & counter_known;
        end else if (page_trk_quota) begin
          read_data = trk_quota_rdata;
        end else if (page_bib_quota) begin
          read_data = bib_quota_rdata;
        end else begin
          read_ok = 1'b0;
        end
      end
    endcase
    if (!read_ok) begin
      read_data = {REG_W{1'b0}};
    end
  end

  // Write decode
  always @* begin
    write_ok = word_aligned & (s_apb_pstrb == 4'hF);
    case (s_apb_paddr)
      ADDR_IRQ_STATUS, ADDR_IRQ_MASK, ADDR_ERR_COUNT, ADDR_ERR_ADDR_HI, ADDR_ECC_CORR,
          ADDR_FILTER_INJECT, ADDR_ECC_UNCORR:
      ;
      default: begin
        if (page_counters) begin
          write_ok = write_ok & counter_known;
        end else if (page_trk_quota) begin
          write_ok = write_ok & ~trk_quota_refused;
        end else if (page_bib_quota) begin
          write_ok = write_ok & ~bib_quota_refused;
        end else begin
          write_ok = 1'b0;
        end
      end
    endcase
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
  assign err_events = {
    pipe_err_valid, mem_wr_err_valid, mem_err_valid, snp_err_valid, trk_err_valid, intake_err_valid
  };
  assign err_sum = {2'b00, err_events[0]} + {2'b00, err_events[1]} + {2'b00, err_events[2]} +
      {2'b00, err_events[3]} + {2'b00, err_events[4]} + {2'b00, err_events[5]};
  assign irq_events[IRQ_ERROR] = |err_events;
  assign irq_events[IRQ_ECC_CORR] = ecc_corr_valid;

  always @* begin
    if (intake_err_valid) begin
      first_rec = intake_err_rec;
    end else if (trk_err_valid) begin
      first_rec = trk_err_rec;
    end else if (snp_err_valid) begin
      first_rec = snp_err_rec;
    end else if (mem_err_valid) begin
      first_rec = mem_err_rec;
    end else if (mem_wr_err_valid) begin
      first_rec = mem_wr_err_rec;
    end else begin
      first_rec = pipe_err_rec;
    end
  end

  // Counters saturate. Events in the cycle of a clearing write still count.
  assign count_clear = write_commit & (s_apb_paddr == ADDR_ERR_COUNT);
  assign ecc_clear = write_commit & (s_apb_paddr == ADDR_ECC_CORR);
  assign uncorr_clear = write_commit & (s_apb_paddr == ADDR_ECC_UNCORR);
  assign err_count_base = count_clear ? {CNT_W{1'b0}} : err_count_reg;
  assign ecc_corr_base = ecc_clear ? {CNT_W{1'b0}} : ecc_corr_reg;
  assign ecc_uncorr_base = uncorr_clear ? {CNT_W{1'b0}} : ecc_uncorr_reg;
  assign err_count_sum = {1'b0, err_count_base} + {{(CNT_W + 1 - SUM_W) {1'b0}}, err_sum};
  assign ecc_corr_sum = {1'b0, ecc_corr_base} + {{CNT_W{1'b0}}, ecc_corr_valid};
  // ECC_UNCORR counts the lookups that found an uncorrectable way, which are
  // the cycles of the pipeline's error port
  assign ecc_uncorr_sum = {1'b0, ecc_uncorr_base} + {{CNT_W{1'b0}}, pipe_err_valid};

  always @* begin
    err_count_next  = err_count_sum[CNT_W] ? {CNT_W{1'b1}} : err_count_sum[CNT_W-1:0];
    ecc_corr_next   = ecc_corr_sum[CNT_W] ? {CNT_W{1'b1}} : ecc_corr_sum[CNT_W-1:0];
    ecc_uncorr_next = ecc_uncorr_sum[CNT_W] ? {CNT_W{1'b1}} : ecc_uncorr_sum[CNT_W-1:0];
  end

  // Filter error injection. SINGLE and DOUBLE clear when the pipeline uses
  // them, and a write in the cycle of a use wins.
  always @* begin
    inj_single_next = inj_single_reg & ~inj_used;
    inj_double_next = inj_double_reg & ~inj_used;
    inj_way_next = inj_way_reg;
    if (write_commit && (s_apb_paddr == ADDR_FILTER_INJECT)) begin
      inj_single_next = s_apb_pwdata[INJ_SINGLE];
      inj_double_next = s_apb_pwdata[INJ_DOUBLE];
      inj_way_next = s_apb_pwdata[INJ_WAY_LSB+:HN_WAY_W];
    end
  end

  // Interrupts and the error log
  // An event in the cycle of a W1C write or of a log clear stays set, and
  // the log then takes the event of that cycle.
  always @* begin
    irq_status_next = irq_status_reg | irq_events;
    irq_mask_next = irq_mask_reg;
    log_valid_next = log_valid_reg;
    log_rec_next = log_rec_reg;
    if (write_commit) begin
      case (s_apb_paddr)
        ADDR_IRQ_STATUS: irq_status_next = (irq_status_reg & ~s_apb_pwdata[IRQ_W-1:0]) | irq_events;
        ADDR_IRQ_MASK: irq_mask_next = s_apb_pwdata[IRQ_W-1:0];
        ADDR_ERR_ADDR_HI: log_valid_next = log_valid_reg & ~s_apb_pwdata[VALID_BIT];
        default: ;
      endcase
    end
    if (!log_valid_next && (|err_events)) begin
      log_valid_next = 1'b1;
      log_rec_next   = first_rec;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_err_reg <= 1'b0;
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_mask_reg <= {IRQ_W{1'b0}};
      err_count_reg <= {CNT_W{1'b0}};
      ecc_corr_reg <= {CNT_W{1'b0}};
      ecc_uncorr_reg <= {CNT_W{1'b0}};
      inj_single_reg <= 1'b0;
      inj_double_reg <= 1'b0;
      inj_way_reg <= {HN_WAY_W{1'b0}};
      log_valid_reg <= 1'b0;
      log_rec_reg <= {HN_ERR_REC_W{1'b0}};
    end else begin
      apb_err_reg <= apb_err_next;
      irq_status_reg <= irq_status_next;
      irq_mask_reg <= irq_mask_next;
      err_count_reg <= err_count_next;
      ecc_corr_reg <= ecc_corr_next;
      ecc_uncorr_reg <= ecc_uncorr_next;
      inj_single_reg <= inj_single_next;
      inj_double_reg <= inj_double_next;
      inj_way_reg <= inj_way_next;
      log_valid_reg <= log_valid_next;
      log_rec_reg <= log_rec_next;
    end
  end

  always @(posedge clk) begin
    if (setup) begin
      apb_rdata_reg <= read_data;
    end
  end

  assign irq = rst_n & (|(irq_status_reg & irq_mask_reg));

  assign inj_single = inj_single_reg;
  assign inj_double = inj_double_reg;
  assign inj_way = inj_way_reg;

  // Event counters
  atc_hn_regs_counters u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .ev_req_valid(ev_req_valid),
      .ev_req_op   (ev_req_op),
      .ev_hit      (ev_hit),
      .ev_miss     (ev_miss),
      .ev_snoop    (ev_snoop),
      .ev_backinv  (ev_backinv),
      .ev_dirty_rsp(ev_dirty_rsp),
      .count_idx   (paddr_idx),
      .count_clear (write_commit & page_counters),
      .count_known (counter_known),
      .count_rdata (counter_rdata)
  );

  // Tracker and BIB quotas, with the slice's rules. A new quota is in the
  // cfg outputs from the cycle after the write's access phase.
  atc_regs_quota #(
      .FIELD_W      (TRK_Q_W),
      .MAX_LIMIT    (HN_TRK),
      .SUM_LIMIT    (HN_TRK - 1),
      .RESERVE_RESET(1),
      .MAX_RESET    (HN_TRK)
  ) u_trk_quota (
      .clk          (clk),
      .rst_n        (rst_n),
      .quota_cls    (paddr_idx),
      .quota_wdata  (s_apb_pwdata),
      .quota_write  (write_commit & page_trk_quota),
      .quota_refused(trk_quota_refused),
      .quota_rdata  (trk_quota_rdata),
      .cfg_reserve  (cfg_trk_reserve),
      .cfg_max      (cfg_trk_max)
  );

  atc_regs_quota #(
      .FIELD_W      (BIB_Q_W),
      .MAX_LIMIT    (HN_BIB),
      .SUM_LIMIT    (HN_BIB - 1),
      .RESERVE_RESET(0),
      .MAX_RESET    (HN_BIB)
  ) u_bib_quota (
      .clk          (clk),
      .rst_n        (rst_n),
      .quota_cls    (paddr_idx),
      .quota_wdata  (s_apb_pwdata),
      .quota_write  (write_commit & page_bib_quota),
      .quota_refused(bib_quota_refused),
      .quota_rdata  (bib_quota_rdata),
      .cfg_reserve  (cfg_bib_reserve),
      .cfg_max      (cfg_bib_max)
  );

endmodule
