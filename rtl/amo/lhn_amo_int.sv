// Integer atomic operations on one 32-bit or 64-bit lane

module lhn_amo_int
  import lhn_pkg::*;
(
    input  amo_op_e        op,
    input  logic           size64,
    input  logic    [63:0] old_value,
    input  logic    [63:0] operand,
    input  logic    [63:0] compare,
    output logic    [63:0] new_value,
    output logic           compare_hit
);

  localparam int LANE_W = 64;
  localparam int HALF_W = 32;

  logic              is_signed;
  logic [  LANE_W:0] old_extended;
  logic [  LANE_W:0] operand_extended;
  logic [  LANE_W:0] difference;
  logic              old_less;
  logic [LANE_W-1:0] sum;
  logic              sum_carry;
  logic              difference_carry;
  logic [LANE_W-1:0] smaller;
  logic [LANE_W-1:0] larger;

  // Min and max compare on a sign- or zero-extended lane, one bit wider than 64
  assign is_signed = (op == AMO_SMIN) || (op == AMO_SMAX);

  always_comb begin
    if (size64) begin
      old_extended     = {is_signed && old_value[LANE_W-1], old_value};
      operand_extended = {is_signed && operand[LANE_W-1], operand};
    end else begin
      old_extended     = {{(HALF_W + 1) {is_signed && old_value[HALF_W-1]}}, old_value[HALF_W-1:0]};
      operand_extended = {{(HALF_W + 1) {is_signed && operand[HALF_W-1]}}, operand[HALF_W-1:0]};
    end
  end

  lhn_amo_add #(
      .WIDTH(LANE_W + 1)
  ) u_compare (
      .a        (old_extended),
      .b        (~operand_extended),
      .carry_in (1'b1),
      .sum      (difference),
      .carry_out(difference_carry)
  );

  assign old_less = difference[LANE_W];
  assign smaller  = old_less ? old_value : operand;
  assign larger   = old_less ? operand : old_value;

  // Adder, the top half is dropped for 32 bits
  lhn_amo_add #(
      .WIDTH(LANE_W)
  ) u_add (
      .a        (old_value),
      .b        (operand),
      .carry_in (1'b0),
      .sum      (sum),
      .carry_out(sum_carry)
  );

  // Compare-and-swap
  assign compare_hit = size64 ? (old_value == compare) :
      (old_value[HALF_W-1:0] == compare[HALF_W-1:0]);

  always_comb begin
    unique case (op)
      AMO_ADD: new_value = sum;
      AMO_AND: new_value = old_value & operand;
      AMO_OR: new_value = old_value | operand;
      AMO_XOR: new_value = old_value ^ operand;
      AMO_SMIN, AMO_UMIN: new_value = smaller;
      AMO_SMAX, AMO_UMAX: new_value = larger;
      default: new_value = operand;
    endcase
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_carries;
  assign unused_carries = ^{sum_carry, difference_carry, difference[LANE_W-1:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
