// Snoop unit. Snoop requests from S3 land in a per-ID table, which also holds
// the mask of responses still expected, and their IDs wait in an 80-deep FIFO
// for m_snp, one message a cycle. A request that finds the FIFO empty and the
// output free goes out in the next cycle. Responses are registered on entry
// and checked against the mask of their ID, their line is merged into the
// data buffer, and the ID is reported done when its last response is in.

module atc_hn_snoop (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] slice_id,
    input wire       init_done,

    // Snoop requests from S3
    input wire        req_valid,
    input wire [ 6:0] req_id,
    input wire [ 1:0] req_op,
    input wire [15:0] req_targets,
    input wire [38:0] req_laddr,
    input wire        req_unique,

    // Snoops
    output wire        m_snp_valid,
    input  wire        m_snp_ready,
    output wire [ 1:0] m_snp_opcode,
    output wire [15:0] m_snp_targets,
    output wire [47:0] m_snp_addr,
    output wire [ 6:0] m_snp_id,

    // Snoop responses
    input  wire         s_srsp_valid,
    output wire         s_srsp_ready,
    input  wire [  3:0] s_srsp_src,
    input  wire [  6:0] s_srsp_id,
    // The state a node kept does not change what the home node does
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  1:0] s_srsp_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         s_srsp_data_valid,
    input  wire         s_srsp_dirty,
    input  wire [511:0] s_srsp_data,

    // Response data into the data buffer
    output wire         dbuf_wr_en,
    output wire [  6:0] dbuf_wr_idx,
    output wire [511:0] dbuf_wr_data,

    // All responses of an ID are in
    output wire       done_valid,
    output wire [6:0] done_id,
    output wire       done_data,
    output wire       done_dirty,

    output wire        idle,
    output wire        err_valid,
    output wire [55:0] err_rec,

    // Counted response with dirty data
    output wire ev_dirty_rsp
);

  `include "atc_hn_defs.vh"
  `include "atc_hn_slot.vh"

  localparam CNT_W = HN_SID_W + 1;
  localparam [HN_SID_W-1:0] LAST_SLOT = HN_SLOTS - 1;

  // Per-ID table
  reg     [ HN_SNP_OP_W-1:0] op_reg             [0:HN_SLOTS-1];
  reg     [   HN_CNODES-1:0] targets_reg        [0:HN_SLOTS-1];
  reg     [  HN_LADDR_W-1:0] laddr_reg          [0:HN_SLOTS-1];
  reg     [    HN_SLOTS-1:0] unique_reg;
  reg     [   HN_CNODES-1:0] pending_reg        [0:HN_SLOTS-1];
  reg     [    HN_SLOTS-1:0] data_reg;
  reg     [    HN_SLOTS-1:0] dirty_reg;
  reg     [       CNT_W-1:0] busy_count_reg;
  reg     [       CNT_W-1:0] busy_count_next;

  // ID FIFO
  reg     [    HN_SID_W-1:0] fifo_reg           [0:HN_SLOTS-1];
  reg     [    HN_SID_W-1:0] head_reg;
  reg     [    HN_SID_W-1:0] tail_reg;
  reg     [       CNT_W-1:0] count_reg;
  wire                       fifo_empty;
  wire    [    HN_SID_W-1:0] head_id;
  wire                       push;
  wire                       pop;
  wire                       bypass;

  // Output stage
  reg                        out_valid_reg;
  reg     [    HN_SID_W-1:0] out_id_reg;
  reg     [ HN_SNP_OP_W-1:0] out_op_reg;
  reg     [   HN_CNODES-1:0] out_targets_reg;
  reg     [  HN_LADDR_W-1:0] out_laddr_reg;
  wire                       out_free;

  // Response stage
  reg                        rsp_valid_reg;
  reg     [  HN_CNODE_W-1:0] rsp_src_reg;
  reg     [    HN_SID_W-1:0] rsp_id_reg;
  reg                        rsp_data_valid_reg;
  reg                        rsp_dirty_reg;
  reg     [   HN_LINE_W-1:0] rsp_data_reg;
  wire                       rsp_id_ok;
  wire    [    HN_SID_W-1:0] rsp_slot;
  wire                       rsp_in_flight;
  wire    [   HN_CNODES-1:0] rsp_pending;
  wire    [   HN_CNODES-1:0] rsp_bit;
  wire    [   HN_CNODES-1:0] rsp_mask_next;
  wire                       rsp_expected;
  wire                       rsp_counts;
  wire                       rsp_dirty_shared;
  wire                       rsp_dirty_twice;
  wire                       rsp_write;
  wire                       rsp_data_next;
  wire                       rsp_dirty_next;
  wire                       rsp_done;
  reg     [    HN_ERR_W-1:0] rsp_code;

  // Done and error outputs
  reg                        done_valid_reg;
  reg     [    HN_SID_W-1:0] done_id_reg;
  reg                        done_data_reg;
  reg                        done_dirty_reg;
  reg                        err_valid_reg;
  reg     [HN_ERR_REC_W-1:0] err_rec_reg;
  integer                    slot;

  // Issue
  assign fifo_empty = count_reg == {CNT_W{1'b0}};
  assign head_id = fifo_reg[slot_index(head_reg)];
  assign out_free = !out_valid_reg || m_snp_ready;
  assign pop = out_free && !fifo_empty;
  assign bypass = out_free && fifo_empty && req_valid;
  assign push = req_valid && !bypass;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {HN_SID_W{1'b0}};
      tail_reg <= {HN_SID_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      if (pop) begin
        head_reg <= (head_reg == LAST_SLOT) ? {HN_SID_W{1'b0}} : head_reg + 1'b1;
      end
      if (push) begin
        tail_reg <= (tail_reg == LAST_SLOT) ? {HN_SID_W{1'b0}} : tail_reg + 1'b1;
      end
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
      if (out_free) begin
        out_valid_reg <= pop || bypass;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      fifo_reg[tail_reg] <= req_id;
    end
    if (pop) begin
      out_id_reg <= head_id;
      out_op_reg <= op_reg[slot_index(head_id)];
      out_targets_reg <= targets_reg[slot_index(head_id)];
      out_laddr_reg <= laddr_reg[slot_index(head_id)];
    end else if (bypass) begin
      out_id_reg <= req_id;
      out_op_reg <= req_op;
      out_targets_reg <= req_targets;
      out_laddr_reg <= req_laddr;
    end
  end

  assign m_snp_valid = out_valid_reg;
  assign m_snp_id = out_id_reg;
  assign m_snp_opcode = out_op_reg;
  assign m_snp_targets = out_targets_reg;
  assign m_snp_addr = {out_laddr_reg, slice_id, {HN_OFFSET_W{1'b0}}};

  // Response stage
  assign s_srsp_ready = rst_n && init_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= s_srsp_valid && s_srsp_ready;
    end
  end

  always @(posedge clk) begin
    rsp_src_reg <= s_srsp_src;
    rsp_id_reg <= s_srsp_id;
    rsp_data_valid_reg <= s_srsp_data_valid;
    rsp_dirty_reg <= s_srsp_dirty;
    if (s_srsp_valid) begin
      rsp_data_reg <= s_srsp_data;
    end
  end

  // Response checks
  // IDs from outside may be past the last slot, so tables are read at a
  // clamped slot, in range by construction, and such a response never
  // counts.
  // A dropped response leaves the mask alone. A dirty response that breaks
  // the rules still counts, but its line is discarded. Clean data after a
  // dirty line of the same snoop is not written, so the dirty line survives
  // in a BIB slot, which takes every byte.
  assign rsp_id_ok = rsp_id_reg <= LAST_SLOT;
  assign rsp_slot = rsp_id_ok ? rsp_id_reg : {HN_SID_W{1'b0}};
  assign rsp_pending = rsp_id_ok ? pending_reg[slot_index(rsp_slot)] : {HN_CNODES{1'b0}};
  assign rsp_in_flight = rsp_pending != {HN_CNODES{1'b0}};
  assign rsp_bit = {{(HN_CNODES - 1) {1'b0}}, 1'b1} << rsp_src_reg;
  assign rsp_expected = |(rsp_pending & rsp_bit);
  assign rsp_counts = rsp_valid_reg && rsp_expected;
  assign rsp_mask_next = rsp_pending & ~rsp_bit;
  assign rsp_dirty_shared = rsp_data_valid_reg && rsp_dirty_reg && !unique_reg[slot_index(rsp_slot)];
  assign rsp_dirty_twice = rsp_data_valid_reg && rsp_dirty_reg && dirty_reg[slot_index(rsp_slot)];
  assign rsp_write = rsp_counts && rsp_data_valid_reg && !rsp_dirty_shared && !rsp_dirty_twice &&
      (rsp_dirty_reg || !dirty_reg[slot_index(rsp_slot)]);
  assign rsp_data_next = data_reg[slot_index(rsp_slot)] || rsp_write;
  assign rsp_dirty_next = dirty_reg[slot_index(rsp_slot)] || (rsp_write && rsp_dirty_reg);
  assign rsp_done = rsp_counts && (rsp_mask_next == {HN_CNODES{1'b0}});

  always @* begin
    if (!rsp_expected) begin
      rsp_code = ERR_SRSP_UNEXPECTED;
    end else if (rsp_dirty_shared) begin
      rsp_code = ERR_SRSP_DIRTY_SHARED;
    end else if (rsp_dirty_twice) begin
      rsp_code = ERR_SRSP_DIRTY_TWICE;
    end else begin
      rsp_code = ERR_NONE;
    end
  end

  assign dbuf_wr_en   = rsp_write;
  assign dbuf_wr_idx  = rsp_id_reg;
  assign dbuf_wr_data = rsp_data_reg;

  // Table
  // A request and a response for one ID never meet in a cycle, because an ID
  // is reused only after its done. The request's write is placed last anyway.
  always @(posedge clk) begin
    if (req_valid) begin
      op_reg[req_id] <= req_op;
      targets_reg[req_id] <= req_targets;
      laddr_reg[req_id] <= req_laddr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < HN_SLOTS; slot = slot + 1) begin
        pending_reg[slot] <= {HN_CNODES{1'b0}};
      end
    end else begin
      if (rsp_counts) begin
        pending_reg[rsp_slot] <= rsp_mask_next;
      end
      if (req_valid) begin
        pending_reg[req_id] <= req_targets;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      unique_reg <= {HN_SLOTS{1'b0}};
      data_reg <= {HN_SLOTS{1'b0}};
      dirty_reg <= {HN_SLOTS{1'b0}};
      busy_count_reg <= {CNT_W{1'b0}};
    end else begin
      if (rsp_counts) begin
        data_reg[rsp_slot]  <= rsp_data_next;
        dirty_reg[rsp_slot] <= rsp_dirty_next;
      end
      if (req_valid) begin
        unique_reg[req_id] <= req_unique;
        data_reg[req_id]   <= 1'b0;
        dirty_reg[req_id]  <= 1'b0;
      end
      busy_count_reg <= busy_count_next;
    end
  end

  always @* begin
    busy_count_next = busy_count_reg + {{(CNT_W - 1) {1'b0}}, req_valid} -
        {{(CNT_W - 1) {1'b0}}, rsp_done};
  end

  // Done and errors, registered. An error record carries the line only for
  // an ID with a snoop in flight, and zero otherwise.
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      err_valid_reg  <= 1'b0;
    end else begin
      done_valid_reg <= rsp_done;
      err_valid_reg  <= rsp_valid_reg && (rsp_code != ERR_NONE);
    end
  end

  always @(posedge clk) begin
    done_id_reg <= rsp_id_reg;
    done_data_reg <= rsp_data_next;
    done_dirty_reg <= rsp_dirty_next;
    err_rec_reg <= {
      rsp_code,
      1'b0,
      rsp_src_reg,
      1'b0,
      rsp_id_reg,
      rsp_in_flight ? laddr_reg[slot_index(rsp_slot)] : {HN_LADDR_W{1'b0}}
    };
  end

  assign done_valid = done_valid_reg;
  assign done_id = done_id_reg;
  assign done_data = done_data_reg;
  assign done_dirty = done_dirty_reg;
  assign err_valid = err_valid_reg;
  assign err_rec = err_rec_reg;
  assign idle = (busy_count_reg == {CNT_W{1'b0}}) && !rsp_valid_reg && !done_valid_reg;

  // A response that counts as an answer and carries dirty data, in the cycle
  // it is counted, also one logged as ERR_SRSP_DIRTY_SHARED or
  // ERR_SRSP_DIRTY_TWICE whose line is discarded
  assign ev_dirty_rsp = rsp_counts && rsp_data_valid_reg && rsp_dirty_reg;

endmodule
