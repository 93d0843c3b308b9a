// Two-port RAM wrapper, one read and one write port, registered read data.
// Simulation uses the behavioral array. Synthesis defines ATC_RAM_MACROS,
// and then arrays over FLOP_MAX_BITS are tiled from ASAP7 fakeregfile macros
// while smaller ones stay in flops. The tiled form keeps the behavioral
// timing: read data one cycle after the address, held until the next read,
// and old data on a read and write of one address in the same cycle.

module atc_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

`ifdef ATC_RAM_MACROS
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACROS = DEPTH * WIDTH > FLOP_MAX_BITS;
`else
  localparam USE_MACROS = 0;
`endif

  // Behavioral array
  // A read and a write of one address in the same cycle return the old
  // contents. Callers that need the new value forward it themselves.
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  generate
    if (!USE_MACROS) begin : g_flops
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end
    end
  endgenerate

`ifdef ATC_RAM_MACROS
  generate
    if (USE_MACROS) begin : g_macros
      // Macro per shape (depth x width, tiles as rows x columns)
      //   1024 x 496  tag, SET_W 10          fakeregfile_64x64   16 x 8
      //    128 x 544  tag, SET_W 7           fakeregfile_64x64    2 x 9
      //   1024 x 64   replacement state      fakeregfile_64x64   16 x 1
      //    128 x 64   state, SET_W 7         fakeregfile_64x64    2 x 1
      //    512 x 344  sampler histories      fakeregfile_64x64    8 x 6
      //     64 x 512  read reorder buffer    fakeregfile_64x64    1 x 8
      //     32 x 576  write data buffer      fakeregfile_32x46    1 x 13
      //     16 x 576  write-back buffer      fakeregfile_32x46    1 x 13
      // The write-back buffer leaves the upper 16 rows of its macros unused.
      // Deep arrays are tiled from 64-row macros although the platform has a
      // 128-row one, because the router cannot reach the 128-row macro's
      // signal pins next to its supply straps.
      localparam TILE_DEPTH = (DEPTH <= 32) ? 32 : 64;
      localparam TILE_WIDTH = (DEPTH <= 32) ? 46 : 64;
      localparam TILE_ADDR_W = (DEPTH <= 32) ? 5 : 6;
      localparam TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_SEL_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;
      localparam WIDE_ADDR_W = TILE_ADDR_W + ROW_SEL_W;
      localparam WIDE_DATA_W = TILE_COLS * TILE_WIDTH;

      // Write stage
      // Writes reach the macros one cycle late, so a read never meets a write
      // of the same cycle in a macro, where the result is undefined. A read of
      // the address still waiting here takes its data from this stage.
      // The flags below have no reset because the wrapper has no reset port.
      // They follow the callers' enables every cycle, so they are known after
      // the first clocks of reset.
      reg                    pend_valid_reg;
      reg                    pend_valid_next;
      reg  [     ADDR_W-1:0] pend_addr_reg;
      reg  [     ADDR_W-1:0] pend_addr_next;
      reg  [      WIDTH-1:0] pend_data_reg;
      reg  [      WIDTH-1:0] pend_data_next;
      reg                    from_macro_reg;
      reg                    from_macro_next;
      reg  [  ROW_SEL_W-1:0] rd_row_reg;
      reg  [  ROW_SEL_W-1:0] rd_row_next;
      reg  [      WIDTH-1:0] hold_reg;
      reg  [      WIDTH-1:0] hold_next;

      wire                   rd_hit_pend;
      wire [WIDE_ADDR_W-1:0] rd_addr_wide;
      wire [WIDE_ADDR_W-1:0] wr_addr_wide;
      wire [WIDE_DATA_W-1:0] wr_data_wide;
      wire [WIDE_DATA_W-1:0] row_data        [0:TILE_ROWS-1];
      wire [WIDE_DATA_W-1:0] macro_data;

      assign rd_hit_pend = pend_valid_reg && rd_addr == pend_addr_reg;
      if (TILE_ROWS > 1) begin : g_row_mux
        assign macro_data = row_data[rd_row_reg];
      end else begin : g_one_row
        assign macro_data = row_data[0];
      end

      // Address and data padded to whole tiles
      assign rd_addr_wide[ADDR_W-1:0] = rd_addr;
      assign wr_addr_wide[ADDR_W-1:0] = pend_addr_reg;
      assign wr_data_wide[WIDTH-1:0]  = pend_data_reg;
      if (WIDE_ADDR_W > ADDR_W) begin : g_addr_pad
        assign rd_addr_wide[WIDE_ADDR_W-1:ADDR_W] = {(WIDE_ADDR_W - ADDR_W) {1'b0}};
        assign wr_addr_wide[WIDE_ADDR_W-1:ADDR_W] = {(WIDE_ADDR_W - ADDR_W) {1'b0}};
      end
      if (WIDE_DATA_W > WIDTH) begin : g_data_pad
        assign wr_data_wide[WIDE_DATA_W-1:WIDTH] = {(WIDE_DATA_W - WIDTH) {1'b0}};
      end

      // Read data hold
      // The macro output is only good in the cycle after its read, so the
      // value is kept in hold_reg for the cycles after that.
      always @* begin
        pend_valid_next = wr_en;
        pend_addr_next  = pend_addr_reg;
        pend_data_next  = pend_data_reg;
        if (wr_en) begin
          pend_addr_next = wr_addr;
          pend_data_next = wr_data;
        end

        from_macro_next = rd_en && !rd_hit_pend;
        rd_row_next     = rd_row_reg;
        if (rd_en) begin
          rd_row_next = rd_addr_wide[TILE_ADDR_W+:ROW_SEL_W];
        end

        hold_next = hold_reg;
        if (rd_en && rd_hit_pend) begin
          hold_next = pend_data_reg;
        end else if (from_macro_reg) begin
          hold_next = macro_data[WIDTH-1:0];
        end

        rd_data = from_macro_reg ? macro_data[WIDTH-1:0] : hold_reg;
      end

      always @(posedge clk) begin
        pend_valid_reg <= pend_valid_next;
        pend_addr_reg  <= pend_addr_next;
        pend_data_reg  <= pend_data_next;
        from_macro_reg <= from_macro_next;
        rd_row_reg     <= rd_row_next;
        hold_reg       <= hold_next;
      end

      // Tiles
      genvar row;
      genvar col;
      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
        wire row_rd_en;
        wire row_wr_en;

        assign row_rd_en = rd_en && rd_addr_wide[TILE_ADDR_W+:ROW_SEL_W] == row;
        assign row_wr_en = pend_valid_reg && wr_addr_wide[TILE_ADDR_W+:ROW_SEL_W] == row;

        for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_wide[TILE_ADDR_W-1:0]),
                .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_wide[TILE_ADDR_W-1:0]),
                .wdata_in (wr_data_wide[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end else begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_wide[TILE_ADDR_W-1:0]),
                .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_wide[TILE_ADDR_W-1:0]),
                .wdata_in (wr_data_wide[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
        end
      end
    end
  endgenerate
`endif

endmodule
