// Checkers for every shared FIFO and arbiter

bind lhn_fifo lhn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);

bind lhn_rr_arb lhn_rr_arb_chk #(
    .N(N)
) rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);
