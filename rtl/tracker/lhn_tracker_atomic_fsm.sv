// Atomic flow of one tracker entry, for a head atomic whose line is not cached.
// The memory read leaves when the entry becomes the head of its line, in parallel
// with the directory lookup and the recall it sends. GATHER waits for the answers and
// the read while the line cache takes the operand from the beats, and ends when the
// line cache fires the operation. INSTALL then asks the line cache to take the line,
// which it does once the result is in, and EXEC waits until the answer has left and
// any line the cache handed back has been written to memory.
// A lookup that replays may have let a victim write of our line pass the early read,
// so after a replay the line is read again once the first read is done. A recall lost
// to a quarantine poisons the whole line as a lost line does, and the line cache then
// answers with status poisoned.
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
    // Only the snoop and lost-line fields matter here.
    // verilator lint_off UNUSEDSIGNAL
    input trk_outcome_t result,
    // verilator lint_on UNUSEDSIGNAL
    input logic         retire,

    input logic snoop_done,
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
  logic          snoop_wait_q;
  logic          recall_q;
  logic          lost_answer;
  logic          recall_lost_q;
  logic          rd_req_q;
  logic          rd_wait_q;
  logic          rd_stale_q;
  logic          lost_q;
  logic          reread;
  logic          read_open;
  logic          installed_q;
  logic          writeback_q;
  logic          done_q;
  logic          flushed_q;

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

  // Memory read
  // A read whose lookup replayed is stale. Its data is overwritten by the second
  // read, which is issued only after the first is done so the two cannot land out
  // of order.
  assign read_open = head_start || reread;
  assign reread = state_q == ATOMIC_GATHER && rd_stale_q && !rd_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_q   <= 1'b0;
      rd_wait_q  <= 1'b0;
      rd_stale_q <= 1'b0;
    end else begin
      if (read_open || rd_grant) rd_req_q <= read_open && !rd_grant;
      if (read_open || rd_done) rd_wait_q <= read_open;
      if (read_open || replay) rd_stale_q <= replay;
    end
  end

  // Recall or invalidation answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_wait_q <= 1'b0;
    end else if (start || snoop_done) begin
      snoop_wait_q <= start && result.snoop;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      recall_q <= result.snoop && result.snoop_op == SNP_RECALL;
    end
  end

  // A lost line or a lost recall poisons the whole line, because the owner's dirty
  // copy may be gone. A memory error poisons only the beats that memory still
  // supplies a byte of, which the line buffers keep. A lost invalidation took no data.
  assign lost_answer = snoop_done && snoop_wait_q && snoop_lost && recall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q        <= 1'b0;
      recall_lost_q <= 1'b0;
    end else if (start || lost_answer) begin
      lost_q        <= !start || result.lost_line;
      recall_lost_q <= !start;
    end
  end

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

  // The head pulse asks for the read at once
  assign rd_req = rd_req_q || head_start;
  assign install_req = state_q == ATOMIC_INSTALL;
  assign line_poison = lost_q;
  assign gather = state_q == ATOMIC_GATHER;
  assign snoop_wait = snoop_wait_q;
  assign read_wait = rd_wait_q || rd_stale_q;
  assign read_last = rd_wait_q && !rd_req_q && !rd_stale_q;
  assign exec_req = state_q == ATOMIC_GATHER && !snoop_wait_q && !rd_wait_q && !rd_stale_q;
  // only in the head flow, because the line cache answers queued atomics as well
  assign recall_lost = recall_lost_q && state_q != ATOMIC_IDLE;
  assign finished = state_q == ATOMIC_EXEC && installed_q && done_q && (!writeback_q || flushed_q);

endmodule
