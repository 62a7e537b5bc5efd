// Proof harness for the retirement bound of one tracker entry.
// Every port the entry waits on answers within its stated delay: the head pulse,
// each arbiter grant, the directory result, the snoop summary, memory, the output
// credits, the CompAck and the write data. The entry must then retire within
// RETIRE_BOUND cycles of its allocation. Once a line block is held, the CompAck is
// no longer owed to the entry, which must retire within the bound without it.

module lhn_tracker_formal
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int HEAD_WAIT    = 4,
    parameter int GRANT_WAIT   = 2,
    parameter int LOOKUP_WAIT  = 4,
    parameter int SNOOP_WAIT   = 8,
    parameter int MEMORY_WAIT  = 8,
    parameter int CREDIT_WAIT  = 4,
    parameter int ANSWER_WAIT  = 4,
    parameter int RETIRE_BOUND = 8 + HEAD_WAIT + 5 * GRANT_WAIT + LOOKUP_WAIT + SNOOP_WAIT +
        MEMORY_WAIT + CREDIT_WAIT + ANSWER_WAIT
) (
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
    input logic         snoop_done,
    input logic         snoop_got_data,
    input logic         snoop_fwd_done,
    input logic         snoop_lost,
    input logic         compack,
    input logic         quarantined,
    input logic         data_done,
    input logic         rd_grant,
    input logic         rd_done,
    input logic         wr_grant,
    input logic         wr_taken,
    input logic         send_grant,
    input logic         send_done,
    input logic         rsp_grant,
    input logic         rsp_taken,
    input logic         retire_grant,
    input logic         block_take,
    input block_t       block_index
);

  localparam int AGE_W = $clog2(RETIRE_BOUND + 2);

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // Entry under proof, outside the atomic line cache
  // verilator lint_off UNUSEDSIGNAL
  logic          install_req;
  logic          install_poison;
  logic          atomic_gather;
  logic          atomic_snoop_wait;
  logic          atomic_read_wait;
  logic          atomic_read_last;
  logic          atomic_exec_req;
  logic          flushed;
  line_t         write_line;
  trk_request_t  request;
  trk_response_t response;
  grant_e        send_state;
  logic          send_poison;
  logic          ack_wait;
  logic          ack_release;
  logic          spoil;
  logic          poison_gaps;
  logic          write_whole;
  logic          record_valid;
  set_t          record_set;
  way_t          record_way;
  block_t        block;
  logic          reduce_granted;
  logic          reduce_ready;
  logic          reduce_void;
  logic          lb_clear;
  logic [BEATS-1:0] data_beats_open;
  logic          err_req;
  reduce_cause_e err_cause;
  // verilator lint_on UNUSEDSIGNAL
  logic          block_want;
  logic          block_held;
  logic          lookup_req;
  logic          rd_req;
  logic          wr_req;
  logic          send_req;
  logic          rsp_req;
  logic          data_wait;
  logic          ack_alone;
  logic          retire_ready;

  lhn_tracker_entry u_entry (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc              (alloc),
      .alloc_request      (alloc_request),
      .head               (head),
      .lookup_grant       (lookup_grant),
      .result_valid       (result_valid),
      .result             (result),
      .wake_valid         (wake_valid),
      .wake_set           (wake_set),
      .victim_wake_valid  (victim_wake_valid),
      .victim_wake_set    (victim_wake_set),
      .block_wake_valid   (block_wake_valid),
      .block_wake_set     (block_wake_set),
      .victim_grant       (victim_grant),
      .victim_busy        (victim_busy),
      .snoop_done         (snoop_done),
      .snoop_got_data     (snoop_got_data),
      .snoop_fwd_done     (snoop_fwd_done),
      .snoop_lost         (snoop_lost),
      .compack            (compack),
      .data_done          (data_done),
      .data_abort         (1'b0),
      .ack_abort          (1'b0),
      .quarantined        (quarantined),
      .rd_grant           (rd_grant),
      .rd_done            (rd_done),
      .wr_grant           (wr_grant),
      .wr_taken           (wr_taken),
      .send_grant         (send_grant),
      .send_done          (send_done),
      .rsp_grant          (rsp_grant),
      .rsp_taken          (rsp_taken),
      .retire_grant       (retire_grant),
      .block_take         (block_take),
      .block_index        (block_index),
      .queued             (1'b0),
      .exec_fired         (1'b0),
      .alc_hold           (1'b0),
      .install_grant      (1'b0),
      .installed          (1'b0),
      .installed_writeback(1'b0),
      .alc_flush          (1'b0),
      .alc_flush_line     ('0),
      .alc_done           (1'b0),
      .install_req        (install_req),
      .install_poison     (install_poison),
      .atomic_gather      (atomic_gather),
      .atomic_snoop_wait  (atomic_snoop_wait),
      .atomic_read_wait   (atomic_read_wait),
      .atomic_read_last   (atomic_read_last),
      .atomic_exec_req    (atomic_exec_req),
      .flushed            (flushed),
      .write_line         (write_line),
      .reduce_grant       (1'b0),
      .data_accept        (1'b0),
      .data_beat          (1'b0),
      .beat_partial       (1'b0),
      .beat_poison        (1'b0),
      .line_poison        ('0),
      .rd_error           (1'b0),
      .err_grant          (1'b0),
      .reduce_granted     (reduce_granted),
      .reduce_ready       (reduce_ready),
      .reduce_void        (reduce_void),
      .lb_clear           (lb_clear),
      .data_beats_open    (data_beats_open),
      .err_req            (err_req),
      .err_cause          (err_cause),
      .request            (request),
      .lookup_req         (lookup_req),
      .rd_req             (rd_req),
      .wr_req             (wr_req),
      .send_req           (send_req),
      .rsp_req            (rsp_req),
      .response           (response),
      .send_state         (send_state),
      .send_poison        (send_poison),
      .data_wait          (data_wait),
      .ack_wait           (ack_wait),
      .ack_alone          (ack_alone),
      .ack_release        (ack_release),
      .block_want         (block_want),
      .block_held         (block_held),
      .block              (block),
      .spoil              (spoil),
      .poison_gaps        (poison_gaps),
      .write_whole        (write_whole),
      .retire_ready       (retire_ready),
      .record_valid       (record_valid),
      .record_set         (record_set),
      .record_way         (record_way)
  );

  // Allocation of an idle entry with a request of the read, write or reject flow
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

  always_comb begin
    assume (!alloc || !active_q);
    assume (!alloc || !(request_flow(alloc_request) inside {FLOW_ATOMIC, FLOW_REDUCE}));
    // a malformed reduction waits for the error log port, which this harness leaves idle
    assume (!alloc || !alloc_request.reduce);
    assume (!head || ((active_q || alloc) && !headed_q));
  end

  // Waits. Each counts the cycles its event is owed and must end by its limit.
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

  localparam int WAITS = 14;
  localparam int WAIT_W = 5;

  logic [WAITS-1:0]             owed;
  logic [WAITS-1:0]             event_seen;
  logic [WAITS-1:0][WAIT_W-1:0] limit;
  logic [WAITS-1:0][WAIT_W-1:0] wait_q;

  assign owed = {active_q && !headed_q, lookup_req, lookup_owed_q, snoop_owed_q, rd_req,
                 read_owed_q, wr_req, write_owed_q, send_req, send_owed_q, rsp_req, rsp_owed_q,
                 (ack_alone && !block_held) || data_wait, retire_ready};
  assign event_seen = {head, lookup_grant, result_valid, snoop_done, rd_grant, rd_done,
                       wr_grant, wr_taken, send_grant, send_done, rsp_grant, rsp_taken,
                       ack_alone ? compack : data_done, retire_grant};
  assign limit = {WAIT_W'(HEAD_WAIT), WAIT_W'(GRANT_WAIT), WAIT_W'(LOOKUP_WAIT),
                  WAIT_W'(SNOOP_WAIT), WAIT_W'(GRANT_WAIT), WAIT_W'(MEMORY_WAIT),
                  WAIT_W'(GRANT_WAIT), WAIT_W'(MEMORY_WAIT), WAIT_W'(GRANT_WAIT),
                  WAIT_W'(CREDIT_WAIT), WAIT_W'(GRANT_WAIT), WAIT_W'(CREDIT_WAIT),
                  WAIT_W'(ANSWER_WAIT),
                  WAIT_W'(GRANT_WAIT)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int index = 0; index < WAITS; index++) begin
        wait_q[index] <= (owed[index] && !event_seen[index]) ? wait_q[index] + WAIT_W'(1) : '0;
      end
    end
  end

  // Events come only while owed, by their limit, and the lookup is never replayed
  always_comb begin
    for (int index = 0; index < WAITS; index++) begin
      assume (!owed[index] || event_seen[index] || wait_q[index] < limit[index] - WAIT_W'(1));
    end
    assume (!lookup_grant || lookup_req);
    assume (!result_valid || (lookup_owed_q && !result.replay));
    assume (!snoop_done || snoop_owed_q);
    assume (!rd_grant || rd_req);
    assume (!rd_done || read_owed_q);
    assume (!wr_grant || wr_req);
    assume (!wr_taken || write_owed_q);
    assume (!send_grant || send_req);
    assume (!send_done || send_owed_q);
    assume (!rsp_grant || rsp_req);
    assume (!rsp_taken || rsp_owed_q);
    assume (!retire_grant || retire_ready);
    assume (!compack || ack_wait);
    assume (!block_take || ((send_grant || rsp_grant) && block_want));
    assume (!data_done || data_wait);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      retire_in_bound : assert (!active_q || age_q <= AGE_W'(RETIRE_BOUND));
    end
  end

  // Reachability of each flow's retirement
  always @(posedge clk) begin
    if (rst_n) begin
      read_retires : cover (retire_grant && request_flow(request) == FLOW_READ);
      write_retires : cover (retire_grant && request_flow(request) == FLOW_WRITE);
      reject_retires : cover (retire_grant && request_flow(request) == FLOW_REJECT);
      block_retires : cover (retire_grant && ack_alone && block_held);
    end
  end

endmodule
