// Reduction flow checker for every tracker entry

bind lhn_tracker_reduce_fsm lhn_tracker_reduce_chk u_lhn_tracker_reduce_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .retire     (retire),
    .active     (state_q != REDUCE_IDLE),
    .head_q     (head_q),
    .installed_q(installed_q),
    .installed  (installed),
    .installed_writeback(installed_writeback),
    .writeback_q(writeback_q),
    .flushed_q  (flushed_q),
    .flushed    (flushed),
    .lost_q     (lost),
    .install_req(install_req),
    .lb_clear   (lb_clear),
    .rsp_grant  (rsp_grant),
    .data_wait  (data_wait),
    .beat_accept(beat_accept),
    .beat_index (beat_index),
    .beats_q    (beats_q),
    .ready      (ready),
    .void_q     (void_q),
    .queued     (queued),
    .err_grant  (err_grant)
);
