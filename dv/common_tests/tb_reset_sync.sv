// Reset synchronizer testbench: immediate assertion, release on the second edge

module tb_reset_sync;

  logic clk;
  logic rst_n_async;
  logic rst_n_sync;
  int   errors;

  lhn_reset_sync dut (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n_sync)
  );

  initial begin
    clk = 1'b0;
    forever #10 clk = !clk;
  end

  task automatic expect_sync(logic value, string when);
    if (rst_n_sync !== value) begin
      errors++;
      $display("ERROR reset_sync at %0t: %s, rst_n_sync %b", $time, when, rst_n_sync);
    end
  endtask

  // A short wait inside the low half of the clock, so no edge is crossed
  task automatic short_wait();
    case ($urandom_range(
        2
    ))
      0: #1;
      1: #2;
      default: #3;
    endcase
  endtask

  initial begin
    errors = 0;
    rst_n_async = 1'b0;
    @(posedge clk);
    #1;
    expect_sync(1'b0, "held in reset");

    for (int trial = 0; trial < 200; trial++) begin
      // Assert between edges, then hold a few cycles or release at once
      @(negedge clk);
      short_wait();
      rst_n_async = 1'b0;
      #1;
      expect_sync(1'b0, "just after assertion");
      if ($urandom_range(1) == 1) begin
        repeat ($urandom_range(1, 3)) @(posedge clk);
        #1;
        expect_sync(1'b0, "held in reset");
        @(negedge clk);
        short_wait();
      end else begin
        #1;
      end

      // Release between edges
      rst_n_async = 1'b1;
      #1;
      expect_sync(1'b0, "just after release");
      @(posedge clk);
      #1;
      expect_sync(1'b0, "after the first edge");
      @(posedge clk);
      #1;
      expect_sync(1'b1, "after the second edge");
      repeat ($urandom_range(3)) @(posedge clk);
      #1;
      expect_sync(1'b1, "running");
    end

    if (errors == 0) begin
      $display("PASS tb_reset_sync");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_reset_sync: %0d errors", errors);
    end
  end

endmodule
