// Snoop unit checker

bind lhn_snoop lhn_snoop_chk snoop_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .dir_snp_job_valid       (dir_snp_job_valid),
    .dir_snp_job             (dir_snp_job),
    .vic_snp_job_valid       (vic_snp_job_valid),
    .vic_snp_job             (vic_snp_job),
    .snp_egr_snp_valid       (snp_egr_snp_valid),
    .egr_snp_snp_ready       (egr_snp_snp_ready),
    .snp_egr_snp             (snp_egr_snp),
    .srsp_fire               (srsp_fire),
    .srsp_msg                (srsp_msg),
    .din_fire                (din_fire),
    .din_msg                 (din_msg),
    .snp_lb_din_accept       (snp_lb_din_accept),
    .snp_trk_done_valid      (snp_trk_done_valid),
    .snp_trk_done            (snp_trk_done),
    .pending_q               (pending_q),
    .attempt_q               (attempt_q),
    .ras_snp_quarantine      (ras_snp_quarantine),
    .snp_ras_quarantine_valid(snp_ras_quarantine_valid),
    .snp_ras_quarantine      (snp_ras_quarantine),
    .expire_fire             (expire_fire),
    .expire_is_resend        (expire_is_resend),
    .expire_is_quarantine    (expire_is_quarantine),
    .expire_index            (expire_index),
    .done_ready_q            (done_ready_q)
);

bind lhn_snoop_fanout lhn_snoop_fanout_chk snoop_fanout_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .job_write          (job_write),
    .settled            (settled),
    .want_q             (want_q),
    .want_set           (want_set),
    .queue_head_valid_q (queue_head_valid_q),
    .queue_head_onehot_q(queue_head_onehot_q),
    .work_valid_q       (work_valid_q),
    .work_last_q        (work_last_q),
    .work_found_q       (work_found_q),
    .work_remaining     (work_q.remaining),
    .work_owner         (work_q.owner),
    .work_onehot_q      (work_onehot_q),
    .send_hit           (send_hit)
);
