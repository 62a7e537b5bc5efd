// Waiter table of the sync unit. Each entry is free, waiting on its word or ready to
// be answered. Two matrices keep the park order: entry_older over the whole table for
// the wake queue, and entry_ahead over the entries of the entry's own word. A parking
// entry is younger than every entry taken at that time, and an entry's column is
// cleared when it frees.

module lhn_sync_table
  import lhn_pkg::*;
  import lhn_sync_pkg::*;
#(
    parameter  int WAITERS = SYNC_WAITERS,
    localparam int ENTRY_W = $clog2(WAITERS)
) (
    input logic clk,
    input logic rst_n,

    // park
    input logic                      park_valid,
    input logic        [ENTRY_W-1:0] park_entry,
    input sync_entry_t               park_fields,
    input logic        [WAITERS-1:0] park_same_word,

    // answers made ready, one cause per entry
    input logic [WAITERS-1:0] ready_done,
    input logic [WAITERS-1:0] ready_cancel,
    input logic [WAITERS-1:0] ready_quarantine,
    input logic [WAITERS-1:0] ready_poison,

    // handover: the lock's new holder for the waiters left on the word
    input logic   [WAITERS-1:0] holder_write,
    input agent_t               holder_agent,

    // answer taken by egress
    input logic [WAITERS-1:0] pop_onehot,

    output logic        [WAITERS-1:0] entry_waiting,
    output logic        [WAITERS-1:0] entry_ready,
    output sync_entry_t               entry_fields [WAITERS],
    output logic        [WAITERS-1:0] entry_older  [WAITERS],
    output logic        [WAITERS-1:0] entry_ahead  [WAITERS]
);

  logic [WAITERS-1:0] waiting_q;
  logic [WAITERS-1:0] ready_q;
  logic [WAITERS-1:0] taken;
  logic [WAITERS-1:0] park_onehot;
  logic [WAITERS-1:0] ready_any;

  assign taken       = waiting_q | ready_q;
  assign park_onehot = park_valid ? WAITERS'(1) << park_entry : '0;
  assign ready_any   = ready_done | ready_cancel | ready_quarantine | ready_poison;

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      ready_q   <= '0;
    end else begin
      waiting_q <= (waiting_q & ~ready_any) | park_onehot;
      ready_q   <= (ready_q & ~pop_onehot) | ready_any;
    end
  end

  // Fields
  for (genvar entry = 0; entry < WAITERS; entry++) begin : gen_entry
    logic        ready_here;
    wake_cause_e cause_here;

    assign ready_here = ready_any[entry];

    always_comb begin
      cause_here = WAKE_DONE;
      if (ready_cancel[entry]) begin
        cause_here = WAKE_CANCEL;
      end else if (ready_quarantine[entry]) begin
        cause_here = WAKE_QUARANTINE;
      end else if (ready_poison[entry]) begin
        cause_here = WAKE_POISON;
      end
    end

    always_ff @(posedge clk) begin
      if (park_onehot[entry]) begin
        entry_fields[entry] <= park_fields;
      end else begin
        if (holder_write[entry]) begin
          entry_fields[entry].holder <= holder_agent;
        end
        if (ready_here) begin
          entry_fields[entry].cause <= cause_here;
        end
      end
    end

    // The parking entry's row is written whole. A free entry's column is already
    // clear, because it was cleared when the entry freed, so a park writes no column.
    // This keeps the late park strobe off every row but its own.
    for (genvar other = 0; other < WAITERS; other++) begin : gen_order
      always_ff @(posedge clk) begin
        if (park_onehot[entry]) begin
          entry_older[entry][other] <= taken[other] && !pop_onehot[other];
          entry_ahead[entry][other] <= waiting_q[other] && park_same_word[other];
        end else if (pop_onehot[other]) begin
          entry_older[entry][other] <= 1'b0;
          entry_ahead[entry][other] <= 1'b0;
        end
      end
    end
  end

  assign entry_waiting = waiting_q;
  assign entry_ready   = ready_q;

endmodule
