// Data buffer: one line with byte strobes per slot, held in flops because the
// RAM macros have no byte enables. The intake port writes a line and its
// strobes as given. The snoop and memory ports merge, writing only the bytes
// whose strobe is clear (every byte in BIB slots) and then setting every
// strobe, so a WriteUnique's own bytes survive the line that completes it.

module atc_hn_dbuf (
    input wire clk,

    // Request line from the intake, tracker slots
    input wire         in_wr_en,
    input wire [  5:0] in_wr_idx,
    input wire [511:0] in_wr_data,
    input wire [ 63:0] in_wr_strb,

    // Snoop response data
    input wire         snp_wr_en,
    input wire [  6:0] snp_wr_idx,
    input wire [511:0] snp_wr_data,

    // Slice read data
    input wire         mem_wr_en,
    input wire [  6:0] mem_wr_idx,
    input wire [511:0] mem_wr_data,

    // Completion read, tracker slots
    input  wire         cmp_rd_en,
    input  wire [  5:0] cmp_rd_idx,
    output wire [511:0] cmp_rd_data,

    // Slice write read
    input  wire         mem_rd_en,
    input  wire [  6:0] mem_rd_idx,
    output wire [511:0] mem_rd_data,
    output wire [ 63:0] mem_rd_strb
);

  `include "atc_hn_defs.vh"
  `include "atc_hn_slot.vh"

  localparam BYTE_W = 8;

  reg [HN_LINE_W-1:0] line_reg     [0:HN_SLOTS-1];
  reg [HN_STRB_W-1:0] strb_reg     [0:HN_SLOTS-1];
  reg [HN_LINE_W-1:0] cmp_data_reg;
  reg [HN_LINE_W-1:0] mem_data_reg;
  reg [HN_STRB_W-1:0] mem_strb_reg;

  // Slot writes
  // When the snoop and memory ports write one slot in the same cycle, the
  // snoop line wins, because it is the copy a cache held.
  genvar slot;
  generate
    for (slot = 0; slot < HN_SLOTS; slot = slot + 1) begin : g_slot
      wire                    in_hit;
      wire                    snp_hit;
      wire                    mem_hit;
      wire    [HN_STRB_W-1:0] open_bytes;
      reg     [HN_STRB_W-1:0] byte_en;
      reg     [HN_LINE_W-1:0] byte_data;
      integer                 b;

      if (slot < HN_TRK) begin : g_trk
        assign in_hit = in_wr_en && (in_wr_idx == slot);
        assign open_bytes = ~strb_reg[slot];
      end else begin : g_bib
        assign in_hit = 1'b0;
        assign open_bytes = {HN_STRB_W{1'b1}};
      end
      assign snp_hit = snp_wr_en && (snp_wr_idx == slot);
      assign mem_hit = mem_wr_en && (mem_wr_idx == slot);

      always @* begin
        if (in_hit) begin
          byte_en   = {HN_STRB_W{1'b1}};
          byte_data = in_wr_data;
        end else if (snp_hit) begin
          byte_en   = open_bytes;
          byte_data = snp_wr_data;
        end else if (mem_hit) begin
          byte_en   = open_bytes;
          byte_data = mem_wr_data;
        end else begin
          byte_en   = {HN_STRB_W{1'b0}};
          byte_data = mem_wr_data;
        end
      end

      always @(posedge clk) begin
        for (b = 0; b < HN_STRB_W; b = b + 1) begin
          if (byte_en[b]) begin
            line_reg[slot][b*BYTE_W+:BYTE_W] <= byte_data[b*BYTE_W+:BYTE_W];
          end
        end
        if (in_hit) begin
          strb_reg[slot] <= in_wr_strb;
        end else if (snp_hit || mem_hit) begin
          strb_reg[slot] <= {HN_STRB_W{1'b1}};
        end
      end
    end
  endgenerate

  // Registered reads, old contents on a write to the same slot
  always @(posedge clk) begin
    if (cmp_rd_en) begin
      cmp_data_reg <= line_reg[{1'b0, cmp_rd_idx}];
    end
    if (mem_rd_en) begin
      mem_data_reg <= line_reg[slot_index(mem_rd_idx)];
      mem_strb_reg <= strb_reg[slot_index(mem_rd_idx)];
    end
  end

  assign cmp_rd_data = cmp_data_reg;
  assign mem_rd_data = mem_data_reg;
  assign mem_rd_strb = mem_strb_reg;

endmodule
