// Read and write responses, put back into per-ID order.
// Every read and write tracker entry keeps its response state here until it
// is sent. A read hit from D3 goes straight into the R register when its
// entry is head of its ID and R is free, otherwise into the entry's slot of
// the reorder buffer, where the copy engine also writes the lines of complete
// MSHRs. Round-robin schedulers send ready head entries on R and B.

module atc_resp (
    input wire clk,
    input wire rst_n,

    // Tracker allocations
    input wire       rd_alloc_valid,
    input wire [5:0] rd_alloc_idx,
    input wire [7:0] rd_alloc_id,
    input wire [1:0] rd_alloc_err,
    input wire [7:0] rd_alloc_len,
    input wire       wr_alloc_valid,
    input wire [4:0] wr_alloc_idx,
    input wire [7:0] wr_alloc_id,
    input wire [1:0] wr_alloc_err,
    input wire       wr_err_done_valid,
    input wire [4:0] wr_err_done_idx,

    // Per-ID order
    input  wire [63:0] rd_head,
    input  wire [31:0] wr_head,
    output reg         rd_sent_valid,
    output reg  [ 5:0] rd_sent_idx,
    output reg         wr_sent_valid,
    output reg  [ 4:0] wr_sent_idx,

    // S3 bus
    input wire       s3_valid,
    input wire [2:0] s3_op,
    input wire [5:0] s3_idx,
    input wire [2:0] s3_kind,
    input wire [4:0] s3_mshr,
    input wire [1:0] s3_inst_resp,

    // Data array results
    input wire         d3_rd_valid,
    input wire [  5:0] d3_rd_idx,
    input wire [511:0] d3_rd_data,
    input wire [  1:0] d3_rd_resp,
    input wire         d4_wr_valid,
    input wire [  4:0] d4_wr_idx,
    input wire [  1:0] d4_wr_resp,

    // Copies from complete MSHRs
    input  wire [ 31:0] mshr_done,
    input  wire [ 63:0] mshr_status,
    output wire [  4:0] copy_rd_idx,
    input  wire [511:0] copy_rd_data,
    output wire         copy_done_valid,
    output wire [  4:0] copy_done_idx,

    // Bypassed write completions
    input wire       wbb_bdone_valid,
    input wire [4:0] wbb_bdone_idx,
    input wire [1:0] wbb_bdone_resp,

    // Upstream R and B
    output wire         s_axi_rvalid,
    input  wire         s_axi_rready,
    output wire [  7:0] s_axi_rid,
    output wire [511:0] s_axi_rdata,
    output wire [  1:0] s_axi_rresp,
    output wire         s_axi_rlast,
    output wire         s_axi_bvalid,
    input  wire         s_axi_bready,
    output wire [  7:0] s_axi_bid,
    output wire [  1:0] s_axi_bresp
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RESP_W = 2;
  localparam LEN_W = 8;

  // Lowest requesting index above the round-robin pointer, else the lowest
  // requesting index. Returns {found, index}. Writes use the low half.
  function [RD_TRK_W:0] rr_pick;
    input [RD_TRK-1:0] request;
    input [RD_TRK-1:0] above;
    reg [RD_TRK-1:0] masked;
    integer i;
    begin
      masked = request & above;
      if (masked == {RD_TRK{1'b0}}) begin
        masked = request;
      end
      rr_pick = {(RD_TRK_W + 1) {1'b0}};
      for (i = RD_TRK - 1; i >= 0; i = i - 1) begin
        if (masked[i]) begin
          rr_pick = {1'b1, i[RD_TRK_W-1:0]};
        end
      end
    end
  endfunction

  // Round-robin pointer after a grant
  function [RD_TRK-1:0] above_of;
    input [RD_TRK_W-1:0] index;
    integer i;
    begin
      for (i = 0; i < RD_TRK; i = i + 1) begin
        above_of[i] = i > index;
      end
    end
  endfunction

  // S3 events, registered
  reg                         s3_rd_wait_reg;
  reg                         s3_rd_wait_next;
  reg                         s3_wr_wait_reg;
  reg                         s3_wr_wait_next;
  reg                         s3_install_reg;
  reg                         s3_install_next;
  reg     [        IDX_W-1:0] s3_idx_reg;
  reg     [       MSHR_W-1:0] s3_mshr_reg;
  reg     [       RESP_W-1:0] s3_inst_resp_reg;

  // Read entries
  reg     [RD_TRK*S_ID_W-1:0] rd_id_reg;
  reg     [RD_TRK*S_ID_W-1:0] rd_id_next;
  reg     [       RD_TRK-1:0] rd_wait_reg;
  reg     [       RD_TRK-1:0] rd_wait_next;
  reg     [RD_TRK*MSHR_W-1:0] rd_mshr_reg;
  reg     [RD_TRK*MSHR_W-1:0] rd_mshr_next;
  reg     [       RD_TRK-1:0] rd_ready_reg;
  reg     [       RD_TRK-1:0] rd_ready_next;
  reg     [RD_TRK*RESP_W-1:0] rd_resp_reg;
  reg     [RD_TRK*RESP_W-1:0] rd_resp_next;
  reg     [       RD_TRK-1:0] rd_nodata_reg;
  reg     [       RD_TRK-1:0] rd_nodata_next;
  reg     [ RD_TRK*LEN_W-1:0] rd_len_reg;
  reg     [ RD_TRK*LEN_W-1:0] rd_len_next;

  // Write entries
  reg     [WR_TRK*S_ID_W-1:0] wr_id_reg;
  reg     [WR_TRK*S_ID_W-1:0] wr_id_next;
  reg     [       WR_TRK-1:0] wr_wait_reg;
  reg     [       WR_TRK-1:0] wr_wait_next;
  reg     [WR_TRK*MSHR_W-1:0] wr_mshr_reg;
  reg     [WR_TRK*MSHR_W-1:0] wr_mshr_next;
  reg     [       WR_TRK-1:0] wr_ready_reg;
  reg     [       WR_TRK-1:0] wr_ready_next;
  reg     [WR_TRK*RESP_W-1:0] wr_resp_reg;
  reg     [WR_TRK*RESP_W-1:0] wr_resp_next;

  // Copy engine
  reg                         copy_valid_reg;
  reg                         copy_valid_next;
  reg     [     RD_TRK_W-1:0] copy_entry_reg;
  reg     [     RD_TRK_W-1:0] copy_entry_next;
  reg     [       MSHR_W-1:0] copy_mshr_reg;
  reg     [       MSHR_W-1:0] copy_mshr_next;
  reg     [       RD_TRK-1:0] copy_above_reg;
  reg     [       RD_TRK-1:0] copy_above_next;
  reg     [       RD_TRK-1:0] copy_eligible;
  reg     [       RD_TRK_W:0] copy_choice;
  wire                        copy_take;
  wire    [       RESP_W-1:0] copy_status;
  wire                        copy_error;
  wire                        copy_go;

  // Read scheduler and reorder buffer read
  reg     [       RD_TRK-1:0] sched_above_reg;
  reg     [       RD_TRK-1:0] sched_above_next;
  wire    [       RD_TRK_W:0] sched_choice;
  wire                        sched_found;
  wire    [     RD_TRK_W-1:0] sched_idx;
  wire                        sched_issue;
  reg                         land_valid_reg;
  reg                         land_valid_next;
  reg     [     RD_TRK_W-1:0] land_idx_reg;
  reg     [     RD_TRK_W-1:0] land_idx_next;
  reg     [       S_ID_W-1:0] land_id_reg;
  reg     [       S_ID_W-1:0] land_id_next;
  reg     [       RESP_W-1:0] land_resp_reg;
  reg     [       RESP_W-1:0] land_resp_next;
  reg     [        LEN_W-1:0] land_len_reg;
  reg     [        LEN_W-1:0] land_len_next;
  reg                         land_nodata_reg;
  reg                         land_nodata_next;
  wire                        land_to_out;

  // Reorder buffer ports
  wire                        rob_wr_en;
  wire    [     RD_TRK_W-1:0] rob_wr_addr;
  wire    [       LINE_W-1:0] rob_wr_data;
  wire    [       LINE_W-1:0] rob_rd_data;

  // D3 direct path
  wire                        out_free;
  wire                        direct_take;
  wire                        d3_to_rob;

  // R register
  reg                         r_valid_reg;
  reg                         r_valid_next;
  reg     [       S_ID_W-1:0] r_id_reg;
  reg     [       S_ID_W-1:0] r_id_next;
  reg     [       LINE_W-1:0] r_data_reg;
  reg     [       LINE_W-1:0] r_data_next;
  reg     [       RESP_W-1:0] r_resp_reg;
  reg     [       RESP_W-1:0] r_resp_next;
  reg                         r_last_reg;
  reg                         r_last_next;
  reg     [        LEN_W-1:0] r_left_reg;
  reg     [        LEN_W-1:0] r_left_next;
  reg     [     RD_TRK_W-1:0] r_idx_reg;
  reg     [     RD_TRK_W-1:0] r_idx_next;
  wire                        burst_step;

  // B scheduler and register
  reg     [       WR_TRK-1:0] b_above_reg;
  reg     [       WR_TRK-1:0] b_above_next;
  wire    [       RD_TRK_W:0] b_choice;
  wire                        b_found;
  wire    [     WR_TRK_W-1:0] b_idx;
  wire                        b_free;
  wire                        b_load;
  reg                         b_valid_reg;
  reg                         b_valid_next;
  reg     [       S_ID_W-1:0] b_id_reg;
  reg     [       S_ID_W-1:0] b_id_next;
  reg     [       RESP_W-1:0] b_resp_reg;
  reg     [       RESP_W-1:0] b_resp_next;

  integer                     i;

  // S3 capture
  always @* begin
    s3_rd_wait_next = s3_valid && (s3_op == OP_READ) &&
        ((s3_kind == KIND_ALLOC) || (s3_kind == KIND_MERGE) || (s3_kind == KIND_BYPASS));
    s3_wr_wait_next = s3_valid && (s3_op == OP_WRITE) &&
        ((s3_kind == KIND_ALLOC) || (s3_kind == KIND_MERGE));
    s3_install_next = s3_valid && (s3_kind == KIND_INSTALL);
  end

  // Copy engine, stage 1: pick one read of a complete MSHR
  always @* begin
    for (i = 0; i < RD_TRK; i = i + 1) begin
      copy_eligible[i] = rd_wait_reg[i] & mshr_done[rd_mshr_reg[i*MSHR_W+:MSHR_W]];
    end
    copy_choice = rr_pick(copy_eligible, copy_above_reg);
  end

  assign copy_take = copy_choice[RD_TRK_W] & (~copy_valid_reg | copy_go);

  // Copy engine, stage 2: write the line, D3 goes first on the write port
  assign copy_rd_idx = copy_mshr_reg;
  assign copy_status = mshr_status[copy_mshr_reg*RESP_W+:RESP_W];
  assign copy_error = copy_status[1];
  assign copy_go = copy_valid_reg & (copy_error | ~d3_to_rob);
  assign copy_done_valid = copy_go;
  assign copy_done_idx = copy_mshr_reg;

  always @* begin
    copy_valid_next = copy_valid_reg & ~copy_go;
    copy_entry_next = copy_entry_reg;
    copy_mshr_next  = copy_mshr_reg;
    copy_above_next = copy_above_reg;
    if (copy_take) begin
      copy_valid_next = 1'b1;
      copy_entry_next = copy_choice[RD_TRK_W-1:0];
      copy_mshr_next  = rd_mshr_reg[copy_choice[RD_TRK_W-1:0]*MSHR_W+:MSHR_W];
      copy_above_next = above_of(copy_choice[RD_TRK_W-1:0]);
    end
  end

  // Read scheduler
  assign sched_choice = rr_pick(rd_ready_reg & rd_head, sched_above_reg);
  assign sched_found = sched_choice[RD_TRK_W];
  assign sched_idx = sched_choice[RD_TRK_W-1:0];

  // R register state
  assign out_free = ~r_valid_reg | (s_axi_rready & r_last_reg);
  assign burst_step = r_valid_reg & s_axi_rready & ~r_last_reg;
  assign land_to_out = land_valid_reg & out_free;
  assign direct_take = d3_rd_valid & rd_head[d3_rd_idx] & out_free & ~land_valid_reg;
  assign d3_to_rob = d3_rd_valid & ~direct_take;

  // The wrapper's read data holds while rd_en is low, so the RAM output
  // register is the stage where a scheduled line waits for R.
  assign sched_issue = sched_found & (~land_valid_reg | land_to_out);

  always @* begin
    sched_above_next = sched_above_reg;
    land_valid_next = land_valid_reg & ~land_to_out;
    land_idx_next = land_idx_reg;
    land_id_next = land_id_reg;
    land_resp_next = land_resp_reg;
    land_len_next = land_len_reg;
    land_nodata_next = land_nodata_reg;
    if (sched_issue) begin
      sched_above_next = above_of(sched_idx);
      land_valid_next = 1'b1;
      land_idx_next = sched_idx;
      land_id_next = rd_id_reg[sched_idx*S_ID_W+:S_ID_W];
      land_resp_next = rd_resp_reg[sched_idx*RESP_W+:RESP_W];
      land_len_next = rd_len_reg[sched_idx*LEN_W+:LEN_W];
      land_nodata_next = rd_nodata_reg[sched_idx];
    end
  end

  // Reorder buffer
  assign rob_wr_en   = d3_to_rob | (copy_go & ~copy_error);
  assign rob_wr_addr = d3_to_rob ? d3_rd_idx : copy_entry_reg;
  assign rob_wr_data = d3_to_rob ? d3_rd_data : copy_rd_data;

  atc_ram_1r1w #(
      .DEPTH (RD_TRK),
      .WIDTH (LINE_W),
      .ADDR_W(RD_TRK_W)
  ) u_rob (
      .clk    (clk),
      .rd_en  (sched_issue),
      .rd_addr(sched_idx),
      .rd_data(rob_rd_data),
      .wr_en  (rob_wr_en),
      .wr_addr(rob_wr_addr),
      .wr_data(rob_wr_data)
  );

  // R register loads
  always @* begin
    r_valid_next = r_valid_reg & ~(s_axi_rready & r_last_reg);
    r_id_next = r_id_reg;
    r_data_next = r_data_reg;
    r_resp_next = r_resp_reg;
    r_last_next = r_last_reg;
    r_left_next = r_left_reg;
    r_idx_next = r_idx_reg;
    rd_sent_valid = 1'b0;
    rd_sent_idx = r_idx_reg;
    if (land_to_out) begin
      r_valid_next = 1'b1;
      r_id_next = land_id_reg;
      r_data_next = land_nodata_reg ? {LINE_W{1'b0}} : rob_rd_data;
      r_resp_next = land_resp_reg;
      r_last_next = land_len_reg == {LEN_W{1'b0}};
      r_left_next = land_len_reg;
      r_idx_next = land_idx_reg;
      rd_sent_valid = land_len_reg == {LEN_W{1'b0}};
      rd_sent_idx = land_idx_reg;
    end else if (direct_take) begin
      r_valid_next = 1'b1;
      r_id_next = rd_id_reg[d3_rd_idx*S_ID_W+:S_ID_W];
      r_data_next = d3_rd_data;
      r_resp_next = d3_rd_resp;
      r_last_next = 1'b1;
      r_left_next = {LEN_W{1'b0}};
      r_idx_next = d3_rd_idx;
      rd_sent_valid = 1'b1;
      rd_sent_idx = d3_rd_idx;
    end else if (burst_step) begin
      // Error burst: the beat repeats from the register
      r_last_next   = r_left_reg == {{(LEN_W - 1) {1'b0}}, 1'b1};
      r_left_next   = r_left_reg - 1'b1;
      rd_sent_valid = r_last_next;
    end
  end

  // Read entry updates
  always @* begin
    rd_id_next = rd_id_reg;
    rd_wait_next = rd_wait_reg;
    rd_mshr_next = rd_mshr_reg;
    rd_ready_next = rd_ready_reg;
    rd_resp_next = rd_resp_reg;
    rd_nodata_next = rd_nodata_reg;
    rd_len_next = rd_len_reg;

    if (rd_alloc_valid) begin
      rd_id_next[rd_alloc_idx*S_ID_W+:S_ID_W] = rd_alloc_id;
      rd_wait_next[rd_alloc_idx] = 1'b0;
      rd_ready_next[rd_alloc_idx] = rd_alloc_err != RESP_OKAY;
      rd_resp_next[rd_alloc_idx*RESP_W+:RESP_W] = rd_alloc_err;
      rd_nodata_next[rd_alloc_idx] = 1'b1;
      rd_len_next[rd_alloc_idx*LEN_W+:LEN_W] =
          (rd_alloc_err != RESP_OKAY) ? rd_alloc_len : {LEN_W{1'b0}};
    end

    if (s3_rd_wait_reg) begin
      rd_wait_next[s3_idx_reg] = 1'b1;
      rd_mshr_next[s3_idx_reg*MSHR_W+:MSHR_W] = s3_mshr_reg;
    end

    if (copy_take) begin
      rd_wait_next[copy_choice[RD_TRK_W-1:0]] = 1'b0;
    end

    if (copy_go) begin
      rd_ready_next[copy_entry_reg] = 1'b1;
      rd_resp_next[copy_entry_reg*RESP_W+:RESP_W] = copy_status;
      rd_nodata_next[copy_entry_reg] = copy_error;
    end

    if (d3_to_rob) begin
      rd_ready_next[d3_rd_idx] = 1'b1;
      rd_resp_next[d3_rd_idx*RESP_W+:RESP_W] = d3_rd_resp;
      rd_nodata_next[d3_rd_idx] = 1'b0;
    end

    if (sched_issue) begin
      rd_ready_next[sched_idx] = 1'b0;
    end
  end

  // B scheduler
  assign b_choice = rr_pick(
      {
        {(RD_TRK - WR_TRK) {1'b0}}, wr_ready_reg & wr_head
      },
      {
        {(RD_TRK - WR_TRK) {1'b0}}, b_above_reg
      }
  );
  assign b_found = b_choice[RD_TRK_W];
  assign b_idx = b_choice[WR_TRK_W-1:0];
  assign b_free = ~b_valid_reg | s_axi_bready;
  assign b_load = b_found & b_free;

  always @* begin
    b_above_next = b_above_reg;
    b_valid_next = b_valid_reg & ~s_axi_bready;
    b_id_next = b_id_reg;
    b_resp_next = b_resp_reg;
    wr_sent_valid = b_load;
    wr_sent_idx = b_idx;
    if (b_load) begin
      for (i = 0; i < WR_TRK; i = i + 1) begin
        b_above_next[i] = i > b_idx;
      end
      b_valid_next = 1'b1;
      b_id_next = wr_id_reg[b_idx*S_ID_W+:S_ID_W];
      b_resp_next = wr_resp_reg[b_idx*RESP_W+:RESP_W];
    end
  end

  // Write entry updates
  always @* begin
    wr_id_next = wr_id_reg;
    wr_wait_next = wr_wait_reg;
    wr_mshr_next = wr_mshr_reg;
    wr_ready_next = wr_ready_reg;
    wr_resp_next = wr_resp_reg;

    if (wr_alloc_valid) begin
      wr_id_next[wr_alloc_idx*S_ID_W+:S_ID_W] = wr_alloc_id;
      wr_wait_next[wr_alloc_idx] = 1'b0;
      wr_ready_next[wr_alloc_idx] = 1'b0;
      wr_resp_next[wr_alloc_idx*RESP_W+:RESP_W] = wr_alloc_err;
    end

    if (wr_err_done_valid) begin
      wr_ready_next[wr_err_done_idx] = 1'b1;
    end

    if (s3_wr_wait_reg) begin
      wr_wait_next[s3_idx_reg[WR_TRK_W-1:0]] = 1'b1;
      wr_mshr_next[s3_idx_reg[WR_TRK_W-1:0]*MSHR_W+:MSHR_W] = s3_mshr_reg;
    end

    // Install releases every write merged into its MSHR
    for (i = 0; i < WR_TRK; i = i + 1) begin
      if (s3_install_reg && wr_wait_reg[i] &&
          (wr_mshr_reg[i*MSHR_W+:MSHR_W] == s3_idx_reg[MSHR_W-1:0])) begin
        wr_wait_next[i] = 1'b0;
        wr_ready_next[i] = 1'b1;
        wr_resp_next[i*RESP_W+:RESP_W] = s3_inst_resp_reg;
      end
    end

    if (d4_wr_valid) begin
      wr_ready_next[d4_wr_idx] = 1'b1;
      wr_resp_next[d4_wr_idx*RESP_W+:RESP_W] = d4_wr_resp;
    end

    if (wbb_bdone_valid) begin
      wr_ready_next[wbb_bdone_idx] = 1'b1;
      wr_resp_next[wbb_bdone_idx*RESP_W+:RESP_W] = wbb_bdone_resp;
    end

    if (b_load) begin
      wr_ready_next[b_idx] = 1'b0;
    end
  end

  // Outputs
  // Held low through the first cycle of reset too, before the flop clears
  assign s_axi_rvalid = r_valid_reg & rst_n;
  assign s_axi_rid = r_id_reg;
  assign s_axi_rdata = r_data_reg;
  assign s_axi_rresp = r_resp_reg;
  assign s_axi_rlast = r_last_reg;
  assign s_axi_bvalid = b_valid_reg & rst_n;
  assign s_axi_bid = b_id_reg;
  assign s_axi_bresp = b_resp_reg;

  // Flops
  always @(posedge clk) begin
    if (!rst_n) begin
      s3_rd_wait_reg <= 1'b0;
      s3_wr_wait_reg <= 1'b0;
      s3_install_reg <= 1'b0;
      rd_wait_reg <= {RD_TRK{1'b0}};
      rd_ready_reg <= {RD_TRK{1'b0}};
      wr_wait_reg <= {WR_TRK{1'b0}};
      wr_ready_reg <= {WR_TRK{1'b0}};
      copy_valid_reg <= 1'b0;
      copy_above_reg <= {RD_TRK{1'b0}};
      sched_above_reg <= {RD_TRK{1'b0}};
      land_valid_reg <= 1'b0;
      r_valid_reg <= 1'b0;
      r_id_reg <= {S_ID_W{1'b0}};
      r_resp_reg <= RESP_OKAY;
      r_last_reg <= 1'b0;
      r_left_reg <= {LEN_W{1'b0}};
      r_idx_reg <= {RD_TRK_W{1'b0}};
      b_above_reg <= {WR_TRK{1'b0}};
      b_valid_reg <= 1'b0;
      b_id_reg <= {S_ID_W{1'b0}};
      b_resp_reg <= RESP_OKAY;
    end else begin
      s3_rd_wait_reg <= s3_rd_wait_next;
      s3_wr_wait_reg <= s3_wr_wait_next;
      s3_install_reg <= s3_install_next;
      rd_wait_reg <= rd_wait_next;
      rd_ready_reg <= rd_ready_next;
      wr_wait_reg <= wr_wait_next;
      wr_ready_reg <= wr_ready_next;
      copy_valid_reg <= copy_valid_next;
      copy_above_reg <= copy_above_next;
      sched_above_reg <= sched_above_next;
      land_valid_reg <= land_valid_next;
      r_valid_reg <= r_valid_next;
      r_id_reg <= r_id_next;
      r_resp_reg <= r_resp_next;
      r_last_reg <= r_last_next;
      r_left_reg <= r_left_next;
      r_idx_reg <= r_idx_next;
      b_above_reg <= b_above_next;
      b_valid_reg <= b_valid_next;
      b_id_reg <= b_id_next;
      b_resp_reg <= b_resp_next;
    end
  end

  // Payload flops, qualified by the control flops above
  always @(posedge clk) begin
    s3_idx_reg <= s3_idx;
    s3_mshr_reg <= s3_mshr;
    s3_inst_resp_reg <= s3_inst_resp;
    rd_id_reg <= rd_id_next;
    rd_mshr_reg <= rd_mshr_next;
    rd_resp_reg <= rd_resp_next;
    rd_nodata_reg <= rd_nodata_next;
    rd_len_reg <= rd_len_next;
    wr_id_reg <= wr_id_next;
    wr_mshr_reg <= wr_mshr_next;
    wr_resp_reg <= wr_resp_next;
    copy_entry_reg <= copy_entry_next;
    copy_mshr_reg <= copy_mshr_next;
    land_idx_reg <= land_idx_next;
    land_id_reg <= land_id_next;
    land_resp_reg <= land_resp_next;
    land_len_reg <= land_len_next;
    land_nodata_reg <= land_nodata_next;
    r_data_reg <= r_data_next;
  end

endmodule
