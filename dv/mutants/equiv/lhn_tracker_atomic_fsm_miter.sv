// Atomic flow of a tracker against its copy with one planted fault, both from reset
module lhn_tracker_atomic_fsm_miter
  import lhn_tracker_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         head_start,
    input logic         replay,
    input logic         start,
    input trk_outcome_t result,
    input logic         retire,
    input logic         snoop_done,
    input logic         snoop_lost,
    input logic         rd_grant,
    input logic         rd_done,
    input logic         exec_fired,
    input logic         install_grant,
    input logic         installed,
    input logic         installed_writeback,
    input logic         alc_done,
    input logic         flushed
);
  typedef struct packed {
    logic rd_req;
    logic install_req;
    logic line_poison;
    logic gather;
    logic snoop_wait;
    logic read_wait;
    logic read_last;
    logic exec_req;
    logic recall_lost;
    logic finished;
  } fsm_out_t;

  fsm_out_t out_a;
  fsm_out_t out_b;
  logic     init_q = 1'b1;

  lhn_tracker_atomic_fsm u_a (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_start         (head_start),
      .replay             (replay),
      .start              (start),
      .result             (result),
      .retire             (retire),
      .snoop_done         (snoop_done),
      .snoop_lost         (snoop_lost),
      .rd_grant           (rd_grant),
      .rd_done            (rd_done),
      .exec_fired         (exec_fired),
      .install_grant      (install_grant),
      .installed          (installed),
      .installed_writeback(installed_writeback),
      .alc_done           (alc_done),
      .flushed            (flushed),
      .rd_req             (out_a.rd_req),
      .install_req        (out_a.install_req),
      .line_poison        (out_a.line_poison),
      .gather             (out_a.gather),
      .snoop_wait         (out_a.snoop_wait),
      .read_wait          (out_a.read_wait),
      .read_last          (out_a.read_last),
      .exec_req           (out_a.exec_req),
      .recall_lost        (out_a.recall_lost),
      .finished           (out_a.finished)
  );

  lhn_tracker_atomic_fsm_mutant u_b (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_start         (head_start),
      .replay             (replay),
      .start              (start),
      .result             (result),
      .retire             (retire),
      .snoop_done         (snoop_done),
      .snoop_lost         (snoop_lost),
      .rd_grant           (rd_grant),
      .rd_done            (rd_done),
      .exec_fired         (exec_fired),
      .install_grant      (install_grant),
      .installed          (installed),
      .installed_writeback(installed_writeback),
      .alc_done           (alc_done),
      .flushed            (flushed),
      .rd_req             (out_b.rd_req),
      .install_req        (out_b.install_req),
      .line_poison        (out_b.line_poison),
      .gather             (out_b.gather),
      .snoop_wait         (out_b.snoop_wait),
      .read_wait          (out_b.read_wait),
      .read_last          (out_b.read_last),
      .exec_req           (out_b.exec_req),
      .recall_lost        (out_b.recall_lost),
      .finished           (out_b.finished)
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
