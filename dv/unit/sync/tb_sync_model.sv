// Second testbench of lhn_sync, checked against the waiter table model of sync_ref_pkg

module tb_sync_model;
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_sync_pkg::*;
  import sync_ref_pkg::*;

  localparam int OCCUPANCY_BITS = $clog2(REF_WAITERS + 1);
  localparam int AGENT_TXNS = 1 << TXN_W;

  logic                              clk;
  logic                              rst_n;
  logic                              alc_sync_lookup_valid;
  trk_t                              alc_sync_lookup_trk;
  word_addr_t                        alc_sync_lookup_addr;
  logic                              sync_alc_lookup_ready;
  logic                              alc_sync_exec_valid;
  sync_exec_t                        alc_sync_exec;
  word_t                             alu_sync_old_word;
  logic                              alu_sync_old_poison;
  logic                              sync_alc_result_valid;
  sync_result_t                      sync_alc_result;
  logic                              sync_egr_rsp_valid;
  logic                              egr_sync_rsp_ready;
  rsp_t                              sync_egr_rsp;
  agent_vec_t                        ras_sync_quarantine;
  logic                              ras_sync_cancel_valid;
  logic                              ras_sync_cancel_all;
  word_addr_t                        ras_sync_cancel_addr;
  logic                              sync_ras_cancel_ready;
  logic                              ras_sync_high_water_clear;
  sync_evt_t                         sync_ras_evt;
  logic                              sync_ras_err_valid;
  sync_err_t                         sync_ras_err;
  logic         [OCCUPANCY_BITS-1:0] sync_ras_occupancy;
  logic         [OCCUPANCY_BITS-1:0] sync_ras_high_water;

  lhn_sync dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .alc_sync_lookup_valid    (alc_sync_lookup_valid),
      .alc_sync_lookup_trk      (alc_sync_lookup_trk),
      .alc_sync_lookup_addr     (alc_sync_lookup_addr),
      .sync_alc_lookup_ready    (sync_alc_lookup_ready),
      .alc_sync_exec_valid      (alc_sync_exec_valid),
      .alc_sync_exec            (alc_sync_exec),
      .alu_sync_old_word        (alu_sync_old_word),
      .alu_sync_old_poison      (alu_sync_old_poison),
      .sync_alc_result_valid    (sync_alc_result_valid),
      .sync_alc_result          (sync_alc_result),
      .sync_egr_rsp_valid       (sync_egr_rsp_valid),
      .egr_sync_rsp_ready       (egr_sync_rsp_ready),
      .sync_egr_rsp             (sync_egr_rsp),
      .ras_sync_quarantine      (ras_sync_quarantine),
      .ras_sync_cancel_valid    (ras_sync_cancel_valid),
      .ras_sync_cancel_all      (ras_sync_cancel_all),
      .ras_sync_cancel_addr     (ras_sync_cancel_addr),
      .sync_ras_cancel_ready    (sync_ras_cancel_ready),
      .ras_sync_high_water_clear(ras_sync_high_water_clear),
      .sync_ras_evt             (sync_ras_evt),
      .sync_ras_err_valid       (sync_ras_err_valid),
      .sync_ras_err             (sync_ras_err),
      .sync_ras_occupancy       (sync_ras_occupancy),
      .sync_ras_high_water      (sync_ras_high_water)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  typedef enum int {
    READY_HIGH,
    READY_LOW,
    READY_RANDOM
  } ready_mode_e;

  // a request between its allocation and its answer's tracker release
  typedef struct {
    bit             busy;
    bit             looked_up;
    longint         lookup_cycle;
    sync_op_e       op;
    agent_t         agent;
    txn_t           txn;
    barrier_count_t participants;
    word_addr_t     addr;
  } request_t;

  string       test_name;
  int          errors;
  longint      cycle;
  sync_ref     hyps                 [          $];
  counts_t     seen;

  // memory words seen by the execute stage
  word_t       memory               [word_addr_t];
  bit          memory_poison        [word_addr_t];

  request_t    requests             [   TRACKERS];
  bit          txn_busy             [     AGENTS] [AGENT_TXNS];
  int          next_txn             [     AGENTS];
  longint      outstanding;

  // monitor history
  bit          exec_last;
  trk_t        exec_last_trk;
  agent_t      exec_last_agent;
  txn_t        exec_last_txn;
  bit          rsp_last_valid;
  bit          rsp_last_taken;
  rsp_t        rsp_last;
  agent_vec_t  quarantine_last;
  longint      quarantine_rose      [     AGENTS];
  bit          cancel_taken;
  longint      cancel_cycle;
  longint      exec_cycle_last;
  bit          result_write_pending;
  word_addr_t  result_write_addr;

  ready_mode_e ready_mode;
  int          ready_percent;
  bit          cancel_pending;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("[cycle %0d] ERROR %s", cycle, message);
  endfunction

  // Keep the models that agree with the unit. When none does, report the first one's
  // message and keep them all.
  function automatic void judge(string messages[$]);
    sync_ref kept[$];
    foreach (messages[i]) if (messages[i] == "") kept.push_back(hyps[i]);
    if (kept.size() == 0) begin
      fail(messages[0]);
    end else if (kept.size() < hyps.size()) begin
      hyps = kept;
    end
  endfunction

  function automatic string check_result(expect_t expected, trk_t trk, sync_result_t seen);
    string where;
    where = $sformatf("result of tracker %0d (old word %h)", trk, expected.old_word);
    if (seen.trk != trk) return $sformatf("%s: result carries tracker %0d", where, seen.trk);
    if (seen.answer != expected.answer)
      return $sformatf("%s: answer %0d, expected %0d", where, seen.answer, expected.answer);
    if (expected.answer && (seen.status != expected.status || seen.result != expected.result))
      return $sformatf(
          "%s: status %0d result %h, expected status %0d result %h",
          where,
          seen.status,
          seen.result,
          expected.status,
          expected.result
      );
    case (expected.write_rule)
      WRITE_NONE:
      if (seen.write) return $sformatf("%s: writes %h, expected no write", where, seen.word);
      WRITE_KEEP:
      if (seen.write && seen.word != expected.old_word)
        return $sformatf("%s: writes %h, expected the word unchanged", where, seen.word);
      default:
      if (!seen.write || seen.word != expected.word)
        return $sformatf(
            "%s: write %0d word %h, expected word %h", where, seen.write, seen.word, expected.word
        );
    endcase
    return "";
  endfunction

  function automatic void release_txn(agent_t agent, txn_t txn);
    if (!txn_busy[agent][txn]) fail($sformatf("second answer to agent %0d txn %0d", agent, txn));
    txn_busy[agent][txn] = 1'b0;
    outstanding--;
  endfunction

  // answers as they left, per agent, for the directed tests' own checks
  typedef struct {
    status_e status;
    word_t   result;
  } answer_t;

  answer_t answers[AGENTS][$];

  function automatic void log_answer(agent_t agent, status_e status, word_t result);
    answers[agent].push_back('{status: status, result: result});
  endfunction

  function automatic void expect_answer(int agent, status_e status, word_t result);
    answer_t answer;
    if (answers[agent].size() == 0) begin
      fail($sformatf("agent %0d has no answer, expected status %0d result %h", agent, status, result
           ));
      return;
    end
    answer = answers[agent].pop_front();
    if (answer.status != status || answer.result != result)
      fail($sformatf(
           "agent %0d answered status %0d result %h, expected status %0d result %h",
           agent,
           answer.status,
           answer.result,
           status,
           result
           ));
  endfunction

  function automatic void expect_no_answer(int agent);
    if (answers[agent].size() != 0)
      fail($sformatf(
           "agent %0d answered status %0d result %h, expected no answer",
           agent,
           answers[agent][0].status,
           answers[agent][0].result
           ));
  endfunction

  function automatic void expect_word(word_addr_t addr, word_t word);
    if (read_word(addr) != word)
      fail($sformatf("word %h is %h, expected %h", addr, read_word(addr), word));
  endfunction

  function automatic void count_events(sync_evt_t evt);
    seen.park += evt.park;
    seen.wake += evt.wake;
    seen.not_queued += evt.not_queued;
    seen.release_error += evt.release_error;
    seen.cancel += evt.cancel;
    seen.quarantine += evt.quarantine;
    seen.poison += evt.poison;
  endfunction

  // The monitor checks every output at the rising edge and then steps the models with
  // the inputs of that cycle. The stimulus drives at the falling edge.
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    string      messages[$];
    agent_vec_t recent;
    sync_ref    unseen  [$];
    if (trace && rst_n)
      $display(
          "[cycle %0d] exec %0d trk %0d op %0d src %0d | result %0d ans %0d st %0d | wake %0d/%0d dest %0d txn %0d st %0d res %h | cancel %0d/%0d",
          cycle,
          alc_sync_exec_valid,
          alc_sync_exec.trk,
          alc_sync_exec.op,
          alc_sync_exec.src,
          sync_alc_result_valid,
          sync_alc_result.answer,
          sync_alc_result.status,
          sync_egr_rsp_valid,
          egr_sync_rsp_ready,
          sync_egr_rsp.dest,
          sync_egr_rsp.txn,
          sync_egr_rsp.status,
          sync_egr_rsp.result,
          ras_sync_cancel_valid,
          sync_ras_cancel_ready
      );
    if (!rst_n) begin
      foreach (hyps[i]) hyps[i].reset();
      if (sync_egr_rsp_valid === 1'b1) fail("wake answer offered in reset");
      exec_last = 1'b0;
      rsp_last_valid = 1'b0;
      rsp_last_taken = 1'b0;
      quarantine_last = ras_sync_quarantine;
    end else begin
      // outcome of the request that executed in the previous cycle
      if (exec_last) begin
        if (sync_alc_result_valid !== 1'b1) begin
          fail($sformatf("no result for tracker %0d", exec_last_trk));
        end else begin
          messages.delete();
          foreach (hyps[i])
          messages.push_back(check_result(hyps[i].last_outcome, exec_last_trk, sync_alc_result));
          judge(messages);
          if (sync_alc_result.answer) begin
            release_txn(exec_last_agent, exec_last_txn);
            log_answer(exec_last_agent, sync_alc_result.status, sync_alc_result.result);
          end
        end
      end else if (sync_alc_result_valid !== 1'b0) begin
        fail("result without an execution");
      end

      // wake queue
      if (sync_egr_rsp_valid === 1'b1) begin
        if (rsp_last_valid && !rsp_last_taken) begin
          if (sync_egr_rsp !== rsp_last) fail("wake answer changed before egress took it");
        end else begin
          messages.delete();
          foreach (hyps[i]) messages.push_back(hyps[i].check_offer(sync_egr_rsp, cycle));
          judge(messages);
        end
      end else begin
        if (sync_egr_rsp_valid !== 1'b0) fail("wake valid unknown");
        if (rsp_last_valid && !rsp_last_taken) fail("wake answer withdrawn before egress took it");
        messages.delete();
        foreach (hyps[i])
        messages.push_back(hyps[i].owed_answer(cycle, rsp_last_taken ? 0 : longint'(QUIET_LIMIT)));
        judge(messages);
      end

      // error log and counters
      if (sync_ras_err_valid === 1'b1) begin
        messages.delete();
        foreach (hyps[i]) messages.push_back(hyps[i].check_error(sync_ras_err));
        judge(messages);
      end else if (sync_ras_err_valid !== 1'b0) begin
        fail("error log valid unknown");
      end
      if ($isunknown(sync_ras_evt)) fail("event strobes unknown");
      else count_events(sync_ras_evt);

      // lookup
      if (alc_sync_lookup_valid && sync_alc_lookup_ready === 1'b1) begin
        requests[alc_sync_lookup_trk].looked_up = 1'b1;
        requests[alc_sync_lookup_trk].lookup_cycle = cycle;
      end

      // execution
      exec_last = alc_sync_exec_valid;
      if (alc_sync_exec_valid) begin
        request_t request;
        exec_last_trk = alc_sync_exec.trk;
        exec_last_agent = alc_sync_exec.src;
        exec_last_txn = alc_sync_exec.txn;
        request = requests[alc_sync_exec.trk];
        if (!request.looked_up || request.lookup_cycle >= cycle)
          $fatal(1, "testbench executes tracker %0d without a lookup", alc_sync_exec.trk);
        // A quarantine that rose in this cycle or the two before may go unseen. Such a
        // request is handled as if it executed just before, so the quarantine is applied
        // again after it in a second set of models.
        recent = '0;
        for (int agent = 0; agent < AGENTS; agent++) begin
          if (ras_sync_quarantine[agent] &&
              (!quarantine_last[agent] || quarantine_rose[agent] >= cycle - 2))
            recent[agent] = 1'b1;
        end
        unseen.delete();
        if (recent != '0)
          foreach (hyps[i]) unseen.push_back(hyps[i].copy({hyps[i].name, ", quarantine unseen"}));
        foreach (hyps[i]) begin
          hyps[i].last_outcome = hyps[i].exec(
            alc_sync_exec.trk,
            alc_sync_exec.op,
            alc_sync_exec.src,
            alc_sync_exec.txn,
            alc_sync_exec.participants,
            request.addr,
            alu_sync_old_word,
            alu_sync_old_poison,
            ras_sync_quarantine,
            cycle
          );
        end
        foreach (unseen[i]) begin
          unseen[i].last_outcome = unseen[i].exec(
            alc_sync_exec.trk,
            alc_sync_exec.op,
            alc_sync_exec.src,
            alc_sync_exec.txn,
            alc_sync_exec.participants,
            request.addr,
            alu_sync_old_word,
            alu_sync_old_poison,
            ras_sync_quarantine & ~recent,
            cycle
          );
          for (int agent = 0; agent < AGENTS; agent++) begin
            if (recent[agent] && quarantine_last[agent]) unseen[i].quarantine(agent_t'(agent), cycle);
          end
          hyps.push_back(unseen[i]);
        end
        exec_cycle_last = cycle;
      end

      // quarantine, cancel and egress
      for (int agent = 0; agent < AGENTS; agent++) begin
        if (ras_sync_quarantine[agent] && !quarantine_last[agent]) begin
          foreach (hyps[i]) hyps[i].quarantine(agent_t'(agent), cycle);
          quarantine_rose[agent] = cycle;
        end
      end
      quarantine_last = ras_sync_quarantine;
      if (ras_sync_cancel_valid && sync_ras_cancel_ready === 1'b1) begin
        foreach (hyps[i]) hyps[i].cancel(ras_sync_cancel_all, ras_sync_cancel_addr, cycle);
        cancel_taken = 1'b1;
        cancel_cycle = cycle;
      end
      rsp_last_valid = sync_egr_rsp_valid;
      rsp_last_taken = sync_egr_rsp_valid && egr_sync_rsp_ready;
      rsp_last = sync_egr_rsp;
      if (rsp_last_taken) begin
        foreach (hyps[i]) hyps[i].take(sync_egr_rsp.dest, sync_egr_rsp.txn);
        release_txn(sync_egr_rsp.dest, sync_egr_rsp.txn);
        log_answer(sync_egr_rsp.dest, sync_egr_rsp.status, sync_egr_rsp.result);
      end
      foreach (hyps[i]) begin
        if (ras_sync_high_water_clear) hyps[i].clear_high_water();
        else hyps[i].note_high_water();
      end
    end
    cycle++;
  end

  // Stimulus

  // End the cycle, then start the next one with every strobe low
  task automatic step();
    @(negedge clk);
    if (result_write_pending && sync_alc_result_valid === 1'b1 && sync_alc_result.write)
      memory[result_write_addr] = sync_alc_result.word;
    result_write_pending = 1'b0;
    if (cancel_taken) cancel_pending = 1'b0;
    if (alc_sync_exec_valid) requests[alc_sync_exec.trk].busy = 1'b0;
    alc_sync_lookup_valid = 1'b0;
    alc_sync_exec_valid = 1'b0;
    ras_sync_high_water_clear = 1'b0;
    ras_sync_cancel_valid = cancel_pending;
    case (ready_mode)
      READY_HIGH: egr_sync_rsp_ready = 1'b1;
      READY_LOW: egr_sync_rsp_ready = 1'b0;
      default: egr_sync_rsp_ready = ($urandom_range(99) < ready_percent);
    endcase
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  function automatic word_t read_word(word_addr_t addr);
    return memory.exists(addr) ? memory[addr] : '0;
  endfunction

  function automatic void store(word_addr_t addr, word_t word);
    memory[addr] = word;
    memory_poison[addr] = 1'b0;
  endfunction

  function automatic void poison(word_addr_t addr);
    if (!memory.exists(addr)) memory[addr] = '0;
    memory_poison[addr] = 1'b1;
  endfunction

  function automatic int free_trk();
    for (int trk = 0; trk < TRACKERS; trk++) if (!requests[trk].busy) return trk;
    return -1;
  endfunction

  // Allocate a tracker and a transaction ID for a request, or -1 when none is free
  function automatic int new_request(sync_op_e op, int agent, word_addr_t addr,
                                     longint participants = 0);
    int trk;
    int txn;
    trk = free_trk();
    if (trk < 0) return -1;
    txn = -1;
    for (int tries = 0; tries < AGENT_TXNS; tries++) begin
      int candidate;
      candidate = (next_txn[agent] + tries) % AGENT_TXNS;
      if (!txn_busy[agent][candidate]) begin
        txn = candidate;
        break;
      end
    end
    if (txn < 0) return -1;
    next_txn[agent] = (txn + 1) % AGENT_TXNS;
    txn_busy[agent][txn] = 1'b1;
    outstanding++;
    requests[trk] = '{
        busy: 1'b1,
        looked_up: 1'b0,
        lookup_cycle: 0,
        op: op,
        agent: agent_t'(agent),
        txn: txn_t'(txn),
        participants: barrier_count_t'(participants),
        addr: addr
    };
    return trk;
  endfunction

  function automatic void drive_lookup(int trk);
    alc_sync_lookup_valid = 1'b1;
    alc_sync_lookup_trk   = trk_t'(trk);
    alc_sync_lookup_addr  = requests[trk].addr;
  endfunction

  function automatic void drive_exec(int trk);
    request_t request;
    request = requests[trk];
    alc_sync_exec_valid = 1'b1;
    alc_sync_exec = '{
        trk: trk_t'(trk),
        op: request.op,
        src: request.agent,
        txn: request.txn,
        participants: request.participants
    };
    alu_sync_old_word = read_word(request.addr);
    alu_sync_old_poison = memory_poison.exists(request.addr) && memory_poison[request.addr];
    result_write_pending = 1'b1;
    result_write_addr = request.addr;
  endfunction

  // Look a request up, ending cycles until the unit takes it
  task automatic lookup(int trk);
    int cycles = 0;
    while (!requests[trk].looked_up) begin
      drive_lookup(trk);
      step();
      cycles++;
      if (cycles > 1000) $fatal(1, "lookup of tracker %0d never taken", trk);
    end
  endtask

  // One request: lookup in this cycle, execution in the next
  task automatic issue(sync_op_e op, int agent, word_addr_t addr, longint participants = 0);
    int trk;
    trk = new_request(op, agent, addr, participants);
    if (trk < 0) $fatal(1, "no free tracker or transaction ID");
    lookup(trk);
    drive_exec(trk);
    step();
  endtask

  task automatic acquire_lock(int agent, word_addr_t addr);
    issue(SYNC_LOCK_ACQUIRE, agent, addr);
  endtask

  task automatic release_lock(int agent, word_addr_t addr);
    issue(SYNC_LOCK_RELEASE, agent, addr);
  endtask

  task automatic arrive(int agent, word_addr_t addr, longint participants);
    issue(SYNC_BARRIER_ARRIVE, agent, addr, participants);
  endtask

  function automatic void set_quarantine(int agent, bit value);
    ras_sync_quarantine[agent] = value;
  endfunction

  task automatic cancel(bit all, word_addr_t addr);
    int cycles = 0;
    cancel_taken = 1'b0;
    cancel_pending = 1'b1;
    ras_sync_cancel_valid = 1'b1;
    ras_sync_cancel_all = all;
    ras_sync_cancel_addr = addr;
    while (cancel_pending) begin
      step();
      cycles++;
      if (cycles > 1000) begin
        fail("cancel never taken");
        cancel_pending = 1'b0;
      end
    end
  endtask

  // Let every ready answer leave, then wait until nothing moves
  task automatic settle();
    int quiet = 0;
    int cycles = 0;
    ready_mode_e mode;
    mode = ready_mode;
    ready_mode = READY_HIGH;
    egr_sync_rsp_ready = 1'b1;
    while (quiet < 2 * QUIET_LIMIT) begin
      step();
      cycles++;
      if (sync_egr_rsp_valid || hyps[0].ready_count() != 0) quiet = 0;
      else quiet++;
      if (cycles > 20000) begin
        fail("answers still pending after 20000 cycles");
        break;
      end
    end
    ready_mode = mode;
  endtask

  // Counters, error log and occupancy against the model, after a settle
  task automatic checkpoint(string label);
    string messages[$];
    settle();
    foreach (hyps[i]) begin
      string   message;
      counts_t counts;
      counts  = hyps[i].counts;
      message = "";
      if (seen != counts)
        message = $sformatf(
            "%s: counters park %0d wake %0d not queued %0d release error %0d cancel %0d quarantine %0d poison %0d, expected %0d %0d %0d %0d %0d %0d %0d",
            label,
            seen.park,
            seen.wake,
            seen.not_queued,
            seen.release_error,
            seen.cancel,
            seen.quarantine,
            seen.poison,
            counts.park,
            counts.wake,
            counts.not_queued,
            counts.release_error,
            counts.cancel,
            counts.quarantine,
            counts.poison
        );
      else if (hyps[i].errors.size() != 0)
        message = $sformatf(
            "%s: %0d error log events missing, first cause %0d agent %0d",
            label,
            hyps[i].errors.size(),
            hyps[i].errors[0].cause,
            hyps[i].errors[0].agent
        );
      else if (int'(sync_ras_occupancy) != hyps[i].taken() ||
               int'(sync_ras_high_water) != hyps[i].high_water)
        message = $sformatf(
            "%s: occupancy %0d high water %0d, expected %0d and %0d",
            label,
            sync_ras_occupancy,
            sync_ras_high_water,
            hyps[i].taken(),
            hyps[i].high_water
        );
      messages.push_back(message);
    end
    judge(messages);
    ras_sync_high_water_clear = 1'b1;
    step();
    step();
  endtask

  task automatic reset_unit(int cycles);
    rst_n = 1'b0;
    run(cycles);
    rst_n = 1'b1;
    foreach (requests[trk]) requests[trk].busy = 1'b0;
    foreach (txn_busy[agent, txn]) txn_busy[agent][txn] = 1'b0;
    outstanding = 0;
    cancel_pending = 1'b0;
    ras_sync_cancel_valid = 1'b0;
  endtask

  // Directed tests

  localparam word_addr_t LOCK_A = 45'h0000_0004_2000;
  localparam word_addr_t LOCK_B = 45'h0000_0004_2001;
  localparam word_addr_t LOCK_C = 45'h1f00_0000_2000;
  localparam word_addr_t BARRIER_A = 45'h0000_0004_2002;
  localparam word_addr_t BARRIER_B = 45'h1000_0000_0007;

  localparam word_t DONE = word_t'(1) << 63;

  function automatic word_t holding(int agent);
    return word_t'(agent + 1);
  endfunction

  // bits 63:0 of a barrier word
  function automatic word_t barrier_word(bit generation, longint count);
    return {31'd0, generation, 32'(count)};
  endfunction

  task automatic quarantine(int agent, bit value);
    run(4);
    set_quarantine(agent, value);
    run(4);
  endtask

  task automatic test_lock();
    // a free lock, waiters in park order, the holder's own acquire
    acquire_lock(1, LOCK_A);
    acquire_lock(2, LOCK_A);
    acquire_lock(3, LOCK_A);
    acquire_lock(4, LOCK_A);
    acquire_lock(1, LOCK_A);
    release_lock(5, LOCK_A);
    release_lock(1, LOCK_A);
    settle();
    expect_word(LOCK_A, holding(2));
    expect_answer(1, STATUS_OK, DONE);
    expect_answer(5, STATUS_ERROR, 0);
    expect_answer(1, STATUS_OK, DONE | holding(1));
    expect_answer(2, STATUS_OK, DONE | holding(1));
    expect_no_answer(3);
    release_lock(2, LOCK_A);
    release_lock(3, LOCK_A);
    release_lock(4, LOCK_A);
    settle();
    expect_word(LOCK_A, holding(1));
    expect_answer(3, STATUS_OK, DONE | holding(1));
    expect_answer(4, STATUS_OK, DONE | holding(1));
    expect_answer(1, STATUS_OK, DONE | holding(1));
    release_lock(1, LOCK_A);
    release_lock(1, LOCK_A);
    settle();
    expect_word(LOCK_A, 0);

    // plain stores that free a lock with waiters
    acquire_lock(6, LOCK_B);
    acquire_lock(7, LOCK_B);
    acquire_lock(8, LOCK_B);
    store(LOCK_B, 0);
    acquire_lock(9, LOCK_B);
    settle();
    expect_word(LOCK_B, holding(7));
    expect_answer(7, STATUS_OK, DONE | holding(6));
    expect_no_answer(9);
    store(LOCK_B, 0);
    release_lock(10, LOCK_B);
    settle();
    expect_word(LOCK_B, holding(8));
    expect_answer(10, STATUS_ERROR, 0);
    release_lock(8, LOCK_B);
    release_lock(9, LOCK_B);
    settle();
    expect_word(LOCK_B, 0);
    expect_answer(9, STATUS_OK, DONE);

    // the highest agent, and handovers across two words with egress held off
    acquire_lock(AGENTS - 1, LOCK_C);
    acquire_lock(11, LOCK_C);
    acquire_lock(12, LOCK_A);
    acquire_lock(13, LOCK_A);
    acquire_lock(14, LOCK_C);
    acquire_lock(15, LOCK_A);
    ready_mode = READY_LOW;
    release_lock(AGENTS - 1, LOCK_C);
    release_lock(12, LOCK_A);
    release_lock(11, LOCK_C);
    run(5);
    ready_mode = READY_HIGH;
    settle();
    expect_answer(11, STATUS_OK, DONE | holding(11));
    expect_answer(11, STATUS_OK, DONE | holding(AGENTS - 1));
    expect_answer(13, STATUS_OK, DONE | holding(12));
    expect_answer(14, STATUS_OK, DONE | holding(AGENTS - 1));
    release_lock(13, LOCK_A);
    release_lock(14, LOCK_C);
    release_lock(15, LOCK_A);
    checkpoint("lock");
  endtask

  task automatic test_barrier();
    // the example of the specification, N = 3
    arrive(1, BARRIER_A, 3);
    arrive(2, BARRIER_A, 3);
    arrive(3, BARRIER_A, 3);
    settle();
    expect_answer(3, STATUS_OK, DONE | barrier_word(0, 2));
    expect_answer(1, STATUS_OK, DONE | barrier_word(0, 0));
    expect_answer(2, STATUS_OK, DONE | barrier_word(0, 1));
    expect_word(BARRIER_A, barrier_word(1, 0));
    arrive(4, BARRIER_A, 3);
    settle();
    expect_no_answer(4);
    expect_word(BARRIER_A, barrier_word(1, 1));
    arrive(5, BARRIER_A, 3);
    arrive(6, BARRIER_A, 3);
    settle();
    expect_answer(6, STATUS_OK, DONE | barrier_word(1, 2));
    expect_answer(4, STATUS_OK, DONE | barrier_word(1, 0));
    expect_answer(5, STATUS_OK, DONE | barrier_word(1, 1));
    expect_word(BARRIER_A, barrier_word(0, 0));

    // an arrival after a completion parks while the woken answers still wait
    ready_mode = READY_LOW;
    arrive(7, BARRIER_B, 2);
    arrive(8, BARRIER_B, 2);
    arrive(9, BARRIER_B, 2);
    run(3);
    ready_mode = READY_HIGH;
    settle();
    expect_answer(7, STATUS_OK, DONE | barrier_word(0, 0));
    expect_answer(8, STATUS_OK, DONE | barrier_word(0, 1));
    expect_no_answer(9);
    arrive(10, BARRIER_B, 2);
    settle();
    expect_answer(9, STATUS_OK, DONE | barrier_word(1, 0));

    // N zero, count at N, count above N, N of one
    arrive(11, BARRIER_A, 0);
    store(BARRIER_A, barrier_word(1, 3));
    arrive(12, BARRIER_A, 3);
    arrive(13, BARRIER_A, 2);
    store(BARRIER_A, barrier_word(1, 0));
    arrive(14, BARRIER_A, 1);
    settle();
    expect_answer(11, STATUS_ERROR, 0);
    expect_answer(12, STATUS_ERROR, 0);
    expect_answer(13, STATUS_ERROR, 0);
    expect_answer(14, STATUS_OK, DONE | barrier_word(1, 0));
    expect_word(BARRIER_A, barrier_word(0, 0));

    // two barriers interleaved, the largest count
    arrive(15, BARRIER_A, 3);
    arrive(16, BARRIER_B, 3);
    arrive(17, BARRIER_A, 3);
    arrive(18, BARRIER_B, 3);
    arrive(19, BARRIER_B, 3);
    arrive(20, BARRIER_A, 3);
    store(BARRIER_B, barrier_word(0, 64'hffff_fffe));
    arrive(21, BARRIER_B, 64'hffff_ffff);
    checkpoint("barrier");
    expect_word(BARRIER_B, barrier_word(1, 0));
  endtask

  // Fill the table on a barrier whose count never completes
  task automatic fill_table(int entries, word_addr_t addr);
    for (int index = 0; index < entries; index++) arrive(20 + index % 16, addr, REF_WAITERS + 100);
  endtask

  task automatic test_full();
    int x_trk;
    int y_trk;

    // a full table, then one free entry after a take
    acquire_lock(1, LOCK_A);
    acquire_lock(2, LOCK_A);
    fill_table(REF_WAITERS - 1, BARRIER_A);
    arrive(3, BARRIER_A, REF_WAITERS + 100);
    acquire_lock(4, LOCK_A);
    settle();
    expect_answer(3, STATUS_OK, barrier_word(0, REF_WAITERS - 1));
    expect_answer(4, STATUS_OK, holding(1));
    expect_word(BARRIER_A, barrier_word(0, REF_WAITERS));

    // a handover by an acquire on a word freed by a store, then not queued
    acquire_lock(8, LOCK_C);
    store(LOCK_A, 0);
    acquire_lock(9, LOCK_A);
    settle();
    expect_answer(2, STATUS_OK, DONE | holding(1));
    expect_answer(9, STATUS_OK, 0);
    expect_word(LOCK_A, holding(2));
    release_lock(8, LOCK_C);
    release_lock(2, LOCK_A);
    acquire_lock(1, LOCK_A);
    acquire_lock(2, LOCK_A);
    expect_answer(2, STATUS_OK, DONE | holding(2));

    // a take frees its entry for the next cycle's request, not the same cycle's
    ready_mode = READY_LOW;
    release_lock(1, LOCK_A);
    run(3);
    x_trk = new_request(SYNC_LOCK_ACQUIRE, 5, LOCK_A);
    y_trk = new_request(SYNC_LOCK_ACQUIRE, 6, LOCK_A);
    lookup(x_trk);
    lookup(y_trk);
    if (sync_egr_rsp_valid !== 1'b1) fail("handover answer not offered");
    drive_exec(x_trk);
    egr_sync_rsp_ready = 1'b1;
    step();
    drive_exec(y_trk);
    step();
    run(2);
    ready_mode = READY_HIGH;
    settle();
    expect_answer(2, STATUS_OK, DONE | holding(1));
    expect_answer(5, STATUS_OK, holding(2));
    expect_no_answer(6);

    // back-to-back parks on two words with one free entry
    cancel(1'b1, '0);
    run(4);
    settle();
    acquire_lock(7, LOCK_B);
    acquire_lock(8, LOCK_C);
    fill_table(REF_WAITERS - 1, BARRIER_B);
    x_trk = new_request(SYNC_LOCK_ACQUIRE, 9, LOCK_B);
    y_trk = new_request(SYNC_LOCK_ACQUIRE, 10, LOCK_C);
    drive_lookup(x_trk);
    step();
    drive_lookup(y_trk);
    drive_exec(x_trk);
    step();
    drive_exec(y_trk);
    step();
    settle();
    expect_no_answer(9);
    expect_answer(10, STATUS_OK, holding(8));
    release_lock(7, LOCK_B);
    settle();
    expect_answer(9, STATUS_OK, DONE | holding(7));

    // the same on one word, both looked up before either executes
    x_trk = new_request(SYNC_LOCK_ACQUIRE, 11, LOCK_B);
    y_trk = new_request(SYNC_LOCK_ACQUIRE, 12, LOCK_B);
    drive_lookup(x_trk);
    step();
    drive_lookup(y_trk);
    step();
    drive_exec(x_trk);
    step();
    drive_exec(y_trk);
    step();
    settle();
    expect_no_answer(11);
    expect_answer(12, STATUS_OK, holding(9));
    release_lock(9, LOCK_B);
    settle();
    expect_answer(11, STATUS_OK, DONE | holding(9));

    // two free entries, two words, one request per cycle
    release_lock(11, LOCK_B);
    release_lock(8, LOCK_C);
    run(4);
    cancel(1'b0, BARRIER_B);
    run(4);
    settle();
    acquire_lock(13, LOCK_B);
    acquire_lock(14, LOCK_C);
    settle();
    x_trk = new_request(SYNC_LOCK_ACQUIRE, 15, LOCK_B);
    y_trk = new_request(SYNC_LOCK_ACQUIRE, 16, LOCK_C);
    drive_lookup(x_trk);
    step();
    drive_lookup(y_trk);
    drive_exec(x_trk);
    step();
    drive_exec(y_trk);
    step();
    release_lock(13, LOCK_B);
    release_lock(14, LOCK_C);
    settle();
    expect_answer(15, STATUS_OK, DONE | holding(13));
    expect_answer(16, STATUS_OK, DONE | holding(14));
    release_lock(15, LOCK_B);
    release_lock(16, LOCK_C);
    cancel(1'b1, '0);
    run(4);
    checkpoint("full");
  endtask

  task automatic test_cancel();
    // one word, then every word, then nothing to cancel
    acquire_lock(1, LOCK_A);
    acquire_lock(2, LOCK_A);
    acquire_lock(3, LOCK_A);
    acquire_lock(4, LOCK_B);
    acquire_lock(5, LOCK_B);
    arrive(6, BARRIER_A, 3);
    run(4);
    cancel(1'b0, LOCK_A);
    run(4);
    settle();
    expect_answer(2, STATUS_ERROR, 0);
    expect_answer(3, STATUS_ERROR, 0);
    expect_no_answer(5);
    expect_no_answer(6);
    release_lock(1, LOCK_A);
    run(4);
    cancel(1'b1, '0);
    run(4);
    settle();
    expect_word(LOCK_A, 0);
    expect_answer(5, STATUS_ERROR, 0);
    expect_answer(6, STATUS_ERROR, 0);
    cancel(1'b1, '0);
    run(4);
    cancel(1'b0, LOCK_C);
    run(4);

    // a handed-over waiter keeps its answer, and a later park stays parked
    ready_mode = READY_LOW;
    release_lock(4, LOCK_B);
    acquire_lock(7, LOCK_B);
    acquire_lock(8, LOCK_B);
    acquire_lock(9, LOCK_B);
    release_lock(7, LOCK_B);
    run(4);
    cancel(1'b0, LOCK_B);
    run(4);
    acquire_lock(10, LOCK_B);
    run(4);
    ready_mode = READY_HIGH;
    settle();
    expect_answer(8, STATUS_OK, DONE | holding(7));
    expect_answer(9, STATUS_ERROR, 0);
    expect_no_answer(10);
    release_lock(8, LOCK_B);
    settle();
    expect_answer(10, STATUS_OK, DONE | holding(8));
    release_lock(10, LOCK_B);

    // a woken barrier waiter keeps its answer
    ready_mode = READY_LOW;
    arrive(11, BARRIER_B, 2);
    arrive(12, BARRIER_B, 2);
    run(4);
    cancel(1'b1, '0);
    run(4);
    ready_mode = READY_HIGH;
    settle();
    expect_answer(11, STATUS_OK, DONE | barrier_word(0, 0));
    checkpoint("cancel");

    // a cancel taking effect in each cycle from three before to three after a handover
    for (int offset = -3; offset <= 3; offset++) begin
      word_addr_t addr;
      int         trk;
      longint     exec_cycle;
      longint     distance;
      sync_ref    forked     [$];
      addr = LOCK_C + word_addr_t'(offset + 8);
      acquire_lock(20, addr);
      acquire_lock(21, addr);
      acquire_lock(22, addr);
      settle();
      trk = new_request(SYNC_LOCK_RELEASE, 20, addr);
      foreach (hyps[i]) begin
        sync_ref cancel_first;
        sync_ref cancel_last;
        cancel_first = hyps[i].copy("cancel before the handover");
        cancel_first.cancel_order = CANCEL_BEFORE_EXEC;
        cancel_first.cancel_trk = trk_t'(trk);
        cancel_first.cancel_all = 1'b0;
        cancel_first.cancel_addr = addr;
        cancel_first.cancel_done = 1'b0;
        cancel_first.cancel_seen = 1'b0;
        cancel_first.exec_seen = 1'b0;
        cancel_last = cancel_first.copy("cancel after the handover");
        cancel_last.cancel_order = CANCEL_AFTER_EXEC;
        forked.push_back(cancel_first);
        forked.push_back(cancel_last);
      end
      hyps = forked;
      cancel_taken = 1'b0;
      for (int step_index = -4; step_index <= 4; step_index++) begin
        if (step_index == -1) drive_lookup(trk);
        if (step_index == 0) begin
          drive_exec(trk);
          exec_cycle = cycle;
        end
        if (step_index == offset) begin
          cancel_pending = 1'b1;
          ras_sync_cancel_valid = 1'b1;
          ras_sync_cancel_all = 1'b0;
          ras_sync_cancel_addr = addr;
        end
        step();
      end
      while (cancel_pending) step();
      run(4);
      settle();
      distance = cancel_cycle - exec_cycle;
      foreach (hyps[i]) begin
        if ((distance < -2 && hyps[i].cancel_order == CANCEL_AFTER_EXEC) ||
            (distance > 2 && hyps[i].cancel_order == CANCEL_BEFORE_EXEC))
          fail($sformatf("cancel %0d cycles from the handover taken as %s", distance, hyps[i].name
               ));
        hyps[i].cancel_order = CANCEL_AS_SEEN;
      end
      $display("cancel %0d cycles from the handover: %s", distance, hyps[0].name);
      foreach (hyps[i]) hyps[i].name = "as seen";
      while (hyps.size() > 1) void'(hyps.pop_back());
      if (read_word(addr) != 0) release_lock(21, addr);
      settle();
    end
    checkpoint("cancel around a handover");
  endtask

  task automatic test_quarantine();
    // a waiter, skipped by the handovers
    acquire_lock(1, LOCK_A);
    acquire_lock(2, LOCK_A);
    acquire_lock(3, LOCK_A);
    acquire_lock(4, LOCK_A);
    quarantine(3, 1'b1);
    settle();
    expect_answer(3, STATUS_ERROR, 0);
    release_lock(1, LOCK_A);
    release_lock(2, LOCK_A);
    settle();
    expect_answer(2, STATUS_OK, DONE | holding(1));
    expect_answer(4, STATUS_OK, DONE | holding(1));
    release_lock(4, LOCK_A);
    quarantine(3, 1'b0);

    // a holder with two waiters, then acquires and another agent's release
    acquire_lock(5, LOCK_B);
    acquire_lock(6, LOCK_B);
    acquire_lock(7, LOCK_B);
    quarantine(5, 1'b1);
    settle();
    expect_answer(6, STATUS_POISON, 0);
    expect_answer(7, STATUS_POISON, 0);
    acquire_lock(8, LOCK_B);
    release_lock(9, LOCK_B);
    acquire_lock(8, LOCK_B);
    settle();
    expect_answer(8, STATUS_POISON, 0);
    expect_answer(9, STATUS_OK, DONE | holding(5));
    expect_answer(8, STATUS_OK, DONE);
    expect_word(LOCK_B, holding(8));
    release_lock(8, LOCK_B);
    quarantine(5, 1'b0);

    // a new holder whose done answer still waits in the wake queue
    acquire_lock(10, LOCK_C);
    acquire_lock(11, LOCK_C);
    acquire_lock(12, LOCK_C);
    acquire_lock(13, LOCK_C);
    ready_mode = READY_LOW;
    release_lock(10, LOCK_C);
    quarantine(11, 1'b1);
    ready_mode = READY_HIGH;
    settle();
    expect_answer(11, STATUS_OK, DONE | holding(10));
    expect_answer(12, STATUS_POISON, 0);
    expect_answer(13, STATUS_POISON, 0);
    release_lock(14, LOCK_C);
    settle();
    expect_word(LOCK_C, 0);

    // requests of a quarantined agent
    acquire_lock(15, LOCK_A);
    arrive(15, BARRIER_A, 3);
    acquire_lock(16, LOCK_A);
    release_lock(11, LOCK_C);
    arrive(11, BARRIER_A, 3);
    acquire_lock(11, LOCK_A);
    release_lock(11, LOCK_A);
    settle();
    expect_word(BARRIER_A, barrier_word(0, 1));
    expect_word(LOCK_A, holding(15));
    expect_answer(11, STATUS_ERROR, 0);
    expect_answer(11, STATUS_ERROR, 0);
    expect_answer(11, STATUS_ERROR, 0);
    expect_answer(11, STATUS_ERROR, 0);
    quarantine(11, 1'b0);
    acquire_lock(11, LOCK_C);
    release_lock(11, LOCK_C);

    // a barrier waiter of the agent
    arrive(17, BARRIER_A, 3);
    quarantine(17, 1'b1);
    arrive(18, BARRIER_A, 3);
    settle();
    expect_answer(17, STATUS_ERROR, 0);
    expect_word(BARRIER_A, barrier_word(1, 0));
    quarantine(17, 1'b0);

    // a request whose agent is quarantined on its way, then the holder's release
    begin
      int trk;
      trk = new_request(SYNC_LOCK_ACQUIRE, 19, LOCK_A);
      lookup(trk);
      quarantine(19, 1'b1);
      drive_exec(trk);
      step();
      run(4);
      release_lock(15, LOCK_A);
      settle();
      expect_answer(19, STATUS_ERROR, 0);
      expect_answer(16, STATUS_OK, DONE | holding(15));
      quarantine(19, 1'b0);
      release_lock(16, LOCK_A);
    end
    checkpoint("quarantine");
  endtask

  task automatic test_poison();
    // a release with three waiters on a poisoned word
    acquire_lock(1, LOCK_A);
    acquire_lock(2, LOCK_A);
    acquire_lock(3, LOCK_A);
    acquire_lock(4, LOCK_A);
    poison(LOCK_A);
    release_lock(1, LOCK_A);
    settle();
    expect_answer(2, STATUS_POISON, 0);
    expect_answer(3, STATUS_POISON, 0);
    expect_answer(4, STATUS_POISON, 0);
    acquire_lock(5, LOCK_A);
    store(LOCK_A, 0);
    acquire_lock(5, LOCK_A);
    release_lock(5, LOCK_A);

    // a final barrier arrival on a poisoned word
    arrive(6, BARRIER_A, 3);
    arrive(7, BARRIER_A, 3);
    poison(BARRIER_A);
    arrive(8, BARRIER_A, 3);
    settle();
    expect_answer(6, STATUS_POISON, 0);
    expect_answer(7, STATUS_POISON, 0);
    expect_answer(8, STATUS_ERROR, 0);
    store(BARRIER_A, 0);

    // reserved bits and holders past the last agent, set by plain stores
    acquire_lock(9, LOCK_B);
    acquire_lock(10, LOCK_B);
    store(LOCK_B, holding(9) | (word_t'(1) << 40));
    release_lock(9, LOCK_B);
    store(LOCK_B, word_t'(AGENTS + 1));
    acquire_lock(11, LOCK_B);
    release_lock(11, LOCK_B);
    store(LOCK_B, word_t'(1) << 63);
    acquire_lock(11, LOCK_B);
    store(LOCK_B, word_t'(8'hff));
    acquire_lock(11, LOCK_B);
    store(LOCK_B, holding(AGENTS - 1));
    acquire_lock(12, LOCK_B);
    release_lock(AGENTS - 1, LOCK_B);
    release_lock(12, LOCK_B);
    settle();
    expect_answer(10, STATUS_POISON, 0);
    expect_answer(12, STATUS_OK, DONE | holding(AGENTS - 1));
    expect_word(LOCK_B, 0);

    arrive(13, BARRIER_B, 3);
    arrive(14, BARRIER_B, 3);
    store(BARRIER_B, barrier_word(0, 2) | (word_t'(1) << 33));
    arrive(15, BARRIER_B, 3);
    store(BARRIER_B, barrier_word(1, 0) | (word_t'(1) << 63));
    arrive(15, BARRIER_B, 3);
    settle();
    expect_answer(13, STATUS_POISON, 0);
    expect_answer(14, STATUS_POISON, 0);
    expect_answer(15, STATUS_ERROR, 0);
    expect_answer(15, STATUS_ERROR, 0);

    // a lock word with its generation bit, read by a lock and by a barrier request
    store(BARRIER_B, barrier_word(1, 0));
    acquire_lock(16, BARRIER_B);
    arrive(16, BARRIER_B, 2);
    store(BARRIER_B, 0);
    checkpoint("poison");
  endtask

  task automatic test_reset();
    // waiters parked and a done answer queued
    acquire_lock(1, LOCK_A);
    acquire_lock(2, LOCK_A);
    acquire_lock(3, LOCK_A);
    arrive(4, BARRIER_A, 3);
    arrive(5, BARRIER_A, 3);
    ready_mode = READY_LOW;
    release_lock(1, LOCK_A);
    run(3);
    reset_unit(3);
    ready_mode = READY_HIGH;

    // a request in the first cycle after reset finds an empty table
    begin
      int trk;
      trk = new_request(SYNC_LOCK_RELEASE, 2, LOCK_A);
      lookup(trk);
      drive_exec(trk);
      step();
    end
    arrive(6, BARRIER_A, 3);
    settle();
    expect_word(LOCK_A, 0);
    expect_word(BARRIER_A, barrier_word(1, 0));
    expect_no_answer(3);
    expect_no_answer(4);
    expect_no_answer(5);
    expect_answer(2, STATUS_OK, DONE | holding(2));
    expect_answer(6, STATUS_OK, DONE | barrier_word(0, 2));
    acquire_lock(7, LOCK_A);
    acquire_lock(8, LOCK_A);
    release_lock(7, LOCK_A);
    release_lock(8, LOCK_A);
    checkpoint("reset");
  endtask


  // Lock and barrier requests on one word, which the rules cover as written
  task automatic test_mixed();
    acquire_lock(1, LOCK_A);
    acquire_lock(2, LOCK_A);
    arrive(3, LOCK_A, 4);
    release_lock(2, LOCK_A);
    settle();
    expect_word(LOCK_A, holding(2));
    expect_answer(2, STATUS_OK, DONE | holding(2));
    expect_answer(2, STATUS_OK, DONE | holding(1));
    expect_no_answer(3);
    arrive(4, LOCK_A, 4);
    settle();
    expect_answer(4, STATUS_OK, DONE | barrier_word(0, 3));
    expect_answer(3, STATUS_OK, DONE | barrier_word(0, 2));
    expect_word(LOCK_A, barrier_word(1, 0));
    acquire_lock(5, LOCK_A);
    store(LOCK_A, 0);

    // a barrier completion wakes a lock waiter
    acquire_lock(6, LOCK_A);
    acquire_lock(7, LOCK_A);
    arrive(8, LOCK_A, 8);
    settle();
    expect_answer(5, STATUS_ERROR, 0);
    expect_answer(7, STATUS_OK, DONE | holding(6));
    store(LOCK_A, 0);

    // a release hands the lock to a barrier waiter at the head
    arrive(9, LOCK_A, 5);
    release_lock(0, LOCK_A);
    settle();
    expect_answer(9, STATUS_OK, DONE);
    expect_word(LOCK_A, holding(9));
    checkpoint("mixed");
  endtask

  // Directed tests from the sync model

  function automatic void expect_empty(string label);
    if (sync_ras_occupancy !== '0)
      fail($sformatf("%s: occupancy %0d, expected an empty table", label, sync_ras_occupancy));
    foreach (hyps[i]) begin
      if (hyps[i].taken() != 0)
        fail($sformatf("%s: model %s still holds %0d entries", label, hyps[i].name,
                       hyps[i].taken()));
    end
  endfunction

  // Two arrivals with N = 2 whose lookups are both made before the first executes. The
  // first parks, so the second must complete the barrier and wake it. The second's
  // lookup is made two cycles before, one cycle before or in the cycle of that park.
  task automatic test_lookup_barrier();
    for (int lead = 2; lead >= 0; lead--) begin
      int     first;
      int     second;
      word_t  start_word;
      start_word = read_word(BARRIER_A);
      first  = new_request(SYNC_BARRIER_ARRIVE, 1, BARRIER_A, 2);
      second = new_request(SYNC_BARRIER_ARRIVE, 2, BARRIER_A, 2);
      lookup(first);
      if (lead == 2) begin
        lookup(second);
        step();
      end else if (lead == 1) begin
        lookup(second);
      end else begin
        drive_lookup(second);
      end
      drive_exec(first);
      step();
      if (!requests[second].looked_up) fail("second arrival's lookup not taken");
      drive_exec(second);
      step();
      settle();
      expect_answer(2, STATUS_OK, DONE | barrier_word(start_word[32], 1));
      expect_answer(1, STATUS_OK, DONE | barrier_word(start_word[32], 0));
      expect_no_answer(1);
      expect_no_answer(2);
      expect_word(BARRIER_A, barrier_word(!start_word[32], 0));
      expect_empty($sformatf("second lookup %0d cycles before the park", lead));
    end
    checkpoint("lookup barrier");
  endtask

  // A waiter behind a holder that is quarantined is answered poisoned. A waiter of
  // another lock stays parked.
  task automatic test_holder_quarantine();
    acquire_lock(1, LOCK_B);
    acquire_lock(2, LOCK_B);
    acquire_lock(4, LOCK_C);
    acquire_lock(5, LOCK_C);
    settle();
    expect_answer(1, STATUS_OK, DONE);
    expect_answer(4, STATUS_OK, DONE);
    set_quarantine(1, 1'b1);
    settle();
    expect_answer(2, STATUS_POISON, 0);
    expect_no_answer(2);
    expect_no_answer(5);
    release_lock(4, LOCK_C);
    release_lock(3, LOCK_B);
    settle();
    expect_answer(4, STATUS_OK, DONE | holding(4));
    expect_answer(5, STATUS_OK, DONE | holding(4));
    expect_answer(3, STATUS_OK, DONE | holding(1));
    expect_word(LOCK_B, 0);
    release_lock(5, LOCK_C);
    settle();
    expect_answer(5, STATUS_OK, DONE | holding(5));
    expect_empty("holder quarantined");
    set_quarantine(1, 1'b0);
    checkpoint("holder quarantine");
  endtask

  // Execute a looked-up request offset cycles after the agent's quarantine bit rises
  task automatic exec_around_quarantine(int trk, int agent, int offset);
    for (int at = -3; at <= 3; at++) begin
      if (at == 0) set_quarantine(agent, 1'b1);
      if (at == offset) drive_exec(trk);
      step();
    end
  endtask

  // A1 is quarantined around the execution of A2's LockAcquire on the lock A1 holds,
  // and around A1's own BarrierArrive. Neither request may stay parked.
  task automatic test_quarantine_same_cycle();
    for (int offset = -3; offset <= 3; offset++) begin
      int    trk;
      word_t start_word;
      string label;
      label = $sformatf("execution %0d cycles after the quarantine", offset);

      acquire_lock(1, LOCK_A);
      trk = new_request(SYNC_LOCK_ACQUIRE, 2, LOCK_A);
      lookup(trk);
      exec_around_quarantine(trk, 1, offset);
      settle();
      expect_answer(1, STATUS_OK, DONE);
      expect_answer(2, STATUS_POISON, 0);
      expect_no_answer(2);
      expect_empty({label, ", acquire"});
      release_lock(3, LOCK_A);
      settle();
      expect_answer(3, STATUS_OK, DONE | holding(1));
      expect_word(LOCK_A, 0);
      set_quarantine(1, 1'b0);
      run(4);

      // the agent's own arrival, then arrivals of others until the barrier completes
      start_word = read_word(BARRIER_A);
      trk = new_request(SYNC_BARRIER_ARRIVE, 1, BARRIER_A, 2);
      lookup(trk);
      exec_around_quarantine(trk, 1, offset);
      settle();
      expect_answer(1, STATUS_ERROR, 0);
      arrive(3, BARRIER_A, 2);
      settle();
      if (read_word(BARRIER_A) != barrier_word(!start_word[32], 0)) begin
        arrive(4, BARRIER_A, 2);
        settle();
        expect_answer(4, STATUS_OK, DONE | barrier_word(start_word[32], 1));
        expect_answer(3, STATUS_OK, DONE | barrier_word(start_word[32], 0));
      end else begin
        expect_answer(3, STATUS_OK, DONE | barrier_word(start_word[32], 1));
      end
      expect_no_answer(1);
      expect_no_answer(3);
      expect_no_answer(4);
      expect_word(BARRIER_A, barrier_word(!start_word[32], 0));
      expect_empty({label, ", arrival"});
      set_quarantine(1, 1'b0);
      run(4);
    end
    checkpoint("quarantine around an execution");
  endtask

  // Random streams

  typedef struct {
    int     trk;
    longint earliest;
  } flight_t;

  word_addr_t random_words       [4];
  longint     random_participants[4];

  function automatic int random_agent();
    int pick;
    pick = $urandom_range(8);
    return pick == 8 ? AGENTS - 1 : pick;
  endfunction

  // A plain store: free, held, poisoned or malformed lock words, and barrier words
  function automatic void random_store();
    int         index;
    int         kind;
    word_addr_t addr;
    index = $urandom_range(3);
    addr  = random_words[index];
    kind  = $urandom_range(9);
    if (kind == 0) poison(addr);
    else if (kind == 1) store(addr, read_word(addr) | (word_t'(1) << (33 + $urandom_range(30))));
    else if (index < 2) store(addr, kind < 6 ? '0 : holding(random_agent()));
    else store(addr, barrier_word($urandom_range(1), $urandom_range(2)));
  endfunction

  // A cancel or a quarantine change, with no execution within three cycles of it
  task automatic random_event();
    int agent;
    run(3);
    if ($urandom_range(1) == 0) begin
      cancel($urandom_range(2) == 0, random_words[$urandom_range(3)]);
    end else begin
      agent = random_agent();
      if (ras_sync_quarantine[agent]) begin
        set_quarantine(agent, 1'b0);
      end else begin
        bit own_lock = 1'b0;
        foreach (hyps[i]) own_lock |= hyps[i].waits_on_own_lock(agent_t'(agent));
        // A quarantine whose agent waits on a lock it holds itself is left out: the
        // specification gives that waiter both a quarantine removal and a holder's poison.
        if (!own_lock) set_quarantine(agent, 1'b1);
      end
      step();
    end
    run(3);
  endtask

  function automatic int random_request(bit crowd);
    int       index;
    int       agent;
    word_t    word;
    sync_op_e op;
    longint   participants;
    index = $urandom_range(3);
    if (crowd && $urandom_range(3) != 0) index = 3;
    word = read_word(random_words[index]);
    agent = random_agent();
    participants = 0;
    if (index < 2) begin
      if (word[7:0] != 0 && int'(word[7:0]) <= AGENTS && $urandom_range(99) < 55) begin
        op = SYNC_LOCK_RELEASE;
        if ($urandom_range(9) != 0) agent = int'(word[7:0]) - 1;
      end else begin
        op = $urandom_range(9) == 0 ? SYNC_LOCK_RELEASE : SYNC_LOCK_ACQUIRE;
      end
    end else begin
      op = SYNC_BARRIER_ARRIVE;
      participants = random_participants[index];
      case ($urandom_range(
          39
      ))
        0: participants = 0;
        1: participants = 1;
        2: participants = word[31:0];
        default: ;
      endcase
    end
    return new_request(op, agent, random_words[index], participants);
  endfunction

  task automatic test_random(int seed, int total, bit crowd);
    flight_t flights        [$];
    int      waiting_lookup;
    int      issued;
    int      low_cycles;
    int      checked;
    void'($urandom(seed));
    random_words = '{LOCK_A, LOCK_C, BARRIER_A, BARRIER_B};
    random_participants = '{0, 0, 3, crowd ? REF_WAITERS + 8 : 5};
    ready_mode = READY_RANDOM;
    ready_percent = crowd ? 25 : 60;
    waiting_lookup = -1;
    issued = 0;
    low_cycles = 0;
    checked = 0;
    while (issued < total || flights.size() != 0 || waiting_lookup >= 0) begin
      // a lookup taken at the last edge
      if (waiting_lookup >= 0 && requests[waiting_lookup].looked_up) begin
        flights.push_back('{trk: waiting_lookup,
                          earliest: cycle + ($urandom_range(9) == 0 ? $urandom_range(30) : 0)});
        waiting_lookup = -1;
      end

      if (issued < total && flights.size() == 0 && waiting_lookup < 0) begin
        if (issued >= checked + 500) begin
          checkpoint($sformatf("after %0d requests", issued));
          checked = issued;
        end
        if ($urandom_range(19) == 0) random_event();
      end
      if ($urandom_range(99) < 2) random_store();

      // egress held off now and then
      if (low_cycles > 0) begin
        low_cycles--;
        egr_sync_rsp_ready = 1'b0;
      end else if ($urandom_range(199) == 0) begin
        low_cycles = $urandom_range(40);
      end

      // one execution and one lookup per cycle at most
      if (flights.size() != 0 && $urandom_range(99) < 70) begin
        int pick;
        pick = $urandom_range(flights.size() - 1);
        if (flights[pick].earliest <= cycle) begin
          drive_exec(flights[pick].trk);
          flights.delete(pick);
        end
      end
      if (waiting_lookup < 0 && issued < total && $urandom_range(99) < 60) begin
        waiting_lookup = random_request(crowd);
        if (waiting_lookup >= 0) issued++;
      end
      if (waiting_lookup >= 0) drive_lookup(waiting_lookup);
      step();
      if (cycle > 50 * total) $fatal(1, "random stream still running after %0d cycles", cycle);
    end
    checkpoint("random");
  endtask

  task automatic run_test(string name);
    case (name)
      "sync_model_lock": test_lock();
      "sync_model_barrier": test_barrier();
      "sync_model_full": test_full();
      "sync_model_cancel": test_cancel();
      "sync_model_quarantine": test_quarantine();
      "sync_model_poison": test_poison();
      "sync_model_reset": test_reset();
      "sync_model_mixed": test_mixed();
      "sync_model_random1": test_random(1, 4000, 0);
      "sync_model_random2": test_random(2, 4000, 0);
      "sync_model_random_full": test_random(3, 3000, 1);
      "sync_model_lookup_barrier": test_lookup_barrier();
      "sync_model_holder_quarantine": test_holder_quarantine();
      "sync_model_quarantine_same_cycle": test_quarantine_same_cycle();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  initial begin
    sync_ref model;
    errors = 0;
    cycle  = 0;
    seen   = '{default: 0};
    model  = new("as seen");
    hyps.push_back(model);
    ready_mode = READY_HIGH;
    ready_percent = 100;
    outstanding = 0;
    foreach (next_txn[agent]) next_txn[agent] = 0;
    foreach (quarantine_rose[agent]) quarantine_rose[agent] = -3;
    foreach (txn_busy[agent, txn]) txn_busy[agent][txn] = 1'b0;
    foreach (requests[trk]) begin
      requests[trk].busy = 1'b0;
      requests[trk].looked_up = 1'b0;
    end
    rst_n = 1'b0;
    alc_sync_lookup_valid = 1'b0;
    alc_sync_lookup_trk = '0;
    alc_sync_lookup_addr = '0;
    alc_sync_exec_valid = 1'b0;
    alc_sync_exec = '0;
    alu_sync_old_word = '0;
    alu_sync_old_poison = 1'b0;
    egr_sync_rsp_ready = 1'b1;
    ras_sync_quarantine = '0;
    ras_sync_cancel_valid = 1'b0;
    ras_sync_cancel_all = 1'b0;
    ras_sync_cancel_addr = '0;
    ras_sync_high_water_clear = 1'b0;
    exec_last = 1'b0;
    cancel_pending = 1'b0;
    cancel_taken = 1'b0;
    result_write_pending = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    step();
    run_test(test_name);
    checkpoint("end of test");
    $display(
        "%s: %0d cycles, events park %0d wake %0d not queued %0d release error %0d cancel %0d quarantine %0d poison %0d",
        test_name, cycle, seen.park, seen.wake, seen.not_queued, seen.release_error, seen.cancel,
        seen.quarantine, seen.poison);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
