// Reduction DBID grants: never past a plain request, in chain order, once each

// verilator lint_off UNUSEDSIGNAL
module lhn_hazard_grant_chk
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       ing_alloc_valid,
    input trk_t       ing_alloc_id,
    input req_t       ing_alloc_req,
    input trk_vec_t   trk_haz_retire,
    input logic       trk_haz_pass_valid,
    input block_t     trk_haz_pass_block,
    input line_t      trk_haz_pass_line,
    input block_vec_t trk_haz_block_release,
    input logic       alc_haz_queued_valid,
    input trk_t       alc_haz_queued_trk,
    input trk_vec_t   haz_trk_queued,
    input trk_vec_t   trk_haz_reduce_granted,
    input trk_vec_t   trk_haz_reduce_ready,
    input trk_vec_t   haz_trk_reduce_grant
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  trk_vec_t plain_ahead;
  trk_vec_t reduce_ahead;
  trk_vec_t plain_q;
  trk_vec_t reduce_q;
  trk_vec_t granted_q;

  lhn_hazard_grant_order u_order (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ing_alloc_valid       (ing_alloc_valid),
      .ing_alloc_id          (ing_alloc_id),
      .ing_alloc_req         (ing_alloc_req),
      .trk_haz_retire        (trk_haz_retire),
      .trk_haz_pass_valid    (trk_haz_pass_valid),
      .trk_haz_pass_block    (trk_haz_pass_block),
      .trk_haz_pass_line     (trk_haz_pass_line),
      .trk_haz_block_release (trk_haz_block_release),
      .alc_haz_queued_valid  (alc_haz_queued_valid),
      .alc_haz_queued_trk    (alc_haz_queued_trk),
      .haz_trk_queued        (haz_trk_queued),
      .trk_haz_reduce_granted(trk_haz_reduce_granted),
      .haz_trk_reduce_grant  (haz_trk_reduce_grant),
      .plain_ahead           (plain_ahead),
      .reduce_ahead          (reduce_ahead),
      .plain_q               (plain_q),
      .reduce_q              (reduce_q),
      .granted_q             (granted_q)
  );

  // The unit reports a grant in the cycle after it decides it.
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_entry
    grant_not_past_plain :
    assert property (@(posedge clk) disable iff (!rst_n)
      haz_trk_reduce_grant[entry] |-> !$past(plain_ahead[entry]))
    else $error("hazard: tracker %0d granted a DBID with a plain request ahead", entry);

    grant_in_chain_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      haz_trk_reduce_grant[entry] |-> !$past(reduce_ahead[entry]))
    else $error("hazard: tracker %0d granted a DBID ahead of a reduction before it", entry);

    grant_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      haz_trk_reduce_grant[entry] |-> reduce_q[entry] && !granted_q[entry])
    else $error("hazard: tracker %0d granted a second DBID or without a reduction", entry);

    // the proof assumes these of the trackers
    head_grant_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk_haz_reduce_granted[entry] |->
        reduce_q[entry] && !granted_q[entry] && !plain_ahead[entry] && !reduce_ahead[entry])
    else $error("hazard: tracker %0d decided its own DBID with a request ahead", entry);

    ready_after_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk_haz_reduce_ready[entry] |-> reduce_q[entry] && granted_q[entry])
    else $error("hazard: tracker %0d reported an operand without its DBID", entry);
  end

  pass_from_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_haz_pass_valid |-> (trk_haz_retire & ~plain_q) == '0)
  else $error("hazard: an atomic, sync request or reduction passed its line to a line block");

  // verilator lint_on SYNCASYNCNET

endmodule
// verilator lint_on UNUSEDSIGNAL
