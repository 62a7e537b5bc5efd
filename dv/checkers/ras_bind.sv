// RAS unit checker

bind lhn_ras lhn_ras_chk ras_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .apb_paddr               (apb_paddr),
    .apb_psel                (apb_psel),
    .apb_penable             (apb_penable),
    .apb_pwrite              (apb_pwrite),
    .apb_pwdata              (apb_pwdata),
    .apb_prdata              (apb_prdata),
    .apb_pready              (apb_pready),
    .apb_pslverr             (apb_pslverr),
    .irq                     (irq),
    .irq_status_q            (irq_status_q),
    .irq_enable_q            (irq_enable_q),
    .irq_set_r2              (irq_set_r2),
    .counter_q               (counter_q),
    .counter_clear           (counter_clear),
    .trk_ras_release_count   (trk_ras_release_count),
    .snp_ras_quarantine_valid(snp_ras_quarantine_valid),
    .snp_ras_quarantine      (snp_ras_quarantine),
    .ras_quarantine          (ras_quarantine),
    .ras_dir_scrub_valid     (ras_dir_scrub_valid),
    .ras_dir_scrub_set       (ras_dir_scrub_set),
    .dir_ras_scrub_ready     (dir_ras_scrub_ready)
);
