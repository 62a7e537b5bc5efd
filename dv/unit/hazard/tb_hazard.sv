// Unit testbench for lhn_hazard

module tb_hazard;
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;

  localparam int LINES_MAX = 16;
  // chain length counted as long, and the directed cases' tracker numbers, fit every build
  localparam int LONG_CHAIN = (TRACKERS < 8) ? TRACKERS : 8;

  typedef enum int {
    IDLE,
    LINKED,
    HEAD
  } entry_state_e;

  logic     clk;
  logic     rst_n;
  logic     ing_alloc_valid;
  trk_t     ing_alloc_id;
  req_t     ing_alloc_req;
  trk_vec_t trk_haz_retire;
  trk_vec_t haz_trk_head;
  logic        vic_haz_alloc_valid;
  victim_t     vic_haz_alloc_index;
  line_t       vic_haz_alloc_line;
  victim_vec_t vic_haz_retire;

  // line cache side
  alc_tag_t [ALC_TAGS-1:0] alc_haz_tags;
  alc_tag_vec_t            alc_haz_drop;
  logic                    alc_haz_ready;
  logic                    haz_alc_enqueue_valid;
  logic                    haz_alc_flush_valid;
  trk_t                    haz_alc_trk;
  alc_slot_t               haz_alc_slot;
  logic                    alc_haz_queued_valid;
  trk_t                    alc_haz_queued_trk;
  trk_vec_t                haz_trk_queued;
  logic    [ALC_LINES-1:0] haz_alc_slot_busy;
  trk_vec_t                trk_haz_reduce_granted;
  trk_vec_t                trk_haz_reduce_ready;
  trk_vec_t                haz_trk_reduce_grant;
  logic    [ALC_LINES-1:0] haz_alc_slot_pinned;

  lhn_hazard dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ing_alloc_valid      (ing_alloc_valid),
      .ing_alloc_id         (ing_alloc_id),
      .ing_alloc_req        (ing_alloc_req),
      .trk_haz_retire       (trk_haz_retire),
      .haz_trk_head         (haz_trk_head),
      // no tracker passes its line to a line block here
      .trk_haz_free         (trk_haz_retire),
      .trk_haz_pass_valid   (1'b0),
      .trk_haz_pass_block   ('0),
      .trk_haz_pass_line    ('0),
      .trk_haz_block_release('0),
      .vic_haz_alloc_valid  (vic_haz_alloc_valid),
      .vic_haz_alloc_index  (vic_haz_alloc_index),
      .vic_haz_alloc_line   (vic_haz_alloc_line),
      .vic_haz_retire       (vic_haz_retire),
      .alc_haz_tags         (alc_haz_tags),
      .alc_haz_drop         (alc_haz_drop),
      .alc_haz_ready        (alc_haz_ready),
      .haz_alc_enqueue_valid(haz_alc_enqueue_valid),
      .haz_alc_flush_valid  (haz_alc_flush_valid),
      .haz_alc_trk          (haz_alc_trk),
      .haz_alc_slot         (haz_alc_slot),
      .alc_haz_queued_valid (alc_haz_queued_valid),
      .alc_haz_queued_trk   (alc_haz_queued_trk),
      .haz_trk_queued       (haz_trk_queued),
      .haz_alc_slot_busy    (haz_alc_slot_busy),
      .trk_haz_reduce_granted(trk_haz_reduce_granted),
      .trk_haz_reduce_ready (trk_haz_reduce_ready),
      .haz_trk_reduce_grant (haz_trk_reduce_grant),
      .haz_alc_slot_pinned  (haz_alc_slot_pinned)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Testbench view of the trackers and the reference model. Every line keeps its
  // trackers in acceptance order, and retires are applied before the allocation of the
  // same cycle, which is the rule for an allocation beside a retire.
  class hazard_model;
    entry_state_e state                     [ TRACKERS];
    int           hold                      [ TRACKERS];
    int           line_of                   [ TRACKERS];
    int           retired_at                [ TRACKERS];
    line_t        lines                     [LINES_MAX];
    int           chain                     [LINES_MAX] [$];
    trk_vec_t     expected_head;
    int           errors;
    int           cycle;
    int           hold_max;
    int           retire_pct;
    int           last_alloc_line;
    int           last_alloc_cycle;

    // victim entries: the line each holds, whether a new request still links
    // behind it, and the tracker waiting on it
    int           victim_line_of            [ VICTIMS];
    bit           victim_tail               [ VICTIMS];
    int           victim_waiter             [ VICTIMS];
    int           victim_hold               [ VICTIMS];
    int           seen_behind_victim;

    // Corner cases seen
    int           seen_back_to_back;
    int           seen_alloc_at_tail_retire;
    int           seen_alloc_at_head_retire;
    int           seen_reuse_next_cycle;
    int           seen_multi_retire;
    int           seen_long_chain;

    function void fail(string message);
      errors++;
      if (errors <= 10) $display("[%0d] ERROR %s", cycle, message);
    endfunction

    function void clear();
      for (int entry = 0; entry < TRACKERS; entry++) begin
        state[entry]      = IDLE;
        hold[entry]       = 0;
        retired_at[entry] = -10;
      end
      for (int line = 0; line < LINES_MAX; line++) chain[line].delete();
      for (int entry = 0; entry < VICTIMS; entry++) begin
        victim_line_of[entry] = -1;
        victim_tail[entry]    = 1'b0;
        victim_waiter[entry]  = -1;
        victim_hold[entry]    = 0;
      end
      expected_head   = '0;
      last_alloc_line = -1;
    endfunction

    // Lines differ from a base in a single bit or in many, so both near misses and
    // unrelated lines reach the CAM.
    function void pick_lines();
      line_t base;
      base = line_t'({$urandom(), $urandom()});
      for (int line = 0; line < LINES_MAX; line++) begin
        if (line == 0) lines[line] = base;
        else if (line < LINE_W / 4) lines[line] = base ^ (line_t'(1) << $urandom_range(LINE_W - 1));
        else lines[line] = line_t'({$urandom(), $urandom()});
        for (int other = 0; other < line; other++) begin
          if (lines[other] == lines[line]) lines[line] = lines[line] ^ line_t'(line);
        end
      end
    endfunction

    function void check_pulses(trk_vec_t observed);
      cycle++;
      if (observed !== expected_head) begin
        fail($sformatf("head pulses %h, expected %h", observed, expected_head));
      end
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (expected_head[entry]) begin
          state[entry] = HEAD;
          hold[entry]  = 1 + int'($urandom_range(hold_max - 1));
        end
      end
    endfunction

    function void apply(bit alloc_valid, int alloc_entry, int alloc_line, trk_vec_t retire,
                        bit victim_valid, int victim_entry, int victim_line,
                        victim_vec_t victim_retire);
      trk_vec_t next_head;
      int       retire_count;
      int       behind;
      next_head    = '0;
      retire_count = 0;
      behind       = -1;

      // a victim entry that retires wakes the tracker waiting on it
      for (int entry = 0; entry < VICTIMS; entry++) begin
        if (victim_retire[entry]) begin
          if (victim_line_of[entry] < 0) $fatal(1, "testbench retires idle victim %0d", entry);
          if (victim_waiter[entry] >= 0) next_head[victim_waiter[entry]] = 1'b1;
          victim_line_of[entry] = -1;
          victim_tail[entry]    = 1'b0;
          victim_waiter[entry]  = -1;
        end
      end
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (retire[entry]) begin
          int line;
          line = line_of[entry];
          retire_count++;
          if (state[entry] != HEAD || chain[line].size() == 0 || chain[line][0] != entry) begin
            $fatal(1, "testbench retires tracker %0d that is not a head", entry);
          end
          void'(chain[line].pop_front());
          if (chain[line].size() != 0) next_head[chain[line][0]] = 1'b1;
          for (int victim = 0; victim < VICTIMS; victim++) begin
            if (victim_waiter[victim] == entry) $fatal(1, "tracker %0d retired while waiting", entry);
          end
          state[entry]      = IDLE;
          retired_at[entry] = cycle;
          if (alloc_valid && alloc_line == line) begin
            if (chain[line].size() == 0) seen_alloc_at_tail_retire++;
            else seen_alloc_at_head_retire++;
          end
        end
      end
      if (retire_count > 1) seen_multi_retire++;

      if (alloc_valid) begin
        if (state[alloc_entry] != IDLE)
          $fatal(1, "testbench allocates busy tracker %0d", alloc_entry);
        if (retired_at[alloc_entry] == cycle - 1) seen_reuse_next_cycle++;
        if (last_alloc_line == alloc_line && last_alloc_cycle == cycle - 1) seen_back_to_back++;
        last_alloc_line  = alloc_line;
        last_alloc_cycle = cycle;
        if (chain[alloc_line].size() == 0) begin
          for (int victim = 0; victim < VICTIMS; victim++) begin
            if (victim_line_of[victim] == alloc_line && victim_tail[victim]) behind = victim;
          end
        end
        chain[alloc_line].push_back(alloc_entry);
        if (behind >= 0) begin
          victim_waiter[behind] = alloc_entry;
          victim_tail[behind]   = 1'b0;
          seen_behind_victim++;
        end else if (chain[alloc_line].size() == 1) begin
          next_head[alloc_entry] = 1'b1;
        end
        if (chain[alloc_line].size() >= LONG_CHAIN) seen_long_chain++;
        state[alloc_entry]   = LINKED;
        line_of[alloc_entry] = alloc_line;
      end

      // a victim moved in now is seen by allocations from the next cycle
      if (victim_valid) begin
        if (victim_line_of[victim_entry] >= 0) $fatal(1, "testbench reuses victim %0d", victim_entry);
        victim_line_of[victim_entry] = victim_line;
        victim_tail[victim_entry]    = 1'b1;
        victim_waiter[victim_entry]  = -1;
        victim_hold[victim_entry]    = 1 + int'($urandom_range(3 * hold_max));
      end
      expected_head = next_head;
    endfunction

    // Heads whose hold time is over, each with the test's retire chance
    function trk_vec_t pick_retires();
      trk_vec_t retire;
      retire = '0;
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (state[entry] == HEAD) begin
          if (hold[entry] > 0) hold[entry]--;
          if (hold[entry] == 0 && int'($urandom_range(99)) < retire_pct) retire[entry] = 1'b1;
        end
      end
      return retire;
    endfunction

    // A tracker retired in the previous cycle is preferred half of the time
    function int pick_idle();
      int candidates[$];
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (state[entry] == IDLE && retired_at[entry] == cycle && $urandom_range(1) == 0) begin
          return entry;
        end
      end
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (state[entry] == IDLE) candidates.push_back(entry);
      end
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(candidates.size()-1)];
    endfunction

    function int retiring_line(trk_vec_t retire, int fallback);
      int line;
      line = fallback;
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (retire[entry]) line = line_of[entry];
      end
      return line;
    endfunction

    // Victim entries whose time is over retire; a free entry takes a line no
    // other entry holds
    function victim_vec_t pick_victim_retires();
      victim_vec_t retire;
      retire = '0;
      for (int entry = 0; entry < VICTIMS; entry++) begin
        if (victim_line_of[entry] >= 0) begin
          if (victim_hold[entry] > 0) victim_hold[entry]--;
          if (victim_hold[entry] == 0) retire[entry] = 1'b1;
        end
      end
      return retire;
    endfunction

    function bit pick_victim(int lines_used, victim_vec_t retire, output int entry,
                             output int line);
      entry = -1;
      line  = int'($urandom_range(lines_used - 1));
      for (int victim = 0; victim < VICTIMS; victim++) begin
        if (victim_line_of[victim] == line) return 1'b0;
        if (victim_line_of[victim] < 0 && !retire[victim] && entry < 0) entry = victim;
      end
      return entry >= 0;
    endfunction

    function int victims_left();
      int total;
      total = 0;
      for (int entry = 0; entry < VICTIMS; entry++) total += int'(victim_line_of[entry] >= 0);
      return total;
    endfunction

    function int chains_left();
      int total;
      total = 0;
      for (int line = 0; line < LINES_MAX; line++) total += chain[line].size();
      return total;
    endfunction
  endclass

  hazard_model model;
  string       test_name;
  int unsigned seed;
  bit          release_pending;

  // One cycle: check the pulses of this cycle, then drive the next inputs
  task automatic step(input bit alloc_valid, input int alloc_entry, input int alloc_line,
                      input trk_vec_t retire, input bit victim_valid = 1'b0,
                      input int victim_entry = 0, input int victim_line = 0,
                      input victim_vec_t victim_retire = '0);
    req_t request;
    @(negedge clk);
    if (release_pending) begin
      rst_n           = 1'b1;
      release_pending = 1'b0;
    end
    model.check_pulses(haz_trk_head);
    model.apply(alloc_valid, alloc_entry, alloc_line, retire, victim_valid, victim_entry,
                victim_line, victim_retire);
    request = req_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    request.addr = {model.lines[alloc_line], LINE_OFFSET_W'($urandom())};
    ing_alloc_valid = alloc_valid;
    ing_alloc_id = trk_t'(alloc_valid ? alloc_entry : $urandom());
    ing_alloc_req = request;
    trk_haz_retire = retire;
    vic_haz_alloc_valid = victim_valid;
    vic_haz_alloc_index = victim_t'(victim_entry);
    vic_haz_alloc_line = model.lines[victim_line];
    vic_haz_retire = victim_retire;
  endtask

  // Random traffic with victim entries moving in and draining on the same lines
  task automatic run_victims(int cycles, int alloc_pct, int victim_pct, int lines_used);
    for (int count = 0; count < cycles; count++) begin
      trk_vec_t    retire;
      victim_vec_t victim_retire;
      int          entry;
      int          line;
      int          victim_entry;
      int          victim_line;
      bit          alloc;
      bit          victim;
      retire        = model.pick_retires();
      victim_retire = model.pick_victim_retires();
      alloc         = int'($urandom_range(99)) < alloc_pct;
      entry         = alloc ? model.pick_idle() : 0;
      line          = int'($urandom_range(lines_used - 1));
      victim        = int'($urandom_range(99)) < victim_pct &&
          model.pick_victim(lines_used, victim_retire, victim_entry, victim_line);
      step(alloc && entry >= 0, entry, line, retire, victim, victim_entry, victim_line,
           victim_retire);
    end
  endtask

  // Random traffic. Allocations lean towards lines that retire in the same cycle and
  // towards trackers retired in the previous cycle, which are the timing corners.
  task automatic run_random(int cycles, int alloc_pct, int lines_used);
    for (int count = 0; count < cycles; count++) begin
      trk_vec_t retire;
      int       entry;
      int       line;
      bit       alloc;
      retire = model.pick_retires();
      alloc  = int'($urandom_range(99)) < alloc_pct;
      entry  = alloc ? model.pick_idle() : 0;
      line   = int'($urandom_range(lines_used - 1));
      if ($urandom_range(2) == 0) line = model.retiring_line(retire, line);
      step(alloc && entry >= 0, entry, line, retire);
    end
  endtask

  task automatic idle_cycle();
    step(1'b0, 0, 0, '0);
  endtask

  task automatic retire_one(int entry);
    step(1'b0, 0, 0, trk_vec_t'(1) << entry);
  endtask

  task automatic drain();
    for (int count = 0; count < 20 * TRACKERS + 100; count++) begin
      step(1'b0, 0, 0, model.pick_retires(), 1'b0, 0, 0, model.pick_victim_retires());
    end
    if (model.chains_left() != 0) begin
      model.fail($sformatf("%0d trackers still chained after the drain", model.chains_left()));
    end
    if (model.victims_left() != 0) begin
      model.fail($sformatf("%0d victim entries left after the drain", model.victims_left()));
    end
  endtask

  // Reset in mid-traffic. The next step releases it and drives the first cycle after
  // the release.
  task automatic apply_reset();
    @(negedge clk);
    rst_n           = 1'b0;
    ing_alloc_valid = 1'b0;
    trk_haz_retire  = '0;
    vic_haz_alloc_valid = 1'b0;
    vic_haz_retire  = '0;
    model.clear();
    repeat (2) @(negedge clk);
    release_pending = 1'b1;
  endtask

  function automatic int tracker(int number);
    return number % TRACKERS;
  endfunction

  // Directed cases, each followed by a check of the tracker states the pulses gave
  task automatic directed_cases();
    model.hold_max   = 1;
    model.retire_pct = 0;

    // Back-to-back allocations on one line, each head retired right after its pulse
    for (int entry = 0; entry < LONG_CHAIN; entry++) step(1'b1, entry, 0, '0);
    for (int entry = 0; entry < LONG_CHAIN; entry++) begin
      idle_cycle();
      retire_one(entry);
    end
    idle_cycle();

    // Allocation in the cycle the only tracker of the line retires
    step(1'b1, tracker(1), 1, '0);
    idle_cycle();
    step(1'b1, tracker(2), 1, trk_vec_t'(1) << tracker(1));
    idle_cycle();
    if (model.state[tracker(2)] != HEAD) begin
      model.fail("allocation beside the tail retire is not head");
    end

    // Allocation in the cycle the head retires with a successor linked
    step(1'b1, tracker(3), 1, '0);
    step(1'b1, tracker(4), 1, trk_vec_t'(1) << tracker(2));
    idle_cycle();
    if (model.state[tracker(3)] != HEAD || model.state[tracker(4)] != LINKED) begin
      model.fail("head retire with link");
    end
    retire_one(tracker(3));
    idle_cycle();
    retire_one(tracker(4));

    // A tracker reused in the cycle after its retire, on its old line and on another
    step(1'b1, tracker(5), 2, '0);
    idle_cycle();
    retire_one(tracker(5));
    step(1'b1, tracker(5), 2, '0);
    idle_cycle();
    retire_one(tracker(5));
    step(1'b1, tracker(5), 3, '0);
    idle_cycle();
    retire_one(tracker(5));

    // Two lines retiring in one cycle, each waking its successor
    step(1'b1, tracker(6), 4, '0);
    step(1'b1, tracker(7), 5, '0);
    step(1'b1, tracker(8), 4, '0);
    step(1'b1, tracker(9), 5, '0);
    step(1'b0, 0, 0, (trk_vec_t'(1) << tracker(6)) | (trk_vec_t'(1) << tracker(7)));
    idle_cycle();
    if (model.state[tracker(8)] != HEAD || model.state[tracker(9)] != HEAD) begin
      model.fail("double wake");
    end
    step(1'b0, 0, 0, (trk_vec_t'(1) << tracker(8)) | (trk_vec_t'(1) << tracker(9)));
    idle_cycle();
  endtask

  // Line cache traffic. The testbench plays the line cache: line n of the test is
  // cached in slot n, a head atomic installs its line and leaves its chain a cycle
  // later, queued atomics retire a few cycles after their move, and a flush drops the
  // line after a random delay. Every action of the hazard unit is checked against the
  // rules: only the front tracker of a line acts, an atomic on an open cached line is
  // queued, any other request on it asks for a flush, and a head pulse goes only to a
  // request whose line is not cached or to a rejected atomic.
  typedef enum int {
    KIND_ATOMIC,
    KIND_OTHER,
    KIND_BYPASS
  } kind_e;

  typedef enum int {
    CACHE_IDLE,
    CACHE_CHAINED,
    CACHE_HEAD,
    CACHE_QUEUED,
    CACHE_FLUSHING
  } cache_state_e;

  task automatic run_cache(int cycles, int lines_used);
    cache_state_e state        [TRACKERS];
    kind_e        kind         [TRACKERS];
    int           line_of      [TRACKERS];
    int           timer        [TRACKERS];
    int           chain        [LINES_MAX] [$];
    bit           cached       [LINES_MAX];
    bit           flushing     [LINES_MAX];
    int           drop_timer   [LINES_MAX];
    int           flusher      [LINES_MAX];
    bit           cached_prev  [LINES_MAX];
    int           install_next;
    int           counts       [5];
    bit           draining;

    for (int entry = 0; entry < TRACKERS; entry++) state[entry] = CACHE_IDLE;
    for (int line = 0; line < LINES_MAX; line++) begin
      cached[line]      = 1'b0;
      flushing[line]    = 1'b0;
      cached_prev[line] = 1'b0;
      drop_timer[line]  = 0;
    end
    install_next = -1;
    for (int index = 0; index < 5; index++) counts[index] = 0;
    draining = 1'b0;

    for (int count = 0; count < cycles + 40 * TRACKERS; count++) begin
      trk_vec_t retire;
      int       entry;
      int       line;
      req_t     request;
      int       action_trk;
      bit       enqueue;
      bit       flush;

      @(posedge clk);
      draining = count >= cycles;

      // Actions of the cycle that ends at this edge
      enqueue    = haz_alc_enqueue_valid;
      flush      = haz_alc_flush_valid;
      action_trk = int'(haz_alc_trk);
      if (enqueue || flush) begin
        line = line_of[action_trk];
        if (chain[line].size() == 0 || chain[line][0] != action_trk) begin
          model.fail($sformatf("line cache action by tracker %0d, not the front of its line",
                               action_trk));
        end else if (!cached[line] || flushing[line] || int'(haz_alc_slot) != line) begin
          model.fail($sformatf("line cache action by tracker %0d on a closed line", action_trk));
        end else if (enqueue) begin
          if (kind[action_trk] != KIND_ATOMIC) model.fail("queue move of a non-atomic");
          void'(chain[line].pop_front());
          state[action_trk] = CACHE_QUEUED;
          timer[action_trk] = 2 + int'($urandom_range(6));
          counts[0]++;
        end else begin
          if (kind[action_trk] != KIND_OTHER) model.fail("flush request by an atomic");
          flushing[line]    = 1'b1;
          flusher[line]     = action_trk;
          drop_timer[line]  = 2 + int'($urandom_range(8));
          state[action_trk] = CACHE_FLUSHING;
          counts[1]++;
        end
      end

      // Head pulses decided in the cycle before, against the tags of that cycle
      for (int index = 0; index < TRACKERS; index++) begin
        if (haz_trk_head[index]) begin
          line = line_of[index];
          if (state[index] != CACHE_CHAINED && state[index] != CACHE_FLUSHING) begin
            model.fail($sformatf("head pulse to tracker %0d in state %s", index,
                                 state[index].name()));
          end else if (chain[line].size() == 0 || chain[line][0] != index) begin
            model.fail($sformatf("head pulse to tracker %0d, not the front", index));
          end else if (cached_prev[line] && kind[index] != KIND_BYPASS) begin
            model.fail($sformatf("head pulse to tracker %0d on a cached line", index));
          end
          state[index] = CACHE_HEAD;
          timer[index] = 1 + int'($urandom_range(5));
          counts[2]++;
        end
      end
      for (int index = 0; index < LINES_MAX; index++) cached_prev[index] = cached[index];

      // Line cache side for the next cycle
      alc_haz_drop         <= '0;
      alc_haz_queued_valid <= 1'b0;
      if (install_next >= 0) begin
        alc_haz_queued_valid <= 1'b1;
        alc_haz_queued_trk   <= trk_t'(install_next);
        void'(chain[line_of[install_next]].pop_front());
        state[install_next] = CACHE_QUEUED;
        timer[install_next] = 2 + int'($urandom_range(6));
        install_next        = -1;
      end
      for (int index = 0; index < LINES_MAX; index++) begin
        if (flushing[index] && drop_timer[index] > 0) begin
          drop_timer[index]--;
          if (drop_timer[index] == 0) begin
            alc_haz_drop[index] <= 1'b1;
            cached[index]       = 1'b0;
            flushing[index]     = 1'b0;
            state[flusher[index]] = CACHE_CHAINED;
            counts[3]++;
          end
        end
      end

      // Heads finish: a valid atomic mostly installs its line, the others retire
      retire = '0;
      for (int index = 0; index < TRACKERS; index++) begin
        if (state[index] == CACHE_HEAD || state[index] == CACHE_QUEUED) begin
          if (timer[index] > 0) timer[index]--;
          if (timer[index] == 0) begin
            line = line_of[index];
            if (state[index] == CACHE_HEAD && kind[index] == KIND_ATOMIC && !cached[line] &&
                install_next < 0 && $urandom_range(3) != 0) begin
              cached[line] = 1'b1;
              install_next = index;
              counts[4]++;
            end else if (state[index] != CACHE_HEAD || install_next != index) begin
              retire[index] = 1'b1;
              if (state[index] == CACHE_HEAD) void'(chain[line].pop_front());
              state[index] = CACHE_IDLE;
            end
          end
        end
      end
      for (int index = 0; index < LINES_MAX; index++) begin
        alc_haz_tags[index] <= '{
            valid: cached[index],
            flushing: flushing[index],
            poisoned: 1'b0,
            line: model.lines[index]
        };
      end
      alc_haz_ready <= (install_next < 0) && ($urandom_range(4) != 0);
      trk_haz_retire <= retire;

      // New request
      entry = -1;
      if (!draining && $urandom_range(99) < 60) begin
        int idle[$];
        for (int index = 0; index < TRACKERS; index++) begin
          if (state[index] == CACHE_IDLE && !retire[index]) idle.push_back(index);
        end
        if (idle.size() != 0) entry = idle[$urandom_range(idle.size() - 1)];
      end
      ing_alloc_valid <= entry >= 0;
      if (entry >= 0) begin
        line = int'($urandom_range(lines_used - 1));
        request = req_t'({
          $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
        });
        request.addr = {model.lines[line], LINE_OFFSET_W'($urandom())};
        case ($urandom_range(9))
          0: begin
            kind[entry] = KIND_BYPASS;
            if ($urandom_range(1) == 0) begin
              request.op = REQ_ATOMIC;
              request.amo_op = amo_op_e'(13 + $urandom_range(2));
            end else begin
              request.op = REQ_SYNC;
              request.amo_op = amo_op_e'(3 + $urandom_range(12));
            end
          end
          1, 2, 3, 4, 5: begin
            kind[entry] = KIND_ATOMIC;
            request.op = REQ_ATOMIC;
            request.amo_op = amo_op_e'($urandom_range(12));
            request.amo_size64 = 1'b1;
            request.addr[2:0] = 3'd0;
            if ($urandom_range(3) == 0) begin
              request.op = REQ_SYNC;
              request.amo_op = amo_op_e'($urandom_range(2));
              request.amo_posted = 1'b0;
            end
          end
          default: begin
            kind[entry] = KIND_OTHER;
            request.op = req_op_e'($urandom_range(7));
          end
        endcase
        line_of[entry] = line;
        chain[line].push_back(entry);
        state[entry]     = CACHE_CHAINED;
        ing_alloc_id  <= trk_t'(entry);
        ing_alloc_req <= request;
      end
    end

    for (int line = 0; line < LINES_MAX; line++) begin
      if (chain[line].size() != 0) model.fail($sformatf("line %0d still chained", line));
    end
    for (int index = 0; index < TRACKERS; index++) begin
      if (state[index] != CACHE_IDLE) begin
        model.fail($sformatf("tracker %0d stuck in %s", index, state[index].name()));
      end
    end
    model.cycle = cycles;
    $display("queue moves %0d, flushes %0d, head pulses %0d, drops %0d, installs %0d",
             counts[0], counts[1], counts[2], counts[3], counts[4]);
    if (counts[0] == 0 || counts[1] == 0 || counts[3] == 0 || counts[4] == 0) begin
      model.fail("line cache traffic missed a case");
    end
  endtask

  // Line reductions on the line cache traffic. The testbench plays the trackers and the
  // line cache as in run_cache, and adds reductions and poisoned lines: a granted
  // reduction reports its operand in after a random delay, a head reduction installs
  // its line and reports its own DBID, and a cached line is now and then held poisoned
  // until no granted reduction is left on it. The grants are checked against the DBID
  // rule, and a waiting request whose predecessor holds its grant must be granted in
  // the very next cycle, so that the DBIDs of a line leave one per cycle.
  typedef enum int {
    RKIND_ATOMIC,
    RKIND_REDUCE,
    RKIND_OTHER,
    RKIND_BYPASS
  } reduce_kind_e;

  task automatic run_reduce(int cycles, int lines_used);
    cache_state_e state           [TRACKERS];
    reduce_kind_e kind            [TRACKERS];
    int           line_of         [TRACKERS];
    int           timer           [TRACKERS];
    bit           granted         [TRACKERS];
    bit           installed       [TRACKERS];
    int           ready_timer     [TRACKERS];
    bit           ready           [TRACKERS];
    int           queued_at       [TRACKERS];
    int           alloc_at        [TRACKERS];
    bit           expect_step     [TRACKERS];
    bit           woken_granted   [TRACKERS];
    int           chain           [LINES_MAX] [$];
    bit           cached          [LINES_MAX];
    bit           flushing        [LINES_MAX];
    bit           poisoned        [LINES_MAX];
    bit           open_prev       [LINES_MAX];
    bit           open_decided    [LINES_MAX];
    int           drop_timer      [LINES_MAX];
    int           flusher         [LINES_MAX];
    bit           cached_prev     [LINES_MAX];
    logic         [ALC_LINES-1:0] pinned_prev;
    bit           action_prev;
    bit           ready_prev;
    int           install_next;
    int           head_grant_next;
    int           head_grant_late;
    int           counts          [8];
    int           run_length;
    bit           draining;

    for (int entry = 0; entry < TRACKERS; entry++) begin
      state[entry]         = CACHE_IDLE;
      woken_granted[entry] = 1'b0;
      expect_step[entry]   = 1'b0;
      granted[entry]   = 1'b0;
      installed[entry] = 1'b0;
      ready[entry]     = 1'b0;
      queued_at[entry] = -10;
    end
    for (int line = 0; line < LINES_MAX; line++) begin
      cached[line]      = 1'b0;
      flushing[line]    = 1'b0;
      poisoned[line]    = 1'b0;
      open_prev[line]   = 1'b0;
      cached_prev[line] = 1'b0;
      drop_timer[line]  = 0;
    end
    pinned_prev     = '0;
    action_prev     = 1'b0;
    ready_prev      = 1'b0;
    install_next    = -1;
    head_grant_next = -1;
    head_grant_late = -1;
    run_length      = 0;
    for (int index = 0; index < 8; index++) counts[index] = 0;
    draining = 1'b0;

    for (int count = 0; count < cycles + 60 * TRACKERS; count++) begin
      trk_vec_t retire;
      trk_vec_t grants;
      int       entry;
      int       line;
      req_t     request;
      int       action_trk;
      bit       enqueue;
      bit       flush;
      bit       pick_grant;
      bit       stepped;

      @(posedge clk);
      model.cycle++;
      draining = count >= cycles;

      // A head reduction's own DBID is in the unit's flags from the cycle after its
      // report, so it counts for the grants decided from then on
      if (head_grant_late >= 0) granted[head_grant_late] = 1'b1;
      head_grant_late = head_grant_next;

      // Open lines of the cycle before and of this one
      for (int index = 0; index < LINES_MAX; index++) begin
        open_decided[index] = open_prev[index];
        open_prev[index]    = cached[index] && !flushing[index] && !poisoned[index];
      end

      // Grants decided in the cycle before
      grants     = haz_trk_reduce_grant;
      pick_grant = 1'b0;
      stepped    = 1'b0;
      for (int index = 0; index < TRACKERS; index++) begin
        if (grants[index]) begin
          line = line_of[index];
          if (kind[index] != RKIND_REDUCE || state[index] != CACHE_CHAINED || granted[index]) begin
            model.fail($sformatf("grant to tracker %0d, not a waiting reduction", index));
          end else if (!open_decided[line]) begin
            model.fail($sformatf("grant to tracker %0d on a line that was not open", index));
          end else if (!pinned_prev[line]) begin
            model.fail($sformatf("slot %0d not pinned in the cycle of its grant", line));
          end else begin
            for (int position = 0; position < chain[line].size(); position++) begin
              int ahead;
              ahead = chain[line][position];
              if (ahead == index) break;
              if (kind[ahead] != RKIND_ATOMIC && !(kind[ahead] == RKIND_REDUCE && granted[ahead])) begin
                model.fail($sformatf("grant to tracker %0d past tracker %0d", index, ahead));
              end
            end
            if (!expect_step[index]) begin
              pick_grant = 1'b1;
              if (action_prev || !ready_prev) model.fail("grant by a pick that was not free");
            end else begin
              stepped = 1'b1;
            end
          end
          granted[index]     = 1'b1;
          ready_timer[index] = 1 + int'($urandom_range(12));
          counts[5]++;
        end
        if (expect_step[index] && !grants[index] && kind[index] == RKIND_REDUCE) begin
          model.fail($sformatf("tracker %0d not granted in the cycle after its predecessor",
                               index));
        end
        // atomics are granted by the same rule, unseen
        if (expect_step[index] && kind[index] == RKIND_ATOMIC) granted[index] = 1'b1;
      end
      run_length = stepped ? run_length + 1 : 0;
      if (run_length == 3) counts[6]++;

      // Grant steps the unit must take in this cycle, from its chains, grants and tags
      for (int index = 0; index < TRACKERS; index++) expect_step[index] = 1'b0;
      for (int index = 0; index < LINES_MAX; index++) begin
        // the front tracker, woken in this cycle behind a granted tracker that leaves
        if (chain[index].size() != 0) begin
          int current;
          current = chain[index][0];
          expect_step[current] = woken_granted[current] && alloc_at[current] < model.cycle - 1 &&
              kind[current] inside {RKIND_ATOMIC, RKIND_REDUCE} && !granted[current] &&
              open_prev[index];
        end
        for (int position = 1; position < chain[index].size(); position++) begin
          int current;
          int ahead;
          current = chain[index][position];
          ahead   = chain[index][position-1];
          expect_step[current] = alloc_at[current] < model.cycle - 1 &&
              kind[current] inside {RKIND_ATOMIC, RKIND_REDUCE} &&
              !granted[current] && granted[ahead] &&
              open_prev[index];
        end
      end
      for (int index = 0; index < TRACKERS; index++) woken_granted[index] = 1'b0;


      // Actions of the cycle that ends at this edge
      enqueue    = haz_alc_enqueue_valid;
      flush      = haz_alc_flush_valid;
      action_trk = int'(haz_alc_trk);
      if (enqueue || flush) begin
        line = line_of[action_trk];
        if (chain[line].size() == 0 || chain[line][0] != action_trk) begin
          model.fail($sformatf("line cache action by tracker %0d, not the front of its line",
                               action_trk));
        end else if (!cached[line] || flushing[line] || int'(haz_alc_slot) != line) begin
          model.fail($sformatf("line cache action by tracker %0d on a closed line", action_trk));
        end else if (enqueue) begin
          if (kind[action_trk] == RKIND_REDUCE) begin
            if (!granted[action_trk] || !ready[action_trk]) begin
              model.fail($sformatf("reduction %0d queued without its grant and operand",
                                   action_trk));
            end
            counts[7]++;
          end else if (kind[action_trk] != RKIND_ATOMIC) begin
            model.fail("queue move of a plain request");
          end
          begin
            int gone;
            gone = chain[line].pop_front();
            if (chain[line].size() != 0 && (granted[gone] || expect_step[gone])) begin
              woken_granted[chain[line][0]] = 1'b1;
            end
          end
          state[action_trk]     = CACHE_QUEUED;
          timer[action_trk]     = 2 + int'($urandom_range(6));
          queued_at[action_trk] = model.cycle;
          counts[0]++;
        end else begin
          if (kind[action_trk] != RKIND_OTHER) model.fail("flush request by an atomic");
          if (poisoned[line]) model.fail("flush request on a poisoned line");
          flushing[line]    = 1'b1;
          flusher[line]     = action_trk;
          drop_timer[line]  = 2 + int'($urandom_range(8));
          state[action_trk] = CACHE_FLUSHING;
          counts[1]++;
        end
      end
      action_prev = enqueue || flush;
      ready_prev  = alc_haz_ready;

      // Pinned slots of this cycle: every granted or installed reduction still before
      // the queue, and nothing on a line without a reduction
      for (int index = 0; index < TRACKERS; index++) begin
        if (kind[index] == RKIND_REDUCE && state[index] inside {CACHE_CHAINED, CACHE_HEAD} &&
            (granted[index] || installed[index]) && !haz_alc_slot_pinned[line_of[index]]) begin
          model.fail($sformatf("slot %0d not pinned for tracker %0d", line_of[index], index));
        end
      end
      for (int slot = 0; slot < lines_used; slot++) begin
        if (haz_alc_slot_pinned[slot]) begin
          bit held;
          held = 1'b0;
          for (int index = 0; index < TRACKERS; index++) begin
            held |= kind[index] == RKIND_REDUCE && line_of[index] == slot &&
                (state[index] inside {CACHE_CHAINED, CACHE_HEAD} ||
                 (state[index] == CACHE_QUEUED && queued_at[index] >= model.cycle - 1));
          end
          if (!held) model.fail($sformatf("slot %0d pinned without a reduction", slot));
        end
      end
      pinned_prev = haz_alc_slot_pinned[LINES_MAX-1:0];

      // Head pulses decided in the cycle before, against the tags of that cycle
      for (int index = 0; index < TRACKERS; index++) begin
        if (haz_trk_head[index]) begin
          line = line_of[index];
          if (state[index] != CACHE_CHAINED && state[index] != CACHE_FLUSHING) begin
            model.fail($sformatf("head pulse to tracker %0d in state %s", index,
                                 state[index].name()));
          end else if (chain[line].size() == 0 || chain[line][0] != index) begin
            model.fail($sformatf("head pulse to tracker %0d, not the front", index));
          end else if (cached_prev[line] && kind[index] != RKIND_BYPASS) begin
            model.fail($sformatf("head pulse to tracker %0d on a cached line", index));
          end else if (granted[index] && kind[index] == RKIND_REDUCE) begin
            model.fail($sformatf("head pulse to granted reduction %0d", index));
          end
          state[index] = CACHE_HEAD;
          timer[index] = 1 + int'($urandom_range(5));
          counts[2]++;
        end
      end
      for (int index = 0; index < LINES_MAX; index++) cached_prev[index] = cached[index];

      // Line cache side for the next cycle
      alc_haz_drop         <= '0;
      alc_haz_queued_valid <= 1'b0;
      if (install_next >= 0) begin
        alc_haz_queued_valid <= 1'b1;
        alc_haz_queued_trk   <= trk_t'(install_next);
        begin
          int gone;
          gone = chain[line_of[install_next]].pop_front();
          if (chain[line_of[install_next]].size() != 0 && (granted[gone] || expect_step[gone])) begin
            woken_granted[chain[line_of[install_next]][0]] = 1'b1;
          end
        end
        state[install_next]     = CACHE_QUEUED;
        timer[install_next]     = 2 + int'($urandom_range(6));
        queued_at[install_next] = model.cycle;
        install_next            = -1;
      end
      for (int index = 0; index < LINES_MAX; index++) begin
        if ((flushing[index] || poisoned[index]) && drop_timer[index] > 0) begin
          drop_timer[index]--;
          if (drop_timer[index] == 0) begin
            alc_haz_drop[index] <= 1'b1;
            cached[index]       = 1'b0;
            if (flushing[index]) state[flusher[index]] = CACHE_CHAINED;
            flushing[index]     = 1'b0;
            poisoned[index]     = 1'b0;
            counts[3]++;
          end
        end
      end

      // A poisoned line is dropped once no reduction pins it
      for (int index = 0; index < LINES_MAX; index++) begin
        if (poisoned[index] && drop_timer[index] == 0) begin
          bit held;
          held = 1'b0;
          for (int other = 0; other < TRACKERS; other++) begin
            held |= kind[other] == RKIND_REDUCE && line_of[other] == index &&
                (granted[other] || installed[other]) && state[other] != CACHE_IDLE;
          end
          if (!held) drop_timer[index] = 1 + int'($urandom_range(4));
        end else if (!draining && cached[index] && !flushing[index] && !poisoned[index] &&
                     $urandom_range(199) == 0) begin
          poisoned[index] = 1'b1;
          counts[4]++;
        end
      end

      // Operands in
      for (int index = 0; index < TRACKERS; index++) begin
        if (granted[index] && !ready[index] && state[index] != CACHE_IDLE) begin
          if (ready_timer[index] > 0) ready_timer[index]--;
          if (ready_timer[index] == 0) ready[index] = 1'b1;
        end
      end

      // Heads finish: a valid atomic or reduction mostly installs its line, a head
      // reduction then reports its own DBID, and the others retire
      retire = '0;
      head_grant_next = -1;
      for (int index = 0; index < TRACKERS; index++) begin
        if (state[index] == CACHE_HEAD || state[index] == CACHE_QUEUED) begin
          if (timer[index] > 0) timer[index]--;
          if (timer[index] == 0) begin
            line = line_of[index];
            if (state[index] == CACHE_HEAD && kind[index] == RKIND_REDUCE && installed[index]) begin
              if (head_grant_next < 0 && !granted[index] && head_grant_late != index) begin
                head_grant_next    = index;
                ready_timer[index] = 1 + int'($urandom_range(12));
              end
            end else if (state[index] == CACHE_HEAD && kind[index] == RKIND_REDUCE &&
                         !cached[line] && $urandom_range(3) != 0) begin
              cached[line]     = 1'b1;
              installed[index] = 1'b1;
              timer[index]     = 1 + int'($urandom_range(4));
            end else if (state[index] == CACHE_HEAD && kind[index] == RKIND_ATOMIC &&
                         !cached[line] && install_next < 0 && $urandom_range(3) != 0) begin
              cached[line] = 1'b1;
              install_next = index;
            end else if (state[index] != CACHE_HEAD || install_next != index) begin
              retire[index] = 1'b1;
              if (state[index] == CACHE_HEAD) begin
                int gone;
                gone = chain[line].pop_front();
                if (chain[line].size() != 0 && (granted[gone] || expect_step[gone])) begin
                  woken_granted[chain[line][0]] = 1'b1;
                end
              end
              state[index]     = CACHE_IDLE;
              granted[index]   = 1'b0;
              installed[index] = 1'b0;
              ready[index]     = 1'b0;
            end
          end
        end
      end
      // An installed head reduction with its DBID is a front reduction from now on
      for (int index = 0; index < TRACKERS; index++) begin
        if (state[index] == CACHE_HEAD && kind[index] == RKIND_REDUCE && granted[index]) begin
          state[index] = CACHE_CHAINED;
        end
      end

      for (int index = 0; index < LINES_MAX; index++) begin
        alc_haz_tags[index] <= '{
            valid: cached[index],
            flushing: flushing[index],
            poisoned: poisoned[index],
            line: model.lines[index]
        };
      end
      alc_haz_ready <= (install_next < 0) && ($urandom_range(4) != 0);
      trk_haz_retire <= retire;
      trk_haz_reduce_granted <= head_grant_next >= 0 ? trk_vec_t'(1) << head_grant_next : '0;
      for (int index = 0; index < TRACKERS; index++) begin
        trk_haz_reduce_ready[index] <= ready[index];
      end

      // New request
      entry = -1;
      if (!draining && $urandom_range(99) < 60) begin
        int idle[$];
        for (int index = 0; index < TRACKERS; index++) begin
          if (state[index] == CACHE_IDLE && !retire[index]) idle.push_back(index);
        end
        if (idle.size() != 0) entry = idle[$urandom_range(idle.size() - 1)];
      end
      ing_alloc_valid <= entry >= 0;
      if (entry >= 0) begin
        line = int'($urandom_range(lines_used - 1));
        request = req_t'({
          $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
        });
        request.addr = {model.lines[line], LINE_OFFSET_W'($urandom())};
        case ($urandom_range(9))
          0: begin
            kind[entry] = RKIND_BYPASS;
            request.op = REQ_REDUCE;
            request.amo_posted = 1'b0;
          end
          1, 2: begin
            kind[entry] = RKIND_ATOMIC;
            request.op = REQ_ATOMIC;
            request.amo_op = amo_op_e'($urandom_range(12));
            request.amo_size64 = 1'b1;
            request.addr[2:0] = 3'd0;
            if ($urandom_range(3) == 0) begin
              request.op = REQ_SYNC;
              request.amo_op = amo_op_e'($urandom_range(2));
              request.amo_posted = 1'b0;
            end
          end
          3, 4, 5, 6, 7: begin
            kind[entry] = RKIND_REDUCE;
            request.op = REQ_REDUCE;
            request.amo_op = AMO_ADD;
            request.amo_posted = 1'b1;
            request.addr[LINE_OFFSET_W-1:0] = '0;
          end
          default: begin
            kind[entry] = RKIND_OTHER;
            request.op = req_op_e'($urandom_range(7));
          end
        endcase
        line_of[entry]   = line;
        alloc_at[entry]  = model.cycle;
        granted[entry]   = 1'b0;
        installed[entry] = 1'b0;
        ready[entry]     = 1'b0;
        chain[line].push_back(entry);
        state[entry]     = CACHE_CHAINED;
        ing_alloc_id  <= trk_t'(entry);
        ing_alloc_req <= request;
      end
    end

    for (int line = 0; line < LINES_MAX; line++) begin
      if (chain[line].size() != 0) model.fail($sformatf("line %0d still chained", line));
    end
    for (int index = 0; index < TRACKERS; index++) begin
      if (state[index] != CACHE_IDLE) begin
        model.fail($sformatf("tracker %0d stuck in %s", index, state[index].name()));
      end
    end
    $display("queue moves %0d (reductions %0d), flushes %0d, head pulses %0d, drops %0d,",
             counts[0], counts[7], counts[1], counts[2], counts[3]);
    $display("  poisoned lines %0d, grants %0d, runs of three stepped grants %0d", counts[4],
             counts[5], counts[6]);
    if (counts[7] == 0 || counts[1] == 0 || counts[4] == 0 || counts[6] == 0) begin
      model.fail("reduction traffic missed a case");
    end
  endtask

  function automatic bit corners_seen(bit need_reuse, bit need_multi);
    return model.seen_alloc_at_tail_retire != 0 && model.seen_alloc_at_head_retire != 0 &&
        model.seen_back_to_back != 0 && model.seen_long_chain != 0 &&
        (!need_reuse || model.seen_reuse_next_cycle != 0) &&
        (!need_multi || model.seen_multi_retire != 0);
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "hazard_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    model = new();
    model.clear();
    model.pick_lines();
    model.hold_max   = 6;
    model.retire_pct = 60;
    rst_n            = 1'b0;
    ing_alloc_valid  = 1'b0;
    ing_alloc_id     = '0;
    ing_alloc_req    = '0;
    trk_haz_retire   = '0;
    alc_haz_tags     = '0;
    alc_haz_drop     = '0;
    alc_haz_ready    = 1'b1;
    alc_haz_queued_valid = 1'b0;
    alc_haz_queued_trk   = '0;
    trk_haz_reduce_granted = '0;
    trk_haz_reduce_ready   = '0;
    vic_haz_alloc_valid = 1'b0;
    vic_haz_alloc_index = '0;
    vic_haz_alloc_line  = '0;
    vic_haz_retire      = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "hazard_directed": begin
        directed_cases();
        if (!corners_seen(1'b1, 1'b1)) model.fail("a directed case did not happen");
      end
      "hazard_random": begin
        run_random(20000, 70, 6);
        drain();
        if (!corners_seen(1'b1, 1'b1)) model.fail("random traffic missed a corner");
      end
      "hazard_one_line": begin
        model.hold_max   = 3;
        model.retire_pct = 80;
        for (int phase = 0; phase < 10; phase++) begin
          run_random(700, 90, 1);
          run_random(400, 15, 1);
        end
        drain();
        if (!corners_seen(1'b0, 1'b0)) model.fail("one-line traffic missed a corner");
      end
      "hazard_victim": begin
        model.hold_max   = 4;
        model.retire_pct = 60;
        run_victims(20000, 60, 20, 4);
        drain();
        $display("hazard_victim: %0d trackers waited behind a victim entry",
                 model.seen_behind_victim);
        if (model.seen_behind_victim < 100) model.fail("few trackers waited behind a victim");
      end
      "hazard_reset": begin
        run_random(3000, 70, 4);
        apply_reset();
        step(1'b1, 0, 0, '0);
        idle_cycle();
        if (model.state[0] != HEAD) model.fail("first allocation after reset is not head");
        run_random(3000, 70, 4);
        apply_reset();
        run_random(3000, 70, 4);
        drain();
      end
      "hazard_cache": begin
        run_cache(20000, 4);
      end
      "hazard_reduce": begin
        run_reduce(20000, 4);
      end
      default: model.fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s: %0d cycles, allocations beside a tail retire %0d, beside a head retire %0d,",
             test_name, model.cycle, model.seen_alloc_at_tail_retire,
             model.seen_alloc_at_head_retire);
    $display("  reuse next cycle %0d, back to back %0d, multiple retires %0d, long chains %0d",
             model.seen_reuse_next_cycle, model.seen_back_to_back, model.seen_multi_retire,
             model.seen_long_chain);
    if (model.errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, model.errors);
    $finish;
  end

endmodule
