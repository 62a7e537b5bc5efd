// Stimulus and expected messages of the netlist testbench, included in its module

// Agents
task automatic tick(int count = 1);
  repeat (count) @(sampled);
endtask

function automatic void request(logic [3:0] op, agent_t src, txn_t txn, addr_t addr);
  req_t req;
  req = '0;
  req.op = op;
  req.src = src;
  req.txn = txn;
  req.addr = addr;
  requests.push_back(make_req(req));
endfunction

function automatic void atomic(agent_t src, txn_t txn, addr_t addr, logic [3:0] amo_op,
                               logic size64, logic posted, logic [63:0] operand);
  req_t req;
  req = '0;
  req.op = OP_ATOMIC;
  req.src = src;
  req.txn = txn;
  req.addr = addr;
  req.amo_op = amo_op;
  req.amo_size64 = size64;
  req.amo_posted = posted;
  req.amo_operand = {64'd0, operand};
  requests.push_back(make_req(req));
endfunction

function automatic void answer(logic [1:0] op, agent_t src, owner_t owner);
  srsp_t srsp;
  srsp.op = op;
  srsp.src = src;
  srsp.owner = owner;
  srsp.attempt = 2'd0;
  answers.push_back(make_srsp(srsp));
endfunction

function automatic void send_line(logic [1:0] kind, agent_t src, owner_t owner, line_data_t data,
                                  line_mask_t mask);
  for (int beat = 0; beat < 2; beat++) begin
    din_t din;
    din.kind = kind;
    din.src = src;
    din.owner = owner;
    din.attempt = 2'd0;
    din.beat = 1'(beat);
    din.poison = 1'b0;
    din.mask = mask[BEAT_BYTES*beat+:BEAT_BYTES];
    din.data = data[BEAT_W*beat+:BEAT_W];
    beats.push_back(make_din(din));
  end
endfunction

// Checks of messages from the home, each waiting for its message
task automatic expect_response(string what, logic [2:0] op, agent_t dest, txn_t txn,
                               logic [63:0] result, output owner_t home_id);
  int found;
  home_id = '0;
  for (int waited = 0; waited < WAIT_LIMIT; waited++) begin
    found = -1;
    foreach (responses_seen[index]) begin
      if (found < 0 && responses_seen[index].dest == dest && responses_seen[index].txn == txn) begin
        found = index;
      end
    end
    if (found >= 0) begin
      rsp_t rsp;
      rsp = responses_seen[found];
      responses_seen.delete(found);
      home_id = rsp.home_id;
      if (rsp.op !== op || rsp.status !== STATUS_OK || rsp.result !== result) begin
        fail($sformatf(
             "%s: response op %0d status %0d result 0x%h, expected op %0d status 0 result 0x%h",
             what,
             rsp.op,
             rsp.status,
             rsp.result,
             op,
             result
             ));
      end
      if (op == RSP_COMP && rsp.grant !== GRANT_NONE) begin
        fail($sformatf("%s: Comp grants %0d, expected none", what, rsp.grant));
      end
      if (!is_tracker(rsp.home_id)) begin
        fail($sformatf("%s: home ID %0d is not a tracker", what, rsp.home_id));
      end
      $display("[cycle %0d] %s: response op %0d home %0d", cycle, what, rsp.op, rsp.home_id);
      return;
    end
    tick();
  end
  fail($sformatf("%s: no response to agent %0d txn 0x%h", what, dest, txn));
endtask

task automatic expect_snoop(string what, logic [1:0] op, agent_t dest, line_t line,
                            agent_t fwd_agent, txn_t fwd_txn, output owner_t owner);
  int found;
  owner = '0;
  for (int waited = 0; waited < WAIT_LIMIT; waited++) begin
    found = -1;
    foreach (snoops_seen[index]) begin
      if (found < 0 && snoops_seen[index].dest == dest && snoops_seen[index].line == line) begin
        found = index;
      end
    end
    if (found >= 0) begin
      snp_t snp;
      snp = snoops_seen[found];
      snoops_seen.delete(found);
      owner = snp.owner;
      if (snp.op !== op || snp.attempt !== 2'd0) begin
        fail(
            $sformatf(
            "%s: snoop op %0d attempt %0d, expected op %0d attempt 0", what, snp.op, snp.attempt, op
            ));
      end
      if (!is_tracker(snp.owner)) begin
        fail($sformatf("%s: snoop owner %0d is not a tracker", what, snp.owner));
      end
      if ((op == SNP_FORWARD_SHARED || op == SNP_FORWARD_UNIQUE) &&
            (snp.fwd_agent !== fwd_agent || snp.fwd_txn !== fwd_txn)) begin
        fail($sformatf(
             "%s: forward for agent %0d txn 0x%h, expected agent %0d txn 0x%h",
             what,
             snp.fwd_agent,
             snp.fwd_txn,
             fwd_agent,
             fwd_txn
             ));
      end
      $display("[cycle %0d] %s: snoop op %0d owner %0d", cycle, what, snp.op, snp.owner);
      return;
    end
    tick();
  end
  fail($sformatf("%s: no snoop to agent %0d for line 0x%h", what, dest, line));
endtask

// Data that needs a CompAck may carry a line block's home ID.
task automatic expect_line(string what, agent_t dest, txn_t txn, logic [1:0] grant,
                           line_data_t data, bit compack, output owner_t home_id);
  int found;
  home_id = '0;
  for (int waited = 0; waited < WAIT_LIMIT; waited++) begin
    found = -1;
    foreach (lines_seen[index]) begin
      if (found < 0 && lines_seen[index].dest == dest && lines_seen[index].txn == txn) begin
        found = index;
      end
    end
    if (found >= 0) begin
      line_seen_t line;
      line = lines_seen[found];
      lines_seen.delete(found);
      home_id = line.home_id;
      if (line.grant !== grant || line.poison !== 2'b00) begin
        fail($sformatf(
             "%s: data grant %0d poison %b, expected grant %0d poison 00",
             what,
             line.grant,
             line.poison,
             grant
             ));
      end
      if (line.data !== data) begin
        fail($sformatf("%s: data\n  seen     %h\n  expected %h", what, line.data, data));
      end
      if (compack ? !is_tracker_or_block(line.home_id) : !is_tracker(line.home_id)) begin
        fail($sformatf("%s: data carries home ID %0d", what, line.home_id));
      end
      $display("[cycle %0d] %s: data grant %0d home %0d", cycle, what, line.grant, line.home_id);
      return;
    end
    tick();
  end
  fail($sformatf("%s: no data to agent %0d txn 0x%h", what, dest, txn));
endtask

// Nothing else may arrive.
task automatic expect_quiet(string what, int count);
  tick(count);
  foreach (responses_seen[index]) begin
    fail($sformatf(
         "%s: unexpected response op %0d to agent %0d txn 0x%h",
         what,
         responses_seen[index].op,
         responses_seen[index].dest,
         responses_seen[index].txn
         ));
  end
  foreach (snoops_seen[index]) begin
    fail($sformatf(
         "%s: unexpected snoop op %0d to agent %0d line 0x%h",
         what,
         snoops_seen[index].op,
         snoops_seen[index].dest,
         snoops_seen[index].line
         ));
  end
  foreach (lines_seen[index]) begin
    fail($sformatf(
         "%s: unexpected data to agent %0d txn 0x%h",
         what,
         lines_seen[index].dest,
         lines_seen[index].txn
         ));
  end
  responses_seen.delete();
  snoops_seen.delete();
  lines_seen.delete();
endtask

task automatic expect_memory(line_t line, int reads, int writes);
  int seen_reads;
  int seen_writes;
  seen_reads  = u_memory.read_count.exists(line) ? u_memory.read_count[line] : 0;
  seen_writes = u_memory.write_count.exists(line) ? u_memory.write_count[line] : 0;
  if (seen_reads != reads || seen_writes != writes) begin
    fail($sformatf(
         "line 0x%h: %0d memory reads and %0d writes, expected %0d and %0d",
         line,
         seen_reads,
         seen_writes,
         reads,
         writes
         ));
  end
endtask

// Registers
function automatic void apb_read(logic [11:0] addr, logic [31:0] expected, logic slverr = 1'b0);
  apb_op_t op;
  op.write  = 1'b0;
  op.addr   = addr;
  op.wdata  = '0;
  op.rdata  = expected;
  op.slverr = slverr;
  apb_ops.push_back(op);
endfunction

function automatic void apb_write(logic [11:0] addr, logic [31:0] data);
  apb_op_t op;
  op.write  = 1'b1;
  op.addr   = addr;
  op.wdata  = data;
  op.rdata  = '0;
  op.slverr = 1'b0;
  apb_ops.push_back(op);
endfunction

task automatic apb_wait();
  for (int waited = 0; waited < WAIT_LIMIT && apb_ops.size() > 0; waited++) tick();
  if (apb_ops.size() > 0) fail("register transfers did not finish");
endtask

// every register at its reset value, and one unmapped offset
function automatic void read_reset_values();
  apb_read(REG_ID, ID_VALUE);
  apb_read(REG_GEOMETRY, GEOMETRY_VALUE);
  apb_read(12'h008, 32'h0, 1'b1);
  apb_read(12'h010, 32'h0);
  apb_read(REG_SNOOP_TIMEOUT, 32'h400);
  apb_read(12'h018, 32'h1000);
  apb_read(12'h01C, 32'hFFFF);
  apb_read(REG_IRQ_STATUS, 32'h0);
  apb_read(12'h024, 32'h7C2A);
  for (int offset = 'h060; offset <= 'h07C; offset += 4) apb_read(12'(offset), 32'h0);
  for (int offset = 'h080; offset <= 'h08C; offset += 4) apb_read(12'(offset), 32'h0);
  for (int offset = 'h0A0; offset <= 'h0BC; offset += 4) apb_read(12'(offset), 32'h0);
  apb_read(12'h0C0, 32'h0);
  apb_read(12'h0C4, 32'h0);
  for (int index = 0; index < COUNTERS; index++) begin
    apb_read(REG_COUNTER_BASE + 12'(4 * index), 32'h0);
  end
endfunction

// Reset from X, with the register reads starting in the first cycle out of reset
task automatic reset_home(bit read_registers);
  tick(8);
  reset_released = 1'b1;
  first_cycle = cycle + 3;
  tick(2);
  if (read_registers) read_reset_values();
  tick();
  for (int waited = 0; waited <= INIT_LIMIT + 1 && !init_done; waited++) tick();
  if (!init_done) fail("the initialization did not end");
endtask

task automatic finish();
  string part;
  if (!$value$plusargs("part=%s", part)) part = "unnamed";
  errors += u_memory.errors;
  if (errors == 0) begin
    $display("netlist-sim %s: PASS (%0d cycles)", part, cycle);
    $finish;
  end else begin
    $display("netlist-sim %s: FAIL (%0d errors, %0d cycles)", part, errors, cycle);
    $fatal(1, "netlist-sim %s failed", part);
  end
endtask

// Directed traffic
localparam agent_t AGENT_A = 6'd3;
localparam agent_t AGENT_B = 6'd7;
localparam agent_t AGENT_C = 6'd12;
localparam agent_t AGENT_D = 6'd20;
localparam agent_t AGENT_N = 6'd33;

// one line per directory set, with different tags
localparam addr_t ADDR_1 = 48'h0000_5A10_0400;
localparam addr_t ADDR_2 = 48'h0001_2340_0800;
localparam addr_t ADDR_3 = 48'h0000_0077_0C40;
localparam addr_t ADDR_4 = 48'h7FFF_0000_1000;
localparam addr_t ADDR_5 = 48'h0000_0ABC_1440;

task automatic run_traffic();
  owner_t home_id;
  owner_t owner;
  line_t line_1, line_2, line_3, line_4, line_5;
  line_data_t line_data_1, line_data_2, line_data_3, line_data_4, line_data_5;
  line_data_t update;
  line_mask_t mask;
  logic [63:0] word;

  line_1 = addr_line(ADDR_1);
  line_2 = addr_line(ADDR_2);
  line_3 = addr_line(ADDR_3);
  line_4 = addr_line(ADDR_4);
  line_5 = addr_line(ADDR_5);
  line_data_1 = line_pattern(line_1);
  line_data_2 = line_pattern(line_2);
  line_data_3 = line_pattern(line_3);
  line_data_4 = line_pattern(line_4);
  line_data_5 = line_pattern(line_5);

  // ReadShared on I: memory data, E
  request(OP_READ_SHARED, AGENT_A, 8'h01, ADDR_1);
  expect_line("ReadShared on I", AGENT_A, 8'h01, GRANT_EXCLUSIVE, line_data_1, 1'b1, home_id);
  answer(SRSP_COMP_ACK, AGENT_A, home_id);
  expect_quiet("ReadShared on I", 20);

  // ReadShared on O: forward-shared to the dirty owner, its copy written home
  update = '0;
  update[128+:64] = 64'h1111_2222_3333_4444;
  update[384+:64] = 64'h5555_6666_7777_8888;
  mask = word_mask(2) | word_mask(6);
  line_data_1 = merge_bytes(line_data_1, update, mask);
  request(OP_READ_SHARED, AGENT_B, 8'h02, ADDR_1);
  expect_snoop("ReadShared on O", SNP_FORWARD_SHARED, AGENT_A, line_1, AGENT_B, 8'h02, owner);
  send_line(DIN_SNOOP_FORWARD, AGENT_A, owner, line_data_1, mask);
  answer(SRSP_COMP_ACK, AGENT_B, owner);
  expect_quiet("ReadShared on O", 40);

  // ReadShared on S: memory data with the forwarded bytes, S
  request(OP_READ_SHARED, AGENT_C, 8'h03, ADDR_1);
  expect_line("ReadShared on S", AGENT_C, 8'h03, GRANT_SHARED, line_data_1, 1'b1, home_id);
  answer(SRSP_COMP_ACK, AGENT_C, home_id);
  expect_quiet("ReadShared on S", 20);

  // WriteNoSnp on I: DBID, data, Comp
  update = '0;
  update[0+:64] = 64'h0123_4567_89AB_CDEF;
  for (int index = 0; index < 8; index++) update[256+32*index+:32] = 32'hC0DE_0000 + index;
  mask = {32'hFFFF_FFFF, 32'h0000_00FF};
  line_data_2 = merge_bytes(line_data_2, update, mask);
  request(OP_WRITE_NOSNP, AGENT_N, 8'h04, ADDR_2);
  expect_response("WriteNoSnp DBID", RSP_DBID, AGENT_N, 8'h04, 64'd0, home_id);
  send_line(DIN_WRITE, AGENT_N, home_id, update, mask);
  begin
    owner_t comp_home_id;
    expect_response("WriteNoSnp Comp", RSP_COMP, AGENT_N, 8'h04, 64'd0, comp_home_id);
    if (comp_home_id != home_id) begin
      fail($sformatf("WriteNoSnp: Comp from home ID %0d, DBID from %0d", comp_home_id, home_id));
    end
  end
  expect_quiet("WriteNoSnp on I", 20);

  // ReadUnique on I, then a WriteBackFull of the whole line and a read behind it
  request(OP_READ_UNIQUE, AGENT_A, 8'h05, ADDR_3);
  expect_line("ReadUnique on I", AGENT_A, 8'h05, GRANT_EXCLUSIVE, line_data_3, 1'b1, home_id);
  answer(SRSP_COMP_ACK, AGENT_A, home_id);
  expect_quiet("ReadUnique on I", 20);
  for (int index = 0; index < 16; index++) line_data_3[32*index+:32] = 32'hB00C_0000 + index;
  request(OP_WRITEBACK_FULL, AGENT_A, 8'h06, ADDR_3);
  expect_response("WriteBackFull", RSP_COMP_DBID, AGENT_A, 8'h06, 64'd0, home_id);
  send_line(DIN_WRITE, AGENT_A, home_id, line_data_3, '1);
  request(OP_READ_SHARED, AGENT_D, 8'h07, ADDR_3);
  expect_line("ReadShared after WriteBackFull", AGENT_D, 8'h07, GRANT_EXCLUSIVE, line_data_3, 1'b1,
              home_id);
  answer(SRSP_COMP_ACK, AGENT_D, home_id);
  expect_quiet("WriteBackFull", 20);

  // ReadNoSnp on O: recall, dirty bytes merged over memory and written home
  request(OP_READ_UNIQUE, AGENT_B, 8'h08, ADDR_4);
  expect_line("ReadUnique on I", AGENT_B, 8'h08, GRANT_EXCLUSIVE, line_data_4, 1'b1, home_id);
  answer(SRSP_COMP_ACK, AGENT_B, home_id);
  expect_quiet("ReadUnique on I", 20);
  update = '0;
  update[0+:32] = 32'hCAFE_F00D;
  update[480+:32] = 32'h0BAD_BEEF;
  mask = {4'hF, 56'h0, 4'hF};
  line_data_4 = merge_bytes(line_data_4, update, mask);
  request(OP_READ_NOSNP, AGENT_N, 8'h09, ADDR_4);
  expect_snoop("ReadNoSnp on O", SNP_RECALL, AGENT_B, line_4, '0, '0, owner);
  send_line(DIN_SNOOP, AGENT_B, owner, line_data_4, mask);
  expect_line("ReadNoSnp on O", AGENT_N, 8'h09, GRANT_NONE, line_data_4, 1'b0, home_id);
  expect_quiet("ReadNoSnp on O", 20);

  // Atomic on O: recall, execute on the merged line, install it in the line cache
  request(OP_READ_UNIQUE, AGENT_A, 8'h0A, ADDR_5);
  expect_line("ReadUnique on I", AGENT_A, 8'h0A, GRANT_EXCLUSIVE, line_data_5, 1'b1, home_id);
  answer(SRSP_COMP_ACK, AGENT_A, home_id);
  expect_quiet("ReadUnique on I", 20);
  update = '0;
  update[64+:64] = 64'h0000_0000_0000_1000;
  update[320+:64] = 64'h8765_4321_0FED_CBA9;
  mask = word_mask(1) | word_mask(5);
  line_data_5 = merge_bytes(line_data_5, update, mask);
  atomic(AGENT_B, 8'h0B, ADDR_5 + 48'd8, AMO_ADD, 1'b1, 1'b0, 64'h25);
  expect_snoop("Atomic on O", SNP_RECALL, AGENT_A, line_5, '0, '0, owner);
  send_line(DIN_SNOOP, AGENT_A, owner, line_data_5, mask);
  expect_response("Atomic on O", RSP_ATOMIC_RESULT, AGENT_B, 8'h0B, 64'h1000, home_id);
  line_data_5[64+:64] = 64'h1025;
  expect_quiet("Atomic on O", 30);

  // Atomics on the cached line: add, a 32-bit swap and a posted or
  atomic(AGENT_C, 8'h0C, ADDR_5 + 48'd8, AMO_ADD, 1'b1, 1'b0, 64'h3);
  atomic(AGENT_C, 8'h0D, ADDR_5 + 48'd44, AMO_SWAP, 1'b0, 1'b0, 64'hDEAD_BEEF);
  atomic(AGENT_D, 8'h0E, ADDR_5 + 48'd16, AMO_OR, 1'b1, 1'b1, 64'hF0);
  expect_response("Atomic in the line cache, add", RSP_ATOMIC_RESULT, AGENT_C, 8'h0C, 64'h1025,
                  home_id);
  expect_response("Atomic in the line cache, swap", RSP_ATOMIC_RESULT, AGENT_C, 8'h0D,
                  64'h8765_4321, home_id);
  word = line_data_5[128+:64];
  expect_response("Atomic in the line cache, posted or", RSP_COMP, AGENT_D, 8'h0E, 64'd0, home_id);
  line_data_5[64+:64]  = 64'h1028;
  line_data_5[352+:32] = 32'hDEAD_BEEF;
  line_data_5[128+:64] = word | 64'hF0;
  expect_quiet("Atomics in the line cache", 30);

  // ReadNoSnp flushes the cached line and reads it back
  request(OP_READ_NOSNP, AGENT_N, 8'h0F, ADDR_5);
  expect_line("ReadNoSnp of a cached line", AGENT_N, 8'h0F, GRANT_NONE, line_data_5, 1'b0, home_id);
  expect_quiet("ReadNoSnp of a cached line", 20);

  // memory holds the written and recalled bytes
  request(OP_READ_NOSNP, AGENT_N, 8'h10, ADDR_2);
  expect_line("ReadNoSnp after WriteNoSnp", AGENT_N, 8'h10, GRANT_NONE, line_data_2, 1'b0, home_id);
  request(OP_READ_NOSNP, AGENT_N, 8'h11, ADDR_4);
  expect_line("ReadNoSnp after the recall", AGENT_N, 8'h11, GRANT_NONE, line_data_4, 1'b0, home_id);
  expect_quiet("ReadNoSnp of written lines", 20);

  // registers after the traffic
  apb_read(REG_ID, ID_VALUE);
  apb_read(REG_GEOMETRY, GEOMETRY_VALUE);
  apb_write(REG_SNOOP_TIMEOUT, 32'h123);
  apb_read(REG_SNOOP_TIMEOUT, 32'h123);
  apb_read(12'h00C, 32'h0, 1'b1);
  apb_read(REG_IRQ_STATUS, 32'h0);
  for (int index = 0; index < COUNTERS; index++) begin
    apb_read(REG_COUNTER_BASE + 12'(4 * index), 32'h0);
  end
  apb_wait();
  expect_quiet("registers", 10);

  // memory traffic of each line, as the request table gives it
  expect_memory(line_1, 2, 1);
  expect_memory(line_2, 1, 1);
  expect_memory(line_3, 2, 1);
  expect_memory(line_4, 3, 1);
  expect_memory(line_5, 3, 1);
  if (u_memory.reads.size() > 0 || u_memory.writes.size() > 0 ||
        u_memory.responses.size() > 0) begin
    fail("memory transfers still open at the end");
  end
  if (rsp_credits != CREDITS || snp_credits != CREDITS || dout_credits != CREDITS) begin
    fail($sformatf(
         "credits %0d %0d %0d at the end, expected %0d each",
         rsp_credits,
         snp_credits,
         dout_credits,
         CREDITS
         ));
  end
endtask
