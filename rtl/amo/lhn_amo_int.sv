// Integer atomic operations on the whole 64-bit word. The old word goes into every
// operator without a lane select. The add and the compares work on fixed slices and
// pick the lane at their outputs, the logic operations and swap take the operand
// placed in its lane, and every result holds the old half outside the lane.

module lhn_amo_int
  import lhn_pkg::*;
(
    input  amo_op_e        op,
    input  logic           size64,
    input  logic           upper,
    input  word_t          old_word,
    input  logic    [63:0] operand,
    input  logic    [63:0] compare,
    output word_t          new_word,
    output logic           compare_hit
);

  localparam int HALF_W = 32;

  // Operand in its lane
  logic [63:0] lane_mask;
  logic [63:0] operand_placed;

  always_comb begin
    if (size64) begin
      lane_mask      = '1;
      operand_placed = operand;
    end else if (upper) begin
      lane_mask      = {{HALF_W{1'b1}}, {HALF_W{1'b0}}};
      operand_placed = {operand[HALF_W-1:0], {HALF_W{1'b0}}};
    end else begin
      lane_mask      = {{HALF_W{1'b0}}, {HALF_W{1'b1}}};
      operand_placed = {{HALF_W{1'b0}}, operand[HALF_W-1:0]};
    end
  end

  // Logic operations and swap
  word_t and_word;
  word_t or_word;
  word_t xor_word;
  word_t swap_word;

  assign and_word  = old_word & (operand_placed | ~lane_mask);
  assign or_word   = old_word | operand_placed;
  assign xor_word  = old_word ^ operand_placed;
  assign swap_word = operand_placed | (old_word & ~lane_mask);

  // Add
  // The adders take the operand as it comes, one over the whole word, whose low half
  // also serves the lower lane, and one for the upper lane. The lane is picked at the
  // output, so the lane selects run beside the carry trees.
  logic  [      63:0] word_sum;
  logic  [HALF_W-1:0] upper_sum;
  logic               word_carry;
  logic               upper_carry;
  word_t              add_word;

  lhn_amo_add #(
      .WIDTH(64)
  ) u_word_add (
      .a        (old_word),
      .b        (operand),
      .carry_in (1'b0),
      .sum      (word_sum),
      .carry_out(word_carry)
  );

  lhn_amo_add #(
      .WIDTH(HALF_W)
  ) u_upper_add (
      .a        (old_word[63:HALF_W]),
      .b        (operand[HALF_W-1:0]),
      .carry_in (1'b0),
      .sum      (upper_sum),
      .carry_out(upper_carry)
  );

  always_comb begin
    if (size64) begin
      add_word = word_sum;
    end else if (upper) begin
      add_word = {upper_sum, old_word[HALF_W-1:0]};
    end else begin
      add_word = {old_word[63:HALF_W], word_sum[HALF_W-1:0]};
    end
  end

  // Min and max
  // Each lane is compared on its own, one bit wider for the sign, and the lane's
  // result is picked afterwards.
  logic        is_signed;
  logic [64:0] full_difference;
  logic [32:0] low_difference;
  logic [32:0] high_difference;
  logic        full_carry;
  logic        low_carry;
  logic        high_carry;
  logic        old_less;
  logic        keep_old;

  assign is_signed = (op == AMO_SMIN) || (op == AMO_SMAX);

  lhn_amo_add #(
      .WIDTH(65)
  ) u_full_compare (
      .a        ({is_signed && old_word[63], old_word}),
      .b        (~{is_signed && operand[63], operand}),
      .carry_in (1'b1),
      .sum      (full_difference),
      .carry_out(full_carry)
  );

  lhn_amo_add #(
      .WIDTH(HALF_W + 1)
  ) u_low_compare (
      .a        ({is_signed && old_word[HALF_W-1], old_word[HALF_W-1:0]}),
      .b        (~{is_signed && operand[HALF_W-1], operand[HALF_W-1:0]}),
      .carry_in (1'b1),
      .sum      (low_difference),
      .carry_out(low_carry)
  );

  lhn_amo_add #(
      .WIDTH(HALF_W + 1)
  ) u_high_compare (
      .a        ({is_signed && old_word[63], old_word[63:HALF_W]}),
      .b        (~{is_signed && operand[HALF_W-1], operand[HALF_W-1:0]}),
      .carry_in (1'b1),
      .sum      (high_difference),
      .carry_out(high_carry)
  );

  assign old_less = size64 ? full_difference[64] :
      upper ? high_difference[HALF_W] : low_difference[HALF_W];
  assign keep_old = ((op == AMO_SMIN) || (op == AMO_UMIN)) ? old_less : !old_less;

  // Compare-and-swap
  logic low_equal;
  logic high_equal;
  logic upper_equal;

  assign low_equal   = old_word[HALF_W-1:0] == compare[HALF_W-1:0];
  assign high_equal  = old_word[63:HALF_W] == compare[63:HALF_W];
  assign upper_equal = old_word[63:HALF_W] == compare[HALF_W-1:0];
  assign compare_hit = size64 ? (low_equal && high_equal) : upper ? upper_equal : low_equal;

  // Result
  // The min and max compare settles last, so it picks between the old word and the
  // other results as the final select.
  word_t picked_word;
  logic  minmax_op;

  assign minmax_op = op inside {AMO_SMIN, AMO_UMIN, AMO_SMAX, AMO_UMAX};

  always_comb begin
    unique case (op)
      AMO_ADD: picked_word = add_word;
      AMO_AND: picked_word = and_word;
      AMO_OR:  picked_word = or_word;
      AMO_XOR: picked_word = xor_word;
      default: picked_word = swap_word;
    endcase
  end

  assign new_word = (minmax_op && keep_old) ? old_word : picked_word;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_carries;
  assign unused_carries = ^{word_carry, upper_carry, full_carry, full_difference[63:0],
                            low_carry, low_difference[HALF_W-1:0], high_carry,
                            high_difference[HALF_W-1:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
