// SECDED check bit generator

module lhn_secded_enc #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = lhn_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    output logic [CHECK_W-1:0] check
);

  localparam int HAMMING_W = CHECK_W - 1;

  function automatic logic [DATA_W-1:0] hamming_mask(int check_index);
    logic [DATA_W-1:0] mask;
    mask = '0;
    for (int index = 0; index < DATA_W; index++) begin
      mask[index] = lhn_secded_pkg::in_hamming_group(index, check_index);
    end
    return mask;
  endfunction

  function automatic logic [DATA_W-1:0] overall_mask();
    logic [DATA_W-1:0] mask;
    mask = '0;
    for (int index = 0; index < DATA_W; index++) begin
      mask[index] = lhn_secded_pkg::in_overall_group(index);
    end
    return mask;
  endfunction

  // Hamming bits
  for (genvar i = 0; i < HAMMING_W; i++) begin : gen_hamming
    localparam logic [DATA_W-1:0] MASK = hamming_mask(i);
    assign check[i] = ^(data & MASK);
  end

  // Overall parity
  localparam logic [DATA_W-1:0] OVERALL_MASK = overall_mask();
  assign check[HAMMING_W] = ^(data & OVERALL_MASK);

endmodule
