// One MSHR: line, way, fill progress, waiting reads and the line buffer.
// The entry is allocated and merged into from S3, filled beat by beat from
// memory or in one cycle from a write-back buffer entry, and retired once its
// install has passed S3 and no read waits on it. Merged write bytes are held
// in the line buffer under a byte mask, and fill data only writes bytes whose
// mask bit is clear.

module atc_mshr_entry (
    input wire clk,
    input wire rst_n,

    // S3 events for this entry
    input wire         alloc_en,
    input wire [ 38:0] alloc_laddr,
    input wire [  3:0] alloc_cls,
    input wire [  3:0] alloc_way,
    input wire         alloc_bypass,
    input wire         alloc_poison,
    input wire         alloc_copy,
    input wire [  3:0] alloc_copy_idx,
    input wire         poison_en,
    input wire         read_en,
    input wire         write_en,
    input wire [511:0] write_data,
    input wire [ 63:0] write_strb,
    input wire         install_en,

    // Install arbitration and fill progress
    input wire         grant_en,
    input wire         fill_req_en,
    input wire         fill_en,
    input wire         fill_beat,
    input wire [255:0] fill_data,
    input wire [  1:0] fill_resp,
    input wire         copy_en,
    input wire         buffer_fill_en,
    input wire [511:0] buffer_fill_data,
    input wire         buffer_fill_poison,

    output wire         valid,
    output wire         in_cam,
    output wire [ 38:0] laddr,
    output wire [  3:0] cls,
    output wire [  3:0] way,
    output wire         bypass,
    output wire         from_buffer,
    output wire [  3:0] buffer_idx,
    output wire         fill_requested,
    output wire [  1:0] beats,
    output wire         complete,
    output wire [  1:0] status,
    output wire [  1:0] fill_status,
    output wire         granted,
    output wire         installed,
    output wire [  6:0] waiters,
    output wire         dirty,
    output wire [511:0] line,
    output wire         free_now
);

  // Only part of the shared constants is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WAIT_W = RD_TRK_W + 1;
  localparam BEAT_BYTES = M_DATA_W / 8;

  reg                   valid_reg;
  reg                   valid_next;
  reg                   in_cam_reg;
  reg                   in_cam_next;
  reg  [   LADDR_W-1:0] laddr_reg;
  reg  [     CLS_W-1:0] cls_reg;
  reg  [     WAY_W-1:0] way_reg;
  reg                   bypass_reg;
  reg                   from_buffer_reg;
  reg  [     WBB_W-1:0] buffer_idx_reg;
  reg                   fill_requested_reg;
  reg                   fill_requested_next;
  reg  [FILL_BEATS-1:0] beats_reg;
  reg  [FILL_BEATS-1:0] beats_next;
  reg  [           1:0] status_reg;
  reg  [           1:0] status_next;
  reg                   poison_reg;
  reg                   poison_next;
  reg                   granted_reg;
  reg                   granted_next;
  reg                   installed_reg;
  reg                   installed_next;
  reg  [    WAIT_W-1:0] waiters_reg;
  reg  [    WAIT_W-1:0] waiters_next;
  reg  [    LINE_W-1:0] line_reg;
  reg  [    LINE_W-1:0] line_next;
  reg  [LINE_BYTES-1:0] mask_reg;
  reg  [LINE_BYTES-1:0] mask_next;

  wire [           1:0] fill_rank;
  wire [    WAIT_W-1:0] waiters_step;
  wire                  retire;

  // EXOKAY is not expected from memory and ranks as OKAY
  assign fill_rank = fill_resp[1] ? fill_resp : RESP_OKAY;

  assign waiters_step = waiters_reg + {{(WAIT_W - 1) {1'b0}}, read_en} -
      {{(WAIT_W - 1) {1'b0}}, copy_en};

  // A read never joins an entry that has been installed, so retirement can
  // leave out read_en, which comes late from the S3 decision
  assign retire = valid_reg & (installed_reg | install_en) &
      (waiters_reg == {{(WAIT_W - 1) {1'b0}}, copy_en});

  // Control state
  always @* begin
    valid_next = valid_reg;
    in_cam_next = in_cam_reg;
    fill_requested_next = fill_requested_reg | fill_req_en;
    beats_next = beats_reg;
    status_next = status_reg;
    granted_next = granted_reg | grant_en;
    installed_next = installed_reg | install_en;
    waiters_next = waiters_step;
    poison_next = poison_reg | poison_en | (buffer_fill_en & buffer_fill_poison);

    // The buffer copy stands for both beats and is always OKAY
    if (buffer_fill_en) begin
      beats_next = {FILL_BEATS{1'b1}};
    end

    if (fill_en) begin
      beats_next[fill_beat] = 1'b1;
      if (fill_rank > status_reg) begin
        status_next = fill_rank;
      end
    end

    if (install_en) begin
      in_cam_next = 1'b0;
    end

    if (alloc_en) begin
      valid_next = 1'b1;
      in_cam_next = 1'b1;
      fill_requested_next = 1'b0;
      beats_next = {FILL_BEATS{1'b0}};
      status_next = RESP_OKAY;
      poison_next = alloc_poison;
      granted_next = 1'b0;
      installed_next = 1'b0;
      waiters_next = {{(WAIT_W - 1) {1'b0}}, read_en};
    end else if (retire) begin
      valid_next = 1'b0;
      installed_next = 1'b0;
    end
  end

  // Line buffer and merge mask
  // A merge and a fill can land on one byte in the same cycle. The merge wins
  // because the write is newer than the memory or buffer copy. A memory beat
  // and a buffer copy never arrive for one entry.
  wire [LINE_BYTES-1:0] merge_bytes;
  wire [LINE_BYTES-1:0] fill_bytes;
  wire [    LINE_W-1:0] merge_bits;
  wire [    LINE_W-1:0] fill_bits;
  wire [    LINE_W-1:0] fill_line;

  assign merge_bytes = write_en ? write_strb : {LINE_BYTES{1'b0}};
  assign fill_bytes = (buffer_fill_en ? {LINE_BYTES{1'b1}} :
      fill_en ? {{BEAT_BYTES{fill_beat}}, {BEAT_BYTES{~fill_beat}}} :
      {LINE_BYTES{1'b0}}) & ~mask_reg & ~merge_bytes;
  assign fill_line = buffer_fill_en ? buffer_fill_data : {fill_data, fill_data};

  genvar b;
  generate
    for (b = 0; b < LINE_BYTES; b = b + 1) begin : g_byte
      assign merge_bits[b*8+:8] = {8{merge_bytes[b]}};
      assign fill_bits[b*8+:8]  = {8{fill_bytes[b]}};
    end
  endgenerate

  always @* begin
    line_next = (line_reg & ~(merge_bits | fill_bits)) | (write_data & merge_bits) |
        (fill_line & fill_bits);
    mask_next = (alloc_en ? {LINE_BYTES{1'b0}} : mask_reg) | merge_bytes;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      in_cam_reg <= 1'b0;
      fill_requested_reg <= 1'b0;
      beats_reg <= {FILL_BEATS{1'b0}};
      status_reg <= RESP_OKAY;
      poison_reg <= 1'b0;
      granted_reg <= 1'b0;
      installed_reg <= 1'b0;
      waiters_reg <= {WAIT_W{1'b0}};
    end else begin
      valid_reg <= valid_next;
      in_cam_reg <= in_cam_next;
      fill_requested_reg <= fill_requested_next;
      beats_reg <= beats_next;
      status_reg <= status_next;
      poison_reg <= poison_next;
      granted_reg <= granted_next;
      installed_reg <= installed_next;
      waiters_reg <= waiters_next;
    end
  end

  // Line data and allocation fields
  always @(posedge clk) begin
    line_reg <= line_next;
    mask_reg <= mask_next;
    if (alloc_en) begin
      laddr_reg  <= alloc_laddr;
      cls_reg    <= alloc_cls;
      way_reg    <= alloc_way;
      bypass_reg <= alloc_bypass;
      from_buffer_reg <= alloc_copy;
      buffer_idx_reg <= alloc_copy_idx;
    end
  end

  assign valid = valid_reg;
  assign in_cam = in_cam_reg;
  assign laddr = laddr_reg;
  assign cls = cls_reg;
  assign way = way_reg;
  assign bypass = bypass_reg;
  assign from_buffer = from_buffer_reg;
  assign buffer_idx = buffer_idx_reg;
  assign fill_requested = fill_requested_reg;
  assign beats = beats_reg;
  assign complete = &beats_reg;
  // A poisoned line answers SLVERR unless its fill failed with DECERR
  assign status = (poison_reg && !status_reg[1]) ? RESP_SLVERR : status_reg;
  assign fill_status = status_reg;
  assign granted = granted_reg;
  assign installed = installed_reg;
  assign waiters = waiters_reg;
  assign dirty = |mask_reg;
  assign line = line_reg;
  assign free_now = retire;

endmodule
