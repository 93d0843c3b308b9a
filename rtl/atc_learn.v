// Policy learning. We keep the per-class DRRIP selectors and draw LFSRs, and
// for PDP the epoch counters and protecting distances, all updated from the
// S3 bus at the end of the S3 cycle. Sampled accesses go on to the sampler and
// histogram pipeline, whose walk result waits here until the class closes its
// next epoch. The draw outputs look one LFSR step ahead, so the tag pipeline
// sees the outcome of the draw it is about to make.

module atc_learn #(
    parameter SET_W = 10
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire [     2:0] cfg_policy,
    input  wire [     1:0] cfg_epsilon,
    input  wire [     3:0] cfg_pdp_cover,
    input  wire [    15:0] cfg_pdp_epoch,
    input  wire            lrn_clear,
    input  wire            s3_valid,
    input  wire [     2:0] s3_op,
    input  wire [     3:0] s3_cls,
    // Only the set and the low tag bits reach the sampler
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    38:0] s3_laddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     2:0] s3_kind,
    input  wire            s3_draw,
    output wire [    15:0] lrn_psel_msb,
    output wire [    15:0] lrn_brrip_hit,
    output wire [    15:0] lrn_pdp_age,
    output wire [16*7-1:0] lrn_pd,
    output wire            lrn_init_busy
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEADER_W = SET_W - 5;
  localparam SAMPLE_W = 5;
  localparam PTAG_W = 12;
  localparam PSEL_W = 10;
  localparam [PSEL_W-1:0] PSEL_RESET = 10'd512;
  localparam [PSEL_W-1:0] PSEL_MAX = 10'd1023;
  localparam LFSR_W = 16;
  localparam [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
  localparam EPOCH_W = 16;
  localparam PD_W = 7;
  localparam [PD_W-1:0] PD_RESET = 7'd16;
  localparam RECIP_W = 9;

  // Ageing threshold 4096 / PD, capped at 256 so that PD up to 16 always ages
  function [RECIP_W-1:0] reciprocal;
    input [PD_W-1:0] pd;
    begin
      case (pd)
        7'd17:   reciprocal = 9'd240;
        7'd18:   reciprocal = 9'd227;
        7'd19:   reciprocal = 9'd215;
        7'd20:   reciprocal = 9'd204;
        7'd21:   reciprocal = 9'd195;
        7'd22:   reciprocal = 9'd186;
        7'd23:   reciprocal = 9'd178;
        7'd24:   reciprocal = 9'd170;
        7'd25:   reciprocal = 9'd163;
        7'd26:   reciprocal = 9'd157;
        7'd27:   reciprocal = 9'd151;
        7'd28:   reciprocal = 9'd146;
        7'd29:   reciprocal = 9'd141;
        7'd30:   reciprocal = 9'd136;
        7'd31:   reciprocal = 9'd132;
        7'd32:   reciprocal = 9'd128;
        7'd33:   reciprocal = 9'd124;
        7'd34:   reciprocal = 9'd120;
        7'd35:   reciprocal = 9'd117;
        7'd36:   reciprocal = 9'd113;
        7'd37:   reciprocal = 9'd110;
        7'd38:   reciprocal = 9'd107;
        7'd39:   reciprocal = 9'd105;
        7'd40:   reciprocal = 9'd102;
        7'd41:   reciprocal = 9'd99;
        7'd42:   reciprocal = 9'd97;
        7'd43:   reciprocal = 9'd95;
        7'd44:   reciprocal = 9'd93;
        7'd45:   reciprocal = 9'd91;
        7'd46:   reciprocal = 9'd89;
        7'd47:   reciprocal = 9'd87;
        7'd48:   reciprocal = 9'd85;
        7'd49:   reciprocal = 9'd83;
        7'd50:   reciprocal = 9'd81;
        7'd51:   reciprocal = 9'd80;
        7'd52:   reciprocal = 9'd78;
        7'd53:   reciprocal = 9'd77;
        7'd54:   reciprocal = 9'd75;
        7'd55:   reciprocal = 9'd74;
        7'd56:   reciprocal = 9'd73;
        7'd57:   reciprocal = 9'd71;
        7'd58:   reciprocal = 9'd70;
        7'd59:   reciprocal = 9'd69;
        7'd60:   reciprocal = 9'd68;
        7'd61:   reciprocal = 9'd67;
        7'd62:   reciprocal = 9'd66;
        7'd63:   reciprocal = 9'd65;
        7'd64:   reciprocal = 9'd64;
        default: reciprocal = 9'd256;
      endcase
    end
  endfunction

  // Selectors and draws
  reg     [ CLASSES*PSEL_W-1:0] psel_reg;
  reg     [ CLASSES*PSEL_W-1:0] psel_next;
  reg     [ CLASSES*LFSR_W-1:0] lfsr_reg;
  reg     [ CLASSES*LFSR_W-1:0] lfsr_next;

  // Epochs and protecting distances
  reg     [CLASSES*EPOCH_W-1:0] epoch_count_reg;
  reg     [CLASSES*EPOCH_W-1:0] epoch_count_next;
  reg     [        CLASSES-1:0] rec_buf_reg;
  reg     [        CLASSES-1:0] rec_buf_next;
  reg     [   CLASSES*PD_W-1:0] pd_reg;
  reg     [   CLASSES*PD_W-1:0] pd_next;
  reg     [CLASSES*RECIP_W-1:0] recip_reg;
  reg     [CLASSES*RECIP_W-1:0] recip_next;
  reg     [        CLASSES-1:0] pend_valid_reg;
  reg     [        CLASSES-1:0] pend_valid_next;
  reg     [   CLASSES*PD_W-1:0] pend_pd_reg;
  reg     [   CLASSES*PD_W-1:0] pend_pd_next;
  reg     [CLASSES*RECIP_W-1:0] pend_recip_reg;
  reg     [CLASSES*RECIP_W-1:0] pend_recip_next;

  // Frozen histograms not yet walked
  reg     [        CLASSES-1:0] walk_open_reg;
  reg     [        CLASSES-1:0] walk_open_next;

  wire    [          SET_W-1:0] set;
  wire                          lookup;
  wire                          miss;
  wire                          srrip_leader;
  wire                          brrip_leader;
  wire                          sampled;
  wire                          sample_access;
  wire                          sample;
  reg     [        CLASSES-1:0] epoch_at_end;
  wire                          epoch_last;
  reg     [ CLASSES*LFSR_W-1:0] lfsr_step;
  reg     [         LFSR_W-1:0] draw_mask;

  wire                          samp_valid;
  wire    [                3:0] samp_cls;
  wire                          samp_buf;
  wire                          samp_last;
  wire                          samp_reuse;
  wire    [                5:0] samp_bin;
  wire                          done_valid;
  wire    [                3:0] done_cls;
  wire    [           PD_W-1:0] done_pd;
  wire                          empty_valid;
  wire    [                3:0] empty_cls;
  wire                          samp_busy;

  reg     [         PSEL_W-1:0] psel;
  reg     [         LFSR_W-1:0] lfsr;
  integer                       c;

  // S3 decode
  assign set = s3_laddr[SET_W-1:0];
  assign lookup = s3_valid & ((s3_op == OP_READ) | (s3_op == OP_WRITE)) & (s3_kind <= KIND_BYPASS);
  assign miss = lookup & (s3_kind != KIND_HIT);
  assign srrip_leader = (set[LEADER_W-1:0] == set[SET_W-1:5]);
  assign brrip_leader = (set[LEADER_W-1:0] == ~set[SET_W-1:5]);
  assign sampled = (set[SET_W-6:0] == {(SET_W - 5) {1'b0}});
  assign sample_access = lookup & sampled & (cfg_policy == POLICY_PDP);

  // The port is closed while the histories are cleared, so nothing should
  // arrive then. If something does, it is dropped rather than fight the sweep
  // for the write port.
  assign sample = sample_access & ~samp_busy;

  // Epoch ends are compared for every class from the counters alone, so
  // that S3 only selects one flag
  always @* begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      epoch_at_end[c] = ({1'b0, epoch_count_reg[c*EPOCH_W+:EPOCH_W]} + 1'b1 >= {1'b0, cfg_pdp_epoch});
    end
  end

  assign epoch_last = epoch_at_end[s3_cls];

  // One step ahead of every LFSR
  always @* begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      lfsr = lfsr_reg[c*LFSR_W+:LFSR_W];
      lfsr_step[c*LFSR_W+:LFSR_W] = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    end
    case (cfg_epsilon)
      2'd0: draw_mask = 16'h000F;
      2'd1: draw_mask = 16'h001F;
      2'd2: draw_mask = 16'h003F;
      default: draw_mask = 16'h007F;
    endcase
  end

  // Per-class updates
  always @* begin
    psel_next = psel_reg;
    lfsr_next = lfsr_reg;
    epoch_count_next = epoch_count_reg;
    rec_buf_next = rec_buf_reg;
    pd_next = pd_reg;
    recip_next = recip_reg;
    pend_valid_next = pend_valid_reg;
    pend_pd_next = pend_pd_reg;
    pend_recip_next = pend_recip_reg;
    walk_open_next = walk_open_reg;

    for (c = 0; c < CLASSES; c = c + 1) begin
      psel = psel_reg[c*PSEL_W+:PSEL_W];
      if (miss && cfg_policy == POLICY_DRRIP && s3_cls == c[CLS_W-1:0]) begin
        if (srrip_leader && psel != PSEL_MAX) begin
          psel_next[c*PSEL_W+:PSEL_W] = psel + 1'b1;
        end else if (brrip_leader && psel != {PSEL_W{1'b0}}) begin
          psel_next[c*PSEL_W+:PSEL_W] = psel - 1'b1;
        end
      end

      if (s3_valid && s3_draw && s3_cls == c[CLS_W-1:0]) begin
        lfsr_next[c*LFSR_W+:LFSR_W] = lfsr_step[c*LFSR_W+:LFSR_W];
      end

      if (done_valid && done_cls == c[CLS_W-1:0]) begin
        pend_valid_next[c] = 1'b1;
        pend_pd_next[c*PD_W+:PD_W] = done_pd;
        pend_recip_next[c*RECIP_W+:RECIP_W] = reciprocal(done_pd);
      end
      if ((done_valid && done_cls == c[CLS_W-1:0]) || (empty_valid && empty_cls == c[CLS_W-1:0])) begin
        walk_open_next[c] = 1'b0;
      end

      // The last access of an epoch applies the distance learned two
      // epochs back and freezes the histogram it has just filled
      if (sample && s3_cls == c[CLS_W-1:0]) begin
        if (epoch_last) begin
          epoch_count_next[c*EPOCH_W+:EPOCH_W] = {EPOCH_W{1'b0}};
          rec_buf_next[c] = ~rec_buf_reg[c];
          walk_open_next[c] = 1'b1;
          if (pend_valid_reg[c]) begin
            pd_next[c*PD_W+:PD_W] = pend_pd_reg[c*PD_W+:PD_W];
            recip_next[c*RECIP_W+:RECIP_W] = pend_recip_reg[c*RECIP_W+:RECIP_W];
            pend_valid_next[c] = 1'b0;
          end
        end else begin
          epoch_count_next[c*EPOCH_W+:EPOCH_W] = epoch_count_reg[c*EPOCH_W+:EPOCH_W] + 1'b1;
        end
      end
    end
  end

  atc_learn_sampler u_sampler (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (lrn_clear),
      .in_valid  (sample),
      .in_cls    (s3_cls),
      .in_row_set(set[SET_W-1-:SAMPLE_W]),
      .in_ptag   (s3_laddr[SET_W+:PTAG_W]),
      .in_buf    (rec_buf_reg[s3_cls]),
      .in_last   (epoch_last),
      .out_valid (samp_valid),
      .out_cls   (samp_cls),
      .out_buf   (samp_buf),
      .out_last  (samp_last),
      .out_reuse (samp_reuse),
      .out_bin   (samp_bin),
      .busy      (samp_busy)
  );

  atc_learn_hist u_hist (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (lrn_clear),
      .cfg_cover  (cfg_pdp_cover),
      .in_valid   (samp_valid),
      .in_cls     (samp_cls),
      .in_buf     (samp_buf),
      .in_last    (samp_last),
      .in_reuse   (samp_reuse),
      .in_bin     (samp_bin),
      .done_valid (done_valid),
      .done_cls   (done_cls),
      .done_pd    (done_pd),
      .empty_valid(empty_valid),
      .empty_cls  (empty_cls)
  );

  // Outputs
  assign lrn_init_busy = samp_busy;

  genvar g;
  generate
    for (g = 0; g < CLASSES; g = g + 1) begin : g_out
      assign lrn_psel_msb[g] = psel_reg[g*PSEL_W+PSEL_W-1];
      assign lrn_brrip_hit[g] = ((lfsr_step[g*LFSR_W+:LFSR_W] & draw_mask) == {LFSR_W{1'b0}});
      assign lrn_pdp_age[g] = ({1'b0, lfsr_step[g*LFSR_W+:8]} < recip_reg[g*RECIP_W+:RECIP_W]);
      assign lrn_pd[g*PD_W+:PD_W] = pd_reg[g*PD_W+:PD_W];
    end
  endgenerate

  // Control flops
  always @(posedge clk) begin
    if (!rst_n || lrn_clear) begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        psel_reg[c*PSEL_W+:PSEL_W] <= PSEL_RESET;
        lfsr_reg[c*LFSR_W+:LFSR_W] <= LFSR_SEED ^ c[LFSR_W-1:0];
        pd_reg[c*PD_W+:PD_W] <= PD_RESET;
        recip_reg[c*RECIP_W+:RECIP_W] <= reciprocal(PD_RESET);
      end
      epoch_count_reg <= {(CLASSES * EPOCH_W) {1'b0}};
      rec_buf_reg <= {CLASSES{1'b0}};
      pend_valid_reg <= {CLASSES{1'b0}};
      walk_open_reg <= {CLASSES{1'b0}};
    end else begin
      psel_reg <= psel_next;
      lfsr_reg <= lfsr_next;
      pd_reg <= pd_next;
      recip_reg <= recip_next;
      epoch_count_reg <= epoch_count_next;
      rec_buf_reg <= rec_buf_next;
      pend_valid_reg <= pend_valid_next;
      walk_open_reg <= walk_open_next;
    end
  end

  // Datapath flops
  always @(posedge clk) begin
    pend_pd_reg <= pend_pd_next;
    pend_recip_reg <= pend_recip_next;
  end

endmodule
