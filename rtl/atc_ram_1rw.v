// Single-port RAM wrapper, one read or one write a cycle, registered read data.
// Simulation uses the behavioral array. Synthesis defines ATC_RAM_MACROS,
// and then arrays over FLOP_MAX_BITS are tiled from ASAP7 fakeram7 macros
// while smaller ones stay in flops. The tiled form keeps the behavioral
// timing: read data one cycle after the address, held through later writes
// and idle cycles until the next read.

module atc_ram_1rw #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output reg  [ WIDTH-1:0] rd_data
);

`ifdef ATC_RAM_MACROS
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACROS = DEPTH * WIDTH > FLOP_MAX_BITS;
`else
  localparam USE_MACROS = 0;
`endif

  // Behavioral array
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  generate
    if (!USE_MACROS) begin : g_flops
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wr_data;
          end else begin
            rd_data <= mem[addr];
          end
        end
      end
    end
  endgenerate

`ifdef ATC_RAM_MACROS
  generate
    if (USE_MACROS) begin : g_macros
      // Macro per shape (depth x width, tiles as rows x columns)
      //   4096 x 576  data bank, SET_W 10  fakeram7_2048x39   2 x 15
      //    512 x 576  data bank, SET_W 7   fakeram7_256x256   2 x 3
      // The 2048x39 tiles leave 9 bits of each row unused and the 256x256
      // tiles 192. Shallow arrays of up to 64 words would use fakeram7_64x256.
      localparam TILE_DEPTH = (DEPTH >= 2048) ? 2048 : (DEPTH > 64) ? 256 : 64;
      localparam TILE_WIDTH = (DEPTH >= 2048) ? 39 : 256;
      localparam TILE_ADDR_W = (DEPTH >= 2048) ? 11 : (DEPTH > 64) ? 8 : 6;
      localparam TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_SEL_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;
      localparam WIDE_ADDR_W = TILE_ADDR_W + ROW_SEL_W;
      localparam WIDE_DATA_W = TILE_COLS * TILE_WIDTH;

      // Read data hold
      // The macro output is only good in the cycle after its read, so the
      // value is kept in hold_reg for the cycles after that. The flag has no
      // reset because the wrapper has no reset port. It follows the caller's
      // enable every cycle, so it is known after the first clocks of reset.
      reg                    from_macro_reg;
      reg                    from_macro_next;
      reg  [  ROW_SEL_W-1:0] rd_row_reg;
      reg  [  ROW_SEL_W-1:0] rd_row_next;
      reg  [      WIDTH-1:0] hold_reg;
      reg  [      WIDTH-1:0] hold_next;

      wire [WIDE_ADDR_W-1:0] addr_wide;
      wire [WIDE_DATA_W-1:0] wr_data_wide;
      wire [WIDE_DATA_W-1:0] row_data        [0:TILE_ROWS-1];
      wire [WIDE_DATA_W-1:0] macro_data;

      if (TILE_ROWS > 1) begin : g_row_mux
        assign macro_data = row_data[rd_row_reg];
      end else begin : g_one_row
        assign macro_data = row_data[0];
      end

      // Address and data padded to whole tiles
      assign addr_wide[ADDR_W-1:0]   = addr;
      assign wr_data_wide[WIDTH-1:0] = wr_data;
      if (WIDE_ADDR_W > ADDR_W) begin : g_addr_pad
        assign addr_wide[WIDE_ADDR_W-1:ADDR_W] = {(WIDE_ADDR_W - ADDR_W) {1'b0}};
      end
      if (WIDE_DATA_W > WIDTH) begin : g_data_pad
        assign wr_data_wide[WIDE_DATA_W-1:WIDTH] = {(WIDE_DATA_W - WIDTH) {1'b0}};
      end

      always @* begin
        from_macro_next = en && !we;
        rd_row_next     = rd_row_reg;
        if (en && !we) begin
          rd_row_next = addr_wide[TILE_ADDR_W+:ROW_SEL_W];
        end

        hold_next = hold_reg;
        if (from_macro_reg) begin
          hold_next = macro_data[WIDTH-1:0];
        end

        rd_data = from_macro_reg ? macro_data[WIDTH-1:0] : hold_reg;
      end

      always @(posedge clk) begin
        from_macro_reg <= from_macro_next;
        rd_row_reg     <= rd_row_next;
        hold_reg       <= hold_next;
      end

      // Tiles
      genvar row;
      genvar col;
      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
        wire row_en;

        assign row_en = en && addr_wide[TILE_ADDR_W+:ROW_SEL_W] == row;

        for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 2048) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_wide[TILE_ADDR_W-1:0]),
                .wd_in  (wr_data_wide[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (TILE_DEPTH == 256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_wide[TILE_ADDR_W-1:0]),
                .wd_in  (wr_data_wide[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_wide[TILE_ADDR_W-1:0]),
                .wd_in  (wr_data_wide[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end
    end
  endgenerate
`endif

endmodule
