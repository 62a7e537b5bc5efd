// Round-robin arbiter testbench over sizes 1, 3, 4 and 7

module tb_rr_arb;

  localparam int SIZES = 4;

  logic             clk;
  logic [SIZES-1:0] done;
  int               errors[SIZES];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  arb_random_test #(
      .N(1)
  ) size_1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  arb_random_test #(
      .N(3)
  ) size_3 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  arb_random_test #(
      .N(4)
  ) size_4 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  arb_random_test #(
      .N(7)
  ) size_7 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int total;
    #1;
    wait (&done);
    total = 0;
    foreach (errors[size]) total += errors[size];
    if (total == 0) begin
      $display("PASS tb_rr_arb");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_rr_arb: %0d errors", total);
    end
  end

  initial begin
    #10ms;
    $fatal(1, "FAIL tb_rr_arb: timeout");
  end

endmodule
