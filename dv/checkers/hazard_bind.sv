// Checker for the line hazard unit

bind lhn_hazard lhn_hazard_chk hazard_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ing_alloc_valid(ing_alloc_valid),
    .ing_alloc_id   (ing_alloc_id),
    .trk_haz_retire (trk_haz_retire),
    .haz_trk_head   (haz_trk_head),
    .active_q       (active_q),
    .tail_q         (tail_q),
    .waiting_q      (waiting_q),
    .line_q         (line_q),
    .prev_q         (prev_q),
    .vic_haz_alloc_valid(vic_haz_alloc_valid),
    .vic_haz_alloc_index(vic_haz_alloc_index),
    .vic_haz_retire (vic_haz_retire),
    .victim_active_q(victim_active_q),
    .victim_tail_q  (victim_tail_q),
    .victim_line_q  (victim_line_q),
    .behind_victim_q(behind_victim_q)
);
