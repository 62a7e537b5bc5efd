// Line blocks take over the CompAck wait of read-class trackers, so a tracker can retire
// before its requester's CompAck. A block is bound to a tracker when its data or Comp is
// loaded for output, and when the tracker retires with only the CompAck missing the block
// stays the head of the line and keeps its directory way busy until the CompAck or the
// watchdog frees it, or until its requester is quarantined. We offer the lowest and the
// highest free block each cycle, one for the line send port and one for the response port.
module lhn_tracker_block
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // offers and takes, 0 for the line send port and 1 for the response port
    output logic   [1:0] offer_valid,
    output block_t       offer_index [2],
    input  logic   [1:0] take,
    input  trk_t         take_trk    [2],

    // the tracker granted its retire in this cycle, and whether its block takes over
    input logic   retire_valid,
    input trk_t   retire_index,
    input logic   retire_pass,
    input agent_t retire_src,
    input logic   retire_way_valid,
    input set_t   retire_set,
    input way_t   retire_way,

    // CompAck from the snoop unit, taken here when a waiting block matches it
    input  logic   compack_valid,
    input  owner_t compack_owner,
    input  agent_t compack_agent,
    output logic   compack_accept,

    // quarantine mask, and the trackers whose CompAck wait it released in this cycle
    input agent_vec_t quarantine,
    input trk_vec_t   tracker_release,

    // watchdog: one overdue block recovered in a cycle without another recovery
    input  logic   watchdog_tick,
    input  logic   recover_allowed,
    output logic   recover_fire,
    output block_t recover_index,
    output agent_t recover_agent,

    // directory ways held by waiting blocks
    output block_vec_t busy,
    output set_t       busy_set   [LINE_BLOCKS],
    output way_t       busy_way   [LINE_BLOCKS],

    // registered: blocks that freed, toward the hazard unit, and the set they free
    output block_vec_t release_q,
    output logic       wake_valid_q,
    output set_t       wake_set_q,

    // CompAck waits of trackers and blocks released by a quarantine, per cycle
    output lhn_ras_pkg::release_count_t release_count_q
);

  localparam int AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_OVERDUE = 2'd2;

  block_vec_t             bound_q;
  block_vec_t             waiting_q;
  trk_t                   trk_q       [LINE_BLOCKS];
  agent_t                 src_q       [LINE_BLOCKS];
  logic       [AGE_W-1:0] age_q       [LINE_BLOCKS];
  block_vec_t             way_valid_q;
  set_t                   set_q       [LINE_BLOCKS];
  way_t                   way_q       [LINE_BLOCKS];

  block_vec_t             free_vec;
  block_vec_t             low_onehot;
  block_vec_t             high_onehot;
  block_vec_t             high_reversed;
  block_vec_t             free_reversed;
  block_t                 low_index;
  block_t                 high_index_reversed;
  logic                   low_found;
  logic                   high_found;
  block_vec_t             take_onehot   [2];
  block_vec_t             take_onehot_q [2];
  trk_t                   take_trk_q    [2];
  block_vec_t             bound_hit;
  block_vec_t             pass;
  block_vec_t             ack_hit;
  block_vec_t             overdue;
  logic                   overdue_found;
  block_vec_t             overdue_onehot;
  block_vec_t             recover_onehot;
  block_vec_t             release_now;
  logic                   owner_in_range;
  block_t                 owner_block;
  block_vec_t             quarantine_hit;
  block_vec_t             quarantine_release;
  block_vec_t             wake_want;
  block_vec_t             wake_pending_q;
  block_vec_t             wake_onehot;
  block_t                 wake_index;
  logic                   wake_found;
  set_t                   release_set;

  if (BLOCK_BASE + LINE_BLOCKS > 2 ** OWNER_W || LINE_BLOCKS < 2 ||
      2 ** BLOCK_W != LINE_BLOCKS) begin : gen_size_check
    $error("lhn_tracker_block: %0d line blocks do not fit the home IDs after %0d owners",
           LINE_BLOCKS, BLOCK_BASE);
  end

  // Offers
  // A block whose wake-up is still pending stays out of the offers, so its set is kept.
  // A block taken in the last cycle is bound only now and stays out as well.
  assign free_vec = ~(bound_q | waiting_q | wake_pending_q | take_onehot_q[0] | take_onehot_q[1]);

  lhn_ffs #(
      .N(LINE_BLOCKS)
  ) u_low_ffs (
      .in    (free_vec),
      .found (low_found),
      .onehot(low_onehot),
      .index (low_index)
  );

  for (genvar entry = 0; entry < LINE_BLOCKS; entry++) begin : gen_reverse
    assign free_reversed[entry] = free_vec[LINE_BLOCKS-1-entry];
    assign high_onehot[LINE_BLOCKS-1-entry] = high_reversed[entry];
  end

  lhn_ffs #(
      .N(LINE_BLOCKS)
  ) u_high_ffs (
      .in    (free_reversed),
      .found (high_found),
      .onehot(high_reversed),
      .index (high_index_reversed)
  );

  assign offer_valid[0] = low_found;
  assign offer_index[0] = low_index;
  assign offer_valid[1] = high_found && (low_onehot != high_onehot);
  assign offer_index[1] = block_t'(LINE_BLOCKS - 1) - high_index_reversed;

  assign take_onehot[0] = take[0] ? low_onehot : '0;
  assign take_onehot[1] = take[1] ? high_onehot : '0;

  // Takes are registered before they bind, because a take comes late from the port
  // arbiters. A tracker retires at the earliest two cycles after its take, so the
  // binding is in place by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_onehot_q[0] <= '0;
      take_onehot_q[1] <= '0;
    end else begin
      take_onehot_q[0] <= take_onehot[0];
      take_onehot_q[1] <= take_onehot[1];
    end
  end

  always_ff @(posedge clk) begin
    if (take[0]) take_trk_q[0] <= take_trk[0];
    if (take[1]) take_trk_q[1] <= take_trk[1];
  end

  // CompAck for a waiting block. One for a bound block is the tracker's.
  assign owner_in_range = compack_owner >= OWNER_W'(BLOCK_BASE) &&
      int'(compack_owner) < BLOCK_BASE + LINE_BLOCKS;
  assign owner_block = block_t'(compack_owner - OWNER_W'(BLOCK_BASE));

  for (genvar entry = 0; entry < LINE_BLOCKS; entry++) begin : gen_match
    assign bound_hit[entry] = retire_valid && bound_q[entry] && trk_q[entry] == retire_index;
    assign pass[entry] = bound_hit[entry] && retire_pass;
    assign ack_hit[entry] = compack_valid && owner_in_range && owner_block == block_t'(entry) &&
        waiting_q[entry] && src_q[entry] == compack_agent;
    assign overdue[entry] = waiting_q[entry] && age_q[entry] == AGE_OVERDUE;
    assign quarantine_hit[entry] = waiting_q[entry] && agent_in(quarantine, src_q[entry]);
  end

  assign compack_accept = |ack_hit;

  // Watchdog
  lhn_ffs #(
      .N(LINE_BLOCKS)
  ) u_overdue_ffs (
      .in    (overdue),
      .found (overdue_found),
      .onehot(overdue_onehot),
      .index (recover_index)
  );

  assign recover_fire   = overdue_found && recover_allowed && !compack_accept;
  assign recover_onehot = recover_fire ? overdue_onehot : '0;

  // Quarantine
  // Every block that waits for a quarantined requester frees in the same cycle. One that
  // the CompAck or the watchdog frees at the same time is counted by them instead.
  assign quarantine_release = quarantine_hit & ~ack_hit & ~recover_onehot;
  assign release_now        = ack_hit | recover_onehot | quarantine_hit;

  always_comb begin
    recover_agent = '0;
    for (int entry = 0; entry < LINE_BLOCKS; entry++) begin
      recover_agent |= overdue_onehot[entry] ? src_q[entry] : '0;
    end
  end

  // State
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q   <= '0;
      waiting_q <= '0;
    end else begin
      bound_q   <= (bound_q & ~bound_hit) | take_onehot_q[0] | take_onehot_q[1];
      waiting_q <= (waiting_q & ~release_now) | pass;
    end
  end

  for (genvar entry = 0; entry < LINE_BLOCKS; entry++) begin : gen_entry
    always_ff @(posedge clk) begin
      if (take_onehot_q[0][entry]) begin
        trk_q[entry] <= take_trk_q[0];
      end else if (take_onehot_q[1][entry]) begin
        trk_q[entry] <= take_trk_q[1];
      end
      if (pass[entry]) begin
        src_q[entry]       <= retire_src;
        set_q[entry]       <= retire_set;
        way_q[entry]       <= retire_way;
        way_valid_q[entry] <= retire_way_valid;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q[entry] <= '0;
      end else if (!waiting_q[entry] || release_now[entry]) begin
        age_q[entry] <= '0;
      end else if (watchdog_tick && age_q[entry] != AGE_OVERDUE) begin
        age_q[entry] <= age_q[entry] + AGE_W'(1);
      end
    end

    assign busy[entry]     = waiting_q[entry] && way_valid_q[entry];
    assign busy_set[entry] = set_q[entry];
    assign busy_way[entry] = way_q[entry];
  end

  // Releases
  // A CompAck or the watchdog frees one block a cycle, but a quarantine can free several,
  // so the sets to wake take turns and the rest stay pending.
  assign wake_want = wake_pending_q | (release_now & way_valid_q);

  lhn_rr_arb #(
      .N(LINE_BLOCKS)
  ) u_wake_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (wake_want),
      .advance    (1'b1),
      .grant      (wake_onehot),
      .grant_index(wake_index),
      .grant_valid(wake_found)
  );

  always_comb begin
    release_set = '0;
    for (int entry = 0; entry < LINE_BLOCKS; entry++) begin
      release_set |= wake_onehot[entry] ? set_q[entry] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q      <= '0;
      wake_valid_q   <= 1'b0;
      wake_pending_q <= '0;
    end else begin
      release_q      <= release_now;
      wake_valid_q   <= wake_found;
      wake_pending_q <= wake_want & ~wake_onehot;
    end
  end

  always_ff @(posedge clk) begin
    if (wake_found) begin
      wake_set_q <= release_set;
    end
  end

  // Release count
  // The released waits are registered and counted in the next cycle, in a balanced tree.
  localparam int COUNT_INPUTS = TRACKERS + LINE_BLOCKS;
  localparam int COUNT_LEAVES = 2 ** $clog2(COUNT_INPUTS);

  logic                        [COUNT_INPUTS-1:0] released_q;
  lhn_ras_pkg::release_count_t                    count_node     [2*COUNT_LEAVES];
  logic                                           count_any;

  assign count_any = tracker_release != '0 || quarantine_release != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= '0;
    end else if (count_any || released_q != '0) begin
      released_q <= {quarantine_release, tracker_release};
    end
  end

  always_comb begin
    count_node[0] = '0;
    for (int leaf = 0; leaf < COUNT_LEAVES; leaf++) begin
      count_node[COUNT_LEAVES+leaf] = leaf < COUNT_INPUTS ?
          lhn_ras_pkg::release_count_t'(released_q[leaf]) : '0;
    end
    for (int node = COUNT_LEAVES - 1; node > 0; node--) begin
      count_node[node] = count_node[2*node] + count_node[2*node+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_count_q <= '0;
    end else if (released_q != '0 || release_count_q != '0) begin
      release_count_q <= count_node[1];
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_wake_index;
  assign unused_wake_index = ^wake_index;
  // verilator lint_on UNUSEDSIGNAL

endmodule
