// Parallel-prefix adder with carry in.
// We spell out the Kogge-Stone carry tree because synthesis otherwise builds the ALU's
// adders as ripple chains, which its layout estimate accepts but which miss the clock
// once the wires are counted by fan-out.

module lhn_amo_add #(
    parameter int WIDTH = 64
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum,
    output logic             carry_out
);

  logic [WIDTH-1:0] generate_bits;
  logic [WIDTH-1:0] propagate_bits;
  logic [WIDTH-1:0] group_generate;
  logic [WIDTH-1:0] group_propagate;

  assign generate_bits  = a & b;
  assign propagate_bits = a ^ b;

  // Carry tree, the carry in taken as a generate below bit 0. Every level merges each
  // group with the one a distance below it, walking down so that the lower groups
  // still hold the last level's values.
  always_comb begin
    group_generate     = generate_bits;
    group_propagate    = propagate_bits;
    group_generate[0]  = generate_bits[0] || (propagate_bits[0] && carry_in);
    group_propagate[0] = 1'b0;
    for (int distance = 1; distance < WIDTH; distance = distance * 2) begin
      for (int position = WIDTH - 1; position >= distance; position--) begin
        group_generate[position] = group_generate[position] ||
            (group_propagate[position] && group_generate[position-distance]);
        group_propagate[position] = group_propagate[position] && group_propagate[position-distance];
      end
    end
  end

  // Sum
  logic [WIDTH-1:0] carries;

  if (WIDTH > 1) begin : gen_carries
    assign carries = {group_generate[WIDTH-2:0], carry_in};
  end else begin : gen_carry_in
    assign carries = carry_in;
  end

  assign sum       = propagate_bits ^ carries;
  assign carry_out = group_generate[WIDTH-1];

  // verilator lint_off UNUSEDSIGNAL
  logic unused_propagate;
  assign unused_propagate = ^group_propagate;
  // verilator lint_on UNUSEDSIGNAL

endmodule
