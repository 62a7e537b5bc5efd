// Unit testbench for lhn_amo_alu, driven by generated vector files

module tb_amo_alu;
  import lhn_pkg::*;

  logic        clk;
  logic        rst_n;
  logic        alc_alu_valid;
  alu_op_t     alc_alu_op;
  logic        alu_alc_result_valid;
  alu_result_t alu_alc_result;

  // The vectors hold no sync request, so the sync unit's side is tied off
  lhn_amo_alu dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .alc_alu_valid        (alc_alu_valid),
      .alc_alu_op           (alc_alu_op),
      .alu_alc_result_valid (alu_alc_result_valid),
      .alu_alc_result       (alu_alc_result),
      .alu_sync_old_word    (),
      .alu_sync_old_poison  (),
      .sync_alc_result_valid(1'b0),
      .sync_alc_result      ('0)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Vector rows, in cycle order
  typedef struct {
    bit          is_reset;
    int          cycle;
    int          reset_length;
    alu_op_t     op;
    int          result_cycle;
    alu_result_t result;
  } row_t;

  row_t        rows           [$];
  alu_result_t expected       [int];
  int          errors;
  int          checked;
  int          expected_count;

  function automatic void fail(int cycle, string message);
    errors++;
    if (errors <= 10) $display("[cycle %0d] ERROR %s", cycle, message);
  endfunction

  function automatic void read_vectors(string path);
    int    file;
    string line;
    row_t  row;
    int    opcode;
    int    size64;
    int    upper;
    int    tag;
    int    owner;
    int    poison;
    int    write;
    int    status;
    word_t operand;
    word_t compare;
    word_t old;
    word_t word;
    word_t result;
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
                "op %d %h %d %d %h %h %h %h %h %d %d %h %h %d %d",
                row.cycle,
                opcode,
                size64,
                upper,
                tag,
                owner,
                operand,
                compare,
                old,
                poison,
                row.result_cycle,
                word,
                result,
                write,
                status
            ) != 15) begin
          $fatal(1, "bad row: %s", line);
        end
        row.op.owner = owner_t'(owner);
        row.op.tag = alu_tag_t'(tag);
        row.op.op = amo_op_e'(opcode);
        row.op.size64 = size64[0];
        row.op.upper = upper[0];
        row.op.operand = operand;
        row.op.compare = compare;
        row.op.old = old;
        row.op.old_poison = poison[0];
        row.result.owner = owner_t'(owner);
        row.result.tag = alu_tag_t'(tag);
        row.result.word = word;
        row.result.result = result;
        row.result.write = write[0];
        row.result.status = status_e'(status);
        if (row.result_cycle >= 0) expected_count++;
      end
      rows.push_back(row);
    end
    $fclose(file);
  endfunction

  function automatic void check(int cycle);
    alu_result_t want;
    if (!expected.exists(cycle)) begin
      if (alu_alc_result_valid !== 1'b0) fail(cycle, "result without an operation");
      return;
    end
    want = expected[cycle];
    expected.delete(cycle);
    checked++;
    if (alu_alc_result_valid !== 1'b1) begin
      fail(cycle, $sformatf("no result for tag %0h", want.tag));
    end else if (alu_alc_result !== want) begin
      fail(cycle, $sformatf(
           "tag %0h owner %0h: word %h result %h write %b status %0d, expected %h %h %b %0d",
           alu_alc_result.tag,
           alu_alc_result.owner,
           alu_alc_result.word,
           alu_alc_result.result,
           alu_alc_result.write,
           alu_alc_result.status,
           want.word,
           want.result,
           want.write,
           want.status
           ));
      if (alu_alc_result.tag !== want.tag || alu_alc_result.owner !== want.owner) begin
        fail(cycle, $sformatf(
             "owner or tag %0h %0h, expected %0h %0h",
             alu_alc_result.owner,
             alu_alc_result.tag,
             want.owner,
             want.tag
             ));
      end
    end
  endfunction

  string test_name;
  string vectors;
  int    cycle;
  int    next_row;
  int    reset_end;
  int    last_cycle;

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

    rst_n         = 1'b0;
    alc_alu_valid = 1'b0;
    alc_alu_op    = '0;
    repeat (3) @(negedge clk);

    // Cycle c runs from one rising edge to the next. At its falling edge we apply and
    // release reset, check the result register and drive the operation of the cycle.
    reset_end = 0;
    next_row  = 0;
    for (cycle = 0; cycle <= last_cycle + 4; cycle++) begin
      if (cycle > 0) @(negedge clk);
      if (!rst_n && cycle >= reset_end) rst_n = 1'b1;
      if (next_row < rows.size() && rows[next_row].is_reset && rows[next_row].cycle == cycle) begin
        rst_n     = 1'b0;
        reset_end = cycle + rows[next_row].reset_length;
        next_row++;
      end
      #1;
      check(cycle);

      alc_alu_valid = 1'b0;
      alc_alu_op = alu_op_t'({
        $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
      });
      if (next_row < rows.size() && !rows[next_row].is_reset && rows[next_row].cycle == cycle) begin
        if (!rst_n) $fatal(1, "vector issues in reset at cycle %0d", cycle);
        alc_alu_valid = 1'b1;
        alc_alu_op    = rows[next_row].op;
        if (rows[next_row].result_cycle >= 0) begin
          if (expected.exists(rows[next_row].result_cycle)) begin
            $fatal(1, "two results expected in cycle %0d", rows[next_row].result_cycle);
          end
          expected[rows[next_row].result_cycle] = rows[next_row].result;
        end
        next_row++;
      end
    end
    alc_alu_valid = 1'b0;

    if (next_row != rows.size()) fail(cycle, "vector rows left over");
    if (expected.size() != 0) fail(cycle, $sformatf("%0d results never checked", expected.size()));
    if (checked != expected_count) begin
      fail(cycle, $sformatf("%0d results checked, %0d expected", checked, expected_count));
    end
    $display("%s: %0d results checked over %0d cycles", test_name, checked, cycle);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
