// Unit testbench for lhn_sync

module tb_sync;
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_sync_pkg::*;

  parameter int WAITERS = SYNC_WAITERS;
  localparam int LOOKUPS = SYNC_LOOKUPS;
  localparam int OCCUPANCY_W = $clog2(WAITERS + 1);

  logic                           clk;
  logic                           rst_n;
  logic                           lookup_valid;
  trk_t                           lookup_trk;
  word_addr_t                     lookup_addr;
  logic                           lookup_ready;
  logic                           exec_valid;
  sync_exec_t                     exec_request;
  word_t                          old_word;
  logic                           old_poison;
  logic                           result_valid;
  sync_result_t                   result;
  logic                           rsp_valid;
  logic                           rsp_ready;
  rsp_t                           rsp;
  agent_vec_t                     quarantine;
  logic                           cancel_valid;
  logic                           cancel_all;
  word_addr_t                     cancel_addr;
  logic                           cancel_ready;
  logic                           high_water_clear;
  sync_evt_t                      evt;
  logic                           err_valid;
  sync_err_t                      err;
  logic         [OCCUPANCY_W-1:0] occupancy;
  logic         [OCCUPANCY_W-1:0] high_water;

  lhn_sync #(
      .WAITERS(WAITERS)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .alc_sync_lookup_valid    (lookup_valid),
      .alc_sync_lookup_trk      (lookup_trk),
      .alc_sync_lookup_addr     (lookup_addr),
      .sync_alc_lookup_ready    (lookup_ready),
      .alc_sync_exec_valid      (exec_valid),
      .alc_sync_exec            (exec_request),
      .alu_sync_old_word        (old_word),
      .alu_sync_old_poison      (old_poison),
      .sync_alc_result_valid    (result_valid),
      .sync_alc_result          (result),
      .sync_egr_rsp_valid       (rsp_valid),
      .egr_sync_rsp_ready       (rsp_ready),
      .sync_egr_rsp             (rsp),
      .ras_sync_quarantine      (quarantine),
      .ras_sync_cancel_valid    (cancel_valid),
      .ras_sync_cancel_all      (cancel_all),
      .ras_sync_cancel_addr     (cancel_addr),
      .sync_ras_cancel_ready    (cancel_ready),
      .ras_sync_high_water_clear(high_water_clear),
      .sync_ras_evt             (evt),
      .sync_ras_err_valid       (err_valid),
      .sync_ras_err             (err),
      .sync_ras_occupancy       (occupancy),
      .sync_ras_high_water      (high_water)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Reference model of the waiter table, written from the specification's sync
  // operations. It steps once per clock with the same inputs as the unit.
  typedef struct {
    longint      seq;
    word_addr_t  addr;
    agent_t      src;
    txn_t        txn;
    bit          lock;
    agent_t      holder;
    word_t       word;
    bit          ready;
    wake_cause_e cause;
  } waiter_t;

  typedef struct {
    agent_t  dest;
    txn_t    txn;
    status_e status;
    word_t   result;
  } answer_t;

  typedef struct {
    sync_op_e       op;
    agent_t         src;
    txn_t           txn;
    word_addr_t     addr;
    barrier_count_t participants;
    trk_t           trk;
    longint         lookup_at;
    longint         exec_at;
  } request_t;

  class sync_model;
    waiter_t      waiters             [          $];
    bit           out_valid;
    waiter_t      out;
    longint       seq;
    word_t        memory              [word_addr_t];
    bit           poisoned            [word_addr_t];
    agent_vec_t   quarantine_q;
    wake_cause_e  removal_q           [longint];
    bit           cancel_pending;
    bit           cancel_pending_all;
    word_addr_t   cancel_pending_addr;
    int           errors;
    longint       cycle;

    // expected outputs after the clock edge
    bit           result_expected;
    sync_result_t result_next;
    sync_evt_t    evt_next;
    bit           err_expected;
    sync_err_t    err_next;
    int           high_water;

    // answers seen, for the directed checks
    answer_t      wakes               [          $];
    answer_t      own                 [      trk_t];
    bit           own_answered        [      trk_t];
    int           counts[string];

    function new();
      clear();
    endfunction

    function void clear();
      waiters.delete();
      out_valid = 0;
      seq = 0;
      quarantine_q = '0;
      removal_q.delete();
      cancel_pending = 0;
      result_expected = 0;
      evt_next = '0;
      err_expected = 0;
      high_water = 0;
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
    endfunction

    function word_t read(word_addr_t addr);
      return memory.exists(addr) ? memory[addr] : '0;
    endfunction

    function bit is_poisoned(word_addr_t addr);
      return poisoned.exists(addr) ? poisoned[addr] : 1'b0;
    endfunction

    function bit quarantined(agent_t agent);
      return int'(agent) < AGENTS && quarantine_q[agent];
    endfunction

    function int taken();
      return waiters.size();
    endfunction

    // live waiters of a word in park order, as indices into waiters
    function void live_of(word_addr_t addr, ref int found[$]);
      found.delete();
      for (int index = 0; index < waiters.size(); index++) begin
        if (!waiters[index].ready && waiters[index].addr == addr) found.push_back(index);
      end
      found.sort() with (waiters[item].seq);
    endfunction

    function void make_ready(int index, wake_cause_e cause);
      waiters[index].ready = 1;
      waiters[index].cause = cause;
    endfunction

    function answer_t answer_of(waiter_t waiter);
      answer_t answer;
      answer.dest = waiter.src;
      answer.txn = waiter.txn;
      answer.status = waiter.cause == WAKE_DONE ? STATUS_OK :
          waiter.cause == WAKE_POISON ? STATUS_POISON : STATUS_ERROR;
      answer.result = waiter.cause == WAKE_DONE ? {1'b1, 30'd0, waiter.word[32:0]} : '0;
      return answer;
    endfunction

    // Outputs of the current state, checked before the clock edge
    function void check_outputs(logic valid, rsp_t message, logic [OCCUPANCY_W-1:0] occupied);
      answer_t expected;
      if (valid !== out_valid) begin
        fail($sformatf("wake valid %b, expected %b", valid, out_valid));
      end else if (out_valid) begin
        expected = answer_of(out);
        if (message.op != RSP_AMO_RESULT || message.dest != expected.dest ||
            message.txn != expected.txn || message.status != expected.status ||
            message.result != expected.result || message.home_id != '0) begin
          fail($sformatf(
               "wake answer to %0d txn %0d status %0d result %h, expected %0d %0d %0d %h",
               message.dest,
               message.txn,
               message.status,
               message.result,
               expected.dest,
               expected.txn,
               expected.status,
               expected.result
               ));
        end
      end
      if (int'(occupied) != taken()) begin
        fail($sformatf("occupancy %0d, expected %0d", occupied, taken()));
      end
    endfunction

    // One clock: removals, the executing request, then the wake queue
    function void step(bit exec, request_t request, bit egress_ready, bit cancel_take,
                       bit cancel_all_in, word_addr_t cancel_addr_in, agent_vec_t quarantine_in,
                       bit clear_high_water);
      int        live          [$];
      bit        popped;
      int        pop_index;
      int        taken_before;
      word_t     old;
      bit        poison;
      int        holder_field;
      agent_t    holder;
      bit        malformed;
      bit        park;
      agent_t    park_holder;
      bit        answer_done;
      bit        answer_error;
      bit        answer_poison;
      bit        write;
      word_t     word_next;
      bit        handover;
      sync_err_e cause;
      bit        error;

      result_expected = 0;
      err_expected = 0;
      evt_next = '0;
      taken_before = taken();

      // Removals found in the previous cycle, for the waiters not answered since. The
      // next cycle's are found now, with the quarantine mask and the cancel of the
      // previous cycle and the holders as they stand before this cycle's handover.
      foreach (waiters[index]) begin
        if (!waiters[index].ready && removal_q.exists(waiters[index].seq)) begin
          make_ready(index, removal_q[waiters[index].seq]);
        end
      end
      removal_q.delete();
      foreach (waiters[index]) begin
        if (!waiters[index].ready) begin
          if (quarantined(waiters[index].src)) begin
            removal_q[waiters[index].seq] = WAKE_QUARANTINE;
          end else if (waiters[index].lock && quarantined(waiters[index].holder)) begin
            removal_q[waiters[index].seq] = WAKE_POISON;
          end else if (cancel_pending && (cancel_pending_all ||
                                          waiters[index].addr == cancel_pending_addr)) begin
            removal_q[waiters[index].seq] = WAKE_CANCEL;
          end
        end
      end

      // The executing request
      if (exec) begin
        old = read(request.addr);
        poison = is_poisoned(request.addr);
        live_of(request.addr, live);
        holder_field = int'(old[7:0]);
        holder = agent_t'(holder_field - 1);
        park = 0;
        handover = 0;
        answer_done = 0;
        answer_error = 0;
        answer_poison = 0;
        write = 0;
        word_next = old;
        error = 0;
        cause = SYNC_ERR_QUARANTINED;
        park_holder = holder;
        if (quarantined(request.src)) begin
          answer_error = 1;
          error = 1;
          cause = SYNC_ERR_QUARANTINED;
        end else begin
          if (request.op == SYNC_BARRIER_ARRIVE) malformed = old[63:33] != '0;
          else malformed = old[63:8] != '0 || holder_field > AGENTS;
          if (poison || malformed) begin
            answer_error = 1;
            error = 1;
            cause = poison ? SYNC_ERR_POISON : SYNC_ERR_MALFORMED;
            foreach (live[index]) make_ready(live[index], WAKE_POISON);
          end else begin
            case (request.op)
              SYNC_LOCK_ACQUIRE: begin
                if (holder_field == 0 && live.size() == 0) begin
                  write = 1;
                  word_next = word_t'(request.src) + 1;
                  answer_done = 1;
                end else if (holder_field == 0) begin
                  handover = 1;
                  park = 1;
                end else if (quarantined(holder)) begin
                  answer_poison = 1;
                  error = 1;
                  cause = SYNC_ERR_HOLDER;
                end else begin
                  park = 1;
                end
              end
              SYNC_LOCK_RELEASE: begin
                if (holder_field != 0 && (holder == request.src || quarantined(holder))) begin
                  answer_done = 1;
                  write = 1;
                  if (live.size() > 0) handover = 1;
                  else word_next = '0;
                end else begin
                  answer_error = 1;
                  error = 1;
                  cause = SYNC_ERR_RELEASE;
                  if (holder_field == 0 && live.size() > 0) handover = 1;
                end
              end
              default: begin
                if (request.participants == 0 || old[31:0] >= request.participants) begin
                  answer_error = 1;
                  error = 1;
                  cause = SYNC_ERR_BARRIER;
                end else if (old[31:0] + 1 == request.participants) begin
                  write = 1;
                  word_next = {31'd0, !old[32], 32'd0};
                  answer_done = 1;
                  foreach (live[index]) make_ready(live[index], WAKE_DONE);
                end else begin
                  write = 1;
                  word_next = {31'd0, old[32], old[31:0] + 32'd1};
                  park = 1;
                end
              end
            endcase
          end
        end

        // Handover to the head waiter, who is recorded as holder for the rest
        if (handover) begin
          write = 1;
          word_next = word_t'(waiters[live[0]].src) + 1;
          park_holder = waiters[live[0]].src;
          make_ready(live[0], WAKE_DONE);
          for (int index = 1; index < live.size(); index++) begin
            waiters[live[index]].holder = park_holder;
          end
        end

        result_next = '{
            trk: request.trk,
            answer: 1'b1,
            status: STATUS_OK,
            result: '0,
            write: write,
            word: word_next
        };
        if (park && taken_before < WAITERS) begin
          waiter_t waiter;
          waiter = '{
              seq: seq,
              addr: request.addr,
              src: request.src,
              txn: request.txn,
              lock: request.op != SYNC_BARRIER_ARRIVE,
              holder: park_holder,
              word: old,
              ready: 0,
              cause: WAKE_DONE
          };
          seq++;
          waiters.push_back(waiter);
          result_next.answer = 0;
          evt_next.park = 1;
        end else if (park) begin
          result_next.result  = {1'b0, old[62:0]};
          evt_next.not_queued = 1;
        end else if (answer_done) begin
          result_next.result = {1'b1, old[62:0]};
        end else if (answer_poison) begin
          result_next.status = STATUS_POISON;
        end else if (answer_error) begin
          result_next.status = STATUS_ERROR;
        end
        result_expected = 1;
        evt_next.release_error = error && cause == SYNC_ERR_RELEASE;
        if (error) begin
          err_expected = 1;
          err_next = '{cause: cause, agent: request.src, txn: request.txn, addr: request.addr};
        end
        if (write) memory[request.addr] = word_next;
      end

      // Wake queue: the answer taken now frees its entry, and the next one is the
      // oldest parked among those ready by the end of this cycle.
      popped = out_valid && egress_ready;
      if (popped) begin
        answer_t answer;
        answer = answer_of(out);
        wakes.push_back(answer);
        case (out.cause)
          WAKE_DONE: evt_next.wake = 1;
          WAKE_CANCEL: evt_next.cancel = 1;
          WAKE_QUARANTINE: evt_next.quarantine = 1;
          default: evt_next.poison = 1;
        endcase
      end
      if (!out_valid || egress_ready) begin
        int     oldest;
        longint oldest_seq;
        oldest = -1;
        oldest_seq = 0;
        foreach (waiters[index]) begin
          if (waiters[index].ready && !(out_valid && waiters[index].seq == out.seq) &&
              (oldest < 0 || waiters[index].seq < oldest_seq)) begin
            oldest = index;
            oldest_seq = waiters[index].seq;
          end
        end
        if (popped) begin
          foreach (waiters[index]) begin
            if (waiters[index].seq == out.seq) pop_index = index;
          end
          waiters.delete(pop_index);
          if (oldest > pop_index) oldest--;
        end
        out_valid = oldest >= 0;
        if (oldest >= 0) out = waiters[oldest];
      end

      if (clear_high_water || taken() > high_water) high_water = taken();
      cancel_pending = cancel_take;
      cancel_pending_all = cancel_all_in;
      cancel_pending_addr = cancel_addr_in;
      quarantine_q = quarantine_in;
      cycle++;
    endfunction

    // Outputs registered at the edge
    function void check_registered(logic valid, sync_result_t got, sync_evt_t strobes,
                                   logic got_err, sync_err_t got_record,
                                   logic [OCCUPANCY_W-1:0] got_high_water);
      if (valid !== result_expected) begin
        fail($sformatf("result valid %b, expected %b", valid, result_expected));
      end else if (valid) begin
        if (got.trk != result_next.trk || got.answer != result_next.answer ||
            (got.answer && (got.status != result_next.status ||
                            got.result != result_next.result)) ||
            got.write != result_next.write || got.word != result_next.word) begin
          fail($sformatf(
               "result trk %0d answer %b status %0d result %h write %b word %h, expected %0d %b %0d %h %b %h",
               got.trk,
               got.answer,
               got.status,
               got.result,
               got.write,
               got.word,
               result_next.trk,
               result_next.answer,
               result_next.status,
               result_next.result,
               result_next.write,
               result_next.word
               ));
        end
      end
      if (strobes != evt_next) begin
        fail($sformatf("events %b, expected %b", strobes, evt_next));
      end
      if (got_err !== err_expected) begin
        fail($sformatf("error log valid %b, expected %b", got_err, err_expected));
      end else if (got_err && got_record != err_next) begin
        fail($sformatf(
             "error log cause %0d agent %0d, expected %0d %0d",
             got_record.cause,
             got_record.agent,
             err_next.cause,
             err_next.agent
             ));
      end
      if (int'(got_high_water) != high_water) begin
        fail($sformatf("high-water mark %0d, expected %0d", got_high_water, high_water));
      end
      if (valid) begin
        own[got.trk] = '{dest: '0, txn: '0, status: got.status, result: got.result};
        own_answered[got.trk] = got.answer;
      end
    endfunction
  endclass

  sync_model  model;

  // Request schedule, in execute order
  request_t   schedule           [$];
  longint     now;
  longint     last_lookup;
  longint     last_exec;
  trk_t       next_trk;
  int         egress_pct;
  bit         cancel_wanted;
  bit         cancel_wanted_all;
  word_addr_t cancel_wanted_addr;
  txn_t       next_txn;
  longint     wake_cycles        [$];

  // Stand-in for the ALU's forwarding. As the ALU does, we hand the unit the word of
  // the youngest outcome on the same word from the last ALU_FWD_DEPTH cycles, written
  // or not. An entry that a store or poison of the bench has since overtaken gives way
  // to the model's memory.
  typedef struct {
    bit         valid;
    word_addr_t addr;
    word_t      word;
    word_t      stored;
    bit         poisoned;
  } forward_t;

  forward_t   forward_history    [$];

  function automatic void forward_old_word(word_addr_t addr);
    old_word   = model.read(addr);
    old_poison = model.is_poisoned(addr);
    foreach (forward_history[depth]) begin
      if (forward_history[depth].valid && forward_history[depth].addr == addr) begin
        if (forward_history[depth].stored == old_word &&
            forward_history[depth].poisoned == old_poison) begin
          old_word = forward_history[depth].word;
        end
        return;
      end
    end
  endfunction

  function automatic request_t issue(sync_op_e op, int src, word_addr_t addr, int participants = 0,
                                     int gap = 2);
    request_t request;
    request.op  = op;
    request.src = agent_t'(src);
    request.txn = next_txn;
    next_txn++;
    request.addr = addr;
    request.participants = barrier_count_t'(participants);
    request.trk = next_trk;
    next_trk++;
    request.lookup_at = (last_lookup + 1 > now) ? last_lookup + 1 : now;
    request.exec_at = (request.lookup_at + gap > last_exec + 1) ? request.lookup_at + gap :
        last_exec + 1;
    last_lookup = request.lookup_at;
    last_exec = request.exec_at;
    schedule.push_back(request);
    return request;
  endfunction

  // One clock with the scheduled requests
  task automatic clock();
    bit       exec;
    request_t executing;
    bit       egress;
    bit       cancel_take;

    lookup_valid = 1'b0;
    exec_valid   = 1'b0;
    exec         = 1'b0;
    foreach (schedule[index]) begin
      if (schedule[index].lookup_at == now) begin
        if (!lookup_ready) begin
          // every slot busy: the lookup and everything after it slips a cycle
          for (int later = index; later < schedule.size(); later++) begin
            schedule[later].lookup_at++;
            schedule[later].exec_at++;
          end
          last_lookup++;
          last_exec++;
        end else begin
          lookup_valid = 1'b1;
          lookup_trk   = schedule[index].trk;
          lookup_addr  = schedule[index].addr;
        end
      end
    end
    foreach (schedule[index]) begin
      if (schedule[index].exec_at == now) begin
        exec      = 1'b1;
        executing = schedule[index];
      end
    end
    if (exec) begin
      exec_valid = 1'b1;
      exec_request = '{
          trk: executing.trk,
          op: executing.op,
          src: executing.src,
          txn: executing.txn,
          participants: executing.participants
      };
      forward_old_word(executing.addr);
    end
    egress       = ($urandom_range(99) < egress_pct);
    rsp_ready    = egress;
    cancel_valid = cancel_wanted;
    cancel_all   = cancel_wanted_all;
    cancel_addr  = cancel_wanted_addr;
    #1;
    cancel_take = cancel_valid && cancel_ready;
    model.check_outputs(rsp_valid, rsp, occupancy);
    if (rsp_valid && rsp_ready) wake_cycles.push_back(now);
    model.step(exec, executing, egress, cancel_take, cancel_all, cancel_addr, quarantine,
               high_water_clear);
    if (cancel_take) cancel_wanted = 1'b0;
    @(posedge clk);
    #1;
    model.check_registered(result_valid, result, evt, err_valid, err, high_water);
    forward_history.push_front('{valid: 1'b0, addr: '0, word: '0, stored: '0, poisoned: 1'b0});
    if (exec && result_valid) begin
      forward_history[0] = '{
          valid: 1'b1,
          addr: executing.addr,
          word: result.word,
          stored: model.read(executing.addr),
          poisoned: model.is_poisoned(executing.addr)
      };
    end
    if (forward_history.size() > ALU_FWD_DEPTH) void'(forward_history.pop_back());
    high_water_clear = 1'b0;
    schedule = schedule.find() with (item.exec_at > now);
    now++;
    @(negedge clk);
  endtask

  task automatic run(int cycles);
    repeat (cycles) clock();
  endtask

  // Runs until every request has executed and the wake queue is empty
  task automatic settle();
    int saved;
    int cycles;
    saved = egress_pct;
    egress_pct = 100;
    cycles = 0;
    while (schedule.size() != 0 || model.taken() != 0 || model.out_valid) begin
      if (schedule.size() == 0 && !cancel_wanted && !model.cancel_pending) begin
        cancel_wanted = 1'b1;
        cancel_wanted_all = 1'b1;
      end
      clock();
      cycles++;
      if (cycles > 10 * WAITERS + 1000) begin
        model.fail("table does not drain");
        break;
      end
    end
    run(3);
    egress_pct = saved;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    exec_valid = 1'b0;
    cancel_valid = 1'b0;
    quarantine = '0;
    high_water_clear = 1'b0;
    rsp_ready = 1'b0;
    schedule.delete();
    forward_history.delete();
    cancel_wanted = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model.clear();
    now = 0;
    last_lookup = -1;
    last_exec = -1;
  endtask

  function automatic word_t lock_word(int holder);
    return word_t'(holder + 1);
  endfunction

  function automatic word_t done_result(word_t word);
    return {1'b1, word[62:0]};
  endfunction

  function void expect_wakes(string name, int destinations[$], status_e status = STATUS_OK);
    if (model.wakes.size() != destinations.size()) begin
      model.fail($sformatf(
                 "%s: %0d wake answers, expected %0d", name, model.wakes.size(), destinations.size()
                 ));
      return;
    end
    foreach (destinations[index]) begin
      if (int'(model.wakes[index].dest) != destinations[index] ||
          model.wakes[index].status != status) begin
        model.fail($sformatf(
                   "%s: wake %0d to %0d status %0d, expected %0d status %0d",
                   name,
                   index,
                   model.wakes[index].dest,
                   model.wakes[index].status,
                   destinations[index],
                   status
                   ));
      end
    end
    model.wakes.delete();
  endfunction

  function void expect_own(string name, request_t request, status_e status, bit done,
                           bit parked = 0);
    if (!model.own.exists(request.trk)) begin
      model.fail($sformatf("%s: no outcome for tracker %0d", name, request.trk));
    end else if (model.own_answered[request.trk] == parked ||
                 (!parked && (model.own[request.trk].status != status ||
                              (status == STATUS_OK &&
                               model.own[request.trk].result[63] != done)))) begin
      model.fail($sformatf(
                 "%s: outcome answered %b status %0d result %h",
                 name,
                 model.own_answered[request.trk],
                 model.own[request.trk].status,
                 model.own[request.trk].result
                 ));
    end
  endfunction

  // Directed cases
  localparam word_addr_t WORD_X = word_addr_t'(45'h12_3456_789A);
  localparam word_addr_t WORD_Y = word_addr_t'(45'h12_3456_789B);
  localparam word_addr_t WORD_Z = word_addr_t'(45'h0F_0000_0001);

  task automatic lock_handover();
    request_t first;
    request_t release_request;
    egress_pct = 100;
    first = issue(SYNC_LOCK_ACQUIRE, 1, WORD_X);
    run(4);
    expect_own("acquire free", first, STATUS_OK, 1);
    for (int agent = 2; agent <= 5; agent++) void'(issue(SYNC_LOCK_ACQUIRE, agent, WORD_X));
    run(8);
    if (model.read(WORD_X) != lock_word(1)) model.fail("lock not held by agent 1");
    release_request = issue(SYNC_LOCK_RELEASE, 9, WORD_X);
    run(4);
    expect_own("release by an agent that does not hold the lock", release_request, STATUS_ERROR, 0);
    if (model.wakes.size() != 0) model.fail("handover on a release error");
    release_request = issue(SYNC_LOCK_RELEASE, 1, WORD_X);
    run(6);
    expect_own("release", release_request, STATUS_OK, 1);
    expect_wakes("first handover", '{2});
    for (int agent = 2; agent <= 4; agent++) void'(issue(SYNC_LOCK_RELEASE, agent, WORD_X));
    run(10);
    expect_wakes("handovers in park order", '{3, 4, 5});
    void'(issue(SYNC_LOCK_RELEASE, 5, WORD_X));
    settle();
    if (model.read(WORD_X) != '0) model.fail("lock not free after the last release");
    model.wakes.delete();

    // a release of a free lock, and the holder's own second acquire, which parks
    release_request = issue(SYNC_LOCK_RELEASE, 5, WORD_X);
    run(4);
    expect_own("release of a free lock without waiters", release_request, STATUS_ERROR, 0);
    void'(issue(SYNC_LOCK_ACQUIRE, 1, WORD_X));
    first = issue(SYNC_LOCK_ACQUIRE, 1, WORD_X);
    run(6);
    expect_own("second acquire by the holder", first, STATUS_OK, 0, 1);
    void'(issue(SYNC_LOCK_RELEASE, 1, WORD_X));
    run(6);
    expect_wakes("holder handed its own lock", '{1});
    if (model.read(WORD_X) != lock_word(1)) model.fail("lock not handed to its holder");
    void'(issue(SYNC_LOCK_RELEASE, 1, WORD_X));
    settle();
  endtask

  task automatic barrier_generations();
    request_t last;
    int       participants;
    egress_pct   = 100;
    participants = 4;
    for (int agent = 0; agent < participants - 1; agent++) begin
      void'(issue(SYNC_BARRIER_ARRIVE, agent, WORD_Y, participants));
    end
    run(8);
    if (model.wakes.size() != 0) model.fail("wake before the last arrival");
    // the completing arrival and the next generation's first two, back to back
    last = issue(SYNC_BARRIER_ARRIVE, 3, WORD_Y, participants);
    void'(issue(SYNC_BARRIER_ARRIVE, 4, WORD_Y, participants));
    void'(issue(SYNC_BARRIER_ARRIVE, 5, WORD_Y, participants));
    run(10);
    expect_own("completing arrival", last, STATUS_OK, 1);
    expect_wakes("waiters parked before the completion", '{0, 1, 2});
    if (model.read(WORD_Y) != word_t'({1'b1, 32'd2})) model.fail("barrier word after completion");
    void'(issue(SYNC_BARRIER_ARRIVE, 6, WORD_Y, participants));
    void'(issue(SYNC_BARRIER_ARRIVE, 7, WORD_Y, participants));
    run(10);
    expect_wakes("next generation", '{4, 5, 6});
    // count errors
    void'(issue(SYNC_BARRIER_ARRIVE, 8, WORD_Y, 0));
    settle();
    model.wakes.delete();
  endtask

  task automatic table_full();
    request_t not_queued;
    egress_pct = 0;
    model.memory[WORD_X] = lock_word(0);
    model.memory[WORD_Z] = lock_word(0);
    for (int index = 0; index < WAITERS; index++) begin
      void'(issue(SYNC_LOCK_ACQUIRE, 1 + index % (AGENTS - 1), (index % 2) ? WORD_X : WORD_Z));
    end
    not_queued = issue(SYNC_LOCK_ACQUIRE, 2, WORD_Z);
    run(WAITERS + 8);
    expect_own("full table", not_queued, STATUS_OK, 0);
    if (model.own[not_queued.trk].result != {1'b0, lock_word(0) [62:0]}) begin
      model.fail("not-queued answer does not carry the word it found");
    end
    // a release frees no entry until egress takes the woken answer
    void'(issue(SYNC_LOCK_RELEASE, 0, WORD_X));
    not_queued = issue(SYNC_LOCK_ACQUIRE, 3, WORD_X);
    run(8);
    expect_own("full until egress takes", not_queued, STATUS_OK, 0);
    model.memory[WORD_X] = '0;
    model.memory[WORD_Z] = '0;
    void'(issue(SYNC_LOCK_RELEASE, 0, WORD_X));
    run(2);
    cancel_wanted = 1'b1;
    cancel_wanted_all = 1'b1;
    settle();
    model.wakes.delete();
  endtask

  // Back-to-back parks on two words with one free entry: the second sees the first's park
  task automatic one_free_entry();
    request_t first;
    request_t second;
    egress_pct = 0;
    model.memory[WORD_X] = lock_word(0);
    model.memory[WORD_Y] = lock_word(0);
    for (int index = 0; index < WAITERS - 1; index++) void'(issue(SYNC_LOCK_ACQUIRE, 1, WORD_Z));
    model.memory[WORD_Z] = lock_word(0);
    run(WAITERS + 4);
    first  = issue(SYNC_LOCK_ACQUIRE, 2, WORD_X);
    second = issue(SYNC_LOCK_ACQUIRE, 3, WORD_Y);
    run(6);
    expect_own("last entry parks", first, STATUS_OK, 0, 1);
    if (model.own[second.trk].result[63]) model.fail("not-queued outcome with done set");
    expect_own("next word finds the table full", second, STATUS_OK, 0);
    cancel_wanted = 1'b1;
    cancel_wanted_all = 1'b1;
    settle();
    model.memory[WORD_X] = '0;
    model.memory[WORD_Y] = '0;
    model.memory[WORD_Z] = '0;
    model.wakes.delete();
  endtask

  task automatic cancels();
    egress_pct = 100;
    model.memory[WORD_X] = lock_word(0);
    model.memory[WORD_Y] = lock_word(0);
    for (int agent = 1; agent <= 3; agent++) void'(issue(SYNC_LOCK_ACQUIRE, agent, WORD_X));
    for (int agent = 4; agent <= 5; agent++) void'(issue(SYNC_LOCK_ACQUIRE, agent, WORD_Y));
    run(10);
    cancel_wanted = 1'b1;
    cancel_wanted_all = 1'b0;
    cancel_wanted_addr = WORD_X;
    run(8);
    expect_wakes("cancel of one word", '{1, 2, 3}, STATUS_ERROR);
    void'(issue(SYNC_LOCK_ACQUIRE, 6, WORD_X));
    run(6);
    cancel_wanted = 1'b1;
    cancel_wanted_all = 1'b1;
    run(8);
    expect_wakes("cancel of every word", '{4, 5, 6}, STATUS_ERROR);
    model.memory[WORD_X] = '0;
    model.memory[WORD_Y] = '0;
    settle();
  endtask

  // A cancel of the word that takes effect in each cycle around a handover
  task automatic cancel_around_handover();
    request_t release_request;
    egress_pct = 100;
    for (int offset = -3; offset <= 3; offset++) begin
      model.memory[WORD_X] = lock_word(1);
      void'(issue(SYNC_LOCK_ACQUIRE, 2, WORD_X));
      void'(issue(SYNC_LOCK_ACQUIRE, 3, WORD_X));
      run(6);
      release_request = issue(SYNC_LOCK_RELEASE, 1, WORD_X, 0, 5);
      // the cancel is taken two cycles before it takes effect
      while (now < release_request.exec_at + offset - 2) clock();
      cancel_wanted = 1'b1;
      cancel_wanted_all = 1'b0;
      cancel_wanted_addr = WORD_X;
      run(8);
      model.memory[WORD_X] = '0;
      settle();
      model.wakes.delete();
    end
  endtask

  // One barrier arrival per cycle, each executing in the cycle after its lookup. The
  // waiters leave at one per cycle from the cycle after the completing arrival.
  task automatic barrier_per_cycle();
    request_t last;
    int       participants;
    int       expected     [$];
    egress_pct = 100;
    participants = (WAITERS >= 31) ? 32 : WAITERS + 1;
    model.memory[WORD_Y] = '0;
    wake_cycles.delete();
    for (int agent = 0; agent < participants - 1; agent++) begin
      void'(issue(SYNC_BARRIER_ARRIVE, agent, WORD_Y, participants, 1));
      expected.push_back(agent);
    end
    last = issue(SYNC_BARRIER_ARRIVE, participants - 1, WORD_Y, participants, 1);
    run(2 * participants + 8);
    expect_own("completing arrival", last, STATUS_OK, 1);
    expect_wakes("arrivals at one per cycle", expected);
    if (wake_cycles.size() != participants - 1 || wake_cycles[0] != last.exec_at + 1 ||
        wake_cycles[$] != last.exec_at + participants - 1) begin
      model.fail($sformatf(
                 "barrier answers taken in cycles %0d to %0d, expected %0d to %0d",
                 wake_cycles.size() ? wake_cycles[0] : -1,
                 wake_cycles.size() ? wake_cycles[$] : -1,
                 last.exec_at + 1,
                 last.exec_at + participants - 1
                 ));
    end
    settle();
    model.memory.delete();
  endtask

  // Releases at one per cycle, each by the holder that the one before made, so every
  // handover goes to the waiter behind the head of the cycle before.
  task automatic handover_per_cycle();
    request_t releases[$];
    int       holders;
    int       expected[$];
    egress_pct = 100;
    holders = (WAITERS >= 8) ? 8 : WAITERS;
    model.memory[WORD_X] = lock_word(1);
    for (int agent = 2; agent <= holders + 1; agent++) begin
      void'(issue(SYNC_LOCK_ACQUIRE, agent, WORD_X, 0, 1));
      expected.push_back(agent);
    end
    run(holders + 4);
    wake_cycles.delete();
    for (int agent = 1; agent <= holders; agent++) begin
      releases.push_back(issue(SYNC_LOCK_RELEASE, agent, WORD_X, 0, 1));
    end
    run(holders + 6);
    foreach (releases[index]) expect_own("release at one per cycle", releases[index], STATUS_OK, 1);
    expect_wakes("handovers at one per cycle", expected);
    if (wake_cycles.size() != holders) begin
      model.fail($sformatf("%0d handover answers taken, expected %0d", wake_cycles.size(), holders));
    end else begin
      foreach (releases[index]) begin
        if (wake_cycles[index] != releases[index].exec_at + 1) begin
          model.fail($sformatf(
                     "handover %0d taken in cycle %0d, its release executed in %0d",
                     index,
                     wake_cycles[index],
                     releases[index].exec_at
                     ));
        end
      end
    end
    void'(issue(SYNC_LOCK_RELEASE, holders + 1, WORD_X));
    settle();
    model.memory.delete();
  endtask

  // The entry that egress frees is taken by a park that executes in the next cycle, and
  // a park on another word right behind it finds the table full.
  task automatic park_after_pop();
    request_t first;
    request_t second;
    egress_pct = 0;
    model.memory[WORD_Z] = lock_word(1);
    for (int index = 0; index < WAITERS; index++) begin
      void'(issue(SYNC_LOCK_ACQUIRE, 2 + index % (AGENTS - 2), WORD_Z, 0, 1));
    end
    run(WAITERS + 4);
    void'(issue(SYNC_LOCK_RELEASE, 1, WORD_Z, 0, 1));
    run(4);
    if (!model.out_valid || model.taken() != WAITERS) model.fail("table not full with an answer held");
    model.memory[WORD_X] = lock_word(1);
    model.memory[WORD_Y] = lock_word(1);
    egress_pct = 100;
    first = issue(SYNC_LOCK_ACQUIRE, 3, WORD_X, 0, 1);
    second = issue(SYNC_LOCK_ACQUIRE, 4, WORD_Y, 0, 1);
    clock();
    egress_pct = 0;
    run(6);
    expect_own("park in the entry freed the cycle before", first, STATUS_OK, 0, 1);
    expect_own("park behind it on another word", second, STATUS_OK, 0);
    cancel_wanted = 1'b1;
    cancel_wanted_all = 1'b1;
    settle();
    model.memory.delete();
    model.wakes.delete();
  endtask

  // A cancel of the word, or a quarantine of the second waiter's agent, taking effect
  // in each cycle around two handovers in a row
  task automatic removal_around_handovers(bit quarantine_second);
    request_t first_release;
    egress_pct = 100;
    for (int offset = -3; offset <= 4; offset++) begin
      model.memory[WORD_X] = lock_word(1);
      for (int agent = 2; agent <= 4; agent++) void'(issue(SYNC_LOCK_ACQUIRE, agent, WORD_X, 0, 1));
      run(6);
      first_release = issue(SYNC_LOCK_RELEASE, 1, WORD_X, 0, 4);
      void'(issue(SYNC_LOCK_RELEASE, 2, WORD_X, 0, 1));
      // a cancel takes effect two cycles after it is taken, and a quarantine two
      // cycles after the mask changes
      while (now < first_release.exec_at + offset - 2) clock();
      if (quarantine_second) begin
        quarantine[3] = 1'b1;
      end else begin
        cancel_wanted = 1'b1;
        cancel_wanted_all = 1'b0;
        cancel_wanted_addr = WORD_X;
      end
      run(10);
      quarantine = '0;
      model.memory[WORD_X] = '0;
      cancel_wanted = 1'b1;
      cancel_wanted_all = 1'b1;
      settle();
      model.wakes.delete();
    end
  endtask

  task automatic quarantine_cases();
    request_t request;
    egress_pct = 100;

    // a waiter's own agent: it leaves and the handover skips it
    model.memory[WORD_X] = lock_word(1);
    void'(issue(SYNC_LOCK_ACQUIRE, 2, WORD_X));
    void'(issue(SYNC_LOCK_ACQUIRE, 3, WORD_X));
    run(6);
    quarantine[2] = 1'b1;
    run(4);
    expect_wakes("quarantined waiter", '{2}, STATUS_ERROR);
    void'(issue(SYNC_LOCK_RELEASE, 1, WORD_X));
    run(6);
    expect_wakes("handover skips the quarantined waiter", '{3});
    quarantine = '0;
    model.memory[WORD_X] = '0;
    settle();

    // the holder: its waiters are poisoned, acquirers too, anyone may release
    model.memory[WORD_X] = lock_word(4);
    void'(issue(SYNC_LOCK_ACQUIRE, 5, WORD_X));
    void'(issue(SYNC_LOCK_ACQUIRE, 6, WORD_X));
    run(6);
    quarantine[4] = 1'b1;
    run(8);
    expect_wakes("waiters of a quarantined holder", '{5, 6}, STATUS_POISON);
    request = issue(SYNC_LOCK_ACQUIRE, 7, WORD_X);
    run(4);
    expect_own("acquire of a lock held by a quarantined agent", request, STATUS_POISON, 0);
    request = issue(SYNC_LOCK_RELEASE, 8, WORD_X);
    run(4);
    expect_own("release by another agent", request, STATUS_OK, 1);
    if (model.read(WORD_X) != '0) model.fail("lock of a quarantined holder not freed");
    quarantine = '0;
    settle();

    // the new holder, quarantined while its done answer waits in the wake queue
    egress_pct = 0;
    model.memory[WORD_X] = lock_word(1);
    void'(issue(SYNC_LOCK_ACQUIRE, 2, WORD_X));
    void'(issue(SYNC_LOCK_ACQUIRE, 3, WORD_X));
    void'(issue(SYNC_LOCK_ACQUIRE, 5, WORD_X));
    run(8);
    void'(issue(SYNC_LOCK_RELEASE, 1, WORD_X));
    run(4);
    quarantine[2] = 1'b1;
    run(4);
    egress_pct = 100;
    run(10);
    if (model.wakes.size() != 3 || model.wakes[0].dest != 2 ||
        model.wakes[0].status != STATUS_OK || model.wakes[1].status != STATUS_POISON ||
        model.wakes[2].status != STATUS_POISON) begin
      model.fail("new holder quarantined with its answer queued");
    end
    model.wakes.delete();
    request = issue(SYNC_LOCK_RELEASE, 8, WORD_X);
    run(4);
    expect_own("release of the quarantined new holder's lock", request, STATUS_OK, 1);
    if (model.read(WORD_X) != '0) model.fail("lock of a quarantined new holder not freed");
    quarantine = '0;
    settle();

    // a requester quarantined while its request is still on its way
    model.memory[WORD_Y] = lock_word(1);
    void'(issue(SYNC_LOCK_ACQUIRE, 2, WORD_Y));
    request = issue(SYNC_LOCK_ACQUIRE, 9, WORD_Y, 0, 6);
    run(2);
    quarantine[9] = 1'b1;
    run(8);
    expect_own("chained request of a quarantined agent", request, STATUS_ERROR, 0);
    void'(issue(SYNC_LOCK_RELEASE, 1, WORD_Y));
    run(6);
    expect_wakes("release after a quarantined request", '{2});
    quarantine = '0;
    model.memory[WORD_Y] = '0;
    settle();
    model.wakes.delete();
  endtask

  task automatic poison_cases();
    request_t request;
    egress_pct = 100;

    // release on a poisoned word
    model.memory[WORD_X] = lock_word(1);
    for (int agent = 2; agent <= 4; agent++) void'(issue(SYNC_LOCK_ACQUIRE, agent, WORD_X));
    run(8);
    model.poisoned[WORD_X] = 1'b1;
    request = issue(SYNC_LOCK_RELEASE, 1, WORD_X);
    run(8);
    expect_own("release on a poisoned word", request, STATUS_ERROR, 0);
    expect_wakes("waiters of a poisoned word", '{2, 3, 4}, STATUS_POISON);
    model.poisoned[WORD_X] = 1'b0;

    // final barrier arrival on a poisoned word
    model.memory[WORD_Y]   = '0;
    void'(issue(SYNC_BARRIER_ARRIVE, 1, WORD_Y, 3));
    void'(issue(SYNC_BARRIER_ARRIVE, 2, WORD_Y, 3));
    run(6);
    model.poisoned[WORD_Y] = 1'b1;
    request = issue(SYNC_BARRIER_ARRIVE, 3, WORD_Y, 3);
    run(8);
    expect_own("barrier completion on a poisoned word", request, STATUS_ERROR, 0);
    expect_wakes("barrier waiters of a poisoned word", '{1, 2}, STATUS_POISON);
    model.poisoned[WORD_Y] = 1'b0;

    // reserved bits written by a plain store
    model.memory[WORD_X]   = lock_word(1);
    void'(issue(SYNC_LOCK_ACQUIRE, 5, WORD_X));
    run(4);
    model.memory[WORD_X] = 64'h100 | lock_word(1);
    request = issue(SYNC_LOCK_RELEASE, 1, WORD_X);
    run(6);
    expect_own("release on a malformed word", request, STATUS_ERROR, 0);
    expect_wakes("waiter of a malformed word", '{5}, STATUS_POISON);
    model.memory[WORD_Y] = '0;
    void'(issue(SYNC_BARRIER_ARRIVE, 1, WORD_Y, 3));
    void'(issue(SYNC_BARRIER_ARRIVE, 2, WORD_Y, 3));
    run(6);
    model.memory[WORD_Y] = 64'h2_0000_0000 | model.read(WORD_Y);
    request = issue(SYNC_BARRIER_ARRIVE, 3, WORD_Y, 3);
    run(6);
    expect_own("final arrival on a malformed word", request, STATUS_ERROR, 0);
    expect_wakes("barrier waiters of a malformed word", '{1, 2}, STATUS_POISON);

    // a plain store frees a lock with waiters
    model.memory[WORD_Z] = lock_word(1);
    void'(issue(SYNC_LOCK_ACQUIRE, 2, WORD_Z));
    void'(issue(SYNC_LOCK_ACQUIRE, 3, WORD_Z));
    run(6);
    model.memory[WORD_Z] = '0;
    request = issue(SYNC_LOCK_ACQUIRE, 4, WORD_Z);
    run(6);
    expect_wakes("acquire hands a freed lock to the head waiter", '{2});
    model.memory[WORD_Z] = '0;
    request = issue(SYNC_LOCK_RELEASE, 6, WORD_Z);
    run(6);
    expect_own("release of a free lock", request, STATUS_ERROR, 0);
    expect_wakes("release error still hands the lock on", '{3});
    void'(issue(SYNC_LOCK_RELEASE, 3, WORD_Z));
    void'(issue(SYNC_LOCK_RELEASE, 4, WORD_Z));
    settle();
    model.memory.delete();
    model.wakes.delete();
  endtask

  // Reset with waiters parked, then a request in the first cycle after reset
  task automatic reset_cases();
    request_t request;
    egress_pct = 0;
    model.memory[WORD_X] = lock_word(1);
    for (int agent = 2; agent <= 5; agent++) void'(issue(SYNC_LOCK_ACQUIRE, agent, WORD_X));
    run(10);
    @(negedge clk);
    rst_n = 1'b0;
    #2;
    if (rsp_valid !== 1'b0 || occupancy !== '0) model.fail("reset left answers or entries");
    apply_reset();
    egress_pct = 100;
    request = issue(SYNC_LOCK_ACQUIRE, 6, WORD_X);
    run(4);
    expect_own("first request after reset", request, STATUS_OK, 0, 1);
    if (occupancy != 1) model.fail("waiters kept across reset");
    void'(issue(SYNC_LOCK_RELEASE, 1, WORD_X));
    run(6);
    expect_wakes("only the new waiter is answered after reset", '{6});
    settle();
    model.memory.delete();
  endtask

  // A release error followed, 1 to ALU_FWD_DEPTH + 1 cycles later, by a request on the
  // same word, which must find the word that the error left unchanged. First a free
  // lock without waiters, then a lock held by agent 1 with agent 5 parked on it.
  task automatic release_error_forward();
    request_t failed;
    request_t follower;
    egress_pct = 100;
    for (int spacing = 1; spacing <= ALU_FWD_DEPTH + 1; spacing++) begin
      model.memory[WORD_X] = '0;
      failed = issue(SYNC_LOCK_RELEASE, 1, WORD_X);
      follower = issue(SYNC_LOCK_ACQUIRE, 2, WORD_X, 0, spacing + 1);
      run(spacing + 6);
      if (follower.exec_at != failed.exec_at + spacing) model.fail("acquire not at its spacing");
      expect_own("release of a free lock without waiters", failed, STATUS_ERROR, 0);
      expect_own("acquire behind a release error", follower, STATUS_OK, 1);
      if (model.own[follower.trk].result != done_result('0)) begin
        model.fail($sformatf("acquire %0d cycles behind a release error found %h", spacing,
                             model.own[follower.trk].result));
      end
      void'(issue(SYNC_LOCK_RELEASE, 2, WORD_X));
      settle();

      model.memory[WORD_X] = lock_word(1);
      void'(issue(SYNC_LOCK_ACQUIRE, 5, WORD_X));
      run(6);
      failed = issue(SYNC_LOCK_RELEASE, 16, WORD_X);
      follower = issue(SYNC_LOCK_RELEASE, 1, WORD_X, 0, spacing + 1);
      run(spacing + 6);
      if (follower.exec_at != failed.exec_at + spacing) model.fail("release not at its spacing");
      expect_own("release of a lock held by another agent", failed, STATUS_ERROR, 0);
      expect_own("holder's release behind a release error", follower, STATUS_OK, 1);
      if (model.own[follower.trk].result != done_result(lock_word(1))) begin
        model.fail($sformatf("release %0d cycles behind a release error found %h", spacing,
                             model.own[follower.trk].result));
      end
      expect_wakes("handover behind a release error", '{5});
      if (model.read(WORD_X) != lock_word(5)) model.fail("lock not handed to agent 5");
      void'(issue(SYNC_LOCK_RELEASE, 5, WORD_X));
      settle();
      model.wakes.delete();
    end
    model.memory.delete();
  endtask

  // Random traffic on three words with backpressure, cancels, quarantines and stores
  task automatic random_traffic(int requests, int min_gap = 2);
    word_addr_t words[3];
    words = '{WORD_X, WORD_Y, WORD_Z};
    for (int index = 0; index < requests; index++) begin
      int         pick;
      word_addr_t addr;
      egress_pct = $urandom_range(20, 100);
      pick = $urandom_range(99);
      addr = words[$urandom_range(2)];
      if (pick < 35) begin
        void'(issue(SYNC_LOCK_ACQUIRE, $urandom_range(AGENTS - 1), addr, 0, $urandom_range(min_gap, 4)));
      end else if (pick < 60) begin
        int holder;
        holder = int'(model.read(addr) [7:0]) - 1;
        if (holder < 0 || $urandom_range(9) == 0) holder = $urandom_range(AGENTS - 1);
        void'(issue(SYNC_LOCK_RELEASE, holder, addr, 0, $urandom_range(min_gap, 4)));
      end else if (pick < 85) begin
        void'(issue(
            SYNC_BARRIER_ARRIVE,
            $urandom_range(
                AGENTS - 1
            ),
            words[0] + 45'd16,
            $urandom_range(
                1, 6
            ),
            $urandom_range(
                min_gap, 4)
        ));
      end else if (pick < 88) begin
        if (!cancel_wanted) begin
          cancel_wanted = 1'b1;
          cancel_wanted_all = $urandom_range(3) == 0;
          cancel_wanted_addr = addr;
        end
      end else if (pick < 91) begin
        quarantine[$urandom_range(AGENTS-1)] = 1'b1;
      end else if (pick < 94) begin
        quarantine = '0;
      end else if (pick < 96) begin
        model.poisoned[addr] = $urandom_range(1);
      end else if (pick < 98) begin
        model.memory[addr] = $urandom_range(1) ? '0 : word_t'($urandom_range(AGENTS + 2));
      end else begin
        high_water_clear = 1'b1;
      end
      run($urandom_range(0, 2));
    end
    quarantine = '0;
    cancel_wanted = 1'b1;
    cancel_wanted_all = 1'b1;
    settle();
  endtask

  string test_name;

  initial begin
    model = new();
    next_trk = '0;
    next_txn = '0;
    egress_pct = 100;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sync_all";
    apply_reset();
    @(negedge clk);
    case (test_name)
      "sync_lock": lock_handover();
      "sync_barrier": barrier_generations();
      "sync_full": begin
        table_full();
        one_free_entry();
      end
      "sync_cancel": begin
        cancels();
        cancel_around_handover();
      end
      "sync_quarantine": quarantine_cases();
      "sync_poison": poison_cases();
      "sync_reset": reset_cases();
      "sync_random": random_traffic(3000);
      "sync_rate": begin
        barrier_per_cycle();
        handover_per_cycle();
        park_after_pop();
      end
      "sync_window": begin
        removal_around_handovers(0);
        removal_around_handovers(1);
      end
      "sync_random_fast": random_traffic(3000, 1);
      "sync_release_forward": release_error_forward();
      default: begin
        $display("unknown test %s", test_name);
        model.errors++;
      end
    endcase
    if (model.errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, model.errors);
    $finish;
  end

endmodule
