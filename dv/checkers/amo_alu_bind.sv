// Checker for the atomic ALU

bind lhn_amo_alu lhn_amo_alu_chk amo_alu_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .alc_alu_valid       (alc_alu_valid),
    .alc_alu_op          (alc_alu_op),
    .alu_alc_result_valid(alu_alc_result_valid),
    .alu_alc_result      (alu_alc_result)
);
