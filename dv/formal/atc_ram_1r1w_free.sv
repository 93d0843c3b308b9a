// Formal stand-in for the 1R1W RAM wrapper: read data is left free, because
// the properties that use it concern control only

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

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rd_data = free_data;

endmodule
