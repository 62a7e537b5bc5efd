// Write-class flow of one tracker entry (WriteBackFull, WriteBackPartial, Evict, WriteNoSnp).
// The first response goes out at once: CompDBID for an owner writeback, DBID
// for WriteNoSnp, or a plain Comp for an Evict and a stale writeback. DATA then
// waits for the write beats and the snoop summary, after which the line is
// written to memory and WriteNoSnp gets its Comp. CLOSE waits for both. Write data
// that is given up (its agent quarantined, or overdue) and a lost snoop spoil the
// line: it is written whole and poisoned, and the Comp carries the error. An Evict
// or stale writeback that meets a lost line writes it whole and poisoned as well,
// after its Comp, which keeps a good status. A WriteNoSnp that meets a lost line has
// its gaps poisoned: the line is written whole, with poison on every beat it does not fill.
module lhn_tracker_write_fsm
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    start,
    input req_op_e op,
    input logic    result_stale,
    input logic    result_snoop,
    input logic    result_lost,
    input logic    retire,

    input logic snoop_done,
    input logic snoop_got_data,
    input logic snoop_lost,
    input logic data_done,
    input logic data_abort,
    input logic rsp_grant,
    input logic wr_grant,
    input logic wr_taken,

    output logic          rsp_req,
    output trk_response_t response,
    output logic          wr_req,
    output logic          data_wait,
    output logic          spoil,
    output logic          poison_gaps,
    output logic          finished
);

  typedef enum logic [1:0] {
    WRITE_IDLE  = 2'd0,
    WRITE_DATA  = 2'd1,
    WRITE_CLOSE = 2'd2
  } write_state_e;

  write_state_e state_q;
  logic         takes_data;
  logic         no_snoop_write_q;
  logic         takes_data_q;
  logic         got_data_q;
  logic         aborted_q;
  logic         lost_q;
  logic         lost_line;
  logic         lost_line_q;
  logic         spoil_now;
  rsp_op_e      rsp_op_q;
  rsp_op_e      first_op;

  logic         snoop_wait_q;
  logic         snoop_answer;
  logic         rsp_req_q;
  logic         data_wait_q;
  logic         wr_req_q;
  logic         wr_wait_q;

  logic         data_ready;
  logic         rsp_start;
  logic         wr_start;
  logic         dbid_out;
  logic         comp_late;
  logic         comp_late_q;

  assign takes_data = op == REQ_WRITE_NOSNP ||
      (op inside {REQ_WRITEBACK_FULL, REQ_WRITEBACK_PARTIAL} && !result_stale);
  assign first_op = op == REQ_WRITE_NOSNP ? RSP_DBID : takes_data ? RSP_COMP_DBID : RSP_COMP;

  assign snoop_answer = snoop_done && snoop_wait_q;
  assign dbid_out = rsp_grant && rsp_req_q && rsp_op_q inside {RSP_DBID, RSP_COMP_DBID};

  // Data is ready once the first response has left and neither the write beats
  // nor a snoop answer are outstanding.
  assign data_ready = state_q == WRITE_DATA && !rsp_req_q && !data_wait_q && !snoop_wait_q;
  assign lost_line = start && result_lost && !takes_data;
  assign wr_start = data_ready && (takes_data_q || got_data_q || lost_q || lost_line_q);
  assign spoil_now = (data_abort && data_wait_q) || (snoop_answer && snoop_lost) || lost_line;
  // A stale writeback that recalls in a broadcast set sends its Comp only after
  // the recall is answered, because the requester's dirty copy is taken by it.
  assign comp_late = !takes_data && op != REQ_EVICT && result_snoop;
  assign rsp_start = (start && !comp_late) || (data_ready && (no_snoop_write_q || comp_late_q));

  // State
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WRITE_IDLE;
    end else if (start || data_ready || retire) begin
      state_q <= retire ? WRITE_IDLE : start ? WRITE_DATA : WRITE_CLOSE;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      no_snoop_write_q <= op == REQ_WRITE_NOSNP;
      takes_data_q     <= takes_data;
      comp_late_q      <= comp_late;
    end
  end

  // Snoop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_wait_q <= 1'b0;
      got_data_q   <= 1'b0;
    end else begin
      if (start || snoop_answer) snoop_wait_q <= start && result_snoop;
      if (start || snoop_answer) got_data_q <= !start && snoop_got_data;
    end
  end

  // Spoiled line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q   <= 1'b0;
      lost_q      <= 1'b0;
      lost_line_q <= 1'b0;
    end else begin
      if (start || (data_abort && data_wait_q)) aborted_q <= !start;
      if (start || snoop_answer) lost_q <= !start && snoop_lost;
      if (start) lost_line_q <= result_lost;
    end
  end

  // Responses: the first one at start, Comp for WriteNoSnp after the data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_req_q <= 1'b0;
      rsp_op_q  <= RSP_COMP;
    end else begin
      if (rsp_start || rsp_grant) rsp_req_q <= rsp_start;
      if (rsp_start) rsp_op_q <= start ? first_op : RSP_COMP;
    end
  end

  // Write beats are accepted only after the data-buffer ID has left.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_wait_q <= 1'b0;
    end else if (start || dbid_out || data_done || data_abort) begin
      data_wait_q <= dbid_out;
    end
  end

  // Memory write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_q  <= 1'b0;
      wr_wait_q <= 1'b0;
    end else begin
      if (wr_start || wr_grant) wr_req_q <= wr_start;
      if (wr_start || wr_taken) wr_wait_q <= wr_start;
    end
  end

  assign rsp_req = rsp_req_q;
  assign response = '{
          op: rsp_op_q,
          status: aborted_q ? STATUS_ERROR : lost_q ? STATUS_POISON : STATUS_OK,
          grant: GRANT_I
      };
  assign spoil = spoil_now;
  // held until retire, because the line buffer reads the line for memory after wr_start
  assign poison_gaps = lost_line_q && takes_data_q && state_q != WRITE_IDLE;
  assign wr_req = wr_req_q;
  assign data_wait = data_wait_q;
  assign finished = state_q == WRITE_CLOSE && !(rsp_req_q || wr_req_q || wr_wait_q);

endmodule
