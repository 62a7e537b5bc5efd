// Line reduction flow of one tracker entry

module lhn_tracker_reduce_chk
  import lhn_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             retire,
    input logic             active,
    input logic             head_q,
    input logic             installed_q,
    input logic             installed,
    input logic             installed_writeback,
    input logic             writeback_q,
    input logic             flushed_q,
    input logic             flushed,
    input logic             lost_q,
    input logic             install_req,
    input logic             lb_clear,
    input logic             rsp_grant,
    input logic             data_wait,
    input logic             beat_accept,
    input logic             beat_index,
    input logic [BEATS-1:0] beats_q,
    input logic             ready,
    input logic             void_q,
    input logic             queued,
    input logic             err_grant
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  dbid_after_install_and_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
    lb_clear && head_q |-> (installed_q && (!writeback_q || flushed_q || flushed)) ||
                           (installed && !installed_writeback))
  else $error("tracker: head reduction DBID before its install and victim write");

  clear_with_dbid :
  assert property (@(posedge clk) disable iff (!rst_n) lb_clear |-> rsp_grant)
  else $error("tracker: operand buffer cleared outside the DBID grant");

  no_poisoned_install :
  assert property (@(posedge clk) disable iff (!rst_n) install_req && head_q |-> !lost_q)
  else $error("tracker: head reduction installs a lost line");

  // the accept strobe reaches every entry's flow, so only a running reduction is checked
  beat_while_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_accept && active |-> data_wait && !beats_q[beat_index])
  else $error("tracker: operand beat %0d taken twice or while not awaited", beat_index);

  ready_after_operand :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> (&beats_q) || void_q)
  else $error("tracker: reduction ready before both operand beats");

  head_queued_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) queued && head_q |-> ready)
  else $error("tracker: head reduction queued before it is ready");

  // One error report per reduction
  logic reported_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_q <= 1'b0;
    end else if (retire || err_grant) begin
      reported_q <= !retire;
    end
  end

  one_error_report :
  assert property (@(posedge clk) disable iff (!rst_n) err_grant |-> !reported_q)
  else $error("tracker: second error report of one reduction");

endmodule
