// FP adders of the reduction lanes: one FP64 adder per word of the beat, and four FP32
// adders that take the two words of one half. Each adder is the scalar ALU's, so it
// rounds exactly as a scalar FP add does. Sums come out in stage 2, two cycles after
// the operands enter.

module lhn_amo_lanes_fadd
  import lhn_pkg::*;
(
    input  logic                    clk,
    input  logic                    load64_s0,
    input  logic                    load32_s0,
    input  logic                    load64_s1,
    input  logic                    load32_s1,
    input  logic                    half_s0,
    input  word_t [LANES-1:0]       old_s0,
    input  word_t [LANES-1:0]       operand_s0,
    output word_t [LANES-1:0]       fp64_sum_s2,
    output logic  [LANES-1:0][31:0] fp32_sum_s2
);

  localparam int HALF_W = 32;
  localparam int HALF_WORDS = LANES / 2;
  localparam int FP32_EXP_W = 8;
  localparam int FP32_FRAC_W = 23;
  localparam int FP64_EXP_W = 11;
  localparam int FP64_FRAC_W = 52;

  // FP64, one adder per word
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_fp64
    lhn_amo_fadd #(
        .EXP_W (FP64_EXP_W),
        .FRAC_W(FP64_FRAC_W)
    ) u_fadd64 (
        .clk         (clk),
        .load_s0     (load64_s0),
        .load_s1     (load64_s1),
        .old_value_s0(old_s0[lane]),
        .operand_s0  (operand_s0[lane]),
        .sum_s2      (fp64_sum_s2[lane])
    );
  end

  // FP32, adder k on element k of the half
  // The half select is the only logic ahead of stage 0 that the FP64 adders do not
  // have. It comes from the op register, so it settles before the forwarded words.
  logic [LANES-1:0][HALF_W-1:0] fp32_old_s0;
  logic [LANES-1:0][HALF_W-1:0] fp32_operand_s0;

  for (genvar element = 0; element < LANES; element++) begin : gen_fp32
    localparam int WORD = element / 2;
    localparam int SIDE = element % 2;

    assign fp32_old_s0[element] = half_s0 ? old_s0[HALF_WORDS+WORD][SIDE*HALF_W+:HALF_W] :
        old_s0[WORD][SIDE*HALF_W+:HALF_W];
    assign fp32_operand_s0[element] = half_s0 ?
        operand_s0[HALF_WORDS+WORD][SIDE*HALF_W+:HALF_W] : operand_s0[WORD][SIDE*HALF_W+:HALF_W];

    lhn_amo_fadd #(
        .EXP_W (FP32_EXP_W),
        .FRAC_W(FP32_FRAC_W)
    ) u_fadd32 (
        .clk         (clk),
        .load_s0     (load32_s0),
        .load_s1     (load32_s1),
        .old_value_s0(fp32_old_s0[element]),
        .operand_s0  (fp32_operand_s0[element]),
        .sum_s2      (fp32_sum_s2[element])
    );
  end

endmodule
