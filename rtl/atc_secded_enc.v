// SECDED encoder for one 64-bit word, codeword {check, data}

module atc_secded_enc (
    input  wire [63:0] data,
    output wire [71:0] code
);

  `include "atc_secded.vh"

  reg [7:0] check;
  integer i;

  always @* begin
    for (i = 0; i < 8; i = i + 1) begin
      check[i] = ^(data & SECDED_ROWS[i*64+:64]);
    end
  end

  assign code = {check, data};

endmodule
