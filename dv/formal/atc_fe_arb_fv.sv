// Formal top of the issue arbiter, class turns at full size. Every input but
// the clock and reset is left open and made free by the script.

module atc_fe_arb_fv (
    input logic clk,
    input logic rst_n
);

  // Watched class: free at the start, then held
  logic [3:0] watch;
  logic started = 1'b0;

  // Reset first
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);
  always_ff @(posedge clk) watch <= watch;

  atc_fe_arb u_arb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  atc_rr_fair_prop #(
      .N(16),
      .W(4)
  ) u_fair (
      .clk        (clk),
      .rst_n      (rst_n),
      .watch      (watch),
      .request    (u_arb.cls_req),
      .grant_valid(u_arb.traffic_win),
      .grant_idx  (u_arb.win_cls),
      .restart    (u_arb.init_sweep)
  );

  atc_rr_fair_lemma #(
      .N(16),
      .W(4)
  ) u_lemma (
      .clk        (clk),
      .rst_n      (rst_n),
      .watch      (watch),
      .above      (u_arb.rr_mask_reg),
      .granted    (u_fair.granted),
      .wait_grants(u_fair.wait_grants)
  );

  // A class served after others were
  always_ff @(posedge clk) begin
    if (rst_n) begin
      fa_cover_wait: cover (u_fair.wait_grants >= 5'd3 && u_fair.watch_won);
    end
  end

endmodule
