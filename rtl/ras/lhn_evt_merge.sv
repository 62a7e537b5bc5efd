// Merges the event strobes of several sources in one unit into one registered strobe
// per kind and cycle, aligned with a record registered from the same inputs. A kind
// raised more than once in a cycle keeps the surplus in a small backlog that drains
// one per cycle, so the RAS counters see every event.
module lhn_evt_merge
  import lhn_pkg::*;
#(
    parameter int N = 2,
    parameter int BACKLOG_W = 3
) (
    input  logic       clk,
    input  logic       rst_n,
    input  evt_count_t raised  [N],
    output evt_count_t strobe_q
);

  localparam int SUM_W = BACKLOG_W + 1;

  typedef logic [BACKLOG_W-1:0] backlog_t;
  typedef logic [SUM_W-1:0] sum_t;

  backlog_t   backlog_q[EVT_KINDS];
  evt_count_t strobe;

  for (genvar kind = 0; kind < EVT_KINDS; kind++) begin : gen_kind
    sum_t total;
    sum_t rest;

    always_comb begin
      total = sum_t'(backlog_q[kind]);
      for (int source = 0; source < N; source++) begin
        total = total + sum_t'(raised[source][kind]);
      end
    end

    assign strobe[kind] = total != '0;
    assign rest = total - sum_t'(strobe[kind]);

    // The backlog saturates, which needs a kind raised twice in most cycles for
    // longer than 2**BACKLOG_W cycles.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        backlog_q[kind] <= '0;
      end else if (total != '0) begin
        backlog_q[kind] <= rest[SUM_W-1:BACKLOG_W] != '0 ? '1 : rest[BACKLOG_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_q <= '0;
    end else if (strobe != '0 || strobe_q != '0) begin
      strobe_q <= strobe;
    end
  end

endmodule
