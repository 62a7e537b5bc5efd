// Atomic flow of one tracker entry, for a head atomic whose line is not cached.
// The memory read leaves when the entry becomes the head of its line, in parallel
// with the directory lookup and the recall it sends. GATHER waits for the answers and
// the read while the line cache takes the operand from the beats, and ends when the
// line cache fires the operation. INSTALL then asks the line cache to take the line,
// which it does once the result is in, and EXEC waits until the answer has left and
// any line the cache handed back has been written to memory.
// A lost recall, or a lost snoop that brought data, poisons the whole line as a lost
// line does, and the line cache then answers with status poisoned.
module lhn_tracker_atomic_fsm
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         head_start,
    input logic         replay,
    input logic         start,
    input trk_outcome_t result,
    input logic         retire,

    input logic snoop_done,
    input logic snoop_got_data,
    input logic snoop_lost,
    input logic rd_grant,
    input logic rd_done,
    input logic exec_fired,
    input logic install_grant,
    input logic installed,
    input logic installed_writeback,
    input logic alc_done,
    input logic flushed,

    output logic rd_req,
    output logic install_req,
    output logic line_poison,
    output logic gather,
    output logic snoop_wait,
    output logic read_wait,
    output logic read_last,
    output logic exec_req,
    output logic recall_lost,
    output logic finished
);

  typedef enum logic [1:0] {
    ATOMIC_IDLE    = 2'd0,
    ATOMIC_GATHER  = 2'd1,
    ATOMIC_INSTALL = 2'd2,
    ATOMIC_EXEC    = 2'd3
  } atomic_state_e;

  atomic_state_e state_q;
  atomic_state_e state_next;
  logic          read_queued;
  logic          rd_wait;
  logic          rd_stale;
  logic          lost;
  logic          gather_recall_lost;
  logic          installed_q;
  logic          writeback_q;
  logic          done_q;
  logic          flushed_q;

  // The line buffers keep the poison of a memory error, so its flag is not needed here.
  // verilator lint_off UNUSEDSIGNAL
  logic          read_error;
  logic          lost_answer;
  // verilator lint_on UNUSEDSIGNAL

  // State
  always_comb begin
    state_next = state_q;
    case (state_q)
      ATOMIC_GATHER:  if (exec_fired) state_next = ATOMIC_INSTALL;
      ATOMIC_INSTALL: if (install_grant) state_next = ATOMIC_EXEC;
      default:        ;
    endcase
    if (start) begin
      state_next = ATOMIC_GATHER;
    end
    if (retire) begin
      state_next = ATOMIC_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ATOMIC_IDLE;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  // Memory read and answers
  lhn_tracker_gather u_gather (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_start    (head_start),
      .replay        (replay),
      .start         (start),
      .result        (result),
      .gathering     (state_q == ATOMIC_GATHER),
      .snoop_done    (snoop_done),
      .snoop_got_data(snoop_got_data),
      .snoop_lost    (snoop_lost),
      .rd_grant      (rd_grant),
      .rd_done       (rd_done),
      .rd_error      (1'b0),
      .rd_req        (rd_req),
      .read_queued   (read_queued),
      .read_wait     (rd_wait),
      .read_stale    (rd_stale),
      .read_error    (read_error),
      .snoop_wait    (snoop_wait),
      .lost          (lost),
      .lost_answer   (lost_answer),
      .recall_lost   (gather_recall_lost)
  );

  // Line cache progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      installed_q <= 1'b0;
      writeback_q <= 1'b0;
      done_q      <= 1'b0;
      flushed_q   <= 1'b0;
    end else if (start || installed || alc_done || flushed) begin
      installed_q <= !start && (installed_q || installed);
      writeback_q <= !start && (writeback_q || (installed && installed_writeback));
      done_q      <= !start && (done_q || alc_done);
      flushed_q   <= !start && (flushed_q || flushed);
    end
  end

  assign install_req = state_q == ATOMIC_INSTALL;
  assign line_poison = lost;
  assign gather = state_q == ATOMIC_GATHER;
  assign read_wait = rd_wait || rd_stale;
  assign read_last = rd_wait && !read_queued && !rd_stale;
  assign exec_req = state_q == ATOMIC_GATHER && !snoop_wait && !rd_wait && !rd_stale;
  // only in the head flow, because the line cache answers queued atomics as well
  assign recall_lost = gather_recall_lost && state_q != ATOMIC_IDLE;
  assign finished = state_q == ATOMIC_EXEC && installed_q && done_q && (!writeback_q || flushed_q);

endmodule
