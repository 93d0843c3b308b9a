// Bound checker for the data buffer: port rules and a shadow copy of every slot

module atc_hn_dbuf_chk (
    input logic         clk,
    input logic         in_wr_en,
    input logic [  5:0] in_wr_idx,
    input logic [511:0] in_wr_data,
    input logic [ 63:0] in_wr_strb,
    input logic         snp_wr_en,
    input logic [  6:0] snp_wr_idx,
    input logic [511:0] snp_wr_data,
    input logic         mem_wr_en,
    input logic [  6:0] mem_wr_idx,
    input logic [511:0] mem_wr_data,
    input logic         cmp_rd_en,
    input logic [  5:0] cmp_rd_idx,
    input logic [511:0] cmp_rd_data,
    input logic         mem_rd_en,
    input logic [  6:0] mem_rd_idx,
    input logic [511:0] mem_rd_data,
    input logic [ 63:0] mem_rd_strb
);

  localparam int SLOTS = 80;
  localparam int TRK = 64;
  localparam int BYTES = 64;

  // Shadow slots. A byte is known once written, so that a read of a byte
  // never written is not compared.
  logic [    511:0] line             [SLOTS];
  logic [     63:0] strb             [SLOTS];
  logic [     63:0] known            [SLOTS];
  logic [SLOTS-1:0] strb_known;

  logic [    511:0] cmp_expect;
  logic [     63:0] cmp_expect_known;
  logic             cmp_check;
  logic [    511:0] mem_expect;
  logic [     63:0] mem_expect_known;
  logic [     63:0] mem_expect_strb;
  logic             mem_strb_known;
  logic             mem_check;
  logic [      6:0] cmp_slot;
  logic [      6:0] in_slot;

  assign cmp_slot = {1'b0, cmp_rd_idx};
  assign in_slot  = {1'b0, in_wr_idx};

  initial begin
    strb_known = '0;
    for (int s = 0; s < SLOTS; s++) known[s] = '0;
    cmp_check = 1'b0;
    mem_check = 1'b0;
  end

  // Plain always, because the buffer has no reset and the copy starts empty
  always @(posedge clk) begin
    // Reads see the contents before this cycle's writes
    cmp_check <= cmp_rd_en ? 1'b1 : cmp_check;
    if (cmp_rd_en) begin
      cmp_expect <= line[cmp_slot];
      cmp_expect_known <= known[cmp_slot];
    end
    mem_check <= mem_rd_en ? 1'b1 : mem_check;
    if (mem_rd_en && int'(mem_rd_idx) < SLOTS) begin
      mem_expect <= line[mem_rd_idx];
      mem_expect_known <= known[mem_rd_idx];
      mem_expect_strb <= strb[mem_rd_idx];
      mem_strb_known <= strb_known[mem_rd_idx];
    end

    if (in_wr_en) begin
      line[in_slot] <= in_wr_data;
      strb[in_slot] <= in_wr_strb;
      known[in_slot] <= '1;
      strb_known[in_slot] <= 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      logic snp_hit;
      logic mem_hit;
      snp_hit = snp_wr_en && int'(snp_wr_idx) == s;
      mem_hit = mem_wr_en && int'(mem_wr_idx) == s && !snp_hit;
      if (snp_hit || mem_hit) begin
        for (int b = 0; b < BYTES; b++) begin
          if (s >= TRK || !strb[s][b]) begin
            line[s][b*8+:8] <= snp_hit ? snp_wr_data[b*8+:8] : mem_wr_data[b*8+:8];
            known[s][b] <= 1'b1;
          end
        end
        strb[s] <= '1;
        strb_known[s] <= 1'b1;
      end
    end
  end

  function automatic logic [511:0] byte_mask(logic [63:0] bytes);
    for (int b = 0; b < BYTES; b++) byte_mask[b*8+:8] = {8{bytes[b]}};
  endfunction

  // Ports
  a_snp_idx :
  assert property (@(posedge clk) snp_wr_en |-> int'(snp_wr_idx) < SLOTS);

  a_mem_wr_idx :
  assert property (@(posedge clk) mem_wr_en |-> int'(mem_wr_idx) < SLOTS);

  a_mem_rd_idx :
  assert property (@(posedge clk) mem_rd_en |-> int'(mem_rd_idx) < SLOTS);

  // The intake writes only a slot that was just allocated, which has no
  // snoop or slice read in flight
  a_in_alone :
  assert property (@(posedge clk)
      in_wr_en |-> !(snp_wr_en && snp_wr_idx == {1'b0, in_wr_idx}) &&
                   !(mem_wr_en && mem_wr_idx == {1'b0, in_wr_idx}));

  // Read data against the shadow copy
  a_cmp_data :
  assert property (@(posedge clk) cmp_check |-> ((cmp_rd_data ^ cmp_expect) & byte_mask(
      cmp_expect_known
  )) == '0);

  a_mem_data :
  assert property (@(posedge clk) mem_check |-> ((mem_rd_data ^ mem_expect) & byte_mask(
      mem_expect_known
  )) == '0);

  a_mem_strb :
  assert property (@(posedge clk) mem_check && mem_strb_known |-> mem_rd_strb == mem_expect_strb);

endmodule

bind atc_hn_dbuf atc_hn_dbuf_chk u_chk (.*);
