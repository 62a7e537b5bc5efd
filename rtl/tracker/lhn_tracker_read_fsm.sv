// Read-class flow of one tracker entry (ReadShared, ReadUnique, CleanUnique, ReadNoSnp).
// GATHER waits for the snoop summary and the memory read, then the entry asks
// for a data send or a completion and sits in CLOSE until every answer is in.
// A forward that the owner did not complete turns into a home read and send, unless
// the requester's CompAck shows that the owner served it, and dirty data from any
// snoop answer is written back to memory. A lost line, a lost recall or forward, or a
// lost answer that brought data poisons the data sent and writes the whole line to
// memory poisoned, because the owner's dirty copy may be gone.
module lhn_tracker_read_fsm
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         start,
    input req_op_e      op,
    // The entry itself handles replays and the busy-way record.
    // verilator lint_off UNUSEDSIGNAL
    input trk_outcome_t result,
    // verilator lint_on UNUSEDSIGNAL
    input logic         retire,

    input logic snoop_done,
    input logic snoop_got_data,
    input logic snoop_fwd_done,
    input logic snoop_lost,
    input logic compack,
    input logic quarantined,
    input logic rd_grant,
    input logic rd_done,
    input logic wr_grant,
    input logic wr_taken,
    input logic send_grant,
    input logic send_done,
    input logic rsp_grant,

    output logic          rd_req,
    output logic          wr_req,
    output logic          send_req,
    output logic          rsp_req,
    output trk_response_t response,
    output grant_e        send_state,
    output logic          send_poison,
    output logic          ack_wait,
    output logic          ack_alone,
    output logic          ack_release,
    output logic          block_want,
    output logic          spoil,
    output logic          finished
);

  typedef enum logic [1:0] {
    READ_IDLE   = 2'd0,
    READ_GATHER = 2'd1,
    READ_CLOSE  = 2'd2
  } read_state_e;

  read_state_e state_q;
  logic        gather_done;
  logic        forward_q;
  logic        snoop_recall_q;
  logic        home_data;
  grant_e      grant_q;
  logic        poison_q;

  logic        snoop_wait_q;
  logic        rd_req_q;
  logic        rd_wait_q;
  logic        rd_used_q;
  logic        send_needed_q;
  logic        send_req_q;
  logic        send_wait_q;
  logic        rsp_req_q;
  logic        wr_req_q;
  logic        wr_wait_q;
  logic        ack_wait_q;

  logic        result_forward;
  logic        snoop_answer;
  logic        rd_start;
  logic        send_start;
  logic        rsp_start;
  logic        wr_start;
  logic        lost_answer;
  logic        spoil_now;

  assign result_forward = result.snoop && snoop_is_forward(result.snoop_op);
  assign snoop_answer = snoop_done && snoop_wait_q;

  // The owner did not hand the line to the requester, so the home must. A forward's
  // CompAck is never handed to a line block, so the wait is still ours to look at.
  assign home_data = snoop_answer && forward_q && !snoop_fwd_done && ack_wait_q && !compack;
  assign gather_done = state_q == READ_GATHER && !snoop_wait_q && !rd_wait_q;

  assign rd_start = (start && result.mem_read) || (home_data && !rd_used_q);
  assign send_start = gather_done && send_needed_q;
  assign rsp_start = gather_done && !send_needed_q && !forward_q;
  assign lost_answer = snoop_answer && snoop_lost;
  assign spoil_now = (start && result.lost_line) ||
      (lost_answer && (forward_q || snoop_recall_q || snoop_got_data));
  assign wr_start = (snoop_answer && snoop_got_data) || spoil_now;

  // State
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= READ_IDLE;
    end else if (start || gather_done || retire) begin
      state_q <= retire ? READ_IDLE : start ? READ_GATHER : READ_CLOSE;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      forward_q      <= result_forward;
      snoop_recall_q <= result.snoop && result.snoop_op == SNP_RECALL;
      grant_q        <= result.grant;
    end
  end

  // A memory error is kept by the line buffers, which poison each beat that memory
  // still supplies a byte of.
  always_ff @(posedge clk) begin
    if (start) begin
      poison_q <= result.lost_line;
    end else if (lost_answer) begin
      poison_q <= 1'b1;
    end
  end

  // Snoop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_wait_q <= 1'b0;
    end else if (start || snoop_answer) begin
      snoop_wait_q <= start && result.snoop;
    end
  end

  // Memory read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_q  <= 1'b0;
      rd_wait_q <= 1'b0;
      rd_used_q <= 1'b0;
    end else begin
      if (rd_start || rd_grant) rd_req_q <= rd_start;
      if (rd_start || rd_done) rd_wait_q <= rd_start;
      if (start || rd_start) rd_used_q <= rd_start;
    end
  end

  // Data or completion toward the requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_needed_q <= 1'b0;
      send_req_q    <= 1'b0;
      send_wait_q   <= 1'b0;
      rsp_req_q     <= 1'b0;
    end else begin
      if (start || home_data) send_needed_q <= start ? result.send_data && !result_forward : 1'b1;
      if (send_start || send_grant) send_req_q <= send_start;
      if (send_start || send_done) send_wait_q <= send_start;
      if (rsp_start || rsp_grant) rsp_req_q <= rsp_start;
    end
  end

  // Dirty data home
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_q  <= 1'b0;
      wr_wait_q <= 1'b0;
    end else begin
      if (wr_start || wr_grant) wr_req_q <= wr_start;
      if (wr_start || wr_taken) wr_wait_q <= wr_start;
    end
  end

  // CompAck
  // A tracker that retires with its wait handed to a line block drops the wait here.
  // The wait counts as started once the data or Comp that needs it has left the
  // arbiter, or once the owner's answer shows that it forwarded the line. A quarantined
  // requester ends it from then on.
  assign ack_release = ack_wait_q && quarantined && state_q == READ_CLOSE && !send_req_q &&
      !rsp_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_wait_q <= 1'b0;
    end else if (start || compack || ack_release || retire) begin
      ack_wait_q <= start && request_needs_compack(op);
    end
  end

  assign rd_req = rd_req_q;
  assign wr_req = wr_req_q;
  assign send_req = send_req_q;
  assign rsp_req = rsp_req_q;
  assign response = '{
          op: RSP_COMP,
          status: poison_q ? STATUS_POISON : STATUS_OK,
          grant: grant_q
      };
  assign send_state = grant_q;
  assign send_poison = poison_q;
  assign ack_wait = ack_wait_q;
  // The data or Comp that needs the CompAck may carry a line block's home ID, unless
  // an owner was asked to forward the line under the tracker's home ID.
  assign block_want = ack_wait_q && !forward_q;
  assign ack_alone = state_q == READ_CLOSE && ack_wait_q && !(snoop_wait_q || rd_req_q ||
      rd_wait_q || send_req_q || send_wait_q || rsp_req_q || wr_req_q || wr_wait_q);
  assign spoil = spoil_now;
  assign finished = state_q == READ_CLOSE && !(snoop_wait_q || rd_req_q || rd_wait_q ||
      send_req_q || send_wait_q || rsp_req_q || wr_req_q || wr_wait_q || ack_wait_q);

endmodule
