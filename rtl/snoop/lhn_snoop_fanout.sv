// Snoop fan-out. Every owner ID with a job or resend to send has one flag, and a
// round-robin pick moves one flagged owner at a time into a registered one-hot head.
// The head's job is copied into the work register, which sends one snoop per cycle
// in ascending agent order, and a new job that finds nothing ahead sends its first
// snoop in the cycle it arrives. An owner whose job has settled loses its flag, its
// place in the head and the rest of its fan-out, so it sends nothing more.
module lhn_snoop_fanout
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // jobs
    input logic                  dir_snp_job_valid,
    input snp_job_t              dir_snp_job,
    input logic                  vic_snp_job_valid,
    input snp_job_t              vic_snp_job,
    input logic     [OWNERS-1:0] job_write,

    // owner state
    input agent_vec_t              silent  [OWNERS],
    input snp_op_e                 job_op  [OWNERS],
    input attempt_t                attempt [OWNERS],
    input logic       [OWNERS-1:0] settled,
    input logic       [OWNERS-1:0] resend,

    // snoops toward egress
    output logic snp_egr_snp_valid,
    input  logic egr_snp_snp_ready,
    output snp_t snp_egr_snp,

    // sends toward the owners
    output logic     [OWNERS-1:0] send_hit,
    output logic     [OWNERS-1:0] job_send_hit,
    output attempt_t              send_attempt,
    output logic                  send_last
);

  localparam attempt_t FIRST_ATTEMPT = '0;
  localparam int OWNER_INDEX_W = (OWNERS > 1) ? $clog2(OWNERS) : 1;

  typedef struct packed {
    owner_t     owner;
    snp_op_e    op;
    attempt_t   attempt;
    agent_vec_t remaining;
    agent_t     fwd_agent;
    txn_t       fwd_txn;
    line_t      line;
  } fanout_t;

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

  // job fields
  agent_t                            fwd_agent_q          [OWNERS];
  txn_t                              fwd_txn_q            [OWNERS];
  line_t                             job_line_q           [OWNERS];
  logic                              job_has_targets;
  snp_job_t                          job_in               [OWNERS];

  // send flags and head
  owner_vec_t                        want_q;
  owner_vec_t                        want_set;
  owner_vec_t                        dir_set;
  owner_vec_t                        victim_set;
  owner_vec_t                        set_first;
  owner_vec_t                        head_take;
  logic                              resend_any;
  logic                              set_any;
  owner_vec_t                        pick_request;
  owner_vec_t                        pick_grant;
  logic       [ OWNER_INDEX_W-1:0]   pick_index;
  logic                              pick_valid;
  logic                              queue_push;
  logic                              victim_push;
  logic                              queue_pop;
  logic                              queue_head_free;
  logic                              queue_head_void;
  logic                              queue_head_valid_q;
  owner_vec_t                        queue_head_onehot_q;

  // fan-out
  fanout_t                           queue_fanout;
  fanout_t                           owner_fanout         [OWNERS];
  logic       [$bits(fanout_t)-1:0]  head_pick;
  owner_vec_t                        silent_any;
  owner_vec_t                        silent_many;
  logic                              queue_any;
  logic                              queue_many;
  owner_vec_t                        work_onehot_q;
  logic                              work_send;
  logic                              work_void;
  fanout_t                           job_fanout;
  fanout_t                           job_fanout_rest;

  logic                              work_valid_q;
  fanout_t                           work_q;
  logic                              candidate_valid;
  fanout_t                           candidate;
  logic                              candidate_from_job;
  logic                              target_found;
  logic                              target_search_found;
  logic                              work_found_q;
  logic                              work_found_next;
  agent_vec_t                        target_onehot;
  logic       [$clog2(AGENTS)-1:0]   target_index;
  agent_vec_t                        candidate_rest;
  logic                              send_slot_free;
  logic                              send_load;
  logic                              work_frees;
  logic                              job_to_work;
  logic                              job_sends_first;
  logic                              job_single;
  logic                              work_last_q;
  logic                              work_last_next;
  logic                              send_fire;

  // Job fields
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

  // Send flags
  // An owner is flagged by a job that cannot send at once, by a victim job, or by a
  // resend. The owner's own rules allow none of these while its last one is still
  // waiting, so a flag is never set twice and never overflows. A settled owner is
  // left out of the pick and loses its flag.
  assign victim_push = vic_snp_job_valid && (|vic_snp_job.targets);
  assign dir_set = queue_push ? owner_decode(dir_snp_job.owner) : '0;
  assign victim_set = victim_push ? owner_decode(vic_snp_job.owner) : '0;
  assign want_set = dir_set | victim_set | resend;
  assign pick_request = want_q & ~settled;

  lhn_rr_arb #(
      .N(OWNERS)
  ) u_pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pick_request),
      .advance    (queue_head_free),
      .grant      (pick_grant),
      .grant_index(pick_index),
      .grant_valid(pick_valid)
  );

  // The pick sees only the flags, so the new job's decode does not pass through it.
  // When no flag waits, the head takes one of the cycle's new entries directly, so
  // an entry that finds the queue empty waits no longer than behind a FIFO.
  assign resend_any = |resend;
  assign set_any = resend_any || queue_push || victim_push;
  assign set_first = resend_any ? resend : queue_push ? dir_set : victim_set;
  assign head_take = pick_valid ? pick_grant : set_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_q <= '0;
    end else begin
      want_q <= (pick_request | want_set) & ~(queue_head_free ? head_take : '0);
    end
  end

  // Queue head register
  // The head is kept in flops as a one-hot owner, so the copy of its job into the
  // work register starts at a register instead of behind the pick.
  assign queue_head_void = |(queue_head_onehot_q & settled);
  assign queue_head_free = !queue_head_valid_q || queue_pop || queue_head_void;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_valid_q <= 1'b0;
    end else if (queue_head_free) begin
      queue_head_valid_q <= pick_valid || set_any;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_head_free && (pick_valid || set_any)) begin
      queue_head_onehot_q <= head_take;
    end
  end

  // A queued job has sent nothing yet, so its pending vector is still the full
  // target list. A queued resend goes to the agents that are still silent.
  for (genvar owner = 0; owner < OWNERS; owner++) begin : gen_fanout
    assign owner_fanout[owner] = '{
            owner: OWNER_W'(owner),
            op: job_op[owner],
            attempt: attempt[owner],
            remaining: silent[owner],
            fwd_agent: fwd_agent_q[owner],
            fwd_txn: fwd_txn_q[owner],
            line: job_line_q[owner]
        };
    assign silent_any[owner] = |silent[owner];
    assign silent_many[owner] = two_or_more(silent[owner]);
  end

  always_comb begin
    head_pick = '0;
    for (int owner = 0; owner < OWNERS; owner++) begin
      head_pick = head_pick | (owner_fanout[owner] & {$bits(fanout_t){queue_head_onehot_q[owner]}});
    end
  end

  assign queue_fanout = fanout_t'(head_pick);
  assign queue_any = |(queue_head_onehot_q & silent_any);
  assign queue_many = |(queue_head_onehot_q & silent_many);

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
  // is ahead of it, which keeps the snoop unit to one cycle of latency. Every
  // flagged owner implies a valid head, so the head alone says whether the queue
  // is empty.
  assign candidate_from_job = !work_valid_q && !queue_head_valid_q && dir_snp_job_valid &&
      job_has_targets;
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
  assign send_attempt   = work_q.attempt;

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
  assign queue_pop      = queue_head_valid_q && work_frees;
  assign job_to_work    = dir_snp_job_valid && job_has_targets && !queue_head_valid_q &&
      work_frees;
  assign queue_push     = dir_snp_job_valid && job_has_targets && !job_to_work;

  // The owner of a fan-out that settles may still send in the cycle its settled flag
  // rises, and the rest of the fan-out is dropped at the end of it.
  assign work_void      = |(work_onehot_q & settled);

  always_comb begin
    if (work_valid_q && !work_frees) begin
      work_last_next = !three_or_more(work_q.remaining);
    end else if (queue_pop) begin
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
    end else if (queue_pop) begin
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
    end else if (work_valid_q && !work_frees && work_void) begin
      work_found_q <= 1'b0;
    end else if ((work_valid_q && !work_frees && send_load) || queue_pop || job_to_work) begin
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
      if (work_valid_q && !work_frees) begin
        work_valid_q <= !work_void;
      end else begin
        work_valid_q <= queue_pop || (job_to_work && !(job_sends_first && job_single));
      end
      if ((work_valid_q && !work_frees && send_load) || queue_pop || job_to_work) begin
        work_last_q <= work_last_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (work_valid_q && !work_frees) begin
      if (send_load) begin
        work_q.remaining <= candidate_rest;
      end
    end else if (queue_pop) begin
      work_q <= queue_fanout;
    end else if (job_to_work) begin
      work_q <= job_fanout_rest;
    end
  end

  // The owner of the work register as one-hot, so a send reaches its owner through
  // one gate
  always_ff @(posedge clk) begin
    if (queue_pop) begin
      work_onehot_q <= queue_head_onehot_q;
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

  // verilator lint_off UNUSEDSIGNAL
  logic unused_pick;
  assign unused_pick = ^{pick_index, target_search_found};
  // verilator lint_on UNUSEDSIGNAL

endmodule
