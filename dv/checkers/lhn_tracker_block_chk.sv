// Line block rules of lhn_tracker_block: a block is taken only when free, is bound to one
// tracker or waits for one CompAck, and frees only from the wait, once.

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
    input logic       retire_valid,
    input logic       retire_pass,
    input block_vec_t bound_hit,
    input block_vec_t ack_hit,
    input block_vec_t recover_onehot,
    input block_vec_t bound_q,
    input block_vec_t waiting_q,
    input block_vec_t release_q
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  block_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take[0] |-> offer_valid[0] && !bound_q[offer_index[0]] && !waiting_q[offer_index[0]]) and
    (take[1] |-> offer_valid[1] && !bound_q[offer_index[1]] && !waiting_q[offer_index[1]]))
  else $error("line block: taken while not free");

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

endmodule
// verilator lint_on UNUSEDSIGNAL
