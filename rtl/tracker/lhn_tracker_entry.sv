// One tracker entry: the request, the directory lookup with its replays, and
// the class flow that runs on the lookup result. The entry keeps the (set, way)
// its lookup was given until it retires, so the directory sees the way as busy.
// A replayed lookup waits for the event its cause names: a tracker or victim
// entry of its set freeing, a victim entry held for it, or the victim entry that
// holds its own line finishing.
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
    input logic         victim_wake_valid,
    input set_t         victim_wake_set,
    input logic         block_wake_valid,
    input set_t         block_wake_set,
    input logic         victim_grant,
    input victim_vec_t  victim_busy,

    input logic snoop_done,
    input logic snoop_got_data,
    input logic snoop_fwd_done,
    input logic snoop_lost,
    input logic compack,
    input logic data_done,
    input logic data_abort,
    input logic ack_abort,
    // the requester is quarantined
    input logic quarantined,
    input logic rd_grant,
    input logic rd_done,
    input logic wr_grant,
    input logic wr_taken,
    input logic send_grant,
    input logic send_done,
    input logic rsp_grant,
    input logic rsp_taken,
    input logic retire_grant,
    // line block taken for the data or Comp this entry sends
    input logic   block_take,
    input block_t block_index,

    // atomic line cache
    input  logic  queued,
    input  logic  exec_fired,
    input  logic  alc_hold,
    input  logic  install_grant,
    input  logic  installed,
    input  logic  installed_writeback,
    input  logic  alc_flush,
    input  line_t alc_flush_line,
    input  logic  alc_done,
    output logic  install_req,
    output logic  install_poison,
    output logic  atomic_gather,
    output logic  atomic_snoop_wait,
    output logic  atomic_read_wait,
    output logic  atomic_read_last,
    output logic  atomic_exec_req,
    output logic  atomic_recall_lost,
    output logic  flushed,
    output line_t write_line,

    // line reduction
    input  logic             reduce_grant,
    input  logic             data_accept,
    input  logic             data_beat,
    input  logic             beat_partial,
    input  logic             beat_poison,
    input  logic [BEATS-1:0] line_poison,
    input  logic             rd_error,
    input  logic             err_grant,
    output logic             reduce_granted,
    output logic             reduce_ready,
    output logic             reduce_void,
    output logic             lb_clear,
    output logic [BEATS-1:0] data_beats_open,
    output logic             err_req,
    output reduce_cause_e    err_cause,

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
    output logic          ack_release,
    output logic          block_want,
    output logic          block_held,
    output block_t        block,
    output logic          spoil,
    output logic          poison_gaps,
    output logic          write_whole,
    output logic          retire_ready,
    output logic          record_valid,
    output set_t          record_set,
    output way_t          record_way
);

  typedef enum logic [3:0] {
    ENTRY_IDLE          = 4'd0,
    ENTRY_WAIT_HEAD     = 4'd1,
    ENTRY_LOOKUP        = 4'd2,
    ENTRY_LOOKUP_WAIT   = 4'd3,
    ENTRY_REPLAY        = 4'd4,
    ENTRY_RUN           = 4'd5,
    ENTRY_REJECT        = 4'd6,
    ENTRY_REPLAY_FULL   = 4'd7,
    ENTRY_REPLAY_VICTIM = 4'd8,
    ENTRY_QUEUED        = 4'd9
  } entry_state_e;

  entry_state_e  state_q;
  entry_state_e  state_next;
  trk_request_t  request_q;
  trk_flow_e     flow;
  entry_state_e  first_step;
  logic          wake_hit;
  logic          wake_seen_q;
  victim_t       victim_q;
  entry_state_e  replay_step;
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
  logic          atomic_head;
  logic          atomic_replay;
  logic          atomic_start;
  logic          atomic_rd_req;
  logic          atomic_finished;
  logic          reduce_head;
  logic          reduce_replay;
  logic          reduce_start;
  logic          reduce_rd_req;
  logic          reduce_wr_req;
  logic          reduce_spoil;
  logic          reduce_rsp_req;
  trk_response_t reduce_response;
  logic          reduce_data_wait;
  logic          reduce_install_req;
  logic          atomic_install_req;
  logic          reduce_err_req;
  logic          reduce_finished;
  logic          reject_err_q;
  logic          reject_err_done_q;
  logic          flush_wr_req_q;
  logic          flush_wr_wait_q;
  line_t         flush_line_q;
  logic          queued_done_q;
  logic          hold_q;
  logic          read_spoil;
  logic          write_data_wait;
  logic          write_gaps;
  logic          reduce_gaps;
  logic [BEATS-1:0] reduce_beats_open;
  reduce_cause_e reduce_cause;
  logic          write_spoil;
  logic          read_block_want;
  logic          block_valid_q;
  block_t        block_q;

  // Request
  always_ff @(posedge clk) begin
    if (alloc) begin
      request_q <= alloc_request;
    end
  end

  assign flow         = request_flow(request_q);
  assign first_step   = request_flow(alloc_request) == FLOW_REJECT ? ENTRY_REJECT : ENTRY_LOOKUP;

  // Front end: head, lookup and replays
  assign wake_hit     = (wake_valid && wake_set == line_set(request_q.line)) ||
      (victim_wake_valid && victim_wake_set == line_set(request_q.line)) ||
      (block_wake_valid && block_wake_set == line_set(request_q.line));
  assign result_final = result_valid && !result.replay;

  // Where a replay waits. A victim entry that finished before the result came
  // is already free, so the lookup goes straight back.
  always_comb begin
    unique case (result.replay_cause)
      REPLAY_VICTIM_FULL: replay_step = ENTRY_REPLAY_FULL;
      REPLAY_IN_VICTIM:   replay_step = victim_busy[result.victim] ? ENTRY_REPLAY_VICTIM : ENTRY_LOOKUP;
      default:            replay_step = (wake_seen_q || wake_hit) ? ENTRY_LOOKUP : ENTRY_REPLAY;
    endcase
  end

  always_comb begin
    state_next = state_q;
    case (state_q)
      ENTRY_IDLE: if (alloc) state_next = head ? first_step : ENTRY_WAIT_HEAD;
      ENTRY_WAIT_HEAD: begin
        if (head) begin
          state_next = flow == FLOW_REJECT ? ENTRY_REJECT : ENTRY_LOOKUP;
        end else if (queued) begin
          state_next = ENTRY_QUEUED;
        end
      end
      ENTRY_LOOKUP: if (lookup_grant) state_next = ENTRY_LOOKUP_WAIT;
      ENTRY_LOOKUP_WAIT: begin
        if (result_final) begin
          state_next = ENTRY_RUN;
        end else if (result_valid) begin
          state_next = replay_step;
        end
      end
      ENTRY_REPLAY: if (wake_hit) state_next = ENTRY_LOOKUP;
      ENTRY_REPLAY_FULL: if (victim_grant) state_next = ENTRY_LOOKUP;
      ENTRY_REPLAY_VICTIM: if (!victim_busy[victim_q]) state_next = ENTRY_LOOKUP;
      ENTRY_RUN, ENTRY_REJECT, ENTRY_QUEUED: if (retire_grant) state_next = ENTRY_IDLE;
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

  always_ff @(posedge clk) begin
    if (state_q == ENTRY_LOOKUP_WAIT && result_valid) begin
      victim_q <= result.victim;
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

  // A rejected atomic answers with an error status. The request flop is set from
  // the state register, a cycle after entry, which keeps the allocation decode out
  // of its path.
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

  // Line cache writebacks
  // The line cache copies a line into our line buffer and we write it to memory:
  // while we wait for a flush of our own line, or as the head atomic whose install
  // evicted a line or whose line went to the scratch row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_wr_req_q  <= 1'b0;
      flush_wr_wait_q <= 1'b0;
    end else begin
      if (alc_flush || wr_grant) flush_wr_req_q <= alc_flush;
      if ((flush_wr_req_q && wr_grant) || wr_taken) flush_wr_wait_q <= !wr_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (alc_flush) begin
      flush_line_q <= alc_flush_line;
    end
  end

  assign flushed = flush_wr_wait_q && wr_taken;
  assign write_line = (flush_wr_req_q || flush_wr_wait_q) ? flush_line_q : request_q.line;

  // Queued atomics retire once the line cache has sent their answer. One that found an
  // uncorrectable error in the cache RAM also writes the line, which is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_done_q <= 1'b0;
    end else if ((state_q == ENTRY_QUEUED && alc_done) || retire_grant) begin
      queued_done_q <= !retire_grant;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (alc_hold || flushed) begin
      hold_q <= alc_hold;
    end
  end

  // Class flows
  assign read_start   = state_q == ENTRY_LOOKUP_WAIT && result_final && flow == FLOW_READ;
  assign write_start  = state_q == ENTRY_LOOKUP_WAIT && result_final && flow == FLOW_WRITE;
  assign atomic_start = state_q == ENTRY_LOOKUP_WAIT && result_final && flow == FLOW_ATOMIC;
  assign atomic_head = state_q == ENTRY_WAIT_HEAD && head && flow == FLOW_ATOMIC;
  assign atomic_replay = state_q == ENTRY_LOOKUP_WAIT && result_valid && result.replay &&
      flow == FLOW_ATOMIC;
  assign reduce_start = state_q == ENTRY_LOOKUP_WAIT && result_final && flow == FLOW_REDUCE;
  assign reduce_head = state_q == ENTRY_WAIT_HEAD && head && flow == FLOW_REDUCE;
  assign reduce_replay = state_q == ENTRY_LOOKUP_WAIT && result_valid && result.replay &&
      flow == FLOW_REDUCE;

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
      .quarantined   (quarantined),
      .rd_grant      (rd_grant),
      .rd_done       (rd_done),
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
      .ack_release   (ack_release),
      .block_want    (read_block_want),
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
      .result_lost   (result.lost_line),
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
      .data_wait     (write_data_wait),
      .spoil         (write_spoil),
      .poison_gaps   (write_gaps),
      .finished      (write_finished)
  );

  lhn_tracker_atomic_fsm u_atomic (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_start         (atomic_head),
      .replay             (atomic_replay),
      .start              (atomic_start),
      .result             (result),
      .retire             (retire_grant),
      .snoop_done         (snoop_done),
      .snoop_got_data     (snoop_got_data),
      .snoop_lost         (snoop_lost),
      .rd_grant           (rd_grant),
      .rd_done            (rd_done),
      .exec_fired         (exec_fired),
      .install_grant      (install_grant),
      .installed          (installed),
      .installed_writeback(installed_writeback),
      .alc_done           (alc_done),
      .flushed            (flushed),
      .rd_req             (atomic_rd_req),
      .install_req        (atomic_install_req),
      .line_poison        (install_poison),
      .gather             (atomic_gather),
      .snoop_wait         (atomic_snoop_wait),
      .read_wait          (atomic_read_wait),
      .read_last          (atomic_read_last),
      .exec_req           (atomic_exec_req),
      .recall_lost        (atomic_recall_lost),
      .finished           (atomic_finished)
  );

  lhn_tracker_reduce_fsm u_reduce (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_start         (reduce_head),
      .replay             (reduce_replay),
      .start              (reduce_start),
      .result             (result),
      .retire             (retire_grant),
      .snoop_done         (snoop_done),
      .snoop_got_data     (snoop_got_data),
      .snoop_lost         (snoop_lost),
      .rd_grant           (rd_grant),
      .rd_done            (rd_done),
      .rd_error           (rd_error),
      .line_poison        (line_poison),
      .install_grant      (install_grant),
      .installed          (installed),
      .installed_writeback(installed_writeback),
      .flushed            (flushed),
      .grant              (reduce_grant),
      .rsp_grant          (rsp_grant),
      .beat_accept        (data_accept),
      .beat_index         (data_beat),
      .beat_partial       (beat_partial),
      .beat_poison        (beat_poison),
      .abandon            (data_abort),
      .wr_grant           (wr_grant),
      .wr_taken           (wr_taken),
      .queued             (queued),
      .alc_done           (alc_done),
      .err_grant          (err_grant),
      .rd_req             (reduce_rd_req),
      .install_req        (reduce_install_req),
      .wr_req             (reduce_wr_req),
      .spoil              (reduce_spoil),
      .poison_gaps        (reduce_gaps),
      .write_whole        (write_whole),
      .rsp_req            (reduce_rsp_req),
      .response           (reduce_response),
      .data_wait          (reduce_data_wait),
      .beats_open         (reduce_beats_open),
      .lb_clear           (lb_clear),
      .granted            (reduce_granted),
      .ready              (reduce_ready),
      .void_out           (reduce_void),
      .err_req            (reduce_err_req),
      .err_cause          (reduce_cause),
      .finished           (reduce_finished)
  );

  // A malformed reduction is logged once, before it retires
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_err_q      <= 1'b0;
      reject_err_done_q <= 1'b0;
    end else begin
      if (err_grant || retire_grant ||
          (state_q == ENTRY_REJECT && request_q.reduce && !reject_err_q && !reject_err_done_q)) begin
        reject_err_q <= !err_grant && !retire_grant;
      end
      if ((reject_err_q && err_grant) || retire_grant) begin
        reject_err_done_q <= !retire_grant;
      end
    end
  end

  assign err_req = reduce_err_req || reject_err_q;
  assign err_cause = reject_err_q ? REDUCE_CAUSE_MALFORMED : reduce_cause;
  assign install_req = atomic_install_req || reduce_install_req;
  assign poison_gaps = write_gaps || reduce_gaps;
  assign data_wait = write_data_wait || reduce_data_wait;
  assign data_beats_open = flow == FLOW_REDUCE ? reduce_beats_open : '1;

  // Line block
  // Taken when the send or Comp that needs the CompAck is loaded for output, and held
  // until the entry retires. The entry then retires as soon as only the CompAck is
  // missing, and the line block waits for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_valid_q <= 1'b0;
    end else if (block_take || retire_grant) begin
      block_valid_q <= !retire_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (block_take) begin
      block_q <= block_index;
    end
  end

  assign block_want = state_q == ENTRY_RUN && flow == FLOW_READ && read_block_want &&
      !block_valid_q;
  assign block_held = block_valid_q;
  assign block      = block_q;

  // Requests toward the arbiters
  assign request    = request_q;
  // A head atomic asks for its lookup in the cycle of its head pulse, which keeps its
  // recall within budget. Other classes go through the lookup state, so their order
  // at the arbiter is unchanged.
  assign lookup_req = state_q == ENTRY_LOOKUP || atomic_head || reduce_head;
  assign rd_req     = read_rd_req || atomic_rd_req || reduce_rd_req;
  assign wr_req     = read_wr_req || write_wr_req || flush_wr_req_q || reduce_wr_req;
  assign send_req   = read_send_req;
  assign rsp_req    = read_rsp_req || write_rsp_req || reject_rsp_q || reduce_rsp_req;
  assign spoil      = read_spoil || write_spoil || reduce_spoil;

  always_comb begin
    if (state_q == ENTRY_REJECT) begin
      response = '{
          op: request_q.amo_posted ? RSP_COMP : RSP_AMO_RESULT,
          status: STATUS_ERROR,
          grant: GRANT_I
      };
    end else if (flow == FLOW_WRITE) begin
      response = write_response;
    end else if (flow == FLOW_REDUCE) begin
      response = reduce_response;
    end else begin
      response = read_response;
    end
  end

  // Retire readiness is registered to keep the state decode out of the
  // 64-wide retire arbiter. It drops in the grant cycle, so a granted entry
  // never asks twice.
  assign retire_now = !rsp_out_q && ((state_q == ENTRY_RUN &&
      (read_finished || write_finished || atomic_finished ||
       (reduce_finished && !hold_q && !flush_wr_req_q && !flush_wr_wait_q) ||
       (flow == FLOW_READ && ack_alone && block_valid_q))) ||
      (state_q == ENTRY_REJECT && reject_sent_q && (!request_q.reduce || reject_err_done_q)) ||
      (state_q == ENTRY_QUEUED && queued_done_q && !hold_q && !flush_wr_req_q &&
       !flush_wr_wait_q && !reduce_err_req));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_ready <= 1'b0;
    end else begin
      retire_ready <= retire_now && !retire_grant;
    end
  end

endmodule
