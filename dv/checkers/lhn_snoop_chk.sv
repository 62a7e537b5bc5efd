// Snoop unit rules. A shadow per owner ID keeps the job's targets, the current
// attempt and the agents snooped in it, and answers are re-registered here so every
// pending bit that falls can be matched with the answer, quarantine or expiry that
// cleared it. The fan-out's own registers are checked in lhn_snoop_fanout_chk.

// Whole port structs come in, and only some fields are checked
// verilator lint_off UNUSEDSIGNAL
module lhn_snoop_chk
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     dir_snp_job_valid,
    input snp_job_t dir_snp_job,
    input logic     vic_snp_job_valid,
    input snp_job_t vic_snp_job,

    input logic snp_egr_snp_valid,
    input logic egr_snp_snp_ready,
    input snp_t snp_egr_snp,

    input logic      srsp_fire,
    input srsp_msg_t srsp_msg,
    input logic      din_fire,
    input din_msg_t  din_msg,
    input logic      snp_lb_din_accept,

    input logic      snp_trk_done_valid,
    input snp_done_t snp_trk_done,

    input agent_vec_t                      pending_q               [OWNERS],
    input attempt_t                        attempt_q               [OWNERS],
    input agent_vec_t                      ras_snp_quarantine,
    input logic                            snp_ras_quarantine_valid,
    input agent_vec_t                      snp_ras_quarantine,
    input logic                            expire_fire,
    input logic                            expire_is_resend,
    input logic                            expire_is_quarantine,
    input logic       [$clog2(OWNERS)-1:0] expire_index,
    input logic       [        OWNERS-1:0] done_ready_q
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  localparam attempt_t LAST_ATTEMPT = '1;
  // Done is picked round robin among owners, plus two register stages.
  localparam int DONE_BOUND = OWNERS + 2;

  logic      srsp_valid_q;
  srsp_msg_t srsp_q;
  logic      din_valid_q;
  din_msg_t  din_q;
  logic      srsp_answer;
  logic      din_answer;
  logic      din_snoop_beat;

  // A snoop that is new in the output register was loaded in the cycle before. From
  // then on it leaves whatever happens to its job, so it is checked against the job
  // here and not when egress takes it.
  logic snoop_slot_free_q;
  logic snoop_loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_slot_free_q <= 1'b1;
    end else begin
      snoop_slot_free_q <= !snp_egr_snp_valid || egr_snp_snp_ready;
    end
  end

  assign snoop_loaded = snp_egr_snp_valid && snoop_slot_free_q;

  lhn_handshake_chk #(
      .WIDTH($bits(snp_t))
  ) snoop_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(snp_egr_snp_valid),
      .ready(egr_snp_snp_ready),
      .data (snp_egr_snp)
  );

  // Answers as the unit sees them one cycle after the port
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
    if (srsp_fire) srsp_q <= srsp_msg;
    if (din_fire) din_q <= din_msg;
  end

  assign srsp_answer = srsp_valid_q && srsp_q.parity == ^srsp_q.srsp &&
      srsp_q.srsp.op != SRSP_COMP_ACK;
  assign din_snoop_beat = din_valid_q && din_q.din.kind inside {DIN_SNOOP, DIN_SNOOP_FWD} &&
      din_q.header_parity == din_header_parity(
      din_q.din
  );
  assign din_answer = din_snoop_beat && din_q.din.beat;

  accept_only_snoop_data :
  assert property (@(posedge clk) disable iff (!rst_n) snp_lb_din_accept |-> din_snoop_beat)
  else $error("snoop: data-in accepted that is not a good snoop beat");

  no_resend_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    expire_fire && expire_is_resend |-> attempt_q[expire_index] != LAST_ATTEMPT)
  else $error("snoop: owner %0d resent after its last attempt", expire_index);

  quarantine_only_at_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    expire_fire && expire_is_quarantine |-> attempt_q[expire_index] == LAST_ATTEMPT)
  else $error("snoop: owner %0d quarantined before its last attempt", expire_index);

  quarantine_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    expire_fire && expire_is_quarantine |=> snp_ras_quarantine_valid && snp_ras_quarantine != '0)
  else $error("snoop: quarantine without agents");

  done_owner_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_trk_done_valid |-> int'(snp_trk_done.owner) < OWNERS)
  else $error("snoop: done for owner %0d out of range", snp_trk_done.owner);

  // Shadow per owner ID
  for (genvar index = 0; index < OWNERS; index++) begin : gen_owner
    localparam owner_t OWNER = OWNER_W'(index);

    logic       job_here;
    logic       snoop_here;
    logic       done_here;
    logic       job_open_q;
    agent_vec_t targets_q;
    agent_vec_t sent_q;
    attempt_t   round_q;
    logic       expire_here_q;
    snp_op_e    op_q;
    line_t      line_q;
    agent_vec_t allowed_clear;
    agent_vec_t allowed_clear_q;
    agent_vec_t pending_prev_q;
    logic       job_prev_q;
    int         drained_cycles_q;

    logic     job_from_victim;
    snp_job_t job_new;
    logic     settled_q;
    logic     send_barred_q;

    assign job_from_victim = vic_snp_job_valid && vic_snp_job.owner == OWNER;
    assign job_here   = (dir_snp_job_valid && dir_snp_job.owner == OWNER) || job_from_victim;
    assign job_new    = job_from_victim ? vic_snp_job : dir_snp_job;
    assign snoop_here = snoop_loaded && snp_egr_snp.owner == OWNER;
    assign done_here  = snp_trk_done_valid && snp_trk_done.owner == OWNER;

    always_comb begin
      allowed_clear = '0;
      for (int agent = 0; agent < AGENTS; agent++) begin
        if ((srsp_answer && srsp_q.srsp.owner == OWNER && int'(srsp_q.srsp.src) == agent) ||
            (din_answer && din_q.din.owner == OWNER && int'(din_q.din.src) == agent)) begin
          allowed_clear[agent] = 1'b1;
        end
      end
      allowed_clear |= ras_snp_quarantine;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_open_q <= 1'b0;
        sent_q     <= '0;
        round_q    <= '0;
      end else if (job_here) begin
        job_open_q <= 1'b1;
        sent_q     <= '0;
        round_q    <= '0;
      end else begin
        if (done_here) job_open_q <= 1'b0;
        if (snoop_here && snp_egr_snp.attempt != round_q) begin
          round_q <= snp_egr_snp.attempt;
          sent_q <= '0;
          sent_q[snp_egr_snp.dest] <= 1'b1;
        end else if (snoop_here) begin
          sent_q[snp_egr_snp.dest] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (job_here) begin
        targets_q <= job_new.targets;
        op_q      <= job_new.op;
        line_q    <= job_new.line;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_prev_q  <= '0;
        allowed_clear_q <= '0;
        job_prev_q      <= 1'b0;
        expire_here_q   <= 1'b0;
      end else begin
        pending_prev_q  <= pending_q[index];
        allowed_clear_q <= allowed_clear;
        job_prev_q      <= job_here;
        expire_here_q   <= expire_fire && int'(expire_index) == index;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drained_cycles_q <= 0;
      end else if (job_open_q && pending_q[index] == '0 && sent_q == targets_q &&
                   attempt_q[index] == '0 && !done_here) begin
        drained_cycles_q <= drained_cycles_q + 1;
      end else begin
        drained_cycles_q <= 0;
      end
    end

    // A job counts as settled from the cycle after its owner's done flag rises until
    // the owner's next job. A snoop loaded for it in that time was sent by an entry
    // that should have been dropped.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        settled_q     <= 1'b0;
        send_barred_q <= 1'b0;
      end else begin
        settled_q     <= !job_here && (settled_q || done_ready_q[index]);
        send_barred_q <= settled_q && !job_here;
      end
    end

    no_send_when_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
      snoop_loaded && snp_egr_snp.owner == OWNER |-> !send_barred_q)
    else $error("snoop: owner %0d sent to agent %0d after its job settled", index,
                snp_egr_snp.dest);

    victim_jobs_for_victims :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_here |-> job_from_victim == (index >= TRACKERS))
    else $error("snoop: owner %0d got a job from the wrong source", index);

    one_job_per_owner :
    assert property (@(posedge clk) disable iff (!rst_n) job_here |-> !job_open_q)
    else $error("snoop: second job for owner %0d", index);

    snoop_to_target :
    assert property (@(posedge clk) disable iff (!rst_n)
      snoop_here |-> job_open_q && targets_q[snp_egr_snp.dest] &&
        snp_egr_snp.op == op_q && snp_egr_snp.line == line_q &&
        (snp_egr_snp.attempt == round_q ? !sent_q[snp_egr_snp.dest] :
                                          snp_egr_snp.attempt == round_q + attempt_t'(1)))
    else $error("snoop: owner %0d snooped agent %0d outside its job", index, snp_egr_snp.dest);

    pending_set_by_job :
    assert property (@(posedge clk) disable iff (!rst_n)
      !job_prev_q |-> (pending_q[index] & ~pending_prev_q) == '0)
    else $error("snoop: owner %0d gained a pending agent without a job", index);

    // Held answers and expiries settle the whole job at once.
    pending_cleared_by_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
      !job_prev_q && pending_q[index] != '0 && !expire_here_q |->
        (pending_prev_q & ~pending_q[index] & ~allowed_clear_q) == '0)
    else $error("snoop: owner %0d lost a pending agent without an answer", index);

    done_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_here |-> job_open_q && pending_q[index] == '0)
    else $error("snoop: done for owner %0d that is not finished", index);

    done_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) drained_cycles_q <= DONE_BOUND)
    else $error("snoop: owner %0d answered but not done after %0d cycles", index, drained_cycles_q);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
