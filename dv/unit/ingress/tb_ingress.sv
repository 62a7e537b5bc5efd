// Unit testbench for lhn_ingress

module tb_ingress;
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;

  localparam int CLASSES = 2;

  // Stated latencies: a tracker freed in cycle c counts from c+3, and a grant decided in
  // cycle d is on the response port from d+1. An owed credit that can be granted waits
  // at most this many cycles with the output register empty.
  localparam int FREE_LATENCY = 3;
  localparam int GRANT_WAIT_MAX = 3;
  // Read credits granted and not yet used, at most one per eight trackers
  localparam int READ_GRANTS_MAX = TRACKERS / 8;

  logic       clk;
  logic       rst_n;
  logic       req_valid;
  logic       req_ready;
  req_msg_t   req_msg;
  logic       dir_ing_init_done;
  agent_vec_t ras_ing_quarantine;
  trk_vec_t   trk_ing_free;
  logic       ing_alloc_valid;
  trk_t       ing_alloc_id;
  req_t       ing_alloc_req;
  logic       ing_egr_rsp_valid;
  logic       egr_ing_rsp_ready;
  rsp_t       ing_egr_rsp;
  logic       ing_ras_evt_valid;
  evt_t       ing_ras_evt;
  evt_count_t ing_ras_evt_count;

  lhn_ingress dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .req_valid         (req_valid),
      .req_ready         (req_ready),
      .req_msg           (req_msg),
      .dir_ing_init_done (dir_ing_init_done),
      .ras_ing_quarantine(ras_ing_quarantine),
      .ras_watchdog_tick (1'b0),
      .trk_ing_free      (trk_ing_free),
      .ing_alloc_valid   (ing_alloc_valid),
      .ing_alloc_id      (ing_alloc_id),
      .ing_alloc_req     (ing_alloc_req),
      .ing_egr_rsp_valid (ing_egr_rsp_valid),
      .egr_ing_rsp_ready (egr_ing_rsp_ready),
      .ing_egr_rsp       (ing_egr_rsp),
      .ing_ras_evt_valid (ing_ras_evt_valid),
      .ing_ras_evt       (ing_ras_evt),
      .ing_ras_evt_count (ing_ras_evt_count)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Everything seen at the ports in one cycle
  typedef struct {
    longint     index;
    bit         in_reset;
    bit         init_done;
    agent_vec_t quarantine;
    bit         req_valid;
    bit         req_ready;
    req_msg_t   req_msg;
    trk_vec_t   free;
    bit         alloc_valid;
    trk_t       alloc_id;
    req_t       alloc_req;
    bit         rsp_valid;
    bit         rsp_ready;
    rsp_t       rsp;
    bit         evt_valid;
    evt_t       evt;
  } cycle_record_t;

  // Reference model. It keeps the trackers, owed and held credits and the expected
  // response order, and decides every request from the rules. A grant is taken from the
  // port in the cycle after its decision and applied before the request of that cycle.
  class ingress_model;
    bit       busy                          [TRACKERS];
    bit       writeback                     [TRACKERS];
    longint   free_at                       [TRACKERS];
    int       owed                          [ CLASSES] [AGENTS];
    int       held                          [ CLASSES] [AGENTS];
    rsp_t     expected_rsp                  [       $];
    bit       i1_valid;
    req_msg_t i1_msg;
    bit       evt_expected;
    evt_t     evt_wanted;
    int       grant_wait;
    int       errors;
    longint   cycle;

    // allocation seen in the last process call, for the testbench
    bit       alloc_seen;
    trk_t     alloc_id_seen;
    req_t     alloc_req_seen;

    // counts
    int       allocs;
    int       credited_allocs;
    int       retries                       [ CLASSES];
    int       reserve_retries;
    int       reads_held_back;
    int       grants                        [ CLASSES];
    int       header_drops;
    int       payload_retries;
    int       misuses;
    int       quarantine_errors;
    int       releases;
    int       reclaims;
    int       writeback_grant_ahead_of_read;

    // Credit class as the specification lists it: the writebacks and Evict are the
    // writeback class, every other request the read class
    function credit_class_e opcode_class(req_op_e op);
      return int'(op) inside {3, 4, 5} ? CLASS_WRITEBACK : CLASS_READ;
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 10) $display("[%0d] ERROR %s", cycle, message);
    endfunction

    function void clear();
      for (int entry = 0; entry < TRACKERS; entry++) begin
        busy[entry]      = 1'b0;
        writeback[entry] = 1'b0;
        free_at[entry]   = 0;
      end
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        for (int agent = 0; agent < AGENTS; agent++) begin
          owed[class_index][agent] = 0;
          held[class_index][agent] = 0;
        end
      end
      expected_rsp.delete();
      i1_valid     = 1'b0;
      evt_expected = 1'b0;
      grant_wait   = 0;
    endfunction

    function bit tracker_free(int entry, longint at_cycle);
      return !busy[entry] && free_at[entry] <= at_cycle;
    endfunction

    function int held_total();
      int total;
      total = 0;
      for (int agent = 0; agent < AGENTS; agent++) total += held[0][agent] + held[1][agent];
      return total;
    endfunction

    function int available(longint at_cycle);
      int total;
      total = 0;
      for (int entry = 0; entry < TRACKERS; entry++) total += int'(tracker_free(entry, at_cycle));
      return total - held_total();
    endfunction

    function int writebacks_in_flight(longint at_cycle);
      int total;
      total = 0;
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (writeback[entry] && !tracker_free(entry, at_cycle)) total++;
      end
      return total;
    endfunction

    function int read_held_total();
      int total;
      total = 0;
      for (int agent = 0; agent < AGENTS; agent++) total += held[CLASS_READ][agent];
      return total;
    endfunction

    function bit owed_any(int class_index);
      for (int agent = 0; agent < AGENTS; agent++) if (owed[class_index][agent] != 0) return 1'b1;
      return 1'b0;
    endfunction

    // READ may leave the pool only while the reserve still holds afterwards
    function bit read_room(int free_count, int writebacks);
      int reserve;
      reserve = WB_RESERVE - writebacks;
      if (reserve < 0) reserve = 0;
      return free_count >= 1 && free_count - 1 >= reserve;
    endfunction

    function void tracker_freed(int entry, longint at_cycle);
      if (!busy[entry]) fail($sformatf("testbench frees idle tracker %0d", entry));
      busy[entry]    = 1'b0;
      free_at[entry] = at_cycle + FREE_LATENCY;
    endfunction

    function void expect_event(evt_kind_e kind, req_t request, logic [1:0] detail);
      evt_expected      = 1'b1;
      evt_wanted        = '0;
      evt_wanted.kind   = kind;
      evt_wanted.agent  = request.src;
      evt_wanted.line   = request.addr[ADDR_W-1:LINE_OFFSET_W];
      evt_wanted.detail = detail;
      evt_wanted.syndrome = 8'(request.txn);
    endfunction

    function void push_response(rsp_op_e op, req_t request, status_e status,
                                credit_class_e credit_class);
      rsp_t response;
      response              = '0;
      response.op           = op;
      response.dest         = request.src;
      response.txn          = request.txn;
      response.status       = status;
      response.credit_class = credit_class;
      expected_rsp.push_back(response);
    endfunction

    // Cycle d from its own record and the next one
    function void process(cycle_record_t now, cycle_record_t next);
      bit            loaded;
      bit            grant;
      int            free_count;
      int            writebacks;
      bit            eligible;
      bit            expect_alloc;
      bit            reclaim_allowed;
      req_t          request;
      credit_class_e request_class;
      int            granted_agent;
      credit_class_e granted_class;

      alloc_seen    = 1'b0;
      granted_agent = -1;
      granted_class = CLASS_READ;
      cycle         = now.index;

      // Quarantined agents lose their owed credits at once
      for (int agent = 0; agent < AGENTS; agent++) begin
        if (now.quarantine[agent]) begin
          owed[0][agent] = 0;
          owed[1][agent] = 0;
        end
      end

      // Grant of this cycle
      free_count = available(cycle);
      writebacks = writebacks_in_flight(cycle);
      loaded = next.rsp_valid && (!now.rsp_valid || now.rsp_ready);
      grant = loaded && next.rsp.op == RSP_CREDIT_GRANT;
      eligible = !now.rsp_valid && free_count >= 1 && (
          owed_any(CLASS_WRITEBACK) || (owed_any(CLASS_READ) && read_room(free_count, writebacks)
          && read_held_total() < READ_GRANTS_MAX));
      if (grant) begin
        rsp_t          shape;
        int            agent;
        credit_class_e grant_class;
        agent              = int'(next.rsp.dest);
        grant_class        = next.rsp.credit_class;
        shape              = '0;
        shape.op           = RSP_CREDIT_GRANT;
        shape.dest         = next.rsp.dest;
        shape.credit_class = grant_class;
        if (next.rsp !== shape) fail($sformatf("grant with stray fields %p", next.rsp));
        if (agent >= AGENTS) begin
          fail($sformatf("grant to agent %0d", agent));
        end else begin
          if (owed[grant_class][agent] == 0) begin
            fail($sformatf("grant %s to agent %0d, which is owed none", grant_class.name(), agent));
          end
          if (now.quarantine[agent]) fail($sformatf("grant to quarantined agent %0d", agent));
          if (free_count < 1) fail("grant without an available tracker");
          if (grant_class == CLASS_READ) begin
            if (owed_any(CLASS_WRITEBACK)) fail("READ grant while a writeback credit is owed");
            if (!read_room(free_count, writebacks)) fail("READ grant broke the reserve");
            if (read_held_total() >= READ_GRANTS_MAX) begin
              fail($sformatf("READ grant with %0d read credits held", read_held_total()));
            end
          end else if (owed_any(CLASS_READ)) begin
            writeback_grant_ahead_of_read++;
          end
          if (owed[grant_class][agent] > 0) owed[grant_class][agent]--;
          granted_agent = agent;
          granted_class = grant_class;
        end
        grants[grant_class]++;
        free_count--;
        grant_wait = 0;
      end else if (eligible) begin
        grant_wait++;
        if (grant_wait > GRANT_WAIT_MAX) fail("an owed credit waits with a tracker available");
      end else begin
        grant_wait = 0;
      end

      // Request decided in this cycle
      expect_alloc    = 1'b0;
      reclaim_allowed = !(i1_valid && i1_msg.req.credit_used);
      evt_expected    = 1'b0;
      request         = i1_msg.req;
      request_class   = opcode_class(request.op);
      if (i1_valid) begin
        bit header_parity_ok;
        bit opcode_ok;
        bit agent_ok;
        bit payload_ok;
        bit holds_credit;
        header_parity_ok = i1_msg.header_parity == req_header_parity(request);
        opcode_ok = int'(request.op) <= 10;
        agent_ok = int'(request.src) < AGENTS;
        payload_ok = i1_msg.payload_parity == req_payload_parity(request);
        holds_credit = agent_ok && request.credit_used && held[request_class][request.src] > 0;
        if (!(header_parity_ok && opcode_ok && agent_ok)) begin
          header_drops++;
          expect_event(EVT_REQ_HEADER_PARITY, request,
                       !header_parity_ok ? 2'd0 : !opcode_ok ? 2'd1 : 2'd2);
        end else begin
          if (!payload_ok) expect_event(EVT_REQ_PAYLOAD_PARITY, request, 2'd0);
          if (holds_credit && (now.quarantine[request.src] || !payload_ok)) begin
            held[request_class][request.src]--;
            releases++;
          end
          if (now.quarantine[request.src]) begin
            quarantine_errors++;
            if (payload_ok) expect_event(EVT_REQ_QUARANTINED, request, 2'd0);
            push_response(RSP_COMP, request, STATUS_ERROR, CLASS_READ);
          end else if (!payload_ok) begin
            payload_retries++;
            retries[request_class]++;
            owed[request_class][request.src]++;
            push_response(RSP_RETRY, request, STATUS_OK, request_class);
          end else if (holds_credit) begin
            held[request_class][request.src]--;
            expect_alloc = 1'b1;
            credited_allocs++;
          end else begin
            bit room;
            if (request.credit_used) begin
              misuses++;
              expect_event(EVT_CREDIT_MISUSE, request, 2'd0);
            end
            if (request_class == CLASS_WRITEBACK) room = free_count >= 1;
            else room = read_room(free_count, writebacks);
            if (room) begin
              expect_alloc = 1'b1;
            end else begin
              reserve_retries++;
              if (free_count >= 1) reads_held_back++;
              retries[request_class]++;
              owed[request_class][request.src]++;
              push_response(RSP_RETRY, request, STATUS_OK, request_class);
            end
          end
        end
      end

      if (now.alloc_valid !== expect_alloc) begin
        fail($sformatf("allocation %0b, expected %0b for %p", now.alloc_valid, expect_alloc, request
             ));
      end else if (expect_alloc) begin
        int entry;
        entry = int'(now.alloc_id);
        if (entry >= TRACKERS || !tracker_free(entry, cycle)) begin
          fail($sformatf("allocation of tracker %0d, which is not free", entry));
        end else begin
          busy[entry]      = 1'b1;
          writeback[entry] = request_class == CLASS_WRITEBACK;
        end
        if (now.alloc_req !== request) fail("allocated request differs from the accepted one");
        allocs++;
        alloc_seen     = 1'b1;
        alloc_id_seen  = now.alloc_id;
        alloc_req_seen = request;
      end

      // A grant takes its tracker ahead of the request, but its credit can only be used
      // by a request decided in a later cycle.
      if (granted_agent >= 0) held[granted_class][granted_agent]++;

      // Reclaim of one held credit of a quarantined agent, READ class first
      if (reclaim_allowed) begin
        bit done;
        done = 1'b0;
        for (int class_index = 0; class_index < CLASSES && !done; class_index++) begin
          for (int agent = 0; agent < AGENTS && !done; agent++) begin
            if (now.quarantine[agent] && held[class_index][agent] > 0) begin
              held[class_index][agent]--;
              reclaims++;
              done = 1'b1;
            end
          end
        end
      end

      // Event, one cycle after the decision
      if (next.evt_valid !== evt_expected) begin
        fail($sformatf(
             "event valid %0b (%s), expected %0b, request %0b op %0d src %0d credit %0b",
             next.evt_valid,
             next.evt.kind.name(),
             evt_expected,
             i1_valid,
             i1_msg.req.op,
             i1_msg.req.src,
             i1_msg.req.credit_used
             ));
      end else if (evt_expected && next.evt !== evt_wanted) begin
        fail($sformatf("event %p, expected %p", next.evt, evt_wanted));
      end

      // Ready: low before the init walk ends, high when nothing is queued or in the pipe
      if (!now.init_done && next.req_ready) fail("request ready before the init walk ended");
      if (now.init_done && expected_rsp.size() == 0 && !i1_valid &&
          !(now.req_valid && now.req_ready) && !next.req_ready) begin
        fail("request ready low with an empty response queue");
      end

      i1_valid = now.req_valid && now.req_ready;
      i1_msg   = now.req_msg;
    endfunction

    // A response leaving the port, other than a grant, must be the next one decided
    function void response_fired(rsp_t response);
      if (response.op == RSP_CREDIT_GRANT) return;
      if (expected_rsp.size() == 0) begin
        fail($sformatf("unexpected response %p", response));
      end else begin
        rsp_t wanted;
        wanted = expected_rsp.pop_front();
        if (response !== wanted) fail($sformatf("response %p, expected %p", response, wanted));
      end
    endfunction
  endclass

  // Requesters on the far side of the port
  typedef struct {
    req_t req;
    bit   credit_used;
    int   due;
  } send_t;

  class agent_pool;
    int     outstanding       [  AGENTS];
    bit     txn_busy          [  AGENTS][int];
    req_t   by_txn            [  AGENTS][int];
    req_t   waiting           [  AGENTS]      [CLASSES] [$];
    int     banked            [  AGENTS]      [CLASSES];
    send_t  send_queue        [       $];
    int     owner_agent       [TRACKERS];
    int     owner_txn         [TRACKERS];
    longint free_due          [TRACKERS];
    line_t  lines             [      ];

    // knobs
    int     outstanding_max;
    int     new_pct;
    int     writeback_pct;
    int     lifetime_min;
    int     lifetime_max;
    int     header_error_pct;
    int     payload_error_pct;
    int     misuse_pct;
    int     resend_delay_max;
    int     resend_delay_min;

    function new();
      lines = new[64];
      foreach (lines[index]) lines[index] = line_t'({$urandom(), $urandom()});
      outstanding_max   = 4;
      new_pct           = 60;
      writeback_pct     = 25;
      lifetime_min      = 5;
      lifetime_max      = 150;
      header_error_pct  = 0;
      payload_error_pct = 0;
      misuse_pct        = 0;
      resend_delay_max  = 10;
      resend_delay_min  = 0;
      clear();
    endfunction

    function void clear();
      for (int agent = 0; agent < AGENTS; agent++) begin
        outstanding[agent] = 0;
        txn_busy[agent].delete();
        by_txn[agent].delete();
        for (int class_index = 0; class_index < CLASSES; class_index++) begin
          waiting[agent][class_index].delete();
          banked[agent][class_index] = 0;
        end
      end
      send_queue.delete();
      for (int entry = 0; entry < TRACKERS; entry++) free_due[entry] = -1;
    endfunction

    function req_t make_request(int agent, req_op_e op);
      req_t request;
      int   txn;
      request = req_t'({
        $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
      });
      do txn = int'($urandom_range(2 ** TXN_W - 1)); while (txn_busy[agent].exists(txn));
      txn_busy[agent][txn] = 1'b1;
      request.op           = op;
      request.src          = agent_t'(agent);
      request.txn          = txn_t'(txn);
      request.credit_used  = 1'b0;
      request.addr         = {lines[$urandom_range(lines.size()-1)], LINE_OFFSET_W'($urandom())};
      by_txn[agent][txn]   = request;
      outstanding[agent]++;
      return request;
    endfunction

    function req_op_e random_op();
      if (int'($urandom_range(99)) < writeback_pct) begin
        return req_op_e'(REQ_WRITEBACK_FULL + $urandom_range(2));
      end
      case ($urandom_range(
          6
      ))
        0: return REQ_READ_SHARED;
        1: return REQ_READ_UNIQUE;
        2: return REQ_CLEAN_UNIQUE;
        3: return REQ_READ_NOSNP;
        4: return REQ_WRITE_NOSNP;
        5: return REQ_SYNC;
        default: return $urandom_range(3) == 0 ? REQ_REDUCE : REQ_ATOMIC;
      endcase
    endfunction

    function void queue_send(int agent, req_t request, bit credit_used, longint now, int delay);
      send_t item;
      item.req             = request;
      item.req.credit_used = credit_used;
      item.credit_used     = credit_used;
      item.due             = int'(now) + delay;
      send_queue.push_back(item);
    endfunction

    function void new_traffic(longint now, agent_vec_t quarantine);
      if (int'($urandom_range(99)) < new_pct) begin
        int agent;
        agent = int'($urandom_range(AGENTS - 1));
        if (outstanding[agent] < outstanding_max) begin
          bit claim;
          claim = int'($urandom_range(999)) < misuse_pct * 10;
          queue_send(agent, make_request(agent, random_op()), claim, now, 0);
        end
      end
    endfunction

    function void finish(int agent, int txn);
      if (txn_busy[agent].exists(txn)) begin
        txn_busy[agent].delete(txn);
        by_txn[agent].delete(txn);
        outstanding[agent]--;
      end
    endfunction

    // Next message for the port, with the injected faults
    function bit next_message(longint now, output req_msg_t msg, output bit header_fault);
      int pick;
      pick = -1;
      for (int index = 0; index < send_queue.size(); index++) begin
        if (send_queue[index].due <= now) begin
          pick = index;
          break;
        end
      end
      header_fault = 1'b0;
      if (pick < 0) return 1'b0;
      msg.req = send_queue[pick].req;
      send_queue.delete(pick);
      msg.header_parity  = req_header_parity(msg.req);
      msg.payload_parity = req_payload_parity(msg.req);
      if (!msg.req.credit_used && int'($urandom_range(999)) < header_error_pct * 10) begin
        header_fault = 1'b1;
        finish(int'(msg.req.src), int'(msg.req.txn));
        case ($urandom_range(
            2
        ))
          0: msg.header_parity = !msg.header_parity;
          1: begin
            msg.req.op        = req_op_e'(11 + $urandom_range(4));
            msg.header_parity = req_header_parity(msg.req);
          end
          default: begin
            if (AGENTS < 2 ** AGENT_W) begin
              msg.req.src = agent_t'(AGENTS + $urandom_range(2 ** AGENT_W - AGENTS - 1));
            end else begin
              msg.req.credit_used = !msg.req.credit_used;
            end
            msg.header_parity = req_header_parity(msg.req);
            if (AGENTS >= 2 ** AGENT_W) msg.header_parity = !msg.header_parity;
          end
        endcase
      end else if (int'($urandom_range(999)) < payload_error_pct * 10) begin
        msg.payload_parity = !msg.payload_parity;
      end
      return 1'b1;
    endfunction

    function void response(rsp_t rsp, longint now, agent_vec_t quarantine);
      int agent;
      int txn;
      agent = int'(rsp.dest);
      txn   = int'(rsp.txn);
      if (quarantine[agent]) begin
        if (rsp.op != RSP_CREDIT_GRANT) finish(agent, txn);
        return;
      end
      case (rsp.op)
        RSP_RETRY: begin
          if (!by_txn[agent].exists(txn)) return;
          if (banked[agent][rsp.credit_class] > 0) begin
            banked[agent][rsp.credit_class]--;
            queue_send(agent, by_txn[agent][txn], 1'b1, now,
                       resend_delay_min + int'($urandom_range(resend_delay_max)));
          end else begin
            waiting[agent][rsp.credit_class].push_back(by_txn[agent][txn]);
          end
        end
        RSP_CREDIT_GRANT: begin
          if (waiting[agent][rsp.credit_class].size() != 0) begin
            queue_send(agent, waiting[agent][rsp.credit_class].pop_front(), 1'b1, now,
                       resend_delay_min + int'($urandom_range(resend_delay_max)));
          end else begin
            banked[agent][rsp.credit_class]++;
          end
        end
        default: finish(agent, txn);
      endcase
    endfunction

    // Agents that enter quarantine forget their retried requests and credits
    function void quarantined(int agent);
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        while (waiting[agent][class_index].size() != 0) begin
          req_t request;
          request = waiting[agent][class_index].pop_front();
          finish(agent, int'(request.txn));
        end
        banked[agent][class_index] = 0;
      end
    endfunction

    function void allocated(trk_t entry, req_t request, longint now, bit hold_forever);
      owner_agent[entry] = int'(request.src);
      owner_txn[entry] = int'(request.txn);
      free_due[entry]    = hold_forever ? longint'(-2) :
          now + longint'(lifetime_min + int'($urandom_range(lifetime_max - lifetime_min)));
    endfunction

    function trk_vec_t frees_due(longint now);
      trk_vec_t frees;
      frees = '0;
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (free_due[entry] >= 0 && free_due[entry] <= now) begin
          frees[entry]    = 1'b1;
          free_due[entry] = -1;
          finish(owner_agent[entry], owner_txn[entry]);
        end
      end
      return frees;
    endfunction

    function int pending_total();
      int total;
      total = send_queue.size();
      for (int agent = 0; agent < AGENTS; agent++) total += outstanding[agent];
      return total;
    endfunction
  endclass

  ingress_model  model;
  agent_pool     agents;
  cycle_record_t previous;
  bit            previous_valid;
  longint        now;
  string         test_name;
  int unsigned   seed;
  int            ready_pct;
  bit            hold_trackers;
  bit            traffic_on;
  bit            port_busy;
  req_msg_t      port_msg;
  trk_vec_t      frees_forced;
  agent_vec_t    quarantine_next;
  bit            reset_request;
  bit            init_done_next;

  // One cycle: drive the inputs, sample the ports, then let the model decide the
  // previous cycle.
  task automatic step();
    cycle_record_t current;
    trk_vec_t      frees;
    bit            header_fault;

    @(negedge clk);
    now++;
    if (reset_request) begin
      rst_n = 1'b0;
    end else begin
      rst_n = 1'b1;
    end

    if (!rst_n) begin
      port_busy = 1'b0;
      frees     = '0;
    end else begin
      if (traffic_on) agents.new_traffic(now, quarantine_next);
      if (!port_busy) port_busy = agents.next_message(now, port_msg, header_fault);
      frees = (hold_trackers ? '0 : agents.frees_due(now)) | frees_forced;
    end
    frees_forced = '0;

    req_valid = port_busy;
    req_msg            = port_busy ? port_msg : req_msg_t'({$urandom(), $urandom(), $urandom(),
                                                           $urandom(), $urandom(), $urandom(),
                                                           $urandom()});
    trk_ing_free = frees;
    dir_ing_init_done = init_done_next;
    egr_ing_rsp_ready = int'($urandom_range(99)) < ready_pct;
    ras_ing_quarantine = quarantine_next;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (frees[entry]) model.tracker_freed(entry, now);
    end
    #1;

    current.index       = now;
    current.in_reset    = !rst_n;
    current.init_done   = dir_ing_init_done;
    current.quarantine  = ras_ing_quarantine;
    current.req_valid   = req_valid;
    current.req_ready   = req_ready;
    current.req_msg     = req_msg;
    current.free        = trk_ing_free;
    current.alloc_valid = ing_alloc_valid;
    current.alloc_id    = ing_alloc_id;
    current.alloc_req   = ing_alloc_req;
    current.rsp_valid   = ing_egr_rsp_valid;
    current.rsp_ready   = egr_ing_rsp_ready;
    current.rsp         = ing_egr_rsp;
    current.evt_valid   = ing_ras_evt_valid;
    current.evt         = ing_ras_evt;

    if (current.in_reset) begin
      model.clear();
      previous_valid = 1'b0;
    end else begin
      if (previous_valid) begin
        model.process(previous, current);
        if (model.alloc_seen) begin
          agents.allocated(model.alloc_id_seen, model.alloc_req_seen, now, hold_trackers);
        end
      end
      if (current.rsp_valid && current.rsp_ready) begin
        model.response_fired(current.rsp);
        agents.response(current.rsp, now, current.quarantine);
      end
      if (current.req_valid && current.req_ready) port_busy = 1'b0;
      previous       = current;
      previous_valid = 1'b1;
    end
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Stop new traffic and let every request and tracker finish within the bound
  task automatic drain(int cycles);
    traffic_on    = 1'b0;
    hold_trackers = 1'b0;
    ready_pct     = 100;
    for (int count = 0; count < cycles; count += 100) begin
      run(100);
      if (agents.pending_total() == 0 && model.expected_rsp.size() == 0) break;
    end
    if (agents.pending_total() != 0) begin
      model.fail($sformatf("%0d requests still open after the drain", agents.pending_total()));
      for (int agent = 0; agent < AGENTS; agent++) begin
        if (agents.outstanding[agent] != 0) begin
          $display(
              "  agent %0d: open %0d, waiting %0d/%0d, banked %0d/%0d, owed %0d/%0d, held %0d/%0d",
              agent, agents.outstanding[agent], agents.waiting[agent][0].size(),
              agents.waiting[agent][1].size(), agents.banked[agent][0], agents.banked[agent][1],
              model.owed[0][agent], model.owed[1][agent], model.held[0][agent],
              model.held[1][agent]);
        end
      end
    end
    if (model.expected_rsp.size() != 0) begin
      model.fail($sformatf("%0d responses never sent", model.expected_rsp.size()));
    end
  endtask

  task automatic send(int agent, req_op_e op);
    agents.queue_send(agent, agents.make_request(agent, op), 1'b0, now, 0);
  endtask

  // Free the first tracker of a class that the testbench holds
  task automatic free_one(bit want_writeback);
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (model.busy[entry] && model.writeback[entry] == want_writeback) begin
        frees_forced[entry] = 1'b1;
        agents.free_due[entry] = -1;
        agents.finish(agents.owner_agent[entry], agents.owner_txn[entry]);
        return;
      end
    end
    model.fail("no tracker of the wanted class to free");
  endtask

  function automatic int busy_count();
    int total;
    total = 0;
    for (int entry = 0; entry < TRACKERS; entry++) total += int'(model.busy[entry]);
    return total;
  endfunction

  // Table full with 56 reads and 8 writebacks, 20 agents owed read credits and 4 owed
  // writeback credits. Every writeback tracker that frees must go to a writeback first,
  // and later writebacks must find a tracker while fewer than WB_RESERVE are in flight.
  task automatic dr07_case();
    int read_grants;
    int writeback_grants;
    int reserve_retries;
    int readers;
    int writers;

    readers                = AGENTS < 20 ? AGENTS : 20;
    writers                = AGENTS < 24 ? 2 : 4;
    hold_trackers          = 1'b1;
    traffic_on             = 1'b0;
    ready_pct              = 100;
    agents.outstanding_max = 2 ** TXN_W;

    for (int index = 0; index < TRACKERS - WB_RESERVE; index++) begin
      send(index % AGENTS, REQ_READ_SHARED);
    end
    run(3 * TRACKERS + 20);

    // One more read finds only the reserve and is retried
    send(AGENTS - 1, REQ_READ_UNIQUE);
    run(20);
    if (model.reads_held_back != 1) model.fail("a read took a reserved tracker");
    for (int index = 0; index < WB_RESERVE; index++) send(index % AGENTS, REQ_WRITEBACK_FULL);
    run(3 * TRACKERS + 20);
    if (busy_count() != TRACKERS) model.fail($sformatf("table holds %0d, not full", busy_count()));

    for (int index = 0; index < readers; index++) send(index, REQ_READ_SHARED);
    run(readers + 20);
    for (int index = 0; index < writers; index++) send(AGENTS - 1 - index, REQ_EVICT);
    run(writers + 20);
    if (model.owed_any(CLASS_READ) == 0 || model.owed_any(CLASS_WRITEBACK) == 0) begin
      model.fail("credits were not owed as planned");
    end

    // Free the writeback trackers one at a time
    read_grants      = model.grants[CLASS_READ];
    writeback_grants = model.grants[CLASS_WRITEBACK];
    reserve_retries  = model.retries[CLASS_WRITEBACK];
    for (int index = 0; index < WB_RESERVE; index++) begin
      free_one(1'b1);
      run(40);
      if (index == writers) send(0, REQ_WRITEBACK_PARTIAL);
      if (index == writers + 1) send(1, REQ_EVICT);
    end
    run(40);
    if (model.grants[CLASS_WRITEBACK] - writeback_grants != writers) begin
      model.fail($sformatf(
                 "%0d writeback grants, expected %0d",
                 model.grants[CLASS_WRITEBACK] - writeback_grants,
                 writers
                 ));
    end
    if (model.grants[CLASS_READ] != read_grants) begin
      model.fail("a writeback tracker was granted to a read");
    end
    if (model.retries[CLASS_WRITEBACK] != reserve_retries) begin
      model.fail("a writeback was retried while the reserve held");
    end

    // Reads free up and the owed read credits are granted
    hold_trackers = 1'b0;
    agents.lifetime_min = 20;
    agents.lifetime_max = 60;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (agents.free_due[entry] == -2) agents.free_due[entry] = now + 1 + entry;
    end
    run(600);
    if (model.grants[CLASS_READ] - read_grants != readers + 1) begin
      model.fail(
          $sformatf(
          "%0d read grants, expected %0d", model.grants[CLASS_READ] - read_grants, readers + 1));
    end
  endtask

  // Read trackers free while the owed requesters are slow to resend. Once one read
  // credit per eight trackers is granted and unused, further freed trackers go to new
  // requests instead of waiting for resends, and the rest of the owed credits are
  // granted as the resends come in.
  task automatic grant_limit_case();
    int owed_agents;
    int newcomers;
    int read_grants;
    int read_retries;
    int allocs;

    owed_agents             = AGENTS < 16 ? AGENTS / 2 : 16;
    newcomers               = 4;
    hold_trackers           = 1'b1;
    traffic_on              = 1'b0;
    ready_pct               = 100;
    agents.outstanding_max  = 2 ** TXN_W;
    agents.resend_delay_min = 300;
    agents.resend_delay_max = 0;

    for (int index = 0; index < TRACKERS - WB_RESERVE; index++) begin
      send(index % AGENTS, REQ_READ_SHARED);
    end
    run(3 * TRACKERS + 20);
    for (int index = 0; index < owed_agents; index++) send(index, REQ_READ_SHARED);
    run(owed_agents + 20);
    if (model.retries[CLASS_READ] != owed_agents) begin
      model.fail($sformatf("%0d reads retried, expected %0d", model.retries[CLASS_READ],
                           owed_agents));
    end

    // Free the limit and a few more, faster than any resend comes back
    read_grants = model.grants[CLASS_READ];
    for (int index = 0; index < READ_GRANTS_MAX + newcomers; index++) begin
      free_one(1'b0);
      run(4);
    end
    run(20);
    if (model.grants[CLASS_READ] - read_grants != READ_GRANTS_MAX) begin
      model.fail($sformatf("%0d read grants with no resend back, expected %0d",
                           model.grants[CLASS_READ] - read_grants, READ_GRANTS_MAX));
    end

    // New reads take the trackers that no grant may hold
    read_retries = model.retries[CLASS_READ];
    allocs       = model.allocs;
    for (int index = 0; index < newcomers; index++) send(AGENTS - 1 - index, REQ_READ_UNIQUE);
    run(newcomers + 20);
    if (model.retries[CLASS_READ] != read_retries || model.allocs - allocs != newcomers) begin
      model.fail($sformatf("%0d of %0d new reads allocated, %0d retried",
                           model.allocs - allocs, newcomers,
                           model.retries[CLASS_READ] - read_retries));
    end

    // The resends come back and the other owed credits follow
    hold_trackers       = 1'b0;
    agents.lifetime_min = 20;
    agents.lifetime_max = 60;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (agents.free_due[entry] == -2) agents.free_due[entry] = now + 1 + entry;
    end
    // Each round of grants waits for one round of resends
    for (int count = 0; count < (owed_agents / READ_GRANTS_MAX + 2) * 400; count += 100) begin
      if (model.grants[CLASS_READ] - read_grants >= owed_agents) break;
      run(100);
    end
    if (model.grants[CLASS_READ] - read_grants != owed_agents) begin
      model.fail($sformatf("%0d read grants, expected %0d",
                           model.grants[CLASS_READ] - read_grants, owed_agents));
    end
  endtask

  task automatic quarantine_phase(int cycles);
    for (int count = 0; count < cycles; count++) begin
      if ($urandom_range(39) == 0) begin
        int agent;
        agent = int'($urandom_range(AGENTS - 1));
        if (!quarantine_next[agent]) agents.quarantined(agent);
        quarantine_next[agent] = !quarantine_next[agent];
      end
      step();
    end
  endtask

  task automatic reset_phase();
    reset_request = 1'b1;
    step();
    agents.clear();
    port_busy = 1'b0;
    step();
    step();
    reset_request = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ingress_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    model  = new();
    agents = new();
    model.clear();
    now                = 0;
    ready_pct          = 80;
    hold_trackers      = 1'b0;
    traffic_on         = 1'b1;
    port_busy          = 1'b0;
    frees_forced       = '0;
    quarantine_next    = '0;
    reset_request      = 1'b1;
    rst_n              = 1'b0;
    dir_ing_init_done  = 1'b0;
    init_done_next     = 1'b0;
    req_valid          = 1'b0;
    req_msg            = '0;
    trk_ing_free       = '0;
    egr_ing_rsp_ready  = 1'b0;
    ras_ing_quarantine = '0;
    repeat (3) step();
    reset_request  = 1'b0;

    // Requests wait at the port until the init walk ends
    traffic_on     = test_name != "ingress_dr07" && test_name != "ingress_grant_limit";
    agents.new_pct = 100;
    run(30);
    init_done_next = 1'b1;
    agents.new_pct = 60;

    case (test_name)
      "ingress_random": begin
        agents.header_error_pct  = 2;
        agents.payload_error_pct = 2;
        agents.misuse_pct        = 1;
        run(20000);
        drain(20000);
      end
      "ingress_saturate": begin
        agents.outstanding_max = 8;
        agents.new_pct         = 100;
        agents.lifetime_min    = 100;
        agents.lifetime_max    = 400;
        agents.writeback_pct   = 40;
        ready_pct              = 50;
        run(20000);
        drain(40000);
      end
      "ingress_reserve": begin
        agents.outstanding_max = 8;
        agents.new_pct         = 100;
        agents.lifetime_min    = 200;
        agents.lifetime_max    = 500;
        agents.writeback_pct   = 8;
        run(20000);
        drain(40000);
        if (model.reads_held_back == 0) model.fail("no read met the reserve");
      end
      "ingress_errors": begin
        agents.header_error_pct  = 15;
        agents.payload_error_pct = 15;
        agents.misuse_pct        = 10;
        run(10000);
        drain(20000);
      end
      "ingress_quarantine": begin
        agents.payload_error_pct = 2;
        agents.lifetime_min      = 50;
        agents.lifetime_max      = 300;
        agents.resend_delay_max  = 100;
        quarantine_phase(20000);
        quarantine_next = '0;
        drain(40000);
        if (model.reclaims == 0 || model.quarantine_errors == 0) begin
          model.fail("quarantine paths not reached");
        end
      end
      "ingress_reset": begin
        agents.payload_error_pct = 2;
        run(3000);
        reset_phase();
        run(3000);
        init_done_next = 1'b0;
        reset_phase();
        agents.new_pct = 100;
        run(20);
        init_done_next = 1'b1;
        agents.new_pct = 60;
        run(3000);
        drain(20000);
      end
      "ingress_dr07": begin
        dr07_case();
        drain(20000);
      end
      "ingress_grant_limit": begin
        grant_limit_case();
        drain(20000);
      end
      default: model.fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s: %0d cycles, %0d allocations (%0d credited), retries READ %0d WRITEBACK %0d",
             test_name, now, model.allocs, model.credited_allocs, model.retries[CLASS_READ],
             model.retries[CLASS_WRITEBACK]);
    $display("  grants READ %0d WRITEBACK %0d, header drops %0d, payload retries %0d, misuse %0d",
             model.grants[CLASS_READ], model.grants[CLASS_WRITEBACK], model.header_drops,
             model.payload_retries, model.misuses);
    $display("  quarantine errors %0d, releases %0d, reclaims %0d, reads held back %0d",
             model.quarantine_errors, model.releases, model.reclaims, model.reads_held_back);
    if (model.allocs == 0 || (test_name != "ingress_errors" && model.grants[CLASS_READ] == 0)) begin
      model.fail("test did not exercise allocation and grants");
    end
    if (model.errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, model.errors);
    $finish;
  end

endmodule
