// Issue arbiter of the tracker, with the age matrix. Classes are served
// round-robin, starting after the class issued last, and within the chosen
// class the oldest ready entry goes. A head offered and not taken is held
// until the pipeline takes it. The age matrix also orders the waiting
// entries for the reservation of the bounded waits.

module atc_hn_issue (
    input wire clk,
    input wire rst_n,

    // Entries allocated in this cycle, and each entry's class
    input wire [  63:0] alloc_oh,
    input wire [64*4-1:0] entry_cls,

    // Entries that may issue, and the pipeline's ready
    input  wire [63:0] issue_req,
    input  wire        iss_ready,
    output wire        iss_valid,
    output reg  [63:0] iss_sel,
    output reg  [ 5:0] iss_idx,

    // Bit j of row i (bit i * 64 + j) is set when entry j was allocated
    // before entry i
    output wire [64*64-1:0] older_flat
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_hn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = HN_TRK;

  reg [  HN_CLASSES-1:0] cls_req;
  reg [  HN_CLASSES-1:0] cls_upper_reg;
  reg [  HN_CLASSES-1:0] cls_upper_next;
  reg [    HN_CLS_W-1:0] cls_any_idx;
  reg [    HN_CLS_W-1:0] cls_upper_idx;
  reg [    HN_CLS_W-1:0] cls_pick_idx;
  reg [           N-1:0] cls_cand;
  reg [           N-1:0] age_win;
  reg                    hold_reg;
  reg [    HN_TRK_W-1:0] hold_idx_reg;
  wire [   HN_CLS_W-1:0] iss_cls;
  integer i;
  integer c;
  genvar gi;
  genvar gj;

  // We keep one flop a pair and clear the pair's view of the newer entry at
  // each allocation
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_age_row
      assign older_flat[gi*N+gi] = 1'b0;
      for (gj = gi + 1; gj < N; gj = gj + 1) begin : g_age_pair
        reg first_reg;

        always @(posedge clk) begin
          if (!rst_n) first_reg <= 1'b0;
          else if (alloc_oh[gi]) first_reg <= 1'b0;
          else if (alloc_oh[gj]) first_reg <= 1'b1;
        end

        assign older_flat[gj*N+gi] = first_reg;
        assign older_flat[gi*N+gj] = !first_reg;
      end
    end
  endgenerate

  always @* begin
    for (c = 0; c < HN_CLASSES; c = c + 1) begin
      cls_req[c] = 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        if (issue_req[i] && entry_cls[i*HN_CLS_W+:HN_CLS_W] == c[HN_CLS_W-1:0]) cls_req[c] = 1'b1;
      end
    end
    cls_any_idx   = {HN_CLS_W{1'b0}};
    cls_upper_idx = {HN_CLS_W{1'b0}};
    for (c = HN_CLASSES - 1; c >= 0; c = c - 1) begin
      if (cls_req[c]) cls_any_idx = c[HN_CLS_W-1:0];
      if (cls_req[c] && cls_upper_reg[c]) cls_upper_idx = c[HN_CLS_W-1:0];
    end
    cls_pick_idx = (|(cls_req & cls_upper_reg)) ? cls_upper_idx : cls_any_idx;
    for (i = 0; i < N; i = i + 1) begin
      cls_cand[i] = issue_req[i] && entry_cls[i*HN_CLS_W+:HN_CLS_W] == cls_pick_idx;
    end
    for (i = 0; i < N; i = i + 1) begin
      age_win[i] = cls_cand[i] && !(|(cls_cand & older_flat[i*N+:N]));
    end
    if (hold_reg) begin
      for (i = 0; i < N; i = i + 1) begin
        iss_sel[i] = hold_idx_reg == i[HN_TRK_W-1:0];
      end
    end else begin
      iss_sel = age_win;
    end
    iss_idx = {HN_TRK_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (iss_sel[i]) iss_idx = iss_idx | i[HN_TRK_W-1:0];
    end
  end

  assign iss_valid = hold_reg || (|issue_req);
  assign iss_cls   = entry_cls[iss_idx*HN_CLS_W+:HN_CLS_W];

  // The class after the issued one goes first next time
  always @* begin
    cls_upper_next = cls_upper_reg;
    if (iss_valid && iss_ready) begin
      for (c = 0; c < HN_CLASSES; c = c + 1) begin
        cls_upper_next[c] = c > iss_cls;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg      <= 1'b0;
      hold_idx_reg  <= {HN_TRK_W{1'b0}};
      cls_upper_reg <= {HN_CLASSES{1'b1}};
    end else begin
      hold_reg      <= iss_valid && !iss_ready;
      hold_idx_reg  <= iss_idx;
      cls_upper_reg <= cls_upper_next;
    end
  end

endmodule
