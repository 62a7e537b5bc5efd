// Line block rules of lhn_tracker_block: a block is taken only when free, is bound to one
// tracker or waits for one CompAck, and frees only from the wait, once. A quarantine frees
// every block of its agents at once, and every wait it releases is counted.

// verilator lint_off UNUSEDSIGNAL
module lhn_tracker_block_chk
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] offer_valid,
    input block_t     offer_index   [2],
    input logic [1:0] take,
    input block_vec_t take_onehot_q [2],
    input trk_t       take_trk_q    [2],
    input logic       retire_valid,
    input trk_t       retire_index,
    input logic       retire_pass,
    input block_vec_t bound_hit,
    input block_vec_t ack_hit,
    input block_vec_t recover_onehot,
    input block_vec_t bound_q,
    input block_vec_t waiting_q,
    input block_vec_t release_q,

    input agent_vec_t                  quarantine,
    input agent_t                      src_q         [LINE_BLOCKS],
    input agent_t                      retire_src,
    input block_vec_t                  pass,
    input trk_vec_t                    tracker_release,
    input lhn_ras_pkg::release_count_t release_count_q,
    input block_vec_t                  way_valid_q,
    input block_vec_t                  wake_pending_q,
    input logic                        wake_valid_q
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  function automatic logic agent_in(agent_vec_t agents, agent_t agent);
    return int'(agent) < AGENTS && agents[agent];
  endfunction

  block_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take[0] |-> offer_valid[0] && !bound_q[offer_index[0]] && !waiting_q[offer_index[0]]) and
    (take[1] |-> offer_valid[1] && !bound_q[offer_index[1]] && !waiting_q[offer_index[1]]))
  else $error("line block: taken while not free");

  // A take binds its block one cycle later, and the block is not offered meanwhile.
  block_take_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take[0] |-> !take_onehot_q[0][offer_index[0]] && !take_onehot_q[1][offer_index[0]]) and
    (take[1] |-> !take_onehot_q[0][offer_index[1]] && !take_onehot_q[1][offer_index[1]]))
  else $error("line block: taken again before its binding");

  block_take_before_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
    (retire_valid && take_onehot_q[0] != '0 |-> take_trk_q[0] != retire_index) and
    (retire_valid && take_onehot_q[1] != '0 |-> take_trk_q[1] != retire_index))
  else
    $error("line block: tracker %0d retired in the cycle after its take",
           $sampled(retire_index));

  block_offers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    offer_valid[1] |-> offer_valid[0] && offer_index[0] != offer_index[1])
  else $error("line block: both ports offered block %0d", offer_index[0]);

  block_state_single :
  assert property (@(posedge clk) disable iff (!rst_n) (bound_q & waiting_q) == '0)
  else $error("line block: %0h both bound and waiting", bound_q & waiting_q);

  block_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(bound_hit) <= 1)
  else $error("line block: blocks %0h bound to one tracker", bound_hit);

  block_pass_bound :
  assert property (@(posedge clk) disable iff (!rst_n) retire_pass |-> retire_valid && bound_hit != '0)
  else $error("line block: a tracker passed its CompAck wait without a bound block");

  block_release_single :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ack_hit | recover_onehot) <= 1)
  else $error("line block: %0h freed in one cycle", ack_hit | recover_onehot);

  block_release_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((ack_hit | recover_onehot) & ~waiting_q) == '0)
  else $error("line block: %0h freed without a wait", (ack_hit | recover_onehot) & ~waiting_q);

  // A freed block is not waiting in the next cycle
  block_freed :
  assert property (@(posedge clk) disable iff (!rst_n) (release_q & waiting_q) == '0)
  else $error("line block: %0h still waits after its release", release_q & waiting_q);

  block_pending_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take[0] |-> !wake_pending_q[offer_index[0]]) and
    (take[1] |-> !wake_pending_q[offer_index[1]]))
  else $error("line block: taken while its wake-up is pending");

  // Quarantine
  block_vec_t released;
  block_vec_t counted;

  for (genvar entry = 0; entry < LINE_BLOCKS; entry++) begin : gen_quarantine
    localparam int PENDING_W = $clog2(LINE_BLOCKS + 2);

    logic [PENDING_W-1:0] pending_cycles_q;

    assign released[entry] = waiting_q[entry] && agent_in(quarantine, src_q[entry]);
    assign counted[entry]  = released[entry] && !ack_hit[entry] && !recover_onehot[entry];

    block_quarantine_frees :
    assert property (@(posedge clk) disable iff (!rst_n) released[entry] |=> !waiting_q[entry])
    else $error("line block %0d: still waits for quarantined agent %0d", entry, src_q[entry]);

    block_no_quarantined_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
      pass[entry] && agent_in(quarantine, retire_src) |=> !waiting_q[entry])
    else $error("line block %0d: took the wait of quarantined agent %0d", entry, retire_src);

    // The wake-ups take turns, so none waits longer than one round.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_cycles_q <= '0;
      end else if (!wake_pending_q[entry]) begin
        pending_cycles_q <= '0;
      end else if (pending_cycles_q != '1) begin
        pending_cycles_q <= pending_cycles_q + PENDING_W'(1);
      end
    end

    block_wake_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
      pending_cycles_q <= PENDING_W'(LINE_BLOCKS))
    else $error("line block %0d: wake-up pending for %0d cycles", entry, pending_cycles_q);
  end

  block_wake_for_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    (release_q & way_valid_q) != '0 |-> wake_valid_q)
  else $error("line block: %0h freed with its way and no wake-up", release_q & way_valid_q);

  // Every released wait is counted once, two cycles later
  int unsigned expected_count;
  int unsigned expected_q[2];

  assign expected_count = $countones(tracker_release) + $countones(counted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q[0] <= 0;
      expected_q[1] <= 0;
    end else begin
      expected_q[0] <= expected_count;
      expected_q[1] <= expected_q[0];
    end
  end

  block_release_counted :
  assert property (@(posedge clk) disable iff (!rst_n) int'(release_count_q) == expected_q[1])
  else $error("line block: %0d released waits counted, %0d released", release_count_q,
              expected_q[1]);

endmodule
// verilator lint_on UNUSEDSIGNAL
