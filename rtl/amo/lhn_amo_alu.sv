// Atomic ALU of the atomic line cache.
// Every operation reads its old word through a forwarding network over the results of
// the last three cycles, so dependent operations on one word need no wait for the
// cache RAM. Integer operations and FP min and max finish in the acceptance cycle and
// FP add takes two more stages. Both paths share the one result register. The
// integer unit, the FP64 adder and the FP64 min and max take the forwarded word
// without a lane select, because they hold the longest paths from the old word.
// A sync request hands its forwarded old word to the sync unit, and the unit's outcome,
// registered like ours, takes the place of our result in the cycle after.

module lhn_amo_alu
  import lhn_pkg::*;
  import lhn_sync_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    // One operation per cycle, no backpressure. For 32 bits, operand and compare
    // are always taken from bits 31:0, whichever half upper selects.
    input  logic         alc_alu_valid,
    input  alu_op_t      alc_alu_op,
    // Result one cycle after acceptance, three for FP add. The issuer must never let
    // two results meet, and must not start an operation on a word while an FP add on
    // that word is in its first two stages.
    output logic         alu_alc_result_valid,
    output alu_result_t  alu_alc_result,
    // sync requests
    output word_t        alu_sync_old_word,
    output logic         alu_sync_old_poison,
    input  logic         sync_alc_result_valid,
    input  sync_result_t sync_alc_result
);

  localparam int HALF_W = 32;
  localparam int FP32_EXP_W = 8;
  localparam int FP32_FRAC_W = 23;
  localparam int FP64_EXP_W = 11;
  localparam int FP64_FRAC_W = 52;

  // Forwarding
  // Entry 0 is the result register and the others are the results of the cycles
  // before it. A cycle without a result leaves an invalid entry, so a word written
  // back to the cache more than three cycles ago is read from the cache again.
  localparam int HISTORY_DEPTH = ALU_FWD_DEPTH - 1;

  logic     forward_valid   [ALU_FWD_DEPTH];
  alu_tag_t forward_tag     [ALU_FWD_DEPTH];
  word_t    forward_word    [ALU_FWD_DEPTH];
  logic     forward_poison  [ALU_FWD_DEPTH];
  logic     history_valid_q [HISTORY_DEPTH];
  alu_tag_t history_tag_q   [HISTORY_DEPTH];
  word_t    history_word_q  [HISTORY_DEPTH];
  logic     history_poison_q[HISTORY_DEPTH];
  logic     result_poison_q;
  word_t    old_word_s0;
  logic     old_poison_s0;

  assign forward_valid[0]  = alu_alc_result_valid;
  assign forward_tag[0]    = alu_alc_result.tag;
  assign forward_word[0]   = alu_alc_result.word;
  assign forward_poison[0] = result_poison_q;
  for (genvar depth = 1; depth < ALU_FWD_DEPTH; depth++) begin : gen_forward
    assign forward_valid[depth]  = history_valid_q[depth-1];
    assign forward_tag[depth]    = history_tag_q[depth-1];
    assign forward_word[depth]   = history_word_q[depth-1];
    assign forward_poison[depth] = history_poison_q[depth-1];
  end

  // The youngest match wins. The selects come from flops only, so they settle before
  // the word read from the cache, which then passes one AND-OR level.
  logic [ALU_FWD_DEPTH-1:0] forward_hit_s0;
  logic [ALU_FWD_DEPTH-1:0] forward_pick_s0;
  logic                     forward_none_s0;

  always_comb begin
    for (int depth = 0; depth < ALU_FWD_DEPTH; depth++) begin
      forward_hit_s0[depth]  = forward_valid[depth] && (forward_tag[depth] == alc_alu_op.tag);
      forward_pick_s0[depth] = forward_hit_s0[depth];
      for (int younger = 0; younger < depth; younger++) begin
        forward_pick_s0[depth] = forward_pick_s0[depth] && !forward_hit_s0[younger];
      end
    end
    forward_none_s0 = forward_hit_s0 == '0;
  end

  always_comb begin
    old_word_s0   = alc_alu_op.old & {64{forward_none_s0}};
    old_poison_s0 = alc_alu_op.old_poison && forward_none_s0;
    for (int depth = 0; depth < ALU_FWD_DEPTH; depth++) begin
      old_word_s0   = old_word_s0 | (forward_word[depth] & {64{forward_pick_s0[depth]}});
      old_poison_s0 = old_poison_s0 || (forward_poison[depth] && forward_pick_s0[depth]);
    end
  end

  // History shifts every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int depth = 0; depth < HISTORY_DEPTH; depth++) begin
        history_valid_q[depth] <= 1'b0;
      end
    end else begin
      for (int depth = 0; depth < HISTORY_DEPTH; depth++) begin
        history_valid_q[depth] <= forward_valid[depth];
      end
    end
  end

  for (genvar depth = 0; depth < HISTORY_DEPTH; depth++) begin : gen_history
    always_ff @(posedge clk) begin
      if (forward_valid[depth]) begin
        history_tag_q[depth]    <= forward_tag[depth];
        history_word_q[depth]   <= forward_word[depth];
        history_poison_q[depth] <= forward_poison[depth];
      end
    end
  end

  // Operands
  logic [HALF_W-1:0] old_half_s0;
  logic [      63:0] old_lane_s0;
  logic              opcode_bad_s0;
  logic              error_s0;
  logic              is_fadd_s0;

  assign old_half_s0 = alc_alu_op.upper ? old_word_s0[63:HALF_W] : old_word_s0[HALF_W-1:0];
  assign old_lane_s0 = alc_alu_op.size64 ? old_word_s0 : {{HALF_W{1'b0}}, old_half_s0};
  assign opcode_bad_s0 = alc_alu_op.op > AMO_FMAX;
  assign error_s0 = old_poison_s0 || opcode_bad_s0;
  assign is_fadd_s0 = alc_alu_op.op == AMO_FADD && !alc_alu_op.sync;

  // Sync requests
  assign alu_sync_old_word   = old_word_s0;
  assign alu_sync_old_poison = old_poison_s0;

  // One-stage operations
  // The integer unit and the FP64 min and max take the word as it comes from the
  // forwarding, and only the FP32 min and max wait for the half select.
  word_t              int_word_s0;
  logic               compare_hit_s0;
  logic  [      63:0] fp64_minmax_s0;
  logic  [HALF_W-1:0] fp32_minmax_s0;
  logic               select_max_s0;
  logic               fp_minmax_s0;
  logic  [      63:0] fp_lane_s0;
  word_t              new_word_s0;
  logic               write_s0;

  lhn_amo_int u_int (
      .op         (alc_alu_op.op),
      .size64     (alc_alu_op.size64),
      .upper      (alc_alu_op.upper),
      .old_word   (old_word_s0),
      .operand    (alc_alu_op.operand),
      .compare    (alc_alu_op.compare),
      .new_word   (int_word_s0),
      .compare_hit(compare_hit_s0)
  );

  assign select_max_s0 = alc_alu_op.op == AMO_FMAX;

  lhn_amo_fminmax #(
      .EXP_W (FP64_EXP_W),
      .FRAC_W(FP64_FRAC_W)
  ) u_fminmax64 (
      .select_max(select_max_s0),
      .old_value (old_word_s0),
      .operand   (alc_alu_op.operand),
      .new_value (fp64_minmax_s0)
  );

  lhn_amo_fminmax #(
      .EXP_W (FP32_EXP_W),
      .FRAC_W(FP32_FRAC_W)
  ) u_fminmax32 (
      .select_max(select_max_s0),
      .old_value (old_half_s0),
      .operand   (alc_alu_op.operand[HALF_W-1:0]),
      .new_value (fp32_minmax_s0)
  );

  assign fp_minmax_s0 = (alc_alu_op.op == AMO_FMIN) || (alc_alu_op.op == AMO_FMAX);
  assign fp_lane_s0 = alc_alu_op.size64 ? fp64_minmax_s0 : {{HALF_W{1'b0}}, fp32_minmax_s0};
  assign new_word_s0 = fp_minmax_s0 ? merge_lane(
      old_word_s0, fp_lane_s0, alc_alu_op.size64, alc_alu_op.upper
  ) : int_word_s0;
  assign write_s0 = !error_s0 && !alc_alu_op.sync &&
      ((alc_alu_op.op != AMO_CAS) || compare_hit_s0);

  // FP add pipeline
  logic                  fadd_valid_s1;
  logic                  fadd_valid_s2;
  owner_t                fadd_owner_s1;
  owner_t                fadd_owner_s2;
  alu_tag_t              fadd_tag_s1;
  alu_tag_t              fadd_tag_s2;
  word_t                 fadd_old_s1;
  word_t                 fadd_old_s2;
  logic                  fadd_size64_s1;
  logic                  fadd_size64_s2;
  logic                  fadd_upper_s1;
  logic                  fadd_upper_s2;
  logic                  fadd_poison_s1;
  logic                  fadd_poison_s2;
  logic     [      63:0] fp64_sum_s2;
  logic     [HALF_W-1:0] fp32_sum_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fadd_valid_s1 <= 1'b0;
      fadd_valid_s2 <= 1'b0;
    end else begin
      fadd_valid_s1 <= alc_alu_valid && is_fadd_s0;
      fadd_valid_s2 <= fadd_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (alc_alu_valid && is_fadd_s0) begin
      fadd_owner_s1  <= alc_alu_op.owner;
      fadd_tag_s1    <= alc_alu_op.tag;
      fadd_old_s1    <= old_word_s0;
      fadd_size64_s1 <= alc_alu_op.size64;
      fadd_upper_s1  <= alc_alu_op.upper;
      fadd_poison_s1 <= old_poison_s0;
    end
    if (fadd_valid_s1) begin
      fadd_owner_s2  <= fadd_owner_s1;
      fadd_tag_s2    <= fadd_tag_s1;
      fadd_old_s2    <= fadd_old_s1;
      fadd_size64_s2 <= fadd_size64_s1;
      fadd_upper_s2  <= fadd_upper_s1;
      fadd_poison_s2 <= fadd_poison_s1;
    end
  end

  lhn_amo_fadd #(
      .EXP_W (FP64_EXP_W),
      .FRAC_W(FP64_FRAC_W)
  ) u_fadd64 (
      .clk         (clk),
      .load_s0     (alc_alu_valid && is_fadd_s0 && alc_alu_op.size64),
      .load_s1     (fadd_valid_s1 && fadd_size64_s1),
      .old_value_s0(old_word_s0),
      .operand_s0  (alc_alu_op.operand),
      .sum_s2      (fp64_sum_s2)
  );

  lhn_amo_fadd #(
      .EXP_W (FP32_EXP_W),
      .FRAC_W(FP32_FRAC_W)
  ) u_fadd32 (
      .clk         (clk),
      .load_s0     (alc_alu_valid && is_fadd_s0 && !alc_alu_op.size64),
      .load_s1     (fadd_valid_s1 && !fadd_size64_s1),
      .old_value_s0(old_half_s0),
      .operand_s0  (alc_alu_op.operand[HALF_W-1:0]),
      .sum_s2      (fp32_sum_s2)
  );

  logic  [HALF_W-1:0] fadd_old_half_s2;
  logic  [      63:0] fadd_old_lane_s2;
  logic  [      63:0] fadd_sum_lane_s2;
  word_t              fadd_new_word_s2;

  assign fadd_old_half_s2 = fadd_upper_s2 ? fadd_old_s2[63:HALF_W] : fadd_old_s2[HALF_W-1:0];
  assign fadd_old_lane_s2 = fadd_size64_s2 ? fadd_old_s2 : {{HALF_W{1'b0}}, fadd_old_half_s2};
  assign fadd_sum_lane_s2 = fadd_size64_s2 ? fp64_sum_s2 : {{HALF_W{1'b0}}, fp32_sum_s2};
  assign fadd_new_word_s2 = merge_lane(
      fadd_old_s2, fadd_sum_lane_s2, fadd_size64_s2, fadd_upper_s2
  );

  // Result register
  // An FP add result takes the register if the issuer breaks its rule and a one-stage
  // result arrives in the same cycle. The checker flags that case.
  logic        result_valid_d;
  alu_result_t result_d;
  logic        result_poison_d;

  assign result_valid_d = fadd_valid_s2 || (alc_alu_valid && !is_fadd_s0);

  always_comb begin
    if (fadd_valid_s2) begin
      result_d.owner  = fadd_owner_s2;
      result_d.tag    = fadd_tag_s2;
      result_d.word   = fadd_poison_s2 ? fadd_old_s2 : fadd_new_word_s2;
      result_d.result = fadd_poison_s2 ? '0 : fadd_old_lane_s2;
      result_d.write  = !fadd_poison_s2;
      result_d.status = fadd_poison_s2 ? STATUS_ERROR : STATUS_OK;
      result_d.sync   = 1'b0;
      result_d.parked = 1'b0;
      result_poison_d = fadd_poison_s2;
    end else begin
      result_d.owner  = alc_alu_op.owner;
      result_d.tag    = alc_alu_op.tag;
      result_d.word   = write_s0 ? new_word_s0 : old_word_s0;
      result_d.result = error_s0 ? '0 : old_lane_s0;
      result_d.write  = write_s0;
      result_d.status = error_s0 ? STATUS_ERROR : STATUS_OK;
      result_d.sync   = alc_alu_op.sync;
      result_d.parked = 1'b0;
      result_poison_d = old_poison_s0;
    end
  end

  alu_result_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_alc_result_valid <= 1'b0;
    end else begin
      alu_alc_result_valid <= result_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid_d) begin
      result_q        <= result_d;
      result_poison_q <= result_poison_d;
    end
  end

  // A sync result takes the sync unit's word, answer and status. The select is a flop,
  // so the forwarded word passes one more mux level, beside the cache word's own.
  always_comb begin
    alu_alc_result = result_q;
    if (result_q.sync) begin
      alu_alc_result.word   = sync_alc_result.word;
      alu_alc_result.result = sync_alc_result.result;
      alu_alc_result.write  = sync_alc_result.write;
      alu_alc_result.status = sync_alc_result.status;
      alu_alc_result.parked = !sync_alc_result.answer;
    end
  end

  // The sync outcome names its tracker, which our owner already does
  // verilator lint_off UNUSEDSIGNAL
  logic unused_sync;
  assign unused_sync = ^{sync_alc_result_valid, sync_alc_result.trk};
  // verilator lint_on UNUSEDSIGNAL

  // A 32-bit lane replaces only its half of the word
  function automatic word_t merge_lane(word_t old_word, logic [63:0] lane, logic size64,
                                       logic upper);
    if (size64) begin
      return lane;
    end else if (upper) begin
      return {lane[HALF_W-1:0], old_word[HALF_W-1:0]};
    end else begin
      return {old_word[63:HALF_W], lane[HALF_W-1:0]};
    end
  endfunction

endmodule
