// Result timing, status and issue rules of lhn_amo_alu. We keep our own record of
// every accepted operation and of the poison state of the last three results.

module lhn_amo_alu_chk
  import lhn_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               alc_alu_valid,
    input alu_op_t                                            alc_alu_op,
    input logic                                               alu_alc_result_valid,
    input alu_result_t                                        alu_alc_result,
    input logic                                               fp32_load_s0,
    input logic                                               fp32_load_s1,
    input logic                                               fp64_load_s0,
    input logic                                               fp64_load_s1,
    input logic                                               sync_alc_result_valid,
    input lhn_sync_pkg::sync_result_t                         sync_alc_result,
    input logic        [$bits(owner_t)+$bits(alu_tag_t)+66:0] fadd_side_s1
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  localparam int FADD_LATENCY = 3;

  typedef struct packed {
    logic     valid;
    logic     fadd;
    logic     size64;
    logic     error;
    logic     poison;
    logic     cas;
    logic     sync;
    owner_t   owner;
    alu_tag_t tag;
  } accepted_t;

  // Accepted operations, index 1 accepted one cycle ago
  accepted_t accepted_q      [   1:FADD_LATENCY];
  accepted_t accepted_now;
  accepted_t finishing;
  logic      result_due;

  // Poison state of the results of this cycle and the two before
  logic      history_valid_q [1:ALU_FWD_DEPTH-1];
  alu_tag_t  history_tag_q   [1:ALU_FWD_DEPTH-1];
  logic      history_poison_q[1:ALU_FWD_DEPTH-1];
  logic      poison_now;

  always_comb begin
    finishing = '0;
    if (accepted_q[1].valid && !accepted_q[1].fadd) finishing = accepted_q[1];
    if (accepted_q[FADD_LATENCY].valid && accepted_q[FADD_LATENCY].fadd) begin
      finishing = accepted_q[FADD_LATENCY];
    end
  end

  assign result_due = finishing.valid;

  // The youngest matching result decides the poison state of a new operation
  always_comb begin
    poison_now = alc_alu_op.old_poison;
    for (int depth = ALU_FWD_DEPTH - 1; depth >= 1; depth--) begin
      if (history_valid_q[depth] && history_tag_q[depth] == alc_alu_op.tag) begin
        poison_now = history_poison_q[depth];
      end
    end
    if (finishing.valid && finishing.tag == alc_alu_op.tag) poison_now = finishing.poison;
  end

  always_comb begin
    accepted_now        = '0;
    accepted_now.valid  = alc_alu_valid;
    accepted_now.fadd   = alc_alu_op.op == AMO_FADD && !alc_alu_op.sync;
    accepted_now.size64 = alc_alu_op.size64;
    accepted_now.error  = poison_now || (alc_alu_op.op > AMO_FMAX);
    accepted_now.poison = poison_now;
    accepted_now.cas    = alc_alu_op.op == AMO_CAS;
    accepted_now.sync   = alc_alu_op.sync;
    accepted_now.owner  = alc_alu_op.owner;
    accepted_now.tag    = alc_alu_op.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int depth = 1; depth <= FADD_LATENCY; depth++) accepted_q[depth] <= '0;
      for (int depth = 1; depth < ALU_FWD_DEPTH; depth++) history_valid_q[depth] <= 1'b0;
    end else begin
      accepted_q[1] <= accepted_now;
      for (int depth = 2; depth <= FADD_LATENCY; depth++) accepted_q[depth] <= accepted_q[depth-1];
      history_valid_q[1] <= finishing.valid;
      history_tag_q[1] <= finishing.tag;
      history_poison_q[1] <= finishing.poison;
      for (int depth = 2; depth < ALU_FWD_DEPTH; depth++) begin
        history_valid_q[depth]  <= history_valid_q[depth-1];
        history_tag_q[depth]    <= history_tag_q[depth-1];
        history_poison_q[depth] <= history_poison_q[depth-1];
      end
    end
  end

  // Result timing
  result_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) alu_alc_result_valid == result_due)
  else $error("amo_alu: result valid %b, expected %b", alu_alc_result_valid, result_due);

  result_of_operation :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_alc_result_valid |-> alu_alc_result.owner == finishing.owner &&
        alu_alc_result.tag == finishing.tag)
  else
    $error(
        "amo_alu: result for owner %0h tag %0h, expected %0h %0h",
        alu_alc_result.owner,
        alu_alc_result.tag,
        finishing.owner,
        finishing.tag
    );

  // Status
  error_exactly_when_poisoned_or_undefined :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_alc_result_valid && !finishing.sync |->
        (alu_alc_result.status == STATUS_ERROR) == finishing.error)
  else
    $error(
        "amo_alu: status %0d for tag %0h, error expected %b",
        $sampled(
            alu_alc_result.status
        ),
        $sampled(
            alu_alc_result.tag
        ),
        $sampled(
            finishing.error
        )
    );

  status_defined :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_alc_result_valid && !finishing.sync |->
        alu_alc_result.status inside {STATUS_OK, STATUS_ERROR})
  else $error("amo_alu: status %0d", alu_alc_result.status);

  no_write_with_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_alc_result_valid && !finishing.sync && alu_alc_result.status == STATUS_ERROR |->
        !alu_alc_result.write && alu_alc_result.result == '0)
  else $error("amo_alu: error result writes or returns a value");

  only_failed_compare_skips_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_alc_result_valid && !finishing.sync && alu_alc_result.status == STATUS_OK &&
        !alu_alc_result.write |->
        finishing.cas)
  else $error("amo_alu: OK result without a write for tag %0h", alu_alc_result.tag);

  narrow_result_zero_extended :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_alc_result_valid && !finishing.size64 |-> alu_alc_result.result[63:32] == '0)
  else $error("amo_alu: 32-bit result %h", alu_alc_result.result);

  // Sync requests
  // The sync unit's outcome comes in step with the result register and replaces it
  // whole. A poisoned word is never written.
  sync_outcome_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_alc_result_valid == (alu_alc_result_valid && finishing.sync))
  else $error("amo_alu: sync outcome valid %b, sync result due %b", sync_alc_result_valid,
              alu_alc_result_valid && finishing.sync);

  sync_result_of_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_alc_result_valid && finishing.sync |->
        alu_alc_result.sync && owner_t'(sync_alc_result.trk) == alu_alc_result.owner &&
        alu_alc_result.word == sync_alc_result.word &&
        alu_alc_result.write == sync_alc_result.write &&
        alu_alc_result.result == sync_alc_result.result &&
        alu_alc_result.status == sync_alc_result.status &&
        alu_alc_result.parked == !sync_alc_result.answer)
  else $error("amo_alu: sync result for owner %0h differs from the sync unit's outcome",
              alu_alc_result.owner);

  no_sync_write_on_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_alc_result_valid && finishing.sync && finishing.poison |-> !alu_alc_result.write)
  else $error("amo_alu: sync request wrote a poisoned word");

  only_sync_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_alc_result_valid && !finishing.sync |-> !alu_alc_result.sync && !alu_alc_result.parked)
  else $error("amo_alu: atomic result marked as a sync result");

  // Issue rules that the line cache must keep
  no_result_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    alc_alu_valid && alc_alu_op.op != AMO_FADD |->
        !(accepted_q[FADD_LATENCY-1].valid && accepted_q[FADD_LATENCY-1].fadd))
  else $error("amo_alu: one-stage operation two cycles after an FP add");

  no_operation_behind_fp_add :
  assert property (@(posedge clk) disable iff (!rst_n)
    alc_alu_valid |->
        !(accepted_q[1].valid && accepted_q[1].fadd && accepted_q[1].tag == alc_alu_op.tag) &&
        !(accepted_q[2].valid && accepted_q[2].fadd && accepted_q[2].tag == alc_alu_op.tag))
  else $error("amo_alu: operation on tag %0h while an FP add on it is in flight", alc_alu_op.tag);

  // Register enables
  // The FP add stages hold their registers unless an FP add of their width enters,
  // so that the clock of an idle adder can be gated.
  logic accepted_fadd;

  assign accepted_fadd = alc_alu_valid && alc_alu_op.op == AMO_FADD;

  fp32_stage1_load_only_for_fp32_add :
  assert property (@(posedge clk) disable iff (!rst_n)
    fp32_load_s0 |-> accepted_fadd && !alc_alu_op.size64)
  else $error("amo_alu: FP32 stage 1 loaded without an FP32 add");

  fp64_stage1_load_only_for_fp64_add :
  assert property (@(posedge clk) disable iff (!rst_n)
    fp64_load_s0 |-> accepted_fadd && alc_alu_op.size64)
  else $error("amo_alu: FP64 stage 1 loaded without an FP64 add");

  fp32_stage2_load_only_for_fp32_add :
  assert property (@(posedge clk) disable iff (!rst_n)
    fp32_load_s1 |-> accepted_q[1].valid && accepted_q[1].fadd && !accepted_q[1].size64)
  else $error("amo_alu: FP32 stage 2 loaded without an FP32 add in stage 1");

  fp64_stage2_load_only_for_fp64_add :
  assert property (@(posedge clk) disable iff (!rst_n)
    fp64_load_s1 |-> accepted_q[1].valid && accepted_q[1].fadd && accepted_q[1].size64)
  else $error("amo_alu: FP64 stage 2 loaded without an FP64 add in stage 1");

  fadd_side_held_without_fp_add :
  assert property (@(posedge clk) disable iff (!rst_n) !accepted_fadd |=> fadd_side_s1 === $past(
      fadd_side_s1
  ))
  else $error("amo_alu: FP add stage 1 registers changed without an FP add");

endmodule
