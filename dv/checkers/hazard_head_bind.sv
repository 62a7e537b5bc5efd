// One-head checker for the hazard unit

bind lhn_hazard lhn_hazard_head_chk u_lhn_hazard_head_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ing_alloc_valid      (ing_alloc_valid),
    .ing_alloc_id         (ing_alloc_id),
    .ing_alloc_line       (alloc_line),
    .trk_haz_retire       (trk_haz_retire),
    .haz_trk_head         (haz_trk_head),
    .trk_haz_pass_valid   (trk_haz_pass_valid),
    .trk_haz_pass_block   (trk_haz_pass_block),
    .trk_haz_pass_line    (trk_haz_pass_line),
    .trk_haz_block_release(trk_haz_block_release),
    .alc_haz_tags         (alc_haz_tags),
    .alc_haz_queued_valid (alc_haz_queued_valid),
    .alc_haz_queued_trk   (alc_haz_queued_trk),
    .haz_trk_queued       (haz_trk_queued),
    .haz_alc_enqueue_valid(haz_alc_enqueue_valid),
    .haz_alc_flush_valid  (haz_alc_flush_valid),
    .haz_alc_trk          (haz_alc_trk),
    .vic_haz_alloc_valid  (vic_haz_alloc_valid),
    .vic_haz_alloc_index  (vic_haz_alloc_index),
    .vic_haz_alloc_line   (vic_haz_alloc_line),
    .vic_haz_retire       (vic_haz_retire)
);
