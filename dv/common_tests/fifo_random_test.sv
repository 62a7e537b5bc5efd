// Random push and pop on one FIFO depth against a queue model

module fifo_random_test #(
    parameter int DEPTH  = 2,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int WIDTH = 16;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PHASE_CYCLES = 400;
  localparam int RESET_PERIOD = 5000;

  logic               rst_n;
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  lhn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  logic [WIDTH-1:0] model[$];
  int full_cycles;
  int push_pop_cycles;
  int first_cycle_pushes;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("ERROR fifo depth %0d at %0t: %s", DEPTH, $time, message);
    end
  endtask

  // Outputs depend on state only, so we compare them against the model
  // before driving the cycle's inputs.
  task automatic check_outputs();
    if (push_ready !== (model.size() < DEPTH)) begin
      fail($sformatf("push_ready %b with %0d entries", push_ready, model.size()));
    end
    if (pop_valid !== (model.size() > 0)) begin
      fail($sformatf("pop_valid %b with %0d entries", pop_valid, model.size()));
    end
    if (int'(count) != model.size()) begin
      fail($sformatf("count %0d with %0d entries", count, model.size()));
    end
    if (model.size() > 0 && pop_data !== model[0]) begin
      fail($sformatf("pop_data %0h expected %0h", pop_data, model[0]));
    end
  endtask

  initial begin
    int push_percent;
    int pop_percent;
    bit after_reset;
    done               = 1'b0;
    errors             = 0;
    full_cycles        = 0;
    push_pop_cycles    = 0;
    first_cycle_pushes = 0;
    rst_n              = 1'b0;
    push_valid         = 1'b0;
    push_data          = '0;
    pop_ready          = 1'b0;
    push_percent       = 50;
    pop_percent        = 50;
    after_reset        = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset in mid-traffic
      if (cycle % RESET_PERIOD == RESET_PERIOD / 2) begin
        rst_n = 1'b0;
        model.delete();
        #1;
        check_outputs();
        repeat (2) @(negedge clk);
        check_outputs();
        rst_n = 1'b1;
        after_reset = 1'b1;
      end

      check_outputs();

      // Traffic mix
      if (cycle % PHASE_CYCLES == 0) begin
        case ($urandom_range(
            5
        ))
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          3: begin
            push_percent = 100;
            pop_percent  = 0;
          end
          4: begin
            push_percent = 0;
            pop_percent  = 100;
          end
          default: begin
            push_percent = 50;
            pop_percent  = 50;
          end
        endcase
      end

      push_valid = $urandom_range(99) < push_percent;
      push_data  = WIDTH'($urandom);
      pop_ready  = $urandom_range(99) < pop_percent;

      if (after_reset && push_valid && push_ready) first_cycle_pushes++;
      after_reset = 1'b0;
      if (model.size() == DEPTH) full_cycles++;
      if (push_valid && push_ready && pop_valid && pop_ready) push_pop_cycles++;

      if (pop_valid && pop_ready) void'(model.pop_front());
      if (push_valid && push_ready) model.push_back(push_data);
    end

    // The mix must have reached the corners it is meant to cover
    if (full_cycles == 0) fail("never full");
    if (DEPTH > 1 && push_pop_cycles == 0) fail("never pushed and popped in one cycle");
    if (first_cycle_pushes == 0) fail("never pushed in the first cycle after reset");
    done = 1'b1;
  end

endmodule
