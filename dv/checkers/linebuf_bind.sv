// Line buffer checkers

bind lhn_linebuf lhn_linebuf_chk u_linebuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ing_alloc_valid(ing_alloc_valid),
    .ing_alloc_id(ing_alloc_id),
    .din_valid_a(din_valid_a_q),
    .din_beat_a(din_a.beat),
    .din_applied_a(din_applied_a),
    .rbeat_fire(rbeat_fire),
    .rbeat_beat(axi_lb_rbeat.beat),
    .rskid_valid(rskid_valid_q),
    .rskid_owner({rskid_q[1].owner, rskid_q[0].owner}),
    .rskid_load(rskid_load),
    .rskid_drain(rskid_drain),
    .rbeat_write({gen_bank[1].rbeat_here, gen_bank[0].rbeat_here}),
    .rbank_blocked(rbank_blocked_q),
    .rd_done_valid(axi_lb_rd_done_valid),
    .rd_done_owner(axi_lb_rd_done_owner),
    .apply_valid({gen_bank[1].apply_valid, gen_bank[0].apply_valid}),
    .apply_line({gen_bank[1].u_bank.apply_line, gen_bank[0].u_bank.apply_line}),
    .enter_a({gen_bank[1].u_bank.enter_a, gen_bank[0].u_bank.enter_a}),
    .valid_i({gen_bank[1].u_bank.valid_i_q, gen_bank[0].u_bank.valid_i_q}),
    .line_i({gen_bank[1].u_bank.op_i_q.line, gen_bank[0].u_bank.op_i_q.line}),
    .valid_m1({gen_bank[1].u_bank.valid_m1_q, gen_bank[0].u_bank.valid_m1_q}),
    .line_m1({gen_bank[1].u_bank.op_m1_q.line, gen_bank[0].u_bank.op_m1_q.line}),
    .valid_m2({gen_bank[1].u_bank.valid_m2_q, gen_bank[0].u_bank.valid_m2_q}),
    .line_m2({gen_bank[1].u_bank.line_m2_q, gen_bank[0].u_bank.line_m2_q}),
    .ram_wr_en({gen_bank[1].u_bank.ram_wr_en, gen_bank[0].u_bank.ram_wr_en}),
    .ram_wr_line({
      owner_t'(gen_bank[1].u_bank.ram_wr_addr), owner_t'(gen_bank[0].u_bank.ram_wr_addr)
    }),
    .merge_busy(merge_busy),
    .read_valid({gen_bank[1].read_valid, gen_bank[0].read_valid}),
    .rank_bank0(gen_bank[0].u_bank.rank_q),
    .rank_bank1(gen_bank[1].u_bank.rank_q),
    .din_poison({gen_bank[1].u_bank.poison_q, gen_bank[0].u_bank.poison_q}),
    .memory_poison({gen_bank[1].u_bank.memory_poison_q, gen_bank[0].u_bank.memory_poison_q}),
    .line_poison({line_poison[1], line_poison[0]}),
    .send_fire(send_fire),
    .send_line(trk_lb_send.line_index),
    .wread_fire(wread_fire),
    .send_done_valid(lb_trk_send_done_valid),
    .send_done_owner(lb_trk_send_done_owner),
    .dout_push_valid(send_valid_r2_q),
    .dout_push_ready(dout_push_ready),
    .dout_valid(lb_egr_dout_valid),
    .dout_ready(egr_lb_dout_ready),
    .dout_beat(lb_egr_dout.beat),
    .wdata_valid(lb_axi_wdata_valid),
    .rbeat_ready(lb_axi_rbeat_ready),
    .send_ready(lb_trk_send_ready),
    .wread_ready(lb_axi_wread_ready)
);

bind lhn_linebuf lhn_handshake_chk #(
    .WIDTH($bits(lb_rbeat_t))
) u_rbeat_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(axi_lb_rbeat_valid),
    .ready(lb_axi_rbeat_ready),
    .data (axi_lb_rbeat)
);

bind lhn_linebuf lhn_handshake_chk #(
    .WIDTH($bits(lb_send_t))
) u_send_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(trk_lb_send_valid),
    .ready(lb_trk_send_ready),
    .data (trk_lb_send)
);

bind lhn_linebuf lhn_handshake_chk #(
    .WIDTH($bits(dout_t))
) u_dout_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lb_egr_dout_valid),
    .ready(egr_lb_dout_ready),
    .data (lb_egr_dout)
);

bind lhn_linebuf lhn_handshake_chk #(
    .WIDTH($bits(lb_wread_t))
) u_wread_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(axi_lb_wread_valid),
    .ready(lb_axi_wread_ready),
    .data (axi_lb_wread)
);
