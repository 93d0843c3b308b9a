// Bound checker for the home node registers: APB4 rules and a register model
// that predicts every read, refusal and the interrupt

module atc_hn_regs_chk #(
    parameter int SET_W = 10
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic        s_apb_pready,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pslverr,
    input logic        irq,
    input logic        init_done,
    input logic        idle,
    input logic        intake_err_valid,
    input logic [55:0] intake_err_rec,
    input logic        trk_err_valid,
    input logic [55:0] trk_err_rec,
    input logic        snp_err_valid,
    input logic [55:0] snp_err_rec,
    input logic        mem_err_valid,
    input logic [55:0] mem_err_rec,
    input logic        pipe_err_valid,
    input logic [55:0] pipe_err_rec,
    input logic        ecc_corr_valid
);

  logic setup;
  logic access;

  assign setup  = s_apb_psel && !s_apb_penable;
  assign access = s_apb_psel && s_apb_penable;

  // Register model
  logic [1:0] irq_status;
  logic [1:0] irq_mask;
  logic [31:0] err_count;
  logic [31:0] ecc_corr;
  logic log_valid;
  logic [55:0] log_rec;

  // What the access in its setup phase should return
  logic [31:0] expect_data;
  logic expect_err;

  always_comb begin
    logic known;
    logic writable;
    known = 1'b1;
    writable = 1'b0;
    expect_data = '0;
    case (s_apb_paddr)
      12'h000: expect_data = 32'h4154_4E01;
      12'h004: expect_data = (32'd15 << 16) | (32'd63 << 8) | 32'(SET_W);
      12'h00C: expect_data = {30'd0, idle, init_done};
      12'h010: begin
        expect_data = {30'd0, irq_status};
        writable = 1'b1;
      end
      12'h014: begin
        expect_data = {30'd0, irq_mask};
        writable = 1'b1;
      end
      12'h018: begin
        expect_data = err_count;
        writable = 1'b1;
      end
      12'h01C:
      expect_data = log_valid ?
          {1'b1, 7'd0, log_rec[46:39], 3'd0, log_rec[51:47], 4'd0, log_rec[55:52]} : 32'd0;
      12'h020: expect_data = log_valid ? {log_rec[22:0], 9'd0} : 32'd0;
      12'h024: begin
        expect_data = log_valid ? {16'd0, log_rec[38:23]} : 32'd0;
        writable = 1'b1;
      end
      12'h040: begin
        expect_data = ecc_corr;
        writable = 1'b1;
      end
      default: known = 1'b0;
    endcase
    if (!known) expect_data = '0;
    expect_err = s_apb_pwrite ? !(writable && s_apb_pstrb == 4'hF) : !known;
  end

  logic [31:0] expect_data_q;
  logic expect_err_q;
  logic write_ok;

  always_ff @(posedge clk) begin
    if (setup) begin
      expect_data_q <= expect_data;
      expect_err_q  <= expect_err;
    end
  end

  assign write_ok = access && s_apb_pwrite && !expect_err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_mask <= '0;
      err_count <= '0;
      ecc_corr <= '0;
      log_valid <= 1'b0;
      log_rec <= '0;
    end else begin
      automatic
      int unsigned
      events = int'(intake_err_valid) + int'(trk_err_valid) +
          int'(snp_err_valid) + int'(mem_err_valid) + int'(pipe_err_valid);
      automatic logic [32:0] count = {1'b0, err_count};
      automatic logic [32:0] corr = {1'b0, ecc_corr};
      automatic logic [1:0] status = irq_status;
      automatic logic valid = log_valid;

      if (write_ok && s_apb_paddr == 12'h018) count = '0;
      if (write_ok && s_apb_paddr == 12'h040) corr = '0;
      if (write_ok && s_apb_paddr == 12'h010) status = status & ~s_apb_pwdata[1:0];
      if (write_ok && s_apb_paddr == 12'h014) irq_mask <= s_apb_pwdata[1:0];
      if (write_ok && s_apb_paddr == 12'h024 && s_apb_pwdata[31]) valid = 1'b0;
      count = count + 33'(events);
      corr  = corr + 33'(ecc_corr_valid);
      err_count  <= count[32] ? '1 : count[31:0];
      ecc_corr   <= corr[32] ? '1 : corr[31:0];
      irq_status <= status | {ecc_corr_valid, events != 0};
      if (!valid && events != 0) begin
        valid = 1'b1;
        log_rec <= intake_err_valid ? intake_err_rec : trk_err_valid ? trk_err_rec :
            snp_err_valid ? snp_err_rec : mem_err_valid ? mem_err_rec : pipe_err_rec;
      end
      log_valid <= valid;
    end
  end

  // APB4: no wait states, and every access reads and refuses as the model
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> s_apb_pready);

  a_read :
  assert property (@(posedge clk) disable iff (!rst_n) access && !s_apb_pwrite && $past(
      setup
  ) |-> s_apb_prdata == expect_data_q);

  a_refuse :
  assert property (@(posedge clk) disable iff (!rst_n) access && $past(
      setup
  ) |-> s_apb_pslverr == expect_err_q);

  a_no_err_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !access |-> !s_apb_pslverr);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_mask));

  a_reset_irq :
  assert property (@(posedge clk) !rst_n |-> !irq && !s_apb_pready);

  // Requester side of APB4
  a_apb_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(setup));

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $stable(
      {s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb}
  ));

endmodule

bind atc_hn_regs atc_hn_regs_chk #(.SET_W(SET_W)) u_chk (.*);
