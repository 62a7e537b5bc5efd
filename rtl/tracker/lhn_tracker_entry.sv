// One tracker entry: the request, the directory lookup with its replays, and
// the class flow that runs on the lookup result. The entry keeps the (set, way)
// its lookup was given until it retires, so the directory sees the way as busy.
// A replayed lookup waits for a retire in its own set and is reissued then.
module lhn_tracker_entry
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         alloc,
    input trk_request_t alloc_request,
    input logic         head,

    input logic         lookup_grant,
    input logic         result_valid,
    input trk_outcome_t result,
    input logic         wake_valid,
    input set_t         wake_set,

    input logic snoop_done,
    input logic snoop_got_data,
    input logic snoop_fwd_done,
    input logic snoop_lost,
    input logic compack,
    input logic data_done,
    input logic data_abort,
    input logic ack_abort,
    input logic rd_grant,
    input logic rd_done,
    input logic rd_error,
    input logic wr_grant,
    input logic wr_taken,
    input logic send_grant,
    input logic send_done,
    input logic rsp_grant,
    input logic rsp_taken,
    input logic retire_grant,

    output trk_request_t  request,
    output logic          lookup_req,
    output logic          rd_req,
    output logic          wr_req,
    output logic          send_req,
    output logic          rsp_req,
    output trk_response_t response,
    output grant_e        send_state,
    output logic          send_poison,
    output logic          data_wait,
    output logic          ack_wait,
    output logic          ack_alone,
    output logic          spoil,
    output logic          retire_ready,
    output logic          record_valid,
    output set_t          record_set,
    output way_t          record_way
);

  typedef enum logic [2:0] {
    ENTRY_IDLE        = 3'd0,
    ENTRY_WAIT_HEAD   = 3'd1,
    ENTRY_LOOKUP      = 3'd2,
    ENTRY_LOOKUP_WAIT = 3'd3,
    ENTRY_REPLAY      = 3'd4,
    ENTRY_RUN         = 3'd5,
    ENTRY_REJECT      = 3'd6
  } entry_state_e;

  entry_state_e  state_q;
  entry_state_e  state_next;
  trk_request_t  request_q;
  trk_flow_e     flow;
  entry_state_e  first_step;
  logic          wake_hit;
  logic          wake_seen_q;
  logic          result_final;
  logic          reject_rsp_q;
  logic          reject_sent_q;
  logic          rsp_out_q;
  logic          retire_now;

  logic          read_start;
  logic          write_start;
  logic          read_rd_req;
  logic          read_wr_req;
  logic          read_send_req;
  logic          read_rsp_req;
  trk_response_t read_response;
  logic          read_finished;
  logic          write_rsp_req;
  trk_response_t write_response;
  logic          write_wr_req;
  logic          write_finished;
  logic          read_spoil;
  logic          write_spoil;

  // Request
  always_ff @(posedge clk) begin
    if (alloc) begin
      request_q <= alloc_request;
    end
  end

  assign flow         = request_flow(request_q.op);
  assign first_step   = request_flow(alloc_request.op) == FLOW_REJECT ? ENTRY_REJECT : ENTRY_LOOKUP;

  // Front end: head, lookup and replays
  assign wake_hit     = wake_valid && wake_set == line_set(request_q.line);
  assign result_final = result_valid && !result.replay;

  always_comb begin
    state_next = state_q;
    case (state_q)
      ENTRY_IDLE: if (alloc) state_next = head ? first_step : ENTRY_WAIT_HEAD;
      ENTRY_WAIT_HEAD: if (head) state_next = flow == FLOW_REJECT ? ENTRY_REJECT : ENTRY_LOOKUP;
      ENTRY_LOOKUP: if (lookup_grant) state_next = ENTRY_LOOKUP_WAIT;
      ENTRY_LOOKUP_WAIT: begin
        if (result_final) begin
          state_next = ENTRY_RUN;
        end else if (result_valid) begin
          state_next = (wake_seen_q || wake_hit) ? ENTRY_LOOKUP : ENTRY_REPLAY;
        end
      end
      ENTRY_REPLAY: if (wake_hit) state_next = ENTRY_LOOKUP;
      ENTRY_RUN, ENTRY_REJECT: if (retire_grant) state_next = ENTRY_IDLE;
      default: state_next = ENTRY_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENTRY_IDLE;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  // A retire in our set while the lookup is in flight may have freed the way
  // after the directory sampled the busy mask, so a replay that follows it
  // goes straight back to the arbiter instead of waiting for a later retire.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_seen_q <= 1'b0;
    end else if (lookup_grant || (state_q == ENTRY_LOOKUP_WAIT && wake_hit)) begin
      wake_seen_q <= !lookup_grant;
    end
  end

  // Busy-way record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else if ((state_q == ENTRY_LOOKUP_WAIT && result_final) || retire_grant) begin
      record_valid <= !retire_grant && result.way_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ENTRY_LOOKUP_WAIT && result_final) begin
      record_set <= result.set;
      record_way <= result.way;
    end
  end

  // Atomics are not built yet. They still hold their place in the line order
  // and answer Comp with an error status, so the requester never waits forever.
  // The request flop is set from the state register, a cycle after entry,
  // which keeps the allocation decode out of its path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_rsp_q  <= 1'b0;
      reject_sent_q <= 1'b0;
    end else begin
      if (rsp_grant || (state_q == ENTRY_REJECT && !reject_sent_q)) begin
        reject_rsp_q <= !rsp_grant;
      end
      if ((state_q == ENTRY_REJECT && rsp_grant) || retire_grant) begin
        reject_sent_q <= !retire_grant;
      end
    end
  end

  // A response waits in the tracker's output register until egress takes it,
  // and the entry may not retire before that.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_out_q <= 1'b0;
    end else if (rsp_grant || rsp_taken) begin
      rsp_out_q <= rsp_grant;
    end
  end

  // Class flows
  assign read_start  = state_q == ENTRY_LOOKUP_WAIT && result_final && flow == FLOW_READ;
  assign write_start = state_q == ENTRY_LOOKUP_WAIT && result_final && flow == FLOW_WRITE;

  lhn_tracker_read_fsm u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (read_start),
      .op            (request_q.op),
      .result        (result),
      .retire        (retire_grant),
      .snoop_done    (snoop_done),
      .snoop_got_data(snoop_got_data),
      .snoop_fwd_done(snoop_fwd_done),
      .snoop_lost    (snoop_lost),
      .compack       (compack || ack_abort),
      .rd_grant      (rd_grant),
      .rd_done       (rd_done),
      .rd_error      (rd_error),
      .wr_grant      (wr_grant),
      .wr_taken      (wr_taken),
      .send_grant    (send_grant),
      .send_done     (send_done),
      .rsp_grant     (rsp_grant),
      .rd_req        (read_rd_req),
      .wr_req        (read_wr_req),
      .send_req      (read_send_req),
      .rsp_req       (read_rsp_req),
      .response      (read_response),
      .send_state    (send_state),
      .send_poison   (send_poison),
      .ack_wait      (ack_wait),
      .ack_alone     (ack_alone),
      .spoil         (read_spoil),
      .finished      (read_finished)
  );

  lhn_tracker_write_fsm u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (write_start),
      .op            (request_q.op),
      .result_stale  (result.stale),
      .result_snoop  (result.snoop),
      .retire        (retire_grant),
      .snoop_done    (snoop_done),
      .snoop_got_data(snoop_got_data),
      .snoop_lost    (snoop_lost),
      .data_done     (data_done),
      .data_abort    (data_abort),
      .rsp_grant     (rsp_grant),
      .wr_grant      (wr_grant),
      .wr_taken      (wr_taken),
      .rsp_req       (write_rsp_req),
      .response      (write_response),
      .wr_req        (write_wr_req),
      .data_wait     (data_wait),
      .spoil         (write_spoil),
      .finished      (write_finished)
  );

  // Requests toward the arbiters
  assign request    = request_q;
  assign lookup_req = state_q == ENTRY_LOOKUP;
  assign rd_req     = read_rd_req;
  assign wr_req     = read_wr_req || write_wr_req;
  assign send_req   = read_send_req;
  assign rsp_req    = read_rsp_req || write_rsp_req || reject_rsp_q;
  assign spoil      = read_spoil || write_spoil;

  always_comb begin
    if (state_q == ENTRY_REJECT) begin
      response = '{op: RSP_COMP, status: STATUS_ERROR, grant: GRANT_I};
    end else if (flow == FLOW_WRITE) begin
      response = write_response;
    end else begin
      response = read_response;
    end
  end

  // Retire readiness is registered to keep the state decode out of the
  // 64-wide retire arbiter. It drops in the grant cycle, so a granted entry
  // never asks twice.
  assign retire_now = !rsp_out_q && ((state_q == ENTRY_RUN && (read_finished || write_finished)) ||
      (state_q == ENTRY_REJECT && reject_sent_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_ready <= 1'b0;
    end else begin
      retire_ready <= retire_now && !retire_grant;
    end
  end

endmodule
