// Formal top of the register file, sweep handshake only. Every input but the
// clock and reset is left open and made free by the script.

module atc_regs_fv (
    input logic clk,
    input logic rst_n
);

  logic started = 1'b0;

  // Reset first
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  atc_regs #(
      .SET_W(7)
  ) u_regs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  atc_hold_prop #(
      .W(42)
  ) u_hold (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (u_regs.maint_req_valid),
      .ready  (u_regs.maint_req_ready),
      .payload({u_regs.maint_req_op, u_regs.maint_req_laddr}),
      .restart(u_regs.policy_change)
  );

  // A row held back, then taken
  always_ff @(posedge clk) begin
    if (rst_n) begin
      rg_cover_held: cover (u_hold.pending && u_regs.maint_req_ready);
    end
  end

endmodule
