// Hsiao (72,64) parity-check rows, included inside the SECDED modules
// Data columns 0 to 55 are the weight-3 patterns in ascending order and 56 to
// 63 the rotations of 8'h1F, which gives every check bit 26 data bits.

localparam [63:0] SECDED_ROW_0 = 64'hF1000000001FFFFF;
localparam [63:0] SECDED_ROW_1 = 64'hE300000FFFE0003F;
localparam [63:0] SECDED_ROW_2 = 64'hC7003FF003E007C1;
localparam [63:0] SECDED_ROW_3 = 64'h8F0FC0F03C207842;
localparam [63:0] SECDED_ROW_4 = 64'h1F71C711C4438884;
localparam [63:0] SECDED_ROW_5 = 64'h3EB65926488C9108;
localparam [63:0] SECDED_ROW_6 = 64'h7CDAAA4A91152210;
localparam [63:0] SECDED_ROW_7 = 64'hF8ED348D221A4420;
localparam [511:0] SECDED_ROWS = {
  SECDED_ROW_7,
  SECDED_ROW_6,
  SECDED_ROW_5,
  SECDED_ROW_4,
  SECDED_ROW_3,
  SECDED_ROW_2,
  SECDED_ROW_1,
  SECDED_ROW_0
};
