// Assertions on the policy learning unit, bound into every atc_learn instance

module atc_learn_chk (
    input logic clk,
    input logic rst_n,
    input logic lrn_clear,

    input logic [255:0] lfsr_reg,
    input logic [159:0] psel_reg,
    input logic [111:0] pd_reg,
    input logic         sample,
    input logic         epoch_last,
    input logic [  3:0] s3_cls,
    input logic [ 15:0] walk_open_reg,

    input logic sample_access,
    input logic lrn_init_busy,

    // Sampler
    input logic         samp_in_valid,
    input logic [  8:0] samp_in_addr,
    input logic         samp_p1_valid,
    input logic [  8:0] samp_p1_addr,
    input logic         samp_p3_valid,
    input logic [  8:0] samp_p3_addr,
    input logic [343:0] samp_p3_row,
    input logic [ 15:0] samp_match,
    input logic         samp_wr_en,
    input logic [  8:0] samp_wr_addr,
    input logic [343:0] samp_wr_data,
    input logic         samp_busy,

    // Histograms and walk
    input logic        hist_h1_valid,
    input logic        hist_h1_reuse,
    input logic [ 4:0] hist_h1_id,
    input logic [ 5:0] hist_h1_bin,
    input logic        hist_h2_valid,
    input logic        hist_h2_reuse,
    input logic [ 4:0] hist_h2_id,
    input logic [ 5:0] hist_h2_bin,
    input logic        hist_h2_fwd,
    input logic        hist_walk_rd_en,
    input logic [ 4:0] hist_walk_id,
    input logic        hist_queue_push,
    input logic [ 4:0] hist_queued,
    input logic        hist_walk_finish,
    input logic [ 5:0] hist_w1_bin,
    input logic [16:0] hist_walk_sum,
    input logic [19:0] hist_acc_target
);

  localparam CLASSES = 16;
  localparam PSEL_W = 10;
  localparam LFSR_W = 16;
  localparam PD_W = 7;
  localparam ROWS = 512;
  localparam ROW_W = 344;
  localparam ROW_COUNT_LSB = 336;
  localparam COUNT_W = 8;

  // Cycles since reset, up to the P1 to P3 distance
  int unsigned since_reset;

  atc_since_reset #(.LIMIT(2)) u_since_reset (.clk, .rst_n, .cycles(since_reset));

  // Per-class state
  genvar g;
  generate
    for (g = 0; g < CLASSES; g = g + 1) begin : g_cls
      a_lfsr_nonzero :
      assert property (@(posedge clk) disable iff (!rst_n) lfsr_reg[g*LFSR_W+:LFSR_W] != '0)
      else $error("class %0d LFSR is zero", g);

      // One step a cycle at most, so a wrap past 0 or 1023 shows as a jump
      a_psel_step :
      assert property (@(posedge clk) disable iff (!rst_n) since_reset != 0 && !$past(
          lrn_clear
      ) |-> (psel_reg[g*PSEL_W+:PSEL_W] == $past(
          psel_reg[g*PSEL_W+:PSEL_W]
      )) || (psel_reg[g*PSEL_W+:PSEL_W] == $past(
          psel_reg[g*PSEL_W+:PSEL_W]
      ) + 10'd1 && $past(
          psel_reg[g*PSEL_W+:PSEL_W]
      ) != 10'd1023) || (psel_reg[g*PSEL_W+:PSEL_W] == $past(
          psel_reg[g*PSEL_W+:PSEL_W]
      ) - 10'd1 && $past(
          psel_reg[g*PSEL_W+:PSEL_W]
      ) != 10'd0))
      else $error("class %0d PSEL left its range", g);

      a_pd_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        pd_reg[g*PD_W+:PD_W] >= 7'd1 && pd_reg[g*PD_W+:PD_W] <= 7'd64)
      else $error("class %0d PD out of range", g);
    end
  endgenerate

  // The walk of epoch k must have delivered when epoch k + 1 closes
  a_walk_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample && epoch_last && !lrn_clear |-> !walk_open_reg[s3_cls])
  else $error("class %0d closed an epoch before its previous walk finished", s3_cls);

  // Shadow of the history RAM, written with whatever the RAM is written with
  logic [ROW_W-1:0] shadow          [ROWS];
  logic [ ROWS-1:0] shadow_known;
  logic [ ROWS-1:0] cleared;
  logic             past_busy;
  logic [ROW_W-1:0] shadow_p3;
  logic             shadow_p3_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_known <= '0;
    end else if (samp_wr_en) begin
      shadow_known[samp_wr_addr] <= 1'b1;
    end
    if (samp_wr_en) begin
      shadow[samp_wr_addr] <= samp_wr_data;
    end
  end

  always_ff @(posedge clk) begin
    past_busy <= samp_busy;
    if (!rst_n || lrn_clear) begin
      cleared <= '0;
    end else if (samp_busy && samp_wr_en) begin
      cleared[samp_wr_addr] <= 1'b1;
    end
  end

  assign shadow_p3 = shadow[samp_p3_addr];
  assign shadow_p3_known = shadow_known[samp_p3_addr];

  // Every sampled access reaches P3 two cycles after P1 and writes its own
  // row there, and nothing else reaches P3
  a_samp_enter :
  assert property (@(posedge clk) disable iff (!rst_n || lrn_clear)
    samp_in_valid |=> samp_p1_valid && samp_p1_addr == $past(
      samp_in_addr
  ))
  else $error("sampled access did not enter the sampler");

  a_samp_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n || lrn_clear)
    samp_p1_valid |-> ##2 samp_p3_valid && samp_p3_addr == $past(
      samp_p1_addr, 2
  ))
  else $error("sampled access lost between P1 and P3");

  // A reset between P1 and P3 clears the access, so P3 also needs rst_n high
  // in both cycles since P1
  a_samp_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n)
      samp_p3_valid |-> since_reset == 2 && $past(
      samp_p1_valid, 2
  ))
  else $error("sampler P3 holds an access that never entered");

  a_samp_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    samp_p3_valid |-> samp_wr_en && samp_wr_addr == samp_p3_addr && !samp_busy &&
    samp_wr_data[ROW_COUNT_LSB+:COUNT_W] == samp_p3_row[ROW_COUNT_LSB+:COUNT_W] + 8'd1)
  else $error("sampled access did not write its row back");

  // P3 must see the newest content of its row, whichever cycle wrote it
  a_samp_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    samp_p3_valid |-> shadow_p3_known && samp_p3_row == shadow_p3)
  else $error("sampler row %0d in P3 is not the newest written", samp_p3_addr);

  a_samp_unique :
  assert property (@(posedge clk) disable iff (!rst_n) samp_p3_valid |-> $onehot0(samp_match))
  else $error("partial tag held in two slots of one sampler row");

  // History clear
  a_clear_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    samp_busy |-> samp_wr_en && samp_wr_data == '0)
  else $error("sampler clear wrote a non-empty row");

  a_clear_covers :
  assert property (@(posedge clk) disable iff (!rst_n || lrn_clear)
    since_reset != 0 && past_busy && !samp_busy |-> &cleared)
  else $error("sampler clear ended with rows not written");

  a_clear_port_closed :
  assert property (@(posedge clk) disable iff (!rst_n) sample_access |-> !lrn_init_busy)
  else $error("sampled access while the sampler histories are cleared");

  // Histogram forwarding and ports
  a_hist_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_h1_valid && hist_h1_reuse && hist_h2_valid && hist_h2_reuse &&
    hist_h1_id == hist_h2_id && hist_h1_bin == hist_h2_bin && !lrn_clear |=>
    hist_h2_fwd)
  else $error("histogram bin read behind its own write was not forwarded");

  a_hist_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_walk_rd_en && hist_h1_valid && hist_h1_reuse |-> hist_walk_id != hist_h1_id)
  else $error("walk and increment met on one histogram buffer");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_queued <= 5'd16 && !(hist_queued == 5'd16 && hist_queue_push))
  else $error("walk queue overflow");

  // The last bin must reach the target by itself
  a_walk_reaches :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_walk_finish && hist_w1_bin == 6'd63 |->
    {3'b000, hist_walk_sum, 4'b0000} >= {4'b0000, hist_acc_target})
  else $error("walk ended without covering the target");

endmodule

bind atc_learn atc_learn_chk u_chk (
    .*,
    .samp_in_valid   (u_sampler.in_valid),
    .samp_in_addr    ({u_sampler.in_row_set, u_sampler.in_cls}),
    .samp_p1_valid   (u_sampler.p1_valid_reg),
    .samp_p1_addr    (u_sampler.p1_addr_reg),
    .samp_p3_valid   (u_sampler.p3_valid_reg),
    .samp_p3_addr    (u_sampler.p3_addr_reg),
    .samp_p3_row     (u_sampler.p3_row_reg),
    .samp_match      (u_sampler.match),
    .samp_wr_en      (u_sampler.ram_wr_en),
    .samp_wr_addr    (u_sampler.ram_wr_addr),
    .samp_wr_data    (u_sampler.ram_wr_data),
    .samp_busy       (u_sampler.busy),
    .hist_h1_valid   (u_hist.h1_valid_reg),
    .hist_h1_reuse   (u_hist.h1_reuse_reg),
    .hist_h1_id      (u_hist.h1_id),
    .hist_h1_bin     (u_hist.h1_bin_reg),
    .hist_h2_valid   (u_hist.h2_valid_reg),
    .hist_h2_reuse   (u_hist.h2_reuse_reg),
    .hist_h2_id      (u_hist.h2_id),
    .hist_h2_bin     (u_hist.h2_bin_reg),
    .hist_h2_fwd     (u_hist.h2_fwd_reg),
    .hist_walk_rd_en (u_hist.walk_rd_en),
    .hist_walk_id    (u_hist.walk_id),
    .hist_queue_push (u_hist.queue_push),
    .hist_queued     (u_hist.queued_reg),
    .hist_walk_finish(u_hist.walk_finish),
    .hist_w1_bin     (u_hist.w1_bin_reg),
    .hist_walk_sum   (u_hist.walk_sum),
    .hist_acc_target (u_hist.acc_target_reg)
);
