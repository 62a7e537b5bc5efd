// Snoop unit checker

bind lhn_snoop lhn_snoop_chk snoop_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dir_snp_job_valid (dir_snp_job_valid),
    .dir_snp_job       (dir_snp_job),
    .vic_snp_job_valid (vic_snp_job_valid),
    .vic_snp_job       (vic_snp_job),
    .snp_egr_snp_valid (snp_egr_snp_valid),
    .egr_snp_snp_ready (egr_snp_snp_ready),
    .snp_egr_snp       (snp_egr_snp),
    .srsp_fire         (srsp_fire),
    .srsp_msg          (srsp_msg),
    .din_fire          (din_fire),
    .din_msg           (din_msg),
    .snp_lb_din_accept (snp_lb_din_accept),
    .snp_trk_done_valid(snp_trk_done_valid),
    .snp_trk_done      (snp_trk_done),
    .pending_q         (pending_q),
    .work_valid_q      (work_valid_q),
    .work_last_q       (work_last_q),
    .work_remaining    (work_q.remaining)
);
