// Atomic flow of one tracker entry, for a head atomic whose line is not cached.
// GATHER waits for the recall or invalidation answers and the memory read, whose beats
// merge in the line buffer. The entry then asks the line cache to install the line
// and run the operation, and EXEC waits until the answer has left the line cache and
// any line the cache handed back to us has been written to memory.
module lhn_tracker_atomic_fsm
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         start,
    // Only the snoop, memory read and lost-line fields matter here.
    // verilator lint_off UNUSEDSIGNAL
    input trk_outcome_t result,
    // verilator lint_on UNUSEDSIGNAL
    input logic         retire,

    input logic snoop_done,
    input logic rd_grant,
    input logic rd_done,
    input logic rd_error,
    input logic install_grant,
    input logic installed,
    input logic installed_writeback,
    input logic alc_done,
    input logic flushed,

    output logic rd_req,
    output logic install_req,
    output logic install_poison,
    output logic finished
);

  typedef enum logic [1:0] {
    ATOMIC_IDLE    = 2'd0,
    ATOMIC_GATHER  = 2'd1,
    ATOMIC_INSTALL = 2'd2,
    ATOMIC_EXEC    = 2'd3
  } atomic_state_e;

  atomic_state_e state_q;
  logic          snoop_wait_q;
  logic          rd_req_q;
  logic          rd_wait_q;
  logic          poison_q;
  logic          installed_q;
  logic          writeback_q;
  logic          done_q;
  logic          flushed_q;
  logic          gather_done;

  assign gather_done = state_q == ATOMIC_GATHER && !snoop_wait_q && !rd_req_q && !rd_wait_q;

  // State
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ATOMIC_IDLE;
    end else if (start || gather_done || install_grant || retire) begin
      case (1'b1)
        retire:      state_q <= ATOMIC_IDLE;
        start:       state_q <= ATOMIC_GATHER;
        gather_done: state_q <= ATOMIC_INSTALL;
        default:     state_q <= ATOMIC_EXEC;
      endcase
    end
  end

  // Recall or invalidation answers and the memory read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_wait_q <= 1'b0;
      rd_req_q     <= 1'b0;
      rd_wait_q    <= 1'b0;
    end else begin
      if (start || snoop_done) snoop_wait_q <= start && result.snoop;
      if (start || rd_grant) rd_req_q <= start && result.mem_read;
      if (start || rd_done) rd_wait_q <= start && result.mem_read;
    end
  end

  // A memory error or a lost line poisons the whole line
  always_ff @(posedge clk) begin
    if (start) begin
      poison_q <= result.lost_line;
    end else if (rd_done && rd_error) begin
      poison_q <= 1'b1;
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

  assign rd_req = rd_req_q;
  assign install_req = state_q == ATOMIC_INSTALL;
  assign install_poison = poison_q;
  assign finished = state_q == ATOMIC_EXEC && installed_q && done_q && (!writeback_q || flushed_q);

endmodule
