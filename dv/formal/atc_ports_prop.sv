// Answers of one upstream channel (R or B) against the requests accepted on
// its address channel: no answer without an outstanding request of its ID,
// and a watched request answered after every older request of its ID, once,
// with the beat count and error it was accepted with

`include "atc_fv_defs.svh"

module atc_ports_order_prop #(
    parameter int ID_W = 8,
    parameter int IDX_W = 6,
    parameter int LEN_W = 8,
    parameter int CNT_W = 8
) (
    input logic             clk,
    input logic             rst_n,
    // Address handshake
    input logic             accept_valid,
    input logic [ ID_W-1:0] accept_id,
    input logic [LEN_W-1:0] accept_len,
    input logic [      1:0] accept_err,
    // Request leaving the holding buffer for a tracker entry
    input logic             enter_valid,
    input logic [ ID_W-1:0] enter_id,
    input logic [IDX_W-1:0] enter_idx,
    // Entry loaded into the output register
    input logic             load_valid,
    input logic [IDX_W-1:0] load_idx,
    // Answer channel
    input logic             out_valid,
    input logic             out_ready,
    input logic [ ID_W-1:0] out_id,
    input logic             out_last,
    input logic [      1:0] out_resp,
    // Start watching the request of this handshake
    input logic             pick
);

  localparam int IDS = 1 << ID_W;

  // Requests of each ID not yet answered, and not yet in a tracker
  logic [CNT_W-1:0] open_cnt[IDS];
  logic [CNT_W-1:0] hold_cnt[IDS];

  // Watched request
  logic             w_live;
  logic [ ID_W-1:0] w_id;
  logic [LEN_W-1:0] w_len;
  logic [      1:0] w_err;
  // Older requests of its ID still unanswered, and still ahead of it in the buffer
  logic [CNT_W-1:0] w_ord;
  logic [CNT_W-1:0] w_ord_start;
  logic [CNT_W-1:0] w_wait;
  logic             w_in;
  logic [IDX_W-1:0] w_idx;
  logic             w_out;
  logic [LEN_W-1:0] w_beat;

  logic             fire;
  logic             end_fire;
  logic             arm;
  logic             same_enter;

  assign fire = out_valid && out_ready;
  assign end_fire = fire && out_last;
  assign arm = accept_valid && pick && !w_live;
  assign same_enter = enter_valid && enter_id == accept_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        open_cnt[i] <= '0;
        hold_cnt[i] <= '0;
      end
    end else begin
      for (int i = 0; i < IDS; i++) begin
        open_cnt[i] <= open_cnt[i] + CNT_W'(accept_valid && accept_id == ID_W'(i)) -
            CNT_W'(end_fire && out_id == ID_W'(i));
        hold_cnt[i] <= hold_cnt[i] + CNT_W'(accept_valid && accept_id == ID_W'(i)) -
            CNT_W'(enter_valid && enter_id == ID_W'(i));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_live <= 1'b0;
      w_in   <= 1'b0;
      w_out  <= 1'b0;
    end else if (arm) begin
      w_live <= 1'b1;
      w_id <= accept_id;
      w_len <= accept_len;
      w_err <= accept_err;
      w_ord <= open_cnt[accept_id] - CNT_W'(end_fire && out_id == accept_id);
      w_ord_start <= open_cnt[accept_id] - CNT_W'(end_fire && out_id == accept_id);
      w_in <= same_enter && hold_cnt[accept_id] == '0;
      w_idx <= enter_idx;
      w_wait <= hold_cnt[accept_id] - CNT_W'(same_enter);
      w_out <= 1'b0;
      w_beat <= '0;
    end else if (w_live) begin
      if (!w_in && enter_valid && enter_id == w_id) begin
        if (w_wait == '0) begin
          w_in  <= 1'b1;
          w_idx <= enter_idx;
        end else begin
          w_wait <= w_wait - 1'b1;
        end
      end
      if (w_in && load_valid && load_idx == w_idx) begin
        w_out <= 1'b1;
      end
      if (fire && w_out) begin
        w_beat <= w_beat + 1'b1;
      end
      if (end_fire && out_id == w_id) begin
        if (w_out) begin
          w_live <= 1'b0;
          w_out  <= 1'b0;
        end else begin
          w_ord <= w_ord - 1'b1;
        end
      end
    end
  end

  // Every answer and every tracker entry has a request of its ID behind it
  `ATC_ASSERT(pa_answer_open, !out_valid || open_cnt[out_id] != '0)
  `ATC_ASSERT(pa_enter_held, !enter_valid || hold_cnt[enter_id] != '0 ||
              (accept_valid && accept_id == enter_id))

  // Per-ID order: the watched request is answered after every older request
  // of its ID, and no younger one of its ID is answered before it
  `ATC_ASSERT(pa_order, !(end_fire && w_live && out_id == w_id) ||
              (w_out ? w_ord == '0 : w_ord != '0))

  // Its answer carries its ID, ARLEN + 1 beats with RLAST on the last, and
  // the error it was accepted with
  `ATC_ASSERT(pa_beats, !(out_valid && w_live && w_out) ||
              (out_id == w_id && out_last == (w_beat == w_len)))
  `ATC_ASSERT(pa_error, !(out_valid && w_live && w_out) || w_err == 2'b00 || out_resp == w_err)

endmodule
