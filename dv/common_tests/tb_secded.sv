// SECDED testbench over the widths in use and a few code corners

module tb_secded;

  localparam int WIDTHS = 7;

  logic [WIDTHS-1:0] done;
  int                errors[WIDTHS];

  // A 1-bit and a 57-bit word fill their codes exactly
  secded_width_test #(
      .DATA_W(1),
      .TEXTBOOK_CHECK_W(3)
  ) width_1 (
      .done  (done[0]),
      .errors(errors[0])
  );

  secded_width_test #(
      .DATA_W(15),
      .TEXTBOOK_CHECK_W(6)
  ) width_15 (
      .done  (done[1]),
      .errors(errors[1])
  );

  secded_width_test #(
      .DATA_W(57),
      .TEXTBOOK_CHECK_W(7)
  ) width_57 (
      .done  (done[2]),
      .errors(errors[2])
  );

  secded_width_test #(
      .DATA_W(64),
      .TEXTBOOK_CHECK_W(8)
  ) width_64 (
      .done  (done[3]),
      .errors(errors[3])
  );

  secded_width_test #(
      .DATA_W(69),
      .TEXTBOOK_CHECK_W(8)
  ) width_69 (
      .done  (done[4]),
      .errors(errors[4])
  );

  secded_width_test #(
      .DATA_W(71),
      .TEXTBOOK_CHECK_W(8)
  ) width_71 (
      .done  (done[5]),
      .errors(errors[5])
  );

  secded_width_test #(
      .DATA_W(77),
      .TEXTBOOK_CHECK_W(8)
  ) width_77 (
      .done  (done[6]),
      .errors(errors[6])
  );

  initial begin
    int total;
    #1;
    wait (&done);
    total = 0;
    foreach (errors[width]) total += errors[width];
    if (total == 0) begin
      $display("PASS tb_secded");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_secded: %0d errors", total);
    end
  end

  initial begin
    #100ms;
    $fatal(1, "FAIL tb_secded: timeout");
  end

endmodule
