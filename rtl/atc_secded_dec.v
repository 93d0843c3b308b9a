// SECDED decoder for one {check, data} codeword of the Hsiao (72,64) code.
// A syndrome equal to one column of the check matrix is a single error and is
// corrected, any other non-zero syndrome is reported as uncorrectable. The
// data of an uncorrectable word is passed through unchanged.

module atc_secded_dec (
    input  wire [71:0] code,
    output reg  [63:0] data,
    output reg         corrected,
    output reg         uncorrectable
);

  `include "atc_secded.vh"

  reg [7:0] syndrome;
  reg [7:0] column;
  reg [63:0] data_flip;
  reg [7:0] check_flip;
  integer i;
  integer j;

  always @* begin
    // Syndrome
    for (i = 0; i < 8; i = i + 1) begin
      syndrome[i] = code[64+i] ^ (^(code[63:0] & SECDED_ROWS[i*64+:64]));
    end

    // Column match
    for (j = 0; j < 64; j = j + 1) begin
      for (i = 0; i < 8; i = i + 1) begin
        column[i] = SECDED_ROWS[i*64+j];
      end
      data_flip[j] = (syndrome == column);
    end
    for (i = 0; i < 8; i = i + 1) begin
      check_flip[i] = (syndrome == (8'd1 << i));
    end

    // Correction
    data          = code[63:0] ^ data_flip;
    corrected     = |data_flip || |check_flip;
    uncorrectable = |syndrome && !corrected;
  end

endmodule
