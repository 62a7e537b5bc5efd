// Presence field of a directory entry: decode to an agent vector and update.
// lhn36 stores the agent vector itself. lhn128 stores up to four agent pointers,
// and a fifth sharer turns the entry into a coarse vector of eight-agent groups,
// which decodes to every agent of every set group and cannot drop one agent.
// Removed agents (the quarantine mask) are stripped before the update.

module lhn_dir_presence
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_dir_pkg::*;
(
    input  presence_t  field,
    input  agent_vec_t removed,
    input  pres_op_e   op,
    input  agent_t     agent,
    output agent_vec_t agents,
    output agent_t     first_agent,
    output logic       coarse,
    output presence_t  field_new,
    output logic       empty_new
);

  if (!PRESENCE_POINTERS) begin : gen_vector

    agent_vec_t agent_onehot;
    agent_vec_t kept;
    agent_vec_t vector_new;

    if (PRESENCE_W != AGENTS) begin : gen_width_check
      $error("lhn_dir_presence: a presence vector needs PRESENCE_W = AGENTS");
    end

    assign agent_onehot = agent_vec_t'(1) << agent;
    assign kept         = agent_vec_t'(field) & ~removed;
    assign agents       = kept;
    assign coarse       = 1'b0;

    // Owner of an O entry, the only agent in the vector
    // verilator lint_off UNUSEDSIGNAL
    // only the index is needed
    logic                            first_found;
    agent_vec_t                      first_onehot;
    // verilator lint_on UNUSEDSIGNAL
    logic       [$clog2(AGENTS)-1:0] first_index;

    lhn_ffs #(
        .N(AGENTS)
    ) u_first (
        .in    (agent_vec_t'(field)),
        .found (first_found),
        .onehot(first_onehot),
        .index (first_index)
    );

    assign first_agent = agent_t'(first_index);

    always_comb begin
      unique case (op)
        PRES_ONLY:   vector_new = agent_onehot;
        PRES_ADD:    vector_new = kept | agent_onehot;
        PRES_REMOVE: vector_new = kept & ~agent_onehot;
        PRES_CLEAR:  vector_new = '0;
        default:     vector_new = kept;
      endcase
    end

    assign field_new = presence_t'(vector_new);
    assign empty_new = vector_new == '0;

  end else begin : gen_pointers

    localparam int POINTERS = 4;
    localparam int GROUP_SIZE = 8;
    localparam int GROUPS = AGENTS / GROUP_SIZE;
    localparam int GROUP_W = $clog2(GROUPS);
    localparam int SLOT_W = 1 + AGENT_W;
    localparam int BODY_W = POINTERS * SLOT_W;

    if (PRESENCE_W != BODY_W + 1 || GROUPS > BODY_W || GROUPS * GROUP_SIZE != AGENTS)
    begin : gen_width_check
      $error("lhn_dir_presence: pointer layout does not fit PRESENCE_W");
    end

    typedef struct packed {
      logic   valid;
      agent_t agent;
    } pointer_t;

    typedef logic [GROUPS-1:0] group_vec_t;
    typedef logic [GROUP_W-1:0] group_t;

    function automatic group_t agent_group(agent_t id);
      return group_t'(id >> (AGENT_W - GROUP_W));
    endfunction

    function automatic logic [POINTERS-1:0] pointers_valid(pointer_t [POINTERS-1:0] slots);
      logic [POINTERS-1:0] valid;
      for (int slot = 0; slot < POINTERS; slot++) begin
        valid[slot] = slots[slot].valid;
      end
      return valid;
    endfunction

    // Field: mode bit on top, then four pointers or the group vector
    logic                      mode;
    pointer_t   [POINTERS-1:0] pointers;
    group_vec_t                groups;

    assign mode     = field[PRESENCE_W-1];
    assign pointers = field[BODY_W-1:0];
    assign groups   = field[GROUPS-1:0];

    // Strip removed agents from the pointers
    logic       [POINTERS-1:0] kept_valid;
    agent_vec_t                pointer_agents;
    agent_vec_t                group_agents;

    always_comb begin
      pointer_agents = '0;
      for (int slot = 0; slot < POINTERS; slot++) begin
        kept_valid[slot] = pointers[slot].valid && !removed[pointers[slot].agent];
        if (kept_valid[slot]) begin
          pointer_agents[pointers[slot].agent] = 1'b1;
        end
      end
    end

    for (genvar id = 0; id < AGENTS; id++) begin : gen_group_agents
      assign group_agents[id] = groups[id/GROUP_SIZE] && !removed[id];
    end

    assign agents = mode ? group_agents : pointer_agents;
    assign coarse = mode;

    // First listed agent, the owner of an O entry
    logic [        POINTERS-1:0] raw_valid;
    logic                        first_found;
    // verilator lint_off UNUSEDSIGNAL
    // only the index is needed
    logic [        POINTERS-1:0] first_onehot;
    // verilator lint_on UNUSEDSIGNAL
    logic [$clog2(POINTERS)-1:0] first_slot;

    assign raw_valid = pointers_valid(pointers);

    lhn_ffs #(
        .N(POINTERS)
    ) u_first (
        .in    (raw_valid),
        .found (first_found),
        .onehot(first_onehot),
        .index (first_slot)
    );

    assign first_agent = (first_found && !mode) ? pointers[first_slot].agent : '0;

    // Pointer state for an add: listed already, a free slot, or overflow
    logic       [        POINTERS-1:0] agent_listed;
    logic                              free_found;
    logic       [        POINTERS-1:0] free_onehot;
    // verilator lint_off UNUSEDSIGNAL
    // the one-hot form is enough
    logic       [$clog2(POINTERS)-1:0] free_slot;
    // verilator lint_on UNUSEDSIGNAL
    group_vec_t                        pointer_groups;

    always_comb begin
      pointer_groups = '0;
      for (int slot = 0; slot < POINTERS; slot++) begin
        agent_listed[slot] = kept_valid[slot] && (pointers[slot].agent == agent);
        if (kept_valid[slot]) begin
          pointer_groups[agent_group(pointers[slot].agent)] = 1'b1;
        end
      end
    end

    lhn_ffs #(
        .N(POINTERS)
    ) u_free (
        .in    (~kept_valid),
        .found (free_found),
        .onehot(free_onehot),
        .index (free_slot)
    );

    // Update
    logic                      mode_new;
    logic       [POINTERS-1:0] valid_new;
    pointer_t   [POINTERS-1:0] pointers_new;
    group_vec_t                groups_new;
    group_vec_t                agent_group_onehot;

    assign agent_group_onehot = group_vec_t'(1) << agent_group(agent);

    always_comb begin
      mode_new = mode;
      valid_new = kept_valid;
      groups_new = groups;
      pointers_new = pointers;

      unique case (op)
        PRES_ONLY: begin
          mode_new = 1'b0;
          valid_new = POINTERS'(1);
          pointers_new[0].agent = agent;
        end
        PRES_ADD: begin
          if (mode) begin
            groups_new = groups | agent_group_onehot;
          end else if (!(|agent_listed) && free_found) begin
            valid_new = kept_valid | free_onehot;
            for (int slot = 0; slot < POINTERS; slot++) begin
              if (free_onehot[slot]) begin
                pointers_new[slot].agent = agent;
              end
            end
          end else if (!(|agent_listed)) begin
            mode_new   = 1'b1;
            groups_new = pointer_groups | agent_group_onehot;
          end
        end
        PRES_REMOVE: begin
          if (!mode) begin
            valid_new = kept_valid & ~agent_listed;
          end
        end
        PRES_CLEAR: begin
          mode_new   = 1'b0;
          valid_new  = '0;
          groups_new = '0;
        end
        default: ;
      endcase

      // Free slots and unused bits are written as zeros
      for (int slot = 0; slot < POINTERS; slot++) begin
        pointers_new[slot].valid = valid_new[slot];
        if (!valid_new[slot]) begin
          pointers_new[slot].agent = '0;
        end
      end
    end

    assign field_new = mode_new ? {1'b1, BODY_W'(groups_new)} : {1'b0, pointers_new};
    assign empty_new = mode_new ? (groups_new == '0) : (valid_new == '0);

  end

endmodule
