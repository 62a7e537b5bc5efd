// RAM wrapper testbench

module tb_ram;

  logic clk;
  logic done;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ram_test rams (
      .clk   (clk),
      .done  (done),
      .errors(errors)
  );

  initial begin
    #1;
    wait (done);
    if (errors == 0) begin
      $display("PASS tb_ram");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_ram: %0d errors", errors);
    end
  end

  initial begin
    #10ms;
    $fatal(1, "FAIL tb_ram: timeout");
  end

endmodule
