// Directory pipeline testbench: lhn_dir alone, checked against dir_ref_pkg
module dir_tb;

  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_dir_pkg::*;
  import dir_ref_pkg::*;
  import dir_bench_pkg::*;

  logic                    clk;
  logic                    rst_n;
  logic                    dir_init_done;
  logic                    trk_dir_lookup_valid;
  logic                    dir_trk_lookup_ready;
  dir_lookup_t             trk_dir_lookup;
  logic        [BANKS-1:0] dir_trk_bank_free;
  // verilator lint_off UNUSEDSIGNAL
  // the bench keeps its own copy of the set it offered
  set_t                    dir_trk_busy_set;
  // verilator lint_on UNUSEDSIGNAL
  way_vec_t                trk_dir_busy_ways;
  way_vec_t                busy_next;
  logic                    dir_trk_result_valid;
  dir_result_t             dir_trk_result;
  logic                    dir_snp_job_valid;
  snp_job_t                dir_snp_job;
  agent_vec_t              ras_dir_quarantine;
  logic                    dir_ras_evt_valid;
  evt_t                    dir_ras_evt;
  victim_vec_t             vic_dir_valid;
  line_t       [VICTIMS-1:0] vic_dir_line;
  victim_vec_t             vic_dir_free;
  logic                    vic_dir_waiting;
  victim_vec_t             vic_dir_held;
  owner_t      [VICTIMS-1:0] vic_dir_held_owner;
  logic                    dir_vic_alloc_valid;
  vic_alloc_t              dir_vic_alloc;
  bcast_entry_t [BCAST_SETS-1:0] dir_ras_bcast;
  logic                    dir_ras_global_bcast;
  logic                    ras_dir_bcast_clear_valid;
  logic [BCAST_INDEX_W-1:0] ras_dir_bcast_clear_index;
  logic                    ras_dir_global_clear;
  evt_count_t              dir_ras_evt_count;
  logic                    ras_dir_scrub_valid;
  set_t                    ras_dir_scrub_set;
  logic                    dir_ras_scrub_ready;
  int                      cycle;

  lhn_dir dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dir_init_done       (dir_init_done),
      .trk_dir_lookup_valid(trk_dir_lookup_valid),
      .dir_trk_lookup_ready(dir_trk_lookup_ready),
      .trk_dir_lookup      (trk_dir_lookup),
      .dir_trk_bank_free   (dir_trk_bank_free),
      .dir_trk_busy_set    (dir_trk_busy_set),
      .trk_dir_busy_ways   (trk_dir_busy_ways),
      .vic_dir_valid       (vic_dir_valid),
      .vic_dir_line        (vic_dir_line),
      .vic_dir_free        (vic_dir_free),
      .vic_dir_waiting     (vic_dir_waiting),
      .vic_dir_held        (vic_dir_held),
      .vic_dir_held_owner  (vic_dir_held_owner),
      .dir_vic_alloc_valid (dir_vic_alloc_valid),
      .dir_vic_alloc       (dir_vic_alloc),
      .dir_vic_alloc_agent (),
      .dir_trk_result_valid(dir_trk_result_valid),
      .dir_trk_result      (dir_trk_result),
      .dir_snp_job_valid   (dir_snp_job_valid),
      .dir_snp_job         (dir_snp_job),
      .ras_dir_quarantine  (ras_dir_quarantine),
      .dir_ras_bcast       (dir_ras_bcast),
      .dir_ras_global_bcast(dir_ras_global_bcast),
      .ras_dir_bcast_clear_valid(ras_dir_bcast_clear_valid),
      .ras_dir_bcast_clear_index(ras_dir_bcast_clear_index),
      .ras_dir_global_clear(ras_dir_global_clear),
      .ras_dir_scrub_valid (ras_dir_scrub_valid),
      .ras_dir_scrub_set   (ras_dir_scrub_set),
      .dir_ras_scrub_ready (dir_ras_scrub_ready),
      .dir_ras_evt_valid   (dir_ras_evt_valid),
      .dir_ras_evt         (dir_ras_evt),
      .dir_ras_evt_count   (dir_ras_evt_count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // The tracker registers its busy mask for the set offered in the cycle before
  always @(posedge clk) begin
    cycle <= cycle + 1;
    trk_dir_busy_ways <= busy_next;
  end

  dir_bench bench;

  // Cycle
  // Outputs are sampled at the falling edge, the bench decides, then commit()
  // drives the inputs for the next rising edge.
  task automatic tick();
    @(negedge clk);
    bench.rst_n         = rst_n;
    bench.init_done     = dir_init_done;
    bench.bank_free_now = dir_trk_bank_free;
    bench.ready         = dir_trk_lookup_ready;
    bench.result_valid  = dir_trk_result_valid;
    bench.result        = dir_trk_result;
    bench.job_valid     = dir_snp_job_valid;
    bench.job           = dir_snp_job;
    bench.evt_valid     = dir_ras_evt_valid;
    bench.evt           = dir_ras_evt;
    bench.alloc_valid   = dir_vic_alloc_valid;
    bench.alloc         = dir_vic_alloc;
    bench.cycle         = cycle;
    bench.sample_cycle();
  endtask

  task automatic commit();
    trk_dir_lookup_valid = bench.lookup_valid;
    if (bench.lookup_valid) begin
      trk_dir_lookup = bench.lookup;
      busy_next      = bench.busy_next;
    end
    ras_dir_quarantine = bench.quarantine;
    ras_dir_scrub_valid = bench.scrub_valid;
    ras_dir_scrub_set  = bench.scrub_set;
    vic_dir_valid      = bench.vic_valid;
    vic_dir_free       = bench.vic_free;
    vic_dir_waiting    = bench.vic_waiting;
    vic_dir_held       = bench.vic_held;
    for (int index = 0; index < VICTIMS; index++) begin
      vic_dir_line[index]       = bench.vic_line[index];
      vic_dir_held_owner[index] = bench.vic_held_owner[index];
    end
    if (bench.backdoor_set >= 0) begin
      backdoor_flip(set_t'(bench.backdoor_set), bench.backdoor_bit);
      bench.backdoor_set = -1;
    end
    #1;
    if (bench.lookup_valid && !dir_trk_lookup_ready) begin
      bench.fail("lookup for a free bank not taken");
    end
    if (bench.scrub_valid && dir_ras_scrub_ready) begin
      bench.scrub_taken();
    end
  endtask

  // First bit of a double error, written straight into the RAM model
  function automatic void backdoor_flip(set_t set, int bit_index);
    row_addr_t row;
    row = set_row(set);
    case (set_bank(
        set
    ))
      2'd0: dut.gen_bank[0].u_ram.gen_model.memory[row][bit_index] ^= 1'b1;
      2'd1: dut.gen_bank[1].u_ram.gen_model.memory[row][bit_index] ^= 1'b1;
      2'd2: dut.gen_bank[2].u_ram.gen_model.memory[row][bit_index] ^= 1'b1;
      default: dut.gen_bank[3].u_ram.gen_model.memory[row][bit_index] ^= 1'b1;
    endcase
  endfunction

  task automatic idle_cycle();
    tick();
    commit();
  endtask

  task automatic drain();
    int limit;
    limit = cycle + 200;
    while (bench.busy_with_lookups() && cycle < limit) begin
      idle_cycle();
    end
    if (bench.busy_with_lookups()) begin
      bench.fail("lookups still in flight after the drain");
    end
  endtask

  // Reset for a few cycles, then wait out the init walk with every output idle
  task automatic reset_and_init(output int init_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    trk_dir_lookup_valid = 1'b0;
    repeat (3) begin
      tick();
      bench.check_idle();
    end
    bench.clear_state();
    rst_n = 1'b1;
    init_cycles = 1;
    tick();
    while (!dir_init_done && init_cycles < ROWS_PER_BANK + 64) begin
      bench.check_idle();
      commit();
      tick();
      init_cycles++;
    end
    if (!dir_init_done) begin
      bench.fail("init walk never ended");
    end
  endtask

  // Random
  task automatic run_random(int lookups, int issue_percent);
    dir_lookup_t lookup;
    int target;
    target = bench.fired + lookups;
    while (bench.fired < target) begin
      tick();
      bench.maybe_flip();
      bench.maybe_quarantine();
      if ($urandom_range(0, 99) < issue_percent && bench.pick_request(lookup)) begin
        bench.offer(lookup);
      end
      commit();
    end
    drain();
  endtask

  // Directed
  // One lookup as soon as its bank is free, then wait for its result
  task automatic lookup_once(req_op_e op, int src, line_t line);
    dir_lookup_t lookup;
    drain();
    lookup = '{
        owner: owner_t'(bench.free_tracker()),
        op: op,
        src: agent_t'(src),
        txn: txn_t'(src + 1),
        line: line
    };
    tick();
    while (!bench.bank_free(
        line_set(line)
    )) begin
      commit();
      tick();
    end
    bench.offer(lookup);
    commit();
    tick();
    while (!bench.last_valid) begin
      commit();
      tick();
    end
    commit();
  endtask

  function automatic agent_vec_t agents_of(int first, int last);
    agent_vec_t vector;
    vector = '0;
    for (int id = first; id <= last; id++) begin
      vector[id] = 1'b1;
    end
    return vector;
  endfunction

  function automatic agent_vec_t one(int agent);
    return agent_bit(agent_t'(agent));
  endfunction

  task automatic run_table();
    line_t line;
    set_t  set;
    int    a;
    int    b;
    int    c;
    set  = set_t'(SETS - 3);
    line = make_line(set, 1);
    a    = 1;
    b    = 2;
    c    = 3;
    bench.hold_max = 0;

    lookup_once(REQ_READ_SHARED, a, line);
    bench.expect_that(
        bench.last_result.state_before == DIR_I && bench.last_result.mem_read &&
                      bench.last_result.send_data && bench.last_result.grant == GRANT_E &&
                      !bench.last_result.snoop && bench.last_result.way_valid,
        "ReadShared on I reads memory and grants E");

    lookup_once(REQ_READ_SHARED, b, line);
    bench.expect_that(
        bench.last_result.state_before == DIR_O &&
                      bench.last_result.owner_agent == agent_t'(a) && bench.last_job_valid &&
                      bench.last_job.op == SNP_FWD_SHARED && bench.last_job.targets == one(
        a
        ) && bench.last_job.fwd_agent == agent_t'(b) && !bench.last_result.mem_read &&
            !bench.last_result.send_data && bench.last_result.grant == GRANT_S,
        "ReadShared on O forwards to the owner");

    lookup_once(REQ_READ_UNIQUE, c, line);
    bench.expect_that(
        bench.last_result.state_before == DIR_S && bench.last_job_valid &&
                      bench.last_job.op == SNP_INVALIDATE &&
                      bench.last_job.targets == (one(
        a) | one(b
        )) && bench.last_result.mem_read && bench.last_result.send_data &&
            bench.last_result.grant == GRANT_E,
        "ReadUnique on S invalidates the others and reads memory");

    lookup_once(REQ_CLEAN_UNIQUE, c, line);
    bench.expect_that(
        bench.last_result.state_before == DIR_O && !bench.last_job_valid &&
                      !bench.last_result.mem_read && !bench.last_result.send_data &&
                      bench.last_result.grant == GRANT_E,
        "CleanUnique by the owner is a Comp");

    lookup_once(REQ_WRITEBACK_FULL, a, line);
    bench.expect_that(bench.last_result.stale && !bench.last_job_valid,
                      "WriteBack from a non-owner is stale");

    lookup_once(REQ_READ_SHARED, a, line);
    lookup_once(REQ_CLEAN_UNIQUE, a, line);
    bench.expect_that(
        bench.last_result.state_before == DIR_S && bench.last_job_valid &&
                      bench.last_job.targets == one(
        c
        ) && !bench.last_result.mem_read && !bench.last_result.send_data &&
            bench.last_result.grant == GRANT_E,
        "CleanUnique by a sharer invalidates the others without data");

    lookup_once(REQ_WRITEBACK_PARTIAL, a, line);
    bench.expect_that(
        !bench.last_result.stale && bench.last_result.way_valid &&
                      !bench.last_result.mem_read && !bench.last_job_valid,
        "WriteBack from the owner takes the data");

    lookup_once(REQ_READ_SHARED, b, line);
    lookup_once(REQ_READ_NOSNP, c, line);
    bench.expect_that(
        bench.last_job_valid && bench.last_job.op == SNP_RECALL && bench.last_job.targets == one(b
        ) && bench.last_result.mem_read && bench.last_result.send_data &&
            bench.last_result.grant == GRANT_I,
        "ReadNoSnp on O recalls and reads memory");

    lookup_once(REQ_READ_NOSNP, b, line);
    bench.expect_that(
        bench.last_result.state_before == DIR_I && !bench.last_result.way_valid &&
                      bench.last_result.mem_read && !bench.last_job_valid,
        "ReadNoSnp on I makes no entry");

    lookup_once(REQ_READ_SHARED, a, line);
    lookup_once(REQ_READ_SHARED, b, line);
    lookup_once(REQ_EVICT, a, line);
    bench.expect_that(
        bench.last_result.state_before == DIR_S && bench.last_result.requester_present,
        "Evict by a sharer");
    lookup_once(REQ_EVICT, a, line);
    bench.expect_that(!bench.last_result.requester_present, "Evict by an agent already gone");
    lookup_once(REQ_WRITE_NOSNP, b, line);
    bench.expect_that(
        bench.last_job_valid && bench.last_job.op == SNP_INVALIDATE &&
                      bench.last_job.targets == one(
        b) && !bench.last_result.mem_read,
        "WriteNoSnp on S invalidates every sharer, requester included");

    lookup_once(REQ_READ_UNIQUE, a, line);
    lookup_once(REQ_ATOMIC, a, line);
    bench.expect_that(
        bench.last_job_valid && bench.last_job.op == SNP_RECALL && bench.last_job.targets == one(a
        ) && bench.last_result.mem_read, "Atomic on O recalls the owner, requester included");

    // a quarantined owner loses the line
    lookup_once(REQ_READ_UNIQUE, a, line);
    bench.quarantine = one(a);
    lookup_once(REQ_READ_SHARED, b, line);
    bench.expect_that(
        bench.last_result.lost_line && bench.last_result.mem_read &&
                      bench.last_result.grant == GRANT_E && !bench.last_job_valid &&
                      bench.last_evt_valid && bench.last_evt.kind == EVT_LOST_LINE &&
                      bench.last_evt.agent == agent_t'(a),
        "an owner in quarantine makes a lost line");
    bench.quarantine = '0;

    // a full set replays, and an Evict frees a way
    for (int index = 2; index <= WAYS; index++) begin
      lookup_once(REQ_READ_SHARED, a, make_line(set, index));
    end
    lookup_once(REQ_READ_SHARED, a, make_line(set, 40));
    bench.expect_that(
        !bench.last_result.replay && bench.last_result.way_valid && bench.last_alloc_valid &&
            bench.last_alloc.targets != '0,
        "a full set moves the pLRU way to the victim buffer");
    lookup_once(REQ_EVICT, a, make_line(set, 40));
    lookup_once(REQ_READ_SHARED, b, make_line(set, 41));
    bench.expect_that(!bench.last_result.replay && bench.last_result.way_valid &&
                      !bench.last_alloc_valid, "the way freed by an Evict is taken");

    if (PRESENCE_POINTERS) begin
      run_table_coarse();
    end
  endtask

  // lhn128: a fifth sharer turns the entry coarse
  task automatic run_table_coarse();
    line_t line;
    line = make_line(set_t'(SETS - 2), 1);
    lookup_once(REQ_READ_SHARED, 0, line);
    lookup_once(REQ_READ_SHARED, 9, line);
    lookup_once(REQ_READ_SHARED, 17, line);
    lookup_once(REQ_READ_SHARED, 25, line);
    lookup_once(REQ_READ_SHARED, 33, line);
    lookup_once(REQ_READ_UNIQUE, 60, line);
    bench.expect_that(
        bench.last_job_valid && bench.last_job.op == SNP_INVALIDATE &&
                      bench.last_job.targets == agents_of(
        0, 39), "a coarse entry snoops whole groups");

    lookup_once(REQ_READ_SHARED, 1, line);
    lookup_once(REQ_READ_SHARED, 2, line);
    lookup_once(REQ_READ_SHARED, 3, line);
    lookup_once(REQ_READ_SHARED, 4, line);
    lookup_once(REQ_READ_SHARED, 100, line);
    lookup_once(REQ_EVICT, 100, line);
    lookup_once(REQ_CLEAN_UNIQUE, 60, line);
    bench.expect_that(
        bench.last_result.mem_read && bench.last_result.send_data &&
                      bench.last_job_valid &&
                      bench.last_job.targets ==
                      ((agents_of(
        0, 7) | agents_of(56, 63) | agents_of(96, 103)) & ~one(60)),
        "CleanUnique on a coarse entry is a ReadUnique, and Evict keeps the group");
  endtask

  // A set filled by misses at one per cycle, then one more miss after a gap.
  // Every way is held by a tracker, some only through results still in the
  // pipeline, so the extra miss replays for busy ways.
  task automatic run_busy();
    dir_lookup_t lookup;
    set_t        set;
    bench.hold_min = 40;
    bench.hold_max = 60;
    for (int gap = 0; gap <= 6; gap++) begin
      set = set_t'(16 + gap * 4);
      drain();
      for (int index = 0; index <= WAYS; index++) begin
        lookup = '{
            owner: owner_t'(bench.free_tracker()),
            op: REQ_READ_SHARED,
            src: agent_t'(index % 4),
            txn: txn_t'(index),
            line: make_line(set, index)
        };
        tick();
        if (index == WAYS) begin
          for (int wait_cycle = 0; wait_cycle < gap; wait_cycle++) begin
            commit();
            tick();
          end
        end
        while (!bench.bank_free(
            set
        )) begin
          commit();
          tick();
        end
        bench.offer(lookup);
        commit();
      end
      while (bench.pending.size() != 0) begin
        idle_cycle();
      end
      bench.expect_that(
          bench.last_result.replay && bench.last_result.replay_cause == REPLAY_BUSY_WAYS, $sformatf(
          "a set of busy ways replays, gap %0d", gap));
    end
    drain();
  endtask

  // Burst
  // Hits on eight lines of each set in turn, switching sets after each run
  task automatic burst(set_t set_a, set_t set_b, int run, output real rate);
    dir_lookup_t lookup;
    set_t        set;
    line_t       line;
    int          first;
    int          last;
    int          count;
    count = 0;
    first = -1;
    last  = -1;
    while (count < 256) begin
      tick();
      set = ((count / run) % 2 == 0) ? set_a : set_b;
      line = make_line(
          set, (set_a == set_b) ? count % 8 : ((count / (2 * run)) * run + count % run) % 8);
      if (bench.bank_free(
              set
          ) && !bench.line_active.exists(
              line
          ) && bench.free_tracker() >= 0) begin
        lookup = '{
            owner: owner_t'(bench.free_tracker()),
            op: REQ_READ_SHARED,
            src: agent_t'(1),
            txn: txn_t'(count),
            line: line
        };
        bench.offer(lookup);
        if (first < 0) begin
          first = cycle;
        end
        last = cycle;
        count++;
      end
      commit();
    end
    drain();
    rate = real'(count) / real'(last - first + 1);
  endtask

  task automatic run_burst();
    set_t set_a;
    set_t set_b;
    real  rate_one;
    real  rate_two;
    real  rate_pairs;
    set_a = set_t'(8);
    set_b = set_t'(12);
    bench.hold_max = 0;
    for (int index = 0; index < 8; index++) begin
      lookup_once(REQ_READ_SHARED, 1, make_line(set_a, index));
      lookup_once(REQ_READ_SHARED, 1, make_line(set_b, index));
    end
    drain();
    burst(set_a, set_a, 1, rate_one);
    burst(set_a, set_b, 1, rate_two);
    burst(set_a, set_b, 2, rate_pairs);
    $display(
        "dir_same_set_burst: %0.3f lookups per cycle on one set, %0.3f alternating two sets of one bank, %0.3f in runs of two",
        rate_one, rate_two, rate_pairs);
    if (rate_one < 1.0 || rate_two < 1.0 || rate_pairs < 1.0) begin
      bench.fail("same-set burst below one lookup per cycle");
    end
  endtask

  // Victims
  // Offer a lookup as soon as its bank is free, without waiting for the result
  task automatic offer_now(int owner, req_op_e op, int src, line_t line);
    dir_lookup_t lookup;
    lookup = '{
        owner: owner_t'(owner < 0 ? bench.free_tracker() : owner),
        op: op,
        src: agent_t'(src),
        txn: txn_t'(src),
        line: line
    };
    tick();
    while (!bench.bank_free(
        line_set(line)
    )) begin
      commit();
      tick();
    end
    bench.offer(lookup);
    commit();
  endtask

  task automatic fill_set(set_t set, int lines);
    for (int index = 0; index < lines; index++) begin
      lookup_once(REQ_READ_SHARED, 1 + index % 3, make_line(set, index));
    end
    drain();
  endtask

  function automatic line_t next_victim(set_t set);
    return bench.model.way_line[int'(set)*WAYS+bench.model.plru_pick(set, bench.model.used[set])];
  endfunction

  // A miss in a full set evicts while a lookup for the victim follows one to six
  // cycles behind: up to three behind it finds the victim carried in the row,
  // later ones in the buffer, and each waits for it (DR-03).
  task automatic run_victim();
    set_t  set;
    line_t victim;
    int    waits_before;
    int    moves_before;
    int    first;
    real   rate;
    bench.hold_max   = 0;
    bench.victim_min = 60;
    bench.victim_max = 80;
    for (int gap = 1; gap <= 6; gap++) begin
      set = set_t'(40 + gap * 4);
      fill_set(set, WAYS);
      victim       = next_victim(set);
      waits_before = bench.victim_waits;
      offer_now(-1, REQ_READ_UNIQUE, 2, make_line(set, 100 + gap));
      repeat (gap - 1) idle_cycle();
      offer_now(-1, REQ_READ_SHARED, 3, victim);
      drain();
      if (bench.victim_waits != waits_before + 1) begin
        bench.fail($sformatf("the lookup %0d cycles behind the eviction did not wait for it", gap));
      end
    end

    // eight evicting misses on one set, one per cycle
    set = set_t'(80);
    fill_set(set, WAYS);
    moves_before = bench.evicts;
    first = cycle;
    for (int index = 0; index < VICTIMS; index++) begin
      offer_now(-1, REQ_READ_UNIQUE, 4, make_line(set, 200 + index));
    end
    rate = real'(VICTIMS) / real'(cycle - first);
    drain();
    $display("dir_victim: %0.3f evicting lookups per cycle on one set", rate);
    if (bench.evicts != moves_before + VICTIMS || rate < 1.0) begin
      bench.fail("a same-set burst of evicting misses did not run at one per cycle");
    end
  endtask

  // A victim entry held for the oldest full-buffer replay goes to that tracker
  // only (DR-06)
  task automatic run_victim_hold();
    set_t set;
    set = set_t'(90);
    bench.hold_max = 0;
    fill_set(set, WAYS);
    bench.vic_waiting       = 1'b1;
    bench.vic_held[5]       = 1'b1;
    bench.vic_held_owner[5] = owner_t'(7);
    offer_now(9, REQ_READ_SHARED, 2, make_line(set, 50));
    drain();
    bench.expect_that(
        bench.last_result.replay && bench.last_result.replay_cause == REPLAY_VICTIM_FULL,
        "a lookup without the held entry replays for a full buffer");
    offer_now(7, REQ_READ_SHARED, 2, make_line(set, 50));
    tick();
    while (!bench.last_valid) begin
      commit();
      tick();
    end
    bench.vic_held    = '0;
    bench.vic_waiting = 1'b0;
    commit();
    bench.expect_that(!bench.last_result.replay && bench.last_alloc_valid &&
                      bench.last_alloc.index == victim_t'(5),
                      "the tracker the entry is held for moves its victim into it");
    drain();
  endtask

  // Broadcast sets
  // Two flips in one entry make it uncorrectable on the next read
  task automatic plant_double(set_t set, int way);
    @(negedge clk);
    backdoor_flip(set, way * CODE_W + 3);
    backdoor_flip(set, way * CODE_W + 11);
    bench.model.mark_bad(set, way);
  endtask

  task automatic run_bcast();
    set_t  set;
    line_t lost;
    int    way;
    int    limit;
    agent_vec_t everyone;
    everyone = '1;
    bench.hold_max = 0;
    set = set_t'(120);
    fill_set(set, 3);
    lost = make_line(set, 1);
    way  = bench.model.entries[lost].way;
    plant_double(set, way);

    lookup_once(REQ_READ_SHARED, 2, lost);
    bench.expect_that(
        bench.last_job_valid && bench.last_job.op == SNP_RECALL &&
            bench.last_job.targets == (everyone & ~one(2)) && bench.last_result.mem_read &&
            bench.last_result.grant == GRANT_E && bench.last_evt_valid &&
            bench.last_evt.kind == EVT_DIR_UNCORRECTABLE,
        "the read that finds the error recalls every agent but the requester");
    idle_cycle();
    bench.expect_that(dir_ras_bcast[0].valid && dir_ras_bcast[0].set == set &&
                      dir_ras_bcast[0].disabled == way_vec_t'(1) << way,
                      "the set enters the broadcast-set table");

    lookup_once(REQ_WRITEBACK_FULL, 4, make_line(set, 30));
    bench.expect_that(bench.last_result.stale && bench.last_job_valid &&
                      bench.last_job.op == SNP_RECALL && bench.last_job.targets == everyone &&
                      !bench.last_evt_valid,
                      "a writeback that misses recalls every agent, the requester included");
    lookup_once(REQ_EVICT, 5, make_line(set, 31));
    bench.expect_that(!bench.last_job_valid, "an Evict that misses does not broadcast");
    lookup_once(REQ_READ_SHARED, 6, make_line(set, 0));
    bench.expect_that(bench.last_job_valid && bench.last_job.op == SNP_FWD_SHARED,
                      "a hit on an enabled way is served from its entry");

    // software clears the entry, the disabled way is rewritten as invalid
    bench.free_reads = 1'b1;
    @(negedge clk);
    ras_dir_bcast_clear_valid = 1'b1;
    ras_dir_bcast_clear_index = '0;
    idle_cycle();
    ras_dir_bcast_clear_valid = 1'b0;
    limit = cycle + 50;
    while (dir_ras_bcast[0].valid && cycle < limit) begin
      idle_cycle();
    end
    repeat (4) idle_cycle();
    bench.free_reads = 1'b0;
    bench.expect_that(!dir_ras_bcast[0].valid, "the cleared entry is freed after the rewrite");
    bench.model.bad[set] = '0;
    bench.table_mask.delete(set);
    lookup_once(REQ_READ_SHARED, 2, make_line(set, 32));
    bench.expect_that(!bench.last_job_valid && bench.last_result.way_valid,
                      "a cleared set no longer broadcasts");

    // a ninth set puts the directory in broadcast mode
    for (int index = 0; index <= BCAST_SETS; index++) begin
      set = set_t'(140 + index * 4);
      fill_set(set, 1);
      plant_double(set, bench.model.entries[make_line(set, 0)].way);
      lookup_once(REQ_READ_NOSNP, 3, make_line(set, 9));
    end
    repeat (4) idle_cycle();
    bench.expect_that(dir_ras_global_bcast && bench.overflows == 1,
                      "a ninth broadcast set turns on broadcast mode");
    lookup_once(REQ_READ_UNIQUE, 2, make_line(set_t'(300), 1));
    bench.expect_that(bench.last_job_valid && bench.last_job.op == SNP_RECALL,
                      "in broadcast mode a miss in a clean set broadcasts");
    @(negedge clk);
    ras_dir_global_clear = 1'b1;
    idle_cycle();
    ras_dir_global_clear = 1'b0;
    bench.global_bcast = 1'b0;
    repeat (2) idle_cycle();
    lookup_once(REQ_READ_UNIQUE, 2, make_line(set_t'(300), 2));
    bench.expect_that(!bench.last_job_valid && !dir_ras_global_bcast,
                      "software ends broadcast mode");
  endtask

  // Scrubs
  // Request a scrub of one set and hold it until the directory takes it
  task automatic scrub_now(set_t set);
    int limit;
    limit = cycle + 50;
    tick();
    bench.scrub_valid = 1'b1;
    bench.scrub_set   = set;
    commit();
    while (bench.scrub_valid && cycle < limit) begin
      tick();
      commit();
    end
    if (bench.scrub_valid) begin
      bench.fail($sformatf("scrub of set %0d never taken", set));
      bench.scrub_valid = 1'b0;
    end
  endtask

  // We follow lookups that change a set with a scrub request for the set one to
  // four cycles later. Up to three behind, the scrub takes its row from the bypass
  // and the lookups ahead leave their write to it, so it must write the row back
  // although it corrected nothing. At four the bank is being written, and the
  // scrub is taken a cycle later from the RAM. Every line of the set is then
  // looked up and checked against the model.
  task automatic run_scrub_behind_lookup();
    set_t set;
    int   next_set;
    bench.hold_max = 0;
    next_set = 100;
    for (int gap = 1; gap <= 4; gap++) begin
      for (int pattern = 0; pattern < 5; pattern++) begin
        set = set_t'(next_set);
        next_set += 3;
        fill_set(set, 3);

        case (pattern)
          // a miss that allocates
          0: offer_now(-1, REQ_READ_SHARED, 4, make_line(set, 3));
          // an owned line becomes shared
          1: offer_now(-1, REQ_READ_SHARED, 5, make_line(set, 0));
          // the owner gives its line up
          2: offer_now(-1, REQ_EVICT, 2, make_line(set, 1));
          // two updates in consecutive cycles
          3: begin
            offer_now(-1, REQ_READ_UNIQUE, 6, make_line(set, 2));
            offer_now(-1, REQ_READ_SHARED, 7, make_line(set, 4));
          end
          // a miss, and a lookup of its line right behind the scrub
          default: offer_now(-1, REQ_READ_SHARED, 4, make_line(set, 3));
        endcase
        repeat (gap - 1) idle_cycle();
        scrub_now(set);
        if (pattern == 4) begin
          offer_now(-1, REQ_READ_SHARED, 5, make_line(set, 3));
        end

        // Let the scrub leave D4 before the checks. A lookup up to three behind it
        // would take the row from the bypass and write it back in its place.
        repeat (5) idle_cycle();
        drain();

        for (int index = 0; index <= 4; index++) begin
          lookup_once(REQ_READ_SHARED, 8 + index, make_line(set, index));
        end
      end
    end
    drain();
    repeat (8) idle_cycle();

    $display(
        "dir_scrub_behind_lookup: %0d scrubs, %0d one cycle behind a lookup of the set, %0d two, %0d three",
        bench.scrubs, bench.scrub_gaps.exists(1) ? bench.scrub_gaps[1] : 0,
        bench.scrub_gaps.exists(2) ? bench.scrub_gaps[2] : 0,
        bench.scrub_gaps.exists(3) ? bench.scrub_gaps[3] : 0);
    for (int gap = 1; gap <= 3; gap++) begin
      if (!bench.scrub_gaps.exists(gap)) begin
        bench.fail($sformatf("no scrub ran %0d cycles behind a lookup of its set", gap));
      end
    end
  endtask

  // Init, reset
  task automatic run_init(int init_cycles);
    dir_lookup_t lookup;
    if (init_cycles < ROWS_PER_BANK || init_cycles > ROWS_PER_BANK + 4) begin
      bench.fail($sformatf("init walk took %0d cycles for %0d rows", init_cycles, ROWS_PER_BANK));
    end
    bench.hold_max = 0;
    for (int set = 0; set < SETS; set++) begin
      lookup = '{
          owner: owner_t'(set % TRACKERS),
          op: REQ_READ_NOSNP,
          src: '0,
          txn: '0,
          line: make_line(set_t'(set), 0)
      };
      while (!bench.bank_free(
          set_t'(set)
      ) || bench.trk_active[set%TRACKERS]) begin
        commit();
        tick();
      end
      bench.offer(lookup);
      commit();
      tick();
    end
    commit();
    drain();
  endtask

  task automatic run_reset();
    dir_lookup_t lookup;
    int init_cycles;
    run_random(1500, 90);
    // reset with lookups in flight
    for (int i = 0; i < 700; i++) begin
      tick();
      if (bench.pick_request(lookup)) begin
        bench.offer(lookup);
      end
      commit();
    end
    reset_and_init(init_cycles);
    // a lookup in the first cycle the directory takes one
    if (!bench.pick_request(lookup)) begin
      bench.fail("no lookup to offer after reset");
    end else begin
      bench.offer(lookup);
    end
    commit();
    run_random(1500, 90);
  endtask

  // Main
  initial begin
    string name;
    int    seed;
    int    lookups;
    int    init_cycles;

    if (!$value$plusargs("test=%s", name)) begin
      name = "dir_random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("lookups=%d", lookups)) begin
      lookups = 20000;
    end
    void'($urandom(seed));

    bench = new(name);
    cycle = 0;
    rst_n = 1'b0;
    trk_dir_lookup_valid = 1'b0;
    trk_dir_lookup = '0;
    busy_next = '0;
    ras_dir_quarantine = '0;
    vic_dir_valid = '0;
    vic_dir_line = '0;
    vic_dir_free = '1;
    vic_dir_waiting = 1'b0;
    vic_dir_held = '0;
    vic_dir_held_owner = '0;
    ras_dir_bcast_clear_valid = 1'b0;
    ras_dir_bcast_clear_index = '0;
    ras_dir_global_clear = 1'b0;
    ras_dir_scrub_valid = 1'b0;
    ras_dir_scrub_set = '0;

    reset_and_init(init_cycles);
    commit();

    case (name)
      "dir_init": run_init(init_cycles);
      "dir_table": run_table();
      "dir_same_set_burst": run_burst();
      "dir_busy": run_busy();
      "dir_victim": run_victim();
      "dir_victim_hold": run_victim_hold();
      "dir_bcast": run_bcast();
      "dir_scrub_behind_lookup": run_scrub_behind_lookup();
      "dir_random": begin
        bench.setup_footprint(4, 20, PRESENCE_POINTERS ? 24 : 8);
        bench.quarantine_on = 1'b1;
        bench.hold_max = 40;
        run_random(lookups, 85);
      end
      "dir_flip_single": begin
        bench.setup_footprint(4, 14, 8);
        bench.single_permille = 40;
        run_random(lookups, 85);
      end
      "dir_flip_double": begin
        bench.setup_footprint(6, 14, 8);
        bench.single_permille = 20;
        bench.double_permille = 1;
        run_random(lookups, 85);
      end
      "dir_reset": begin
        bench.setup_footprint(4, 20, 8);
        run_reset();
      end
      default: bench.fail($sformatf("unknown test %s", name));
    endcase

    bench.report();
    if (bench.errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s (%0d errors)", name, bench.errors);
    end
    $finish;
  end

endmodule
