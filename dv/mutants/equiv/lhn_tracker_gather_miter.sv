// Head gather of a tracker against its copy with one planted fault, both from reset
module lhn_tracker_gather_miter
  import lhn_tracker_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         head_start,
    input logic         replay,
    input logic         start,
    input trk_outcome_t result,
    input logic         gathering,
    input logic         snoop_done,
    input logic         snoop_got_data,
    input logic         snoop_lost,
    input logic         rd_grant,
    input logic         rd_done,
    input logic         rd_error
);
  typedef struct packed {
    logic rd_req;
    logic read_queued;
    logic read_wait;
    logic read_stale;
    logic read_error;
    logic snoop_wait;
    logic lost;
    logic lost_answer;
    logic recall_lost;
  } gather_out_t;

  gather_out_t out_a;
  gather_out_t out_b;
  logic        init_q = 1'b1;

  lhn_tracker_gather u_a (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_start    (head_start),
      .replay        (replay),
      .start         (start),
      .result        (result),
      .gathering     (gathering),
      .snoop_done    (snoop_done),
      .snoop_got_data(snoop_got_data),
      .snoop_lost    (snoop_lost),
      .rd_grant      (rd_grant),
      .rd_done       (rd_done),
      .rd_error      (rd_error),
      .rd_req        (out_a.rd_req),
      .read_queued   (out_a.read_queued),
      .read_wait     (out_a.read_wait),
      .read_stale    (out_a.read_stale),
      .read_error    (out_a.read_error),
      .snoop_wait    (out_a.snoop_wait),
      .lost          (out_a.lost),
      .lost_answer   (out_a.lost_answer),
      .recall_lost   (out_a.recall_lost)
  );

  lhn_tracker_gather_mutant u_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_start    (head_start),
      .replay        (replay),
      .start         (start),
      .result        (result),
      .gathering     (gathering),
      .snoop_done    (snoop_done),
      .snoop_got_data(snoop_got_data),
      .snoop_lost    (snoop_lost),
      .rd_grant      (rd_grant),
      .rd_done       (rd_done),
      .rd_error      (rd_error),
      .rd_req        (out_b.rd_req),
      .read_queued   (out_b.read_queued),
      .read_wait     (out_b.read_wait),
      .read_stale    (out_b.read_stale),
      .read_error    (out_b.read_error),
      .snoop_wait    (out_b.snoop_wait),
      .lost          (out_b.lost),
      .lost_answer   (out_b.lost_answer),
      .recall_lost   (out_b.recall_lost)
  );

  // reset in the first cycle, free afterwards
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    if (!init_q && rst_n) assert (out_a == out_b);
  end
endmodule
