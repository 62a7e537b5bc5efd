// Line reduction lanes of the atomic line cache.
// Four 64-bit lanes apply one reduction to one beat of a line per cycle, or to half a
// beat for an FP32 add. We register every op on entry and do all of its work from
// flops: the forwarding over our own results of the last three cycles, the one-stage
// operations and stage 0 of the FP adders. A one-stage result therefore leaves two
// cycles after issue and an FP add result four, through one shared result register.

module lhn_amo_lanes
  import lhn_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          alc_lanes_valid,
    input  lanes_op_t     alc_lanes_op,
    output logic          lanes_alc_result_valid,
    output lanes_result_t lanes_alc_result,
    output logic          lanes_alc_short_block
);

  localparam int HALF_W = 32;
  localparam int HALF_WORDS = LANES / 2;
  localparam int FORWARD_DEPTH = 3;
  localparam int HISTORY_DEPTH = FORWARD_DEPTH - 1;

  logic          result_valid_d;
  lanes_result_t result_d;

  // Op register
  logic          op_valid_s0;
  lanes_op_t     op_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s0 <= 1'b0;
    end else begin
      op_valid_s0 <= alc_lanes_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (alc_lanes_valid) begin
      op_s0 <= alc_lanes_op;
    end
  end

  // Forwarding
  // Entry 0 is the result register and the others are the results of the cycles
  // before it. A cycle without a result leaves an invalid entry behind.
  typedef struct packed {
    alc_slot_t         slot;
    logic              beat;
    logic [LANES-1:0]  word_valid;
    word_t [LANES-1:0] word;
  } forward_t;

  logic     forward_valid  [FORWARD_DEPTH];
  forward_t forward_entry  [FORWARD_DEPTH];
  logic     history_valid_q[HISTORY_DEPTH];
  forward_t history_entry_q[HISTORY_DEPTH];

  assign forward_valid[0]            = lanes_alc_result_valid;
  assign forward_entry[0].slot       = lanes_alc_result.slot;
  assign forward_entry[0].beat       = lanes_alc_result.beat;
  assign forward_entry[0].word_valid = lanes_alc_result.word_valid;
  assign forward_entry[0].word       = lanes_alc_result.word;
  for (genvar depth = 1; depth < FORWARD_DEPTH; depth++) begin : gen_forward
    assign forward_valid[depth] = history_valid_q[depth-1];
    assign forward_entry[depth] = history_entry_q[depth-1];
  end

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
        history_entry_q[depth] <= forward_entry[depth];
      end
    end
  end

  // Youngest match wins, word by word
  // We match the op at the port against the entries as they will stand when it
  // reaches the op register, and register the picks. The compare then stays off the
  // forwarded words, which pass one AND-OR level ahead of the adders.
  logic     next_valid[FORWARD_DEPTH];
  forward_t next_entry[FORWARD_DEPTH];

  assign next_valid[0]            = result_valid_d;
  assign next_entry[0].slot       = result_d.slot;
  assign next_entry[0].beat       = result_d.beat;
  assign next_entry[0].word_valid = result_d.word_valid;
  assign next_entry[0].word       = result_d.word;
  for (genvar depth = 1; depth < FORWARD_DEPTH; depth++) begin : gen_next
    assign next_valid[depth] = forward_valid[depth-1];
    assign next_entry[depth] = forward_entry[depth-1];
  end

  logic [FORWARD_DEPTH-1:0] forward_hit_d   [LANES];
  logic [FORWARD_DEPTH-1:0] forward_pick_d  [LANES];
  logic [FORWARD_DEPTH-1:0] forward_pick_s0 [LANES];
  logic [        LANES-1:0] forward_none_d;
  logic [        LANES-1:0] forward_none_s0;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int depth = 0; depth < FORWARD_DEPTH; depth++) begin
        forward_hit_d[lane][depth] = next_valid[depth] &&
            next_entry[depth].slot == alc_lanes_op.slot &&
            next_entry[depth].beat == alc_lanes_op.beat && next_entry[depth].word_valid[lane];
        forward_pick_d[lane][depth] = forward_hit_d[lane][depth];
        for (int younger = 0; younger < depth; younger++) begin
          forward_pick_d[lane][depth] = forward_pick_d[lane][depth] &&
              !forward_hit_d[lane][younger];
        end
      end
      forward_none_d[lane] = forward_hit_d[lane] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (alc_lanes_valid) begin
      forward_pick_s0 <= forward_pick_d;
      forward_none_s0 <= forward_none_d;
    end
  end

  word_t [LANES-1:0] old_s0;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      old_s0[lane] = op_s0.old[lane] & {64{forward_none_s0[lane]}};
      for (int depth = 0; depth < FORWARD_DEPTH; depth++) begin
        old_s0[lane] = old_s0[lane] |
            (forward_entry[depth].word[lane] & {64{forward_pick_s0[lane][depth]}});
      end
    end
  end

  // One-stage operations
  logic              is_fadd_s0;
  word_t [LANES-1:0] one_stage_word_s0;

  assign is_fadd_s0 = op_s0.op == AMO_FADD;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    lhn_amo_lanes_word u_word (
        .op      (op_s0.op),
        .size64  (op_s0.size64),
        .old_word(old_s0[lane]),
        .operand (op_s0.operand[lane]),
        .new_word(one_stage_word_s0[lane])
    );
  end

  // FP add pipeline
  typedef struct packed {
    trk_t                  trk;
    alc_slot_t             slot;
    logic                  size64;
    logic                  beat;
    logic                  half;
    logic                  last;
    logic [LANE_ELEMS-1:0] select;
    word_t [LANES-1:0]     old;
  } fadd_side_t;

  logic                         fadd_load_s0;
  logic                         fadd_valid_s1;
  logic                         fadd_valid_s2;
  fadd_side_t                   fadd_side_d;
  fadd_side_t                   fadd_side_s1;
  fadd_side_t                   fadd_side_s2;
  word_t      [LANES-1:0]       fp64_sum_s2;
  logic       [LANES-1:0][31:0] fp32_sum_s2;

  assign fadd_load_s0 = op_valid_s0 && is_fadd_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fadd_valid_s1 <= 1'b0;
      fadd_valid_s2 <= 1'b0;
    end else begin
      fadd_valid_s1 <= fadd_load_s0;
      fadd_valid_s2 <= fadd_valid_s1;
    end
  end

  // The forwarded old words ride along for the merge after the sum
  assign fadd_side_d.trk    = op_s0.trk;
  assign fadd_side_d.slot   = op_s0.slot;
  assign fadd_side_d.size64 = op_s0.size64;
  assign fadd_side_d.beat   = op_s0.beat;
  assign fadd_side_d.half   = op_s0.half;
  assign fadd_side_d.last   = op_s0.last;
  assign fadd_side_d.select = op_s0.select;
  assign fadd_side_d.old    = old_s0;

  always_ff @(posedge clk) begin
    if (fadd_load_s0) begin
      fadd_side_s1 <= fadd_side_d;
    end
    if (fadd_valid_s1) begin
      fadd_side_s2 <= fadd_side_s1;
    end
  end

  lhn_amo_lanes_fadd u_fadd (
      .clk        (clk),
      .load64_s0  (fadd_load_s0 && op_s0.size64),
      .load32_s0  (fadd_load_s0 && !op_s0.size64),
      .load64_s1  (fadd_valid_s1 && fadd_side_s1.size64),
      .load32_s1  (fadd_valid_s1 && !fadd_side_s1.size64),
      .half_s0    (op_s0.half),
      .old_s0     (old_s0),
      .operand_s0 (op_s0.operand),
      .fp64_sum_s2(fp64_sum_s2),
      .fp32_sum_s2(fp32_sum_s2)
  );

  // An FP32 add writes only the words of its half
  logic [LANES-1:0] fadd_word_valid_s2;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_fadd_valid
    localparam int HALF = lane / HALF_WORDS;

    assign fadd_word_valid_s2[lane] = fadd_side_s2.size64 || (fadd_side_s2.half == 1'(HALF));
  end

  // Result words
  // Each 32-bit element takes the FP64 sum, an FP32 sum, a one-stage result or its old
  // value. The choice comes from flops alone, so the sums and the one-stage results
  // meet a single AND-OR ahead of the result register. An element that is not
  // selected keeps its old value.
  logic  [LANE_ELEMS-1:0] take_fp64_s2;
  logic  [LANE_ELEMS-1:0] take_fp32_s2;
  logic  [LANE_ELEMS-1:0] keep_fadd_old_s2;
  logic  [LANE_ELEMS-1:0] take_one_stage_s0;
  logic  [LANE_ELEMS-1:0] keep_old_s0;
  word_t [     LANES-1:0] result_word_d;

  for (genvar element = 0; element < LANE_ELEMS; element++) begin : gen_result_word
    localparam int LANE = element / 2;
    localparam int SIDE = element % 2;
    localparam int FP32_ELEMENT = 2 * (LANE % HALF_WORDS) + SIDE;

    logic fadd_write_s2;

    assign fadd_write_s2 = fadd_word_valid_s2[LANE] && fadd_side_s2.select[element];
    assign take_fp64_s2[element] = fadd_valid_s2 && fadd_side_s2.size64 && fadd_write_s2;
    assign take_fp32_s2[element] = fadd_valid_s2 && !fadd_side_s2.size64 && fadd_write_s2;
    assign keep_fadd_old_s2[element] = fadd_valid_s2 && !fadd_write_s2;
    assign take_one_stage_s0[element] = !fadd_valid_s2 && op_s0.select[element];
    assign keep_old_s0[element] = !fadd_valid_s2 && !op_s0.select[element];

    assign result_word_d[LANE][SIDE*HALF_W+:HALF_W] =
        (fp64_sum_s2[LANE][SIDE*HALF_W+:HALF_W] & {HALF_W{take_fp64_s2[element]}}) |
        (fp32_sum_s2[FP32_ELEMENT] & {HALF_W{take_fp32_s2[element]}}) |
        (fadd_side_s2.old[LANE][SIDE*HALF_W+:HALF_W] & {HALF_W{keep_fadd_old_s2[element]}}) |
        (one_stage_word_s0[LANE][SIDE*HALF_W+:HALF_W] & {HALF_W{take_one_stage_s0[element]}}) |
        (old_s0[LANE][SIDE*HALF_W+:HALF_W] & {HALF_W{keep_old_s0[element]}});
  end

  // Result register
  // An FP add result takes the register if the issuer breaks the short-block rule and
  // a one-stage result arrives in the same cycle. The checker flags that case.
  assign result_valid_d = fadd_valid_s2 || (op_valid_s0 && !is_fadd_s0);

  always_comb begin
    if (fadd_valid_s2) begin
      result_d.trk        = fadd_side_s2.trk;
      result_d.slot       = fadd_side_s2.slot;
      result_d.beat       = fadd_side_s2.beat;
      result_d.half       = fadd_side_s2.half;
      result_d.last       = fadd_side_s2.last;
      result_d.word_valid = fadd_word_valid_s2;
    end else begin
      result_d.trk        = op_s0.trk;
      result_d.slot       = op_s0.slot;
      result_d.beat       = op_s0.beat;
      result_d.half       = op_s0.half;
      result_d.last       = op_s0.last;
      result_d.word_valid = '1;
    end
    result_d.word = result_word_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_alc_result_valid <= 1'b0;
    end else begin
      lanes_alc_result_valid <= result_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid_d) begin
      lanes_alc_result <= result_d;
    end
  end

  // A one-stage op issued now would reach the result register with the FP add that
  // is in stage 1
  assign lanes_alc_short_block = fadd_valid_s1;

endmodule
