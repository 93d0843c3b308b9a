// Valid and ready handshake: a request not taken is offered again unchanged

`include "atc_fv_defs.svh"

module atc_hold_prop #(
    parameter int W = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic         valid,
    input logic         ready,
    input logic [W-1:0] payload,
    input logic         restart
);

  logic         pending;
  logic [W-1:0] held;

  // A restart withdraws the request on purpose
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else begin
      pending <= valid && !ready && !restart;
    end
    held <= payload;
  end

  `ATC_ASSERT(hold_valid, !pending || valid)
  `ATC_ASSERT(hold_payload, !pending || payload == held)

endmodule
