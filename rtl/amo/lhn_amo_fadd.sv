// IEEE 754 adder for one format, round to nearest even, subnormals kept.
// Stage 0 orders the operands by exponent and aligns the smaller one with guard, round
// and sticky bits. Stage 1 adds or subtracts the significands. Stage 2 normalizes and
// rounds on two paths in parallel: a cancellation path that shifts left by the leading
// zero count, whose result is exact, and a path of at most one bit of shift that rounds.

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
  logic [   EXP_W:0] old_minus_operand_s0;
  logic [   EXP_W:0] operand_minus_old_s0;
  logic              old_big_s0;
  logic              big_sign_s0;
  logic              small_sign_s0;
  logic [ EXP_W-1:0] big_exp_s0;
  logic [MANT_W-1:0] big_mant_s0;
  logic [MANT_W-1:0] small_mant_s0;
  logic [ EXP_W-1:0] exp_difference_s0;

  assign old_minus_operand_s0 = {1'b0, old_exp_s0} - {1'b0, operand_exp_s0};
  assign operand_minus_old_s0 = {1'b0, operand_exp_s0} - {1'b0, old_exp_s0};
  assign old_big_s0 = !old_minus_operand_s0[EXP_W];

  assign big_sign_s0 = old_big_s0 ? old_sign_s0 : operand_sign_s0;
  assign small_sign_s0 = old_big_s0 ? operand_sign_s0 : old_sign_s0;
  assign big_exp_s0 = old_big_s0 ? old_exp_s0 : operand_exp_s0;
  assign big_mant_s0 = old_big_s0 ? old_mant_s0 : operand_mant_s0;
  assign small_mant_s0 = old_big_s0 ? operand_mant_s0 : old_mant_s0;
  assign exp_difference_s0 = old_big_s0 ? old_minus_operand_s0[EXP_W-1:0] :
      operand_minus_old_s0[EXP_W-1:0];

  // With equal exponents the operand taken as small can have the larger significand,
  // and its difference then is negative. We find that case here, beside the exponent
  // subtract, so that stage 1 can pick its result without waiting for a carry out.
  logic swap_s0;

  assign swap_s0 = (old_exp_s0 == operand_exp_s0) && (operand_mant_s0 > old_mant_s0);

  // Align
  // The shifter takes the low bits of the difference and is wide enough that no bit
  // falls off its end. A difference past its range only needs the sticky bit, so we
  // test the high bits beside the shift instead of clamping the amount before it.
  localparam int ALIGN_FULL_W = MANT_W + (1 << SHIFT_W);

  logic                    align_far_s0;
  logic [ALIGN_FULL_W-1:0] align_full_s0;
  logic [     ALIGN_W-1:0] small_aligned_s0;

  assign align_far_s0 = exp_difference_s0[EXP_W-1:SHIFT_W] != '0;
  assign align_full_s0 = {small_mant_s0, {(1 << SHIFT_W) {1'b0}}} >> exp_difference_s0[SHIFT_W-1:0];

  always_comb begin
    if (align_far_s0) begin
      small_aligned_s0 = {{(ALIGN_W - 1) {1'b0}}, small_mant_s0 != '0};
    end else begin
      small_aligned_s0 = {
        align_full_s0[ALIGN_FULL_W-1-:ALIGN_W-1], |align_full_s0[ALIGN_FULL_W-ALIGN_W:0]
      };
    end
  end

  // For a subtract the small operand enters the adder inverted, with a carry in
  logic             subtract_s0;
  logic [SUM_W-1:0] small_term_s0;

  assign subtract_s0   = old_sign_s0 != operand_sign_s0;
  assign small_term_s0 = {1'b0, small_aligned_s0} ^ {SUM_W{subtract_s0}};

  // Stage 1 registers
  logic              special_s1;
  logic [ WIDTH-1:0] special_value_s1;
  logic              zero_sign_s1;
  logic              swap_s1;
  logic              big_sign_s1;
  logic              small_sign_s1;
  logic [ EXP_W-1:0] big_exp_s1;
  logic [MANT_W-1:0] big_mant_s1;
  logic              subtract_s1;
  logic [ SUM_W-1:0] small_term_s1;

  always_ff @(posedge clk) begin
    if (load_s0) begin
      special_s1       <= special_s0;
      special_value_s1 <= special_value_s0;
      zero_sign_s1     <= zero_sign_s0;
      swap_s1          <= swap_s0;
      big_sign_s1      <= big_sign_s0;
      small_sign_s1    <= small_sign_s0;
      big_exp_s1       <= big_exp_s0;
      big_mant_s1      <= big_mant_s0;
      subtract_s1      <= subtract_s0;
      small_term_s1    <= small_term_s0;
    end
  end

  // Add or subtract
  // The reversed difference is exact, because it only occurs with equal exponents.
  logic [SUM_W-1:0] big_extended_s1;
  logic [SUM_W-1:0] forward_s1;
  logic [SUM_W-1:0] reverse_s1;
  logic             negative_s1;
  logic [SUM_W-1:0] magnitude_s1;
  logic             sign_s1;

  assign big_extended_s1 = {1'b0, big_mant_s1, 3'b000};

  assign forward_s1 = big_extended_s1 + small_term_s1 + SUM_W'(subtract_s1);
  assign reverse_s1 = ~small_term_s1 - big_extended_s1;
  assign negative_s1 = subtract_s1 && swap_s1;
  assign magnitude_s1 = negative_s1 ? reverse_s1 : forward_s1;
  assign sign_s1 = negative_s1 ? small_sign_s1 : big_sign_s1;

  // Stage 2 registers
  logic             special_s2;
  logic [WIDTH-1:0] special_value_s2;
  logic             zero_sign_s2;
  logic             sign_s2;
  logic [EXP_W-1:0] big_exp_s2;
  logic [SUM_W-1:0] magnitude_s2;

  always_ff @(posedge clk) begin
    if (load_s1) begin
      special_s2       <= special_s1;
      special_value_s2 <= special_value_s1;
      zero_sign_s2     <= zero_sign_s1;
      sign_s2          <= sign_s1;
      big_exp_s2       <= big_exp_s1;
      magnitude_s2     <= magnitude_s1;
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

  // Rounding path, shift of at most one bit
  logic [MANT_W-1:0] round_mant_s2;
  logic              round_guard_s2;
  logic              round_sticky_s2;
  logic [   EXP_W:0] round_exp_s2;
  logic              round_up_s2;
  logic              overflow_s2;
  logic [ WIDTH-2:0] rounded_s2;

  always_comb begin
    if (carry_s2) begin
      round_mant_s2   = magnitude_s2[SUM_W-1-:MANT_W];
      round_guard_s2  = magnitude_s2[3];
      round_sticky_s2 = |magnitude_s2[2:0];
      round_exp_s2    = {1'b0, big_exp_s2} + 1'b1;
    end else if (normal_s2) begin
      round_mant_s2   = magnitude_s2[SUM_W-2-:MANT_W];
      round_guard_s2  = magnitude_s2[2];
      round_sticky_s2 = |magnitude_s2[1:0];
      round_exp_s2    = {1'b0, big_exp_s2};
    end else begin
      round_mant_s2   = magnitude_s2[SUM_W-3-:MANT_W];
      round_guard_s2  = magnitude_s2[1];
      round_sticky_s2 = magnitude_s2[0];
      round_exp_s2    = {1'b0, big_exp_s2} - 1'b1;
    end
  end

  // A carry out of the fraction moves into the exponent, so rounding up to the
  // largest exponent gives infinity with a zero fraction.
  assign round_up_s2 = round_guard_s2 && (round_sticky_s2 || round_mant_s2[0]);
  assign overflow_s2 = round_exp_s2 >= {1'b0, EXP_ONES};
  assign rounded_s2 = {round_exp_s2[EXP_W-1:0], round_mant_s2[FRAC_W-1:0]} +
      (WIDTH - 1)'(round_up_s2);

  // Cancellation path, exact
  // Two or more leading zeros only follow a subtract with exponents at most one
  // apart, so nothing below the guard bit is set and no rounding is needed.
  logic [ALIGN_W-1:0] reversed_s2;
  logic               leading_found_s2;
  logic [ALIGN_W-1:0] leading_onehot_s2;
  logic [ZEROS_W-1:0] leading_zeros_s2;
  logic [  EXP_W-1:0] shift_limit_s2;
  logic [ZEROS_W-1:0] cancel_shift_s2;
  logic [  SUM_W-1:0] cancel_shifted_s2;
  logic [ MANT_W-1:0] cancel_mant_s2;
  logic [  EXP_W-1:0] cancel_exp_s2;

  assign reversed_s2 = {<<{magnitude_s2[ALIGN_W-1:0]}};

  lhn_ffs #(
      .N(ALIGN_W)
  ) u_leading_one (
      .in    (reversed_s2),
      .found (leading_found_s2),
      .onehot(leading_onehot_s2),
      .index (leading_zeros_s2)
  );

  // Stop at the smallest normal exponent, below it the result is subnormal
  assign shift_limit_s2 = big_exp_s2 - EXP_ONE;
  assign cancel_shift_s2 = (EXP_W'(leading_zeros_s2) > shift_limit_s2) ?
      shift_limit_s2[ZEROS_W-1:0] : leading_zeros_s2;
  assign cancel_shifted_s2 = magnitude_s2 << cancel_shift_s2;
  assign cancel_mant_s2 = cancel_shifted_s2[SUM_W-2-:MANT_W];
  assign cancel_exp_s2 = cancel_mant_s2[MANT_W-1] ? (big_exp_s2 - EXP_W'(cancel_shift_s2)) : '0;

  // Result
  always_comb begin
    if (special_s2) begin
      sum_s2 = special_value_s2;
    end else if (zero_s2) begin
      sum_s2 = {zero_sign_s2, {(WIDTH - 1) {1'b0}}};
    end else if (cancel_s2) begin
      sum_s2 = {sign_s2, cancel_exp_s2, cancel_mant_s2[FRAC_W-1:0]};
    end else if (overflow_s2) begin
      sum_s2 = {sign_s2, EXP_ONES, {FRAC_W{1'b0}}};
    end else begin
      sum_s2 = {sign_s2, rounded_s2};
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{operand_minus_old_s0[EXP_W], round_mant_s2[MANT_W-1], leading_found_s2,
                         leading_onehot_s2, cancel_shifted_s2[SUM_W-1], cancel_shifted_s2[2:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
