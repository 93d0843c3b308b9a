// Round-robin fairness towards one watched requester

`include "atc_fv_defs.svh"

module atc_rr_fair_prop #(
    parameter int N = 64,
    parameter int W = 6
) (
    input logic         clk,
    input logic         rst_n,
    input logic [W-1:0] watch,
    input logic [N-1:0] request,
    input logic         grant_valid,
    input logic [W-1:0] grant_idx,
    input logic         restart
);

  // Others granted since the watched requester began its current wait
  logic [N-1:0] granted;
  logic [W:0] wait_grants;
  logic waiting;
  logic watch_won;

  assign watch_won = grant_valid && grant_idx == watch;
  assign waiting = request[watch] && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting || watch_won) begin
      granted <= '0;
      wait_grants <= '0;
    end else if (grant_valid) begin
      granted[grant_idx] <= 1'b1;
      wait_grants <= wait_grants + 1'b1;
    end
  end

  // No requester is served twice while the watched one waits, so the wait
  // is at most N - 1 grants
  `ATC_ASSERT(rr_once, !(waiting && grant_valid && !watch_won && granted[grant_idx]))
  `ATC_ASSERT(rr_bound, wait_grants <= (W + 1)'(N - 1))

endmodule
