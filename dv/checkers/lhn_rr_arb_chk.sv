// Round-robin grant rules and starvation bound. For every requester we count
// the grants taken by others while its request is held, and more than N-1 of
// them is a failure.

module lhn_rr_arb_chk #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] req,
    input logic             advance,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_index,
    input logic             grant_valid
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  logic taken;

  assign taken = advance && grant_valid;

  // Grant shape
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req, advance, grant, grant_index, grant_valid}
  ))
  else $error("arb: input or output unknown");

  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("arb: grant %0b not one-hot", $sampled(grant));

  grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("arb: grant %0b outside req %0b", $sampled(grant), $sampled(req));

  valid_iff_request :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (req != '0))
  else $error("arb: grant_valid %0b with req %0b", $sampled(grant_valid), $sampled(req));

  index_matches_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid |-> int'(grant_index) < N && grant == (N'(1) << grant_index))
  else $error("arb: grant_index %0d with grant %0b", $sampled(grant_index), $sampled(grant));

  // Starvation bound
  for (genvar requester = 0; requester < N; requester++) begin : gen_requester
    int other_grants_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        other_grants_q <= 0;
      end else if (!req[requester] || (taken && grant[requester])) begin
        other_grants_q <= 0;
      end else if (taken) begin
        other_grants_q <= other_grants_q + 1;
      end
    end

    starvation_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      req[requester] && taken && !grant[requester] |-> other_grants_q < N - 1)
    else
      $error("arb: requester %0d passed over %0d times", requester, $sampled(other_grants_q) + 1);
  end

  // verilator lint_on SYNCASYNCNET

endmodule
