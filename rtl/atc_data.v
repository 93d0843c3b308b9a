// Data array of the slice with SECDED per 64-bit word.
// Every operation that needs line data reads its row once in D1, the row comes
// out of the bank in D2, is corrected in D3 and merged and re-encoded in D4.
// Array writes leave D4 through the data write queue and drain into banks that
// D1 leaves idle. Each row is forwarded from D4 and from the queue into younger
// operations, so every operation sees the lines of all older writes.

module atc_data #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // S3 bus
    input wire         s3_valid,
    input wire [  2:0] s3_op,
    input wire [ 38:0] s3_laddr,
    input wire [  5:0] s3_idx,
    input wire         s3_full,
    input wire [  2:0] s3_kind,
    input wire [  3:0] s3_way,
    // A clean victim needs no data, so only the dirty flag is used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire         s3_evict,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire         s3_evict_dirty,
    input wire [ 38:0] s3_evict_laddr,
    input wire [  3:0] s3_wbb_idx,
    input wire [  1:0] s3_inst_resp,
    input wire         s3_inst_bypass,
    input wire [511:0] s3_inst_data,
    input wire [511:0] wdb_rd_data,
    input wire [ 63:0] wdb_rd_strb,

    // Error injection
    input  wire       inject_single,
    input  wire       inject_double,
    input  wire [2:0] inject_word,
    output wire       inject_done,

    // Read data in D3
    output wire         d3_rd_valid,
    output wire [  5:0] d3_rd_idx,
    output wire [511:0] d3_rd_data,
    output wire [  1:0] d3_rd_resp,

    // Write completion in D4
    output wire       d4_wr_valid,
    output wire [4:0] d4_wr_idx,
    output wire [1:0] d4_wr_resp,

    // Write-back buffer line
    output wire         wbb_wr_valid,
    output wire [  3:0] wbb_wr_idx,
    output wire [511:0] wbb_wr_data,
    output wire [ 63:0] wbb_wr_strb,

    // Data write queue credits
    output wire [1:0] dwq_credit_ret,
    output wire       dwq_drain_req,

    // ECC events
    output wire        ecc_corr_evt,
    output wire        ecc_uncorr_evt,
    output wire [38:0] ecc_err_laddr,

    // Dirty victim written back with an uncorrectable word
    output wire        victim_uncorr_evt,
    output wire [38:0] victim_uncorr_laddr
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANKS = 4;
  localparam BANK_W = 2;
  localparam KEY_W = SET_W + WAY_W;
  localparam ROW_W = SET_W - BANK_W + WAY_W;
  localparam ROWS = 1 << ROW_W;

  // Stage flags
  localparam FLAG_W = 8;
  localparam F_READ = 0;
  localparam F_WRITE = 1;
  localparam F_MERGE = 2;
  localparam F_RESP_RD = 3;
  localparam F_RESP_WR = 4;
  localparam F_VICTIM = 5;
  localparam F_BYPASS = 6;
  localparam F_CREDIT = 7;

  // Check bits stored over a word that must stay uncorrectable. Two check
  // bits give an even syndrome, which the decoder never corrects.
  localparam [7:0] POISON_CHECK = 8'h03;

  integer i;
  genvar g;

  // S3 capture
  reg                    d1_valid_reg;
  reg                    d1_valid_next;
  reg  [       OP_W-1:0] d1_op_reg;
  reg  [       OP_W-1:0] d1_op_next;
  reg  [     KIND_W-1:0] d1_kind_reg;
  reg  [     KIND_W-1:0] d1_kind_next;
  reg                    d1_full_reg;
  reg                    d1_full_next;
  reg                    d1_evict_dirty_reg;
  reg                    d1_evict_dirty_next;
  reg  [            1:0] d1_inst_resp_reg;
  reg  [            1:0] d1_inst_resp_next;
  reg                    d1_inst_bypass_reg;
  reg                    d1_inst_bypass_next;
  reg  [    LADDR_W-1:0] d1_laddr_reg;
  reg  [    LADDR_W-1:0] d1_laddr_next;
  reg  [    LADDR_W-1:0] d1_evict_laddr_reg;
  reg  [    LADDR_W-1:0] d1_evict_laddr_next;
  reg  [      WAY_W-1:0] d1_way_reg;
  reg  [      WAY_W-1:0] d1_way_next;
  reg  [      IDX_W-1:0] d1_idx_reg;
  reg  [      IDX_W-1:0] d1_idx_next;
  reg  [      WBB_W-1:0] d1_wbb_idx_reg;
  reg  [      WBB_W-1:0] d1_wbb_idx_next;
  reg  [     LINE_W-1:0] d1_wdata_reg;
  reg  [     LINE_W-1:0] d1_wdata_next;
  reg  [ LINE_BYTES-1:0] d1_wstrb_reg;
  reg  [ LINE_BYTES-1:0] d1_wstrb_next;

  // D1 decode
  reg  [     FLAG_W-1:0] d1_flags;
  reg  [      KEY_W-1:0] d1_key;
  reg  [    LADDR_W-1:0] d1_err_laddr;
  reg                    d1_is_read;
  reg                    d1_is_write;
  reg                    d1_is_install;
  reg                    d1_hit;
  reg                    d1_full_write;

  // D2
  reg  [     FLAG_W-1:0] d2_flags_reg;
  reg  [     FLAG_W-1:0] d2_flags_next;
  reg  [      KEY_W-1:0] d2_key_reg;
  reg  [      KEY_W-1:0] d2_key_next;
  reg  [      IDX_W-1:0] d2_idx_reg;
  reg  [      IDX_W-1:0] d2_idx_next;
  reg  [      WBB_W-1:0] d2_wbb_idx_reg;
  reg  [      WBB_W-1:0] d2_wbb_idx_next;
  reg  [    LADDR_W-1:0] d2_err_laddr_reg;
  reg  [    LADDR_W-1:0] d2_err_laddr_next;
  reg  [     LINE_W-1:0] d2_wdata_reg;
  reg  [     LINE_W-1:0] d2_wdata_next;
  reg  [ LINE_BYTES-1:0] d2_wstrb_reg;
  reg  [ LINE_BYTES-1:0] d2_wstrb_next;

  // D3
  reg  [     FLAG_W-1:0] d3_flags_reg;
  reg  [     FLAG_W-1:0] d3_flags_next;
  reg  [      KEY_W-1:0] d3_key_reg;
  reg  [      KEY_W-1:0] d3_key_next;
  reg  [      IDX_W-1:0] d3_idx_reg;
  reg  [      IDX_W-1:0] d3_idx_next;
  reg  [      WBB_W-1:0] d3_wbb_idx_reg;
  reg  [      WBB_W-1:0] d3_wbb_idx_next;
  reg  [    LADDR_W-1:0] d3_err_laddr_reg;
  reg  [    LADDR_W-1:0] d3_err_laddr_next;
  reg  [     LINE_W-1:0] d3_wdata_reg;
  reg  [     LINE_W-1:0] d3_wdata_next;
  reg  [ LINE_BYTES-1:0] d3_wstrb_reg;
  reg  [ LINE_BYTES-1:0] d3_wstrb_next;
  reg  [LINE_CODE_W-1:0] d3_code_reg;
  reg  [LINE_CODE_W-1:0] d3_code_next;

  // D4
  reg  [     FLAG_W-1:0] d4_flags_reg;
  reg  [     FLAG_W-1:0] d4_flags_next;
  reg  [      KEY_W-1:0] d4_key_reg;
  reg  [      KEY_W-1:0] d4_key_next;
  reg  [   WR_TRK_W-1:0] d4_idx_reg;
  reg  [   WR_TRK_W-1:0] d4_idx_next;
  reg  [      WBB_W-1:0] d4_wbb_idx_reg;
  reg  [      WBB_W-1:0] d4_wbb_idx_next;
  reg  [    LADDR_W-1:0] d4_err_laddr_reg;
  reg  [    LADDR_W-1:0] d4_err_laddr_next;
  reg  [     LINE_W-1:0] d4_wdata_reg;
  reg  [     LINE_W-1:0] d4_wdata_next;
  reg  [ LINE_BYTES-1:0] d4_wstrb_reg;
  reg  [ LINE_BYTES-1:0] d4_wstrb_next;
  reg  [     LINE_W-1:0] d4_base_reg;
  reg  [     LINE_W-1:0] d4_base_next;
  reg  [      WORDS-1:0] d4_bad_reg;
  reg  [      WORDS-1:0] d4_bad_next;
  reg  [      WORDS-1:0] d4_corr_reg;
  reg  [      WORDS-1:0] d4_corr_next;

  // Banks and queue
  wire [LINE_CODE_W-1:0] bank_rd_data        [0:BANKS-1];
  reg  [      BANKS-1:0] bank_read;
  reg  [      BANKS-1:0] bank_drain;
  wire [     BANK_W-1:0] d1_bank;
  wire [      ROW_W-1:0] d1_row;
  wire [     BANK_W-1:0] d2_bank;
  wire [     BANK_W-1:0] head_bank;
  wire [      ROW_W-1:0] head_row;
  wire                   dwq_head_valid;
  wire [      KEY_W-1:0] dwq_head_key;
  wire [LINE_CODE_W-1:0] dwq_head_code;
  wire                   dwq_lookup_hit;
  wire [LINE_CODE_W-1:0] dwq_lookup_code;
  wire                   dwq_push;
  wire                   dwq_pop;
  wire                   dwq_full;

  // Correction and merge
  wire [     LINE_W-1:0] dec_data;
  wire [      WORDS-1:0] dec_corr;
  wire [      WORDS-1:0] dec_uncorr;
  reg                    fwd_d2;
  reg                    fwd_d3;
  reg  [     LINE_W-1:0] d3_line;
  reg  [      WORDS-1:0] d3_bad;
  reg  [      WORDS-1:0] d3_corr;
  reg  [ LINE_BYTES-1:0] d4_strobe;
  reg  [     LINE_W-1:0] d4_merged;
  reg  [      WORDS-1:0] d4_written;
  reg  [      WORDS-1:0] d4_keep_bad;
  reg  [      WORDS-1:0] d4_inject;
  reg  [      WORDS-1:0] d4_stored_bad;
  reg  [      WORDS-1:0] d4_stored_corr;
  wire [LINE_CODE_W-1:0] d4_enc_code;
  reg  [LINE_CODE_W-1:0] d4_code;
  wire                   inject_arm;
  wire                   credit_free;

  // S3 capture

  always @* begin
    d1_valid_next       = s3_valid;
    d1_op_next          = s3_op;
    d1_kind_next        = s3_kind;
    d1_full_next        = s3_full;
    d1_evict_dirty_next = s3_evict_dirty;
    d1_inst_resp_next   = s3_inst_resp;
    d1_inst_bypass_next = s3_inst_bypass;
    d1_laddr_next       = s3_laddr;
    d1_evict_laddr_next = s3_evict_laddr;
    d1_way_next         = s3_way;
    d1_idx_next         = s3_idx;
    d1_wbb_idx_next     = s3_wbb_idx;
    d1_wdata_next       = d1_wdata_reg;
    d1_wstrb_next       = d1_wstrb_reg;

    // Line data is taken only by writers, which keeps the wide stages quiet
    if (s3_valid && s3_op == OP_INSTALL) begin
      d1_wdata_next = s3_inst_data;
      d1_wstrb_next = {LINE_BYTES{1'b1}};
    end else if (s3_valid && s3_op == OP_WRITE) begin
      d1_wdata_next = wdb_rd_data;
      d1_wstrb_next = wdb_rd_strb;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_reg       <= 1'b0;
      d1_op_reg          <= OP_READ;
      d1_kind_reg        <= KIND_OTHER;
      d1_full_reg        <= 1'b0;
      d1_evict_dirty_reg <= 1'b0;
      d1_inst_resp_reg   <= RESP_OKAY;
      d1_inst_bypass_reg <= 1'b0;
    end else begin
      d1_valid_reg       <= d1_valid_next;
      d1_op_reg          <= d1_op_next;
      d1_kind_reg        <= d1_kind_next;
      d1_full_reg        <= d1_full_next;
      d1_evict_dirty_reg <= d1_evict_dirty_next;
      d1_inst_resp_reg   <= d1_inst_resp_next;
      d1_inst_bypass_reg <= d1_inst_bypass_next;
    end
  end

  always @(posedge clk) begin
    d1_laddr_reg       <= d1_laddr_next;
    d1_evict_laddr_reg <= d1_evict_laddr_next;
    d1_way_reg         <= d1_way_next;
    d1_idx_reg         <= d1_idx_next;
    d1_wbb_idx_reg     <= d1_wbb_idx_next;
    d1_wdata_reg       <= d1_wdata_next;
    d1_wstrb_reg       <= d1_wstrb_next;
  end

  // D1 decode and bank read

  always @* begin
    d1_is_read = d1_op_reg == OP_READ;
    d1_is_write = d1_op_reg == OP_WRITE;
    d1_is_install = d1_op_reg == OP_INSTALL;
    d1_hit = d1_kind_reg == KIND_HIT;
    d1_full_write = d1_is_write && d1_kind_reg == KIND_FULL_WRITE;

    d1_flags = {FLAG_W{1'b0}};
    // Any dirty line that leaves its way goes to the write-back buffer,
    // whatever the kind, so a maintenance clean is served like an eviction.
    d1_flags[F_READ]    = (d1_is_read && d1_hit) || (d1_is_write && d1_hit && !d1_full_reg) ||
        d1_evict_dirty_reg;
    d1_flags[F_WRITE]   = (d1_is_write && d1_hit) || d1_full_write ||
        (d1_is_install && d1_kind_reg == KIND_INSTALL && d1_inst_resp_reg == RESP_OKAY &&
         !d1_inst_bypass_reg);
    d1_flags[F_MERGE] = d1_is_write && d1_hit && !d1_full_reg;
    d1_flags[F_RESP_RD] = d1_is_read && d1_hit;
    d1_flags[F_RESP_WR] = (d1_is_write && d1_hit) || d1_full_write;
    d1_flags[F_VICTIM] = d1_evict_dirty_reg;
    d1_flags[F_BYPASS] = d1_is_write && d1_kind_reg == KIND_BYPASS;
    d1_flags[F_CREDIT] = d1_is_write || d1_is_install;
    if (!d1_valid_reg) begin
      d1_flags = {FLAG_W{1'b0}};
    end

    d1_key       = {d1_laddr_reg[SET_W-1:0], d1_way_reg};
    d1_err_laddr = d1_hit ? d1_laddr_reg : d1_evict_laddr_reg;
  end

  assign d1_bank   = d1_key[WAY_W+:BANK_W];
  assign d1_row    = {d1_key[KEY_W-1:WAY_W+BANK_W], d1_key[WAY_W-1:0]};
  assign head_bank = dwq_head_key[WAY_W+:BANK_W];
  assign head_row  = {dwq_head_key[KEY_W-1:WAY_W+BANK_W], dwq_head_key[WAY_W-1:0]};

  // The oldest queued line drains unless D1 reads its bank in this cycle
  assign dwq_pop   = dwq_head_valid && !(d1_flags[F_READ] && d1_bank == head_bank);

  always @* begin
    for (i = 0; i < BANKS; i = i + 1) begin
      bank_read[i]  = d1_flags[F_READ] && d1_bank == i[BANK_W-1:0];
      bank_drain[i] = dwq_pop && head_bank == i[BANK_W-1:0];
    end
  end

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      atc_ram_1rw #(
          .DEPTH (ROWS),
          .WIDTH (LINE_CODE_W),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk    (clk),
          .en     (bank_read[g] || bank_drain[g]),
          .we     (bank_drain[g]),
          .addr   (bank_read[g] ? d1_row : head_row),
          .wr_data(dwq_head_code),
          .rd_data(bank_rd_data[g])
      );
    end
  endgenerate

  always @* begin
    d2_flags_next     = d1_flags;
    d2_key_next       = d1_key;
    d2_idx_next       = d1_idx_reg;
    d2_wbb_idx_next   = d1_wbb_idx_reg;
    d2_err_laddr_next = d1_err_laddr;
    d2_wdata_next     = d2_wdata_reg;
    d2_wstrb_next     = d2_wstrb_reg;
    if (d1_flags[F_WRITE] || d1_flags[F_BYPASS]) begin
      d2_wdata_next = d1_wdata_reg;
      d2_wstrb_next = d1_wstrb_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      d2_flags_reg <= {FLAG_W{1'b0}};
    end else begin
      d2_flags_reg <= d2_flags_next;
    end
  end

  always @(posedge clk) begin
    d2_key_reg       <= d2_key_next;
    d2_idx_reg       <= d2_idx_next;
    d2_wbb_idx_reg   <= d2_wbb_idx_next;
    d2_err_laddr_reg <= d2_err_laddr_next;
    d2_wdata_reg     <= d2_wdata_next;
    d2_wstrb_reg     <= d2_wstrb_next;
  end

  // D2 bank data and queue forwarding

  // A line queued before D1 cannot drain while D1 reads its bank, so it is
  // still in the queue here. The line pushed from D4 in this cycle is newer
  // than anything queued and wins.
  assign d2_bank = d2_key_reg[WAY_W+:BANK_W];

  atc_dwq #(
      .SET_W(SET_W)
  ) u_dwq (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (dwq_push),
      .push_key   (d4_key_reg),
      .push_code  (d4_code),
      .pop        (dwq_pop),
      .head_valid (dwq_head_valid),
      .head_key   (dwq_head_key),
      .head_code  (dwq_head_code),
      .lookup_key (d2_key_reg),
      .lookup_hit (dwq_lookup_hit),
      .lookup_code(dwq_lookup_code),
      .full       (dwq_full)
  );

  always @* begin
    fwd_d2 = d4_flags_reg[F_WRITE] && d4_key_reg == d2_key_reg;

    d3_code_next = d3_code_reg;
    if (d2_flags_reg[F_READ]) begin
      if (fwd_d2) begin
        d3_code_next = d4_code;
      end else if (dwq_lookup_hit) begin
        d3_code_next = dwq_lookup_code;
      end else begin
        d3_code_next = bank_rd_data[d2_bank];
      end
    end

    d3_flags_next     = d2_flags_reg;
    d3_key_next       = d2_key_reg;
    d3_idx_next       = d2_idx_reg;
    d3_wbb_idx_next   = d2_wbb_idx_reg;
    d3_err_laddr_next = d2_err_laddr_reg;
    d3_wdata_next     = d3_wdata_reg;
    d3_wstrb_next     = d3_wstrb_reg;
    if (d2_flags_reg[F_WRITE] || d2_flags_reg[F_BYPASS]) begin
      d3_wdata_next = d2_wdata_reg;
      d3_wstrb_next = d2_wstrb_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      d3_flags_reg <= {FLAG_W{1'b0}};
    end else begin
      d3_flags_reg <= d3_flags_next;
    end
  end

  always @(posedge clk) begin
    d3_key_reg       <= d3_key_next;
    d3_idx_reg       <= d3_idx_next;
    d3_wbb_idx_reg   <= d3_wbb_idx_next;
    d3_err_laddr_reg <= d3_err_laddr_next;
    d3_wdata_reg     <= d3_wdata_next;
    d3_wstrb_reg     <= d3_wstrb_next;
    d3_code_reg      <= d3_code_next;
  end

  // D3 correction and read data

  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_dec
      atc_secded_dec u_dec (
          .code         (d3_code_reg[g*CODE_W+:CODE_W]),
          .data         (dec_data[g*WORD_W+:WORD_W]),
          .corrected    (dec_corr[g]),
          .uncorrectable(dec_uncorr[g])
      );
    end
  endgenerate

  // The line written from D4 in this cycle is taken in data form, with the
  // error flags it is stored with, to keep the encoder out of the decode path.
  always @* begin
    fwd_d3 = d4_flags_reg[F_WRITE] && d4_key_reg == d3_key_reg;
    if (fwd_d3) begin
      d3_line = d4_merged;
      d3_bad  = d4_stored_bad;
      d3_corr = d4_stored_corr;
    end else begin
      d3_line = dec_data;
      d3_bad  = dec_uncorr;
      d3_corr = dec_corr;
    end
    if (!d3_flags_reg[F_READ]) begin
      d3_bad  = {WORDS{1'b0}};
      d3_corr = {WORDS{1'b0}};
    end
  end

  assign d3_rd_valid = d3_flags_reg[F_RESP_RD];
  assign d3_rd_idx   = d3_idx_reg;
  assign d3_rd_data  = d3_line;
  assign d3_rd_resp  = |d3_bad ? RESP_SLVERR : RESP_OKAY;

  always @* begin
    d4_flags_next     = d3_flags_reg;
    d4_key_next       = d3_key_reg;
    d4_idx_next       = d3_idx_reg[WR_TRK_W-1:0];
    d4_wbb_idx_next   = d3_wbb_idx_reg;
    d4_err_laddr_next = d3_err_laddr_reg;
    d4_bad_next       = d3_bad;
    d4_corr_next      = d3_corr;
    d4_base_next      = d4_base_reg;
    d4_wdata_next     = d4_wdata_reg;
    d4_wstrb_next     = d4_wstrb_reg;
    if (d3_flags_reg[F_READ]) begin
      d4_base_next = d3_line;
    end
    if (d3_flags_reg[F_WRITE] || d3_flags_reg[F_BYPASS]) begin
      d4_wdata_next = d3_wdata_reg;
      d4_wstrb_next = d3_wstrb_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      d4_flags_reg <= {FLAG_W{1'b0}};
      d4_bad_reg   <= {WORDS{1'b0}};
      d4_corr_reg  <= {WORDS{1'b0}};
    end else begin
      d4_flags_reg <= d4_flags_next;
      d4_bad_reg   <= d4_bad_next;
      d4_corr_reg  <= d4_corr_next;
    end
  end

  always @(posedge clk) begin
    d4_key_reg       <= d4_key_next;
    d4_idx_reg       <= d4_idx_next;
    d4_wbb_idx_reg   <= d4_wbb_idx_next;
    d4_err_laddr_reg <= d4_err_laddr_next;
    d4_base_reg      <= d4_base_next;
    d4_wdata_reg     <= d4_wdata_next;
    d4_wstrb_reg     <= d4_wstrb_next;
  end

  // Dirty victims with an uncorrectable word, for the poison table
  assign victim_uncorr_evt = d4_flags_reg[F_VICTIM] && |d4_bad_reg;
  assign victim_uncorr_laddr = d4_err_laddr_reg;

  // D4 merge, re-encode and push

  assign inject_arm = inject_single || inject_double;

  // Merge
  always @* begin
    for (i = 0; i < LINE_BYTES; i = i + 1) begin
      d4_strobe[i]      = d4_wstrb_reg[i] || !d4_flags_reg[F_MERGE];
      d4_merged[i*8+:8] = d4_strobe[i] ? d4_wdata_reg[i*8+:8] : d4_base_reg[i*8+:8];
    end
    for (i = 0; i < WORDS; i = i + 1) begin
      d4_written[i] = |d4_strobe[i*8+:8];
    end
  end

  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_enc
      atc_secded_enc u_enc (
          .data(d4_merged[g*WORD_W+:WORD_W]),
          .code(d4_enc_code[g*CODE_W+:CODE_W])
      );
    end
  endgenerate

  // A word that was uncorrectable keeps a bad codeword through the merge, so a
  // partial write never turns lost data into good-looking data. Injection
  // into such a word is dropped because it is already uncorrectable.
  always @* begin
    d4_keep_bad = d4_flags_reg[F_MERGE] ? d4_bad_reg : {WORDS{1'b0}};
    for (i = 0; i < WORDS; i = i + 1) begin
      d4_inject[i] = d4_flags_reg[F_WRITE] && inject_arm && inject_word == i[2:0] && !d4_keep_bad[i];
    end
    d4_stored_bad = d4_keep_bad | (inject_double ? d4_inject : {WORDS{1'b0}});
    d4_stored_corr = inject_double ? {WORDS{1'b0}} : d4_inject;

    d4_code = d4_enc_code;
    for (i = 0; i < WORDS; i = i + 1) begin
      if (d4_keep_bad[i]) begin
        d4_code[i*CODE_W+WORD_W+:8] = d4_enc_code[i*CODE_W+WORD_W+:8] ^ POISON_CHECK;
      end
      if (d4_inject[i]) begin
        d4_code[i*CODE_W] = !d4_enc_code[i*CODE_W];
        if (inject_double) begin
          d4_code[i*CODE_W+1] = !d4_enc_code[i*CODE_W+1];
        end
      end
    end
  end

  assign dwq_push       = d4_flags_reg[F_WRITE];
  assign inject_done    = d4_flags_reg[F_WRITE] && inject_arm;

  // Responses and write-back buffer
  assign d4_wr_valid    = d4_flags_reg[F_RESP_WR];
  assign d4_wr_idx      = d4_idx_reg;
  assign d4_wr_resp     = |(d4_keep_bad & d4_written) ? RESP_SLVERR : RESP_OKAY;

  assign wbb_wr_valid   = d4_flags_reg[F_VICTIM] || d4_flags_reg[F_BYPASS];
  assign wbb_wr_idx     = d4_wbb_idx_reg;
  assign wbb_wr_data    = d4_flags_reg[F_VICTIM] ? d4_base_reg : d4_wdata_reg;
  assign wbb_wr_strb    = d4_flags_reg[F_VICTIM] ? {LINE_BYTES{1'b1}} : d4_wstrb_reg;

  // Credits come back on a drain, and in D4 for writers that write nothing
  assign credit_free    = d4_flags_reg[F_CREDIT] && !d4_flags_reg[F_WRITE];
  assign dwq_credit_ret = {1'b0, dwq_pop} + {1'b0, credit_free};
  assign dwq_drain_req  = dwq_full;

  // ECC events
  assign ecc_corr_evt   = d4_flags_reg[F_READ] && |d4_corr_reg;
  assign ecc_uncorr_evt = d4_flags_reg[F_READ] && |d4_bad_reg;
  assign ecc_err_laddr  = d4_err_laddr_reg;

endmodule
