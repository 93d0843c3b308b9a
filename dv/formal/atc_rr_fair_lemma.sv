// Induction lemma of atc_rr_fair_prop against a round-robin pointer kept as
// the mask of indices above the last grant

module atc_rr_fair_lemma #(
    parameter int N = 64,
    parameter int W = 6
) (
    input logic         clk,
    input logic         rst_n,
    input logic [W-1:0] watch,
    input logic [N-1:0] above,
    input logic [N-1:0] granted,
    input logic [  W:0] wait_grants
);

  logic [N-1:0] after_watch;
  logic [N-1:0] span;
  logic [N-1:0] last;
  logic [  W:0] count;

  // Indices from just after the watched one up to the last grant, going
  // round; an empty mask means the last grant was the top index
  assign after_watch = ({N{1'b1}} << watch) << 1;
  assign span = above[watch] ? (after_watch | ~above) : (after_watch & ~above);
  assign last = ~above & {1'b1, above[N-1:1]};

  always_comb begin
    count = '0;
    for (int i = 0; i < N; i++) begin
      count = count + granted[i];
    end
  end

  // Checked in the same step, not sampled at the next edge, so that each
  // induction step assumes it of every state before the last
  always_comb begin
    if (rst_n) begin
      rr_lemma_shape: assert (!above[0] && ((above << 1) & ~above) == '0);
      rr_lemma_span: assert ((granted & ~span) == '0);
      rr_lemma_last: assert (granted == '0 || (granted & last) != '0);
      rr_lemma_count: assert (wait_grants == count);
    end
  end

endmodule
