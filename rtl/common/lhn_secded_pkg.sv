// Extended Hamming code layout shared by the SECDED encoder and decoder

package lhn_secded_pkg;

  // Hamming check bits, overall parity not included
  function automatic int hamming_width(int data_w);
    int width;
    width = 1;
    while ((1 << width) < data_w + width + 1) begin
      width++;
    end
    return width;
  endfunction

  function automatic int check_width(int data_w);
    return hamming_width(data_w) + 1;
  endfunction

  // Data bits fill the codeword positions that are not powers of two, in
  // order from position 3. Check bit i sits at position 2**i and covers every
  // data bit whose position has bit i set.
  function automatic int data_position(int index);
    int position;
    position = index + 3;
    for (int power = 4; power <= position; power = power * 2) begin
      position++;
    end
    return position;
  endfunction

  function automatic bit in_hamming_group(int index, int check_index);
    return ((unsigned'(data_position(index)) >> check_index) & 1) != 0;
  endfunction

  // The overall parity covers the data and the Hamming bits, and we fold it
  // into one tree over the data. A data bit counts once for itself and once
  // for every Hamming bit that covers it, so it stays in when its position has
  // even weight.
  function automatic bit in_overall_group(int index);
    return !(^data_position(index));
  endfunction

endpackage
