// IEEE 754 minimum and maximum for one format

module lhn_amo_fminmax #(
    parameter  int EXP_W  = 11,
    parameter  int FRAC_W = 52,
    localparam int WIDTH  = 1 + EXP_W + FRAC_W
) (
    input  logic             select_max,
    input  logic [WIDTH-1:0] old_value,
    input  logic [WIDTH-1:0] operand,
    output logic [WIDTH-1:0] new_value
);

  localparam logic [EXP_W-1:0] EXP_ONES = '1;
  localparam logic [WIDTH-1:0] CANONICAL_NAN = {1'b0, EXP_ONES, 1'b1, {(FRAC_W - 1) {1'b0}}};

  logic old_nan;
  logic operand_nan;
  logic old_sign;
  logic operand_sign;
  logic magnitude_less;
  logic magnitude_greater;
  logic old_less;

  assign old_nan = (old_value[WIDTH-2:FRAC_W] == EXP_ONES) && (old_value[FRAC_W-1:0] != '0);
  assign operand_nan = (operand[WIDTH-2:FRAC_W] == EXP_ONES) && (operand[FRAC_W-1:0] != '0);
  assign old_sign = old_value[WIDTH-1];
  assign operand_sign = operand[WIDTH-1];

  // Sign-magnitude order, so -0 sorts below +0. The magnitudes are compared with the
  // carry-tree adder, because synthesis builds a plain compare as a ripple chain.
  logic [WIDTH-2:0] magnitude_difference;
  logic             magnitude_not_less;
  logic             magnitude_equal;

  lhn_amo_add #(
      .WIDTH(WIDTH - 1)
  ) u_magnitude_compare (
      .a        (old_value[WIDTH-2:0]),
      .b        (~operand[WIDTH-2:0]),
      .carry_in (1'b1),
      .sum      (magnitude_difference),
      .carry_out(magnitude_not_less)
  );

  assign magnitude_equal = old_value[WIDTH-2:0] == operand[WIDTH-2:0];
  assign magnitude_less = !magnitude_not_less;
  assign magnitude_greater = magnitude_not_less && !magnitude_equal;

  always_comb begin
    if (old_sign != operand_sign) begin
      old_less = old_sign;
    end else if (old_sign) begin
      old_less = magnitude_greater;
    end else begin
      old_less = magnitude_less;
    end
  end

  always_comb begin
    if (old_nan && operand_nan) begin
      new_value = CANONICAL_NAN;
    end else if (old_nan) begin
      new_value = operand;
    end else if (operand_nan) begin
      new_value = old_value;
    end else if (select_max) begin
      new_value = old_less ? operand : old_value;
    end else begin
      new_value = old_less ? old_value : operand;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_difference;
  assign unused_difference = ^magnitude_difference;
  // verilator lint_on UNUSEDSIGNAL

endmodule
