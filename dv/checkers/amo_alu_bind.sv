// Checker for the atomic ALU

bind lhn_amo_alu lhn_amo_alu_chk amo_alu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alc_alu_valid(alc_alu_valid),
    .alc_alu_op(alc_alu_op),
    .alu_alc_result_valid(alu_alc_result_valid),
    .alu_alc_result(alu_alc_result),
    .fp32_load_s0(u_fadd32.load_s0),
    .fp32_load_s1(u_fadd32.load_s1),
    .fp64_load_s0(u_fadd64.load_s0),
    .fp64_load_s1(u_fadd64.load_s1),
    .sync_alc_result_valid(sync_alc_result_valid),
    .sync_alc_result(sync_alc_result),
    .fadd_side_s1({
      fadd_owner_s1, fadd_tag_s1, fadd_old_s1, fadd_size64_s1, fadd_upper_s1, fadd_poison_s1
    })
);
