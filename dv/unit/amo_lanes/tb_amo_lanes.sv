// Unit testbench for lhn_amo_lanes, driven by generated vector files

module tb_amo_lanes;
  import lhn_pkg::*;

  // Cycles from issue to the result register
  localparam int ONE_STAGE_LATENCY = 2;
  localparam int FADD_LATENCY = 4;

  logic          clk;
  logic          rst_n;
  logic          alc_lanes_valid;
  lanes_op_t     alc_lanes_op;
  logic          lanes_alc_result_valid;
  lanes_result_t lanes_alc_result;
  logic          lanes_alc_short_block;

  lhn_amo_lanes dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .alc_lanes_valid       (alc_lanes_valid),
      .alc_lanes_op          (alc_lanes_op),
      .lanes_alc_result_valid(lanes_alc_result_valid),
      .lanes_alc_result      (lanes_alc_result),
      .lanes_alc_short_block (lanes_alc_short_block)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Vector rows, in cycle order
  typedef struct {
    bit            is_reset;
    int            cycle;
    int            reset_length;
    lanes_op_t     op;
    int            result_cycle;
    lanes_result_t result;
  } row_t;

  row_t          rows           [$];
  lanes_result_t expected       [int];
  bit            fadd_due       [int];
  int            errors;
  int            checked;
  int            expected_count;
  int            blocked_cycles;

  function automatic void fail(int cycle, string message);
    errors++;
    if (errors <= 10) $display("[cycle %0d] ERROR %s", cycle, message);
  endfunction

  function automatic void read_vectors(string path);
    int    file;
    string line;
    row_t  row;
    int    trk;
    int    slot;
    int    opcode;
    int    size64;
    int    beat;
    int    half;
    int    last;
    int    select;
    int    word_valid;
    word_t old        [LANES];
    word_t operand    [LANES];
    word_t word       [LANES];
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      row = '{default: 0};
      if (line.substr(0, 4) == "reset") begin
        if ($sscanf(line, "reset %d %d", row.cycle, row.reset_length) != 2) begin
          $fatal(1, "bad row: %s", line);
        end
        row.is_reset = 1'b1;
      end else begin
        if ($sscanf(
                line,
                "op %d %h %h %h %d %d %d %d %h %h %h %h %h %h %h %h %h %d %h %h %h %h %h",
                row.cycle,
                trk,
                slot,
                opcode,
                size64,
                beat,
                half,
                last,
                select,
                old[0],
                old[1],
                old[2],
                old[3],
                operand[0],
                operand[1],
                operand[2],
                operand[3],
                row.result_cycle,
                word_valid,
                word[0],
                word[1],
                word[2],
                word[3]
            ) != 23) begin
          $fatal(1, "bad row: %s", line);
        end
        row.op.trk = trk_t'(trk);
        row.op.slot = alc_slot_t'(slot);
        row.op.op = amo_op_e'(opcode);
        row.op.size64 = size64[0];
        row.op.beat = beat[0];
        row.op.half = half[0];
        row.op.last = last[0];
        row.op.select = LANE_ELEMS'(select);
        row.result.trk = trk_t'(trk);
        row.result.slot = alc_slot_t'(slot);
        row.result.beat = beat[0];
        row.result.half = half[0];
        row.result.last = last[0];
        row.result.word_valid = LANES'(word_valid);
        for (int lane = 0; lane < LANES; lane++) begin
          row.op.old[lane] = old[lane];
          row.op.operand[lane] = operand[lane];
          row.result.word[lane] = word[lane];
        end
        if (row.result_cycle >= 0) expected_count++;
      end
      rows.push_back(row);
    end
    $fclose(file);
  endfunction

  function automatic void check(int cycle);
    lanes_result_t want;
    if (!expected.exists(cycle)) begin
      if (lanes_alc_result_valid !== 1'b0) fail(cycle, "result without an op");
      return;
    end
    want = expected[cycle];
    expected.delete(cycle);
    checked++;
    if (lanes_alc_result_valid !== 1'b1) begin
      fail(cycle, $sformatf("no result for slot %0h beat %0d", want.slot, want.beat));
    end else if (lanes_alc_result !== want) begin
      fail(cycle, $sformatf(
           "slot %0h beat %0d half %0d trk %0h last %0d valid %h words %h %h %h %h",
           lanes_alc_result.slot,
           lanes_alc_result.beat,
           lanes_alc_result.half,
           lanes_alc_result.trk,
           lanes_alc_result.last,
           lanes_alc_result.word_valid,
           lanes_alc_result.word[0],
           lanes_alc_result.word[1],
           lanes_alc_result.word[2],
           lanes_alc_result.word[3]
           ));
      fail(cycle, $sformatf(
           "expected %0h beat %0d half %0d trk %0h last %0d valid %h words %h %h %h %h",
           want.slot,
           want.beat,
           want.half,
           want.trk,
           want.last,
           want.word_valid,
           want.word[0],
           want.word[1],
           want.word[2],
           want.word[3]
           ));
    end
  endfunction

  // The flag must be set exactly when an FP add result is due in the cycle that a
  // one-stage op issued now would reach. An FP add cut off by reset is due no more.
  function automatic void check_short_block(int cycle);
    bit must_block;
    must_block = fadd_due.exists(cycle + ONE_STAGE_LATENCY);
    if (must_block) blocked_cycles++;
    if (lanes_alc_short_block !== must_block) begin
      fail(cycle, $sformatf("short block %b, expected %b", lanes_alc_short_block, must_block));
    end
  endfunction

  string test_name;
  string vectors;
  int    cycle;
  int    next_row;
  int    reset_end;
  int    last_cycle;
  int    latency;

  // Random op fields in idle cycles
  logic [($bits(lanes_op_t) + 31) / 32 * 32 - 1:0] noise;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors given");
    read_vectors(vectors);
    if (rows.size() == 0 || expected_count == 0) $fatal(1, "no vectors in %s", vectors);

    last_cycle = 0;
    foreach (rows[index]) begin
      if (!rows[index].is_reset && rows[index].result_cycle > last_cycle) begin
        last_cycle = rows[index].result_cycle;
      end
    end

    rst_n           = 1'b0;
    alc_lanes_valid = 1'b0;
    alc_lanes_op    = '0;
    repeat (3) @(negedge clk);

    // Cycle c runs from one rising edge to the next. At its falling edge we apply and
    // release reset, check the outputs and drive the op of the cycle.
    reset_end = 0;
    next_row  = 0;
    for (cycle = 0; cycle <= last_cycle + 4; cycle++) begin
      if (cycle > 0) @(negedge clk);
      if (!rst_n && cycle >= reset_end) rst_n = 1'b1;
      if (next_row < rows.size() && rows[next_row].is_reset && rows[next_row].cycle == cycle) begin
        rst_n     = 1'b0;
        reset_end = cycle + rows[next_row].reset_length;
        fadd_due.delete();
        next_row++;
      end
      #1;
      check(cycle);
      check_short_block(cycle);

      alc_lanes_valid = 1'b0;
      noise = '0;
      for (int bits = 0; bits < $bits(lanes_op_t); bits += 32) begin
        noise = {noise[$bits(noise)-33:0], $urandom()};
      end
      alc_lanes_op = lanes_op_t'(noise[$bits(lanes_op_t)-1:0]);
      if (next_row < rows.size() && !rows[next_row].is_reset && rows[next_row].cycle == cycle) begin
        if (!rst_n) $fatal(1, "vector issues in reset at cycle %0d", cycle);
        if (lanes_alc_short_block && rows[next_row].op.op != AMO_FADD) begin
          fail(cycle, "vector issues a one-stage op in a blocked cycle");
        end
        alc_lanes_valid = 1'b1;
        alc_lanes_op    = rows[next_row].op;
        latency = rows[next_row].op.op == AMO_FADD ? FADD_LATENCY : ONE_STAGE_LATENCY;
        if (rows[next_row].op.op == AMO_FADD) fadd_due[cycle+latency] = 1'b1;
        if (rows[next_row].result_cycle >= 0) begin
          if (rows[next_row].result_cycle != cycle + latency) begin
            $fatal(1, "vector result in cycle %0d for an op issued in cycle %0d",
                   rows[next_row].result_cycle, cycle);
          end
          if (expected.exists(rows[next_row].result_cycle)) begin
            $fatal(1, "two results expected in cycle %0d", rows[next_row].result_cycle);
          end
          expected[rows[next_row].result_cycle] = rows[next_row].result;
        end
        next_row++;
      end
    end
    alc_lanes_valid = 1'b0;

    if (next_row != rows.size()) fail(cycle, "vector rows left over");
    if (expected.size() != 0) fail(cycle, $sformatf("%0d results never checked", expected.size()));
    if (checked != expected_count) begin
      fail(cycle, $sformatf("%0d results checked, %0d expected", checked, expected_count));
    end
    $display("%s: %0d results checked, %0d blocked cycles, over %0d cycles", test_name, checked,
             blocked_cycles, cycle);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
