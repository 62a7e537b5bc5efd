// Checker for the line reduction lanes

bind lhn_amo_lanes lhn_amo_lanes_chk amo_lanes_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .alc_lanes_valid       (alc_lanes_valid),
    .alc_lanes_op          (alc_lanes_op),
    .lanes_alc_result_valid(lanes_alc_result_valid),
    .lanes_alc_result      (lanes_alc_result),
    .lanes_alc_short_block (lanes_alc_short_block)
);
