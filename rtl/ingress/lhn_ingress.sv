// Request ingress and retry-credit manager.
// A request is registered at the port and decided in the next cycle (I1): it is dropped,
// answered with an error or a Retry, or given a tracker under the writeback reserve.
// Retried requests leave owed credits, and freed trackers are held for owed agents in
// round robin, writebacks first, each announced with a CreditGrant.

module lhn_ingress
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       req_valid,
    output logic       req_ready,
    input  req_msg_t   req_msg,
    input  logic       dir_ing_init_done,
    input  agent_vec_t ras_ing_quarantine,
    input  logic       ras_watchdog_tick,
    input  trk_vec_t   trk_ing_free,
    output logic       ing_alloc_valid,
    output trk_t       ing_alloc_id,
    output req_t       ing_alloc_req,
    output logic       ing_egr_rsp_valid,
    input  logic       egr_ing_rsp_ready,
    output rsp_t       ing_egr_rsp,
    output logic       ing_ras_evt_valid,
    output evt_t       ing_ras_evt,
    output evt_count_t ing_ras_evt_count
);

  localparam int CLASSES = 2 ** $bits(credit_class_e);
  localparam int AGENT_IDS = 2 ** AGENT_W;
  localparam int COUNT_W = $clog2(TRACKERS + 1);
  // Eight entries keep the request port open through bursts of Retry while the
  // response channel is busy; with four it was refused in about 10% of cycles.
  localparam int RSP_QUEUE_DEPTH = 8;
  localparam int RSP_QUEUE_COUNT_W = $clog2(RSP_QUEUE_DEPTH + 1);
  localparam logic [COUNT_W-1:0] HEADROOM_ONE = COUNT_W'(WB_RESERVE + 1);
  localparam logic [COUNT_W-1:0] HEADROOM_TWO = COUNT_W'(WB_RESERVE + 2);

  // Header event detail
  localparam logic [1:0] DETAIL_PARITY = 2'd0;
  localparam logic [1:0] DETAIL_OPCODE = 2'd1;
  localparam logic [1:0] DETAIL_AGENT = 2'd2;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t count_ones(trk_vec_t bits);
    count_t partial[TRACKERS];
    for (int entry = 0; entry < TRACKERS; entry++) begin
      partial[entry] = count_t'(bits[entry]);
    end
    for (int span = 1; span < TRACKERS; span = span * 2) begin
      for (int entry = 0; entry + span < TRACKERS; entry = entry + 2 * span) begin
        partial[entry] = partial[entry] + partial[entry+span];
      end
    end
    return partial[0];
  endfunction

  // Port register (I1)
  logic     req_ready_q;
  logic     req_fire;
  logic     valid_i1_q;
  req_msg_t msg_i1_q;
  req_t     req_i1;

  assign req_fire = req_valid && req_ready_q;
  assign req_i1   = msg_i1_q.req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_i1_q <= 1'b0;
    end else if (req_fire || valid_i1_q) begin
      valid_i1_q <= req_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) begin
      msg_i1_q <= req_msg;
    end
  end

  // Decode
  logic                          agent_ok_i1;
  logic                          opcode_ok_i1;
  logic                          header_parity_ok_i1;
  logic                          header_ok_i1;
  logic                          payload_ok_i1;
  credit_class_e                 class_i1;
  logic                          writeback_i1;
  logic                          quarantined_i1;
  logic                          held_i1;

  // Agent-indexed lookups run over every ID the field can carry, so an out-of-range
  // source reads zero.
  logic          [AGENT_IDS-1:0] quarantine_by_id;

  assign agent_ok_i1 = {1'b0, req_i1.src} < (AGENT_W + 1)'(AGENTS);
  assign opcode_ok_i1 = req_op_known(req_i1.op);
  assign header_parity_ok_i1 = msg_i1_q.header_parity == req_header_parity(req_i1);
  assign header_ok_i1 = header_parity_ok_i1 && opcode_ok_i1 && agent_ok_i1;
  assign payload_ok_i1 = msg_i1_q.payload_parity == req_payload_parity(req_i1);
  assign class_i1 = req_class(req_i1.op);
  assign writeback_i1 = class_i1 == CLASS_WRITEBACK;
  assign quarantine_by_id = AGENT_IDS'(ras_ing_quarantine);
  assign quarantined_i1 = agent_ok_i1 && quarantine_by_id[req_i1.src];

  // Tracker pool
  trk_vec_t free_q;
  trk_vec_t held_q;
  trk_vec_t writeback_q;
  count_t   available_count_q;
  count_t   headroom_q;
  trk_vec_t available;
  logic     available_one;
  logic     available_two;
  logic     headroom_one;
  logic     headroom_two;

  assign available     = free_q & ~held_q;
  assign available_one = available_count_q != '0;
  assign available_two = available_count_q >= count_t'(2);
  assign headroom_one  = headroom_q >= HEADROOM_ONE;
  assign headroom_two  = headroom_q >= HEADROOM_TWO;

  trk_vec_t available_low_onehot;
  trk_t     available_low_index;
  logic     available_low_found;
  trk_vec_t available_high_reversed;
  trk_vec_t available_high_onehot;
  trk_t     available_high_index;
  logic     available_high_found;
  trk_vec_t held_low_onehot;
  trk_t     held_low_index;
  logic     held_low_found;
  trk_vec_t held_high_reversed;
  trk_vec_t held_high_onehot;
  trk_t     held_high_index;
  logic     held_high_found;

  lhn_ffs #(
      .N(TRACKERS)
  ) u_available_low (
      .in    (available),
      .found (available_low_found),
      .onehot(available_low_onehot),
      .index (available_low_index)
  );

  lhn_ffs #(
      .N(TRACKERS)
  ) u_available_high (
      .in    ({<<{available}}),
      .found (available_high_found),
      .onehot(available_high_reversed),
      .index (available_high_index)
  );

  lhn_ffs #(
      .N(TRACKERS)
  ) u_held_low (
      .in    (held_q),
      .found (held_low_found),
      .onehot(held_low_onehot),
      .index (held_low_index)
  );

  lhn_ffs #(
      .N(TRACKERS)
  ) u_held_high (
      .in    ({<<{held_q}}),
      .found (held_high_found),
      .onehot(held_high_reversed),
      .index (held_high_index)
  );

  assign available_high_onehot = {<<{available_high_reversed}};
  assign held_high_onehot      = {<<{held_high_reversed}};

  // Credits
  logic                        retry_i1;
  logic                        credit_consume_i1;
  logic          [CLASSES-1:0] candidate_valid;
  agent_t                      candidate_agent   [CLASSES];
  logic                        writeback_owed;
  logic          [CLASSES-1:0] grant_take;
  logic                        reclaim_allowed;
  logic                        reclaim_fire;
  logic                        reclaim_overdue;
  agent_t                      reclaim_agent;
  credit_class_e               reclaim_class;

  assign reclaim_allowed = !(valid_i1_q && req_i1.credit_used);

  lhn_ingress_credit u_credit (
      .clk            (clk),
      .rst_n          (rst_n),
      .quarantine     (ras_ing_quarantine),
      .watchdog_tick  (ras_watchdog_tick),
      .request_agent  (req_i1.src),
      .request_class  (class_i1),
      .request_held   (held_i1),
      .retry_valid    (retry_i1),
      .consume_valid  (credit_consume_i1),
      .candidate_valid(candidate_valid),
      .candidate_agent(candidate_agent),
      .writeback_owed (writeback_owed),
      .grant_take     (grant_take),
      .reclaim_allowed(reclaim_allowed),
      .reclaim_fire   (reclaim_fire),
      .reclaim_overdue(reclaim_overdue),
      .reclaim_agent  (reclaim_agent),
      .reclaim_class  (reclaim_class)
  );

  // Grant
  // A grant is decided from flops only and goes into an empty output register, so it is
  // on the port in the next cycle and never waits on the egress ready. While one is
  // wanted the queue does not refill the register. The grant takes its tracker ahead of
  // the I1 request of the same cycle, but its credit counts from the next cycle.
  //
  // Starvation bound: in each class, an agent that is owed a credit is granted before any
  // other agent is granted twice in that class. READ grants also wait while a writeback
  // credit is owed or while the reserve would not hold afterwards.
  logic          out_valid_q;
  rsp_t          out_rsp_q;
  logic          grant_writeback_want;
  logic          grant_read_want;
  logic          grant_want;
  logic          grant_fire;
  credit_class_e grant_class;
  rsp_t          grant_rsp;

  // Read grants also stop while READ_GRANTS_MAX read credits are granted and unused. A
  // granted tracker idles until its requester resends, which takes about a hundred
  // cycles when the request port is full. Without the limit the idle trackers turn new
  // requests away, and the retries keep the port full and the trackers idle.
  localparam int READ_GRANTS_MAX = TRACKERS / 8;

  count_t read_granted_q;
  logic   read_grant_room;
  logic   read_credit_spent;

  assign read_grant_room = read_granted_q < count_t'(READ_GRANTS_MAX);
  assign read_credit_spent = (credit_consume_i1 && !writeback_i1) ||
      (reclaim_fire && reclaim_class == CLASS_READ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_granted_q <= '0;
    end else if (grant_take[CLASS_READ] != read_credit_spent) begin
      read_granted_q <= grant_take[CLASS_READ] ? read_granted_q + count_t'(1) :
          read_granted_q - count_t'(1);
    end
  end

  assign grant_writeback_want = candidate_valid[CLASS_WRITEBACK] && available_one;
  assign grant_read_want = candidate_valid[CLASS_READ] && !writeback_owed && available_one &&
      headroom_one && read_grant_room;
  assign grant_want = grant_writeback_want || grant_read_want;
  assign grant_fire = grant_want && !out_valid_q;
  assign grant_class = grant_writeback_want ? CLASS_WRITEBACK : CLASS_READ;
  assign grant_take[CLASS_WRITEBACK] = grant_fire && grant_writeback_want;
  assign grant_take[CLASS_READ] = grant_fire && !grant_writeback_want;

  always_comb begin
    grant_rsp              = '0;
    grant_rsp.op           = RSP_CREDIT_GRANT;
    grant_rsp.dest         = candidate_agent[grant_class];
    grant_rsp.credit_class = grant_class;
  end

  // Route
  logic accepted_i1;
  logic applied_i1;
  logic credited_i1;
  logic misuse_i1;
  logic uncredited_i1;
  logic release_i1;
  logic error_i1;
  logic room_i1;
  logic alloc_free_i1;
  logic alloc_i1;

  assign accepted_i1 = valid_i1_q && header_ok_i1 && !quarantined_i1;
  assign applied_i1 = accepted_i1 && payload_ok_i1;
  assign credited_i1 = applied_i1 && req_i1.credit_used && held_i1;
  assign misuse_i1 = applied_i1 && req_i1.credit_used && !held_i1;
  assign uncredited_i1 = applied_i1 && !credited_i1;
  assign error_i1 = valid_i1_q && header_ok_i1 && quarantined_i1;

  // A credited request that is not applied gives its held tracker back, so the
  // reservation cannot leak.
  assign release_i1 = valid_i1_q && header_ok_i1 && req_i1.credit_used && held_i1 &&
      (quarantined_i1 || !payload_ok_i1);
  assign credit_consume_i1 = credited_i1 || release_i1;

  always_comb begin
    if (writeback_i1) begin
      room_i1 = grant_fire ? available_two : available_one;
    end else begin
      room_i1 = grant_fire ? available_two && headroom_two : available_one && headroom_one;
    end
  end

  assign alloc_free_i1 = uncredited_i1 && room_i1;
  assign alloc_i1 = credited_i1 || alloc_free_i1;
  assign retry_i1 = (accepted_i1 && !payload_ok_i1) || (uncredited_i1 && !room_i1);

  // Allocation
  trk_vec_t alloc_onehot;
  trk_vec_t held_clear;
  trk_vec_t held_set;

  assign alloc_onehot = credited_i1 ? held_low_onehot : alloc_free_i1 ? available_low_onehot : '0;
  assign held_clear = (credit_consume_i1 ? held_low_onehot : '0) |
                      (reclaim_fire ? held_high_onehot : '0);
  assign held_set = grant_fire ? available_high_onehot : '0;

  assign ing_alloc_valid = alloc_i1;
  assign ing_alloc_id = credited_i1 ? held_low_index : available_low_index;
  assign ing_alloc_req = req_i1;

  // Retire pipeline
  // Free pulses are registered, counted and then merged into the pool, so a tracker freed
  // in cycle c can be allocated or held from c+3 on.
  trk_vec_t free_f1_q;
  trk_vec_t free_f2_q;
  count_t   freed_f2_q;
  count_t   freed_read_f2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_f1_q <= '0;
      free_f2_q <= '0;
    end else if ((trk_ing_free != '0) || (free_f1_q != '0) || (free_f2_q != '0)) begin
      free_f1_q <= trk_ing_free;
      free_f2_q <= free_f1_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_f2_q      <= '0;
      freed_read_f2_q <= '0;
    end else if ((free_f1_q != '0) || (freed_f2_q != '0)) begin
      freed_f2_q      <= count_ones(free_f1_q);
      freed_read_f2_q <= count_ones(free_f1_q & ~writeback_q);
    end
  end

  // Pool state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else if (alloc_i1 || (free_f2_q != '0)) begin
      free_q <= (free_q | free_f2_q) & ~alloc_onehot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (grant_fire || credit_consume_i1 || reclaim_fire) begin
      held_q <= (held_q | held_set) & ~held_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_q <= '0;
    end else if (alloc_i1) begin
      writeback_q <= (writeback_q & ~alloc_onehot) | (writeback_i1 ? alloc_onehot : '0);
    end
  end

  // Pool counters
  // available: free and not held. headroom: available plus writeback-class trackers in
  // flight, so a READ may allocate when available >= 1 and headroom >= WB_RESERVE + 1.
  count_t available_next;
  count_t headroom_next;

  assign available_next = available_count_q + freed_f2_q + count_t'(release_i1) +
      count_t'(reclaim_fire) - count_t'(alloc_free_i1) - count_t'(grant_fire);
  assign headroom_next = headroom_q + freed_read_f2_q + count_t'(release_i1) +
      count_t'(reclaim_fire) + count_t'(credited_i1 && writeback_i1) -
      count_t'(alloc_free_i1 && !writeback_i1) - count_t'(grant_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available_count_q <= count_t'(TRACKERS);
      headroom_q        <= count_t'(TRACKERS);
    end else begin
      available_count_q <= available_next;
      headroom_q        <= headroom_next;
    end
  end

  // Response queue
  rsp_t                         rsp_i1;
  logic                         queue_push;
  logic                         queue_push_ready;
  logic                         queue_pop_valid;
  logic                         queue_pop;
  rsp_t                         queue_head;
  logic [RSP_QUEUE_COUNT_W-1:0] queue_count;

  always_comb begin
    rsp_i1              = '0;
    rsp_i1.op           = error_i1 ? RSP_COMP : RSP_RETRY;
    rsp_i1.dest         = req_i1.src;
    rsp_i1.txn          = req_i1.txn;
    rsp_i1.status       = error_i1 ? STATUS_ERROR : STATUS_OK;
    rsp_i1.credit_class = error_i1 ? CLASS_READ : class_i1;
  end

  assign queue_push = error_i1 || retry_i1;

  lhn_fifo #(
      .WIDTH($bits(rsp_t)),
      .DEPTH(RSP_QUEUE_DEPTH)
  ) u_rsp_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data (rsp_i1),
      .pop_valid (queue_pop_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // Output register
  logic out_free;

  assign out_free  = !out_valid_q || egr_ing_rsp_ready;
  assign queue_pop = out_free && !grant_want && queue_pop_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= grant_fire || queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_fire || queue_pop) begin
      out_rsp_q <= grant_fire ? grant_rsp : queue_head;
    end
  end

  assign ing_egr_rsp_valid = out_valid_q;
  assign ing_egr_rsp       = out_rsp_q;

  // Request ready
  // Room is kept for the request in I1 and the one being taken now, so a request taken
  // in the next cycle always finds a queue slot when it is decided.
  logic [RSP_QUEUE_COUNT_W:0] queue_committed;
  logic                       req_ready_next;

  assign queue_committed = {1'b0, queue_count} + (RSP_QUEUE_COUNT_W + 1)'(valid_i1_q) +
      (RSP_QUEUE_COUNT_W + 1)'(req_fire);
  assign req_ready_next = dir_ing_init_done &&
      (queue_committed < (RSP_QUEUE_COUNT_W + 1)'(RSP_QUEUE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q <= 1'b0;
    end else begin
      req_ready_q <= req_ready_next;
    end
  end

  assign req_ready = req_ready_q;

  // Error events
  // The record takes the first of the causes below. The strobes count every event of
  // the request, so a payload parity error also counts as a retry.
  logic       evt_valid_q;
  evt_t       evt_q;
  evt_t       evt_i1;
  logic       evt_valid_i1;
  evt_count_t evt_count_i1;
  evt_count_t evt_count_q;

  logic       request_evt_i1;

  assign request_evt_i1 = valid_i1_q && (!header_ok_i1 || !payload_ok_i1 || misuse_i1 || error_i1);
  assign evt_valid_i1   = request_evt_i1 || reclaim_overdue;

  always_comb begin
    evt_count_i1                         = '0;
    evt_count_i1[EVT_REQ_HEADER_PARITY]  = valid_i1_q && !header_ok_i1;
    evt_count_i1[EVT_REQ_QUARANTINED]    = error_i1;
    evt_count_i1[EVT_REQ_PAYLOAD_PARITY] = valid_i1_q && header_ok_i1 && !payload_ok_i1;
    evt_count_i1[EVT_CREDIT_MISUSE]      = misuse_i1;
    evt_count_i1[EVT_RETRY]              = retry_i1;
    evt_count_i1[EVT_CREDIT_RECLAIM]     = reclaim_overdue;
  end

  always_comb begin
    evt_i1          = '0;
    evt_i1.agent    = req_i1.src;
    evt_i1.line     = req_i1.addr[ADDR_W-1:LINE_OFFSET_W];
    evt_i1.syndrome = 8'(req_i1.txn);
    if (!request_evt_i1) begin
      evt_i1.kind   = EVT_CREDIT_RECLAIM;
      evt_i1.agent  = reclaim_agent;
      evt_i1.detail = {1'b0, reclaim_class};
    end else if (!header_ok_i1) begin
      evt_i1.kind = EVT_REQ_HEADER_PARITY;
      evt_i1.detail = !header_parity_ok_i1 ? DETAIL_PARITY :
                      !opcode_ok_i1 ? DETAIL_OPCODE : DETAIL_AGENT;
    end else if (!payload_ok_i1) begin
      evt_i1.kind = EVT_REQ_PAYLOAD_PARITY;
    end else if (misuse_i1) begin
      evt_i1.kind = EVT_CREDIT_MISUSE;
    end else begin
      evt_i1.kind = EVT_REQ_QUARANTINED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_q <= 1'b0;
      evt_count_q <= '0;
    end else begin
      if (evt_valid_i1 || evt_valid_q) begin
        evt_valid_q <= evt_valid_i1;
      end
      if (evt_count_i1 != '0 || evt_count_q != '0) begin
        evt_count_q <= evt_count_i1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (evt_valid_i1) begin
      evt_q <= evt_i1;
    end
  end

  assign ing_ras_evt_valid = evt_valid_q;
  assign ing_ras_evt       = evt_q;
  assign ing_ras_evt_count = evt_count_q;

  // The queue never fills while requests are decided, which the bound checker asserts,
  // and the unused finder outputs are left here.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_checker;
  assign unused_checker = ^{queue_push_ready, available_low_found, available_high_found,
                            available_high_index, held_low_found, held_high_found,
                            held_high_index};
  // verilator lint_on UNUSEDSIGNAL

endmodule
