// Checker for the atomic line cache: one copy of a line, no poisoned install, the
// operation queue, the ALU issue rules, the word a queued operation starts from, and
// the lookups and answers of sync requests, and the pins of reductions.

module lhn_alc_chk
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
#(
    parameter int ROWS = ALC_LINES + 1
) (
    input logic clk,
    input logic rst_n,

    input alc_tag_t  [          ALC_TAGS-1:0] alc_haz_tags,
    input logic                               haz_alc_enqueue_valid,
    input logic                               haz_alc_flush_valid,
    input alc_slot_t                          haz_alc_slot,
    input logic                               install_push,
    input logic      [      $clog2(ROWS)-1:0] install_row_q,
    input logic      [             BEATS-1:0] install_poison_q,
    input logic                               push_valid,
    input logic                               queue_push_ready,
    input logic                               rsp_push_valid,
    input logic                               rsp_push_ready,
    input logic                               finish_valid,
    input logic      [      $clog2(ROWS)-1:0] finish_row,
    input logic                               line_rd_valid,
    input logic      [      $clog2(ROWS)-1:0] job_row_q,
    input logic      [$clog2(TRACKERS+1)-1:0] row_count_q          [ROWS],

    // reductions and pins
    input logic                               reduce_finish_valid,
    input logic      [      $clog2(ROWS)-1:0] reduce_finish_row,
    input logic                               reduce_wr_valid,
    input logic      [      $clog2(ROWS)-1:0] reduce_wr_row,
    input word_t     [        LINE_WORDS-1:0] reduce_wr_data,
    input logic      [         ALC_LINES-1:0] slot_pinned,
    input alc_tag_vec_t                       alc_haz_drop,
    input logic                               error_flush,
    input logic                               last_pin_flush,
    input logic      [         ALC_LINES-1:0] slot_poisoned_q,
    input logic                               ops_idle,
    input logic      [                   2:0] reduce_due_hit,
    input logic      [                   2:0] reduce_last_hit,

    input logic         trk_alc_install_valid,
    input logic         alc_trk_install_ready,
    input alc_install_t trk_alc_install,
    input logic         alc_lb_read_valid,
    input logic         lb_alc_read_ready,
    input owner_t       alc_lb_read_line,
    input logic         alc_lb_copy_valid,
    input logic         lb_alc_copy_ready,
    input lb_copy_t     alc_lb_copy,
    input logic         alc_egr_rsp_valid,
    input logic         egr_alc_rsp_ready,
    input rsp_t         alc_egr_rsp,

    input logic    alc_alu_valid,
    input alu_op_t alc_alu_op,

    // sync requests
    input logic alc_sync_lookup_valid,
    input trk_t alc_sync_lookup_trk,
    input logic stage_hold,
    input logic stage_sync,
    input trk_t stage_trk,
    input logic head_sync,
    input logic head_looked_up,

    // ALU results and the words written by installs
    input logic                           alu_alc_result_valid,
    input alu_result_t                    alu_alc_result,
    input logic                           head_result,
    input logic        [$clog2(ROWS)-1:0] line_wr_row,
    input word_t       [  LINE_WORDS-1:0] line_wr_data,
    input logic        [  LINE_WORDS-1:0] line_wr_done,

    // head atomics and the beat poison of the tracker lines
    input logic                               head_fire,
    input trk_t                               cand_trk,
    input logic                               cand_beat,
    input logic                               cand_poison,
    input trk_t                               install_trk,
    input trk_vec_t                           trk_alc_line_poison,
    input logic     [BEATS-1:0][TRACKERS-1:0] lb_alc_poison,

    // allocation and the events that reach a tracker's operand word
    input logic      ing_alloc_valid,
    input trk_t      ing_alloc_id,
    input logic      lb_alc_din_valid,
    input din_t      lb_alc_din,
    input logic      lb_alc_rbeat_valid,
    input lb_rbeat_t lb_alc_rbeat,
    input logic      head_result_valid,
    input trk_t      head_result_trk,

    // eviction handed to the writeback engine
    input logic                   evict_request,
    input alc_slot_t              evict_slot,
    input logic                   alc_haz_ready,
    input logic [ALC_LINES-1:0]   slot_valid_q,
    input logic [ALC_LINES-1:0]   slot_flushing_q,
    input logic [ALC_LINES-1:0]   flush_pending_q
);

  localparam logic [$clog2(ROWS)-1:0] SCRATCH_ROW = $clog2(ROWS)'(ALC_LINES);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  // Handshakes
  lhn_handshake_chk #(
      .WIDTH($bits(alc_install_t))
  ) u_install_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(trk_alc_install_valid),
      .ready(alc_trk_install_ready),
      .data (trk_alc_install)
  );

  lhn_handshake_chk #(
      .WIDTH($bits(owner_t))
  ) u_read_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(alc_lb_read_valid),
      .ready(lb_alc_read_ready),
      .data (alc_lb_read_line)
  );

  lhn_handshake_chk #(
      .WIDTH($bits(lb_copy_t))
  ) u_copy_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(alc_lb_copy_valid),
      .ready(lb_alc_copy_ready),
      .data (alc_lb_copy)
  );

  lhn_handshake_chk #(
      .WIDTH($bits(rsp_t))
  ) u_rsp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(alc_egr_rsp_valid),
      .ready(egr_alc_rsp_ready),
      .data (alc_egr_rsp)
  );

  // One copy of a line among the slots and the line being evicted
  logic two_copies;

  always_comb begin
    two_copies = 1'b0;
    for (int first = 0; first < ALC_TAGS; first++) begin
      for (int second = first + 1; second < ALC_TAGS; second++) begin
        if (alc_haz_tags[first].valid && alc_haz_tags[second].valid &&
            alc_haz_tags[first].line == alc_haz_tags[second].line) begin
          two_copies = 1'b1;
        end
      end
    end
  end

  one_copy_of_a_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_copies)
  else $error("alc: a line is held twice");

  no_poisoned_install :
  assert property (@(posedge clk) disable iff (!rst_n)
    install_push && install_row_q != SCRATCH_ROW |-> install_poison_q == '0)
  else $error("alc: poisoned line installed in slot %0d", install_row_q);

  // The line buffer settles the beat poison one cycle after the head's operation fires.
  // A head that saw poison must find its beat poisoned there, so an atomic never fails
  // on a beat whose bytes all came good from data-in.
  logic fired_poison_q;
  logic fired_beat_q;
  trk_t fired_trk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired_poison_q <= 1'b0;
    end else begin
      fired_poison_q <= head_fire && cand_poison && !trk_alc_line_poison[cand_trk];
    end
  end

  always_ff @(posedge clk) begin
    fired_beat_q <= cand_beat;
    fired_trk_q  <= cand_trk;
  end

  head_poison_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    fired_poison_q |-> lb_alc_poison[fired_beat_q][fired_trk_q])
  else $error("alc: head atomic of tracker %0d saw poison on a good beat", fired_trk_q);

  installed_line_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    install_push && install_row_q != SCRATCH_ROW |->
      !lb_alc_poison[0][install_trk] && !lb_alc_poison[1][install_trk] &&
      !trk_alc_line_poison[install_trk])
  else $error("alc: line of tracker %0d installed with a poisoned beat", install_trk);

  // Queue and answers
  queue_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> queue_push_ready)
  else $error("alc: operation queue overflow");

  answers_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push_valid |-> rsp_push_ready)
  else $error("alc: answer queue overflow");

  enqueue_on_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    haz_alc_enqueue_valid |-> alc_haz_tags[haz_alc_slot].valid &&
      !alc_haz_tags[haz_alc_slot].flushing)
  else $error("alc: operation queued on slot %0d, which is closed", haz_alc_slot);

  flush_on_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    haz_alc_flush_valid |-> alc_haz_tags[haz_alc_slot].valid &&
      !alc_haz_tags[haz_alc_slot].flushing)
  else $error("alc: second flush of slot %0d", haz_alc_slot);

  finish_of_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    finish_valid |-> row_count_q[finish_row] != '0)
  else $error("alc: operation finished on row %0d with nothing queued", finish_row);

  reduce_finish_of_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    reduce_finish_valid |-> row_count_q[reduce_finish_row] != '0 &&
      !(finish_valid && finish_row == reduce_finish_row))
  else $error("alc: reduction finished on row %0d with nothing queued or beside an atomic",
              reduce_finish_row);

  // Pinned lines stay
  // A reduction with its DBID, staged or queued holds its line in the cache, so no
  // eviction may claim the slot and no drop may empty it.
  pinned_slot_not_evicted :
  assert property (@(posedge clk) disable iff (!rst_n)
    evict_request |-> !slot_pinned[evict_slot])
  else $error("alc: eviction of slot %0d, which is pinned", evict_slot);

  for (genvar slot = 0; slot < ALC_LINES; slot++) begin : gen_pin_drop
    pinned_slot_not_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
      alc_haz_drop[slot] |-> !slot_pinned[slot])
    else $error("alc: slot %0d dropped while pinned", slot);
  end

  // A held line leaves once its pins are gone
  // The last pin's end asks for the flush in its own cycle, so a line held poisoned is
  // never left in place without a pin.
  for (genvar slot = 0; slot < ALC_LINES; slot++) begin : gen_held
    held_line_flushed_when_unpinned :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_q[slot] && slot_poisoned_q[slot] && !slot_flushing_q[slot] |->
        slot_pinned[slot])
    else $error("alc: slot %0d held poisoned with no pin and no flush", slot);
  end

  // With nothing staged, queued, in the ALU or in the reduction engine, no row may count
  // a queued operation. A lost count step keeps a flush or a drop waiting for good.
  logic rows_counted;

  always_comb begin
    rows_counted = 1'b0;
    for (int row = 0; row < ROWS; row++) begin
      rows_counted |= row_count_q[row] != '0;
    end
  end

  row_counts_drain :
  assert property (@(posedge clk) disable iff (!rst_n) ops_idle |-> !rows_counted)
  else $error("alc: a row counts queued operations while the queue and engines are empty");

  // A reduction's Comp is queued in the cycle before its last result, for the line
  // register that the result then lands in
  logic [2:0] due_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_hit_q <= '0;
    end else begin
      due_hit_q <= reduce_due_hit;
    end
  end

  reduce_comp_before_last_result :
  assert property (@(posedge clk) disable iff (!rst_n) reduce_last_hit == due_hit_q)
  else $error("alc: reduction Comp queued for line registers %b, last result hit %b",
              due_hit_q, reduce_last_hit);

  one_hold_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(error_flush && last_pin_flush))
  else $error("alc: error flush and last pin flush in one cycle");

  line_read_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_rd_valid |-> row_count_q[job_row_q] == '0)
  else $error("alc: row %0d read for writeback with operations queued", job_row_q);

  // ALU issue rules
  logic    valid_1_q;
  logic    valid_2_q;
  alu_op_t op_1_q;
  alu_op_t op_2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1_q <= 1'b0;
      valid_2_q <= 1'b0;
    end else begin
      valid_1_q <= alc_alu_valid;
      valid_2_q <= valid_1_q;
    end
  end

  always_ff @(posedge clk) begin
    op_1_q <= alc_alu_op;
    op_2_q <= op_1_q;
  end

  no_result_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    alc_alu_valid && alc_alu_op.op != AMO_FADD |-> !(valid_2_q && op_2_q.op == AMO_FADD))
  else $error("alc: one-stage operation two cycles after an FP add");

  no_word_in_fp_add :
  assert property (@(posedge clk) disable iff (!rst_n)
    alc_alu_valid |->
      !(valid_1_q && op_1_q.op == AMO_FADD && op_1_q.tag == alc_alu_op.tag) &&
      !(valid_2_q && op_2_q.op == AMO_FADD && op_2_q.tag == alc_alu_op.tag))
  else $error("alc: operation on a word whose FP add is still in the ALU");

  // Queued operations start from the newest word
  // We keep the value that the install and every queued result before it left in a
  // word. An operation that the data store answered late, and that the forwarding did
  // not cover, returns an older value.
  word_t                       shadow_q     [ALC_LINES] [LINE_WORDS];
  logic      [            1:0] lane_q       [ TRACKERS];
  logic                        queued_ok;
  alc_slot_t                   result_slot;
  logic      [LINE_WORD_W-1:0] result_word;
  word_t                       shadow_word;
  word_t                       expected_old;

  assign queued_ok = alu_alc_result_valid && !head_result &&
      alu_alc_result.status == STATUS_OK;

  // A sync answer carries the done flag in bit 63 in place of the word's own bit
  assign result_slot = alu_alc_result.tag[ALU_TAG_W-1-:ALC_SLOT_W];
  assign result_word = alu_alc_result.tag[LINE_WORD_W-1:0];
  assign shadow_word = shadow_q[result_slot][result_word];

  always_comb begin
    case (lane_q[trk_t'(alu_alc_result.owner)])
      2'b00:   expected_old = {32'd0, shadow_word[31:0]};
      2'b01:   expected_old = {32'd0, shadow_word[63:32]};
      default: expected_old = shadow_word;
    endcase
  end

  always_ff @(posedge clk) begin
    if (alc_alu_valid) begin
      lane_q[trk_t'(alc_alu_op.owner)] <= {alc_alu_op.size64, alc_alu_op.upper};
    end
    for (int word = 0; word < LINE_WORDS; word++) begin
      if (line_wr_done[word] && line_wr_row != SCRATCH_ROW) begin
        shadow_q[alc_slot_t'(line_wr_row)][word] <= line_wr_data[word];
      end
    end
    if (queued_ok && alu_alc_result.write) begin
      shadow_q[result_slot][result_word] <= alu_alc_result.word;
    end
    if (reduce_wr_valid) begin
      for (int word = 0; word < LINE_WORDS; word++) begin
        shadow_q[alc_slot_t'(reduce_wr_row)][word] <= reduce_wr_data[word];
      end
    end
  end

  queued_reads_newest_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    queued_ok |-> alu_alc_result.sync ? alu_alc_result.result[62:0] == expected_old[62:0] :
        alu_alc_result.result == expected_old)
  else $error("alc: operation on slot %0d word %0d started from 0x%0h, the word holds 0x%0h",
              result_slot, result_word, alu_alc_result.result, expected_old);

  // The operand words clear one cycle after the allocation, so nothing may reach a
  // tracker's word in that cycle.
  logic alloc_q;
  trk_t alloc_trk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= 1'b0;
    end else begin
      alloc_q <= ing_alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    alloc_trk_q <= ing_alloc_id;
  end

  no_beat_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_q |->
      !(lb_alc_din_valid && lb_alc_din.owner == OWNER_W'(alloc_trk_q)) &&
      !(lb_alc_rbeat_valid && lb_alc_rbeat.owner == OWNER_W'(alloc_trk_q)) &&
      !(head_result_valid && head_result_trk == alloc_trk_q))
  else $error("alc: beat or result for tracker %0d in the cycle after its allocation",
              alloc_trk_q);

  // An eviction takes an open slot with nothing queued, while the hazard unit is held
  evict_of_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    evict_request |-> slot_valid_q[evict_slot] && !slot_flushing_q[evict_slot] &&
      !flush_pending_q[evict_slot] && row_count_q[evict_slot] == '0 && !alc_haz_ready)
  else $error("alc: eviction of slot %0d, which is not idle", evict_slot);

  // Sync requests
  // A staged sync request enters the queue only with its lookup, and the hazard unit
  // picks nothing while it waits. A head sync request fires only after its lookup.
  sync_push_with_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && stage_sync |-> alc_sync_lookup_valid && alc_sync_lookup_trk == stage_trk)
  else $error("alc: sync request of tracker %0d queued without a lookup", stage_trk);

  no_pick_while_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_hold |-> !haz_alc_enqueue_valid && !haz_alc_flush_valid && !push_valid)
  else $error("alc: pick or push while a staged sync request waits for its lookup");

  sync_fire_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) head_fire && head_sync |-> head_looked_up)
  else $error("alc: head sync request of tracker %0d fired without a lookup", cand_trk);

  only_sync_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_alc_result_valid && alu_alc_result.parked |-> alu_alc_result.sync)
  else $error("alc: atomic result of tracker %0d parked", alu_alc_result.owner);

  sync_failure_without_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_alc_result_valid && alu_alc_result.sync && alu_alc_result.status != STATUS_OK |->
      alu_alc_result.result == '0 && !alu_alc_result.parked)
  else $error("alc: failed sync request of tracker %0d returns a value or parks",
              alu_alc_result.owner);

  // verilator lint_on SYNCASYNCNET

endmodule
