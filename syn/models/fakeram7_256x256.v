// Behavioral model of the ASAP7 fakeram7_256x256 macro for gate-level simulation

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  localparam DEPTH = 256;
  localparam WIDTH = 256;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer i;

  // Write, or read with registered output
  // An unknown enable or address on a write makes the whole array unknown.
  // The output is x after any cycle without a read, because we give no
  // guarantee that the macro holds it.
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in === 1'b1 && (we_in === 1'bx || (we_in && ^addr_in === 1'bx)))) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        mem[i] <= {WIDTH{1'bx}};
      end
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
