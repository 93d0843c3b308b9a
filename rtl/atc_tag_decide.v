// Outcome of the operation in S3, from its corrected lookup results. A
// request that cannot complete parks in the replay queue with its reason, or
// goes back to its class queue when it finds no replay entry it may use. A
// park on a class limit also reports every resource the request needs, so
// that the queue can hold both for it.

module atc_tag_decide (
    input wire [2:0] op,
    input wire       full,
    input wire       replay,

    // Corrected lookup results
    input wire line_wait,
    input wire hit,
    input wire mshr_hit,
    input wire mshr_bypass,
    input wire wbb_hit,
    input wire wbb_full,
    input wire victim_found,
    input wire victim_dirty,

    // Resources of the class
    input wire mshr_ok,
    input wire mshr_block,
    input wire wbb_ok,
    input wire wbb_block,

    // Maintenance
    input wire maint_pending,
    input wire maint_write_back,
    input wire maint_wbb_ok,

    // Replay queue room
    input wire rpq_free_valid,
    input wire rpq_limit_room,
    input wire rpq_cls_room,

    output reg [2:0] kind,
    output reg       copy,
    output reg       park,
    output reg [2:0] park_reason,
    output reg       park_mshr,
    output reg       park_wbb
);

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "atc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg mshr_stall;
  reg wbb_stall;
  reg wbb_wait;
  reg limit_reason;

  always @* begin
    mshr_stall = !mshr_ok || mshr_block;
    wbb_stall = !wbb_ok || wbb_block;
    wbb_wait = wbb_hit && !wbb_full;

    kind = KIND_OTHER;
    copy = 1'b0;
    park_reason = PARK_MSHR;
    case (op)
      OP_READ: begin
        if (line_wait) begin
          kind = KIND_RETURN;
          park_reason = PARK_LINE;
        end else if (hit) begin
          kind = KIND_HIT;
        end else if (mshr_hit) begin
          kind = KIND_MERGE;
        end else if (wbb_wait) begin
          kind = KIND_RETURN;
          park_reason = PARK_WBB_PARTIAL;
        end else if (mshr_stall) begin
          kind = KIND_RETURN;
          park_reason = PARK_MSHR;
        end else if (!victim_found) begin
          kind = KIND_BYPASS;
          copy = wbb_hit;
        end else if (victim_dirty && wbb_stall) begin
          kind = KIND_RETURN;
          park_reason = PARK_WBB_CAP;
        end else begin
          kind = KIND_ALLOC;
          copy = wbb_hit;
        end
      end
      OP_WRITE: begin
        if (line_wait) begin
          kind = KIND_RETURN;
          park_reason = PARK_LINE;
        end else if (hit) begin
          kind = KIND_HIT;
        end else if (mshr_hit && mshr_bypass) begin
          kind = KIND_RETURN;
          park_reason = PARK_BYPASS_WRITE;
        end else if (mshr_hit) begin
          kind = KIND_MERGE;
        end else if (wbb_wait) begin
          kind = KIND_RETURN;
          park_reason = PARK_WBB_PARTIAL;
        end else if (!victim_found) begin
          kind = wbb_stall ? KIND_RETURN : KIND_BYPASS;
          park_reason = PARK_WBB_CAP;
        end else if (full) begin
          kind = (victim_dirty && wbb_stall) ? KIND_RETURN : KIND_FULL_WRITE;
          park_reason = PARK_WBB_CAP;
        end else if (mshr_stall) begin
          kind = KIND_RETURN;
          park_reason = PARK_MSHR;
        end else if (victim_dirty && wbb_stall) begin
          kind = KIND_RETURN;
          park_reason = PARK_WBB_CAP;
        end else begin
          kind = KIND_ALLOC;
          copy = wbb_hit;
        end
      end
      OP_INSTALL: begin
        kind = KIND_INSTALL;
      end
      OP_MAINT: begin
        if (maint_pending || (maint_write_back && !maint_wbb_ok)) begin
          kind = KIND_RETURN;
        end else begin
          kind = KIND_OTHER;
        end
      end
      default: begin
        kind = KIND_OTHER;
      end
    endcase

    // A replay always keeps its entry. A new request needs a free entry and
    // room in its class share, and room in the limit part for a limit of its
    // class.
    limit_reason = (park_reason == PARK_MSHR) || (park_reason == PARK_WBB_CAP);
    park = ((op == OP_READ) || (op == OP_WRITE)) && (kind == KIND_RETURN) &&
        (replay || (rpq_free_valid && rpq_cls_room && (!limit_reason || rpq_limit_room)));

    // Resources a limit park waits for. A read takes an MSHR, allocated or
    // bypassed. A write takes one only as a partial write with a way, and a
    // buffer entry when it bypasses. A dirty victim takes a buffer entry.
    park_mshr = park && limit_reason && ((op == OP_READ) || (victim_found && !full));
    park_wbb = park && limit_reason && (victim_dirty || ((op == OP_WRITE) && !victim_found));
  end

endmodule
