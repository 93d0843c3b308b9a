// Progress checks bound in simulation: round-robin fairness of the response
// schedulers and the class arbiter for every requester, and the sweep handshake

module atc_resp_progress_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] rd_ready_reg,
    input logic [63:0] rd_head,
    input logic        sched_issue,
    input logic [ 5:0] sched_idx,
    input logic [31:0] wr_ready_reg,
    input logic [31:0] wr_head,
    input logic        b_load,
    input logic [ 4:0] b_idx
);

  for (genvar e = 0; e < 64; e++) begin : g_rd
    atc_rr_fair_prop #(
        .N(64),
        .W(6)
    ) u_fair (
        .clk        (clk),
        .rst_n      (rst_n),
        .watch      (6'(e)),
        .request    (rd_ready_reg & rd_head),
        .grant_valid(sched_issue),
        .grant_idx  (sched_idx),
        .restart    (1'b0)
    );
  end

  for (genvar e = 0; e < 32; e++) begin : g_wr
    atc_rr_fair_prop #(
        .N(32),
        .W(5)
    ) u_fair (
        .clk        (clk),
        .rst_n      (rst_n),
        .watch      (5'(e)),
        .request    (wr_ready_reg & wr_head),
        .grant_valid(b_load),
        .grant_idx  (b_idx),
        .restart    (1'b0)
    );
  end

endmodule

module atc_arb_progress_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cls_req,
    input logic        traffic_win,
    input logic [ 3:0] win_cls,
    input logic        init_sweep
);

  // The init sweep takes every slot by design, so a wait starts again after it
  for (genvar c = 0; c < 16; c++) begin : g_cls
    atc_rr_fair_prop #(
        .N(16),
        .W(4)
    ) u_fair (
        .clk        (clk),
        .rst_n      (rst_n),
        .watch      (4'(c)),
        .request    (cls_req),
        .grant_valid(traffic_win),
        .grant_idx  (win_cls),
        .restart    (init_sweep)
    );
  end

endmodule

bind atc_resp atc_resp_progress_chk u_progress_chk (.*);
bind atc_fe_arb atc_arb_progress_chk u_progress_chk (.*);

module atc_regs_progress_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        maint_req_valid,
    input logic        maint_req_ready,
    input logic [ 2:0] maint_req_op,
    input logic [38:0] maint_req_laddr,
    input logic        policy_change
);

  // Sweep rows are offered until taken; a policy change starts the sweep again
  atc_hold_prop #(
      .W(42)
  ) u_sweep_hold (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (maint_req_valid),
      .ready  (maint_req_ready),
      .payload({maint_req_op, maint_req_laddr}),
      .restart(policy_change)
  );

endmodule

bind atc_regs atc_regs_progress_chk u_progress_chk (.*);
