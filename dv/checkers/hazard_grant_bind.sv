// Reduction grant checker for the line hazard unit

bind lhn_hazard lhn_hazard_grant_chk hazard_grant_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ing_alloc_valid       (ing_alloc_valid),
    .ing_alloc_id          (ing_alloc_id),
    .ing_alloc_req         (ing_alloc_req),
    .trk_haz_retire        (trk_haz_retire),
    .trk_haz_pass_valid    (trk_haz_pass_valid),
    .trk_haz_pass_block    (trk_haz_pass_block),
    .trk_haz_pass_line     (trk_haz_pass_line),
    .trk_haz_block_release (trk_haz_block_release),
    .alc_haz_queued_valid  (alc_haz_queued_valid),
    .alc_haz_queued_trk    (alc_haz_queued_trk),
    .haz_trk_queued        (haz_trk_queued),
    .trk_haz_reduce_granted(trk_haz_reduce_granted),
    .trk_haz_reduce_ready  (trk_haz_reduce_ready),
    .haz_trk_reduce_grant  (haz_trk_reduce_grant)
);
