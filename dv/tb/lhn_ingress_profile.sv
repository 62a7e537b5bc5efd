// Request-port profile monitor of the top-level testbench (not part of the design).
// Bound into lhn_ingress, it reports every request decided in I1: allocated, or retried
// and why.

// verilator lint_off UNUSEDSIGNAL
module lhn_ingress_profile
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     valid,
    input logic     credit_used,
    input logic     alloc,
    input logic     retry,
    input logic     payload_ok,
    input logic     writeback,
    input logic     available_one,
    input logic     headroom_one,
    input logic     grant_fire,
    input trk_vec_t free,
    input trk_vec_t held,
    input trk_vec_t freeing,
    input logic     out_valid,
    input logic     out_ready,
    input rsp_t     out_rsp,
    input agent_t   agent,
    input logic     credited
);

  import "DPI-C" function void lhn_ing_decide(input int outcome);
  import "DPI-C" function void lhn_ing_cycle(
    input int free_count,
    input int held_count,
    input int grant_agent,
    input int grant_class,
    input int credited_agent,
    input int credited_class,
    input int out_stalled
  );

  // 0 allocated, 1 other decision, then the retry causes: 2 payload parity, 3 reserve
  // rule with a tracker available, 4 last available tracker taken by a grant in the
  // same cycle, 5 every free tracker held for a grant, 6 a freed tracker still on its
  // way to the pool, 7 every tracker busy
  int outcome;

  always_comb begin
    if (alloc) begin
      outcome = 0;
    end else if (!retry) begin
      outcome = 1;
    end else if (!payload_ok) begin
      outcome = 2;
    end else if (available_one && !writeback && !headroom_one) begin
      outcome = 3;
    end else if (available_one) begin
      outcome = 4;
    end else if ((free & held) != '0) begin
      outcome = 5;
    end else if (freeing != '0) begin
      outcome = 6;
    end else begin
      outcome = 7;
    end
  end

  logic grant_out;

  assign grant_out = out_valid && out_ready && out_rsp.op == RSP_CREDIT_GRANT;

  always_ff @(posedge clk) begin
    if (rst_n && valid) begin
      lhn_ing_decide(credit_used ? outcome + 8 : outcome);
    end
    if (rst_n) begin
      lhn_ing_cycle($countones(free & ~held), $countones(held),
          grant_out ? int'(out_rsp.dest) : -1, int'(out_rsp.credit_class),
          credited ? int'(agent) : -1, int'(writeback), int'(out_valid && !out_ready));
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lhn_ingress lhn_ingress_profile ingress_profile (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (valid_i1_q),
    .credit_used  (req_i1.credit_used),
    .alloc        (alloc_i1),
    .retry        (retry_i1),
    .payload_ok   (payload_ok_i1),
    .writeback    (writeback_i1),
    .available_one(available_one),
    .headroom_one (headroom_one),
    .grant_fire   (grant_fire),
    .free         (free_q),
    .held         (held_q),
    .freeing      (free_f1_q | free_f2_q),
    .out_valid    (out_valid_q),
    .out_ready    (egr_ing_rsp_ready),
    .out_rsp      (out_rsp_q),
    .agent        (req_i1.src),
    .credited     (credited_i1)
);
