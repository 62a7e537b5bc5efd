// Transaction-level reference model of the waiter table, for tb_sync_model

package sync_ref_pkg;

  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_sync_pkg::*;

  // waiter table entries per build
  localparam int REF_WAITERS = (AGENTS == 128) ? 128 : (TRACKERS == 16) ? 16 : 64;

  localparam int QUIET_LIMIT = 16;

  typedef enum int {
    WRITE_NONE,
    WRITE_KEEP,
    WRITE_VALUE
  } write_rule_e;

  typedef enum int {
    CANCEL_AS_SEEN,
    CANCEL_BEFORE_EXEC,
    CANCEL_AFTER_EXEC
  } cancel_order_e;

  // expected outcome of one executed request
  typedef struct {
    bit          answer;
    status_e     status;
    word_t       result;
    write_rule_e write_rule;
    word_t       word;
    word_t       old_word;
  } expect_t;

  typedef struct {
    longint unsigned seq;
    word_addr_t      addr;
    agent_t          agent;
    txn_t            txn;
    bit              lock;
    agent_t          holder;
    word_t           found;
    bit              ready;
    status_e         status;
    word_t           result;
    longint          ready_min;
    longint          ready_max;
  } waiter_t;

  typedef struct {
    int         cause;
    agent_t     agent;
    txn_t       txn;
    word_addr_t addr;
  } err_t;

  typedef struct {
    longint park;
    longint wake;
    longint not_queued;
    longint release_error;
    longint cancel;
    longint quarantine;
    longint poison;
  } counts_t;

  class sync_ref;
    string           name;
    waiter_t         waiters      [$];
    longint unsigned next_seq;
    counts_t         counts;
    err_t            errors       [$];
    int              high_water;
    expect_t         last_outcome;

    // a cancel held back and applied around the execution of one tracker's request
    cancel_order_e   cancel_order;
    trk_t            cancel_trk;
    bit              cancel_all;
    word_addr_t      cancel_addr;
    bit              cancel_done;
    bit              cancel_seen;
    bit              exec_seen;

    function new(string name);
      this.name = name;
      counts = '{default: 0};
      next_seq = 0;
      high_water = 0;
      cancel_order = CANCEL_AS_SEEN;
      cancel_done = 1'b0;
      cancel_seen = 1'b0;
      exec_seen = 1'b0;
    endfunction

    function sync_ref copy(string name);
      sync_ref other;
      other = new(name);
      other.waiters = waiters;
      other.next_seq = next_seq;
      other.counts = counts;
      other.errors = errors;
      other.high_water = high_water;
      other.last_outcome = last_outcome;
      other.cancel_order = cancel_order;
      other.cancel_trk = cancel_trk;
      other.cancel_all = cancel_all;
      other.cancel_addr = cancel_addr;
      other.cancel_done = cancel_done;
      other.cancel_seen = cancel_seen;
      other.exec_seen = exec_seen;
      return other;
    endfunction

    // Reset drops every waiter without an answer
    function void reset();
      waiters.delete();
      errors.delete();
      high_water = 0;
    endfunction

    function int taken();
      return waiters.size();
    endfunction

    function int parked_on(word_addr_t addr);
      int count = 0;
      foreach (waiters[i]) if (!waiters[i].ready && waiters[i].addr == addr) count++;
      return count;
    endfunction

    function int ready_count();
      int count = 0;
      foreach (waiters[i]) if (waiters[i].ready) count++;
      return count;
    endfunction

    // a parked lock waiter of the agent whose recorded holder is the agent itself
    function bit waits_on_own_lock(agent_t agent);
      foreach (waiters[i]) begin
        if (!waiters[i].ready && waiters[i].lock && waiters[i].agent == agent &&
            waiters[i].holder == agent)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function void make_ready(int index, status_e status, word_t result, longint ready_min,
                             longint ready_max);
      waiters[index].ready = 1'b1;
      waiters[index].status = status;
      waiters[index].result = result;
      waiters[index].ready_min = ready_min;
      waiters[index].ready_max = ready_max;
    endfunction

    function int head_of(word_addr_t addr);
      foreach (waiters[i]) if (!waiters[i].ready && waiters[i].addr == addr) return i;
      return -1;
    endfunction

    // Hand the lock to the head waiter and record it as holder for the rest
    function word_t hand_over(word_addr_t addr, longint cycle);
      int    head;
      word_t word;
      head = head_of(addr);
      make_ready(head, STATUS_OK, {1'b1, waiters[head].found[62:0]}, cycle, cycle + 1);
      word = word_t'(waiters[head].agent) + 1;
      foreach (waiters[i]) begin
        if (!waiters[i].ready && waiters[i].addr == addr && waiters[i].lock)
          waiters[i].holder = waiters[head].agent;
      end
      return word;
    endfunction

    // Park the request, or answer it not queued when the table is full
    function void park_or_not(ref expect_t outcome, input word_addr_t addr, agent_t agent,
                              txn_t txn, bit lock, agent_t holder, word_t old_word);
      waiter_t waiter;
      if (waiters.size() >= REF_WAITERS) begin
        outcome.answer = 1'b1;
        outcome.status = STATUS_OK;
        outcome.result = {1'b0, old_word[62:0]};
        counts.not_queued++;
        return;
      end
      waiter.ready = 1'b0;
      waiter.status = STATUS_OK;
      waiter.result = '0;
      waiter.ready_min = 0;
      waiter.ready_max = 0;
      waiter.seq = next_seq++;
      waiter.addr = addr;
      waiter.agent = agent;
      waiter.txn = txn;
      waiter.lock = lock;
      waiter.holder = holder;
      waiter.found = old_word;
      waiters.push_back(waiter);
      counts.park++;
      outcome.answer = 1'b0;
    endfunction

    function void log_error(sync_err_e cause, agent_t agent, txn_t txn, word_addr_t addr);
      errors.push_back('{cause: int'(cause), agent: agent, txn: txn, addr: addr});
    endfunction

    function void poison_waiters(word_addr_t addr, longint cycle);
      foreach (waiters[i]) begin
        if (!waiters[i].ready && waiters[i].addr == addr) begin
          make_ready(i, STATUS_POISON, '0, cycle, cycle + 1);
          counts.poison++;
        end
      end
    endfunction

    function bit lock_malformed(word_t word);
      return word[63:8] != '0 || int'(word[7:0]) > AGENTS;
    endfunction

    function bit barrier_malformed(word_t word);
      return word[63:33] != '0;
    endfunction

    function expect_t exec(trk_t trk, sync_op_e op, agent_t agent, txn_t txn,
                           barrier_count_t participants, word_addr_t addr, word_t old_word,
                           bit old_poison, agent_vec_t quarantined, longint cycle);
      expect_t outcome;
      if (cancel_order == CANCEL_BEFORE_EXEC && !cancel_done && trk == cancel_trk) begin
        apply_cancel(cancel_all, cancel_addr, cycle - 3, cycle + 6);
        cancel_done = 1'b1;
      end
      outcome =
          decide(op, agent, txn, participants, addr, old_word, old_poison, quarantined, cycle);
      if (cancel_order == CANCEL_AFTER_EXEC && !cancel_done && trk == cancel_trk) begin
        if (cancel_seen) begin
          apply_cancel(cancel_all, cancel_addr, cycle - 3, cycle + 6);
          cancel_done = 1'b1;
        end else begin
          exec_seen = 1'b1;
        end
      end
      return outcome;
    endfunction

    function expect_t decide(sync_op_e op, agent_t agent, txn_t txn, barrier_count_t participants,
                             word_addr_t addr, word_t old_word, bit old_poison,
                             agent_vec_t quarantined, longint cycle);
      expect_t        outcome;
      bit             lock_op;
      bit             waiting;
      int             holder_plus_one;
      agent_t         holder;
      barrier_count_t count;
      outcome.result = '0;
      outcome.word = '0;
      outcome.old_word = old_word;
      outcome.answer = 1'b1;
      outcome.status = STATUS_OK;
      outcome.write_rule = WRITE_KEEP;
      lock_op = op != SYNC_BARRIER_ARRIVE;

      // precedence cases
      if (quarantined[agent]) begin
        outcome.status = STATUS_ERROR;
        outcome.write_rule = WRITE_NONE;
        log_error(SYNC_ERR_QUARANTINED, agent, txn, addr);
        return outcome;
      end
      if (old_poison || (lock_op && lock_malformed(
              old_word
          )) || (!lock_op && barrier_malformed(
              old_word
          ))) begin
        outcome.status = STATUS_ERROR;
        outcome.write_rule = WRITE_NONE;
        log_error(old_poison ? SYNC_ERR_POISON : SYNC_ERR_MALFORMED, agent, txn, addr);
        poison_waiters(addr, cycle);
        return outcome;
      end

      waiting = head_of(addr) >= 0;
      holder_plus_one = int'(old_word[7:0]);
      holder = agent_t'(holder_plus_one - 1);
      count = old_word[31:0];

      case (op)
        SYNC_LOCK_ACQUIRE: begin
          if (holder_plus_one == 0 && !waiting) begin
            outcome.result = {1'b1, old_word[62:0]};
            outcome.write_rule = WRITE_VALUE;
            outcome.word = word_t'(agent) + 1;
          end else if (holder_plus_one == 0) begin
            outcome.write_rule = WRITE_VALUE;
            outcome.word = hand_over(addr, cycle);
            park_or_not(outcome, addr, agent, txn, 1'b1, agent_t'(outcome.word - 1), old_word);
          end else if (quarantined[holder]) begin
            outcome.status = STATUS_POISON;
            log_error(SYNC_ERR_HOLDER, agent, txn, addr);
          end else begin
            park_or_not(outcome, addr, agent, txn, 1'b1, holder, old_word);
          end
        end

        SYNC_LOCK_RELEASE: begin
          if (holder_plus_one != 0 && (holder == agent || quarantined[holder])) begin
            outcome.result = {1'b1, old_word[62:0]};
            outcome.write_rule = WRITE_VALUE;
            outcome.word = waiting ? hand_over(addr, cycle) : '0;
          end else begin
            outcome.status = STATUS_ERROR;
            counts.release_error++;
            log_error(SYNC_ERR_RELEASE, agent, txn, addr);
            if (holder_plus_one == 0 && waiting) begin
              outcome.write_rule = WRITE_VALUE;
              outcome.word = hand_over(addr, cycle);
            end
          end
        end

        default: begin
          if (participants == 0 || count >= participants) begin
            outcome.status = STATUS_ERROR;
            log_error(SYNC_ERR_BARRIER, agent, txn, addr);
          end else if (count + 1 < participants) begin
            outcome.write_rule = WRITE_VALUE;
            outcome.word = {old_word[63:32], count + barrier_count_t'(1)};
            park_or_not(outcome, addr, agent, txn, 1'b0, '0, old_word);
          end else begin
            outcome.result = {1'b1, old_word[62:0]};
            outcome.write_rule = WRITE_VALUE;
            outcome.word = {old_word[63:33], !old_word[32], 32'd0};
            foreach (waiters[i]) begin
              if (!waiters[i].ready && waiters[i].addr == addr)
                make_ready(i, STATUS_OK, {1'b1, waiters[i].found[62:0]}, cycle, cycle + 1);
            end
          end
        end
      endcase
      return outcome;
    endfunction

    function void apply_cancel(bit all, word_addr_t addr, longint ready_min, longint ready_max);
      foreach (waiters[i]) begin
        if (!waiters[i].ready && (all || waiters[i].addr == addr)) begin
          make_ready(i, STATUS_ERROR, '0, ready_min, ready_max);
          counts.cancel++;
        end
      end
    endfunction

    // A cancel takes effect at its handshake, unless this model holds it back until the
    // execution it is placed after
    function void cancel(bit all, word_addr_t addr, longint cycle);
      if (cancel_order == CANCEL_AS_SEEN) begin
        apply_cancel(all, addr, cycle, cycle + 2);
      end else if (!cancel_done) begin
        if (cancel_order == CANCEL_BEFORE_EXEC || exec_seen) begin
          apply_cancel(cancel_all, cancel_addr, cycle, cycle + 2);
          cancel_done = 1'b1;
        end else begin
          cancel_seen = 1'b1;
        end
      end
    endfunction

    function void quarantine(agent_t agent, longint cycle);
      foreach (waiters[i]) begin
        if (waiters[i].ready) continue;
        if (waiters[i].agent == agent) begin
          make_ready(i, STATUS_ERROR, '0, cycle, cycle + 2);
          counts.quarantine++;
        end else if (waiters[i].lock && waiters[i].holder == agent) begin
          make_ready(i, STATUS_POISON, '0, cycle, cycle + 2);
          counts.poison++;
        end
      end
    endfunction

    function void note_high_water();
      if (waiters.size() > high_water) high_water = waiters.size();
    endfunction

    function void clear_high_water();
      high_water = waiters.size();
    endfunction

    // An answer offered by the wake queue in this cycle, new at its output
    function string check_offer(rsp_t rsp, longint cycle);
      int found = -1;
      foreach (waiters[i]) begin
        if (waiters[i].agent == rsp.dest && waiters[i].txn == rsp.txn) found = i;
      end
      if (found < 0)
        return $sformatf("wake answer to agent %0d txn %0d, which has no entry", rsp.dest, rsp.txn);
      if (!waiters[found].ready)
        return $sformatf(
            "wake answer to agent %0d txn %0d, which is still parked", rsp.dest, rsp.txn
        );
      if (waiters[found].ready_min >= cycle)
        return $sformatf(
            "wake answer to agent %0d txn %0d offered in the cycle it was made ready",
            rsp.dest,
            rsp.txn
        );
      foreach (waiters[i]) begin
        if (waiters[i].ready && waiters[i].ready_max < cycle && waiters[i].seq < waiters[found].seq)
          return $sformatf(
              "wake answer to agent %0d txn %0d offered ahead of older ready agent %0d txn %0d",
              rsp.dest,
              rsp.txn,
              waiters[i].agent,
              waiters[i].txn
          );
      end
      if (rsp.op != RSP_AMO_RESULT || rsp.home_id != '0 || rsp.credit_class != CLASS_READ ||
          rsp.grant != GRANT_I)
        return $sformatf(
            "wake answer to agent %0d txn %0d: op %0d home_id %0d class %0d grant %0d",
            rsp.dest,
            rsp.txn,
            rsp.op,
            rsp.home_id,
            rsp.credit_class,
            rsp.grant
        );
      if (rsp.status != waiters[found].status || rsp.result != waiters[found].result)
        return $sformatf(
            "wake answer to agent %0d txn %0d: status %0d result %h, expected status %0d result %h",
            rsp.dest,
            rsp.txn,
            rsp.status,
            rsp.result,
            waiters[found].status,
            waiters[found].result
        );
      return "";
    endfunction

    // whether an answer made ready before this cycle is owed at the output
    function string owed_answer(longint cycle, longint since);
      foreach (waiters[i]) begin
        if (waiters[i].ready && waiters[i].ready_max < cycle - since)
          return $sformatf(
              "no wake answer offered in cycle %0d, agent %0d txn %0d is ready",
              cycle,
              waiters[i].agent,
              waiters[i].txn
          );
      end
      return "";
    endfunction

    function void take(agent_t agent, txn_t txn);
      foreach (waiters[i]) begin
        if (waiters[i].ready && waiters[i].agent == agent && waiters[i].txn == txn) begin
          if (waiters[i].status == STATUS_OK) counts.wake++;
          waiters.delete(i);
          return;
        end
      end
    endfunction

    function string check_error(sync_err_t seen);
      err_t expected;
      if (errors.size() == 0)
        return $sformatf(
            "error log event cause %0d agent %0d txn %0d, none expected",
            seen.cause,
            seen.agent,
            seen.txn
        );
      expected = errors.pop_front();
      if (int'(seen.cause) != expected.cause || seen.agent != expected.agent ||
          seen.txn != expected.txn || seen.addr != expected.addr)
        return $sformatf(
            "error log event cause %0d agent %0d txn %0d addr %h, expected cause %0d agent %0d txn %0d addr %h",
            seen.cause,
            seen.agent,
            seen.txn,
            seen.addr,
            expected.cause,
            expected.agent,
            expected.txn,
            expected.addr
        );
      return "";
    endfunction

  endclass

endpackage
