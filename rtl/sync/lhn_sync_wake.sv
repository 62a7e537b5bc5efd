// Wake queue of the sync unit. Ready answers stay in their table entries, and the
// output register offers one at a time to egress, always the oldest parked among
// those ready. The entry frees when egress takes its answer.

module lhn_sync_wake
  import lhn_pkg::*;
  import lhn_sync_pkg::*;
#(
    parameter  int WAITERS = SYNC_WAITERS,
    localparam int ENTRY_W = $clog2(WAITERS)
) (
    input logic clk,
    input logic rst_n,

    input logic        [WAITERS-1:0] entry_ready,
    input sync_entry_t               entry_fields[WAITERS],
    input logic        [WAITERS-1:0] entry_older [WAITERS],

    output logic sync_egr_rsp_valid,
    input  logic egr_sync_rsp_ready,
    output rsp_t sync_egr_rsp,

    // answer taken, toward the table and the counters
    output logic                      pop_valid,
    output logic        [ENTRY_W-1:0] pop_entry,
    output wake_cause_e               pop_cause
);

  logic                      out_valid_q;
  logic        [ENTRY_W-1:0] out_entry_q;
  wake_cause_e               out_cause_q;
  rsp_t                      out_rsp_q;

  // Oldest ready answer that is not already offered
  logic        [WAITERS-1:0] offered;
  logic        [WAITERS-1:0] available;
  logic        [WAITERS-1:0] oldest;
  logic        [ENTRY_W-1:0] oldest_entry;
  sync_entry_t               oldest_fields;
  logic                      load;

  assign offered   = out_valid_q ? WAITERS'(1) << out_entry_q : '0;
  assign available = entry_ready & ~offered;

  always_comb begin
    oldest_entry  = '0;
    oldest_fields = '0;
    for (int entry = 0; entry < WAITERS; entry++) begin
      oldest[entry] = available[entry] && (entry_older[entry] & available) == '0;
      oldest_entry |= oldest[entry] ? ENTRY_W'(entry) : '0;
      oldest_fields |= oldest[entry] ? entry_fields[entry] : '0;
    end
  end

  assign pop_valid = out_valid_q && egr_sync_rsp_ready;
  assign pop_entry = out_entry_q;
  assign pop_cause = out_cause_q;
  assign load      = (!out_valid_q || egr_sync_rsp_ready) && available != '0;

  // Answer
  rsp_t oldest_rsp;

  always_comb begin
    oldest_rsp = '{
        op: RSP_AMO_RESULT,
        dest: oldest_fields.src,
        txn: oldest_fields.txn,
        home_id: '0,
        status: STATUS_OK,
        credit_class: CLASS_READ,
        grant: GRANT_I,
        result: '0
    };
    case (oldest_fields.cause)
      WAKE_DONE: begin
        oldest_rsp.result[DONE_BIT] = 1'b1;
        oldest_rsp.result[PARK_WORD_W-1:0] = oldest_fields.word;
      end
      WAKE_POISON: oldest_rsp.status = STATUS_POISON;
      default: oldest_rsp.status = STATUS_ERROR;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (load || pop_valid) begin
      out_valid_q <= load;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_entry_q <= oldest_entry;
      out_cause_q <= oldest_fields.cause;
      out_rsp_q   <= oldest_rsp;
    end
  end

  assign sync_egr_rsp_valid = out_valid_q;
  assign sync_egr_rsp       = out_rsp_q;

  // Only the answer's own fields are read here
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{oldest_fields.addr, oldest_fields.lock, oldest_fields.holder};
  // verilator lint_on UNUSEDSIGNAL

endmodule
