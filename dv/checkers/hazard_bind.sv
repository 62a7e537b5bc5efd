// Checker for the line hazard unit

bind lhn_hazard lhn_hazard_chk hazard_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ing_alloc_valid(ing_alloc_valid),
    .ing_alloc_id   (ing_alloc_id),
    .ing_alloc_req_line(alloc_line),
    .trk_haz_retire (trk_haz_retire),
    .haz_trk_head   (haz_trk_head),
    .alc_haz_tags   (alc_haz_tags),
    .alc_haz_ready  (alc_haz_ready),
    .haz_alc_enqueue_valid(haz_alc_enqueue_valid),
    .haz_alc_flush_valid(haz_alc_flush_valid),
    .haz_alc_trk    (haz_alc_trk),
    .haz_alc_slot   (haz_alc_slot),
    .install_leave  (install_leave),
    .queued_q       (queued_q),
    .check_q        (check_q),
    .alc_wait_q     (alc_wait_q),
    .atomic_entry   (atomic_entry),
    .active_q       (active_q),
    .tail_q         (tail_q),
    .waiting_q      (waiting_q),
    .line_q         (line_q),
    .prev_q         (prev_q)
);
