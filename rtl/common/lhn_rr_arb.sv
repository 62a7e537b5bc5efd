// Round-robin arbiter. A thermometer mask marks the requesters above the last
// one taken, and the lowest masked request wins, or the lowest request overall
// when none is masked. The mask moves only on advance, so an offered grant
// that was not taken keeps its priority. Requester 0 has priority after reset.

module lhn_rr_arb #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_index,
    output logic             grant_valid
);

  logic [    N-1:0] priority_mask_q;
  logic [    N-1:0] priority_mask_next;
  logic [    N-1:0] masked_req;
  logic             masked_found;
  logic [    N-1:0] masked_onehot;
  logic [IDX_W-1:0] masked_index;
  logic             any_found;
  logic [    N-1:0] any_onehot;
  logic [IDX_W-1:0] any_index;

  // Candidates
  assign masked_req = req & priority_mask_q;

  lhn_ffs #(
      .N(N)
  ) masked_ffs (
      .in    (masked_req),
      .found (masked_found),
      .onehot(masked_onehot),
      .index (masked_index)
  );

  lhn_ffs #(
      .N(N)
  ) any_ffs (
      .in    (req),
      .found (any_found),
      .onehot(any_onehot),
      .index (any_index)
  );

  // Grant
  assign grant       = masked_found ? masked_onehot : any_onehot;
  assign grant_index = masked_found ? masked_index : any_index;
  assign grant_valid = any_found;

  // Priority mask, every requester above the one granted. A position is above the
  // grant when a candidate lies below it, so the mask comes from the same prefix ORs
  // as the search instead of waiting for the grant. They are built as a Kogge-Stone
  // tree like the search's own.
  function automatic logic [N-1:0] below_any(logic [N-1:0] bits);
    logic [N-1:0] below;
    below = '0;
    for (int position = 1; position < N; position++) begin
      below[position] = bits[position-1];
    end
    for (int distance = 1; distance < N; distance = distance * 2) begin
      for (int position = N - 1; position >= distance; position--) begin
        below[position] = below[position] || below[position-distance];
      end
    end
    return below;
  endfunction

  assign priority_mask_next = masked_found ? below_any(masked_req) : below_any(req);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '1;
    end else if (advance && grant_valid) begin
      priority_mask_q <= priority_mask_next;
    end
  end

endmodule
