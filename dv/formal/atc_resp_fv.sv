// Formal top of the responses unit, one scheduler at full size. Every input
// but the clock and reset is left open and made free by the script.

module atc_resp_fv (
    input logic clk,
    input logic rst_n
);

  // Watched entries: free at the start, then held
  logic [5:0] rd_watch;
  logic [4:0] wr_watch;
  logic started = 1'b0;

  // Reset first
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);
  always_ff @(posedge clk) begin
    rd_watch <= rd_watch;
    wr_watch <= wr_watch;
  end

  atc_resp u_resp (
      .clk  (clk),
      .rst_n(rst_n)
  );

`ifdef RESP_WR
  // B scheduler
  atc_rr_fair_prop #(
      .N(32),
      .W(5)
  ) u_fair (
      .clk        (clk),
      .rst_n      (rst_n),
      .watch      (wr_watch),
      .request    (u_resp.wr_ready_reg & u_resp.wr_head),
      .grant_valid(u_resp.b_load),
      .grant_idx  (u_resp.b_idx),
      .restart    (1'b0)
  );

  atc_rr_fair_lemma #(
      .N(32),
      .W(5)
  ) u_lemma (
      .clk        (clk),
      .rst_n      (rst_n),
      .watch      (wr_watch),
      .above      (u_resp.b_above_reg),
      .granted    (u_fair.granted),
      .wait_grants(u_fair.wait_grants)
  );
`else
  // R scheduler
  atc_rr_fair_prop #(
      .N(64),
      .W(6)
  ) u_fair (
      .clk        (clk),
      .rst_n      (rst_n),
      .watch      (rd_watch),
      .request    (u_resp.rd_ready_reg & u_resp.rd_head),
      .grant_valid(u_resp.sched_issue),
      .grant_idx  (u_resp.sched_idx),
      .restart    (1'b0)
  );

  atc_rr_fair_lemma #(
      .N(64),
      .W(6)
  ) u_lemma (
      .clk        (clk),
      .rst_n      (rst_n),
      .watch      (rd_watch),
      .above      (u_resp.sched_above_reg),
      .granted    (u_fair.granted),
      .wait_grants(u_fair.wait_grants)
  );
`endif

  // A wait that sees other grants before its own
  always_ff @(posedge clk) begin
    if (rst_n) begin
      rp_cover_wait: cover (u_fair.wait_grants >= 3 && u_fair.watch_won);
    end
  end

endmodule
