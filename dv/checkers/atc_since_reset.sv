// Cycles with rst_n high since the last reset, held at LIMIT

module atc_since_reset #(
    parameter int unsigned LIMIT = 4
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned cycles
);

  int unsigned count = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) count <= 0;
    else if (count < LIMIT) count <= count + 1;
  end

  assign cycles = count;

endmodule
