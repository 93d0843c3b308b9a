// Bound of the reservation holder's wait for a BIB entry, across the tracker,
// the pipeline and the BIB: only the top level sees the BIB frees, the
// holder's lookups and whether its class may take an entry together. The
// tracker checker holds the rest of the reservation's assertions, the bound
// of the wait for a way among them.

module atc_hn_resv_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        iss_valid,
    input logic        iss_ready,
    input logic [ 5:0] iss_idx,
    input logic [ 3:0] iss_cls,
    input logic        s3_valid,
    input logic [ 5:0] s3_idx,
    input logic [ 1:0] s3_out,
    input logic        bib_free_valid,
    input logic [15:0] bib_may_take,
    input logic [79:0] cfg_bib_reserve,
    input logic [79:0] cfg_bib_max,
    input logic        resv_valid,
    input logic [ 5:0] resv_idx
);

  /* verilator lint_off UNUSEDPARAM */
  `include "atc_hn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Class of every entry, as its lookups carry it
  logic [ 3:0] cls_of      [64];
  logic [79:0] res_q;
  logic [79:0] max_q;
  logic [ 1:0] quota_age;
  logic        free_q;
  logic        holder_q;
  logic [ 5:0] holder_idx_q;
  logic        h_s3_q;
  logic        h_s3;
  logic        same_holder;
  logic        able_free;
  logic        armed;
  logic        armed_now;
  logic [ 1:0] results;

  always_ff @(posedge clk) begin
    if (iss_valid && iss_ready) cls_of[iss_idx] <= iss_cls;
  end

  assign h_s3 = s3_valid && resv_valid && s3_idx == resv_idx;
  assign same_holder = resv_valid && holder_q && resv_idx == holder_idx_q;

  // A BIB free in the last cycle, while the same entry held the reservation,
  // after which its class may take an entry, with the quota unchanged for
  // long enough that both parts of the quota rule follow it
  assign able_free = free_q && same_holder && bib_may_take[cls_of[resv_idx]] &&
      quota_age == 2'd3 && cfg_bib_reserve == res_q && cfg_bib_max == max_q;
  assign armed_now = armed || able_free;

  always_ff @(posedge clk) begin
    res_q <= cfg_bib_reserve;
    max_q <= cfg_bib_max;
    if (!rst_n) begin
      quota_age <= '0;
      free_q <= 1'b0;
      holder_q <= 1'b0;
      h_s3_q <= 1'b0;
      armed <= 1'b0;
      results <= '0;
    end else begin
      if (cfg_bib_reserve != res_q || cfg_bib_max != max_q) quota_age <= '0;
      else if (quota_age != 2'd3) quota_age <= quota_age + 2'd1;
      free_q <= bib_free_valid && resv_valid;
      holder_q <= resv_valid;
      holder_idx_q <= resv_idx;
      h_s3_q <= h_s3;

      // The holder's lookups that end from the cycle of the free on
      if (!same_holder || cfg_bib_reserve != res_q || cfg_bib_max != max_q) begin
        armed   <= 1'b0;
        results <= '0;
      end else if (able_free && !armed) begin
        armed   <= 1'b1;
        results <= 2'(h_s3_q) + 2'(h_s3);
      end else if (armed && h_s3 && results != 2'd3) begin
        results <= results + 2'd1;
      end
    end
  end

  // The holder takes an entry at most two of its own lookups after a BIB free
  // that leaves its class able to take one: the lookup in flight may still
  // find no entry and is repeated, and the next finds one, because no other
  // lookup takes an entry while the reservation is held
  a_bib_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      h_s3 && armed_now && (armed ? results >= 2'd1 : h_s3_q) |-> s3_out != OUT_PARK_FULL);

endmodule

bind atc_hn atc_hn_resv_chk u_resv_chk (.*);
