// Snoop state of one home ID: the job's targets, the agents still pending, the agents
// whose no-data answer is held until every attempt is answered, the latest attempt,
// the number of unanswered snoops per attempt and the timeout. The job is settled when
// no agent is silent and no attempt has unanswered snoops, when a pending agent was
// quarantined, or when the timeout of attempt 3 expires. An earlier expiry that finds
// nobody silent but an answer held or an attempt unanswered sends nothing, and
// advances the attempt and restarts the timer instead, because an answer may still be
// on its way and must not reach the next job of the home ID.
module lhn_snoop_owner
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job and sends
    input logic              job_write,
    input snp_op_e           job_op,
    input agent_vec_t        job_targets,
    input logic              job_send,
    input logic              send_valid,
    input attempt_t          send_attempt,
    input logic              send_last,
    input logic       [15:0] timeout,

    // answers for this home ID, already checked for parity and quarantine
    input logic       srsp_valid,
    input srsp_op_e   srsp_op,
    input agent_vec_t srsp_agent,
    input attempt_t   srsp_attempt,
    input logic       din_valid,
    input din_kind_e  din_kind,
    input logic       din_beat,
    input agent_vec_t din_agent,
    input attempt_t   din_attempt,

    input agent_vec_t quarantine,

    // expiry and done
    input  logic expire_grant,
    input  logic done_grant,
    output logic expired,
    output logic expire_resend,
    output logic expire_quarantine,
    output logic done_ready,

    // state toward the fan-out and the answer check
    output agent_vec_t pending,
    output agent_vec_t silent,
    output attempt_t   attempt,
    output snp_op_e    op,
    output logic       srsp_taken,
    output logic       srsp_duplicate,
    output logic       din_taken,
    output logic       din_duplicate,

    // summary
    output logic got_data,
    output logic fwd_done,
    output logic no_copy,
    output logic lost
);

  localparam int ATTEMPTS = 2 ** ATTEMPT_W;
  localparam int OUT_W = $clog2(AGENTS + 1) + 1;
  localparam attempt_t LAST_ATTEMPT = attempt_t'(ATTEMPTS - 1);

  typedef logic [OUT_W-1:0] out_count_t;

  logic              active_q;
  agent_vec_t        pending_q;
  agent_vec_t        held_q;
  attempt_t          attempt_q;
  snp_op_e           op_q;
  out_count_t        out_q            [ATTEMPTS];
  out_count_t        out_next         [ATTEMPTS];
  logic       [15:0] timer_q;
  logic              running_q;
  logic              expired_q;
  logic              done_ready_q;
  logic              got_data_q;
  logic              fwd_done_q;
  logic              no_copy_q;
  logic              lost_q;
  logic              quarantined_q;
  agent_vec_t        targets_q;
  logic              first_beat_q;
  logic              outstanding_q;

  logic              data_job;
  logic              forward_job;
  logic              srsp_pending;
  logic              din_pending;
  logic              srsp_in_range;
  logic              din_in_range;
  logic              srsp_target;
  logic              din_target;
  logic              srsp_no_data;
  logic              srsp_final;
  logic              din_final;
  agent_vec_t        final_clear;
  agent_vec_t        held_set;
  agent_vec_t        quarantine_hit;
  agent_vec_t        pending_next;
  agent_vec_t        held_next;
  logic              outstanding_next;
  logic              settle;
  logic              expire_settle;
  logic              expire_wait;
  logic              first_beat_next;
  logic              beat_missing;
  logic              answer_missing;

  assign data_job = op_q inside {SNP_RECALL, SNP_FWD_SHARED, SNP_FWD_UNIQUE};
  assign forward_job = op_q inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE};

  // Answer classes
  assign srsp_in_range = active_q && srsp_attempt <= attempt_q;
  assign din_in_range = active_q && din_attempt <= attempt_q;
  assign srsp_pending = |(pending_q & srsp_agent);
  assign din_pending = |(pending_q & din_agent);
  assign srsp_taken = srsp_valid && srsp_in_range && srsp_pending;
  assign din_taken = din_valid && din_in_range && din_pending;
  assign srsp_target = |(targets_q & srsp_agent);
  assign din_target = |(targets_q & din_agent);
  assign srsp_duplicate = srsp_valid && srsp_in_range && srsp_target && !srsp_pending &&
      out_q[srsp_attempt] != '0;
  assign din_duplicate = din_valid && din_in_range && din_target && !din_pending &&
      out_q[din_attempt] != '0;

  // A no-data answer to a recall or forward after a resend is held, because an
  // earlier attempt may still bring the dirty data.
  assign srsp_no_data = srsp_op inside {SRSP_INV_ACK, SRSP_NO_COPY};
  assign srsp_final = srsp_taken && !(srsp_no_data && data_job && attempt_q != '0);
  assign din_final = din_taken && din_beat;
  assign held_set = (srsp_taken && !srsp_final) ? srsp_agent : '0;
  assign final_clear = (srsp_final ? srsp_agent : '0) | (din_final ? din_agent : '0);
  assign quarantine_hit = pending_q & quarantine;

  assign pending_next = pending_q & ~final_clear & ~quarantine;
  assign held_next = (held_q | held_set) & ~final_clear & ~quarantine;

  // Unanswered snoops per attempt
  always_comb begin
    outstanding_next = 1'b0;
    for (int index = 0; index < ATTEMPTS; index++) begin
      logic [1:0] answers;
      answers = 2'(((srsp_taken || srsp_duplicate) && srsp_attempt == attempt_t'(index)) ?
          1 : 0) + 2'(((din_taken || din_duplicate) && din_beat &&
          din_attempt == attempt_t'(index)) ? 1 : 0);
      out_next[index] = out_q[index] + out_count_t'(send_valid && send_attempt ==
          attempt_t'(index));
      out_next[index] = out_next[index] > out_count_t'(answers) ?
          out_next[index] - out_count_t'(answers) : '0;
      outstanding_next |= out_next[index] != '0;
    end
  end

  // A quarantined agent never answers, so its job settles without the missing answers.
  assign settle = active_q && !done_ready_q && (pending_next & ~held_next) == '0 &&
      (!outstanding_next || quarantined_q || quarantine_hit != '0);
  assign expire_wait = expire_grant && silent == '0 && (held_q != '0 || outstanding_q) &&
      attempt_q != LAST_ATTEMPT;
  assign expire_settle = expire_grant && !expire_resend && !expire_wait;

  // Missing snoop data
  // The owner gave its copy up when it answered, so a data answer without its beat 0,
  // or with a beat 0 whose beat 1 never came, leaves bytes that nobody can resend. A
  // recall or forward still unanswered at its last expiry may have sent such data too.
  // One flag serves all agents of the job, so interleaved answers count as missing.
  assign first_beat_next = din_taken ? !din_beat : first_beat_q;
  assign beat_missing = (din_final && !first_beat_q) ||
      ((settle || expire_settle) && first_beat_next);
  assign answer_missing = expire_settle && data_job && outstanding_next;

  // Job state
  always_ff @(posedge clk) begin
    if (job_write) begin
      op_q <= job_op;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      pending_q <= '0;
      held_q    <= '0;
      attempt_q <= '0;
      for (int index = 0; index < ATTEMPTS; index++) out_q[index] <= '0;
      outstanding_q <= 1'b0;
    end else if (job_write) begin
      // A job may send its first snoop in the cycle it arrives.
      active_q  <= 1'b1;
      pending_q <= job_targets;
      held_q    <= '0;
      attempt_q <= '0;
      for (int index = 0; index < ATTEMPTS; index++) out_q[index] <= '0;
      out_q[0] <= out_count_t'(job_send || send_valid);
      outstanding_q <= job_send || send_valid;
    end else begin
      if (done_grant) active_q <= 1'b0;
      if (expire_settle || settle) begin
        pending_q <= '0;
        held_q    <= '0;
      end else begin
        pending_q <= pending_next;
        held_q    <= held_next;
      end
      if (expire_grant && (expire_resend || expire_wait)) attempt_q <= attempt_q + attempt_t'(1);
      for (int index = 0; index < ATTEMPTS; index++) out_q[index] <= out_next[index];
      outstanding_q <= outstanding_next;
    end
  end

  always_ff @(posedge clk) begin
    if (job_write) begin
      targets_q <= job_targets;
    end
  end

  // Timeout
  // The timer runs from the last snoop of an attempt until the job settles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q   <= '0;
      running_q <= 1'b0;
      expired_q <= 1'b0;
    end else if (((send_valid || job_send) && send_last) || expire_wait) begin
      timer_q   <= timeout;
      running_q <= timeout != '0;
      expired_q <= 1'b0;
    end else if (job_write || done_grant || done_ready_q || expire_grant) begin
      running_q <= 1'b0;
      expired_q <= 1'b0;
    end else if (running_q) begin
      timer_q   <= timer_q - 16'd1;
      running_q <= timer_q != 16'd1;
      expired_q <= timer_q == 16'd1;
    end
  end

  assign silent            = pending_q & ~held_q;
  assign expire_resend     = silent != '0 && attempt_q != LAST_ATTEMPT;
  assign expire_quarantine = silent != '0 && attempt_q == LAST_ATTEMPT;

  // Summary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_ready_q  <= 1'b0;
      got_data_q    <= 1'b0;
      fwd_done_q    <= 1'b0;
      no_copy_q     <= 1'b0;
      lost_q        <= 1'b0;
      quarantined_q <= 1'b0;
      first_beat_q  <= 1'b0;
    end else if (job_write) begin
      done_ready_q  <= job_targets == '0;
      got_data_q    <= 1'b0;
      fwd_done_q    <= 1'b0;
      no_copy_q     <= 1'b0;
      lost_q        <= 1'b0;
      quarantined_q <= 1'b0;
      first_beat_q  <= 1'b0;
    end else begin
      if (done_grant) begin
        done_ready_q <= 1'b0;
      end else if (settle || expire_settle) begin
        done_ready_q <= 1'b1;
      end
      // Any beat taken is written home, poisoned if its partner is missing.
      if (din_taken) got_data_q <= 1'b1;
      first_beat_q <= first_beat_next;
      if (forward_job && ((din_final && din_kind == DIN_SNOOP_FWD) ||
                          (srsp_final && srsp_op == SRSP_FWD_DONE))) begin
        fwd_done_q <= 1'b1;
      end
      if (data_job && srsp_final && srsp_op == SRSP_NO_COPY) no_copy_q <= 1'b1;
      if (data_job && (settle || expire_settle) && held_next != '0) no_copy_q <= 1'b1;
      if (quarantine_hit != '0 || (expire_grant && expire_quarantine)) begin
        quarantined_q <= 1'b1;
        lost_q        <= 1'b1;
      end
      if (beat_missing || answer_missing) lost_q <= 1'b1;
    end
  end

  assign expired    = expired_q;
  assign done_ready = done_ready_q;
  assign pending    = pending_q;
  assign attempt    = attempt_q;
  assign op         = op_q;
  assign got_data   = got_data_q;
  assign fwd_done   = fwd_done_q;
  assign no_copy    = no_copy_q;
  assign lost       = lost_q;

endmodule
