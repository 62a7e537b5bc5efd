// Find-first-set of one size against a bit loop, exhaustive up to 12 bits

module ffs_test #(
    parameter int N = 8,
    parameter int RANDOM_VECTORS = 5000
) (
    output logic done,
    output int   errors
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

  logic [    N-1:0] in;
  logic             found;
  logic [    N-1:0] onehot;
  logic [IDX_W-1:0] index;

  lhn_ffs #(
      .N(N)
  ) dut (
      .in    (in),
      .found (found),
      .onehot(onehot),
      .index (index)
  );

  task automatic check(logic [N-1:0] value);
    int lowest = -1;
    in = value;
    #1;
    for (int position = N - 1; position >= 0; position--) begin
      if (value[position]) lowest = position;
    end
    if (found !== (lowest >= 0) || (lowest < 0 && onehot !== '0) ||
        (lowest >= 0 && (onehot !== N'(1) << lowest || int'(index) != lowest))) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR ffs %0d: in %b gave found %b onehot %b index %0d, lowest %0d", N, value,
                 found, onehot, index, lowest);
      end
    end
  endtask

  function automatic logic [N-1:0] random_vector();
    logic [N-1:0] value;
    for (int position = 0; position < N; position++) begin
      value[position] = 1'($urandom_range(1));
    end
    // Thin out the upper bits now and then, so high indexes win too
    return value & ({N{1'b1}} << $urandom_range(N - 1));
  endfunction

  initial begin
    done   = 1'b0;
    errors = 0;
    if (N <= 12) begin
      for (int value = 0; value < (1 << N); value++) begin
        check(N'(value));
      end
    end else begin
      check('0);
      for (int position = 0; position < N; position++) begin
        check(N'(1) << position);
        check({N{1'b1}} << position);
      end
      for (int vector = 0; vector < RANDOM_VECTORS; vector++) begin
        check(random_vector());
      end
    end
    done = 1'b1;
  end

endmodule
