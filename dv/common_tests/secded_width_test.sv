// SECDED encode and decode at one width against a textbook extended Hamming code

module secded_width_test #(
    parameter int DATA_W = 64,
    parameter int TEXTBOOK_CHECK_W = 8,
    parameter int RANDOM_WORDS = 2000,
    parameter int RANDOM_DOUBLES = 5000
) (
    output logic done,
    output int   errors
);

  localparam int CHECK_W = lhn_secded_pkg::check_width(DATA_W);
  localparam int CODE_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [ DATA_W-1:0] received_data;
  logic [CHECK_W-1:0] received_check;
  logic [ DATA_W-1:0] data_corrected;
  logic [CHECK_W-1:0] syndrome;
  logic               error_correctable;
  logic               error_uncorrectable;

  lhn_secded_enc #(
      .DATA_W(DATA_W)
  ) encoder (
      .data (data),
      .check(check)
  );

  lhn_secded_dec #(
      .DATA_W(DATA_W)
  ) decoder (
      .data               (received_data),
      .check              (received_check),
      .data_corrected     (data_corrected),
      .syndrome           (syndrome),
      .error_correctable  (error_correctable),
      .error_uncorrectable(error_uncorrectable)
  );

  // Reference code, built by placing the data bits around the power-of-two
  // positions and taking each check bit over the positions it covers
  int position_of_data[DATA_W];
  int hamming_count;

  function automatic void place_data();
    int position = 0;
    for (int index = 0; index < DATA_W; index++) begin
      position++;
      while ($countones(
          position
      ) == 1) begin
        position++;
      end
      position_of_data[index] = position;
    end
    hamming_count = 0;
    while ((1 << hamming_count) <= position) begin
      hamming_count++;
    end
  endfunction

  function automatic logic [CHECK_W-1:0] reference_check(logic [DATA_W-1:0] value);
    logic [CHECK_W-1:0] result = '0;
    logic overall = 1'b0;
    for (int bit_index = 0; bit_index < hamming_count; bit_index++) begin
      for (int index = 0; index < DATA_W; index++) begin
        if (position_of_data[index][bit_index]) begin
          result[bit_index] ^= value[index];
        end
      end
      overall ^= result[bit_index];
    end
    overall ^= ^value;
    result[CHECK_W-1] = overall;
    return result;
  endfunction

  // Syndrome a flip of codeword bit k gives, codeword being {check, data}
  function automatic int flip_position(int code_bit);
    if (code_bit < DATA_W) return position_of_data[code_bit];
    if (code_bit < CODE_W - 1) return 1 << (code_bit - DATA_W);
    return 0;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int index = 0; index < DATA_W; index++) begin
      value[index] = 1'($urandom_range(1));
    end
    return value;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("ERROR secded %0d: %s", DATA_W, message);
    end
  endtask

  task automatic apply(logic [DATA_W-1:0] value, logic [CODE_W-1:0] flips);
    data = value;
    #1;
    {received_check, received_data} = {check, data} ^ flips;
    #1;
  endtask

  task automatic check_clean(logic [DATA_W-1:0] value);
    apply(value, '0);
    if (check !== reference_check(value)) begin
      fail($sformatf("data %0h check %0h expected %0h", value, check, reference_check(value)));
    end
    if (data_corrected !== value || syndrome !== '0 || error_correctable !== 1'b0 ||
        error_uncorrectable !== 1'b0) begin
      fail($sformatf("clean word %0h reported syndrome %0h", value, syndrome));
    end
  endtask

  task automatic check_single(logic [DATA_W-1:0] value, int code_bit);
    logic [CHECK_W-1:0] expected = {1'b1, (CHECK_W - 1)'(flip_position(code_bit))};
    apply(value, CODE_W'(1) << code_bit);
    if (data_corrected !== value || error_correctable !== 1'b1 || error_uncorrectable !== 1'b0) begin
      fail($sformatf(
           "single flip %0d of %0h: data %0h flags %b%b",
           code_bit,
           value,
           data_corrected,
           error_correctable,
           error_uncorrectable
           ));
    end
    if (syndrome !== expected) begin
      fail($sformatf("single flip %0d syndrome %0h expected %0h", code_bit, syndrome, expected));
    end
  endtask

  task automatic check_double(logic [DATA_W-1:0] value, int first_bit, int second_bit);
    logic [CHECK_W-1:0] expected = {
      1'b0, (CHECK_W - 1)'(flip_position(first_bit) ^ flip_position(second_bit))
    };
    apply(value, (CODE_W'(1) << first_bit) | (CODE_W'(1) << second_bit));
    if (error_correctable !== 1'b0 || error_uncorrectable !== 1'b1) begin
      fail($sformatf(
           "double flip %0d,%0d of %0h: flags %b%b",
           first_bit,
           second_bit,
           value,
           error_correctable,
           error_uncorrectable
           ));
    end
    if (syndrome !== expected) begin
      fail(
          $sformatf(
          "double flip %0d,%0d syndrome %0h expected %0h", first_bit, second_bit, syndrome, expected
          ));
    end
  endtask

  initial begin
    logic [DATA_W-1:0] value;
    done   = 1'b0;
    errors = 0;
    place_data();

    // Check width
    if (CHECK_W != TEXTBOOK_CHECK_W || CHECK_W != hamming_count + 1) begin
      fail($sformatf(
           "check width %0d, textbook %0d, placed %0d", CHECK_W, TEXTBOOK_CHECK_W, hamming_count + 1
           ));
    end

    // Encode and clean decode
    check_clean('0);
    check_clean('1);
    for (int index = 0; index < DATA_W; index++) begin
      check_clean(DATA_W'(1) << index);
    end
    for (int word = 0; word < RANDOM_WORDS; word++) begin
      check_clean(random_data());
    end

    // Every single flip
    for (int word = 0; word < 20; word++) begin
      value = (word == 0) ? '0 : (word == 1) ? '1 : random_data();
      for (int code_bit = 0; code_bit < CODE_W; code_bit++) begin
        check_single(value, code_bit);
      end
    end

    // Every double flip on two words, then random ones
    for (int word = 0; word < 2; word++) begin
      value = (word == 0) ? '0 : random_data();
      for (int first_bit = 0; first_bit < CODE_W; first_bit++) begin
        for (int second_bit = first_bit + 1; second_bit < CODE_W; second_bit++) begin
          check_double(value, first_bit, second_bit);
        end
      end
    end
    for (int trial = 0; trial < RANDOM_DOUBLES; trial++) begin
      automatic int first_bit = $urandom_range(CODE_W - 1);
      automatic int second_bit = $urandom_range(CODE_W - 2);
      if (second_bit >= first_bit) second_bit++;
      check_double(random_data(), first_bit, second_bit);
    end

    done = 1'b1;
  end

endmodule
