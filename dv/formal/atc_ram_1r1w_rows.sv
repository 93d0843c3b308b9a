// Formal stand-in for the 1R1W RAM wrapper that keeps the first rows. The
// proof restricts every address to these rows, and the rest read free data.
// The rows start cleared, as the init sweep leaves the tag RAM.

module atc_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  logic [WIDTH-1:0] row0 = '0;
  logic [WIDTH-1:0] row1 = '0;
  (* anyseq *) logic [WIDTH-1:0] free_data;

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= (rd_addr == 0) ? row0 : (rd_addr == 1) ? row1 : free_data;
    end
    if (wr_en && wr_addr == 0) row0 <= wr_data;
    if (wr_en && wr_addr == 1) row1 <= wr_data;
  end

endmodule
