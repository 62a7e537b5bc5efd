// Snoop fan-out and answer collector.
// Every owner ID keeps its answer state in lhn_snoop_owner, and its job is sent by
// lhn_snoop_fanout one snoop per cycle in ascending agent order. A timeout that
// expires with silent agents flags a resend of the job at the next attempt, and after
// the last attempt the silent agents are quarantined (lhn_snoop_expire). The owner
// gets exactly one done event once the job has settled.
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

  // per-owner job state, the pending vectors are read by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  agent_vec_t                          pending_q         [OWNERS];
  // verilator lint_on UNUSEDSIGNAL
  agent_vec_t                          silent            [OWNERS];
  snp_op_e                             job_op_q          [OWNERS];
  attempt_t                            attempt_q         [OWNERS];
  owner_vec_t                          got_data_q;
  owner_vec_t                          fwd_done_q;
  owner_vec_t                          no_copy_q;
  owner_vec_t                          lost_q;
  owner_vec_t                          done_ready_q;
  owner_vec_t                          expired;
  owner_vec_t                          expire_resend;
  owner_vec_t                          expire_quarantine;
  owner_vec_t                          job_write;
  snp_job_t                            job_in            [OWNERS];

  // fan-out
  owner_vec_t                          send_hit;
  owner_vec_t                          job_send_hit;
  attempt_t                            send_attempt;
  logic                                send_last;

  // expiries
  owner_vec_t                          expire_grant;
  owner_vec_t                          resend;
  logic                                expire_fire;
  logic                                expire_is_resend;
  logic                                expire_is_quarantine;
  logic       [   OWNER_INDEX_W-1:0]   expire_index;
  agent_t                              quarantine_agent;

  // answers
  owner_vec_t                          srsp_valid;
  srsp_op_e                            srsp_op;
  agent_vec_t                          srsp_agent;
  attempt_t                            srsp_attempt;
  owner_vec_t                          din_valid;
  din_kind_e                           din_kind;
  logic                                din_beat;
  agent_vec_t                          din_agent;
  attempt_t                            din_attempt;
  owner_vec_t                          srsp_taken;
  owner_vec_t                          srsp_duplicate;
  owner_vec_t                          din_taken;
  owner_vec_t                          din_duplicate;

  // done events
  owner_vec_t                          done_grant;
  logic       [   OWNER_INDEX_W-1:0]   done_index;
  logic                                done_grant_valid;

  // error events
  logic                                answer_evt_valid;
  evt_t                                answer_evt;
  logic                                quarantine_evt;
  logic                                evt_any;
  evt_t                                evt_next;
  evt_count_t                          evt_raised        [3];

  // Job arrival
  assign job_write = (dir_snp_job_valid ? owner_decode(dir_snp_job.owner) : '0) |
      (vic_snp_job_valid ? owner_decode(vic_snp_job.owner) : '0);

  for (genvar owner = 0; owner < OWNERS; owner++) begin : gen_job
    if (owner >= TRACKERS) begin : gen_victim_owner
      assign job_in[owner] = vic_snp_job;
    end else begin : gen_tracker_owner
      assign job_in[owner] = dir_snp_job;
    end
  end

  // Fan-out
  // A settled owner's queued send and the rest of its fan-out are dropped.
  lhn_snoop_fanout u_fanout (
      .clk              (clk),
      .rst_n            (rst_n),
      .dir_snp_job_valid(dir_snp_job_valid),
      .dir_snp_job      (dir_snp_job),
      .vic_snp_job_valid(vic_snp_job_valid),
      .vic_snp_job      (vic_snp_job),
      .job_write        (job_write),
      .silent           (silent),
      .job_op           (job_op_q),
      .attempt          (attempt_q),
      .settled          (done_ready_q),
      .resend           (resend),
      .snp_egr_snp_valid(snp_egr_snp_valid),
      .egr_snp_snp_ready(egr_snp_snp_ready),
      .snp_egr_snp      (snp_egr_snp),
      .send_hit         (send_hit),
      .job_send_hit     (job_send_hit),
      .send_attempt     (send_attempt),
      .send_last        (send_last)
  );

  // Answers
  lhn_snoop_answer u_answer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .srsp_fire            (srsp_fire),
      .srsp_msg             (srsp_msg),
      .din_fire             (din_fire),
      .din_msg              (din_msg),
      .ras_snp_quarantine   (ras_snp_quarantine),
      .snp_lb_din_accept    (snp_lb_din_accept),
      .snp_trk_compack_valid(snp_trk_compack_valid),
      .snp_trk_compack_owner(snp_trk_compack_owner),
      .snp_trk_compack_agent(snp_trk_compack_agent),
      .srsp_valid           (srsp_valid),
      .srsp_op              (srsp_op),
      .srsp_agent           (srsp_agent),
      .srsp_attempt         (srsp_attempt),
      .din_valid            (din_valid),
      .din_kind             (din_kind),
      .din_beat             (din_beat),
      .din_agent            (din_agent),
      .din_attempt          (din_attempt),
      .srsp_taken           (srsp_taken),
      .srsp_duplicate       (srsp_duplicate),
      .din_taken            (din_taken),
      .din_duplicate        (din_duplicate),
      .evt_valid            (answer_evt_valid),
      .evt                  (answer_evt),
      .srsp_raised          (evt_raised[0]),
      .din_raised           (evt_raised[1])
  );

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
        .send_attempt     (send_attempt),
        .send_last        (send_last),
        .timeout          (ras_snp_timeout),
        .srsp_valid       (srsp_valid[owner]),
        .srsp_op          (srsp_op),
        .srsp_agent       (srsp_agent),
        .srsp_attempt     (srsp_attempt),
        .din_valid        (din_valid[owner]),
        .din_kind         (din_kind),
        .din_beat         (din_beat),
        .din_agent        (din_agent),
        .din_attempt      (din_attempt),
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
  lhn_snoop_expire u_expire (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .expired                 (expired),
      .expire_resend           (expire_resend),
      .expire_quarantine       (expire_quarantine),
      .silent                  (silent),
      .expire_grant            (expire_grant),
      .resend                  (resend),
      .expire_fire             (expire_fire),
      .expire_is_resend        (expire_is_resend),
      .expire_is_quarantine    (expire_is_quarantine),
      .expire_index            (expire_index),
      .quarantine_agent        (quarantine_agent),
      .snp_ras_quarantine_valid(snp_ras_quarantine_valid),
      .snp_ras_quarantine      (snp_ras_quarantine)
  );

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
  // The record keeps the most severe event of the cycle, a quarantine ahead of the
  // answer events. The strobes count all.
  assign quarantine_evt = expire_is_quarantine;
  assign evt_any = quarantine_evt || answer_evt_valid;

  always_comb begin
    evt_next = answer_evt;
    if (quarantine_evt) begin
      evt_next       = '0;
      evt_next.kind  = EVT_QUARANTINE;
      evt_next.agent = quarantine_agent;
      evt_next.owner = OWNER_W'(expire_index);
    end
  end

  always_comb begin
    evt_raised[2]                    = '0;
    evt_raised[2][EVT_SNOOP_TIMEOUT] = expire_fire;
    evt_raised[2][EVT_SNOOP_RESEND]  = expire_is_resend;
    evt_raised[2][EVT_QUARANTINE]    = quarantine_evt;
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

endmodule
