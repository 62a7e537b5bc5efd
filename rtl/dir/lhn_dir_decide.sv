// D3 of the directory pipeline: tag compare, request table and row update.
// The hit entry is decoded with the quarantine mask applied, the request table
// gives the home action and the entry after the lookup, and a miss that makes an
// entry takes an invalid way chosen by pLRU, or evicts the pLRU choice among the
// idle valid ways into a victim entry. A miss in a broadcast set recalls every
// agent. The new row goes to D4 to be encoded and written, and to younger lookups
// of the same set through the bypass, together with the victims it carries.

module lhn_dir_decide
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_dir_pkg::*;
(
    input  dir_lookup_t lookup,
    input  dir_row_t    row,
    input  way_vec_t    busy,
    input  agent_vec_t  quarantine,
    input  carry_list_t carry,
    input  logic        in_victim,
    input  victim_t     in_victim_index,
    input  victim_vec_t victim_free,
    input  logic        bcast_all,
    output dir_result_t result,
    output logic        job_valid,
    output snp_job_t    job,
    output dir_row_t    row_new,
    output way_vec_t    touched,
    output logic        evict,
    output victim_t     evict_index,
    output dir_entry_t  evict_entry,
    output carry_list_t carry_new
);

  localparam agent_vec_t ALL_AGENTS = {AGENTS{1'b1}};

  tag_t   lookup_tag;
  agent_t requester;

  assign lookup_tag = line_tag(lookup.line);
  assign requester  = lookup.src;

  // Tag compare over the good valid ways
  way_vec_t way_valid;
  way_vec_t way_match;

  for (genvar way = 0; way < WAYS; way++) begin : gen_compare
    assign way_valid[way] = (row.ways[way].state inside {DIR_S, DIR_O}) && !row.bad[way];
    assign way_match[way] = way_valid[way] && (row.ways[way].tag == lookup_tag);
  end

  logic       hit;
  // verilator lint_off UNUSEDSIGNAL
  // the match vector is one-hot already
  way_vec_t   hit_onehot;
  // verilator lint_on UNUSEDSIGNAL
  way_t       hit_way;
  dir_entry_t entry;

  lhn_ffs #(
      .N(WAYS)
  ) u_hit (
      .in    (way_match),
      .found (hit),
      .onehot(hit_onehot),
      .index (hit_way)
  );

  always_comb begin
    entry = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (way_match[way]) begin
        entry |= row.ways[way];
      end
    end
  end

  // Own line carried as a victim of a lookup ahead
  logic [CARRY-1:0] carry_match;
  logic             carried;
  victim_t          carried_index;

  for (genvar slot = 0; slot < CARRY; slot++) begin : gen_carry
    assign carry_match[slot] = carry[slot].valid && (carry[slot].tag == lookup_tag);
  end

  always_comb begin
    carried_index = in_victim_index;
    for (int slot = CARRY - 1; slot >= 0; slot--) begin
      if (carry_match[slot]) begin
        carried_index = carry[slot].index;
      end
    end
  end

  assign carried = |carry_match;

  logic    victim_wait;
  victim_t victim_wait_index;

  assign victim_wait       = in_victim || carried;
  assign victim_wait_index = carried ? carried_index : in_victim_index;

  // Broadcast set: a way is disabled, or the whole directory broadcasts
  logic bcast_miss;

  assign bcast_miss = (bcast_all || (|row.bad)) && !hit;

  // Presence of the hit entry, quarantined agents stripped
  pres_op_e   pres_op;
  agent_vec_t present;
  agent_t     first_agent;
  logic       coarse;
  presence_t  presence_new;
  logic       presence_empty;

  lhn_dir_presence u_presence (
      .field      (entry.presence),
      .removed    (quarantine),
      .op         (pres_op),
      .agent      (requester),
      .agents     (present),
      .first_agent(first_agent),
      .coarse     (coarse),
      .field_new  (presence_new),
      .empty_new  (presence_empty)
  );

  // State seen by the table
  agent_vec_t requester_onehot;
  agent_vec_t owner_onehot;
  agent_vec_t others;
  agent_t     owner;
  logic       owned;
  logic       lost_line;
  logic       requester_present;
  logic       owner_is_requester;
  dir_state_e state_seen;

  assign requester_onehot   = agent_vec_t'(1) << requester;
  assign others             = present & ~requester_onehot;
  assign owned              = hit && (entry.state == DIR_O);
  assign owner              = owned ? first_agent : '0;
  assign owner_onehot       = agent_vec_t'(1) << owner;
  assign lost_line          = owned && |(quarantine & owner_onehot);
  assign requester_present  = |(present & requester_onehot);
  assign owner_is_requester = owner == requester;
  // A quarantined owner is stripped from the presence, which leaves the entry
  // empty, so a lost line is seen as I.
  assign state_seen         = (!hit || !(|present)) ? DIR_I : entry.state;

  // Request table
  dir_state_e state_table;
  logic       evict_remove;
  dir_state_e state_after;
  logic       snoop;
  snp_op_e    snoop_op;
  agent_vec_t targets;
  logic       forward;
  logic       mem_read;
  logic       send_data;
  grant_e     grant;
  logic       stale;

  always_comb begin
    state_table  = state_seen;
    evict_remove = 1'b0;
    pres_op      = PRES_KEEP;
    snoop        = 1'b0;
    snoop_op     = SNP_INVALIDATE;
    targets      = '0;
    forward      = 1'b0;
    mem_read     = 1'b0;
    send_data    = 1'b0;
    grant        = GRANT_I;
    stale        = 1'b0;

    unique case (lookup.op)
      REQ_READ_SHARED: begin
        if (state_seen == DIR_O && !owner_is_requester) begin
          snoop       = 1'b1;
          snoop_op    = SNP_FWD_SHARED;
          targets     = present;
          forward     = 1'b1;
          grant       = GRANT_S;
          state_table = DIR_S;
          pres_op     = PRES_ADD;
        end else if (state_seen == DIR_S) begin
          mem_read    = 1'b1;
          send_data   = 1'b1;
          grant       = GRANT_S;
          state_table = DIR_S;
          pres_op     = PRES_ADD;
        end else begin
          mem_read    = 1'b1;
          send_data   = 1'b1;
          grant       = GRANT_E;
          state_table = DIR_O;
          pres_op     = PRES_ONLY;
        end
      end

      REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
        grant       = GRANT_E;
        state_table = DIR_O;
        pres_op     = PRES_ONLY;
        if (lookup.op == REQ_CLEAN_UNIQUE && state_seen == DIR_S && requester_present && !coarse)
        begin
          // upgrade in place
          snoop   = |others;
          targets = others;
        end else if (lookup.op == REQ_CLEAN_UNIQUE && state_seen == DIR_O && owner_is_requester)
        begin
          // already the owner: Comp only
        end else if (state_seen == DIR_O && !owner_is_requester) begin
          snoop    = 1'b1;
          snoop_op = SNP_FWD_UNIQUE;
          targets  = present;
          forward  = 1'b1;
        end else begin
          snoop     = (state_seen == DIR_S) && (|others);
          targets   = others;
          mem_read  = 1'b1;
          send_data = 1'b1;
        end
      end

      REQ_WRITEBACK_FULL, REQ_WRITEBACK_PARTIAL: begin
        if (state_seen == DIR_O && owner_is_requester) begin
          state_table = DIR_I;
          pres_op     = PRES_CLEAR;
        end else begin
          stale = 1'b1;
        end
      end

      REQ_EVICT: begin
        // A coarse entry ignores the remove and keeps the group bit
        if (requester_present) begin
          pres_op      = PRES_REMOVE;
          evict_remove = 1'b1;
        end
      end

      REQ_READ_NOSNP: begin
        mem_read  = 1'b1;
        send_data = 1'b1;
        if (state_seen == DIR_O) begin
          snoop       = 1'b1;
          snoop_op    = SNP_RECALL;
          targets     = present;
          state_table = DIR_I;
          pres_op     = PRES_CLEAR;
        end
      end

      REQ_WRITE_NOSNP, REQ_ATOMIC: begin
        mem_read    = lookup.op == REQ_ATOMIC;
        snoop       = state_seen != DIR_I;
        snoop_op    = (state_seen == DIR_O) ? SNP_RECALL : SNP_INVALIDATE;
        targets     = present;
        state_table = DIR_I;
        pres_op     = PRES_CLEAR;
      end

      default: ;
    endcase

    // Nobody knows who holds a line missed in a broadcast set, so every agent is
    // recalled. Coherent reads leave the requester out and continue as
    // ReadUnique on I.
    if (bcast_miss && lookup.op != REQ_EVICT) begin
      snoop    = 1'b1;
      snoop_op = SNP_RECALL;
      targets  = ALL_AGENTS & ~quarantine;
      forward  = 1'b0;
      unique case (lookup.op)
        REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
          targets     = ALL_AGENTS & ~quarantine & ~requester_onehot;
          mem_read    = 1'b1;
          send_data   = 1'b1;
          grant       = GRANT_E;
          state_table = DIR_O;
          pres_op     = PRES_ONLY;
        end
        default: ;
      endcase
      snoop = |targets;
    end
  end

  assign state_after = (evict_remove && presence_empty) ? DIR_I : state_table;

  // Way: the hit, an invalid way, or a victim for a miss that makes an entry
  logic     need_way;
  way_vec_t free_ways;
  logic     free_found;
  way_vec_t idle_ways;
  logic     idle_found;
  way_vec_t candidates;
  // verilator lint_off UNUSEDSIGNAL
  // the pLRU reports found for the mux above it
  logic     choice_found;
  // verilator lint_on UNUSEDSIGNAL
  way_t     choice;
  logic     entry_found;
  // verilator lint_off UNUSEDSIGNAL
  victim_vec_t entry_onehot;
  // verilator lint_on UNUSEDSIGNAL
  logic     replay;
  way_t     way;
  logic     way_kept;

  // A set with every way disabled makes no entry at all. Its lookups all
  // broadcast, so the copies are still found.
  assign need_way   = !hit && !victim_wait && (state_after != DIR_I) && !(&row.bad);
  assign free_ways  = ~way_valid & ~row.bad;
  assign free_found = |free_ways;
  assign idle_ways  = way_valid & ~busy;
  assign idle_found = |idle_ways;
  assign candidates = free_found ? free_ways : idle_ways;

  lhn_ffs #(
      .N(VICTIMS)
  ) u_victim_entry (
      .in    (victim_free),
      .found (entry_found),
      .onehot(entry_onehot),
      .index (evict_index)
  );

  assign evict    = need_way && !free_found && idle_found && entry_found;
  assign replay   = victim_wait || (need_way && !free_found && !evict);
  assign way      = hit ? hit_way : choice;
  assign way_kept = !victim_wait && (hit || (need_way && !replay));

  always_comb begin
    evict_entry = '0;
    for (int index = 0; index < WAYS; index++) begin
      if (way_t'(index) == choice) begin
        evict_entry = row.ways[index];
      end
    end
  end

  // New entry and pLRU
  dir_entry_t entry_new;
  plru_t      plru_new;

  assign entry_new = (state_after == DIR_I) ? '0 : dir_entry_t'{
          tag: lookup_tag,
          state: state_after,
          presence: presence_new
      };

  lhn_dir_plru u_plru (
      .state     (row.plru),
      .candidates(candidates),
      .found     (choice_found),
      .choice    (choice),
      .touch     (way_kept && (state_after != DIR_I)),
      .touch_way (way),
      .state_new (plru_new)
  );

  always_comb begin
    row_new = row;
    if (way_kept) begin
      row_new.ways[way] = entry_new;
      row_new.plru = plru_new;
    end
  end

  assign touched = way_kept ? way_vec_t'(1) << way : '0;

  // Victims carried on to younger lookups, newest first
  always_comb begin
    carry_new = carry;
    if (evict) begin
      carry_new = {carry[CARRY-2:0], carry_t'{valid: 1'b1, age: '0, tag: evict_entry.tag, index: evict_index}};
    end
  end

  // Result and snoop job
  always_comb begin
    result                   = '0;
    result.owner             = lookup.owner;
    result.set               = line_set(lookup.line);
    result.way               = way;
    result.state_before      = hit ? entry.state : DIR_I;
    result.owner_agent       = owner;
    result.requester_present = requester_present;
    result.lost_line         = lost_line;
    result.victim            = victim_wait_index;
    if (replay) begin
      result.replay = 1'b1;
      if (victim_wait) begin
        result.replay_cause = REPLAY_IN_VICTIM;
      end else if (idle_found) begin
        result.replay_cause = REPLAY_VICTIM_FULL;
      end else begin
        result.replay_cause = REPLAY_BUSY_WAYS;
      end
    end else begin
      result.way_valid = way_kept;
      result.snoop     = snoop;
      result.snoop_op  = snoop_op;
      result.mem_read  = mem_read;
      result.send_data = send_data;
      result.grant     = grant;
      result.stale     = stale;
    end
  end

  assign job_valid     = snoop && !replay;
  assign job.owner     = lookup.owner;
  assign job.op        = snoop_op;
  assign job.targets   = targets;
  assign job.fwd_agent = forward ? requester : '0;
  assign job.fwd_txn   = forward ? lookup.txn : '0;
  assign job.line      = lookup.line;

endmodule
