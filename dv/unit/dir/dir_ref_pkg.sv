// Transaction-level model of the directory, written from the request table
package dir_ref_pkg;

  import lhn_cfg_pkg::*;
  import lhn_pkg::*;

  // lhn128: four pointers, then groups of eight agents
  localparam int POINTER_SLOTS = 4;
  localparam int GROUP_SIZE = 8;

  typedef struct {
    dir_state_e state;
    bit         coarse;
    agent_vec_t agents;  // listed agents, or every agent of every set group when coarse
    int         way;
  } ref_entry_t;

  typedef struct {
    dir_result_t result;
    bit          job_valid;
    snp_job_t    job;
    bit          evict;
    vic_alloc_t  alloc;
  } ref_out_t;

  // What the lookup knows of the victim buffer and the broadcast state
  typedef struct {
    bit          in_victim;
    victim_t     in_victim_index;
    victim_vec_t available;
    bit          global_bcast;
  } ref_victim_view_t;

  function automatic agent_vec_t agent_bit(agent_t agent);
    agent_vec_t vector;
    vector = '0;
    vector[agent] = 1'b1;
    return vector;
  endfunction

  function automatic agent_vec_t group_agents(agent_t agent);
    agent_vec_t vector;
    int first;
    vector = '0;
    first  = (int'(agent) / GROUP_SIZE) * GROUP_SIZE;
    for (int id = first; id < first + GROUP_SIZE && id < AGENTS; id++) begin
      vector[id] = 1'b1;
    end
    return vector;
  endfunction

  function automatic int count_agents(agent_vec_t vector);
    int count;
    count = 0;
    for (int id = 0; id < AGENTS; id++) begin
      count += int'(vector[id]);
    end
    return count;
  endfunction

  function automatic agent_t lowest_agent(agent_vec_t vector);
    for (int id = 0; id < AGENTS; id++) begin
      if (vector[id]) begin
        return agent_t'(id);
      end
    end
    return '0;
  endfunction

  class dir_ref;

    ref_entry_t              entries       [      line_t];
    way_vec_t                used          [       set_t];
    way_vec_t                bad           [       set_t];
    logic       [PLRU_W-1:0] tree          [       set_t];
    line_t                   way_line[int];

    // lookups per request and state seen, and lookups that found a coarse entry
    int                      seen_count    [REQ_ATOMIC+1] [3];
    int                      coarse_hits;

    function void clear();
      entries.delete();
      coarse_hits = 0;
      foreach (seen_count[op, state]) begin
        seen_count[op][state] = 0;
      end
      used.delete();
      bad.delete();
      tree.delete();
      way_line.delete();
    endfunction

    function void touch_set(set_t set);
      if (!used.exists(set)) begin
        used[set] = '0;
        bad[set]  = '0;
        tree[set] = '0;
      end
    endfunction

    // Pseudo-LRU: a node bit of 1 sends the choice to the upper half of its ways
    function int plru_pick(set_t set, way_vec_t candidates);
      int node;
      int first;
      int span;
      bit lower_any;
      bit upper_any;
      bit go_upper;
      node  = 0;
      first = 0;
      for (int level = 0; level < WAY_W; level++) begin
        span = WAYS >> (level + 1);
        lower_any = 1'b0;
        upper_any = 1'b0;
        for (int way = first; way < first + span; way++) begin
          lower_any |= candidates[way];
          upper_any |= candidates[way+span];
        end
        go_upper = tree[set][node] ? upper_any : !lower_any;
        if (go_upper) begin
          first += span;
        end
        node = 2 * node + 1 + int'(go_upper);
      end
      return first;
    endfunction

    function void plru_touch(set_t set, int way);
      int node;
      bit upper;
      node = 0;
      for (int level = 0; level < WAY_W; level++) begin
        upper = ((way >> (WAY_W - 1 - level)) & 1) != 0;
        tree[set][node] = !upper;
        node = 2 * node + 1 + int'(upper);
      end
    endfunction

    // ECC outcomes seen by a read of the row
    function void mark_bad(set_t set, int way);
      touch_set(set);
      if (used[set][way]) begin
        entries.delete(way_line[int'(set)*WAYS+way]);
        used[set][way] = 1'b0;
      end
      bad[set][way] = 1'b1;
    endfunction

    function void reset_plru(set_t set);
      touch_set(set);
      tree[set] = '0;
    endfunction

    function bit is_bad(set_t set, int way);
      return bad.exists(set) && bad[set][way];
    endfunction

    function int lowest_bad(set_t set);
      if (!bad.exists(set)) begin
        return -1;
      end
      for (int way = 0; way < WAYS; way++) begin
        if (bad[set][way]) begin
          return way;
        end
      end
      return -1;
    endfunction

    function agent_vec_t presence_of(line_t line);
      if (!entries.exists(line)) begin
        return '0;
      end
      return entries[line].agents;
    endfunction

    // One lookup, in pipeline order
    function void lookup(dir_lookup_t request, agent_vec_t quarantine, way_vec_t busy,
                         ref_victim_view_t view, output ref_out_t out);
      set_t       set;
      bit         hit;
      ref_entry_t entry;
      agent_vec_t listed;
      agent_vec_t present;
      agent_vec_t others;
      agent_t     owner;
      bit         lost;
      dir_state_e seen;
      bit         requester_in;
      bit         owner_is_requester;
      agent_t     requester;

      dir_state_e after;
      agent_vec_t agents_after;
      bit         coarse_after;
      bit         snoop;
      snp_op_e    snoop_op;
      agent_vec_t targets;
      bit         forward;
      bit         mem_read;
      bit         send_data;
      grant_e     grant;
      bit         stale;
      bit         as_read_unique;

      bit         allocate;
      bit         replay;
      int         way;
      way_vec_t   free_ways;
      way_vec_t   idle_ways;
      bit         bcast_miss;
      bit         evict;
      int         evict_index;
      line_t      evict_line;
      ref_entry_t evict_entry;

      set       = line_set(request.line);
      requester = request.src;
      touch_set(set);

      hit   = entries.exists(request.line);
      entry = '{state: DIR_I, coarse: 1'b0, agents: '0, way: 0};
      if (hit) begin
        entry = entries[request.line];
      end

      // presence with quarantined agents stripped; a coarse entry keeps its groups
      listed             = entry.coarse ? entry.agents : (entry.agents & ~quarantine);
      present            = entry.agents & ~quarantine;
      others             = present & ~agent_bit(requester);
      owner              = (hit && entry.state == DIR_O) ? lowest_agent(entry.agents) : '0;
      lost               = hit && entry.state == DIR_O && quarantine[owner];
      seen               = (!hit || lost || present == '0) ? DIR_I : entry.state;
      requester_in       = present[requester];
      owner_is_requester = owner == requester;
      seen_count[request.op][seen]++;
      coarse_hits += int'(hit && entry.coarse);

      after          = seen;
      agents_after   = listed;
      coarse_after   = entry.coarse;
      snoop          = 1'b0;
      snoop_op       = SNP_INVALIDATE;
      targets        = '0;
      forward        = 1'b0;
      mem_read       = 1'b0;
      send_data      = 1'b0;
      grant          = GRANT_I;
      stale          = 1'b0;
      as_read_unique = 1'b0;

      case (request.op)
        REQ_READ_SHARED: begin
          if (seen == DIR_O && !owner_is_requester) begin
            snoop    = 1'b1;
            snoop_op = SNP_FWD_SHARED;
            targets  = agent_bit(owner);
            forward  = 1'b1;
            grant    = GRANT_S;
            after    = DIR_S;
            add_agent(listed, entry.coarse, requester, agents_after, coarse_after);
          end else if (seen == DIR_S) begin
            mem_read  = 1'b1;
            send_data = 1'b1;
            grant     = GRANT_S;
            after     = DIR_S;
            add_agent(listed, entry.coarse, requester, agents_after, coarse_after);
          end else begin
            mem_read     = 1'b1;
            send_data    = 1'b1;
            grant        = GRANT_E;
            after        = DIR_O;
            agents_after = agent_bit(requester);
            coarse_after = 1'b0;
          end
        end

        REQ_READ_UNIQUE: as_read_unique = 1'b1;

        REQ_CLEAN_UNIQUE: begin
          if (seen == DIR_S && requester_in && !entry.coarse) begin
            snoop = others != '0;
            targets = others;
            grant = GRANT_E;
            after = DIR_O;
            agents_after = agent_bit(requester);
            coarse_after = 1'b0;
          end else if (seen == DIR_O && owner_is_requester) begin
            grant = GRANT_E;
            after = DIR_O;
            agents_after = agent_bit(requester);
            coarse_after = 1'b0;
          end else begin
            as_read_unique = 1'b1;
          end
        end

        REQ_WRITEBACK_FULL, REQ_WRITEBACK_PARTIAL: begin
          if (seen == DIR_O && owner_is_requester) begin
            after = DIR_I;
          end else begin
            stale = 1'b1;
          end
        end

        REQ_EVICT: begin
          if (requester_in && !entry.coarse) begin
            agents_after = listed & ~agent_bit(requester);
            if (agents_after == '0) begin
              after = DIR_I;
            end
          end
        end

        REQ_READ_NOSNP: begin
          mem_read  = 1'b1;
          send_data = 1'b1;
          if (seen == DIR_O) begin
            snoop    = 1'b1;
            snoop_op = SNP_RECALL;
            targets  = agent_bit(owner);
            after    = DIR_I;
          end
        end

        REQ_WRITE_NOSNP, REQ_ATOMIC: begin
          mem_read = request.op == REQ_ATOMIC;
          if (seen == DIR_S) begin
            snoop   = 1'b1;
            targets = present;
          end else if (seen == DIR_O) begin
            snoop    = 1'b1;
            snoop_op = SNP_RECALL;
            targets  = agent_bit(owner);
          end
          after = DIR_I;
        end

        default: ;
      endcase

      if (as_read_unique) begin
        grant        = GRANT_E;
        after        = DIR_O;
        agents_after = agent_bit(requester);
        coarse_after = 1'b0;
        if (seen == DIR_O && !owner_is_requester) begin
          snoop    = 1'b1;
          snoop_op = SNP_FWD_UNIQUE;
          targets  = agent_bit(owner);
          forward  = 1'b1;
        end else begin
          mem_read  = 1'b1;
          send_data = 1'b1;
          if (seen == DIR_S && others != '0) begin
            snoop   = 1'b1;
            targets = others;
          end
        end
      end

      // A miss in a broadcast set recalls every agent, the requester too unless it
      // is a coherent read, which then continues as ReadUnique on I.
      bcast_miss = (view.global_bcast || bad[set] != '0) && !hit && request.op != REQ_EVICT;
      if (bcast_miss) begin
        snoop    = 1'b1;
        snoop_op = SNP_RECALL;
        forward  = 1'b0;
        targets  = ~quarantine;
        if (request.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE}) begin
          targets      = ~quarantine & ~agent_bit(requester);
          mem_read     = 1'b1;
          send_data    = 1'b1;
          grant        = GRANT_E;
          after        = DIR_O;
          agents_after = agent_bit(requester);
          coarse_after = 1'b0;
        end
        snoop = targets != '0;
      end

      // way: the hit, an invalid way, or a victim
      allocate  = !hit && after != DIR_I && !view.in_victim && bad[set] != '1;
      free_ways = ~used[set] & ~bad[set];
      idle_ways = used[set] & ~bad[set] & ~busy;
      evict     = allocate && free_ways == '0 && idle_ways != '0 && view.available != '0;
      replay    = view.in_victim || (allocate && free_ways == '0 && !evict);
      way       = 0;
      if (hit) begin
        way = entry.way;
      end else if (allocate && free_ways != '0) begin
        way = plru_pick(set, free_ways);
      end else if (evict) begin
        way = plru_pick(set, idle_ways);
      end

      out = '{result: '0, job_valid: 1'b0, job: '0, evict: 1'b0, alloc: '0};
      out.result.owner = request.owner;
      out.result.set = set;
      out.result.way = way_t'(way);
      out.result.state_before = hit ? entry.state : DIR_I;
      out.result.owner_agent = owner;
      out.result.requester_present = requester_in;
      out.result.lost_line = lost;

      if (replay) begin
        out.result.replay = 1'b1;
        if (view.in_victim) begin
          out.result.replay_cause = REPLAY_IN_VICTIM;
          out.result.victim       = view.in_victim_index;
        end else begin
          out.result.replay_cause = (idle_ways != '0) ? REPLAY_VICTIM_FULL : REPLAY_BUSY_WAYS;
        end
        return;
      end

      // the victim leaves the row in the same write
      if (evict) begin
        evict_line  = way_line[int'(set)*WAYS+way];
        evict_entry = entries[evict_line];
        evict_index = 0;
        while (!view.available[evict_index]) begin
          evict_index++;
        end
        entries.delete(evict_line);
        used[set][way]  = 1'b0;
        out.evict       = 1'b1;
        out.alloc.index = victim_t'(evict_index);
        out.alloc.line  = evict_line;
        out.alloc.state = evict_entry.state;
        out.alloc.targets = evict_entry.agents & ~quarantine;
        out.alloc.lost  = evict_entry.state == DIR_O &&
            quarantine[lowest_agent(evict_entry.agents)];
      end

      out.result.way_valid = hit || (allocate && !replay);
      out.result.snoop     = snoop;
      out.result.snoop_op  = snoop_op;
      out.result.mem_read  = mem_read;
      out.result.send_data = send_data;
      out.result.grant     = grant;
      out.result.stale     = stale;
      out.job_valid        = snoop;
      out.job.owner        = request.owner;
      out.job.op           = snoop_op;
      out.job.targets      = targets;
      out.job.fwd_agent    = forward ? requester : '0;
      out.job.fwd_txn      = forward ? request.txn : '0;
      out.job.line         = request.line;

      // directory after
      if (hit && after == DIR_I) begin
        entries.delete(request.line);
        used[set][way] = 1'b0;
      end else if (after != DIR_I) begin
        if (allocate) begin
          used[set][way] = 1'b1;
          way_line[int'(set)*WAYS+way] = request.line;
        end
        entries[request.line] = '{
            state: after,
            coarse: coarse_after,
            agents: agents_after,
            way: way
        };
        plru_touch(set, way);
      end
    endfunction

    // P plus R: a fifth pointer turns the entry coarse
    static function void add_agent(agent_vec_t listed, bit coarse, agent_t agent,
                                   output agent_vec_t agents_after, output bit coarse_after);
      agent_vec_t grouped;
      coarse_after = coarse;
      if (coarse) begin
        agents_after = listed | group_agents(agent);
      end else if (PRESENCE_POINTERS && !listed[agent] && count_agents(
              listed
          ) == POINTER_SLOTS) begin
        grouped = group_agents(agent);
        for (int id = 0; id < AGENTS; id++) begin
          if (listed[id]) begin
            grouped |= group_agents(agent_t'(id));
          end
        end
        agents_after = grouped;
        coarse_after = 1'b1;
      end else begin
        agents_after = listed | agent_bit(agent);
      end
    endfunction

  endclass

endpackage
