// Retirement bound of one tracker entry. An allocation is checked when every port
// the entry waited on answered within its limit, and it must then retire within
// RETIRE_BOUND cycles. Once a line block is held the CompAck is no longer owed, and a
// quarantine of the requester ends the wait like the CompAck. Atomics, replayed lookups,
// line cache flushes and watchdog aborts leave the allocation unchecked.

module lhn_tracker_retire_chk
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int HEAD_WAIT    = 64,
    parameter int GRANT_WAIT   = 32,
    parameter int LOOKUP_WAIT  = 16,
    parameter int SNOOP_WAIT   = 64,
    parameter int MEMORY_WAIT  = 128,
    parameter int CREDIT_WAIT  = 32,
    parameter int ANSWER_WAIT  = 64,
    parameter int RETIRE_BOUND = 8 + HEAD_WAIT + 5 * GRANT_WAIT + LOOKUP_WAIT + SNOOP_WAIT +
        MEMORY_WAIT + CREDIT_WAIT + ANSWER_WAIT
) (
    input logic         clk,
    input logic         rst_n,
    input logic         alloc,
    input trk_request_t alloc_request,
    input logic         head,
    input logic         lookup_req,
    input logic         lookup_grant,
    input logic         result_valid,
    input trk_outcome_t result,
    input logic         snoop_done,
    input logic         rd_req,
    input logic         rd_grant,
    input logic         rd_done,
    input logic         wr_req,
    input logic         wr_grant,
    input logic         wr_taken,
    input logic         send_req,
    input logic         send_grant,
    input logic         send_done,
    input logic         rsp_req,
    input logic         rsp_grant,
    input logic         rsp_taken,
    input logic         ack_wait,
    input logic         ack_alone,
    input logic         block_held,
    input logic         compack,
    input logic         quarantined,
    input logic         ack_release,
    input logic         data_wait,
    input logic         data_done,
    input logic         data_abort,
    input logic         ack_abort,
    input logic         queued,
    input logic         alc_flush,
    input logic         retire_ready,
    input logic         retire_grant
);

  // verilator lint_off SYNCASYNCNET
  localparam int AGE_W = $clog2(RETIRE_BOUND + 2);
  localparam int WAITS = 14;
  localparam int WAIT_W = 8;

  logic             active_q;
  logic             headed_q;
  logic [AGE_W-1:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      headed_q <= 1'b0;
      age_q    <= '0;
    end else begin
      active_q <= (active_q && !retire_grant) || alloc;
      headed_q <= (headed_q || head) && !retire_grant;
      if (alloc || (active_q && age_q <= AGE_W'(RETIRE_BOUND))) begin
        age_q <= alloc ? '0 : age_q + AGE_W'(1);
      end
    end
  end

  // Events owed to the entry
  logic lookup_owed_q;
  logic snoop_owed_q;
  logic read_owed_q;
  logic write_owed_q;
  logic send_owed_q;
  logic rsp_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_owed_q <= 1'b0;
      snoop_owed_q  <= 1'b0;
      read_owed_q   <= 1'b0;
      write_owed_q  <= 1'b0;
      send_owed_q   <= 1'b0;
      rsp_owed_q    <= 1'b0;
    end else begin
      lookup_owed_q <= (lookup_owed_q && !result_valid) || lookup_grant;
      snoop_owed_q  <= (snoop_owed_q && !snoop_done) || (result_valid && result.snoop);
      read_owed_q   <= (read_owed_q && !rd_done) || rd_grant;
      write_owed_q  <= (write_owed_q && !wr_taken) || wr_grant;
      send_owed_q   <= (send_owed_q && !send_done) || send_grant;
      rsp_owed_q    <= (rsp_owed_q && !rsp_taken) || rsp_grant;
    end
  end

  logic [WAITS-1:0]             owed;
  logic [WAITS-1:0]             event_seen;
  logic [WAITS-1:0][WAIT_W-1:0] limit;
  logic [WAITS-1:0][WAIT_W-1:0] wait_q;
  logic [WAITS-1:0]             late;

  assign owed = {active_q && !headed_q, lookup_req, lookup_owed_q, snoop_owed_q, rd_req,
                 read_owed_q, wr_req, write_owed_q, send_req, send_owed_q, rsp_req, rsp_owed_q,
                 (ack_alone && !block_held) || data_wait, retire_ready};
  assign event_seen = {head, lookup_grant, result_valid, snoop_done, rd_grant, rd_done,
                       wr_grant, wr_taken, send_grant, send_done, rsp_grant, rsp_taken,
                       ack_alone ? compack || ack_release : data_done, retire_grant};
  assign limit = {WAIT_W'(HEAD_WAIT), WAIT_W'(GRANT_WAIT), WAIT_W'(LOOKUP_WAIT),
                  WAIT_W'(SNOOP_WAIT), WAIT_W'(GRANT_WAIT), WAIT_W'(MEMORY_WAIT),
                  WAIT_W'(GRANT_WAIT), WAIT_W'(MEMORY_WAIT), WAIT_W'(GRANT_WAIT),
                  WAIT_W'(CREDIT_WAIT), WAIT_W'(GRANT_WAIT), WAIT_W'(CREDIT_WAIT),
                  WAIT_W'(ANSWER_WAIT), WAIT_W'(GRANT_WAIT)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int index = 0; index < WAITS; index++) begin
        wait_q[index] <= (owed[index] && !event_seen[index] && wait_q[index] != '1) ?
            wait_q[index] + WAIT_W'(1) : owed[index] && !event_seen[index] ? wait_q[index] : '0;
      end
    end
  end

  for (genvar index = 0; index < WAITS; index++) begin : gen_late
    assign late[index] = owed[index] && !event_seen[index] && wait_q[index] >= limit[index] - WAIT_W'(1);
  end

  // An allocation stays checked while its environment keeps to the limits
  logic checked_q;
  logic outside;

  assign outside = late != '0 || (result_valid && result.replay) || data_abort || ack_abort ||
      queued || alc_flush || (snoop_done && !snoop_owed_q) || (rd_done && !read_owed_q) ||
      (wr_taken && !write_owed_q) || (send_done && !send_owed_q) ||
      (rsp_taken && !rsp_owed_q) || (compack && !ack_wait) || (data_done && !data_wait);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_q <= 1'b0;
    end else if (alloc) begin
      checked_q <= !(request_flow(alloc_request) inside {FLOW_ATOMIC, FLOW_REDUCE});
    end else if (active_q && outside) begin
      checked_q <= 1'b0;
    end
  end

  retire_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(active_q && checked_q && !outside && age_q > AGE_W'(RETIRE_BOUND)))
  else $error("tracker: allocation not retired within %0d cycles", RETIRE_BOUND);

  // Lost line write
  // A read or write-class lookup that meets a lost line writes it back poisoned, and the
  // entry may not retire before memory has taken that write.
  logic coherent_q;
  logic lost_write_owed_q;

  always_ff @(posedge clk) begin
    if (alloc) begin
      coherent_q <= request_flow(alloc_request) inside {FLOW_READ, FLOW_WRITE};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_write_owed_q <= 1'b0;
    end else if (alloc || retire_grant) begin
      lost_write_owed_q <= 1'b0;
    end else if (result_valid && !result.replay && result.lost_line && coherent_q) begin
      lost_write_owed_q <= 1'b1;
    end else if (wr_taken) begin
      lost_write_owed_q <= 1'b0;
    end
  end

  lost_line_written :
  assert property (@(posedge clk) disable iff (!rst_n) retire_grant |-> !lost_write_owed_q)
  else $error("tracker: lost line retired before its poisoned write was taken");

  // Quarantine release
  // The wait has started once the data or Comp that needs it has been granted, or when
  // nothing but the CompAck is left.
  logic handed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_q <= 1'b0;
    end else if (alloc || retire_grant) begin
      handed_q <= 1'b0;
    end else if ((send_grant || rsp_grant) && ack_wait) begin
      handed_q <= 1'b1;
    end
  end

  ack_quarantine_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    ack_wait && quarantined && (handed_q || ack_alone) |=> !ack_wait)
  else $error("tracker: CompAck wait kept on a quarantined requester");

  ack_release_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n) ack_release |-> ack_wait && quarantined)
  else $error("tracker: CompAck wait released without a quarantine");

  ack_release_started :
  assert property (@(posedge clk) disable iff (!rst_n)
    ack_release |-> !send_req && !rsp_req && !lookup_req)
  else $error("tracker: CompAck wait released before its data or Comp was granted");

endmodule
