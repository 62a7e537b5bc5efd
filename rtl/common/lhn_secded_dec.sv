// SECDED checker and single-bit corrector for a {check, data} codeword.
// The syndrome is {overall parity error, Hamming position}. An odd error count
// with a position inside the codeword is taken as one flip and corrected, an
// even count with a nonzero position is a double error, and an odd count that
// points past the codeword end can only be a wider error.

module lhn_secded_dec #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = lhn_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    input  logic [CHECK_W-1:0] check,
    output logic [ DATA_W-1:0] data_corrected,
    output logic [CHECK_W-1:0] syndrome,
    output logic               error_correctable,
    output logic               error_uncorrectable
);

  localparam int HAMMING_W = CHECK_W - 1;
  localparam int CODE_LENGTH = DATA_W + HAMMING_W;
  localparam logic [HAMMING_W-1:0] LAST_POSITION = HAMMING_W'(CODE_LENGTH);

  function automatic logic [DATA_W-1:0] hamming_mask(int check_index);
    logic [DATA_W-1:0] mask;
    mask = '0;
    for (int index = 0; index < DATA_W; index++) begin
      mask[index] = lhn_secded_pkg::in_hamming_group(index, check_index);
    end
    return mask;
  endfunction

  // Syndrome
  logic [HAMMING_W-1:0] error_position;
  logic                 parity_error;

  for (genvar i = 0; i < HAMMING_W; i++) begin : gen_hamming
    localparam logic [DATA_W-1:0] MASK = hamming_mask(i);
    assign error_position[i] = check[i] ^ (^(data & MASK));
  end

  assign parity_error = ^{check, data};
  assign syndrome = {parity_error, error_position};

  // Correction
  for (genvar index = 0; index < DATA_W; index++) begin : gen_correct
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(lhn_secded_pkg::data_position(index));
    assign data_corrected[index] = data[index] ^ (parity_error && (error_position == POSITION));
  end

  // Classification
  logic position_inside;

  if (CODE_LENGTH == (1 << HAMMING_W) - 1) begin : gen_perfect
    assign position_inside = 1'b1;
  end else begin : gen_shortened
    assign position_inside = error_position <= LAST_POSITION;
  end

  assign error_correctable   = parity_error && position_inside;
  assign error_uncorrectable = parity_error ? !position_inside : (error_position != '0);

endmodule
