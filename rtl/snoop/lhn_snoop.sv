// Snoop fan-out and answer collector.
// Every owner ID keeps its job (type, line, forward target) here and its answer
// state in lhn_snoop_owner. Jobs and resends are fanned out one snoop per cycle in
// ascending agent order. A timeout that expires with silent agents queues a resend
// of the job at the next attempt, and after the last attempt the silent agents are
// quarantined. The owner gets exactly one done event once the job has settled.
module lhn_snoop
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // jobs from the directory
    input logic     dir_snp_job_valid,
    input snp_job_t dir_snp_job,

    // jobs from the victim engine, for the owner IDs past the trackers
    input logic     vic_snp_job_valid,
    input snp_job_t vic_snp_job,

    // timeouts and quarantine
    input  logic       [15:0] ras_snp_timeout,
    input  agent_vec_t        ras_snp_quarantine,
    output logic              snp_ras_quarantine_valid,
    output agent_vec_t        snp_ras_quarantine,

    // snoops toward egress
    output logic snp_egr_snp_valid,
    input  logic egr_snp_snp_ready,
    output snp_t snp_egr_snp,

    // answers
    input  logic      srsp_fire,
    input  srsp_msg_t srsp_msg,
    input  logic      din_fire,
    input  din_msg_t  din_msg,
    output logic      snp_lb_din_accept,

    // toward the owners
    output logic      snp_trk_done_valid,
    output snp_done_t snp_trk_done,
    output logic      snp_trk_compack_valid,
    output owner_t    snp_trk_compack_owner,
    output agent_t    snp_trk_compack_agent,

    output logic       snp_ras_evt_valid,
    output evt_t       snp_ras_evt,
    output evt_count_t snp_ras_evt_count
);

  localparam int OWNER_INDEX_W = (OWNERS > 1) ? $clog2(OWNERS) : 1;
  localparam attempt_t FIRST_ATTEMPT = '0;

  typedef logic [OWNERS-1:0] owner_vec_t;

  typedef struct packed {
    owner_t     owner;
    snp_op_e    op;
    attempt_t   attempt;
    agent_vec_t remaining;
    agent_t     fwd_agent;
    txn_t       fwd_txn;
    line_t      line;
  } fanout_t;

  typedef struct packed {
    din_kind_e kind;
    agent_t    src;
    owner_t    owner;
    attempt_t  attempt;
    logic      beat;
    logic      parity_ok;
  } din_header_t;

  typedef struct packed {
    owner_vec_t owner;
    agent_vec_t agent;
  } answer_decode_t;

  function automatic owner_vec_t owner_decode(owner_t owner);
    owner_vec_t onehot;
    for (int index = 0; index < OWNERS; index++) begin
      onehot[index] = owner == OWNER_W'(index);
    end
    return onehot;
  endfunction

  // Agent IDs past AGENTS decode to nothing, so they never match a pending bit.
  function automatic agent_vec_t agent_decode(agent_t agent);
    agent_vec_t onehot;
    for (int index = 0; index < AGENTS; index++) begin
      onehot[index] = agent == AGENT_W'(index);
    end
    return onehot;
  endfunction

  // Target counts as a balanced tree of thermometer codes (at least one, two and
  // three set), so the depth grows with the log of the agent count and no adder
  // is built.
  function automatic logic [2:0] at_least(agent_vec_t targets);
    logic [2:0] level[AGENTS];
    for (int position = 0; position < AGENTS; position++) begin
      level[position] = {2'b00, targets[position]};
    end
    for (int width = AGENTS; width > 1; width = (width + 1) / 2) begin
      for (int pair = 0; pair < (width + 1) / 2; pair++) begin
        if (2 * pair + 1 < width) begin
          level[pair] = {
            level[2*pair][2] | level[2*pair+1][2] | (level[2*pair][1] & level[2*pair+1][0]) |
                (level[2*pair][0] & level[2*pair+1][1]),
            level[2*pair][1] | level[2*pair+1][1] | (level[2*pair][0] & level[2*pair+1][0]),
            level[2*pair][0] | level[2*pair+1][0]
          };
        end else begin
          level[pair] = level[2*pair];
        end
      end
    end
    return level[0];
  endfunction

  function automatic logic two_or_more(agent_vec_t targets);
    return (at_least(targets) & 3'b010) != '0;
  endfunction

  function automatic logic three_or_more(agent_vec_t targets);
    return (at_least(targets) & 3'b100) != '0;
  endfunction

  // per-owner job state, the pending vectors are read by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  agent_vec_t                            pending_q            [OWNERS];
  // verilator lint_on UNUSEDSIGNAL
  agent_vec_t                            silent               [OWNERS];
  snp_op_e                               job_op_q             [OWNERS];
  attempt_t                              attempt_q            [OWNERS];
  agent_t                                fwd_agent_q          [OWNERS];
  txn_t                                  fwd_txn_q            [OWNERS];
  line_t                                 job_line_q           [OWNERS];
  owner_vec_t                            got_data_q;
  owner_vec_t                            fwd_done_q;
  owner_vec_t                            no_copy_q;
  owner_vec_t                            lost_q;
  owner_vec_t                            done_ready_q;
  owner_vec_t                            expired;
  owner_vec_t                            expire_resend;
  owner_vec_t                            expire_quarantine;

  owner_vec_t                            job_write;
  logic                                  job_has_targets;
  snp_job_t                              job_in               [OWNERS];

  // victim jobs wait in their own queue and take turns with the others
  logic                                  victim_push;
  logic                                  victim_pop_valid;
  logic                                  victim_pop;
  owner_t                                victim_head;
  logic                                  victim_turn_q;
  logic                                  victim_push_ready;
  logic           [$clog2(VICTIMS+1)-1:0] victim_count;

  // fan-out
  logic                                  queue_push;
  logic                                  queue_push_ready;
  logic                                  queue_pop_valid;
  logic                                  queue_pop;
  logic                                  queue_in_valid;
  owner_t                                queue_in_owner;
  logic                                  queue_head_free;
  logic                                  queue_head_valid_q;
  owner_vec_t                            queue_head_onehot_q;
  owner_t                                queue_head_next;
  logic                                  fifo_push;
  logic                                  fifo_pop_valid;
  logic                                  fifo_pop;
  owner_t                                fifo_head;
  logic                                  victim_select;
  fanout_t                               queue_fanout;
  fanout_t                               owner_fanout         [OWNERS];
  logic           [$bits(fanout_t)-1:0]  head_pick;
  logic           [$bits(fanout_t)-1:0]  victim_pick;
  logic           [        VICTIMS-1:0]  victim_head_onehot;
  owner_vec_t                            silent_any;
  owner_vec_t                            silent_many;
  logic                                  queue_any;
  logic                                  queue_many;
  owner_vec_t                            work_onehot_q;
  logic                                  work_send;
  fanout_t                               job_fanout;
  fanout_t                               job_fanout_rest;
  logic           [$clog2(OWNERS+1)-1:0] queue_count;

  logic                                  work_valid_q;
  fanout_t                               work_q;
  logic                                  candidate_valid;
  fanout_t                               candidate;
  logic                                  candidate_from_job;
  logic                                  target_found;
  logic                                  target_search_found;
  logic                                  work_found_q;
  logic                                  work_found_next;
  agent_vec_t                            target_onehot;
  logic           [  $clog2(AGENTS)-1:0] target_index;
  agent_vec_t                            candidate_rest;
  logic                                  send_slot_free;
  logic                                  send_load;
  logic                                  work_frees;
  logic                                  job_to_work;
  logic                                  job_sends_first;
  logic                                  job_single;
  logic                                  work_last_q;
  logic                                  work_last_next;
  logic                                  send_fire;
  logic                                  send_last;
  owner_vec_t                            send_hit;
  owner_vec_t                            job_send_hit;

  // expiries
  owner_vec_t                            expire_grant;
  logic           [   OWNER_INDEX_W-1:0] expire_index;
  logic                                  expire_valid;
  logic                                  expire_fire;
  logic                                  expire_push;
  logic                                  expire_is_resend;
  logic                                  expire_is_quarantine;
  agent_vec_t                            expire_silent;

  // answers
  logic                                  srsp_valid_q;
  srsp_t                                 srsp_q;
  logic                                  srsp_parity_ok_q;
  logic                                  srsp_duplicate_q;
  logic                                  srsp_quarantined_q;
  answer_decode_t                        srsp_decode_q;
  logic                                  srsp_answer;
  owner_vec_t                            srsp_taken;
  owner_vec_t                            srsp_duplicate;
  logic                                  srsp_expected;

  logic                                  din_valid_q;
  din_header_t                           din_q;
  answer_decode_t                        din_decode_q;
  logic                                  din_quarantined_q;
  logic                                  din_snoop_beat;
  logic                                  din_snoop_good;
  owner_vec_t                            din_taken;
  owner_vec_t                            din_duplicate;
  logic                                  din_expected;


  // done events
  owner_vec_t                            done_grant;
  logic           [   OWNER_INDEX_W-1:0] done_index;
  logic                                  done_grant_valid;

  // error events
  logic                                  srsp_parity_evt;
  logic                                  srsp_unexpected_evt;
  logic                                  srsp_duplicate_evt;
  logic                                  srsp_quarantine_evt;
  logic                                  din_parity_evt;
  logic                                  din_unexpected_evt;
  logic                                  din_duplicate_evt;
  logic                                  din_quarantine_evt;
  logic                                  quarantine_evt;
  logic                                  timeout_evt;
  logic                                  resend_evt;
  agent_t                                quarantine_agent;
  owner_t                                quarantine_owner;
  logic                                  evt_any;
  evt_t                                  evt_next;
  evt_count_t                            evt_raised           [     3];
  owner_vec_t                            expire_arb_grant;
  logic           [          OWNERS-1:0] silent_found;
  agent_vec_t     [          OWNERS-1:0] silent_onehot;
  logic           [  $clog2(AGENTS)-1:0] silent_first         [OWNERS];
  logic           [  $clog2(AGENTS)-1:0] quarantine_index;

  // Job arrival
  assign job_write = (dir_snp_job_valid ? owner_decode(dir_snp_job.owner) : '0) |
      (vic_snp_job_valid ? owner_decode(vic_snp_job.owner) : '0);
  assign job_has_targets = |dir_snp_job.targets;

  for (genvar owner = 0; owner < OWNERS; owner++) begin : gen_job
    if (owner >= TRACKERS) begin : gen_victim_owner
      assign job_in[owner] = vic_snp_job;
    end else begin : gen_tracker_owner
      assign job_in[owner] = dir_snp_job;
    end

    always_ff @(posedge clk) begin
      if (job_write[owner]) begin
        fwd_agent_q[owner] <= job_in[owner].fwd_agent;
        fwd_txn_q[owner]   <= job_in[owner].fwd_txn;
        job_line_q[owner]  <= job_in[owner].line;
      end
    end
  end

  // Fan-out queue of owner IDs
  // Each owner has at most one job or resend queued, because a resend is only
  // queued after the job's last snoop has left, so OWNERS entries never overflow.
  // The FIFO keeps that depth behind the head register below.
  assign queue_in_valid = queue_push || expire_push;
  assign queue_in_owner = queue_push ? dir_snp_job.owner : OWNER_W'(expire_index);

  lhn_fifo #(
      .WIDTH(OWNER_W),
      .DEPTH(OWNERS)
  ) u_job_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_push),
      .push_ready(queue_push_ready),
      .push_data (queue_in_owner),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop),
      .pop_data  (fifo_head),
      .count     (queue_count)
  );

  // Queue head register
  // The head of the queue is kept in flops as a one-hot owner, so the pick of the
  // next job's state starts at a register instead of behind the FIFO's read mux
  // and a decode. An entry goes straight to the head when the FIFO is empty, so
  // the order and the cycle an entry can leave are those of the FIFO alone.
  assign queue_head_free = !queue_head_valid_q || queue_pop;
  assign fifo_pop = queue_head_free && fifo_pop_valid;
  assign fifo_push = queue_in_valid && !(queue_head_free && !fifo_pop_valid);
  assign queue_head_next = fifo_pop_valid ? fifo_head : queue_in_owner;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_valid_q <= 1'b0;
    end else if (queue_head_free) begin
      queue_head_valid_q <= fifo_pop_valid || queue_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_head_free && (fifo_pop_valid || queue_in_valid)) begin
      queue_head_onehot_q <= owner_decode(queue_head_next);
    end
  end

  assign queue_pop_valid = queue_head_valid_q;

  lhn_fifo #(
      .WIDTH(OWNER_W),
      .DEPTH(VICTIMS)
  ) u_victim_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(victim_push),
      .push_ready(victim_push_ready),
      .push_data (vic_snp_job.owner),
      .pop_valid (victim_pop_valid),
      .pop_ready (victim_pop),
      .pop_data  (victim_head),
      .count     (victim_count)
  );

  assign victim_push = vic_snp_job_valid && (|vic_snp_job.targets);

  // The queue to pop next is known from registers alone, and the pop itself only
  // waits for the work register to free.
  assign victim_select = victim_pop_valid && (!queue_pop_valid || victim_turn_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_turn_q <= 1'b0;
    end else if (victim_pop || queue_pop) begin
      victim_turn_q <= queue_pop;
    end
  end

  // A queued job has sent nothing yet, so its pending vector is still the full
  // target list. A queued resend goes to the agents that are still silent.
  for (genvar owner = 0; owner < OWNERS; owner++) begin : gen_fanout
    assign owner_fanout[owner] = '{
            owner: OWNER_W'(owner),
            op: job_op_q[owner],
            attempt: attempt_q[owner],
            remaining: silent[owner],
            fwd_agent: fwd_agent_q[owner],
            fwd_txn: fwd_txn_q[owner],
            line: job_line_q[owner]
        };
    assign silent_any[owner] = |silent[owner];
    assign silent_many[owner] = two_or_more(silent[owner]);
  end

  // The job queue can hold any owner, and the victim queue only victim entries, so
  // the victim head picks from those alone.
  for (genvar entry = 0; entry < VICTIMS; entry++) begin : gen_victim_decode
    assign victim_head_onehot[entry] = victim_head == OWNER_W'(TRACKERS + entry);
  end

  always_comb begin
    head_pick = '0;
    for (int owner = 0; owner < OWNERS; owner++) begin
      head_pick = head_pick | (owner_fanout[owner] & {$bits(fanout_t){queue_head_onehot_q[owner]}});
    end
    victim_pick = '0;
    for (int entry = 0; entry < VICTIMS; entry++) begin
      victim_pick = victim_pick |
          (owner_fanout[TRACKERS+entry] & {$bits(fanout_t){victim_head_onehot[entry]}});
    end
  end

  assign queue_fanout = victim_select ? fanout_t'(victim_pick) : fanout_t'(head_pick);
  assign queue_any = victim_select ? |(victim_head_onehot & silent_any[TRACKERS+:VICTIMS]) :
      |(queue_head_onehot_q & silent_any);
  assign queue_many = victim_select ? |(victim_head_onehot & silent_many[TRACKERS+:VICTIMS]) :
      |(queue_head_onehot_q & silent_many);

  assign job_fanout = '{
          owner: dir_snp_job.owner,
          op: dir_snp_job.op,
          attempt: FIRST_ATTEMPT,
          remaining: dir_snp_job.targets,
          fwd_agent: dir_snp_job.fwd_agent,
          fwd_txn: dir_snp_job.fwd_txn,
          line: dir_snp_job.line
      };

  // A new job skips the queue and sends its first snoop at once when nothing
  // is ahead of it, which keeps the snoop unit to one cycle of latency.
  assign candidate_from_job = !work_valid_q && !queue_pop_valid && !victim_pop_valid &&
      dir_snp_job_valid && job_has_targets;
  assign candidate_valid = work_valid_q || candidate_from_job;
  assign candidate = work_valid_q ? work_q : job_fanout;

  lhn_ffs #(
      .N(AGENTS)
  ) u_target_ffs (
      .in    (candidate.remaining),
      .found (target_search_found),
      .onehot(target_onehot),
      .index (target_index)
  );

  assign candidate_rest  = candidate.remaining & ~target_onehot;

  // The work register keeps a flag for "any target left" beside the one for the
  // last target, so the send decision does not wait for the search.
  assign target_found    = work_valid_q ? work_found_q : job_has_targets;

  // A job that sent its first snoop on arrival keeps only the rest.
  assign job_sends_first = candidate_from_job && send_load;
  assign job_single      = !two_or_more(dir_snp_job.targets);

  always_comb begin
    job_fanout_rest = job_fanout;
    if (job_sends_first) begin
      job_fanout_rest.remaining = candidate_rest;
    end
  end
  assign send_slot_free = !snp_egr_snp_valid || egr_snp_snp_ready;
  assign send_load      = candidate_valid && send_slot_free;

  // A resend whose agents all answered while it was queued sends nothing.
  assign send_fire      = send_load && target_found;
  assign send_last      = candidate_from_job ? job_single : work_last_q;

  // Sends of an open job and the first send of an arriving job reach the owners
  // apart. The owner takes the second with the job itself, so the job's target
  // check stays off the owners' answer counters.
  assign work_send      = work_found_q && send_slot_free;
  assign send_hit       = work_onehot_q & {OWNERS{work_send}};
  assign job_send_hit   = (send_fire && candidate_from_job) ?
      owner_decode(dir_snp_job.owner) : '0;

  // The work register keeps a flag for "one target left", so the end of a job
  // is known without waiting for the target search.
  assign work_frees     = !work_valid_q || (send_slot_free && work_last_q);
  assign victim_pop     = victim_select && work_frees;
  assign queue_pop      = queue_pop_valid && work_frees && !victim_select;
  assign job_to_work    = dir_snp_job_valid && job_has_targets && !queue_pop_valid &&
      !victim_pop_valid && work_frees;
  assign queue_push     = dir_snp_job_valid && job_has_targets && !job_to_work;

  always_comb begin
    if (work_valid_q && !work_frees) begin
      work_last_next = !three_or_more(work_q.remaining);
    end else if (queue_pop || victim_pop) begin
      work_last_next = !queue_many;
    end else if (job_sends_first) begin
      work_last_next = !three_or_more(dir_snp_job.targets);
    end else begin
      work_last_next = job_single;
    end
  end

  always_comb begin
    if (work_valid_q && !work_frees) begin
      work_found_next = two_or_more(work_q.remaining);
    end else if (queue_pop || victim_pop) begin
      work_found_next = queue_any;
    end else begin
      work_found_next = !job_sends_first || !job_single;
    end
  end

  // The flag is cleared when the work register empties, so that it alone can gate
  // the send strobe toward the owners.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_found_q <= 1'b0;
    end else if ((work_valid_q && !work_frees && send_load) || queue_pop || victim_pop ||
                 job_to_work) begin
      work_found_q <= work_found_next;
    end else if (work_frees) begin
      work_found_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_valid_q <= 1'b0;
      work_last_q  <= 1'b0;
    end else begin
      work_valid_q <= work_valid_q ? !work_frees || queue_pop || victim_pop || job_to_work
                                   : queue_pop || victim_pop ||
                                     (job_to_work && !(job_sends_first && job_single));
      if ((work_valid_q && !work_frees && send_load) || queue_pop || victim_pop || job_to_work)
      begin
        work_last_q <= work_last_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (work_valid_q && !work_frees) begin
      if (send_load) begin
        work_q.remaining <= candidate_rest;
      end
    end else if (queue_pop || victim_pop) begin
      work_q <= queue_fanout;
    end else if (job_to_work) begin
      work_q <= job_fanout_rest;
    end
  end

  // The owner of the work register as one-hot, so a send reaches its owner through
  // one gate
  always_ff @(posedge clk) begin
    if (queue_pop || victim_pop) begin
      work_onehot_q <= victim_select ? owner_decode(victim_head) : queue_head_onehot_q;
    end else if (job_to_work) begin
      work_onehot_q <= owner_decode(dir_snp_job.owner);
    end
  end

  // Snoop output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_egr_snp_valid <= 1'b0;
    end else if (send_slot_free) begin
      snp_egr_snp_valid <= candidate_valid && target_found;
    end
  end

  always_ff @(posedge clk) begin
    if (send_load) begin
      snp_egr_snp.op        <= candidate.op;
      snp_egr_snp.dest      <= AGENT_W'(target_index);
      snp_egr_snp.owner     <= candidate.owner;
      snp_egr_snp.attempt   <= candidate.attempt;
      snp_egr_snp.line      <= candidate.line;
      snp_egr_snp.fwd_agent <= candidate.fwd_agent;
      snp_egr_snp.fwd_txn   <= candidate.fwd_txn;
    end
  end

  // Answer registers
  // Parity and the owner and agent decodes are done at the port, so the cycle
  // after only has to look at each owner's own pending vector.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srsp_valid_q <= 1'b0;
      din_valid_q  <= 1'b0;
    end else begin
      srsp_valid_q <= srsp_fire;
      din_valid_q  <= din_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (srsp_fire) begin
      srsp_q <= srsp_msg.srsp;
      srsp_parity_ok_q <= srsp_msg.parity == ^srsp_msg.srsp;
      srsp_decode_q.owner <= owner_decode(srsp_msg.srsp.owner);
      srsp_decode_q.agent <= agent_decode(srsp_msg.srsp.src);
      srsp_quarantined_q <= |(agent_decode(srsp_msg.srsp.src) & ras_snp_quarantine);
      // An agent that answers one snoop on both channels in the same cycle has
      // sent a duplicate. The data beat is kept and the response is dropped.
      srsp_duplicate_q       <= din_fire && din_msg.din.kind inside {DIN_SNOOP, DIN_SNOOP_FWD} &&
          din_msg.header_parity == din_header_parity(
          din_msg.din
      ) && din_msg.din.owner == srsp_msg.srsp.owner && din_msg.din.src == srsp_msg.srsp.src &&
          din_msg.din.attempt == srsp_msg.srsp.attempt;
    end
  end

  always_ff @(posedge clk) begin
    if (din_fire) begin
      din_q.kind         <= din_msg.din.kind;
      din_q.src          <= din_msg.din.src;
      din_q.owner        <= din_msg.din.owner;
      din_q.attempt      <= din_msg.din.attempt;
      din_q.beat         <= din_msg.din.beat;
      din_q.parity_ok    <= din_msg.header_parity == din_header_parity(din_msg.din);
      din_decode_q.owner <= owner_decode(din_msg.din.owner);
      din_decode_q.agent <= agent_decode(din_msg.din.src);
      din_quarantined_q  <= |(agent_decode(din_msg.din.src) & ras_snp_quarantine);
    end
  end

  // Snoop-response check
  // Answers from quarantined agents are dropped before they reach an owner.
  assign srsp_answer = srsp_valid_q && srsp_parity_ok_q && !srsp_quarantined_q &&
      srsp_q.op != SRSP_COMP_ACK && !srsp_duplicate_q;
  assign srsp_expected = |srsp_taken;

  // CompAck goes straight to the tracker, which checks it against its entry.
  assign snp_trk_compack_valid = srsp_valid_q && srsp_parity_ok_q && !srsp_quarantined_q &&
      srsp_q.op == SRSP_COMP_ACK;
  assign snp_trk_compack_owner = srsp_q.owner;
  assign snp_trk_compack_agent = srsp_q.src;

  // Data-in check
  // DIN_WRITE beats belong to the tracker, which also logs their header errors.
  assign din_snoop_beat = din_valid_q && din_q.kind != DIN_WRITE;
  assign din_snoop_good = din_snoop_beat && din_q.parity_ok && !din_quarantined_q &&
      din_q.kind inside {DIN_SNOOP, DIN_SNOOP_FWD};
  assign din_expected = |din_taken;
  assign snp_lb_din_accept = din_expected;

  // Owners
  for (genvar owner = 0; owner < OWNERS; owner++) begin : gen_owner
    lhn_snoop_owner u_owner (
        .clk              (clk),
        .rst_n            (rst_n),
        .job_write        (job_write[owner]),
        .job_op           (job_in[owner].op),
        .job_targets      (job_in[owner].targets),
        .job_send         (job_send_hit[owner]),
        .send_valid       (send_hit[owner]),
        .send_attempt     (work_q.attempt),
        .send_last        (send_last),
        .timeout          (ras_snp_timeout),
        .srsp_valid       (srsp_answer && srsp_decode_q.owner[owner]),
        .srsp_op          (srsp_q.op),
        .srsp_agent       (srsp_decode_q.agent),
        .srsp_attempt     (srsp_q.attempt),
        .din_valid        (din_snoop_good && din_decode_q.owner[owner]),
        .din_kind         (din_q.kind),
        .din_beat         (din_q.beat),
        .din_agent        (din_decode_q.agent),
        .din_attempt      (din_q.attempt),
        .quarantine       (ras_snp_quarantine),
        .expire_grant     (expire_grant[owner]),
        .done_grant       (done_grant[owner]),
        .expired          (expired[owner]),
        .expire_resend    (expire_resend[owner]),
        .expire_quarantine(expire_quarantine[owner]),
        .done_ready       (done_ready_q[owner]),
        .pending          (pending_q[owner]),
        .silent           (silent[owner]),
        .attempt          (attempt_q[owner]),
        .op               (job_op_q[owner]),
        .srsp_taken       (srsp_taken[owner]),
        .srsp_duplicate   (srsp_duplicate[owner]),
        .din_taken        (din_taken[owner]),
        .din_duplicate    (din_duplicate[owner]),
        .got_data         (got_data_q[owner]),
        .fwd_done         (fwd_done_q[owner]),
        .no_copy          (no_copy_q[owner]),
        .lost             (lost_q[owner])
    );
  end

  // Expiries, one per cycle
  // A resend needs the queue's push port, which a new job of the same cycle has.
  lhn_rr_arb #(
      .N(OWNERS)
  ) u_expire_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (expired),
      .advance    (expire_fire),
      .grant      (expire_arb_grant),
      .grant_index(expire_index),
      .grant_valid(expire_valid)
  );

  assign expire_is_resend     = |(expire_arb_grant & expire_resend);
  assign expire_is_quarantine = |(expire_arb_grant & expire_quarantine);
  assign expire_fire          = expire_valid && !(expire_is_resend && queue_push);
  assign expire_push          = expire_fire && expire_is_resend;
  assign expire_grant         = expire_fire ? expire_arb_grant : '0;

  // Every owner finds its lowest silent agent beside the arbiter, so only that index
  // passes the grant mux on its way to the event record.
  for (genvar owner = 0; owner < OWNERS; owner++) begin : gen_silent_first
    lhn_ffs #(
        .N(AGENTS)
    ) u_silent_ffs (
        .in    (silent[owner]),
        .found (silent_found[owner]),
        .onehot(silent_onehot[owner]),
        .index (silent_first[owner])
    );
  end

  always_comb begin
    expire_silent    = '0;
    quarantine_index = '0;
    for (int owner = 0; owner < OWNERS; owner++) begin
      expire_silent    = expire_silent | (silent[owner] & {AGENTS{expire_arb_grant[owner]}});
      quarantine_index = quarantine_index |
          (silent_first[owner] & {$clog2(AGENTS){expire_arb_grant[owner]}});
    end
  end

  assign quarantine_agent = AGENT_W'(quarantine_index);
  assign quarantine_owner = OWNER_W'(expire_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_ras_quarantine_valid <= 1'b0;
    end else begin
      snp_ras_quarantine_valid <= expire_fire && expire_is_quarantine;
    end
  end

  always_ff @(posedge clk) begin
    if (expire_fire && expire_is_quarantine) begin
      snp_ras_quarantine <= expire_silent;
    end
  end

  // Done events, one per cycle
  // Summary bits of an answer in the drain cycle land one cycle before the
  // owner can be picked, so the event always carries them.
  lhn_rr_arb #(
      .N(OWNERS)
  ) u_done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (done_ready_q),
      .advance    (done_grant_valid),
      .grant      (done_grant),
      .grant_index(done_index),
      .grant_valid(done_grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_trk_done_valid <= 1'b0;
    end else begin
      snp_trk_done_valid <= done_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (done_grant_valid) begin
      snp_trk_done.owner    <= OWNER_W'(done_index);
      snp_trk_done.got_data <= |(got_data_q & done_grant);
      snp_trk_done.fwd_done <= |(fwd_done_q & done_grant);
      snp_trk_done.no_copy  <= |(no_copy_q & done_grant);
      snp_trk_done.lost     <= |(lost_q & done_grant);
    end
  end

  // Error events
  // The record keeps the most severe event of the cycle: a quarantine, then header
  // parity, then the data-in answer, then the snoop response. The strobes count all.
  assign din_parity_evt = din_snoop_beat && !din_q.parity_ok;
  assign din_quarantine_evt = din_snoop_beat && din_q.parity_ok && din_quarantined_q;
  assign din_duplicate_evt = din_snoop_good && !din_expected && |din_duplicate;
  assign din_unexpected_evt = din_snoop_beat && din_q.parity_ok && !din_quarantined_q &&
      !din_expected && !(|din_duplicate);
  assign srsp_parity_evt = srsp_valid_q && !srsp_parity_ok_q;
  assign srsp_quarantine_evt = srsp_valid_q && srsp_parity_ok_q && srsp_quarantined_q;
  assign srsp_duplicate_evt = (srsp_answer && !srsp_expected && |srsp_duplicate) ||
      (srsp_valid_q && srsp_parity_ok_q && !srsp_quarantined_q && srsp_q.op != SRSP_COMP_ACK &&
       srsp_duplicate_q);
  assign srsp_unexpected_evt = srsp_answer && !srsp_expected && !(|srsp_duplicate);
  // A quarantine expiry is never a resend, so it fires whatever the queue does
  assign quarantine_evt = expire_is_quarantine;
  assign timeout_evt = expire_fire;
  assign resend_evt = expire_fire && expire_is_resend;
  assign evt_any = quarantine_evt || din_parity_evt || srsp_parity_evt || din_quarantine_evt ||
      din_duplicate_evt || din_unexpected_evt || srsp_quarantine_evt || srsp_duplicate_evt ||
      srsp_unexpected_evt;

  always_comb begin
    evt_next = '0;
    if (quarantine_evt) begin
      evt_next.kind  = EVT_QUARANTINE;
      evt_next.agent = quarantine_agent;
      evt_next.owner = quarantine_owner;
    end else if (din_parity_evt || (!srsp_parity_evt &&
                 (din_quarantine_evt || din_duplicate_evt || din_unexpected_evt))) begin
      evt_next.kind = din_parity_evt ? EVT_DIN_HEADER_PARITY :
          din_quarantine_evt ? EVT_QUARANTINE_DROP :
          din_duplicate_evt ? EVT_SNOOP_DUPLICATE : EVT_SNOOP_UNEXPECTED;
      evt_next.agent = din_q.src;
      evt_next.owner = din_q.owner;
      evt_next.detail = din_q.kind;
      evt_next.syndrome = 8'({1'b1, din_q.attempt});
    end else begin
      evt_next.kind = srsp_parity_evt ? EVT_SRSP_PARITY :
          srsp_quarantine_evt ? EVT_QUARANTINE_DROP :
          srsp_duplicate_evt ? EVT_SNOOP_DUPLICATE : EVT_SNOOP_UNEXPECTED;
      evt_next.agent = srsp_q.src;
      evt_next.owner = srsp_q.owner;
      evt_next.detail = srsp_q.op;
      evt_next.syndrome = 8'(srsp_q.attempt);
    end
  end

  always_comb begin
    evt_raised                           = '{default: '0};
    evt_raised[0][EVT_SRSP_PARITY]       = srsp_parity_evt;
    evt_raised[0][EVT_QUARANTINE_DROP]   = srsp_quarantine_evt;
    evt_raised[0][EVT_SNOOP_DUPLICATE]   = srsp_duplicate_evt;
    evt_raised[0][EVT_SNOOP_UNEXPECTED]  = srsp_unexpected_evt;
    evt_raised[1][EVT_DIN_HEADER_PARITY] = din_parity_evt;
    evt_raised[1][EVT_QUARANTINE_DROP]   = din_quarantine_evt;
    evt_raised[1][EVT_SNOOP_DUPLICATE]   = din_duplicate_evt;
    evt_raised[1][EVT_SNOOP_UNEXPECTED]  = din_unexpected_evt;
    evt_raised[2][EVT_SNOOP_TIMEOUT]     = timeout_evt;
    evt_raised[2][EVT_SNOOP_RESEND]      = resend_evt;
    evt_raised[2][EVT_QUARANTINE]        = quarantine_evt;
  end

  lhn_evt_merge #(
      .N(3)
  ) u_evt_merge (
      .clk     (clk),
      .rst_n   (rst_n),
      .raised  (evt_raised),
      .strobe_q(snp_ras_evt_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_ras_evt_valid <= 1'b0;
    end else begin
      snp_ras_evt_valid <= evt_any;
    end
  end

  always_ff @(posedge clk) begin
    if (evt_any) begin
      snp_ras_evt <= evt_next;
    end
  end

  // Data and payload parity of data-in are the line buffer's.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{din_msg.payload_parity, din_msg.din.poison, din_msg.din.mask,
                           din_msg.din.data, queue_push_ready, queue_count, silent_found,
                           silent_onehot, victim_push_ready, victim_count, target_search_found};
  // verilator lint_on UNUSEDSIGNAL

endmodule
