// Bound checker for the home node registers: APB4 rules and a register model
// that predicts every read, refusal, the interrupt, the injection and quota
// outputs and the counters

module atc_hn_regs_chk #(
    parameter int SET_W = 10
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         s_apb_pwrite,
    input logic [ 11:0] s_apb_paddr,
    input logic [ 31:0] s_apb_pwdata,
    input logic [  3:0] s_apb_pstrb,
    input logic         s_apb_pready,
    input logic [ 31:0] s_apb_prdata,
    input logic         s_apb_pslverr,
    input logic         irq,
    input logic         init_done,
    input logic         idle,
    input logic         intake_err_valid,
    input logic [ 55:0] intake_err_rec,
    input logic         trk_err_valid,
    input logic [ 55:0] trk_err_rec,
    input logic         snp_err_valid,
    input logic [ 55:0] snp_err_rec,
    input logic         mem_err_valid,
    input logic [ 55:0] mem_err_rec,
    input logic         pipe_err_valid,
    input logic [ 55:0] pipe_err_rec,
    input logic         ecc_corr_valid,
    input logic         mem_wr_err_valid,
    input logic [ 55:0] mem_wr_err_rec,
    input logic         ev_req_valid,
    input logic [  2:0] ev_req_op,
    input logic         ev_hit,
    input logic         ev_miss,
    input logic         ev_snoop,
    input logic         ev_backinv,
    input logic         ev_dirty_rsp,
    input logic         inj_used,
    input logic         inj_single,
    input logic         inj_double,
    input logic [  3:0] inj_way,
    input logic [111:0] cfg_trk_reserve,
    input logic [111:0] cfg_trk_max,
    input logic [ 79:0] cfg_bib_reserve,
    input logic [ 79:0] cfg_bib_max
);

  localparam int COUNTERS = 13;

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
  logic [31:0] ecc_uncorr;
  logic [31:0] counter[COUNTERS];
  logic model_inj_single;
  logic model_inj_double;
  logic [3:0] model_inj_way;
  int trk_res[16];
  int trk_max[16];
  int bib_res[16];
  int bib_max[16];
  int trk_res_sum;
  int bib_res_sum;
  logic [COUNTERS-1:0] count_events;

  always_comb begin
    trk_res_sum = 0;
    bib_res_sum = 0;
    for (int c = 0; c < 16; c++) begin
      trk_res_sum += trk_res[c];
      bib_res_sum += bib_res[c];
    end
    for (int k = 0; k < 8; k++) count_events[k] = ev_req_valid && ev_req_op == 3'(k);
    count_events[8]  = ev_hit;
    count_events[9]  = ev_miss;
    count_events[10] = ev_snoop;
    count_events[11] = ev_backinv;
    count_events[12] = ev_dirty_rsp;
  end

  // A quota write is refused when MAX is zero or above the entry count,
  // RESERVE above MAX, or the reserves would sum above the entry count - 1
  function automatic logic quota_refused(int entries, int reserve, int maximum, int old_reserve,
                                         int sum);
    return maximum == 0 || maximum > entries || reserve > maximum ||
        sum - old_reserve + reserve > entries - 1;
  endfunction

  // What the access in its setup phase should return
  logic [31:0] expect_data;
  logic expect_err;

  always_comb begin
    logic known;
    logic writable;
    int   cls;
    known = 1'b1;
    writable = 1'b0;
    expect_data = '0;
    cls = int'(s_apb_paddr[5:2]);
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
      12'h044: begin
        expect_data = {24'd0, model_inj_way, 2'd0, model_inj_double, model_inj_single};
        writable = 1'b1;
      end
      12'h048: begin
        expect_data = ecc_uncorr;
        writable = 1'b1;
      end
      default: begin
        if (s_apb_paddr >= 12'h080 && s_apb_paddr <= 12'h0B0 && s_apb_paddr[1:0] == 2'b00) begin
          expect_data = counter[(s_apb_paddr-12'h080)>>2];
          writable = 1'b1;
        end else if (s_apb_paddr[11:6] == 6'h04 && s_apb_paddr[1:0] == 2'b00) begin
          expect_data = {17'd0, 7'(trk_max[cls]), 1'b0, 7'(trk_res[cls])};
          writable = !quota_refused(64, int'(s_apb_pwdata[6:0]), int'(s_apb_pwdata[14:8]),
                                    trk_res[cls], trk_res_sum);
        end else if (s_apb_paddr[11:6] == 6'h05 && s_apb_paddr[1:0] == 2'b00) begin
          expect_data = {19'd0, 5'(bib_max[cls]), 3'd0, 5'(bib_res[cls])};
          writable = !quota_refused(16, int'(s_apb_pwdata[4:0]), int'(s_apb_pwdata[12:8]),
                                    bib_res[cls], bib_res_sum);
        end else begin
          known = 1'b0;
        end
      end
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
      ecc_uncorr <= '0;
      for (int k = 0; k < COUNTERS; k++) counter[k] <= '0;
      model_inj_single <= 1'b0;
      model_inj_double <= 1'b0;
      model_inj_way <= '0;
      for (int c = 0; c < 16; c++) begin
        trk_res[c] <= 1;
        trk_max[c] <= 64;
        bib_res[c] <= 0;
        bib_max[c] <= 16;
      end
    end else begin
      automatic
      int unsigned
      events = int'(intake_err_valid) + int'(trk_err_valid) + int'(snp_err_valid) +
          int'(mem_err_valid) + int'(mem_wr_err_valid) + int'(pipe_err_valid);
      automatic logic [32:0] uncorr = {1'b0, ecc_uncorr};
      automatic int cls = int'(s_apb_paddr[5:2]);
      automatic logic [32:0] count = {1'b0, err_count};
      automatic logic [32:0] corr = {1'b0, ecc_corr};
      automatic logic [1:0] status = irq_status;
      automatic logic valid = log_valid;

      if (write_ok && s_apb_paddr == 12'h018) count = '0;
      if (write_ok && s_apb_paddr == 12'h040) corr = '0;
      if (write_ok && s_apb_paddr == 12'h010) status = status & ~s_apb_pwdata[1:0];
      if (write_ok && s_apb_paddr == 12'h014) irq_mask <= s_apb_pwdata[1:0];
      if (write_ok && s_apb_paddr == 12'h024 && s_apb_pwdata[31]) valid = 1'b0;
      if (write_ok && s_apb_paddr == 12'h048) uncorr = '0;
      count  = count + 33'(events);
      corr   = corr + 33'(ecc_corr_valid);
      uncorr = uncorr + 33'(pipe_err_valid);
      err_count  <= count[32] ? '1 : count[31:0];
      ecc_corr   <= corr[32] ? '1 : corr[31:0];
      ecc_uncorr <= uncorr[32] ? '1 : uncorr[31:0];

      // Event counters: a write clears, and the event of that cycle counts
      for (int k = 0; k < COUNTERS; k++) begin
        automatic logic [32:0] n = {1'b0, counter[k]};
        if (write_ok && s_apb_paddr == 12'h080 + 12'(4 * k)) n = '0;
        n = n + 33'(count_events[k]);
        counter[k] <= n[32] ? '1 : n[31:0];
      end

      // Injection: SINGLE and DOUBLE clear on a use, and a write wins
      if (write_ok && s_apb_paddr == 12'h044) begin
        model_inj_single <= s_apb_pwdata[0];
        model_inj_double <= s_apb_pwdata[1];
        model_inj_way <= s_apb_pwdata[7:4];
      end else if (inj_used) begin
        model_inj_single <= 1'b0;
        model_inj_double <= 1'b0;
      end

      // Quotas
      if (write_ok && s_apb_paddr[11:6] == 6'h04) begin
        trk_res[cls] <= int'(s_apb_pwdata[6:0]);
        trk_max[cls] <= int'(s_apb_pwdata[14:8]);
      end
      if (write_ok && s_apb_paddr[11:6] == 6'h05) begin
        bib_res[cls] <= int'(s_apb_pwdata[4:0]);
        bib_max[cls] <= int'(s_apb_pwdata[12:8]);
      end
      irq_status <= status | {ecc_corr_valid, events != 0};
      if (!valid && events != 0) begin
        valid = 1'b1;
        log_rec <= intake_err_valid ? intake_err_rec : trk_err_valid ? trk_err_rec :
            snp_err_valid ? snp_err_rec : mem_err_valid ? mem_err_rec :
            mem_wr_err_valid ? mem_wr_err_rec : pipe_err_rec;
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

  // Injection and quota outputs follow the model, a new quota from the cycle
  // after its write's access phase
  a_inj :
  assert property (@(posedge clk) disable iff (!rst_n)
      {inj_single, inj_double, inj_way} == {model_inj_single, model_inj_double, model_inj_way});

  for (genvar c = 0; c < 16; c++) begin : g_quota
    a_trk_quota :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(cfg_trk_reserve[c*7+:7]) == trk_res[c] && int'(cfg_trk_max[c*7+:7]) == trk_max[c]);
    a_bib_quota :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(cfg_bib_reserve[c*5+:5]) == bib_res[c] && int'(cfg_bib_max[c*5+:5]) == bib_max[c]);
  end

  // The quota rules hold at all times
  a_trk_rules :
  assert property (@(posedge clk) disable iff (!rst_n) trk_res_sum <= 63);
  a_bib_rules :
  assert property (@(posedge clk) disable iff (!rst_n) bib_res_sum <= 15);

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
