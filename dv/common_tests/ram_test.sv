// Both RAM wrappers against array models, with the flip hook when it is built

module ram_test #(
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int SINGLE_WIDTH = 100;
  localparam int SINGLE_DEPTH = 40;
  localparam int SINGLE_ID = 2;
  localparam int SINGLE_ADDR_W = $clog2(SINGLE_DEPTH);
  localparam int DUAL_WIDTH = 288;
  localparam int DUAL_DEPTH = 72;
  localparam int DUAL_ID = 5;
  localparam int DUAL_ADDR_W = $clog2(DUAL_DEPTH);

`ifdef LHN_RAM_FLIP_HOOK
  import "DPI-C" function void lhn_ram_flip_arm(
    input int ram_id,
    input int addr,
    input int bit_index
  );
  import "DPI-C" function int lhn_ram_flip_pending(input int ram_id);
  import "DPI-C" function int lhn_ram_flip_calls(input int ram_id);
`endif

  // One-port RAM
  logic                     single_en;
  logic                     single_we;
  logic [SINGLE_ADDR_W-1:0] single_addr;
  logic [ SINGLE_WIDTH-1:0] single_wdata;
  logic [ SINGLE_WIDTH-1:0] single_rdata;

  lhn_ram_1p #(
      .WIDTH (SINGLE_WIDTH),
      .DEPTH (SINGLE_DEPTH),
      .RAM_ID(SINGLE_ID)
  ) single_port (
      .clk  (clk),
      .en   (single_en),
      .we   (single_we),
      .addr (single_addr),
      .wdata(single_wdata),
      .rdata(single_rdata)
  );

  // Read-write RAM
  logic                   dual_rd_en;
  logic [DUAL_ADDR_W-1:0] dual_rd_addr;
  logic [ DUAL_WIDTH-1:0] dual_rd_data;
  logic                   dual_wr_en;
  logic [DUAL_ADDR_W-1:0] dual_wr_addr;
  logic [ DUAL_WIDTH-1:0] dual_wr_data;

  lhn_ram_1r1w #(
      .WIDTH (DUAL_WIDTH),
      .DEPTH (DUAL_DEPTH),
      .RAM_ID(DUAL_ID)
  ) read_write (
      .clk    (clk),
      .rd_en  (dual_rd_en),
      .rd_addr(dual_rd_addr),
      .rd_data(dual_rd_data),
      .wr_en  (dual_wr_en),
      .wr_addr(dual_wr_addr),
      .wr_data(dual_wr_data)
  );

  logic [2:0] part_done;
`ifdef LHN_RAM_FLIP_HOOK
  int flips;
  int flips_of [2];
`endif

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("ERROR ram at %0t: %s", $time, message);
    end
  endtask

  function automatic logic [DUAL_WIDTH-1:0] random_word();
    logic [DUAL_WIDTH-1:0] value;
    for (int position = 0; position < DUAL_WIDTH; position++) begin
      value[position] = 1'($urandom_range(1));
    end
    return value;
  endfunction

`ifdef LHN_RAM_FLIP_HOOK
  // Arms a flip for the read about to happen on this clock, now and then,
  // and returns the bit the model must flip, or -1. Out-of-range answers
  // from the hook must leave the word alone.
  function automatic int maybe_flip(int ram_id, int addr, int width);
    int answer;
    if ($urandom_range(99) >= 10) return -1;
    case ($urandom_range(
        4
    ))
      0: answer = width;
      1: answer = width + $urandom_range(100);
      2: answer = -2 - $urandom_range(100);
      default: answer = $urandom_range(width - 1);
    endcase
    lhn_ram_flip_arm(ram_id, addr, answer);
    if (answer >= 0 && answer < width) begin
      flips++;
      flips_of[ram_id == SINGLE_ID ? 0 : 1]++;
      return answer;
    end
    return -1;
  endfunction

  task automatic check_hook_taken(int ram_id);
    if (lhn_ram_flip_pending(ram_id) != 0) fail($sformatf("RAM %0d did not ask the hook", ram_id));
  endtask
`endif

  // One-port stimulus
  initial begin
    logic [SINGLE_WIDTH-1:0] model[SINGLE_DEPTH];
    bit known[SINGLE_DEPTH];
    logic [SINGLE_WIDTH-1:0] expected;
    bit expected_known;
    int reads;
    part_done[0] = 1'b0;
    single_en = 1'b0;
    single_we = 1'b0;
    single_addr = '0;
    single_wdata = '0;
    expected = '0;
    expected_known = 1'b0;
    reads = 0;
    foreach (known[addr]) known[addr] = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
`ifdef LHN_RAM_FLIP_HOOK
      int flip_bit;
`endif
      @(negedge clk);

      // Read data holds from one read to the next
      if (expected_known && single_rdata !== expected) begin
        fail($sformatf("1p rdata %0h expected %0h", single_rdata, expected));
      end
