// Tracker-lifetime profile monitor of the top-level testbench (not part of the design).
// Bound into lhn_tracker, it hands the per-tracker events of each cycle to the harness
// through DPI-C, and tracker_profile.cpp times the phases of every read-class tracker.
// Vectors are widened to 64 bits, which holds every build's tracker count.

// The monitor takes whole vectors and structs of the tracker and reads some of their bits.
// verilator lint_off UNUSEDSIGNAL
module lhn_tracker_profile
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     ing_alloc_valid,
    input trk_t     ing_alloc_id,
    input req_t     ing_alloc_req,
    input trk_vec_t haz_trk_head,
    input trk_vec_t lookup_grant,
    input trk_vec_t result_hit,
    input logic     result_replay,
    input logic [1:0] result_cause,
    input trk_vec_t rd_grant,
    input trk_vec_t rd_done_hit,
    input trk_vec_t send_grant,
    input trk_vec_t rsp_grant,
    input trk_vec_t compack,
    input trk_vec_t retire_grant,
    // CompAck waits handed to a line block: the tracker that hands one over in this
    // cycle and its block, and the blocks that freed in the cycle before
    input trk_vec_t ack_handoff,
    input int       ack_handoff_block,
    input logic [63:0] ack_release
);

  import "DPI-C" function void lhn_trk_profile_cycle(
    input longint unsigned now,
    input longint unsigned alloc_read,
    input longint unsigned head,
    input longint unsigned lookup,
    input longint unsigned result,
    input int              result_kind,
    input longint unsigned rd_issue,
    input longint unsigned rd_last,
    input longint unsigned send,
    input longint unsigned compack,
    input longint unsigned retire,
    input longint unsigned handoff,
    input int              handoff_block,
    input longint unsigned release_
  );
  import "DPI-C" function void lhn_trk_profile_reset();

  function automatic longint unsigned wide(trk_vec_t vec);
    return longint'(64'(vec));
  endfunction

  logic read_class;
  trk_vec_t alloc_read;
  logic any;
  longint unsigned now_q;

  always_ff @(posedge clk) begin
    now_q <= rst_n ? now_q + 1 : 0;
  end

  assign read_class = ing_alloc_req.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE,
      REQ_CLEAN_UNIQUE, REQ_READ_NOSNP};
  assign alloc_read = (ing_alloc_valid && read_class) ? trk_vec_t'(1) << ing_alloc_id : '0;
  assign any = |{alloc_read, haz_trk_head, lookup_grant, result_hit, rd_grant, rd_done_hit,
      send_grant, rsp_grant, compack, retire_grant, ack_handoff, ack_release};

  // the kind of a lookup result: 0 final, 1 to 3 the replay cause
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lhn_trk_profile_reset();
    end else if (any) begin
      lhn_trk_profile_cycle(now_q, wide(alloc_read), wide(haz_trk_head), wide(lookup_grant),
          wide(result_hit), result_replay ? int'(result_cause) : 0, wide(rd_grant),
          wide(rd_done_hit), wide(send_grant | rsp_grant), wide(compack),
          wide(retire_grant), wide(ack_handoff), ack_handoff_block, ack_release);
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lhn_tracker lhn_tracker_profile tracker_profile (
    .clk          (clk),
    .rst_n        (rst_n),
    .ing_alloc_valid(ing_alloc_valid),
    .ing_alloc_id (ing_alloc_id),
    .ing_alloc_req(ing_alloc_req),
    .haz_trk_head (haz_trk_head),
    .lookup_grant (lookup_grant),
    .result_hit   (result_hit),
    .result_replay(dir_trk_result.replay),
    .result_cause (dir_trk_result.replay_cause),
    .rd_grant     (rd_grant),
    .rd_done_hit  (rd_done_hit),
    .send_grant   (send_grant),
    .rsp_grant    (rsp_grant),
    .compack      (compack_accept | ack_abort),
    .retire_grant (retire_grant),
    .ack_handoff  (retire_pass ? retire_grant : '0),
    .ack_handoff_block(int'(entry_block[retire_index])),
    .ack_release  (64'(trk_haz_block_release))
);
