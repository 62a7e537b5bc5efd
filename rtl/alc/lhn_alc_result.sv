// Results of the line cache's ALU. A queue operation's new word is written to the data
// store as it leaves the ALU, and its row count steps a cycle later. A head atomic's
// word goes back to the head unit for the install instead. The answer to the requester
// goes straight to egress when no answer waits, and otherwise into a small queue, which
// also takes the reduction engine's Comps in cycles without an ALU result.

module lhn_alc_result
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
  import lhn_alc_issue_pkg::*;
#(
    parameter int ROWS = ALC_LINES + 1,
    parameter int RSP_DEPTH = 8,
    parameter int PENDING_W = 3
) (
    input logic clk,
    input logic rst_n,

    // ALU results
    input logic        alu_alc_result_valid,
    input alu_result_t alu_alc_result,
    input logic        head_busy,
    input amo_ctl_t    result_ctl,
    input trk_vec_t    recall_lost,

    // data store and row counts
    output logic                    op_wr_valid,
    output logic [$clog2(ROWS)-1:0] op_wr_row,
    output logic [ LINE_WORD_W-1:0] op_wr_word,
    output word_t                   op_wr_data,
    output logic                    finish_valid,
    output logic [$clog2(ROWS)-1:0] finish_row,

    // head atomic results
    output logic  head_result,
    output trk_t  head_result_trk,
    output logic  head_result_write,
    output word_t head_result_word,

    // reduction answers
    input  logic                 reduce_answer_valid,
    output logic                 reduce_answer_ready,
    input  rsp_t                 reduce_answer,
    input  logic [PENDING_W-1:0] pending,

    // answers
    output logic                             alc_egr_rsp_valid,
    input  logic                             egr_alc_rsp_ready,
    output rsp_t                             alc_egr_rsp,
    output logic [$clog2(RSP_DEPTH + 1)-1:0] rsp_count,
    output logic                             rsp_push_ready,
    output logic                             done_valid,
    output trk_t                             done_trk,
    output logic                             parked_valid,
    output trk_t                             parked_trk
);

  localparam int ROW_W = $clog2(ROWS);

  // Write back
  // The new word goes to the data store from the result register. Reads from the next
  // cycle on find it there, and the ALU forwards it to the operations that read the
  // store in this cycle or the two before.
  logic [ROW_W-1:0] result_row;
  logic             finish_q;
  logic [ROW_W-1:0] row_q;

  assign head_result = head_busy && alu_alc_result_valid;
  assign result_row  = ROW_W'(alu_alc_result.tag[ALU_TAG_W-1-:ALC_SLOT_W]);

  assign op_wr_valid = alu_alc_result_valid && !head_result && alu_alc_result.write;
  assign op_wr_row   = result_row;
  assign op_wr_word  = alu_alc_result.tag[LINE_WORD_W-1:0];
  assign op_wr_data  = alu_alc_result.word;

  // The row count steps one cycle after the write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_q <= 1'b0;
    end else begin
      finish_q <= alu_alc_result_valid && !head_result;
    end
  end

  always_ff @(posedge clk) begin
    if (alu_alc_result_valid) begin
      row_q <= result_row;
    end
  end

  assign finish_valid = finish_q;
  assign finish_row = row_q;

  // Head results go to the head unit, which keeps them for the install
  assign head_result_trk = trk_t'(alu_alc_result.owner);
  assign head_result_write = alu_alc_result.write;
  assign head_result_word = alu_alc_result.word;

  // Answers
  trk_t result_trk;
  rsp_t rsp_push;

  assign result_trk = trk_t'(alu_alc_result.owner);
  // A head atomic whose recall was lost ran on a poisoned line and wrote nothing, but
  // it waited on a quarantined owner, so it is answered with poison and not an error.
  assign rsp_push = '{
          op: result_ctl.posted ? RSP_COMP : RSP_AMO_RESULT,
          dest: result_ctl.src,
          txn: result_ctl.txn,
          home_id: alu_alc_result.owner,
          status: recall_lost[result_trk] ? STATUS_POISON : alu_alc_result.status,
          credit_class: CLASS_READ,
          grant: GRANT_I,
          result: result_ctl.posted ? '0 : alu_alc_result.result
      };

  // A result goes straight to egress when no answer waits, and into the queue when
  // egress does not take it.
  logic rsp_queued;
  rsp_t rsp_head;
  logic rsp_direct;

  // A parked sync request is answered later by the sync unit's wake queue. A reduction's
  // Comp takes a cycle without an ALU result, and space not reserved by the ALU.
  logic rsp_new;
  logic rsp_any;
  rsp_t rsp_in;

  assign rsp_new = alu_alc_result_valid && !alu_alc_result.parked;
  assign reduce_answer_ready = !alu_alc_result_valid &&
      int'(rsp_count) + int'(pending) < RSP_DEPTH;
  assign rsp_any = rsp_new || (reduce_answer_valid && reduce_answer_ready);
  assign rsp_in = rsp_new ? rsp_push : reduce_answer;
  assign rsp_direct = rsp_any && !rsp_queued;

  lhn_fifo #(
      .WIDTH($bits(rsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rsp_any && !(rsp_direct && egr_alc_rsp_ready)),
      .push_ready(rsp_push_ready),
      .push_data (rsp_in),
      .pop_valid (rsp_queued),
      .pop_ready (egr_alc_rsp_ready),
      .pop_data  (rsp_head),
      .count     (rsp_count)
  );

  assign alc_egr_rsp_valid = rsp_queued || rsp_any;
  assign alc_egr_rsp = rsp_queued ? rsp_head : rsp_in;

  assign done_valid = alc_egr_rsp_valid && egr_alc_rsp_ready;
  assign done_trk = trk_t'(alc_egr_rsp.home_id);
  assign parked_valid = alu_alc_result_valid && alu_alc_result.parked;
  assign parked_trk = trk_t'(alu_alc_result.owner);

  // Only the answer fields of the control word are needed
  // verilator lint_off UNUSEDSIGNAL
  logic unused_ctl;
  assign unused_ctl = ^{result_ctl.op, result_ctl.size64, result_ctl.word, result_ctl.upper,
                        result_ctl.sync, result_ctl.reduce, alu_alc_result.sync};
  // verilator lint_on UNUSEDSIGNAL

endmodule