`ifdef LHN_RAM_FLIP_HOOK
      check_hook_taken(SINGLE_ID);
`endif

      single_en = $urandom_range(99) < 80;
      single_we = $urandom_range(99) < ((cycle < 4 * SINGLE_DEPTH) ? 70 : 40);
      single_addr = SINGLE_ADDR_W'($urandom_range(SINGLE_DEPTH - 1));
      single_wdata = SINGLE_WIDTH'(random_word());

      if (single_en && !single_we) begin
        reads++;
`ifdef LHN_RAM_FLIP_HOOK
        flip_bit = maybe_flip(SINGLE_ID, int'(single_addr), SINGLE_WIDTH);
        if (flip_bit >= 0) model[single_addr][flip_bit] = !model[single_addr][flip_bit];
`endif
        expected = model[single_addr];
        expected_known = known[single_addr];
      end
      if (single_en && single_we) begin
        model[single_addr] = single_wdata;
        known[single_addr] = 1'b1;
      end
    end
    @(negedge clk);
    single_en = 1'b0;
    if (reads < CYCLES / 4) fail($sformatf("only %0d one-port reads", reads));
`ifdef LHN_RAM_FLIP_HOOK
    // the model asks once more after each flip it applies
    if (lhn_ram_flip_calls(SINGLE_ID) != reads + flips_of[0]) begin
      fail($sformatf("1p hook called %0d times for %0d reads and %0d flips", lhn_ram_flip_calls(
           SINGLE_ID), reads, flips_of[0]));
    end
`endif
    part_done[0] = 1'b1;
  end

  // Read-write stimulus, with reads of the address being written
  initial begin
    logic [DUAL_WIDTH-1:0] model[DUAL_DEPTH];
    bit known[DUAL_DEPTH];
    logic [DUAL_WIDTH-1:0] expected;
    bit expected_known;
    int reads;
    int collisions;
    part_done[1] = 1'b0;
    dual_rd_en = 1'b0;
    dual_rd_addr = '0;
    dual_wr_en = 1'b0;
    dual_wr_addr = '0;
    dual_wr_data = '0;
    expected = '0;
    expected_known = 1'b0;
    reads = 0;
    collisions = 0;
    foreach (known[addr]) known[addr] = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
`ifdef LHN_RAM_FLIP_HOOK
      int flip_bit;
`endif
      @(negedge clk);

      if (expected_known && dual_rd_data !== expected) begin
        fail($sformatf("1r1w rd_data %0h expected %0h", dual_rd_data, expected));
      end
`ifdef LHN_RAM_FLIP_HOOK
      check_hook_taken(DUAL_ID);
`endif

      dual_rd_en = $urandom_range(99) < 60;
      dual_rd_addr = DUAL_ADDR_W'($urandom_range(DUAL_DEPTH - 1));
      dual_wr_en = $urandom_range(99) < ((cycle < 4 * DUAL_DEPTH) ? 90 : 50);
      dual_wr_addr = ($urandom_range(99) < 20) ? dual_rd_addr :
          DUAL_ADDR_W'($urandom_range(DUAL_DEPTH - 1));
      dual_wr_data = random_word();

      if (dual_rd_en) begin
        reads++;
        if (dual_wr_en && dual_wr_addr == dual_rd_addr && known[dual_rd_addr]) collisions++;
`ifdef LHN_RAM_FLIP_HOOK
        flip_bit = maybe_flip(DUAL_ID, int'(dual_rd_addr), DUAL_WIDTH);
        if (flip_bit >= 0) model[dual_rd_addr][flip_bit] = !model[dual_rd_addr][flip_bit];
`endif
        expected = model[dual_rd_addr];
        expected_known = known[dual_rd_addr];
      end
      if (dual_wr_en) begin
        model[dual_wr_addr] = dual_wr_data;
        known[dual_wr_addr] = 1'b1;
      end
    end
    @(negedge clk);
    dual_rd_en = 1'b0;
    dual_wr_en = 1'b0;
    if (collisions == 0) fail("no read met a write of its address");
`ifdef LHN_RAM_FLIP_HOOK
    if (lhn_ram_flip_calls(DUAL_ID) != reads + flips_of[1]) begin
      fail($sformatf("1r1w hook called %0d times for %0d reads and %0d flips", lhn_ram_flip_calls(
           DUAL_ID), reads, flips_of[1]));
    end
`endif
    part_done[1] = 1'b1;
  end

  initial begin
    errors = 0;
    done   = 1'b0;
`ifdef LHN_RAM_FLIP_HOOK
    flips = 0;
    flips_of = '{0, 0};
`endif
    part_done[2] = 1'b1;
    #1;
    wait (&part_done);
`ifdef LHN_RAM_FLIP_HOOK
    if (flips < 100) fail($sformatf("only %0d flips", flips));
`endif
    done = 1'b1;
  end

endmodule
