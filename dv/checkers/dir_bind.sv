// Checker for the directory pipeline

bind lhn_dir lhn_dir_chk u_lhn_dir_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .dir_init_done       (dir_init_done),
    .trk_dir_lookup_valid(trk_dir_lookup_valid),
    .dir_trk_lookup_ready(dir_trk_lookup_ready),
    .trk_dir_lookup      (trk_dir_lookup),
    .dir_trk_bank_free   (dir_trk_bank_free),
    .dir_trk_result_valid(dir_trk_result_valid),
    .dir_trk_result      (dir_trk_result),
    .dir_snp_job_valid   (dir_snp_job_valid),
    .dir_snp_job         (dir_snp_job),
    .dir_ras_evt_valid   (dir_ras_evt_valid && !scrub_d4),
    .fire_d0             (lookup_fire_d0),
    .read_d0             (read_d0),
    .ahead_d0            (ahead_d0),
    .valid_d1            (valid_d1),
    .valid_d2            (valid_d2),
    .valid_d3            (valid_d3),
    .valid_d4            (valid_d4),
    .write_d4            (write_d4),
    .superseded_d4       (superseded_d4),
    .set_d1              (lhn_pkg::line_set(lookup_d1.line)),
    .set_d2              (lhn_pkg::line_set(lookup_d2.line)),
    .set_d3              (lhn_pkg::line_set(lookup_d3.line)),
    .set_d4              (result_d4.set)
);
