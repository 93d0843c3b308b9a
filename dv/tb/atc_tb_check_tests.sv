// Counter and fairness checks, included in atc_tb_tests_pkg

class atc_check_tests extends atc_tests;

  function new(atc_env env);
    super.new(env);
  endfunction

  task run_check(string base);
    case (base)
      "ecc_clean": test_ecc_clean();
      "ecc_count": test_ecc_count();
      default: env.error($sformatf("unknown check test %s", base));
    endcase
  endtask

  task expect_no_ecc(string what);
    bit [31:0] status;
    expect_reg(REG_ECC_CORR, 0, {"ECC_CORR ", what});
    expect_reg(REG_ECC_UNCORR, 0, {"ECC_UNCORR ", what});
    env.reg_read(REG_IRQ_STATUS, status);
    if (status[IRQ_ECC_CORR] || status[IRQ_ECC_UNCORR])
      env.error($sformatf("IRQ_STATUS %08h with an ECC event %s", status, what));
  endtask

  // Random traffic over every class with no error injected: every read and
  // partial write goes through the decoder with clean words only
  task test_ecc_clean();
    int ops = arg("OPS", 2000);
    start(1);
    set_traffic(arg("SETS", 4), arg("TAGS", 40), arg("CLASSES", 16), arg("IDS", 24));
    error_percent = 0;
    env.requester.rready_rate = 80;
    env.requester.bready_rate = 80;
    expect_no_ecc("after reset");

    random_traffic(ops, arg("OUTSTANDING", 48));
    env.drain();
    wait_idle(500);
    read_back();
    expect_no_ecc("after clean traffic");
    check_counters(0);
  endtask

  // One word of one line holds a single-bit error. Every read of that line
  // counts one corrected word and returns the written data; reads and
  // writes of other lines in between count nothing.
  task test_ecc_count();
    bit [47:0] bad_line;
    bit [511:0] bad_data;
    bit [47:0] clean_lines[4];
    bit [511:0] clean_data[4];
    bit [31:0] value;
    int set;
    int cls;
    int bad_reads;
    int rounds = arg("ROUNDS", 4);
    start(0);
    set = $urandom_range(sets - 1);
    cls = $urandom_range(15);

    // Clean lines, written whole and then read as hits
    foreach (clean_lines[i]) begin
      clean_lines[i] = line_addr((set + 1 + i) % sets, random_tag());
      clean_data[i] = random_line();
      write_expect(clean_lines[i], cls, clean_data[i], '1, AXI_OKAY, "full write of a clean line");
      read_expect(clean_lines[i], cls, clean_data[i], AXI_OKAY, "read of a clean line");
    end
    expect_no_ecc("after clean writes and reads");

    // The bad line
    env.reg_write(REG_IRQ_STATUS, 32'h3F);
    env.reg_write(REG_ERR_INJECT, 32'h1 | ($urandom_range(7) << 4));
    bad_line = line_addr(set, random_tag());
    bad_data = random_line();
    write_expect(bad_line, cls, bad_data, '1, AXI_OKAY, "full write with a single-bit error");
    expect_no_ecc("after the write that stores the error");

    bad_reads = 0;
    for (int round = 0; round < rounds; round++) begin
      int repeats = $urandom_range(3, 1);
      repeat (repeats) begin
        read_expect(bad_line, cls, bad_data, AXI_OKAY, "read with a single-bit error");
        bad_reads++;
      end
      foreach (clean_lines[i]) begin
        bit [63:0] strb = partial_strobe();
        bit [511:0] data = random_line();
        read_expect(clean_lines[i], cls, clean_data[i], AXI_OKAY, "clean read between");
        write_expect(clean_lines[i], cls, data, strb, AXI_OKAY, "partial write of a clean line");
        clean_data[i] = merge(clean_data[i], data, strb);
      end
      expect_reg(REG_ECC_CORR, bad_reads, $sformatf("ECC_CORR after %0d reads", bad_reads));
    end
    expect_reg(REG_ECC_UNCORR, 0, "ECC_UNCORR with single-bit errors only");
    env.reg_read(REG_IRQ_STATUS, value);
    if (!value[IRQ_ECC_CORR]) env.error($sformatf("IRQ_STATUS %08h without ECC_CORR", value));

    // A write clears the count, and clean reads keep it there
    env.reg_write(REG_ECC_CORR, 7);
    expect_reg(REG_ECC_CORR, 0, "ECC_CORR after a write");
    foreach (clean_lines[i])
      read_expect(clean_lines[i], cls, clean_data[i], AXI_OKAY, "clean read after the clear");
    expect_reg(REG_ECC_CORR, 0, "ECC_CORR after clean reads");
  endtask

endclass
