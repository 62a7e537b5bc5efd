// Directory testbench state: tracker emulation, bit flips and result checking
package dir_bench_pkg;

  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_dir_pkg::*;
  import dir_ref_pkg::*;

  import "DPI-C" function void dir_flip_arm(
    input int ram_id,
    input int addr,
    input int bit_index
  );
  import "DPI-C" function void dir_flip_clear();
  import "DPI-C" function int dir_flip_overflow();
  import "DPI-C" function int dir_flip_read_pop(
    output int ram_id,
    output int addr,
    output int bit_index
  );

  // RAM word layout, for placing flips
  localparam int CODE_W = ENTRY_W + ENTRY_CHECK_W;
  localparam int PLRU_CODE_LSB = WAYS * CODE_W;
  localparam int PLRU_CODE_W = PLRU_W + PLRU_CHECK_W;
  localparam int PLRU_WAY = -1;

  typedef struct {
    dir_lookup_t lookup;
    int          fire_cycle;
    way_vec_t    busy;
    bit          read;
    int          flip_bit;
  } pending_t;

  typedef struct {
    int       fire_cycle;
    set_t     set;
    way_vec_t touched;
  } history_t;

  typedef struct {
    bit is_double;
    int way;
  } armed_t;

  // victim-buffer inputs as driven in one cycle
  typedef struct {
    victim_vec_t valid;
    line_t       line [VICTIMS];
    victim_vec_t free;
  } victim_drive_t;

  typedef struct {
    int      fire_cycle;
    set_t    set;
    line_t   line;
    victim_t index;
  } eviction_t;

  function automatic line_t make_line(set_t set, int index);
    tag_t tag;
    tag = tag_t'(index * 7 + 3);
    return {tag[TAG_W-1:INTERLEAVE_W], set, tag[INTERLEAVE_W-1:0]};
  endfunction

  function automatic int ram_key(set_t set);
    return int'(set_bank(set)) * ROWS_PER_BANK + int'(set_row(set));
  endfunction

  function automatic dir_result_t masked(dir_result_t result);
    dir_result_t copy;
    copy = result;
    if (!copy.way_valid) begin
      copy.way = '0;
    end
    if (!copy.snoop) begin
      copy.snoop_op = SNP_FWD_SHARED;
    end
    if (!(copy.replay && copy.replay_cause == REPLAY_IN_VICTIM)) begin
      copy.victim = '0;
    end
    return copy;
  endfunction

  class dir_bench;

    // DUT outputs, captured at the falling edge
    bit                      rst_n;
    bit                      init_done;
    logic        [BANKS-1:0] bank_free_now;
    bit                      ready;
    bit                      result_valid;
    dir_result_t             result;
    bit                      job_valid;
    snp_job_t                job;
    bit                      evt_valid;
    evt_t                    evt;
    bit                      alloc_valid;
    vic_alloc_t              alloc;
    int                      cycle;

    // DUT inputs, driven after each cycle's decisions
    bit                      lookup_valid;
    dir_lookup_t             lookup;
    way_vec_t                busy_next;
    agent_vec_t              quarantine;
    int                      backdoor_set;
    int                      backdoor_bit;
    victim_vec_t             vic_valid;
    line_t                   vic_line             [VICTIMS];
    victim_vec_t             vic_free;
    bit                      vic_waiting;
    victim_vec_t             vic_held;
    owner_t                  vic_held_owner       [VICTIMS];
    bit                      scrub_valid;
    set_t                    scrub_set;

    // victim buffer emulation
    int                      vic_free_at          [VICTIMS];
    bit                      vic_alloc_pending;
    vic_alloc_t              vic_alloc_next;
    victim_drive_t           drive_history        [int];
    int                      alloc_history        [int];
    eviction_t               evictions            [$];
    int                      victim_min;
    int                      victim_max;

    // broadcast-set table as the model sees it
    way_vec_t                table_mask           [set_t];
    bit                      global_bcast;
    int                      global_since;
    int                      overflows;
    int                      evicts;
    int                      victim_waits;
    int                      bcast_lookups;

    // patrol scrubs, counted by cycles since the last lookup of their set
    int                      scrub_fire_cycle;
    set_t                    scrub_fire_set;
    int                      scrub_gaps           [int];
    int                      scrubs;

    dir_ref                  model;
    string                   test_name;
    int                      errors;

    pending_t                pending              [       $];
    history_t                history              [       $];
    armed_t                  armed[int];
    int                      set_last_issue       [   set_t];
    bit                      line_active          [  line_t];

    // tracker emulation
    bit                      trk_active           [TRACKERS];
    bit                      trk_recorded         [TRACKERS];
    bit                      trk_waiting          [TRACKERS];
    set_t                    trk_set              [TRACKERS];
    way_t                    trk_way              [TRACKERS];
    line_t                   trk_line             [TRACKERS];
    int                      trk_retire_at        [TRACKERS];
    int                      trk_record_at        [TRACKERS];
    int                      hold_min;
    int                      hold_max;

    // last result, for directed checks
    bit                      last_valid;
    dir_result_t             last_result;
    bit                      last_job_valid;
    snp_job_t                last_job;
    bit                      last_evt_valid;
    evt_t                    last_evt;
    bit                      last_alloc_valid;
    vic_alloc_t              last_alloc;
    bit                      free_reads;

    // traffic
    set_t                    footprint            [       $];
    int                      lines_per_set;
    int                      agents_in_use        [       $];
    int                      single_permille;
    int                      double_permille;
    bit                      quarantine_on;

    // statistics
    int                      fired;
    int                      replays;
    int                      replays_busy;
    int                      snoops;
    int                      events_correctable;
    int                      events_uncorrectable;
    int                      events_lost;

    function new(string name);
      model           = new();
      test_name       = name;
      errors          = 0;
      hold_min        = 0;
      hold_max        = 12;
      lookup_valid    = 1'b0;
      lookup          = '0;
      busy_next       = '0;
      quarantine      = '0;
      backdoor_set    = -1;
      single_permille = 0;
      double_permille = 0;
      quarantine_on   = 1'b0;
      free_reads      = 1'b0;
      victim_min      = 2;
      victim_max      = 30;
      clear_state();
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 20) begin
        $display("ERROR %s (cycle %0d): %s", test_name, cycle, message);
      end
    endfunction

    function bit bank_free(set_t set);
      return bank_free_now[set_bank(set)];
    endfunction

    // A tracker registers a result at the end of its cycle, so the mask offered
    // with a lookup leaves out the result seen in the same cycle.
    function way_vec_t busy_for(set_t set);
      way_vec_t busy;
      busy = '0;
      for (int owner = 0; owner < TRACKERS; owner++) begin
        if (trk_active[owner] && trk_recorded[owner] && trk_set[owner] == set &&
            trk_record_at[owner] < cycle) begin
          busy[trk_way[owner]] = 1'b1;
        end
      end
      return busy;
    endfunction

    function int free_tracker();
      int start;
      start = $urandom_range(0, TRACKERS - 1);
      for (int i = 0; i < TRACKERS; i++) begin
        if (!trk_active[(start+i)%TRACKERS]) begin
          return (start + i) % TRACKERS;
        end
      end
      return -1;
    endfunction

    function bit any_active();
      foreach (trk_active[owner]) begin
        if (trk_active[owner]) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit busy_with_lookups();
      return pending.size() != 0 || any_active() || !victims_idle();
    endfunction

    function void clear_state();
      model.clear();
      pending.delete();
      history.delete();
      armed.delete();
      set_last_issue.delete();
      line_active.delete();
      for (int owner = 0; owner < TRACKERS; owner++) begin
        trk_active[owner]   = 1'b0;
        trk_recorded[owner] = 1'b0;
        trk_waiting[owner]  = 1'b0;
      end
      backdoor_set = -1;
      dir_flip_clear();
      vic_valid         = '0;
      vic_free          = '1;
      vic_waiting       = 1'b0;
      vic_held          = '0;
      vic_alloc_pending = 1'b0;
      for (int index = 0; index < VICTIMS; index++) begin
        vic_line[index]       = '0;
        vic_held_owner[index] = '0;
        vic_free_at[index]    = 0;
      end
      drive_history.delete();
      alloc_history.delete();
      evictions.delete();
      table_mask.delete();
      global_bcast = 1'b0;
      global_since = 0;
      overflows    = 0;
      evicts       = 0;
      victim_waits = 0;
      bcast_lookups = 0;
      scrub_valid      = 1'b0;
      scrub_set        = '0;
      scrub_fire_cycle = -1;
      scrub_gaps.delete();
      scrubs = 0;
    endfunction

    // Victim inputs for this cycle, kept for the checks at D1 and D3
    function void drive_victims();
      victim_drive_t drive;
      vic_free = ~vic_valid & ~vic_held;
      drive.valid = vic_valid;
      drive.free  = vic_free;
      for (int index = 0; index < VICTIMS; index++) begin
        drive.line[index] = vic_line[index];
      end
      drive_history[cycle] = drive;
      if (drive_history.exists(cycle - 16)) begin
        drive_history.delete(cycle - 16);
      end
      if (alloc_history.exists(cycle - 16)) begin
        alloc_history.delete(cycle - 16);
      end
    endfunction

    // What the lookup fired in fire_cycle saw of the victim buffer
    function ref_victim_view_t victim_view(dir_lookup_t request, int fire_cycle);
      ref_victim_view_t view;
      victim_drive_t    at_d1;
      set_t             set;
      set = line_set(request.line);
      view.in_victim = 1'b0;
      view.in_victim_index = '0;
      view.available = '0;
      view.global_bcast = global_bcast && cycle >= global_since;
      if (drive_history.exists(fire_cycle + 1)) begin
        at_d1 = drive_history[fire_cycle+1];
        for (int index = VICTIMS - 1; index >= 0; index--) begin
          if (at_d1.valid[index] && at_d1.line[index] == request.line) begin
            view.in_victim = 1'b1;
            view.in_victim_index = victim_t'(index);
          end
        end
      end
      // victims carried by the rows of the three lookups ahead
      foreach (evictions[i]) begin
        if (evictions[i].set == set && evictions[i].fire_cycle >= fire_cycle - 3 &&
            evictions[i].fire_cycle < fire_cycle && evictions[i].line == request.line) begin
          view.in_victim = 1'b1;
          view.in_victim_index = evictions[i].index;
        end
      end
      if (drive_history.exists(fire_cycle + 3)) begin
        view.available = drive_history[fire_cycle+3].free;
        if (vic_waiting) begin
          view.available = '0;
        end
        for (int index = 0; index < VICTIMS; index++) begin
          if (vic_held[index] && vic_held_owner[index] == request.owner) begin
            view.available[index] = 1'b1;
          end
        end
        if (alloc_history.exists(fire_cycle + 3) && alloc_history[fire_cycle+3] >= 0) begin
          view.available[alloc_history[fire_cycle+3]] = 1'b0;
        end
      end
      return view;
    endfunction

    // Victim entries: a move becomes visible the cycle after D4, and entries
    // drain after a random time
    function void step_victims();
      if (vic_alloc_pending) begin
        vic_valid[vic_alloc_next.index] = 1'b1;
        vic_line[vic_alloc_next.index]  = vic_alloc_next.line;
        vic_free_at[vic_alloc_next.index] = cycle + $urandom_range(victim_min, victim_max);
        vic_alloc_pending = 1'b0;
      end
      for (int index = 0; index < VICTIMS; index++) begin
        if (vic_valid[index] && vic_free_at[index] <= cycle) begin
          vic_valid[index] = 1'b0;
        end
      end
    endfunction

    function bit victims_idle();
      return vic_valid == '0 && !vic_alloc_pending;
    endfunction

    function void check_idle();
      if (result_valid || job_valid || evt_valid || bank_free_now != '0 || ready || init_done) begin
        fail("outputs not idle in reset or init");
      end
    endfunction

    function void retire(int owner);
      trk_active[owner]   = 1'b0;
      trk_recorded[owner] = 1'b0;
      line_active.delete(trk_line[owner]);
    endfunction

    // Checking
    function void check_result(pending_t entry);
      ref_out_t expected;
      way_vec_t busy;
      set_t     set;
      bit       expect_evt;
      evt_t     want;
      evt_t     got;
      int       bad_way;
      armed_t   flip;
      int       key;
      bit       plru_double;
      bit       single;
      int       single_way;
      ref_victim_view_t view;
      bit       new_bad;

      set         = line_set(entry.lookup.line);
      key         = ram_key(set);

      // ECC seen by the read, applied before the lookup
      plru_double = 1'b0;
      single      = 1'b0;
      single_way  = 0;
      if (entry.read && entry.flip_bit >= 0) begin
        if (!armed.exists(key)) begin
          fail($sformatf("read of set %0d flipped bit %0d that was never armed", set, entry.flip_bit
               ));
        end else begin
          flip = armed[key];
          armed.delete(key);
          if (flip.is_double && flip.way == PLRU_WAY) begin
            model.reset_plru(set);
            plru_double = 1'b1;
          end else if (flip.is_double) begin
            model.mark_bad(set, flip.way);
          end else begin
            single     = 1'b1;
            single_way = flip.way;
          end
        end
      end
      bad_way = entry.read ? model.lowest_bad(set) : -1;

      // a disabled way is reported once, when it enters the table
      new_bad = 1'b0;
      if (bad_way >= 0) begin
        if (!table_mask.exists(set)) begin
          new_bad = 1'b1;
          if (table_mask.size() < BCAST_SETS) begin
            table_mask[set] = model.bad[set];
          end else if (!global_bcast) begin
            global_bcast = 1'b1;
            global_since = cycle + 2;
          end
        end else if ((model.bad[set] & ~table_mask[set]) != '0) begin
          new_bad = 1'b1;
          table_mask[set] |= model.bad[set];
        end
      end

      // busy: tracker snapshot plus the ways of the four lookups just ahead
      busy = entry.busy;
      foreach (history[i]) begin
        if (history[i].set == set && history[i].fire_cycle >= entry.fire_cycle - 4 &&
            history[i].fire_cycle < entry.fire_cycle) begin
          busy |= history[i].touched;
        end
      end

      view = victim_view(entry.lookup, entry.fire_cycle);
      model.lookup(entry.lookup, quarantine, busy, view, expected);

      if (alloc_valid !== expected.evict) begin
        fail($sformatf("victim move %0b, want %0b", alloc_valid, expected.evict));
      end else if (expected.evict && alloc !== expected.alloc) begin
        fail($sformatf("victim move\n  got  %p\n  want %p", alloc, expected.alloc));
      end
      if (expected.evict) begin
        evicts++;
        vic_alloc_pending = 1'b1;
        vic_alloc_next    = expected.alloc;
        evictions.push_back('{fire_cycle: entry.fire_cycle, set: set, line: expected.alloc.line,
                              index: expected.alloc.index});
        while (evictions.size() > 16) begin
          void'(evictions.pop_front());
        end
      end
      alloc_history[cycle] = expected.evict ? int'(expected.alloc.index) : -1;
      victim_waits += int'(expected.result.replay &&
                           expected.result.replay_cause == REPLAY_IN_VICTIM);
      bcast_lookups += int'(expected.job_valid && expected.job.op == SNP_RECALL &&
                            (view.global_bcast || model.bad[set] != '0));

      if (cycle - entry.fire_cycle != 4) begin
        fail($sformatf("result %0d cycles after the lookup", cycle - entry.fire_cycle));
      end

      if (masked(result) !== masked(expected.result)) begin
        fail($sformatf(
             "result for %s from %0d, line %h:\n  got  %p\n  want %p",
             entry.lookup.op.name(),
             entry.lookup.src,
             entry.lookup.line,
             masked(
                 result
             ),
             masked(
                 expected.result
             )
             ));
      end

      if (job_valid !== expected.job_valid) begin
        fail($sformatf("snoop job valid %0b, want %0b", job_valid, expected.job_valid));
      end else if (expected.job_valid && job !== expected.job) begin
        fail($sformatf("snoop job\n  got  %p\n  want %p", job, expected.job));
      end

      // the most severe event
      expect_evt = 1'b1;
      want       = '0;
      want.owner = entry.lookup.owner;
      want.set   = set;
      want.line  = entry.lookup.line;
      want.agent = entry.lookup.src;
      if (bad_way >= 0 && new_bad) begin
        want.kind = EVT_DIR_UNCORRECTABLE;
        want.way  = way_t'(bad_way);
      end else if (bad_way < 0 && plru_double) begin
        want.kind   = EVT_DIR_UNCORRECTABLE;
        want.detail = 2'd1;
      end else if (expected.result.lost_line) begin
        want.kind  = EVT_LOST_LINE;
        want.agent = expected.result.owner_agent;
        want.way   = expected.result.way;
      end else if (bad_way < 0 && single) begin
        want.kind = EVT_DIR_CORRECTABLE;
        if (single_way == PLRU_WAY) begin
          want.detail = 2'd1;
        end else begin
          want.way = way_t'(single_way);
        end
      end else begin
        expect_evt = 1'b0;
      end

      if (evt_valid !== expect_evt) begin
        fail($sformatf("event valid %0b, want %0b (%s)", evt_valid, expect_evt, want.kind.name()));
      end else if (expect_evt) begin
        got = evt;
        if (want.kind != EVT_LOST_LINE) begin
          if (got.syndrome == '0) begin
            fail("ECC event with a zero syndrome");
          end
          got.syndrome = '0;
        end
        if (got !== want) begin
          fail($sformatf("event\n  got  %p\n  want %p", evt, want));
        end
        case (want.kind)
          EVT_DIR_CORRECTABLE:   events_correctable++;
          EVT_DIR_UNCORRECTABLE: events_uncorrectable++;
          default:               events_lost++;
        endcase
      end

      history.push_back('{fire_cycle: entry.fire_cycle, set: set,
                        touched:
                        (
                        !expected.result.replay && expected.result.way_valid
                        ) ?
                        way_vec_t'(1) << expected.result.way
                        : '0
                        });
      while (history.size() > 8) begin
        void'(history.pop_front());
      end

      replays += int'(expected.result.replay);
      replays_busy += int'(expected.result.replay && expected.result.replay_cause == REPLAY_BUSY_WAYS);
      snoops += int'(expected.job_valid);
    endfunction

    // One cycle
    function void sample_cycle();
      int       ram_id;
      int       addr;
      int       bit_index;
      int       owner;
      pending_t entry;

      last_valid   = 1'b0;
      lookup_valid = 1'b0;
      if (!rst_n) begin
        return;
      end
      step_victims();

      // the table overflow is reported in a cycle of its own choosing
      if (evt_valid && evt.kind == EVT_BCAST_OVERFLOW) begin
        overflows++;
        evt_valid = 1'b0;
      end

      // results
      if (result_valid) begin
        if (pending.size() == 0) begin
          fail("result without a lookup");
        end else begin
          entry = pending.pop_front();
          check_result(entry);
          owner = int'(entry.lookup.owner);
          trk_waiting[owner] = 1'b0;
          if (result.replay) begin
            retire(owner);
          end else begin
            trk_recorded[owner]  = result.way_valid;
            trk_set[owner]       = result.set;
            trk_way[owner]       = result.way;
            trk_record_at[owner] = cycle;
            trk_retire_at[owner] = cycle + $urandom_range(hold_min, hold_max);
          end
          last_valid     = 1'b1;
          last_result    = result;
          last_job_valid = job_valid;
          last_job       = job;
          last_evt_valid = evt_valid;
          last_evt       = evt;
          last_alloc_valid = alloc_valid;
          last_alloc     = alloc;
        end
      end else if (job_valid || evt_valid || alloc_valid) begin
        fail("snoop job, victim move or event without a result");
      end
      if (!result_valid) begin
        alloc_history[cycle] = -1;
      end

      // RAM reads at the edge just passed belong to the lookup that fired there
      while (dir_flip_read_pop(
          ram_id, addr, bit_index
      ) != 0) begin
        if (free_reads && (pending.size() == 0 || pending[$].fire_cycle != cycle - 1)) begin
          // a rewrite of a cleared broadcast set reads its row
        end else if (scrub_fire_cycle >= 0 && scrub_fire_cycle == cycle - 1) begin
          if (ram_id != RAM_ID_DIR_BANK0 + int'(set_bank(scrub_fire_set)) ||
              addr != int'(set_row(scrub_fire_set))) begin
            fail("RAM read of another row than the scrub's");
          end else if (bit_index >= 0) begin
            fail("bit flipped on a scrub read");
          end
        end else if (pending.size() == 0 || pending[$].fire_cycle != cycle - 1 ||
                     pending[$].read) begin
          fail($sformatf("RAM read of bank %0d row %0d without a lookup", ram_id, addr));
        end else if (ram_id != RAM_ID_DIR_BANK0 + int'(set_bank(
                line_set(pending[$].lookup.line)
            )) || addr != int'(set_row(
                line_set(pending[$].lookup.line)
            ))) begin
          fail("RAM read of another row than the lookup's");
        end else begin
          pending[$].read     = 1'b1;
          pending[$].flip_bit = bit_index;
        end
      end
      if (dir_flip_overflow() != 0) begin
        fail("read log overflow");
      end
      drive_victims();

      // retirements
      for (int id = 0; id < TRACKERS; id++) begin
        if (trk_active[id] && !trk_waiting[id] && trk_retire_at[id] <= cycle) begin
          retire(id);
        end
      end
    endfunction

    // Offer a lookup in this cycle. Its bank is free, so it fires at the next edge.
    function void offer(dir_lookup_t request);
      int   owner;
      set_t set;
      owner                     = int'(request.owner);
      set                       = line_set(request.line);
      lookup                    = request;
      lookup_valid              = 1'b1;
      busy_next                 = busy_for(set);
      trk_active[owner]         = 1'b1;
      trk_waiting[owner]        = 1'b1;
      trk_recorded[owner]       = 1'b0;
      trk_line[owner]           = request.line;
      line_active[request.line] = 1'b1;
      set_last_issue[set]       = cycle;
      pending.push_back('{lookup: request, fire_cycle: cycle, busy: busy_next, read: 1'b0,
                        flip_bit: -1});
      fired++;
    endfunction

    // The directory took the scrub at the edge after this cycle
    function void scrub_taken();
      int gap;
      gap = set_last_issue.exists(scrub_set) ? cycle - set_last_issue[scrub_set] : 0;
      scrub_fire_cycle = cycle;
      scrub_fire_set   = scrub_set;
      scrub_valid      = 1'b0;
      scrubs++;
      if (scrub_gaps.exists(gap)) begin
        scrub_gaps[gap]++;
      end else begin
        scrub_gaps[gap] = 1;
      end
    endfunction

    // Traffic
    function void setup_footprint(int sets, int lines, int agents);
      footprint.delete();
      agents_in_use.delete();
      for (int i = 0; i < sets; i++) begin
        // two sets per bank, so bank conflicts and same-set runs both occur
        footprint.push_back(set_t'(5 + (i / 2) + (i % 2) * 8));
      end
      lines_per_set = lines;
      for (int i = 0; i < agents; i++) begin
        agents_in_use.push_back((i * 37 + 1) % AGENTS);
      end
    endfunction

    function req_op_e random_op();
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 28) return REQ_READ_SHARED;
      if (pick < 40) return REQ_READ_UNIQUE;
      if (pick < 52) return REQ_CLEAN_UNIQUE;
      if (pick < 58) return REQ_WRITEBACK_FULL;
      if (pick < 62) return REQ_WRITEBACK_PARTIAL;
      if (pick < 77) return REQ_EVICT;
      if (pick < 85) return REQ_READ_NOSNP;
      if (pick < 93) return REQ_WRITE_NOSNP;
      return REQ_ATOMIC;
    endfunction

    function bit pick_request(output dir_lookup_t request);
      int         owner;
      int         start;
      set_t       set;
      line_t      line;
      agent_vec_t holders;
      request = '0;
      owner   = free_tracker();
      if (owner < 0) begin
        return 1'b0;
      end
      for (int attempt = 0; attempt < 8; attempt++) begin
        set  = footprint[$urandom_range(0, footprint.size()-1)];
        line = make_line(set, $urandom_range(0, lines_per_set - 1));
        if (line_active.exists(line) || !bank_free(set)) begin
          continue;
        end
        request.owner = owner_t'(owner);
        request.op    = random_op();
        request.line  = line;
        request.txn   = txn_t'($urandom());
        request.src   = agent_t'(agents_in_use[$urandom_range(0, agents_in_use.size() - 1)]);
        // writebacks, evicts and upgrades mostly come from a listed agent
        holders = model.presence_of(line) & ~quarantine;
        if (request.op inside {REQ_WRITEBACK_FULL, REQ_WRITEBACK_PARTIAL, REQ_EVICT,
                               REQ_CLEAN_UNIQUE} && holders != '0 && $urandom_range(
                0, 3
            ) != 0) begin
          start = $urandom_range(0, AGENTS - 1);
          for (int count = 0; count < AGENTS; count++) begin
            if (holders[(start+count)%AGENTS]) begin
              request.src = agent_t'((start + count) % AGENTS);
              break;
            end
          end
        end
        if (quarantine[request.src]) begin
          continue;
        end
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Arm a single flip on the next read of a row, or flip one bit of a word now
    // and arm the second for its next read.
    function void maybe_flip();
      set_t set;
      int   key;
      int   way;
      int   first;
      int   width;
      int   bit_a;
      int   bit_b;
      bit   is_double;
      if (single_permille == 0 && double_permille == 0) begin
        return;
      end
      is_double = $urandom_range(0, 999) < double_permille;
      if (!is_double && $urandom_range(0, 999) >= single_permille) begin
        return;
      end
      set = footprint[$urandom_range(0, footprint.size()-1)];
      key = ram_key(set);
      if (armed.exists(key)) begin
        return;
      end
      // the backdoor flip must not race a row write still in flight
      if (is_double && set_last_issue.exists(set) && cycle - set_last_issue[set] <= 5) begin
        return;
      end
      if ($urandom_range(0, 7) == 0) begin
        way   = PLRU_WAY;
        first = PLRU_CODE_LSB;
        width = PLRU_CODE_W;
      end else begin
        way = $urandom_range(0, WAYS - 1);
        if (model.is_bad(set, way)) begin
          return;
        end
        first = way * CODE_W;
        width = CODE_W;
      end
      bit_a = first + $urandom_range(0, width - 1);
      bit_b = bit_a;
      while (bit_b == bit_a) begin
        bit_b = first + $urandom_range(0, width - 1);
      end
      if (is_double) begin
        backdoor_set = int'(set);
        backdoor_bit = bit_a;
      end
      dir_flip_arm(RAM_ID_DIR_BANK0 + int'(set_bank(set)), int'(set_row(set)), bit_b);
      armed[key] = '{is_double: is_double, way: way};
    endfunction

    function void maybe_quarantine();
      if (!quarantine_on) begin
        return;
      end
      if (quarantine == '0 && $urandom_range(0, 399) == 0) begin
        quarantine[agents_in_use[$urandom_range(0, agents_in_use.size()-1)]] = 1'b1;
      end else if (quarantine != '0 && $urandom_range(0, 199) == 0) begin
        quarantine = '0;
      end
    endfunction

    function void expect_that(bit condition, string what);
      if (!condition) begin
        fail($sformatf(
             "directed: %s\n  result %p\n  job %0b %p", what, last_result, last_job_valid, last_job
             ));
      end
    endfunction

    function void report();
      $display(
          "%s: %0d lookups, %0d replays (%0d for busy ways, %0d for a line in the victim buffer), %0d snoop jobs, %0d victims, %0d broadcasts, events: %0d correctable, %0d uncorrectable, %0d lost line, %0d overflow",
          test_name, fired, replays, replays_busy, victim_waits, snoops, evicts, bcast_lookups,
          events_correctable, events_uncorrectable, events_lost, overflows);
      for (int op = 0; op <= REQ_ATOMIC; op++) begin
        req_op_e name;
        name = req_op_e'(op);
        $display("  %s: seen I %0d, S %0d, O %0d", name.name(), model.seen_count[op][DIR_I],
                 model.seen_count[op][DIR_S], model.seen_count[op][DIR_O]);
      end
      $display("  lookups on a coarse entry: %0d", model.coarse_hits);
    endfunction

  endclass

endpackage
