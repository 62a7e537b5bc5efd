// Exclusive ownership checker for the directory

bind lhn_dir lhn_dir_owner_chk u_lhn_dir_owner_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lookup_valid(valid_d3 && (work_d3 == WORK_LOOKUP)),
    .lookup      (lookup_d3),
    .row         (row_in_d3),
    .row_new     (row_new_d3),
    .quarantine  (ras_dir_quarantine),
    .result      (result_d3),
    .job_valid   (job_valid_d3),
    .job         (job_d3)
);
