// Bound checker for the register file and the init sweep

module atc_regs_chk #(
    parameter int SET_W = 10
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         s_apb_pwrite,
    input logic [ 11:0] s_apb_paddr,
    input logic [ 31:0] s_apb_pwdata,
    input logic [  3:0] s_apb_pstrb,
    input logic         s_apb_pready,
    input logic         s_apb_pslverr,
    input logic         irq,
    input logic         accept_en,
    input logic [  2:0] cfg_policy,
    input logic [ 95:0] cfg_mshr_reserve,
    input logic [ 95:0] cfg_mshr_max,
    input logic [111:0] cfg_rd_reserve,
    input logic [111:0] cfg_rd_max,
    input logic [ 95:0] cfg_wr_reserve,
    input logic [ 95:0] cfg_wr_max,
    input logic [  4:0] cfg_wb_cap,
    input logic [  4:0] cfg_wb_maint,
    input logic         lrn_init_busy,
    input logic         ready_reg,
    input logic         maint_req_valid,
    input logic         maint_req_ready,
    input logic [  2:0] maint_req_op,
    input logic [ 38:0] maint_req_laddr,
    input logic         s3_valid,
    input logic [  2:0] s3_op,
    input logic [  2:0] poison_idx,
    input logic         poison_clear,
    input logic [  1:0] poison_lost,
    input logic [  5:0] irq_status_reg
);

  localparam int SETS = 1 << SET_W;
  localparam int CLASSES = 16;
  localparam logic [2:0] OP_INIT = 3'd4;
  localparam logic [2:0] OP_STATE = 3'd5;
  localparam logic [2:0] POLICY_PDP = 3'd4;

  // Init rows issued and completed since reset
  logic [SETS-1:0] set_issued;
  int unsigned init_passed;
  logic ready_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_issued  <= '0;
      init_passed <= 0;
      ready_seen  <= 1'b0;
    end else begin
      if (maint_req_valid && maint_req_ready) begin
        set_issued[maint_req_laddr[SET_W-1:0]] <= 1'b1;
      end
      if (s3_valid && s3_op == OP_INIT) begin
        init_passed <= init_passed + 1;
      end
      if (accept_en) begin
        ready_seen <= 1'b1;
      end
    end
  end

  // Quotas as software may program them: fields of width field_w, a
  // maximum of max_limit at most and reserves adding up to sum_limit at most
  function automatic bit quotas_sane(logic [111:0] reserve, logic [111:0] maximum, int field_w,
                                     int max_limit, int sum_limit);
    int total = 0;
    for (int c = 0; c < CLASSES; c++) begin
      int class_reserve = 0;
      int class_max = 0;
      for (int b = 0; b < field_w; b++) begin
        class_reserve += int'(reserve[c*field_w+b]) << b;
        class_max += int'(maximum[c*field_w+b]) << b;
      end
      if (class_max == 0 || class_max > max_limit || class_reserve > class_max) begin
        return 1'b0;
      end
      total += class_reserve;
    end
    return total <= sum_limit;
  endfunction

  // APB4 protocol
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel);
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable |-> $past(
      s_apb_psel && !s_apb_penable
  ));
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable &&
      $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ));
  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable |-> s_apb_pready);
  a_slverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pslverr |-> s_apb_psel && s_apb_penable);

  // Poison table access
  localparam logic [11:0] ADDR_POISON_CLEAR = 12'h06C;
  localparam int IRQ_POISON_LOST = 5;

  a_poison_clear_written :
  assert property (@(posedge clk) disable iff (!rst_n) poison_clear |-> $past(
      s_apb_psel && s_apb_penable && s_apb_pwrite && !s_apb_pslverr &&
      s_apb_paddr == ADDR_POISON_CLEAR && s_apb_pwdata[0]
  ));
  a_poison_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) poison_clear |=> !poison_clear);
  a_poison_idx_held :
  assert property (@(posedge clk) disable iff (!rst_n) poison_clear |-> $stable(poison_idx));
  a_poison_lost_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_lost != 2'd0 |=> irq_status_reg[IRQ_POISON_LOST]);

  // Nothing is accepted in reset
  a_reset_closed :
  assert property (@(posedge clk) !rst_n |-> !accept_en && !s_apb_pready && !irq);

  // Init rows
  a_init_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_req_valid && !maint_req_ready |=> maint_req_valid && $stable(
      maint_req_laddr
  ));
  a_init_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_req_valid |-> (maint_req_op == OP_INIT || maint_req_op == OP_STATE) &&
      maint_req_laddr[38:SET_W] == '0);
  a_init_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_req_valid && maint_req_ready && !ready_seen |-> !set_issued[maint_req_laddr[SET_W-1:0]]);
  a_init_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_en && !ready_seen |-> &set_issued && init_passed == SETS);
  a_init_quiet_after :
  assert property (@(posedge clk) disable iff (!rst_n) accept_en |-> !maint_req_valid);

  // The port stays closed while the sampler histories are cleared
  a_closed_while_history_clear :
  assert property (@(posedge clk) disable iff (!rst_n) lrn_init_busy |-> !accept_en);
  a_ready_after_history_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ready_reg) |-> $past(!lrn_init_busy));

  // Configuration stays inside its legal range
  a_quota_legal :
  assert property (@(posedge clk) disable iff (!rst_n) quotas_sane(
      {16'd0, cfg_mshr_reserve}, {16'd0, cfg_mshr_max}, 6, 63, 31
  ));
  a_rd_quota_legal :
  assert property (@(posedge clk) disable iff (!rst_n) quotas_sane(
      cfg_rd_reserve, cfg_rd_max, 7, 64, 63
  ));
  a_wr_quota_legal :
  assert property (@(posedge clk) disable iff (!rst_n) quotas_sane(
      {16'd0, cfg_wr_reserve}, {16'd0, cfg_wr_max}, 6, 32, 31
  ));
  a_wb_split_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_wb_cap != 5'd0 && cfg_wb_maint != 5'd0 &&
      2 * int'(cfg_wb_cap) + int'(cfg_wb_maint) <= 16);
  a_policy_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_policy <= POLICY_PDP);

endmodule

bind atc_regs atc_regs_chk #(.SET_W(SET_W)) u_chk (.*);
