// Snoop owner recovery rules, checked on one home ID's answer counts and summary

// verilator lint_off UNUSEDSIGNAL
module lhn_snoop_owner_chk
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       job_write,
    input snp_op_e    job_op,
    input agent_vec_t job_targets,
    input logic       job_send,
    input logic       send_valid,
    input attempt_t   send_attempt,

    input logic       srsp_valid,
    input agent_vec_t srsp_agent,
    input attempt_t   srsp_attempt,
    input logic       din_valid,
    input logic       din_beat,
    input agent_vec_t din_agent,
    input attempt_t   din_attempt,
    input agent_vec_t quarantine,

    input logic       expire_grant,
    input logic       expire_quarantine,
    input logic       done_ready,
    input agent_vec_t pending,
    input attempt_t   attempt,
    input logic       srsp_taken,
    input logic       srsp_duplicate,
    input logic       din_taken,
    input logic       din_duplicate,
    input logic       lost
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  localparam int ATTEMPTS = 2 ** ATTEMPT_W;
  localparam attempt_t LAST_ATTEMPT = attempt_t'(ATTEMPTS - 1);

  agent_vec_t targets_q;
  snp_op_e    op_q;
  int         unanswered_q   [ATTEMPTS];
  int         unanswered_next[ATTEMPTS];
  logic       open_next;
  logic       open_after_q;
  logic       quarantined_q;
  logic       quarantine_now;
  logic       last_expiry_q;
  logic       early_expiry_q;
  logic       done_prev_q;
  logic       first_beat_q;
  logic       beat_alone_q;
  logic       data_op;

  assign data_op = op_q inside {SNP_RECALL, SNP_FWD_SHARED, SNP_FWD_UNIQUE};
  assign quarantine_now = (pending & quarantine) != '0 || (expire_grant && expire_quarantine);

  // Shadow of the unanswered snoops per attempt
  always_comb begin
    open_next = 1'b0;
    for (int index = 0; index < ATTEMPTS; index++) begin
      unanswered_next[index] = unanswered_q[index];
      if (send_valid && send_attempt == attempt_t'(index)) begin
        unanswered_next[index] += 1;
      end
      if ((srsp_taken || srsp_duplicate) && srsp_attempt == attempt_t'(index) &&
          unanswered_next[index] > 0) begin
        unanswered_next[index] -= 1;
      end
      if ((din_taken || din_duplicate) && din_beat && din_attempt == attempt_t'(index) &&
          unanswered_next[index] > 0) begin
        unanswered_next[index] -= 1;
      end
      open_next |= unanswered_next[index] != 0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < ATTEMPTS; index++) unanswered_q[index] <= 0;
      open_after_q   <= 1'b0;
      quarantined_q  <= 1'b0;
      last_expiry_q  <= 1'b0;
      early_expiry_q <= 1'b0;
      done_prev_q    <= 1'b0;
      first_beat_q   <= 1'b0;
      beat_alone_q   <= 1'b0;
    end else begin
      if (job_write) begin
        for (int index = 0; index < ATTEMPTS; index++) unanswered_q[index] <= 0;
        unanswered_q[0] <= (job_send || send_valid) ? 1 : 0;
        open_after_q    <= job_send || send_valid;
        quarantined_q   <= 1'b0;
        first_beat_q    <= 1'b0;
      end else begin
        for (int index = 0; index < ATTEMPTS; index++) begin
          unanswered_q[index] <= unanswered_next[index];
        end
        open_after_q  <= open_next;
        quarantined_q <= quarantined_q || quarantine_now;
        if (din_taken) first_beat_q <= !din_beat;
      end
      last_expiry_q  <= expire_grant && attempt == LAST_ATTEMPT;
      early_expiry_q <= expire_grant && attempt != LAST_ATTEMPT && !done_ready && open_next &&
          !quarantined_q && !quarantine_now;
      done_prev_q    <= done_ready;
      beat_alone_q   <= !job_write && din_taken && din_beat && !first_beat_q;
    end
  end

  always_ff @(posedge clk) begin
    if (job_write) begin
      targets_q <= job_targets;
      op_q      <= job_op;
    end
  end

  // Answers only from the job's own targets
  stray_srsp_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    srsp_valid && (targets_q & srsp_agent) == '0 |-> !srsp_taken && !srsp_duplicate)
  else $error("snoop owner: answer from an agent outside the job taken or counted");

  stray_din_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    din_valid && (targets_q & din_agent) == '0 |-> !din_taken && !din_duplicate)
  else $error("snoop owner: data from an agent outside the job taken or counted");

  // A home ID is freed only when every attempt is answered or attempt 3 has expired.
  no_settle_at_early_expiry :
  assert property (@(posedge clk) disable iff (!rst_n) early_expiry_q |-> !done_ready)
  else $error("snoop owner: job settled at an expiry before attempt 3 with answers missing");

  settle_with_answers_in :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_ready && !done_prev_q && open_after_q |-> last_expiry_q || quarantined_q)
  else $error("snoop owner: job settled with unanswered snoops before its last expiry");

  // Missing snoop data leaves the snoop lost
  unanswered_data_job_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_ready && !done_prev_q && open_after_q && data_op |-> lost)
  else $error("snoop owner: recall or forward settled with unanswered snoops but not lost");

  lone_beat_lost :
  assert property (@(posedge clk) disable iff (!rst_n) beat_alone_q |-> lost)
  else $error("snoop owner: snoop data taken without its beat 0 but not lost");

endmodule
// verilator lint_on UNUSEDSIGNAL
