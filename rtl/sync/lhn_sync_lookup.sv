// Lookup slots of the sync unit. A sync request compares its word address with every
// table entry in the line cache's staging cycle and keeps the match vector in a slot
// until it executes. Every park rewrites one entry's bit in every slot, so a slot
// always holds the compare against the table as it is now, whatever executed ahead.
// The cancel command uses the same compare in a cycle without a lookup. Every slot
// also reduces its word's head and waiter flags from flops, and the execute stage
// picks one slot's results by tracker, which arrives late.

module lhn_sync_lookup
  import lhn_pkg::*;
  import lhn_sync_pkg::*;
#(
    parameter  int WAITERS = SYNC_WAITERS,
    parameter  int LOOKUPS = SYNC_LOOKUPS,
    localparam int ENTRY_W = $clog2(WAITERS)
) (
    input logic clk,
    input logic rst_n,

    // staging cycle
    input  logic       lookup_valid,
    input  trk_t       lookup_trk,
    input  word_addr_t lookup_addr,
    output logic       lookup_ready,

    // cancel command
    input  logic       cancel_valid,
    input  logic       cancel_all,
    input  word_addr_t cancel_addr,
    output logic       cancel_ready,

    // table addresses and flags, and the park of this cycle
    input word_addr_t               entry_addr   [WAITERS],
    input agent_t                   entry_agent  [WAITERS],
    input logic       [WAITERS-1:0] entry_head,
    input logic       [WAITERS-1:0] entry_staying,
    input logic                     park_valid,
    input logic       [ENTRY_W-1:0] park_entry,

    // execute stage
    input  logic                     exec_valid,
    input  trk_t                     exec_trk,
    output logic                     exec_found,
    output word_addr_t               exec_addr,
    output logic       [WAITERS-1:0] exec_match,
    output logic                     exec_any_waiter,
    output agent_t                   exec_head_agent,
    output logic                     exec_head_stays,
    output logic                     exec_one_staying,
    output logic                     exec_two_staying,

    // cancel taking effect in this cycle
    output logic               cancel_apply,
    output logic               cancel_apply_all,
    output logic [WAITERS-1:0] cancel_match
);

  logic       [LOOKUPS-1:0]              slot_valid_q;
  trk_t                                  slot_trk_q     [LOOKUPS];
  word_addr_t                            slot_addr_q    [LOOKUPS];
  logic       [LOOKUPS-1:0][WAITERS-1:0] slot_match_q;
  logic       [LOOKUPS-1:0]              slot_select;
  logic                                  cancel_valid_q;
  logic                                  cancel_all_q;
  logic       [WAITERS-1:0]              cancel_match_q;

  // Compare against the table
  // The park of this cycle writes its entry at the same edge, so its bit comes from
  // the park's own address.
  word_addr_t                            compare_addr;
  logic       [WAITERS-1:0]              compare_match;
  logic                                  cancel_take;

  assign cancel_ready = !cancel_valid_q && !lookup_valid;
  assign cancel_take  = cancel_valid && cancel_ready;
  assign compare_addr = lookup_valid ? lookup_addr : cancel_addr;

  // The park's address is the executing slot's, so the compare with every slot's
  // address stands in for it, and for the park's bit in the other slots it is
  // registered pairwise when a slot is taken. This keeps the late tracker select off
  // the address compares.
  logic [LOOKUPS-1:0] incoming_same;
  logic [LOOKUPS-1:0] slot_same_q[LOOKUPS];

  always_comb begin
    for (int slot = 0; slot < LOOKUPS; slot++) begin
      incoming_same[slot] = slot_valid_q[slot] && slot_addr_q[slot] == compare_addr;
    end
    for (int entry = 0; entry < WAITERS; entry++) begin
      compare_match[entry] = entry_addr[entry] == compare_addr;
    end
    if (park_valid) begin
      compare_match[park_entry] = (slot_select & incoming_same) != '0;
    end
  end

  // Slot allocation, lowest free slot first
  logic [LOOKUPS-1:0] slot_take;
  logic [LOOKUPS-1:0] slot_hit;
  logic               slot_found;

  always_comb begin
    slot_found = 1'b0;
    slot_take  = '0;
    for (int slot = 0; slot < LOOKUPS; slot++) begin
      if (!slot_valid_q[slot] && !slot_found) begin
        slot_take[slot] = lookup_valid;
        slot_found      = 1'b1;
      end
    end
  end

  assign lookup_ready = !(&slot_valid_q);

  // Head and waiter flags of every slot's word, and whether one or two of its waiters
  // stay after the removals
  logic   [LOOKUPS-1:0] slot_any_waiter;
  agent_t               slot_head_agent  [LOOKUPS];
  logic   [LOOKUPS-1:0] slot_head_stays;
  logic   [LOOKUPS-1:0] slot_one_staying;
  logic   [LOOKUPS-1:0] slot_two_staying;

  for (genvar slot = 0; slot < LOOKUPS; slot++) begin : gen_reduce
    logic [WAITERS-1:0] head;
    logic [WAITERS-1:0] staying;

    assign head = entry_head & slot_match_q[slot];
    assign staying = entry_staying & slot_match_q[slot];
    assign slot_any_waiter[slot] = head != '0;
    assign slot_head_stays[slot] = (head & entry_staying) != '0;

    always_comb begin
      logic [WAITERS-1:0] any_node;
      logic [WAITERS-1:0] many_node;
      any_node  = staying;
      many_node = '0;
      for (int width = WAITERS; width > 1; width = width / 2) begin
        for (int node = 0; node < width / 2; node++) begin
          many_node[node] = many_node[2*node] || many_node[2*node+1] ||
              (any_node[2*node] && any_node[2*node+1]);
          any_node[node] = any_node[2*node] || any_node[2*node+1];
        end
      end
      slot_one_staying[slot] = any_node[0];
      slot_two_staying[slot] = many_node[0];
    end

    always_comb begin
      slot_head_agent[slot] = '0;
      for (int entry = 0; entry < WAITERS; entry++) begin
        slot_head_agent[slot] |= head[entry] ? entry_agent[entry] : '0;
      end
    end
  end

  // Execute stage finds its slot by tracker. The select leaves out the execute valid,
  // which would otherwise fan out to every compare bit, because the unit only acts on
  // the results when the request executes.

  always_comb begin
    exec_addr        = '0;
    exec_match       = '0;
    exec_any_waiter  = 1'b0;
    exec_head_agent  = '0;
    exec_head_stays  = 1'b0;
    exec_one_staying = 1'b0;
    exec_two_staying = 1'b0;
    for (int slot = 0; slot < LOOKUPS; slot++) begin
      slot_select[slot] = slot_valid_q[slot] && slot_trk_q[slot] == exec_trk;
      exec_addr |= slot_select[slot] ? slot_addr_q[slot] : '0;
      exec_match |= slot_select[slot] ? slot_match_q[slot] : '0;
      exec_any_waiter |= slot_select[slot] && slot_any_waiter[slot];
      exec_head_agent |= slot_select[slot] ? slot_head_agent[slot] : '0;
      exec_head_stays |= slot_select[slot] && slot_head_stays[slot];
      exec_one_staying |= slot_select[slot] && slot_one_staying[slot];
      exec_two_staying |= slot_select[slot] && slot_two_staying[slot];
    end
  end

  assign slot_hit   = exec_valid ? slot_select : '0;
  assign exec_found = slot_hit != '0;

  // Slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else if (lookup_valid || exec_found) begin
      slot_valid_q <= (slot_valid_q & ~slot_hit) | slot_take;
    end
  end

  for (genvar slot = 0; slot < LOOKUPS; slot++) begin : gen_slot
    always_ff @(posedge clk) begin
      if (slot_take[slot]) begin
        slot_trk_q[slot]   <= lookup_trk;
        slot_addr_q[slot]  <= lookup_addr;
        slot_match_q[slot] <= compare_match;
      end else if (park_valid) begin
        slot_match_q[slot][park_entry] <= (slot_select & slot_same_q[slot]) != '0;
      end
    end

    // Same word as every other slot, kept both ways
    for (genvar other = 0; other < LOOKUPS; other++) begin : gen_same
      always_ff @(posedge clk) begin
        if (slot_take[slot]) begin
          slot_same_q[slot][other] <= (slot == other) || incoming_same[other];
        end else if (slot_take[other]) begin
          slot_same_q[slot][other] <= incoming_same[slot];
        end
      end
    end
  end

  // Cancel command, applied in the cycle after its compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_valid_q <= 1'b0;
    end else if (cancel_take || cancel_valid_q) begin
      cancel_valid_q <= cancel_take;
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_take) begin
      cancel_all_q   <= cancel_all;
      cancel_match_q <= compare_match;
    end
  end

  assign cancel_apply     = cancel_valid_q;
  assign cancel_apply_all = cancel_all_q;
  assign cancel_match     = cancel_match_q;

endmodule
