// Assertions on the data array, bound into every atc_data instance

module atc_data_chk (
    input logic clk,
    input logic rst_n,

    input logic        s3_valid,
    input logic [ 2:0] s3_op,
    input logic        s3_full,
    input logic [ 2:0] s3_kind,
    input logic        s3_evict_dirty,
    input logic [63:0] wdb_rd_strb,
    input logic        inject_single,
    input logic        inject_double,
    input logic        inject_done,
    input logic        d3_rd_valid,
    input logic [ 1:0] d3_rd_resp,
    input logic        d4_wr_valid,
    input logic [ 1:0] d4_wr_resp,
    input logic        wbb_wr_valid,
    input logic [ 1:0] dwq_credit_ret,
    input logic        dwq_drain_req,
    input logic        ecc_corr_evt,
    input logic        ecc_uncorr_evt,

    input logic       dwq_push,
    input logic       dwq_pop,
    input logic       dwq_full,
    input logic       dwq_head_valid,
    input logic [3:0] bank_read,
    input logic [3:0] bank_drain
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Shadow counts
  // Credits are counted from S3 on, because issue is not visible here. The
  // front end takes them earlier, so this count is a lower bound of its own.
  logic [4:0] held_reg;
  logic [4:0] queued_reg;
  logic       takes_credit;

  assign takes_credit = s3_valid && (s3_op == OP_WRITE || s3_op == OP_INSTALL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_reg   <= '0;
      queued_reg <= '0;
    end else begin
      held_reg   <= held_reg + 5'(takes_credit) - 5'(dwq_credit_ret);
      queued_reg <= queued_reg + 5'(dwq_push) - 5'(dwq_pop);
    end
  end

  // Cycles since reset, up to the depth of the D pipeline
  int unsigned since_reset;

  atc_since_reset #(.LIMIT(4)) u_since_reset (.clk, .rst_n, .cycles(since_reset));

  // Queue
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) dwq_push && dwq_full |-> dwq_pop);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queued_reg <= DWQ_DEPTH);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) dwq_full == (queued_reg == DWQ_DEPTH));

  a_drain_req :
  assert property (@(posedge clk) disable iff (!rst_n) dwq_drain_req == dwq_full);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) dwq_pop |-> dwq_head_valid);

  a_drain_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      dwq_head_valid && bank_read == '0 |-> dwq_pop);

  // Credits
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_reg <= DWQ_DEPTH);

  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(dwq_credit_ret) <= held_reg);

  a_queue_credited :
  assert property (@(posedge clk) disable iff (!rst_n) queued_reg <= held_reg);

  // Bank ports
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_read));

  a_one_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_drain));

  a_port_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read & bank_drain) == '0);

  a_drain_pop :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_drain != '0) == dwq_pop);

  // S3 bus contract
  a_full_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_op == OP_WRITE && s3_full |-> &wdb_rd_strb);

  // Outputs against the S3 bus. A reset clears every D stage, so an output
  // also needs rst_n high in each cycle since its S3 cycle.
  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) d3_rd_valid |-> since_reset >= 3 && $past(
      s3_valid && s3_op == OP_READ && s3_kind == KIND_HIT, 3
  ));

  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) d4_wr_valid |-> since_reset == 4 && $past(
      s3_valid && s3_op == OP_WRITE, 4
  ));

  a_wbb_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_wr_valid |-> since_reset == 4 && $past(
      s3_valid && (s3_evict_dirty || (s3_op == OP_WRITE && s3_kind == KIND_BYPASS)), 4
  ));

  a_read_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      d3_rd_valid |-> d3_rd_resp == RESP_OKAY || d3_rd_resp == RESP_SLVERR);

  a_write_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      d4_wr_valid |-> d4_wr_resp == RESP_OKAY || d4_wr_resp == RESP_SLVERR);

  // Injection
  a_inject_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_done |-> dwq_push && (inject_single || inject_double));

  // Known control outputs
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        d3_rd_valid,
        d4_wr_valid,
        wbb_wr_valid,
        dwq_credit_ret,
        dwq_drain_req,
        inject_done,
        ecc_corr_evt,
        ecc_uncorr_evt
      }
  ));

endmodule

bind atc_data atc_data_chk u_chk (.*);
