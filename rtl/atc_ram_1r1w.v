// Two-port RAM wrapper, one read and one write port, registered read data

module atc_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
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

  // Behavioral array
  // A read and a write of one address in the same cycle return the old
  // contents. Callers that need the new value forward it themselves.
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

endmodule
