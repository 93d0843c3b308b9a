// Cover points of the test plan, read from the S3 bus of the slice

module atc_cover #(
    parameter int SET_W = 10
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s3_valid,
    input logic [ 2:0] s3_op,
    input logic [ 3:0] s3_cls,
    input logic [38:0] s3_laddr,
    input logic [ 2:0] s3_kind,
    input logic        s3_evict,
    input logic        s3_evict_dirty,
    input logic [ 1:0] s3_inst_resp,
    input logic        s3_inst_bypass,
    input logic        s3_inst_dirty,
    input logic        s3_park,
    input logic [ 2:0] s3_park_reason,
    input logic        s3_replay,
    input logic        s3_copy,
    input logic [ 3:0] rpq_limit_count
);

  localparam logic [2:0] OP_READ = 3'd0;
  localparam logic [2:0] OP_WRITE = 3'd1;
  localparam logic [2:0] OP_INSTALL = 3'd2;
  localparam logic [2:0] OP_INIT = 3'd4;

  localparam logic [2:0] KIND_HIT = 3'd0;
  localparam logic [2:0] KIND_ALLOC = 3'd1;
  localparam logic [2:0] KIND_MERGE = 3'd2;
  localparam logic [2:0] KIND_FULL_WRITE = 3'd3;
  localparam logic [2:0] KIND_BYPASS = 3'd4;
  localparam logic [2:0] KIND_RETURN = 3'd5;
  localparam logic [2:0] KIND_INSTALL = 3'd6;
  localparam logic [2:0] KIND_OTHER = 3'd7;

  localparam logic [2:0] PARK_MSHR = 3'd0;
  localparam logic [2:0] PARK_WBB_PARTIAL = 3'd1;
  localparam logic [2:0] PARK_BYPASS_WRITE = 3'd2;
  localparam logic [2:0] PARK_WBB_CAP = 3'd3;
  localparam logic [2:0] PARK_LINE = 3'd4;

  logic read_now;
  logic write_now;
  logic lookup_now;
  logic install_now;
  logic lookup_prev_reg;
  logic [SET_W-1:0] set_prev_reg;
  logic [38:0] laddr_prev_reg;

  assign read_now    = s3_valid && s3_op == OP_READ;
  assign write_now   = s3_valid && s3_op == OP_WRITE;
  assign lookup_now  = read_now || write_now;
  assign install_now = s3_valid && s3_op == OP_INSTALL;

  // Previous lookup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_prev_reg <= 1'b0;
    end else begin
      lookup_prev_reg <= lookup_now;
    end
    set_prev_reg   <= s3_laddr[SET_W-1:0];
    laddr_prev_reg <= s3_laddr;
  end

  // Reads by outcome
  cov_read_hit: cover property (@(posedge clk) disable iff (!rst_n) read_now && s3_kind == KIND_HIT);
  cov_read_alloc: cover property (@(posedge clk) disable iff (!rst_n) read_now && s3_kind == KIND_ALLOC);
  cov_read_merge: cover property (@(posedge clk) disable iff (!rst_n) read_now && s3_kind == KIND_MERGE);
  cov_read_bypass: cover property (@(posedge clk) disable iff (!rst_n) read_now && s3_kind == KIND_BYPASS);
  cov_read_return: cover property (@(posedge clk) disable iff (!rst_n) read_now && s3_kind == KIND_RETURN);

  // Writes by outcome
  cov_write_hit: cover property (@(posedge clk) disable iff (!rst_n) write_now && s3_kind == KIND_HIT);
  cov_write_alloc: cover property (@(posedge clk) disable iff (!rst_n) write_now && s3_kind == KIND_ALLOC);
  cov_write_merge: cover property (@(posedge clk) disable iff (!rst_n) write_now && s3_kind == KIND_MERGE);
  cov_write_full: cover property (@(posedge clk) disable iff (!rst_n) write_now && s3_kind == KIND_FULL_WRITE);
  cov_write_bypass: cover property (@(posedge clk) disable iff (!rst_n) write_now && s3_kind == KIND_BYPASS);
  cov_write_return: cover property (@(posedge clk) disable iff (!rst_n) write_now && s3_kind == KIND_RETURN);

  // Parks by reason, returns to the class queue, and replays
  cov_park_mshr: cover property (@(posedge clk) disable iff (!rst_n)
      s3_park && s3_park_reason == PARK_MSHR);
  cov_park_wbb_partial: cover property (@(posedge clk) disable iff (!rst_n)
      s3_park && s3_park_reason == PARK_WBB_PARTIAL);
  cov_park_bypass_write: cover property (@(posedge clk) disable iff (!rst_n)
      s3_park && s3_park_reason == PARK_BYPASS_WRITE);
  cov_park_wbb_cap: cover property (@(posedge clk) disable iff (!rst_n)
      s3_park && s3_park_reason == PARK_WBB_CAP);
  cov_park_line: cover property (@(posedge clk) disable iff (!rst_n)
      s3_park && s3_park_reason == PARK_LINE);
  cov_return_to_class: cover property (@(posedge clk) disable iff (!rst_n)
      lookup_now && s3_kind == KIND_RETURN && !s3_park);
  cov_replay_done: cover property (@(posedge clk) disable iff (!rst_n)
      s3_replay && s3_kind != KIND_RETURN);
  cov_replay_again: cover property (@(posedge clk) disable iff (!rst_n)
      s3_replay && s3_kind == KIND_RETURN);
  cov_buffer_copy: cover property (@(posedge clk) disable iff (!rst_n) s3_copy);

  // Installs and the init sweep
  cov_install_clean: cover property (@(posedge clk) disable iff (!rst_n)
      install_now && s3_kind == KIND_INSTALL && !s3_inst_bypass && !s3_inst_dirty && s3_inst_resp == 2'b00);
  cov_install_dirty: cover property (@(posedge clk) disable iff (!rst_n)
      install_now && s3_kind == KIND_INSTALL && !s3_inst_bypass && s3_inst_dirty && s3_inst_resp == 2'b00);
  cov_install_bypass: cover property (@(posedge clk) disable iff (!rst_n)
      install_now && s3_inst_bypass);
  cov_install_error: cover property (@(posedge clk) disable iff (!rst_n)
      install_now && s3_inst_resp != 2'b00);
  cov_init_row: cover property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_op == OP_INIT && s3_kind == KIND_OTHER);

  // Evictions
  cov_alloc_evict_clean: cover property (@(posedge clk) disable iff (!rst_n)
      lookup_now && s3_kind == KIND_ALLOC && s3_evict && !s3_evict_dirty);
  cov_alloc_evict_dirty: cover property (@(posedge clk) disable iff (!rst_n)
      lookup_now && s3_kind == KIND_ALLOC && s3_evict && s3_evict_dirty);
  cov_full_evict_clean: cover property (@(posedge clk) disable iff (!rst_n)
      write_now && s3_kind == KIND_FULL_WRITE && s3_evict && !s3_evict_dirty);
  cov_full_evict_dirty: cover property (@(posedge clk) disable iff (!rst_n)
      write_now && s3_kind == KIND_FULL_WRITE && s3_evict && s3_evict_dirty);

  // Back-to-back lookups of one set and of one line
  cov_same_set_b2b: cover property (@(posedge clk) disable iff (!rst_n)
      lookup_now && lookup_prev_reg && s3_laddr[SET_W-1:0] == set_prev_reg && s3_laddr != laddr_prev_reg);
  cov_same_line_b2b: cover property (@(posedge clk) disable iff (!rst_n)
      lookup_now && lookup_prev_reg && s3_laddr == laddr_prev_reg);
  cov_same_line_b2b_writes: cover property (@(posedge clk) disable iff (!rst_n)
      write_now && lookup_prev_reg && s3_laddr == laddr_prev_reg && s3_kind != KIND_RETURN);

  // Lookups of every class. Written out one a line, because the coverage file
  // merges cover statements that share a source line.
  cov_class_0: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd0);
  cov_class_1: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd1);
  cov_class_2: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd2);
  cov_class_3: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd3);
  cov_class_4: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd4);
  cov_class_5: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd5);
  cov_class_6: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd6);
  cov_class_7: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd7);
  cov_class_8: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd8);
  cov_class_9: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd9);
  cov_class_10: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd10);
  cov_class_11: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd11);
  cov_class_12: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd12);
  cov_class_13: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd13);
  cov_class_14: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd14);
  cov_class_15: cover property (@(posedge clk) disable iff (!rst_n) lookup_now && s3_cls == 4'd15);


  // A waiting request met its class limit while four entries waited on limits
  cov_replay_room: cover property (@(posedge clk) disable iff (!rst_n) rpq_limit_count > 4'd4);

endmodule

bind atc_slc atc_cover #(.SET_W(SET_W)) u_cover (
    .rpq_limit_count(u_replay.limit_count),
    .*
);
