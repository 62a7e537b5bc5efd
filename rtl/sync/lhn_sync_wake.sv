// Wake queue of the sync unit. Ready answers stay in their table entries, and the
// output offers one at a time to egress, always the oldest parked among those ready.
// Answers made ready in this cycle are candidates too. The removals come from flops,
// and the one answer of the execute stage that can be the oldest is its word's head.
// Both candidates are registered as one-hot entries whenever the output may change,
// and the execute stage's late outcome only sets the flop that picks between them.
// The answer is read from the picked entry after the flops, once its cause is written.
// The entry frees when egress takes its answer.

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

    // removals made in this cycle
    input logic [WAITERS-1:0] removed,

    // head of the executing word, and whether the execute stage answers it
    input logic [WAITERS-1:0] head,
    input logic               head_wake,

    output logic sync_egr_rsp_valid,
    input  logic egr_sync_rsp_ready,
    output rsp_t sync_egr_rsp,

    // answer taken, toward the table and the counters
    output logic                      pop_valid,
    output logic        [WAITERS-1:0] pop_onehot,
    output logic        [ENTRY_W-1:0] pop_entry,
    output wake_cause_e               pop_cause
);

  logic               out_valid_q;
  logic               pick_head_q;
  logic [WAITERS-1:0] head_q;
  logic [WAITERS-1:0] oldest_q;
  logic [WAITERS-1:0] offered;

  // Oldest answer that is ready or removed now and not already offered
  logic [WAITERS-1:0] available;
  logic [WAITERS-1:0] none_older;
  logic [WAITERS-1:0] oldest;

  assign available = (entry_ready & ~(out_valid_q ? offered : '0)) | removed;

  always_comb begin
    for (int entry = 0; entry < WAITERS; entry++) begin
      none_older[entry] = (entry_older[entry] & available) == '0;
      oldest[entry] = available[entry] && none_older[entry];
    end
  end

  // The head waits, so it is never available, and it goes first when nothing
  // available is older
  logic head_first;
  logic take;

  assign head_first = (head & none_older) != '0;
  assign take = !out_valid_q || egr_sync_rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (take) begin
      out_valid_q <= available != '0 || head_wake;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      pick_head_q <= head_wake && head_first;
      head_q      <= head;
      oldest_q    <= oldest;
    end
  end

  assign offered = pick_head_q ? head_q : oldest_q;

  // Answer of the offered entry
  sync_entry_t               out_fields;
  logic        [ENTRY_W-1:0] out_entry;

  always_comb begin
    out_fields = '0;
    out_entry  = '0;
    for (int entry = 0; entry < WAITERS; entry++) begin
      out_fields |= offered[entry] ? entry_fields[entry] : '0;
      out_entry |= offered[entry] ? ENTRY_W'(entry) : '0;
    end
  end

  always_comb begin
    sync_egr_rsp = '{
        op: RSP_AMO_RESULT,
        dest: out_fields.src,
        txn: out_fields.txn,
        home_id: '0,
        status: STATUS_OK,
        credit_class: CLASS_READ,
        grant: GRANT_I,
        result: '0
    };
    case (out_fields.cause)
      WAKE_DONE: begin
        sync_egr_rsp.result[DONE_BIT] = 1'b1;
        sync_egr_rsp.result[PARK_WORD_W-1:0] = out_fields.word;
      end
      WAKE_POISON: sync_egr_rsp.status = STATUS_POISON;
      default: sync_egr_rsp.status = STATUS_ERROR;
    endcase
  end

  assign sync_egr_rsp_valid = out_valid_q;
  assign pop_valid = out_valid_q && egr_sync_rsp_ready;
  assign pop_onehot = pop_valid ? offered : '0;
  assign pop_entry = out_entry;
  assign pop_cause = out_fields.cause;

  // Only the answer's own fields are read here
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{out_fields.addr, out_fields.lock, out_fields.holder};
  // verilator lint_on UNUSEDSIGNAL

endmodule
