// Owed and held credit counters per agent and class, with the grant candidates.
// A round-robin arbiter per class loads the next owed agent into a candidate register,
// and the parent takes a candidate when it can hold a tracker for it. Credits of a
// quarantined agent are reclaimed: owed counts clear at once, held ones one per cycle.
// A held credit that its agent leaves unused for two watchdog periods is reclaimed the
// same way.

module lhn_ingress_credit
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
#(
    localparam int CLASSES = 2 ** $bits(credit_class_e)
) (
    input logic       clk,
    input logic       rst_n,
    input agent_vec_t quarantine,
    input logic       watchdog_tick,

    // request in I1
    input  agent_t        request_agent,
    input  credit_class_e request_class,
    output logic          request_held,
    input  logic          retry_valid,
    input  logic          consume_valid,

    // grant candidates
    output logic   [CLASSES-1:0] candidate_valid,
    output agent_t               candidate_agent[CLASSES],
    output logic                 writeback_owed,
    input  logic   [CLASSES-1:0] grant_take,

    // reclaim of held credits, for a quarantine or an overdue credit
    input  logic          reclaim_allowed,
    output logic          reclaim_fire,
    output logic          reclaim_overdue,
    output agent_t        reclaim_agent,
    output credit_class_e reclaim_class
);

  localparam int AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_OVERDUE = 2'd2;

  // An agent cannot owe more credits in a class than it has transaction IDs, so these
  // counters never reach saturation in legal traffic.
  localparam int OWED_W = TXN_W + 1;
  localparam int HELD_W = $clog2(TRACKERS + 1);
  localparam int AGENT_IDS = 2 ** AGENT_W;

  typedef logic [OWED_W-1:0] owed_t;
  typedef logic [HELD_W-1:0] held_t;

  owed_t                      owed_q             [CLASSES] [AGENTS];
  held_t                      held_q             [CLASSES] [AGENTS];
  agent_vec_t                 owed_nonzero       [CLASSES];
  agent_vec_t                 held_nonzero       [CLASSES];
  agent_vec_t                 held_overdue       [CLASSES];

  logic                       candidate_valid_q  [CLASSES];
  agent_t                     candidate_agent_q  [CLASSES];
  agent_vec_t                 candidate_onehot_q [CLASSES];
  logic                       candidate_drop     [CLASSES];

  agent_vec_t                 reclaim_request    [CLASSES];
  logic                       reclaim_found      [CLASSES];
  agent_vec_t                 reclaim_onehot     [CLASSES];
  agent_t                     reclaim_index      [CLASSES];
  logic       [  CLASSES-1:0] reclaim_class_take;

  agent_vec_t                 request_onehot;
  logic       [AGENT_IDS-1:0] held_by_id;

  assign request_onehot = agent_vec_t'(1) << request_agent;

  // Counters
  for (genvar class_index = 0; class_index < CLASSES; class_index++) begin : gen_class
    for (genvar agent = 0; agent < AGENTS; agent++) begin : gen_agent
      logic request_match;
      logic owed_inc;
      logic owed_dec;
      logic held_inc;
      logic held_dec;

      assign request_match = request_onehot[agent] && (request_class == class_index);
      assign owed_inc = retry_valid && request_match;
      assign owed_dec = grant_take[class_index] && candidate_onehot_q[class_index][agent];
      assign held_inc = owed_dec;
      assign held_dec = (consume_valid && request_match) ||
          (reclaim_class_take[class_index] && reclaim_onehot[class_index][agent]);

      assign owed_nonzero[class_index][agent] = owed_q[class_index][agent] != '0;
      assign held_nonzero[class_index][agent] = held_q[class_index][agent] != '0;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owed_q[class_index][agent] <= '0;
        end else if (quarantine[agent]) begin
          owed_q[class_index][agent] <= '0;
        end else if (owed_inc != owed_dec) begin
          if (owed_dec) begin
            owed_q[class_index][agent] <= owed_q[class_index][agent] - owed_t'(1);
          end else if (owed_q[class_index][agent] != '1) begin
            owed_q[class_index][agent] <= owed_q[class_index][agent] + owed_t'(1);
          end
        end
      end

      // Age of the agent's held credits, restarted whenever the count moves
      logic [AGE_W-1:0] age_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age_q <= '0;
        end else if (held_inc || held_dec || !held_nonzero[class_index][agent]) begin
          age_q <= '0;
        end else if (watchdog_tick && age_q != AGE_OVERDUE) begin
          age_q <= age_q + AGE_W'(1);
        end
      end

      assign held_overdue[class_index][agent] = held_nonzero[class_index][agent] &&
          age_q == AGE_OVERDUE;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q[class_index][agent] <= '0;
        end else if (held_inc != held_dec) begin
          held_q[class_index][agent] <= held_inc ? held_q[class_index][agent] + held_t'(1)
                                                 : held_q[class_index][agent] - held_t'(1);
        end
      end
    end

    // Candidate register
    // The agent in the register is masked from its arbiter, so the cycle that takes
    // it cannot load it again from a count that is about to drop.
    agent_vec_t arbiter_request;
    agent_vec_t arbiter_onehot;
    agent_t     arbiter_index;
    logic       arbiter_valid;
    logic       candidate_load;

    assign candidate_drop[class_index] = candidate_valid_q[class_index] &&
        ((candidate_onehot_q[class_index] & quarantine) != '0);
    assign arbiter_request = owed_nonzero[class_index] & ~quarantine &
        ~(candidate_valid_q[class_index] ? candidate_onehot_q[class_index] : '0);
    assign candidate_load = arbiter_valid && (!candidate_valid_q[class_index] ||
        grant_take[class_index] || candidate_drop[class_index]);

    lhn_rr_arb #(
        .N(AGENTS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (arbiter_request),
        .advance    (candidate_load),
        .grant      (arbiter_onehot),
        .grant_index(arbiter_index),
        .grant_valid(arbiter_valid)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        candidate_valid_q[class_index] <= 1'b0;
      end else if (candidate_load || grant_take[class_index] || candidate_drop[class_index]) begin
        candidate_valid_q[class_index] <= candidate_load;
      end
    end

    always_ff @(posedge clk) begin
      if (candidate_load) begin
        candidate_agent_q[class_index]  <= arbiter_index;
        candidate_onehot_q[class_index] <= arbiter_onehot;
      end
    end

    assign candidate_valid[class_index] = candidate_valid_q[class_index] &&
        !candidate_drop[class_index];
    assign candidate_agent[class_index] = candidate_agent_q[class_index];

    // Held credits of quarantined agents, and overdue ones
    assign reclaim_request[class_index] = held_nonzero[class_index] &
        (quarantine | held_overdue[class_index]);

    lhn_ffs #(
        .N(AGENTS)
    ) u_reclaim_ffs (
        .in    (reclaim_request[class_index]),
        .found (reclaim_found[class_index]),
        .onehot(reclaim_onehot[class_index]),
        .index (reclaim_index[class_index])
    );
  end

  // Reclaim order: READ class first, then the lowest agent
  assign reclaim_class_take[CLASS_READ] = reclaim_allowed && reclaim_found[CLASS_READ];
  assign reclaim_class_take[CLASS_WRITEBACK] = reclaim_allowed && !reclaim_found[CLASS_READ] &&
      reclaim_found[CLASS_WRITEBACK];
  assign reclaim_fire = reclaim_class_take[CLASS_READ] || reclaim_class_take[CLASS_WRITEBACK];
  assign reclaim_class = reclaim_class_take[CLASS_READ] ? CLASS_READ : CLASS_WRITEBACK;
  assign reclaim_agent = reclaim_index[reclaim_class];
  assign reclaim_overdue = reclaim_fire && !(|(reclaim_onehot[reclaim_class] & quarantine));

  // Lookups for the request and the grant path
  assign held_by_id = AGENT_IDS'(held_nonzero[request_class]);
  assign request_held = held_by_id[request_agent];
  assign writeback_owed = (owed_nonzero[CLASS_WRITEBACK] & ~quarantine) != '0;


endmodule
