// Wake queue of the sync unit. Ready answers stay in their table entries, and the
// output offers one at a time to egress, always the oldest parked among those ready.
// Answers made ready in this cycle are candidates too. The removals come from flops,
// and the one answer of the execute stage that can be the oldest is its word's head.
// Both candidates are registered whenever the output may change, and the execute
// stage's late decision only sets the flops that pick between them. The entry frees
// when egress takes its answer.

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

    // removals made in this cycle, one cause each
    input logic [WAITERS-1:0] removed_cancel,
    input logic [WAITERS-1:0] removed_quarantine,
    input logic [WAITERS-1:0] removed_poison,

    // head of the executing word, and whether the execute stage answers it
    input logic        [WAITERS-1:0] head,
    input sync_entry_t               head_fields,
    input logic                      head_wake,
    input wake_cause_e               head_cause,

    output logic sync_egr_rsp_valid,
    input  logic egr_sync_rsp_ready,
    output rsp_t sync_egr_rsp,

    // answer taken, toward the table and the counters
    output logic                      pop_valid,
    output logic        [ENTRY_W-1:0] pop_entry,
    output wake_cause_e               pop_cause
);

  logic                      out_valid_q;
  logic                      pick_head_q;
  wake_cause_e               head_cause_q;
  logic        [ENTRY_W-1:0] head_entry_q;
  sync_entry_t               head_fields_q;
  logic        [ENTRY_W-1:0] oldest_entry_q;
  sync_entry_t               oldest_fields_q;
  wake_cause_e               oldest_cause_q;
  logic        [ENTRY_W-1:0] out_entry;
  wake_cause_e               out_cause;

  // Oldest answer that is ready or removed now and not already offered
  logic        [WAITERS-1:0] offered;
  logic        [WAITERS-1:0] removed;
  logic        [WAITERS-1:0] available;
  logic        [WAITERS-1:0] none_older;
  logic        [WAITERS-1:0] oldest;
  logic        [ENTRY_W-1:0] oldest_entry;
  sync_entry_t               oldest_fields;
  wake_cause_e               oldest_cause;
  wake_cause_e               cause_now     [WAITERS];

  assign offered   = out_valid_q ? WAITERS'(1) << out_entry : '0;
  assign removed   = removed_cancel | removed_quarantine | removed_poison;
  assign available = (entry_ready & ~offered) | removed;

  always_comb begin
    for (int entry = 0; entry < WAITERS; entry++) begin
      none_older[entry] = (entry_older[entry] & available) == '0;
      oldest[entry] = available[entry] && none_older[entry];
      if (entry_ready[entry]) begin
        cause_now[entry] = entry_fields[entry].cause;
      end else if (removed_cancel[entry]) begin
        cause_now[entry] = WAKE_CANCEL;
      end else if (removed_quarantine[entry]) begin
        cause_now[entry] = WAKE_QUARANTINE;
      end else begin
        cause_now[entry] = WAKE_POISON;
      end
    end
  end

  always_comb begin
    oldest_entry  = '0;
    oldest_fields = '0;
    oldest_cause  = WAKE_DONE;
    for (int entry = 0; entry < WAITERS; entry++) begin
      oldest_entry |= oldest[entry] ? ENTRY_W'(entry) : '0;
      oldest_fields |= oldest[entry] ? entry_fields[entry] : '0;
      oldest_cause = wake_cause_e'(oldest_cause | (oldest[entry] ? cause_now[entry] : WAKE_DONE));
    end
  end

  // Head of the executing word. It waits, so it is never available, and it goes first
  // when nothing available is older.
  logic [ENTRY_W-1:0] head_entry;
  logic               head_first;
  logic               take;

  always_comb begin
    head_entry = '0;
    for (int entry = 0; entry < WAITERS; entry++) begin
      head_entry |= head[entry] ? ENTRY_W'(entry) : '0;
    end
  end

  assign head_first = (head & none_older) != '0;
  assign take = !out_valid_q || egr_sync_rsp_ready;

  // Output registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (take) begin
      out_valid_q <= available != '0 || head_wake;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      pick_head_q     <= head_wake && head_first;
      head_cause_q    <= head_cause;
      head_entry_q    <= head_entry;
      head_fields_q   <= head_fields;
      oldest_entry_q  <= oldest_entry;
      oldest_fields_q <= oldest_fields;
      oldest_cause_q  <= oldest_cause;
    end
  end

  assign out_entry = pick_head_q ? head_entry_q : oldest_entry_q;
  assign out_cause = pick_head_q ? head_cause_q : oldest_cause_q;

  assign pop_valid = out_valid_q && egr_sync_rsp_ready;
  assign pop_entry = out_entry;
  assign pop_cause = out_cause;

  // Answer
  sync_entry_t out_fields;
  rsp_t        out_rsp;

  assign out_fields = pick_head_q ? head_fields_q : oldest_fields_q;

  always_comb begin
    out_rsp = '{
        op: RSP_AMO_RESULT,
        dest: out_fields.src,
        txn: out_fields.txn,
        home_id: '0,
        status: STATUS_OK,
        credit_class: CLASS_READ,
        grant: GRANT_I,
        result: '0
    };
    case (out_cause)
      WAKE_DONE: begin
        out_rsp.result[DONE_BIT] = 1'b1;
        out_rsp.result[PARK_WORD_W-1:0] = out_fields.word;
      end
      WAKE_POISON: out_rsp.status = STATUS_POISON;
      default: out_rsp.status = STATUS_ERROR;
    endcase
  end

  assign sync_egr_rsp_valid = out_valid_q;
  assign sync_egr_rsp       = out_rsp;

  // Only the answer's own fields are read here
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{out_fields.addr, out_fields.lock, out_fields.holder, out_fields.cause};
  // verilator lint_on UNUSEDSIGNAL

endmodule
