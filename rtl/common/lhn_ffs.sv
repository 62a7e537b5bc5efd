// Lowest set bit, as one-hot and as index

module lhn_ffs #(
    parameter  int N     = 8,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] in,
    output logic             found,
    output logic [    N-1:0] onehot,
    output logic [IDX_W-1:0] index
);

  function automatic logic [N-1:0] index_mask(int index_bit);
    logic [N-1:0] mask;
    mask = '0;
    for (int position = 0; position < N; position++) begin
      mask[position] = ((unsigned'(position) >> index_bit) & 1) != 0;
    end
    return mask;
  endfunction

  assign found = |in;

  // One-hot, each bit against the OR of the bits below it. The prefix ORs are
  // spelled out bit by bit as a Kogge-Stone tree, because synthesis builds them
  // as one chain as long as the vector otherwise. Every level merges a position
  // with the one a distance below it, walking down so that the lower positions
  // still hold the last level's values.
  logic [N-1:0] below;

  always_comb begin
    below = '0;
    for (int position = 1; position < N; position++) begin
      below[position] = in[position-1];
    end
    for (int distance = 1; distance < N; distance = distance * 2) begin
      for (int position = N - 1; position >= distance; position--) begin
        below[position] = below[position] || below[position-distance];
      end
    end
  end

  assign onehot = in & ~below;

  // Index encoder
  for (genvar index_bit = 0; index_bit < IDX_W; index_bit++) begin : gen_index
    localparam logic [N-1:0] MASK = index_mask(index_bit);
    assign index[index_bit] = |(onehot & MASK);
  end

endmodule
