// IEEE 754 adder for one format, round to nearest even, subnormals kept.
// Stage 0 aligns each operand against the other's exponent at once, with two shifters
// driven straight from the two exponent differences, and inverts the aligned bits for a
// subtract. Stage 1 keeps the one that turned out smaller, forms the sticky bit and
// adds or subtracts the significands. Stage 2 normalizes and rounds on parallel paths:
// a cancellation path that shifts left by the leading zero count, whose result is
// exact, and one rounding path for each of the three shifts of at most one bit.

module lhn_amo_fadd #(
    parameter  int EXP_W  = 11,
    parameter  int FRAC_W = 52,
    localparam int WIDTH  = 1 + EXP_W + FRAC_W
) (
    input  logic             clk,
    input  logic             load_s0,
    input  logic             load_s1,
    input  logic [WIDTH-1:0] old_value_s0,
    input  logic [WIDTH-1:0] operand_s0,
    output logic [WIDTH-1:0] sum_s2
);

  // Significand with hidden bit, then carry, significand, guard, round and sticky
  localparam int MANT_W = FRAC_W + 1;
  localparam int ALIGN_W = MANT_W + 3;
  localparam int SUM_W = MANT_W + 4;
  localparam int SHIFT_W = $clog2(ALIGN_W);
  localparam int ZEROS_W = $clog2(ALIGN_W);
  localparam int PADDED_W = 1 << ZEROS_W;
  localparam int ALIGN_FULL_W = MANT_W + (1 << SHIFT_W);
  localparam int STICKY_W = ALIGN_FULL_W - ALIGN_W + 1;
  localparam logic [ALIGN_FULL_W-1:0] ALIGNED_BITS = {
    {(ALIGN_W - 1) {1'b1}}, {(ALIGN_FULL_W - ALIGN_W + 1) {1'b0}}
  };
  localparam logic [EXP_W-1:0] EXP_ONES = '1;
  localparam logic [EXP_W-1:0] EXP_ONE = EXP_W'(1);
  localparam logic [WIDTH-1:0] CANONICAL_NAN = {1'b0, EXP_ONES, 1'b1, {(FRAC_W - 1) {1'b0}}};

  // Unpack
  logic              old_sign_s0;
  logic              operand_sign_s0;
  logic [ EXP_W-1:0] old_exp_s0;
  logic [ EXP_W-1:0] operand_exp_s0;
  logic [MANT_W-1:0] old_mant_s0;
  logic [MANT_W-1:0] operand_mant_s0;
  logic              old_exp_ones_s0;
  logic              operand_exp_ones_s0;
  logic              old_nan_s0;
  logic              operand_nan_s0;
  logic              old_inf_s0;
  logic              operand_inf_s0;

  assign old_sign_s0 = old_value_s0[WIDTH-1];
  assign operand_sign_s0 = operand_s0[WIDTH-1];

  // A subnormal has the exponent of the smallest normal and no hidden bit
  assign old_exp_s0 = (old_value_s0[WIDTH-2:FRAC_W] == '0) ? EXP_ONE : old_value_s0[WIDTH-2:FRAC_W];
  assign operand_exp_s0 = (operand_s0[WIDTH-2:FRAC_W] == '0) ? EXP_ONE : operand_s0[WIDTH-2:FRAC_W];
  assign old_mant_s0 = {old_value_s0[WIDTH-2:FRAC_W] != '0, old_value_s0[FRAC_W-1:0]};
  assign operand_mant_s0 = {operand_s0[WIDTH-2:FRAC_W] != '0, operand_s0[FRAC_W-1:0]};

  assign old_exp_ones_s0 = old_value_s0[WIDTH-2:FRAC_W] == EXP_ONES;
  assign operand_exp_ones_s0 = operand_s0[WIDTH-2:FRAC_W] == EXP_ONES;
  assign old_nan_s0 = old_exp_ones_s0 && (old_value_s0[FRAC_W-1:0] != '0);
  assign operand_nan_s0 = operand_exp_ones_s0 && (operand_s0[FRAC_W-1:0] != '0);
  assign old_inf_s0 = old_exp_ones_s0 && (old_value_s0[FRAC_W-1:0] == '0);
  assign operand_inf_s0 = operand_exp_ones_s0 && (operand_s0[FRAC_W-1:0] == '0);

  // Special results
  logic             special_s0;
  logic [WIDTH-1:0] special_value_s0;
  logic             zero_sign_s0;

  always_comb begin
    special_s0 = old_nan_s0 || operand_nan_s0 || old_inf_s0 || operand_inf_s0;
    if (old_nan_s0 || operand_nan_s0 ||
        (old_inf_s0 && operand_inf_s0 && (old_sign_s0 != operand_sign_s0))) begin
      special_value_s0 = CANONICAL_NAN;
    end else if (old_inf_s0) begin
      special_value_s0 = {old_sign_s0, EXP_ONES, {FRAC_W{1'b0}}};
    end else begin
      special_value_s0 = {operand_sign_s0, EXP_ONES, {FRAC_W{1'b0}}};
    end
  end

  // An exact zero sum is -0 only for -0 plus -0
  assign zero_sign_s0 = old_sign_s0 && operand_sign_s0;

  // Order by exponent
  logic [  EXP_W:0] old_minus_operand_s0;
  logic [  EXP_W:0] operand_minus_old_s0;
  logic             old_big_s0;
  logic             big_sign_s0;
  logic             small_sign_s0;
  logic [EXP_W-1:0] big_exp_s0;

  // The exponent subtracts drive both shifters and the order, so they use the
  // carry-tree adder like the significands.
  logic             old_minus_carry_s0;
  logic             operand_minus_carry_s0;

  lhn_amo_add #(
      .WIDTH(EXP_W + 1)
  ) u_old_minus_operand (
      .a        ({1'b0, old_exp_s0}),
      .b        (~{1'b0, operand_exp_s0}),
      .carry_in (1'b1),
      .sum      (old_minus_operand_s0),
      .carry_out(old_minus_carry_s0)
  );

  lhn_amo_add #(
      .WIDTH(EXP_W + 1)
  ) u_operand_minus_old (
      .a        ({1'b0, operand_exp_s0}),
      .b        (~{1'b0, old_exp_s0}),
      .carry_in (1'b1),
      .sum      (operand_minus_old_s0),
      .carry_out(operand_minus_carry_s0)
  );
  assign old_big_s0 = !old_minus_operand_s0[EXP_W];

  assign big_sign_s0 = old_big_s0 ? old_sign_s0 : operand_sign_s0;
  assign small_sign_s0 = old_big_s0 ? operand_sign_s0 : old_sign_s0;
  assign big_exp_s0 = old_big_s0 ? old_exp_s0 : operand_exp_s0;

  // With equal exponents the operand taken as small can have the larger significand,
  // and its difference then is negative. We find that case here, beside the exponent
  // subtract, so that stage 1 can pick its result without waiting for a carry out.
  // The significand compare is a carry-tree subtract too, because synthesis builds a
  // plain compare as a ripple chain.
  logic [MANT_W-1:0] mant_difference_s0;
  logic              old_mant_not_less_s0;
  logic              swap_s0;

  lhn_amo_add #(
      .WIDTH(MANT_W)
  ) u_mant_compare (
      .a        (old_mant_s0),
      .b        (~operand_mant_s0),
      .carry_in (1'b1),
      .sum      (mant_difference_s0),
      .carry_out(old_mant_not_less_s0)
  );

  assign swap_s0 = (old_exp_s0 == operand_exp_s0) && !old_mant_not_less_s0;

  // Align
  // Both operands are shifted, each by its own difference, so the shifters start as
  // soon as the subtracts do. Both shifted values are registered, and the order picks
  // between them in stage 1, to keep its wide select off the shifters. A shifter
  // takes the low bits of its difference, lowest first because they settle first, and
  // is wide enough that no bit falls off its end.
  // A difference past the shifter's range clears the bits above the sticky part as the
  // last step here, and the significand goes to stage 1 as a sticky flag of its own.
  // Stage 1 then has no select on the aligned bits, whose flag would fan out to all of
  // them just ahead of the adders.
  logic [ALIGN_FULL_W-1:0] old_shifted_s0;
  logic [ALIGN_FULL_W-1:0] operand_shifted_s0;
  logic                    old_far_s0;
  logic                    operand_far_s0;
  logic                    old_far_sticky_s0;
  logic                    operand_far_sticky_s0;

  assign old_far_s0 = operand_minus_old_s0[EXP_W-1:SHIFT_W] != '0;
  assign operand_far_s0 = old_minus_operand_s0[EXP_W-1:SHIFT_W] != '0;
  assign old_far_sticky_s0 = old_far_s0 && old_mant_s0 != '0;
  assign operand_far_sticky_s0 = operand_far_s0 && operand_mant_s0 != '0;
  assign old_shifted_s0 = align_right(
      old_mant_s0, operand_minus_old_s0[SHIFT_W-1:0]
  ) & ~(old_far_s0 ? ALIGNED_BITS : '0);
  assign operand_shifted_s0 = align_right(
      operand_mant_s0, old_minus_operand_s0[SHIFT_W-1:0]
  ) & ~(operand_far_s0 ? ALIGNED_BITS : '0);

  logic subtract_s0;

  assign subtract_s0 = old_sign_s0 != operand_sign_s0;

  // For a subtract the small operand enters the adder inverted, with a carry in. The
  // bits above the sticky part are inverted here, because the subtract flag fans out
  // to all of them, which stage 1 has no time for. Stage 1 inverts only the sticky bit.
  logic [ALIGN_W-1:0] old_upper_s0;
  logic [ALIGN_W-1:0] operand_upper_s0;

  assign old_upper_s0 = {1'b0, old_shifted_s0[ALIGN_FULL_W-1-:ALIGN_W-1]} ^ {ALIGN_W{subtract_s0}};
  assign operand_upper_s0 = {1'b0, operand_shifted_s0[ALIGN_FULL_W-1-:ALIGN_W-1]} ^
      {ALIGN_W{subtract_s0}};

  // Stage 1 registers
  logic                special_s1;
  logic [   WIDTH-1:0] special_value_s1;
  logic                zero_sign_s1;
  logic                swap_s1;
  logic                big_sign_s1;
  logic                small_sign_s1;
  logic [   EXP_W-1:0] big_exp_s1;
  logic [  MANT_W-1:0] old_mant_s1;
  logic [  MANT_W-1:0] operand_mant_s1;
  logic                subtract_s1;
  logic                old_big_s1;
  logic [ ALIGN_W-1:0] old_upper_s1;
  logic [ ALIGN_W-1:0] operand_upper_s1;
  logic [STICKY_W-1:0] old_lower_s1;
  logic [STICKY_W-1:0] operand_lower_s1;
  logic                old_far_sticky_s1;
  logic                operand_far_sticky_s1;

  always_ff @(posedge clk) begin
    if (load_s0) begin
      special_s1            <= special_s0;
      special_value_s1      <= special_value_s0;
      zero_sign_s1          <= zero_sign_s0;
      swap_s1               <= swap_s0;
      big_sign_s1           <= big_sign_s0;
      small_sign_s1         <= small_sign_s0;
      big_exp_s1            <= big_exp_s0;
      old_mant_s1           <= old_mant_s0;
      operand_mant_s1       <= operand_mant_s0;
      subtract_s1           <= subtract_s0;
      old_big_s1            <= old_big_s0;
      old_upper_s1          <= old_upper_s0;
      operand_upper_s1      <= operand_upper_s0;
      old_lower_s1          <= old_shifted_s0[STICKY_W-1:0];
      operand_lower_s1      <= operand_shifted_s0[STICKY_W-1:0];
      old_far_sticky_s1     <= old_far_sticky_s0;
      operand_far_sticky_s1 <= operand_far_sticky_s0;
    end
  end

  // Sticky
  // Each operand is reduced as if it were the smaller one, and stage 1 adds for both
  // orders at once. The order then picks between the sums, so its wide select runs
  // beside the adders instead of in front of them.
  logic old_sticky_s1;
  logic operand_sticky_s1;

  assign old_sticky_s1     = |old_lower_s1 || old_far_sticky_s1;
  assign operand_sticky_s1 = |operand_lower_s1 || operand_far_sticky_s1;

  // Add or subtract
  // The reversed difference is exact, because it only occurs with equal exponents, and
  // then the old value counts as the bigger one.
  logic [SUM_W-1:0] old_term_s1;
  logic [SUM_W-1:0] operand_term_s1;
  logic [SUM_W-1:0] old_extended_s1;
  logic [SUM_W-1:0] operand_extended_s1;
  logic [SUM_W-1:0] old_forward_s1;
  logic [SUM_W-1:0] operand_forward_s1;
  logic [SUM_W-1:0] reverse_s1;
  logic             old_forward_carry_s1;
  logic             operand_forward_carry_s1;
  logic             reverse_carry_s1;
  logic             negative_s1;
  logic [SUM_W-1:0] magnitude_s1;
  logic             sign_s1;

  assign old_term_s1         = {old_upper_s1, old_sticky_s1 ^ subtract_s1};
  assign operand_term_s1     = {operand_upper_s1, operand_sticky_s1 ^ subtract_s1};
  assign old_extended_s1     = {1'b0, old_mant_s1, 3'b000};
  assign operand_extended_s1 = {1'b0, operand_mant_s1, 3'b000};

  // old value bigger
  lhn_amo_add #(
      .WIDTH(SUM_W)
  ) u_old_forward_add (
      .a        (old_extended_s1),
      .b        (operand_term_s1),
      .carry_in (subtract_s1),
      .sum      (old_forward_s1),
      .carry_out(old_forward_carry_s1)
  );

  // operand bigger
  lhn_amo_add #(
      .WIDTH(SUM_W)
  ) u_operand_forward_add (
      .a        (operand_extended_s1),
      .b        (old_term_s1),
      .carry_in (subtract_s1),
      .sum      (operand_forward_s1),
      .carry_out(operand_forward_carry_s1)
  );

  lhn_amo_add #(
      .WIDTH(SUM_W)
  ) u_reverse_add (
      .a        (~operand_term_s1),
      .b        (~old_extended_s1),
      .carry_in (1'b1),
      .sum      (reverse_s1),
      .carry_out(reverse_carry_s1)
  );
  assign negative_s1 = subtract_s1 && swap_s1;
  assign magnitude_s1 = negative_s1 ? reverse_s1 : old_big_s1 ? old_forward_s1 : operand_forward_s1;
  assign sign_s1 = negative_s1 ? small_sign_s1 : big_sign_s1;

  // Normalize limit
  // The cancellation shift stops at the smallest normal exponent. We mark that
  // position with a bit below the magnitude's leading one, so the leading zero count
  // of stage 2 never passes it and needs no compare.
  logic [  EXP_W-1:0] shift_limit_s1;
  logic [ALIGN_W-1:0] limit_mark_s1;

  assign shift_limit_s1 = big_exp_s1 - EXP_ONE;

  always_comb begin
    for (int position = 0; position < ALIGN_W; position++) begin
      limit_mark_s1[position] = shift_limit_s1 == EXP_W'(ALIGN_W - 1 - position);
    end
  end

  // Stage 2 registers
  logic               special_s2;
  logic [  WIDTH-1:0] special_value_s2;
  logic               zero_sign_s2;
  logic               sign_s2;
  logic [  EXP_W-1:0] big_exp_s2;
  logic [  SUM_W-1:0] magnitude_s2;
  logic [ALIGN_W-1:0] limit_mark_s2;

  always_ff @(posedge clk) begin
    if (load_s1) begin
      special_s2       <= special_s1;
      special_value_s2 <= special_value_s1;
      zero_sign_s2     <= zero_sign_s1;
      sign_s2          <= sign_s1;
      big_exp_s2       <= big_exp_s1;
      magnitude_s2     <= magnitude_s1;
      limit_mark_s2    <= limit_mark_s1;
    end
  end

  // Normalize cases
  logic carry_s2;
  logic normal_s2;
  logic one_zero_s2;
  logic zero_s2;
  logic cancel_s2;

  assign carry_s2 = magnitude_s2[SUM_W-1];
  assign normal_s2 = !carry_s2 && magnitude_s2[SUM_W-2];
  assign one_zero_s2 = !carry_s2 && !magnitude_s2[SUM_W-2] && magnitude_s2[SUM_W-3] &&
      (big_exp_s2 > EXP_ONE);
  assign zero_s2 = magnitude_s2 == '0;
  assign cancel_s2 = !carry_s2 && !normal_s2 && !one_zero_s2;

  // Rounding paths, one for each shift of at most one bit, each rounding to nearest
  // even with the fraction carrying into the exponent
  logic [WIDTH-2:0] carry_rounded_s2;
  logic [WIDTH-2:0] normal_rounded_s2;
  logic [WIDTH-2:0] low_rounded_s2;
  logic             carry_overflow_s2;
  logic             normal_overflow_s2;
  logic [  EXP_W:0] carry_exp_s2;
  logic             carry_round_up_s2;
  logic             normal_round_up_s2;
  logic             low_round_up_s2;
  logic             carry_round_out_s2;
  logic             normal_round_out_s2;
  logic             low_round_out_s2;
  logic [  EXP_W:0] low_exp_s2;

  assign carry_exp_s2 = {1'b0, big_exp_s2} + 1'b1;
  assign low_exp_s2 = {1'b0, big_exp_s2} - 1'b1;

  assign carry_round_up_s2 = magnitude_s2[3] && (|magnitude_s2[2:0] || magnitude_s2[4]);
  assign normal_round_up_s2 = magnitude_s2[2] && (|magnitude_s2[1:0] || magnitude_s2[3]);
  assign low_round_up_s2 = magnitude_s2[1] && (magnitude_s2[0] || magnitude_s2[2]);

  lhn_amo_add #(
      .WIDTH(WIDTH - 1)
  ) u_carry_round (
      .a        ({carry_exp_s2[EXP_W-1:0], magnitude_s2[SUM_W-2-:FRAC_W]}),
      .b        ('0),
      .carry_in (carry_round_up_s2),
      .sum      (carry_rounded_s2),
      .carry_out(carry_round_out_s2)
  );

  lhn_amo_add #(
      .WIDTH(WIDTH - 1)
  ) u_normal_round (
      .a        ({big_exp_s2, magnitude_s2[SUM_W-3-:FRAC_W]}),
      .b        ('0),
      .carry_in (normal_round_up_s2),
      .sum      (normal_rounded_s2),
      .carry_out(normal_round_out_s2)
  );

  lhn_amo_add #(
      .WIDTH(WIDTH - 1)
  ) u_low_round (
      .a        ({low_exp_s2[EXP_W-1:0], magnitude_s2[SUM_W-4-:FRAC_W]}),
      .b        ('0),
      .carry_in (low_round_up_s2),
      .sum      (low_rounded_s2),
      .carry_out(low_round_out_s2)
  );

  // A carry out of the fraction moves into the exponent, so rounding up to the
  // largest exponent gives infinity with a zero fraction. The low path has an
  // exponent below the operands' and cannot overflow.
  assign carry_overflow_s2  = carry_exp_s2 >= {1'b0, EXP_ONES};
  assign normal_overflow_s2 = big_exp_s2 == EXP_ONES;

  // Cancellation path, exact
  // Two or more leading zeros only follow a subtract with exponents at most one
  // apart, so nothing below the guard bit is set and no rounding is needed. The
  // leading zero count is a tree that settles its high bits first, and the shift
  // takes them first, so the shifter runs beside the count. The result is normal when
  // its leading bit is the magnitude's own and not the limit mark, which we find from
  // the mark alone, beside the count.
  logic [PADDED_W-1:0] leading_s2;
  logic [ ZEROS_W-1:0] cancel_shift_s2;
  logic [   SUM_W-1:0] cancel_shifted_s2;
  logic [ ALIGN_W-1:0] limit_reach_s2;
  logic                cancel_normal_s2;
  logic [   EXP_W-1:0] cancel_difference_s2;
  logic                cancel_difference_carry_s2;
  logic [   EXP_W-1:0] cancel_exp_s2;
  logic [  FRAC_W-1:0] cancel_frac_s2;

  assign leading_s2 = {magnitude_s2[ALIGN_W-1:0] | limit_mark_s2, {(PADDED_W - ALIGN_W) {1'b0}}};
  assign cancel_shift_s2 = leading_zeros(leading_s2);

  always_comb begin
    cancel_shifted_s2 = magnitude_s2;
    for (int level = ZEROS_W - 1; level >= 0; level--) begin
      if (cancel_shift_s2[level]) begin
        cancel_shifted_s2 = cancel_shifted_s2 << (1 << level);
      end
    end
  end

  // A bit reaches the top if no mark bit is above it. The suffix ORs are a
  // Kogge-Stone tree as in lhn_ffs.
  always_comb begin
    logic [ALIGN_W-1:0] blocked;
    blocked = {1'b0, limit_mark_s2[ALIGN_W-1:1]};
    for (int distance = 1; distance < ALIGN_W; distance = distance * 2) begin
      for (int position = 0; position < ALIGN_W - distance; position++) begin
        blocked[position] = blocked[position] || blocked[position+distance];
      end
    end
    limit_reach_s2 = ~blocked;
  end

  assign cancel_normal_s2 = |(magnitude_s2[ALIGN_W-1:0] & limit_reach_s2);

  lhn_amo_add #(
      .WIDTH(EXP_W)
  ) u_cancel_exp (
      .a        (big_exp_s2),
      .b        (~EXP_W'(cancel_shift_s2)),
      .carry_in (1'b1),
      .sum      (cancel_difference_s2),
      .carry_out(cancel_difference_carry_s2)
  );

  assign cancel_exp_s2  = cancel_normal_s2 ? cancel_difference_s2 : '0;
  assign cancel_frac_s2 = cancel_shifted_s2[SUM_W-3-:FRAC_W];

  // Result
  // An exact zero takes the cancellation path, whose exponent and fraction are then
  // zero, so the zero flag only picks the sign.
  logic             result_sign_s2;
  logic [WIDTH-2:0] rounded_s2;

  always_comb begin
    if (carry_s2) begin
      rounded_s2 = carry_overflow_s2 ? {EXP_ONES, {FRAC_W{1'b0}}} : carry_rounded_s2;
    end else if (normal_s2) begin
      rounded_s2 = normal_overflow_s2 ? {EXP_ONES, {FRAC_W{1'b0}}} : normal_rounded_s2;
    end else begin
      rounded_s2 = low_rounded_s2;
    end
  end

  assign result_sign_s2 = zero_s2 ? zero_sign_s2 : sign_s2;

  always_comb begin
    if (special_s2) begin
      sum_s2 = special_value_s2;
    end else if (cancel_s2) begin
      sum_s2 = {result_sign_s2, cancel_exp_s2, cancel_frac_s2};
    end else begin
      sum_s2 = {result_sign_s2, rounded_s2};
    end
  end

  // Leading zeros as a tree of blocks, each with an all-zero flag and its count. A
  // block whose upper half is zero counts its lower half's zeros on top of the half.
  function automatic logic [ZEROS_W-1:0] leading_zeros(logic [PADDED_W-1:0] value);
    logic [PADDED_W-1:0] zero;
    logic [ ZEROS_W-1:0] count[PADDED_W];
    for (int block = 0; block < PADDED_W; block++) begin
      zero[block]  = !value[block];
      count[block] = '0;
    end
    for (int level = 0; level < ZEROS_W; level++) begin
      for (int block = 0; block < (PADDED_W >> (level + 1)); block++) begin
        count[block] = zero[2*block+1] ? (count[2*block] | ZEROS_W'(1 << level)) : count[2*block+1];
        zero[block] = zero[2*block+1] && zero[2*block];
      end
    end
    return count[0];
  endfunction

  // Right shift in levels, lowest amount bit first

  function automatic logic [ALIGN_FULL_W-1:0] align_right(logic [MANT_W-1:0] mant,
                                                          logic [SHIFT_W-1:0] amount);
    logic [ALIGN_FULL_W-1:0] value;
    value = {mant, {(1 << SHIFT_W) {1'b0}}};
    for (int level = 0; level < SHIFT_W; level++) begin
      if (amount[level]) begin
        value = value >> (1 << level);
      end
    end
    return value;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{operand_minus_old_s0[EXP_W], cancel_difference_carry_s2,
                         cancel_shifted_s2[SUM_W-1-:2], cancel_shifted_s2[2:0], low_exp_s2[EXP_W],
                         old_forward_carry_s1, operand_forward_carry_s1, reverse_carry_s1, carry_round_out_s2, normal_round_out_s2,
                         low_round_out_s2, old_minus_carry_s0, operand_minus_carry_s0,
                         mant_difference_s0};
  // verilator lint_on UNUSEDSIGNAL

endmodule
