// One-stage lane word against its copy with one planted fault. The module holds no
// state, so every input combination is checked in one step.
module lhn_amo_lanes_word_miter
  import lhn_pkg::*;
(
    input amo_op_e op,
    input logic    size64,
    input word_t   old_word,
    input word_t   operand
);
  word_t new_word_a;
  word_t new_word_b;

  lhn_amo_lanes_word u_a (
      .op      (op),
      .size64  (size64),
      .old_word(old_word),
      .operand (operand),
      .new_word(new_word_a)
  );

  lhn_amo_lanes_word_mutant u_b (
      .op      (op),
      .size64  (size64),
      .old_word(old_word),
      .operand (operand),
      .new_word(new_word_b)
  );

  always_comb begin
    assert (new_word_a == new_word_b);
  end
endmodule
