// Assertions on the maintenance engine, with its own count of completions

module atc_maint_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        maint_start,
    input logic [ 1:0] maint_op,
    input logic        maint_range,
    input logic [31:0] maint_count,
    input logic        maint_busy,
    input logic        maint_done,
    input logic        sweep_req_valid,
    input logic        sweep_req_ready,
    input logic [ 2:0] sweep_req_op,
    input logic [38:0] sweep_req_laddr,
    input logic        maint_req_valid,
    input logic        maint_req_ready,
    input logic [ 2:0] maint_req_op,
    input logic [38:0] maint_req_laddr,
    input logic [ 5:0] maint_req_idx,
    input logic        s3_valid,
    input logic [ 2:0] s3_op,
    input logic [ 2:0] s3_kind,
    input logic [15:0] wbb_unacked,
    input logic        wb_done_valid,
    input logic [ 3:0] wb_done_idx,
    // Internal
    input logic        engine_valid,
    input logic        engine_grant,
    input logic [ 2:0] inflight_reg,
    input logic [ 2:0] park_count,
    input logic [ 3:0] park_valid_reg,
    input logic [ 1:0] push_slot,
    input logic        range_reg,
    input logic [ 1:0] op_reg
);

  localparam logic [2:0] OP_MAINT = 3'd3;
  localparam logic [2:0] KIND_RETURN = 3'd5;
  localparam int SLOTS = 4;
  localparam int DONE_WAIT = 2;

  logic        s3_maint;
  logic        s3_complete;
  logic [15:0] done_mask;

  assign s3_maint = s3_valid && s3_op == OP_MAINT;
  assign s3_complete = s3_maint && s3_kind != KIND_RETURN;
  assign done_mask = wb_done_valid ? 16'(1) << wb_done_idx : '0;

  // Lines owed and completed, and the buffer entries owed a B once the
  // last line has completed
  logic [32:0] expected;
  logic [32:0] completed;
  logic        snapped;
  logic [15:0] owed;
  int          done_ready_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
      completed <= '0;
      snapped <= 1'b0;
      owed <= '0;
      done_ready_cycles <= 0;
    end else begin
      if (maint_start) begin
        expected <= maint_range ? {1'b0, maint_count} : 33'd1;
        completed <= '0;
        snapped <= 1'b0;
        owed <= '0;
      end else begin
        if (s3_complete) completed <= completed + 1'b1;
        if (maint_busy && !snapped && completed == expected) begin
          snapped <= 1'b1;
          owed <= wbb_unacked & ~done_mask;
        end else begin
          owed <= owed & ~done_mask;
        end
        if (maint_done) snapped <= 1'b0;
      end
      if (maint_busy && snapped && owed == '0 && !maint_done) begin
        done_ready_cycles <= done_ready_cycles + 1;
      end else begin
        done_ready_cycles <= 0;
      end
    end
  end

  // Commands
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) maint_start |-> !maint_busy);

  a_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_start |-> maint_op != 2'b00 && (!maint_range || maint_count != '0));

  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) maint_start |=> maint_busy);

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) maint_busy && !maint_done |=> maint_busy);

  a_done_ends :
  assert property (@(posedge clk) disable iff (!rst_n) maint_done |-> maint_busy ##1 !maint_busy);

  // Done only after every line and every owed B, and soon after that
  a_done_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_done |-> snapped && completed == expected && owed == '0);

  a_done_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) done_ready_cycles <= DONE_WAIT);

  a_completions_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) completed <= expected);

  // The port to the arbiter
  a_sweep_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_req_valid |-> maint_req_valid && maint_req_op == sweep_req_op &&
          maint_req_laddr == sweep_req_laddr && maint_req_idx == '0 &&
          sweep_req_ready == maint_req_ready);

  a_engine_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_req_valid && !sweep_req_valid |-> engine_valid && maint_req_op == OP_MAINT);

  a_engine_busy :
  assert property (@(posedge clk) disable iff (!rst_n) engine_valid |-> maint_busy);

  a_engine_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_valid && !engine_grant |=> engine_valid);

  a_engine_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_valid && !sweep_req_valid |-> op_reg != 2'b00 &&
          (range_reg ? maint_req_idx == {4'd0, op_reg} : maint_req_idx[5:4] == op_reg));

  // Lookups in flight and parked
  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_reg + park_count <= SLOTS);

  a_s3_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_maint |-> maint_busy && inflight_reg != '0);

  a_park_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_maint && s3_kind == KIND_RETURN |-> !park_valid_reg[push_slot]);

  // Cover
  c_return :
  cover property (@(posedge clk) disable iff (!rst_n) s3_maint && s3_kind == KIND_RETURN);
  c_done_waits :
  cover property (@(posedge clk) disable iff (!rst_n) snapped && owed != '0);

endmodule

bind atc_maint atc_maint_chk u_chk (.*);
