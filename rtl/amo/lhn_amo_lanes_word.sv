// One-stage operations of one 64-bit reduction lane, as one 64-bit element or two
// 32-bit elements. We reuse the scalar ALU's integer unit and FP min and max, one
// instance per element, so every element is computed exactly as a scalar atomic of
// the same code and size.

module lhn_amo_lanes_word
  import lhn_pkg::*;
(
    input  amo_op_e op,
    input  logic    size64,
    input  word_t   old_word,
    input  word_t   operand,
    output word_t   new_word
);

  localparam int HALF_W = 32;
  localparam int FP32_EXP_W = 8;
  localparam int FP32_FRAC_W = 23;
  localparam int FP64_EXP_W = 11;
  localparam int FP64_FRAC_W = 52;

  // Integer operations
  // The lower instance also serves 64-bit elements. The upper one is tied to the
  // upper 32-bit lane, so synthesis keeps only its 32-bit add and compare.
  word_t lower_word;
  word_t upper_word;
  word_t int_word;
  logic  lower_compare_hit;
  logic  upper_compare_hit;

  lhn_amo_int u_lower_int (
      .op         (op),
      .size64     (size64),
      .upper      (1'b0),
      .old_word   (old_word),
      .operand    (operand),
      .compare    ('0),
      .new_word   (lower_word),
      .compare_hit(lower_compare_hit)
  );

  lhn_amo_int u_upper_int (
      .op         (op),
      .size64     (1'b0),
      .upper      (1'b1),
      .old_word   (old_word),
      .operand    ({{HALF_W{1'b0}}, operand[63:HALF_W]}),
      .compare    ('0),
      .new_word   (upper_word),
      .compare_hit(upper_compare_hit)
  );

  assign int_word = size64 ? lower_word : {upper_word[63:HALF_W], lower_word[HALF_W-1:0]};

  // FP min and max
  logic              select_max;
  logic [      63:0] fp64_minmax;
  logic [HALF_W-1:0] fp32_lower_minmax;
  logic [HALF_W-1:0] fp32_upper_minmax;
  logic              fp_minmax;

  assign select_max = op == AMO_FMAX;

  lhn_amo_fminmax #(
      .EXP_W (FP64_EXP_W),
      .FRAC_W(FP64_FRAC_W)
  ) u_fminmax64 (
      .select_max(select_max),
      .old_value (old_word),
      .operand   (operand),
      .new_value (fp64_minmax)
  );

  lhn_amo_fminmax #(
      .EXP_W (FP32_EXP_W),
      .FRAC_W(FP32_FRAC_W)
  ) u_lower_fminmax32 (
      .select_max(select_max),
      .old_value (old_word[HALF_W-1:0]),
      .operand   (operand[HALF_W-1:0]),
      .new_value (fp32_lower_minmax)
  );

  lhn_amo_fminmax #(
      .EXP_W (FP32_EXP_W),
      .FRAC_W(FP32_FRAC_W)
  ) u_upper_fminmax32 (
      .select_max(select_max),
      .old_value (old_word[63:HALF_W]),
      .operand   (operand[63:HALF_W]),
      .new_value (fp32_upper_minmax)
  );

  assign fp_minmax = (op == AMO_FMIN) || (op == AMO_FMAX);

  // Result
  always_comb begin
    if (!fp_minmax) begin
      new_word = int_word;
    end else if (size64) begin
      new_word = fp64_minmax;
    end else begin
      new_word = {fp32_upper_minmax, fp32_lower_minmax};
    end
  end

  // Reductions have no compare-and-swap
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{lower_compare_hit, upper_compare_hit, upper_word[HALF_W-1:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
