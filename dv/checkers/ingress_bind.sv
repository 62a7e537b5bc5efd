// Checkers for the ingress and retry-credit manager

bind lhn_ingress lhn_ingress_chk ingress_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .req_ready         (req_ready),
    .dir_ing_init_done (dir_ing_init_done),
    .ras_ing_quarantine(ras_ing_quarantine),
    .trk_ing_free      (trk_ing_free),
    .ing_alloc_valid   (ing_alloc_valid),
    .ing_alloc_id      (ing_alloc_id),
    .valid_i1_q        (valid_i1_q),
    .req_i1            (req_i1),
    .class_i1          (class_i1),
    .payload_ok_i1     (payload_ok_i1),
    .credited_i1       (credited_i1),
    .alloc_free_i1     (alloc_free_i1),
    .retry_i1          (retry_i1),
    .release_i1        (release_i1),
    .queue_push        (queue_push),
    .queue_push_ready  (queue_push_ready),
    .free_q            (free_q),
    .held_q            (held_q),
    .writeback_q       (writeback_q),
    .free_f1_q         (free_f1_q),
    .free_f2_q         (free_f2_q),
    .available_count_q (available_count_q),
    .headroom_q        (headroom_q),
    .grant_fire        (grant_fire),
    .grant_class       (grant_class),
    .grant_rsp         (grant_rsp),
    .reclaim_fire      (reclaim_fire),
    .reclaim_class_take(u_credit.reclaim_class_take),
    .reclaim_onehot    (u_credit.reclaim_onehot),
    .owed              (u_credit.owed_q),
    .held              (u_credit.held_q),
    .read_granted_q    (read_granted_q)
);

bind lhn_ingress lhn_handshake_chk #(
    .WIDTH($bits(lhn_pkg::rsp_t))
) ingress_rsp_handshake (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ing_egr_rsp_valid),
    .ready(egr_ing_rsp_ready),
    .data (ing_egr_rsp)
);
