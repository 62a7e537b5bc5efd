// Find-first-set testbench over sizes 1, 2, 5, 8, 37 and 64

module tb_ffs;

  localparam int SIZES = 6;

  logic [SIZES-1:0] done;
  int               errors[SIZES];

  ffs_test #(
      .N(1)
  ) size_1 (
      .done  (done[0]),
      .errors(errors[0])
  );

  ffs_test #(
      .N(2)
  ) size_2 (
      .done  (done[1]),
      .errors(errors[1])
  );

  ffs_test #(
      .N(5)
  ) size_5 (
      .done  (done[2]),
      .errors(errors[2])
  );

  ffs_test #(
      .N(8)
  ) size_8 (
      .done  (done[3]),
      .errors(errors[3])
  );

  ffs_test #(
      .N(37)
  ) size_37 (
      .done  (done[4]),
      .errors(errors[4])
  );

  ffs_test #(
      .N(64)
  ) size_64 (
      .done  (done[5]),
      .errors(errors[5])
  );

  initial begin
    int total;
    #1;
    wait (&done);
    total = 0;
    foreach (errors[size]) total += errors[size];
    if (total == 0) begin
      $display("PASS tb_ffs");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_ffs: %0d errors", total);
    end
  end

  initial begin
    #10ms;
    $fatal(1, "FAIL tb_ffs: timeout");
  end

endmodule
