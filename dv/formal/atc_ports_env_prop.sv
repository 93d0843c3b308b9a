// Back-end contract of the port proof: what the tag pipeline, the data unit,
// the MSHR file and the write-back buffer tell the front end and the
// responses unit. Assumed in the formal harness, asserted in every
// simulation at the real signals.

`include "atc_fv_defs.svh"

module atc_ports_env_prop (
    input logic         clk,
    input logic         rst_n,
    input logic         rd_alloc_valid,
    input logic [  5:0] rd_alloc_idx,
    input logic [  1:0] rd_alloc_err,
    input logic         wr_alloc_valid,
    input logic [  4:0] wr_alloc_idx,
    input logic [  1:0] wr_alloc_err,
    input logic         s3_valid,
    input logic [  2:0] s3_op,
    input logic [  5:0] s3_idx,
    input logic [  2:0] s3_kind,
    input logic         d3_rd_valid,
    input logic [  5:0] d3_rd_idx,
    input logic         d4_wr_valid,
    input logic [  4:0] d4_wr_idx,
    input logic         wbb_bdone_valid,
    input logic [  4:0] wbb_bdone_idx,
    input logic [ 31:0] mshr_done,
    // Front end: write entries with their data in and their line order met
    input logic [ 31:0] wr_ready,
    // Responses unit: reads waiting for an MSHR, and which one
    input logic [ 63:0] rd_wait_reg,
    input logic [319:0] rd_mshr_reg
);

  localparam logic [2:0] OP_READ = 3'd0;
  localparam logic [2:0] OP_WRITE = 3'd1;
  localparam logic [2:0] OP_INSTALL = 3'd2;
  localparam logic [2:0] KIND_ALLOC = 3'd1;
  localparam logic [2:0] KIND_MERGE = 3'd2;
  localparam logic [2:0] KIND_BYPASS = 3'd4;
  localparam logic [2:0] KIND_RETURN = 3'd5;
  localparam logic [2:0] KIND_INSTALL = 3'd6;

  // A read's completion is its D3 line, or its wait for an MSHR in S3. A
  // write passes S3 once, and its completion is its wait for an MSHR there,
  // its D4 write or the B of its bypass.
  logic [63:0] rd_due;
  logic [31:0] wr_due;
  logic [31:0] wr_passed;
  logic [31:0] mshr_done_q;
  logic        s3_rd_wait;
  logic        s3_wr_pass;
  logic        s3_wr_wait;
  logic [ 4:0] s3_wr_idx;
  logic        mshr_dropped;

  assign s3_rd_wait = s3_valid && s3_op == OP_READ &&
      (s3_kind == KIND_ALLOC || s3_kind == KIND_MERGE || s3_kind == KIND_BYPASS);
  assign s3_wr_pass = s3_valid && s3_op == OP_WRITE && s3_kind != KIND_RETURN;
  assign s3_wr_wait = s3_wr_pass && (s3_kind == KIND_ALLOC || s3_kind == KIND_MERGE);
  assign s3_wr_idx = s3_idx[4:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_due <= '0;
      wr_due <= '0;
      wr_passed <= '0;
      mshr_done_q <= '0;
    end else begin
      mshr_done_q <= mshr_done;
      if (d3_rd_valid) rd_due[d3_rd_idx] <= 1'b0;
      if (s3_rd_wait) rd_due[s3_idx] <= 1'b0;
      if (rd_alloc_valid) rd_due[rd_alloc_idx] <= rd_alloc_err == 2'b00;
      if (d4_wr_valid) wr_due[d4_wr_idx] <= 1'b0;
      if (wbb_bdone_valid) wr_due[wbb_bdone_idx] <= 1'b0;
      if (s3_wr_wait) wr_due[s3_wr_idx] <= 1'b0;
      if (s3_wr_pass) wr_passed[s3_wr_idx] <= 1'b1;
      if (wr_alloc_valid) begin
        wr_due[wr_alloc_idx] <= wr_alloc_err == 2'b00;
        wr_passed[wr_alloc_idx] <= 1'b0;
      end
    end
  end

  // An MSHR that reads wait on stays complete until they have been copied
  always_comb begin
    mshr_dropped = 1'b0;
    for (int i = 0; i < 64; i++) begin
      if (rd_wait_reg[i] && mshr_done_q[rd_mshr_reg[i*5+:5]] && !mshr_done[rd_mshr_reg[i*5+:5]]) begin
        mshr_dropped = 1'b1;
      end
    end
  end

  // Reads: one completion each, for an entry that was reported
  `ATC_ASSUME(pe_rd_d3_due, !d3_rd_valid || rd_due[d3_rd_idx])
  `ATC_ASSUME(pe_rd_wait_due, !s3_rd_wait || rd_due[s3_idx])
  `ATC_ASSUME(pe_rd_once, !(d3_rd_valid && s3_rd_wait && d3_rd_idx == s3_idx))
  `ATC_ASSUME(pe_mshr_held, !mshr_dropped)

  // Writes: S3 once and in order, then one completion
  `ATC_ASSUME(pe_wr_pass, !s3_wr_pass ||
              (wr_due[s3_wr_idx] && !wr_passed[s3_wr_idx] && wr_ready[s3_wr_idx]))
  `ATC_ASSUME(pe_wr_d4_due, !d4_wr_valid || (wr_due[d4_wr_idx] && wr_passed[d4_wr_idx]))
  `ATC_ASSUME(pe_wr_bdone_due, !wbb_bdone_valid ||
              (wr_due[wbb_bdone_idx] && wr_passed[wbb_bdone_idx]))
  `ATC_ASSUME(pe_wr_once, !(d4_wr_valid && wbb_bdone_valid && d4_wr_idx == wbb_bdone_idx) &&
              !(d4_wr_valid && s3_wr_wait && d4_wr_idx == s3_wr_idx) &&
              !(wbb_bdone_valid && s3_wr_wait && wbb_bdone_idx == s3_wr_idx))

  // Installs are the install operation's own outcome
  `ATC_ASSUME(pe_install_op, !(s3_valid && s3_kind == KIND_INSTALL) || s3_op == OP_INSTALL)

endmodule
