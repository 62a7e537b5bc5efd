// Tracker-lifetime profile monitor of the top-level testbench (not part of the design).
// Bound into lhn_tracker, it hands the per-tracker events of each cycle to the harness
// through DPI-C, and tracker_profile.cpp times the phases of every tracker class.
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
    input logic [63:0] ack_release,
    // every class
    input req_op_e  alloc_op,
    input logic     result_forward,
    input trk_vec_t snoop_done,
    input trk_vec_t data_done,
    input trk_vec_t wr_grant,
    input trk_vec_t wr_taken,
    input trk_vec_t alc_done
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
  import "DPI-C" function void lhn_trk_class_cycle(
    input longint unsigned now,
    input longint unsigned alloc,
    input int              alloc_op,
    input longint unsigned result_final,
    input int              result_forward,
    input longint unsigned snoop_done,
    input longint unsigned data_done,
    input longint unsigned wr_grant,
    input longint unsigned wr_taken,
    input longint unsigned alc_done
  );

  function automatic longint unsigned wide(trk_vec_t vec);
    return longint'(64'(vec));
  endfunction

  logic read_class;
  trk_vec_t alloc_read;
  logic any;
  logic any_class;
  trk_vec_t alloc_any;
  trk_vec_t result_final;
  longint unsigned now_q;

  always_ff @(posedge clk) begin
    now_q <= rst_n ? now_q + 1 : 0;
  end

  assign read_class = ing_alloc_req.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE,
      REQ_CLEAN_UNIQUE, REQ_READ_NOSNP};
  assign alloc_read = (ing_alloc_valid && read_class) ? trk_vec_t'(1) << ing_alloc_id : '0;
  assign any = |{alloc_read, haz_trk_head, lookup_grant, result_hit, rd_grant, rd_done_hit,
      send_grant, rsp_grant, compack, retire_grant, ack_handoff, ack_release};

  assign alloc_any = ing_alloc_valid ? trk_vec_t'(1) << ing_alloc_id : '0;
  assign result_final = result_replay ? '0 : result_hit;
  assign any_class = |{alloc_any, result_final, snoop_done, data_done, wr_grant, wr_taken,
      alc_done};

  // the kind of a lookup result: 0 final, 1 to 3 the replay cause
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lhn_trk_profile_reset();
    end else if (any || any_class) begin
      // class events first, the retire in the call below closes their records
      lhn_trk_class_cycle(now_q, wide(alloc_any), int'(alloc_op), wide(result_final),
          int'(result_forward), wide(snoop_done), wide(data_done), wide(wr_grant),
          wide(wr_taken), wide(alc_done));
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
    .ack_release  (64'(trk_haz_block_release)),
    .alloc_op     (ing_alloc_req.op),
    .result_forward(dir_trk_result.snoop && lhn_tracker_pkg::snoop_is_forward(
        dir_trk_result.snoop_op)),
    .snoop_done   (snoop_done_hit),
    .data_done    (data_done),
    .wr_grant     (wr_grant),
    .wr_taken     (wr_taken_hit),
    .alc_done     (alc_done_hit)
);
