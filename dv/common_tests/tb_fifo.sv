// FIFO testbench over depths 1, 2, 3 and 8

module tb_fifo;

  localparam int DEPTHS = 4;

  logic              clk;
  logic [DEPTHS-1:0] done;
  int                errors[DEPTHS];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  fifo_random_test #(
      .DEPTH(1)
  ) depth_1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  fifo_random_test #(
      .DEPTH(2)
  ) depth_2 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  fifo_random_test #(
      .DEPTH(3)
  ) depth_3 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  fifo_random_test #(
      .DEPTH(8)
  ) depth_8 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int total;
    #1;
    wait (&done);
    total = 0;
    foreach (errors[depth]) total += errors[depth];
    if (total == 0) begin
      $display("PASS tb_fifo");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_fifo: %0d errors", total);
    end
  end

  initial begin
    #10ms;
    $fatal(1, "FAIL tb_fifo: timeout");
  end

endmodule
